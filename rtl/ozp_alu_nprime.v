// Newton iteration for n' = -m^-1 mod 2^64 on the ALU's 64 x 32 multiplier.
module ozp_alu_nprime (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wipe,
    input  wire        run,         // held until done, low resets the iteration
    input  wire [63:0] m,           // odd
    output wire        done,
    output wire [63:0] nprime,
    // shared multiplier
    output reg  [63:0] mul_a,
    output reg  [31:0] mul_b,
    input  wire [95:0] mul_product
);

  localparam WW = 64;

  // Each step is x = x * (2 - m * x) mod 2^64. Every 64 x 64 low product is
  // two multiplier passes, low half of the second operand first.
  localparam PHASE_W = 4;
  localparam [PHASE_W-1:0] PH_MX_LO = 4'd0;
  localparam [PHASE_W-1:0] PH_MX_HI = 4'd1;
  localparam [PHASE_W-1:0] PH_MX_LOW = 4'd4;  // multiplier latency after PH_MX_LO
  localparam [PHASE_W-1:0] PH_MX_SUM = 4'd5;
  localparam [PHASE_W-1:0] PH_U = 4'd6;
  localparam [PHASE_W-1:0] PH_XU_LO = 4'd7;
  localparam [PHASE_W-1:0] PH_XU_HI = 4'd8;
  localparam [PHASE_W-1:0] PH_XU_LOW = 4'd11;
  localparam [PHASE_W-1:0] PH_XU_SUM = 4'd12;
  localparam [PHASE_W-1:0] PH_LAST = PH_XU_SUM;

  // x = m is right to 3 bits for odd m, five steps reach 96.
  localparam ITER_W = 3;
  localparam [ITER_W-1:0] ITERS = 3'd5;

  reg  [PHASE_W-1:0] phase_reg;
  reg  [ ITER_W-1:0] iter_reg;
  reg  [     WW-1:0] x_reg;
  reg                 x_low_zero_reg;  // low half of x_reg is zero
  reg  [     WW-1:0] low_reg;
  reg  [     WW-1:0] t_reg;
  reg                 t_borrow_reg;  // 2 - t borrows out of the low half
  reg  [     WW-1:0] u_reg;
  wire [       31:0] mul_unused_high;  // only low products are needed
  wire [     WW-1:0] product_low;

  assign done = (iter_reg == ITERS);

  // MULTIPLIER OPERANDS
  always @(*) begin
    mul_a = {WW{1'b0}};
    mul_b = 32'd0;
    if (run) begin
      case (phase_reg)
        PH_MX_LO: begin
          mul_a = m;
          mul_b = x_reg[31:0];
        end
        PH_MX_HI: begin
          mul_a = m;
          mul_b = x_reg[63:32];
        end
        PH_XU_LO: begin
          mul_a = x_reg;
          mul_b = u_reg[31:0];
        end
        PH_XU_HI: begin
          mul_a = x_reg;
          mul_b = u_reg[63:32];
        end
        default: ;
      endcase
    end
  end

  assign mul_unused_high = mul_product[95:64];
  assign product_low     = {low_reg[63:32] + mul_product[31:0], low_reg[31:0]};

  // ITERATION
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      phase_reg      <= {PHASE_W{1'b0}};
      iter_reg       <= {ITER_W{1'b0}};
      x_reg          <= {WW{1'b0}};
      x_low_zero_reg <= 1'b1;
      low_reg        <= {WW{1'b0}};
      t_reg          <= {WW{1'b0}};
      t_borrow_reg   <= 1'b0;
      u_reg          <= {WW{1'b0}};
    end else if (!run) begin
      phase_reg      <= {PHASE_W{1'b0}};
      iter_reg       <= {ITER_W{1'b0}};
      x_reg          <= m;
      x_low_zero_reg <= (m[31:0] == 32'd0);
    end else if (!done) begin
      phase_reg <= (phase_reg == PH_LAST) ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
      case (phase_reg)
        PH_MX_LOW, PH_XU_LOW: low_reg <= mul_product[WW-1:0];
        // The borrow of 2 - t is taken from the low half a cycle early, so
        // that no carry chain of PH_U is longer than 32 bits.
        PH_MX_SUM: begin
          t_reg        <= product_low;
          t_borrow_reg <= (low_reg[31:0] > 32'd2);
        end
        PH_U: u_reg <= {~t_reg[63:32] + {31'd0, !t_borrow_reg}, 32'd2 - t_reg[31:0]};
        PH_XU_SUM: begin
          x_reg          <= product_low;
          x_low_zero_reg <= (low_reg[31:0] == 32'd0);
          iter_reg       <= iter_reg + 1'b1;
        end
        default: ;
      endcase
    end
  end

  // The negation is split at the middle, with the carry out of the low half
  // kept beside x_reg, because n' reaches the buffer write in the same cycle.
  assign nprime = {~x_reg[63:32] + {31'd0, x_low_zero_reg}, ~x_reg[31:0] + 32'd1};

endmodule
