// Chain-slot command and status rules at the Montgomery array ports.
`include "ozp_defs.vh"

module ozp_array_chk (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [            `OZP_NUM_SLOT-1:0] cmd_valid,
    input wire [            `OZP_NUM_SLOT-1:0] cmd_ready,
    input wire [`OZP_NUM_SLOT*`OZP_ACMD_W-1:0] cmd_data,
    input wire [            `OZP_NUM_SLOT-1:0] chain_done,
    input wire [            `OZP_NUM_SLOT-1:0] slot_free,
    input wire [            `OZP_NUM_SLOT-1:0] flush,
    input wire [            `OZP_NUM_SLOT-1:0] det_valid,
    input wire [          `OZP_NUM_SLOT*2-1:0] det_code,
    input wire [ `OZP_NUM_SLOT*`OZP_CTX_W-1:0] slot_ctx
);

  localparam NUM_SLOT = `OZP_NUM_SLOT;
  localparam CMD_W = `OZP_ACMD_W;
  localparam LEN_W = `OZP_LEN_W;
  localparam CTX_W = `OZP_CTX_W;
  localparam MIN_LEN = 2;
  localparam MAX_LEN = `OZP_MAX_SM;

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOT; slot = slot + 1) begin : g_slot
      wire [CMD_W-1:0] cmd = cmd_data[slot*CMD_W+:CMD_W];
      wire             accept = cmd_valid[slot] & cmd_ready[slot];
      wire             is_product = cmd[`OZP_AC_TYPE];
      wire             start_accept = accept & ~is_product;
      wire             product_accept = accept & is_product;
      wire [LEN_W-1:0] start_len = cmd[`OZP_AC_LEN];
      wire [CTX_W-1:0] ctx = slot_ctx[slot*CTX_W+:CTX_W];

      // CHAIN STATE
      reg              open_reg;  // START taken, no chain_done or flush yet
      reg              last_seen_reg;  // product marked last taken
      reg  [CTX_W-1:0] ctx_reg;
      reg              waiting_reg;  // command offered and not taken at the last edge
      reg  [CMD_W-1:0] cmd_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg      <= 1'b0;
          last_seen_reg <= 1'b0;
          ctx_reg       <= {CTX_W{1'b0}};
          waiting_reg   <= 1'b0;
        end else begin
          waiting_reg <= cmd_valid[slot] & ~cmd_ready[slot];
          if (flush[slot] || chain_done[slot]) begin
            open_reg <= 1'b0;
          end else if (start_accept) begin
            open_reg <= 1'b1;
          end

          if (start_accept) begin
            last_seen_reg <= 1'b0;
            ctx_reg       <= cmd[`OZP_AC_CTX];
          end else if (product_accept && cmd[`OZP_AC_LAST]) begin
            last_seen_reg <= 1'b1;
          end
        end
        cmd_reg <= cmd;
      end

      // COMMAND CHANNEL
      // A flush discards the command, so its valid may drop in the flush cycle
      a_cmd_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_reg |-> flush[slot] || (cmd_valid[slot] && cmd == cmd_reg))
      else $error("slot %0d command withdrawn or changed before cmd_ready", slot);

      a_start_when_free :
      assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> slot_free[slot])
      else $error("slot %0d accepted START while slot_free was low", slot);

      a_start_len :
      assert property (@(posedge clk) disable iff (!rst_n)
          start_accept |-> start_len >= MIN_LEN && start_len <= MAX_LEN)
      else $error("slot %0d START with len %0d", slot, start_len);

      a_product_in_chain :
      assert property (@(posedge clk) disable iff (!rst_n)
          product_accept |-> open_reg && !last_seen_reg)
      else $error("slot %0d accepted PRODUCT outside a chain or after its last product", slot);

      a_product_parity :
      assert property (@(posedge clk) disable iff (!rst_n)
          cmd_valid[slot] && is_product |-> !(^cmd))
      else $error("slot %0d PRODUCT with odd parity", slot);

      // SLOT STATUS
      a_done_in_chain :
      assert property (@(posedge clk) disable iff (!rst_n) chain_done[slot] |-> open_reg)
      else $error("slot %0d chain_done without an open chain", slot);

      a_busy_in_chain :
      assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> !slot_free[slot])
      else $error("slot %0d slot_free high between START and chain_done", slot);

      a_det_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          det_valid[slot] |-> det_code[slot*2+:2] != `OZP_DET_NONE)
      else $error("slot %0d det_valid with code NONE", slot);

      a_det_ctx :
      assert property (@(posedge clk) disable iff (!rst_n) det_valid[slot] |-> ctx == ctx_reg)
      else $error("slot %0d detection names context %0d, chain owner is %0d", slot, ctx, ctx_reg);
    end
  endgenerate

endmodule
