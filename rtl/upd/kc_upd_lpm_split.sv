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

  localparam int COUNT_W = $clog2(SPLIT_KEYS + 1);
  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);

  logic                                                    run_q;
  logic                                                    done_q;
  kc_lpm_full_key_t [   SPLIT_KEYS-1:0]                    keys_q;
  logic             [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] lens_q;
  logic             [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] nexthops_q;
  logic             [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] nexthops_c;
  logic             [   SPLIT_KEYS-1:0]                    live_q;
  logic             [   SPLIT_KEYS-1:0]                    in_q;
  logic             [      COUNT_W-1:0]                    total_q;
  logic             [LPM_KEY_LEN_W-1:0]                    node_len_q;
  logic             [LPM_KEY_LEN_W-1:0]                    max_len_q;
  logic                                                    best_found_q;
  logic             [LPM_KEY_LEN_W-1:0]                    best_len_q;
  logic             [      COUNT_W+1:0]                    best_score_q;
  logic             [   SPLIT_KEYS-1:0]                    best_under_q;

  logic             [   SPLIT_KEYS-1:0]                    keys_live_c;
  kc_lpm_full_key_t [   SPLIT_KEYS-1:0]                    keys_c;
  logic             [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] lens_c;
  logic             [   SPLIT_KEYS-1:0]                    zero_c;
  logic             [   SPLIT_KEYS-1:0]                    one_c;
  logic             [      COUNT_W-1:0]                    zero_count_c;
  logic             [      COUNT_W-1:0]                    one_count_c;
  logic                                                    pick_one_c;
  logic             [      COUNT_W-1:0]                    count_c;
  logic             [   SPLIT_KEYS-1:0]                    child_c;
  logic                                                    valid_c;
  logic             [      COUNT_W+1:0]                    score_c;
  logic                                                    last_c;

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

  // one step of the heavy path per cycle
  always_comb begin
    for (int r = 0; r < SPLIT_KEYS; r++) begin
      logic below;
      logic bit_value;
      below = in_q[r] && (lens_q[r] > node_len_q);
      bit_value = keys_q[r][LPM_KEY_LEN_W'(LPM_KEY_W-1)-node_len_q];
      zero_c[r] = below && !bit_value;
      one_c[r] = below && bit_value;
    end
    zero_count_c = COUNT_W'($countones(zero_c));
    one_count_c = COUNT_W'($countones(one_c));
    pick_one_c = (one_count_c > zero_count_c);
    count_c = pick_one_c ? one_count_c : zero_count_c;
    child_c = pick_one_c ? one_c : zero_c;
    valid_c = (count_c >= COUNT_W'(1)) && (count_c <= COUNT_W'(L3_SLOTS)) &&
        ((total_q - count_c) <= COUNT_W'(L3_SLOTS));
    score_c = ({1'b0, count_c, 1'b0} > {2'b0, total_q}) ? ({1'b0, count_c, 1'b0} - {2'b0, total_q}) :
        ({2'b0, total_q} - {1'b0, count_c, 1'b0});
    // a node below holds no more keys, so its score cannot fall once half the keys are passed
    last_c = ((node_len_q + 1'b1) >= max_len_q) || ({count_c, 1'b0} <= {1'b0, total_q});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
    end else if (lpm_split_start) begin
      run_q  <= lpm_split_walk && ($countones(keys_live_c) > L3_SLOTS);
      done_q <= !lpm_split_walk || ($countones(keys_live_c) <= L3_SLOTS);
    end else if (run_q && ((zero_c == '0) && (one_c == '0) || last_c)) begin
      run_q  <= 1'b0;
      done_q <= 1'b1;
    end else if (done_q) begin
      done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_split_start) begin
      keys_q <= keys_c;
      lens_q <= lens_c;
      nexthops_q <= nexthops_c;
      live_q <= keys_live_c;
      in_q <= keys_live_c;
      total_q <= COUNT_W'($countones(keys_live_c));
      node_len_q <= lpm_split_pivot_len;
      max_len_q    <= lpm_split_cmd.ipv6 ? LPM_KEY_LEN_W'(LPM_V6_KEY_LEN) :
          LPM_KEY_LEN_W'(LPM_V4_KEY_LEN);
      best_found_q <= 1'b0;
      best_len_q <= '0;
      best_score_q <= '1;
      best_under_q <= '0;
    end else if (run_q && !((zero_c == '0) && (one_c == '0))) begin
      node_len_q <= node_len_q + 1'b1;
      in_q       <= child_c;
      if (valid_c && (score_c < best_score_q)) begin
        best_found_q <= 1'b1;
        best_len_q   <= node_len_q + 1'b1;
        best_score_q <= score_c;
        best_under_q <= child_c;
      end
    end
  end

  // node key from any route below it
  always_comb begin
    split_lpm_key = '0;
    for (int r = SPLIT_KEYS - 1; r >= 0; r--) begin
      if (best_under_q[r]) begin
        split_lpm_key = keys_q[r] & key_mask(best_len_q);
      end
    end
  end

  assign split_lpm_valid = done_q;
  assign split_lpm_found = best_found_q;
  assign split_lpm_len = best_len_q;
  assign split_lpm_under = best_found_q ? best_under_q : '0;
  assign split_lpm_live = live_q;
  assign split_lpm_keys = keys_q;
  assign split_lpm_lens = lens_q;
  assign split_lpm_nexthops = nexthops_q;

endmodule
