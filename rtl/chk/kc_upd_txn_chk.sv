module kc_upd_txn_chk
  import kc_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic lpm_present,
    input logic acl_present,

    input logic ctrl_txn_begin,
    input logic ctrl_txn_result,
    input logic ctrl_txn_commit,
    input logic ctrl_txn_abort,
    input logic ctrl_txn_close,
    input logic txn_ctrl_open,
    input logic txn_ctrl_changed,
    input logic txn_ctrl_done,

    input logic [EPOCH_W-1:0] txn_all_epoch,

    input logic        em_txn_log_valid,
    input logic        lpm_txn_log_valid,
    input logic        acl_txn_log_valid,
    input logic        txn_all_settle_abort,
    input kc_txn_row_t txn_all_settle_row,
    input logic        txn_em_settle_valid,
    input logic        txn_lpm_settle_valid,
    input logic        txn_acl_settle_valid,
    input logic        em_txn_settle_ready,
    input logic        lpm_txn_settle_ready,
    input logic        acl_txn_settle_ready,
    input logic        txn_all_txn_settle,
    input logic        txn_all_txn_abort,

    input logic                           tx_idle,
    input logic                           tx_drain,
    input logic                           tx_walk,
    input logic [$clog2(LOG_DEPTH+1)-1:0] log_count,
    input logic [$clog2(LOG_DEPTH+1)-1:0] log_rd_ptr
);

  logic settle_valid_any;
  logic settle_take;
  logic reset_active;

  assign settle_valid_any = txn_em_settle_valid || txn_lpm_settle_valid || txn_acl_settle_valid;
  assign settle_take = (txn_em_settle_valid && em_txn_settle_ready) ||
      (txn_lpm_settle_valid && lpm_txn_settle_ready) ||
      (txn_acl_settle_valid && acl_txn_settle_ready);

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  assign reset_active = !rst_n || !chk_reset_seen;

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // requests from the sequencer
  a_one_request :
  assert property ($onehot0(
      {ctrl_txn_begin, ctrl_txn_result, ctrl_txn_commit, ctrl_txn_abort, ctrl_txn_close}
  ));
  a_request_idle :
  assert property ((ctrl_txn_begin || ctrl_txn_result || ctrl_txn_commit || ctrl_txn_abort ||
                    ctrl_txn_close) |-> tx_idle);
  a_begin_closed :
  assert property (ctrl_txn_begin |-> !txn_ctrl_open);
  a_close_open :
  assert property ((ctrl_txn_abort || ctrl_txn_close) |-> txn_ctrl_open);
  a_commit_changed :
  assert property (ctrl_txn_commit |-> txn_ctrl_changed);
  a_close_unchanged :
  assert property (ctrl_txn_close |-> !txn_ctrl_changed && (log_count == '0));
  a_closed_after :
  assert property ((ctrl_txn_commit || ctrl_txn_abort || ctrl_txn_close) |=> !txn_ctrl_open);

  // epoch, drain and walk
  a_epoch_step :
  assert property (ctrl_txn_commit |=> txn_all_epoch == $past(txn_all_epoch) + 1'b1);
  a_epoch_hold :
  assert property (!ctrl_txn_commit |=> $stable(txn_all_epoch));
  a_drain_length :
  assert property (ctrl_txn_commit |=> tx_drain [* LOOKUP_LATENCY] ##1 tx_walk);
  a_abort_no_drain :
  assert property (ctrl_txn_abort |=> tx_walk);
  a_flops_at_walk_start :
  assert property ((txn_all_txn_settle || txn_all_txn_abort) |-> tx_walk && $past(!tx_walk));
  a_flops_once :
  assert property ($rose(
      tx_walk
  ) |-> (txn_all_txn_settle != txn_all_txn_abort) && (txn_all_txn_abort == txn_all_settle_abort));
  a_done_in_walk :
  assert property (txn_ctrl_done |-> tx_walk && (log_rd_ptr == log_count) && !settle_valid_any);
  a_done_clears :
  assert property (txn_ctrl_done |=> tx_idle && (log_count == '0));

  // log
  a_log_one :
  assert property ($onehot0({em_txn_log_valid, lpm_txn_log_valid, acl_txn_log_valid}));
  a_log_room :
  assert property ((em_txn_log_valid || lpm_txn_log_valid || acl_txn_log_valid) |->
      tx_idle && (log_count < ($bits(
      log_count
  ))'(LOG_DEPTH)));
  a_log_bound :
  assert property (log_count <= ($bits(log_count))'(LOG_DEPTH));
  a_rd_ptr_bound :
  assert property (log_rd_ptr <= log_count);

  // settle handshake, one owner per row
  a_settle_owner :
  assert property ($onehot0({txn_em_settle_valid, txn_lpm_settle_valid, txn_acl_settle_valid}));
  a_settle_em_table :
  assert property (txn_em_settle_valid |-> txn_all_settle_row.table_id == TBL_EM);
  a_settle_lpm_table :
  assert property (txn_lpm_settle_valid |-> lpm_present &&
      (txn_all_settle_row.table_id inside {TBL_L2, TBL_L3, TBL_VRF}));
  a_settle_acl_table :
  assert property (txn_acl_settle_valid |-> acl_present &&
      (txn_all_settle_row.table_id == TBL_ACL));
  a_settle_in_walk :
  assert property (settle_valid_any |-> tx_walk);
  a_settle_hold :
  assert property (settle_valid_any && !settle_take |=> settle_valid_any && $stable(
      txn_all_settle_row
  ));
  a_settle_flag_stable :
  assert property (tx_walk && $past(tx_walk) |-> $stable(txn_all_settle_abort));

  c_walk_rows :
  cover property (settle_take ##1 settle_take);
  c_abort_rows :
  cover property (settle_take && txn_all_settle_abort);
  c_settle_wait :
  cover property (settle_valid_any && !settle_take);

endmodule
