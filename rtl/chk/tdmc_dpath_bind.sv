// ============================================================================
// tdmc_dpath_bind.sv : binds the data path and queue order checkers
// ============================================================================
bind tdmc_wpath tdmc_wpath_data_chk u_wpath_data_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tphy_wrlat  (csr.cfg.dfi.tphy_wrlat),
    .tphy_wrdata (csr.cfg.dfi.tphy_wrdata),
    .wr_dbi_en   (csr.cfg.misc.wr_dbi_en),
    .cas         (cmd.cas),
    .fetch_en    ({
      prof_wdata.rd_en,
      scrub_wdata.rd_en,
      port_wdata[3].rd_en,
      port_wdata[2].rd_en,
      port_wdata[1].rd_en,
      port_wdata[0].rd_en
    }),
    .fetch_line  ({
      prof_wdata.rd_line,
      scrub_wdata.rd_line,
      port_wdata[3].rd_line,
      port_wdata[2].rd_line,
      port_wdata[1].rd_line,
      port_wdata[0].rd_line
    }),
    .fetch_data  ({
      prof_wdata.rd_data,
      scrub_wdata.rd_data,
      port_wdata[3].rd_data,
      port_wdata[2].rd_data,
      port_wdata[1].rd_data,
      port_wdata[0].rd_data
    }),
    .fetch_ecc   ({
      prof_wdata.rd_ecc,
      scrub_wdata.rd_ecc,
      port_wdata[3].rd_ecc,
      port_wdata[2].rd_ecc,
      port_wdata[1].rd_ecc,
      port_wdata[0].rd_ecc
    }),
    .release_en  ({
      prof_wdata.release_en,
      scrub_wdata.release_en,
      port_wdata[3].release_en,
      port_wdata[2].release_en,
      port_wdata[1].release_en,
      port_wdata[0].release_en
    }),
    .release_line({
      prof_wdata.release_line,
      scrub_wdata.release_line,
      port_wdata[3].release_line,
      port_wdata[2].release_line,
      port_wdata[1].release_line,
      port_wdata[0].release_line
    }),
    .merge_en    ({
      port_wdata[3].merge_en, port_wdata[2].merge_en, port_wdata[1].merge_en, port_wdata[0].merge_en
    }),
    .merge_line  ({
      port_wdata[3].merge_line,
      port_wdata[2].merge_line,
      port_wdata[1].merge_line,
      port_wdata[0].merge_line
    }),
    .merge_data  ({
      port_wdata[3].merge_data,
      port_wdata[2].merge_data,
      port_wdata[1].merge_data,
      port_wdata[0].merge_data
    }),
    .cancel_en   ({
      port_wdata[3].cancel_en,
      port_wdata[2].cancel_en,
      port_wdata[1].cancel_en,
      port_wdata[0].cancel_en
    }),
    .cancel_line ({
      port_wdata[3].cancel_line,
      port_wdata[2].cancel_line,
      port_wdata[1].cancel_line,
      port_wdata[0].cancel_line
    }),
    .result_valid(rd_result.valid),
    .result_info (rd_result.info),
    .result_data (rd_result.data),
    .wr_en       (wr_en),
    .wr_data     (wr_data),
    .wr_mask     (wr_mask)
);

bind tdmc_rpath tdmc_rpath_data_chk u_rpath_data_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .trddata_en  (csr.cfg.dfi.trddata_en),
    .rd_dbi_en   (csr.cfg.misc.rd_dbi_en),
    .cas         (cmd.cas),
    .rd_en       (rd_en),
    .rddata      (dfi_rddata),
    .rddata_valid(dfi_rddata_valid),
    .rddata_dbi  (dfi_rddata_dbi),
    .result_valid(rd_result.valid),
    .result_info (rd_result.info),
    .result_data (rd_result.data)
);

bind tdmc_sched tdmc_queue_order_chk #(
    .ENTRIES(ENTRIES)
) u_queue_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .insert_valid(queue.insert_valid),
    .insert_idx  (queue.insert_idx),
    .insert_entry(queue.insert_entry),
    .retire_valid(queue.retire_valid),
    .retire_idx  (queue.retire_idx),
    .cas         (cmd.cas),
    .result_valid(rd_result.valid),
    .result_info (rd_result.info)
);

bind tdmc_port tdmc_port_hold_chk #(
    .LINES(LINES)
) u_port_hold_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat_write    (beat_write),
    .beat_line     (beat_line),
    .line_close    (line_close),
    .line_close_idx(line_close_idx),
    .line_close_req(line_close_req),
    .req_fire      (req_fire),
    .req_fire_line (req_fire_line),
    .req_fire_fail (req_fire_fail),
    .drop_valid    (wr_drop),
    .drop_line     (wr_req.resp_buf_idx[LINE_IDX_W-1:0]),
    .merge_en      (wdata.merge_en),
    .merge_line    (wdata.merge_line[LINE_IDX_W-1:0]),
    .cancel_en     (wdata.cancel_en),
    .cancel_line   (wdata.cancel_line[LINE_IDX_W-1:0]),
    .release_en    (wdata.release_en),
    .release_line  (wdata.release_line[LINE_IDX_W-1:0])
);
