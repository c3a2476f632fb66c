module kc_lpm_l2_chk
  import kc_pkg::*;
  import kc_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             lpm_active_s12,
    input logic             [ L2_BANKS-1:0] lpm_l2_read_s12,
    input kc_lpm_full_key_t                 lpm_key_s12,
    // the default length is the update engine's bookkeeping
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_lpm_l2_row_t                   tmem_lpm_l2_lkp_row_s12[L2_BANKS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [L2_PIVOTS-1:0] tmem_lpm_l2_lkp_err_s12[L2_BANKS],

    input logic                     lpm_pivot_hit_c14,
    input logic [LPM_KEY_LEN_W-1:0] lpm_pivot_len_c14,
    input logic                     lpm_pivot_bkt_valid_c14,
    input logic [     L3_BKT_W-1:0] lpm_pivot_bkt_c14,
    input logic                     lpm_pivot_def_valid_c14,
    input logic [    NEXTHOP_W-1:0] lpm_pivot_def_nexthop_c14
);

  localparam int PivotN = L2_BANKS * L2_PIVOTS;

  logic                              chk_lookup_s13;
  logic                              chk_hit_c13;
  logic          [LPM_KEY_LEN_W-1:0] chk_len_c13;
  kc_lpm_pivot_t                     chk_pivot_c13;
  logic                              chk_hit_s13;
  logic          [LPM_KEY_LEN_W-1:0] chk_len_s13;
  // a candidate carries only the bucket and the default, so the key is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  kc_lpm_pivot_t                     chk_pivot_s13;
  /* verilator lint_on UNUSEDSIGNAL */

  // a prefix of len bits covers the key when the top len bits agree
  function automatic logic chk_covers(input kc_lpm_full_key_t prefix,
                                      input logic [LPM_KEY_LEN_W-1:0] len,
                                      input kc_lpm_full_key_t key);
    kc_lpm_full_key_t top;
    top = '1;
    if (int'(len) < LPM_KEY_W) begin
      top = top << (LPM_KEY_W - int'(len));
    end
    return (prefix & top) == (key & top);
  endfunction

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live       <= 1'b0;
      chk_lookup_s13 <= 1'b0;
    end else begin
      chk_live       <= chk_reset_seen;
      chk_lookup_s13 <= lpm_active_s12;
    end
  end

  // linear scan over the 64 pivots of the rows read, bank 0 first, a later pivot only when strictly longer
  always_comb begin
    kc_lpm_pivot_t pivot;
    chk_hit_c13   = 1'b0;
    chk_len_c13   = '0;
    chk_pivot_c13 = '0;
    for (int p = 0; p < PivotN; p++) begin
      pivot = tmem_lpm_l2_lkp_row_s12[p/L2_PIVOTS][p%L2_PIVOTS];
      if (lpm_l2_read_s12[p/L2_PIVOTS] && !tmem_lpm_l2_lkp_err_s12[p/L2_PIVOTS][p%L2_PIVOTS]
          && pivot.valid && chk_covers(
              pivot.key, pivot.len, lpm_key_s12
          ) && (!chk_hit_c13 || pivot.len > chk_len_c13)) begin
        chk_hit_c13   = 1'b1;
        chk_len_c13   = pivot.len;
        chk_pivot_c13 = pivot;
      end
    end
  end

  always_ff @(posedge clk) begin
    chk_hit_s13   <= chk_hit_c13;
    chk_len_s13   <= chk_len_c13;
    chk_pivot_s13 <= chk_pivot_c13;
  end

  a_l2_hit :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_lookup_s13 |-> lpm_pivot_hit_c14 == chk_hit_s13);

  a_l2_pivot :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_lookup_s13 && chk_hit_s13 |->
      lpm_pivot_len_c14 == chk_len_s13
      && lpm_pivot_bkt_valid_c14 == chk_pivot_s13.bkt_valid
      && lpm_pivot_bkt_c14 == chk_pivot_s13.bkt
      && lpm_pivot_def_valid_c14 == (chk_pivot_s13.def_valid && chk_pivot_s13.len >= LPM_DEF_LEN_MIN)
      && lpm_pivot_def_nexthop_c14 == chk_pivot_s13.def_nexthop);

endmodule
