module kc_upd_lpm_image
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input kc_upd_lpm_plan_e                        lpm_image_kind,
    input kc_upd_lpm_cmd_t                         lpm_image_cmd,
    input logic                                    lpm_image_parity,
    input kc_lpm_l1_ver_t                          lpm_image_version,
    input logic                                    lpm_image_empty_bucket,
    input logic                                    lpm_image_own_root,
    input logic                                    lpm_image_route_removed,
    input logic               [      L3_BKT_W-1:0] lpm_image_kept_bkt,
    input logic               [ L2_BANK_IDX_W-1:0] lpm_image_anchor_bank,
    input logic               [L2_PIVOT_IDX_W-1:0] lpm_image_anchor_slot,
    // the row counts were used by the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_upd_lpm_pivots_t                      walk_image_pivots,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                                                    split_image_found,
    input logic             [LPM_KEY_LEN_W-1:0]                    split_image_len,
    input kc_lpm_full_key_t                                        split_image_key,
    input logic             [   SPLIT_KEYS-1:0]                    split_image_live,
    input kc_lpm_full_key_t [   SPLIT_KEYS-1:0]                    split_image_keys,
    input logic             [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] split_image_lens,
    input logic             [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] split_image_nexthops,

    input kc_lpm_l2_row_t port_image_l2_rdata[L2_BANKS],

    input logic [L2_BANKS-1:0] alloc_image_l2_free,
    input logic [L2_ROW_W-1:0] alloc_image_l2_row    [L2_BANKS],
    input logic [  L2_ROW_W:0] alloc_image_l2_count  [L2_BANKS],
    input logic [L2_BANKS-1:0] alloc_image_l2_private,
    input logic [L3_BKT_W-1:0] alloc_image_l3_bkt,

    output logic                               image_lpm_place,
    output logic                               image_lpm_place_found,
    output kc_lpm_l2_row_t                     image_lpm_rows        [L2_BANKS],
    output logic           [     L2_BANKS-1:0] image_lpm_row_we,
    output logic           [     L2_BANKS-1:0] image_lpm_row_take,
    output logic           [     L2_BANKS-1:0] image_lpm_row_release,
    output logic           [     L2_BANKS-1:0] image_lpm_row_short,
    output logic           [     L2_ROW_W-1:0] image_lpm_row_target  [L2_BANKS],
    output logic           [     L2_BANKS-1:0] image_lpm_drop,
    output logic                               image_lpm_next_valid,
    output logic           [LPM_KEY_LEN_W-1:0] image_lpm_next_len,
    output logic           [    NEXTHOP_W-1:0] image_lpm_next_nexthop
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);

  kc_upd_lpm_plan_e                        plan_kind_q;
  // the prefix length is used through the key length, the default of the version stays
  /* verilator lint_off UNUSEDSIGNAL */
  kc_upd_lpm_cmd_t                         cmd_q;
  kc_lpm_full_key_t                        cmd_key;
  logic                                    parity;
  kc_lpm_l1_ver_t                          version;
  kc_upd_lpm_pivots_t                      pivots;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    empty_bucket;
  logic                                    own_root;
  logic                                    route_added;
  logic                                    route_removed;
  logic               [      L2_BANKS-1:0] bank_room;
  logic               [      L2_BANKS-1:0] owned;
  logic                                    grow_found;
  logic               [ L2_BANK_IDX_W-1:0] grow_bank;
  logic                                    slot_found;
  logic               [ L2_BANK_IDX_W-1:0] slot_bank;
  logic                                    place;
  logic                                    place_found;
  logic                                    place_grow;
  logic               [ L2_BANK_IDX_W-1:0] place_bank;
  logic               [L2_PIVOT_IDX_W-1:0] place_slot;
  kc_lpm_pivot_t                           new_pivot;
  kc_lpm_l2_row_t                          rows_old         [L2_BANKS];
  kc_lpm_l2_row_t                          rows_new         [L2_BANKS];
  logic               [      L2_BANKS-1:0] touched;
  logic               [      L2_BANKS-1:0] drop;
  logic               [      L2_BANKS-1:0] grow;
  logic               [      L2_BANKS-1:0] row_we;
  logic               [      L2_BANKS-1:0] row_take;
  logic               [      L2_BANKS-1:0] row_release;
  logic               [      L2_BANKS-1:0] row_short;
  logic               [      L2_ROW_W-1:0] row_target       [L2_BANKS];
  logic                                    next_found;
  logic               [ LPM_KEY_LEN_W-1:0] next_len;
  logic               [     NEXTHOP_W-1:0] next_nexthop;
  logic                                    node_def_found;
  logic               [ LPM_KEY_LEN_W-1:0] node_def_len;
  logic               [     NEXTHOP_W-1:0] node_def_nexthop;
  logic               [      L3_BKT_W-1:0] kept_bkt;

  assign plan_kind_q = lpm_image_kind;
  assign cmd_q = lpm_image_cmd;
  assign cmd_key = {cmd_q.vrf, cmd_q.addr};
  assign parity = lpm_image_parity;
  assign version = lpm_image_version;
  assign pivots = walk_image_pivots;
  assign empty_bucket = lpm_image_empty_bucket;
  assign own_root = lpm_image_own_root;
  assign route_added = cmd_q.insert;
  assign route_removed = lpm_image_route_removed;
  assign kept_bkt = lpm_image_kept_bkt;

  // new rows go to the bank with the most free rows, and inserts keep the reserve in every bank
  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      bank_room[b] = (alloc_image_l2_count[b] > (L2_ROW_W + 1)'(L2_RESERVE));
      owned[b] = (plan_kind_q != PLAN_TOP) && version.row_valid[b];
    end
  end

  always_comb begin
    grow_found = 1'b0;
    grow_bank  = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (!owned[b] && bank_room[b] &&
          (!grow_found || (alloc_image_l2_count[b] > alloc_image_l2_count[grow_bank]))) begin
        grow_found = 1'b1;
        grow_bank  = L2_BANK_IDX_W'(b);
      end
    end
  end

  always_comb begin
    slot_found = 1'b0;
    slot_bank  = '0;
    for (int b = L2_BANKS - 1; b >= 0; b--) begin
      if (owned[b] && pivots.row_free[b]) begin
        slot_found = 1'b1;
        slot_bank  = L2_BANK_IDX_W'(b);
      end
    end
  end

  // placement of a new pivot: the split pivot's row, the lowest row with room, else one more row
  always_comb begin
    place = (plan_kind_q == PLAN_TOP) || (plan_kind_q == PLAN_ROOT) ||
        ((plan_kind_q == PLAN_SPLIT) && split_image_found);
    place_found = 1'b1;
    place_grow = 1'b0;
    place_bank = slot_bank;
    place_slot = pivots.free_slot[slot_bank];
    if ((plan_kind_q == PLAN_SPLIT) && owned[pivots.hit_bank] && pivots.row_free[pivots.hit_bank]) begin
      place_bank = pivots.hit_bank;
      place_slot = pivots.free_slot[pivots.hit_bank];
    end else if (!slot_found) begin
      place_found = grow_found;
      place_grow  = 1'b1;
      place_bank  = grow_bank;
      place_slot  = '0;
    end
  end

  // longest live route of the bucket that covers the command route and is shorter
  always_comb begin
    next_found   = 1'b0;
    next_len     = '0;
    next_nexthop = '0;
    for (int r = 0; r < L3_SLOTS; r++) begin
      if (split_image_live[r] && (split_image_lens[r] < cmd_q.key_len) &&
          (((split_image_keys[r] ^ cmd_key) & key_mask(
              split_image_lens[r]
          )) == '0) && (!next_found || (split_image_lens[r] > next_len))) begin
        next_found   = 1'b1;
        next_len     = split_image_lens[r];
        next_nexthop = split_image_nexthops[r];
      end
    end
    if (!next_found && pivots.pivot.def_valid) begin
      next_found   = 1'b1;
      next_len     = pivots.pivot.def_len;
      next_nexthop = pivots.pivot.def_nexthop;
    end
  end

  // default of the split node: the longest of the routes above it, else the split pivot's
  always_comb begin
    node_def_found   = pivots.pivot.def_valid;
    node_def_len     = pivots.pivot.def_len;
    node_def_nexthop = pivots.pivot.def_nexthop;
    for (int r = 0; r < SPLIT_KEYS; r++) begin
      if (split_image_live[r] && (split_image_lens[r] < split_image_len) &&
          (((split_image_keys[r] ^ split_image_key) & key_mask(
              split_image_lens[r]
          )) == '0) && (!node_def_found || (split_image_lens[r] > node_def_len))) begin
        node_def_found   = 1'b1;
        node_def_len     = split_image_lens[r];
        node_def_nexthop = split_image_nexthops[r];
      end
    end
  end

  always_comb begin
    new_pivot = '0;
    new_pivot.valid = 1'b1;
    new_pivot.bkt_valid = 1'b1;
    new_pivot.bkt = alloc_image_l3_bkt;
    if (plan_kind_q == PLAN_SPLIT) begin
      new_pivot.len         = split_image_len;
      new_pivot.key         = split_image_key;
      new_pivot.def_valid   = node_def_found;
      new_pivot.def_len     = node_def_found ? node_def_len : '0;
      new_pivot.def_nexthop = node_def_found ? node_def_nexthop : '0;
    end else begin
      new_pivot.len = VrfKeyLen;
      new_pivot.key = cmd_key & key_mask(VrfKeyLen);
    end
  end

  // entry image: structural change, then the defaults of the command route
  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      rows_old[b] = owned[b] ? port_image_l2_rdata[b] : '0;
      rows_new[b] = rows_old[b];
      touched[b]  = 1'b0;
    end

    unique case (plan_kind_q)
      PLAN_BUCKET: begin
        rows_new[pivots.hit_bank][pivots.hit_slot].bkt_valid = 1'b1;
        rows_new[pivots.hit_bank][pivots.hit_slot].bkt = alloc_image_l3_bkt;
      end
      PLAN_SPLIT: begin
        rows_new[pivots.hit_bank][pivots.hit_slot].bkt = kept_bkt;
      end
      PLAN_MERGE: begin
        rows_new[pivots.hit_bank][pivots.hit_slot] = '0;
        rows_new[lpm_image_anchor_bank][lpm_image_anchor_slot].bkt = kept_bkt;
      end
      PLAN_SLOT: begin
        if (empty_bucket && own_root) begin
          rows_new[pivots.hit_bank][pivots.hit_slot].bkt_valid = 1'b0;
          rows_new[pivots.hit_bank][pivots.hit_slot].bkt = '0;
        end else if (empty_bucket) begin
          rows_new[pivots.hit_bank][pivots.hit_slot] = '0;
        end
      end
      default: ;
    endcase
    if (place) begin
      rows_new[place_bank][place_slot] = new_pivot;
    end

    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        kc_lpm_pivot_t pivot;
        logic covered;
        pivot = rows_new[b][p];
        covered = pivot.valid && (pivot.len > cmd_q.key_len) &&
            (((pivot.key ^ cmd_key) & key_mask(cmd_q.key_len)) == '0);
        if (route_added && covered && (!pivot.def_valid || (pivot.def_len <= cmd_q.key_len))) begin
          pivot.def_valid   = 1'b1;
          pivot.def_len     = cmd_q.key_len;
          pivot.def_nexthop = cmd_q.nexthop;
        end
        if (route_removed && covered && pivot.def_valid && (pivot.def_len == cmd_q.key_len)) begin
          pivot.def_valid   = next_found;
          pivot.def_len     = next_found ? next_len : '0;
          pivot.def_nexthop = next_found ? next_nexthop : '0;
        end
        rows_new[b][p] = pivot;
        if (rows_new[b][p] != rows_old[b][p]) begin
          touched[b] = 1'b1;
        end
      end
    end
  end

  // rows: copied when committed, rewritten in place when taken by the open transaction, dropped when empty
  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      logic any;
      any = 1'b0;
      for (int p = 0; p < L2_PIVOTS; p++) begin
        any = any || rows_new[b][p].valid;
      end
      grow[b] = place && place_grow && place_found && (place_bank == L2_BANK_IDX_W'(b));
      drop[b] = owned[b] && touched[b] && !any;
      row_we[b] = (touched[b] || grow[b]) && !drop[b];
      row_take[b] = row_we[b] && (grow[b] || !alloc_image_l2_private[b]);
      row_release[b] = owned[b] && (drop[b] || (row_we[b] && !alloc_image_l2_private[b]));
      row_short[b] = row_take[b] && ((cmd_q.insert || (plan_kind_q == PLAN_MERGE)) ? !bank_room[b] :
          !alloc_image_l2_free[b]);
      row_target[b] = row_take[b] ? alloc_image_l2_row[b] : version.row[b];
    end
  end
  assign image_lpm_place        = place;
  assign image_lpm_place_found  = place_found;
  assign image_lpm_rows         = rows_new;
  assign image_lpm_row_we       = row_we;
  assign image_lpm_row_take     = row_take;
  assign image_lpm_row_release  = row_release;
  assign image_lpm_row_short    = row_short;
  assign image_lpm_row_target   = row_target;
  assign image_lpm_drop         = drop;
  assign image_lpm_next_valid   = next_found;
  assign image_lpm_next_len     = next_len;
  assign image_lpm_next_nexthop = next_nexthop;

endmodule
