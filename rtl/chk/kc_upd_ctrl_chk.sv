module kc_upd_ctrl_chk
  import kc_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic tmem_all_init_done,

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

    input logic [RCODE_N-1:0] upd_host_receipt_code,
    input logic               upd_host_commit,
    input logic               upd_host_abort,

    input logic                           ctrl_idle,
    input logic                           ctrl_exec,
    input logic                           ctrl_apply,
    input logic                           ctrl_commit,
    input logic                           ctrl_drain,
    input logic                           ctrl_settle,
    input logic                           ctrl_discard,
    input logic                           ctrl_note,
    input logic                           rehash_idle,
    input logic                           rehash_done,
    input logic                           ctrl_txn_open,
    input logic                           ctrl_em_start,
    input logic                           ctrl_settle_done,
    input logic                           em_ctrl_settle_idle,
    input logic [$clog2(LOG_DEPTH+1)-1:0] log_count
);

  logic head_take;
  logic rcpt_take;
  logic rcpt_cmd_take;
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

  assign head_take = cmd_upd_valid && cmd_upd_ready && ctrl_idle;
  assign rcpt_take = upd_rcpt_valid && upd_rcpt_ready;
  assign rcpt_cmd_take = rcpt_take && !ctrl_note;
  assign rcpt_hdr = kc_rcpt_hdr_t'(upd_rcpt_data);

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
    end else if (head_take || rcpt_cmd_take) begin
      rcpt_owed_q <= head_take;
    end
  end

  assign cmd_hdr_in = kc_cmd_hdr_t'(cmd_upd_data);

  always_ff @(posedge clk) begin
    if (head_take) begin
      cmd_opcode_q <= cmd_hdr_in.opcode;
      cmd_cookie_q <= cmd_hdr_in.cookie;
    end
  end

  assign reset_active = !rst_n;

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // receipt stream
  a_rcpt_hold :
  assert property (upd_rcpt_valid && !upd_rcpt_ready |=> upd_rcpt_valid);
  a_rcpt_stable :
  assert property (upd_rcpt_valid && !upd_rcpt_ready |=> $stable(upd_rcpt_data));
  a_rcpt_last :
  assert property (upd_rcpt_valid |-> upd_rcpt_last);
  a_rcpt_room :
  assert property ($rose(upd_rcpt_valid) |-> $past(rcpt_fifo_space) != '0);
  a_rcpt_epoch :
  assert property (upd_rcpt_valid |-> rcpt_hdr.epoch == upd_all_epoch);
  a_rcpt_info :
  assert property (upd_rcpt_valid && !ctrl_note |-> rcpt_hdr.info == '0);
  a_rcpt_echo :
  assert property (upd_rcpt_valid && !ctrl_note |->
      (rcpt_hdr.opcode == cmd_opcode_q) && (rcpt_hdr.cookie == cmd_cookie_q));
  a_note_rehash :
  assert property (upd_rcpt_valid && ctrl_note |->
      (rcpt_hdr.opcode == OP_REHASH) &&
      ((rcpt_hdr.code == RC_OK) || (rcpt_hdr.code == RC_TABLE_FULL)));
  a_rcpt_code :
  assert property (upd_rcpt_valid |-> rcpt_hdr.code <= RC_BAD_COMMAND);

  // one receipt per command, in order
  a_rcpt_owed :
  assert property (rcpt_cmd_take |-> rcpt_owed_q);
  a_head_after_rcpt :
  assert property (head_take |-> !rcpt_owed_q);
  a_code_onehot :
  assert property ($onehot0(upd_host_receipt_code));
  a_code_event :
  assert property (rcpt_take |=> $onehot(upd_host_receipt_code));
  a_code_only_rcpt :
  assert property (!rcpt_take |=> upd_host_receipt_code == '0);

  // command intake
  a_no_take_in_init :
  assert property (!tmem_all_init_done |-> !cmd_upd_ready);
  a_no_take_in_txn :
  assert property ((ctrl_exec || ctrl_apply || ctrl_commit || ctrl_drain ||
                                       ctrl_settle) |-> !cmd_upd_ready);

  // epoch moves by one and only at commit
  a_epoch_hold :
  assert property (!ctrl_commit |=> $stable(upd_all_epoch));
  a_epoch_step :
  assert property (ctrl_commit |=> upd_all_epoch == $past(upd_all_epoch) + 1'b1);
  a_commit_changed :
  assert property (ctrl_commit |-> ctrl_txn_open && $past(ctrl_apply));
  a_commit_event :
  assert property (ctrl_commit |=> upd_host_commit);
  a_commit_event_only :
  assert property (!ctrl_commit |=> !upd_host_commit);

  // drain and settle
  a_drain_length :
  assert property (ctrl_commit |=> ctrl_drain [* LOOKUP_LATENCY] ##1 ctrl_settle);
  a_drain_quiet :
  assert property (ctrl_drain |-> !mnt_req_any && !upd_stash_we && !upd_stash_settle);
  a_settle_stash_once :
  assert property (upd_stash_settle |-> ctrl_settle && $past(ctrl_drain));
  a_settle_no_stash_write :
  assert property ((ctrl_settle || upd_stash_settle) |-> !upd_stash_we);
  a_settle_before_next :
  assert property (head_take |-> (log_count == '0) && em_ctrl_settle_idle);
  a_start_after_settle :
  assert property (ctrl_em_start |-> (log_count == '0) && em_ctrl_settle_idle);
  a_settle_done_clears :
  assert property (ctrl_settle_done |=> log_count == '0);
  a_log_bound :
  assert property (log_count <= ($bits(log_count))'(LOG_DEPTH));

  // seeds follow the host write rule
  a_seed_a_rule :
  assert property (!$stable(
      upd_all_seed_a
  ) |-> $past(
      rehash_done || (ctrl_idle && (upd_host_em_count == '0) && !upd_em_rehash_active)
  ));
  a_seed_b_rule :
  assert property (!$stable(
      upd_all_seed_b
  ) |-> $past(
      rehash_done || (ctrl_idle && (upd_host_em_count == '0) && !upd_em_rehash_active)
  ));

  // background rehash only between commands
  a_rehash_between :
  assert property (!rehash_idle |->
      !(ctrl_exec || ctrl_apply || ctrl_commit || ctrl_drain || ctrl_settle || ctrl_em_start));
  a_start_after_row :
  assert property (ctrl_em_start |-> $past(rehash_idle));

  // not built yet
  a_no_abort :
  assert property (!upd_stash_abort && !upd_host_abort);

  c_rcpt_stall :
  cover property (upd_rcpt_valid && !upd_rcpt_ready);
  c_rcpt_no_room :
  cover property (ctrl_settle_done ##1 (rcpt_fifo_space == '0));
  c_note :
  cover property (ctrl_note && upd_rcpt_valid && upd_rcpt_ready);
  c_discard :
  cover property (ctrl_discard && cmd_upd_valid && cmd_upd_ready && !cmd_upd_last);

endmodule
