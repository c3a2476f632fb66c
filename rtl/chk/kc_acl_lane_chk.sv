module kc_acl_lane_chk
  import kc_pkg::*;
  import kc_acl_pkg::*;
#(
    localparam int LANE_BANKS  = ACL_BANKS / ACL_LANES,
    localparam int LANE_BANK_W = $clog2(LANE_BANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic                             lane_active_s9,
    input logic                             lane_parity_s9,
    input logic        [ACL_KEY_WIDE_W-1:0] lane_key_s9,
    input logic                             lane_read_s9  [LANE_BANKS],
    input logic        [ACL_KEY_WIDE_W-1:0] lane_mask     [LANE_BANKS],
    // the group decides the width, so the slot's own width flag is not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_acl_row_t                      lane_row_s9   [LANE_BANKS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [     ACL_SLOTS-1:0] lane_err_s9   [LANE_BANKS],

    input logic                             lane_err_s10,
    input kc_acl_res_t                      lane_res_s11,
    input logic        [   LANE_BANK_W-1:0] lane_win_bank_s11,
    input logic        [ACL_SLOT_IDX_W-1:0] lane_win_slot_s11
);

  kc_acl_res_t                      chk_expect_c10;
  logic        [   LANE_BANK_W-1:0] chk_bank_c10;
  logic        [ACL_SLOT_IDX_W-1:0] chk_slot_c10;
  logic                             chk_err_c10;
  logic                             chk_lookup_s10;
  logic                             chk_lookup_s11;
  logic                             chk_err_s10;
  kc_acl_res_t                      chk_expect_s10;
  kc_acl_res_t                      chk_expect_s11;
  logic        [   LANE_BANK_W-1:0] chk_bank_s10;
  logic        [   LANE_BANK_W-1:0] chk_bank_s11;
  logic        [ACL_SLOT_IDX_W-1:0] chk_slot_s10;
  logic        [ACL_SLOT_IDX_W-1:0] chk_slot_s11;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                             chk_reset_seen = 1'b0;
  logic                             chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // linear scan, bank 0 slots 0 to 3 then bank 1, a later slot only with a strictly better rank
  always_comb begin
    // the width flag is left to the group, as in the lane
    /* verilator lint_off UNUSEDSIGNAL */
    kc_acl_slot_t slot;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         visible;
    chk_expect_c10 = '0;
    chk_bank_c10   = '0;
    chk_slot_c10   = '0;
    chk_err_c10    = 1'b0;
    for (int k = 0; k < LANE_BANKS; k++) begin
      for (int s = 0; s < ACL_SLOTS; s++) begin
        slot = lane_row_s9[k][s];
        case (slot.state)
          ST_VALID:    visible = 1'b1;
          ST_PEND_ADD: visible = slot.tag == lane_parity_s9;
          ST_PEND_DEL: visible = slot.tag != lane_parity_s9;
          default:     visible = 1'b0;
        endcase
        if (lane_active_s9 && lane_read_s9[k] && lane_err_s9[k][s]) begin
          chk_err_c10 = 1'b1;
        end
        if (lane_active_s9 && lane_read_s9[k] && !lane_err_s9[k][s] && visible
            && slot.value == (lane_key_s9 & lane_mask[k])
            && (!chk_expect_c10.hit || slot.priority_value > chk_expect_c10.priority_value
                || (slot.priority_value == chk_expect_c10.priority_value
                    && slot.rule_id < chk_expect_c10.rule_id))) begin
          chk_expect_c10.hit            = 1'b1;
          chk_expect_c10.action         = slot.action;
          chk_expect_c10.priority_value = slot.priority_value;
          chk_expect_c10.rule_id        = slot.rule_id;
          chk_bank_c10                  = LANE_BANK_W'(k);
          chk_slot_c10                  = ACL_SLOT_IDX_W'(s);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lookup_s10 <= 1'b0;
      chk_lookup_s11 <= 1'b0;
      chk_err_s10    <= 1'b0;
    end else begin
      chk_lookup_s10 <= lane_active_s9;
      chk_lookup_s11 <= chk_lookup_s10;
      chk_err_s10    <= chk_err_c10;
    end
  end

  always_ff @(posedge clk) begin
    chk_expect_s10 <= chk_expect_c10;
    chk_expect_s11 <= chk_expect_s10;
    chk_bank_s10   <= chk_bank_c10;
    chk_bank_s11   <= chk_bank_s10;
    chk_slot_s10   <= chk_slot_c10;
    chk_slot_s11   <= chk_slot_s10;
  end

  a_lane_result :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_lookup_s11 |-> lane_res_s11 == chk_expect_s11);

  a_lane_location :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_lookup_s11 && chk_expect_s11.hit |->
      lane_win_bank_s11 == chk_bank_s11 && lane_win_slot_s11 == chk_slot_s11);

  a_lane_idle :
  assert property (@(posedge clk) disable iff (!chk_live) !chk_lookup_s11 |-> lane_res_s11 == '0);

  a_lane_err :
  assert property (@(posedge clk) disable iff (!chk_live) lane_err_s10 == chk_err_s10);

endmodule
