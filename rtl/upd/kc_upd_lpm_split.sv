module kc_upd_lpm_split
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                lpm_split_start,
    input logic                                lpm_split_add,
    input logic                                lpm_split_walk,
    // the command kind is not used by the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_upd_lpm_cmd_t                     lpm_split_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                lpm_split_parity,
    input kc_lpm_l3_row_t                      lpm_split_l3_rows  [L3_HALVES],
    input logic                                lpm_split_half,
    input logic            [LPM_KEY_LEN_W-1:0] lpm_split_pivot_len,
    input logic                                lpm_split_drop,
    input logic            [L3_SLOT_IDX_W-1:0] lpm_split_drop_slot,

    output logic                                                    split_lpm_valid,
    output logic                                                    split_lpm_found,
    output logic             [LPM_KEY_LEN_W-1:0]                    split_lpm_len,
    output kc_lpm_full_key_t                                        split_lpm_key,
    output logic             [   SPLIT_KEYS-1:0]                    split_lpm_under,
    output logic             [   SPLIT_KEYS-1:0]                    split_lpm_live,
    output kc_lpm_full_key_t [   SPLIT_KEYS-1:0]                    split_lpm_keys,
    output logic             [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] split_lpm_lens,
    output logic             [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] split_lpm_nexthops
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);

  kc_lpm_full_key_t [   SPLIT_KEYS-1:0]                    keys_q;
  logic             [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] lens_q;
  logic             [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] nexthops_q;
  logic             [   SPLIT_KEYS-1:0]                    live_q;

  logic             [   SPLIT_KEYS-1:0]                    keys_live_c;
  kc_lpm_full_key_t [   SPLIT_KEYS-1:0]                    keys_c;
  logic             [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] lens_c;
  logic             [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] nexthops_c;
  logic                                                    walk_c;
  logic             [LPM_KEY_LEN_W-1:0]                    key_len_max;
  logic                                                    found;
  logic             [   SPLIT_KEYS-1:0]                    under;

  // keys of the bucket's live routes and of an added route, in the last position
  always_comb begin
    for (int s = 0; s < L3_SLOTS; s++) begin
      kc_lpm_route_t hi;
      /* verilator lint_off UNUSEDSIGNAL */
      kc_lpm_route_t lo;
      /* verilator lint_on UNUSEDSIGNAL */
      hi = lpm_split_cmd.ipv6 ? lpm_split_l3_rows[0][s] : lpm_split_l3_rows[lpm_split_half][s];
      lo = lpm_split_l3_rows[1][s];
      keys_live_c[s] = entry_visible(hi.state, hi.tag, lpm_split_parity) &&
          !(lpm_split_drop && (lpm_split_drop_slot == L3_SLOT_IDX_W'(s)));
      keys_c[s] = {lpm_split_cmd.vrf, hi.addr, lpm_split_cmd.ipv6 ? lo.addr : L3_PART_W'(0)};
      lens_c[s] = VrfKeyLen + hi.len;
      nexthops_c[s] = hi.nexthop;
    end
    keys_live_c[L3_SLOTS] = lpm_split_add;
    keys_c[L3_SLOTS] = {lpm_split_cmd.vrf, lpm_split_cmd.addr};
    lens_c[L3_SLOTS] = lpm_split_cmd.key_len;
    nexthops_c[L3_SLOTS] = lpm_split_cmd.nexthop;
  end

  // keys that fit in one bucket are rewritten without a walk
  assign walk_c = lpm_split_walk && ($countones(keys_live_c) > L3_SLOTS);

  always_ff @(posedge clk) begin
    if (lpm_split_start) begin
      keys_q     <= keys_c;
      lens_q     <= lens_c;
      nexthops_q <= nexthops_c;
      live_q     <= keys_live_c;
    end
  end

  assign key_len_max = lpm_split_cmd.ipv6 ? LPM_KEY_LEN_W'(LPM_V6_KEY_LEN) :
      LPM_KEY_LEN_W'(LPM_V4_KEY_LEN);

  kc_upd_lpm_heavy #(
      .ITEMS    (SPLIT_KEYS),
      .PART_MAX (L3_SLOTS),
      .REST_MIN (0),
      .REST_MAX (L3_SLOTS),
      .AT_ITEM  (1'b0),
      .HALF_STOP(1'b1)
  ) u_heavy (
      .clk(clk),
      .rst_n(rst_n),
      .lpm_heavy_start(lpm_split_start),
      .lpm_heavy_walk(walk_c),
      .lpm_heavy_in(keys_live_c),
      .lpm_heavy_len_start(lpm_split_pivot_len),
      .lpm_heavy_len_max(key_len_max),
      .lpm_heavy_keys(keys_q),
      .lpm_heavy_lens(lens_q),
      .heavy_lpm_done(split_lpm_valid),
      .heavy_lpm_found(found),
      .heavy_lpm_len(split_lpm_len),
      .heavy_lpm_key(split_lpm_key),
      .heavy_lpm_under(under)
  );

  assign split_lpm_found = found;
  assign split_lpm_under = found ? under : '0;
  assign split_lpm_live = live_q;
  assign split_lpm_keys = keys_q;
  assign split_lpm_lens = lens_q;
  assign split_lpm_nexthops = nexthops_q;

endmodule
