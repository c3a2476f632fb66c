package kc_upd_acl_pkg;
  import kc_pkg::*;

  localparam int ACL_CMD_BEATS_MAX = 11;
  localparam int ACL_LOG_SPACE_W = $clog2(TXN_LOG_DEPTH + 1);
  localparam int ACL_FREE_W = $clog2(ACL_SLOTS + 1);
  localparam int ACL_COUNT_W = $clog2(ACL_ROWS * ACL_SLOTS + 1);
  localparam int ACL_SETTLE_LANES = 4;
  localparam int ACL_SETTLE_LANE_IDX_W = $clog2(ACL_SETTLE_LANES);
  localparam logic [SEED_W-1:0] ACL_SEED_STEP = 32'h9e37_79b9;

  typedef enum logic [3:0] {
    AU_IDLE,
    AU_MATCH,
    AU_HASH,
    AU_READ,
    AU_PICK,
    AU_PLAN,
    AU_WRITE,
    AU_GROUP,
    AU_DONE
  } kc_upd_acl_state_e;

  typedef enum logic [1:0] {
    AU_OP_INSERT,
    AU_OP_DELETE,
    AU_OP_GROUP,
    AU_OP_OTHER
  } kc_upd_acl_op_e;

  // command fields; the value is already masked and a narrow rule has its upper half clear
  typedef struct packed {
    kc_upd_acl_op_e             op;
    logic                       malformed;
    logic                       wide;
    logic [ACL_PRIO_W-1:0]      priority_value;
    logic [RULE_ID_W-1:0]       rule_id;
    logic [ACL_ACTION_W-1:0]    action;
    logic [ACL_KEY_WIDE_W-1:0]  value;
    logic [ACL_KEY_WIDE_W-1:0]  mask;
    logic [ACL_GROUP_IDX_W-1:0] group;
    logic [ACL_BANKS-1:0]       bank_mask;
    logic [SEED_W-1:0]          seed;
  } kc_upd_acl_cmd_t;

  // one candidate row as the command sees it
  typedef struct packed {
    logic                      err;
    logic                      found;
    logic                      found_pend;
    logic [ACL_SLOT_IDX_W-1:0] found_slot;
    logic [ACL_PRIO_W-1:0]     found_priority;
    logic [ACL_ACTION_W-1:0]   found_action;
    logic [ACL_FREE_W-1:0]     free;
    logic [ACL_SLOT_IDX_W-1:0] free_slot;
  } kc_upd_acl_row_eval_t;

  // a slot or an overflow entry
  typedef struct packed {
    logic                      overflow;
    logic [ACL_BANK_IDX_W-1:0] bank;
    logic [ACL_SLOT_IDX_W-1:0] slot;
    logic [ACL_OVF_IDX_W-1:0]  index;
  } kc_upd_acl_loc_t;

  // writes of a decided command
  typedef struct packed {
    kc_rcode_e               code;
    logic                    change;
    logic                    add_valid;
    logic                    add_new;
    kc_upd_acl_loc_t         add_loc;
    logic                    old_valid;
    logic                    old_empty;
    kc_upd_acl_loc_t         old_loc;
    logic [ACL_PRIO_W-1:0]   old_priority;
    logic [ACL_ACTION_W-1:0] old_action;
  } kc_upd_acl_plan_t;

endpackage
