// Single-bit flips in ALU registers, steered from the unit testbench through DPI.
module ozp_alu_fault_inject (
    input logic clk
);

  // Injection points inside ozp_aux_alu. The testbench names them by index.
  //
  //  index  register            live while                 holds
  //  0      u_fold.f1_lo_reg    u_fold.f1_valid_reg        low word of a fold
  //  1      u_mul.a_reg         u_fold.md_valid_reg[0]     high word in the multiplier
  //  2      u_fold.s3_word_reg  u_fold.s3_valid_reg        folded word before its write
  //  3      u_buffer.buf_wr_data_reg  u_buffer.buf_wr_en_reg, no wipe  buffer write of an operation
  //  4      u_datapath.tup_a_reg      u_datapath.tup_valid_reg         first adder operand
  //  5      u_datapath.sa_r1_reg      u_datapath.sa_valid_reg          first adder result
  //  6      state_reg           state IDLE                 control state, no operation held
  //  7      state_reg           state DRAIN                control state after a read pass
  //  8      u_fold.state_reg    fold running               fold engine state
  localparam NUM_POINT = 9;
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_DRAIN = 4'd2;
  localparam logic [3:0] ST_ZERO = 4'd7;
  localparam logic [1:0] FOLD_RUN = 2'd1;

  import "DPI-C" function int ozp_alu_fault_poll(
    input  int     valid_bits,
    output longint mask
  );

  // A flip is a force of the inverted bits and an immediate release in the low
  // half of the clock, so the register holds the wrong value for the rest of
  // that cycle and its own next-state logic takes over at the edge.
  int                   point;
  longint               mask;
  logic [NUM_POINT-1:0] valid;

  // The wipe writes are left alone, because the buffer check would catch a flip there.
  assign valid[0] = ozp_aux_alu.u_fold.f1_valid_reg;
  assign valid[1] = ozp_aux_alu.u_fold.md_valid_reg[0];
  assign valid[2] = ozp_aux_alu.u_fold.s3_valid_reg;
  assign valid[3] = ozp_aux_alu.u_buffer.buf_wr_en_reg && (ozp_aux_alu.state_reg != ST_ZERO)
      && (ozp_aux_alu.state_reg != ST_IDLE);
  assign valid[4] = ozp_aux_alu.u_datapath.tup_valid_reg;
  assign valid[5] = ozp_aux_alu.u_datapath.sa_valid_reg;
  assign valid[6] = ozp_aux_alu.state_reg == ST_IDLE;
  assign valid[7] = ozp_aux_alu.state_reg == ST_DRAIN;
  assign valid[8] = ozp_aux_alu.u_fold.state_reg == FOLD_RUN;

  always @(negedge clk) begin
    point = ozp_alu_fault_poll(int'(valid), mask);
    case (point)
      0: begin
        force ozp_aux_alu.u_fold.f1_lo_reg = ozp_aux_alu.u_fold.f1_lo_reg ^ mask;
        release ozp_aux_alu.u_fold.f1_lo_reg;
      end
      1: begin
        force ozp_aux_alu.u_mul.a_reg = ozp_aux_alu.u_mul.a_reg ^ mask;
        release ozp_aux_alu.u_mul.a_reg;
      end
      2: begin
        force ozp_aux_alu.u_fold.s3_word_reg = ozp_aux_alu.u_fold.s3_word_reg ^ mask;
        release ozp_aux_alu.u_fold.s3_word_reg;
      end
      3: begin
        force ozp_aux_alu.u_buffer.buf_wr_data_reg = ozp_aux_alu.u_buffer.buf_wr_data_reg ^ mask;
        release ozp_aux_alu.u_buffer.buf_wr_data_reg;
      end
      4: begin
        force ozp_aux_alu.u_datapath.tup_a_reg = ozp_aux_alu.u_datapath.tup_a_reg ^ mask;
        release ozp_aux_alu.u_datapath.tup_a_reg;
      end
      5: begin
        force ozp_aux_alu.u_datapath.sa_r1_reg = ozp_aux_alu.u_datapath.sa_r1_reg ^ mask;
        release ozp_aux_alu.u_datapath.sa_r1_reg;
      end
      6, 7: begin
        force ozp_aux_alu.state_reg = ozp_aux_alu.state_reg ^ mask[3:0];
        release ozp_aux_alu.state_reg;
      end
      8: begin
        force ozp_aux_alu.u_fold.state_reg = ozp_aux_alu.u_fold.state_reg ^ mask[1:0];
        release ozp_aux_alu.u_fold.state_reg;
      end
      default: ;
    endcase
  end

endmodule

bind ozp_aux_alu ozp_alu_fault_inject u_fault_inject (.clk(clk));
