package kc_upd_audit_pkg;
  import kc_pkg::*;

  // sweep geometry, sized by the widest table of each kind
  localparam int AUDIT_BANKS_MAX = ACL_BANKS;
  localparam int AUDIT_BANK_W = $clog2(AUDIT_BANKS_MAX);
  localparam int AUDIT_ROW_IDX_W = L3_ROW_W;
  localparam int AUDIT_SLOTS_MAX = L2_PIVOTS;
  localparam int AUDIT_ROW_W = L2_PIVOTS * L2_PIVOT_W;
  localparam int AUDIT_LANES = 4;
  localparam int AUDIT_BEAT_W = $clog2(AUDIT_SLOTS_MAX / AUDIT_LANES);
  localparam int AUDIT_WQ_DEPTH = 8;
  localparam int AUDIT_LIVE_W = $clog2(L3_HALVES * L3_ROWS * L3_SLOTS + 1);
  localparam int AUDIT_ACL_COUNT_W = $clog2(ACL_ROWS * ACL_SLOTS + 1);

  // digest fields of one slot, most significant first
  localparam int AUDIT_EM_FIELD_W = 3 + EM_RESULT_W + EM_KEY_NARROW_W;
  localparam int AUDIT_L2_FIELD_W = LPM_KEY_LEN_W + LPM_KEY_W + 1 + L3_BKT_W + 1 + NEXTHOP_W;
  localparam int AUDIT_L3_FIELD_W = LPM_KEY_LEN_W + L3_PART_W + NEXTHOP_W;
  localparam int AUDIT_VRF_FIELD_W = NEXTHOP_W;
  localparam int AUDIT_ACL_FIELD_W = 1 + ACL_PRIO_W + RULE_ID_W + ACL_ACTION_W + ACL_KEY_WIDE_W;

  function automatic int field_bytes(input int width);
    return (width + 7) / 8;
  endfunction

  localparam int AUDIT_LANE_BYTES = field_bytes(AUDIT_ACL_FIELD_W);
  localparam int AUDIT_LANE_W = 8 * AUDIT_LANE_BYTES;

  localparam logic [31:0] CRC32_POLY_REFLECTED = 32'hedb8_8320;

  // beat 1 of the command
  typedef struct packed {
    logic [34:0]                zero_high;
    logic [AUDIT_ROW_IDX_W-1:0] last_row;
    logic [2:0]                 zero_low;
    logic [AUDIT_ROW_IDX_W-1:0] first_row;
  } kc_audit_range_t;

  // second receipt beat
  typedef struct packed {
    logic [31:0] crc_sum;
    logic [15:0] live_count;
    logic [7:0]  corrected;
    logic [7:0]  uncorrectable;
  } kc_audit_result_t;

  // one row write of the scrub, wmask holds the cleared slots
  typedef struct packed {
    logic [AUDIT_BANK_W-1:0]    bank;
    logic [AUDIT_ROW_IDX_W-1:0] row;
    logic [AUDIT_SLOTS_MAX-1:0] clear;
  } kc_audit_write_t;

  // linear part of the crc-32: zero start, no final inversion, bytes from the top, bits lsb first
  function automatic logic [31:0] audit_crc_linear(input logic [AUDIT_LANE_W-1:0] data);
    logic [31:0] crc;
    crc = '0;
    for (int b = AUDIT_LANE_BYTES - 1; b >= 0; b--) begin
      crc = crc ^ {24'd0, data[8*b+:8]};
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC32_POLY_REFLECTED) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // full crc-32 of a run of zero bytes; with the linear part it gives the crc of any field of that length
  function automatic logic [31:0] crc_of_zero_bytes(input int bytes);
    logic [31:0] crc;
    crc = '1;
    for (int b = 0; b < bytes; b++) begin
      for (int i = 0; i < 8; i++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC32_POLY_REFLECTED) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  localparam logic [31:0] AUDIT_EM_CRC_ZERO = crc_of_zero_bytes(field_bytes(AUDIT_EM_FIELD_W));
  localparam logic [31:0] AUDIT_L2_CRC_ZERO = crc_of_zero_bytes(field_bytes(AUDIT_L2_FIELD_W));
  localparam logic [31:0] AUDIT_L3_CRC_ZERO = crc_of_zero_bytes(field_bytes(AUDIT_L3_FIELD_W));
  localparam logic [31:0] AUDIT_VRF_CRC_ZERO = crc_of_zero_bytes(field_bytes(AUDIT_VRF_FIELD_W));
  localparam logic [31:0] AUDIT_ACL_CRC_ZERO = crc_of_zero_bytes(field_bytes(AUDIT_ACL_FIELD_W));

  // digest fields per table, zero-extended to a lane; state, tag, generation and pending versions stay out
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AUDIT_LANE_W-1:0] audit_em_fields(input kc_em_slot_t slot);
    return AUDIT_LANE_W'({slot.wide, slot.upper, slot.is_static, slot.result, slot.key});
  endfunction

  function automatic logic [AUDIT_LANE_W-1:0] audit_l2_fields(input kc_lpm_pivot_t pivot);
    return AUDIT_LANE_W'({
      pivot.len, pivot.key, pivot.bkt_valid, pivot.bkt, pivot.def_valid, pivot.def_nexthop
    });
  endfunction

  function automatic logic [AUDIT_LANE_W-1:0] audit_l3_fields(input kc_lpm_route_t route);
    return AUDIT_LANE_W'({route.len, route.addr, route.nexthop});
  endfunction

  function automatic logic [AUDIT_LANE_W-1:0] audit_vrf_fields(input kc_lpm_vrf_def_t word);
    return AUDIT_LANE_W'(word.cur_nexthop);
  endfunction

  function automatic logic [AUDIT_LANE_W-1:0] audit_acl_fields(input kc_acl_slot_t slot);
    return AUDIT_LANE_W'({slot.wide, slot.priority_value, slot.rule_id, slot.action, slot.value});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
