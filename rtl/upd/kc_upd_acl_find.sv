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
    // the scan reads the rule identity, the pick reads the payload
    // verilator lint_off UNUSEDSIGNAL
    input kc_acl_ovf_entry_t ovf_upd_entries[ACL_OVF_N],
    // verilator lint_on UNUSEDSIGNAL

    output logic [ACL_ROW_W-1:0] find_all_row[ACL_BANKS],

    output logic                     find_acl_ovf_done,
    output logic                     find_acl_ovf_found,
    output logic                     find_acl_ovf_pend,
    output logic [ACL_OVF_IDX_W-1:0] find_acl_ovf_found_idx,
    output logic [   ACL_PRIO_W-1:0] find_acl_ovf_priority,
    output logic [ ACL_ACTION_W-1:0] find_acl_ovf_action,
    output logic                     find_acl_ovf_free,
    output logic [ACL_OVF_IDX_W-1:0] find_acl_ovf_free_idx
);

  localparam int ScanN = 16;
  localparam int ScanSteps = ACL_OVF_N / ScanN;
  localparam int ScanStepW = $clog2(ScanSteps);
  localparam int TreeN = 2 * ACL_OVF_N - 1;
  localparam int LeafBase = ACL_OVF_N - 1;

  typedef struct packed {
    kc_state_e                 state;
    logic                      wide;
    logic [RULE_ID_W-1:0]      rule_id;
    logic [ACL_KEY_WIDE_W-1:0] value;
    logic [ACL_KEY_WIDE_W-1:0] mask;
  } rule_ident_t;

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

  logic        [   HASH_W-1:0] crc_c1;
  logic        [   HASH_W-1:0] crc_s2;
  rule_ident_t                 ident_all   [ScanSteps] [ScanN];
  rule_ident_t                 ident_step  [    ScanN];
  logic        [    ScanN-1:0] match_step;
  logic                        scan_busy_q;
  logic        [ScanStepW-1:0] scan_step_q;
  logic                        scan_last_q;
  logic        [ACL_OVF_N-1:0] ovf_match_q;
  find_node_t                  find_tree_c [    TreeN];
  free_node_t                  free_tree_c [    TreeN];
  logic        [ACL_ROW_W-1:0] row_s3      [ACL_BANKS];
  logic                        done_q;
  find_node_t                  found_q;
  free_node_t                  free_q;

  // rule hash
  kc_acl_crc u_crc (
      .key_wide(acl_find_cmd.wide),
      .key     (acl_find_cmd.value),
      .crc     (crc_c1)
  );

  always_ff @(posedge clk) begin
    if (acl_find_match_en) begin
      crc_s2 <= crc_c1;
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

  // overflow scan
  // the array is compared 16 entries a cycle rather than whole, because a rule identity is 660 bits and a
  // one-cycle compare of all 256 entries would double the lookup's own compare for a rare command. the
  // command writes no entry before the scan is done, and settles never overlap a command.
  for (genvar s = 0; s < ScanSteps; s++) begin : g_step
    for (genvar k = 0; k < ScanN; k++) begin : g_entry
      assign ident_all[s][k] = '{
              state: ovf_upd_entries[s*ScanN+k].state,
              wide: ovf_upd_entries[s*ScanN+k].wide,
              rule_id: ovf_upd_entries[s*ScanN+k].rule_id,
              value: ovf_upd_entries[s*ScanN+k].value,
              mask: ovf_upd_entries[s*ScanN+k].mask
          };
    end
  end

  // a rule is present when valid or pending-add
  always_comb begin
    for (int k = 0; k < ScanN; k++) begin
      ident_step[k] = ident_all[scan_step_q][k];
      match_step[k] = ((ident_step[k].state == ST_VALID) || (ident_step[k].state == ST_PEND_ADD)) &&
          (ident_step[k].wide == acl_find_cmd.wide) && (ident_step[k].rule_id == acl_find_cmd.rule_id) &&
          (ident_step[k].value == acl_find_cmd.value) && (ident_step[k].mask == acl_find_cmd.mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_busy_q <= 1'b0;
      scan_step_q <= '0;
      scan_last_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (acl_find_match_en) begin
        scan_busy_q <= 1'b1;
        scan_step_q <= '0;
      end else if (scan_busy_q) begin
        scan_busy_q <= (scan_step_q != ScanStepW'(ScanSteps - 1));
        scan_step_q <= scan_step_q + 1'b1;
      end
      scan_last_q <= scan_busy_q && (scan_step_q == ScanStepW'(ScanSteps - 1));
      if (acl_find_match_en) begin
        done_q <= 1'b0;
      end else if (scan_last_q) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ScanSteps; s++) begin
      if (scan_busy_q && (scan_step_q == ScanStepW'(s))) begin
        ovf_match_q[s*ScanN+:ScanN] <= match_step;
      end
    end
  end

  // lowest matching and lowest free entry, binary trees with the lower index on the left
  always_comb begin
    for (int i = 0; i < ACL_OVF_N; i++) begin
      find_tree_c[LeafBase+i] = '{
          valid: ovf_match_q[i],
          index: ACL_OVF_IDX_W'(i),
          pend: (ovf_upd_entries[i].state == ST_PEND_ADD),
          priority_value: ovf_upd_entries[i].priority_value,
          action: ovf_upd_entries[i].action
      };
      free_tree_c[LeafBase+i] = '{
          valid: (ovf_upd_entries[i].state == ST_EMPTY),
          index: ACL_OVF_IDX_W'(i)
      };
    end
    for (int k = LeafBase - 1; k >= 0; k--) begin
      find_tree_c[k] = find_tree_c[2*k+1].valid ? find_tree_c[2*k+1] : find_tree_c[2*k+2];
      free_tree_c[k] = free_tree_c[2*k+1].valid ? free_tree_c[2*k+1] : free_tree_c[2*k+2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= '0;
      free_q  <= '0;
    end else if (scan_last_q) begin
      found_q <= find_tree_c[0];
      free_q  <= free_tree_c[0];
    end
  end

  assign find_all_row           = row_s3;
  assign find_acl_ovf_done      = done_q;
  assign find_acl_ovf_found     = found_q.valid;
  assign find_acl_ovf_pend      = found_q.pend;
  assign find_acl_ovf_found_idx = found_q.index;
  assign find_acl_ovf_priority  = found_q.priority_value;
  assign find_acl_ovf_action    = found_q.action;
  assign find_acl_ovf_free      = free_q.valid;
  assign find_acl_ovf_free_idx  = free_q.index;

endmodule
