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

    input kc_lpm_l2_row_t                     port_plan_l2_rdata [ L2_BANKS],
    input kc_lpm_l3_row_t                     port_plan_l3_rdata [L3_HALVES],
    input kc_lpm_vrf_row_t                    port_plan_vrf_rdata,
    input logic            [VRF_FAMILIES-1:0] port_plan_vrf_rerr,

    input logic [L2_BANKS-1:0] alloc_plan_l2_free,
    input logic [L2_ROW_W-1:0] alloc_plan_l2_row    [L2_BANKS],
    input logic [  L2_ROW_W:0] alloc_plan_l2_count  [L2_BANKS],
    input logic [L2_BANKS-1:0] alloc_plan_l2_private,
    input logic                alloc_plan_l3_free,
    input logic [L3_BKT_W-1:0] alloc_plan_l3_bkt,

    output kc_rcode_e   plan_lpm_code,
    output logic        plan_lpm_fail,
    output logic        plan_lpm_log_busy,
    output logic        plan_ctrl_log_valid,
    output kc_txn_row_t plan_ctrl_log_row,

    output logic                                 plan_all_l1_we,
    output logic             [     L1_IDX_W-1:0] plan_all_l1_idx,
    output kc_lpm_l1_entry_t                     plan_all_l1_entry,
    output logic                                 plan_all_l2_we,
    output logic             [L2_BANK_IDX_W-1:0] plan_all_l2_bank,
    output logic             [     L2_ROW_W-1:0] plan_all_l2_row,
    output kc_lpm_l2_row_t                       plan_all_l2_data,
    output logic                                 plan_all_l2_take,
    output logic                                 plan_all_l2_release,
    output logic             [     L2_ROW_W-1:0] plan_all_l2_old_row,
    output logic             [    L3_HALVES-1:0] plan_all_l3_we,
    output logic             [     L3_ROW_W-1:0] plan_all_l3_row,
    output logic             [     L3_SLOTS-1:0] plan_all_l3_mask,
    output kc_lpm_l3_row_t                       plan_all_l3_data   [L3_HALVES],
    output logic                                 plan_all_l3_take,
    output logic                                 plan_all_l3_release,
    output logic             [     L3_BKT_W-1:0] plan_all_l3_bkt,
    output logic                                 plan_all_vrf_we,
    output kc_lpm_vrf_row_t                      plan_all_vrf_data,
    output logic             [ VRF_FAMILIES-1:0] plan_all_vrf_mask
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);

  kc_upd_lpm_state_e                       state_q;
  kc_upd_lpm_plan_e                        plan_kind_q;
  // the key length was used by the walk
  /* verilator lint_off UNUSEDSIGNAL */
  kc_upd_lpm_cmd_t                         cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_lpm_full_key_t                        cmd_key;
  logic                                    parity;
  kc_lpm_l1_entry_t                        entry_q;
  kc_lpm_l1_ver_t                          version;
  /* verilator lint_off UNUSEDSIGNAL */
  kc_upd_lpm_pivots_t                      pivots;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_upd_lpm_bucket_t                      bucket;
  kc_rcode_e                               plan_code;
  logic                                    plan_fail;
  logic               [        L2_ROW_W:0] alloc_l2_count   [ L2_BANKS];
  logic               [      L2_BANKS-1:0] bank_room;
  logic                                    grow_found;
  logic               [ L2_BANK_IDX_W-1:0] grow_bank;
  logic                                    slot_found;
  logic               [ L2_BANK_IDX_W-1:0] slot_bank;
  logic                                    empty_bucket;
  logic                                    own_root;
  logic                                    drop_row;
  logic                                    entry_free;
  logic                                    l2_change;
  logic                                    l2_write;
  logic                                    l2_release;
  logic                                    ap_l3_release_q;

  logic               [    PLAN_LOG_W-1:0] plan_log_rows;
  logic                                    l2_bank_found;
  logic               [ L2_BANK_IDX_W-1:0] l2_bank;
  logic               [L2_PIVOT_IDX_W-1:0] l2_slot;
  logic                                    l2_new_row;
  logic                                    l2_copy;
  logic                                    l2_need_row;
  logic               [      L2_ROW_W-1:0] l2_target_row;
  kc_lpm_l2_row_t                          l2_row_data;
  kc_lpm_pivot_t                           new_pivot;
  logic               [ LPM_KEY_LEN_W-1:0] root_len;
  kc_lpm_l1_ver_t                          new_version;
  kc_lpm_l1_entry_t                        new_entry;
  logic                                    need_l1;
  logic                                    need_l3;
  logic                                    slot_write;
  logic                                    slot_old_del;
  logic               [ L3_SLOT_IDX_W-1:0] slot_new;
  logic                                    slot_new_add;
  kc_lpm_route_t                           route_hi;
  kc_lpm_route_t                           route_lo;
  kc_lpm_l3_row_t                          l3_write_data    [L3_HALVES];
  logic               [      L3_SLOTS-1:0] l3_write_mask;
  logic               [      L3_ROW_W-1:0] l3_write_row;
  logic                                    l3_write_half;
  logic                                    vrf_open_valid;
  logic               [     NEXTHOP_W-1:0] vrf_open_nexthop;
  kc_lpm_vrf_def_t                         vrf_old;
  kc_lpm_vrf_def_t                         vrf_new;
  logic                                    vrf_logged;

  // apply registers
  logic                                    ap_l1_we_q;
  logic               [      L1_IDX_W-1:0] ap_l1_idx_q;
  kc_lpm_l1_entry_t                        ap_l1_entry_q;
  logic                                    ap_l2_we_q;
  logic               [ L2_BANK_IDX_W-1:0] ap_l2_bank_q;
  logic               [      L2_ROW_W-1:0] ap_l2_row_q;
  kc_lpm_l2_row_t                          ap_l2_data_q;
  logic                                    ap_l2_take_q;
  logic                                    ap_l2_release_q;
  logic               [      L2_ROW_W-1:0] ap_l2_old_row_q;
  logic               [     L3_HALVES-1:0] ap_l3_we_q;
  logic               [      L3_ROW_W-1:0] ap_l3_row_q;
  logic               [      L3_SLOTS-1:0] ap_l3_mask_q;
  kc_lpm_l3_row_t                          ap_l3_data_q     [L3_HALVES];
  logic                                    ap_l3_take_q;
  logic               [      L3_BKT_W-1:0] ap_l3_bkt_q;
  logic                                    ap_vrf_we_q;
  kc_lpm_vrf_row_t                         ap_vrf_data_q;
  logic               [  VRF_FAMILIES-1:0] ap_vrf_mask_q;
  logic               [    PLAN_LOG_W-1:0] ap_log_left_q;
  kc_txn_row_t                             ap_log_row_q     [        2];
  logic                                    ap_log_next_q;


  assign state_q = lpm_plan_state;
  assign plan_kind_q = lpm_plan_kind;
  assign cmd_q = lpm_plan_cmd;
  assign cmd_key = {cmd_q.vrf, cmd_q.addr};
  assign parity = lpm_plan_parity;
  assign entry_q = lpm_plan_entry;
  assign version = l1_open_version(entry_q, parity);
  assign pivots = walk_plan_pivots;
  assign bucket = walk_plan_bucket;
  assign alloc_l2_count = alloc_plan_l2_count;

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

  // l2 change: the row that takes a new pivot, or the pivot that takes its first bucket
  assign root_len = (entry_q.len < VrfKeyLen) ? VrfKeyLen : entry_q.len;

  // a delete that empties its bucket removes the pivot, or only the bucket of the entry's own root
  assign empty_bucket = (plan_kind_q == PLAN_SLOT) && !cmd_q.insert && bucket.hit && bucket.last;
  assign own_root = (pivots.pivot.len == entry_q.len) && (entry_q.len >= VrfKeyLen);
  assign drop_row = empty_bucket && !own_root && (pivots.row_pivots[pivots.hit_bank] == 1);
  assign entry_free = empty_bucket && !own_root && (pivots.pivot_count == 1);

  always_comb begin
    new_pivot = '0;
    if ((plan_kind_q == PLAN_BUCKET) || (empty_bucket && own_root)) begin
      new_pivot = pivots.pivot;
    end else if (!empty_bucket) begin
      new_pivot.valid = 1'b1;
      new_pivot.len   = (plan_kind_q == PLAN_TOP) ? VrfKeyLen : root_len;
      new_pivot.key   = cmd_key & key_mask(new_pivot.len);
    end
    new_pivot.bkt_valid = !empty_bucket;
    new_pivot.bkt       = empty_bucket ? '0 : alloc_plan_l3_bkt;
  end

  // new rows go to the bank with the most free rows, and inserts keep the reserve in every bank
  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      bank_room[b] = (alloc_l2_count[b] > (L2_ROW_W + 1)'(L2_RESERVE));
    end
  end

  always_comb begin
    grow_found = 1'b0;
    grow_bank  = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (!((plan_kind_q != PLAN_TOP) && version.row_valid[b]) && bank_room[b] &&
          (!grow_found || (alloc_l2_count[b] > alloc_l2_count[grow_bank]))) begin
        grow_found = 1'b1;
        grow_bank  = L2_BANK_IDX_W'(b);
      end
    end
  end

  always_comb begin
    slot_found = 1'b0;
    slot_bank  = '0;
    for (int b = L2_BANKS - 1; b >= 0; b--) begin
      if (version.row_valid[b] && pivots.row_free[b]) begin
        slot_found = 1'b1;
        slot_bank  = L2_BANK_IDX_W'(b);
      end
    end
  end

  always_comb begin
    l2_bank_found = 1'b0;
    l2_bank       = pivots.hit_bank;
    l2_slot       = pivots.hit_slot;
    l2_new_row    = 1'b0;
    unique case (plan_kind_q)
      PLAN_TOP: begin
        l2_bank_found = grow_found;
        l2_bank       = grow_bank;
        l2_slot       = '0;
        l2_new_row    = 1'b1;
      end
      PLAN_ROOT: begin
        if (slot_found) begin
          l2_bank_found = alloc_plan_l2_private[slot_bank] || bank_room[slot_bank];
          l2_bank       = slot_bank;
          l2_slot       = pivots.free_slot[slot_bank];
        end else begin
          l2_bank_found = grow_found;
          l2_bank       = grow_bank;
          l2_slot       = '0;
          l2_new_row    = 1'b1;
        end
      end
      PLAN_BUCKET: begin
        l2_bank_found = alloc_plan_l2_private[pivots.hit_bank] || bank_room[pivots.hit_bank];
      end
      default: begin
        l2_bank_found = drop_row || alloc_plan_l2_private[pivots.hit_bank] ||
            alloc_plan_l2_free[pivots.hit_bank];
      end
    endcase
  end

  // a row of a committed version is copied, a row of the open transaction is rewritten in place
  assign l2_change = (plan_kind_q != PLAN_SLOT) || empty_bucket;
  assign l2_copy = l2_change && !l2_new_row && !drop_row && !alloc_plan_l2_private[l2_bank];
  assign l2_need_row = l2_new_row || l2_copy;
  assign l2_target_row = l2_need_row ? alloc_plan_l2_row[l2_bank] : version.row[l2_bank];
  assign l2_write = l2_change && !drop_row && !entry_free;
  assign l2_release = l2_copy || drop_row;

  always_comb begin
    l2_row_data = l2_new_row ? '0 : port_plan_l2_rdata[l2_bank];
    l2_row_data[l2_slot] = new_pivot;
  end

  always_comb begin
    new_version = version;
    new_version.row_valid[l2_bank] = !drop_row;
    new_version.row[l2_bank] = drop_row ? '0 : l2_target_row;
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

  // l3 change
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
    vrf_logged = port_plan_vrf_rdata[0].next_pending || port_plan_vrf_rdata[1].next_pending;
  end

  // resources, log space and failure code, all before the first write
  always_comb begin
    need_l1 = (plan_kind_q == PLAN_TOP);
    need_l3 = (plan_kind_q != PLAN_SLOT);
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
      if ((plan_kind_q != PLAN_SLOT) || (slot_write && !bucket.logged)) begin
        plan_log_rows = cmd_q.ipv6 ? PLAN_LOG_W'(2) : PLAN_LOG_W'(1);
      end
      if ((plan_kind_q == PLAN_SLOT) && bucket.err) begin
        plan_code = RC_UNCORRECTABLE;
      end else if ((plan_kind_q == PLAN_SLOT) && !cmd_q.insert && !bucket.hit) begin
        plan_code = RC_NOT_FOUND;
      end else if ((plan_kind_q == PLAN_SLOT) && slot_write && slot_new_add && !slot_old_del &&
                   !bucket.hit_pending && !bucket.free) begin
        plan_code = RC_TABLE_FULL;
      end else if ((plan_kind_q == PLAN_SLOT) && slot_old_del && slot_new_add && !bucket.free) begin
        plan_code = RC_TABLE_FULL;
      end else if ((need_l1 && !lpm_plan_l1_free) || (need_l3 && !alloc_plan_l3_free) ||
                   ((plan_kind_q != PLAN_SLOT) && !l2_bank_found)) begin
        plan_code = RC_TABLE_FULL;
      end else if (empty_bucket && !l2_bank_found) begin
        plan_code = RC_TXN_TOO_LARGE;
      end
    end
    if ((plan_code == RC_OK) && (LOG_SPACE_W'(plan_log_rows) > ctrl_all_log_space)) begin
      plan_code = RC_TXN_TOO_LARGE;
    end
  end

  assign plan_fail = (plan_code != RC_OK) || ((state_q == LPM_PLAN) && (plan_kind_q == PLAN_SLOT) &&
      !slot_write) || ((state_q == LPM_VRF_PLAN) && cmd_q.insert && vrf_open_valid &&
      (vrf_open_nexthop == cmd_q.nexthop));

  // apply registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_l1_we_q      <= 1'b0;
      ap_l2_we_q      <= 1'b0;
      ap_l2_take_q    <= 1'b0;
      ap_l2_release_q <= 1'b0;
      ap_l3_release_q <= 1'b0;
      ap_l3_we_q      <= '0;
      ap_l3_take_q    <= 1'b0;
      ap_vrf_we_q     <= 1'b0;
    end else if (((state_q == LPM_PLAN) || (state_q == LPM_VRF_PLAN)) && !plan_fail) begin
      ap_l1_we_q <= (state_q == LPM_PLAN) && l2_change && (need_l1 || l2_need_row || drop_row ||
                                                           entry_free);
      ap_l2_we_q <= (state_q == LPM_PLAN) && l2_write;
      ap_l2_take_q <= (state_q == LPM_PLAN) && l2_write && l2_need_row;
      ap_l2_release_q <= (state_q == LPM_PLAN) && l2_release;
      ap_l3_release_q <= (state_q == LPM_PLAN) && empty_bucket;
      ap_l3_we_q <= '0;
      if (state_q == LPM_PLAN) begin
        ap_l3_we_q[l3_write_half] <= 1'b1;
        if (cmd_q.ipv6) begin
          ap_l3_we_q <= '1;
        end
      end
      ap_l3_take_q <= (state_q == LPM_PLAN) && (plan_kind_q != PLAN_SLOT);
      ap_vrf_we_q  <= (state_q == LPM_VRF_PLAN);
    end
  end

  always_ff @(posedge clk) begin
    if (((state_q == LPM_PLAN) || (state_q == LPM_VRF_PLAN)) && !plan_fail) begin
      ap_l1_idx_q <= (plan_kind_q == PLAN_TOP) ? lpm_plan_l1_free_idx : lpm_plan_entry_idx;
      ap_l1_entry_q <= new_entry;
      ap_l2_bank_q <= l2_bank;
      ap_l2_row_q <= l2_target_row;
      ap_l2_old_row_q <= version.row[l2_bank];
      ap_l2_data_q <= l2_row_data;
      ap_l3_row_q <= l3_write_row;
      ap_l3_mask_q <= l3_write_mask;
      ap_l3_data_q <= l3_write_data;
      ap_l3_bkt_q <= empty_bucket ? pivots.pivot.bkt : alloc_plan_l3_bkt;
      ap_vrf_mask_q <= '0;
      ap_vrf_mask_q[cmd_q.ipv6] <= 1'b1;
      ap_vrf_data_q <= port_plan_vrf_rdata;
      ap_vrf_data_q[cmd_q.ipv6] <= vrf_new;
    end
  end

  // log rows, one per cycle from the apply on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_log_left_q <= '0;
      ap_log_next_q <= 1'b0;
    end else if (((state_q == LPM_PLAN) || (state_q == LPM_VRF_PLAN)) && !plan_fail) begin
      ap_log_left_q <= plan_log_rows;
      ap_log_next_q <= 1'b0;
    end else if (((state_q == LPM_APPLY) || (state_q == LPM_APPLY_WAIT)) &&
                 (ap_log_left_q != '0)) begin
      ap_log_left_q <= ap_log_left_q - 1'b1;
      ap_log_next_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (((state_q == LPM_PLAN) || (state_q == LPM_VRF_PLAN)) && !plan_fail) begin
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
  assign plan_lpm_log_busy = (ap_log_left_q != '0);
  assign plan_all_l1_we = ap_l1_we_q;
  assign plan_all_l1_idx = ap_l1_idx_q;
  assign plan_all_l1_entry = ap_l1_entry_q;
  assign plan_all_l2_we = ap_l2_we_q;
  assign plan_all_l2_bank = ap_l2_bank_q;
  assign plan_all_l2_row = ap_l2_row_q;
  assign plan_all_l2_data = ap_l2_data_q;
  assign plan_all_l2_take = ap_l2_take_q;
  assign plan_all_l2_release = ap_l2_release_q;
  assign plan_all_l2_old_row = ap_l2_old_row_q;
  assign plan_all_l3_we = ap_l3_we_q;
  assign plan_all_l3_row = ap_l3_row_q;
  assign plan_all_l3_mask = ap_l3_mask_q;
  assign plan_all_l3_data = ap_l3_data_q;
  assign plan_all_l3_take = ap_l3_take_q;
  assign plan_all_l3_release = ap_l3_release_q;
  assign plan_all_l3_bkt = ap_l3_bkt_q;
  assign plan_all_vrf_we = ap_vrf_we_q;
  assign plan_all_vrf_data = ap_vrf_data_q;
  assign plan_all_vrf_mask = ap_vrf_mask_q;

endmodule
