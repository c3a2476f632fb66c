module kc_upd_acl_eval
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic                      eval_wide,
    input logic [     RULE_ID_W-1:0] eval_rule_id,
    input logic [ACL_KEY_WIDE_W-1:0] eval_value,

    // the slot mask is the group's, so it is not compared
    // verilator lint_off UNUSEDSIGNAL
    input kc_acl_row_t                 tmem_eval_rdata,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [ACL_SLOTS-1:0] tmem_eval_rerr,

    output kc_upd_acl_row_eval_t eval_rows_row
);

  // a present rule is valid or pending-add, a free slot is empty
  always_comb begin
    eval_rows_row = '0;
    for (int s = ACL_SLOTS - 1; s >= 0; s--) begin
      if (!tmem_eval_rerr[s] &&
          ((tmem_eval_rdata[s].state == ST_VALID) || (tmem_eval_rdata[s].state == ST_PEND_ADD)) &&
          (tmem_eval_rdata[s].wide == eval_wide) && (tmem_eval_rdata[s].rule_id == eval_rule_id) &&
          (tmem_eval_rdata[s].value == eval_value)) begin
        eval_rows_row.found          = 1'b1;
        eval_rows_row.found_pend     = (tmem_eval_rdata[s].state == ST_PEND_ADD);
        eval_rows_row.found_slot     = ACL_SLOT_IDX_W'(s);
        eval_rows_row.found_priority = tmem_eval_rdata[s].priority_value;
        eval_rows_row.found_action   = tmem_eval_rdata[s].action;
      end
      if (!tmem_eval_rerr[s] && (tmem_eval_rdata[s].state == ST_EMPTY)) begin
        eval_rows_row.free      = eval_rows_row.free + 1'b1;
        eval_rows_row.free_slot = ACL_SLOT_IDX_W'(s);
      end
    end
    eval_rows_row.err = |tmem_eval_rerr;
  end

endmodule
