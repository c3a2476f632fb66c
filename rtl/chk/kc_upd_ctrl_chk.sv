module kc_upd_ctrl_chk
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic tmem_all_init_done,
    input logic lpm_present,
    input logic acl_present,
    input logic audit_present,

    input logic                   cmd_upd_valid,
    input logic                   cmd_upd_ready,
    input logic [AXIS_DATA_W-1:0] cmd_upd_data,
    input logic                   cmd_upd_last,

    input logic                                     upd_rcpt_valid,
    input logic                                     upd_rcpt_ready,
    input logic [                  AXIS_DATA_W-1:0] upd_rcpt_data,
    input logic                                     upd_rcpt_last,
    input logic [$clog2(RCPT_FIFO_DEPTH + 1) - 1:0] rcpt_fifo_space,

    input logic [EPOCH_W-1:0] upd_all_epoch,
    input logic [ SEED_W-1:0] upd_all_seed_a,
    input logic [ SEED_W-1:0] upd_all_seed_b,
    input logic               upd_em_rehash_active,
    input logic [       15:0] upd_host_em_count,

    input logic upd_tmem_em_mnt_req[EM_BANKS],
    input logic upd_stash_we,
    input logic upd_stash_settle,
    input logic upd_stash_abort,

    input logic                                             ctrl_lpm_start,
    input logic                                             ctrl_acl_start,
    input logic                                             ctrl_audit_start,
    input kc_cmd_hdr_t                                      ctrl_all_hdr,
    input logic        [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] ctrl_all_beats,
    input logic        [  LOG_SPACE_W-1:0]                  ctrl_all_log_space,
    input logic                                             lpm_ctrl_log_valid,
    input logic                                             acl_ctrl_log_valid,
    input logic                                             ctrl_lpm_settle_valid,
    input logic                                             ctrl_acl_settle_valid,
    input logic                                             ctrl_all_txn_settle,
    input logic                                             ctrl_all_txn_abort,

    input logic               upd_host_busy,
    input logic               upd_host_txn_open,
    input logic [RCODE_N-1:0] upd_host_receipt_code,
    input logic               upd_host_commit,
    input logic               upd_host_abort,
    input logic               upd_host_aged,

    input logic ctrl_scan_idle,
    input logic scan_ctrl_aged_valid,
    input logic ctrl_scan_aged_ready,

    input logic                           ctrl_idle,
    input logic                           ctrl_note,
    input logic                           ctrl_run,
    input logic                           ctrl_commit,
    input logic                           ctrl_abort,
    input logic                           ctrl_wait,
    input logic                           ctrl_apply,
    input logic                           ctrl_engine,
    input logic                           cmd_head,
    input logic                           cmd_hold,
    input logic                           cmd_discard,
    input logic                           rehash_idle,
    input logic                           rehash_notice,
    input logic                           ctrl_aged,
    input logic                           rehash_done,
    input logic                           txn_changed,
    input logic                           txn_failed,
    input logic                           result_change,
    input logic                           ctrl_em_start,
    input logic                           em_ctrl_log_valid,
    input logic                           em_ctrl_settle_idle,
    input logic                           lpm_ctrl_settle_idle,
    input logic                           acl_ctrl_settle_idle,
    input logic [$clog2(LOG_DEPTH+1)-1:0] log_count
);

  logic rcpt_take;
  logic rcpt_done;
  logic rcpt_cmd_take;
  logic rcpt_first_q;
  logic [1:0] rcpt_beat_q;
  logic [1:0] rcpt_tail_q;
  logic [1:0] rcpt_tail;
  logic mnt_req_any;
  logic rcpt_owed_q;
  kc_opcode_e cmd_opcode_q;
  logic [15:0] cmd_cookie_q;
  // only opcode and cookie come back in the receipt
  // verilator lint_off UNUSEDSIGNAL
  kc_cmd_hdr_t cmd_hdr_in;
  // verilator lint_on UNUSEDSIGNAL
  kc_rcpt_hdr_t rcpt_hdr;
  logic reset_active;

  assign rcpt_take = upd_rcpt_valid && upd_rcpt_ready;
  assign rcpt_done = rcpt_take && upd_rcpt_last;
  assign rcpt_cmd_take = rcpt_done && !ctrl_note && !ctrl_aged;
  assign rcpt_hdr = kc_rcpt_hdr_t'(upd_rcpt_data);

  // beats a receipt must have, from its header
  always_comb begin
    rcpt_tail = 2'd0;
    if ((rcpt_hdr.opcode == OP_AUDIT) && (rcpt_hdr.code == RC_OK)) rcpt_tail = 2'd1;
    // a malformed command can carry the aged opcode, so the notice is told by the state
    if (ctrl_aged) rcpt_tail = rcpt_hdr.info[0] ? 2'd3 : 2'd2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_first_q <= 1'b1;
      rcpt_beat_q  <= '0;
      rcpt_tail_q  <= '0;
    end else if (rcpt_take) begin
      rcpt_first_q <= upd_rcpt_last;
      rcpt_beat_q  <= upd_rcpt_last ? 2'd0 : rcpt_beat_q + 1'b1;
      if (rcpt_first_q) rcpt_tail_q <= rcpt_tail;
    end
  end

  always_comb begin
    mnt_req_any = 1'b0;
    for (int b = 0; b < EM_BANKS; b++) begin
      mnt_req_any = mnt_req_any || upd_tmem_em_mnt_req[b];
    end
  end

  // receipts owed, one per accepted command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_owed_q <= 1'b0;
    end else if (cmd_head || rcpt_cmd_take) begin
      rcpt_owed_q <= cmd_head;
    end
  end

  assign cmd_hdr_in = kc_cmd_hdr_t'(cmd_upd_data);

  always_ff @(posedge clk) begin
    if (cmd_head) begin
      cmd_opcode_q <= cmd_hdr_in.opcode;
      cmd_cookie_q <= cmd_hdr_in.cookie;
    end
  end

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

  // receipt stream
  a_rcpt_hold :
  assert property (upd_rcpt_valid && !upd_rcpt_ready |=> upd_rcpt_valid);
  a_rcpt_stable :
  assert property (upd_rcpt_valid && !upd_rcpt_ready |=> $stable(upd_rcpt_data));
  a_rcpt_last_head :
  assert property (upd_rcpt_valid && rcpt_first_q |-> upd_rcpt_last == (rcpt_tail == '0));
  a_rcpt_last_tail :
  assert property (upd_rcpt_valid && !rcpt_first_q |-> upd_rcpt_last == (rcpt_beat_q == rcpt_tail_q));
  a_rcpt_room :
  assert property ($rose(
      upd_rcpt_valid
  ) |-> $past(
      rcpt_fifo_space
  ) > $past(
      ($bits(rcpt_fifo_space))'(rcpt_tail)
  ));
  a_rcpt_no_gap :
  assert property (rcpt_take && !upd_rcpt_last |=> upd_rcpt_valid);
  a_rcpt_epoch :
  assert property (upd_rcpt_valid && rcpt_first_q |-> rcpt_hdr.epoch == upd_all_epoch);
  a_rcpt_info :
  assert property (upd_rcpt_valid && rcpt_first_q && !ctrl_note && !ctrl_aged |-> rcpt_hdr.info == '0);
  a_rcpt_echo :
  assert property (upd_rcpt_valid && rcpt_first_q && !ctrl_note && !ctrl_aged |->
      (rcpt_hdr.opcode == cmd_opcode_q) && (rcpt_hdr.cookie == cmd_cookie_q));
  a_note_rehash :
  assert property (upd_rcpt_valid && ctrl_note |->
      (rcpt_hdr.opcode == OP_REHASH) &&
      ((rcpt_hdr.code == RC_OK) || (rcpt_hdr.code == RC_TABLE_FULL)));
  a_rcpt_code :
  assert property (upd_rcpt_valid && rcpt_first_q |-> rcpt_hdr.code <= RC_BAD_COMMAND);
  a_rcpt_aborted :
  assert property (upd_rcpt_valid && rcpt_first_q && (rcpt_hdr.code == RC_ABORTED) |->
      !ctrl_note && (rcpt_hdr.opcode == OP_COMMIT));
  a_rcpt_closed :
  assert property (upd_rcpt_valid && rcpt_first_q && !ctrl_note &&
      (rcpt_hdr.code != RC_BAD_COMMAND) &&
      ((rcpt_hdr.opcode == OP_COMMIT) || (rcpt_hdr.opcode == OP_ABORT)) |-> !upd_host_txn_open);
  a_rcpt_opened :
  assert property (upd_rcpt_valid && rcpt_first_q && !ctrl_note && (rcpt_hdr.code == RC_OK) &&
      (rcpt_hdr.opcode == OP_BEGIN) |-> upd_host_txn_open);

  // one receipt per command, in order
  a_rcpt_owed :
  assert property (rcpt_cmd_take |-> rcpt_owed_q);
  a_head_after_rcpt :
  assert property (cmd_head |-> !rcpt_owed_q);
  a_code_onehot :
  assert property ($onehot0(upd_host_receipt_code));
  a_code_event :
  assert property (rcpt_done |=> $onehot(upd_host_receipt_code));
  a_code_only_rcpt :
  assert property (!rcpt_done |=> upd_host_receipt_code == '0);

  // command intake
  a_no_take_in_init :
  assert property (!tmem_all_init_done |-> !cmd_upd_ready);
  a_no_take_in_run :
  assert property (ctrl_run |-> !cmd_upd_ready);
  a_hold_stable :
  assert property (cmd_hold && $past(
      cmd_hold
  ) |-> $stable(
      ctrl_all_hdr
  ) && $stable(
      ctrl_all_beats
  ));
  a_busy :
  assert property ((ctrl_run || cmd_hold || cmd_discard) |-> upd_host_busy);

  // engines start from a held command, and only when present
  a_lpm_start :
  assert property (ctrl_lpm_start |-> lpm_present && cmd_hold && ctrl_engine);
  a_acl_start :
  assert property (ctrl_acl_start |-> acl_present && cmd_hold && ctrl_engine);
  a_log_space_stable :
  assert property (ctrl_run && $past(ctrl_run) |-> $stable(ctrl_all_log_space));
  // the audit takes the table ports from the engines, so none of them may still be settling or clearing
  a_audit_start :
  assert property (ctrl_audit_start |-> audit_present && cmd_hold && ctrl_engine &&
      !upd_host_txn_open && rehash_idle && em_ctrl_settle_idle &&
      (!lpm_present || lpm_ctrl_settle_idle) && (!acl_present || acl_ctrl_settle_idle));
  a_one_start :
  assert property ($onehot0({ctrl_em_start, ctrl_lpm_start, ctrl_acl_start, ctrl_audit_start}));
  a_log_in_command :
  assert property ((em_ctrl_log_valid || lpm_ctrl_log_valid || acl_ctrl_log_valid) |->
      ctrl_apply || ctrl_engine);
  a_lpm_settle_present :
  assert property (ctrl_lpm_settle_valid |-> lpm_present && ctrl_wait);
  a_acl_settle_present :
  assert property (ctrl_acl_settle_valid |-> acl_present && ctrl_wait);

  // epoch moves by one and only at a commit of a changed transaction
  a_epoch_hold :
  assert property (!ctrl_commit |=> $stable(upd_all_epoch));
  a_epoch_step :
  assert property (ctrl_commit |=> upd_all_epoch == $past(upd_all_epoch) + 1'b1);
  a_commit_changed :
  assert property (ctrl_commit |->
      upd_host_txn_open ? (txn_changed && !txn_failed) : result_change);
  a_commit_event :
  assert property (ctrl_commit |=> upd_host_commit);
  a_commit_event_only :
  assert property (!ctrl_commit |=> !upd_host_commit);
  a_abort_open :
  assert property (ctrl_abort |-> upd_host_txn_open);
  a_abort_event :
  assert property (ctrl_abort |=> upd_host_abort);
  a_abort_event_only :
  assert property (!ctrl_abort |=> !upd_host_abort);

  // drain, then the flop arrays settle with the row walk
  a_drain_length :
  assert property (ctrl_commit |=> (!upd_stash_settle) [* LOOKUP_LATENCY] ##1 upd_stash_settle);
  a_drain_quiet :
  assert property (ctrl_commit |=>
      (!mnt_req_any && !upd_stash_we && !upd_stash_settle) [* LOOKUP_LATENCY]);
  a_settle_once :
  assert property (upd_stash_settle |-> ctrl_wait && !upd_host_txn_open);
  a_abort_once :
  assert property (upd_stash_abort |-> ctrl_wait && $past(ctrl_abort));
  a_flops_follow_stash :
  assert property ((ctrl_all_txn_settle == upd_stash_settle) &&
                   (ctrl_all_txn_abort == upd_stash_abort));
  a_walk_no_stash_write :
  assert property (ctrl_wait |-> !upd_stash_we);
  a_settle_before_next :
  assert property (cmd_head |-> em_ctrl_settle_idle && (upd_host_txn_open || (log_count == '0)));
  a_start_after_settle :
  assert property (ctrl_em_start |-> em_ctrl_settle_idle);
  a_closed_log_empty :
  assert property (ctrl_idle && !upd_host_txn_open |-> log_count == '0);

  // seeds follow the host write rule
  a_seed_a_rule :
  assert property (!$stable(
      upd_all_seed_a
  ) |-> $past(
      rehash_done || (ctrl_idle && !upd_host_txn_open && (upd_host_em_count == '0) &&
                      !upd_em_rehash_active)
  ));
  a_seed_b_rule :
  assert property (!$stable(
      upd_all_seed_b
  ) |-> $past(
      rehash_done || (ctrl_idle && !upd_host_txn_open && (upd_host_em_count == '0) &&
                      !upd_em_rehash_active)
  ));

  // background rehash only between commands and outside transactions
  a_rehash_between :
  assert property (!rehash_idle |-> !(ctrl_run || ctrl_em_start || upd_host_txn_open));
  a_start_after_row :
  assert property (ctrl_em_start |-> $past(rehash_idle));

  // aged deletes start only from an idle controller and never overlap other work
  a_scan_ready_idle :
  assert property (ctrl_scan_aged_ready |-> ctrl_scan_idle);
  a_scan_idle_quiet :
  assert property (ctrl_scan_idle |-> ctrl_idle && !upd_host_txn_open && rehash_idle &&
      !rehash_notice && tmem_all_init_done && !ctrl_aged);
  a_scan_first :
  assert property (ctrl_scan_idle && scan_ctrl_aged_valid |-> !cmd_upd_ready);
  a_scan_take :
  assert property (ctrl_scan_aged_ready && scan_ctrl_aged_valid |=> ctrl_aged && !ctrl_scan_idle);
  a_aged_busy :
  assert property (ctrl_aged |-> !ctrl_scan_idle && !upd_host_txn_open && upd_host_busy);
  a_aged_rcpt :
  assert property (upd_rcpt_valid && rcpt_first_q && ctrl_aged |->
      (rcpt_hdr.opcode == OP_AGED) && (rcpt_hdr.code == RC_OK) && (rcpt_hdr.cookie == '0) &&
      (rcpt_hdr.info[15:2] == '0));
  a_aged_only_aged :
  assert property (upd_rcpt_valid && rcpt_first_q && (rcpt_hdr.opcode == OP_AGED) &&
      (rcpt_hdr.code == RC_OK) |-> ctrl_aged);
  a_aged_event :
  assert property (rcpt_done && ctrl_aged |=> upd_host_aged);
  a_aged_event_only :
  assert property (!(rcpt_done && ctrl_aged) |=> !upd_host_aged);

  c_aged_narrow :
  cover property (rcpt_done && ctrl_aged && (rcpt_beat_q == 2'd2));
  c_aged_wide :
  cover property (rcpt_done && ctrl_aged && (rcpt_beat_q == 2'd3));
  c_rcpt_stall :
  cover property (upd_rcpt_valid && !upd_rcpt_ready);
  c_rcpt_no_room :
  cover property (ctrl_wait ##1 (rcpt_fifo_space == '0));
  c_note :
  cover property (ctrl_note && upd_rcpt_valid && upd_rcpt_ready);
  c_rcpt_tail_stall :
  cover property (upd_rcpt_valid && !rcpt_first_q && !upd_rcpt_ready);
  c_discard :
  cover property (cmd_discard && cmd_upd_valid && cmd_upd_ready && !cmd_upd_last);
  c_txn_commit :
  cover property (ctrl_commit && upd_host_txn_open);
  c_txn_abort :
  cover property (ctrl_abort && !txn_failed);
  c_txn_aborted_commit :
  cover property (ctrl_abort && txn_failed);

endmodule
