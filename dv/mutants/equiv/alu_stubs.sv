// Port-only copies of the ALU's unmutated submodules for the ALU mutant proofs.
// Their outputs are left undriven and become free inputs, and each miter assumes
// them equal in both copies while it asserts their inputs equal.

module ozp_ram_2p #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter AW    = 7
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);
endmodule

module ozp_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [     AW:0] count
);
endmodule

module ozp_alu_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] a,
    input  wire [31:0] b,
    output wire [95:0] product,
    output wire [63:0] a_held
);
endmodule

module ozp_alu_nprime (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wipe,
    input  wire        run,
    input  wire [63:0] m,
    output wire        done,
    output wire [63:0] nprime,
    output wire [63:0] mul_a,
    output wire [31:0] mul_b,
    input  wire [95:0] mul_product
);
endmodule

module ozp_alu_fold (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wipe,
    input  wire        start,
    input  wire [ 6:0] len,
    input  wire [31:0] c,
    input  wire [13:0] k,
    output wire        done,
    output wire        buf_rd_en,
    output wire [ 7:0] buf_rd_addr,
    input  wire [63:0] buf_rd_data,
    output wire        buf_wr_en,
    output wire [ 7:0] buf_wr_addr,
    output wire [63:0] buf_wr_data,
    output wire [63:0] mul_a,
    output wire [31:0] mul_b,
    input  wire [95:0] mul_product,
    input  wire [63:0] mul_a_held,
    output wire [15:0] qm_res,
    output wire        range_bad
);
endmodule

module ozp_alu_fprep (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        wipe,
    input  wire        enable,
    input  wire        word_valid,
    input  wire [ 7:0] word_index,
    input  wire        word_first,
    input  wire [63:0] m_word,
    output wire [13:0] k,
    output wire [63:0] c,
    output wire        foldok
);
endmodule
