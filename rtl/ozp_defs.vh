// Shared widths, limits, opcodes, codes and field positions of Ouzel-PKA.
`ifndef OZP_DEFS_VH
`define OZP_DEFS_VH

// SIZES AND LIMITS
`define OZP_WORD_W        64
`define OZP_NUM_CTX       4
`define OZP_CTX_W         2
`define OZP_NUM_RING      8
`define OZP_RING_W        3
`define OZP_NUM_SLOT      2
`define OZP_MAX_S         64        // modulus words
`define OZP_MAX_SM        65        // Montgomery length s + 1
`define OZP_MAX_HALF      32        // CRT half words
`define OZP_LEN_W         7         // word counts 0..127
`define OZP_MAX_BITS      4096      // exponent bits
`define OZP_BITS_W        13        // bit counts 0..4096
`define OZP_MAX_WIN       5
`define OZP_WIN_W         3
`define OZP_PLAIN_WORDS   130       // plain product of 2 * s_m words
`define OZP_PTR_W         12        // ring index 0..4095
`define OZP_LOG2_W        4         // ring size exponent 1..12
`define OZP_CYC_W         32

// OPERAND STORE ADDRESSING
// A store address is {context, bank, word}.
`define OZP_BANK_WORDS    2048
`define OZP_BANK_AW       11
`define OZP_SADDR_W       14
`define OZP_ECC_W         8
`define OZP_CODE_W        72
`define OZP_STORE_LAT     3         // read data cycles after acceptance
`define OZP_NUM_SPORT     5
`define OZP_SP_DMA        0
`define OZP_SP_SEQ        1
`define OZP_SP_ALU        2
`define OZP_SP_SLOT0      3
`define OZP_SP_SLOT1      4

// Region offsets inside a bank, in words
`define OZP_RG_TABLE      11'h000   // window table, entry i at i * s_m
`define OZP_RG_NPRIME     11'h420   // n' of the bank's modulus
`define OZP_RG_MISC       11'h421   // scratch words up to 11'h47f
`define OZP_RG_MOD        11'h480   // N, p or q
`define OZP_RG_EXP        11'h500   // X, dp or dq
`define OZP_RG_RSQ        11'h580   // R^2 mod the bank's modulus
`define OZP_RG_BASE       11'h600   // A, or c reduced for CRT
`define OZP_RG_TMP0       11'h680   // R*2^t, B operand, scratch
`define OZP_RG_TMP1       11'h700   // result before final subtraction
`define OZP_RG_TMP2       11'h780   // result, Y exponent, scratch
`define OZP_TABLE_HALF    16        // MODEXP entries per bank

// AXI
`define OZP_AXI_AW        64
`define OZP_AXI_DW        128
`define OZP_AXI_SW        16
`define OZP_AXI_IDW       4
`define OZP_AXIL_AW       12
`define OZP_AXIL_DW       32
`define OZP_AXI_MAX_BEATS 16

// OPCODES
`define OZP_OP_MODEXP     8'h01
`define OZP_OP_CRT        8'h02
`define OZP_OP_MULTIEXP   8'h03
`define OZP_OP_MODMUL     8'h04

