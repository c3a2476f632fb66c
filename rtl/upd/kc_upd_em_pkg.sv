package kc_upd_em_pkg;
  import kc_pkg::*;

  localparam int UPD_LANES = EM_CAND;
  localparam int UPD_LANE_IDX_W = $clog2(UPD_LANES);
  localparam int UPD_PLAN_ROWS_W = $clog2(EM_CAND + 1);
  localparam int UPD_BOUND_W = $clog2(CUCKOO_BOUND_MAX + 1);
  localparam int UPD_LOG_SPACE_W = $clog2(TXN_LOG_DEPTH + 1);

  typedef enum logic [3:0] {
    EM_IDLE,
    EM_HASH_MIX,
    EM_HASH_BUCKET,
    EM_READ,
    EM_DECIDE,
    EM_PLAN,
    EM_APPLY,
    EM_CH_EVAL,
    EM_CH_COPY,
    EM_CH_WRITE,
    EM_CH_HASH,
    EM_RB_ISSUE,
    EM_RB_READ,
    EM_RB_COPY,
    EM_RB_WRITE,
    EM_CH_END
  } kc_upd_em_state_e;

  // command entry
  typedef struct packed {
    logic                     wide;
    logic                     is_static;
    logic [EM_RESULT_W-1:0]   result;
    logic [EM_KEY_WIDE_W-1:0] key;
    logic                     parity;
    logic                     gen_a;
    logic                     gen_b;
  } kc_upd_em_cmd_t;

  // stash lookup of the command key
  typedef struct packed {
    logic                   hit;
    logic                   pending;
    logic                   free;
    logic [EM_RESULT_W-1:0] old_result;
    logic                   old_static;
  } kc_upd_em_stash_t;

  // placement of the mover
  typedef struct packed {
    logic                      valid;
    logic [UPD_LANE_IDX_W-1:0] lane;
    logic [EM_SLOTS-1:0]       mask;
    logic [EM_SLOTS-1:0]       move_to;
    logic [EM_SLOT_IDX_W-1:0]  move_from;
  } kc_upd_em_fit_t;

  // decision of a command or outcome of a chain
  typedef struct packed {
    kc_rcode_e                 code;
    logic                      change;
    logic                      stash_del;
    logic                      stash_put;
    logic                      stash_add;
    logic                      count_inc;
    logic                      count_dec;
    logic [UPD_LANE_IDX_W-1:0] add_lane;
    logic [EM_SLOT_IDX_W-1:0]  add_slot;
    logic                      add_bucket;
    logic                      log_only;
  } kc_upd_em_plan_t;

  // row writes of a decision
  typedef struct packed {
    logic                               log_only;
    logic [EM_SLOT_IDX_W-1:0]           move_from;
    logic [UPD_LANES-1:0][EM_SLOTS-1:0] del_mask;
    logic [UPD_LANES-1:0][EM_SLOTS-1:0] add_mask;
    logic [UPD_LANES-1:0][EM_SLOTS-1:0] put_mask;
    logic [UPD_LANES-1:0][EM_SLOTS-1:0] clr_mask;
    logic [UPD_LANES-1:0][EM_SLOTS-1:0] move_to;
  } kc_upd_em_rows_t;

  // one chain row write
  typedef struct packed {
    logic [UPD_LANE_IDX_W-1:0] lane;
    logic [EM_SLOTS-1:0]       wmask;
    kc_em_row_t                wdata;
  } kc_upd_em_chain_wr_t;

  // hit and age bits that follow an entry: a copy, or a merge into the bits already there
  typedef struct packed {
    logic                valid;
    logic                merge;
    kc_em_hit_loc_t      src;
    kc_em_hit_loc_t      dst;
    logic                wide;
    logic [EM_SLOTS-1:0] guard;
  } kc_upd_em_move_t;

endpackage
