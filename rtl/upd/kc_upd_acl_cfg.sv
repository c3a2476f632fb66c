module kc_upd_acl_cfg
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // each unit reads its own fields
    // verilator lint_off UNUSEDSIGNAL
    input kc_upd_acl_cmd_t acl_cfg_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic            acl_cfg_match_en,
    input logic            acl_cfg_hash_en,
    input logic            acl_cfg_group_apply,

    input logic                      acl_cfg_count_inc,
    input logic [ACL_BANK_IDX_W-1:0] acl_cfg_inc_bank,
    input logic                      acl_cfg_count_dec,
    input logic [ACL_BANK_IDX_W-1:0] acl_cfg_dec_bank,
    input logic [    ACL_FREE_W-1:0] settle_cfg_dec       [ACL_BANKS],
    input logic                      audit_acl_count_valid,
    input logic [   ACL_COUNT_W-1:0] audit_acl_count      [ACL_BANKS],

    output logic                 cfg_acl_group_hit,
    output logic                 cfg_acl_group_refuse,
    output logic [ACL_BANKS-1:0] cfg_all_cand,

    output kc_acl_group_cfg_t upd_acl_group_cfg[ACL_GROUPS],
    output kc_acl_bank_cfg_t  upd_acl_bank_cfg [ ACL_BANKS]
);

  kc_acl_group_cfg_t                       group_q       [ACL_GROUPS];
  kc_acl_bank_cfg_t                        bank_q        [ ACL_BANKS];
  logic              [    ACL_COUNT_W-1:0] count_q       [ ACL_BANKS];

  logic              [     ACL_GROUPS-1:0] group_eq_c1;
  logic                                    group_hit_c1;
  logic              [ACL_GROUP_IDX_W-1:0] group_idx_c1;
  logic              [      ACL_BANKS-1:0] bank_mine_c1;
  logic              [      ACL_BANKS-1:0] bank_taken_c1;
  logic              [      ACL_BANKS-1:0] bank_used_c1;
  logic                                    refuse_c1;
  logic                                    group_hit_s2;
  logic              [ACL_GROUP_IDX_W-1:0] group_idx_s2;
  logic                                    refuse_s2;
  logic              [      ACL_BANKS-1:0] cand_s3;

  // group compare, a narrow mask arrives with its upper half clear
  always_comb begin
    group_hit_c1 = 1'b0;
    group_idx_c1 = '0;
    for (int g = ACL_GROUPS - 1; g >= 0; g--) begin
      group_eq_c1[g] = group_q[g].valid && (group_q[g].wide == acl_cfg_cmd.wide) &&
          (group_q[g].mask == acl_cfg_cmd.mask);
      if (group_eq_c1[g]) begin
        group_hit_c1 = 1'b1;
        group_idx_c1 = ACL_GROUP_IDX_W'(g);
      end
    end
  end

  // group change refusal
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      bank_mine_c1[b]  = bank_q[b].valid && (bank_q[b].group == acl_cfg_cmd.group);
      bank_taken_c1[b] = bank_q[b].valid && (bank_q[b].group != acl_cfg_cmd.group);
      bank_used_c1[b]  = (count_q[b] != '0);
    end
    refuse_c1 = (|(acl_cfg_cmd.bank_mask & bank_taken_c1)) ||
        (|((acl_cfg_cmd.bank_mask | bank_mine_c1) & bank_used_c1)) ||
        ((acl_cfg_cmd.bank_mask != '0) &&
         (|(group_eq_c1 & ~(ACL_GROUPS'(1) << acl_cfg_cmd.group))));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_s2 <= 1'b0;
      group_idx_s2 <= '0;
      refuse_s2    <= 1'b0;
    end else if (acl_cfg_match_en) begin
      group_hit_s2 <= group_hit_c1;
      group_idx_s2 <= group_idx_c1;
      refuse_s2    <= refuse_c1;
    end
  end

  // candidate banks of the rule's group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_s3 <= '0;
    end else if (acl_cfg_hash_en) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        cand_s3[b] <= group_hit_s2 && bank_q[b].valid && (bank_q[b].group == group_idx_s2);
      end
    end
  end

  // group and bank registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < ACL_GROUPS; g++) begin
        group_q[g] <= '0;
      end
      for (int b = 0; b < ACL_BANKS; b++) begin
        bank_q[b] <= '0;
      end
    end else if (acl_cfg_group_apply) begin
      group_q[acl_cfg_cmd.group].valid <= (acl_cfg_cmd.bank_mask != '0);
      group_q[acl_cfg_cmd.group].wide  <= acl_cfg_cmd.wide;
      group_q[acl_cfg_cmd.group].mask  <= acl_cfg_cmd.mask;
      for (int b = 0; b < ACL_BANKS; b++) begin
        if (acl_cfg_cmd.bank_mask[b]) begin
          bank_q[b].valid <= 1'b1;
          bank_q[b].group <= acl_cfg_cmd.group;
          bank_q[b].seed  <= hash_mix(acl_cfg_cmd.seed ^ (SEED_W'(b) * ACL_SEED_STEP));
        end else if (bank_q[b].valid && (bank_q[b].group == acl_cfg_cmd.group)) begin
          bank_q[b] <= '0;
        end
      end
    end
  end

  // rules held per bank, pending ones included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        count_q[b] <= '0;
      end
    end else if (audit_acl_count_valid) begin
      // a scrub that cleared uncorrectable slots reports the live slots it left
      for (int b = 0; b < ACL_BANKS; b++) begin
        count_q[b] <= audit_acl_count[b];
      end
    end else begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        if ((acl_cfg_count_inc && (acl_cfg_inc_bank == ACL_BANK_IDX_W'(b))) ||
            (acl_cfg_count_dec && (acl_cfg_dec_bank == ACL_BANK_IDX_W'(b))) ||
            (settle_cfg_dec[b] != '0)) begin
          count_q[b] <= count_q[b] +
              ACL_COUNT_W'(acl_cfg_count_inc && (acl_cfg_inc_bank == ACL_BANK_IDX_W'(b))) -
              ACL_COUNT_W'(acl_cfg_count_dec && (acl_cfg_dec_bank == ACL_BANK_IDX_W'(b))) -
              ACL_COUNT_W'(settle_cfg_dec[b]);
        end
      end
    end
  end

  assign cfg_acl_group_hit = group_hit_s2;
  assign cfg_acl_group_refuse = refuse_s2;
  assign cfg_all_cand = cand_s3;
  assign upd_acl_group_cfg = group_q;
  assign upd_acl_bank_cfg = bank_q;

endmodule
