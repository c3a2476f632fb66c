module kc_upd_ctrl_disp
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic audit_present,

    input logic ctrl_disp_yield_go,
    input logic ctrl_disp_aged_go,
    input logic ctrl_disp_plan,
    input logic ctrl_disp_engine,
    input logic ctrl_disp_close,

    input logic             cmd_ctrl_bad,
    input kc_upd_cmd_kind_e cmd_ctrl_kind,
    input logic             txn_ctrl_open,
    input logic             txn_ctrl_failed,
    input logic             txn_ctrl_changed,
    input logic             upd_em_rehash_active,

    input logic      em_ctrl_plan_valid,
    input kc_rcode_e em_ctrl_plan_code,
    input logic      em_ctrl_plan_change,
    input logic      em_ctrl_plan_count_inc,
    input logic      em_ctrl_plan_count_dec,
    input logic      lpm_ctrl_done,
    input kc_rcode_e lpm_ctrl_code,
    input logic      lpm_ctrl_change,
    input logic      acl_ctrl_done,
    input kc_rcode_e acl_ctrl_code,
    input logic      acl_ctrl_change,
    input logic      audit_ctrl_done,
    input kc_rcode_e audit_ctrl_code,

    output logic go_em,
    output logic go_engine,
    output logic go_audit,
    output logic go_commit,
    output logic go_abort,
    output logic go_close,
    output logic go_begin,
    output logic go_rehash,

    output logic em_start_q,
    output logic lpm_start_q,
    output logic acl_start_q,
    output logic audit_start_q,

    output logic      plan_apply,
    output logic      plan_cancel,
    output logic      audit_done,
    output logic      engine_done,
    output kc_rcode_e rcpt_code_q,
    output logic      result_change_q,
    output logic      result_inc_q,
    output logic      result_dec_q,
    output logic      txn_result,
    output logic      txn_result_fail
);

  kc_rcode_e go_code;
  logic      yield_go;
  logic      aged_go;
  kc_rcode_e engine_code;
  logic      engine_change;

  assign yield_go = ctrl_disp_yield_go;
  assign aged_go  = ctrl_disp_aged_go;

  // dispatch of a whole command
  always_comb begin
    go_em     = 1'b0;
    go_engine = 1'b0;
    go_audit  = 1'b0;
    go_commit = 1'b0;
    go_abort  = 1'b0;
    go_close  = 1'b0;
    go_begin  = 1'b0;
    go_rehash = 1'b0;
    go_code   = RC_OK;
    if (cmd_ctrl_bad) begin
      go_code = RC_BAD_COMMAND;
    end else begin
      unique case (cmd_ctrl_kind)
        CMD_EM: go_em = 1'b1;
        CMD_LPM, CMD_ACL: go_engine = 1'b1;
        CMD_AUDIT: begin
          go_audit = !txn_ctrl_open;
          go_code  = txn_ctrl_open ? RC_BAD_COMMAND : RC_OK;
        end
        CMD_BEGIN: begin
          go_begin = !txn_ctrl_open;
          go_code  = txn_ctrl_open ? RC_BAD_COMMAND : RC_OK;
        end
        CMD_COMMIT: begin
          // an all-or-nothing transaction with a failed command is aborted instead
          go_abort  = txn_ctrl_open && txn_ctrl_failed;
          go_commit = txn_ctrl_open && !txn_ctrl_failed && txn_ctrl_changed;
          go_close  = txn_ctrl_open && !txn_ctrl_failed && !txn_ctrl_changed;
          go_code   = !txn_ctrl_open ? RC_BAD_COMMAND : txn_ctrl_failed ? RC_ABORTED : RC_OK;
        end
        CMD_ABORT: begin
          go_abort = txn_ctrl_open;
          go_code  = txn_ctrl_open ? RC_OK : RC_BAD_COMMAND;
        end
        default: begin
          go_rehash = !upd_em_rehash_active;
          go_code   = upd_em_rehash_active ? RC_BAD_COMMAND : RC_OK;
        end
      endcase
    end
  end

  // engine starts, one cycle after the dispatch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_start_q    <= 1'b0;
      lpm_start_q   <= 1'b0;
      acl_start_q   <= 1'b0;
      audit_start_q <= 1'b0;
    end else if (yield_go || aged_go || em_start_q || lpm_start_q || acl_start_q || audit_start_q)
    begin
      em_start_q    <= (yield_go && go_em) || aged_go;
      lpm_start_q   <= yield_go && go_engine && (cmd_ctrl_kind == CMD_LPM);
      acl_start_q   <= yield_go && go_engine && (cmd_ctrl_kind == CMD_ACL);
      audit_start_q <= yield_go && go_audit;
    end
  end

  // command outcome
  assign plan_apply = ctrl_disp_plan && em_ctrl_plan_valid && em_ctrl_plan_change;
  assign plan_cancel = ctrl_disp_plan && em_ctrl_plan_valid && !em_ctrl_plan_change;
  assign audit_done = ctrl_disp_engine && audit_present && audit_ctrl_done;
  assign engine_done = ctrl_disp_engine && (lpm_ctrl_done || acl_ctrl_done || audit_done);
  assign engine_code = audit_done ? audit_ctrl_code : lpm_ctrl_done ? lpm_ctrl_code : acl_ctrl_code;
  assign engine_change = !audit_done && (lpm_ctrl_done ? lpm_ctrl_change : acl_ctrl_change);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_code_q     <= RC_OK;
      result_change_q <= 1'b0;
      result_inc_q    <= 1'b0;
      result_dec_q    <= 1'b0;
    end else if (yield_go || aged_go || (ctrl_disp_plan && em_ctrl_plan_valid) || engine_done) begin
      if (yield_go || aged_go) begin
        rcpt_code_q     <= aged_go ? RC_OK : go_code;
        result_change_q <= 1'b0;
        result_inc_q    <= 1'b0;
        result_dec_q    <= 1'b0;
      end else if (engine_done) begin
        rcpt_code_q     <= engine_code;
        result_change_q <= engine_change && (engine_code == RC_OK);
      end else begin
        rcpt_code_q     <= em_ctrl_plan_code;
        result_change_q <= plan_apply;
        result_inc_q    <= plan_apply && em_ctrl_plan_count_inc;
        result_dec_q    <= plan_apply && em_ctrl_plan_count_dec;
      end
    end
  end

  // table commands report at close, the others when they are dispatched
  assign txn_result = ctrl_disp_close ||
      (yield_go && !go_em && !go_engine && !go_audit && !go_commit && !go_abort && !go_close &&
       !go_begin);
  assign txn_result_fail = ctrl_disp_close ? (rcpt_code_q != RC_OK) : (go_code != RC_OK);

endmodule
