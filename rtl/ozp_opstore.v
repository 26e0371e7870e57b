// Operand store: four contexts of two SECDED banks behind five requester ports.
`include "ozp_defs.vh"

module ozp_opstore (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [             `OZP_NUM_SPORT-1:0] req_valid,
    output wire [             `OZP_NUM_SPORT-1:0] req_ready,
    input  wire [             `OZP_NUM_SPORT-1:0] req_write,
    input  wire [`OZP_NUM_SPORT*`OZP_SADDR_W-1:0] req_addr,
    input  wire [ `OZP_NUM_SPORT*`OZP_WORD_W-1:0] req_wdata,
    output wire [             `OZP_NUM_SPORT-1:0] rsp_valid,
    output wire [ `OZP_NUM_SPORT*`OZP_WORD_W-1:0] rsp_data,
    output wire [             `OZP_NUM_SPORT-1:0] rsp_ded,
    input  wire [               `OZP_NUM_CTX-1:0] scrub_req,
    output wire [               `OZP_NUM_CTX-1:0] scrub_done,
    output wire [               `OZP_NUM_CTX-1:0] scrub_busy,
    output wire [                            2:0] ev_sec_cnt,  // corrected reads this cycle
    output wire [               `OZP_NUM_CTX-1:0] ded_ctx
);

  localparam NP = `OZP_NUM_SPORT;
  localparam NC = `OZP_NUM_CTX;
  localparam NB = 2 * NC;
  localparam SA = `OZP_SADDR_W;
  localparam AW = `OZP_BANK_AW;
  localparam BANK_W = SA - AW;
  localparam WW = `OZP_WORD_W;
  localparam EW = `OZP_ECC_W;
  localparam CW = `OZP_CODE_W;
  localparam CNT_W = 3;

  wire    [NP*AW-1:0] port_word;
  wire    [NP*CW-1:0] port_code;
  wire    [NB*NP-1:0] bank_req;
  wire    [NB*NP-1:0] bank_grant;
  wire    [   NB-1:0] bank_scrub_busy;
  wire    [   NB-1:0] bank_scrub_hit;
  reg     [   NC-1:0] scrub_hit_by_ctx;
  wire    [NB*NP-1:0] bank_read_port;
  wire    [NB*CW-1:0] bank_read_code;

  reg     [   NP-1:0] ready;
  reg     [NP*CW-1:0] return_code;
  reg     [   NP-1:0] return_valid;
  reg     [NP*NC-1:0] return_ctx;  // one-hot context per port
  wire    [NP*WW-1:0] decode_data;
  wire    [   NP-1:0] decode_sec;
  wire    [   NP-1:0] decode_ded;
  reg     [CNT_W-1:0] sec_count;
  reg     [   NC-1:0] ded_by_ctx;

  reg     [   NP-1:0] rsp_valid_reg;
  reg     [NP*WW-1:0] rsp_data_reg;
  reg     [   NP-1:0] rsp_ded_reg;
  reg     [CNT_W-1:0] sec_count_reg;
  reg     [   NC-1:0] ded_ctx_reg;
  reg     [   NC-1:0] scrub_pending_reg;
  wire    [   NC-1:0] scrub_finished;

  integer             port;
  integer             bank;
  integer             ctx;
  genvar p;
  genvar b;
  genvar c;

  // PORT DECODE AND ENCODE
  generate
    for (p = 0; p < NP; p = p + 1) begin : gen_port
      wire [BANK_W-1:0] bank_id = req_addr[p*SA+AW+:BANK_W];
      wire [    EW-1:0] check;

      ozp_secded_enc u_enc (
          .data (req_wdata[p*WW+:WW]),
          .check(check)
      );

      assign port_word[p*AW+:AW] = req_addr[p*SA+:AW];
      assign port_code[p*CW+:CW] = {check, req_wdata[p*WW+:WW]};

      for (b = 0; b < NB; b = b + 1) begin : gen_route
        assign bank_req[b*NP+p] = req_valid[p] & (bank_id == b);
      end
    end
  endgenerate

  // BANKS
  generate
    for (b = 0; b < NB; b = b + 1) begin : gen_bank
      ozp_opstore_bank #(
          .NUM_PORT(NP)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .req_valid  (bank_req[b*NP+:NP]),
          .req_write  (req_write),
          .req_word   (port_word),
          .req_code   (port_code),
          .req_grant  (bank_grant[b*NP+:NP]),
          .scrub_start(scrub_req[b>>1]),
          .scrub_busy (bank_scrub_busy[b]),
          .scrub_hit  (bank_scrub_hit[b]),
          .read_port  (bank_read_port[b*NP+:NP]),
          .read_code  (bank_read_code[b*CW+:CW])
      );
    end
  endgenerate

  // READY
  // A port addresses one bank, so at most one bank grants it.
  always @(*) begin
    ready = {NP{1'b0}};
    for (bank = 0; bank < NB; bank = bank + 1) begin
      ready = ready | bank_grant[bank*NP+:NP];
    end
  end

  assign req_ready = ready;

  // READ RETURN
  // Every read has the same latency and a port issues at most one per cycle,
  // so at most one bank returns a word to each port in any cycle.
  always @(*) begin
    return_code  = {(NP * CW) {1'b0}};
    return_valid = {NP{1'b0}};
    return_ctx   = {(NP * NC) {1'b0}};
    for (port = 0; port < NP; port = port + 1) begin
      for (bank = 0; bank < NB; bank = bank + 1) begin
        return_code[port*CW+:CW] = return_code[port*CW+:CW] |
            (bank_read_code[bank*CW+:CW] & {CW{bank_read_port[bank*NP+port]}});
        return_valid[port] = return_valid[port] | bank_read_port[bank*NP+port];
        return_ctx[port*NC+(bank>>1)] = return_ctx[port*NC+(bank>>1)] |
            bank_read_port[bank*NP+port];
      end
    end
  end

  // DECODE
  generate
    for (p = 0; p < NP; p = p + 1) begin : gen_decode
      ozp_secded_dec u_dec (
          .data_in (return_code[p*CW+:WW]),
          .check_in(return_code[p*CW+WW+:EW]),
          .data_out(decode_data[p*WW+:WW]),
          .sec     (decode_sec[p]),
          .ded     (decode_ded[p])
      );
    end
  endgenerate

  // ERROR EVENTS
  // An access to a context that is being scrubbed is reported with its
  // double-bit errors, so the job that made it fails its attempt.
  always @(*) begin
    sec_count  = {CNT_W{1'b0}};
    ded_by_ctx = {NC{1'b0}};
    for (ctx = 0; ctx < NC; ctx = ctx + 1) begin
      scrub_hit_by_ctx[ctx] = bank_scrub_hit[2*ctx] | bank_scrub_hit[2*ctx+1];
    end
    for (port = 0; port < NP; port = port + 1) begin
      sec_count = sec_count + {{(CNT_W - 1) {1'b0}}, return_valid[port] & decode_sec[port]};
      for (ctx = 0; ctx < NC; ctx = ctx + 1) begin
        ded_by_ctx[ctx] = ded_by_ctx[ctx] | (return_ctx[port*NC+ctx] & decode_ded[port]);
      end
    end
  end

  // RESPONSE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= {NP{1'b0}};
      rsp_ded_reg   <= {NP{1'b0}};
      sec_count_reg <= {CNT_W{1'b0}};
      ded_ctx_reg   <= {NC{1'b0}};
    end else begin
      rsp_valid_reg <= return_valid;
      rsp_ded_reg   <= return_valid & decode_ded;
      sec_count_reg <= sec_count;
      ded_ctx_reg   <= ded_by_ctx | scrub_hit_by_ctx;
    end
  end

  // Data is not reset. With no read returning the decoder sees zero, so the
  // register reads zero once the read pipeline has been through reset.
  always @(posedge clk) begin
    rsp_data_reg <= decode_data;
  end

  assign rsp_valid  = rsp_valid_reg;
  assign rsp_data   = rsp_data_reg;
  assign rsp_ded    = rsp_ded_reg;
  assign ev_sec_cnt = sec_count_reg;
  assign ded_ctx    = ded_ctx_reg;

  // SCRUB TRACKING
  // The two banks of a context are granted independently, so the context is
  // done when both scrubbers have gone idle.
  generate
    for (c = 0; c < NC; c = c + 1) begin : gen_scrub
      assign scrub_finished[c] = scrub_pending_reg[c] & ~bank_scrub_busy[2*c] &
          ~bank_scrub_busy[2*c+1];
      assign scrub_busy[c] = scrub_pending_reg[c] | bank_scrub_busy[2*c] | bank_scrub_busy[2*c+1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_pending_reg <= {NC{1'b0}};
    end else begin
      scrub_pending_reg <= (scrub_pending_reg & ~scrub_finished) | scrub_req;
    end
  end

  assign scrub_done = scrub_finished;

endmodule