// DESCRIPTOR FLAGS
`define OZP_FLAG_FOLD     0
`define OZP_FLAG_R2N      1
`define OZP_FLAG_R2P      2
`define OZP_FLAG_R2Q      3
`define OZP_FLAG_MASK     8'h0f

// STATUS CODES
`define OZP_ST_OK             8'd0
`define OZP_ST_BAD_OPCODE     8'd1
`define OZP_ST_BAD_SIZE       8'd2
`define OZP_ST_EVEN_MODULUS   8'd3
`define OZP_ST_ZERO_EXPONENT  8'd4
`define OZP_ST_BASE_RANGE     8'd5
`define OZP_ST_FOLD_FORM      8'd6
`define OZP_ST_BUS_ERROR      8'd7
`define OZP_ST_FAULT_RESIDUE  8'd8
`define OZP_ST_FAULT_RANGE    8'd9
`define OZP_ST_FAULT_VERIFY   8'd10
`define OZP_ST_FAULT_ECC      8'd11
`define OZP_ST_FAULT_WATCHDOG 8'd12
`define OZP_ST_ABORTED        8'd13

// DESCRIPTOR FIELDS (bit positions in the 1024-bit little-endian image)
`define OZP_D_OPCODE      7:0
`define OZP_D_FLAGS       15:8
`define OZP_D_WINDOW      23:16
`define OZP_D_RSVD0       31:24
`define OZP_D_TAG         63:32
`define OZP_D_NWORDS      79:64
`define OZP_D_PWORDS      95:80
`define OZP_D_QWORDS      111:96
`define OZP_D_RSVD1       127:112
`define OZP_D_XBITS       143:128
`define OZP_D_YBITS       159:144
`define OZP_D_EBITS       175:160
`define OZP_D_RSVD2       191:176
`define OZP_D_PTR_RES     255:192
`define OZP_D_PTR_N       319:256
`define OZP_D_PTR_A       383:320
`define OZP_D_PTR_B       447:384
`define OZP_D_PTR_X       511:448
`define OZP_D_PTR_Y       575:512
`define OZP_D_PTR_P       639:576
`define OZP_D_PTR_Q       703:640
`define OZP_D_PTR_QINV    767:704
`define OZP_D_PTR_E       831:768
`define OZP_D_PTR_R2N     895:832
`define OZP_D_PTR_R2P     959:896
`define OZP_D_PTR_R2Q     1023:960
`define OZP_DESC_W        1024
`define OZP_DESC_BYTES    128
`define OZP_CPL_BYTES     16

// COMPLETION RECORD FIELDS (bit positions in the 128-bit image)
`define OZP_C_TAG         31:0
`define OZP_C_INDEX       47:32
`define OZP_C_STATUS      55:48
`define OZP_C_FLAGS       63:56
`define OZP_C_CYCLES      95:64
`define OZP_C_RSVD        127:96
`define OZP_CF_RETRIED    0

// ARRAY COMMAND (one slot)
`define OZP_ACMD_W        52
`define OZP_AC_TYPE       0         // 0 start of chain, 1 product
// start of chain
`define OZP_AC_CTX        2:1
`define OZP_AC_MODADDR    16:3
`define OZP_AC_NPADDR     30:17
`define OZP_AC_LEN        37:31
// product
`define OZP_AC_ASRC       2:1
`define OZP_AC_BSRC       4:3
`define OZP_AC_AADDR      18:5
`define OZP_AC_BADDR      32:19
`define OZP_AC_DSTADDR    46:33
`define OZP_AC_DSTEN      47
`define OZP_AC_PLAIN      48
`define OZP_AC_LAST       49
`define OZP_AC_FENCE      50
`define OZP_AC_RSVD       51
`define OZP_AC_CHECK      51        // product: even parity of the command, odd marks an error

