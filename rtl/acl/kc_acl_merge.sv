module kc_acl_merge
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        merge_active_s10,
    input logic        [ACL_LANES-1:0] merge_lane_err_s10,
    input kc_acl_res_t                 merge_ovf_res_s10,
    input kc_acl_res_t                 merge_lane_res_s11[ACL_LANES],

    output kc_acl_res_t merge_res_s19
);

  localparam int Level12N = ACL_LANES / 4;
  localparam int DelayFirst = 15;
  localparam int DelayLast = 19;

  logic                               merge_active_s11;
  logic                               merge_active_s12;
  logic                               merge_active_s13;
  logic                               merge_err_s11;
  logic                               merge_err_s12;
  logic                               merge_err_s13;
  kc_acl_res_t                        merge_ovf_s11;
  kc_acl_res_t                        merge_ovf_s12;
  kc_acl_res_t                        merge_ovf_s13;
  kc_acl_res_t                        merge_level_c12  [Level12N];
  kc_acl_res_t                        merge_level_s12  [Level12N];
  kc_acl_res_t                        merge_bank_c13;
  kc_acl_res_t                        merge_bank_s13;
  kc_acl_res_t                        merge_res_c14;
  kc_acl_res_t                        merge_res_s14;
  kc_acl_res_t [DelayLast:DelayFirst] merge_delay;

  function automatic kc_acl_res_t pick(input kc_acl_res_t first, input kc_acl_res_t second);
    if (acl_rank(
            first.hit, first.priority_value, first.rule_id
        ) >= acl_rank(
            second.hit, second.priority_value, second.rule_id
        )) begin
      return first;
    end
    return second;
  endfunction

  function automatic kc_acl_res_t pick4(input kc_acl_res_t c0, input kc_acl_res_t c1,
                                        input kc_acl_res_t c2, input kc_acl_res_t c3);
    return pick(pick(c0, c1), pick(c2, c3));
  endfunction

  // error and overflow winner wait for the lane tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_active_s11 <= 1'b0;
      merge_active_s12 <= 1'b0;
      merge_active_s13 <= 1'b0;
      merge_err_s11    <= 1'b0;
      merge_err_s12    <= 1'b0;
      merge_err_s13    <= 1'b0;
    end else begin
      merge_active_s11 <= merge_active_s10;
      merge_active_s12 <= merge_active_s11;
      merge_active_s13 <= merge_active_s12;
      merge_err_s11    <= merge_active_s10 && (merge_lane_err_s10 != '0);
      merge_err_s12    <= merge_err_s11;
      merge_err_s13    <= merge_err_s12;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_active_s10) begin
      merge_ovf_s11 <= merge_ovf_res_s10;
    end
    if (merge_active_s11) begin
      merge_ovf_s12 <= merge_ovf_s11;
    end
    if (merge_active_s12) begin
      merge_ovf_s13 <= merge_ovf_s12;
    end
  end

  // lane tree, lower lane on a full tie
  always_comb begin
    for (int n = 0; n < Level12N; n++) begin
      merge_level_c12[n] = pick4(
        merge_lane_res_s11[4*n],
        merge_lane_res_s11[4*n+1],
        merge_lane_res_s11[4*n+2],
        merge_lane_res_s11[4*n+3]
      );
    end
    merge_bank_c13 =
        pick4(merge_level_s12[0], merge_level_s12[1], merge_level_s12[2], merge_level_s12[3]);
  end

  always_ff @(posedge clk) begin
    if (merge_active_s11) begin
      merge_level_s12 <= merge_level_c12;
    end
    if (merge_active_s12) begin
      merge_bank_s13 <= merge_bank_c13;
    end
  end

  // banks against the overflow array, the banks on a full tie
  always_comb begin
    merge_res_c14 = '0;
    if (merge_active_s13) begin
      merge_res_c14 = pick(merge_bank_s13, merge_ovf_s13);
      if (!merge_res_c14.hit) begin
        merge_res_c14 = '0;
      end
      merge_res_c14.err = merge_err_s13;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_res_s14 <= '0;
    end else begin
      merge_res_s14 <= merge_res_c14;
    end
  end

  // result register in stage 19
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_delay <= '0;
    end else begin
      merge_delay <= {merge_delay[DelayLast-1:DelayFirst], merge_res_s14};
    end
  end

  assign merge_res_s19 = merge_delay[DelayLast];

endmodule
