module kc_acl_merge_fv
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        merge_active_s10,
    input logic        [ACL_LANES-1:0] merge_lane_err_s10,
    input kc_acl_res_t                 merge_ovf_res_s10,
    input kc_acl_res_t [ACL_LANES-1:0] merge_lane_res_s11
);

  // result in stage 19, the lanes come in one stage after the overflow winner
  localparam int Delay = 8;

  kc_acl_res_t           lane_res_s11    [ACL_LANES];
  kc_acl_res_t           merge_res_s19;

  logic                  fv_first = 1'b1;
  logic                  fv_live;
  logic                  fv_lookup_s11;
  logic                  fv_err_s11;
  kc_acl_res_t           fv_ovf_s11;
  kc_acl_res_t           fv_expect_c11;
  logic        [Delay:1] fv_lookup_line;
  kc_acl_res_t [Delay:1] fv_expect_line;

  for (genvar l = 0; l < ACL_LANES; l++) begin : g_lane
    assign lane_res_s11[l] = merge_lane_res_s11[l];
  end

  kc_acl_merge u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .merge_active_s10  (merge_active_s10),
      .merge_lane_err_s10(merge_lane_err_s10),
      .merge_ovf_res_s10 (merge_ovf_res_s10),
      .merge_lane_res_s11(lane_res_s11),
      .merge_res_s19     (merge_res_s19)
  );

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !fv_first);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_live       <= 1'b0;
      fv_lookup_s11 <= 1'b0;
      fv_err_s11    <= 1'b0;
    end else begin
      fv_live       <= 1'b1;
      fv_lookup_s11 <= merge_active_s10;
      fv_err_s11    <= merge_active_s10 && (merge_lane_err_s10 != '0);
    end
  end

  always_ff @(posedge clk) begin
    fv_ovf_s11 <= merge_ovf_res_s10;
  end

  // linear scan over lanes 0 to 15 and then the overflow winner, a later hit only with a strictly better rank
  always_comb begin
    kc_acl_res_t candidate;
    fv_expect_c11 = '0;
    for (int c = 0; c <= ACL_LANES; c++) begin
      candidate = (c < ACL_LANES) ? merge_lane_res_s11[c] : fv_ovf_s11;
      if (candidate.hit && (!fv_expect_c11.hit
          || candidate.priority_value > fv_expect_c11.priority_value
          || (candidate.priority_value == fv_expect_c11.priority_value
              && candidate.rule_id < fv_expect_c11.rule_id))) begin
        fv_expect_c11 = candidate;
      end
    end
    fv_expect_c11.err = fv_err_s11;
    if (!fv_lookup_s11) begin
      fv_expect_c11 = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_lookup_line <= '0;
      fv_expect_line <= '0;
    end else begin
      fv_lookup_line <= {fv_lookup_line[Delay-1:1], fv_lookup_s11};
      fv_expect_line <= {fv_expect_line[Delay-1:1], fv_expect_c11};
    end
  end

  a_merge_result :
  assert property (@(posedge clk) !fv_live || merge_res_s19 == fv_expect_line[Delay]);

  c_overflow_wins :
  cover property (@(posedge clk)
    fv_live && fv_lookup_line[Delay] && merge_res_s19.hit && merge_res_s19.overflow);

endmodule
