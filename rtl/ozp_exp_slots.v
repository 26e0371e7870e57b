// Array chain slot ownership, command registers and flush for the exponent sequencer.
`include "ozp_defs.vh"

module ozp_exp_slots #(
    parameter NE = 8,  // two chain engines per context
    parameter EW = 3
) (
    input wire clk,
    input wire rst_n,

    // CONTEXT SIDE
    input  wire [                      NE-1:0] slot_req,
    output wire [                      NE-1:0] slot_grant,
    output wire                                slot_grant_id,
    input  wire [                      NE-1:0] cmd_req,
    input  wire [NE*`OZP_ACMD_W-1:0] cmd_req_data,
    output reg  [                      NE-1:0] cmd_taken,
    output reg  [                      NE-1:0] chain_done_ctx,
    input  wire [                      NE-1:0] flush_req,
    output reg  [                      NE-1:0] flush_taken,
    output wire [           `OZP_NUM_SLOT-1:0] slot_idle,

    // ARRAY SIDE
    output wire [            `OZP_NUM_SLOT-1:0] arr_cmd_valid,
    input  wire [            `OZP_NUM_SLOT-1:0] arr_cmd_ready,
    output wire [`OZP_NUM_SLOT*`OZP_ACMD_W-1:0] arr_cmd_data,
    input  wire [            `OZP_NUM_SLOT-1:0] arr_chain_done,
    input  wire [            `OZP_NUM_SLOT-1:0] arr_slot_free,
    output wire [            `OZP_NUM_SLOT-1:0] arr_flush
);

  localparam NS = `OZP_NUM_SLOT;
  localparam AW = `OZP_ACMD_W;
  localparam HOLD_W = 2;

  reg     [       NS-1:0] owned_reg;
  reg     [    NS*EW-1:0] owner_reg;
  reg     [NS*HOLD_W-1:0] hold_reg;  // cycles before a released slot may be handed out
  reg     [       NS-1:0] cmd_valid_reg;
  reg     [    NS*AW-1:0] cmd_data_reg;
  reg     [       NS-1:0] slot_open;
  reg     [       NS-1:0] slot_flush;
  reg     [       NS-1:0] slot_load;
  reg     [       NE-1:0] load_ctx;
  wire    [       NE-1:0] grant;
  wire    [       EW-1:0] grant_id;
  wire                    allocate;
  wire                    alloc_slot;
  integer                 s;

  // ALLOCATION
  always @(*) begin
    for (s = 0; s < NS; s = s + 1) begin
      slot_open[s] = ~owned_reg[s] & arr_slot_free[s] & ~cmd_valid_reg[s] &
          (hold_reg[s*HOLD_W+:HOLD_W] == {HOLD_W{1'b0}});
    end
  end

  assign slot_idle     = slot_open;
  assign allocate      = (|slot_open) & (|slot_req);
  assign alloc_slot    = ~slot_open[0];
  assign slot_grant    = grant & {NE{allocate}};
  assign slot_grant_id = alloc_slot;

  ozp_rr_arb #(
      .N (NE),
      .NW(EW)
  ) u_slot_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (slot_req),
      .advance (allocate),
      .grant   (grant),
      .grant_id(grant_id)
  );

  // FLUSH
  // A flush never waits for the command register, because a chain that has
  // stopped taking commands must still be flushed. The offered command is
  // withdrawn in the flush cycle, as the slot's command channel allows. The
  // flush is kept apart from the command routing because the array's
  // cmd_ready depends on flush in the same cycle.
  always @(*) begin
    flush_taken = {NE{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      slot_flush[s] = owned_reg[s] & flush_req[owner_reg[s*EW+:EW]];
      if (slot_flush[s]) begin
        flush_taken[owner_reg[s*EW+:EW]] = 1'b1;
      end
    end
  end

  // COMMAND AND EVENT ROUTING
  always @(*) begin
    cmd_taken      = {NE{1'b0}};
    chain_done_ctx = {NE{1'b0}};
    load_ctx       = {NE{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      slot_load[s] = owned_reg[s] & ~slot_flush[s] & cmd_req[owner_reg[s*EW+:EW]] &
          (~cmd_valid_reg[s] | arr_cmd_ready[s]);
      if (slot_load[s]) begin
        load_ctx[owner_reg[s*EW+:EW]] = 1'b1;
      end
      if (owned_reg[s] & arr_chain_done[s]) begin
        chain_done_ctx[owner_reg[s*EW+:EW]] = 1'b1;
      end
    end
    cmd_taken = load_ctx;
  end

  // SLOT STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg     <= {NS{1'b0}};
      owner_reg     <= {(NS * EW) {1'b0}};
      hold_reg      <= {(NS * HOLD_W) {1'b0}};
      cmd_valid_reg <= {NS{1'b0}};
      cmd_data_reg  <= {(NS * AW) {1'b0}};
    end else begin
      for (s = 0; s < NS; s = s + 1) begin
        // ownership
        if (allocate && (alloc_slot == s[0])) begin
          owned_reg[s]        <= 1'b1;
          owner_reg[s*EW+:EW] <= grant_id;
        end else if (slot_flush[s] || (owned_reg[s] && arr_chain_done[s])) begin
          owned_reg[s]               <= 1'b0;
          hold_reg[s*HOLD_W+:HOLD_W] <= {HOLD_W{1'b1}};
        end else if (hold_reg[s*HOLD_W+:HOLD_W] != {HOLD_W{1'b0}}) begin
          hold_reg[s*HOLD_W+:HOLD_W] <= hold_reg[s*HOLD_W+:HOLD_W] - 1'b1;
        end

        // command register
        if (slot_flush[s]) begin
          cmd_valid_reg[s] <= 1'b0;
        end else if (slot_load[s]) begin
          cmd_valid_reg[s]       <= 1'b1;
          cmd_data_reg[s*AW+:AW] <= cmd_req_data[owner_reg[s*EW+:EW]*AW+:AW];
        end else if (arr_cmd_ready[s]) begin
          cmd_valid_reg[s] <= 1'b0;
        end
      end
    end
  end

  assign arr_cmd_valid = cmd_valid_reg & ~slot_flush;
  assign arr_cmd_data  = cmd_data_reg;
  assign arr_flush     = slot_flush;

endmodule
