module kc_lpm_lkp_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the valid bits, the family and the vrf are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_lpm_key_t  keybld_lpm_key_s4,
    input kc_lkp_meta_t keybld_lpm_meta_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         keybld_lpm_init_s4,

    input logic lpm_l1_lkp_valid_s5,

    input logic                lpm_tmem_l2_lkp_valid [ L2_BANKS],
    input logic                lpm_tmem_l3_lkp_valid [L3_HALVES],
    input logic [L3_ROW_W-1:0] lpm_tmem_l3_lkp_row   [L3_HALVES],
    input logic                lpm_tmem_vrf_lkp_valid,
    input logic [   VRF_W-1:0] lpm_tmem_vrf_lkp_row,

    input kc_lpm_res_t lpm_res_s19
);

  localparam int L1Delay = 1;
  localparam int L2Delay = 5;
  localparam int L3Delay = 10;
  localparam int ResDelay = 15;
  localparam int L3ToRes = ResDelay - L3Delay;
  localparam int L2ToRes = ResDelay - L2Delay;

  typedef struct packed {
    logic             active;
    logic             idle;
    logic             ipv6;
    logic [VRF_W-1:0] vrf;
  } chk_lookup_t;

  logic        [          4:0] chk_age;
  logic                        chk_full;
  chk_lookup_t                 chk_lookup_s4;
  chk_lookup_t                 chk_line              [1:ResDelay];
  logic        [ L2_BANKS-1:0] chk_l2_vec;
  logic        [L3_HALVES-1:0] chk_l3_vec;
  logic        [    L2ToRes:1] chk_l2_line;
  logic        [    L3ToRes:1] chk_l3_line;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                        chk_reset_seen = 1'b0;
  logic                        chk_live = 1'b0;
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

  // cycles since reset, so that the delay lines hold out-of-reset values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 1'b1;
    end
  end

  assign chk_full = (chk_age == 5'(ResDelay + 1));

  assign chk_lookup_s4.active = keybld_lpm_key_s4.valid && keybld_lpm_meta_s4.valid && keybld_lpm_init_s4;
  assign chk_lookup_s4.idle = !chk_lookup_s4.active;
  assign chk_lookup_s4.ipv6 = keybld_lpm_key_s4.ipv6;
  assign chk_lookup_s4.vrf = keybld_lpm_key_s4.vrf;

  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      chk_l2_vec[b] = lpm_tmem_l2_lkp_valid[b];
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      chk_l3_vec[h] = lpm_tmem_l3_lkp_valid[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= ResDelay; d++) begin
        chk_line[d] <= '0;
      end
      chk_l2_line <= '0;
      chk_l3_line <= '0;
    end else begin
      chk_line[1] <= chk_lookup_s4;
      for (int d = 2; d <= ResDelay; d++) begin
        chk_line[d] <= chk_line[d-1];
      end
      chk_l2_line <= {chk_l2_line[L2ToRes-1:1], chk_l2_vec != '0};
      chk_l3_line <= {chk_l3_line[L3ToRes-1:1], chk_l3_vec != '0};
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        lpm_l1_lkp_valid_s5,
        chk_l2_vec,
        chk_l3_vec,
        lpm_tmem_vrf_lkp_valid,
        lpm_res_s19.hit,
        lpm_res_s19.err,
        lpm_res_s19.source
      }
  ));

  // fixed stages of the reads and of the result
  a_l1_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> lpm_l1_lkp_valid_s5 == chk_line[L1Delay].active);

  a_l2_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (chk_l2_vec != '0) |-> chk_line[L2Delay].active);

  a_l3_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (chk_l3_vec != '0) |-> chk_line[L3Delay].active);

  a_vrf_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> lpm_tmem_vrf_lkp_valid == chk_line[L3Delay].active);

  a_vrf_row :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && lpm_tmem_vrf_lkp_valid |-> lpm_tmem_vrf_lkp_row == chk_line[L3Delay].vrf);

  a_res_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (lpm_res_s19 != '0) |-> chk_line[ResDelay].active);

  // disabled lookups and those of the init sweep read nothing and answer zero
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_line[ResDelay].idle |-> lpm_res_s19 == '0);

  // an ipv4 bucket is one half, an ipv6 bucket the same row of both halves
  a_l3_ipv4_half :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && !chk_line[L3Delay].ipv6 |-> $onehot0(
      chk_l3_vec
  ));

  a_l3_ipv6_pair :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_line[L3Delay].ipv6 |-> chk_l3_vec == '0 || chk_l3_vec == '1);

  a_l3_pair_row :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_l3_vec == '1 |-> lpm_tmem_l3_lkp_row[0] == lpm_tmem_l3_lkp_row[1]);

  // result encoding
  a_source_range :
  assert property (@(posedge clk) disable iff (!chk_live)
    lpm_res_s19.source inside {LPM_SRC_MISS, LPM_SRC_L3, LPM_SRC_L2_DEFAULT, LPM_SRC_L1_DEFAULT,
                               LPM_SRC_VRF_DEFAULT});

  a_hit_source :
  assert property (@(posedge clk) disable iff (!chk_live)
    lpm_res_s19.hit == (lpm_res_s19.source != LPM_SRC_MISS));

  a_miss_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    !lpm_res_s19.hit |-> lpm_res_s19.nexthop == '0);

  // a route answer needs the bucket read, a pivot default the l2 read
  a_route_read :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && lpm_res_s19.source == LPM_SRC_L3 |-> chk_l3_line[L3ToRes]);

  a_pivot_read :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && lpm_res_s19.source == LPM_SRC_L2_DEFAULT |-> chk_l2_line[L2ToRes]);

endmodule
