module kc_upd_lpm_heavy
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
#(
    parameter  int ITEMS     = SPLIT_KEYS,
    parameter  int PART_MAX  = L3_SLOTS,
    parameter  int REST_MIN  = 0,
    parameter  int REST_MAX  = L3_SLOTS,
    parameter  bit AT_ITEM   = 1'b0,
    parameter  bit HALF_STOP = 1'b1,
    localparam int COUNT_W   = $clog2(ITEMS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                     lpm_heavy_start,
    input logic                     lpm_heavy_walk,
    input logic [        ITEMS-1:0] lpm_heavy_in,
    input logic [LPM_KEY_LEN_W-1:0] lpm_heavy_len_start,
    input logic [LPM_KEY_LEN_W-1:0] lpm_heavy_len_max,

    input kc_lpm_full_key_t [ITEMS-1:0]                    lpm_heavy_keys,
    input logic             [ITEMS-1:0][LPM_KEY_LEN_W-1:0] lpm_heavy_lens,

    output logic                                 heavy_lpm_done,
    output logic                                 heavy_lpm_found,
    output logic             [LPM_KEY_LEN_W-1:0] heavy_lpm_len,
    output kc_lpm_full_key_t                     heavy_lpm_key,
    output logic             [        ITEMS-1:0] heavy_lpm_under
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);

  logic                     run_q;
  logic                     done_q;
  logic [        ITEMS-1:0] in_q;
  logic [      COUNT_W-1:0] total_q;
  logic [LPM_KEY_LEN_W-1:0] node_len_q;
  logic [LPM_KEY_LEN_W-1:0] max_len_q;
  logic                     best_found_q;
  logic [LPM_KEY_LEN_W-1:0] best_len_q;
  logic [      COUNT_W+1:0] best_score_q;
  logic [        ITEMS-1:0] best_under_q;

  logic [        ITEMS-1:0] zero_c;
  logic [        ITEMS-1:0] one_c;
  logic [        ITEMS-1:0] child_c;
  logic [      COUNT_W-1:0] zero_count_c;
  logic [      COUNT_W-1:0] one_count_c;
  logic [      COUNT_W-1:0] count_c;
  logic [      COUNT_W-1:0] rest_c;
  logic                     at_item_c;
  logic                     rest_min_ok;
  logic                     valid_c;
  logic [      COUNT_W+1:0] score_c;
  logic                     step_c;
  logic                     end_c;

  if (REST_MIN > 0) begin : g_rest_min
    assign rest_min_ok = (rest_c >= COUNT_W'(REST_MIN));
  end else begin : g_rest_any
    assign rest_min_ok = 1'b1;
  end

  // one node per cycle, towards the child holding more keys
  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      logic below;
      logic bit_value;
      below = in_q[i] && (lpm_heavy_lens[i] > node_len_q);
      bit_value = lpm_heavy_keys[i][LPM_KEY_LEN_W'(LPM_KEY_W-1)-node_len_q];
      zero_c[i] = below && !bit_value;
      one_c[i] = below && bit_value;
    end
    zero_count_c = COUNT_W'($countones(zero_c));
    one_count_c = COUNT_W'($countones(one_c));
    count_c = (one_count_c > zero_count_c) ? one_count_c : zero_count_c;
    child_c = (one_count_c > zero_count_c) ? one_c : zero_c;
    rest_c = total_q - count_c;
    at_item_c = 1'b0;
    for (int i = 0; i < ITEMS; i++) begin
      if (child_c[i] && (lpm_heavy_lens[i] == (node_len_q + 1'b1))) begin
        at_item_c = 1'b1;
      end
    end
    // with AT_ITEM a node inside one vrf counts only where an item ends, so it needs no new root
    valid_c = (!AT_ITEM || ((node_len_q + 1'b1) < VrfKeyLen) || at_item_c) &&
        (count_c >= COUNT_W'(1)) && (count_c <= COUNT_W'(PART_MAX)) && rest_min_ok &&
        (rest_c <= COUNT_W'(REST_MAX));
    score_c = ({1'b0, count_c, 1'b0} > {2'b0, total_q}) ? ({1'b0, count_c, 1'b0} - {2'b0, total_q}) :
        ({2'b0, total_q} - {1'b0, count_c, 1'b0});
    step_c = (zero_c != '0) || (one_c != '0);
    // with HALF_STOP the walk ends once the child holds half the keys, because no deeper node scores better
    end_c = !step_c || ((node_len_q + 1'b1) >= max_len_q) ||
        (HALF_STOP && ({count_c, 1'b0} <= {1'b0, total_q}));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      done_q <= 1'b0;
    end else if (lpm_heavy_start) begin
      run_q  <= lpm_heavy_walk;
      done_q <= !lpm_heavy_walk;
    end else if (run_q && end_c) begin
      run_q  <= 1'b0;
      done_q <= 1'b1;
    end else if (done_q) begin
      done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q         <= '0;
      total_q      <= '0;
      node_len_q   <= '0;
      max_len_q    <= '0;
      best_found_q <= 1'b0;
      best_len_q   <= '0;
      best_score_q <= '0;
      best_under_q <= '0;
    end else if (lpm_heavy_start) begin
      in_q         <= lpm_heavy_in;
      total_q      <= COUNT_W'($countones(lpm_heavy_in));
      node_len_q   <= lpm_heavy_len_start;
      max_len_q    <= lpm_heavy_len_max;
      best_found_q <= 1'b0;
      best_len_q   <= '0;
      best_score_q <= '1;
      best_under_q <= '0;
    end else if (run_q && step_c) begin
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

  // node key from any item under it
  always_comb begin
    heavy_lpm_key = '0;
    for (int i = ITEMS - 1; i >= 0; i--) begin
      if (best_under_q[i]) begin
        heavy_lpm_key = lpm_heavy_keys[i] & key_mask(best_len_q);
      end
    end
  end

  assign heavy_lpm_done  = done_q;
  assign heavy_lpm_found = best_found_q;
  assign heavy_lpm_len   = best_len_q;
  assign heavy_lpm_under = best_under_q;

endmodule
