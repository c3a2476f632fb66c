module kc_acl_merge_chk
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        merge_active_s10,
    input logic        [ACL_LANES-1:0] merge_lane_err_s10,
    input kc_acl_res_t                 merge_ovf_res_s10,
    input kc_acl_res_t                 merge_lane_res_s11[ACL_LANES],
    input kc_acl_res_t                 merge_res_s19
);

  // result in stage 19, the lanes come in one stage after the overflow winner
  localparam int Delay = 8;

  logic                  chk_lookup_s11;
  logic                  chk_err_s11;
  kc_acl_res_t           chk_ovf_s11;
  kc_acl_res_t           chk_expect_c11;
  kc_acl_res_t [Delay:1] chk_expect_line;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                  chk_reset_seen = 1'b0;
  logic                  chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live       <= 1'b0;
      chk_lookup_s11 <= 1'b0;
      chk_err_s11    <= 1'b0;
    end else begin
      chk_live       <= chk_reset_seen;
      chk_lookup_s11 <= merge_active_s10;
      chk_err_s11    <= merge_active_s10 && (merge_lane_err_s10 != '0);
    end
  end

  always_ff @(posedge clk) begin
    chk_ovf_s11 <= merge_ovf_res_s10;
  end

  // linear scan over lanes 0 to 15 and then the overflow winner, a later hit only with a strictly better rank
  always_comb begin
    kc_acl_res_t candidate;
    chk_expect_c11 = '0;
    for (int c = 0; c <= ACL_LANES; c++) begin
      candidate = (c < ACL_LANES) ? merge_lane_res_s11[c] : chk_ovf_s11;
      if (candidate.hit && (!chk_expect_c11.hit
          || candidate.priority_value > chk_expect_c11.priority_value
          || (candidate.priority_value == chk_expect_c11.priority_value
              && candidate.rule_id < chk_expect_c11.rule_id))) begin
        chk_expect_c11 = candidate;
      end
    end
    chk_expect_c11.err = chk_err_s11;
    if (!chk_lookup_s11) begin
      chk_expect_c11 = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_expect_line <= '0;
    end else begin
      chk_expect_line <= {chk_expect_line[Delay-1:1], chk_expect_c11};
    end
  end

  a_merge_result :
  assert property (@(posedge clk) disable iff (!chk_live) merge_res_s19 == chk_expect_line[Delay]);

endmodule
