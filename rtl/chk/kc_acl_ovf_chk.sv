module kc_acl_ovf_chk
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  upd_ovf_we,
    input logic              [ACL_OVF_IDX_W-1:0] upd_ovf_idx,
    input kc_acl_ovf_entry_t                     upd_ovf_entry,
    input logic                                  ctrl_all_txn_settle,
    input logic                                  ctrl_all_txn_abort,
    input kc_acl_ovf_entry_t                     ovf_upd_entries    [ACL_OVF_N],

    input logic                             acl_ovf_lkp_valid_s5,
    input logic                             acl_ovf_lkp_wide_s5,
    input logic                             acl_ovf_lkp_parity_s5,
    input logic        [ACL_KEY_WIDE_W-1:0] acl_ovf_lkp_key_s5,
    input kc_acl_res_t                      ovf_acl_lkp_res_s10
);

  localparam int ResDelay = 5;

  logic                                  chk_full;
  kc_acl_ovf_entry_t                     chk_entry_prev  [ACL_OVF_N];
  kc_acl_ovf_entry_t                     chk_write_prev;
  logic                                  chk_we_prev;
  logic              [ACL_OVF_IDX_W-1:0] chk_idx_prev;
  logic                                  chk_settle_prev;
  logic                                  chk_abort_prev;
  logic              [    ACL_OVF_N-1:0] chk_answer_s5;
  kc_acl_res_t                           chk_expect_s5;
  kc_acl_res_t       [       ResDelay:1] chk_expect_line;
  logic              [    ACL_OVF_N-1:0] chk_entry_ok;
  logic              [       ResDelay:1] chk_lookup_line;

  function automatic kc_state_e chk_settled(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_VALID;
      ST_PEND_DEL: return ST_EMPTY;
      default:     return state;
    endcase
  endfunction

  function automatic kc_state_e chk_aborted(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_EMPTY;
      ST_PEND_DEL: return ST_VALID;
      default:     return state;
    endcase
  endfunction

  function automatic kc_acl_ovf_entry_t chk_restated(input kc_acl_ovf_entry_t entry,
                                                     input kc_state_e state);
    kc_acl_ovf_entry_t next;
    next = entry;
    next.state = state;
    return next;
  endfunction

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  logic chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
      chk_full <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
      chk_full <= chk_live;
    end
  end

  // previous cycle, kept in flops rather than $past on the entry array
  always_ff @(posedge clk) begin
    chk_entry_prev  <= ovf_upd_entries;
    chk_write_prev  <= upd_ovf_entry;
    chk_we_prev     <= upd_ovf_we;
    chk_idx_prev    <= upd_ovf_idx;
    chk_settle_prev <= ctrl_all_txn_settle;
    chk_abort_prev  <= ctrl_all_txn_abort;
  end

  // expected value of each entry after the last cycle's write, settle or abort
  always_comb begin
    kc_acl_ovf_entry_t expect_entry;
    for (int i = 0; i < ACL_OVF_N; i++) begin
      if (chk_we_prev && chk_idx_prev == ACL_OVF_IDX_W'(i)) begin
        expect_entry = chk_write_prev;
      end else if (chk_settle_prev) begin
        expect_entry = chk_restated(chk_entry_prev[i], chk_settled(chk_entry_prev[i].state));
      end else if (chk_abort_prev) begin
        expect_entry = chk_restated(chk_entry_prev[i], chk_aborted(chk_entry_prev[i].state));
      end else begin
        expect_entry = chk_entry_prev[i];
      end
      chk_entry_ok[i] = (ovf_upd_entries[i] == expect_entry);
    end
  end

  // the lowest entry of the best rank among those answering in the compare cycle
  always_comb begin
    kc_state_e state;
    logic      seen;
    chk_expect_s5 = '0;
    for (int i = 0; i < ACL_OVF_N; i++) begin
      state = ovf_upd_entries[i].state;
      case (state)
        ST_VALID:    seen = 1'b1;
        ST_PEND_ADD: seen = (ovf_upd_entries[i].tag == acl_ovf_lkp_parity_s5);
        ST_PEND_DEL: seen = (ovf_upd_entries[i].tag != acl_ovf_lkp_parity_s5);
        default:     seen = 1'b0;
      endcase
      chk_answer_s5[i] = acl_ovf_lkp_valid_s5 && seen
          && (ovf_upd_entries[i].wide == acl_ovf_lkp_wide_s5)
          && ((acl_ovf_lkp_key_s5 & ovf_upd_entries[i].mask) == ovf_upd_entries[i].value);
      if (chk_answer_s5[i] && (!chk_expect_s5.hit || acl_rank(
              1'b1, ovf_upd_entries[i].priority_value, ovf_upd_entries[i].rule_id
          ) > acl_rank(
              1'b1, chk_expect_s5.priority_value, chk_expect_s5.rule_id
          ))) begin
        chk_expect_s5.hit = 1'b1;
        chk_expect_s5.overflow = 1'b1;
        chk_expect_s5.action = ovf_upd_entries[i].action;
        chk_expect_s5.priority_value = ovf_upd_entries[i].priority_value;
        chk_expect_s5.rule_id = ovf_upd_entries[i].rule_id;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lookup_line <= '0;
    end else begin
      chk_lookup_line <= {chk_lookup_line[ResDelay-1:1], acl_ovf_lkp_valid_s5};
    end
  end

  always_ff @(posedge clk) begin
    chk_expect_line <= {chk_expect_line[ResDelay-1:1], chk_expect_s5};
  end

  // write port against the parallel operations
  a_no_we_with_settle :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_ovf_we && ctrl_all_txn_settle));

  a_no_we_with_abort :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_ovf_we && ctrl_all_txn_abort));

  a_settle_abort_apart :
  assert property (@(posedge clk) disable iff (!chk_live)
    !(ctrl_all_txn_settle && ctrl_all_txn_abort));

  a_control_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        upd_ovf_we,
        ctrl_all_txn_settle,
        ctrl_all_txn_abort,
        acl_ovf_lkp_valid_s5,
        ovf_acl_lkp_res_s10.hit
      }
  ));

  a_write_known :
  assert property (@(posedge clk) disable iff (!chk_live) upd_ovf_we |-> !$isunknown(
      {upd_ovf_idx, upd_ovf_entry.state}
  ));

  // every entry changes only through the write port, settle or abort
  a_entries :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> chk_entry_ok == '1);

  // the answer is the best entry of the compare cycle, with every field of that cycle
  a_result :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_lookup_line[ResDelay] |-> ovf_acl_lkp_res_s10 == chk_expect_line[ResDelay]);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    !chk_lookup_line[ResDelay] |-> ovf_acl_lkp_res_s10 == '0);

endmodule
