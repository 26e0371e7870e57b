// One operand-store bank: round-robin access, SECDED word RAM and scrubber.
`include "ozp_defs.vh"

module ozp_opstore_bank #(
    parameter NUM_PORT = `OZP_NUM_SPORT
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [             NUM_PORT-1:0] req_valid,    // requests aimed at this bank
    input  wire [             NUM_PORT-1:0] req_write,
    input  wire [NUM_PORT*`OZP_BANK_AW-1:0] req_word,
    input  wire [ NUM_PORT*`OZP_CODE_W-1:0] req_code,
    output wire [             NUM_PORT-1:0] req_grant,
    input  wire                             scrub_start,
    output wire                             scrub_busy,
    output wire                             scrub_hit,    // a port access granted during the scrub
    output wire [             NUM_PORT-1:0] read_port,    // owner of read_code, one-hot
    output wire [          `OZP_CODE_W-1:0] read_code
);

  localparam AW = `OZP_BANK_AW;
  localparam CODE_W = `OZP_CODE_W;
  localparam NUM_REQ = NUM_PORT + 1;
  localparam REQ_W = $clog2(NUM_REQ);
  localparam SCRUB = NUM_PORT;  // requester index of the scrubber
  localparam [AW-1:0] LAST_WORD = {AW{1'b1}};  // the bank fills its address space

  reg                    scrub_active_reg;
  reg                    scrub_active_next;
  reg     [      AW-1:0] scrub_word_reg;
  reg     [      AW-1:0] scrub_word_next;
  reg                    scrub_copy_active_reg;  // second copy of the scrubber state
  reg     [      AW-1:0] scrub_copy_word_reg;
  reg                    scrub_hit_reg;
  wire                   scrub_slip;

  wire    [ NUM_REQ-1:0] arb_req;
  wire    [ NUM_REQ-1:0] arb_grant;
  wire    [   REQ_W-1:0] arb_grant_id_unused;

  reg                    ram_we;
  reg     [      AW-1:0] ram_addr;
  reg     [  CODE_W-1:0] ram_wdata;
  wire                   ram_en;
  wire    [  CODE_W-1:0] ram_rdata;

  reg     [NUM_PORT-1:0] read_macro_reg;  // read whose data is at the macro output
  reg     [NUM_PORT-1:0] read_port_reg;
  reg     [  CODE_W-1:0] read_code_reg;

  integer                port;

  // ARBITRATION
  // Requests are masked while rst_n is low, so no port is granted and the RAM
  // is never enabled during reset. This keeps the contents across a reset.
  assign arb_req = {scrub_active_reg, req_valid} & {NUM_REQ{rst_n}};

  ozp_rr_arb #(
      .N (NUM_REQ),
      .NW(REQ_W)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (arb_req),
      .advance (1'b1),
      .grant   (arb_grant),
      .grant_id(arb_grant_id_unused)
  );

  assign req_grant = arb_grant[NUM_PORT-1:0];

  // RAM ACCESS
  // The scrubber writes zero, which is the codeword of a zero word.
  always @(*) begin
    ram_we    = arb_grant[SCRUB];
    ram_addr  = scrub_word_reg & {AW{arb_grant[SCRUB]}};
    ram_wdata = {CODE_W{1'b0}};
    for (port = 0; port < NUM_PORT; port = port + 1) begin
      ram_we    = ram_we | (arb_grant[port] & req_write[port]);
      ram_addr  = ram_addr | (req_word[port*AW+:AW] & {AW{arb_grant[port]}});
      ram_wdata = ram_wdata | (req_code[port*CODE_W+:CODE_W] & {CODE_W{arb_grant[port]}});
    end
  end

  assign ram_en = |arb_req;

  ozp_ram_sp #(
      .DEPTH(`OZP_BANK_WORDS),
      .WIDTH(CODE_W),
      .AW   (AW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ PIPELINE
  always @(posedge clk) begin
    if (!rst_n) begin
      read_macro_reg <= {NUM_PORT{1'b0}};
      read_port_reg  <= {NUM_PORT{1'b0}};
    end else begin
      read_macro_reg <= req_grant & ~req_write;
      read_port_reg  <= read_macro_reg;
    end
  end

  always @(posedge clk) begin
    if (|read_macro_reg) begin
      read_code_reg <= ram_rdata;
    end
  end

  assign read_port = read_port_reg;
  assign read_code = read_code_reg;

  // SCRUBBER
  // A new start restarts the pass from word 0. The state is kept twice, and
  // copies that disagree restart the pass too, so a flip can neither skip a
  // word nor end the pass early. Busy is taken from both copies for the same
  // reason.
  assign scrub_slip = (scrub_active_reg != scrub_copy_active_reg) ||
      (scrub_word_reg != scrub_copy_word_reg);

  always @(*) begin
    scrub_active_next = scrub_active_reg;
    scrub_word_next   = scrub_word_reg;
    if (scrub_start || scrub_slip) begin
      scrub_active_next = 1'b1;
      scrub_word_next   = {AW{1'b0}};
    end else if (arb_grant[SCRUB]) begin
      scrub_active_next = (scrub_word_reg != LAST_WORD);
      scrub_word_next   = scrub_word_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_active_reg      <= 1'b0;
      scrub_word_reg        <= {AW{1'b0}};
      scrub_copy_active_reg <= 1'b0;
      scrub_copy_word_reg   <= {AW{1'b0}};
    end else begin
      scrub_active_reg      <= scrub_active_next;
      scrub_word_reg        <= scrub_word_next;
      scrub_copy_active_reg <= scrub_active_next;
      scrub_copy_word_reg   <= scrub_word_next;
    end
  end

  assign scrub_busy = scrub_active_reg || scrub_copy_active_reg;

  // ACCESS DURING A SCRUB
  // Copies that disagree are reported as well, because the restarted pass can
  // zero words of a running job between its accesses.
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_hit_reg <= 1'b0;
    end else begin
      scrub_hit_reg <= (scrub_busy && (|req_grant)) || scrub_slip;
    end
  end

  assign scrub_hit = scrub_hit_reg;

endmodule
