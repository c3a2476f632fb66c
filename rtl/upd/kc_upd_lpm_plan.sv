module kc_upd_lpm_plan
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_upd_lpm_state_e                    lpm_plan_state,
    input kc_upd_lpm_plan_e                     lpm_plan_kind,
    input kc_upd_lpm_cmd_t                      lpm_plan_cmd,
    input logic                                 lpm_plan_parity,
    input logic               [LOG_SPACE_W-1:0] ctrl_all_log_space,
    input kc_lpm_l1_entry_t                     lpm_plan_entry,
    input logic               [   L1_IDX_W-1:0] lpm_plan_entry_idx,
    input logic                                 lpm_plan_l1_free,
    input logic               [   L1_IDX_W-1:0] lpm_plan_l1_free_idx,
    input kc_upd_lpm_pivots_t                   walk_plan_pivots,
    input kc_upd_lpm_bucket_t                   walk_plan_bucket,

    input logic                                                      split_plan_found,
    input logic               [LPM_KEY_LEN_W-1:0]                    split_plan_len,
    input kc_lpm_full_key_t                                          split_plan_key,
    input logic               [   SPLIT_KEYS-1:0]                    split_plan_under,
    input logic               [   SPLIT_KEYS-1:0]                    split_plan_live,
    input kc_lpm_full_key_t   [   SPLIT_KEYS-1:0]                    split_plan_keys,
    input logic               [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] split_plan_lens,
    input logic               [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] split_plan_nexthops,
    input kc_upd_lpm_anchor_t                                        lpm_plan_anchor,

    input kc_lpm_l2_row_t                     port_plan_l2_rdata [ L2_BANKS],
    input kc_lpm_l3_row_t                     port_plan_l3_rdata [L3_HALVES],
    input kc_lpm_vrf_row_t                    port_plan_vrf_rdata,
    input logic            [VRF_FAMILIES-1:0] port_plan_vrf_rerr,

    input logic [L2_BANKS-1:0] alloc_plan_l2_free,
    input logic [L2_ROW_W-1:0] alloc_plan_l2_row     [L2_BANKS],
    input logic [  L2_ROW_W:0] alloc_plan_l2_count   [L2_BANKS],
    input logic [L2_BANKS-1:0] alloc_plan_l2_private,
    input logic                alloc_plan_l3_free,
    input logic [L3_BKT_W-1:0] alloc_plan_l3_bkt,
    input logic                alloc_plan_l3_free_top,
    input logic [L3_BKT_W-1:0] alloc_plan_l3_bkt_top,
    input logic                alloc_plan_l3_private,

    output kc_rcode_e                       plan_lpm_code,
    output logic                            plan_lpm_fail,
    output logic                            plan_lpm_busy,
    output logic                            plan_lpm_retry,
    output logic                            plan_lpm_esplit,
    output logic                            plan_lpm_next_valid,
    output logic        [LPM_KEY_LEN_W-1:0] plan_lpm_next_len,
    output logic        [    NEXTHOP_W-1:0] plan_lpm_next_nexthop,
    output logic                            plan_lpm_l3_next,
    output logic                            plan_ctrl_log_valid,
    output kc_txn_row_t                     plan_ctrl_log_row,

    output logic                                 plan_all_l1_we,
    output logic             [     L1_IDX_W-1:0] plan_all_l1_idx,
    output kc_lpm_l1_entry_t                     plan_all_l1_entry,
    output logic             [     L2_BANKS-1:0] plan_all_l2_we,
    output logic             [     L2_ROW_W-1:0] plan_all_l2_row         [ L2_BANKS],
    output kc_lpm_l2_row_t                       plan_all_l2_data        [ L2_BANKS],
    output logic                                 plan_all_l2_take,
    output logic             [L2_BANK_IDX_W-1:0] plan_all_l2_take_bank,
    output logic             [     L2_ROW_W-1:0] plan_all_l2_take_row,
    output logic                                 plan_all_l2_release,
    output logic             [L2_BANK_IDX_W-1:0] plan_all_l2_release_bank,
    output logic             [     L2_ROW_W-1:0] plan_all_l2_release_row,
    output logic             [    L3_HALVES-1:0] plan_all_l3_we,
    output logic             [     L3_ROW_W-1:0] plan_all_l3_row,
    output logic             [     L3_SLOTS-1:0] plan_all_l3_mask,
    output kc_lpm_l3_row_t                       plan_all_l3_data        [L3_HALVES],
    output logic                                 plan_all_l3_take,
    output logic             [     L3_BKT_W-1:0] plan_all_l3_take_bkt,
    output logic                                 plan_all_l3_release,
    output logic             [     L3_BKT_W-1:0] plan_all_l3_release_bkt,
    output logic                                 plan_all_vrf_we,
    output kc_lpm_vrf_row_t                      plan_all_vrf_data,
    output logic             [ VRF_FAMILIES-1:0] plan_all_vrf_mask
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);
  localparam int STEPS = L2_BANKS;
  localparam int STEP_W = $clog2(STEPS + 1);

  kc_upd_lpm_state_e state_q;
  kc_upd_lpm_plan_e plan_kind_q;
  kc_upd_lpm_cmd_t cmd_q;
  logic parity;
  kc_lpm_l1_entry_t entry_q;
  kc_lpm_l1_ver_t version;
  // the row counts were used by the walk
  /* verilator lint_off UNUSEDSIGNAL */
  kc_upd_lpm_pivots_t pivots;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_upd_lpm_bucket_t bucket;
  kc_rcode_e plan_code;
  logic plan_fail;
  logic empty_bucket;
  logic own_root;
  logic entry_free;
  logic route_removed;

  logic place;
  logic place_found;
  logic place_short;
  logic next_valid;
  logic [LPM_KEY_LEN_W-1:0] next_len;
  logic [NEXTHOP_W-1:0] next_nexthop;

  // entry image
  logic [SPLIT_KEYS-1:0][NEXTHOP_W-1:0] split_nexthops;
  kc_lpm_l2_row_t rows_new[L2_BANKS];
  logic [L2_BANKS-1:0] drop;
  logic [L2_BANKS-1:0] row_we;
  logic [L2_BANKS-1:0] row_take;
  logic [L2_BANKS-1:0] row_release;
  logic [L2_BANKS-1:0] row_short;
  logic [L2_ROW_W-1:0] row_target[L2_BANKS];
  logic l1_change;
  kc_lpm_l1_ver_t new_version;
  kc_lpm_l1_entry_t new_entry;


  // buckets
  logic need_l1;
  logic need_bucket;
  logic bucket_short;
  logic [L3_BKT_W-1:0] kept_bkt;
  logic kept_copy;
  // a merge is planned only for a found anchor
  /* verilator lint_off UNUSEDSIGNAL */
  kc_upd_lpm_anchor_t anchor;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_lpm_l3_row_t merge_data[L3_HALVES];
  kc_lpm_l3_row_t split_data[2][L3_HALVES];
  logic slot_write;
  logic slot_old_del;
  logic [L3_SLOT_IDX_W-1:0] slot_new;
  logic slot_new_add;
  kc_lpm_route_t route_hi;
  kc_lpm_route_t route_lo;
  kc_lpm_l3_row_t l3_write_data[L3_HALVES];
  logic [L3_SLOTS-1:0] l3_write_mask;
  logic [L3_ROW_W-1:0] l3_write_row;
  logic l3_write_half;
  logic [PLAN_LOG_W-1:0] plan_log_rows;
  logic vrf_open_valid;
  logic [NEXTHOP_W-1:0] vrf_open_nexthop;
  kc_lpm_vrf_def_t vrf_old;
  kc_lpm_vrf_def_t vrf_new;
  logic vrf_logged;
  logic accept;

  // apply registers
  logic ap_l1_we_q;
  logic [L1_IDX_W-1:0] ap_l1_idx_q;
  kc_lpm_l1_entry_t ap_l1_entry_q;
  logic [L2_BANKS-1:0] ap_l2_we_q;
  logic [L2_ROW_W-1:0] ap_l2_row_q[L2_BANKS];
  kc_lpm_l2_row_t ap_l2_data_q[L2_BANKS];
  logic [L2_BANKS-1:0] ap_l2_take_q;
  logic [L2_BANKS-1:0] ap_l2_release_q;
  logic [L2_ROW_W-1:0] ap_l2_old_row_q[L2_BANKS];
  logic [L3_HALVES-1:0] ap_l3_we_q[2];
  logic [L3_ROW_W-1:0] ap_l3_row_q[2];
  logic [L3_SLOTS-1:0] ap_l3_mask_q[2];
  kc_lpm_l3_row_t ap_l3_data_q[2][L3_HALVES];
  logic ap_l3_next_q;
  logic [1:0] ap_l3_take_q;
  logic [L3_BKT_W-1:0] ap_l3_take_bkt_q[2];
  logic [1:0] ap_l3_release_q;
  logic [L3_BKT_W-1:0] ap_l3_release_bkt_q[2];
  logic ap_vrf_we_q;
  kc_lpm_vrf_row_t ap_vrf_data_q;
  logic [VRF_FAMILIES-1:0] ap_vrf_mask_q;
  logic [PLAN_LOG_W-1:0] ap_log_left_q;
  kc_txn_row_t ap_log_row_q[2];
  logic ap_log_next_q;
  logic [STEP_W-1:0] ap_step_q;

  assign state_q = lpm_plan_state;
  assign plan_kind_q = lpm_plan_kind;
  assign cmd_q = lpm_plan_cmd;
  assign parity = lpm_plan_parity;
  assign entry_q = lpm_plan_entry;
  assign version = l1_open_version(entry_q, parity);
  assign pivots = walk_plan_pivots;
  assign bucket = walk_plan_bucket;
  assign anchor = lpm_plan_anchor;

  // new route slots
  always_comb begin
    route_hi         = '0;
    route_hi.state   = ST_PEND_ADD;
    route_hi.tag     = parity;
    route_hi.len     = LPM_KEY_LEN_W'(cmd_q.len);
    route_hi.addr    = cmd_q.addr[LPM_ADDR_W-1-:L3_PART_W];
    route_hi.nexthop = cmd_q.nexthop;
    route_lo         = route_hi;
    route_lo.addr    = cmd_q.addr[L3_PART_W-1:0];
  end

  // a delete that empties its bucket removes the pivot, or only the bucket of the entry's own root
  assign empty_bucket = (plan_kind_q == PLAN_SLOT) && !cmd_q.insert && bucket.hit && bucket.last;
  assign own_root = (pivots.pivot.len == entry_q.len) && (entry_q.len >= VrfKeyLen);
  assign entry_free = empty_bucket && !own_root && (pivots.pivot_count == 1);
  assign route_removed = ((plan_kind_q == PLAN_SLOT) || (plan_kind_q == PLAN_MERGE)) && !cmd_q.insert &&
      bucket.hit;

  // next hops of the captured bucket, an added route last
  always_comb begin
    split_nexthops = split_plan_nexthops;
  end

  // the kept routes of a split stay in the pivot's bucket and merged routes go to the anchor's, rewritten in
  // place when the open transaction took it
  assign kept_copy = !alloc_plan_l3_private;
  assign kept_bkt = !kept_copy ? ((plan_kind_q == PLAN_MERGE) ? anchor.pivot.bkt : pivots.pivot.bkt) :
      (((plan_kind_q == PLAN_SPLIT) && split_plan_found) ? alloc_plan_l3_bkt_top : alloc_plan_l3_bkt);


  // entry image and the rows it takes
  kc_upd_lpm_image u_image (
      .lpm_image_kind         (plan_kind_q),
      .lpm_image_cmd          (cmd_q),
      .lpm_image_parity       (parity),
      .lpm_image_version      (version),
      .lpm_image_empty_bucket (empty_bucket),
      .lpm_image_own_root     (own_root),
      .lpm_image_route_removed(route_removed),
      .lpm_image_kept_bkt     (kept_bkt),
      .lpm_image_anchor_bank  (anchor.bank),
      .lpm_image_anchor_slot  (anchor.slot),
      .walk_image_pivots      (pivots),
      .split_image_found      (split_plan_found),
      .split_image_len        (split_plan_len),
      .split_image_key        (split_plan_key),
      .split_image_live       (split_plan_live),
      .split_image_keys       (split_plan_keys),
      .split_image_lens       (split_plan_lens),
      .split_image_nexthops   (split_nexthops),
      .port_image_l2_rdata    (port_plan_l2_rdata),
      .alloc_image_l2_free    (alloc_plan_l2_free),
      .alloc_image_l2_row     (alloc_plan_l2_row),
      .alloc_image_l2_count   (alloc_plan_l2_count),
      .alloc_image_l2_private (alloc_plan_l2_private),
      .alloc_image_l3_bkt     (alloc_plan_l3_bkt),
      .image_lpm_place        (place),
      .image_lpm_place_found  (place_found),
      .image_lpm_rows         (rows_new),
      .image_lpm_row_we       (row_we),
      .image_lpm_row_take     (row_take),
      .image_lpm_row_release  (row_release),
      .image_lpm_row_short    (row_short),
      .image_lpm_row_target   (row_target),
      .image_lpm_drop         (drop),
      .image_lpm_next_valid   (next_valid),
      .image_lpm_next_len     (next_len),
      .image_lpm_next_nexthop (next_nexthop)
  );

  always_comb begin
    new_version = version;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (drop[b]) begin
        new_version.row_valid[b] = 1'b0;
        new_version.row[b] = '0;
      end else if (row_we[b]) begin
        new_version.row_valid[b] = 1'b1;
        new_version.row[b] = row_target[b];
      end
    end
    if (plan_kind_q == PLAN_TOP) begin
      new_version.def_valid   = 1'b0;
      new_version.def_len     = '0;
      new_version.def_nexthop = '0;
    end
    l1_change = (plan_kind_q == PLAN_TOP) || entry_free || (|row_take) || (|drop);
    new_entry = entry_q;
    if (plan_kind_q == PLAN_TOP) begin
      new_entry       = '0;
      new_entry.state = ST_PEND_ADD;
      new_entry.tag   = parity;
      new_entry.ipv6  = cmd_q.ipv6;
      new_entry.cur   = new_version;
    end else if (entry_free) begin
      if (entry_q.state == ST_PEND_ADD) begin
        new_entry = '0;
      end else begin
        new_entry.state = ST_PEND_DEL;
        new_entry.tag   = parity;
      end
    end else if (entry_q.state == ST_PEND_ADD) begin
      new_entry.cur = new_version;
    end else begin
      new_entry.next_valid = 1'b1;
      new_entry.next_tag   = parity;
      new_entry.nxt        = new_version;
    end
  end

  // merged bucket: the live routes left by the delete, then the anchor's live routes
  always_comb begin
    int fill;
    for (int h = 0; h < L3_HALVES; h++) begin
      merge_data[h] = '0;
    end
    fill = 0;
    for (int r = 0; r < L3_SLOTS; r++) begin
      kc_lpm_route_t route;
      route = '0;
      if (split_plan_live[r] && (fill < L3_SLOTS)) begin
        route.state = ST_VALID;
        route.len = split_plan_lens[r] - VrfKeyLen;
        route.nexthop = split_nexthops[r];
        route.addr = split_plan_keys[r][LPM_ADDR_W-1-:L3_PART_W];
        merge_data[cmd_q.ipv6?1'b0 : kept_bkt[0]][fill] = route;
        route.addr = split_plan_keys[r][L3_PART_W-1:0];
        if (cmd_q.ipv6) begin
          merge_data[1][fill] = route;
        end
        fill++;
      end
    end
    for (int r = 0; r < L3_SLOTS; r++) begin
      kc_lpm_route_t hi;
      kc_lpm_route_t lo;
      hi = cmd_q.ipv6 ? port_plan_l3_rdata[0][r] : port_plan_l3_rdata[anchor.pivot.bkt[0]][r];
      lo = port_plan_l3_rdata[1][r];
      if (entry_visible(hi.state, hi.tag, parity) && (fill < L3_SLOTS)) begin
        hi.state = ST_VALID;
        hi.tag = 1'b0;
        lo.state = ST_VALID;
        lo.tag = 1'b0;
        merge_data[cmd_q.ipv6?1'b0 : kept_bkt[0]][fill] = hi;
        if (cmd_q.ipv6) begin
          merge_data[1][fill] = lo;
        end
        fill++;
      end
    end
  end

  // split buckets, live routes packed from slot 0 as committed routes
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int h = 0; h < L3_HALVES; h++) begin
        split_data[k][h] = '0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      int fill;
      fill = 0;
      for (int r = 0; r < SPLIT_KEYS; r++) begin
        kc_lpm_route_t route;
        route = '0;
        if (split_plan_live[r] && (split_plan_under[r] == (k == 0)) && (fill < L3_SLOTS)) begin
          route.state = ST_VALID;
          route.len = split_plan_lens[r] - VrfKeyLen;
          route.nexthop = split_nexthops[r];
          route.addr = split_plan_keys[r][LPM_ADDR_W-1-:L3_PART_W];
          split_data[k][cmd_q.ipv6?0 : (k==0?alloc_plan_l3_bkt[0] : kept_bkt[0])][fill] = route;
          if (cmd_q.ipv6) begin
            route.addr = split_plan_keys[r][L3_PART_W-1:0];
            split_data[k][1][fill] = route;
          end
          fill++;
        end
      end
    end
  end

  // slot change of a route command
  always_comb begin
    slot_write   = 1'b0;
    slot_old_del = 1'b0;
    slot_new_add = 1'b0;
    slot_new     = bucket.free_slot;
    if (plan_kind_q == PLAN_SLOT) begin
      if (!cmd_q.insert) begin
        slot_write = bucket.hit;
        slot_new = bucket.hit_slot;
        slot_old_del = bucket.hit && !bucket.hit_pending;
      end else if (bucket.hit && bucket.hit_pending) begin
        slot_write   = (bucket.hit_nexthop != cmd_q.nexthop);
        slot_new     = bucket.hit_slot;
        slot_new_add = 1'b1;
      end else begin
        slot_write   = !bucket.hit || (bucket.hit_nexthop != cmd_q.nexthop);
        slot_old_del = bucket.hit;
        slot_new_add = 1'b1;
      end
    end
  end

  always_comb begin
    for (int h = 0; h < L3_HALVES; h++) begin
      kc_lpm_route_t route;
      route = (cmd_q.ipv6 && (h == 1)) ? route_lo : route_hi;
      if (plan_kind_q == PLAN_SLOT) begin
        l3_write_data[h] = port_plan_l3_rdata[h];
        if (slot_old_del) begin
          l3_write_data[h][bucket.hit_slot].state = ST_PEND_DEL;
          l3_write_data[h][bucket.hit_slot].tag   = parity;
        end
        if (slot_new_add) begin
          l3_write_data[h][slot_new] = route;
        end else if (!slot_old_del) begin
          l3_write_data[h][slot_new] = '0;
        end
      end else begin
        l3_write_data[h]    = '0;
        l3_write_data[h][0] = route;
      end
    end
    l3_write_mask = '1;
    if (plan_kind_q == PLAN_SLOT) begin
      l3_write_mask = '0;
      l3_write_mask[slot_new] = 1'b1;
      if (slot_old_del) begin
        l3_write_mask[bucket.hit_slot] = 1'b1;
      end
    end
    l3_write_row  = (plan_kind_q == PLAN_SLOT) ? pivots.pivot.bkt[L3_BKT_W-1:1] :
        alloc_plan_l3_bkt[L3_BKT_W-1:1];
    l3_write_half = (plan_kind_q == PLAN_SLOT) ? pivots.pivot.bkt[0] : alloc_plan_l3_bkt[0];
  end

  // vrf default change
  always_comb begin
    vrf_old = port_plan_vrf_rdata[cmd_q.ipv6];
    vrf_open_valid = (vrf_old.next_pending && (vrf_old.next_tag == parity)) ?
        vrf_old.next_valid : vrf_old.cur_valid;
    vrf_open_nexthop = (vrf_old.next_pending && (vrf_old.next_tag == parity)) ?
        vrf_old.next_nexthop : vrf_old.cur_nexthop;
    vrf_new = vrf_old;
    vrf_new.next_pending = 1'b1;
    vrf_new.next_tag = parity;
    vrf_new.next_valid = cmd_q.insert;
    vrf_new.next_nexthop = cmd_q.insert ? cmd_q.nexthop : '0;
    // an uncorrectable word's pending bit is not trusted, so its row is logged again
    vrf_logged = (!port_plan_vrf_rerr[0] && port_plan_vrf_rdata[0].next_pending) ||
        (!port_plan_vrf_rerr[1] && port_plan_vrf_rdata[1].next_pending);
  end

  // resources, log space and failure code, all before the first write
  always_comb begin
    need_l1 = (plan_kind_q == PLAN_TOP);
    need_bucket = (plan_kind_q == PLAN_TOP) || (plan_kind_q == PLAN_ROOT) ||
        ((plan_kind_q == PLAN_MERGE) && kept_copy) ||
        (plan_kind_q == PLAN_BUCKET) || ((plan_kind_q == PLAN_SPLIT) && (split_plan_found || kept_copy));
    bucket_short = need_bucket && (!alloc_plan_l3_free || ((plan_kind_q == PLAN_SPLIT) &&
        split_plan_found && kept_copy && (!alloc_plan_l3_free_top ||
        (alloc_plan_l3_bkt_top == alloc_plan_l3_bkt))));
    plan_log_rows = '0;
    plan_code = RC_OK;
    if (state_q == LPM_VRF_PLAN) begin
      if (!vrf_logged) begin
        plan_log_rows = PLAN_LOG_W'(1);
      end
      if (port_plan_vrf_rerr[cmd_q.ipv6]) begin
        plan_code = RC_UNCORRECTABLE;
      end else if (!cmd_q.insert && !vrf_open_valid) begin
        plan_code = RC_NOT_FOUND;
      end
    end else begin
      if (((plan_kind_q != PLAN_SLOT) && (plan_kind_q != PLAN_SPLIT) && (plan_kind_q != PLAN_MERGE)) ||
          ((plan_kind_q == PLAN_SLOT) && slot_write && !bucket.logged)) begin
        plan_log_rows = cmd_q.ipv6 ? PLAN_LOG_W'(2) : PLAN_LOG_W'(1);
      end
      if (((plan_kind_q == PLAN_SLOT) || (plan_kind_q == PLAN_SPLIT)) && bucket.err) begin
        plan_code = RC_UNCORRECTABLE;
      end else if ((plan_kind_q == PLAN_SLOT) && !cmd_q.insert && !bucket.hit) begin
        plan_code = RC_NOT_FOUND;
      end else if ((plan_kind_q == PLAN_SLOT) && slot_write && slot_new_add && !bucket.free &&
                   (slot_old_del || !bucket.hit_pending)) begin
        plan_code = RC_TABLE_FULL;
      end else if (cmd_q.insert && ((need_l1 && !lpm_plan_l1_free) || bucket_short ||
                                    (place_short && (plan_kind_q == PLAN_TOP)) || (|row_short))) begin
        plan_code = RC_TABLE_FULL;
      end else if (!cmd_q.insert && (|row_short)) begin
        plan_code = RC_TXN_TOO_LARGE;
      end
    end
    if ((plan_code == RC_OK) && (LOG_SPACE_W'(plan_log_rows) > ctrl_all_log_space)) begin
      plan_code = RC_TXN_TOO_LARGE;
    end
  end

  // a new pivot that finds no slot or row splits the entry first, when nothing else fails
  assign place_short = cmd_q.insert && place && !place_found;
  assign plan_lpm_esplit = (state_q == LPM_PLAN) && place_short && (plan_code == RC_OK);

  // a merge that finds no bucket or row, or would take a bank below the reserve, is dropped and the delete
  // runs again without it
  assign plan_lpm_retry = (state_q == LPM_PLAN) && (plan_kind_q == PLAN_MERGE) && (bucket_short || (|row_short));

  assign plan_fail = (plan_code != RC_OK) || plan_lpm_retry || place_short || ((state_q == LPM_PLAN) && (plan_kind_q == PLAN_SLOT) &&
      !slot_write) || ((state_q == LPM_VRF_PLAN) && cmd_q.insert && vrf_open_valid &&
      (vrf_open_nexthop == cmd_q.nexthop));

  assign accept = ((state_q == LPM_PLAN) || (state_q == LPM_VRF_PLAN)) && !plan_fail;

  // apply registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_l1_we_q      <= 1'b0;
      ap_l2_we_q      <= '0;
      ap_l2_take_q    <= '0;
      ap_l2_release_q <= '0;
      ap_l3_we_q[0]   <= '0;
      ap_l3_we_q[1]   <= '0;
      ap_l3_next_q    <= 1'b0;
      ap_l3_take_q    <= '0;
      ap_l3_release_q <= '0;
      ap_vrf_we_q     <= 1'b0;
    end else if (accept) begin
      ap_l1_we_q      <= (state_q == LPM_PLAN) && l1_change;
      ap_l2_we_q      <= (state_q == LPM_PLAN) ? row_we : '0;
      ap_l2_take_q    <= (state_q == LPM_PLAN) ? row_take : '0;
      ap_l2_release_q <= (state_q == LPM_PLAN) ? row_release : '0;
      ap_l3_we_q[0]   <= '0;
      ap_l3_we_q[1]   <= '0;
      ap_l3_next_q    <= 1'b0;
      ap_l3_take_q    <= '0;
      ap_l3_release_q <= '0;
      if (state_q == LPM_PLAN) begin
        if (plan_kind_q == PLAN_SPLIT) begin
          ap_l3_we_q[0] <= cmd_q.ipv6 ? '1 : (L3_HALVES'(1) << kept_bkt[0]);
          ap_l3_we_q[1] <= !split_plan_found ? '0 : cmd_q.ipv6 ? '1 :
              (L3_HALVES'(1) << alloc_plan_l3_bkt[0]);
          ap_l3_next_q <= split_plan_found;
          ap_l3_take_q <= {kept_copy, split_plan_found};
          ap_l3_release_q <= {1'b0, kept_copy};
        end else if (plan_kind_q == PLAN_MERGE) begin
          ap_l3_we_q[0] <= cmd_q.ipv6 ? '1 : (L3_HALVES'(1) << kept_bkt[0]);
          ap_l3_take_q <= {kept_copy, 1'b0};
          ap_l3_release_q <= {kept_copy, 1'b1};
        end else begin
          ap_l3_we_q[0] <= cmd_q.ipv6 ? '1 : (L3_HALVES'(1) << l3_write_half);
          ap_l3_take_q <= {1'b0, (plan_kind_q != PLAN_SLOT)};
          ap_l3_release_q <= {1'b0, empty_bucket};
        end
      end
      ap_vrf_we_q <= (state_q == LPM_VRF_PLAN);
    end else if (state_q == LPM_APPLY_NEXT) begin
      ap_l3_next_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ap_l1_idx_q   <= (plan_kind_q == PLAN_TOP) ? lpm_plan_l1_free_idx : lpm_plan_entry_idx;
      ap_l1_entry_q <= new_entry;
      for (int b = 0; b < L2_BANKS; b++) begin
        ap_l2_row_q[b]     <= row_target[b];
        ap_l2_old_row_q[b] <= version.row[b];
        ap_l2_data_q[b]    <= rows_new[b];
      end
      ap_l3_mask_q[0] <= l3_write_mask;
      ap_l3_row_q[0] <= l3_write_row;
      ap_l3_data_q[0] <= l3_write_data;
      ap_l3_mask_q[1] <= '1;
      ap_l3_row_q[1] <= alloc_plan_l3_bkt[L3_BKT_W-1:1];
      ap_l3_data_q[1] <= split_data[0];
      ap_l3_take_bkt_q[0] <= alloc_plan_l3_bkt;
      ap_l3_take_bkt_q[1] <= kept_bkt;
      ap_l3_release_bkt_q[0] <= pivots.pivot.bkt;
      ap_l3_release_bkt_q[1] <= anchor.pivot.bkt;
      if (plan_kind_q == PLAN_SPLIT) begin
        ap_l3_mask_q[0] <= '1;
        ap_l3_row_q[0]  <= kept_bkt[L3_BKT_W-1:1];
        ap_l3_data_q[0] <= split_data[1];
      end
      if (plan_kind_q == PLAN_MERGE) begin
        ap_l3_mask_q[0] <= '1;
        ap_l3_row_q[0]  <= kept_bkt[L3_BKT_W-1:1];
        ap_l3_data_q[0] <= merge_data;
      end
      ap_vrf_mask_q <= '0;
      ap_vrf_mask_q[cmd_q.ipv6] <= 1'b1;
      ap_vrf_data_q <= port_plan_vrf_rdata;
      ap_vrf_data_q[cmd_q.ipv6] <= vrf_new;
    end
  end

  // free map updates, one bank per cycle from the apply on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_step_q <= '0;
    end else if (accept) begin
      ap_step_q <= STEP_W'(STEPS);
    end else if (ap_step_q != '0) begin
      ap_step_q <= ap_step_q - 1'b1;
    end
  end

  always_comb begin
    logic [L2_BANK_IDX_W-1:0] bank;
    bank                     = L2_BANK_IDX_W'(STEPS - 32'(ap_step_q));
    plan_all_l2_take         = (ap_step_q != '0) && ap_l2_take_q[bank];
    plan_all_l2_take_bank    = bank;
    plan_all_l2_take_row     = ap_l2_row_q[bank];
    plan_all_l2_release      = (ap_step_q != '0) && ap_l2_release_q[bank];
    plan_all_l2_release_bank = bank;
    plan_all_l2_release_row  = ap_l2_old_row_q[bank];
    plan_all_l3_take         = 1'b0;
    plan_all_l3_take_bkt     = ap_l3_take_bkt_q[0];
    plan_all_l3_release      = (ap_step_q == STEP_W'(STEPS)) && ap_l3_release_q[0];
    plan_all_l3_release_bkt  = ap_l3_release_bkt_q[0];
    if (ap_step_q == STEP_W'(STEPS)) begin
      plan_all_l3_take = ap_l3_take_q[0];
    end else if (ap_step_q == STEP_W'(STEPS - 1)) begin
      plan_all_l3_take        = ap_l3_take_q[1];
      plan_all_l3_take_bkt    = ap_l3_take_bkt_q[1];
      plan_all_l3_release     = ap_l3_release_q[1];
      plan_all_l3_release_bkt = ap_l3_release_bkt_q[1];
    end
  end

  // log rows, one per cycle from the apply on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_log_left_q <= '0;
      ap_log_next_q <= 1'b0;
    end else if (accept) begin
      ap_log_left_q <= plan_log_rows;
      ap_log_next_q <= 1'b0;
    end else if (((state_q == LPM_APPLY) || (state_q == LPM_APPLY_WAIT)) &&
                 (ap_log_left_q != '0)) begin
      ap_log_left_q <= ap_log_left_q - 1'b1;
      ap_log_next_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ap_log_row_q[0] <= '0;
      ap_log_row_q[1] <= '0;
      if (state_q == LPM_VRF_PLAN) begin
        ap_log_row_q[0].table_id <= TBL_VRF;
        ap_log_row_q[0].row      <= 13'(cmd_q.vrf);
      end else begin
        ap_log_row_q[0].table_id <= TBL_L3;
        ap_log_row_q[0].bank     <= cmd_q.ipv6 ? 5'd0 : 5'(l3_write_half);
        ap_log_row_q[0].row      <= 13'(l3_write_row);
        ap_log_row_q[1].table_id <= TBL_L3;
        ap_log_row_q[1].bank     <= 5'd1;
        ap_log_row_q[1].row      <= 13'(l3_write_row);
      end
    end
  end

  assign plan_ctrl_log_valid = ((state_q == LPM_APPLY) || (state_q == LPM_APPLY_WAIT)) &&
      (ap_log_left_q != '0);
  assign plan_ctrl_log_row = ap_log_row_q[ap_log_next_q];

  assign plan_lpm_code = plan_code;
  assign plan_lpm_fail = plan_fail;
  assign plan_lpm_next_valid = next_valid;
  assign plan_lpm_next_len = next_len;
  assign plan_lpm_next_nexthop = next_nexthop;
  assign plan_lpm_busy = (ap_log_left_q != '0) || (ap_step_q != '0);
  assign plan_lpm_l3_next = ap_l3_next_q;
  assign plan_all_l1_we = ap_l1_we_q;
  assign plan_all_l1_idx = ap_l1_idx_q;
  assign plan_all_l1_entry = ap_l1_entry_q;
  assign plan_all_l2_we = ap_l2_we_q;
  assign plan_all_l2_row = ap_l2_row_q;
  assign plan_all_l2_data = ap_l2_data_q;
  assign plan_all_l3_we = (state_q == LPM_APPLY_NEXT) ? ap_l3_we_q[1] : ap_l3_we_q[0];
  assign plan_all_l3_row = (state_q == LPM_APPLY_NEXT) ? ap_l3_row_q[1] : ap_l3_row_q[0];
  assign plan_all_l3_mask = (state_q == LPM_APPLY_NEXT) ? ap_l3_mask_q[1] : ap_l3_mask_q[0];
  assign plan_all_l3_data = (state_q == LPM_APPLY_NEXT) ? ap_l3_data_q[1] : ap_l3_data_q[0];
  assign plan_all_vrf_we = ap_vrf_we_q;
  assign plan_all_vrf_data = ap_vrf_data_q;
  assign plan_all_vrf_mask = ap_vrf_mask_q;

endmodule
