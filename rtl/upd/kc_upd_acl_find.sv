module kc_upd_acl_find
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // each unit reads its own fields
    // verilator lint_off UNUSEDSIGNAL
    input kc_upd_acl_cmd_t acl_find_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic            acl_find_match_en,
    input logic            acl_find_hash_en,

    input kc_acl_bank_cfg_t  cfg_find_bank  [ACL_BANKS],
    input kc_acl_ovf_entry_t ovf_upd_entries[ACL_OVF_N],

    output logic [ACL_ROW_W-1:0] find_all_row[ACL_BANKS],

    output logic                     find_acl_ovf_found,
    output logic                     find_acl_ovf_pend,
    output logic [ACL_OVF_IDX_W-1:0] find_acl_ovf_found_idx,
    output logic [   ACL_PRIO_W-1:0] find_acl_ovf_priority,
    output logic [ ACL_ACTION_W-1:0] find_acl_ovf_action,
    output logic                     find_acl_ovf_free,
    output logic [ACL_OVF_IDX_W-1:0] find_acl_ovf_free_idx
);

  localparam int TreeN = 2 * ACL_OVF_N - 1;
  localparam int LeafBase = ACL_OVF_N - 1;

  typedef struct packed {
    logic                     valid;
    logic [ACL_OVF_IDX_W-1:0] index;
    logic                     pend;
    logic [ACL_PRIO_W-1:0]    priority_value;
    logic [ACL_ACTION_W-1:0]  action;
  } find_node_t;

  typedef struct packed {
    logic                     valid;
    logic [ACL_OVF_IDX_W-1:0] index;
  } free_node_t;

  logic       [   HASH_W-1:0] crc_c1;
  logic       [   HASH_W-1:0] crc_s2;
  logic       [ACL_OVF_N-1:0] ovf_match_c1;
  logic       [ACL_OVF_N-1:0] ovf_free_c1;
  logic       [ACL_OVF_N-1:0] ovf_match_s2;
  logic       [ACL_OVF_N-1:0] ovf_free_s2;
  find_node_t                 find_tree_c2 [    TreeN];
  free_node_t                 free_tree_c2 [    TreeN];
  logic       [ACL_ROW_W-1:0] row_s3       [ACL_BANKS];
  find_node_t                 found_s3;
  free_node_t                 free_s3;

  // rule hash
  kc_acl_crc u_crc (
      .key_wide(acl_find_cmd.wide),
      .key     (acl_find_cmd.value),
      .crc     (crc_c1)
  );

  // overflow compare, a rule is present when valid or pending-add
  always_comb begin
    for (int i = 0; i < ACL_OVF_N; i++) begin
      ovf_match_c1[i] = ((ovf_upd_entries[i].state == ST_VALID) ||
                         (ovf_upd_entries[i].state == ST_PEND_ADD)) &&
          (ovf_upd_entries[i].wide == acl_find_cmd.wide) &&
          (ovf_upd_entries[i].rule_id == acl_find_cmd.rule_id) &&
          (ovf_upd_entries[i].value == acl_find_cmd.value) &&
          (ovf_upd_entries[i].mask == acl_find_cmd.mask);
      ovf_free_c1[i] = (ovf_upd_entries[i].state == ST_EMPTY);
    end
  end

  always_ff @(posedge clk) begin
    if (acl_find_match_en) begin
      crc_s2       <= crc_c1;
      ovf_match_s2 <= ovf_match_c1;
      ovf_free_s2  <= ovf_free_c1;
    end
  end

  // lowest matching and lowest free entry, binary trees with the lower index on the left
  always_comb begin
    for (int i = 0; i < ACL_OVF_N; i++) begin
      find_tree_c2[LeafBase+i] = '{
          valid: ovf_match_s2[i],
          index: ACL_OVF_IDX_W'(i),
          pend: (ovf_upd_entries[i].state == ST_PEND_ADD),
          priority_value: ovf_upd_entries[i].priority_value,
          action: ovf_upd_entries[i].action
      };
      free_tree_c2[LeafBase+i] = '{valid: ovf_free_s2[i], index: ACL_OVF_IDX_W'(i)};
    end
    for (int k = LeafBase - 1; k >= 0; k--) begin
      find_tree_c2[k] = find_tree_c2[2*k+1].valid ? find_tree_c2[2*k+1] : find_tree_c2[2*k+2];
      free_tree_c2[k] = free_tree_c2[2*k+1].valid ? free_tree_c2[2*k+1] : free_tree_c2[2*k+2];
    end
  end

  // rows of every bank, used by the banks of the rule's group only
  always_ff @(posedge clk) begin
    if (acl_find_hash_en) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        row_s3[b] <= ACL_ROW_W'(hash_mix(crc_s2 ^ cfg_find_bank[b].seed));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_s3 <= '0;
      free_s3  <= '0;
    end else if (acl_find_hash_en) begin
      found_s3 <= find_tree_c2[0];
      free_s3  <= free_tree_c2[0];
    end
  end

  assign find_all_row           = row_s3;
  assign find_acl_ovf_found     = found_s3.valid;
  assign find_acl_ovf_pend      = found_s3.pend;
  assign find_acl_ovf_found_idx = found_s3.index;
  assign find_acl_ovf_priority  = found_s3.priority_value;
  assign find_acl_ovf_action    = found_s3.action;
  assign find_acl_ovf_free      = free_s3.valid;
  assign find_acl_ovf_free_idx  = free_s3.index;

endmodule
