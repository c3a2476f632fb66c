module kc_acl_lane_fv
  import kc_pkg::*;
  import kc_acl_pkg::*;
#(
    localparam int LANE_BANKS  = ACL_BANKS / ACL_LANES,
    localparam int LANE_BANK_W = $clog2(LANE_BANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic                                                 lane_active_s9,
    input logic                                                 lane_parity_s9,
    input logic        [ACL_KEY_WIDE_W-1:0]                     lane_key_s9,
    input logic        [    LANE_BANKS-1:0]                     lane_read_s9,
    input logic        [    LANE_BANKS-1:0][ACL_KEY_WIDE_W-1:0] lane_mask,
    input kc_acl_row_t [    LANE_BANKS-1:0]                     lane_row_s9,
    input logic        [    LANE_BANKS-1:0][     ACL_SLOTS-1:0] lane_err_s9
);

  logic                             read_s9           [LANE_BANKS];
  logic        [ACL_KEY_WIDE_W-1:0] mask              [LANE_BANKS];
  kc_acl_row_t                      row_s9            [LANE_BANKS];
  logic        [     ACL_SLOTS-1:0] err_s9            [LANE_BANKS];
  logic                             lane_err_s10;
  kc_acl_res_t                      lane_res_s11;
  logic        [   LANE_BANK_W-1:0] lane_win_bank_s11;
  logic        [ACL_SLOT_IDX_W-1:0] lane_win_slot_s11;

  logic                             fv_first = 1'b1;
  logic                             fv_live;
  kc_acl_res_t                      fv_expect_c10;
  logic        [   LANE_BANK_W-1:0] fv_bank_c10;
  logic        [ACL_SLOT_IDX_W-1:0] fv_slot_c10;
  logic                             fv_err_c10;
  logic                             fv_lookup_s10;
  logic                             fv_lookup_s11;
  logic                             fv_err_s10;
  kc_acl_res_t                      fv_expect_s10;
  kc_acl_res_t                      fv_expect_s11;
  logic        [   LANE_BANK_W-1:0] fv_bank_s10;
  logic        [   LANE_BANK_W-1:0] fv_bank_s11;
  logic        [ACL_SLOT_IDX_W-1:0] fv_slot_s10;
  logic        [ACL_SLOT_IDX_W-1:0] fv_slot_s11;

  for (genvar k = 0; k < LANE_BANKS; k++) begin : g_bank
    assign read_s9[k] = lane_read_s9[k];
    assign mask[k]    = lane_mask[k];
    assign row_s9[k]  = lane_row_s9[k];
    assign err_s9[k]  = lane_err_s9[k];
  end

  kc_acl_lane u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_active_s9   (lane_active_s9),
      .lane_parity_s9   (lane_parity_s9),
      .lane_key_s9      (lane_key_s9),
      .lane_read_s9     (read_s9),
      .lane_mask        (mask),
      .lane_row_s9      (row_s9),
      .lane_err_s9      (err_s9),
      .lane_err_s10     (lane_err_s10),
      .lane_res_s11     (lane_res_s11),
      .lane_win_bank_s11(lane_win_bank_s11),
      .lane_win_slot_s11(lane_win_slot_s11)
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
      fv_live <= 1'b0;
    end else begin
      fv_live <= 1'b1;
    end
  end

  // linear scan, bank 0 slots 0 to 3 then bank 1, a later slot only with a strictly better rank
  always_comb begin
    kc_acl_slot_t slot;
    logic         visible;
    fv_expect_c10 = '0;
    fv_bank_c10   = '0;
    fv_slot_c10   = '0;
    fv_err_c10    = 1'b0;
    for (int k = 0; k < LANE_BANKS; k++) begin
      for (int s = 0; s < ACL_SLOTS; s++) begin
        slot = lane_row_s9[k][s];
        unique case (slot.state)
          ST_VALID:    visible = 1'b1;
          ST_PEND_ADD: visible = slot.tag == lane_parity_s9;
          ST_PEND_DEL: visible = slot.tag != lane_parity_s9;
          default:     visible = 1'b0;
        endcase
        if (lane_active_s9 && lane_read_s9[k] && lane_err_s9[k][s]) begin
          fv_err_c10 = 1'b1;
        end
        if (lane_active_s9 && lane_read_s9[k] && !lane_err_s9[k][s] && visible
            && slot.value == (lane_key_s9 & lane_mask[k])
            && (!fv_expect_c10.hit || slot.priority_value > fv_expect_c10.priority_value
                || (slot.priority_value == fv_expect_c10.priority_value
                    && slot.rule_id < fv_expect_c10.rule_id))) begin
          fv_expect_c10.hit            = 1'b1;
          fv_expect_c10.action         = slot.action;
          fv_expect_c10.priority_value = slot.priority_value;
          fv_expect_c10.rule_id        = slot.rule_id;
          fv_bank_c10                  = LANE_BANK_W'(k);
          fv_slot_c10                  = ACL_SLOT_IDX_W'(s);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_lookup_s10 <= 1'b0;
      fv_lookup_s11 <= 1'b0;
      fv_err_s10    <= 1'b0;
    end else begin
      fv_lookup_s10 <= lane_active_s9;
      fv_lookup_s11 <= fv_lookup_s10;
      fv_err_s10    <= fv_err_c10;
    end
  end

  always_ff @(posedge clk) begin
    fv_expect_s10 <= fv_expect_c10;
    fv_expect_s11 <= fv_expect_s10;
    fv_bank_s10   <= fv_bank_c10;
    fv_bank_s11   <= fv_bank_s10;
    fv_slot_s10   <= fv_slot_c10;
    fv_slot_s11   <= fv_slot_s10;
  end

  a_lane_result :
  assert property (@(posedge clk) !fv_live || !fv_lookup_s11 || lane_res_s11 == fv_expect_s11);

  a_lane_location :
  assert property (@(posedge clk)
    !fv_live || !fv_lookup_s11 || !fv_expect_s11.hit
      || (lane_win_bank_s11 == fv_bank_s11 && lane_win_slot_s11 == fv_slot_s11));

  a_lane_idle :
  assert property (@(posedge clk) !fv_live || fv_lookup_s11 || lane_res_s11 == '0);

  a_lane_err :
  assert property (@(posedge clk) !fv_live || lane_err_s10 == fv_err_s10);

  c_second_bank :
  cover property (@(posedge clk)
    fv_live && fv_lookup_s11 && fv_expect_s11.hit && fv_bank_s11 == 1'b1);

endmodule
