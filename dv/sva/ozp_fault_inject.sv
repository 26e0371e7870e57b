// Fault injection into chosen registers and store words, steered from the testbench through DPI.
`include "ozp_defs.vh"

module ozp_fault_inject #(
    parameter NS = `OZP_NUM_SLOT,
    parameter NC = `OZP_NUM_CTX
) (
    input wire clk,
    input wire rst_n,

    // JOB HAND-OFF AND LOADS
    input wire                   job_valid,
    input wire                   job_ready,
    input wire [`OZP_CTX_W-1:0]  job_ctx,
    input wire [           31:0] job_tag,
    input wire                   ld_rsp_valid,
    input wire [`OZP_CTX_W-1:0]  ld_rsp_ctx,

    // ARRAY SLOTS
    input wire [           NS-1:0] slot_free,
    input wire [           NS-1:0] flush,
    input wire [           NS-1:0] det_valid,
    input wire [         2*NS-1:0] det_code,
    input wire [NS*`OZP_CTX_W-1:0] slot_ctx,

    // STORE AND FAULT MANAGER
    input wire [NC-1:0] ded_ctx,
    input wire [NC-1:0] fm_stop,
    input wire          init_done,

    // MEMORY MASTER
    input wire m_axi_arvalid
);

  // Injection points. The testbench names them by index.
  //
  //  index  register                                           width
  //  0, 1   g_slot[i].u_slot.u_issue.pushed_rows_reg            7    row parameters pushed
  //  2, 3   g_slot[i].u_slot.u_issue.rd_rows_reg                7    rows read for issue
  //  4, 5   g_pe[i].u_pe.high3_reg                              65   high sum, stage 3
  //  6      u_wrap.run_active_reg                               1    wrap FIFO row in progress
  //         (polled with u_wrap.run_slot_reg, its slot, in the high word)
  //  7      u_wrap.run_left_reg                                 7    beats left of that row
  //  8, 9   g_pe[i].u_pe.meta_reg[1]                            6    first-stage beat flags, bit 0 valid
  //  10, 11 g_pe[i].u_pe.q_reg                                  64   row quotient
  //  12, 13 g_pe[i].u_pe.word_reg                               64   column output word
  //  14     u_wrap.cut_active_reg                               1    wrap FIFO row being cut from the ring
  //  15-22  g_pe[i].u_pe.result_row_reg                         1    row gives the product's result
  //         (polled with g_pe[i].u_pe.row1_reg, the row index of stage 1, in the high word)
  //  23     all eight result_row_reg at once: row1_reg of element i in byte i of
  //         the low word, the flags in bits 0 to 7 of the high word and the
  //         first-beat flags (meta_reg[1] bits 0 and 2) in bits 8 to 15, mask bit i
  //         flips element i
  //  24, 25 g_slot[i].u_slot.u_check.rows_reg[0] and [1]       7    length-check row counters,
  //         [0] in the low word and [1] in the high word, each with its own mask
  //  26     u_wrap.out_valid_reg                               1    beat valid into element 0
  //  27     u_wrap.rd_ptr_reg                                  -    FIFO read pointer
  //  28, 29 g_slot[i].u_slot.u_result_high or u_result_low     64   result buffer word, polled with
  //         wr_read in bit 0 of the low word and wr_idx_reg in the high word. The mask's
  //         high word gives the word address, plus 256 for u_result_low.
  //  30     u_aux_alu.u_datapath.sa_r1_reg                     64   ALU first adder result, polled
  //         with sa_valid_reg in bit 0, op_reg in bits 8 to 15 and ctx_reg in bits 16 to 23
  //  31     u_wrap.flag_reg[rd_ptr_reg]                         3    head entry of the wrap FIFO,
  //         slot tag in bit 0, first and last flags above it. Polled with the FIFO holding an
  //         entry in bit 0 and the head entry's slot tag in bit 1.
  //  40     u_dma.u_wr.rd_addr_reg                             14   staging read address
  //  41     u_dma.u_wr.u_stage.word_reg[i]                     64   staged word, i = 0 to 7 from
  //         the mask's high word
  //  42     u_exp_seq.u_st_chan.out_data_reg                   -    store request, the mask is
  //         applied to its source address field
  //         40 and 41 are polled with the DMA store state in bits 0 to 2 of the low
  //         word, its context in bits 8 to 9, the staging fill index in bits 16 to
  //         23 and the reads left in bits 24 to 31. 42 is polled with the channel's
  //         valid in bit 0 and its context in bits 8 to 15.
  //  43     u_fault_mgr.g_ctx[i].u_ctx.job_reg                 3    job state of context i, from
  //         the mask's high word, polled with context i's state in bits 8i to 8i + 2
  //  44     u_exp_seq.g_ctx[i].u_ctx.state_reg                 5    program step of context i,
  //         from the mask's high word, polled with context i's step in bits 8i to 8i + 4
  //  60     u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.queue0_reg  12   held table entry
  //  61     g_slot[0].u_slot.ld_aaddr_reg                      14   A-stage load address
  //  62     g_slot[0].u_slot.wr_addr_reg                       14   store address of a result
  //  63     u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.square_left_reg  3  squaring counter
  //  64     g_slot[0].u_slot.u_result_b                        64   result copy word read for B,
  //         the word from the mask's high word
  //  65     g_slot[0].u_slot.ld_state_reg                      3    slot loader state
  //  66     u_exp_seq.u_window.bits_reg                        5    window bits held for the answer
  //  67     u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.square_left_reg  3   FOLD squaring counter
  //  68     u_exp_seq.u_window.state_reg                       3    window reader state
  //  69     u_exp_seq.u_window.got_low_reg                     1    low word of the window back
  //         60 to 69 have DPI calls of their own (ozp_table_*) and share one polled value,
  //         laid out in the table block below.
  //  70     u_dma.u_unpack.beat_reg                            128  load beat being realigned,
  //         mask_lo on bits 63:0 and mask_hi on bits 127:64
  //  71     u_dma.u_unpack.prev_reg                            64   chunk below the current one,
  //         and u_dma.u_unpack.shift_reg (4, realignment shift) with mask_hi
  //  72     not a flip: the DMA's store port is held off for mask_lo cycles, with
  //         its request hidden from the store and its ready forced low
  //         70 to 72 are polled with the unpacker state in bits 0 to 2 of the low
  //         word, its beat valid in bit 4, its context in bits 8 to 9 and the
  //         data words left in bits 16 to 23. 72 adds the DMA's skid valid in bit 5.
  //  73     u_dma.u_wr.group_reg                               128  decoded group, masks as for 70
  //  74     u_dma.u_wr.carry_reg                               128  previous group, masks as for 70
  //  75     u_dma.u_wr.offset_reg                              4    beat offset in the window
  //  76     u_dma.u_wr.w_data_reg                              128  W beat, masks as for 70
  //  77     u_dma.u_wr.aw_addr_reg                             60   next store beat address
  //         73 to 77 are polled as 40, with the W beat valid in bit 5.
  //  78     u_exp_seq.g_ctx[i].u_ctx.u_job.ptr_result_reg      64   held PTR_RESULT of context i,
  //         from the mask's high word, or with bit 8 of the high word the host
  //         address field of u_exp_seq.u_st_chan.out_data_reg; polled as 42
  //  79     u_dma.u_rd.split_addr_reg                          60   next beat address of a load,
  //         polled with the split active in bits 0 and 4 and its context in bits 8 to 9
  //  80     not a flip of a register: the DMA's drop input of the context in the mask's
  //         high word is inverted for one cycle. Polled with the load port's valid in
  //         bit 0, its ready in bit 1 and its context in bits 8 to 9
  //  46     u_dma.u_unpack.beats_left_reg                      7    read beats the load still takes,
  //         polled as 70 with the beats left in bits 24 to 30 of the low word, and with the
  //         load port's valid in bit 0, its context in bits 8 to 9 and the loads the DMA
  //         holds for context i in bits 16 + 4i to 18 + 4i of the high word
  //  47     u_dma.u_wr.rsp_left_reg                            7    staging reads still to answer,
  //         polled as 40, and with the count in bits 0 to 6, the store port's valid in bit 8
  //         and its context in bits 16 to 17 of the high word
  localparam LOAD_BEAT = 70;
  localparam LOAD_PREV = 71;
  localparam PORT_STALL = 72;
  localparam STORE_GROUP = 73;
  localparam STORE_CARRY = 74;
  localparam STORE_OFFSET = 75;
  localparam STORE_BEAT = 76;
  localparam STORE_ADDR = 77;
  localparam HELD_RESULT = 78;
  localparam SPLIT_ADDR = 79;
  localparam PORT_DROP = 80;
  localparam LOAD_BEATS = 46;
  localparam STORE_RESPONSES = 47;
  //  45     u_aux_alu.u_datapath answer flags: mask bit 0 flips carry1_reg (CMP LT), bit 1
  //         flag_odd_reg (CHECK ODD), bit 2 flag_zero_reg (CHECK ZERO). Polled with
  //         alu_rsp_valid in bit 0, op_reg in bits 8 to 15 and alu_rsp_ctx in bits 16 to 23.
  localparam NUM_POINT = 100;
  localparam WRAP_HEAD = 31;
  localparam ALL_RESULT_ROWS = 23;
  localparam RESULT_BUFFER = 28;
  localparam ALU_SUM = 30;
  localparam STAGE_ADDR = 40;
  localparam STAGE_WORD = 41;
  localparam STORE_REQ = 42;
  localparam JOB_STATE = 43;
  localparam PROGRAM_STEP = 44;
  localparam ALU_FLAGS = 45;

  import "DPI-C" function int ozp_fault_armed(
    input int slot_ctx_bits,
    input int slot_free_bits
  );
  import "DPI-C" function void ozp_fault_poll(
    input  int     point,
    input  longint value_lo,
    input  longint value_hi,
    output longint mask_lo,
    output longint mask_hi
  );
  import "DPI-C" function void ozp_fault_event(
    input int kind,
    input int arg0,
    input int arg1,
    input int arg2
  );
  import "DPI-C" function int ozp_fault_store_cmd(
    input  int     bank,
    output int     word,
    output longint mask_lo,
    output longint mask_hi
  );
  import "DPI-C" function void ozp_fault_store_word(
    input int     bank,
    input int     word,
    input longint low_macro,
    input longint high_macro
  );

  import "DPI-C" function void ozp_phase_step(
    input int ctx,
    input int state,
    input int step
  );

  localparam EV_JOB = 0;
  localparam EV_DET = 1;
  localparam EV_DED = 2;
  localparam EV_AR = 3;
  localparam EV_LOAD = 4;
  localparam EV_FLUSH = 5;
  localparam EV_STOP = 6;
  localparam EV_INIT = 7;
  localparam EV_ALU_DET = 9;
  localparam EV_VERIFY = 10;
  localparam EV_EXPIRE = 11;

  // JOB AND CRT PROGRAM STEPS
  // Every change of a context's job state or CRT step is reported for the
  // phase lines of the CRT target cases.
  reg [9:0] phase_seen[NC];
  wire [9:0] phase_now[NC];

  assign phase_now[0] = {ozp_pka.u_exp_seq.g_ctx[0].u_ctx.state_reg,
                         ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_crt.step_reg};
  assign phase_now[1] = {ozp_pka.u_exp_seq.g_ctx[1].u_ctx.state_reg,
                         ozp_pka.u_exp_seq.g_ctx[1].u_ctx.u_chains.u_crt.step_reg};
  assign phase_now[2] = {ozp_pka.u_exp_seq.g_ctx[2].u_ctx.state_reg,
                         ozp_pka.u_exp_seq.g_ctx[2].u_ctx.u_chains.u_crt.step_reg};
  assign phase_now[3] = {ozp_pka.u_exp_seq.g_ctx[3].u_ctx.state_reg,
                         ozp_pka.u_exp_seq.g_ctx[3].u_ctx.u_chains.u_crt.step_reg};

  always @(posedge clk) begin
    for (int i = 0; i < NC; i++) begin
      if (!rst_n) begin
        phase_seen[i] <= 10'd0;
      end else if (phase_now[i] != phase_seen[i]) begin
        phase_seen[i] <= phase_now[i];
        ozp_phase_step(i, int'(phase_now[i][9:5]), int'(phase_now[i][4:0]));
      end
    end
  end
  localparam EV_WD_COUNT = 12;

  // OBSERVED EVENTS
  // Sampled at the rising edge, so every value is the one of the ending cycle.
  wire [    30:0] wd_count        [0:NC-1];
  wire [  NC-1:0] wd_released;
  wire [  NC-1:0] wd_expired;
  reg  [  NC-1:0] wd_expired_seen;
  reg  [    92:0] wd_count_past   [0:NC-1];  // the three cycles before, newest lowest

  assign wd_count[0] = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.count_reg[30:0];
  assign wd_count[1] = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.count_reg[30:0];
  assign wd_count[2] = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.count_reg[30:0];
  assign wd_count[3] = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.count_reg[30:0];
  assign wd_released = {ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.st_released, ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.st_released,
                        ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.st_released, ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.st_released};
  assign wd_expired = {ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.expired_reg, ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.expired_reg,
                       ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.expired_reg, ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.expired_reg};

  reg init_done_seen;
  reg arvalid_seen;
  integer slot;
  integer ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_seen  <= 1'b0;
      arvalid_seen    <= 1'b0;
      wd_expired_seen <= {NC{1'b0}};
    end else begin
      if (job_valid && job_ready) ozp_fault_event(EV_JOB, int'(job_ctx), int'(job_tag), 0);
      if (ld_rsp_valid) ozp_fault_event(EV_LOAD, int'(ld_rsp_ctx), 0, 0);
      for (slot = 0; slot < NS; slot = slot + 1) begin
        if (det_valid[slot])
          ozp_fault_event(EV_DET, slot, int'(det_code[2*slot+:2]),
                          int'(slot_ctx[`OZP_CTX_W*slot+:`OZP_CTX_W]));
        if (flush[slot])
          ozp_fault_event(EV_FLUSH, slot, int'(slot_ctx[`OZP_CTX_W*slot+:`OZP_CTX_W]), 0);
      end
      for (ctx = 0; ctx < NC; ctx = ctx + 1) begin
        if (ded_ctx[ctx]) ozp_fault_event(EV_DED, ctx, 0, 0);
        if (fm_stop[ctx]) ozp_fault_event(EV_STOP, ctx, 0, 0);
      end
      if (ozp_pka.alu_rsp_valid && ozp_pka.alu_rsp_det)
        ozp_fault_event(EV_ALU_DET, int'(ozp_pka.alu_rsp_ctx), int'(ozp_pka.alu_rsp_det_range), 0);
      for (ctx = 0; ctx < NC; ctx = ctx + 1) begin
        if (ozp_pka.seq_det_verify[ctx]) ozp_fault_event(EV_VERIFY, ctx, 0, 0);
      end
      if (ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.expired_reg) ozp_fault_event(EV_EXPIRE, 0, 0, 0);
      if (ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.expired_reg) ozp_fault_event(EV_EXPIRE, 1, 0, 0);
      if (ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.expired_reg) ozp_fault_event(EV_EXPIRE, 2, 0, 0);
      if (ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.expired_reg) ozp_fault_event(EV_EXPIRE, 3, 0, 0);
      // Watchdog count in the first cycle of each expiry (arg2 2), and at each
      // release and in the three cycles before it (arg2 1, 3, 4 and 5)
      for (ctx = 0; ctx < NC; ctx = ctx + 1) begin
        if (wd_expired[ctx] && !wd_expired_seen[ctx]) ozp_fault_event(EV_WD_COUNT, ctx, int'(wd_count[ctx]), 2);
        if (wd_released[ctx]) begin
          ozp_fault_event(EV_WD_COUNT, ctx, int'(wd_count[ctx]), 1);
          ozp_fault_event(EV_WD_COUNT, ctx, int'(wd_count_past[ctx][30:0]), 3);
          ozp_fault_event(EV_WD_COUNT, ctx, int'(wd_count_past[ctx][61:31]), 4);
          ozp_fault_event(EV_WD_COUNT, ctx, int'(wd_count_past[ctx][92:62]), 5);
        end
        wd_count_past[ctx] <= {wd_count_past[ctx][61:0], wd_count[ctx]};
      end
      wd_expired_seen <= wd_expired;
      if (init_done && !init_done_seen) begin
        init_done_seen <= 1'b1;
        ozp_fault_event(EV_INIT, 0, 0, 0);
      end
      if (m_axi_arvalid && !arvalid_seen) begin
        arvalid_seen <= 1'b1;
        ozp_fault_event(EV_AR, 0, 0, 0);
      end
    end
  end

  // REGISTER FLIPS
  // A flip is a force of the inverted bits and an immediate release, in the
  // low half of the clock, so the register holds the wrong value for exactly
  // the rest of that cycle and its own next-state logic takes over at the edge.
  int point;
  longint value_lo;
  longint value_hi;
  longint mask_lo;
  longint mask_hi;

  bit drop_held = 1'b0;
  logic [NC-1:0] drop_mask;

  always @(negedge clk) begin
    // the drop input is held for exactly one cycle
    if (drop_held) begin
      drop_held = 1'b0;
      release ozp_pka.u_dma.ctx_drop;
    end
    point = ozp_fault_armed(int'(slot_ctx), int'(slot_free));
    if (point >= 0 && point < NUM_POINT) begin
      value_lo = 0;
      value_hi = 0;
      case (point)
        0: value_lo = longint'(ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.pushed_rows_reg);
        1: value_lo = longint'(ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.pushed_rows_reg);
        2: value_lo = longint'(ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.rd_rows_reg);
        3: value_lo = longint'(ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.rd_rows_reg);
        4: begin
          value_lo = ozp_pka.u_mont_array.g_pe[0].u_pe.high3_reg[63:0];
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[0].u_pe.high3_reg[64]);
        end
        5: begin
          value_lo = ozp_pka.u_mont_array.g_pe[1].u_pe.high3_reg[63:0];
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[1].u_pe.high3_reg[64]);
        end
        6: begin
          value_lo = longint'(ozp_pka.u_mont_array.u_wrap.run_active_reg);
          value_hi = longint'(ozp_pka.u_mont_array.u_wrap.run_slot_reg);
        end
        7: value_lo = longint'(ozp_pka.u_mont_array.u_wrap.run_left_reg);
        8: value_lo = longint'(ozp_pka.u_mont_array.g_pe[0].u_pe.meta_reg[1]);
        9: value_lo = longint'(ozp_pka.u_mont_array.g_pe[1].u_pe.meta_reg[1]);
        10: value_lo = ozp_pka.u_mont_array.g_pe[0].u_pe.q_reg;
        11: value_lo = ozp_pka.u_mont_array.g_pe[1].u_pe.q_reg;
        12: value_lo = ozp_pka.u_mont_array.g_pe[0].u_pe.word_reg;
        13: value_lo = ozp_pka.u_mont_array.g_pe[1].u_pe.word_reg;
        14: value_lo = longint'(ozp_pka.u_mont_array.u_wrap.cut_active_reg);
        15: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[0].u_pe.row1_reg);
        end
        16: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[1].u_pe.row1_reg);
        end
        17: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[2].u_pe.row1_reg);
        end
        18: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[3].u_pe.row1_reg);
        end
        19: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[4].u_pe.row1_reg);
        end
        20: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[5].u_pe.row1_reg);
        end
        21: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[6].u_pe.row1_reg);
        end
        22: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg);
          value_hi = longint'(ozp_pka.u_mont_array.g_pe[7].u_pe.row1_reg);
        end
        24: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[0]);
          value_hi = longint'(ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[1]);
        end
        25: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[0]);
          value_hi = longint'(ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[1]);
        end
        26: value_lo = longint'(ozp_pka.u_mont_array.u_wrap.out_valid_reg);
        27: value_lo = longint'(ozp_pka.u_mont_array.u_wrap.rd_ptr_reg);
        28: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_slot[0].u_slot.wr_read);
          value_hi = longint'(ozp_pka.u_mont_array.g_slot[0].u_slot.wr_idx_reg);
        end
        29: begin
          value_lo = longint'(ozp_pka.u_mont_array.g_slot[1].u_slot.wr_read);
          value_hi = longint'(ozp_pka.u_mont_array.g_slot[1].u_slot.wr_idx_reg);
        end
        WRAP_HEAD: begin
          value_lo[0] = ozp_pka.u_mont_array.u_wrap.wr_ptr_reg != ozp_pka.u_mont_array.u_wrap.rd_ptr_reg;
          value_lo[1] = ozp_pka.u_mont_array.u_wrap.flag_reg[ozp_pka.u_mont_array.u_wrap.rd_ptr_reg][0];
        end
        STAGE_ADDR, STAGE_WORD, STORE_GROUP, STORE_CARRY, STORE_OFFSET, STORE_BEAT, STORE_ADDR, STORE_RESPONSES: begin
          value_lo[0+:3] = ozp_pka.u_dma.u_wr.state_reg;
          value_lo[5] = ozp_pka.u_dma.u_wr.w_valid_reg;
          value_lo[8+:2] = ozp_pka.u_dma.u_wr.ctx_reg;
          value_lo[16+:8] = 8'(ozp_pka.u_dma.u_wr.fill_index_reg);
          value_lo[24+:8] = 8'(ozp_pka.u_dma.u_wr.rd_left_reg);
        end
        STORE_REQ, HELD_RESULT: begin
          value_lo[0] = ozp_pka.u_exp_seq.u_st_chan.out_valid_reg;
          value_lo[8+:8] = 8'(ozp_pka.u_exp_seq.u_st_chan.out_id_reg);
        end
        JOB_STATE: begin
          value_lo[0+:3]  = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.job_reg;
          value_lo[8+:3]  = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.job_reg;
          value_lo[16+:3] = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.job_reg;
          value_lo[24+:3] = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.job_reg;
        end
        PROGRAM_STEP: begin
          value_lo[0+:5]  = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.state_reg;
          value_lo[8+:5]  = ozp_pka.u_exp_seq.g_ctx[1].u_ctx.state_reg;
          value_lo[16+:5] = ozp_pka.u_exp_seq.g_ctx[2].u_ctx.state_reg;
          value_lo[24+:5] = ozp_pka.u_exp_seq.g_ctx[3].u_ctx.state_reg;
        end
        LOAD_BEAT, LOAD_PREV, PORT_STALL, LOAD_BEATS: begin
          value_lo[0+:3] = ozp_pka.u_dma.u_unpack.state_reg;
          value_lo[5] = ozp_pka.u_dma.skid_valid_reg;
          value_lo[4] = ozp_pka.u_dma.u_unpack.beat_valid_reg;
          value_lo[8+:2] = ozp_pka.u_dma.u_unpack.ctx_reg;
          value_lo[16+:8] = ozp_pka.u_dma.u_unpack.data_left_reg;
        end
        PORT_DROP: begin
          value_lo[0] = ozp_pka.u_dma.ld_req_valid;
          value_lo[1] = ozp_pka.u_dma.ld_req_ready;
          value_lo[8+:2] = ozp_pka.u_dma.ld_req_ctx;
        end
        SPLIT_ADDR: begin
          value_lo[0] = ozp_pka.u_dma.u_rd.split_active_reg;
          value_lo[4] = ozp_pka.u_dma.u_rd.split_active_reg;
          value_lo[8+:2] = ozp_pka.u_dma.u_rd.split_ctx_reg;
        end
        ALU_FLAGS: begin
          value_lo[0] = ozp_pka.alu_rsp_valid;
          value_lo[8+:8] = 8'(ozp_pka.u_aux_alu.op_reg);
          value_lo[16+:8] = 8'(ozp_pka.alu_rsp_ctx);
        end
        ALU_SUM: begin
          value_lo[0] = ozp_pka.u_aux_alu.u_datapath.sa_valid_reg;
          value_lo[8+:8] = 8'(ozp_pka.u_aux_alu.op_reg);
          value_lo[16+:8] = 8'(ozp_pka.u_aux_alu.ctx_reg);
        end
        ALL_RESULT_ROWS: begin
          value_lo[0+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[0].u_pe.row1_reg};
          value_hi[0] = ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg;
          value_hi[8] = ozp_pka.u_mont_array.g_pe[0].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[0].u_pe.meta_reg[1][2];
          value_lo[8+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[1].u_pe.row1_reg};
          value_hi[1] = ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg;
          value_hi[9] = ozp_pka.u_mont_array.g_pe[1].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[1].u_pe.meta_reg[1][2];
          value_lo[16+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[2].u_pe.row1_reg};
          value_hi[2] = ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg;
          value_hi[10] = ozp_pka.u_mont_array.g_pe[2].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[2].u_pe.meta_reg[1][2];
          value_lo[24+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[3].u_pe.row1_reg};
          value_hi[3] = ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg;
          value_hi[11] = ozp_pka.u_mont_array.g_pe[3].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[3].u_pe.meta_reg[1][2];
          value_lo[32+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[4].u_pe.row1_reg};
          value_hi[4] = ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg;
          value_hi[12] = ozp_pka.u_mont_array.g_pe[4].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[4].u_pe.meta_reg[1][2];
          value_lo[40+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[5].u_pe.row1_reg};
          value_hi[5] = ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg;
          value_hi[13] = ozp_pka.u_mont_array.g_pe[5].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[5].u_pe.meta_reg[1][2];
          value_lo[48+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[6].u_pe.row1_reg};
          value_hi[6] = ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg;
          value_hi[14] = ozp_pka.u_mont_array.g_pe[6].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[6].u_pe.meta_reg[1][2];
          value_lo[56+:8] = {1'b0, ozp_pka.u_mont_array.g_pe[7].u_pe.row1_reg};
          value_hi[7] = ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg;
          value_hi[15] = ozp_pka.u_mont_array.g_pe[7].u_pe.meta_reg[1][0] && ozp_pka.u_mont_array.g_pe[7].u_pe.meta_reg[1][2];
        end
        default: ;
      endcase
      if (point == LOAD_BEATS) begin
        value_lo[24+:7] = ozp_pka.u_dma.u_unpack.beats_left_reg;
        value_hi[0] = ozp_pka.u_dma.ld_req_valid;
        value_hi[8+:2] = ozp_pka.u_dma.ld_req_ctx;
        value_hi[16+:3] = ozp_pka.u_dma.load_count_reg[0];
        value_hi[20+:3] = ozp_pka.u_dma.load_count_reg[1];
        value_hi[24+:3] = ozp_pka.u_dma.load_count_reg[2];
        value_hi[28+:3] = ozp_pka.u_dma.load_count_reg[3];
      end
      if (point == STORE_RESPONSES) begin
        value_hi[0+:7] = ozp_pka.u_dma.u_wr.rsp_left_reg;
        value_hi[8] = ozp_pka.u_dma.st_req_valid;
        value_hi[16+:2] = ozp_pka.u_dma.st_req_ctx;
      end

      ozp_fault_poll(point, value_lo, value_hi, mask_lo, mask_hi);

      if (mask_lo != 0 || mask_hi != 0) begin
        case (point)
          0: begin
            force ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.pushed_rows_reg =
                ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.pushed_rows_reg ^ mask_lo[`OZP_LEN_W-1:0];
            release ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.pushed_rows_reg;
          end
          1: begin
            force ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.pushed_rows_reg =
                ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.pushed_rows_reg ^ mask_lo[`OZP_LEN_W-1:0];
            release ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.pushed_rows_reg;
          end
          2: begin
            force ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.rd_rows_reg =
                ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.rd_rows_reg ^ mask_lo[`OZP_LEN_W-1:0];
            release ozp_pka.u_mont_array.g_slot[0].u_slot.u_issue.rd_rows_reg;
          end
          3: begin
            force ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.rd_rows_reg =
                ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.rd_rows_reg ^ mask_lo[`OZP_LEN_W-1:0];
            release ozp_pka.u_mont_array.g_slot[1].u_slot.u_issue.rd_rows_reg;
          end
          4: begin
            force ozp_pka.u_mont_array.g_pe[0].u_pe.high3_reg =
                ozp_pka.u_mont_array.g_pe[0].u_pe.high3_reg ^ {mask_hi[0], mask_lo};
            release ozp_pka.u_mont_array.g_pe[0].u_pe.high3_reg;
          end
          5: begin
            force ozp_pka.u_mont_array.g_pe[1].u_pe.high3_reg =
                ozp_pka.u_mont_array.g_pe[1].u_pe.high3_reg ^ {mask_hi[0], mask_lo};
            release ozp_pka.u_mont_array.g_pe[1].u_pe.high3_reg;
          end
          6: begin
            force ozp_pka.u_mont_array.u_wrap.run_active_reg =
                ozp_pka.u_mont_array.u_wrap.run_active_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.u_wrap.run_active_reg;
          end
          7: begin
            force ozp_pka.u_mont_array.u_wrap.run_left_reg =
                ozp_pka.u_mont_array.u_wrap.run_left_reg ^ mask_lo[`OZP_LEN_W-1:0];
            release ozp_pka.u_mont_array.u_wrap.run_left_reg;
          end
          8: begin
            force ozp_pka.u_mont_array.g_pe[0].u_pe.meta_reg[1] =
                ozp_pka.u_mont_array.g_pe[0].u_pe.meta_reg[1] ^ mask_lo[5:0];
            release ozp_pka.u_mont_array.g_pe[0].u_pe.meta_reg[1];
          end
          9: begin
            force ozp_pka.u_mont_array.g_pe[1].u_pe.meta_reg[1] =
                ozp_pka.u_mont_array.g_pe[1].u_pe.meta_reg[1] ^ mask_lo[5:0];
            release ozp_pka.u_mont_array.g_pe[1].u_pe.meta_reg[1];
          end
          10: begin
            force ozp_pka.u_mont_array.g_pe[0].u_pe.q_reg =
                ozp_pka.u_mont_array.g_pe[0].u_pe.q_reg ^ mask_lo;
            release ozp_pka.u_mont_array.g_pe[0].u_pe.q_reg;
          end
          11: begin
            force ozp_pka.u_mont_array.g_pe[1].u_pe.q_reg =
                ozp_pka.u_mont_array.g_pe[1].u_pe.q_reg ^ mask_lo;
            release ozp_pka.u_mont_array.g_pe[1].u_pe.q_reg;
          end
          12: begin
            force ozp_pka.u_mont_array.g_pe[0].u_pe.word_reg =
                ozp_pka.u_mont_array.g_pe[0].u_pe.word_reg ^ mask_lo;
            release ozp_pka.u_mont_array.g_pe[0].u_pe.word_reg;
          end
          13: begin
            force ozp_pka.u_mont_array.g_pe[1].u_pe.word_reg =
                ozp_pka.u_mont_array.g_pe[1].u_pe.word_reg ^ mask_lo;
            release ozp_pka.u_mont_array.g_pe[1].u_pe.word_reg;
          end
          14: begin
            force ozp_pka.u_mont_array.u_wrap.cut_active_reg =
                ozp_pka.u_mont_array.u_wrap.cut_active_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.u_wrap.cut_active_reg;
          end
          15: begin
            force ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg;
          end
          16: begin
            force ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg;
          end
          17: begin
            force ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg;
          end
          18: begin
            force ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg;
          end
          19: begin
            force ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg;
          end
          20: begin
            force ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg;
          end
          21: begin
            force ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg;
          end
          22: begin
            force ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg =
                ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg ^ mask_lo[0];
            release ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg;
          end
          default: ;
        endcase
        if (point == 24 && mask_lo != 0) begin
          force ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[0] = ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[0] ^ mask_lo[`OZP_LEN_W-1:0];
          release ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[0];
        end
        if (point == 24 && mask_hi != 0) begin
          force ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[1] = ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[1] ^ mask_hi[`OZP_LEN_W-1:0];
          release ozp_pka.u_mont_array.g_slot[0].u_slot.u_check.rows_reg[1];
        end
        if (point == 25 && mask_lo != 0) begin
          force ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[0] = ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[0] ^ mask_lo[`OZP_LEN_W-1:0];
          release ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[0];
        end
        if (point == 25 && mask_hi != 0) begin
          force ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[1] = ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[1] ^ mask_hi[`OZP_LEN_W-1:0];
          release ozp_pka.u_mont_array.g_slot[1].u_slot.u_check.rows_reg[1];
        end
        if (point == 26) begin
          force ozp_pka.u_mont_array.u_wrap.out_valid_reg =
              ozp_pka.u_mont_array.u_wrap.out_valid_reg ^ mask_lo[0];
          release ozp_pka.u_mont_array.u_wrap.out_valid_reg;
        end
        if (point == 27) begin
          force ozp_pka.u_mont_array.u_wrap.rd_ptr_reg =
              ozp_pka.u_mont_array.u_wrap.rd_ptr_reg ^ mask_lo[$bits(ozp_pka.u_mont_array.u_wrap.rd_ptr_reg)-1:0];
          release ozp_pka.u_mont_array.u_wrap.rd_ptr_reg;
        end
        // An entry has no port to force, so the flipped flags are written
        // into it and stay until the entry is written again.
        if (point == WRAP_HEAD) begin
          ozp_pka.u_mont_array.u_wrap.flag_reg[ozp_pka.u_mont_array.u_wrap.rd_ptr_reg] =
              ozp_pka.u_mont_array.u_wrap.flag_reg[ozp_pka.u_mont_array.u_wrap.rd_ptr_reg] ^
              {1'b0, mask_lo[2:0]};
        end
        if (point == ALU_SUM) begin
          force ozp_pka.u_aux_alu.u_datapath.sa_r1_reg = ozp_pka.u_aux_alu.u_datapath.sa_r1_reg ^ mask_lo;
          release ozp_pka.u_aux_alu.u_datapath.sa_r1_reg;
        end
        if (point == STAGE_ADDR) begin
          force ozp_pka.u_dma.u_wr.rd_addr_reg = ozp_pka.u_dma.u_wr.rd_addr_reg ^ mask_lo[`OZP_SADDR_W-1:0];
          release ozp_pka.u_dma.u_wr.rd_addr_reg;
        end
        if (point == STAGE_WORD) stage_flip(int'(mask_hi), mask_lo);
        if (point == LOAD_BEAT) begin
          force ozp_pka.u_dma.u_unpack.beat_reg = ozp_pka.u_dma.u_unpack.beat_reg ^ {mask_hi, mask_lo};
          release ozp_pka.u_dma.u_unpack.beat_reg;
        end
        if (point == LOAD_PREV && mask_lo != 0) begin
          force ozp_pka.u_dma.u_unpack.prev_reg = ozp_pka.u_dma.u_unpack.prev_reg ^ mask_lo;
          release ozp_pka.u_dma.u_unpack.prev_reg;
        end
        if (point == LOAD_PREV && mask_hi != 0) begin
          force ozp_pka.u_dma.u_unpack.shift_reg = ozp_pka.u_dma.u_unpack.shift_reg ^ mask_hi[3:0];
          release ozp_pka.u_dma.u_unpack.shift_reg;
        end
        if (point == LOAD_BEATS) begin
          force ozp_pka.u_dma.u_unpack.beats_left_reg = ozp_pka.u_dma.u_unpack.beats_left_reg ^ mask_lo[6:0];
          release ozp_pka.u_dma.u_unpack.beats_left_reg;
        end
        if (point == STORE_RESPONSES) begin
          force ozp_pka.u_dma.u_wr.rsp_left_reg = ozp_pka.u_dma.u_wr.rsp_left_reg ^ mask_lo[`OZP_LEN_W-1:0];
          release ozp_pka.u_dma.u_wr.rsp_left_reg;
        end
        if (point == PORT_DROP) begin
          drop_held = 1'b1;
          drop_mask = NC'(1) << mask_hi[1:0];
          force ozp_pka.u_dma.ctx_drop = ozp_pka.u_fault_mgr.fm_stop ^ drop_mask;
        end
        if (point == PORT_STALL && stall_left == 0) begin
          stall_left = int'(mask_lo);
          force ozp_pka.u_dma.sreq_valid = 1'b0;
          force ozp_pka.u_dma.sreq_ready = 1'b0;
        end
        if (point == STORE_GROUP) begin
          force ozp_pka.u_dma.u_wr.group_reg = ozp_pka.u_dma.u_wr.group_reg ^ {mask_hi, mask_lo};
          release ozp_pka.u_dma.u_wr.group_reg;
        end
        if (point == STORE_CARRY) begin
          force ozp_pka.u_dma.u_wr.carry_reg = ozp_pka.u_dma.u_wr.carry_reg ^ {mask_hi, mask_lo};
          release ozp_pka.u_dma.u_wr.carry_reg;
        end
        if (point == STORE_OFFSET) begin
          force ozp_pka.u_dma.u_wr.offset_reg = ozp_pka.u_dma.u_wr.offset_reg ^ mask_lo[3:0];
          release ozp_pka.u_dma.u_wr.offset_reg;
        end
        if (point == STORE_BEAT) begin
          force ozp_pka.u_dma.u_wr.w_data_reg = ozp_pka.u_dma.u_wr.w_data_reg ^ {mask_hi, mask_lo};
          release ozp_pka.u_dma.u_wr.w_data_reg;
        end
        if (point == STORE_ADDR) begin
          force ozp_pka.u_dma.u_wr.aw_addr_reg = ozp_pka.u_dma.u_wr.aw_addr_reg ^ mask_lo[`OZP_AXI_AW-5:0];
          release ozp_pka.u_dma.u_wr.aw_addr_reg;
        end
        if (point == HELD_RESULT && !mask_hi[8]) held_result_flip(int'(mask_hi), mask_lo);
        if (point == HELD_RESULT && mask_hi[8]) begin
          force ozp_pka.u_exp_seq.u_st_chan.out_data_reg = ozp_pka.u_exp_seq.u_st_chan.out_data_reg ^
              ($bits(ozp_pka.u_exp_seq.u_st_chan.out_data_reg)'(mask_lo) <<
               ($bits(ozp_pka.u_exp_seq.u_st_chan.out_data_reg) - `OZP_SADDR_W - `OZP_LEN_W - `OZP_AXI_AW));
          release ozp_pka.u_exp_seq.u_st_chan.out_data_reg;
        end
        if (point == SPLIT_ADDR) begin
          force ozp_pka.u_dma.u_rd.split_addr_reg =
              ozp_pka.u_dma.u_rd.split_addr_reg ^ mask_lo[`OZP_AXI_AW-5:0];
          release ozp_pka.u_dma.u_rd.split_addr_reg;
        end
        if (point == JOB_STATE) job_flip(int'(mask_hi), mask_lo[2:0]);
        if (point == PROGRAM_STEP) step_flip(int'(mask_hi), mask_lo[4:0]);
        if (point == ALU_FLAGS && mask_lo[0]) begin
          force ozp_pka.u_aux_alu.u_datapath.carry1_reg = ~ozp_pka.u_aux_alu.u_datapath.carry1_reg;
          release ozp_pka.u_aux_alu.u_datapath.carry1_reg;
        end
        if (point == ALU_FLAGS && mask_lo[1]) begin
          force ozp_pka.u_aux_alu.u_datapath.flag_odd_reg = ~ozp_pka.u_aux_alu.u_datapath.flag_odd_reg;
          release ozp_pka.u_aux_alu.u_datapath.flag_odd_reg;
        end
        if (point == ALU_FLAGS && mask_lo[2]) begin
          force ozp_pka.u_aux_alu.u_datapath.flag_zero_reg = ~ozp_pka.u_aux_alu.u_datapath.flag_zero_reg;
          release ozp_pka.u_aux_alu.u_datapath.flag_zero_reg;
        end
        if (point == STORE_REQ) begin
          force ozp_pka.u_exp_seq.u_st_chan.out_data_reg = ozp_pka.u_exp_seq.u_st_chan.out_data_reg ^
              ($bits(ozp_pka.u_exp_seq.u_st_chan.out_data_reg)'(mask_lo[`OZP_SADDR_W-1:0]) <<
               ($bits(ozp_pka.u_exp_seq.u_st_chan.out_data_reg) - `OZP_SADDR_W));
          release ozp_pka.u_exp_seq.u_st_chan.out_data_reg;
        end
        if (point == RESULT_BUFFER || point == RESULT_BUFFER + 1) begin
          buffer_flip(point - RESULT_BUFFER, int'(mask_hi), mask_lo);
        end
        if (point == ALL_RESULT_ROWS && mask_lo[0]) begin
          force ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[0].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[1]) begin
          force ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[1].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[2]) begin
          force ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[2].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[3]) begin
          force ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[3].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[4]) begin
          force ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[4].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[5]) begin
          force ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[5].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[6]) begin
          force ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[6].u_pe.result_row_reg;
        end
        if (point == ALL_RESULT_ROWS && mask_lo[7]) begin
          force ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg =
              ~ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg;
          release ozp_pka.u_mont_array.g_pe[7].u_pe.result_row_reg;
        end
      end
    end
  end

  // STORE PORT STALL
  int stall_left = 0;

  always @(negedge clk) begin
    if (stall_left > 0) begin
      stall_left = stall_left - 1;
      if (stall_left == 0) begin
        release ozp_pka.u_dma.sreq_valid;
        release ozp_pka.u_dma.sreq_ready;
      end
    end
  end

  // STAGED WORD FLIPS
  // Only the first eight entries can be named, which covers the head of the
  // buffer at every point of a store.
  task automatic stage_flip(input int index, input longint bits);
    case (index)
      0: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[0] = ozp_pka.u_dma.u_wr.u_stage.word_reg[0] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[0];
      end
      1: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[1] = ozp_pka.u_dma.u_wr.u_stage.word_reg[1] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[1];
      end
      2: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[2] = ozp_pka.u_dma.u_wr.u_stage.word_reg[2] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[2];
      end
      3: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[3] = ozp_pka.u_dma.u_wr.u_stage.word_reg[3] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[3];
      end
      4: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[4] = ozp_pka.u_dma.u_wr.u_stage.word_reg[4] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[4];
      end
      5: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[5] = ozp_pka.u_dma.u_wr.u_stage.word_reg[5] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[5];
      end
      6: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[6] = ozp_pka.u_dma.u_wr.u_stage.word_reg[6] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[6];
      end
      default: begin
        force ozp_pka.u_dma.u_wr.u_stage.word_reg[7] = ozp_pka.u_dma.u_wr.u_stage.word_reg[7] ^ bits;
        release ozp_pka.u_dma.u_wr.u_stage.word_reg[7];
      end
    endcase
  endtask

  // JOB STATE FLIPS
  task automatic job_flip(input int ctx_index, input logic [2:0] bits);
    case (ctx_index)
      0: begin
        force ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.job_reg = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.job_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.job_reg;
      end
      1: begin
        force ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.job_reg = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.job_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.job_reg;
      end
      2: begin
        force ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.job_reg = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.job_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.job_reg;
      end
      default: begin
        force ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.job_reg = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.job_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.job_reg;
      end
    endcase
  endtask

  // HELD PTR_RESULT FLIPS
  task automatic held_result_flip(input int ctx_index, input longint bits);
    case (ctx_index)
      0: begin
        force ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_job.ptr_result_reg = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_job.ptr_result_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_job.ptr_result_reg;
      end
      1: begin
        force ozp_pka.u_exp_seq.g_ctx[1].u_ctx.u_job.ptr_result_reg = ozp_pka.u_exp_seq.g_ctx[1].u_ctx.u_job.ptr_result_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[1].u_ctx.u_job.ptr_result_reg;
      end
      2: begin
        force ozp_pka.u_exp_seq.g_ctx[2].u_ctx.u_job.ptr_result_reg = ozp_pka.u_exp_seq.g_ctx[2].u_ctx.u_job.ptr_result_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[2].u_ctx.u_job.ptr_result_reg;
      end
      default: begin
        force ozp_pka.u_exp_seq.g_ctx[3].u_ctx.u_job.ptr_result_reg = ozp_pka.u_exp_seq.g_ctx[3].u_ctx.u_job.ptr_result_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[3].u_ctx.u_job.ptr_result_reg;
      end
    endcase
  endtask

  // PROGRAM STEP FLIPS
  task automatic step_flip(input int ctx_index, input logic [4:0] bits);
    case (ctx_index)
      0: begin
        force ozp_pka.u_exp_seq.g_ctx[0].u_ctx.state_reg = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.state_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[0].u_ctx.state_reg;
      end
      1: begin
        force ozp_pka.u_exp_seq.g_ctx[1].u_ctx.state_reg = ozp_pka.u_exp_seq.g_ctx[1].u_ctx.state_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[1].u_ctx.state_reg;
      end
      2: begin
        force ozp_pka.u_exp_seq.g_ctx[2].u_ctx.state_reg = ozp_pka.u_exp_seq.g_ctx[2].u_ctx.state_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[2].u_ctx.state_reg;
      end
      default: begin
        force ozp_pka.u_exp_seq.g_ctx[3].u_ctx.state_reg = ozp_pka.u_exp_seq.g_ctx[3].u_ctx.state_reg ^ bits;
        release ozp_pka.u_exp_seq.g_ctx[3].u_ctx.state_reg;
      end
    endcase
  endtask

  // RESULT BUFFER DEPOSITS
  // Word w of a buffer sits in macro row w / 128. A macro has no port to
  // force, so the flipped word is written into its model.
  task automatic buffer_flip(input int slot_index, input int address, input longint bits);
    int word;
    word = address % 128;
    case ({slot_index[0], address >= 256, (address % 256) >= 128})
      3'b000: ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] ^ bits;
      3'b001: ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] ^ bits;
      3'b010: ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] ^ bits;
      3'b011: ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] ^ bits;
      3'b100: ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] ^ bits;
      3'b101: ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] ^ bits;
      3'b110: ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem[word] ^ bits;
      default: ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] =
          ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem[word] ^ bits;
    endcase
  endtask

  // SLOT BUFFER READS
  // Every word of every slot macro goes to the testbench on request, for the
  // checks that a released context leaves nothing behind. Buffer numbers are
  // 11 per slot in the order below.
  import "DPI-C" function int ozp_fault_peek_wanted(input int unit);
  import "DPI-C" function void ozp_fault_buffer_word(
    input int     buffer,
    input int     word,
    input longint value
  );

`define OZP_PEEK_MACRO(ID, PATH) \
  for (index = 0; index < 128; index = index + 1) ozp_fault_buffer_word(ID, index, longint'(PATH[index]));

  integer index;
  always @(negedge clk) begin
    if (ozp_fault_peek_wanted(0) != 0) begin
      `OZP_PEEK_MACRO(0, ozp_pka.u_mont_array.g_slot[0].u_slot.u_mod_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(1, ozp_pka.u_mont_array.g_slot[0].u_slot.g_a_stage[0].u_a_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(2, ozp_pka.u_mont_array.g_slot[0].u_slot.g_a_stage[1].u_a_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(3, ozp_pka.u_mont_array.g_slot[0].u_slot.u_b_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(4, ozp_pka.u_mont_array.g_slot[0].u_slot.u_b_stage.gen_macro.gen_row[1].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(5, ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_a.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(6, ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_b.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(7, ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(8, ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(9, ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(10, ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(11, ozp_pka.u_mont_array.g_slot[1].u_slot.u_mod_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(12, ozp_pka.u_mont_array.g_slot[1].u_slot.g_a_stage[0].u_a_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(13, ozp_pka.u_mont_array.g_slot[1].u_slot.g_a_stage[1].u_a_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(14, ozp_pka.u_mont_array.g_slot[1].u_slot.u_b_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(15, ozp_pka.u_mont_array.g_slot[1].u_slot.u_b_stage.gen_macro.gen_row[1].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(16, ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_a.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(17, ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_b.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(18, ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(19, ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(20, ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem)
      `OZP_PEEK_MACRO(21, ozp_pka.u_mont_array.g_slot[1].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem)
    end
  end

`undef OZP_PEEK_MACRO

  // STORE WORDS
  // A store word is the 72-bit code in the low bits of a pair of 39-bit
  // macros. Bank b holds context b / 2, half b % 2. Flips go straight into the
  // macro model, which has no port to force.
  genvar bank;
  generate
    for (bank = 0; bank < 2 * NC; bank = bank + 1) begin : g_bank
      int     command;
      int     word;
      longint flip_lo;
      longint flip_hi;
      integer index;

      always @(negedge clk) begin
        command = ozp_fault_store_cmd(bank, word, flip_lo, flip_hi);
        if (command == 1) begin
          ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_lo.mem[word[10:0]] =
              ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_lo.mem[word[10:0]] ^ flip_lo[38:0];
          ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_hi.mem[word[10:0]] =
              ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_hi.mem[word[10:0]] ^ flip_hi[38:0];
        end else if (command == 2) begin
          for (index = 0; index < `OZP_BANK_WORDS; index = index + 1) begin
            ozp_fault_store_word(
                bank, index,
                longint'(ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_lo.mem[index]),
                longint'(ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_hi.mem[index]));
          end
        end
      end
    end
  endgenerate


  // POINTS 80 TO 89
  // Served through their own DPI calls. A net held for one cycle is forced at
  // one falling edge and released at the next.
  //
  //  index  register                                           width
  //  80     u_aux_alu.state_reg                                 4    ALU state
  //  81     u_aux_alu.u_buffer.dirty_top_reg                    8    highest ALU buffer word written
  //  82     u_aux_alu.u_buffer.zero_reg                         8    ALU wipe counter
  //  83     u_aux_alu.u_port.wr_done_reg                        8    words written by the ALU's write pass
  //         80 to 83 are polled with the ALU state in bits 0 to 3 of the low word,
  //         owned_reg in bit 4, ctx_reg in bits 8 and 9, op_reg in bits 16 to 19,
  //         fm_stop in bits 24 to 27, rsp_valid in bit 28, and the flipped
  //         register in the high word
  //  84     u_fault_mgr.g_ctx[i].u_ctx.pool_reg                 2    pool state of context i,
  //         from the mask's high word
  //  85     ctx_clean                                           4    held for one cycle, the mask
  //         sets bits. 84 and 85 are polled with context i's pool state in bits
  //         8i and 8i + 1 of the low word, ctx_clean in bits 32 to 35, ctx_alloc in
  //         bit 36 and ctx_alloc_id in bits 40 and 41.
  //  86     u_opstore.gen_bank[b].u_bank.scrub_word_reg         11   scrub address of bank b,
  //         from the mask's high word, polled with the scrub_active_reg of the eight
  //         banks in bits 0 to 7 of the low word and the scrub addresses of banks 0
  //         and 1 in bits 0 to 10 and 16 to 26 of the high word
  //  87     dma_burst                                           4    held for one cycle, the mask
  //         sets bits, polled with wd_start in bit 0 and wd_start_ctx in bits 8 and 9
  //         of the low word and the watchdog bounds (bound_reg) of contexts 0 and 1 in
  //         the high word
  //
  // Request 98 counts the nonzero words of the ALU working buffer, and 99 those
  // of every store bank.
  import "DPI-C" function int ozp_fault_unit_armed();
  import "DPI-C" function void ozp_fault_unit_poll(
    input  int     point,
    input  longint value_lo,
    input  longint value_hi,
    output longint mask_lo,
    output longint mask_hi
  );
  import "DPI-C" function void ozp_fault_unit_count(
    input int area,
    input int nonzero,
    input int first
  );

  localparam UNIT_ALU_STATE = 80;
  localparam UNIT_ALU_TOP = 81;
  localparam UNIT_ALU_ZERO = 82;
  localparam UNIT_ALU_DONE = 83;
  localparam UNIT_POOL = 84;
  localparam UNIT_CLEAN = 85;
  localparam UNIT_SCRUB_WORD = 86;
  localparam UNIT_BURST = 87;
  localparam UNIT_COUNT_ALU = 98;
  localparam UNIT_COUNT_STORE = 99;

  int     unit_point;
  longint unit_lo;
  longint unit_hi;
  longint unit_mask_lo;
  longint unit_mask_hi;
  int     unit_nonzero;
  int     unit_first;
  integer unit_index;
  reg     clean_held;
  reg     burst_held;

  initial begin
    clean_held = 1'b0;
    burst_held = 1'b0;
  end

  always @(negedge clk) begin
    if (clean_held) begin
      release ozp_pka.ctx_clean;
      clean_held = 1'b0;
    end
    if (burst_held) begin
      release ozp_pka.dma_burst;
      burst_held = 1'b0;
    end

    unit_point = ozp_fault_unit_armed();
    if (unit_point >= UNIT_ALU_STATE && unit_point <= UNIT_BURST) begin
      unit_lo = 0;
      unit_hi = 0;
      case (unit_point)
        UNIT_ALU_STATE, UNIT_ALU_TOP, UNIT_ALU_ZERO, UNIT_ALU_DONE: begin
          unit_lo[0+:4]  = ozp_pka.u_aux_alu.state_reg;
          unit_lo[4]     = ozp_pka.u_aux_alu.owned_reg;
          unit_lo[8+:2]  = ozp_pka.u_aux_alu.ctx_reg;
          unit_lo[16+:4] = ozp_pka.u_aux_alu.op_reg;
          unit_lo[24+:4] = ozp_pka.fm_stop;
          unit_lo[28]    = ozp_pka.alu_rsp_valid;
          if (unit_point == UNIT_ALU_STATE) unit_hi[0+:4] = ozp_pka.u_aux_alu.state_reg;
          if (unit_point == UNIT_ALU_TOP) unit_hi[0+:8] = ozp_pka.u_aux_alu.u_buffer.dirty_top_reg;
          if (unit_point == UNIT_ALU_ZERO) unit_hi[0+:8] = ozp_pka.u_aux_alu.u_buffer.zero_reg;
          if (unit_point == UNIT_ALU_DONE) unit_hi[0+:8] = ozp_pka.u_aux_alu.u_port.wr_done_reg;
        end
        UNIT_POOL, UNIT_CLEAN: begin
          unit_lo[0+:2]  = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.pool_reg;
          unit_lo[8+:2]  = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.pool_reg;
          unit_lo[16+:2] = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.pool_reg;
          unit_lo[24+:2] = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.pool_reg;
          unit_lo[32+:4] = ozp_pka.ctx_clean;
          unit_lo[36]    = ozp_pka.ctx_alloc;
          unit_lo[40+:2] = ozp_pka.ctx_alloc_id;
        end
        UNIT_SCRUB_WORD: begin
          unit_lo[0] = ozp_pka.u_opstore.gen_bank[0].u_bank.scrub_active_reg;
          unit_lo[1] = ozp_pka.u_opstore.gen_bank[1].u_bank.scrub_active_reg;
          unit_lo[2] = ozp_pka.u_opstore.gen_bank[2].u_bank.scrub_active_reg;
          unit_lo[3] = ozp_pka.u_opstore.gen_bank[3].u_bank.scrub_active_reg;
          unit_lo[4] = ozp_pka.u_opstore.gen_bank[4].u_bank.scrub_active_reg;
          unit_lo[5] = ozp_pka.u_opstore.gen_bank[5].u_bank.scrub_active_reg;
          unit_lo[6] = ozp_pka.u_opstore.gen_bank[6].u_bank.scrub_active_reg;
          unit_lo[7] = ozp_pka.u_opstore.gen_bank[7].u_bank.scrub_active_reg;
          unit_hi[0+:11]  = ozp_pka.u_opstore.gen_bank[0].u_bank.scrub_word_reg;
          unit_hi[16+:11] = ozp_pka.u_opstore.gen_bank[1].u_bank.scrub_word_reg;
        end
        default: begin
          unit_lo[0]      = ozp_pka.wd_start;
          unit_lo[8+:2]   = ozp_pka.wd_start_ctx;
          unit_hi[0+:32]  = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.bound_reg;
          unit_hi[32+:32] = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.bound_reg;
        end
      endcase

      ozp_fault_unit_poll(unit_point, unit_lo, unit_hi, unit_mask_lo, unit_mask_hi);

      if (unit_mask_lo != 0) begin
        case (unit_point)
          UNIT_ALU_STATE: begin
            force ozp_pka.u_aux_alu.state_reg = ozp_pka.u_aux_alu.state_reg ^ unit_mask_lo[3:0];
            release ozp_pka.u_aux_alu.state_reg;
          end
          UNIT_ALU_TOP: begin
            force ozp_pka.u_aux_alu.u_buffer.dirty_top_reg = ozp_pka.u_aux_alu.u_buffer.dirty_top_reg ^ unit_mask_lo[7:0];
            release ozp_pka.u_aux_alu.u_buffer.dirty_top_reg;
          end
          UNIT_ALU_ZERO: begin
            force ozp_pka.u_aux_alu.u_buffer.zero_reg = ozp_pka.u_aux_alu.u_buffer.zero_reg ^ unit_mask_lo[7:0];
            release ozp_pka.u_aux_alu.u_buffer.zero_reg;
          end
          UNIT_ALU_DONE: begin
            force ozp_pka.u_aux_alu.u_port.wr_done_reg = ozp_pka.u_aux_alu.u_port.wr_done_reg ^ unit_mask_lo[7:0];
            release ozp_pka.u_aux_alu.u_port.wr_done_reg;
          end
          UNIT_POOL: pool_flip(int'(unit_mask_hi), unit_mask_lo[1:0]);
          UNIT_CLEAN: begin
            force ozp_pka.ctx_clean = ozp_pka.ctx_clean | unit_mask_lo[NC-1:0];
            clean_held = 1'b1;
          end
          UNIT_SCRUB_WORD: scrub_word_flip(int'(unit_mask_hi), unit_mask_lo[`OZP_BANK_AW-1:0]);
          default: begin
            force ozp_pka.dma_burst = ozp_pka.dma_burst | unit_mask_lo[NC-1:0];
            burst_held = 1'b1;
          end
        endcase
      end
    end else if (unit_point == UNIT_COUNT_ALU) begin
      unit_nonzero = 0;
      unit_first = -1;
      for (unit_index = 0; unit_index < 130; unit_index = unit_index + 1) begin
        if ((unit_index < 128 ? ozp_pka.u_aux_alu.u_buffer.u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[unit_index]
             : ozp_pka.u_aux_alu.u_buffer.u_ram.gen_macro.gen_row[1].gen_col[0].u_macro.mem[unit_index - 128]) != 64'd0) begin
          if (unit_first < 0) unit_first = unit_index;
          unit_nonzero = unit_nonzero + 1;
        end
      end
      ozp_fault_unit_count(0, unit_nonzero, unit_first);
    end else if (unit_point == UNIT_COUNT_STORE) begin
      store_count(0);
      store_count(1);
      store_count(2);
      store_count(3);
      store_count(4);
      store_count(5);
      store_count(6);
      store_count(7);
    end
  end

  // POOL STATE FLIPS
  task automatic pool_flip(input int ctx_index, input logic [1:0] bits);
    case (ctx_index)
      0: begin
        force ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.pool_reg = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.pool_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.pool_reg;
      end
      1: begin
        force ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.pool_reg = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.pool_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.pool_reg;
      end
      2: begin
        force ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.pool_reg = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.pool_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.pool_reg;
      end
      default: begin
        force ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.pool_reg = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.pool_reg ^ bits;
        release ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.pool_reg;
      end
    endcase
  endtask

  // SCRUB ADDRESS FLIPS
  task automatic scrub_word_flip(input int bank_index, input logic [`OZP_BANK_AW-1:0] bits);
    case (bank_index)
      0: begin
        force ozp_pka.u_opstore.gen_bank[0].u_bank.scrub_word_reg = ozp_pka.u_opstore.gen_bank[0].u_bank.scrub_word_reg ^ bits;
        release ozp_pka.u_opstore.gen_bank[0].u_bank.scrub_word_reg;
      end
      default: begin
        force ozp_pka.u_opstore.gen_bank[1].u_bank.scrub_word_reg = ozp_pka.u_opstore.gen_bank[1].u_bank.scrub_word_reg ^ bits;
        release ozp_pka.u_opstore.gen_bank[1].u_bank.scrub_word_reg;
      end
    endcase
  endtask

  // STORE WORD COUNTS
  // Area 1 + b gives bank b. A word counts when either of its macros holds a
  // set bit in the 39 bits that the code uses.
  task automatic store_count(input int bank_index);
    int nonzero;
    int first;
    nonzero = 0;
    first = -1;
    for (int word = 0; word < `OZP_BANK_WORDS; word++) begin
      logic [38:0] low;
      logic [38:0] high;
      case (bank_index)
        0: begin
          low  = ozp_pka.u_opstore.gen_bank[0].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[0].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        1: begin
          low  = ozp_pka.u_opstore.gen_bank[1].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[1].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        2: begin
          low  = ozp_pka.u_opstore.gen_bank[2].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[2].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        3: begin
          low  = ozp_pka.u_opstore.gen_bank[3].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[3].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        4: begin
          low  = ozp_pka.u_opstore.gen_bank[4].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[4].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        5: begin
          low  = ozp_pka.u_opstore.gen_bank[5].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[5].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        6: begin
          low  = ozp_pka.u_opstore.gen_bank[6].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[6].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
        default: begin
          low  = ozp_pka.u_opstore.gen_bank[7].u_bank.u_ram.gen_macro.u_macro_lo.mem[word];
          high = ozp_pka.u_opstore.gen_bank[7].u_bank.u_ram.gen_macro.u_macro_hi.mem[word];
        end
      endcase
      if (low != 39'd0 || high != 39'd0) begin
        if (first < 0) first = word;
        nonzero++;
      end
    end
    ozp_fault_unit_count(1 + bank_index, nonzero, first);
  endtask

  // POINTS 90 TO 94
  // Ring manager registers, served through their own DPI calls.
  //
  //  index  register                                           width
  //  90     u_ring_mgr.cpl_state_reg                            3    completion engine state
  //  91     u_ring_mgr.g_ring[0].cq_tail_reg                    12   completion tail of ring 0
  //  92     u_ring_mgr.g_ring[0].drop_reg                       1    ring 0 reset pending
  //         All three are polled with cpl_state_reg in bits 0 to 2 of the low word,
  //         cpl_ring_reg in bits 8 to 10, the state of ring 0 in bits 16 to 18
  //         and cq_tail_reg of ring 0 in bits 32 to 43.
  import "DPI-C" function int ozp_fault_ring_armed();
  import "DPI-C" function void ozp_fault_ring_poll(
    input  int     point,
    input  longint value_lo,
    output longint mask_lo
  );
  localparam RING_CPL_STATE = 90;
  localparam RING_CQ_TAIL = 91;
  localparam RING_DROP = 92;
  int     ring_point;
  longint ring_lo;
  longint ring_mask;

  always @(negedge clk) begin
    ring_point = ozp_fault_ring_armed();
    if (ring_point >= RING_CPL_STATE && ring_point <= RING_DROP) begin
      ring_lo = 0;
      ring_lo[0+:3] = ozp_pka.u_ring_mgr.cpl_state_reg;
      ring_lo[8+:3] = ozp_pka.u_ring_mgr.cpl_ring_reg;
      ring_lo[16+:3] = ozp_pka.u_ring_mgr.g_ring[0].state_reg;
      ring_lo[32+:`OZP_PTR_W] = ozp_pka.u_ring_mgr.g_ring[0].cq_tail_reg;
      ozp_fault_ring_poll(ring_point, ring_lo, ring_mask);
      if (ring_mask != 0 && ring_point == RING_CPL_STATE) begin
        force ozp_pka.u_ring_mgr.cpl_state_reg = ozp_pka.u_ring_mgr.cpl_state_reg ^ ring_mask[2:0];
        release ozp_pka.u_ring_mgr.cpl_state_reg;
      end
      if (ring_mask != 0 && ring_point == RING_CQ_TAIL) begin
        force ozp_pka.u_ring_mgr.g_ring[0].cq_tail_reg =
            ozp_pka.u_ring_mgr.g_ring[0].cq_tail_reg ^ ring_mask[`OZP_PTR_W-1:0];
        release ozp_pka.u_ring_mgr.g_ring[0].cq_tail_reg;
      end
      if (ring_mask != 0 && ring_point == RING_DROP) begin
        force ozp_pka.u_ring_mgr.g_ring[0].drop_reg = ~ozp_pka.u_ring_mgr.g_ring[0].drop_reg;
        release ozp_pka.u_ring_mgr.g_ring[0].drop_reg;
      end
    end
  end

  // POINTS 88 AND 89
  //  index  register                                           width
  //  88     u_fault_mgr.g_ctx[i].u_ctx.abort_pending_reg       1    held abort of context i
  //  89     u_fault_mgr.g_ctx[i].u_ctx.scrub_req_reg           1    scrub request of context i
  //         Context i comes from the mask's high word. Both are polled with
  //         context i's job state in bits 8i to 8i + 2 and its pool state in
  //         bits 8i + 4 and 8i + 5 of the low word.
  import "DPI-C" function int ozp_fault_fm_armed();
  import "DPI-C" function void ozp_fault_fm_poll(
    input  int     point,
    input  longint value_lo,
    output longint mask_lo,
    output longint mask_hi
  );

  localparam FM_ABORT_PENDING = 88;
  localparam FM_SCRUB_REQ = 89;

  int     fm_point;
  longint fm_value;
  longint fm_mask_lo;
  longint fm_mask_hi;

  always @(negedge clk) begin
    fm_point = ozp_fault_fm_armed();
    if (fm_point == FM_ABORT_PENDING || fm_point == FM_SCRUB_REQ) begin
      fm_value = 0;
      fm_value[0+:3]  = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.job_reg;
      fm_value[4+:2]  = ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.pool_reg;
      fm_value[8+:3]  = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.job_reg;
      fm_value[12+:2] = ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.pool_reg;
      fm_value[16+:3] = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.job_reg;
      fm_value[20+:2] = ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.pool_reg;
      fm_value[24+:3] = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.job_reg;
      fm_value[28+:2] = ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.pool_reg;
      ozp_fault_fm_poll(fm_point, fm_value, fm_mask_lo, fm_mask_hi);
      if (fm_mask_lo[0]) begin
        if (fm_point == FM_ABORT_PENDING) abort_pending_flip(int'(fm_mask_hi));
        else scrub_req_flip(int'(fm_mask_hi));
      end
    end
  end

  // HELD ABORT FLIPS
  task automatic abort_pending_flip(input int ctx_index);
    case (ctx_index)
      0: begin
        force ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.abort_pending_reg = !ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.abort_pending_reg;
        release ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.abort_pending_reg;
      end
      1: begin
        force ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.abort_pending_reg = !ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.abort_pending_reg;
        release ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.abort_pending_reg;
      end
      2: begin
        force ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.abort_pending_reg = !ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.abort_pending_reg;
        release ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.abort_pending_reg;
      end
      default: begin
        force ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.abort_pending_reg = !ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.abort_pending_reg;
        release ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.abort_pending_reg;
      end
    endcase
  endtask

  // SCRUB REQUEST FLIPS
  task automatic scrub_req_flip(input int ctx_index);
    case (ctx_index)
      0: begin
        force ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.scrub_req_reg = !ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.scrub_req_reg;
        release ozp_pka.u_fault_mgr.g_ctx[0].u_ctx.scrub_req_reg;
      end
      1: begin
        force ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.scrub_req_reg = !ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.scrub_req_reg;
        release ozp_pka.u_fault_mgr.g_ctx[1].u_ctx.scrub_req_reg;
      end
      2: begin
        force ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.scrub_req_reg = !ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.scrub_req_reg;
        release ozp_pka.u_fault_mgr.g_ctx[2].u_ctx.scrub_req_reg;
      end
      default: begin
        force ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.scrub_req_reg = !ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.scrub_req_reg;
        release ozp_pka.u_fault_mgr.g_ctx[3].u_ctx.scrub_req_reg;
      end
    endcase
  endtask

  // TABLE, WINDOW AND ADDRESS POINTS
  // Points 60 to 69 act on context 0's first chain engine and on slot 0, and
  // their cases check that the job runs there. Every point is polled with the
  // same two words:
  //   low   4:0 program step, 7:5 squaring counter, 9:8 window queue count,
  //         21:10 queue0_reg, 24:22 loader state, 31:25 loader word index,
  //         45:32 ld_aaddr_reg, 46 writer busy, 47 B word read, 48 slot free,
  //         50:49 slot context, 53:51 window reader state, 56:54 its engine,
  //         57 window answer, 59:58 B source of the issuing product
  //   high  13:0 wr_addr_reg, 21:14 writer word index, 28:22 B word index,
  //         29 command queued, 32:30 products taken, 35:33 products written,
  //         38:36 FOLD program step, 41:39 FOLD squaring counter, 42 FOLD's ALU answer
  import "DPI-C" function int ozp_table_armed();
  import "DPI-C" function void ozp_table_poll(
    input  int     point,
    input  longint value_lo,
    input  longint value_hi,
    output longint mask_lo,
    output longint mask_hi
  );
  import "DPI-C" function void ozp_table_event(
    input int kind,
    input int arg0,
    input int arg1,
    input int arg2
  );

  int     table_point;
  longint table_lo;
  longint table_hi;
  longint table_mask_lo;
  longint table_mask_hi;

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) ozp_table_event(EV_JOB, int'(job_ctx), int'(job_tag), 0);
      for (slot = 0; slot < NS; slot = slot + 1) begin
        if (det_valid[slot])
          ozp_table_event(EV_DET, slot, int'(det_code[2*slot+:2]), int'(slot_ctx[`OZP_CTX_W*slot+:`OZP_CTX_W]));
      end
      for (ctx = 0; ctx < NC; ctx = ctx + 1) begin
        if (fm_stop[ctx]) ozp_table_event(EV_STOP, ctx, 0, 0);
      end
    end
  end

  always @(negedge clk) begin
    table_point = ozp_table_armed();
    if (table_point >= 60 && table_point < 70) begin
      table_lo = 0;
      table_hi = 0;
      table_lo[0+:5]   = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.phase_reg;
      table_lo[5+:3]   = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.square_left_reg;
      table_lo[8+:2]   = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.queue_count_reg;
      table_lo[10+:12] = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.queue0_reg;
      table_lo[22+:3]  = ozp_pka.u_mont_array.g_slot[0].u_slot.ld_state_reg;
      table_lo[25+:7]  = ozp_pka.u_mont_array.g_slot[0].u_slot.ld_idx_reg;
      table_lo[32+:14] = ozp_pka.u_mont_array.g_slot[0].u_slot.ld_aaddr_reg;
      table_lo[46]     = ozp_pka.u_mont_array.g_slot[0].u_slot.wr_busy_reg;
      table_lo[47]     = ozp_pka.u_mont_array.g_slot[0].u_slot.b_rd_en;
      table_lo[48]     = ozp_pka.u_mont_array.g_slot[0].u_slot.slot_free;
      table_lo[49+:2]  = ozp_pka.u_mont_array.g_slot[0].u_slot.ctx_reg;
      table_lo[51+:3]  = ozp_pka.u_exp_seq.u_window.state_reg;
      table_lo[54+:3]  = ozp_pka.u_exp_seq.u_window.engine_reg;
      table_lo[57]     = ozp_pka.u_exp_seq.u_window.rsp_reg != 0;
      table_lo[58+:2]  = ozp_pka.u_mont_array.g_slot[0].u_slot.is_bsrc;
      table_hi[0+:14]  = ozp_pka.u_mont_array.g_slot[0].u_slot.wr_addr_reg;
      table_hi[14+:8]  = ozp_pka.u_mont_array.g_slot[0].u_slot.wr_idx_reg;
      table_hi[22+:7]  = ozp_pka.u_mont_array.g_slot[0].u_slot.b_rd_idx;
      table_hi[29]     = ozp_pka.u_mont_array.g_slot[0].u_slot.queue_valid;
      table_hi[30+:3]  = ozp_pka.u_mont_array.g_slot[0].u_slot.cnt_take_reg;
      table_hi[33+:3]  = ozp_pka.u_mont_array.g_slot[0].u_slot.cnt_written_reg;
      table_hi[36+:3]  = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.step_reg;
      table_hi[39+:3]  = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.square_left_reg;
      table_hi[42]     = ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.alu_rsp;

      ozp_table_poll(table_point, table_lo, table_hi, table_mask_lo, table_mask_hi);

      if (table_mask_lo != 0) begin
        case (table_point)
          60: begin
            force ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.queue0_reg =
                ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.queue0_reg ^ table_mask_lo[11:0];
            release ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.queue0_reg;
          end
          61: begin
            force ozp_pka.u_mont_array.g_slot[0].u_slot.ld_aaddr_reg =
                ozp_pka.u_mont_array.g_slot[0].u_slot.ld_aaddr_reg ^ table_mask_lo[`OZP_SADDR_W-1:0];
            release ozp_pka.u_mont_array.g_slot[0].u_slot.ld_aaddr_reg;
          end
          62: begin
            force ozp_pka.u_mont_array.g_slot[0].u_slot.wr_addr_reg =
                ozp_pka.u_mont_array.g_slot[0].u_slot.wr_addr_reg ^ table_mask_lo[`OZP_SADDR_W-1:0];
            release ozp_pka.u_mont_array.g_slot[0].u_slot.wr_addr_reg;
          end
          63: begin
            force ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.square_left_reg =
                ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.square_left_reg ^ table_mask_lo[2:0];
            release ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_engine0.u_prog.square_left_reg;
          end
          64: begin
            ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_b.gen_macro.gen_row[0].gen_col[0].u_macro.mem[table_mask_hi[6:0]] =
                ozp_pka.u_mont_array.g_slot[0].u_slot.u_result_b.gen_macro.gen_row[0].gen_col[0].u_macro.mem[table_mask_hi[6:0]] ^
                table_mask_lo;
          end
          65: begin
            force ozp_pka.u_mont_array.g_slot[0].u_slot.ld_state_reg =
                ozp_pka.u_mont_array.g_slot[0].u_slot.ld_state_reg ^ table_mask_lo[2:0];
            release ozp_pka.u_mont_array.g_slot[0].u_slot.ld_state_reg;
          end
          66: begin
            force ozp_pka.u_exp_seq.u_window.bits_reg =
                ozp_pka.u_exp_seq.u_window.bits_reg ^ table_mask_lo[`OZP_MAX_WIN-1:0];
            release ozp_pka.u_exp_seq.u_window.bits_reg;
          end
          67: begin
            force ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.square_left_reg =
                ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.square_left_reg ^ table_mask_lo[2:0];
            release ozp_pka.u_exp_seq.g_ctx[0].u_ctx.u_chains.u_fold.square_left_reg;
          end
          68: begin
            force ozp_pka.u_exp_seq.u_window.state_reg = ozp_pka.u_exp_seq.u_window.state_reg ^ table_mask_lo[2:0];
            release ozp_pka.u_exp_seq.u_window.state_reg;
          end
          69: begin
            force ozp_pka.u_exp_seq.u_window.got_low_reg = ozp_pka.u_exp_seq.u_window.got_low_reg ^ table_mask_lo[0];
            release ozp_pka.u_exp_seq.u_window.got_low_reg;
          end
          default: ;
        endcase
      end
    end
  end

endmodule


// Reads the ALU working buffer for the testbench's scrub checks.
module ozp_fault_alu_peek (
    input wire clk
);

  import "DPI-C" function int ozp_fault_peek_wanted(input int unit);
  import "DPI-C" function void ozp_fault_buffer_word(
    input int     buffer,
    input int     word,
    input longint value
  );

  integer index;
  always @(negedge clk) begin
    if (ozp_fault_peek_wanted(1) != 0) begin
      for (index = 0; index < 128; index = index + 1) begin
        ozp_fault_buffer_word(22, index, longint'(u_buffer.u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[index]));
        ozp_fault_buffer_word(23, index, longint'(u_buffer.u_ram.gen_macro.gen_row[1].gen_col[0].u_macro.mem[index]));
      end
    end
  end

endmodule

// Reads the DMA result staging buffer for the testbench's scrub checks.
module ozp_fault_stage_peek #(
    parameter DEPTH = 64
) (
    input wire        clk,
    input wire [63:0] word_reg[0:DEPTH-1]
);

  import "DPI-C" function int ozp_fault_peek_wanted(input int unit);
  import "DPI-C" function void ozp_fault_buffer_word(
    input int     buffer,
    input int     word,
    input longint value
  );

  integer index;
  always @(negedge clk) begin
    if (ozp_fault_peek_wanted(2) != 0) begin
      for (index = 0; index < DEPTH; index = index + 1) ozp_fault_buffer_word(24, index, longint'(word_reg[index]));
    end
  end

endmodule

bind ozp_aux_alu ozp_fault_alu_peek u_fault_alu_peek (.clk(clk));

bind ozp_dma_stage ozp_fault_stage_peek #(
    .DEPTH(DEPTH)
) u_fault_stage_peek (
    .clk     (clk),
    .word_reg(word_reg)
);
