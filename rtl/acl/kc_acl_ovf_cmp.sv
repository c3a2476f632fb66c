module kc_acl_ovf_cmp
  import kc_pkg::*;
  import kc_acl_pkg::*;
#(
    parameter  int ENTRIES = 16,
    localparam int PAIRS   = ENTRIES / 2
) (
    input logic                      cmp_valid_s5,
    input logic                      cmp_wide_s5,
    input logic                      cmp_parity_s5,
    input logic [ACL_KEY_WIDE_W-1:0] cmp_key_s5,

    input kc_state_e                      ovf_cmp_state   [ENTRIES],
    input logic                           ovf_cmp_tag     [ENTRIES],
    input logic                           ovf_cmp_wide    [ENTRIES],
    input logic      [    ACL_PRIO_W-1:0] ovf_cmp_priority[ENTRIES],
    input logic      [     RULE_ID_W-1:0] ovf_cmp_rule_id [ENTRIES],
    input logic      [  ACL_ACTION_W-1:0] ovf_cmp_action  [ENTRIES],
    input logic      [ACL_KEY_WIDE_W-1:0] ovf_cmp_value   [ENTRIES],
    input logic      [ACL_KEY_WIDE_W-1:0] ovf_cmp_mask    [ENTRIES],

    output kc_acl_res_t cmp_ovf_pair_c6    [PAIRS],
    output logic        cmp_ovf_pair_odd_c6[PAIRS]
);

  kc_acl_res_t cmp_leaf_c6[ENTRIES];

  // only the rank fields take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic second_wins(input kc_acl_res_t first, input kc_acl_res_t second);
    return acl_rank(first.hit, first.priority_value, first.rule_id) <
        acl_rank(second.hit, second.priority_value, second.rule_id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      cmp_leaf_c6[i].hit = cmp_valid_s5 &&
          entry_visible(ovf_cmp_state[i], ovf_cmp_tag[i], cmp_parity_s5) &&
          (ovf_cmp_wide[i] == cmp_wide_s5) && ((cmp_key_s5 & ovf_cmp_mask[i]) == ovf_cmp_value[i]);
      cmp_leaf_c6[i].err = 1'b0;
      cmp_leaf_c6[i].overflow = 1'b1;
      cmp_leaf_c6[i].action = ovf_cmp_action[i];
      cmp_leaf_c6[i].priority_value = ovf_cmp_priority[i];
      cmp_leaf_c6[i].rule_id = ovf_cmp_rule_id[i];
    end
    for (int p = 0; p < PAIRS; p++) begin
      cmp_ovf_pair_odd_c6[p] = second_wins(cmp_leaf_c6[2*p], cmp_leaf_c6[2*p+1]);
      cmp_ovf_pair_c6[p] = cmp_ovf_pair_odd_c6[p] ? cmp_leaf_c6[2*p+1] : cmp_leaf_c6[2*p];
    end
  end

endmodule
