module kc_acl_lane
  import kc_pkg::*;
  import kc_acl_pkg::*;
#(
    localparam int LANE_BANKS  = ACL_BANKS / ACL_LANES,
    localparam int LANE_BANK_W = $clog2(LANE_BANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic                      lane_active_s9,
    input logic                      lane_parity_s9,
    input logic [ACL_KEY_WIDE_W-1:0] lane_key_s9,
    input logic                      lane_read_s9  [LANE_BANKS],
    input logic [ACL_KEY_WIDE_W-1:0] lane_mask     [LANE_BANKS],

    // the group decides the width, so the slot's own width flag is not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_row_t lane_row_s9[LANE_BANKS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ACL_SLOTS-1:0] lane_err_s9[LANE_BANKS],

    output logic        lane_err_s10,
    output kc_acl_res_t lane_res_s11,

    // winning bank of the lane and slot, for its hit bit
    output logic [LANE_BANK_W-1:0]    lane_win_bank_s11,
    output logic [ACL_SLOT_IDX_W-1:0] lane_win_slot_s11
);

  localparam int PairN = LANE_BANKS * ACL_SLOTS / 2;

  kc_acl_res_t       lane_leaf_c10      [LANE_BANKS] [ACL_SLOTS];
  kc_acl_res_t       lane_pair_c10      [     PairN];
  logic              lane_err_c10;
  logic              lane_active_s10;
  kc_acl_res_t       lane_pair_s10      [     PairN];
  kc_acl_res_t       lane_best_c11;
  logic              lane_pair_odd_c10  [     PairN];
  logic              lane_pair_odd_s10  [     PairN];
  logic        [1:0] lane_best_pair_c11;

  // only the rank fields take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic second_wins(input kc_acl_res_t first, input kc_acl_res_t second);
    return acl_rank(first.hit, first.priority_value, first.rule_id) <
        acl_rank(second.hit, second.priority_value, second.rule_id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slot compare
  // the rank of a slot pair does not depend on the key, so the first pick settles beside the compare
  always_comb begin
    lane_err_c10 = 1'b0;
    for (int k = 0; k < LANE_BANKS; k++) begin
      for (int s = 0; s < ACL_SLOTS; s++) begin
        lane_leaf_c10[k][s].hit = lane_active_s9 && lane_read_s9[k] && !lane_err_s9[k][s]
            && entry_visible(lane_row_s9[k][s].state, lane_row_s9[k][s].tag, lane_parity_s9) &&
            (lane_row_s9[k][s].value == (lane_key_s9 & lane_mask[k]));
        lane_leaf_c10[k][s].err = 1'b0;
        lane_leaf_c10[k][s].overflow = 1'b0;
        lane_leaf_c10[k][s].action = lane_row_s9[k][s].action;
        lane_leaf_c10[k][s].priority_value = lane_row_s9[k][s].priority_value;
        lane_leaf_c10[k][s].rule_id = lane_row_s9[k][s].rule_id;
      end
      lane_err_c10 = lane_err_c10 || (lane_active_s9 && lane_read_s9[k] && (lane_err_s9[k] != '0));
    end
    for (int p = 0; p < PairN; p++) begin
      lane_pair_odd_c10[p] =
          second_wins(lane_leaf_c10[p/2][2*(p%2)], lane_leaf_c10[p/2][2*(p%2)+1]);
      lane_pair_c10[p] = lane_pair_odd_c10[p] ? lane_leaf_c10[p/2][2*(p%2)+1] :
          lane_leaf_c10[p/2][2*(p%2)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_active_s10 <= 1'b0;
      lane_err_s10    <= 1'b0;
    end else begin
      lane_active_s10 <= lane_active_s9;
      lane_err_s10    <= lane_err_c10;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_active_s9) begin
      lane_pair_s10     <= lane_pair_c10;
      lane_pair_odd_s10 <= lane_pair_odd_c10;
    end
  end

  // best of the two rows, lower bank and slot on a full tie
  always_comb begin
    logic low_second;
    logic high_second;
    logic top_second;
    low_second = second_wins(lane_pair_s10[0], lane_pair_s10[1]);
    high_second = second_wins(lane_pair_s10[2], lane_pair_s10[3]);
    top_second = second_wins(
      low_second ? lane_pair_s10[1] : lane_pair_s10[0],
      high_second ? lane_pair_s10[3] : lane_pair_s10[2]
    );
    lane_best_pair_c11 = top_second ? {1'b1, high_second} : {1'b0, low_second};
    lane_best_c11 = lane_pair_s10[lane_best_pair_c11];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_res_s11 <= '0;
    end else if (lane_active_s10 || lane_res_s11.hit) begin
      lane_res_s11 <= (lane_active_s10 && lane_best_c11.hit) ? lane_best_c11 : '0;
    end
  end

  // pair p holds slots 2 (p % 2) and 2 (p % 2) + 1 of bank p / 2
  always_ff @(posedge clk) begin
    if (lane_active_s10) begin
      lane_win_bank_s11 <= LANE_BANK_W'(lane_best_pair_c11 >> 1);
      lane_win_slot_s11 <= {lane_best_pair_c11[0], lane_pair_odd_s10[lane_best_pair_c11]};
    end
  end

endmodule
