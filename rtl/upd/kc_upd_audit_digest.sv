module kc_upd_audit_digest
  import kc_pkg::*;
  import kc_upd_audit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    ctrl_audit_start,
    input logic                    audit_em,
    input logic                    audit_l2,
    input logic                    audit_l3,
    input logic                    audit_vrf,
    input logic                    audit_acl,
    input logic [AUDIT_BEAT_W-1:0] audit_beat_last,
    input logic [            31:0] audit_crc_zero,

    input logic                       row_load,
    input logic                       row_valid_a1,
    input logic [    AUDIT_ROW_W-1:0] row_data_a1,
    input logic [AUDIT_SLOTS_MAX-1:0] row_err_a1,
    input logic [AUDIT_SLOTS_MAX-1:0] row_fix_a1,
    input logic [AUDIT_SLOTS_MAX-1:0] row_orphan_a1,
    input logic [   AUDIT_BANK_W-1:0] row_bank_a1,

    output logic                                     digest_busy,
    output kc_audit_result_t                         digest_result,
    output logic             [AUDIT_ACL_COUNT_W-1:0] digest_acl_count[ACL_BANKS]
);

  localparam int SlotCountW = $clog2(AUDIT_SLOTS_MAX + 1);
  localparam int LaneCountW = $clog2(AUDIT_LANES + 1);
  localparam logic [7:0] ErrCountMax = '1;
  localparam logic [15:0] LiveCountMax = '1;

  function automatic logic [SlotCountW-1:0] count_slots(input logic [AUDIT_SLOTS_MAX-1:0] flags);
    logic [SlotCountW-1:0] total;
    total = '0;
    for (int s = 0; s < AUDIT_SLOTS_MAX; s++) begin
      total = total + SlotCountW'(flags[s]);
    end
    return total;
  endfunction

  function automatic logic [LaneCountW-1:0] count_lanes(input logic [AUDIT_LANES-1:0] flags);
    logic [LaneCountW-1:0] total;
    total = '0;
    for (int l = 0; l < AUDIT_LANES; l++) begin
      total = total + LaneCountW'(flags[l]);
    end
    return total;
  endfunction

  function automatic logic [7:0] add_saturate(input logic [7:0] total,
                                              input logic [SlotCountW-1:0] step);
    logic [8:0] sum;
    sum = {1'b0, total} + 9'(step);
    return sum[8] ? ErrCountMax : sum[7:0];
  endfunction

  logic                                    beat_busy_q;
  logic            [     AUDIT_BEAT_W-1:0] beat_q;
  kc_em_row_t                              em_row_a1;
  kc_lpm_l2_row_t                          l2_row_a1;
  kc_lpm_l3_row_t                          l3_row_a1;
  kc_lpm_vrf_row_t                         vrf_row_a1;
  kc_acl_row_t                             acl_row_a1;
  logic            [     AUDIT_LANE_W-1:0] lane_data_a1  [AUDIT_LANES];
  logic            [      AUDIT_LANES-1:0] lane_live_a1;
  logic            [                 31:0] lane_crc_a1   [AUDIT_LANES];

  logic                                    dig_valid_a2;
  logic            [     AUDIT_BANK_W-1:0] dig_bank_a2;
  logic            [                 31:0] lane_crc_a2   [AUDIT_LANES];
  logic            [      AUDIT_LANES-1:0] lane_live_a2;
  logic                                    cnt_valid_a2;
  logic            [       SlotCountW-1:0] fix_count_a2;
  logic            [       SlotCountW-1:0] err_count_a2;

  logic                                    dig_valid_a3;
  logic            [                 31:0] crc_sum_a3;
  logic            [       LaneCountW-1:0] live_count_a3;

  logic            [                 31:0] crc_acc_q;
  logic            [     AUDIT_LIVE_W-1:0] live_acc_q;
  logic            [                  7:0] fix_acc_q;
  logic            [                  7:0] err_acc_q;
  logic            [AUDIT_ACL_COUNT_W-1:0] acl_count_q   [  ACL_BANKS];

  // digest beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_busy_q <= 1'b0;
      beat_q      <= '0;
    end else if (row_load) begin
      beat_busy_q <= 1'b1;
      beat_q      <= '0;
    end else if (beat_busy_q) begin
      beat_busy_q <= (beat_q != audit_beat_last);
      beat_q      <= beat_q + 1'b1;
    end
  end

  assign em_row_a1  = kc_em_row_t'(row_data_a1[$bits(kc_em_row_t)-1:0]);
  assign l2_row_a1  = kc_lpm_l2_row_t'(row_data_a1);
  assign l3_row_a1  = kc_lpm_l3_row_t'(row_data_a1[$bits(kc_lpm_l3_row_t)-1:0]);
  assign vrf_row_a1 = kc_lpm_vrf_row_t'(row_data_a1[$bits(kc_lpm_vrf_row_t)-1:0]);
  assign acl_row_a1 = kc_acl_row_t'(row_data_a1[$bits(kc_acl_row_t)-1:0]);

  // lane fields, slot beat * 4 + lane
  always_comb begin
    for (int l = 0; l < AUDIT_LANES; l++) begin
      lane_data_a1[l] = '0;
      lane_live_a1[l] = 1'b0;
      if (audit_em) begin
        lane_data_a1[l] = audit_em_fields(em_row_a1[l]);
        lane_live_a1[l] = (em_row_a1[l].state == ST_VALID) && !row_err_a1[l] && !row_orphan_a1[l];
      end
      if (audit_l2) begin
        lane_data_a1[l] = audit_l2_fields(l2_row_a1[{beat_q, 2'(l)}]);
        lane_live_a1[l] = l2_row_a1[{beat_q, 2'(l)}].valid && !row_err_a1[{beat_q, 2'(l)}];
      end
      if (audit_l3) begin
        lane_data_a1[l] = audit_l3_fields(l3_row_a1[{beat_q, 2'(l)}]);
        lane_live_a1[l] = (l3_row_a1[{beat_q, 2'(l)}].state == ST_VALID) &&
            !row_err_a1[{beat_q, 2'(l)}];
      end
      if (audit_vrf && (l < VRF_FAMILIES)) begin
        lane_data_a1[l] = audit_vrf_fields(vrf_row_a1[l]);
        lane_live_a1[l] = vrf_row_a1[l].cur_valid && !row_err_a1[l];
      end
      if (audit_acl) begin
        lane_data_a1[l] = audit_acl_fields(acl_row_a1[l]);
        lane_live_a1[l] = (acl_row_a1[l].state == ST_VALID) && !row_err_a1[l];
      end
    end
  end

  for (genvar l = 0; l < AUDIT_LANES; l++) begin : g_lane
    kc_upd_audit_crc u_crc (
        .data(lane_data_a1[l]),
        .crc (lane_crc_a1[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dig_valid_a2 <= 1'b0;
      cnt_valid_a2 <= 1'b0;
    end else begin
      dig_valid_a2 <= beat_busy_q;
      cnt_valid_a2 <= row_valid_a1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_busy_q) begin
      dig_bank_a2  <= row_bank_a1;
      lane_live_a2 <= lane_live_a1;
      for (int l = 0; l < AUDIT_LANES; l++) begin
        lane_crc_a2[l] <= lane_live_a1[l] ? (lane_crc_a1[l] ^ audit_crc_zero) : '0;
      end
    end
    if (row_valid_a1) begin
      fix_count_a2 <= count_slots(row_fix_a1);
      err_count_a2 <= count_slots(row_err_a1);
    end
  end

  // lane sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dig_valid_a3 <= 1'b0;
    end else begin
      dig_valid_a3 <= dig_valid_a2;
    end
  end

  always_ff @(posedge clk) begin
    if (dig_valid_a2) begin
      crc_sum_a3    <= (lane_crc_a2[0] + lane_crc_a2[1]) + (lane_crc_a2[2] + lane_crc_a2[3]);
      live_count_a3 <= count_lanes(lane_live_a2);
    end
  end

  // totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_acc_q  <= '0;
      live_acc_q <= '0;
    end else if (ctrl_audit_start) begin
      crc_acc_q  <= '0;
      live_acc_q <= '0;
    end else if (dig_valid_a3) begin
      crc_acc_q  <= crc_acc_q + crc_sum_a3;
      live_acc_q <= live_acc_q + AUDIT_LIVE_W'(live_count_a3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_acc_q <= '0;
      err_acc_q <= '0;
    end else if (ctrl_audit_start) begin
      fix_acc_q <= '0;
      err_acc_q <= '0;
    end else if (cnt_valid_a2) begin
      fix_acc_q <= add_saturate(fix_acc_q, fix_count_a2);
      err_acc_q <= add_saturate(err_acc_q, err_count_a2);
    end
  end

  // live slots per acl bank, for the engine's rule counts after a full scrub
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        acl_count_q[b] <= '0;
      end
    end else if (ctrl_audit_start) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        acl_count_q[b] <= '0;
      end
    end else if (dig_valid_a2 && audit_acl) begin
      acl_count_q[dig_bank_a2] <= acl_count_q[dig_bank_a2] +
          AUDIT_ACL_COUNT_W'(count_lanes(lane_live_a2));
    end
  end

  assign digest_busy = beat_busy_q || dig_valid_a2 || dig_valid_a3 || cnt_valid_a2;
  assign digest_result.crc_sum = crc_acc_q;
  assign digest_result.live_count = (live_acc_q > AUDIT_LIVE_W'(LiveCountMax)) ? LiveCountMax :
      live_acc_q[15:0];
  assign digest_result.corrected = fix_acc_q;
  assign digest_result.uncorrectable = err_acc_q;
  assign digest_acl_count = acl_count_q;

endmodule
