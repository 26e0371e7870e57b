// Exponent sequencer: four context programs sharing the DMA, ALU, array slots and done channel.
`include "ozp_defs.vh"

module ozp_exp_seq (
    input wire clk,
    input wire rst_n,

    // JOBS
    input  wire                   job_valid,
    output wire                   job_ready,
    input  wire [ `OZP_CTX_W-1:0] job_ctx,
    input  wire [`OZP_DESC_W-1:0] job_desc,
    output wire                   done_valid,
    input  wire                   done_ready,
    output wire [ `OZP_CTX_W-1:0] done_ctx,
    output wire [            7:0] done_status,
    output wire                   done_retried,

    // OPERAND LOADS AND RESULT STORES
    output wire                    ld_req_valid,
    input  wire                    ld_req_ready,
    output wire [  `OZP_CTX_W-1:0] ld_req_ctx,
    output wire [ `OZP_AXI_AW-1:0] ld_req_haddr,
    output wire [             9:0] ld_req_bytes,
    output wire [`OZP_SADDR_W-1:0] ld_req_dst,
    output wire [  `OZP_LEN_W-1:0] ld_req_words,
    input  wire                    ld_rsp_valid,
    input  wire [  `OZP_CTX_W-1:0] ld_rsp_ctx,
    input  wire                    ld_rsp_err,
    output wire                    st_req_valid,
    input  wire                    st_req_ready,
    output wire [  `OZP_CTX_W-1:0] st_req_ctx,
    output wire [`OZP_SADDR_W-1:0] st_req_src,
    output wire [  `OZP_LEN_W-1:0] st_req_words,
    output wire [ `OZP_AXI_AW-1:0] st_req_haddr,
    output wire                    st_req_haddr_par,
    output wire [             9:0] st_req_bytes,
    output wire [    `OZP_RES_W:0] st_req_res,
    input  wire                    st_rsp_valid,
    input  wire [  `OZP_CTX_W-1:0] st_rsp_ctx,
    input  wire [             1:0] st_rsp_status,
    input  wire [`OZP_NUM_CTX-1:0] dma_ctx_busy,
    input  wire [`OZP_NUM_CTX-1:0] dma_ld_other,
    input  wire [`OZP_NUM_CTX-1:0] dma_det,
    input  wire [`OZP_NUM_CTX-1:0] dma_st_other,
    input  wire                    dma_ld_rsp_drop,
    input  wire                    dma_st_rsp_drop,

    // AUXILIARY ALU
    output wire                      alu_req_valid,
    input  wire                      alu_req_ready,
    output wire [ `OZP_ALU_OP_W-1:0] alu_req_op,
    output wire [    `OZP_CTX_W-1:0] alu_req_ctx,
    output wire [    `OZP_LEN_W-1:0] alu_req_len,
    output wire [`OZP_ALU_ARG_W-1:0] alu_req_arg,
    output wire [  `OZP_SADDR_W-1:0] alu_req_x,
    output wire [  `OZP_SADDR_W-1:0] alu_req_y,
    output wire [  `OZP_SADDR_W-1:0] alu_req_m,
    output wire [  `OZP_SADDR_W-1:0] alu_req_dst,
    input  wire                      alu_rsp_valid,
    input  wire [    `OZP_CTX_W-1:0] alu_rsp_ctx,
    input  wire [     `OZP_AF_W-1:0] alu_rsp_flags,
    input  wire [    `OZP_RES_W-1:0] alu_rsp_res,

    // MONTGOMERY ARRAY
    output wire [            `OZP_NUM_SLOT-1:0] arr_cmd_valid,
    input  wire [            `OZP_NUM_SLOT-1:0] arr_cmd_ready,
    output wire [`OZP_NUM_SLOT*`OZP_ACMD_W-1:0] arr_cmd_data,
    input  wire [            `OZP_NUM_SLOT-1:0] arr_chain_done,
    input  wire [            `OZP_NUM_SLOT-1:0] arr_slot_free,
    output wire [            `OZP_NUM_SLOT-1:0] arr_flush,

    // FAULT MANAGER
    output wire                      wd_start,
    output wire [    `OZP_CTX_W-1:0] wd_start_ctx,
    output wire [              31:0] wd_bound,
    output wire [  `OZP_NUM_CTX-1:0] wd_count_en,
    input  wire [  `OZP_NUM_CTX-1:0] fm_stop,
    output wire [  `OZP_NUM_CTX-1:0] seq_drained,
    input  wire [  `OZP_NUM_CTX-1:0] fm_end,
    input  wire [  `OZP_NUM_CTX-1:0] fm_retry,
    input  wire [`OZP_NUM_CTX*8-1:0] fm_end_status,
    output wire [  `OZP_NUM_CTX-1:0] rel_req,
    input  wire [  `OZP_NUM_CTX-1:0] rel_grant,
    output wire [  `OZP_NUM_CTX-1:0] det_verify,
    output wire [  `OZP_NUM_CTX-1:0] det_desc,

    // STORE PORT
    output wire                    sreq_valid,
    input  wire                    sreq_ready,
    output wire                    sreq_write,
    output wire [`OZP_SADDR_W-1:0] sreq_addr,
    output wire [ `OZP_WORD_W-1:0] sreq_wdata,
    input  wire                    srsp_valid,
    input  wire [ `OZP_WORD_W-1:0] srsp_data,
    input  wire                    srsp_ded
);

  localparam NC = `OZP_NUM_CTX;
  localparam CW = `OZP_CTX_W;
  localparam NE = 2 * NC;  // chain engines
  localparam EW = CW + 1;
  localparam BA = `OZP_BANK_AW + 1;
  localparam SA = `OZP_SADDR_W;
  localparam POS_W = 12;
  localparam LD_W = `OZP_AXI_AW + 10 + SA + `OZP_LEN_W;
  localparam ST_W = SA + `OZP_LEN_W + `OZP_AXI_AW + 10 + `OZP_RES_W + 2;
  localparam ALU_W = `OZP_ALU_OP_W + `OZP_LEN_W + `OZP_ALU_ARG_W + 4 * SA;

  // PER-CONTEXT BUSES
  wire [            NC-1:0] ctx_idle;
  wire [            NC-1:0] ctx_start;
  wire [            NC-1:0] done_req;
  wire [          NC*9-1:0] done_req_status;  // {retried, status}
  wire [            NC-1:0] done_taken;
  wire [            NC-1:0] wd_req;
  wire [         NC*32-1:0] wd_req_bound;
  wire [            NC-1:0] wd_taken;
  wire [            NC-1:0] ld_req;
  wire [       NC*LD_W-1:0] ld_req_data;
  wire [            NC-1:0] ld_taken;
  wire [            NC-1:0] st_req;
  wire [       NC*ST_W-1:0] st_req_data;
  wire [            NC-1:0] st_taken;
  wire [            NC-1:0] alu_req;
  wire [      NC*ALU_W-1:0] alu_req_data;
  wire [            NC-1:0] alu_taken;
  wire [            NE-1:0] slot_req;
  wire [            NE-1:0] slot_grant;
  wire                      slot_grant_id;
  wire [ `OZP_NUM_SLOT-1:0] slot_idle;
  wire [            NE-1:0] cmd_req;
  wire [NE*`OZP_ACMD_W-1:0] cmd_req_data;
  wire [            NE-1:0] cmd_taken;
  wire [            NE-1:0] chain_done_eng;
  wire [            NE-1:0] flush_req;
  wire [            NE-1:0] flush_taken;
  wire [            NE-1:0] win_req;
  wire [      NE*POS_W-1:0] win_req_pos;
  wire [         NE*BA-1:0] win_req_base;
  wire [            NE-1:0] win_taken;
  wire [            NE-1:0] win_rsp;
  wire [  `OZP_MAX_WIN-1:0] win_rsp_bits;
  wire                      win_rsp_check;
  wire [          LD_W-1:0] ld_out;
  wire [          ST_W-1:0] st_out;
  wire [         ALU_W-1:0] alu_out;
  wire                      wd_pulse;

  // JOB INTAKE
  assign job_ready = ctx_idle[job_ctx];
  assign ctx_start = {NC{job_valid & job_ready}} & (4'b0001 << job_ctx);

  // CONTEXT ENGINES
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_ctx
      localparam [CW-1:0] CTX = c;

      wire [   `OZP_AXI_AW-1:0] ld_haddr;
      wire [               9:0] ld_bytes;
      wire [            SA-1:0] ld_dst;
      wire [    `OZP_LEN_W-1:0] ld_words;
      wire [            SA-1:0] st_src;
      wire [    `OZP_LEN_W-1:0] st_words;
      wire [   `OZP_AXI_AW-1:0] st_haddr;
      wire                        st_haddr_par;
      wire [               9:0] st_bytes;
      wire [      `OZP_RES_W:0] st_res;
      wire [ `OZP_ALU_OP_W-1:0] alu_op;
      wire [    `OZP_LEN_W-1:0] alu_len;
      wire [`OZP_ALU_ARG_W-1:0] alu_arg;
      wire [            SA-1:0] alu_x;
      wire [            SA-1:0] alu_y;
      wire [            SA-1:0] alu_m;
      wire [            SA-1:0] alu_dst;

      assign ld_req_data[c*LD_W+:LD_W]    = {ld_haddr, ld_bytes, ld_dst, ld_words};
      assign st_req_data[c*ST_W+:ST_W]    = {st_src, st_words, st_haddr, st_bytes, st_res, st_haddr_par};
      assign alu_req_data[c*ALU_W+:ALU_W] = {alu_op, alu_len, alu_arg, alu_x, alu_y, alu_m, alu_dst};

      ozp_exp_ctx #(
          .POS_W(POS_W)
      ) u_ctx (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctx          (CTX),
          .job_start    (ctx_start[c]),
          .job_desc     (job_desc),
          .idle         (ctx_idle[c]),
          .done_req     (done_req[c]),
          .done_status  (done_req_status[c*9+:8]),
          .done_retried (done_req_status[c*9+8]),
          .done_taken   (done_taken[c]),
          .wd_req       (wd_req[c]),
          .wd_bound     (wd_req_bound[c*32+:32]),
          .wd_taken     (wd_taken[c]),
          .wd_count_en  (wd_count_en[c]),
          .ld_req       (ld_req[c]),
          .ld_haddr     (ld_haddr),
          .ld_bytes     (ld_bytes),
          .ld_dst       (ld_dst),
          .ld_words     (ld_words),
          .ld_taken     (ld_taken[c]),
          .ld_rsp       (ld_rsp_valid && (ld_rsp_ctx == c)),
          .ld_rsp_err   (ld_rsp_err),
          .st_req       (st_req[c]),
          .st_src       (st_src),
          .st_words     (st_words),
          .st_haddr     (st_haddr),
          .st_haddr_par (st_haddr_par),
          .st_bytes     (st_bytes),
          .st_res       (st_res),
          .st_taken     (st_taken[c]),
          .st_rsp       (st_rsp_valid && (st_rsp_ctx == c)),
          .st_rsp_status(st_rsp_status),
          .dma_busy     (dma_ctx_busy[c]),
          .dma_ld_other (dma_ld_other[c]),
          .dma_st_other (dma_st_other[c]),
          .ld_rsp_other (ld_rsp_valid && !dma_ld_rsp_drop && (ld_rsp_ctx != c)),
          .st_rsp_other (st_rsp_valid && !dma_st_rsp_drop && (st_rsp_ctx != c)),
          .dma_det      (dma_det[c]),
          .alu_req      (alu_req[c]),
          .alu_op       (alu_op),
          .alu_len      (alu_len),
          .alu_arg      (alu_arg),
          .alu_x        (alu_x),
          .alu_y        (alu_y),
          .alu_m        (alu_m),
          .alu_dst      (alu_dst),
          .alu_taken    (alu_taken[c]),
          .alu_accept   (alu_req_valid && alu_req_ready && (alu_req_ctx == c)),
          .alu_rsp      (alu_rsp_valid && (alu_rsp_ctx == c)),
          .alu_rsp_flags(alu_rsp_flags),
          .alu_rsp_res  (alu_rsp_res),
          .slot_req     (slot_req[2*c+:2]),
          .slot_grant   (slot_grant[2*c+:2]),
          .slot_grant_id(slot_grant_id),
          .slot_idle    (slot_idle),
          .cmd_req      (cmd_req[2*c+:2]),
          .cmd_data     (cmd_req_data[2*c*`OZP_ACMD_W+:2*`OZP_ACMD_W]),
          .cmd_taken    (cmd_taken[2*c+:2]),
          .chain_done   (chain_done_eng[2*c+:2]),
          .flush_req    (flush_req[2*c+:2]),
          .flush_taken  (flush_taken[2*c+:2]),
          .win_req      (win_req[2*c+:2]),
          .win_pos      (win_req_pos[2*c*POS_W+:2*POS_W]),
          .win_base     (win_req_base[2*c*BA+:2*BA]),
          .win_taken    (win_taken[2*c+:2]),
          .win_rsp      (win_rsp[2*c+:2]),
          .win_bits     (win_rsp_bits),
          .win_check    (win_rsp_check),
          .fm_stop      (fm_stop[c]),
          .fm_end       (fm_end[c]),
          .fm_retry     (fm_retry[c]),
          .fm_end_status(fm_end_status[c*8+:8]),
          .seq_drained  (seq_drained[c]),
          .rel_req      (rel_req[c]),
          .rel_grant    (rel_grant[c]),
          .det_verify   (det_verify[c]),
          .det_desc     (det_desc[c])
      );
    end
  endgenerate

  // DONE CHANNEL
  ozp_exp_chan #(
      .N    (NC),
      .NW   (CW),
      .WIDTH(9)
  ) u_done_chan (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (done_req),
      .req_data (done_req_status),
      .taken    (done_taken),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_id   (done_ctx),
      .out_data ({done_retried, done_status})
  );

  // WATCHDOG START
  ozp_exp_chan #(
      .N    (NC),
      .NW   (CW),
      .WIDTH(32)
  ) u_wd_chan (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (wd_req),
      .req_data (wd_req_bound),
      .taken    (wd_taken),
      .out_valid(wd_pulse),
      .out_ready(1'b1),
      .out_id   (wd_start_ctx),
      .out_data (wd_bound)
  );

  assign wd_start = wd_pulse;

  // LOAD CHANNEL
  ozp_exp_chan #(
      .N    (NC),
      .NW   (CW),
      .WIDTH(LD_W)
  ) u_ld_chan (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ld_req),
      .req_data (ld_req_data),
      .taken    (ld_taken),
      .out_valid(ld_req_valid),
      .out_ready(ld_req_ready),
      .out_id   (ld_req_ctx),
      .out_data (ld_out)
  );

  assign {ld_req_haddr, ld_req_bytes, ld_req_dst, ld_req_words} = ld_out;

  // STORE CHANNEL
  ozp_exp_chan #(
      .N    (NC),
      .NW   (CW),
      .WIDTH(ST_W)
  ) u_st_chan (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (st_req),
      .req_data (st_req_data),
      .taken    (st_taken),
      .out_valid(st_req_valid),
      .out_ready(st_req_ready),
      .out_id   (st_req_ctx),
      .out_data (st_out)
  );

  assign {st_req_src, st_req_words, st_req_haddr, st_req_bytes, st_req_res, st_req_haddr_par} = st_out;

  // ALU CHANNEL
  ozp_exp_chan #(
      .N    (NC),
      .NW   (CW),
      .WIDTH(ALU_W)
  ) u_alu_chan (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (alu_req),
      .req_data (alu_req_data),
      .taken    (alu_taken),
      .out_valid(alu_req_valid),
      .out_ready(alu_req_ready),
      .out_id   (alu_req_ctx),
      .out_data (alu_out)
  );

  assign {alu_req_op, alu_req_len, alu_req_arg, alu_req_x, alu_req_y, alu_req_m, alu_req_dst} =
      alu_out;

  // ARRAY SLOTS
  ozp_exp_slots #(
      .NE(NE),
      .EW(EW)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_req      (slot_req),
      .slot_grant    (slot_grant),
      .slot_grant_id (slot_grant_id),
      .cmd_req       (cmd_req),
      .cmd_req_data  (cmd_req_data),
      .cmd_taken     (cmd_taken),
      .chain_done_ctx(chain_done_eng),
      .flush_req     (flush_req),
      .flush_taken   (flush_taken),
      .slot_idle     (slot_idle),
      .arr_cmd_valid (arr_cmd_valid),
      .arr_cmd_ready (arr_cmd_ready),
      .arr_cmd_data  (arr_cmd_data),
      .arr_chain_done(arr_chain_done),
      .arr_slot_free (arr_slot_free),
      .arr_flush     (arr_flush)
  );

  // EXPONENT WINDOWS
  ozp_exp_window #(
      .POS_W(POS_W),
      .NE   (NE),
      .EW   (EW)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .win_req     (win_req),
      .win_req_pos (win_req_pos),
      .win_req_base(win_req_base),
      .win_taken   (win_taken),
      .win_rsp     (win_rsp),
      .win_rsp_bits(win_rsp_bits),
      .win_rsp_check(win_rsp_check),
      .sreq_valid  (sreq_valid),
      .sreq_ready  (sreq_ready),
      .sreq_write  (sreq_write),
      .sreq_addr   (sreq_addr),
      .sreq_wdata  (sreq_wdata),
      .srsp_valid  (srsp_valid),
      .srsp_data   (srsp_data),
      .srsp_ded    (srsp_ded)
  );

endmodule
