module kc_acl_lkp_chk
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the valid bits are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_key_t  keybld_acl_key_s4,
    input kc_lkp_meta_t keybld_acl_meta_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         keybld_acl_init_s4,

    // the mask, the bank's group and valid bit and the slot states are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_group_cfg_t upd_acl_group_cfg  [ACL_GROUPS],
    input kc_acl_bank_cfg_t  upd_acl_bank_cfg   [ ACL_BANKS],
    input kc_acl_row_t       tmem_acl_lkp_row_s9[ ACL_BANKS],
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                      acl_tmem_lkp_valid [ACL_BANKS],
    input logic [     ACL_SLOTS-1:0] tmem_acl_lkp_err_s9[ACL_BANKS],
    input logic                      acl_read_s9        [ACL_BANKS],
    input logic [ACL_KEY_WIDE_W-1:0] acl_bank_mask_q    [ACL_BANKS],

    input logic        acl_ovf_lkp_valid_s5,
    input kc_acl_res_t ovf_acl_lkp_res_s10,
    input kc_acl_res_t acl_res_s19
);

  localparam int ReqDelay = 2;
  localparam int OvfDelay = 1;
  localparam int ResDelay = 15;
  localparam int OvfToRes = 9;
  localparam int AgeW = 5;

  logic        [     AgeW-1:0] chk_age;
  logic                        chk_full;
  logic                        chk_lookup_s4;
  logic                        chk_off_s4;
  logic        [ACL_BANKS-1:0] chk_req_vec;
  kc_acl_res_t [   OvfToRes:1] chk_ovf_line;
  logic        [   ResDelay:1] chk_lookup_line;
  logic        [   ResDelay:1] chk_off_line;
  logic        [ACL_BANKS-1:0] chk_bank_valid_prev;

  // cycles since reset, so that $past reaches only out-of-reset values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 1'b1;
    end
  end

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
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  assign chk_full = (chk_age == AgeW'(ResDelay));
  assign chk_lookup_s4 = keybld_acl_key_s4.valid && keybld_acl_meta_s4.valid && keybld_acl_init_s4;
  assign chk_off_s4 = !chk_lookup_s4;

  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      chk_req_vec[b] = acl_tmem_lkp_valid[b];
    end
  end

  // lookups and their bank configuration, kept in flops for the long delays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lookup_line <= '0;
      chk_off_line    <= '0;
    end else begin
      chk_lookup_line <= {chk_lookup_line[ResDelay-1:1], chk_lookup_s4};
      chk_off_line    <= {chk_off_line[ResDelay-1:1], chk_off_s4};
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      chk_bank_valid_prev[b] <= upd_acl_bank_cfg[b].valid;
    end
  end

  // overflow winner of the lookup that reaches the result stage now
  always_ff @(posedge clk) begin
    chk_ovf_line <= {chk_ovf_line[OvfToRes-1:1], ovf_acl_lkp_res_s10};
  end

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {chk_req_vec, acl_ovf_lkp_valid_s5, acl_res_s19.hit, acl_res_s19.err, acl_res_s19.overflow}
  ));

  // fixed latency of the bank reads, the overflow request and the result
  a_req_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (chk_req_vec != '0) |-> chk_lookup_line[ReqDelay]);

  a_ovf_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> acl_ovf_lkp_valid_s5 == chk_lookup_line[OvfDelay]);

  a_res_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (acl_res_s19.hit || acl_res_s19.err) |-> chk_lookup_line[ResDelay]);

  // no read and a zero result for a lookup with acl off or from the init sweep
  a_off_no_read :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_off_line[ReqDelay] |-> chk_req_vec == '0);

  a_off_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_off_line[ResDelay] |-> acl_res_s19 == '0);

  a_miss_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    !acl_res_s19.hit |-> acl_res_s19.overflow == 1'b0 && acl_res_s19.action == '0
      && acl_res_s19.priority_value == '0 && acl_res_s19.rule_id == '0);

  // the overflow winner is taken when it ranks first, and never lost to a worse bank rule
  a_ovf_not_lost :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_ovf_line[OvfToRes].hit |-> acl_res_s19.hit && acl_rank(
      1'b1, acl_res_s19.priority_value, acl_res_s19.rule_id
  ) >= acl_rank(
      1'b1, chk_ovf_line[OvfToRes].priority_value, chk_ovf_line[OvfToRes].rule_id
  ));

  a_ovf_source :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && acl_res_s19.overflow |->
      acl_res_s19.action == chk_ovf_line[OvfToRes].action
      && acl_res_s19.priority_value == chk_ovf_line[OvfToRes].priority_value
      && acl_res_s19.rule_id == chk_ovf_line[OvfToRes].rule_id);

  // a bank whose row holds a rule compares with the mask of its current group
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_bank
    logic chk_rule_s9;

    always_comb begin
      chk_rule_s9 = 1'b0;
      for (int s = 0; s < ACL_SLOTS; s++) begin
        chk_rule_s9 = chk_rule_s9
            || (!tmem_acl_lkp_err_s9[b][s] && tmem_acl_lkp_row_s9[b][s].state != ST_EMPTY);
      end
    end

    a_mask_current :
    assert property (@(posedge clk) disable iff (!chk_live)
      acl_read_s9[b] && chk_rule_s9 |->
        acl_bank_mask_q[b] == upd_acl_group_cfg[upd_acl_bank_cfg[b].group].mask);

    a_read_assigned :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && acl_tmem_lkp_valid[b] |-> chk_bank_valid_prev[b]);
  end

endmodule
