package kc_pkg;

  // lookup pipe
  localparam int LOOKUP_LATENCY = 22;
  localparam int EPOCH_W = 16;
  localparam int PV_TAG_W = 16;
  localparam int PV_W = 512;
  localparam int PV_BYTES = PV_W / 8;
  localparam int PV_BYTE_IDX_W = $clog2(PV_BYTES);
  localparam int PROFILE_N = 64;
  localparam int PROFILE_IDX_W = $clog2(PROFILE_N);

  // field widths
  localparam int VRF_W = 12;
  localparam int NEXTHOP_W = 16;
  localparam int EM_RESULT_W = 24;
  localparam int ACL_ACTION_W = 24;
  localparam int ACL_PRIO_W = 16;
  localparam int RULE_ID_W = 16;
  localparam int SEED_W = 32;
  localparam int HASH_W = 32;

  // key builder
  localparam int EM_KEY_NARROW_W = 72;
  localparam int EM_KEY_WIDE_W = 144;
  localparam int EM_KEY_NARROW_BYTES = EM_KEY_NARROW_W / 8;
  localparam int EM_KEY_WIDE_BYTES = EM_KEY_WIDE_W / 8;
  localparam int LPM_ADDR_W = 64;
  localparam int LPM_KEY_W = VRF_W + LPM_ADDR_W;
  localparam int LPM_V4_LEN_MAX = 32;
  localparam int LPM_V6_LEN_MAX = 64;
  localparam int LPM_LEN_W = 7;
  localparam int RANGE_N = 16;
  localparam int RANGE_FIELD_W = 16;
  localparam int ACL_KEY_NARROW_W = 160;
  localparam int ACL_KEY_WIDE_W = 320;
  localparam int ACL_KEY_NARROW_BYTES = (ACL_KEY_NARROW_W - RANGE_N) / 8;
  localparam int ACL_KEY_WIDE_BYTES = (ACL_KEY_WIDE_W - RANGE_N) / 8;
  localparam int EM_SEL_N = EM_KEY_WIDE_BYTES;
  localparam int LPM_SEL_N = 2 + LPM_ADDR_W / 8;
  localparam int ACL_SEL_N = ACL_KEY_WIDE_BYTES;

  // exact-match table
  localparam int EM_WAYS = 2;
  localparam int EM_BANKS_PER_WAY = 4;
  localparam int EM_BANKS = EM_WAYS * EM_BANKS_PER_WAY;
  localparam int EM_BANK_IDX_W = $clog2(EM_BANKS);
  localparam int EM_ROWS = 1024;
  localparam int EM_ROW_W = $clog2(EM_ROWS);
  localparam int EM_SLOTS = 4;
  localparam int EM_SLOT_IDX_W = $clog2(EM_SLOTS);
  localparam int EM_CAND = 4;
  localparam int STASH_N = 64;
  localparam int STASH_IDX_W = $clog2(STASH_N);
  localparam int STASH_MOVE_RESERVE = 4;
  localparam int CUCKOO_BOUND_MAX = 64;

  // alpm tables
  localparam int LPM_KEY_LEN_W = 7;
  localparam int LPM_V4_KEY_LEN = VRF_W + LPM_V4_LEN_MAX;
  localparam int LPM_V6_KEY_LEN = VRF_W + LPM_V6_LEN_MAX;
  localparam int L1_N = 512;
  localparam int L1_IDX_W = $clog2(L1_N);
  localparam int L2_BANKS = 4;
  localparam int L2_BANK_IDX_W = $clog2(L2_BANKS);
  localparam int L2_ROWS = 320;
  localparam int L2_ROW_W = $clog2(L2_ROWS);
  localparam int L2_PIVOTS = 16;
  localparam int L2_PIVOT_IDX_W = $clog2(L2_PIVOTS);
  localparam int L3_HALVES = 2;
  localparam int L3_ROWS = 6144;
  localparam int L3_ROW_W = $clog2(L3_ROWS);
  localparam int L3_SLOTS = 16;
  localparam int L3_SLOT_IDX_W = $clog2(L3_SLOTS);
  localparam int L3_BUCKETS = L3_HALVES * L3_ROWS;
  localparam int L3_BKT_W = $clog2(L3_BUCKETS);
  localparam int L3_PART_W = 32;
  localparam int VRF_N = 1 << VRF_W;
  localparam int VRF_FAMILIES = 2;
  localparam logic [L3_ROW_W-1:0] L3_SPLIT_RESET = L3_ROW_W'(L3_ROWS);

  // acl tables
  localparam int ACL_BANKS = 32;
  localparam int ACL_BANK_IDX_W = $clog2(ACL_BANKS);
  localparam int ACL_LANES = ACL_BANKS / 2;
  localparam int ACL_ROWS = 64;
  localparam int ACL_ROW_W = $clog2(ACL_ROWS);
  localparam int ACL_SLOTS = 4;
  localparam int ACL_SLOT_IDX_W = $clog2(ACL_SLOTS);
  localparam int ACL_GROUPS = 16;
  localparam int ACL_GROUP_IDX_W = $clog2(ACL_GROUPS);
  localparam int ACL_OVF_N = 256;
  localparam int ACL_OVF_IDX_W = $clog2(ACL_OVF_N);
  localparam int ACL_RULES = 4096;

  // table memory
  localparam int SUB_BANKS = 2;
  localparam int INIT_SWEEP_ROWS = 3072;
  localparam int TXN_LOG_DEPTH = 256;

  // host side
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIS_DATA_W = 64;
  localparam int CMD_FIFO_DEPTH = 64;
  localparam int RCPT_FIFO_DEPTH = 64;
  localparam int WIN_WORDS = 32;
  localparam logic [31:0] ID_VALUE = 32'h4b43_4150;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [SEED_W-1:0] EM_SEED_A_RESET = 32'h9e37_79b9;
  localparam logic [SEED_W-1:0] EM_SEED_B_RESET = 32'h7f4a_7c15;

  // secded sizing
  function automatic int secded_check_w(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // entry state, common to every table
  typedef enum logic [1:0] {
    ST_EMPTY    = 2'd0,
    ST_VALID    = 2'd1,
    ST_PEND_ADD = 2'd2,
    ST_PEND_DEL = 2'd3
  } kc_state_e;

  // parse vector and keys
  typedef struct packed {
    logic [PV_BYTE_IDX_W-1:0] pv_byte;
    logic [7:0]               mask;
  } kc_byte_sel_t;

  typedef struct packed {
    logic                         res_em_first;
    logic                         res_em_fallback;
    logic                         em_enable;
    logic                         em_wide;
    logic                         lpm_enable;
    logic                         lpm_ipv6;
    logic                         acl_enable;
    logic                         acl_wide;
    logic [VRF_W-1:0]             lpm_vrf;
    logic [RANGE_N-1:0]           acl_range_mask;
    kc_byte_sel_t [EM_SEL_N-1:0]  em_sel;
    kc_byte_sel_t [LPM_SEL_N-1:0] lpm_sel;
    kc_byte_sel_t [ACL_SEL_N-1:0] acl_sel;
  } kc_profile_t;

  localparam int PROFILE_W = $bits(kc_profile_t);

  typedef struct packed {
    logic                     enable;
    logic [PV_BYTE_IDX_W-1:0] pv_byte;
    logic [RANGE_FIELD_W-1:0] low;
    logic [RANGE_FIELD_W-1:0] high;
  } kc_range_cfg_t;

  typedef struct packed {
    logic                     valid;
    logic                     wide;
    logic [EM_KEY_WIDE_W-1:0] key;
  } kc_em_key_t;

  typedef struct packed {
    logic                  valid;
    logic                  ipv6;
    logic [VRF_W-1:0]      vrf;
    logic [LPM_ADDR_W-1:0] addr;
  } kc_lpm_key_t;

  typedef struct packed {
    logic                      valid;
    logic                      wide;
    logic [ACL_KEY_WIDE_W-1:0] key;
  } kc_acl_key_t;

  typedef struct packed {
    logic                     valid;
    logic [PV_TAG_W-1:0]      tag;
    logic [PROFILE_IDX_W-1:0] profile;
    logic [EPOCH_W-1:0]       epoch;
  } kc_lkp_meta_t;

  // exact-match formats
  typedef struct packed {
    kc_state_e                  state;
    logic                       tag;
    logic                       gen;
    logic                       wide;
    logic                       upper;
    logic                       is_static;
    logic [EM_RESULT_W-1:0]     result;
    logic [EM_KEY_NARROW_W-1:0] key;
  } kc_em_slot_t;

  localparam int EM_SLOT_W = $bits(kc_em_slot_t);
  localparam int EM_SLOT_CW_W = EM_SLOT_W + secded_check_w(EM_SLOT_W);

  typedef kc_em_slot_t [EM_SLOTS-1:0] kc_em_row_t;

  typedef struct packed {
    kc_state_e                state;
    logic                     tag;
    logic                     wide;
    logic                     is_static;
    logic                     move_copy;
    logic [EM_RESULT_W-1:0]   result;
    logic [EM_KEY_WIDE_W-1:0] key;
  } kc_stash_entry_t;

  typedef struct packed {
    logic [EM_ROW_W-1:0]                 row;
    logic [$clog2(EM_BANKS_PER_WAY)-1:0] bank_first;
    logic [$clog2(EM_BANKS_PER_WAY)-1:0] bank_second;
  } kc_em_bucket_t;

  // one hit location, for hit and age bits
  typedef struct packed {
    logic                     valid;
    logic                     stash;
    logic [EM_BANK_IDX_W-1:0] bank;
    logic [EM_ROW_W-1:0]      row;
    logic [EM_SLOT_IDX_W-1:0] slot;
    logic [STASH_IDX_W-1:0]   stash_idx;
  } kc_em_hit_loc_t;

  typedef struct packed {
    logic                   hit;
    logic                   err;
    logic                   stash;
    logic [EM_RESULT_W-1:0] result;
    kc_em_hit_loc_t         loc;
  } kc_em_res_t;

  // alpm formats
  // keys are {vrf, address} with the address msb-aligned, so an ipv4 key leaves its low 32 bits zero
  typedef logic [LPM_KEY_W-1:0] kc_lpm_full_key_t;

  typedef struct packed {
    logic [L2_BANKS-1:0]               row_valid;
    logic [L2_BANKS-1:0][L2_ROW_W-1:0] row;
    logic                              def_valid;
    logic [LPM_KEY_LEN_W-1:0]          def_len;
    logic [NEXTHOP_W-1:0]              def_nexthop;
  } kc_lpm_l1_ver_t;

  // the entry's own state follows the common rule; nxt is a pending version picked by the parity rule
  typedef struct packed {
    kc_state_e                state;
    logic                     tag;
    logic                     ipv6;
    logic [LPM_KEY_LEN_W-1:0] len;
    kc_lpm_full_key_t         key;
    logic                     next_valid;
    logic                     next_tag;
    kc_lpm_l1_ver_t           cur;
    kc_lpm_l1_ver_t           nxt;
  } kc_lpm_l1_entry_t;

  // l2 rows are copy-on-write, so a pivot carries no pending state
  typedef struct packed {
    logic                     valid;
    logic [LPM_KEY_LEN_W-1:0] len;
    kc_lpm_full_key_t         key;
    logic                     bkt_valid;
    logic [L3_BKT_W-1:0]      bkt;
    logic                     def_valid;
    logic [LPM_KEY_LEN_W-1:0] def_len;
    logic [NEXTHOP_W-1:0]     def_nexthop;
  } kc_lpm_pivot_t;

  localparam int L2_PIVOT_W = $bits(kc_lpm_pivot_t);
  typedef kc_lpm_pivot_t [L2_PIVOTS-1:0] kc_lpm_l2_row_t;

  // an ipv4 route takes one slot; an ipv6 route takes slot s of both halves, the upper address word in half 0
  typedef struct packed {
    kc_state_e                state;
    logic                     tag;
    logic [LPM_KEY_LEN_W-1:0] len;
    logic [L3_PART_W-1:0]     addr;
    logic [NEXTHOP_W-1:0]     nexthop;
  } kc_lpm_route_t;

  localparam int L3_SLOT_W = $bits(kc_lpm_route_t);
  // bucket numbers are absolute: row bkt[13:1], an ipv4 bucket in half bkt[0], an ipv6 bucket in both halves
  typedef kc_lpm_route_t [L3_SLOTS-1:0] kc_lpm_l3_row_t;

  // one versioned default per family; next is picked by the parity rule
  typedef struct packed {
    logic                 cur_valid;
    logic [NEXTHOP_W-1:0] cur_nexthop;
    logic                 next_pending;
    logic                 next_tag;
    logic                 next_valid;
    logic [NEXTHOP_W-1:0] next_nexthop;
  } kc_lpm_vrf_def_t;

  localparam int VRF_DEF_W = $bits(kc_lpm_vrf_def_t);
  typedef kc_lpm_vrf_def_t [VRF_FAMILIES-1:0] kc_lpm_vrf_row_t;

  // acl formats
  // a bank slot holds the value under its group's mask; the group gives the mask and width
  typedef struct packed {
    kc_state_e                 state;
    logic                      tag;
    logic                      wide;
    logic [ACL_PRIO_W-1:0]     priority_value;
    logic [RULE_ID_W-1:0]      rule_id;
    logic [ACL_ACTION_W-1:0]   action;
    logic [ACL_KEY_WIDE_W-1:0] value;
  } kc_acl_slot_t;

  localparam int ACL_SLOT_W = $bits(kc_acl_slot_t);
  typedef kc_acl_slot_t [ACL_SLOTS-1:0] kc_acl_row_t;

  typedef struct packed {
    kc_state_e                 state;
    logic                      tag;
    logic                      wide;
    logic [ACL_PRIO_W-1:0]     priority_value;
    logic [RULE_ID_W-1:0]      rule_id;
    logic [ACL_ACTION_W-1:0]   action;
    logic [ACL_KEY_WIDE_W-1:0] value;
    logic [ACL_KEY_WIDE_W-1:0] mask;
  } kc_acl_ovf_entry_t;

  typedef struct packed {
    logic                      valid;
    logic                      wide;
    logic [ACL_KEY_WIDE_W-1:0] mask;
  } kc_acl_group_cfg_t;

  typedef struct packed {
    logic                       valid;
    logic [ACL_GROUP_IDX_W-1:0] group;
    logic [SEED_W-1:0]          seed;
  } kc_acl_bank_cfg_t;

  // acl action word
  typedef enum logic [1:0] {
    ACL_PERMIT   = 2'd0,
    ACL_DENY     = 2'd1,
    ACL_REDIRECT = 2'd2,
    ACL_TRAP     = 2'd3
  } kc_acl_disp_e;

  typedef struct packed {
    kc_acl_disp_e         disp;
    logic                 copy_cpu;
    logic [4:0]           class_value;
    logic [NEXTHOP_W-1:0] nexthop;
  } kc_acl_action_t;

  // lpm and acl results
  typedef enum logic [2:0] {
    LPM_SRC_MISS        = 3'd0,
    LPM_SRC_L3          = 3'd1,
    LPM_SRC_L2_DEFAULT  = 3'd2,
    LPM_SRC_L1_DEFAULT  = 3'd3,
    LPM_SRC_VRF_DEFAULT = 3'd4
  } kc_lpm_src_e;

  typedef struct packed {
    logic                 hit;
    logic                 err;
    kc_lpm_src_e          source;
    logic [NEXTHOP_W-1:0] nexthop;
  } kc_lpm_res_t;

  typedef struct packed {
    logic                    hit;
    logic                    err;
    logic                    overflow;
    logic [ACL_ACTION_W-1:0] action;
    logic [ACL_PRIO_W-1:0]   priority_value;
    logic [RULE_ID_W-1:0]    rule_id;
  } kc_acl_res_t;

  // merged decision
  typedef enum logic [1:0] {
    DEC_FORWARD = 2'd0,
    DEC_DROP    = 2'd1,
    DEC_TRAP    = 2'd2
  } kc_decision_e;

  typedef enum logic [2:0] {
    FWD_NONE         = 3'd0,
    FWD_EM           = 3'd1,
    FWD_LPM_ROUTE    = 3'd2,
    FWD_L2_DEFAULT   = 3'd3,
    FWD_L1_DEFAULT   = 3'd4,
    FWD_VRF_DEFAULT  = 3'd5,
    FWD_ACL_REDIRECT = 3'd6
  } kc_fwd_src_e;

  // action record at the result port
  typedef struct packed {
    kc_decision_e             decision;
    logic                     copy_cpu;
    logic [4:0]               class_value;
    kc_fwd_src_e              fwd_source;
    logic [EM_RESULT_W-1:0]   fwd_result;
    logic [EPOCH_W-1:0]       epoch;
    logic [PROFILE_IDX_W-1:0] profile;
    logic                     init_miss;
    logic                     em_valid;
    logic                     em_hit;
    logic                     em_stash;
    logic                     em_err;
    logic [EM_RESULT_W-1:0]   em_result;
    logic                     lpm_valid;
    logic                     lpm_hit;
    logic                     lpm_err;
    kc_lpm_src_e              lpm_source;
    logic [NEXTHOP_W-1:0]     lpm_nexthop;
    logic                     acl_valid;
    logic                     acl_hit;
    logic                     acl_err;
    logic                     acl_overflow;
    logic [ACL_ACTION_W-1:0]  acl_action;
    logic [ACL_PRIO_W-1:0]    acl_priority;
    logic [RULE_ID_W-1:0]     acl_rule_id;
    logic [RANGE_N-1:0]       range_hits;
  } kc_res_record_t;

  localparam int RES_RECORD_W = $bits(kc_res_record_t);

  // commands and receipts
  typedef enum logic [7:0] {
    OP_NOP        = 8'h00,
    OP_BEGIN      = 8'h01,
    OP_COMMIT     = 8'h02,
    OP_ABORT      = 8'h03,
    OP_EM_INSERT  = 8'h10,
    OP_EM_DELETE  = 8'h11,
    OP_LPM_INSERT = 8'h20,
    OP_LPM_DELETE = 8'h21,
    OP_ACL_INSERT = 8'h30,
    OP_ACL_DELETE = 8'h31,
    OP_ACL_GROUP  = 8'h32,
    OP_REHASH     = 8'h40,
    OP_SET_SPLIT  = 8'h41,
    OP_AUDIT      = 8'h42,
    OP_AGED       = 8'h50
  } kc_opcode_e;

  typedef enum logic [7:0] {
    RC_OK               = 8'd0,
    RC_TABLE_FULL       = 8'd1,
    RC_CHAIN_TOO_LONG   = 8'd2,
    RC_UNSUPPORTED_MASK = 8'd3,
    RC_NOT_FOUND        = 8'd4,
    RC_UNCORRECTABLE    = 8'd5,
    RC_ABORTED          = 8'd6,
    RC_TXN_TOO_LARGE    = 8'd7,
    RC_BAD_COMMAND      = 8'd8
  } kc_rcode_e;

  localparam int RCODE_N = 9;

  typedef struct packed {
    kc_opcode_e  opcode;
    logic [7:0]  flags;
    logic [15:0] cookie;
    logic [31:0] arg;
  } kc_cmd_hdr_t;

  typedef struct packed {
    kc_opcode_e         opcode;
    kc_rcode_e          code;
    logic [15:0]        cookie;
    logic [EPOCH_W-1:0] epoch;
    logic [15:0]        info;
  } kc_rcpt_hdr_t;

  // command flag bits
  localparam int FLAG_EM_WIDE = 0;
  localparam int FLAG_EM_STATIC = 1;
  localparam int FLAG_ALL_OR_NOTHING = 0;
  localparam int FLAG_LPM_IPV6 = 0;
  localparam int FLAG_ACL_WIDE = 0;

  // memory error reporting
  typedef enum logic [3:0] {
    TBL_EM  = 4'd0,
    TBL_L2  = 4'd1,
    TBL_L3  = 4'd2,
    TBL_VRF = 4'd3,
    TBL_ACL = 4'd4
  } kc_table_e;

  typedef struct packed {
    logic        valid;
    logic        uncorrectable;
    kc_table_e   table_id;
    logic [4:0]  bank;
    logic [12:0] row;
    logic [3:0]  slot;
  } kc_ecc_event_t;

  // one row of the transaction log
  typedef struct packed {
    kc_table_e   table_id;
    logic [4:0]  bank;
    logic [12:0] row;
  } kc_txn_row_t;

  typedef struct packed {
    logic       arm;
    kc_table_e  table_id;
    logic [3:0] slot;
    logic       double_bit;
    logic [9:0] bit_a;
    logic [9:0] bit_b;
  } kc_err_inj_t;

  // run-time configuration from the register block
  typedef struct packed {
    logic [SEED_W-1:0] em_seed_a;
    logic [SEED_W-1:0] em_seed_b;
    logic [6:0]        cuckoo_bound;
  } kc_cfg_t;

  // counter events, one pulse per occurrence
  typedef struct packed {
    logic               lookup;
    logic               em_hit;
    logic               stash_hit;
    logic               lpm_hit;
    logic               acl_hit;
    logic [5:0]         ecc_corrected;
    logic [5:0]         ecc_uncorrectable;
    logic               command;
    logic [RCODE_N-1:0] receipt_code;
    logic               txn_commit;
    logic               txn_abort;
    logic               aged;
    logic               mnt_stall;
    logic               hit_drop;
  } kc_evt_t;

  // exact-match hash
  localparam logic [31:0] CRC32C_POLY_REFLECTED = 32'h82f6_3b78;

  function automatic logic [31:0] crc32c_key(input logic [EM_KEY_WIDE_W-1:0] key, input logic wide);
    logic [31:0] crc;
    logic [ 7:0] data_byte;
    int          nbytes;
    crc = 32'hffff_ffff;
    nbytes = wide ? EM_KEY_WIDE_BYTES : EM_KEY_NARROW_BYTES;
    for (int b = 0; b < EM_KEY_WIDE_BYTES; b++) begin
      if (b < nbytes) begin
        data_byte = key[8*(nbytes-1-b)+:8];
        crc = crc ^ {24'd0, data_byte};
        for (int i = 0; i < 8; i++) begin
          crc = crc[0] ? ((crc >> 1) ^ CRC32C_POLY_REFLECTED) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  function automatic logic [3:0] mix_sbox(input logic [3:0] x);
    logic [3:0] y;
    case (x)
      4'h0: y = 4'hc;
      4'h1: y = 4'h5;
      4'h2: y = 4'h6;
      4'h3: y = 4'hb;
      4'h4: y = 4'h9;
      4'h5: y = 4'h0;
      4'h6: y = 4'ha;
      4'h7: y = 4'hd;
      4'h8: y = 4'h3;
      4'h9: y = 4'he;
      4'ha: y = 4'hf;
      4'hb: y = 4'h8;
      4'hc: y = 4'h4;
      4'hd: y = 4'h7;
      4'he: y = 4'h1;
      default: y = 4'h2;
    endcase
    return y;
  endfunction

  function automatic logic [31:0] hash_mix(input logic [31:0] x);
    logic [31:0] s;
    for (int n = 0; n < 8; n++) begin
      s[4*n+:4] = mix_sbox(x[4*n+:4]);
    end
    return s ^ {s[24:0], s[31:25]} ^ {s[12:0], s[31:13]};
  endfunction

  function automatic kc_em_bucket_t em_bucket(input logic [31:0] mixed);
    kc_em_bucket_t bucket;
    bucket.row = mixed[EM_ROW_W-1:0];
    bucket.bank_first = mixed[11:10];
    bucket.bank_second = mixed[11:10] ^ {mixed[12], 1'b1};
    return bucket;
  endfunction

  // pending-state visibility for a lookup of the given epoch parity
  function automatic logic entry_visible(input kc_state_e state, input logic tag,
                                         input logic parity);
    logic visible;
    case (state)
      ST_VALID:    visible = 1'b1;
      ST_PEND_ADD: visible = (tag == parity);
      ST_PEND_DEL: visible = (tag != parity);
      default:     visible = 1'b0;
    endcase
    return visible;
  endfunction

endpackage
