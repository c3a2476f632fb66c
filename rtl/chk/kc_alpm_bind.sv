bind kc_alpm kc_alpm_chk u_kc_alpm_chk (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .pv_ready (pv_ready),
    .pv_valid (pv_valid),
    .pv_tag   (pv_tag),
    .res_valid(res_valid),
    .res_tag  (res_tag),
    .epoch    (upd_all_epoch)
);