`define OZP_ASRC_STORE    2'd0      // A stage loaded from a_addr
`define OZP_ASRC_KEEP     2'd1      // A stage of the previous product
`define OZP_ASRC_RESULT   2'd2      // previous result (squaring)
`define OZP_ASRC_ONE      2'd3
`define OZP_BSRC_STAGE    2'd0      // B stage loaded from b_addr
`define OZP_BSRC_PREV     2'd1      // previous result, chained
`define OZP_BSRC_ONE      2'd2

// ARRAY DETECTION CODES
`define OZP_DET_NONE      2'd0
`define OZP_DET_RESIDUE   2'd1
`define OZP_DET_RANGE     2'd2
`define OZP_DET_LENGTH    2'd3      // row count mismatch at product end

// AUXILIARY ALU OPERATIONS
`define OZP_ALU_OP_W      4
`define OZP_ALU_CHECK     4'd0      // flags of X[len]
`define OZP_ALU_CMP       4'd1      // X[len] < M[len]
`define OZP_ALU_NPRIME    4'd2      // dst = -M[0]^-1 mod 2^64
`define OZP_ALU_RDBL      4'd3      // dst = 2^(64(len-2)+arg) mod M
`define OZP_ALU_FINSUB    4'd4      // dst = X >= M ? X - M : X
`define OZP_ALU_MODADD    4'd5      // dst = X + Y mod M
`define OZP_ALU_MODSUB    4'd6      // dst = X - Y mod M
`define OZP_ALU_COPY      4'd7      // dst = X
`define OZP_ALU_FOLD      4'd8      // dst = X[2len] folded mod M = 2^k - c
`define OZP_ALU_RADD      4'd9      // dst = X + Y mod' 2M, X and Y below 2M
`define OZP_ALU_FPREP     4'd10     // dst[0] = 2^k - M, dst[1] = k
`define OZP_ALU_ARG_W     8

// ALU response flags
`define OZP_AF_ZERO       0         // X == 0
`define OZP_AF_ODD        1         // X[0] set
`define OZP_AF_TOPNZ      2         // X[len-1] != 0
`define OZP_AF_SMALL      3         // X < 3
`define OZP_AF_LT         4         // X < M
`define OZP_AF_EQ         5         // X == M
`define OZP_AF_FOLDOK     6         // FPREP: c < 2^32 and k >= 2 bitlen(c) + 2
`define OZP_AF_W          8

// DMA STORE RESPONSE
`define OZP_RES_W         16        // residues mod 2^16 - 1
`define OZP_DST_OK        2'd0
`define OZP_DST_BUS       2'd1
`define OZP_DST_ECC       2'd2
`define OZP_DST_DROP      2'd3      // context stopped before the first AW

// REGISTER OFFSETS
`define OZP_R_ID          12'h000
`define OZP_R_CONFIG      12'h004
`define OZP_R_CTRL        12'h008
`define OZP_R_STATUS      12'h00c
`define OZP_R_INT_STATUS  12'h010
`define OZP_R_INT_ENABLE  12'h014
`define OZP_R_WD_ALLOW    12'h018
`define OZP_R_VERSION     12'h01c
`define OZP_R_CYCLE_LO    12'h020
`define OZP_R_CYCLE_HI    12'h024
`define OZP_R_BUSY_LO     12'h028
`define OZP_R_BUSY_HI     12'h02c
`define OZP_R_CNT_ECC_COR 12'h030
`define OZP_R_CNT_ECC_UNC 12'h034
`define OZP_R_CNT_RESIDUE 12'h038
`define OZP_R_CNT_RANGE   12'h03c
`define OZP_R_CNT_VERIFY  12'h040
`define OZP_R_CNT_WDOG    12'h044
`define OZP_R_CNT_RETRY   12'h048
`define OZP_R_RING_BASE   12'h100
`define OZP_R_RING_STRIDE 12'h040
`define OZP_RR_SQ_BASE_LO 6'h00
`define OZP_RR_SQ_BASE_HI 6'h04
`define OZP_RR_CQ_BASE_LO 6'h08
`define OZP_RR_CQ_BASE_HI 6'h0c
`define OZP_RR_SIZE       6'h10
`define OZP_RR_CTRL       6'h14
`define OZP_RR_CMD        6'h18
`define OZP_RR_STATUS     6'h1c
`define OZP_RR_SQ_TAIL    6'h20
`define OZP_RR_SQ_HEAD    6'h24
`define OZP_RR_CQ_HEAD    6'h28
`define OZP_RR_CQ_TAIL    6'h2c

`define OZP_ID_VALUE      32'h4f5a_5031
`define OZP_WD_ALLOW_RST  32'd256
`define OZP_QUIET_MIN     32'd1024  // least quiet limit of the watchdog pause

`endif
