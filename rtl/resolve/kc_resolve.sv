module kc_resolve
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lkp_meta_t               keybld_res_meta_s4,
    input logic                       keybld_res_init_s4,
    input logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    input logic         [        2:0] keybld_res_enables_s4,
    input logic                       keybld_res_em_first_s4,
    input logic                       keybld_res_em_fallback_s4,
    // the hit location goes to the hit memory, not to the record
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_res_t                 em_res_s13,
    /* verilator lint_on UNUSEDSIGNAL */
    input kc_lpm_res_t                lpm_res_s19,
    input kc_acl_res_t                acl_res_s19,

    output logic                          res_valid,
    output logic           [PV_TAG_W-1:0] res_tag,
    output kc_res_record_t                res_record,
    output logic                          res_host_lookup,
    output logic                          res_host_em_hit,
    output logic                          res_host_stash_hit,
    output logic                          res_host_lpm_hit,
    output logic                          res_host_acl_hit
);

  localparam int InStage = 4;
  localparam int EmStage = 13;
  localparam int OutStage = LOOKUP_LATENCY - 1;
  localparam int MergeStage = OutStage - 1;
  localparam int TableStage = MergeStage - 1;
  // the key builder packs the enables as {em, lpm, acl}
  localparam int EnableEm = 2;
  localparam int EnableLpm = 1;
  localparam int EnableAcl = 0;

  typedef struct packed {
    logic [PV_TAG_W-1:0]      tag;
    logic [PROFILE_IDX_W-1:0] profile;
    logic [EPOCH_W-1:0]       epoch;
    logic                     init;
    logic                     em_enable;
    logic                     lpm_enable;
    logic                     acl_enable;
    logic                     em_first;
    logic                     em_fallback;
    logic [RANGE_N-1:0]       range_hits;
  } res_lkp_t;

  typedef struct packed {
    logic                   hit;
    logic                   err;
    logic                   stash;
    logic [EM_RESULT_W-1:0] result;
  } res_em_t;

  logic                          res_valid_line      [InStage+1:TableStage];
  res_lkp_t                      res_lkp_line        [InStage+1:TableStage];
  res_em_t                       res_em_line         [EmStage+1:TableStage];
  res_lkp_t                      res_lkp_c20;
  res_em_t                       res_em_c20;

  // per-table answers
  logic                          res_em_on_c20;
  logic                          res_lpm_on_c20;
  logic                          res_acl_on_c20;
  logic                          res_em_hit_c20;
  logic                          res_lpm_hit_c20;
  logic                          res_acl_hit_c20;
  kc_acl_action_t                res_acl_action_c20;

  // forwarding and acl merge
  logic                          res_take_em_c20;
  logic                          res_take_lpm_c20;
  logic                          res_redirect_c20;
  logic                          res_fwd_found_c20;
  kc_fwd_src_e                   res_lpm_fwd_src_c20;
  kc_res_record_t                res_record_c20;

  logic                          res_valid_s20;
  logic           [PV_TAG_W-1:0] res_tag_s20;
  kc_res_record_t                res_record_s20;

  // delay lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = InStage + 1; s <= TableStage; s++) begin
        res_valid_line[s] <= 1'b0;
      end
    end else begin
      res_valid_line[InStage+1] <= keybld_res_meta_s4.valid;
      for (int s = InStage + 2; s <= TableStage; s++) begin
        res_valid_line[s] <= res_valid_line[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_res_meta_s4.valid) begin
      res_lkp_line[InStage+1].tag         <= keybld_res_meta_s4.tag;
      res_lkp_line[InStage+1].profile     <= keybld_res_meta_s4.profile;
      res_lkp_line[InStage+1].epoch       <= keybld_res_meta_s4.epoch;
      res_lkp_line[InStage+1].init        <= keybld_res_init_s4;
      res_lkp_line[InStage+1].em_enable   <= keybld_res_enables_s4[EnableEm];
      res_lkp_line[InStage+1].lpm_enable  <= keybld_res_enables_s4[EnableLpm];
      res_lkp_line[InStage+1].acl_enable  <= keybld_res_enables_s4[EnableAcl];
      res_lkp_line[InStage+1].em_first    <= keybld_res_em_first_s4;
      res_lkp_line[InStage+1].em_fallback <= keybld_res_em_fallback_s4;
      res_lkp_line[InStage+1].range_hits  <= keybld_res_range_hits_s4;
    end
    for (int s = InStage + 2; s <= TableStage; s++) begin
      if (res_valid_line[s-1]) begin
        res_lkp_line[s] <= res_lkp_line[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_line[EmStage]) begin
      res_em_line[EmStage+1].hit    <= em_res_s13.hit;
      res_em_line[EmStage+1].err    <= em_res_s13.err;
      res_em_line[EmStage+1].stash  <= em_res_s13.stash;
      res_em_line[EmStage+1].result <= em_res_s13.result;
    end
    for (int s = EmStage + 2; s <= TableStage; s++) begin
      if (res_valid_line[s-1]) begin
        res_em_line[s] <= res_em_line[s-1];
      end
    end
  end

  // table answers
  assign res_lkp_c20 = res_lkp_line[TableStage];
  assign res_em_c20 = res_em_line[TableStage];

  assign res_em_on_c20 = res_lkp_c20.em_enable && res_lkp_c20.init;
  assign res_lpm_on_c20 = res_lkp_c20.lpm_enable && res_lkp_c20.init;
  assign res_acl_on_c20 = res_lkp_c20.acl_enable && res_lkp_c20.init;
  assign res_em_hit_c20 = res_em_on_c20 && res_em_c20.hit;
  assign res_lpm_hit_c20 = res_lpm_on_c20 && lpm_res_s19.hit;
  assign res_acl_hit_c20 = res_acl_on_c20 && acl_res_s19.hit;
  assign res_acl_action_c20 = kc_acl_action_t'(res_acl_hit_c20 ? acl_res_s19.action : '0);

  // forwarding source
  assign res_take_em_c20 = res_em_hit_c20 && (!res_lpm_hit_c20 || res_lkp_c20.em_first);
  assign res_take_lpm_c20 = res_lpm_hit_c20 && !res_take_em_c20
      && (res_em_hit_c20 || !res_em_on_c20 || res_lkp_c20.em_fallback);
  assign res_redirect_c20 = res_acl_hit_c20 && res_acl_action_c20.disp == ACL_REDIRECT;
  assign res_fwd_found_c20 = res_take_em_c20 || res_take_lpm_c20 || res_redirect_c20;

  always_comb begin
    case (lpm_res_s19.source)
      LPM_SRC_L3:          res_lpm_fwd_src_c20 = FWD_LPM_ROUTE;
      LPM_SRC_L2_DEFAULT:  res_lpm_fwd_src_c20 = FWD_L2_DEFAULT;
      LPM_SRC_L1_DEFAULT:  res_lpm_fwd_src_c20 = FWD_L1_DEFAULT;
      LPM_SRC_VRF_DEFAULT: res_lpm_fwd_src_c20 = FWD_VRF_DEFAULT;
      default:             res_lpm_fwd_src_c20 = FWD_NONE;
    endcase
  end

  // action record
  always_comb begin
    res_record_c20            = '0;
    res_record_c20.epoch      = res_lkp_c20.epoch;
    res_record_c20.profile    = res_lkp_c20.profile;
    res_record_c20.init_miss  = !res_lkp_c20.init;
    res_record_c20.range_hits = res_lkp_c20.range_hits;

    res_record_c20.em_valid   = res_lkp_c20.em_enable;
    res_record_c20.em_hit     = res_em_hit_c20;
    res_record_c20.em_stash   = res_em_hit_c20 && res_em_c20.stash;
    res_record_c20.em_err     = res_em_on_c20 && res_em_c20.err;
    res_record_c20.em_result  = res_em_hit_c20 ? res_em_c20.result : '0;

    res_record_c20.lpm_valid  = res_lkp_c20.lpm_enable;
    res_record_c20.lpm_hit    = res_lpm_hit_c20;
    res_record_c20.lpm_err    = res_lpm_on_c20 && lpm_res_s19.err;
    if (res_lpm_hit_c20) begin
      res_record_c20.lpm_source  = lpm_res_s19.source;
      res_record_c20.lpm_nexthop = lpm_res_s19.nexthop;
    end

    res_record_c20.acl_valid = res_lkp_c20.acl_enable;
    res_record_c20.acl_hit   = res_acl_hit_c20;
    res_record_c20.acl_err   = res_acl_on_c20 && acl_res_s19.err;
    if (res_acl_hit_c20) begin
      res_record_c20.acl_overflow = acl_res_s19.overflow;
      res_record_c20.acl_action   = acl_res_s19.action;
      res_record_c20.acl_priority = acl_res_s19.priority_value;
      res_record_c20.acl_rule_id  = acl_res_s19.rule_id;
    end

    if (res_redirect_c20) begin
      res_record_c20.fwd_source = FWD_ACL_REDIRECT;
      res_record_c20.fwd_result = EM_RESULT_W'(res_acl_action_c20.nexthop);
    end else if (res_take_em_c20) begin
      res_record_c20.fwd_source = FWD_EM;
      res_record_c20.fwd_result = res_em_c20.result;
    end else if (res_take_lpm_c20) begin
      res_record_c20.fwd_source = res_lpm_fwd_src_c20;
      res_record_c20.fwd_result = EM_RESULT_W'(lpm_res_s19.nexthop);
    end

    if (res_acl_hit_c20 && res_acl_action_c20.disp == ACL_DENY) begin
      res_record_c20.decision = DEC_DROP;
    end else if (res_acl_hit_c20 && res_acl_action_c20.disp == ACL_TRAP) begin
      res_record_c20.decision = DEC_TRAP;
    end else if (res_fwd_found_c20) begin
      res_record_c20.decision = DEC_FORWARD;
    end else begin
      res_record_c20.decision = DEC_DROP;
    end
    res_record_c20.copy_cpu    = res_acl_action_c20.copy_cpu;
    res_record_c20.class_value = res_acl_action_c20.class_value;
  end

  // merge register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s20 <= 1'b0;
    end else begin
      res_valid_s20 <= res_valid_line[TableStage];
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_line[TableStage]) begin
      res_tag_s20    <= res_lkp_c20.tag;
      res_record_s20 <= res_record_c20;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid          <= 1'b0;
      res_host_lookup    <= 1'b0;
      res_host_em_hit    <= 1'b0;
      res_host_stash_hit <= 1'b0;
      res_host_lpm_hit   <= 1'b0;
      res_host_acl_hit   <= 1'b0;
    end else begin
      res_valid          <= res_valid_s20;
      res_host_lookup    <= res_valid_s20;
      res_host_em_hit    <= res_valid_s20 && res_record_s20.em_hit;
      res_host_stash_hit <= res_valid_s20 && res_record_s20.em_stash;
      res_host_lpm_hit   <= res_valid_s20 && res_record_s20.lpm_hit;
      res_host_acl_hit   <= res_valid_s20 && res_record_s20.acl_hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tag    <= '0;
      res_record <= '0;
    end else if (res_valid_s20) begin
      res_tag    <= res_tag_s20;
      res_record <= res_record_s20;
    end
  end

endmodule
