module kc_upd_lpm_walk
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the next hop and the command kind are not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_upd_lpm_cmd_t lpm_walk_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            lpm_walk_parity,

    input logic           [L2_BANKS-1:0]                lpm_walk_row_valid,
    input kc_lpm_l2_row_t                               lpm_walk_l2_rows    [L2_BANKS],
    input logic           [L2_BANKS-1:0][L2_PIVOTS-1:0] lpm_walk_l2_err,
    input logic                                         lpm_walk_pivot_start,

    output logic               walk_lpm_pivot_valid,
    output kc_upd_lpm_pivots_t walk_lpm_pivots,

    input kc_lpm_l3_row_t                               lpm_walk_l3_rows     [L3_HALVES],
    input logic           [L3_HALVES-1:0][L3_SLOTS-1:0] lpm_walk_l3_err,
    input logic                                         lpm_walk_half,
    input logic                                         lpm_walk_bucket_start,

    output logic               walk_lpm_bucket_valid,
    output kc_upd_lpm_bucket_t walk_lpm_bucket
);

  localparam int FAN = 8;
  localparam int GROUPS = L1_PIVOTS / FAN;

  typedef struct packed {
    logic                      found;
    logic [LPM_KEY_LEN_W-1:0]  len;
    logic [L1_PIVOT_IDX_W-1:0] idx;
  } pivot_pick_t;

  kc_lpm_full_key_t                                     cmd_key;

  logic             [L1_PIVOTS-1:0]                     pivot_cover_c0;
  logic             [L1_PIVOTS-1:0]                     pivot_cover_s1;
  logic             [ L2_BANKS-1:0][     L2_PIVOTS-1:0] pivot_free_s1;
  logic                                                 pivot_err_s1;
  pivot_pick_t                                          pivot_pick_s2    [GROUPS];
  logic             [ L2_BANKS-1:0]                     row_free_s2;
  logic             [ L2_BANKS-1:0][L2_PIVOT_IDX_W-1:0] free_slot_s2;
  logic                                                 pivot_err_s2;
  logic             [ L2_BANKS-1:0][  L2_PIVOT_IDX_W:0] row_pivots_s2;
  logic             [          2:0]                     pivot_valid_q;

  logic             [ L3_SLOTS-1:0]                     slot_hit_c0;
  logic             [ L3_SLOTS-1:0]                     slot_free_c0;
  logic             [ L3_SLOTS-1:0]                     slot_pending_c0;
  logic             [ L3_SLOTS-1:0]                     slot_hit_s1;
  logic             [ L3_SLOTS-1:0]                     slot_seen_c0;
  logic             [ L3_SLOTS-1:0]                     slot_seen_s1;
  logic             [ L3_SLOTS-1:0]                     slot_free_s1;
  logic             [ L3_SLOTS-1:0]                     slot_add_s1;
  logic                                                 bucket_logged_s1;
  logic                                                 bucket_err_s1;
  kc_lpm_route_t    [ L3_SLOTS-1:0]                     slot_route_s1;
  logic             [          1:0]                     bucket_valid_q;

  assign cmd_key = {lpm_walk_cmd.vrf, lpm_walk_cmd.addr};

  // pivot compare over every row of the entry version
  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        kc_lpm_pivot_t pivot;
        /* verilator lint_on UNUSEDSIGNAL */
        pivot = lpm_walk_l2_rows[b][p];
        pivot_cover_c0[b*L2_PIVOTS+p] = lpm_walk_row_valid[b] && pivot.valid &&
            (pivot.len <= lpm_walk_cmd.key_len) &&
            (((pivot.key ^ cmd_key) & key_mask(pivot.len)) == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_walk_pivot_start) begin
      pivot_cover_s1 <= pivot_cover_c0;
      pivot_err_s1   <= 1'b0;
      for (int b = 0; b < L2_BANKS; b++) begin
        for (int p = 0; p < L2_PIVOTS; p++) begin
          pivot_free_s1[b][p] <= lpm_walk_row_valid[b] && !lpm_walk_l2_rows[b][p].valid &&
              !lpm_walk_l2_err[b][p];
        end
        if (lpm_walk_row_valid[b] && (lpm_walk_l2_err[b] != '0)) begin
          pivot_err_s1 <= 1'b1;
        end
      end
    end
  end

  // longest pivot of each group of eight, lowest free slot of each row
  always_ff @(posedge clk) begin
    if (pivot_valid_q[0]) begin
      for (int g = 0; g < GROUPS; g++) begin
        pivot_pick_t best;
        best = '0;
        for (int k = 0; k < FAN; k++) begin
          logic [LPM_KEY_LEN_W-1:0] len;
          len = lpm_walk_l2_rows[(g*FAN+k)/L2_PIVOTS][(g*FAN+k)%L2_PIVOTS].len;
          if (pivot_cover_s1[g*FAN+k] && (!best.found || (len > best.len))) begin
            best.found = 1'b1;
            best.len   = len;
            best.idx   = L1_PIVOT_IDX_W'(g * FAN + k);
          end
        end
        pivot_pick_s2[g] <= best;
      end
      for (int b = 0; b < L2_BANKS; b++) begin
        row_pivots_s2[b] <= lpm_walk_row_valid[b] ? (L2_PIVOT_IDX_W + 1)'(L2_PIVOTS - $countones(
            pivot_free_s1[b]
        )) : '0;
        row_free_s2[b] <= |pivot_free_s1[b];
        free_slot_s2[b] <= '0;
        for (int p = L2_PIVOTS - 1; p >= 0; p--) begin
          if (pivot_free_s1[b][p]) begin
            free_slot_s2[b] <= L2_PIVOT_IDX_W'(p);
          end
        end
      end
      pivot_err_s2 <= pivot_err_s1;
    end
  end

  // final pick and the pivot it names
  always_ff @(posedge clk) begin
    if (pivot_valid_q[1]) begin
      pivot_pick_t best;
      best = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (pivot_pick_s2[g].found && (!best.found || (pivot_pick_s2[g].len > best.len))) begin
          best = pivot_pick_s2[g];
        end
      end
      walk_lpm_pivots.hit <= best.found;
      walk_lpm_pivots.hit_bank <= best.idx[L1_PIVOT_IDX_W-1-:L2_BANK_IDX_W];
      walk_lpm_pivots.hit_slot <= best.idx[L2_PIVOT_IDX_W-1:0];
      walk_lpm_pivots.pivot <=
          lpm_walk_l2_rows[best.idx[L1_PIVOT_IDX_W-1-:L2_BANK_IDX_W]][best.idx[L2_PIVOT_IDX_W-1:0]];
      walk_lpm_pivots.row_free <= row_free_s2;
      walk_lpm_pivots.row_pivots <= row_pivots_s2;
      walk_lpm_pivots.pivot_count <= (L1_PIVOT_IDX_W + 1)'(row_pivots_s2[0]) +
          (L1_PIVOT_IDX_W + 1)'(row_pivots_s2[1]) + (L1_PIVOT_IDX_W + 1)'(row_pivots_s2[2]) +
          (L1_PIVOT_IDX_W + 1)'(row_pivots_s2[3]);
      walk_lpm_pivots.free_slot <= free_slot_s2;
      walk_lpm_pivots.err <= pivot_err_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_valid_q <= '0;
    end else begin
      pivot_valid_q <= {pivot_valid_q[1:0], lpm_walk_pivot_start};
    end
  end

  assign walk_lpm_pivot_valid = pivot_valid_q[2];

  // bucket compare
  // an ipv6 route keeps the upper address word in half 0 and the lower in half 1
  always_comb begin
    for (int s = 0; s < L3_SLOTS; s++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      kc_lpm_route_t hi;
      kc_lpm_route_t lo;
      /* verilator lint_on UNUSEDSIGNAL */
      hi = lpm_walk_cmd.ipv6 ? lpm_walk_l3_rows[0][s] : lpm_walk_l3_rows[lpm_walk_half][s];
      lo = lpm_walk_l3_rows[1][s];
      slot_hit_c0[s] = entry_visible(hi.state, hi.tag, lpm_walk_parity) &&
          (hi.len == LPM_KEY_LEN_W'(lpm_walk_cmd.len)) &&
          (hi.addr == lpm_walk_cmd.addr[LPM_ADDR_W-1-:L3_PART_W]) &&
          (!lpm_walk_cmd.ipv6 || (lo.addr == lpm_walk_cmd.addr[L3_PART_W-1:0]));
      slot_seen_c0[s] = entry_visible(hi.state, hi.tag, lpm_walk_parity);
      slot_seen_c0[s] = entry_visible(hi.state, hi.tag, lpm_walk_parity);
      slot_free_c0[s] = (hi.state == ST_EMPTY) && (!lpm_walk_cmd.ipv6 || (lo.state == ST_EMPTY));
      slot_pending_c0[s] = (hi.state == ST_PEND_ADD) || (hi.state == ST_PEND_DEL) ||
          (lpm_walk_cmd.ipv6 && ((lo.state == ST_PEND_ADD) || (lo.state == ST_PEND_DEL)));
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_walk_bucket_start) begin
      slot_hit_s1 <= slot_hit_c0;
      slot_seen_s1 <= slot_seen_c0;
      slot_free_s1 <= slot_free_c0;
      bucket_logged_s1 <= |slot_pending_c0;
      bucket_err_s1 <= lpm_walk_cmd.ipv6 ? (|lpm_walk_l3_err) : (|lpm_walk_l3_err[lpm_walk_half]);
      for (int s = 0; s < L3_SLOTS; s++) begin
        slot_route_s1[s] <= lpm_walk_cmd.ipv6 ? lpm_walk_l3_rows[0][s] :
            lpm_walk_l3_rows[lpm_walk_half][s];
        slot_add_s1[s] <= (lpm_walk_cmd.ipv6 ? lpm_walk_l3_rows[0][s].state :
                           lpm_walk_l3_rows[lpm_walk_half][s].state) == ST_PEND_ADD;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_valid_q[0]) begin
      walk_lpm_bucket.hit         <= |slot_hit_s1;
      walk_lpm_bucket.free        <= |slot_free_s1;
      walk_lpm_bucket.logged      <= bucket_logged_s1;
      walk_lpm_bucket.last        <= ($countones(slot_seen_s1) == 1);
      walk_lpm_bucket.err         <= bucket_err_s1;
      walk_lpm_bucket.hit_slot    <= '0;
      walk_lpm_bucket.hit_pending <= 1'b0;
      walk_lpm_bucket.hit_nexthop <= '0;
      walk_lpm_bucket.free_slot   <= '0;
      for (int s = L3_SLOTS - 1; s >= 0; s--) begin
        if (slot_hit_s1[s]) begin
          walk_lpm_bucket.hit_slot    <= L3_SLOT_IDX_W'(s);
          walk_lpm_bucket.hit_pending <= slot_add_s1[s];
          walk_lpm_bucket.hit_nexthop <= slot_route_s1[s].nexthop;
        end
        if (slot_free_s1[s]) begin
          walk_lpm_bucket.free_slot <= L3_SLOT_IDX_W'(s);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_valid_q <= '0;
    end else begin
      bucket_valid_q <= {bucket_valid_q[0], lpm_walk_bucket_start};
    end
  end

  assign walk_lpm_bucket_valid = bucket_valid_q[1];

endmodule
