import wwk_edac_pkg::*;

bind wwk_edac wwk_edac_check #(
    .Cfg  (Cfg),
    .req_t(req_t),
    .rsp_t(rsp_t)
) u_edac_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_i             (req_i),
    .req_valid_i       (req_valid_i),
    .req_ready_i       (req_ready_o),
    .rsp_i             (rsp_o),
    .rsp_valid_i       (rsp_valid_o),
    .rsp_ready_i       (rsp_ready_i),
    .ctrl_i            (ctrl),
    .status_i          (status),
    .host_stage_i      (host_stage),
    .push_valid_i      (rsp_push.valid),
    .push_rsp_i        (rsp_push.rsp),
    .host_correction_i (host_correction),
    .scrub_correction_i(scrub_correction),
    .scrub_req_i       (scrub_req),
    .scrub_gnt_i       (scrub_gnt),
    .init_write_i      (init_write),
    .bank_ce_i         (bank_ce),
    .bank_we_i         (bank_we),
    .bank_addr_i       (bank_addr),
    .bank_wdata_i      (bank_wdata),
    .bank_rdata_i      (bank_rdata)
);
