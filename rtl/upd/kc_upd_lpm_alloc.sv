module kc_upd_lpm_alloc
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic lpm_alloc_ipv6,

    input logic                     lpm_alloc_l2_take,
    input logic [L2_BANK_IDX_W-1:0] lpm_alloc_l2_take_bank,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_take_row,
    input logic                     lpm_alloc_l2_release,
    input logic [L2_BANK_IDX_W-1:0] lpm_alloc_l2_release_bank,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_release_row,
    input logic                     lpm_alloc_l2_restore,
    input logic [L2_BANK_IDX_W-1:0] lpm_alloc_l2_restore_bank,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_restore_row,
    input logic [     L2_ROW_W-1:0] lpm_alloc_l2_probe_row   [L2_BANKS],

    input logic                lpm_alloc_l3_take,
    input logic [L3_BKT_W-1:0] lpm_alloc_l3_take_bkt,
    input logic                lpm_alloc_l3_take_ipv6,
    input logic                lpm_alloc_l3_release,
    input logic [L3_BKT_W-1:0] lpm_alloc_l3_release_bkt,
    input logic                lpm_alloc_l3_release_ipv6,
    input logic [L3_BKT_W-1:0] lpm_alloc_l3_probe_bkt,

    input logic ctrl_all_txn_settle,
    input logic ctrl_all_txn_abort,

    input logic                lpm_alloc_split_we,
    input logic [L3_ROW_W-1:0] lpm_alloc_split_target,
    input logic                lpm_alloc_pick_target,

    output logic                alloc_lpm_ready,
    output logic [L2_BANKS-1:0] alloc_lpm_l2_free,
    output logic [L2_ROW_W-1:0] alloc_lpm_l2_row     [ L2_BANKS],
    output logic [  L2_ROW_W:0] alloc_lpm_l2_count   [ L2_BANKS],
    output logic [L2_BANKS-1:0] alloc_lpm_l2_private,
    output logic                alloc_lpm_l3_free,
    output logic [L3_BKT_W-1:0] alloc_lpm_l3_bkt,
    output logic                alloc_lpm_l3_free_top,
    output logic [L3_BKT_W-1:0] alloc_lpm_l3_bkt_top,
    output logic                alloc_lpm_l3_private,
    output logic                alloc_lpm_split_ok,
    output logic [L3_ROW_W-1:0] alloc_lpm_split,
    output logic [ L3_ROWS-1:0] alloc_lpm_l3_free_map[L3_HALVES],

    output logic                             alloc_settle_event,
    output logic [L2_BANKS-1:0][L2_ROWS-1:0] alloc_settle_l2_free_d,
    output logic [L2_BANKS-1:0][L2_ROWS-1:0] alloc_settle_l2_free_q,
    output logic [ L3_ROWS-1:0]              alloc_settle_l3_free_d[L3_HALVES],
    output logic [ L3_ROWS-1:0]              alloc_settle_l3_free_q[L3_HALVES]
);

  localparam int L2_GROUP_W = 16;
  localparam int L2_GROUPS = L2_ROWS / L2_GROUP_W;
  localparam int L2_GROUP_IDX_W = $clog2(L2_GROUPS);
  localparam int L2_BIT_IDX_W = $clog2(L2_GROUP_W);
  localparam int L3_GROUP_W = 64;
  localparam int L3_GROUPS = L3_ROWS / L3_GROUP_W;
  localparam int L3_GROUP_IDX_W = $clog2(L3_GROUPS);
  localparam int L3_BIT_IDX_W = $clog2(L3_GROUP_W);
  localparam int SETTLE_CYCLES = 5;
  localparam int STABLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef logic [L2_BANKS-1:0][L2_ROWS-1:0] l2_map_t;
  typedef logic [L3_ROWS-1:0] l3_map_t[L3_HALVES];

  l2_map_t                                      l2_free_q;
  l2_map_t                                      l2_taken_q;
  l2_map_t                                      l2_release_q;
  l2_map_t                                      l2_free_d;
  l2_map_t                                      l2_taken_d;
  l2_map_t                                      l2_release_d;
  l3_map_t                                      l3_free_q;
  l3_map_t                                      l3_taken_q;
  l3_map_t                                      l3_release_q;
  l3_map_t                                      l3_free_d;
  l3_map_t                                      l3_taken_d;
  l3_map_t                                      l3_release_d;
  logic                                         map_event;
  logic    [      L3_ROW_W-1:0]                 split_q;
  logic                                         ipv6_q;
  logic                                         pick_target_q;
  logic    [      L3_ROW_W-1:0]                 pick_split;
  logic    [      STABLE_W-1:0]                 stable_q;

  // l2 pick pipe
  logic    [      L2_BANKS-1:0][ L2_GROUPS-1:0] l2_group_any_s1;
  logic    [      L2_BANKS-1:0]                 l2_group_found_s2;
  logic    [L2_GROUP_IDX_W-1:0]                 l2_group_s2       [L2_BANKS];
  logic    [      L2_BANKS-1:0]                 l2_pick_found_s3;
  logic    [      L2_ROW_W-1:0]                 l2_pick_row_s3    [L2_BANKS];
  logic    [        L2_ROW_W:0]                 l2_count_s2       [L2_BANKS];

  // l3 pick pipe
  logic    [     L3_GROUPS-1:0]                 l3_group_any_c0;
  logic    [     L3_GROUPS-1:0]                 l3_group_any_s1;
  logic    [     L3_GROUPS-1:0]                 l3_group_range_c0;
  logic    [     L3_GROUPS-1:0]                 l3_group_range_s1;
  logic                                         l3_group_found_s2;
  logic    [L3_GROUP_IDX_W-1:0]                 l3_group_s2;
  logic                                         l3_range_ok_s2;
  logic    [     L3_HALVES-1:0][L3_GROUP_W-1:0] l3_group_bits_s3;
  logic    [L3_GROUP_IDX_W-1:0]                 l3_group_s3;
  logic                                         l3_group_found_s3;
  logic                                         l3_pick_found_c3;
  logic    [      L3_BKT_W-1:0]                 l3_pick_bkt_c3;
  logic                                         l3_pick_found_s4;
  logic    [      L3_BKT_W-1:0]                 l3_pick_bkt_s4;
  logic                                         l3_range_ok_s3;
  logic    [L3_GROUP_IDX_W-1:0]                 l3_top_group_s2;
  logic    [     L3_HALVES-1:0][L3_GROUP_W-1:0] l3_top_bits_s3;
  logic    [L3_GROUP_IDX_W-1:0]                 l3_top_group_s3;
  logic                                         l3_top_found_c3;
  logic    [      L3_BKT_W-1:0]                 l3_top_bkt_c3;
  logic                                         l3_top_found_s4;
  logic    [      L3_BKT_W-1:0]                 l3_top_bkt_s4;
  logic                                         l3_range_ok_s4;

  logic    [      L3_ROW_W-1:0]                 range_lo;
  logic    [      L3_ROW_W-1:0]                 range_hi;
  logic    [      L3_ROW_W-1:0]                 target_q;
  logic    [     L3_GROUPS-1:0]                 group_below;
  logic    [     L3_GROUPS-1:0]                 group_at_split;
  logic    [     L3_GROUPS-1:0]                 group_above_lo;
  logic    [     L3_GROUPS-1:0]                 group_at_lo;
  logic    [     L3_GROUPS-1:0]                 group_below_hi;
  logic    [     L3_GROUPS-1:0]                 group_at_hi;
  logic    [    L3_GROUP_W-1:0]                 bit_below_split;
  logic    [    L3_GROUP_W-1:0]                 bit_from_lo;
  logic    [    L3_GROUP_W-1:0]                 bit_below_hi;

  // map updates
  always_comb begin
    l2_free_d    = l2_free_q;
    l2_taken_d   = l2_taken_q;
    l2_release_d = l2_release_q;
    l3_free_d    = l3_free_q;
    l3_taken_d   = l3_taken_q;
    l3_release_d = l3_release_q;

    if (ctrl_all_txn_settle) begin
      l2_free_d    = l2_free_q | l2_release_q;
      l2_taken_d   = '0;
      l2_release_d = '0;
    end else if (ctrl_all_txn_abort) begin
      l2_free_d    = l2_free_q | l2_taken_q;
      l2_taken_d   = '0;
      l2_release_d = '0;
    end

    for (int h = 0; h < L3_HALVES; h++) begin
      if (ctrl_all_txn_settle) begin
        l3_free_d[h]    = l3_free_q[h] | l3_release_q[h];
        l3_taken_d[h]   = '0;
        l3_release_d[h] = '0;
      end else if (ctrl_all_txn_abort) begin
        l3_free_d[h]    = l3_free_q[h] | l3_taken_q[h];
        l3_taken_d[h]   = '0;
        l3_release_d[h] = '0;
      end
    end

    if (lpm_alloc_l2_take) begin
      l2_free_d[lpm_alloc_l2_take_bank][lpm_alloc_l2_take_row]  = 1'b0;
      l2_taken_d[lpm_alloc_l2_take_bank][lpm_alloc_l2_take_row] = 1'b1;
    end
    // a row of the open transaction was never visible, so it is free again at once
    if (lpm_alloc_l2_release) begin
      if (l2_taken_q[lpm_alloc_l2_release_bank][lpm_alloc_l2_release_row]) begin
        l2_free_d[lpm_alloc_l2_release_bank][lpm_alloc_l2_release_row]  = 1'b1;
        l2_taken_d[lpm_alloc_l2_release_bank][lpm_alloc_l2_release_row] = 1'b0;
      end else begin
        l2_release_d[lpm_alloc_l2_release_bank][lpm_alloc_l2_release_row] = 1'b1;
      end
    end
    // a committed row released by a change that was taken back stays in use
    if (lpm_alloc_l2_restore) begin
      l2_release_d[lpm_alloc_l2_restore_bank][lpm_alloc_l2_restore_row] = 1'b0;
    end

    if (lpm_alloc_l3_take) begin
      l3_free_d[lpm_alloc_l3_take_bkt[0]][lpm_alloc_l3_take_bkt[L3_BKT_W-1:1]]  = 1'b0;
      l3_taken_d[lpm_alloc_l3_take_bkt[0]][lpm_alloc_l3_take_bkt[L3_BKT_W-1:1]] = 1'b1;
      if (lpm_alloc_l3_take_ipv6) begin
        l3_free_d[1][lpm_alloc_l3_take_bkt[L3_BKT_W-1:1]]  = 1'b0;
        l3_taken_d[1][lpm_alloc_l3_take_bkt[L3_BKT_W-1:1]] = 1'b1;
      end
    end
    if (lpm_alloc_l3_release) begin
      for (int h = 0; h < L3_HALVES; h++) begin
        if ((lpm_alloc_l3_release_bkt[0] == 1'(h)) || lpm_alloc_l3_release_ipv6) begin
          if (l3_taken_q[h][lpm_alloc_l3_release_bkt[L3_BKT_W-1:1]]) begin
            l3_free_d[h][lpm_alloc_l3_release_bkt[L3_BKT_W-1:1]]  = 1'b1;
            l3_taken_d[h][lpm_alloc_l3_release_bkt[L3_BKT_W-1:1]] = 1'b0;
          end else begin
            l3_release_d[h][lpm_alloc_l3_release_bkt[L3_BKT_W-1:1]] = 1'b1;
          end
        end
      end
    end
  end

  assign map_event = ctrl_all_txn_settle || ctrl_all_txn_abort || lpm_alloc_l2_take ||
      lpm_alloc_l2_release || lpm_alloc_l2_restore || lpm_alloc_l3_take || lpm_alloc_l3_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_free_q    <= '1;
      l2_taken_q   <= '0;
      l2_release_q <= '0;
      for (int h = 0; h < L3_HALVES; h++) begin
        l3_free_q[h]    <= '1;
        l3_taken_q[h]   <= '0;
        l3_release_q[h] <= '0;
      end
    end else if (map_event) begin
      l2_free_q    <= l2_free_d;
      l2_taken_q   <= l2_taken_d;
      l2_release_q <= l2_release_d;
      l3_free_q    <= l3_free_d;
      l3_taken_q   <= l3_taken_d;
      l3_release_q <= l3_release_d;
    end
  end

  // free maps for the clearing of freed rows
  assign alloc_settle_event     = map_event;
  assign alloc_settle_l2_free_d = l2_free_d;
  assign alloc_settle_l2_free_q = l2_free_q;
  assign alloc_settle_l3_free_d = l3_free_d;
  assign alloc_settle_l3_free_q = l3_free_q;

  // split register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= L3_SPLIT_RESET;
    end else if (lpm_alloc_split_we) begin
      split_q <= lpm_alloc_split_target;
    end
  end

  assign alloc_lpm_split = split_q;
  assign alloc_lpm_l3_free_map = l3_free_q;

  // an evacuation takes its buckets on the far side of the target, outside the rows that change family
  assign pick_split = pick_target_q ? target_q : split_q;

  // the picks are valid once the pipes have run on the current maps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ipv6_q        <= 1'b0;
      target_q      <= L3_SPLIT_RESET;
      pick_target_q <= 1'b0;
    end else if ((lpm_alloc_ipv6 != ipv6_q) || (lpm_alloc_split_target != target_q) ||
                 (lpm_alloc_pick_target != pick_target_q)) begin
      ipv6_q        <= lpm_alloc_ipv6;
      target_q      <= lpm_alloc_split_target;
      pick_target_q <= lpm_alloc_pick_target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_q <= '0;
    end else if (map_event || lpm_alloc_split_we || (lpm_alloc_ipv6 != ipv6_q) ||
                 (lpm_alloc_split_target != target_q) || (lpm_alloc_pick_target != pick_target_q)) begin
      stable_q <= '0;
    end else if (stable_q != STABLE_W'(SETTLE_CYCLES)) begin
      stable_q <= stable_q + 1'b1;
    end
  end

  assign alloc_lpm_ready = (stable_q == STABLE_W'(SETTLE_CYCLES));

  // private rows and buckets of the open transaction
  assign alloc_lpm_l3_private = l3_taken_q[lpm_alloc_l3_probe_bkt[0]][lpm_alloc_l3_probe_bkt[L3_BKT_W-1:1]];

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_private
    assign alloc_lpm_l2_private[b] = l2_taken_q[b][lpm_alloc_l2_probe_row[b]];
  end

  // l2 pick, group summary then row
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_pick
    always_ff @(posedge clk) begin
      for (int g = 0; g < L2_GROUPS; g++) begin
        l2_group_any_s1[b][g] <= |l2_free_q[b][g*L2_GROUP_W+:L2_GROUP_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l2_group_found_s2[b] <= 1'b0;
        l2_group_s2[b]       <= '0;
      end else begin
        l2_group_found_s2[b] <= |l2_group_any_s1[b];
        l2_group_s2[b]       <= '0;
        for (int g = L2_GROUPS - 1; g >= 0; g--) begin
          if (l2_group_any_s1[b][g]) begin
            l2_group_s2[b] <= L2_GROUP_IDX_W'(g);
          end
        end
      end
    end

    logic [    L2_GROUP_W-1:0] bits_c2;
    logic [      L2_ROW_W-1:0] row_c2;
    logic [L2_GROUP_IDX_W+2:0] group_count_s1[L2_GROUPS];
    logic [        L2_ROW_W:0] count_c1;

    assign bits_c2 = l2_free_q[b][l2_group_s2[b]*L2_GROUP_W+:L2_GROUP_W];

    always_comb begin
      row_c2 = '0;
      for (int k = L2_GROUP_W - 1; k >= 0; k--) begin
        if (bits_c2[k]) begin
          row_c2 = {l2_group_s2[b], L2_BIT_IDX_W'(k)};
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l2_pick_found_s3[b] <= 1'b0;
        l2_pick_row_s3[b]   <= '0;
      end else begin
        l2_pick_found_s3[b] <= l2_group_found_s2[b] && (|bits_c2);
        l2_pick_row_s3[b]   <= row_c2;
      end
    end

    // free rows of the bank, counted per group and then summed
    always_ff @(posedge clk) begin
      for (int g = 0; g < L2_GROUPS; g++) begin
        group_count_s1[g] <= $countones(l2_free_q[b][g*L2_GROUP_W+:L2_GROUP_W]);
      end
    end

    always_comb begin
      count_c1 = '0;
      for (int g = 0; g < L2_GROUPS; g++) begin
        count_c1 = count_c1 + (L2_ROW_W + 1)'(group_count_s1[g]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l2_count_s2[b] <= '0;
      end else begin
        l2_count_s2[b] <= count_c1;
      end
    end

    assign alloc_lpm_l2_count[b] = l2_count_s2[b];
    assign alloc_lpm_l2_free[b]  = l2_pick_found_s3[b];
    assign alloc_lpm_l2_row[b]   = l2_pick_row_s3[b];
  end

  // l3 group summary
  // ipv4 buckets lie below the split in either half, ipv6 buckets at or above it in both halves
  assign range_lo = (target_q < split_q) ? target_q : split_q;
  assign range_hi = (target_q < split_q) ? split_q : target_q;

  // row compares split into a group part and a bit part
  always_comb begin
    for (int g = 0; g < L3_GROUPS; g++) begin
      group_below[g] = (L3_GROUP_IDX_W'(g) < pick_split[L3_ROW_W-1:L3_BIT_IDX_W]);
      group_at_split[g] = (L3_GROUP_IDX_W'(g) == pick_split[L3_ROW_W-1:L3_BIT_IDX_W]);
      group_above_lo[g] = (L3_GROUP_IDX_W'(g) > range_lo[L3_ROW_W-1:L3_BIT_IDX_W]);
      group_at_lo[g] = (L3_GROUP_IDX_W'(g) == range_lo[L3_ROW_W-1:L3_BIT_IDX_W]);
      group_below_hi[g] = (L3_GROUP_IDX_W'(g) < range_hi[L3_ROW_W-1:L3_BIT_IDX_W]);
      group_at_hi[g] = (L3_GROUP_IDX_W'(g) == range_hi[L3_ROW_W-1:L3_BIT_IDX_W]);
    end
    for (int k = 0; k < L3_GROUP_W; k++) begin
      bit_below_split[k] = (L3_BIT_IDX_W'(k) < pick_split[L3_BIT_IDX_W-1:0]);
      bit_from_lo[k] = (L3_BIT_IDX_W'(k) >= range_lo[L3_BIT_IDX_W-1:0]);
      bit_below_hi[k] = (L3_BIT_IDX_W'(k) < range_hi[L3_BIT_IDX_W-1:0]);
    end
  end

  for (genvar g = 0; g < L3_GROUPS; g++) begin : g_l3_group
    always_comb begin
      l3_group_any_c0[g]   = 1'b0;
      l3_group_range_c0[g] = 1'b1;
      for (int k = 0; k < L3_GROUP_W; k++) begin
        logic below;
        logic in_range;
        logic both_free;
        below = group_below[g] || (group_at_split[g] && bit_below_split[k]);
        in_range = (group_above_lo[g] || (group_at_lo[g] && bit_from_lo[k])) &&
            (group_below_hi[g] || (group_at_hi[g] && bit_below_hi[k]));
        both_free = l3_free_q[0][g*L3_GROUP_W+k] && l3_free_q[1][g*L3_GROUP_W+k];
        if (ipv6_q ? (!below && both_free) :
            (below && (l3_free_q[0][g*L3_GROUP_W+k] || l3_free_q[1][g*L3_GROUP_W+k]))) begin
          l3_group_any_c0[g] = 1'b1;
        end
        if (in_range && !both_free) begin
          l3_group_range_c0[g] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    l3_group_any_s1   <= l3_group_any_c0;
    l3_group_range_s1 <= l3_group_range_c0;
  end

  // l3 group pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_group_found_s2 <= 1'b0;
      l3_group_s2       <= '0;
      l3_top_group_s2   <= '0;
      l3_range_ok_s2    <= 1'b0;
    end else begin
      l3_group_found_s2 <= |l3_group_any_s1;
      l3_range_ok_s2    <= &l3_group_range_s1;
      l3_group_s2       <= '0;
      l3_top_group_s2   <= '0;
      for (int g = L3_GROUPS - 1; g >= 0; g--) begin
        if (l3_group_any_s1[g]) begin
          l3_group_s2 <= L3_GROUP_IDX_W'(g);
        end
      end
      for (int g = 0; g < L3_GROUPS; g++) begin
        if (l3_group_any_s1[g]) begin
          l3_top_group_s2 <= L3_GROUP_IDX_W'(g);
        end
      end
    end
  end

  // l3 bits of the picked group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_group_found_s3 <= 1'b0;
      l3_group_s3       <= '0;
      l3_range_ok_s3    <= 1'b0;
      l3_group_bits_s3  <= '0;
      l3_top_group_s3   <= '0;
      l3_top_bits_s3    <= '0;
    end else begin
      l3_group_found_s3   <= l3_group_found_s2;
      l3_group_s3         <= l3_group_s2;
      l3_range_ok_s3      <= l3_range_ok_s2;
      l3_group_bits_s3[0] <= l3_free_q[0][l3_group_s2*L3_GROUP_W+:L3_GROUP_W];
      l3_group_bits_s3[1] <= l3_free_q[1][l3_group_s2*L3_GROUP_W+:L3_GROUP_W];
      l3_top_group_s3     <= l3_top_group_s2;
      l3_top_bits_s3[0]   <= l3_free_q[0][l3_top_group_s2*L3_GROUP_W+:L3_GROUP_W];
      l3_top_bits_s3[1]   <= l3_free_q[1][l3_top_group_s2*L3_GROUP_W+:L3_GROUP_W];
    end
  end

  // l3 bucket pick, lowest row then half 0
  always_comb begin
    logic group_below_split;
    logic group_split;
    group_below_split = (l3_group_s3 < pick_split[L3_ROW_W-1:L3_BIT_IDX_W]);
    group_split = (l3_group_s3 == pick_split[L3_ROW_W-1:L3_BIT_IDX_W]);
    l3_pick_found_c3 = 1'b0;
    l3_pick_bkt_c3 = '0;
    for (int k = L3_GROUP_W - 1; k >= 0; k--) begin
      logic below;
      below = group_below_split || (group_split && bit_below_split[k]);
      if (l3_group_found_s3) begin
        if (ipv6_q) begin
          if (!below && l3_group_bits_s3[0][k] && l3_group_bits_s3[1][k]) begin
            l3_pick_found_c3 = 1'b1;
            l3_pick_bkt_c3   = {l3_group_s3, L3_BIT_IDX_W'(k), 1'b0};
          end
        end else if (below && (l3_group_bits_s3[0][k] || l3_group_bits_s3[1][k])) begin
          l3_pick_found_c3 = 1'b1;
          l3_pick_bkt_c3   = {l3_group_s3, L3_BIT_IDX_W'(k), !l3_group_bits_s3[0][k]};
        end
      end
    end
  end

  // a second bucket is picked from the top, highest row then half 1, so the two picks differ whenever two
  // buckets are free
  always_comb begin
    logic group_below_split;
    logic group_split;
    group_below_split = (l3_top_group_s3 < pick_split[L3_ROW_W-1:L3_BIT_IDX_W]);
    group_split = (l3_top_group_s3 == pick_split[L3_ROW_W-1:L3_BIT_IDX_W]);
    l3_top_found_c3 = 1'b0;
    l3_top_bkt_c3 = '0;
    for (int k = 0; k < L3_GROUP_W; k++) begin
      logic below;
      below = group_below_split || (group_split && bit_below_split[k]);
      if (l3_group_found_s3) begin
        if (ipv6_q) begin
          if (!below && l3_top_bits_s3[0][k] && l3_top_bits_s3[1][k]) begin
            l3_top_found_c3 = 1'b1;
            l3_top_bkt_c3   = {l3_top_group_s3, L3_BIT_IDX_W'(k), 1'b0};
          end
        end else if (below && (l3_top_bits_s3[0][k] || l3_top_bits_s3[1][k])) begin
          l3_top_found_c3 = 1'b1;
          l3_top_bkt_c3   = {l3_top_group_s3, L3_BIT_IDX_W'(k), l3_top_bits_s3[1][k]};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_top_found_s4 <= 1'b0;
      l3_top_bkt_s4   <= '0;
    end else begin
      l3_top_found_s4 <= l3_top_found_c3;
      l3_top_bkt_s4   <= l3_top_bkt_c3;
    end
  end

  assign alloc_lpm_l3_free_top = l3_top_found_s4;
  assign alloc_lpm_l3_bkt_top  = l3_top_bkt_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l3_pick_found_s4 <= 1'b0;
      l3_pick_bkt_s4   <= '0;
      l3_range_ok_s4   <= 1'b0;
    end else begin
      l3_pick_found_s4 <= l3_pick_found_c3;
      l3_pick_bkt_s4   <= l3_pick_bkt_c3;
      l3_range_ok_s4   <= l3_range_ok_s3;
    end
  end

  assign alloc_lpm_l3_free  = l3_pick_found_s4;
  assign alloc_lpm_l3_bkt   = l3_pick_bkt_s4;
  assign alloc_lpm_split_ok = l3_range_ok_s4;

endmodule
