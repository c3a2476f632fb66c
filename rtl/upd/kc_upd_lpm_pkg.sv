package kc_upd_lpm_pkg;
  import kc_pkg::*;

  localparam int CMD_BEATS_MAX = 11;
  localparam int LOG_SPACE_W = 9;
  localparam int L1_PIVOTS = L2_BANKS * L2_PIVOTS;
  localparam int L1_PIVOT_IDX_W = $clog2(L1_PIVOTS);
  localparam int PLAN_LOG_W = 2;
  localparam int L2_RESERVE = 8;
  localparam int SPLIT_KEYS = L3_SLOTS + 1;
  localparam int ENTRY_MERGE_LIMIT = 48;

  typedef enum logic [5:0] {
    LPM_IDLE,
    LPM_DECODE,
    LPM_SPLIT_WAIT,
    LPM_EVAC,
    LPM_CLEAR,
    LPM_VRF_READ,
    LPM_VRF_PLAN,
    LPM_L1_SEARCH,
    LPM_L2_READ,
    LPM_PIVOT_SEARCH,
    LPM_PIVOT_PICK,
    LPM_L3_READ,
    LPM_BUCKET_SEARCH,
    LPM_BUCKET_PICK,
    LPM_SPLIT_WALK,
    LPM_ANCHOR_READ,
    LPM_ANCHOR_PICK,
    LPM_ALLOC_WAIT,
    LPM_PLAN,
    LPM_APPLY,
    LPM_APPLY_WAIT,
    LPM_APPLY_NEXT,
    LPM_ESPLIT_WALK,
    LPM_ESPLIT_PLAN,
    LPM_ESPLIT_OLD,
    LPM_ESPLIT_OLD_WAIT,
    LPM_ESPLIT_NEW,
    LPM_ESPLIT_NEW_WAIT,
    LPM_UNSPLIT_OLD,
    LPM_UNSPLIT_NEW,
    LPM_UNSPLIT_WAIT,
    LPM_EMERGE_SEARCH,
    LPM_EMERGE_CHILD_READ,
    LPM_EMERGE_PARENT_READ,
    LPM_EMERGE_PLAN,
    LPM_EMERGE_PARENT,
    LPM_EMERGE_CHILD,
    LPM_EMERGE_WAIT,
    LPM_DONE
  } kc_upd_lpm_state_e;

  // decoded route command
  typedef struct packed {
    logic                     insert;
    logic                     ipv6;
    logic [LPM_LEN_W-1:0]     len;
    logic [LPM_KEY_LEN_W-1:0] key_len;
    logic [VRF_W-1:0]         vrf;
    logic [LPM_ADDR_W-1:0]    addr;
    logic [NEXTHOP_W-1:0]     nexthop;
  } kc_upd_lpm_cmd_t;

  // kinds of change a route command makes
  typedef enum logic [2:0] {
    PLAN_NONE,
    PLAN_SLOT,
    PLAN_BUCKET,
    PLAN_ROOT,
    PLAN_TOP,
    PLAN_SPLIT,
    PLAN_MERGE
  } kc_upd_lpm_plan_e;

  // anchor of a pivot: the longest shorter pivot of the entry that covers it
  typedef struct packed {
    logic                      found;
    logic [L2_BANK_IDX_W-1:0]  bank;
    logic [L2_PIVOT_IDX_W-1:0] slot;
    kc_lpm_pivot_t             pivot;
  } kc_upd_lpm_anchor_t;

  // outcome of the bucket compare
  typedef struct packed {
    logic                     hit;
    logic [L3_SLOT_IDX_W-1:0] hit_slot;
    logic                     hit_pending;
    logic [NEXTHOP_W-1:0]     hit_nexthop;
    logic                     free;
    logic [L3_SLOT_IDX_W-1:0] free_slot;
    logic                     logged;
    logic                     last;
    logic                     err;
  } kc_upd_lpm_bucket_t;

  // outcome of the pivot compare
  typedef struct packed {
    logic                                    hit;
    logic [L2_BANK_IDX_W-1:0]                hit_bank;
    logic [L2_PIVOT_IDX_W-1:0]               hit_slot;
    kc_lpm_pivot_t                           pivot;
    logic [L2_BANKS-1:0]                     row_free;
    logic [L2_BANKS-1:0][L2_PIVOT_IDX_W:0]   row_pivots;
    logic [L1_PIVOT_IDX_W:0]                 pivot_count;
    logic [L2_BANKS-1:0][L2_PIVOT_IDX_W-1:0] free_slot;
    logic                                    err;
  } kc_upd_lpm_pivots_t;

  // key mask of a prefix length, msb-aligned
  function automatic kc_lpm_full_key_t key_mask(input logic [LPM_KEY_LEN_W-1:0] len);
    return ~({LPM_KEY_W{1'b1}} >> len);
  endfunction

  function automatic logic [LPM_ADDR_W-1:0] addr_mask(input logic [LPM_LEN_W-1:0] len);
    return ~({LPM_ADDR_W{1'b1}} >> len);
  endfunction

  // the l1 version a change of the open transaction builds on
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kc_lpm_l1_ver_t l1_open_version(input kc_lpm_l1_entry_t entry,
                                                     input logic parity);
    return (entry.next_valid && (entry.next_tag == parity)) ? entry.nxt : entry.cur;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
