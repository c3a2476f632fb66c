bind kc_upd_scan kc_upd_scan_chk u_upd_scan_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_scan_limit     (host_scan_limit),
    .host_scan_peek_valid(host_scan_peek_valid),
    .scan_host_peek_done (scan_host_peek_done),
    .scan_host_cursor    (scan_host_cursor),
    .ctrl_scan_idle      (ctrl_scan_idle),
    .scan_ctrl_aged_valid(scan_ctrl_aged_valid),
    .scan_ctrl_aged_loc  (scan_ctrl_aged_loc),
    .ctrl_scan_aged_ready(ctrl_scan_aged_ready),
    .scan_hitmem_req     (scan_hitmem_req),
    .scan_hitmem_stash   (scan_hitmem_stash),
    .scan_hitmem_age     (scan_hitmem_age),
    .scan_hitmem_addr    (scan_hitmem_addr),
    .hitmem_scan_gnt     (hitmem_scan_gnt),
    .hitmem_scan_rvalid  (hitmem_scan_rvalid),
    .hitmem_scan_rdata   (hitmem_scan_rdata)
);
