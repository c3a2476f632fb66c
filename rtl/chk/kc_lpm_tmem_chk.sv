module kc_lpm_tmem_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_busy,

    input logic lpm_tmem_l2_lkp_valid [ L2_BANKS],
    input logic lpm_tmem_l3_lkp_valid [L3_HALVES],
    input logic lpm_tmem_vrf_lkp_valid,

    // arm and table only
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_err_inj_t                 host_tmem_err_inj,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        inj_hold,
    input logic                        inj_taken,
    input logic        [ L2_BANKS-1:0] l2_inj_valid,
    input logic        [L3_HALVES-1:0] l3_inj_valid,
    input logic                        vrf_inj_valid,

    input logic          [5:0] ecc_fix_count,
    input logic          [5:0] ecc_err_count,
    input logic                ecc_fix_any,
    input logic                ecc_err_any,
    // valid, uncorrectable and table only
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_ecc_event_t       ecc_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                mnt_stall
);

  logic [ L2_BANKS-1:0] chk_l2_vec;
  logic [L3_HALVES-1:0] chk_l3_vec;
  logic                 chk_lookup_any;
  logic                 chk_own_table;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                 chk_reset_seen = 1'b0;
  logic                 chk_live = 1'b0;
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

  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      chk_l2_vec[b] = lpm_tmem_l2_lkp_valid[b];
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      chk_l3_vec[h] = lpm_tmem_l3_lkp_valid[h];
    end
  end

  assign chk_lookup_any = (chk_l2_vec != '0) || (chk_l3_vec != '0) || lpm_tmem_vrf_lkp_valid;
  assign chk_own_table  = host_tmem_err_inj.table_id inside {TBL_L2, TBL_L3, TBL_VRF};

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {chk_lookup_any, inj_taken, ecc_fix_any, ecc_err_any, ecc_event.valid, mnt_stall}
  ));

  // the init sweep owns every port
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (!chk_live) init_busy |-> !chk_lookup_any);

  // one bank of one table takes an armed injection, and only one of this wrapper's tables
  a_inj_one_bank :
  assert property (@(posedge clk) disable iff (!chk_live) $onehot0(
      {l2_inj_valid, l3_inj_valid, vrf_inj_valid}
  ));

  a_inj_offer :
  assert property (@(posedge clk) disable iff (!chk_live)
    ({l2_inj_valid, l3_inj_valid, vrf_inj_valid} != '0) |->
      host_tmem_err_inj.arm && !inj_hold && chk_own_table);

  a_inj_taken :
  assert property (@(posedge clk) disable iff (!chk_live)
    inj_taken |-> ({l2_inj_valid, l3_inj_valid, vrf_inj_valid} != '0));

  // summary registers agree with each other
  a_err_count_any :
  assert property (@(posedge clk) disable iff (!chk_live) (ecc_err_count != '0) |-> ecc_err_any);

  a_fix_count_any :
  assert property (@(posedge clk) disable iff (!chk_live) (ecc_fix_count != '0) |-> ecc_fix_any);

  a_event_valid :
  assert property (@(posedge clk) disable iff (!chk_live)
    ecc_event.valid == (ecc_fix_any || ecc_err_any));

  a_event_uncorrectable_first :
  assert property (@(posedge clk) disable iff (!chk_live)
    ecc_event.valid |-> ecc_event.uncorrectable == ecc_err_any);

  a_event_table :
  assert property (@(posedge clk) disable iff (!chk_live)
    ecc_event.valid |-> ecc_event.table_id inside {TBL_L2, TBL_L3, TBL_VRF});

endmodule
