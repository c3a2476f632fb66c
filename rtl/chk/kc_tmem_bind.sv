// shadow rows are kept for banks of the exact-match shape only, which the table-memory unit testbench also uses,
// because every bank runs the same rtl and shadows of the 39 alpm and acl banks would multiply simulation time
bind kc_tmem_bank kc_tmem_bank_chk #(
    .SLOT_W    (SLOT_W),
    .SLOTS     (SLOTS),
    .ROWS      (ROWS),
    .SUB_BANKS (SUB_BANKS),
    .INIT_ROW_W(INIT_ROW_W),
    .SHADOW    (SLOT_W == kc_pkg::EM_SLOT_W)
) u_tmem_bank_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_busy   (init_busy),
    .init_row    (init_row),
    .lkp_valid   (lkp_valid),
    .lkp_row     (lkp_row),
    .lkp_slots   (lkp_slots),
    .lkp_slot_err(lkp_slot_err),
    .lkp_slot_fix(lkp_slot_fix),
    .mnt_req     (mnt_req),
    .mnt_write   (mnt_write),
    .mnt_row     (mnt_row),
    .mnt_wmask   (mnt_wmask),
    .mnt_wdata   (mnt_wdata),
    .mnt_gnt     (mnt_gnt),
    .mnt_rvalid  (mnt_rvalid),
    .mnt_rdata   (mnt_rdata),
    .mnt_rerr    (mnt_rerr),
    .mnt_rfix    (mnt_rfix),
    .mnt_rraw    (mnt_rraw),
    .mnt_wdone   (mnt_wdone),
    .mnt_stall   (mnt_stall),
    .inj_valid   (inj_valid),
    .inj_slot    (inj_slot),
    .inj_ready   (inj_ready),
    .inj_taken   (inj_taken),
    .lkp_valid_d3(lkp_valid_d3),
    .mnt_merge_d3(mnt_merge_d3),
    .wr_idle     (wr_idle),
    .wr_go       (wr_go),
    .wr_fwd      (wr_fwd),
    .wr_row_q    (wr_row_q),
    .wr_cw_q     (wr_cw_q)
);

bind kc_fifo kc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .space    (space),
    .count    (count)
);
