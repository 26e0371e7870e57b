// Bit length k, c = 2^k - M mod 2^64 and the FOLDOK flag of the ALU operation FPREP.
`include "ozp_defs.vh"

module ozp_alu_fprep (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   wipe,
    input  wire                   enable,      // FPREP is the current operation
    input  wire                   word_valid,
    input  wire [            7:0] word_index,
    input  wire                   word_first,
    input  wire [`OZP_WORD_W-1:0] m_word,
    output wire [           13:0] k,
    output wire [`OZP_WORD_W-1:0] c,
    output wire                   foldok       // c < 2^32 and k >= 2 bitlen(c) + 2
);

  localparam WW = `OZP_WORD_W;
  localparam CNT_W = 8;
  localparam KW = 14;

  function [6:0] bit_length;
    input [WW-1:0] w;
    integer i;
    begin
      bit_length = 7'd0;
      for (i = 0; i < WW; i = i + 1) begin
        if (w[i]) bit_length = i[6:0] + 7'd1;
      end
    end
  endfunction

  // Every bit below the top set bit is set
  function low_ones;
    input [WW-1:0] w;
    begin
      low_ones = ((w >> 1) & ~w) == {WW{1'b0}};
    end
  endfunction

  reg             fpw_valid_reg;
  reg [CNT_W-1:0] fpw_word_reg;
  reg             fpw_nonzero_reg;
  reg             fpw_ones_reg;
  reg             fpw_low_ones_reg;
  reg             fpw_first_ok_reg;  // word 0 under a longer top word
  reg             fpw_first_fits_reg;  // word 0 as the top word
  reg [      6:0] fpw_length_reg;
  reg [   WW-1:0] fp_neg_reg;  // -M[0] mod 2^64
  reg [CNT_W-1:0] fp_top_reg;
  reg [      6:0] fp_top_length_reg;
  reg             fp_prefix_reg;
  reg             fp_fits_reg;
  reg [   KW-1:0] fp_k_reg;
  reg [   WW-1:0] fp_c_reg;
  reg             fp_c_fits_reg;
  reg [      6:0] fp_m_reg;
  reg             foldok_reg;

  // Per word: its bit length and whether it has the shape that 2^k - M < 2^32
  // needs. Over the pass: the top nonzero word, and the run of ones below it.
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      fpw_valid_reg      <= 1'b0;
      fpw_word_reg       <= {CNT_W{1'b0}};
      fpw_nonzero_reg    <= 1'b0;
      fpw_ones_reg       <= 1'b0;
      fpw_low_ones_reg   <= 1'b0;
      fpw_first_ok_reg   <= 1'b0;
      fpw_first_fits_reg <= 1'b0;
      fpw_length_reg     <= 7'd0;
      fp_neg_reg         <= {WW{1'b0}};
    end else begin
      fpw_valid_reg <= word_valid;
      if (word_valid) begin
        fpw_word_reg <= word_index;
        fpw_nonzero_reg <= (m_word != {WW{1'b0}});
        fpw_ones_reg <= (m_word == {WW{1'b1}});
        fpw_low_ones_reg <= low_ones(m_word);
        fpw_first_ok_reg <= (m_word[WW-1:32] == 32'hffff_ffff) && (m_word[31:0] != 32'd0);
        fpw_first_fits_reg <= (m_word[WW-1:32] == 32'd0) || (low_ones(
            {32'd0, m_word[WW-1:32]}
        ) && (m_word[31:0] != 32'd0));
        fpw_length_reg <= bit_length(m_word);
        if (word_first) fp_neg_reg <= ~m_word + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      fp_top_reg        <= {CNT_W{1'b0}};
      fp_top_length_reg <= 7'd0;
      fp_prefix_reg     <= 1'b0;
      fp_fits_reg       <= 1'b0;
    end else if (fpw_valid_reg) begin
      if (fpw_word_reg == {CNT_W{1'b0}}) begin
        fp_top_reg        <= {CNT_W{1'b0}};
        fp_top_length_reg <= fpw_length_reg;
        fp_prefix_reg     <= fpw_first_ok_reg;
        fp_fits_reg       <= fpw_first_fits_reg;
      end else begin
        fp_prefix_reg <= fp_prefix_reg && fpw_ones_reg;
        if (fpw_nonzero_reg) begin
          fp_top_reg        <= fpw_word_reg;
          fp_top_length_reg <= fpw_length_reg;
          fp_fits_reg       <= fp_prefix_reg && fpw_low_ones_reg;
        end
      end
    end
  end

  // k, then c = -M[0] mod 2^min(k, 64), then m and the FOLDOK rule
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      fp_k_reg      <= {KW{1'b0}};
      fp_c_reg      <= {WW{1'b0}};
      fp_c_fits_reg <= 1'b0;
      fp_m_reg      <= 7'd0;
      foldok_reg    <= 1'b0;
    end else if (enable) begin
      fp_k_reg <= {fp_top_reg[KW-7:0], 6'd0} + {{(KW - 7) {1'b0}}, fp_top_length_reg};
      if ((fp_top_reg != {CNT_W{1'b0}}) || fp_top_length_reg[6]) fp_c_reg <= fp_neg_reg;
      else fp_c_reg <= fp_neg_reg & ~({WW{1'b1}} << fp_top_length_reg[5:0]);
      fp_c_fits_reg <= fp_fits_reg;
      fp_m_reg <= bit_length({32'd0, fp_c_reg[31:0]});
      foldok_reg <= fp_c_fits_reg && (fp_c_reg[WW-1:32] == 32'd0)
          && (fp_k_reg >= {{(KW - 8) {1'b0}}, fp_m_reg, 1'b0} + 14'd2);
    end
  end

  assign k      = fp_k_reg;
  assign c      = fp_c_reg;
  assign foldok = foldok_reg;

endmodule
