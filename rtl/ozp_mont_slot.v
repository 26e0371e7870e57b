// Montgomery array chain slot: commands, operand stages, row issue, results and store writes.
`include "ozp_defs.vh"

module ozp_mont_slot #(
    parameter NUM_PE = 8,
    parameter PE_W   = 3,
    parameter PRM_W  = 75
) (
    input wire clk,
    input wire rst_n,

    // COMMANDS
    input  wire                   cmd_valid,
    output wire                   cmd_ready,
    input  wire [`OZP_ACMD_W-1:0] cmd_data,
    output wire                   chain_done,
    output wire                   slot_free,
    input  wire                   flush,
    output wire                   det_valid,
    output wire [            1:0] det_code,
    output wire [ `OZP_CTX_W-1:0] slot_ctx,

    // STORE PORT
    output wire                    sreq_valid,
    input  wire                    sreq_ready,
    output wire                    sreq_write,
    output wire [`OZP_SADDR_W-1:0] sreq_addr,
    output wire [            63:0] sreq_wdata,
    input  wire                    srsp_valid,
    input  wire [            63:0] srsp_data,
    // The store reports double-bit errors to the fault manager itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    srsp_ded,
    /* verilator lint_on UNUSEDSIGNAL */

    // CHAIN CONSTANTS
    output wire [`OZP_LEN_W-1:0] len,
    output wire [          63:0] nprime,
    output wire                  kill,

    // ROW PARAMETERS
    output wire             prm_valid,
    input  wire             prm_ready,
    input  wire             entry_ready,  // element 0's queue has room
    output wire [ PE_W-1:0] prm_pe,
    output wire [PRM_W-1:0] prm_data,

    // FIRST ROW
    output wire        inj_req,
    input  wire        inj_start,
    input  wire        inj_rd,
    output wire [63:0] inj_b,
    output wire [63:0] inj_n,

    // FIRST ROW CHAINED FROM THE PREVIOUS RESULT
    output wire            chain_arm,
    output wire [PE_W-1:0] chain_pe,
    input  wire            res_begin,

    // RESULTS AND ROW EVENTS
    input wire                  res_valid,
    input wire [          63:0] res_t,
    input wire [          63:0] res_n,
    input wire                  ev_valid,
    input wire                  ev_parity,
    input wire [`OZP_LEN_W-1:0] ev_row,
    input wire [          63:0] ev_q,
    input wire [          63:0] ev_low,
    input wire                  array_holds,
    input wire                  array_det
);

  localparam LW = `OZP_LEN_W;
  localparam SA = `OZP_SADDR_W;
  localparam CW = 3;  // product counters, at most four products in the slot

  // Chain states
  localparam ST_ZERO = 2'd0;
  localparam ST_FREE = 2'd1;
  localparam ST_ACTIVE = 2'd2;
  localparam ST_FLUSH = 2'd3;

  // Loader states
  localparam LD_IDLE = 3'd0;
  localparam LD_MOD = 3'd1;
  localparam LD_NP = 3'd2;
  localparam LD_READY = 3'd3;
  localparam LD_A = 3'd4;
  localparam LD_B = 3'd5;
  localparam LD_DRAIN = 3'd6;

  // Store read targets
  localparam TG_MOD = 2'd0;
  localparam TG_NP = 2'd1;
  localparam TG_A = 2'd2;
  localparam TG_B = 2'd3;
  localparam TAG_W = 2 + 1 + LW;

  localparam QUEUE_DEPTH = 4;

  integer                   k;

  // CHAIN STATE
  reg     [            1:0] state_reg;
  reg     [            7:0] zero_idx_reg;
  reg     [ `OZP_CTX_W-1:0] ctx_reg;
  reg     [         SA-1:0] mod_addr_reg;
  reg     [         SA-1:0] np_addr_reg;
  reg     [         LW-1:0] len_reg;
  reg     [           63:0] nprime_reg;
  reg                       chain_ready_reg;
  reg                       chain_done_reg;
  wire                      active;
  wire                      zeroing;
  wire                      cmd_is_start;
  wire                      start_take;
  wire    [         LW-1:0] len_last;

  // COMMAND QUEUE AND PRODUCT TABLE
  wire                      queue_in_ready;
  wire                      queue_valid;
  wire                      queue_pop;
  wire    [`OZP_ACMD_W-1:0] queue_data;
  // The queue occupancies and the queue in_ready outputs are read only by
  // the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            1:0] queue_count;
  wire                      wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [            1:0] tbl_asrc        [0:3];
  reg                       tbl_akeep       [0:3];
  reg                       tbl_abank       [0:3];
  reg     [            1:0] tbl_bsrc        [0:3];
  reg                       tbl_bbank       [0:3];
  reg                       tbl_dst_en      [0:3];
  reg     [         SA-1:0] tbl_dst_addr    [0:3];
  reg                       tbl_plain       [0:3];
  reg                       tbl_last        [0:3];
  reg                       tbl_dst_parity  [0:3];
  reg     [         CW-1:0] cnt_take_reg;
  reg     [         CW-1:0] cnt_loaded_reg;
  reg     [         CW-1:0] cnt_rstart_reg;
  reg     [         CW-1:0] cnt_rdone_reg;
  reg     [         CW-1:0] cnt_checked_reg;
  reg     [         CW-1:0] cnt_written_reg;

  // LOADER
  reg     [            2:0] ld_state_reg;
  reg     [         LW-1:0] ld_idx_reg;
  reg     [         SA-1:0] ld_aaddr_reg;
  reg     [         SA-1:0] ld_baddr_reg;
  reg                       ld_aaddr_parity_reg;
  reg                       ld_baddr_parity_reg;
  reg                       ld_abank_reg;
  reg                       ld_bbank_reg;
  reg                       ld_bstage_reg;
  reg     [            1:0] last_asrc_reg;
  reg                       abank_last_reg;
  reg                       bbank_last_reg;
  wire    [            1:0] head_asrc;
  wire    [            1:0] head_bsrc;
  wire    [            1:0] head_asrc_eff;
  wire                      head_abank;
  wire                      head_bbank;
  wire                      head_fence;
  wire                      ld_can_take;
  wire                      ld_req_valid;
  reg     [         SA-1:0] ld_req_addr;
  reg     [      TAG_W-1:0] ld_req_tag;
  wire                      ld_take;
  wire                      ld_idx_end;
  wire                      reads_pending;

  // STORE PORT
  reg                       port_valid_reg;
  reg                       port_write_reg;
  reg     [         SA-1:0] port_addr_reg;
  reg     [           63:0] port_wdata_reg;
  reg     [      TAG_W-1:0] port_tag_reg;
  reg                       port_parity_reg;
  wire                      port_free;
  wire                      read_handshake;
  reg     [            2:0] tag_valid_reg;
  reg     [      TAG_W-1:0] tag_reg         [0:2];
  wire                      rsp_take;
  wire    [            1:0] rsp_target;
  wire                      rsp_bank;
  wire    [         LW-1:0] rsp_idx;

  // ISSUE
  wire    [         CW-1:0] cnt_issued;
  wire    [            1:0] issue_idx;
  wire    [            1:0] is_asrc;
  wire                      is_akeep;
  wire                      is_abank;
  wire    [            1:0] is_bsrc;
  wire                      is_bbank;
  wire                      is_parity;
  wire                      row_read;
  wire    [         LW-1:0] rd_rows;
  wire                      row_copy;
  wire    [         LW-1:0] row_copy_idx;
  wire    [           63:0] row_copy_data;
  wire                      b_rd_en;
  wire    [         LW-1:0] b_rd_idx;
  wire    [         LW-1:0] inj_idx;
  wire                      inj_any_rd;
  wire                      chain_taken;

  // RESULTS
  reg     [         LW-1:0] res_idx_reg;
  wire    [         LW-1:0] res_idx_next;
  reg                       res_first_reg;  // res_idx_reg is zero
  wire                      res_take;
  wire                      res_first;
  wire                      res_last;
  wire    [            1:0] res_prod;
  wire                      ev_take;
  wire                      check_done;
  wire                      check_det;
  wire    [            1:0] check_code;
  wire                      check_wr_done;
  wire                      result_late;
  wire                      array_fault;
  reg                       array_det_seen_reg;
  wire                      chain_pending;
  wire                      chain_progress;

  // CODE CHECKS
  reg     [          127:0] result_a_parity_reg;
  reg     [          127:0] result_b_parity_reg;
  reg                       ra_read_reg;
  reg                       ra_parity_reg;
  reg                       rb_read_reg;
  reg                       rb_parity_reg;
  reg                       code_fault_reg;
  wire                      code_bad;

  // WRITER
  reg                       wr_busy_reg;
  reg                       wr_closing_reg;
  reg     [            7:0] wr_idx_reg;
  reg     [            7:0] wr_total_reg;
  reg                       wr_plain_reg;
  reg                       wr_parity_reg;
  reg     [         SA-1:0] wr_addr_reg;
  reg                       wr_addr_parity_reg;
  reg                       wr_addr1_parity_reg;
  reg                       wr_valid1_reg;
  reg                       wr_low1_reg;
  reg     [         SA-1:0] wr_addr1_reg;
  wire    [            1:0] wr_prod;
  wire                      wr_skip;
  wire                      wr_begin;
  wire                      wr_read;
  wire                      wr_low;
  wire    [         LW-1:0] wr_high_idx;
  wire                      wr_end;
  wire                      wr_accept;
  wire                      wq_valid;
  wire    [        SA+64:0] wq_data;
  wire    [            2:0] wq_count;
  wire                      wq_pop;

  // RAM PORTS
  wire    [           63:0] mod_rd_data;
  wire    [           63:0] a_rd_data;
  wire    [          127:0] a_bank_data;
  wire    [           63:0] b_rd_data;
  wire    [           63:0] ra_rd_data;
  wire    [           63:0] rb_rd_data;
  wire    [           63:0] hi_rd_data;
  wire    [           63:0] lo_rd_data;


  assign active = (state_reg == ST_ACTIVE);
  assign zeroing = (state_reg == ST_ZERO);
  assign len_last = len_reg - 1'b1;

  // CHAIN CONTROL
  assign cmd_is_start = (cmd_data[`OZP_AC_TYPE] == 1'b0);
  assign cmd_ready    = !flush && ((state_reg == ST_FREE) ? cmd_is_start :
                                   (active && !cmd_is_start && queue_in_ready));
  assign start_take = cmd_valid && cmd_ready && cmd_is_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_ZERO;
      zero_idx_reg <= 8'd0;
    end else begin
      case (state_reg)
        ST_ZERO: begin
          zero_idx_reg <= zero_idx_reg + 1'b1;
          if (zero_idx_reg == 8'hff) begin
            state_reg <= ST_FREE;
          end
        end
        ST_FREE: begin
          if (start_take) begin
            state_reg <= ST_ACTIVE;
          end
        end
        ST_ACTIVE: begin
          if (flush) begin
            state_reg <= ST_FLUSH;
          end else if (chain_done_reg) begin
            state_reg <= ST_ZERO;
          end
        end
        default: begin
          if (!array_holds && !port_valid_reg) begin
            state_reg <= ST_ZERO;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || zeroing) begin
      ctx_reg      <= {`OZP_CTX_W{1'b0}};
      mod_addr_reg <= {SA{1'b0}};
      np_addr_reg  <= {SA{1'b0}};
      len_reg      <= {LW{1'b0}};
    end else if (start_take) begin
      ctx_reg      <= cmd_data[`OZP_AC_CTX];
      mod_addr_reg <= cmd_data[`OZP_AC_MODADDR];
      np_addr_reg  <= cmd_data[`OZP_AC_NPADDR];
      len_reg      <= cmd_data[`OZP_AC_LEN];
    end
  end

  assign slot_free  = (state_reg == ST_FREE);
  assign slot_ctx   = ctx_reg;
  assign chain_done = chain_done_reg;
  assign kill       = (state_reg == ST_FLUSH);
  assign len        = len_reg;
  assign nprime     = nprime_reg;
  assign array_fault = array_det || result_late;
  assign det_valid  = active &&
      (check_det || ((array_fault || code_fault_reg) && !array_det_seen_reg));
  assign det_code   = check_det ? check_code : code_fault_reg ? `OZP_DET_RESIDUE : `OZP_DET_LENGTH;

  // A row or FIFO fault in the array, a missed deadline or a code fault is
  // reported once per chain, because one upset can break the beat counts of
  // many rows before the flush.
  always @(posedge clk) begin
    if (!rst_n || !active) begin
      array_det_seen_reg <= 1'b0;
    end else if (array_fault || code_fault_reg) begin
      array_det_seen_reg <= 1'b1;
    end
  end

  // CODE CHECKS
  // A product command carries its own parity, odd when the sequencer marks
  // it. The addresses taken from it keep a parity bit each down to the store
  // port, and each result copy word keeps one beside its RAM.
  assign code_bad = (ld_can_take && ^queue_data) ||
      (^ld_aaddr_reg != ld_aaddr_parity_reg) || (^ld_baddr_reg != ld_baddr_parity_reg) ||
      (port_valid_reg && (^port_addr_reg != port_parity_reg)) ||
      (wr_begin && !wr_skip && (^tbl_dst_addr[wr_prod] != tbl_dst_parity[wr_prod])) ||
      (wr_busy_reg && (^wr_addr_reg != wr_addr_parity_reg)) ||
      (ra_read_reg && (^ra_rd_data != ra_parity_reg)) ||
      (rb_read_reg && (^rb_rd_data != rb_parity_reg));

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      code_fault_reg <= 1'b0;
    end else begin
      code_fault_reg <= code_bad;
    end
  end

  // The parity of a word is read in the same edge as the word, so a read of
  // the word being written sees the old word and the old parity together.
  always @(posedge clk) begin
    if (!rst_n || zeroing) begin
      result_a_parity_reg <= 128'd0;
      result_b_parity_reg <= 128'd0;
      ra_read_reg         <= 1'b0;
      rb_read_reg         <= 1'b0;
      ra_parity_reg       <= 1'b0;
      rb_parity_reg       <= 1'b0;
    end else begin
      if (res_take) begin
        result_a_parity_reg[res_idx_reg] <= ^res_t;
        result_b_parity_reg[res_idx_reg] <= ^res_t;
      end
      ra_read_reg <= row_read;
      rb_read_reg <= b_rd_en;
      if (row_read) begin
        ra_parity_reg <= result_a_parity_reg[rd_rows];
      end
      if (b_rd_en) begin
        rb_parity_reg <= result_b_parity_reg[b_rd_idx];
      end
    end
  end

  // COMMAND QUEUE
  ozp_fifo #(
      .WIDTH(`OZP_ACMD_W),
      .DEPTH(2),
      .AW   (1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!active),
      .in_valid (cmd_valid && cmd_ready && !cmd_is_start),
      .in_ready (queue_in_ready),
      .in_data  (cmd_data),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (queue_count)
  );

  // LOADER
  // A product is taken once the one before the previous has issued, so its
  // stage loads go to the bank the running product does not read.
  assign head_asrc = queue_data[`OZP_AC_ASRC];
  assign head_bsrc = queue_data[`OZP_AC_BSRC];
  assign head_fence = queue_data[`OZP_AC_FENCE];
  assign head_asrc_eff = (head_asrc == `OZP_ASRC_KEEP) ? last_asrc_reg : head_asrc;
  // A RESULT operand is copied into a fresh A bank as its rows issue, so that
  // a KEEP after it repeats the same words.
  assign head_abank    = ((head_asrc == `OZP_ASRC_STORE) || (head_asrc == `OZP_ASRC_RESULT)) ?
                         !abank_last_reg : abank_last_reg;
  assign head_bbank = (head_bsrc == `OZP_BSRC_STAGE) ? !bbank_last_reg : bbank_last_reg;
  assign ld_can_take   = queue_valid && (ld_state_reg == LD_READY) &&
                         ((cnt_take_reg - cnt_issued) <= 3'd1) &&
                         ((cnt_take_reg - cnt_written_reg) < 3'd4) &&
                         (!head_fence || (cnt_written_reg == cnt_take_reg));
  assign queue_pop = ld_can_take;

  assign ld_req_valid  = active && ((ld_state_reg == LD_MOD) || (ld_state_reg == LD_NP) ||
                                    (ld_state_reg == LD_A) || (ld_state_reg == LD_B));
  assign ld_idx_end = (ld_idx_reg == len_last);
  assign reads_pending = (tag_valid_reg != 3'd0) || (port_valid_reg && !port_write_reg);

  always @(*) begin
    case (ld_state_reg)
      LD_MOD: begin
        ld_req_addr = mod_addr_reg + {{(SA - LW) {1'b0}}, ld_idx_reg};
        ld_req_tag  = {TG_MOD, 1'b0, ld_idx_reg};
      end
      LD_NP: begin
        ld_req_addr = np_addr_reg;
        ld_req_tag  = {TG_NP, 1'b0, {LW{1'b0}}};
      end
      LD_A: begin
        ld_req_addr = ld_aaddr_reg + {{(SA - LW) {1'b0}}, ld_idx_reg};
        ld_req_tag  = {TG_A, ld_abank_reg, ld_idx_reg};
      end
      default: begin
        ld_req_addr = ld_baddr_reg + {{(SA - LW) {1'b0}}, ld_idx_reg};
        ld_req_tag  = {TG_B, ld_bbank_reg, ld_idx_reg};
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      ld_state_reg    <= (start_take) ? LD_MOD : LD_IDLE;
      ld_idx_reg      <= {LW{1'b0}};
      chain_ready_reg <= 1'b0;
      cnt_take_reg    <= {CW{1'b0}};
      cnt_loaded_reg  <= {CW{1'b0}};
      last_asrc_reg   <= `OZP_ASRC_ONE;
      abank_last_reg  <= 1'b0;
      bbank_last_reg  <= 1'b0;
      ld_abank_reg    <= 1'b0;
      ld_bbank_reg    <= 1'b0;
      ld_bstage_reg   <= 1'b0;
      ld_aaddr_reg    <= {SA{1'b0}};
      ld_baddr_reg    <= {SA{1'b0}};
      ld_aaddr_parity_reg <= 1'b0;
      ld_baddr_parity_reg <= 1'b0;
    end else begin
      case (ld_state_reg)
        LD_MOD: begin
          if (ld_take) begin
            ld_idx_reg <= ld_idx_end ? {LW{1'b0}} : ld_idx_reg + 1'b1;
            if (ld_idx_end) begin
              ld_state_reg <= LD_NP;
            end
          end
        end
        LD_NP: begin
          if (ld_take) begin
            ld_state_reg <= LD_DRAIN;
          end
        end
        LD_READY: begin
          if (ld_can_take) begin
            cnt_take_reg   <= cnt_take_reg + 1'b1;
            last_asrc_reg  <= (head_asrc == `OZP_ASRC_RESULT) ? `OZP_ASRC_STORE : head_asrc_eff;
            abank_last_reg <= head_abank;
            bbank_last_reg <= head_bbank;
            ld_abank_reg   <= head_abank;
            ld_bbank_reg   <= head_bbank;
            ld_bstage_reg  <= (head_bsrc == `OZP_BSRC_STAGE);
            ld_aaddr_reg   <= queue_data[`OZP_AC_AADDR];
            ld_baddr_reg   <= queue_data[`OZP_AC_BADDR];
            ld_aaddr_parity_reg <= ^queue_data[`OZP_AC_AADDR];
            ld_baddr_parity_reg <= ^queue_data[`OZP_AC_BADDR];
            ld_idx_reg     <= {LW{1'b0}};
            if (head_asrc == `OZP_ASRC_STORE) begin
              ld_state_reg <= LD_A;
            end else if (head_bsrc == `OZP_BSRC_STAGE) begin
              ld_state_reg <= LD_B;
            end else begin
              ld_state_reg <= LD_DRAIN;
            end
          end
        end
        LD_A: begin
          if (ld_take) begin
            ld_idx_reg <= ld_idx_end ? {LW{1'b0}} : ld_idx_reg + 1'b1;
            if (ld_idx_end) begin
              ld_state_reg <= ld_bstage_reg ? LD_B : LD_DRAIN;
            end
          end
        end
        LD_B: begin
          if (ld_take) begin
            ld_idx_reg <= ld_idx_end ? {LW{1'b0}} : ld_idx_reg + 1'b1;
            if (ld_idx_end) begin
              ld_state_reg <= LD_DRAIN;
            end
          end
        end
        LD_DRAIN: begin
          if (!reads_pending) begin
            ld_state_reg <= LD_READY;
            if (chain_ready_reg) begin
              cnt_loaded_reg <= cnt_loaded_reg + 1'b1;
            end
            chain_ready_reg <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < 4; k = k + 1) begin
        tbl_asrc[k]     <= 2'd0;
        tbl_akeep[k]    <= 1'b0;
        tbl_abank[k]    <= 1'b0;
        tbl_bsrc[k]     <= 2'd0;
        tbl_bbank[k]    <= 1'b0;
        tbl_dst_en[k]   <= 1'b0;
        tbl_dst_addr[k] <= {SA{1'b0}};
        tbl_plain[k]    <= 1'b0;
        tbl_last[k]     <= 1'b0;
        tbl_dst_parity[k] <= 1'b0;
      end
    end else if (ld_can_take) begin
      tbl_asrc[cnt_take_reg[1:0]]     <= head_asrc_eff;
      tbl_akeep[cnt_take_reg[1:0]]    <= (head_asrc == `OZP_ASRC_KEEP);
      tbl_abank[cnt_take_reg[1:0]]    <= head_abank;
      tbl_bsrc[cnt_take_reg[1:0]]     <= head_bsrc;
      tbl_bbank[cnt_take_reg[1:0]]    <= head_bbank;
      tbl_dst_en[cnt_take_reg[1:0]]   <= queue_data[`OZP_AC_DSTEN];
      tbl_dst_addr[cnt_take_reg[1:0]] <= queue_data[`OZP_AC_DSTADDR];
      tbl_plain[cnt_take_reg[1:0]]    <= queue_data[`OZP_AC_PLAIN];
      tbl_last[cnt_take_reg[1:0]]     <= queue_data[`OZP_AC_LAST];
      tbl_dst_parity[cnt_take_reg[1:0]] <= ^queue_data[`OZP_AC_DSTADDR];
    end
  end

  // STORE PORT
  // Writes go first because fences and bank reuse wait on them. A request
  // stays on the port unchanged until it is taken.
  // Nothing new is put on the port from the cycle of a flush
  assign port_free      = !port_valid_reg || sreq_ready;
  assign wq_pop         = active && !flush && port_free && wq_valid;
  assign ld_take        = active && !flush && port_free && !wq_valid && ld_req_valid;
  assign read_handshake = port_valid_reg && sreq_ready && !port_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_valid_reg <= 1'b0;
      port_write_reg <= 1'b0;
    end else if (port_free) begin
      port_valid_reg <= wq_pop || ld_take;
      port_write_reg <= wq_pop;
    end
  end

  always @(posedge clk) begin
    if (port_free) begin
      port_addr_reg  <= wq_pop ? wq_data[SA+63:64] : ld_req_addr;
      port_wdata_reg <= wq_pop ? wq_data[63:0] : 64'd0;
      port_tag_reg   <= ld_req_tag;
      port_parity_reg <= wq_pop ? wq_data[SA+64] : ^ld_req_addr;
    end
  end

  assign sreq_valid = port_valid_reg;
  assign sreq_write = port_write_reg;
  assign sreq_addr  = port_addr_reg;
  assign sreq_wdata = port_wdata_reg;

  // Read data returns exactly three cycles after the handshake
  always @(posedge clk) begin
    if (!rst_n || !active) begin
      tag_valid_reg <= 3'd0;
    end else begin
      tag_valid_reg <= {tag_valid_reg[1:0], read_handshake};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= port_tag_reg;
    tag_reg[1] <= tag_reg[0];
    tag_reg[2] <= tag_reg[1];
  end

  assign rsp_take   = tag_valid_reg[2] && srsp_valid;
  assign rsp_target = tag_reg[2][TAG_W-1-:2];
  assign rsp_bank   = tag_reg[2][LW];
  assign rsp_idx    = tag_reg[2][LW-1:0];

  always @(posedge clk) begin
    if (!rst_n || zeroing) begin
      nprime_reg <= 64'd0;
    end else if (rsp_take && (rsp_target == TG_NP)) begin
      nprime_reg <= srsp_data;
    end
  end

  // ISSUE
  ozp_mont_issue #(
      .NUM_PE(NUM_PE),
      .PE_W  (PE_W),
      .PRM_W (PRM_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .len          (len_reg),
      .chain_ready  (chain_ready_reg),
      .cnt_loaded   (cnt_loaded_reg),
      .cnt_rstart   (cnt_rstart_reg),
      .cnt_rdone    (cnt_rdone_reg),
      .cnt_written  (cnt_written_reg),
      .res_idx      (res_idx_reg),
      .res_take     (res_take),
      .res_first    (res_first),
      .res_t        (res_t),
      .res_begin    (res_begin),
      .prod_asrc    (tbl_asrc[issue_idx]),
      .prod_akeep   (tbl_akeep[issue_idx]),
      .prod_abank   (tbl_abank[issue_idx]),
      .prod_bsrc    (tbl_bsrc[issue_idx]),
      .prod_bbank   (tbl_bbank[issue_idx]),
      .prod_plain   (tbl_plain[issue_idx]),
      .a_rd_data    (a_rd_data),
      .b_rd_data    (b_rd_data),
      .ra_rd_data   (ra_rd_data),
      .rb_rd_data   (rb_rd_data),
      .mod_rd_data  (mod_rd_data),
      .cnt_issued   (cnt_issued),
      .issue_idx    (issue_idx),
      .is_asrc      (is_asrc),
      .is_akeep     (is_akeep),
      .is_abank     (is_abank),
      .is_bsrc      (is_bsrc),
      .is_bbank     (is_bbank),
      .is_parity    (is_parity),
      .row_read     (row_read),
      .rd_rows      (rd_rows),
      .row_copy     (row_copy),
      .row_copy_idx (row_copy_idx),
      .row_copy_data(row_copy_data),
      .b_rd_en      (b_rd_en),
      .b_rd_idx     (b_rd_idx),
      .inj_idx      (inj_idx),
      .prm_valid    (prm_valid),
      .prm_ready    (prm_ready),
      .entry_ready  (entry_ready),
      .prm_pe       (prm_pe),
      .prm_data     (prm_data),
      .inj_req      (inj_req),
      .inj_start    (inj_start),
      .inj_rd       (inj_rd),
      .inj_any_rd   (inj_any_rd),
      .inj_b        (inj_b),
      .inj_n        (inj_n),
      .chain_arm    (chain_arm),
      .chain_pe     (chain_pe),
      .chain_taken  (chain_taken)
  );

  // RESULTS
  // The word-0 flag is registered beside the index, because it starts the
  // path through the row 0 request and the entry arbitration.
  assign res_take     = active && res_valid;
  assign res_first    = res_first_reg;
  assign res_last     = (res_idx_reg == len_last);
  assign res_idx_next = res_last ? {LW{1'b0}} : res_idx_reg + 1'b1;
  assign res_prod     = cnt_rdone_reg[1:0];
  assign ev_take      = active && ev_valid;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      res_idx_reg     <= {LW{1'b0}};
      res_first_reg   <= 1'b1;
      cnt_rstart_reg  <= {CW{1'b0}};
      cnt_rdone_reg   <= {CW{1'b0}};
      cnt_checked_reg <= {CW{1'b0}};
    end else begin
      if (res_take) begin
        res_idx_reg   <= res_idx_next;
        res_first_reg <= (res_idx_next == {LW{1'b0}});
        if (res_first) begin
          cnt_rstart_reg <= cnt_rstart_reg + 1'b1;
        end
        if (res_last) begin
          cnt_rdone_reg <= cnt_rdone_reg + 1'b1;
        end
      end
      if (check_done) begin
        cnt_checked_reg <= cnt_checked_reg + 1'b1;
      end
    end
  end

  ozp_mont_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (!active),
      .len         (len_reg),
      .load_valid  (rsp_take),
      .load_target (rsp_target),
      .load_bank   (rsp_bank),
      .load_first  (rsp_idx == {LW{1'b0}}),
      .load_data   (srsp_data),
      .issue_valid (inj_start || chain_taken),
      .issue_parity(is_parity),
      .issue_asrc  (is_asrc),
      .issue_akeep (is_akeep),
      .issue_abank (is_abank),
      .issue_bsrc  (is_bsrc),
      .issue_bbank (is_bbank),
      .ev_valid    (ev_take),
      .ev_parity   (ev_parity),
      .ev_q        (ev_q),
      .ev_low      (ev_low),
      .res_valid   (res_take),
      .res_first   (res_first),
      .res_last    (res_last),
      .res_plain   (tbl_plain[res_prod]),
      .res_parity  (res_prod[0]),
      .res_t       (res_t),
      .res_n       (res_n),
      .wr_start    (wr_begin && !wr_skip),
      .wr_parity   (wr_prod[0]),
      .wr_valid    (wr_accept),
      .wr_data     (port_wdata_reg),
      .wr_end      (wr_end),
      .wr_done     (check_wr_done),
      .det_valid   (check_det),
      .det_code    (check_code),
      .done        (check_done)
  );

  // RESULT DEADLINE
  // A product whose result never completes would otherwise hold the chain
  // until the context watchdog expires.
  ozp_mont_deadline u_deadline (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (!active),
      .len         (len_reg),
      .start       (inj_start || chain_taken),
      .start_parity(is_parity),
      .done        (res_take && res_last),
      .done_parity (res_prod[0]),
      .pending     (chain_pending),
      .progress    (chain_progress),
      .late        (result_late)
  );

  assign chain_pending  = queue_valid || (cnt_take_reg != cnt_written_reg);
  assign chain_progress = ld_can_take || inj_start || chain_taken || (res_take && res_last) ||
                          wr_skip || (wr_closing_reg && check_wr_done);

  // STORE WRITER
  // Results are written in product order once checked. The result buffer has
  // one bank per product parity, and a product issues only after the one two
  // before it has been written. A product counts as written only when the
  // check has compared the words the port took with its residue, so a
  // read-back detection always comes before chain_done. A flush in the cycle
  // that the last product counts as written ends the chain without chain_done.
  assign wr_prod = cnt_written_reg[1:0];
  assign wr_begin    = active && !wr_busy_reg && !wr_closing_reg &&
                       (cnt_checked_reg != cnt_written_reg);
  assign wr_accept = port_valid_reg && port_write_reg && sreq_ready;
  assign wr_skip = wr_begin && !tbl_dst_en[wr_prod];
  assign wr_read     = wr_busy_reg && (wr_idx_reg != wr_total_reg) &&
                       ({1'b0, wq_count} + {3'd0, wr_valid1_reg} < QUEUE_DEPTH);
  assign wr_low = wr_plain_reg && (wr_idx_reg < {1'b0, len_reg});
  assign wr_high_idx = wr_plain_reg ? wr_idx_reg[LW-1:0] - len_reg : wr_idx_reg[LW-1:0];
  assign wr_end      = wr_busy_reg && (wr_idx_reg == wr_total_reg) && !wr_valid1_reg &&
                       !wq_valid && !(port_valid_reg && port_write_reg);

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      wr_busy_reg     <= 1'b0;
      wr_closing_reg  <= 1'b0;
      wr_valid1_reg   <= 1'b0;
      wr_idx_reg      <= 8'd0;
      wr_total_reg    <= 8'd0;
      wr_plain_reg    <= 1'b0;
      wr_parity_reg   <= 1'b0;
      wr_addr_reg     <= {SA{1'b0}};
      wr_addr_parity_reg <= 1'b0;
      cnt_written_reg <= {CW{1'b0}};
      chain_done_reg  <= 1'b0;
    end else begin
      chain_done_reg <= 1'b0;
      wr_valid1_reg  <= wr_read;
      if (wr_skip) begin
        cnt_written_reg <= cnt_written_reg + 1'b1;
        chain_done_reg  <= tbl_last[wr_prod] && !flush;
      end else if (wr_begin) begin
        wr_busy_reg   <= 1'b1;
        wr_idx_reg    <= 8'd0;
        wr_total_reg  <= tbl_plain[wr_prod] ? {len_reg, 1'b0} : {1'b0, len_reg};
        wr_plain_reg  <= tbl_plain[wr_prod];
        wr_parity_reg <= wr_prod[0];
        wr_addr_reg   <= tbl_dst_addr[wr_prod];
        wr_addr_parity_reg <= tbl_dst_parity[wr_prod];
      end
      if (wr_read) begin
        wr_idx_reg <= wr_idx_reg + 1'b1;
      end
      if (wr_end) begin
        wr_busy_reg    <= 1'b0;
        wr_closing_reg <= 1'b1;
      end
      if (wr_closing_reg && check_wr_done) begin
        wr_closing_reg  <= 1'b0;
        cnt_written_reg <= cnt_written_reg + 1'b1;
        chain_done_reg  <= tbl_last[wr_prod] && !flush;
      end
    end
  end

  always @(posedge clk) begin
    wr_low1_reg  <= wr_low;
    wr_addr1_reg <= wr_addr_reg + {{(SA - 8) {1'b0}}, wr_idx_reg};
    wr_addr1_parity_reg <= ^(wr_addr_reg + {{(SA - 8) {1'b0}}, wr_idx_reg});
  end

  ozp_fifo #(
      .WIDTH(SA + 65),
      .DEPTH(QUEUE_DEPTH),
      .AW   (2)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!active),
      .in_valid (wr_valid1_reg),
      .in_ready (wq_in_ready),
      .in_data  ({wr_addr1_parity_reg, wr_addr1_reg, wr_low1_reg ? lo_rd_data : hi_rd_data}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_data),
      .count    (wq_count)
  );

  // BUFFERS
  // Every buffer is written with zeros while the slot is released.
  ozp_ram_2p #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_mod_ram (
      .clk    (clk),
      .wr_en  (zeroing || (rsp_take && (rsp_target == TG_MOD))),
      .wr_addr(zeroing ? zero_idx_reg[6:0] : rsp_idx),
      .wr_data(zeroing ? 64'd0 : srsp_data),
      .rd_en  (inj_any_rd),
      .rd_addr(inj_idx),
      .rd_data(mod_rd_data)
  );

  // One RAM per A bank, so a RESULT copy and a load of the next product's A
  // can be written in the same cycle
  genvar ab;
  generate
    for (ab = 0; ab < 2; ab = ab + 1) begin : g_a_stage
      wire load_wr = rsp_take && (rsp_target == TG_A) && (rsp_bank == ab);
      wire copy_wr = row_copy && (is_abank == ab);
      ozp_ram_2p #(
          .DEPTH(128),
          .WIDTH(64),
          .AW   (7)
      ) u_a_stage (
          .clk    (clk),
          .wr_en  (zeroing || load_wr || copy_wr),
          .wr_addr(zeroing ? zero_idx_reg[6:0] : load_wr ? rsp_idx : row_copy_idx),
          .wr_data(zeroing ? 64'd0 : load_wr ? srsp_data : row_copy_data),
          .rd_en  (row_read && (is_abank == ab)),
          .rd_addr(rd_rows),
          .rd_data(a_bank_data[ab*64+:64])
      );
    end
  endgenerate

  assign a_rd_data = a_bank_data[is_abank*64+:64];

  ozp_ram_2p #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_b_stage (
      .clk    (clk),
      .wr_en  (zeroing || (rsp_take && (rsp_target == TG_B))),
      .wr_addr(zeroing ? zero_idx_reg : {rsp_bank, rsp_idx}),
      .wr_data(zeroing ? 64'd0 : srsp_data),
      .rd_en  (b_rd_en),
      .rd_addr({is_bbank, b_rd_idx}),
      .rd_data(b_rd_data)
  );

  // Two copies of the last result, one read for A words and one for B words
  ozp_ram_2p #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_result_a (
      .clk    (clk),
      .wr_en  (zeroing || res_take),
      .wr_addr(zeroing ? zero_idx_reg[6:0] : res_idx_reg),
      .wr_data(zeroing ? 64'd0 : res_t),
      .rd_en  (row_read),
      .rd_addr(rd_rows),
      .rd_data(ra_rd_data)
  );

  ozp_ram_2p #(
      .DEPTH(128),
      .WIDTH(64),
      .AW   (7)
  ) u_result_b (
      .clk    (clk),
      .wr_en  (zeroing || res_take),
      .wr_addr(zeroing ? zero_idx_reg[6:0] : res_idx_reg),
      .wr_data(zeroing ? 64'd0 : res_t),
      .rd_en  (b_rd_en),
      .rd_addr(b_rd_idx),
      .rd_data(rb_rd_data)
  );

  // Results for the store writer, high words and plain low words
  ozp_ram_2p #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_result_high (
      .clk    (clk),
      .wr_en  (zeroing || res_take),
      .wr_addr(zeroing ? zero_idx_reg : {res_prod[0], res_idx_reg}),
      .wr_data(zeroing ? 64'd0 : res_t),
      .rd_en  (wr_read && !wr_low),
      .rd_addr({wr_parity_reg, wr_high_idx}),
      .rd_data(hi_rd_data)
  );

  ozp_ram_2p #(
      .DEPTH(256),
      .WIDTH(64),
      .AW   (8)
  ) u_result_low (
      .clk    (clk),
      .wr_en  (zeroing || ev_take),
      .wr_addr(zeroing ? zero_idx_reg : {ev_parity, ev_row}),
      .wr_data(zeroing ? 64'd0 : ev_low),
      .rd_en  (wr_read && wr_low),
      .rd_addr({wr_parity_reg, wr_idx_reg[LW-1:0]}),
      .rd_data(lo_rd_data)
  );

endmodule
