module kc_resolve_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lkp_meta_t               keybld_res_meta_s4,
    input logic                       keybld_res_init_s4,
    input logic         [        2:0] keybld_res_enables_s4,
    input logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    input logic                       keybld_res_em_first_s4,
    input logic                       keybld_res_em_fallback_s4,
    // the hit location is not part of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_res_t                 em_res_s13,
    /* verilator lint_on UNUSEDSIGNAL */
    input kc_lpm_res_t                lpm_res_s19,
    input kc_acl_res_t                acl_res_s19,

    input logic                          res_valid,
    input logic           [PV_TAG_W-1:0] res_tag,
    input kc_res_record_t                res_record,
    input logic                          res_host_lookup,
    input logic                          res_host_em_hit,
    input logic                          res_host_stash_hit,
    input logic                          res_host_lpm_hit,
    input logic                          res_host_acl_hit
);

  // stage s is visible s + 1 cycles after the parse vector, the output register LOOKUP_LATENCY cycles after it
  localparam int InDelay = LOOKUP_LATENCY - 5;
  localparam int EmDelay = LOOKUP_LATENCY - 14;
  localparam int TableDelay = LOOKUP_LATENCY - 20;
  localparam int EnableEm = 2;
  localparam int EnableLpm = 1;
  localparam int EnableAcl = 0;
  localparam int AgeW = 5;

  typedef struct packed {
    kc_lkp_meta_t       meta;
    logic               init;
    logic [2:0]         enables;
    logic               em_first;
    logic               em_fallback;
    logic [RANGE_N-1:0] range_hits;
  } chk_lkp_t;

  typedef struct packed {
    logic                   hit;
    logic                   err;
    logic                   stash;
    logic [EM_RESULT_W-1:0] result;
  } chk_em_t;

  typedef struct packed {
    kc_lpm_res_t lpm;
    kc_acl_res_t acl;
  } chk_table_t;

  logic           [AgeW-1:0] chk_age;
  logic                      chk_full;

  chk_lkp_t                  chk_lkp_line   [   1:InDelay];
  chk_em_t                   chk_em_line    [   1:EmDelay];
  chk_table_t                chk_table_line [1:TableDelay];
  chk_lkp_t                  chk_lkp;
  chk_em_t                   chk_em;
  kc_lpm_res_t               chk_lpm;
  kc_acl_res_t               chk_acl;

  // expected record, built from the delayed inputs
  logic                      chk_em_on;
  logic                      chk_lpm_on;
  logic                      chk_acl_on;
  logic                      chk_em_hit;
  logic                      chk_lpm_hit;
  logic                      chk_acl_hit;
  kc_acl_action_t            chk_action;
  kc_fwd_src_e               chk_fwd_source;
  logic           [    23:0] chk_fwd_result;
  kc_decision_e              chk_decision;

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

  // inputs as they were when this result passed stages 4, 13 and 19
  always_ff @(posedge clk) begin
    chk_lkp_line[1] <= '{
        keybld_res_meta_s4,
        keybld_res_init_s4,
        keybld_res_enables_s4,
        keybld_res_em_first_s4,
        keybld_res_em_fallback_s4,
        keybld_res_range_hits_s4
    };
    chk_em_line[1] <= '{em_res_s13.hit, em_res_s13.err, em_res_s13.stash, em_res_s13.result};
    chk_table_line[1] <= '{lpm_res_s19, acl_res_s19};
    for (int d = 2; d <= InDelay; d++) begin
      chk_lkp_line[d] <= chk_lkp_line[d-1];
    end
    for (int d = 2; d <= EmDelay; d++) begin
      chk_em_line[d] <= chk_em_line[d-1];
    end
    for (int d = 2; d <= TableDelay; d++) begin
      chk_table_line[d] <= chk_table_line[d-1];
    end
  end

  assign chk_lkp     = chk_lkp_line[InDelay];
  assign chk_em      = chk_em_line[EmDelay];
  assign chk_lpm     = chk_table_line[TableDelay].lpm;
  assign chk_acl     = chk_table_line[TableDelay].acl;
  assign chk_full    = (chk_age == AgeW'(InDelay));

  assign chk_em_on   = chk_lkp.enables[EnableEm] && chk_lkp.init;
  assign chk_lpm_on  = chk_lkp.enables[EnableLpm] && chk_lkp.init;
  assign chk_acl_on  = chk_lkp.enables[EnableAcl] && chk_lkp.init;
  assign chk_em_hit  = chk_em_on && chk_em.hit;
  assign chk_lpm_hit = chk_lpm_on && chk_lpm.hit;
  assign chk_acl_hit = chk_acl_on && chk_acl.hit;
  assign chk_action  = chk_acl_hit ? kc_acl_action_t'(chk_acl.action) : '0;

  // precedence table of the forwarding result, then the acl action over it
  always_comb begin
    chk_fwd_source = FWD_NONE;
    chk_fwd_result = '0;
    case ({
      chk_em_hit, chk_lpm_hit, chk_lkp.em_first, chk_lkp.em_fallback
    })
      4'b1100, 4'b1101, 4'b0101, 4'b0111: chk_fwd_source = FWD_LPM_ROUTE;
      4'b1110, 4'b1111, 4'b1000, 4'b1001, 4'b1010, 4'b1011: chk_fwd_source = FWD_EM;
      4'b0100, 4'b0110: chk_fwd_source = chk_em_on ? FWD_NONE : FWD_LPM_ROUTE;
      default: chk_fwd_source = FWD_NONE;
    endcase
    if (chk_fwd_source == FWD_EM) begin
      chk_fwd_result = chk_em.result;
    end else if (chk_fwd_source == FWD_LPM_ROUTE) begin
      chk_fwd_result = {8'h00, chk_lpm.nexthop};
      case (chk_lpm.source)
        LPM_SRC_L2_DEFAULT:  chk_fwd_source = FWD_L2_DEFAULT;
        LPM_SRC_L1_DEFAULT:  chk_fwd_source = FWD_L1_DEFAULT;
        LPM_SRC_VRF_DEFAULT: chk_fwd_source = FWD_VRF_DEFAULT;
        default:             chk_fwd_source = FWD_LPM_ROUTE;
      endcase
    end
    if (chk_action.disp == ACL_REDIRECT) begin
      chk_fwd_source = FWD_ACL_REDIRECT;
      chk_fwd_result = {8'h00, chk_action.nexthop};
    end
    case (chk_action.disp)
      ACL_DENY: chk_decision = DEC_DROP;
      ACL_TRAP: chk_decision = DEC_TRAP;
      default:  chk_decision = (chk_fwd_source == FWD_NONE) ? DEC_DROP : DEC_FORWARD;
    endcase
  end

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        res_valid,
        res_host_lookup,
        res_host_em_hit,
        res_host_stash_hit,
        res_host_lpm_hit,
        res_host_acl_hit
      }
  ));

  a_record_known :
  assert property (@(posedge clk) disable iff (!chk_live) res_valid |-> !$isunknown(
      {res_tag, res_record}
  ));

  // fixed latency and fields carried from the key builder
  a_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> res_valid == chk_lkp.meta.valid);

  a_meta_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid |->
      res_tag == chk_lkp.meta.tag
      && res_record.epoch == chk_lkp.meta.epoch
      && res_record.profile == chk_lkp.meta.profile
      && res_record.init_miss == !chk_lkp.init
      && res_record.em_valid == chk_lkp.enables[EnableEm]
      && res_record.lpm_valid == chk_lkp.enables[EnableLpm]
      && res_record.acl_valid == chk_lkp.enables[EnableAcl]
      && res_record.range_hits == chk_lkp.range_hits);

  // table fields
  a_em_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid |->
      res_record.em_hit == chk_em_hit
      && res_record.em_stash == (chk_em_hit && chk_em.stash)
      && res_record.em_err == (chk_em_on && chk_em.err)
      && res_record.em_result == (chk_em_hit ? chk_em.result : '0));

  a_lpm_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid |->
      res_record.lpm_hit == chk_lpm_hit
      && res_record.lpm_err == (chk_lpm_on && chk_lpm.err)
      && res_record.lpm_source == (chk_lpm_hit ? chk_lpm.source : LPM_SRC_MISS)
      && res_record.lpm_nexthop == (chk_lpm_hit ? chk_lpm.nexthop : '0));

  a_acl_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid |->
      res_record.acl_hit == chk_acl_hit
      && res_record.acl_err == (chk_acl_on && chk_acl.err)
      && res_record.acl_overflow == (chk_acl_hit && chk_acl.overflow)
      && res_record.acl_action == (chk_acl_hit ? chk_acl.action : '0)
      && res_record.acl_priority == (chk_acl_hit ? chk_acl.priority_value : '0)
      && res_record.acl_rule_id == (chk_acl_hit ? chk_acl.rule_id : '0));

  // merged fields
  a_merge_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid |->
      res_record.decision == chk_decision
      && res_record.fwd_source == chk_fwd_source
      && res_record.fwd_result == chk_fwd_result
      && res_record.copy_cpu == chk_action.copy_cpu
      && res_record.class_value == chk_action.class_value);

  a_init_miss_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.init_miss |->
      res_record.decision == DEC_DROP
      && {res_record.copy_cpu, res_record.class_value, res_record.fwd_source, res_record.fwd_result} == '0
      && {res_record.em_hit, res_record.em_stash, res_record.em_err, res_record.lpm_hit, res_record.lpm_err,
          res_record.acl_hit, res_record.acl_err} == '0);

  a_disabled_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_valid |->
      (res_record.lpm_valid || {res_record.lpm_hit, res_record.lpm_err, res_record.lpm_source,
                                res_record.lpm_nexthop} == '0)
      && (res_record.acl_valid || {res_record.acl_hit, res_record.acl_err, res_record.acl_overflow,
                                   res_record.acl_action, res_record.acl_priority,
                                   res_record.acl_rule_id} == '0));

  // an lpm hit always names where it came from
  a_lpm_hit_source :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid && chk_lpm_hit |-> chk_lpm.source != LPM_SRC_MISS);

  // one event per result
  a_event_lookup :
  assert property (@(posedge clk) disable iff (!chk_live) res_host_lookup == res_valid);

  a_event_em_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_host_em_hit == (res_valid && res_record.em_hit));

  a_event_stash_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_host_stash_hit == (res_valid && res_record.em_stash));

  a_event_lpm_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_host_lpm_hit == (res_valid && res_record.lpm_hit));

  a_event_acl_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_host_acl_hit == (res_valid && res_record.acl_hit));

  // precedence cases
  c_both_em_first :
  cover property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.em_hit && res_record.lpm_hit && res_record.fwd_source == FWD_EM);

  c_both_lpm_first :
  cover property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.em_hit && res_record.lpm_hit && res_record.fwd_source == FWD_LPM_ROUTE);

  c_lpm_held_back :
  cover property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.em_valid && !res_record.init_miss && !res_record.em_hit && res_record.lpm_hit
    && res_record.fwd_source == FWD_NONE);

  c_redirect :
  cover property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.fwd_source == FWD_ACL_REDIRECT);

  c_trap :
  cover property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.decision == DEC_TRAP);

endmodule
