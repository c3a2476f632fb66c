module kc_upd_lpm
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                  ctrl_lpm_start,
    // the cookie stays with the controller
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_cmd_hdr_t                           ctrl_all_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    // a route command has two beats after the header
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [CMD_BEATS_MAX-1:0][63:0] ctrl_all_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  ctrl_all_parity,
    input  logic        [  LOG_SPACE_W-1:0]       ctrl_all_log_space,
    input  logic                                  ctrl_lpm_txn_open,
    output logic                                  lpm_ctrl_done,
    output kc_rcode_e                             lpm_ctrl_code,
    output logic                                  lpm_ctrl_change,
    output logic                                  lpm_ctrl_log_valid,
    output kc_txn_row_t                           lpm_ctrl_log_row,

    input  logic        ctrl_lpm_settle_valid,
    input  logic        ctrl_all_settle_abort,
    input  kc_txn_row_t ctrl_all_settle_row,
    output logic        lpm_ctrl_settle_ready,
    output logic        lpm_ctrl_settle_idle,
    input  logic        ctrl_all_txn_settle,
    input  logic        ctrl_all_txn_abort,

    output logic                            upd_l1_we,
    output logic             [L1_IDX_W-1:0] upd_l1_idx,
    output kc_lpm_l1_entry_t                upd_l1_entry,
    input  kc_lpm_l1_entry_t                l1_upd_entries[L1_N],

    output logic                           upd_tmem_l2_mnt_req   [L2_BANKS],
    output logic                           upd_tmem_l2_mnt_write [L2_BANKS],
    output logic           [ L2_ROW_W-1:0] upd_tmem_l2_mnt_row   [L2_BANKS],
    output logic           [L2_PIVOTS-1:0] upd_tmem_l2_mnt_wmask [L2_BANKS],
    output kc_lpm_l2_row_t                 upd_tmem_l2_mnt_wdata [L2_BANKS],
    input  logic                           tmem_upd_l2_mnt_gnt   [L2_BANKS],
    input  logic                           tmem_upd_l2_mnt_rvalid[L2_BANKS],
    input  kc_lpm_l2_row_t                 tmem_upd_l2_mnt_rdata [L2_BANKS],
    input  logic           [L2_PIVOTS-1:0] tmem_upd_l2_mnt_rerr  [L2_BANKS],
    input  logic                           tmem_upd_l2_mnt_wdone [L2_BANKS],

    output logic                          upd_tmem_l3_mnt_req   [L3_HALVES],
    output logic                          upd_tmem_l3_mnt_write [L3_HALVES],
    output logic           [L3_ROW_W-1:0] upd_tmem_l3_mnt_row   [L3_HALVES],
    output logic           [L3_SLOTS-1:0] upd_tmem_l3_mnt_wmask [L3_HALVES],
    output kc_lpm_l3_row_t                upd_tmem_l3_mnt_wdata [L3_HALVES],
    input  logic                          tmem_upd_l3_mnt_gnt   [L3_HALVES],
    input  logic                          tmem_upd_l3_mnt_rvalid[L3_HALVES],
    input  kc_lpm_l3_row_t                tmem_upd_l3_mnt_rdata [L3_HALVES],
    input  logic           [L3_SLOTS-1:0] tmem_upd_l3_mnt_rerr  [L3_HALVES],
    input  logic                          tmem_upd_l3_mnt_wdone [L3_HALVES],

    output logic                               upd_tmem_vrf_mnt_req,
    output logic                               upd_tmem_vrf_mnt_write,
    output logic            [       VRF_W-1:0] upd_tmem_vrf_mnt_row,
    output logic            [VRF_FAMILIES-1:0] upd_tmem_vrf_mnt_wmask,
    output kc_lpm_vrf_row_t                    upd_tmem_vrf_mnt_wdata,
    input  logic                               tmem_upd_vrf_mnt_gnt,
    input  logic                               tmem_upd_vrf_mnt_rvalid,
    input  kc_lpm_vrf_row_t                    tmem_upd_vrf_mnt_rdata,
    input  logic            [VRF_FAMILIES-1:0] tmem_upd_vrf_mnt_rerr,
    input  logic                               tmem_upd_vrf_mnt_wdone,

    output logic [L3_ROW_W-1:0] upd_all_lpm_split
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);

  kc_upd_lpm_state_e                                         state_q;
  kc_upd_lpm_state_e                                         state_d;

  // command
  kc_upd_lpm_cmd_t                                           cmd_d;
  kc_upd_lpm_cmd_t                                           cmd_q;
  kc_lpm_full_key_t                                          cmd_key;
  logic                                                      op_route_q;
  logic                                                      op_split_q;
  logic               [     L3_ROW_W-1:0]                    split_target_q;
  logic                                                      split_range_q;
  logic                                                      len_ok;
  logic                                                      parity;
  kc_rcode_e                                                 code_q;
  logic                                                      change_q;

  // search results
  logic                                                      search_valid;
  logic                                                      search_found;
  logic               [     L1_IDX_W-1:0]                    search_idx;
  kc_lpm_l1_entry_t                                          search_entry;
  logic                                                      search_free_found;
  logic               [     L1_IDX_W-1:0]                    search_free_idx;
  logic               [     L1_IDX_W-1:0]                    entry_idx_q;
  kc_lpm_l1_entry_t                                          entry_q;
  logic                                                      l1_free_q;
  logic               [     L1_IDX_W-1:0]                    l1_free_idx_q;
  // the default of the version is the plan's concern
  /* verilator lint_off UNUSEDSIGNAL */
  kc_lpm_l1_ver_t                                            version;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      pivot_valid;
  kc_upd_lpm_pivots_t                                        pivots;
  logic                                                      bucket_valid;
  kc_upd_lpm_bucket_t                                        bucket;
  logic                                                      half_q;

  // free maps
  logic                                                      alloc_ready;
  logic               [       L2_ROW_W:0]                    alloc_l2_count         [ L2_BANKS];
  logic               [     L2_BANKS-1:0]                    alloc_l2_free;
  logic               [     L2_ROW_W-1:0]                    alloc_l2_row           [ L2_BANKS];
  logic               [     L2_BANKS-1:0]                    alloc_l2_private;
  logic               [     L2_ROW_W-1:0]                    probe_row              [ L2_BANKS];
  logic                                                      alloc_l3_free;
  logic               [     L3_BKT_W-1:0]                    alloc_l3_bkt;
  logic                                                      alloc_l3_free_top;
  logic               [     L3_BKT_W-1:0]                    alloc_l3_bkt_top;
  logic                                                      alloc_l3_private;
  logic                                                      alloc_split_ok;
  logic               [     L3_ROW_W-1:0]                    split;
  logic                                                      split_we;
  logic               [      L3_ROWS-1:0]                    alloc_l3_map           [L3_HALVES];

  // split evacuation
  logic                                                      evac_active;
  logic                                                      evac_ipv6;
  logic                                                      evac_done;
  kc_rcode_e                                                 evac_code;
  logic                                                      evac_change;
  logic                                                      evac_pick;
  logic                                                      evac_drop;
  logic                                                      maps_abort;
  logic                                                      evac_settle_q;
  logic                                                      evac_l2_issue          [ L2_BANKS];
  logic                                                      evac_l2_write;
  logic               [     L2_ROW_W-1:0]                    evac_l2_row            [ L2_BANKS];
  kc_lpm_l2_row_t                                            evac_l2_data           [ L2_BANKS];
  logic               [    L3_HALVES-1:0]                    evac_l3_issue;
  logic                                                      evac_l3_write;
  logic               [     L3_ROW_W-1:0]                    evac_l3_row;
  kc_lpm_l3_row_t                                            evac_l3_data           [L3_HALVES];
  logic                                                      evac_l1_we;
  logic               [     L1_IDX_W-1:0]                    evac_l1_idx;
  kc_lpm_l1_entry_t                                          evac_l1_entry;
  logic                                                      evac_l2_take;
  logic               [L2_BANK_IDX_W-1:0]                    evac_l2_take_bank;
  logic               [     L2_ROW_W-1:0]                    evac_l2_take_row;
  logic                                                      evac_l2_release;
  logic               [L2_BANK_IDX_W-1:0]                    evac_l2_release_bank;
  logic               [     L2_ROW_W-1:0]                    evac_l2_release_row;
  logic                                                      evac_l3_take;
  logic               [     L3_BKT_W-1:0]                    evac_l3_take_bkt;
  logic                                                      evac_l3_release;
  logic               [     L3_BKT_W-1:0]                    evac_l3_release_bkt;

  // ports
  logic                                                      cmd_l2_issue           [ L2_BANKS];
  logic                                                      cmd_l2_write;
  logic               [     L2_ROW_W-1:0]                    cmd_l2_row             [ L2_BANKS];
  logic                                                      cmd_l3_issue           [L3_HALVES];
  logic                                                      cmd_l3_write;
  logic               [     L3_ROW_W-1:0]                    cmd_l3_row;
  logic                                                      cmd_vrf_issue;
  logic                                                      cmd_vrf_write;
  logic               [     L2_BANKS-1:0]                    l2_idle;
  logic               [     L2_BANKS-1:0]                    l2_done;
  kc_lpm_l2_row_t                                            l2_rdata               [ L2_BANKS];
  logic               [     L2_BANKS-1:0][    L2_PIVOTS-1:0] l2_rerr;
  logic               [    L3_HALVES-1:0]                    l3_idle;
  logic                                                      l3_done                [L3_HALVES];
  kc_lpm_l3_row_t                                            l3_rdata               [L3_HALVES];
  logic               [     L3_SLOTS-1:0]                    l3_rerr                [L3_HALVES];
  logic               [    L3_HALVES-1:0][     L3_SLOTS-1:0] l3_rerr_packed;
  logic                                                      vrf_idle;
  logic                                                      vrf_done;
  kc_lpm_vrf_row_t                                           vrf_rdata;
  logic               [ VRF_FAMILIES-1:0]                    vrf_rerr;
  logic                                                      ports_idle;

  // settle lanes
  logic                                                      settle_l3_issue        [L3_HALVES];
  logic                                                      settle_l3_write        [L3_HALVES];
  logic               [     L3_ROW_W-1:0]                    settle_l3_row          [L3_HALVES];
  logic               [     L3_SLOTS-1:0]                    settle_l3_wmask        [L3_HALVES];
  kc_lpm_l3_row_t                                            settle_l3_wdata        [L3_HALVES];
  logic                                                      settle_l2_issue        [ L2_BANKS];
  logic               [     L2_ROW_W-1:0]                    settle_l2_row          [ L2_BANKS];
  logic                                                      alloc_settle_event;
  logic               [     L2_BANKS-1:0][      L2_ROWS-1:0] alloc_settle_l2_free_d;
  logic               [     L2_BANKS-1:0][      L2_ROWS-1:0] alloc_settle_l2_free_q;
  logic               [      L3_ROWS-1:0]                    alloc_settle_l3_free_d [L3_HALVES];
  logic               [      L3_ROWS-1:0]                    alloc_settle_l3_free_q [L3_HALVES];
  logic                                                      settle_vrf_issue;
  logic                                                      settle_vrf_write;
  logic               [        VRF_W-1:0]                    settle_vrf_row;
  logic               [ VRF_FAMILIES-1:0]                    settle_vrf_wmask;
  kc_lpm_vrf_row_t                                           settle_vrf_wdata;

  // plan
  kc_upd_lpm_plan_e                                          plan_kind_q;
  logic                                                      plan_fail;
  kc_rcode_e                                                 plan_code;
  logic                                                      plan_busy;
  logic                                                      plan_l3_next;
  logic                                                      plan_l1_we;
  logic               [     L1_IDX_W-1:0]                    plan_l1_idx;
  kc_lpm_l1_entry_t                                          plan_l1_entry;
  logic               [     L2_BANKS-1:0]                    plan_l2_we;
  logic               [     L2_ROW_W-1:0]                    plan_l2_row            [ L2_BANKS];
  kc_lpm_l2_row_t                                            plan_l2_data           [ L2_BANKS];
  logic                                                      plan_l2_take;
  logic               [L2_BANK_IDX_W-1:0]                    plan_l2_take_bank;
  logic               [     L2_ROW_W-1:0]                    plan_l2_take_row;
  logic                                                      plan_l2_release;
  logic               [L2_BANK_IDX_W-1:0]                    plan_l2_release_bank;
  logic               [     L2_ROW_W-1:0]                    plan_l2_release_row;
  logic               [    L3_HALVES-1:0]                    plan_l3_we;
  logic               [     L3_ROW_W-1:0]                    plan_l3_row;
  logic               [     L3_SLOTS-1:0]                    plan_l3_mask;
  kc_lpm_l3_row_t                                            plan_l3_data           [L3_HALVES];
  logic                                                      plan_l3_take;
  logic               [     L3_BKT_W-1:0]                    plan_l3_take_bkt;
  logic                                                      plan_l3_release;
  logic               [     L3_BKT_W-1:0]                    plan_l3_release_bkt;
  logic                                                      plan_vrf_we;
  kc_lpm_vrf_row_t                                           plan_vrf_data;
  logic               [ VRF_FAMILIES-1:0]                    plan_vrf_mask;
  logic                                                      apply_start;
  logic                                                      apply_l3;

  // split walk
  logic                                                      split_start;
  logic                                                      split_valid;
  logic                                                      split_found;
  logic               [LPM_KEY_LEN_W-1:0]                    split_len;
  kc_lpm_full_key_t                                          split_key;
  logic               [   SPLIT_KEYS-1:0]                    split_under;
  logic               [   SPLIT_KEYS-1:0]                    split_live;
  kc_lpm_full_key_t   [   SPLIT_KEYS-1:0]                    split_keys;
  logic               [   SPLIT_KEYS-1:0][LPM_KEY_LEN_W-1:0] split_lens;
  logic                                                      split_need;
  logic               [   SPLIT_KEYS-1:0][    NEXTHOP_W-1:0] split_nexthops;

  // bucket merge
  kc_upd_lpm_anchor_t                                        anchor_c;
  kc_upd_lpm_anchor_t                                        anchor_q;
  logic                                                      merge_try;
  logic                                                      merge_fit;
  logic                                                      merge_block_q;
  logic                                                      plan_retry;

  // entry split
  logic                                                      plan_esplit;
  logic                                                      esplit_valid;
  logic                                                      esplit_ok;
  logic                                                      esplit_busy;
  logic               [     L2_BANKS-1:0]                    esplit_l2_we;
  logic               [     L2_ROW_W-1:0]                    esplit_l2_row          [ L2_BANKS];
  kc_lpm_l2_row_t                                            esplit_l2_data         [ L2_BANKS];
  logic                                                      esplit_l1_we;
  logic               [     L1_IDX_W-1:0]                    esplit_l1_idx;
  kc_lpm_l1_entry_t                                          esplit_l1_entry;
  logic                                                      esplit_l2_take;
  logic               [L2_BANK_IDX_W-1:0]                    esplit_l2_take_bank;
  logic               [     L2_ROW_W-1:0]                    esplit_l2_take_row;
  logic                                                      esplit_l2_release;
  logic               [L2_BANK_IDX_W-1:0]                    esplit_l2_release_bank;
  logic               [     L2_ROW_W-1:0]                    esplit_l2_release_row;
  logic                                                      esplit_old;
  logic                                                      esplit_new;
  logic                                                      esplit_made_q;
  logic                                                      unsplit_old;
  logic                                                      unsplit_new;
  logic                                                      unsplit_done;
  logic                                                      unsplit_drop;
  logic                                                      esplit_l2_restore;
  logic               [L2_BANK_IDX_W-1:0]                    esplit_l2_restore_bank;
  logic               [     L2_ROW_W-1:0]                    esplit_l2_restore_row;
  kc_upd_lpm_state_e                                         fail_next;
  kc_lpm_full_key_t                                          esplit_target_key;
  logic               [LPM_KEY_LEN_W-1:0]                    esplit_target_len;

  // entry merge
  logic                                                      emerge_want;
  logic                                                      emerge_search;
  logic                                                      child_visible;
  kc_lpm_l1_entry_t                                          child_q;
  // only the rows are read here
  /* verilator lint_off UNUSEDSIGNAL */
  kc_lpm_l1_ver_t                                            child_version;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      parent_found_q;
  logic               [     L1_IDX_W-1:0]                    parent_idx_q;
  kc_lpm_l1_entry_t                                          parent_q;
  // only the rows are read here
  /* verilator lint_off UNUSEDSIGNAL */
  kc_lpm_l1_ver_t                                            parent_version;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      emerge_merge;
  logic                                                      emerge_free;
  logic                                                      emerge_busy;
  logic               [     L2_BANKS-1:0]                    emerge_l2_we;
  logic               [     L2_ROW_W-1:0]                    emerge_l2_row          [ L2_BANKS];
  kc_lpm_l2_row_t                                            emerge_l2_data         [ L2_BANKS];
  logic                                                      emerge_l1_we;
  logic               [     L1_IDX_W-1:0]                    emerge_l1_idx;
  kc_lpm_l1_entry_t                                          emerge_l1_entry;
  logic                                                      emerge_l2_take;
  logic               [L2_BANK_IDX_W-1:0]                    emerge_l2_take_bank;
  logic               [     L2_ROW_W-1:0]                    emerge_l2_take_row;
  logic                                                      emerge_l2_release;
  logic               [L2_BANK_IDX_W-1:0]                    emerge_l2_release_bank;
  logic               [     L2_ROW_W-1:0]                    emerge_l2_release_row;
  logic                                                      emerge_parent;
  logic                                                      emerge_child;
  kc_lpm_full_key_t                                          search_key;
  logic               [L2_BANK_IDX_W-1:0]                    alloc_take_bank;
  logic               [     L2_ROW_W-1:0]                    alloc_take_row;
  logic               [L2_BANK_IDX_W-1:0]                    alloc_release_bank;
  logic               [     L2_ROW_W-1:0]                    alloc_release_row;
  logic               [LPM_KEY_LEN_W-1:0]                    search_key_len;

  // l1 defaults
  logic                                                      l1def_start;
  logic                                                      l1def_busy;
  logic                                                      l1def_we;
  logic               [     L1_IDX_W-1:0]                    l1def_idx;
  kc_lpm_l1_entry_t                                          l1def_entry;
  logic                                                      next_valid;
  logic               [LPM_KEY_LEN_W-1:0]                    next_len;
  logic               [    NEXTHOP_W-1:0]                    next_nexthop;
  logic                                                      l1_next_valid;
  logic               [LPM_KEY_LEN_W-1:0]                    l1_next_len;
  logic               [    NEXTHOP_W-1:0]                    l1_next_nexthop;

  assign parity  = ctrl_all_parity;
  assign cmd_key = {cmd_q.vrf, cmd_q.addr};
  assign version = l1_open_version(entry_q, parity);

  // command decode
  always_comb begin
    cmd_d = '0;
    cmd_d.insert = (ctrl_all_hdr.opcode == OP_LPM_INSERT);
    cmd_d.ipv6 = ctrl_all_hdr.flags[FLAG_LPM_IPV6];
    cmd_d.len = ctrl_all_hdr.arg[22:16];
    cmd_d.key_len = VrfKeyLen + LPM_KEY_LEN_W'(ctrl_all_hdr.arg[22:16]);
    cmd_d.vrf = ctrl_all_beats[0][VRF_W-1:0];
    cmd_d.nexthop = ctrl_all_hdr.arg[NEXTHOP_W-1:0];
    cmd_d.addr    = cmd_d.ipv6 ? ctrl_all_beats[1] :
        {ctrl_all_beats[1][L3_PART_W-1:0], {(LPM_ADDR_W - L3_PART_W) {1'b0}}};
    cmd_d.addr = cmd_d.addr & addr_mask(cmd_d.len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q          <= '0;
      op_route_q     <= 1'b0;
      op_split_q     <= 1'b0;
      split_target_q <= L3_SPLIT_RESET;
      split_range_q  <= 1'b0;
    end else if ((state_q == LPM_IDLE) && ctrl_lpm_start) begin
      cmd_q <= cmd_d;
      op_route_q     <= ((ctrl_all_hdr.opcode == OP_LPM_INSERT) ||
          (ctrl_all_hdr.opcode == OP_LPM_DELETE)) && (ctrl_all_beats[0][63:VRF_W] == '0);
      op_split_q <= (ctrl_all_hdr.opcode == OP_SET_SPLIT);
      split_target_q <= L3_ROW_W'(ctrl_all_hdr.arg[L3_ROW_W-1:0]);
      split_range_q <= (ctrl_all_hdr.arg[L3_ROW_W-1:0] <= L3_ROW_W'(L3_ROWS));
    end
  end

  assign len_ok = cmd_q.len <= (cmd_q.ipv6 ? LPM_LEN_W'(LPM_V6_LEN_MAX) : LPM_LEN_W'(LPM_V4_LEN_MAX));

  // an insert that fails after its entry split takes the split back before it answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esplit_made_q <= 1'b0;
    end else if ((state_q == LPM_ESPLIT_OLD) || (state_q == LPM_DONE)) begin
      esplit_made_q <= (state_q == LPM_ESPLIT_OLD);
    end
  end

  assign fail_next = esplit_made_q ? LPM_UNSPLIT_OLD : LPM_DONE;

  // sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LPM_IDLE: if (ctrl_lpm_start) state_d = LPM_DECODE;
      LPM_DECODE: begin
        if (op_split_q && split_range_q) state_d = LPM_SPLIT_WAIT;
        else if (!op_route_q || !len_ok || op_split_q) state_d = LPM_DONE;
        else if (cmd_q.len == '0) state_d = LPM_VRF_READ;
        else state_d = LPM_L1_SEARCH;
      end
      LPM_SPLIT_WAIT: begin
        if (alloc_ready) state_d = (alloc_split_ok || ctrl_lpm_txn_open) ? LPM_DONE : LPM_EVAC;
      end
      LPM_EVAC: if (evac_done) state_d = evac_change ? LPM_DONE : LPM_CLEAR;
      // rows and buckets freed by a failed command outside a transaction are cleared before it answers
      LPM_CLEAR: if (lpm_ctrl_settle_idle) state_d = LPM_DONE;
      LPM_VRF_READ: if (ports_idle) state_d = LPM_VRF_PLAN;
      LPM_VRF_PLAN: state_d = plan_fail ? LPM_DONE : LPM_APPLY;
      LPM_L1_SEARCH: begin
        if (search_valid) begin
          if (search_found) state_d = LPM_L2_READ;
          else if (cmd_q.insert) state_d = LPM_ALLOC_WAIT;
          else state_d = fail_next;
        end
      end
      LPM_L2_READ: if (ports_idle) state_d = LPM_PIVOT_SEARCH;
      LPM_PIVOT_SEARCH: if (pivot_valid) state_d = LPM_PIVOT_PICK;
      LPM_PIVOT_PICK: begin
        if (pivots.err) state_d = fail_next;
        else if (pivots.hit && pivots.pivot.bkt_valid) state_d = LPM_L3_READ;
        else if (cmd_q.insert) state_d = LPM_ALLOC_WAIT;
        else state_d = fail_next;
      end
      LPM_L3_READ: if (ports_idle) state_d = LPM_BUCKET_SEARCH;
      LPM_BUCKET_SEARCH: if (bucket_valid) state_d = LPM_BUCKET_PICK;
      LPM_BUCKET_PICK: begin
        if (merge_try) state_d = LPM_ANCHOR_READ;
        else if (split_need) state_d = LPM_SPLIT_WALK;
        else state_d = LPM_ALLOC_WAIT;
      end
      LPM_SPLIT_WALK: if (split_valid) state_d = LPM_ALLOC_WAIT;
      LPM_ANCHOR_READ: if (ports_idle) state_d = LPM_ANCHOR_PICK;
      LPM_ANCHOR_PICK: state_d = merge_fit ? LPM_ALLOC_WAIT : LPM_L3_READ;
      LPM_ALLOC_WAIT: if (alloc_ready) state_d = LPM_PLAN;
      LPM_PLAN: begin
        if (plan_retry) state_d = LPM_L3_READ;
        else if (plan_esplit) state_d = LPM_ESPLIT_WALK;
        else if (plan_fail) state_d = fail_next;
        else state_d = LPM_APPLY;
      end
      LPM_APPLY: state_d = LPM_APPLY_WAIT;
      LPM_APPLY_WAIT: begin
        if (ports_idle && !plan_busy && !l1def_busy) begin
          state_d = plan_l3_next ? LPM_APPLY_NEXT : (emerge_want ? LPM_EMERGE_SEARCH : LPM_DONE);
        end
      end
      LPM_APPLY_NEXT: state_d = LPM_APPLY_WAIT;
      LPM_ESPLIT_WALK: if (esplit_valid) state_d = LPM_ESPLIT_PLAN;
      LPM_ESPLIT_PLAN: state_d = esplit_ok ? LPM_ESPLIT_OLD : fail_next;
      LPM_ESPLIT_OLD: state_d = LPM_ESPLIT_OLD_WAIT;
      LPM_ESPLIT_OLD_WAIT: if (ports_idle && !esplit_busy && alloc_ready) state_d = LPM_ESPLIT_NEW;
      LPM_ESPLIT_NEW: state_d = LPM_ESPLIT_NEW_WAIT;
      // the insert starts over on the split entries
      LPM_ESPLIT_NEW_WAIT: if (ports_idle && !esplit_busy) state_d = LPM_DECODE;
      LPM_UNSPLIT_OLD: state_d = LPM_UNSPLIT_NEW;
      LPM_UNSPLIT_NEW: state_d = LPM_UNSPLIT_WAIT;
      LPM_UNSPLIT_WAIT: begin
        if (unsplit_done) state_d = ctrl_lpm_txn_open ? LPM_DONE : LPM_CLEAR;
      end
      LPM_EMERGE_SEARCH: begin
        if (search_valid) state_d = child_visible ? LPM_EMERGE_CHILD_READ : LPM_DONE;
      end
      LPM_EMERGE_CHILD_READ: if (ports_idle) state_d = LPM_EMERGE_PARENT_READ;
      LPM_EMERGE_PARENT_READ: if (ports_idle && alloc_ready) state_d = LPM_EMERGE_PLAN;
      LPM_EMERGE_PLAN: begin
        if (emerge_merge) state_d = LPM_EMERGE_PARENT;
        else if (emerge_free) state_d = LPM_EMERGE_CHILD;
        else state_d = LPM_DONE;
      end
      LPM_EMERGE_PARENT: state_d = LPM_EMERGE_CHILD;
      LPM_EMERGE_CHILD: state_d = LPM_EMERGE_WAIT;
      LPM_EMERGE_WAIT: if (ports_idle && !emerge_busy) state_d = LPM_DONE;
      LPM_DONE: state_d = LPM_IDLE;
      default: state_d = LPM_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LPM_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // l1 search
  kc_upd_lpm_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .l1_upd_entries(l1_upd_entries),
      .lpm_search_start(((state_q == LPM_DECODE) && (state_d == LPM_L1_SEARCH)) || emerge_search),
      .lpm_search_key(search_key),
      .lpm_search_key_len(search_key_len),
      .lpm_search_ipv6(cmd_q.ipv6),
      .lpm_search_parity(parity),
      .search_lpm_valid(search_valid),
      .search_lpm_found(search_found),
      .search_lpm_idx(search_idx),
      .search_lpm_entry(search_entry),
      .search_lpm_free_found(search_free_found),
      .search_lpm_free_idx(search_free_idx)
  );

  // the parent of an entry is the longest shorter entry covering its key
  assign emerge_want = !cmd_q.insert && (cmd_q.len != '0) && (entry_q.len != '0);
  assign emerge_search = (state_q == LPM_APPLY_WAIT) && (state_d == LPM_EMERGE_SEARCH);
  assign search_key = (state_q == LPM_APPLY_WAIT) ? entry_q.key : cmd_key;
  assign search_key_len = (state_q == LPM_APPLY_WAIT) ? (entry_q.len - 1'b1) : cmd_q.key_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_idx_q   <= '0;
      entry_q       <= '0;
      l1_free_q     <= 1'b0;
      l1_free_idx_q <= '0;
    end else if ((state_q == LPM_L1_SEARCH) && search_valid) begin
      entry_idx_q   <= search_idx;
      entry_q       <= search_found ? search_entry : '0;
      l1_free_q     <= search_free_found;
      l1_free_idx_q <= search_free_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_q        <= '0;
      parent_found_q <= 1'b0;
      parent_idx_q   <= '0;
      parent_q       <= '0;
    end else begin
      if (emerge_search) begin
        child_q <= l1_upd_entries[entry_idx_q];
      end
      if ((state_q == LPM_EMERGE_SEARCH) && search_valid) begin
        parent_found_q <= search_found;
        parent_idx_q   <= search_idx;
        parent_q       <= search_found ? search_entry : '0;
      end
    end
  end

  assign child_visible  = entry_visible(child_q.state, child_q.tag, parity);
  assign child_version  = l1_open_version(child_q, parity);
  assign parent_version = l1_open_version(parent_q, parity);

  // rows of the entry version, read together
  always_comb begin
    // the default of the version is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    kc_lpm_l1_ver_t search_version;
    /* verilator lint_on UNUSEDSIGNAL */
    search_version = l1_open_version(search_entry, parity);
    for (int b = 0; b < L2_BANKS; b++) begin
      cmd_l2_issue[b] = (state_q == LPM_L1_SEARCH) && search_valid && search_found &&
          search_version.row_valid[b];
      cmd_l2_row[b] = search_version.row[b];
      if (apply_start && plan_l2_we[b]) begin
        cmd_l2_issue[b] = 1'b1;
        cmd_l2_row[b]   = plan_l2_row[b];
      end
      if (esplit_l2_we[b]) begin
        cmd_l2_issue[b] = 1'b1;
        cmd_l2_row[b]   = esplit_l2_row[b];
      end
      if ((state_q == LPM_EMERGE_SEARCH) && (state_d == LPM_EMERGE_CHILD_READ) && child_version.row_valid[b]) begin
        cmd_l2_issue[b] = 1'b1;
        cmd_l2_row[b]   = child_version.row[b];
      end
      if ((state_q == LPM_EMERGE_CHILD_READ) && (state_d == LPM_EMERGE_PARENT_READ) && parent_found_q &&
          parent_version.row_valid[b]) begin
        cmd_l2_issue[b] = 1'b1;
        cmd_l2_row[b]   = parent_version.row[b];
      end
      if (emerge_l2_we[b]) begin
        cmd_l2_issue[b] = 1'b1;
        cmd_l2_row[b]   = emerge_l2_row[b];
      end
      if (evac_l2_issue[b]) begin
        cmd_l2_issue[b] = 1'b1;
        cmd_l2_row[b]   = evac_l2_row[b];
      end
    end
  end

  assign cmd_l2_write = apply_start || esplit_old || esplit_new || unsplit_old || emerge_parent ||
      (evac_active && evac_l2_write);

  kc_upd_lpm_walk u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lpm_walk_cmd         (cmd_q),
      .lpm_walk_parity      (parity),
      .lpm_walk_row_valid   (version.row_valid),
      .lpm_walk_l2_rows     (l2_rdata),
      .lpm_walk_l2_err      (l2_rerr),
      .lpm_walk_pivot_start ((state_q == LPM_L2_READ) && ports_idle),
      .walk_lpm_pivot_valid (pivot_valid),
      .walk_lpm_pivots      (pivots),
      .lpm_walk_l3_rows     (l3_rdata),
      .lpm_walk_l3_err      (l3_rerr_packed),
      .lpm_walk_half        (half_q),
      .lpm_walk_bucket_start((state_q == LPM_L3_READ) && ports_idle),
      .walk_lpm_bucket_valid(bucket_valid),
      .walk_lpm_bucket      (bucket)
  );

  // bucket read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (state_q == LPM_PIVOT_PICK) begin
      half_q <= pivots.pivot.bkt[0];
    end
  end

  always_comb begin
    for (int h = 0; h < L3_HALVES; h++) begin
      cmd_l3_issue[h] = (((state_q != LPM_L3_READ) && (state_d == LPM_L3_READ) &&
                          (cmd_q.ipv6 || (pivots.pivot.bkt[0] == 1'(h)))) ||
                         ((state_q == LPM_BUCKET_PICK) && (state_d == LPM_ANCHOR_READ) &&
                          (cmd_q.ipv6 || (anchor_c.pivot.bkt[0] == 1'(h)))));
      if (apply_l3 && plan_l3_we[h]) begin
        cmd_l3_issue[h] = 1'b1;
      end
      if (evac_l3_issue[h]) begin
        cmd_l3_issue[h] = 1'b1;
      end
    end
    cmd_l3_row = apply_l3 ? plan_l3_row : (state_q == LPM_BUCKET_PICK) ?
        anchor_c.pivot.bkt[L3_BKT_W-1:1] : pivots.pivot.bkt[L3_BKT_W-1:1];
    if (evac_active) begin
      cmd_l3_row = evac_l3_row;
    end
  end

  assign cmd_l3_write = apply_l3 || (evac_active && evac_l3_write);

  // vrf default read
  assign cmd_vrf_issue = ((state_q == LPM_DECODE) && (state_d == LPM_VRF_READ)) ||
      (apply_start && plan_vrf_we);
  assign cmd_vrf_write = apply_start;

  // free maps
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_probe
    assign probe_row[b] = version.row[b];
  end

  // after an evacuation the split moves with the settle that frees the old buckets
  assign split_we = ((state_q == LPM_SPLIT_WAIT) && alloc_ready && alloc_split_ok) ||
      (evac_done && (evac_code == RC_OK) && !evac_change) || (evac_settle_q && ctrl_all_txn_settle);

  // one map change of each kind per cycle, from whichever step runs
  always_comb begin
    alloc_take_bank    = plan_l2_take_bank;
    alloc_take_row     = plan_l2_take_row;
    alloc_release_bank = plan_l2_release_bank;
    alloc_release_row  = plan_l2_release_row;
    if (esplit_l2_take) begin
      alloc_take_bank = esplit_l2_take_bank;
      alloc_take_row  = esplit_l2_take_row;
    end else if (emerge_l2_take) begin
      alloc_take_bank = emerge_l2_take_bank;
      alloc_take_row  = emerge_l2_take_row;
    end else if (evac_l2_take) begin
      alloc_take_bank = evac_l2_take_bank;
      alloc_take_row  = evac_l2_take_row;
    end
    if (esplit_l2_release) begin
      alloc_release_bank = esplit_l2_release_bank;
      alloc_release_row  = esplit_l2_release_row;
    end else if (emerge_l2_release) begin
      alloc_release_bank = emerge_l2_release_bank;
      alloc_release_row  = emerge_l2_release_row;
    end else if (evac_l2_release) begin
      alloc_release_bank = evac_l2_release_bank;
      alloc_release_row  = evac_l2_release_row;
    end
  end

  kc_upd_lpm_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .lpm_alloc_ipv6(evac_active ? evac_ipv6 : cmd_q.ipv6),
      .lpm_alloc_l2_take(plan_l2_take || esplit_l2_take || emerge_l2_take || evac_l2_take),
      .lpm_alloc_l2_take_bank(alloc_take_bank),
      .lpm_alloc_l2_take_row(alloc_take_row),
      .lpm_alloc_l2_release(plan_l2_release || esplit_l2_release || emerge_l2_release || evac_l2_release),
      .lpm_alloc_l2_release_bank(alloc_release_bank),
      .lpm_alloc_l2_release_row(alloc_release_row),
      .lpm_alloc_l2_restore(esplit_l2_restore),
      .lpm_alloc_l2_restore_bank(esplit_l2_restore_bank),
      .lpm_alloc_l2_restore_row(esplit_l2_restore_row),
      .lpm_alloc_l2_probe_row(probe_row),
      .lpm_alloc_l3_take(plan_l3_take || evac_l3_take),
      .lpm_alloc_l3_take_bkt(evac_active ? evac_l3_take_bkt : plan_l3_take_bkt),
      .lpm_alloc_l3_take_ipv6(evac_active ? evac_ipv6 : cmd_q.ipv6),
      .lpm_alloc_l3_release(plan_l3_release || evac_l3_release),
      .lpm_alloc_l3_release_bkt(evac_active ? evac_l3_release_bkt : plan_l3_release_bkt),
      .lpm_alloc_l3_release_ipv6(evac_active ? evac_ipv6 : cmd_q.ipv6),
      .lpm_alloc_l3_probe_bkt((plan_kind_q == PLAN_MERGE) ? anchor_q.pivot.bkt : pivots.pivot.bkt),
      .ctrl_all_txn_settle(ctrl_all_txn_settle),
      .ctrl_all_txn_abort(maps_abort),
      .lpm_alloc_split_we(split_we),
      .lpm_alloc_split_target(split_target_q),
      .lpm_alloc_pick_target(evac_pick),
      .alloc_lpm_ready(alloc_ready),
      .alloc_lpm_l2_free(alloc_l2_free),
      .alloc_lpm_l2_row(alloc_l2_row),
      .alloc_lpm_l2_count(alloc_l2_count),
      .alloc_lpm_l2_private(alloc_l2_private),
      .alloc_lpm_l3_free(alloc_l3_free),
      .alloc_lpm_l3_bkt(alloc_l3_bkt),
      .alloc_lpm_l3_free_top(alloc_l3_free_top),
      .alloc_lpm_l3_bkt_top(alloc_l3_bkt_top),
      .alloc_lpm_l3_private(alloc_l3_private),
      .alloc_lpm_split_ok(alloc_split_ok),
      .alloc_lpm_split(split),
      .alloc_lpm_l3_free_map(alloc_l3_map),
      .alloc_settle_event(alloc_settle_event),
      .alloc_settle_l2_free_d(alloc_settle_l2_free_d),
      .alloc_settle_l2_free_q(alloc_settle_l2_free_q),
      .alloc_settle_l3_free_d(alloc_settle_l3_free_d),
      .alloc_settle_l3_free_q(alloc_settle_l3_free_q)
  );

  assign upd_all_lpm_split = split;

  // split evacuation: the family whose rows shrink moves its buckets out
  assign evac_active = (state_q == LPM_EVAC);
  assign evac_ipv6 = (split_target_q > split);

  // a failed move pass frees its copies through an abort of the free maps, which hold nothing else because no
  // transaction is open; the settle module clears the freed rows while the engine waits in LPM_CLEAR. A split
  // taken back outside a transaction has already freed its rows, and the abort only opens the clearing
  assign maps_abort = ctrl_all_txn_abort || evac_drop || unsplit_drop;
  assign unsplit_drop = unsplit_done && !ctrl_lpm_txn_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evac_settle_q <= 1'b0;
    end else if ((evac_done && evac_change) || ctrl_all_txn_settle || ctrl_all_txn_abort) begin
      evac_settle_q <= evac_done && evac_change;
    end
  end

  kc_upd_lpm_evac u_evac (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lpm_evac_start            ((state_q == LPM_SPLIT_WAIT) && (state_d == LPM_EVAC)),
      .lpm_evac_ipv6             (evac_ipv6),
      .lpm_evac_lo               (evac_ipv6 ? split : split_target_q),
      .lpm_evac_hi               (evac_ipv6 ? split_target_q : split),
      .lpm_evac_parity           (parity),
      .l1_upd_entries            (l1_upd_entries),
      .port_evac_idle            (ports_idle),
      .port_evac_l2_rdata        (l2_rdata),
      .port_evac_l2_rerr         (l2_rerr),
      .port_evac_l3_rdata        (l3_rdata),
      .port_evac_l3_rerr         (l3_rerr_packed),
      .alloc_evac_ready          (alloc_ready),
      .alloc_evac_l2_free        (alloc_l2_free),
      .alloc_evac_l2_row         (alloc_l2_row),
      .alloc_evac_l2_count       (alloc_l2_count),
      .alloc_evac_l3_free        (alloc_l3_free),
      .alloc_evac_l3_bkt         (alloc_l3_bkt),
      .alloc_evac_l3_map         (alloc_l3_map),
      .evac_lpm_done             (evac_done),
      .evac_lpm_code             (evac_code),
      .evac_lpm_change           (evac_change),
      .evac_alloc_pick           (evac_pick),
      .evac_alloc_drop           (evac_drop),
      .evac_lpm_l2_issue         (evac_l2_issue),
      .evac_lpm_l2_write         (evac_l2_write),
      .evac_lpm_l2_row           (evac_l2_row),
      .evac_lpm_l2_data          (evac_l2_data),
      .evac_lpm_l3_issue         (evac_l3_issue),
      .evac_lpm_l3_write         (evac_l3_write),
      .evac_lpm_l3_row           (evac_l3_row),
      .evac_lpm_l3_data          (evac_l3_data),
      .evac_lpm_l1_we            (evac_l1_we),
      .evac_lpm_l1_idx           (evac_l1_idx),
      .evac_lpm_l1_entry         (evac_l1_entry),
      .evac_alloc_l2_take        (evac_l2_take),
      .evac_alloc_l2_take_bank   (evac_l2_take_bank),
      .evac_alloc_l2_take_row    (evac_l2_take_row),
      .evac_alloc_l2_release     (evac_l2_release),
      .evac_alloc_l2_release_bank(evac_l2_release_bank),
      .evac_alloc_l2_release_row (evac_l2_release_row),
      .evac_alloc_l3_take        (evac_l3_take),
      .evac_alloc_l3_take_bkt    (evac_l3_take_bkt),
      .evac_alloc_l3_release     (evac_l3_release),
      .evac_alloc_l3_release_bkt (evac_l3_release_bkt)
  );

  // a full bucket is split, or rewritten when it holds dead slots
  assign split_need = cmd_q.insert && !bucket.err && !bucket.free &&
      (!bucket.hit || (!bucket.hit_pending && (bucket.hit_nexthop != cmd_q.nexthop)));
  assign split_start = (state_q == LPM_BUCKET_PICK) && split_need && !merge_try;

  kc_upd_lpm_split u_split (
      .clk                (clk),
      .rst_n              (rst_n),
      .lpm_split_start    (state_q == LPM_BUCKET_PICK),
      .lpm_split_add      (cmd_q.insert),
      .lpm_split_walk     (split_need),
      .lpm_split_cmd      (cmd_q),
      .lpm_split_parity   (parity),
      .lpm_split_l3_rows  (l3_rdata),
      .lpm_split_half     (half_q),
      .lpm_split_pivot_len(pivots.pivot.len),
      .lpm_split_drop     (bucket.hit),
      .lpm_split_drop_slot(bucket.hit_slot),
      .split_lpm_valid    (split_valid),
      .split_lpm_found    (split_found),
      .split_lpm_len      (split_len),
      .split_lpm_key      (split_key),
      .split_lpm_under    (split_under),
      .split_lpm_live     (split_live),
      .split_lpm_keys     (split_keys),
      .split_lpm_lens     (split_lens),
      .split_lpm_nexthops (split_nexthops)
  );

  // anchor of the route's pivot, among the rows read for the command
  always_comb begin
    anchor_c = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        kc_lpm_pivot_t pivot;
        pivot = l2_rdata[b][p];
        if (version.row_valid[b] && pivot.valid && (pivot.len < pivots.pivot.len) &&
            (((pivot.key ^ pivots.pivot.key) & key_mask(
                pivot.len
            )) == '0) && (!anchor_c.found || (pivot.len > anchor_c.pivot.len))) begin
          anchor_c.found = 1'b1;
          anchor_c.bank  = L2_BANK_IDX_W'(b);
          anchor_c.slot  = L2_PIVOT_IDX_W'(p);
          anchor_c.pivot = pivot;
        end
      end
    end
  end

  // a delete that leaves routes in its bucket tries to merge them into the anchor's bucket
  assign merge_try = (state_q == LPM_BUCKET_PICK) && !cmd_q.insert && bucket.hit && !bucket.last &&
      !bucket.err && anchor_c.found && anchor_c.pivot.bkt_valid && !merge_block_q;

  always_comb begin
    logic [L3_SLOT_IDX_W+1:0] count;
    logic err;
    count = (L3_SLOT_IDX_W + 2)'($countones(split_live));
    err   = cmd_q.ipv6 ? (|l3_rerr_packed) : (|l3_rerr_packed[anchor_q.pivot.bkt[0]]);
    for (int s = 0; s < L3_SLOTS; s++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      kc_lpm_route_t route;
      /* verilator lint_on UNUSEDSIGNAL */
      route = cmd_q.ipv6 ? l3_rdata[0][s] : l3_rdata[anchor_q.pivot.bkt[0]][s];
      if (entry_visible(route.state, route.tag, parity)) begin
        count = count + 1'b1;
      end
    end
    merge_fit = (count <= (L3_SLOT_IDX_W + 2)'(L3_SLOTS)) && !err;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_q      <= '0;
      merge_block_q <= 1'b0;
    end else begin
      if (state_q == LPM_BUCKET_PICK) begin
        anchor_q <= anchor_c;
      end
      if (state_q == LPM_DECODE) begin
        merge_block_q <= 1'b0;
      end else if ((state_d == LPM_L3_READ) &&
                   ((state_q == LPM_ANCHOR_PICK) || (state_q == LPM_PLAN))) begin
        merge_block_q <= 1'b1;
      end
    end
  end

  // kind of change, fixed once the reads are done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_kind_q <= PLAN_NONE;
    end else if (state_q == LPM_DECODE) begin
      plan_kind_q <= PLAN_NONE;
    end else if ((state_q == LPM_L1_SEARCH) && search_valid && !search_found) begin
      plan_kind_q <= PLAN_TOP;
    end else if (state_q == LPM_PIVOT_PICK) begin
      plan_kind_q <= !pivots.hit ? PLAN_ROOT : (pivots.pivot.bkt_valid ? PLAN_SLOT : PLAN_BUCKET);
    end else if (split_start) begin
      plan_kind_q <= PLAN_SPLIT;
    end else if ((state_q == LPM_ANCHOR_PICK) && merge_fit) begin
      plan_kind_q <= PLAN_MERGE;
    end else if ((state_q == LPM_ANCHOR_PICK) || ((state_q == LPM_PLAN) && plan_retry)) begin
      plan_kind_q <= PLAN_SLOT;
    end
  end

  assign apply_start = (state_q == LPM_APPLY);
  assign apply_l3 = apply_start || (state_q == LPM_APPLY_NEXT);

  kc_upd_lpm_plan u_plan (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lpm_plan_state          (state_q),
      .lpm_plan_kind           (plan_kind_q),
      .lpm_plan_cmd            (cmd_q),
      .lpm_plan_parity         (parity),
      .ctrl_all_log_space      (ctrl_all_log_space),
      .lpm_plan_entry          (entry_q),
      .lpm_plan_entry_idx      (entry_idx_q),
      .lpm_plan_l1_free        (l1_free_q),
      .lpm_plan_l1_free_idx    (l1_free_idx_q),
      .walk_plan_pivots        (pivots),
      .walk_plan_bucket        (bucket),
      .split_plan_found        (split_found),
      .split_plan_len          (split_len),
      .split_plan_key          (split_key),
      .split_plan_under        (split_under),
      .split_plan_live         (split_live),
      .split_plan_keys         (split_keys),
      .split_plan_lens         (split_lens),
      .split_plan_nexthops     (split_nexthops),
      .lpm_plan_anchor         (anchor_q),
      .port_plan_l2_rdata      (l2_rdata),
      .port_plan_l3_rdata      (l3_rdata),
      .port_plan_vrf_rdata     (vrf_rdata),
      .port_plan_vrf_rerr      (vrf_rerr),
      .alloc_plan_l2_free      (alloc_l2_free),
      .alloc_plan_l2_row       (alloc_l2_row),
      .alloc_plan_l2_count     (alloc_l2_count),
      .alloc_plan_l2_private   (alloc_l2_private),
      .alloc_plan_l3_free      (alloc_l3_free),
      .alloc_plan_l3_bkt       (alloc_l3_bkt),
      .alloc_plan_l3_free_top  (alloc_l3_free_top),
      .alloc_plan_l3_bkt_top   (alloc_l3_bkt_top),
      .alloc_plan_l3_private   (alloc_l3_private),
      .plan_lpm_code           (plan_code),
      .plan_lpm_fail           (plan_fail),
      .plan_lpm_busy           (plan_busy),
      .plan_lpm_retry          (plan_retry),
      .plan_lpm_esplit         (plan_esplit),
      .plan_lpm_next_valid     (next_valid),
      .plan_lpm_next_len       (next_len),
      .plan_lpm_next_nexthop   (next_nexthop),
      .plan_lpm_l3_next        (plan_l3_next),
      .plan_ctrl_log_valid     (lpm_ctrl_log_valid),
      .plan_ctrl_log_row       (lpm_ctrl_log_row),
      .plan_all_l1_we          (plan_l1_we),
      .plan_all_l1_idx         (plan_l1_idx),
      .plan_all_l1_entry       (plan_l1_entry),
      .plan_all_l2_we          (plan_l2_we),
      .plan_all_l2_row         (plan_l2_row),
      .plan_all_l2_data        (plan_l2_data),
      .plan_all_l2_take        (plan_l2_take),
      .plan_all_l2_take_bank   (plan_l2_take_bank),
      .plan_all_l2_take_row    (plan_l2_take_row),
      .plan_all_l2_release     (plan_l2_release),
      .plan_all_l2_release_bank(plan_l2_release_bank),
      .plan_all_l2_release_row (plan_l2_release_row),
      .plan_all_l3_we          (plan_l3_we),
      .plan_all_l3_row         (plan_l3_row),
      .plan_all_l3_mask        (plan_l3_mask),
      .plan_all_l3_data        (plan_l3_data),
      .plan_all_l3_take        (plan_l3_take),
      .plan_all_l3_take_bkt    (plan_l3_take_bkt),
      .plan_all_l3_release     (plan_l3_release),
      .plan_all_l3_release_bkt (plan_l3_release_bkt),
      .plan_all_vrf_we         (plan_vrf_we),
      .plan_all_vrf_data       (plan_vrf_data),
      .plan_all_vrf_mask       (plan_vrf_mask)
  );

  // entry split, planned on the rows read for the command
  assign esplit_old = (state_q == LPM_ESPLIT_OLD);
  assign esplit_new = (state_q == LPM_ESPLIT_NEW);
  assign unsplit_old = (state_q == LPM_UNSPLIT_OLD);
  assign unsplit_new = (state_q == LPM_UNSPLIT_NEW);
  assign unsplit_done = (state_q == LPM_UNSPLIT_WAIT) && ports_idle && !esplit_busy;
  assign esplit_target_key = (plan_kind_q == PLAN_SPLIT) ? pivots.pivot.key : (cmd_key & key_mask(
      VrfKeyLen
  ));
  assign esplit_target_len = (plan_kind_q == PLAN_SPLIT) ? pivots.pivot.len : VrfKeyLen;

  kc_upd_lpm_esplit u_esplit (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .lpm_esplit_start            ((state_q == LPM_PLAN) && plan_esplit),
      .lpm_esplit_ipv6             (cmd_q.ipv6),
      .lpm_esplit_parity           (parity),
      .lpm_esplit_entry            (entry_q),
      .lpm_esplit_entry_idx        (entry_idx_q),
      .lpm_esplit_l1_free          (l1_free_q),
      .lpm_esplit_l1_free_idx      (l1_free_idx_q),
      .lpm_esplit_target_key       (esplit_target_key),
      .lpm_esplit_target_len       (esplit_target_len),
      .port_esplit_l2_rdata        (l2_rdata),
      .alloc_esplit_l2_count       (alloc_l2_count),
      .alloc_esplit_l2_row         (alloc_l2_row),
      .alloc_esplit_l2_private     (alloc_l2_private),
      .lpm_esplit_check            (state_q == LPM_ESPLIT_PLAN),
      .lpm_esplit_apply_old        (esplit_old),
      .lpm_esplit_apply_new        (esplit_new),
      .lpm_esplit_undo_old         (unsplit_old),
      .lpm_esplit_undo_new         (unsplit_new),
      .esplit_lpm_valid            (esplit_valid),
      .esplit_lpm_ok               (esplit_ok),
      .esplit_lpm_busy             (esplit_busy),
      .esplit_lpm_l2_we            (esplit_l2_we),
      .esplit_lpm_l2_row           (esplit_l2_row),
      .esplit_lpm_l2_data          (esplit_l2_data),
      .esplit_lpm_l1_we            (esplit_l1_we),
      .esplit_lpm_l1_idx           (esplit_l1_idx),
      .esplit_lpm_l1_entry         (esplit_l1_entry),
      .esplit_alloc_l2_take        (esplit_l2_take),
      .esplit_alloc_l2_take_bank   (esplit_l2_take_bank),
      .esplit_alloc_l2_take_row    (esplit_l2_take_row),
      .esplit_alloc_l2_release     (esplit_l2_release),
      .esplit_alloc_l2_release_bank(esplit_l2_release_bank),
      .esplit_alloc_l2_release_row (esplit_l2_release_row),
      .esplit_alloc_l2_restore     (esplit_l2_restore),
      .esplit_alloc_l2_restore_bank(esplit_l2_restore_bank),
      .esplit_alloc_l2_restore_row (esplit_l2_restore_row)
  );

  // l1 defaults of longer entries; the command's own entry is never among them, so the sweep may start
  // before the plan's l1 write
  assign l1def_start = (state_q == LPM_PLAN) && !plan_fail;
  assign l1_next_valid = next_valid || version.def_valid;
  assign l1_next_len = next_valid ? next_len : version.def_len;
  assign l1_next_nexthop = next_valid ? next_nexthop : version.def_nexthop;

  kc_upd_lpm_l1def u_l1def (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .l1_upd_entries        (l1_upd_entries),
      .lpm_l1def_start       (l1def_start),
      .lpm_l1def_insert      (cmd_q.insert),
      .lpm_l1def_ipv6        (cmd_q.ipv6),
      .lpm_l1def_parity      (parity),
      .lpm_l1def_key         (cmd_key),
      .lpm_l1def_key_len     (cmd_q.key_len),
      .lpm_l1def_nexthop     (cmd_q.nexthop),
      .lpm_l1def_next_valid  (l1_next_valid),
      .lpm_l1def_next_len    (l1_next_len),
      .lpm_l1def_next_nexthop(l1_next_nexthop),
      .l1def_lpm_busy        (l1def_busy),
      .l1def_lpm_l1_we       (l1def_we),
      .l1def_lpm_l1_idx      (l1def_idx),
      .l1def_lpm_l1_entry    (l1def_entry)
  );

  // entry merge into the parent after a delete, or the free of an entry left without routes
  assign emerge_parent = (state_q == LPM_EMERGE_PARENT);
  assign emerge_child  = (state_q == LPM_EMERGE_CHILD);

  kc_upd_lpm_emerge u_emerge (
      .clk(clk),
      .rst_n(rst_n),
      .lpm_emerge_parity(parity),
      .lpm_emerge_child(child_q),
      .lpm_emerge_child_idx(entry_idx_q),
      .lpm_emerge_parent_found(parent_found_q),
      .lpm_emerge_parent(parent_q),
      .lpm_emerge_parent_idx(parent_idx_q),
      .port_emerge_l2_rdata(l2_rdata),
      .port_emerge_l2_rerr(l2_rerr),
      .alloc_emerge_l2_count(alloc_l2_count),
      .alloc_emerge_l2_row(alloc_l2_row),
      .lpm_emerge_child_capture    ((state_q == LPM_EMERGE_CHILD_READ) && (state_d == LPM_EMERGE_PARENT_READ)),
      .lpm_emerge_check(state_q == LPM_EMERGE_PLAN),
      .lpm_emerge_apply_parent(emerge_parent),
      .lpm_emerge_apply_child(emerge_child),
      .emerge_lpm_merge(emerge_merge),
      .emerge_lpm_free(emerge_free),
      .emerge_lpm_busy(emerge_busy),
      .emerge_lpm_l2_we(emerge_l2_we),
      .emerge_lpm_l2_row(emerge_l2_row),
      .emerge_lpm_l2_data(emerge_l2_data),
      .emerge_lpm_l1_we(emerge_l1_we),
      .emerge_lpm_l1_idx(emerge_l1_idx),
      .emerge_lpm_l1_entry(emerge_l1_entry),
      .emerge_alloc_l2_take(emerge_l2_take),
      .emerge_alloc_l2_take_bank(emerge_l2_take_bank),
      .emerge_alloc_l2_take_row(emerge_l2_take_row),
      .emerge_alloc_l2_release(emerge_l2_release),
      .emerge_alloc_l2_release_bank(emerge_l2_release_bank),
      .emerge_alloc_l2_release_row(emerge_l2_release_row)
  );

  // l1 write
  always_comb begin
    upd_l1_we    = apply_start && plan_l1_we;
    upd_l1_idx   = plan_l1_idx;
    upd_l1_entry = plan_l1_entry;
    if (esplit_l1_we) begin
      upd_l1_we    = 1'b1;
      upd_l1_idx   = esplit_l1_idx;
      upd_l1_entry = esplit_l1_entry;
    end else if (emerge_l1_we) begin
      upd_l1_we    = 1'b1;
      upd_l1_idx   = emerge_l1_idx;
      upd_l1_entry = emerge_l1_entry;
    end else if (l1def_we) begin
      upd_l1_we    = 1'b1;
      upd_l1_idx   = l1def_idx;
      upd_l1_entry = l1def_entry;
    end else if (evac_l1_we) begin
      upd_l1_we    = 1'b1;
      upd_l1_idx   = evac_l1_idx;
      upd_l1_entry = evac_l1_entry;
    end
  end

  // result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q   <= RC_OK;
      change_q <= 1'b0;
    end else begin
      unique case (state_q)
        LPM_DECODE: begin
          code_q   <= (!op_route_q && !op_split_q) || (op_split_q && !split_range_q) ?
              RC_BAD_COMMAND : (!len_ok && op_route_q ? RC_UNSUPPORTED_MASK : RC_OK);
          change_q <= 1'b0;
        end
        LPM_SPLIT_WAIT: begin
          if (alloc_ready) begin
            code_q <= alloc_split_ok ? RC_OK : RC_TABLE_FULL;
          end
        end
        LPM_EVAC: begin
          if (evac_done) begin
            code_q   <= evac_code;
            change_q <= evac_change;
          end
        end
        LPM_L1_SEARCH: begin
          if (search_valid && !search_found && !cmd_q.insert) begin
            code_q <= RC_NOT_FOUND;
          end
        end
        LPM_PIVOT_PICK: begin
          if (pivots.err) begin
            code_q <= RC_UNCORRECTABLE;
          end else if (!cmd_q.insert && !(pivots.hit && pivots.pivot.bkt_valid)) begin
            code_q <= RC_NOT_FOUND;
          end
        end
        LPM_PLAN, LPM_VRF_PLAN: begin
          code_q   <= plan_code;
          change_q <= !plan_fail;
        end
        LPM_ESPLIT_PLAN: begin
          if (!esplit_ok) begin
            code_q <= RC_TABLE_FULL;
          end
        end
        default: ;
      endcase
    end
  end

  assign lpm_ctrl_done = (state_q == LPM_DONE);
  assign lpm_ctrl_code = code_q;
  assign lpm_ctrl_change = change_q;

  // maintenance ports
  assign ports_idle = (&l2_idle) && (&l3_idle) && vrf_idle;

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_port
    kc_upd_lpm_port #(
        .SLOT_W(L2_PIVOT_W),
        .SLOTS (L2_PIVOTS),
        .ROWS  (L2_ROWS)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .lpm_port_issue(cmd_l2_issue[b] || settle_l2_issue[b]),
        .lpm_port_write(cmd_l2_write || settle_l2_issue[b]),
        .lpm_port_row(settle_l2_issue[b] ? settle_l2_row[b] : cmd_l2_row[b]),
        .lpm_port_wmask('1),
        .lpm_port_wdata     (settle_l2_issue[b] ? '0 : evac_active ? evac_l2_data[b] : emerge_parent ? emerge_l2_data[b] :
                             ((esplit_old || esplit_new || unsplit_old) ? esplit_l2_data[b] : plan_l2_data[b])),
        .port_lpm_idle(l2_idle[b]),
        .port_lpm_done(l2_done[b]),
        .port_lpm_rdata(l2_rdata[b]),
        .port_lpm_rerr(l2_rerr[b]),
        .upd_tmem_mnt_req(upd_tmem_l2_mnt_req[b]),
        .upd_tmem_mnt_write(upd_tmem_l2_mnt_write[b]),
        .upd_tmem_mnt_row(upd_tmem_l2_mnt_row[b]),
        .upd_tmem_mnt_wmask(upd_tmem_l2_mnt_wmask[b]),
        .upd_tmem_mnt_wdata(upd_tmem_l2_mnt_wdata[b]),
        .tmem_upd_mnt_gnt(tmem_upd_l2_mnt_gnt[b]),
        .tmem_upd_mnt_rvalid(tmem_upd_l2_mnt_rvalid[b]),
        .tmem_upd_mnt_rdata(tmem_upd_l2_mnt_rdata[b]),
        .tmem_upd_mnt_rerr(tmem_upd_l2_mnt_rerr[b]),
        .tmem_upd_mnt_wdone(tmem_upd_l2_mnt_wdone[b])
    );
  end

  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3_port
    logic                          issue;
    logic                          write;
    logic           [L3_ROW_W-1:0] row;
    logic           [L3_SLOTS-1:0] wmask;
    kc_lpm_l3_row_t                wdata;

    // settle lanes run only while no command does
    assign issue = cmd_l3_issue[h] || settle_l3_issue[h];
    assign write = settle_l3_issue[h] ? settle_l3_write[h] : cmd_l3_write;
    assign row = settle_l3_issue[h] ? settle_l3_row[h] : cmd_l3_row;
    assign wmask = settle_l3_issue[h] ? settle_l3_wmask[h] : (evac_active ? '1 : plan_l3_mask);
    assign wdata = settle_l3_issue[h] ? settle_l3_wdata[h] : (evac_active ? evac_l3_data[h] : plan_l3_data[h]);

    kc_upd_lpm_port #(
        .SLOT_W(L3_SLOT_W),
        .SLOTS (L3_SLOTS),
        .ROWS  (L3_ROWS)
    ) u_port (
        .clk                (clk),
        .rst_n              (rst_n),
        .lpm_port_issue     (issue),
        .lpm_port_write     (write),
        .lpm_port_row       (row),
        .lpm_port_wmask     (wmask),
        .lpm_port_wdata     (wdata),
        .port_lpm_idle      (l3_idle[h]),
        .port_lpm_done      (l3_done[h]),
        .port_lpm_rdata     (l3_rdata[h]),
        .port_lpm_rerr      (l3_rerr[h]),
        .upd_tmem_mnt_req   (upd_tmem_l3_mnt_req[h]),
        .upd_tmem_mnt_write (upd_tmem_l3_mnt_write[h]),
        .upd_tmem_mnt_row   (upd_tmem_l3_mnt_row[h]),
        .upd_tmem_mnt_wmask (upd_tmem_l3_mnt_wmask[h]),
        .upd_tmem_mnt_wdata (upd_tmem_l3_mnt_wdata[h]),
        .tmem_upd_mnt_gnt   (tmem_upd_l3_mnt_gnt[h]),
        .tmem_upd_mnt_rvalid(tmem_upd_l3_mnt_rvalid[h]),
        .tmem_upd_mnt_rdata (tmem_upd_l3_mnt_rdata[h]),
        .tmem_upd_mnt_rerr  (tmem_upd_l3_mnt_rerr[h]),
        .tmem_upd_mnt_wdone (tmem_upd_l3_mnt_wdone[h])
    );

    assign l3_rerr_packed[h] = l3_rerr[h];
  end

  kc_upd_lpm_port #(
      .SLOT_W(VRF_DEF_W),
      .SLOTS (VRF_FAMILIES),
      .ROWS  (VRF_N)
  ) u_vrf_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .lpm_port_issue     (cmd_vrf_issue || settle_vrf_issue),
      .lpm_port_write     (settle_vrf_issue ? settle_vrf_write : cmd_vrf_write),
      .lpm_port_row       (settle_vrf_issue ? settle_vrf_row : cmd_q.vrf),
      .lpm_port_wmask     (settle_vrf_issue ? settle_vrf_wmask : plan_vrf_mask),
      .lpm_port_wdata     (settle_vrf_issue ? settle_vrf_wdata : plan_vrf_data),
      .port_lpm_idle      (vrf_idle),
      .port_lpm_done      (vrf_done),
      .port_lpm_rdata     (vrf_rdata),
      .port_lpm_rerr      (vrf_rerr),
      .upd_tmem_mnt_req   (upd_tmem_vrf_mnt_req),
      .upd_tmem_mnt_write (upd_tmem_vrf_mnt_write),
      .upd_tmem_mnt_row   (upd_tmem_vrf_mnt_row),
      .upd_tmem_mnt_wmask (upd_tmem_vrf_mnt_wmask),
      .upd_tmem_mnt_wdata (upd_tmem_vrf_mnt_wdata),
      .tmem_upd_mnt_gnt   (tmem_upd_vrf_mnt_gnt),
      .tmem_upd_mnt_rvalid(tmem_upd_vrf_mnt_rvalid),
      .tmem_upd_mnt_rdata (tmem_upd_vrf_mnt_rdata),
      .tmem_upd_mnt_rerr  (tmem_upd_vrf_mnt_rerr),
      .tmem_upd_mnt_wdone (tmem_upd_vrf_mnt_wdone)
  );

  // settle and abort of logged rows
  kc_upd_lpm_settle u_settle (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lpm_settle_enable     ((state_q == LPM_IDLE) || (state_q == LPM_CLEAR)),
      .ctrl_lpm_settle_valid (ctrl_lpm_settle_valid),
      .ctrl_all_settle_abort (ctrl_all_settle_abort),
      .ctrl_all_settle_row   (ctrl_all_settle_row),
      .lpm_ctrl_settle_ready (lpm_ctrl_settle_ready),
      .lpm_ctrl_settle_idle  (lpm_ctrl_settle_idle),
      .ctrl_all_txn_settle   (ctrl_all_txn_settle),
      .ctrl_all_txn_abort    (maps_abort),
      .alloc_settle_event    (alloc_settle_event),
      .alloc_settle_l2_free_d(alloc_settle_l2_free_d),
      .alloc_settle_l2_free_q(alloc_settle_l2_free_q),
      .alloc_settle_l3_free_d(alloc_settle_l3_free_d),
      .alloc_settle_l3_free_q(alloc_settle_l3_free_q),
      .settle_l2_issue       (settle_l2_issue),
      .settle_l2_row         (settle_l2_row),
      .l2_settle_idle        (l2_idle),
      .l2_settle_done        (l2_done),
      .settle_l3_issue       (settle_l3_issue),
      .settle_l3_write       (settle_l3_write),
      .settle_l3_row         (settle_l3_row),
      .settle_l3_wmask       (settle_l3_wmask),
      .settle_l3_wdata       (settle_l3_wdata),
      .l3_settle_idle        (l3_idle),
      .l3_settle_done        (l3_done),
      .l3_settle_rdata       (l3_rdata),
      .l3_settle_rerr        (l3_rerr),
      .settle_vrf_issue      (settle_vrf_issue),
      .settle_vrf_write      (settle_vrf_write),
      .settle_vrf_row        (settle_vrf_row),
      .settle_vrf_wmask      (settle_vrf_wmask),
      .settle_vrf_wdata      (settle_vrf_wdata),
      .vrf_settle_done       (vrf_done),
      .vrf_settle_rdata      (vrf_rdata),
      .vrf_settle_rerr       (vrf_rerr)
  );

endmodule
