import wwk_dn_pkg::*;

bind wwk_dn_filter wwk_dn_filter_check #(
    .Cfg        (Cfg),
    .tag_t      (tag_t),
    .check_req_t(check_req_t),
    .check_rsp_t(check_rsp_t)
) u_filter_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .check_req_i  (check_req_i),
    .check_gnt_i  (check_gnt_o),
    .check_rsp_i  (check_rsp_o),
    .age_tick_i   (age_tick_i),
    .age_period_i (age_period_i),
    .twin_i       (twin_o),
    .evicted_i    (evicted_o),
    .expired_i    (expired_o),
    .parity_err_i (parity_err_o),
    .tmr_err_i    (tmr_err_o),
    .entry_valid_i(valid_q),
    .entry_tag_i  (tag_q),
    .entry_age_i  (age_q),
    .pointer_i    (pointer_q)
);
