module kc_upd_audit_chk
  import kc_pkg::*;
  import kc_upd_audit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             ctrl_audit_start,
    input logic             audit_ctrl_done,
    input kc_rcode_e        audit_ctrl_code,
    input kc_audit_result_t audit_ctrl_result,
    input logic             audit_all_active,
    input logic             audit_acl_count_valid,

    input logic audit_tmem_em_mnt_req [ EM_BANKS],
    input logic audit_tmem_l2_mnt_req [ L2_BANKS],
    input logic audit_tmem_l3_mnt_req [L3_HALVES],
    input logic audit_tmem_vrf_mnt_req,
    input logic audit_tmem_acl_mnt_req[ACL_BANKS],

    input logic                       audit_idle,
    input logic                       tbl_em,
    input logic                       tbl_l2,
    input logic                       tbl_l3,
    input logic                       tbl_vrf,
    input logic                       tbl_acl,
    input logic                       scrub,
    input logic                       clearable,
    input logic                       rd_want,
    input logic                       rd_take,
    input logic [   AUDIT_BANK_W-1:0] rd_bank,
    input logic [AUDIT_ROW_IDX_W-1:0] rd_row,
    input logic                       cap_valid,
    input logic [AUDIT_BANKS_MAX-1:0] port_req,
    input logic [AUDIT_BANKS_MAX-1:0] port_write,
    input logic [AUDIT_BANKS_MAX-1:0] port_gnt,
    input logic [AUDIT_ROW_IDX_W-1:0] port_row   [AUDIT_BANKS_MAX],
    input logic [AUDIT_SLOTS_MAX-1:0] port_wmask [AUDIT_BANKS_MAX],
    input logic [AUDIT_BANKS_MAX-1:0] port_wdone,
    input logic [AUDIT_BANKS_MAX-1:0] wr_busy,
    input logic [AUDIT_SLOTS_MAX-1:0] write_clear,
    input logic                       row_write,
    input logic                       queue_ready,
    input logic                       beat_busy,
    input logic [   AUDIT_BEAT_W-1:0] beat,
    input logic [   AUDIT_BEAT_W-1:0] beat_last
);

  logic                       chk_running;
  logic [AUDIT_BANKS_MAX-1:0] table_req;
  logic [                4:0] table_sel;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                       chk_reset_seen = 1'b0;
  logic                       chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // one command between start and done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_running <= 1'b0;
    end else if (ctrl_audit_start || audit_ctrl_done) begin
      chk_running <= ctrl_audit_start;
    end
  end

  always_comb begin
    table_req = '0;
    for (int b = 0; b < EM_BANKS; b++) table_req[b] = table_req[b] || audit_tmem_em_mnt_req[b];
    for (int b = 0; b < L2_BANKS; b++) table_req[b] = table_req[b] || audit_tmem_l2_mnt_req[b];
    for (int b = 0; b < L3_HALVES; b++) table_req[b] = table_req[b] || audit_tmem_l3_mnt_req[b];
    table_req[0] = table_req[0] || audit_tmem_vrf_mnt_req;
    for (int b = 0; b < ACL_BANKS; b++) table_req[b] = table_req[b] || audit_tmem_acl_mnt_req[b];
  end

  assign table_sel = {tbl_em, tbl_l2, tbl_l3, tbl_vrf, tbl_acl};

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {audit_ctrl_done, audit_all_active, audit_acl_count_valid, table_req}
  ));

  // controller handshake
  a_start_idle :
  assert property (@(posedge clk) disable iff (!chk_live) ctrl_audit_start |-> audit_idle &&
                                                                                 !chk_running);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!chk_live) audit_ctrl_done |=> !audit_ctrl_done);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!chk_live) audit_ctrl_done |-> chk_running);

  a_active_running :
  assert property (@(posedge clk) disable iff (!chk_live) audit_all_active |-> chk_running &&
                                                                                 !audit_ctrl_done);

  a_refused_quiet :
  assert property (@(posedge clk) disable iff (!chk_live)
    audit_ctrl_done && (audit_ctrl_code != RC_OK) |-> $past(
      !audit_all_active
  ));

  a_code_known :
  assert property (@(posedge clk) disable iff (!chk_live)
    audit_ctrl_done |-> (audit_ctrl_code == RC_OK) || (audit_ctrl_code == RC_BAD_COMMAND));

  a_acl_count_done :
  assert property (@(posedge clk) disable iff (!chk_live)
    audit_acl_count_valid |-> audit_ctrl_done && tbl_acl && scrub);

  a_result_stable :
  assert property (@(posedge clk) disable iff (!chk_live) audit_ctrl_done |=> $stable(
      audit_ctrl_result
  ));

  // ports only while active, only of the audited table
  a_req_active :
  assert property (@(posedge clk) disable iff (!chk_live) (table_req != '0) |-> audit_all_active);

  a_one_table :
  assert property (@(posedge clk) disable iff (!chk_live) audit_all_active |-> $onehot(table_sel));

  a_req_port :
  assert property (@(posedge clk) disable iff (!chk_live) table_req == port_req);

  a_one_read :
  assert property (@(posedge clk) disable iff (!chk_live) $onehot0(port_req & ~port_write));

  // a read waits for its grant without moving
  a_read_held :
  assert property (@(posedge clk) disable iff (!chk_live) rd_want && !rd_take |=> rd_want &&
                                                                                   $stable(
      rd_bank
  ) && $stable(
      rd_row
  ));

  // fixed read latency of the banks
  a_read_return :
  assert property (@(posedge clk) disable iff (!chk_live) rd_take |-> ##3 cap_valid);

  a_return_read :
  assert property (@(posedge clk) disable iff (!chk_live) cap_valid |-> $past(rd_take, 3));

  // digest beats of one row end before the next row arrives
  a_beats_apart :
  assert property (@(posedge clk) disable iff (!chk_live) cap_valid |-> !beat_busy ||
                                                                           (beat == beat_last));

  // scrub writes
  a_queue_room :
  assert property (@(posedge clk) disable iff (!chk_live) row_write |-> queue_ready);

  a_write_scrub :
  assert property (@(posedge clk) disable iff (!chk_live) (port_write != '0) |-> scrub);

  a_clear_allowed :
  assert property (@(posedge clk) disable iff (!chk_live)
    (port_write != '0) && (write_clear != '0) |-> clearable);

  a_write_one :
  assert property (@(posedge clk) disable iff (!chk_live) $onehot0(port_write));

  for (genvar b = 0; b < AUDIT_BANKS_MAX; b++) begin : g_bank
    logic                       wait_q;
    logic                       write_q;
    logic [AUDIT_ROW_IDX_W-1:0] row_q;
    logic [AUDIT_SLOTS_MAX-1:0] wmask_q;

    // the bank wants a waiting request held unchanged
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 1'b0;
      end else begin
        wait_q <= port_req[b] && !port_gnt[b];
      end
    end

    always_ff @(posedge clk) begin
      write_q <= port_write[b];
      row_q   <= port_row[b];
      wmask_q <= port_wmask[b];
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!chk_live)
      wait_q |-> port_req[b] && (port_write[b] == write_q) && (port_row[b] == row_q) &&
          (port_wmask[b] == wmask_q));

    a_write_after_done :
    assert property (@(posedge clk) disable iff (!chk_live)
      port_write[b] && port_gnt[b] |-> !wr_busy[b] || port_wdone[b]);

    a_wdone_own :
    assert property (@(posedge clk) disable iff (!chk_live) port_wdone[b] |-> wr_busy[b]);
  end

  a_done_drained :
  assert property (@(posedge clk) disable iff (!chk_live) audit_ctrl_done |-> (wr_busy == '0) &&
                                                                                !beat_busy);

endmodule
