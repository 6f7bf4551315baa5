// ============================================================================
// tdmc_maint_bind.sv : binds the refresh and initialization checkers
// ============================================================================
// The refresh unit has no port for the PHY update request, so the checker
// reads it from the initialization unit beside it by an upward reference
bind tdmc_refresh_rank tdmc_maint_chk #(
    .DEBT_W(DEBT_W),
    .RFC_W (RFC_W)
) u_maint_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .ref_en        (ref_en),
    .postpone_limit(postpone_limit),
    .pullin_limit  (pullin_limit),
    .debt          (debt_q),
    .gap           (gap_q),
    .window_open   (window_open),
    .last_moment   (last_moment),
    .hold          (hold),
    .pending       (pending),
    .top_pending   (top_pending),
    .block         (block),
    .close         (close),
    .issue_req     (issue_req),
    .issue_op      (issue_op),
    .gnt           (gnt),
    .mstr_active   (mstr_active),
    .phyupd_req    (u_init.dfi_phyupd_req),
    .mstr_sr       (mstr_sr),
    .zq_force_go   (zq_force_go),
    .ref_first     (ref_first_q),
    .ref_yield     (ref_yield_q),
    .rfc_wait      (rfc_wait)
);

bind tdmc_init tdmc_init_chk u_init_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start_go),
    .bus_idle         (bus_idle),
    .rank_cfg         (rank_cfg),
    .closed           (maint.closed),
    .block            (maint.block),
    .req              (maint.req),
    .req_cmd          (maint.cmd),
    .gnt              (maint.gnt),
    .init_done        (init_done),
    .init_done_pulse  (init_done_pulse),
    .init_error       (init_error),
    .dfi_init_start   (dfi_init_start),
    .dfi_init_complete(dfi_init_complete),
    .dfi_phymstr_req  (dfi_phymstr_req),
    .dfi_phymstr_ack  (dfi_phymstr_ack),
    .dfi_phyupd_req   (dfi_phyupd_req),
    .dfi_phyupd_ack   (dfi_phyupd_ack),
    .dfi_ctrlupd_req  (u_hs.ctrl_requesting),
    .dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
    .ctrlupd_min_met  (u_hs.ctrl_min_met),
    .ctrlupd_timeout  (u_hs.ctrl_timeout),
    .ctrlupd_stop     (u_hs.upd_stop)
);
