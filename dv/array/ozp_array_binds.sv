`include "ozp_defs.vh"

bind ozp_mont_array ozp_array_chk u_array_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmd_valid (cmd_valid),
    .cmd_ready (cmd_ready),
    .cmd_data  (cmd_data),
    .chain_done(chain_done),
    .slot_free (slot_free),
    .flush     (flush),
    .det_valid (det_valid),
    .det_code  (det_code),
    .slot_ctx  (slot_ctx)
);

bind ozp_mont_array ozp_store_port_chk #(
    .NUM_PORT(`OZP_NUM_SLOT)
) u_store_port_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sreq_valid(sreq_valid),
    .sreq_ready(sreq_ready),
    .sreq_write(sreq_write),
    .sreq_addr (sreq_addr),
    .sreq_wdata(sreq_wdata),
    .srsp_valid(srsp_valid)
);

// TWO-PORT RAMS
bind ozp_ram_2p ozp_ram_2p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .AW   (AW)
) u_ram_2p_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
