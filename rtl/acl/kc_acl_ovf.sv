module kc_acl_ovf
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

    output kc_acl_ovf_entry_t ovf_upd_entries[ACL_OVF_N],

    input logic                      acl_ovf_lkp_valid_s5,
    input logic                      acl_ovf_lkp_wide_s5,
    input logic                      acl_ovf_lkp_parity_s5,
    input logic [ACL_KEY_WIDE_W-1:0] acl_ovf_lkp_key_s5,

    output kc_acl_res_t ovf_acl_lkp_res_s10,
    output logic [ACL_OVF_IDX_W-1:0] ovf_acl_lkp_idx_s10
);

  localparam int CmpEntries = 16;
  localparam int CmpBlocks = ACL_OVF_N / CmpEntries;
  localparam int PairN = ACL_OVF_N / 2;
  localparam int Level7N = PairN / 4;
  localparam int Level8N = Level7N / 4;
  localparam int Level9N = Level8N / 4;

  kc_state_e                        ovf_state_q       [ACL_OVF_N];
  logic                             ovf_tag_q         [ACL_OVF_N];
  logic                             ovf_wide_q        [ACL_OVF_N];
  logic        [    ACL_PRIO_W-1:0] ovf_priority_q    [ACL_OVF_N];
  logic        [     RULE_ID_W-1:0] ovf_rule_id_q     [ACL_OVF_N];
  logic        [  ACL_ACTION_W-1:0] ovf_action_q      [ACL_OVF_N];
  logic        [ACL_KEY_WIDE_W-1:0] ovf_value_q       [ACL_OVF_N];
  logic        [ACL_KEY_WIDE_W-1:0] ovf_mask_q        [ACL_OVF_N];

  kc_acl_res_t                      ovf_pair_c6       [    PairN];
  logic                             ovf_active_s6;
  logic                             ovf_active_s7;
  logic                             ovf_active_s8;
  logic                             ovf_active_s9;
  kc_acl_res_t                      ovf_pair_s6       [    PairN];
  kc_acl_res_t                      ovf_level_c7      [  Level7N];
  kc_acl_res_t                      ovf_level_s7      [  Level7N];
  kc_acl_res_t                      ovf_level_c8      [  Level8N];
  kc_acl_res_t                      ovf_level_s8      [  Level8N];
  kc_acl_res_t                      ovf_level_c9      [  Level9N];
  kc_acl_res_t                      ovf_level_s9      [  Level9N];
  kc_acl_res_t                      ovf_final_c10;

  // winner index, its low bits settled level by level
  logic                             ovf_pair_odd_c6   [    PairN];
  logic        [               0:0] ovf_pair_idx_s6   [    PairN];
  logic        [               2:0] ovf_level_idx_c7  [  Level7N];
  logic        [               2:0] ovf_level_idx_s7  [  Level7N];
  logic        [               4:0] ovf_level_idx_c8  [  Level8N];
  logic        [               4:0] ovf_level_idx_s8  [  Level8N];
  logic        [               6:0] ovf_level_idx_c9  [  Level9N];
  logic        [               6:0] ovf_level_idx_s9  [  Level9N];
  logic        [ ACL_OVF_IDX_W-1:0] ovf_final_idx_c10;

  function automatic kc_state_e settle_state(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_VALID;
      ST_PEND_DEL: return ST_EMPTY;
      default:     return state;
    endcase
  endfunction

  function automatic kc_state_e abort_state(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_EMPTY;
      ST_PEND_DEL: return ST_VALID;
      default:     return state;
    endcase
  endfunction

  // only the rank fields take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic second_wins(input kc_acl_res_t first, input kc_acl_res_t second);
    return acl_rank(first.hit, first.priority_value, first.rule_id) <
        acl_rank(second.hit, second.priority_value, second.rule_id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // which of four wins, with the tie order of a pick of pairs
  function automatic logic [1:0] pick4_idx(input kc_acl_res_t c0, input kc_acl_res_t c1,
                                           input kc_acl_res_t c2, input kc_acl_res_t c3);
    logic low_second;
    logic high_second;
    low_second  = second_wins(c0, c1);
    high_second = second_wins(c2, c3);
    if (second_wins(low_second ? c1 : c0, high_second ? c3 : c2)) begin
      return {1'b1, high_second};
    end
    return {1'b0, low_second};
  endfunction

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ACL_OVF_N; i++) begin
        ovf_state_q[i] <= ST_EMPTY;
        ovf_tag_q[i]   <= 1'b0;
        ovf_wide_q[i]  <= 1'b0;
      end
    end else begin
      for (int i = 0; i < ACL_OVF_N; i++) begin
        if (upd_ovf_we && upd_ovf_idx == ACL_OVF_IDX_W'(i)) begin
          ovf_state_q[i] <= upd_ovf_entry.state;
          ovf_tag_q[i]   <= upd_ovf_entry.tag;
          ovf_wide_q[i]  <= upd_ovf_entry.wide;
        end else if (ctrl_all_txn_settle) begin
          ovf_state_q[i] <= settle_state(ovf_state_q[i]);
        end else if (ctrl_all_txn_abort) begin
          ovf_state_q[i] <= abort_state(ovf_state_q[i]);
        end
      end
    end
  end

  // entry payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < ACL_OVF_N; i++) begin
      if (upd_ovf_we && upd_ovf_idx == ACL_OVF_IDX_W'(i)) begin
        ovf_priority_q[i] <= upd_ovf_entry.priority_value;
        ovf_rule_id_q[i]  <= upd_ovf_entry.rule_id;
        ovf_action_q[i]   <= upd_ovf_entry.action;
        ovf_value_q[i]    <= upd_ovf_entry.value;
        ovf_mask_q[i]     <= upd_ovf_entry.mask;
      end
    end
  end

  for (genvar i = 0; i < ACL_OVF_N; i++) begin : g_entry_out
    assign ovf_upd_entries[i].state          = ovf_state_q[i];
    assign ovf_upd_entries[i].tag            = ovf_tag_q[i];
    assign ovf_upd_entries[i].wide           = ovf_wide_q[i];
    assign ovf_upd_entries[i].priority_value = ovf_priority_q[i];
    assign ovf_upd_entries[i].rule_id        = ovf_rule_id_q[i];
    assign ovf_upd_entries[i].action         = ovf_action_q[i];
    assign ovf_upd_entries[i].value          = ovf_value_q[i];
    assign ovf_upd_entries[i].mask           = ovf_mask_q[i];
  end

  // compare and first pick
  // every field of an entry is taken in this one cycle, so a settle or rewrite one cycle later cannot mix into
  // the lookup. the pair order does not depend on the key, so it settles beside the compare. the compare sits
  // in blocks of CmpEntries so that synthesis maps each block on its own, because one flat map of all 256
  // entries does not finish.
  for (genvar c = 0; c < CmpBlocks; c++) begin : g_cmp
    localparam int First = c * CmpEntries;

    kc_acl_res_t pair_c6    [CmpEntries/2];
    logic        pair_odd_c6[CmpEntries/2];

    kc_acl_ovf_cmp #(
        .ENTRIES(CmpEntries)
    ) u_cmp (
        .cmp_valid_s5       (acl_ovf_lkp_valid_s5),
        .cmp_wide_s5        (acl_ovf_lkp_wide_s5),
        .cmp_parity_s5      (acl_ovf_lkp_parity_s5),
        .cmp_key_s5         (acl_ovf_lkp_key_s5),
        .ovf_cmp_state      (ovf_state_q[First+:CmpEntries]),
        .ovf_cmp_tag        (ovf_tag_q[First+:CmpEntries]),
        .ovf_cmp_wide       (ovf_wide_q[First+:CmpEntries]),
        .ovf_cmp_priority   (ovf_priority_q[First+:CmpEntries]),
        .ovf_cmp_rule_id    (ovf_rule_id_q[First+:CmpEntries]),
        .ovf_cmp_action     (ovf_action_q[First+:CmpEntries]),
        .ovf_cmp_value      (ovf_value_q[First+:CmpEntries]),
        .ovf_cmp_mask       (ovf_mask_q[First+:CmpEntries]),
        .cmp_ovf_pair_c6    (pair_c6),
        .cmp_ovf_pair_odd_c6(pair_odd_c6)
    );

    for (genvar p = 0; p < CmpEntries / 2; p++) begin : g_pair
      assign ovf_pair_c6[First/2+p]     = pair_c6[p];
      assign ovf_pair_odd_c6[First/2+p] = pair_odd_c6[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_active_s6 <= 1'b0;
      ovf_active_s7 <= 1'b0;
      ovf_active_s8 <= 1'b0;
      ovf_active_s9 <= 1'b0;
    end else begin
      ovf_active_s6 <= acl_ovf_lkp_valid_s5;
      ovf_active_s7 <= ovf_active_s6;
      ovf_active_s8 <= ovf_active_s7;
      ovf_active_s9 <= ovf_active_s8;
    end
  end

  // priority tree, two levels a stage
  always_comb begin
    logic [1:0] win;
    for (int n = 0; n < Level7N; n++) begin
      win = pick4_idx(ovf_pair_s6[4*n], ovf_pair_s6[4*n+1], ovf_pair_s6[4*n+2], ovf_pair_s6[4*n+3]);
      ovf_level_c7[n] = ovf_pair_s6[4*n+int'(win)];
      ovf_level_idx_c7[n] = {win, ovf_pair_idx_s6[4*n+int'(win)]};
    end
    for (int n = 0; n < Level8N; n++) begin
      win = pick4_idx(ovf_level_s7[4*n], ovf_level_s7[4*n+1], ovf_level_s7[4*n+2],
                      ovf_level_s7[4*n+3]);
      ovf_level_c8[n] = ovf_level_s7[4*n+int'(win)];
      ovf_level_idx_c8[n] = {win, ovf_level_idx_s7[4*n+int'(win)]};
    end
    for (int n = 0; n < Level9N; n++) begin
      win = pick4_idx(ovf_level_s8[4*n], ovf_level_s8[4*n+1], ovf_level_s8[4*n+2],
                      ovf_level_s8[4*n+3]);
      ovf_level_c9[n] = ovf_level_s8[4*n+int'(win)];
      ovf_level_idx_c9[n] = {win, ovf_level_idx_s8[4*n+int'(win)]};
    end
    if (second_wins(ovf_level_s9[0], ovf_level_s9[1])) begin
      ovf_final_c10     = ovf_level_s9[1];
      ovf_final_idx_c10 = {1'b1, ovf_level_idx_s9[1]};
    end else begin
      ovf_final_c10     = ovf_level_s9[0];
      ovf_final_idx_c10 = {1'b0, ovf_level_idx_s9[0]};
    end
  end

  always_ff @(posedge clk) begin
    if (acl_ovf_lkp_valid_s5) begin
      ovf_pair_s6 <= ovf_pair_c6;
      for (int p = 0; p < PairN; p++) begin
        ovf_pair_idx_s6[p] <= ovf_pair_odd_c6[p];
      end
    end
    if (ovf_active_s6) begin
      ovf_level_s7     <= ovf_level_c7;
      ovf_level_idx_s7 <= ovf_level_idx_c7;
    end
    if (ovf_active_s7) begin
      ovf_level_s8     <= ovf_level_c8;
      ovf_level_idx_s8 <= ovf_level_idx_c8;
    end
    if (ovf_active_s8) begin
      ovf_level_s9     <= ovf_level_c9;
      ovf_level_idx_s9 <= ovf_level_idx_c9;
    end
    if (ovf_active_s9) begin
      ovf_acl_lkp_idx_s10 <= ovf_final_idx_c10;
    end
  end

  // a miss leaves every field zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_acl_lkp_res_s10 <= '0;
    end else if (ovf_active_s9 || ovf_acl_lkp_res_s10.hit) begin
      ovf_acl_lkp_res_s10 <= (ovf_active_s9 && ovf_final_c10.hit) ? ovf_final_c10 : '0;
    end
  end

endmodule
