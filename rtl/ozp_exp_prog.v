// Chain engine: the product sequence of one chain and its window queue.
`include "ozp_defs.vh"

module ozp_exp_prog #(
    parameter POS_W = 12
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [ `OZP_CTX_W-1:0] ctx,
    input wire                   start,      // slot granted, chain begins
    input wire                   active,     // job is issuing its chain
    input wire                   stop,
    input wire [            2:0] kind,
    input wire                   r2n,
    input wire [ `OZP_WIN_W-1:0] window,
    input wire [ `OZP_LEN_W-1:0] len,
    input wire [            3:0] squares,
    input wire [`OZP_BITS_W-1:0] x_bits,
    input wire [`OZP_BITS_W-1:0] y_bits,     // MULTIEXP Y
    input wire [      POS_W-1:0] top_index,
    input wire [      POS_W-1:0] top_pos,

    // CHAIN OPERANDS ({bank, word})
    input wire [`OZP_BANK_AW:0] mod_addr,
    input wire [`OZP_BANK_AW:0] np_addr,
    input wire [`OZP_BANK_AW:0] seed_addr,
    input wire [`OZP_BANK_AW:0] rsq_addr,
    input wire [`OZP_BANK_AW:0] base_addr,
    input wire [`OZP_BANK_AW:0] base_b_addr,
    input wire [`OZP_BANK_AW:0] conv_addr,
    input wire                  conv_base,    // conversion by the value at base_addr, not by 1
    input wire                  table_bank,
    input wire [`OZP_BANK_AW:0] exp_addr,
    input wire [`OZP_BANK_AW:0] exp_b_addr,   // MULTIEXP Y
    input wire [`OZP_BANK_AW:0] prod_a0,
    input wire [`OZP_BANK_AW:0] prod_b0,
    input wire [`OZP_BANK_AW:0] prod_d0,
    input wire [`OZP_BANK_AW:0] prod_a1,
    input wire [`OZP_BANK_AW:0] prod_b1,
    input wire [`OZP_BANK_AW:0] prod_d1,
    input wire                  prod_two,
    input wire                  prod_mid,     // a product with B = PREV after the first
    input wire [`OZP_BANK_AW:0] prod_a_mid,
    input wire [`OZP_BANK_AW:0] prod_d_mid,
    input wire                  prod_plain,
    input wire                  prod_a_one,   // first product's A or B is the value 1
    input wire                  prod_b_one,
    input wire                  joint,        // windows of X and Y together
    input wire                  chain_bad,    // the job's program found its own fault

    // ARRAY COMMANDS
    output wire                   cmd_req,
    output reg  [`OZP_ACMD_W-1:0] cmd_data,
    input  wire                   cmd_taken,
    output wire                   program_end,

    // EXPONENT WINDOWS
    output wire                    win_req,
    output wire [       POS_W-1:0] win_pos,
    output wire [  `OZP_BANK_AW:0] win_base,
    input  wire                    win_taken,
    input  wire                    win_rsp,
    input  wire [`OZP_MAX_WIN-1:0] win_bits,
    input  wire                    win_check,  // parity of win_bits, odd on a reader fault
    output wire                    win_busy
);

  localparam BW = `OZP_BANK_AW;
  localparam SW = `OZP_SADDR_W;
  localparam CW = `OZP_CTX_W;
  localparam [CW-1:0] CTX_MARK = {CW{1'b1}};  // stands for the context number in cmd_image

  // CHAIN PHASES
  localparam CP_START = 5'd0;
  localparam CP_RSQ = 5'd1;
  localparam CP_MM1 = 5'd2;
  localparam CP_MM2 = 5'd3;
  localparam CP_T1 = 5'd4;
  localparam CP_T0 = 5'd5;
  localparam CP_T2 = 5'd6;
  localparam CP_TI = 5'd7;
  localparam CP_FIRST = 5'd8;
  localparam CP_EXP = 5'd9;
  localparam CP_CONV = 5'd10;
  localparam CP_END = 5'd11;
  localparam CP_T0H = 5'd12;
  localparam CP_P0 = 5'd13;
  localparam CP_P1 = 5'd14;
  localparam CP_MA = 5'd15;  // joint table: A R, 1, B R, powers, mixed rows
  localparam CP_M0 = 5'd16;
  localparam CP_MB = 5'd17;
  localparam CP_MA2 = 5'd18;
  localparam CP_MA3 = 5'd19;
  localparam CP_MB2 = 5'd20;
  localparam CP_MB3 = 5'd21;
  localparam CP_MX0 = 5'd22;
  localparam CP_MXI = 5'd23;
  localparam CP_FW = 5'd24;
  localparam CP_PM = 5'd25;

  // WINDOW FETCH STATES
  localparam WF_IDLE = 2'd0;
  localparam WF_REQ = 2'd1;
  localparam WF_FLIGHT = 2'd2;

  // CHAIN KINDS
  localparam [2:0] K_MODEXP = 3'd0;
  localparam [2:0] K_MODMUL = 3'd1;
  localparam [2:0] K_HALF = 3'd2;  // exponent chain on a base already times R
  localparam [2:0] K_RSQ = 3'd3;  // R^2 squarings alone
  localparam [2:0] K_PROD = 3'd4;  // one or two products from the store
  localparam [2:0] K_MULTI = 3'd5;  // two-base exponent chain, window v
  localparam [2:0] K_FOLDW = 3'd6;  // one plain product by the table entry of one window
  localparam [2:0] K_VERIFY = 3'd7;  // K_MODEXP with T0 given and no conversion

  // STORE ADDRESSES
  wire [SW-1:0] a_mod = {CTX_MARK, mod_addr};
  wire [SW-1:0] a_np = {CTX_MARK, np_addr};
  wire [SW-1:0] a_seed = {CTX_MARK, seed_addr};
  wire [SW-1:0] a_rsq = {CTX_MARK, rsq_addr};
  wire [SW-1:0] a_base = {CTX_MARK, base_addr};
  wire [SW-1:0] a_base_b = {CTX_MARK, base_b_addr};
  wire [SW-1:0] a_conv = {CTX_MARK, conv_addr};
  wire [SW-1:0] a_entry0 = {CTX_MARK, table_bank, {BW{1'b0}}};
  wire [SW-1:0] a_entry1 = {CTX_MARK, table_bank, 4'd0, len};
  wire windowed = (kind == K_MODEXP) | (kind == K_HALF) | (kind == K_MULTI) | (kind == K_FOLDW) |
      (kind == K_VERIFY);
  wire multi = joint;
  wire [BW-1:0] len_1 = {4'd0, len};
  wire [BW-1:0] len_2 = {3'd0, len, 1'b0};
  wire [BW-1:0] len_4 = {2'd0, len, 2'b0};
  wire [BW-1:0] row_step = (window == 3'd2) ? len_4 : len_2;  // 2^v L

  // CHAIN PROGRAM STATE
  reg [4:0] phase_reg;
  reg [3:0] rsq_left_reg;
  reg [4:0] entry_reg;
  reg [BW-1:0] entry_word_reg;
  reg [`OZP_WIN_W-1:0] square_left_reg;
  reg [BW-1:0] row_word_reg;  // j 2^v L of the mixed row
  reg [1:0] row_reg;
  reg [1:0] column_reg;
  reg [POS_W-1:0] mult_left_reg;
  reg top_zero_reg;  // top_index is zero, held from the start of the chain
  reg mult_one_reg;  // mult_left_reg is one

  // WINDOW FETCH AND QUEUE STATE
  reg [1:0] fetch_state_reg;
  reg [POS_W:0] fetch_left_reg;
  reg fetch_none_reg;  // fetch_left_reg is zero
  reg [POS_W-1:0] fetch_pos_reg;
  reg fetch_y_reg;  // MULTIEXP: X window held, Y window next
  reg [1:0] x_part_reg;
  reg [1:0] queue_count_reg;
  reg [BW:0] queue0_reg;  // {bank, word} of a table entry
  reg [BW:0] queue1_reg;
  reg [BW:0] queue0_copy_reg;
  reg [BW:0] queue1_copy_reg;
  reg x_part_parity_reg;

  // PROGRAM CHECKS
  reg window_bad_reg;
  reg chain_bad_reg;
  reg [`OZP_WIN_W-1:0] square_count_reg;  // squarings since the last multiply
  reg [3:0] rsq_count_reg;
  wire starved;
  wire conv_left;
  wire head_bad;
  wire mark;
  wire square_sum_bad;
  wire rsq_sum_bad;

  reg [`OZP_MAX_WIN-1:0] window_mask;
  reg [`OZP_MAX_WIN-1:0] window_value;
  reg [`OZP_MAX_WIN-1:0] masked_bits;
  reg [BW:0] entry_addr;
  reg [`OZP_ACMD_W-1:0] cmd_image;
  reg [CW-1:0] ctx_copy_reg;
  reg [SW-1:0] a_field;
  reg [SW-1:0] b_field;
  reg [SW-1:0] dst_field;
  wire [SW-1:0] ctx_fill;
  reg ctx_odd;
  reg [1:0] a_src;
  reg [1:0] b_src;
  reg [SW-1:0] a_addr;
  reg [SW-1:0] b_addr;
  reg [SW-1:0] dst_addr;
  reg dst_en;
  reg last;
  reg plain;
  reg [4:0] after_rsq;
  reg [4:0] after_table;
  reg fence;
  reg needs_window;
  wire cmd_fire;
  wire queue_pop;
  wire queue_push;
  wire [`OZP_BITS_W:0] fetch_room;
  wire [SW-1:0] head_addr;

  // WINDOW FETCH
  // Bits at or above X_BITS are masked here, so the top window of a short
  // exponent reads zero whatever the string holds above its stated length.
  // The shorter MULTIEXP exponent has windows wholly above its length, where
  // the difference goes negative and every bit reads as zero.
  assign fetch_room = {1'b0, fetch_y_reg ? y_bits : x_bits} - {2'b0, fetch_pos_reg};
  assign win_req    = (fetch_state_reg == WF_REQ) & ~stop;
  assign win_pos    = fetch_pos_reg;
  assign win_base   = fetch_y_reg ? exp_b_addr : exp_addr;

  always @(*) begin
    window_mask = 5'b00000;
    if (!fetch_room[`OZP_BITS_W]) begin
      if ((window > 3'd0) && (fetch_room > 14'd0)) window_mask[0] = 1'b1;
      if ((window > 3'd1) && (fetch_room > 14'd1)) window_mask[1] = 1'b1;
      if ((window > 3'd2) && (fetch_room > 14'd2)) window_mask[2] = 1'b1;
      if ((window > 3'd3) && (fetch_room > 14'd3)) window_mask[3] = 1'b1;
      if ((window > 3'd4) && (fetch_room > 14'd4)) window_mask[4] = 1'b1;
    end
    masked_bits = win_bits & window_mask;

    // joint entry x + 2^v y
    if (!multi) begin
      window_value = masked_bits;
    end else if (window == 3'd2) begin
      window_value = {1'b0, masked_bits[1:0], x_part_reg};
    end else begin
      window_value = {3'd0, masked_bits[0], x_part_reg[0]};
    end

    // entry i at word i L of the table bank
    entry_addr = {
      table_bank,
      ({BW{window_value[0]}} & {4'd0, len}) +
                  ({BW{window_value[1]}} & {3'd0, len, 1'b0}) +
                  ({BW{window_value[2]}} & {2'd0, len, 2'b0}) +
                  ({BW{window_value[3]}} & {1'd0, len, 3'b0}) +
                  ({BW{window_value[4]}} & {len, 4'b0})
    };
  end

  assign queue_push = win_rsp & ~(multi & ~fetch_y_reg);
  assign head_addr  = {CTX_MARK, queue0_reg};

  // CHAIN COMMANDS
  always @(*) begin
    a_src        = `OZP_ASRC_RESULT;
    b_src        = `OZP_BSRC_PREV;
    a_addr       = {SW{1'b0}};
    b_addr       = {SW{1'b0}};
    dst_addr     = {SW{1'b0}};
    dst_en       = 1'b0;
    plain        = 1'b0;
    last         = 1'b0;
    fence        = 1'b0;
    needs_window = 1'b0;
    case (phase_reg)
      CP_RSQ: begin
        if (rsq_left_reg == squares) begin
          a_src  = `OZP_ASRC_STORE;
          b_src  = `OZP_BSRC_STAGE;
          a_addr = a_seed;
          b_addr = a_seed;
        end
        dst_en   = (rsq_left_reg == 4'd1);
        dst_addr = a_rsq;
        last     = (rsq_left_reg == 4'd1) & (kind == K_RSQ);
      end
      CP_MM1: begin
        a_src  = `OZP_ASRC_STORE;
        b_src  = `OZP_BSRC_STAGE;
        a_addr = a_base;
        b_addr = a_base_b;
      end
      CP_MM2: begin
        a_src    = `OZP_ASRC_STORE;
        a_addr   = a_rsq;
        dst_en   = 1'b1;
        dst_addr = a_conv;
        last     = 1'b1;
        fence    = ~r2n;
      end
      CP_T1: begin
        a_src    = `OZP_ASRC_STORE;
        b_src    = `OZP_BSRC_STAGE;
        a_addr   = a_rsq;
        b_addr   = a_base;
        dst_en   = 1'b1;
        dst_addr = a_entry1;
        fence    = ~r2n;
      end
      CP_T0: begin
        a_src    = `OZP_ASRC_KEEP;
        b_src    = `OZP_BSRC_ONE;
        dst_en   = 1'b1;
        dst_addr = a_entry0;
      end
      CP_T0H: begin
        a_src    = `OZP_ASRC_STORE;
        b_src    = `OZP_BSRC_ONE;
        a_addr   = a_rsq;
        dst_en   = 1'b1;
        dst_addr = a_entry0;
      end
      CP_T2: begin
        a_src    = `OZP_ASRC_STORE;
        b_src    = `OZP_BSRC_STAGE;
        a_addr   = a_entry1;
        b_addr   = a_entry1;
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, table_bank, entry_word_reg};
        fence    = 1'b1;
      end
      CP_TI: begin
        a_src    = `OZP_ASRC_KEEP;
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, table_bank, entry_word_reg};
      end
      CP_FIRST: begin
        a_src        = `OZP_ASRC_STORE;
        b_src        = `OZP_BSRC_STAGE;
        a_addr       = head_addr;
        b_addr       = head_addr;
        fence        = 1'b1;
        needs_window = 1'b1;
      end
      CP_EXP: begin
        // No fence on the table reads here. A slot loads its stages in command
        // order, so they follow the fenced first product and see every entry.
        if (square_left_reg == 3'd0) begin
          a_src        = `OZP_ASRC_STORE;
          a_addr       = head_addr;
          needs_window = 1'b1;
        end

        // the CRT verification keeps its last product in the Montgomery domain
        if ((kind == K_VERIFY) && (square_left_reg == 3'd0) && mult_one_reg) begin
          dst_en   = 1'b1;
          dst_addr = a_conv;
          last     = 1'b1;
        end
      end
      CP_CONV: begin
        // from the B stage when X has a single window
        a_src    = conv_base ? `OZP_ASRC_STORE : `OZP_ASRC_ONE;
        a_addr   = a_base;
        dst_en   = 1'b1;
        dst_addr = a_conv;
        last     = 1'b1;
        if (top_zero_reg) begin
          b_src        = `OZP_BSRC_STAGE;
          b_addr       = head_addr;
          fence        = 1'b1;
          needs_window = 1'b1;
        end
      end
      CP_MA: begin
        a_src    = `OZP_ASRC_STORE;
        b_src    = `OZP_BSRC_STAGE;
        a_addr   = a_rsq;
        b_addr   = a_base;
        dst_en   = 1'b1;
        dst_addr = a_entry1;
        fence    = ~r2n;
      end
      CP_M0: begin
        a_src    = `OZP_ASRC_KEEP;
        b_src    = `OZP_BSRC_ONE;
        dst_en   = 1'b1;
        dst_addr = a_entry0;
      end
      CP_MB: begin
        a_src    = `OZP_ASRC_KEEP;
        b_src    = `OZP_BSRC_STAGE;
        b_addr   = a_base_b;
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, table_bank, row_step};
      end
      CP_MA2, CP_MB2: begin
        a_src = `OZP_ASRC_STORE;
        b_src = `OZP_BSRC_STAGE;
        a_addr = (phase_reg == CP_MA2) ? a_entry1 : {CTX_MARK, table_bank, len_4};
        b_addr = a_addr;
        dst_en = 1'b1;
        dst_addr = (phase_reg == CP_MA2) ? {CTX_MARK, table_bank, len_2} :
            {CTX_MARK, table_bank, len_4 + len_4};
        fence = 1'b1;
      end
      CP_MA3, CP_MB3: begin
        a_src = `OZP_ASRC_KEEP;
        dst_en = 1'b1;
        dst_addr = (phase_reg == CP_MA3) ? {CTX_MARK, table_bank, len_2 + len_1} :
            {CTX_MARK, table_bank, len_4 + len_4 + len_4};
      end
      CP_MX0: begin
        a_src    = `OZP_ASRC_STORE;
        b_src    = `OZP_BSRC_STAGE;
        a_addr   = a_entry1;
        b_addr   = {CTX_MARK, table_bank, row_word_reg};
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, table_bank, row_word_reg + len_1};
        fence    = 1'b1;
      end
      CP_MXI: begin
        a_src    = `OZP_ASRC_KEEP;
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, table_bank, entry_word_reg};
      end
      CP_P0: begin
        a_src    = prod_a_one ? `OZP_ASRC_ONE : `OZP_ASRC_STORE;
        b_src    = prod_b_one ? `OZP_BSRC_ONE : `OZP_BSRC_STAGE;
        a_addr   = {CTX_MARK, prod_a0};
        b_addr   = {CTX_MARK, prod_b0};
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, prod_d0};
        plain    = prod_plain;
        last     = ~prod_two & ~prod_mid;
      end
      CP_PM: begin
        a_src    = `OZP_ASRC_STORE;
        a_addr   = {CTX_MARK, prod_a_mid};
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, prod_d_mid};
        plain    = prod_plain;
        last     = ~prod_two;
      end
      CP_FW: begin
        a_src        = `OZP_ASRC_STORE;
        b_src        = prod_b_one ? `OZP_BSRC_ONE : `OZP_BSRC_STAGE;
        a_addr       = head_addr;
        b_addr       = {CTX_MARK, prod_b0};
        dst_en       = 1'b1;
        dst_addr     = {CTX_MARK, prod_d0};
        plain        = 1'b1;
        last         = 1'b1;
        needs_window = 1'b1;
      end
      CP_P1: begin
        a_src    = `OZP_ASRC_STORE;
        b_src    = `OZP_BSRC_STAGE;
        a_addr   = {CTX_MARK, prod_a1};
        b_addr   = {CTX_MARK, prod_b1};
        dst_en   = 1'b1;
        dst_addr = {CTX_MARK, prod_d1};
        plain    = prod_plain;
        last     = 1'b1;
      end
      default: begin
        a_src = `OZP_ASRC_RESULT;
      end
    endcase

    cmd_image = {`OZP_ACMD_W{1'b0}};
    if (phase_reg == CP_START) begin
      cmd_image[`OZP_AC_CTX]     = CTX_MARK;
      cmd_image[`OZP_AC_MODADDR] = a_mod;
      cmd_image[`OZP_AC_NPADDR]  = a_np;
      cmd_image[`OZP_AC_LEN]     = len;
    end else begin
      cmd_image[`OZP_AC_TYPE]    = 1'b1;
      cmd_image[`OZP_AC_ASRC]    = a_src;
      cmd_image[`OZP_AC_BSRC]    = b_src;
      cmd_image[`OZP_AC_AADDR]   = a_addr;
      cmd_image[`OZP_AC_BADDR]   = b_addr;
      cmd_image[`OZP_AC_DSTADDR] = dst_addr;
      cmd_image[`OZP_AC_DSTEN]   = dst_en;
      cmd_image[`OZP_AC_PLAIN]   = plain;
      cmd_image[`OZP_AC_LAST]    = last;
      cmd_image[`OZP_AC_FENCE]   = fence;
      cmd_image[`OZP_AC_CHECK]   = ^cmd_image[`OZP_AC_CHECK-1:0] ^ mark;
    end
  end

  // CONTEXT NUMBER
  // The command is built with ones in the context bits of every address it
  // carries, and those bits cancel in its parity. The ctx port fills them in,
  // and the parity takes the context number's share from a registered copy,
  // so that the port has no path through the parity tree to cmd_data. The copy
  // is reloaded every cycle, and a flip of it can only mark a good command.
  assign ctx_fill = {ctx, {(SW - CW) {1'b1}}};

  always @(posedge clk) begin
    ctx_copy_reg <= ctx;
  end

  always @(*) begin
    cmd_data  = cmd_image;
    a_field   = cmd_image[`OZP_AC_AADDR];
    b_field   = cmd_image[`OZP_AC_BADDR];
    dst_field = cmd_image[`OZP_AC_DSTADDR];
    ctx_odd   = a_field[SW-1] ^ b_field[SW-1] ^ dst_field[SW-1];
    if (cmd_image[`OZP_AC_TYPE]) begin
      cmd_data[`OZP_AC_AADDR]   = a_field & ctx_fill;
      cmd_data[`OZP_AC_BADDR]   = b_field & ctx_fill;
      cmd_data[`OZP_AC_DSTADDR] = dst_field & ctx_fill;
      cmd_data[`OZP_AC_CHECK]   = cmd_image[`OZP_AC_CHECK] ^ (ctx_odd & (^ctx_copy_reg));
    end else begin
      cmd_data[`OZP_AC_CTX]     = ctx;
      cmd_data[`OZP_AC_MODADDR] = cmd_image[`OZP_AC_MODADDR] & ctx_fill;
      cmd_data[`OZP_AC_NPADDR]  = cmd_image[`OZP_AC_NPADDR] & ctx_fill;
    end
  end

  assign cmd_req   = active & (phase_reg != CP_END) & ~stop &
      (~needs_window | (queue_count_reg != 2'd0) | starved);
  assign cmd_fire = cmd_req & cmd_taken;
  assign queue_pop = cmd_fire & needs_window & (queue_count_reg != 2'd0);

  // COMMAND CHECKS
  // A command goes out with odd parity when the chain is known to be wrong,
  // and the slot reports it as a RESIDUE detection. A window command that
  // finds the queue empty with no window left to fetch is sent at once,
  // marked, because waiting would leave the fault to the watchdog.
  assign starved = needs_window & (queue_count_reg == 2'd0) &
      fetch_none_reg & (fetch_state_reg == WF_IDLE);
  assign conv_left = (phase_reg == CP_CONV) &
      ((queue_count_reg != {1'b0, needs_window}) | ~fetch_none_reg |
       (fetch_state_reg != WF_IDLE));
  assign head_bad = needs_window & (queue0_reg != queue0_copy_reg);
  assign mark = window_bad_reg | chain_bad_reg | chain_bad | starved | conv_left | head_bad;

  // The squaring counters are each paired with an up-counter, and the pair
  // must add up to the window (w squarings per multiply, the first product
  // counting as one) or to the R^2 squaring count. Once a command is marked,
  // every later one of the chain is.
  assign square_sum_bad = (phase_reg == CP_EXP) &&
      ({1'b0, square_left_reg} + {1'b0, square_count_reg} != {1'b0, window});
  assign rsq_sum_bad = (phase_reg == CP_RSQ) &&
      ({1'b0, rsq_left_reg} + {1'b0, rsq_count_reg} != {1'b0, squares});

  always @(posedge clk) begin
    if (!rst_n || start) begin
      square_count_reg <= {`OZP_WIN_W{1'b0}};
      rsq_count_reg    <= 4'd0;
      chain_bad_reg    <= 1'b0;
    end else begin
      if (cmd_fire && (phase_reg == CP_FIRST)) begin
        square_count_reg <= {{(`OZP_WIN_W - 1) {1'b0}}, 1'b1};
      end else if (cmd_fire && (phase_reg == CP_EXP)) begin
        square_count_reg <= needs_window ? {`OZP_WIN_W{1'b0}} : square_count_reg + 1'b1;
      end
      if (cmd_fire && (phase_reg == CP_RSQ)) begin
        rsq_count_reg <= rsq_count_reg + 1'b1;
      end
      if ((cmd_fire && mark) || square_sum_bad || rsq_sum_bad) begin
        chain_bad_reg <= 1'b1;
      end
    end
  end

  // first product after the R^2 squarings or the start
  always @(*) begin
    case (kind)
      K_MODEXP: after_rsq = CP_T1;
      K_VERIFY: after_rsq = CP_T1;
      K_MODMUL: after_rsq = CP_MM1;
      K_HALF:   after_rsq = CP_T0H;
      K_PROD:   after_rsq = CP_P0;
      K_MULTI:  after_rsq = CP_MA;
      K_FOLDW:  after_rsq = CP_FW;
      default:  after_rsq = CP_END;
    endcase
    after_table = top_zero_reg ? CP_CONV : CP_FIRST;
  end

  // CHAIN PROGRAM
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg       <= CP_START;
      rsq_left_reg    <= 4'd0;
      entry_reg       <= 5'd0;
      entry_word_reg  <= {BW{1'b0}};
      square_left_reg <= 3'd0;
      mult_left_reg   <= {POS_W{1'b0}};
      top_zero_reg    <= 1'b0;
      mult_one_reg    <= 1'b0;
      row_word_reg    <= {BW{1'b0}};
      row_reg         <= 2'd1;
      column_reg      <= 2'd2;
    end else if (start) begin
      row_word_reg   <= (window == 3'd2) ? len_4 : len_2;
      row_reg        <= 2'd1;
      phase_reg      <= CP_START;
      rsq_left_reg   <= squares;
      entry_reg      <= 5'd2;
      entry_word_reg <= {3'd0, len, 1'b0};
      mult_left_reg  <= top_index;
      top_zero_reg   <= (top_index == {POS_W{1'b0}});
      mult_one_reg   <= (top_index == {{(POS_W - 1) {1'b0}}, 1'b1});
    end else if (cmd_fire) begin
      case (phase_reg)
        CP_START: begin
          if (!r2n || (kind == K_RSQ)) begin
            phase_reg <= CP_RSQ;
          end else begin
            phase_reg <= after_rsq;
          end
        end
        CP_RSQ: begin
          rsq_left_reg <= rsq_left_reg - 1'b1;
          if (rsq_left_reg == 4'd1) begin
            phase_reg <= after_rsq;
          end
        end
        CP_MM1: phase_reg <= CP_MM2;
        CP_MM2: phase_reg <= CP_END;
        CP_T1:  phase_reg <= (kind == K_VERIFY) ? CP_T2 : CP_T0;
        CP_T0, CP_T0H: begin
          phase_reg <= (window != 3'd1) ? CP_T2 : after_table;
        end
        CP_T2, CP_TI: begin
          entry_reg <= entry_reg + 1'b1;
          entry_word_reg <= entry_word_reg + {4'd0, len};
          if ({1'b0, entry_reg} == (6'd1 << window) - 6'd1) begin
            phase_reg <= after_table;
          end else begin
            phase_reg <= CP_TI;
          end
        end
        CP_FIRST: begin
          square_left_reg <= window - 1'b1;
          phase_reg       <= CP_EXP;
        end
        CP_EXP: begin
          if (square_left_reg != 3'd0) begin
            square_left_reg <= square_left_reg - 1'b1;
          end else begin
            square_left_reg <= window;
            mult_left_reg   <= mult_left_reg - 1'b1;
            mult_one_reg    <= (mult_left_reg == {{(POS_W - 2) {1'b0}}, 2'd2});
            if (mult_left_reg == {{(POS_W - 1) {1'b0}}, 1'b1}) begin
              phase_reg <= (kind == K_VERIFY) ? CP_END : CP_CONV;
            end
          end
        end
        CP_P0: begin
          phase_reg <= prod_mid ? CP_PM : prod_two ? CP_P1 : CP_END;
        end
        CP_PM: begin
          phase_reg <= prod_two ? CP_P1 : CP_END;
        end
        CP_MA:  phase_reg <= CP_M0;
        CP_M0:  phase_reg <= CP_MB;
        CP_MB:  phase_reg <= (window == 3'd2) ? CP_MA2 : CP_MX0;
        CP_MA2: phase_reg <= CP_MA3;
        CP_MA3: phase_reg <= CP_MB2;
        CP_MB2: phase_reg <= CP_MB3;
        CP_MB3: phase_reg <= CP_MX0;
        CP_MX0: begin
          entry_word_reg <= row_word_reg + len_2;
          column_reg     <= 2'd2;
          phase_reg      <= (window == 3'd2) ? CP_MXI : after_table;
        end
        CP_MXI: begin
          entry_word_reg <= entry_word_reg + len_1;
          column_reg     <= column_reg + 1'b1;
          if (column_reg == 2'd3) begin
            row_reg      <= row_reg + 1'b1;
            row_word_reg <= row_word_reg + row_step;
            phase_reg    <= (row_reg == 2'd3) ? after_table : CP_MX0;
          end
        end
        default: begin
          phase_reg <= CP_END;
        end
      endcase
    end
  end

  // WINDOW FETCH AND QUEUE
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg   <= WF_IDLE;
      fetch_left_reg    <= {(POS_W + 1) {1'b0}};
      fetch_none_reg    <= 1'b1;
      fetch_pos_reg     <= {POS_W{1'b0}};
      fetch_y_reg       <= 1'b0;
      x_part_reg        <= 2'd0;
      queue_count_reg   <= 2'd0;
      queue0_reg        <= {(BW + 1) {1'b0}};
      queue1_reg        <= {(BW + 1) {1'b0}};
      queue0_copy_reg   <= {(BW + 1) {1'b0}};
      queue1_copy_reg   <= {(BW + 1) {1'b0}};
      x_part_parity_reg <= 1'b0;
      window_bad_reg    <= 1'b0;
    end else begin
      if (start) begin
        fetch_y_reg       <= 1'b0;
        x_part_reg        <= 2'd0;
        x_part_parity_reg <= 1'b0;
        window_bad_reg    <= 1'b0;
        fetch_left_reg    <= windowed ? {1'b0, top_index} + 1'b1 : {(POS_W + 1) {1'b0}};
        fetch_none_reg    <= ~windowed;
        fetch_pos_reg     <= top_pos;
        queue_count_reg   <= 2'd0;
      end else begin
        case (fetch_state_reg)
          WF_IDLE: begin
            if (active && (fetch_left_reg != {(POS_W + 1) {1'b0}}) &&
                (queue_count_reg != 2'd2)) begin
              fetch_state_reg <= WF_REQ;
            end
          end
          WF_REQ: begin
            if (win_req && win_taken) begin
              fetch_state_reg <= WF_FLIGHT;
            end
          end
          default: begin
            if (win_rsp && multi && !fetch_y_reg) begin
              // the Y window at the same position follows at once
              x_part_reg        <= masked_bits[1:0];
              x_part_parity_reg <= ^masked_bits[1:0];
              fetch_y_reg       <= 1'b1;
              fetch_state_reg   <= WF_REQ;
            end else if (win_rsp) begin
              fetch_y_reg     <= 1'b0;
              fetch_state_reg <= WF_IDLE;
              fetch_left_reg  <= fetch_left_reg - 1'b1;
              fetch_none_reg  <= (fetch_left_reg == {{POS_W{1'b0}}, 1'b1});
              fetch_pos_reg   <= fetch_pos_reg - {{(POS_W - `OZP_WIN_W) {1'b0}}, window};
            end
          end
        endcase

        // Every answer carries the parity of its bits, and the held X part of
        // a joint window keeps its own.
        if (win_rsp && ((^win_bits != win_check) ||
                        (multi && fetch_y_reg && (^x_part_reg != x_part_parity_reg)))) begin
          window_bad_reg <= 1'b1;
        end

        // Table address queue, where a push meets a pop only with one entry
        // held. Each entry has a copy, compared when the entry is used.
        if (queue_push && queue_pop) begin
          queue0_reg      <= entry_addr;
          queue0_copy_reg <= entry_addr;
        end else if (queue_push) begin
          if (queue_count_reg == 2'd0) begin
            queue0_reg      <= entry_addr;
            queue0_copy_reg <= entry_addr;
          end else begin
            queue1_reg      <= entry_addr;
            queue1_copy_reg <= entry_addr;
          end
          queue_count_reg <= queue_count_reg + 1'b1;
        end else if (queue_pop) begin
          queue0_reg      <= queue1_reg;
          queue0_copy_reg <= queue1_copy_reg;
          queue_count_reg <= queue_count_reg - 1'b1;
        end
      end

      // a stopped context drops its pending fetch, the reader answers one in flight
      if (stop && (fetch_state_reg == WF_REQ)) begin
        fetch_state_reg <= WF_IDLE;
      end
    end
  end

  assign program_end = (phase_reg == CP_END);
  assign win_busy    = (fetch_state_reg == WF_FLIGHT);

endmodule
