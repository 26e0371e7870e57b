// Result deadline of the products of one chain slot.
`include "ozp_defs.vh"

module ozp_mont_deadline (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  clear,
    input wire [`OZP_LEN_W-1:0] len,

    input wire start,         // row 0 of a product enters the array
    input wire start_parity,
    input wire done,          // last result word of a product
    input wire done_parity,
    input wire pending,       // a command queued or a product not yet written
    input wire progress,      // a product taken, entered, finished or written

    output wire late
);

  localparam LW = `OZP_LEN_W;
  localparam PERIOD_W = LW + 1;
  localparam [PERIOD_W-1:0] ROW_SHARE = 73;  // a 65-word row of the other slot and its gaps
  localparam [LW-1:0] SPARE_PERIODS = 16;

  // Budget per product: L + 16 periods of L + 74 cycles
  reg     [PERIOD_W-1:0] period_reg;
  reg     [      LW-1:0] limit_reg;

  reg     [         1:0] running_reg;
  reg     [PERIOD_W-1:0] cycles_reg   [0:1];
  reg     [      LW-1:0] periods_reg  [0:1];
  reg     [         1:0] wrap_reg;
  reg     [         1:0] expired_reg;
  reg                    late_reg;
  integer                p;

  // Entry timer, on twice the product budget
  reg     [PERIOD_W-1:0] entry_cycles_reg;
  reg     [        LW:0] entry_periods_reg;
  reg                    entry_wrap_reg;
  reg                    entry_expired_reg;
  wire    [        LW:0] entry_limit;

  // BUDGET
  // The length is fixed for the whole chain and settles long before the
  // first row enters, so the budget terms are registered.
  always @(posedge clk) begin
    if (!rst_n) begin
      period_reg <= {PERIOD_W{1'b0}};
      limit_reg  <= {LW{1'b0}};
    end else begin
      period_reg <= {1'b0, len} + ROW_SHARE;
      limit_reg  <= len + SPARE_PERIODS;
    end
  end

  // TIMERS, ONE PER PRODUCT PARITY
  // A product of one parity starts only after the one two before it has
  // written its result, so a timer is never restarted while it runs. The
  // period end is registered before it steps the period count, which adds
  // at most one cycle per period.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      running_reg <= 2'b00;
      wrap_reg    <= 2'b00;
      expired_reg <= 2'b00;
      for (p = 0; p < 2; p = p + 1) begin
        cycles_reg[p]  <= {PERIOD_W{1'b0}};
        periods_reg[p] <= {LW{1'b0}};
      end
    end else begin
      for (p = 0; p < 2; p = p + 1) begin
        if (start && (start_parity == p[0])) begin
          running_reg[p] <= 1'b1;
          cycles_reg[p]  <= {PERIOD_W{1'b0}};
          periods_reg[p] <= {LW{1'b0}};
          wrap_reg[p]    <= 1'b0;
        end else if (done && (done_parity == p[0])) begin
          running_reg[p] <= 1'b0;
          wrap_reg[p]    <= 1'b0;
        end else if (running_reg[p]) begin
          wrap_reg[p]   <= (cycles_reg[p] == period_reg);
          cycles_reg[p] <= (cycles_reg[p] == period_reg) ? {PERIOD_W{1'b0}} : cycles_reg[p] + 1'b1;
          if (wrap_reg[p] && (periods_reg[p] != limit_reg)) begin
            periods_reg[p] <= periods_reg[p] + 1'b1;
          end
        end
        expired_reg[p] <= running_reg[p] && (periods_reg[p] == limit_reg);
      end
    end
  end

  // ENTRY TIMER
  // A product stopped before its row 0 enters never starts a product timer.
  // This one runs while the slot holds work and restarts at every step of
  // it, so a slot that stops moving is caught long before the watchdog. The
  // longest healthy gap is a whole product plus its write and the next
  // stage loads, which twice the product budget covers.
  assign entry_limit = {limit_reg, 1'b0};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_cycles_reg  <= {PERIOD_W{1'b0}};
      entry_periods_reg <= {(LW + 1) {1'b0}};
      entry_wrap_reg    <= 1'b0;
      entry_expired_reg <= 1'b0;
    end else begin
      if (progress || !pending) begin
        entry_cycles_reg  <= {PERIOD_W{1'b0}};
        entry_periods_reg <= {(LW + 1) {1'b0}};
        entry_wrap_reg    <= 1'b0;
      end else begin
        entry_wrap_reg   <= (entry_cycles_reg == period_reg);
        entry_cycles_reg <= (entry_cycles_reg == period_reg) ? {PERIOD_W{1'b0}} :
            entry_cycles_reg + 1'b1;
        if (entry_wrap_reg && (entry_periods_reg != entry_limit)) begin
          entry_periods_reg <= entry_periods_reg + 1'b1;
        end
      end
      entry_expired_reg <= pending && (entry_periods_reg == entry_limit);
    end
  end

  // One pulse when a timer first expires
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      late_reg <= 1'b0;
    end else begin
      late_reg <= (expired_reg != 2'b00) || entry_expired_reg;
    end
  end

  assign late = ((expired_reg != 2'b00) || entry_expired_reg) && !late_reg;

endmodule
