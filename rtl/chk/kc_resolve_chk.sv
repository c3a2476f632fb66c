module kc_resolve_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lkp_meta_t               keybld_res_meta_s4,
    input logic                       keybld_res_init_s4,
    input logic         [        2:0] keybld_res_enables_s4,
    input logic         [RANGE_N-1:0] keybld_res_range_hits_s4,
    // the hit location is not part of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_res_t                 em_res_s13,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                          res_valid,
    input logic           [PV_TAG_W-1:0] res_tag,
    input kc_res_record_t                res_record,
    input logic                          res_host_lookup,
    input logic                          res_host_em_hit,
    input logic                          res_host_stash_hit
);

  // s4 is visible five cycles after the parse vector, the output register LOOKUP_LATENCY cycles after it
  localparam int InDelay = LOOKUP_LATENCY - 5;
  localparam int EmDelay = LOOKUP_LATENCY - 14;
  localparam int EnableEm = 2;
  localparam int AgeW = 5;

  logic [AgeW-1:0] chk_age;
  logic            chk_full;
  logic            chk_live;
  logic            chk_em_on;

  typedef struct packed {
    kc_lkp_meta_t       meta;
    logic               init;
    logic               em_enable;
    logic [RANGE_N-1:0] range_hits;
  } chk_lkp_t;

  typedef struct packed {
    logic                   hit;
    logic                   err;
    logic                   stash;
    logic [EM_RESULT_W-1:0] result;
  } chk_em_t;

  chk_lkp_t chk_lkp_line[1:InDelay];
  chk_em_t  chk_em_line [1:EmDelay];
  chk_lkp_t chk_lkp;
  chk_em_t  chk_em;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 1'b1;
    end
  end

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= 1'b1;
    end
  end

  // inputs as they were when this result passed stage 4 and stage 13
  always_ff @(posedge clk) begin
    chk_lkp_line[1] <= '{
        keybld_res_meta_s4,
        keybld_res_init_s4,
        keybld_res_enables_s4[EnableEm],
        keybld_res_range_hits_s4
    };
    chk_em_line[1] <= '{em_res_s13.hit, em_res_s13.err, em_res_s13.stash, em_res_s13.result};
    for (int d = 2; d <= InDelay; d++) begin
      chk_lkp_line[d] <= chk_lkp_line[d-1];
    end
    for (int d = 2; d <= EmDelay; d++) begin
      chk_em_line[d] <= chk_em_line[d-1];
    end
  end

  assign chk_lkp   = chk_lkp_line[InDelay];
  assign chk_em    = chk_em_line[EmDelay];
  assign chk_full  = (chk_age == AgeW'(InDelay));
  assign chk_em_on = res_record.em_valid && !res_record.init_miss;

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {res_valid, res_host_lookup, res_host_em_hit, res_host_stash_hit}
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
      && res_record.em_valid == chk_lkp.em_enable
      && res_record.range_hits == chk_lkp.range_hits);

  // exact-match fields
  a_em_fields :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && res_valid |->
      res_record.em_hit == (chk_em_on && chk_em.hit)
      && res_record.em_stash == (chk_em_on && chk_em.hit && chk_em.stash)
      && res_record.em_err == (chk_em_on && chk_em.err)
      && res_record.em_result == (res_record.em_hit ? chk_em.result : '0));

  a_init_miss_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_valid && res_record.init_miss |-> !res_record.em_hit && !res_record.em_stash && !res_record.em_err);

  a_unbuilt_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_valid |->
      {res_record.lpm_valid, res_record.lpm_hit, res_record.lpm_err, res_record.lpm_source,
       res_record.lpm_nexthop, res_record.acl_valid, res_record.acl_hit, res_record.acl_err,
       res_record.acl_overflow, res_record.acl_action, res_record.acl_priority, res_record.acl_rule_id} == '0);

  // one event per result
  a_event_lookup :
  assert property (@(posedge clk) disable iff (!chk_live) res_host_lookup == res_valid);

  a_event_em_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_host_em_hit == (res_valid && res_record.em_hit));

  a_event_stash_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    res_host_stash_hit == (res_valid && res_record.em_stash));

endmodule
