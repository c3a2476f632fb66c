module kc_upd_lpm_tb;

  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;

  parameter int RANDOM_OPS = 1500;
  localparam int LOOKUP_WEIGHT = 40;

  // key register (stage 4) to lpm_res_s19, seen one edge later by the checker
  localparam int LKP_DEPTH = 16;
  localparam int DRAIN_CYCLES = LOOKUP_LATENCY + 2;
  localparam int CMD_TIMEOUT = 4000;
  localparam int EVAC_TIMEOUT = 400000;
  localparam int PIVOTS_PER_ENTRY = L2_BANKS * L2_PIVOTS;
  localparam int V4_NOMINAL = 131072;
  localparam int INIT_ROW_W = $clog2(INIT_SWEEP_ROWS);

  typedef logic [83:0] rkey_t;
  // pivot of the reference structure: family, key length and key
  typedef logic [83:0] pkey_t;

  typedef struct {
    int bkt;
    int occ;
    int pend;
    bit priv;
  } tpiv_t;

  typedef struct {
    bit        ipv6;
    bit [11:0] vrf;
    bit [6:0]  len;
    bit [63:0] addr;
    bit [15:0] nexthop;
  } route_t;

  typedef struct packed {
    logic                 valid;
    logic                 hit;
    kc_lpm_src_e          source;
    logic [NEXTHOP_W-1:0] nexthop;
    logic                 ipv6;
    logic [VRF_W-1:0]     vrf;
    logic [63:0]          addr;
    logic [EPOCH_W-1:0]   epoch;
  } expect_t;

  logic clk;
  logic rst_n = 1'b1;

  // init sweep
  logic init_busy_q;
  logic [INIT_ROW_W-1:0] init_row_q;

  // controller side
  logic ctrl_lpm_start;
  kc_cmd_hdr_t ctrl_all_hdr;
  logic [CMD_BEATS_MAX-1:0][63:0] ctrl_all_beats;
  logic ctrl_all_parity;
  logic [LOG_SPACE_W-1:0] ctrl_all_log_space;
  logic lpm_ctrl_done;
  kc_rcode_e lpm_ctrl_code;
  logic lpm_ctrl_change;
  logic lpm_ctrl_log_valid;
  kc_txn_row_t lpm_ctrl_log_row;
  logic ctrl_lpm_settle_valid;
  logic ctrl_all_settle_abort;
  kc_txn_row_t ctrl_all_settle_row;
  logic lpm_ctrl_settle_ready;
  logic lpm_ctrl_settle_idle;
  logic ctrl_all_txn_settle;
  logic ctrl_all_txn_abort;
  logic [L3_ROW_W-1:0] lpm_split;

  // l1 array
  logic upd_l1_we;
  logic [L1_IDX_W-1:0] upd_l1_idx;
  kc_lpm_l1_entry_t upd_l1_entry;
  kc_lpm_l1_entry_t l1_upd_entries[L1_N];

  // maintenance ports
  logic l2_req[L2_BANKS];
  logic l2_write[L2_BANKS];
  logic [L2_ROW_W-1:0] l2_row[L2_BANKS];
  logic [L2_PIVOTS-1:0] l2_wmask[L2_BANKS];
  kc_lpm_l2_row_t l2_wdata[L2_BANKS];
  logic l2_gnt[L2_BANKS];
  logic l2_rvalid[L2_BANKS];
  kc_lpm_l2_row_t l2_rdata[L2_BANKS];
  logic [L2_PIVOTS-1:0] l2_rerr[L2_BANKS];
  logic [L2_PIVOTS-1:0] l2_rfix[L2_BANKS];
  logic [L2_PIVOTS-1:0][kc_lpm_pkg::L2_PIVOT_CW_W-1:0] l2_rraw[L2_BANKS];
  logic l2_wdone[L2_BANKS];
  logic l3_req[L3_HALVES];
  logic l3_write[L3_HALVES];
  logic [L3_ROW_W-1:0] l3_row[L3_HALVES];
  logic [L3_SLOTS-1:0] l3_wmask[L3_HALVES];
  kc_lpm_l3_row_t l3_wdata[L3_HALVES];
  logic l3_gnt[L3_HALVES];
  logic l3_rvalid[L3_HALVES];
  kc_lpm_l3_row_t l3_rdata[L3_HALVES];
  logic [L3_SLOTS-1:0] l3_rerr[L3_HALVES];
  logic [L3_SLOTS-1:0] l3_rfix[L3_HALVES];
  logic [L3_SLOTS-1:0][kc_lpm_pkg::L3_SLOT_CW_W-1:0] l3_rraw[L3_HALVES];
  logic l3_wdone[L3_HALVES];
  logic vrf_req;
  logic vrf_write;
  logic [VRF_W-1:0] vrf_row;
  logic [VRF_FAMILIES-1:0] vrf_wmask;
  kc_lpm_vrf_row_t vrf_wdata;
  logic vrf_gnt;
  logic vrf_rvalid;
  kc_lpm_vrf_row_t vrf_rdata;
  logic [VRF_FAMILIES-1:0] vrf_rerr;
  logic [VRF_FAMILIES-1:0] vrf_rfix;
  logic [VRF_FAMILIES-1:0][kc_lpm_pkg::VRF_DEF_CW_W-1:0] vrf_rraw;
  logic vrf_wdone;

  // lookup side
  kc_lpm_key_t lkp_key_q;
  kc_lkp_meta_t lkp_meta_q;
  logic lkp_init_q;
  logic l1_lkp_valid;
  logic l1_lkp_parity;
  logic l1_lkp_ipv6;
  kc_lpm_full_key_t l1_lkp_key;
  logic l1_hit;
  logic [L1_IDX_W-1:0] l1_idx;
  logic [LPM_KEY_LEN_W-1:0] l1_len;
  kc_lpm_l1_ver_t l1_ver;
  logic l2_lkp_valid[L2_BANKS];
  logic [L2_ROW_W-1:0] l2_lkp_row[L2_BANKS];
  kc_lpm_l2_row_t l2_lkp_data[L2_BANKS];
  logic [L2_PIVOTS-1:0] l2_lkp_err[L2_BANKS];
  logic l3_lkp_valid[L3_HALVES];
  logic [L3_ROW_W-1:0] l3_lkp_row[L3_HALVES];
  kc_lpm_l3_row_t l3_lkp_data[L3_HALVES];
  logic [L3_SLOTS-1:0] l3_lkp_err[L3_HALVES];
  logic vrf_lkp_valid;
  logic [VRF_W-1:0] vrf_lkp_row;
  kc_lpm_vrf_row_t vrf_lkp_data;
  logic [VRF_FAMILIES-1:0] vrf_lkp_err;
  kc_lpm_res_t lpm_res;

  kc_err_inj_t err_inj;
  logic inj_hold_q;
  logic inj_taken;
  logic [5:0] ecc_fix_count;
  logic [5:0] ecc_err_count;
  logic ecc_fix_any;
  logic ecc_err_any;
  kc_ecc_event_t ecc_event;
  logic mnt_stall;

  // reference state
  logic [EPOCH_W-1:0] epoch;
  bit lkp_run;
  bit lkp_now;
  bit [15:0] committed[rkey_t];
  bit [15:0] open_set[rkey_t];
  bit padd[rkey_t];
  route_t scan_list[$];
  pkey_t scan_pivots[$];
  route_t pool[$];
  route_t lkp_queue[$];
  bit vrf_logged[int];
  tpiv_t pv_o[pkey_t];
  tpiv_t pv_c[pkey_t];
  // l1 entries of the reference structure, keyed like pivots
  bit en_o[pkey_t];
  bit en_c[pkey_t];
  pkey_t scan_entries[$];
  bit row_used[2][L3_ROWS];
  int taken_rows[$];
  int released_rows[$];
  int split_model;
  kc_txn_row_t log_q[$];
  int cmd_log_rows;
  bit txn_dirty;
  int log_space_force;
  expect_t exp_pipe[LKP_DEPTH];

  int run_cycles;
  bit trace;
  int unsigned fail_count;
  bit [11:0] poisoned_vrf;
  bit [11:0] stuck_vrf;
  int stuck_pending;
  bit poisoned[pkey_t];
  bit inj_seen;
  bit force_vrf_pad;
  bit back_to_back;
  int unsigned lookups_checked;
  int unsigned lookups_hit;
  int unsigned cmd_count;
  int unsigned code_seen[RCODE_N];
  int unsigned commits;
  int unsigned pivots_removed;
  int unsigned l2_writes;
  int unsigned entries_freed;
  int unsigned aborts;
  int unsigned splits;
  int unsigned rewrites;
  int unsigned merges;
  int unsigned default_hits;
  int unsigned l1_default_hits;
  bit fill_mode;
  int unsigned entry_splits;
  int unsigned entry_merges;
  int unsigned roots_emptied;
  int unsigned evacs;
  int unsigned evac_moved;
  int unsigned evac_lookups;
  bit evac_watch;
  kc_lpm_pivot_t evac_written[$];

  // a stored codeword to corrupt between the passes of an evacuation, and the vrfs left without lookups
  bit flip_armed;
  bit flip_done;
  bit flip_l2;
  int flip_unit;
  int flip_row;
  int flip_slot;
  bit flip_vrfs[bit [11:0]];
  bit flip_v6_quiet;
  bit flip_at_esplit;

  // states of one watched command, in the order they are entered
  bit state_watch;
  kc_upd_lpm_state_e state_trail[$];

  // table words as written through the maintenance ports, for the count of live words after a settle
  kc_lpm_l2_row_t l2_shadow[L2_BANKS][L2_ROWS];
  kc_lpm_l3_row_t l3_shadow[L3_HALVES][L3_ROWS];
  int unsigned clean_checks;

  // l1 and l2 writes of one watched command
  bit cmd_watch;
  int watch_l1_idx[$];
  kc_lpm_l1_entry_t watch_l1_entry[$];
  int watch_l2_bank[$];
  int watch_l2_row[$];
  kc_lpm_l2_row_t watch_l2_data[$];

  // engine state before a failed command and in the cycle it answers
  kc_lpm_l1_entry_t before_l1[L1_N];
  logic [L2_BANKS-1:0][L2_ROWS-1:0] before_l2_free;
  logic [L2_BANKS-1:0][L2_ROWS-1:0] before_l2_taken;
  logic [L2_BANKS-1:0][L2_ROWS-1:0] before_l2_release;
  logic [L3_ROWS-1:0] before_l3_free[L3_HALVES];
  logic [L3_ROWS-1:0] before_l3_taken[L3_HALVES];
  logic [L3_ROWS-1:0] before_l3_release[L3_HALVES];
  int private_bank[$];
  int private_row[$];
  kc_lpm_l2_row_t private_words[$];
  bit answer_settle_idle;
  int answer_l1_changed;
  int answer_maps_changed;
  int answer_dirty_rows;
  int answer_private_wrong;

  string run_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // init sweep, as kc_tmem runs it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= (init_row_q != INIT_ROW_W'(INIT_SWEEP_ROWS - 1));
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_hold_q <= 1'b0;
    end else if (inj_taken || !err_inj.arm) begin
      inj_hold_q <= inj_taken;
    end
  end

  kc_upd_lpm u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_lpm_start         (ctrl_lpm_start),
      .ctrl_all_hdr           (ctrl_all_hdr),
      .ctrl_all_beats         (ctrl_all_beats),
      .ctrl_all_parity        (ctrl_all_parity),
      .ctrl_all_log_space     (ctrl_all_log_space),
      .ctrl_lpm_txn_open      (txn_dirty),
      .lpm_ctrl_done          (lpm_ctrl_done),
      .lpm_ctrl_code          (lpm_ctrl_code),
      .lpm_ctrl_change        (lpm_ctrl_change),
      .lpm_ctrl_log_valid     (lpm_ctrl_log_valid),
      .lpm_ctrl_log_row       (lpm_ctrl_log_row),
      .ctrl_lpm_settle_valid  (ctrl_lpm_settle_valid),
      .ctrl_all_settle_abort  (ctrl_all_settle_abort),
      .ctrl_all_settle_row    (ctrl_all_settle_row),
      .lpm_ctrl_settle_ready  (lpm_ctrl_settle_ready),
      .lpm_ctrl_settle_idle   (lpm_ctrl_settle_idle),
      .ctrl_all_txn_settle    (ctrl_all_txn_settle),
      .ctrl_all_txn_abort     (ctrl_all_txn_abort),
      .upd_l1_we              (upd_l1_we),
      .upd_l1_idx             (upd_l1_idx),
      .upd_l1_entry           (upd_l1_entry),
      .l1_upd_entries         (l1_upd_entries),
      .upd_tmem_l2_mnt_req    (l2_req),
      .upd_tmem_l2_mnt_write  (l2_write),
      .upd_tmem_l2_mnt_row    (l2_row),
      .upd_tmem_l2_mnt_wmask  (l2_wmask),
      .upd_tmem_l2_mnt_wdata  (l2_wdata),
      .tmem_upd_l2_mnt_gnt    (l2_gnt),
      .tmem_upd_l2_mnt_rvalid (l2_rvalid),
      .tmem_upd_l2_mnt_rdata  (l2_rdata),
      .tmem_upd_l2_mnt_rerr   (l2_rerr),
      .tmem_upd_l2_mnt_wdone  (l2_wdone),
      .upd_tmem_l3_mnt_req    (l3_req),
      .upd_tmem_l3_mnt_write  (l3_write),
      .upd_tmem_l3_mnt_row    (l3_row),
      .upd_tmem_l3_mnt_wmask  (l3_wmask),
      .upd_tmem_l3_mnt_wdata  (l3_wdata),
      .tmem_upd_l3_mnt_gnt    (l3_gnt),
      .tmem_upd_l3_mnt_rvalid (l3_rvalid),
      .tmem_upd_l3_mnt_rdata  (l3_rdata),
      .tmem_upd_l3_mnt_rerr   (l3_rerr),
      .tmem_upd_l3_mnt_wdone  (l3_wdone),
      .upd_tmem_vrf_mnt_req   (vrf_req),
      .upd_tmem_vrf_mnt_write (vrf_write),
      .upd_tmem_vrf_mnt_row   (vrf_row),
      .upd_tmem_vrf_mnt_wmask (vrf_wmask),
      .upd_tmem_vrf_mnt_wdata (vrf_wdata),
      .tmem_upd_vrf_mnt_gnt   (vrf_gnt),
      .tmem_upd_vrf_mnt_rvalid(vrf_rvalid),
      .tmem_upd_vrf_mnt_rdata (vrf_rdata),
      .tmem_upd_vrf_mnt_rerr  (vrf_rerr),
      .tmem_upd_vrf_mnt_wdone (vrf_wdone),
      .upd_all_lpm_split      (lpm_split)
  );

  kc_tmem_lpm u_tmem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_busy               (init_busy_q),
      .init_row                (init_row_q),
      .lpm_tmem_l2_lkp_valid   (l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (l2_lkp_data),
      .tmem_lpm_l2_lkp_err_s12 (l2_lkp_err),
      .lpm_tmem_l3_lkp_valid   (l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (l3_lkp_data),
      .tmem_lpm_l3_lkp_err_s17 (l3_lkp_err),
      .lpm_tmem_vrf_lkp_valid  (vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(vrf_lkp_data),
      .tmem_lpm_vrf_lkp_err_s17(vrf_lkp_err),
      .upd_tmem_l2_mnt_req     (l2_req),
      .upd_tmem_l2_mnt_write   (l2_write),
      .upd_tmem_l2_mnt_row     (l2_row),
      .upd_tmem_l2_mnt_wmask   (l2_wmask),
      .upd_tmem_l2_mnt_wdata   (l2_wdata),
      .tmem_upd_l2_mnt_gnt     (l2_gnt),
      .tmem_upd_l2_mnt_rvalid  (l2_rvalid),
      .tmem_upd_l2_mnt_rdata   (l2_rdata),
      .tmem_upd_l2_mnt_rerr    (l2_rerr),
      .tmem_upd_l2_mnt_rfix    (l2_rfix),
      .tmem_upd_l2_mnt_rraw    (l2_rraw),
      .tmem_upd_l2_mnt_wdone   (l2_wdone),
      .upd_tmem_l3_mnt_req     (l3_req),
      .upd_tmem_l3_mnt_write   (l3_write),
      .upd_tmem_l3_mnt_row     (l3_row),
      .upd_tmem_l3_mnt_wmask   (l3_wmask),
      .upd_tmem_l3_mnt_wdata   (l3_wdata),
      .tmem_upd_l3_mnt_gnt     (l3_gnt),
      .tmem_upd_l3_mnt_rvalid  (l3_rvalid),
      .tmem_upd_l3_mnt_rdata   (l3_rdata),
      .tmem_upd_l3_mnt_rerr    (l3_rerr),
      .tmem_upd_l3_mnt_rfix    (l3_rfix),
      .tmem_upd_l3_mnt_rraw    (l3_rraw),
      .tmem_upd_l3_mnt_wdone   (l3_wdone),
      .upd_tmem_vrf_mnt_req    (vrf_req),
      .upd_tmem_vrf_mnt_write  (vrf_write),
      .upd_tmem_vrf_mnt_row    (vrf_row),
      .upd_tmem_vrf_mnt_wmask  (vrf_wmask),
      .upd_tmem_vrf_mnt_wdata  (vrf_wdata),
      .tmem_upd_vrf_mnt_gnt    (vrf_gnt),
      .tmem_upd_vrf_mnt_rvalid (vrf_rvalid),
      .tmem_upd_vrf_mnt_rdata  (vrf_rdata),
      .tmem_upd_vrf_mnt_rerr   (vrf_rerr),
      .tmem_upd_vrf_mnt_rfix   (vrf_rfix),
      .tmem_upd_vrf_mnt_rraw   (vrf_rraw),
      .tmem_upd_vrf_mnt_wdone  (vrf_wdone),
      .host_tmem_err_inj       (err_inj),
      .inj_hold                (inj_hold_q),
      .inj_taken               (inj_taken),
      .ecc_fix_count           (ecc_fix_count),
      .ecc_err_count           (ecc_err_count),
      .ecc_fix_any             (ecc_fix_any),
      .ecc_err_any             (ecc_err_any),
      .ecc_event               (ecc_event),
      .mnt_stall               (mnt_stall)
  );

  kc_lpm_l1 u_l1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upd_l1_we           (upd_l1_we),
      .upd_l1_idx          (upd_l1_idx),
      .upd_l1_entry        (upd_l1_entry),
      .ctrl_all_txn_settle (ctrl_all_txn_settle),
      .ctrl_all_txn_abort  (ctrl_all_txn_abort),
      .l1_upd_entries      (l1_upd_entries),
      .lpm_l1_lkp_valid_s5 (l1_lkp_valid),
      .lpm_l1_lkp_parity_s5(l1_lkp_parity),
      .lpm_l1_lkp_ipv6_s5  (l1_lkp_ipv6),
      .lpm_l1_lkp_key_s5   (l1_lkp_key),
      .l1_lpm_hit_s9       (l1_hit),
      .l1_lpm_idx_s9       (l1_idx),
      .l1_lpm_len_s9       (l1_len),
      .l1_lpm_ver_s9       (l1_ver)
  );

  kc_lpm_lkp u_lkp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .keybld_lpm_key_s4       (lkp_key_q),
      .keybld_lpm_meta_s4      (lkp_meta_q),
      .keybld_lpm_init_s4      (lkp_init_q),
      .lpm_l1_lkp_valid_s5     (l1_lkp_valid),
      .lpm_l1_lkp_parity_s5    (l1_lkp_parity),
      .lpm_l1_lkp_ipv6_s5      (l1_lkp_ipv6),
      .lpm_l1_lkp_key_s5       (l1_lkp_key),
      .l1_lpm_hit_s9           (l1_hit),
      .l1_lpm_len_s9           (l1_len),
      .l1_lpm_ver_s9           (l1_ver),
      .lpm_tmem_l2_lkp_valid   (l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (l2_lkp_data),
      .tmem_lpm_l2_lkp_err_s12 (l2_lkp_err),
      .lpm_tmem_l3_lkp_valid   (l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (l3_lkp_data),
      .tmem_lpm_l3_lkp_err_s17 (l3_lkp_err),
      .lpm_tmem_vrf_lkp_valid  (vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(vrf_lkp_data),
      .tmem_lpm_vrf_lkp_err_s17(vrf_lkp_err),
      .lpm_res_s19             (lpm_res)
  );

  // reference helpers
  function automatic rkey_t route_key(input bit ipv6, input bit [11:0] vrf, input int len,
                                      input bit [63:0] addr);
    return {ipv6, vrf, 7'(len), addr};
  endfunction

  function automatic bit [63:0] prefix_mask(input int len);
    return (len == 0) ? 64'd0 : ~(64'hffff_ffff_ffff_ffff >> len);
  endfunction

  function automatic int len_max(input bit ipv6);
    return ipv6 ? LPM_V6_LEN_MAX : LPM_V4_LEN_MAX;
  endfunction

  // longest match over the routes of the committed epoch
  function automatic expect_t scan(input bit ipv6, input bit [11:0] vrf, input bit [63:0] addr);
    expect_t result;
    int best;
    best = -1;
    result = '0;
    result.valid = 1'b1;
    result.ipv6 = ipv6;
    result.vrf = vrf;
    result.addr = addr;
    result.epoch = epoch;
    foreach (scan_list[i]) begin
      if ((scan_list[i].ipv6 == ipv6) && (scan_list[i].vrf == vrf) && (int'(scan_list[i].len) > best) &&
          (((scan_list[i].addr ^ addr) & prefix_mask(
              scan_list[i].len
          )) == 64'd0)) begin
        best = scan_list[i].len;
        result.hit = 1'b1;
        result.nexthop = scan_list[i].nexthop;
        result.source = (best == 0) ? LPM_SRC_VRF_DEFAULT : LPM_SRC_L3;
      end
    end
    // a route shorter than the key's pivot is found as the pivot's default, and one shorter than the key's
    // l1 entry as the entry's default
    if (best > 0) begin
      pkey_t p;
      pkey_t e;
      int plen;
      int elen;
      plen = 0;
      elen = -1;
      foreach (scan_entries[i]) begin
        e = scan_entries[i];
        if (covers(e, ipv6, {vrf, addr}, LPM_KEY_W) && (pkey_len(e) > elen)) elen = pkey_len(e);
      end
      foreach (scan_pivots[i]) begin
        p = scan_pivots[i];
        if (covers(p, ipv6, {vrf, addr}, LPM_KEY_W) && (pkey_len(p) > plen) &&
            (pkey_len(p) >= elen)) begin
          plen = pkey_len(p);
        end
      end
      if (VRF_W + best < elen) begin
        result.source = LPM_SRC_L1_DEFAULT;
      end else if (VRF_W + best < plen) begin
        result.source = LPM_SRC_L2_DEFAULT;
      end
    end
    return result;
  endfunction

  function automatic void rebuild_scan();
    scan_list.delete();
    foreach (committed[k]) begin
      route_t r;
      r.ipv6 = k[83];
      r.vrf = k[82:71];
      r.len = k[70:64];
      r.addr = k[63:0];
      r.nexthop = committed[k];
      scan_list.push_back(r);
    end
  endfunction

  // lookups in three cycles of four, the load of the lookup rate target, with the queued keys first and then
  // keys near the pool routes
  // a lookup stream that reads other rows of one sub-bank in every cycle holds off maintenance there
  always @(posedge clk) begin
    expect_t exp_new;
    kc_lpm_key_t key;
    key = '0;
    exp_new = '0;
    lkp_now = lkp_run && ($urandom_range(3) != 0);
    if (lkp_now) begin
      route_t r;
      bit [63:0] addr;
      if (lkp_queue.size() != 0) begin
        r = lkp_queue.pop_front();
        addr = r.addr;
      end else if ((pool.size() != 0) && ($urandom_range(9) < 8)) begin
        r = pool[$urandom_range(pool.size()-1)];
        addr = r.addr | ({$urandom, $urandom} & ~prefix_mask(r.len));
      end else begin
        r.ipv6 = $urandom_range(1);
        r.vrf  = (pool.size() != 0) ? pool[$urandom_range(pool.size()-1)].vrf : 12'($urandom);
        addr   = {$urandom, $urandom};
      end
      if (!r.ipv6) begin
        addr[31:0] = '0;
      end
      if (!r.ipv6 && ((r.vrf == poisoned_vrf) || (r.vrf == stuck_vrf))) begin
        r.vrf = r.vrf + 12'd1000;
      end
      if (flip_vrfs.exists(r.vrf)) begin
        r.vrf = r.vrf + 12'd1000;
      end
      // an l1 entry can span vrfs, so an uncorrectable pivot reaches lookups of other vrfs
      if (flip_v6_quiet && r.ipv6) begin
        r.ipv6 = 1'b0;
        addr[31:0] = '0;
        if ((r.vrf == poisoned_vrf) || (r.vrf == stuck_vrf)) r.vrf = r.vrf + 12'd1000;
      end
      key.valid = 1'b1;
      key.ipv6  = r.ipv6;
      key.vrf   = r.vrf;
      key.addr  = addr;
      exp_new   = scan(r.ipv6, r.vrf, addr);
    end
    lkp_key_q   <= key;
    lkp_meta_q  <= '{valid: lkp_now, tag: '0, profile: '0, epoch: epoch};
    lkp_init_q  <= lkp_run;
    exp_pipe[0] <= exp_new;
    for (int i = 1; i < LKP_DEPTH; i++) begin
      exp_pipe[i] <= exp_pipe[i-1];
    end
  end

  // result check, from the first lookup through the pipe on
  always @(posedge clk) begin
    if (!lkp_run) begin
      run_cycles <= 0;
    end else if (run_cycles <= LKP_DEPTH) begin
      run_cycles <= run_cycles + 1;
    end
  end

  always @(posedge clk) begin
    if (trace && (vrf_req || vrf_rvalid || vrf_wdone)) begin
      $display("%0t vrf req=%0d gnt=%0d write=%0d row=%0d rvalid=%0d wdone=%0d lkp=%0d/%0d", $time,
               vrf_req, vrf_gnt, vrf_write, vrf_row, vrf_rvalid, vrf_wdone, vrf_lkp_valid,
               vrf_lkp_row);
    end
  end

  always @(posedge clk) begin
    if (trace && upd_l1_we) begin
      $display("%0t l1 write %0d state %0d tag %0d nv %0d cur %b/%0d,%0d nxt %b/%0d,%0d", $time,
               upd_l1_idx, upd_l1_entry.state, upd_l1_entry.tag, upd_l1_entry.next_valid,
               upd_l1_entry.cur.row_valid, upd_l1_entry.cur.row[0], upd_l1_entry.cur.row[1],
               upd_l1_entry.nxt.row_valid, upd_l1_entry.nxt.row[0], upd_l1_entry.nxt.row[1]);
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      if (trace && l2_req[b] && l2_gnt[b] && l2_write[b]) begin
        $display("%0t l2 write bank %0d row %0d p0 %0d/%h/%0d p1 %0d/%h/%0d", $time, b, l2_row[b],
                 l2_wdata[b][0].valid, l2_wdata[b][0].key, l2_wdata[b][0].bkt,
                 l2_wdata[b][1].valid, l2_wdata[b][1].key, l2_wdata[b][1].bkt);
      end
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      if (trace && l3_req[h] && l3_gnt[h]) begin
        $display("%0t l3 %s half %0d row %0d mask %h s0 %0d/%0d", $time,
                 l3_write[h] ? "write" : "read", h, l3_row[h], l3_wmask[h], l3_wdata[h][0].state,
                 l3_wdata[h][0].len);
      end
    end
    if (trace && u_dut.u_alloc.map_event) begin
      $display(
          "%0t alloc take2 %0d %0d/%0d rel2 %0d %0d/%0d take3 %0d %0d rel3 %0d %0d settle %0d abort %0d",
          $time, u_dut.u_alloc.lpm_alloc_l2_take, u_dut.u_alloc.lpm_alloc_l2_take_bank,
          u_dut.u_alloc.lpm_alloc_l2_take_row, u_dut.u_alloc.lpm_alloc_l2_release,
          u_dut.u_alloc.lpm_alloc_l2_release_bank, u_dut.u_alloc.lpm_alloc_l2_release_row,
          u_dut.u_alloc.lpm_alloc_l3_take, u_dut.u_alloc.lpm_alloc_l3_take_bkt,
          u_dut.u_alloc.lpm_alloc_l3_release, u_dut.u_alloc.lpm_alloc_l3_release_bkt,
          ctrl_all_txn_settle, ctrl_all_txn_abort);
    end
    if (trace && lpm_ctrl_done) begin
      $display("%0t done %s change %0d", $time, lpm_ctrl_code.name(), lpm_ctrl_change);
    end
  end

  always @(posedge clk) begin
    if (trace && (u_dut.state_q != u_dut.state_d)) begin
      $display("%0t dut %s -> %s", $time, u_dut.state_q.name(), u_dut.state_d.name());
    end
  end

  always @(posedge clk) begin
    expect_t e;
    e = exp_pipe[LKP_DEPTH-1];
    if (e.valid && (run_cycles > LKP_DEPTH)) begin
      lookups_checked++;
      if (evac_watch) begin
        evac_lookups++;
      end
      if (e.hit) begin
        lookups_hit++;
      end
      if (e.hit && (e.source == LPM_SRC_L2_DEFAULT)) begin
        default_hits++;
      end
      if (e.hit && (e.source == LPM_SRC_L1_DEFAULT)) begin
        l1_default_hits++;
      end
      // the fill run keeps no pivot model, so only the next hop is compared there
      if ((lpm_res.hit !== e.hit) || lpm_res.err || (e.hit && ((lpm_res.nexthop !== e.nexthop) ||
                                                               (!fill_mode && (lpm_res.source !== e.source))))) begin
        fail_count++;
        if (fail_count < 20) begin
          $display(
              "%0t FAIL lookup v6=%0d vrf=%0d addr=%h epoch=%0d: got hit=%0d err=%0d src=%0d nh=%h, want hit=%0d src=%0d nh=%h",
              $time, e.ipv6, e.vrf, e.addr, e.epoch, lpm_res.hit, lpm_res.err, lpm_res.source,
              lpm_res.nexthop, e.hit, e.source, e.nexthop);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (state_watch && ((state_trail.size() == 0) || (state_trail[$] != u_dut.state_q))) begin
      state_trail.push_back(u_dut.state_q);
    end
  end

  always @(posedge clk) begin
    if (inj_taken) begin
      inj_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cmd_watch && upd_l1_we) begin
      watch_l1_idx.push_back(int'(upd_l1_idx));
      watch_l1_entry.push_back(upd_l1_entry);
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      if (cmd_watch && l2_req[b] && l2_gnt[b] && l2_write[b]) begin
        watch_l2_bank.push_back(b);
        watch_l2_row.push_back(int'(l2_row[b]));
        watch_l2_data.push_back(l2_wdata[b]);
      end
    end
  end

  // copy-on-write: no command writes an l2 row that a lookup of the committed epoch can read
  always @(posedge clk) begin
    for (int b = 0; b < L2_BANKS; b++) begin
      if (l2_req[b] && l2_gnt[b] && l2_write[b]) begin
        l2_writes++;
        for (int i = 0; i < L1_N; i++) begin
          kc_lpm_l1_ver_t ver;
          ver = (l1_upd_entries[i].next_valid && (l1_upd_entries[i].next_tag == epoch[0])) ?
              l1_upd_entries[i].nxt : l1_upd_entries[i].cur;
          if (entry_visible(
                  l1_upd_entries[i].state, l1_upd_entries[i].tag, epoch[0]
              ) && ver.row_valid[b] && (ver.row[b] == l2_row[b])) begin
            fail_count++;
            $display("FAIL l2 write to bank %0d row %0d, which committed entry %0d uses", b,
                     l2_row[b], i);
          end
        end
      end
    end
  end

  // pivots written while a split evacuation runs
  always @(posedge clk) begin
    if (evac_watch) begin
      for (int b = 0; b < L2_BANKS; b++) begin
        if (l2_req[b] && l2_gnt[b] && l2_write[b]) begin
          for (int p = 0; p < L2_PIVOTS; p++) begin
            if (l2_wdata[b][p].valid && l2_wdata[b][p].bkt_valid) evac_written.push_back(l2_wdata[b][p]);
          end
        end
      end
    end
  end

  // two data bits of the chosen word flip in the ram once the check pass is over, before the move pass reads
  // anything; the low data bits are a next hop in a route word and the default next hop in a pivot
  task automatic flip_codeword();
    int addr;
    int base;
    addr = flip_row / SUB_BANKS;
    base = flip_slot * (flip_l2 ? kc_lpm_pkg::L2_PIVOT_CW_W : kc_lpm_pkg::L3_SLOT_CW_W);
    case ({flip_l2, 2'(flip_unit), 1'(flip_row % SUB_BANKS)})
      4'b0000: u_tmem.g_l3_half[0].u_bank.g_sub[0].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b0001: u_tmem.g_l3_half[0].u_bank.g_sub[1].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b0010: u_tmem.g_l3_half[1].u_bank.g_sub[0].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b0011: u_tmem.g_l3_half[1].u_bank.g_sub[1].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1000: u_tmem.g_l2_bank[0].u_bank.g_sub[0].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1001: u_tmem.g_l2_bank[0].u_bank.g_sub[1].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1010: u_tmem.g_l2_bank[1].u_bank.g_sub[0].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1011: u_tmem.g_l2_bank[1].u_bank.g_sub[1].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1100: u_tmem.g_l2_bank[2].u_bank.g_sub[0].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1101: u_tmem.g_l2_bank[2].u_bank.g_sub[1].u_sram.mem[addr][base+:2] ^= 2'b11;
      4'b1110: u_tmem.g_l2_bank[3].u_bank.g_sub[0].u_sram.mem[addr][base+:2] ^= 2'b11;
      default: u_tmem.g_l2_bank[3].u_bank.g_sub[1].u_sram.mem[addr][base+:2] ^= 2'b11;
    endcase
  endtask

  // the entry split trigger flips the word after the insert has read its bucket and before the restart reads it
  always @(posedge clk) begin
    if (flip_armed && (flip_at_esplit ? ((u_dut.state_q >= LPM_ESPLIT_OLD) && (u_dut.state_q <= LPM_ESPLIT_NEW_WAIT)) :
                       u_dut.evac_pick)) begin
      flip_codeword();
      flip_armed <= 1'b0;
      flip_done  <= 1'b1;
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < L2_BANKS; b++) begin
      if (l2_req[b] && l2_gnt[b] && l2_write[b]) begin
        for (int s = 0; s < L2_PIVOTS; s++) begin
          if (l2_wmask[b][s]) l2_shadow[b][l2_row[b]][s] = l2_wdata[b][s];
        end
      end
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      if (l3_req[h] && l3_gnt[h] && l3_write[h]) begin
        for (int s = 0; s < L3_SLOTS; s++) begin
          if (l3_wmask[h][s]) l3_shadow[h][l3_row[h]][s] = l3_wdata[h][s];
        end
      end
    end
  end

  // log rows of the open transaction
  always @(posedge clk) begin
    if (lpm_ctrl_log_valid) begin
      log_q.push_back(lpm_ctrl_log_row);
      cmd_log_rows++;
    end
  end

  // l3 bucket allocation as documented: lowest free row, half 0 first for ipv4; the second bucket of a split
  // is taken from the top, highest row, half 1 first
  function automatic bit bucket_take(input bit ipv6, input bit top, output int bkt);
    for (int i = 0; i < L3_ROWS; i++) begin
      int r;
      r = top ? (L3_ROWS - 1 - i) : i;
      if (ipv6 && (r >= split_model) && !row_used[0][r] && !row_used[1][r]) begin
        row_used[0][r] = 1'b1;
        row_used[1][r] = 1'b1;
        taken_rows.push_back(2 * r);
        taken_rows.push_back(2 * r + 1);
        bkt = 2 * r;
        return 1'b1;
      end
      if (!ipv6 && (r < split_model) && (!row_used[0][r] || !row_used[1][r])) begin
        int h;
        h = top ? (row_used[1][r] ? 0 : 1) : (row_used[0][r] ? 1 : 0);
        row_used[h][r] = 1'b1;
        taken_rows.push_back(2 * r + h);
        bkt = 2 * r + h;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // an emptied bucket is free at once when this transaction took it, else after settle
  function automatic void bucket_release(input bit ipv6, input int bkt);
    int parts[$];
    parts.push_back(bkt);
    if (ipv6) parts.push_back(bkt + 1);
    foreach (parts[p]) begin
      int found[$];
      found = taken_rows.find_first_index(x) with (x == parts[p]);
      if (found.size() != 0) begin
        taken_rows.delete(found[0]);
        row_used[parts[p]%2][parts[p]/2] = 1'b0;
      end else begin
        released_rows.push_back(parts[p]);
      end
    end
  endfunction

  function automatic int buckets_free(input bit ipv6);
    int n;
    n = 0;
    for (int r = 0; r < L3_ROWS; r++) begin
      if (ipv6 && (r >= split_model) && !row_used[0][r] && !row_used[1][r]) n++;
      if (!ipv6 && (r < split_model)) n += int'(!row_used[0][r]) + int'(!row_used[1][r]);
    end
    return n;
  endfunction

  function automatic bit [75:0] key_mask76(input int klen);
    return (klen == 0) ? 76'd0 : ~({76{1'b1}} >> klen);
  endfunction

  function automatic bit [75:0] rkey_full(input rkey_t k);
    return {k[82:71], k[63:0]};
  endfunction

  function automatic int rkey_klen(input rkey_t k);
    return VRF_W + int'(k[70:64]);
  endfunction

  function automatic int pkey_len(input pkey_t p);
    return int'(p[82:76]);
  endfunction

  function automatic pkey_t make_pkey(input bit ipv6, input int klen, input bit [75:0] key);
    return {ipv6, 7'(klen), key & key_mask76(klen)};
  endfunction

  function automatic bit covers(input pkey_t p, input bit ipv6, input bit [75:0] key,
                                input int klen);
    return (p[83] == ipv6) && (pkey_len(p) <= klen) &&
        (((p[75:0] ^ key) & key_mask76(pkey_len(p))) == '0);
  endfunction

  // longest pivot covering a key in a pivot set
  function automatic bit find_pivot(const ref tpiv_t set[pkey_t], input bit ipv6,
                                    input bit [75:0] key, input int klen, output pkey_t best);
    bit found;
    found = 1'b0;
    best  = '0;
    foreach (set[p]) begin
      if (covers(p, ipv6, key, klen) && (!found || (pkey_len(p) > pkey_len(best)))) begin
        best  = p;
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic int pivot_count(input bit ipv6);
    int n;
    n = 0;
    foreach (pv_o[p]) begin
      if (p[83] == ipv6) n++;
    end
    return n;
  endfunction

  // longest l1 entry of the open structure covering a key
  function automatic bit find_entry(input bit ipv6, input bit [75:0] key, input int klen,
                                    output pkey_t best);
    bit found;
    found = 1'b0;
    best  = '0;
    foreach (en_o[e]) begin
      if (covers(e, ipv6, key, klen) && (!found || (pkey_len(e) > pkey_len(best)))) begin
        best  = e;
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // a pivot belongs to the longest entry covering it
  function automatic void entry_pivots(input pkey_t e, output pkey_t list[$]);
    list.delete();
    foreach (pv_o[p]) begin
      pkey_t f;
      if (find_entry(p[83], p[75:0], pkey_len(p), f) && (f == e)) list.push_back(p);
    end
  endfunction

  // entry split of the policy: heavy path over the pivot keys from the entry key, where a node inside a vrf
  // is a candidate only at a pivot
  function automatic bit predict_entry_split(input pkey_t e);
    pkey_t list[$];
    int total;
    int node_len;
    bit [75:0] node_key;
    int best_score;
    int best_len;
    bit [75:0] best_key;
    bit found;
    int max_len;
    entry_pivots(e, list);
    total = list.size();
    node_len = pkey_len(e);
    node_key = e[75:0];
    max_len = e[83] ? LPM_V6_KEY_LEN : LPM_V4_KEY_LEN;
    best_score = 1 << 30;
    best_len = 0;
    best_key = '0;
    found = 1'b0;
    while (node_len < max_len) begin
      int c0;
      int c1;
      int c;
      bit at_pivot;
      c0 = 0;
      c1 = 0;
      foreach (list[i]) begin
        if ((pkey_len(list[i]) > node_len) && (((list[i][75:0] ^ node_key) & key_mask76(node_len)) == '0)) begin
          if (list[i][75-node_len]) c1++;
          else c0++;
        end
      end
      if (c0 + c1 == 0) break;
      node_key[75-node_len] = (c1 > c0);
      node_len++;
      c = (c1 > c0) ? c1 : c0;
      at_pivot = 1'b0;
      foreach (list[i]) begin
        if ((pkey_len(list[i]) == node_len) && (list[i][75:0] == (node_key & key_mask76(node_len)))) begin
          at_pivot = 1'b1;
        end
      end
      if (((node_len < VRF_W) || at_pivot) && (c >= 1) && (c < PIVOTS_PER_ENTRY) && (total - c >= 1) &&
          (total - c < PIVOTS_PER_ENTRY)) begin
        int score;
        score = (2 * c > total) ? (2 * c - total) : (total - 2 * c);
        if (score < best_score) begin
          best_score = score;
          best_len = node_len;
          best_key = node_key & key_mask76(node_len);
          found = 1'b1;
        end
      end
    end
    if (!found) return 1'b0;
    en_o[make_pkey(e[83], best_len, best_key)] = 1'b1;
    entry_splits++;
    return 1'b1;
  endfunction

  // a new pivot of entry e needs a split of e first when e holds every pivot it can
  function automatic bit entry_room(input pkey_t e);
    pkey_t list[$];
    entry_pivots(e, list);
    if (list.size() < PIVOTS_PER_ENTRY) return 1'b1;
    return predict_entry_split(e);
  endfunction

  // after a delete, an entry that still exists moves into its parent when both hold at most 48 pivots, not
  // counting its root without a bucket, and is freed when it holds no route
  function automatic void predict_entry_merge(input pkey_t e);
    pkey_t list[$];
    pkey_t up[$];
    pkey_t parent;
    bit found;
    int moved;
    if (!en_o.exists(e) || (pkey_len(e) == 0)) return;
    found = 1'b0;
    parent = '0;
    foreach (en_o[f]) begin
      if ((pkey_len(f) < pkey_len(e)) && covers(f, e[83], e[75:0], pkey_len(e)) &&
          (!found || (pkey_len(f) > pkey_len(parent)))) begin
        parent = f;
        found  = 1'b1;
      end
    end
    entry_pivots(e, list);
    moved = 0;
    foreach (list[i]) begin
      if (pv_o[list[i]].bkt >= 0) moved++;
    end
    if (found) entry_pivots(parent, up);
    if ((found && (up.size() + moved <= 48)) || (moved == 0)) begin
      foreach (list[i]) begin
        if (pv_o[list[i]].bkt < 0) pv_o.delete(list[i]);
      end
      en_o.delete(e);
      if (found && (up.size() + moved <= 48)) entry_merges++;
      else entries_freed++;
    end
  endfunction

  // routes of the open set whose bucket is that of pivot p
  function automatic void bucket_routes(input pkey_t p, output rkey_t list[$]);
    list.delete();
    foreach (open_set[k]) begin
      pkey_t q;
      if ((k[70:64] != 0) && covers(p, k[83], rkey_full(k), rkey_klen(k)) && find_pivot(
              pv_o, k[83], rkey_full(k), rkey_klen(k), q
          ) && (q == p)) begin
        list.push_back(k);
      end
    end
  endfunction

  // heavy-path walk of the allocation policy over the keys of a full bucket
  function automatic bit heavy_path(input bit [75:0] keys[$], input int lens[$],
                                    input int start_len, input int max_len, output int best_len,
                                    output bit [75:0] best_key);
    int total;
    int best_score;
    int node_len;
    bit [75:0] node_key;
    bit found;
    total = keys.size();
    node_len = start_len;
    node_key = keys[0] & key_mask76(start_len);
    best_score = 1 << 30;
    found = 1'b0;
    best_len = 0;
    best_key = '0;
    while (node_len < max_len) begin
      int c0;
      int c1;
      int c;
      c0 = 0;
      c1 = 0;
      foreach (keys[r]) begin
        if ((lens[r] > node_len) && (((keys[r] ^ node_key) & key_mask76(node_len)) == '0)) begin
          if (keys[r][75-node_len]) c1++;
          else c0++;
        end
      end
      if (c0 + c1 == 0) break;
      node_key[75-node_len] = (c1 > c0);
      node_len++;
      c = (c1 > c0) ? c1 : c0;
      if ((c >= 1) && (c <= L3_SLOTS) && (total - c <= L3_SLOTS)) begin
        int score;
        score = (2 * c > total) ? (2 * c - total) : (total - 2 * c);
        if (score < best_score) begin
          best_score = score;
          best_len = node_len;
          best_key = node_key;
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // a full bucket: the live routes and the new one are split at the policy's node, or rewritten when
  // they fit; returns the code
  function automatic kc_rcode_e predict_split(input rkey_t k, input pkey_t p);
    rkey_t list[$];
    bit [75:0] keys[$];
    int lens[$];
    int total;
    int node_len;
    bit [75:0] node_key;
    bit found;
    bit ipv6;
    int a_bkt;
    int b_bkt;
    pkey_t n;
    ipv6 = k[83];
    bucket_routes(p, list);
    list = list.find(x) with (x != k);
    list.push_back(k);
    foreach (list[i]) begin
      keys.push_back(rkey_full(list[i]));
      lens.push_back(rkey_klen(list[i]));
    end
    total = list.size();
    found = (total > L3_SLOTS) && heavy_path(
        keys, lens, pkey_len(p), ipv6 ? LPM_V6_KEY_LEN : LPM_V4_KEY_LEN, node_len, node_key);
    if (total > L3_SLOTS && !found) begin
      return RC_TABLE_FULL;
    end
    if (buckets_free(ipv6) < int'(found) + int'(!pv_o[p].priv)) return RC_TABLE_FULL;
    if (found) begin
      pkey_t e;
      void'(find_entry(ipv6, p[75:0], pkey_len(p), e));
      if (!entry_room(e)) return RC_TABLE_FULL;
    end
    if (found) begin
      void'(bucket_take(ipv6, 1'b0, a_bkt));
      n = make_pkey(ipv6, node_len, node_key);
    end
    if (!pv_o[p].priv) begin
      void'(bucket_take(ipv6, found, b_bkt));
      bucket_release(ipv6, pv_o[p].bkt);
      pv_o[p].bkt = b_bkt;
    end
    pv_o[p].occ  = total;
    pv_o[p].pend = 0;
    pv_o[p].priv = 1'b1;
    if (found) begin
      int moved;
      moved = 0;
      foreach (list[i]) begin
        if (covers(n, ipv6, keys[i], lens[i])) moved++;
      end
      pv_o[n] = '{bkt: a_bkt, occ: moved, pend: 0, priv: 1'b1};
      pv_o[p].occ = total - moved;
      splits++;
    end else begin
      rewrites++;
    end
    foreach (list[i]) begin
      padd[list[i]] = 1'b0;
    end
    return RC_OK;
  endfunction

  // a delete that leaves routes in its bucket merges them into the anchor's bucket when both fit in one
  function automatic bit predict_merge(input rkey_t k, input pkey_t p);
    pkey_t pe;
    pkey_t mates[$];
    rkey_t rest[$];
    rkey_t above[$];
    pkey_t a;
    bit found;
    bit ipv6;
    int bkt;
    ipv6 = k[83];
    bucket_routes(p, rest);
    rest = rest.find(x) with (x != k);
    if (rest.size() == 0) return 1'b0;
    found = 1'b0;
    a = '0;
    void'(find_entry(ipv6, p[75:0], pkey_len(p), pe));
    entry_pivots(pe, mates);
    foreach (mates[j]) begin
      pkey_t q;
      q = mates[j];
      if ((pkey_len(
              q
          ) < pkey_len(
              p
          )) && covers(
              q, ipv6, p[75:0], pkey_len(p)
          ) && (!found || (pkey_len(
              q
          ) > pkey_len(
              a
          )))) begin
        a = q;
        found = 1'b1;
      end
    end
    if (!found || poisoned.exists(a) || (pv_o[a].bkt < 0)) return 1'b0;
    bucket_routes(a, above);
    if ((rest.size() + above.size() > L3_SLOTS) || (!pv_o[a].priv && (buckets_free(
            ipv6
        ) == 0))) begin
      return 1'b0;
    end
    if (!pv_o[a].priv) begin
      void'(bucket_take(ipv6, 1'b0, bkt));
      bucket_release(ipv6, pv_o[a].bkt);
      pv_o[a].bkt = bkt;
    end
    bucket_release(ipv6, pv_o[p].bkt);
    pv_o.delete(p);
    open_set.delete(k);
    padd.delete(k);
    foreach (rest[i]) padd[rest[i]] = 1'b0;
    foreach (above[i]) padd[above[i]] = 1'b0;
    pv_o[a].occ  = rest.size() + above.size();
    pv_o[a].pend = 0;
    pv_o[a].priv = 1'b1;
    merges++;
    return 1'b1;
  endfunction

  // expected code of a route command, and the model update when it applies
  function automatic void predict(input bit insert, input bit ipv6, input bit [11:0] vrf,
                                  input int len, input bit [63:0] addr, input bit [15:0] nh,
                                  input int log_space, output kc_rcode_e code, output bit change);
    rkey_t k;
    pkey_t p;
    bit has_pivot;
    bit vis;
    int log_need;
    k = route_key(ipv6, vrf, len, addr);
    vis = open_set.exists(k);
    code = RC_OK;
    change = 1'b0;
    log_need = 0;
    has_pivot = (len != 0) && (len <= len_max(ipv6)) &&
        find_pivot(pv_o, ipv6, rkey_full(k), rkey_klen(k), p);
    if (has_pivot && poisoned.exists(p)) begin
      code = RC_UNCORRECTABLE;
      return;
    end
    if (len > len_max(ipv6)) begin
      code = RC_UNSUPPORTED_MASK;
      return;
    end
    if (len == 0) begin
      if (insert && vis && (open_set[k] == nh)) return;
      if (!insert && !vis) begin
        code = RC_NOT_FOUND;
        return;
      end
      log_need = (vrf_logged.exists(vrf) && vrf_logged[vrf]) ? 0 : 1;
      if (log_need > log_space) begin
        code = RC_TXN_TOO_LARGE;
        return;
      end
      vrf_logged[vrf] = 1'b1;
      if (insert) open_set[k] = nh;
      else open_set.delete(k);
      change = 1'b1;
      return;
    end
    if (!insert) begin
      rkey_t rest[$];
      pkey_t e;
      if (!vis) begin
        code = RC_NOT_FOUND;
        return;
      end
      void'(find_entry(ipv6, p[75:0], pkey_len(p), e));
      if (predict_merge(k, p)) begin
        change = 1'b1;
        predict_entry_merge(e);
        return;
      end
      if (padd.exists(k) && padd[k]) begin
        padd[k] = 1'b0;
        pv_o[p].occ--;
        pv_o[p].pend--;
      end else begin
        log_need = (pv_o[p].pend > 0) ? 0 : (ipv6 ? 2 : 1);
        if (log_need > log_space) begin
          code = RC_TXN_TOO_LARGE;
          return;
        end
        pv_o[p].pend++;
      end
      open_set.delete(k);
      bucket_routes(p, rest);
      if (rest.size() == 0) begin
        pkey_t mates[$];
        bucket_release(ipv6, pv_o[p].bkt);
        if ((pkey_len(p) == pkey_len(e)) && (pkey_len(e) >= VRF_W)) begin
          // the entry's own root keeps its pivot without a bucket
          pv_o[p].bkt = -1;
          roots_emptied++;
        end else begin
          pv_o.delete(p);
          pivots_removed++;
          entry_pivots(e, mates);
          if (mates.size() == 0) begin
            en_o.delete(e);
            entries_freed++;
          end
        end
      end
      change = 1'b1;
      predict_entry_merge(e);
      return;
    end
    if (vis && (open_set[k] == nh)) return;
    if (!has_pivot) begin
      int bkt;
      pkey_t e;
      bit top;
      top = !find_entry(ipv6, rkey_full(k), rkey_klen(k), e);
      if (buckets_free(ipv6) == 0) begin
        code = RC_TABLE_FULL;
        return;
      end
      log_need = ipv6 ? 2 : 1;
      if (log_need > log_space) begin
        code = RC_TXN_TOO_LARGE;
        return;
      end
      if (top) begin
        en_o[make_pkey(ipv6, 0, '0)] = 1'b1;
      end else if (!entry_room(e)) begin
        code = RC_TABLE_FULL;
        return;
      end
      void'(bucket_take(ipv6, 1'b0, bkt));
      pv_o[make_pkey(ipv6, VRF_W, rkey_full(k))] = '{bkt: bkt, occ: 1, pend: 1, priv: 1'b1};
      padd[k] = 1'b1;
      open_set[k] = nh;
      change = 1'b1;
      return;
    end
    if (vis && padd.exists(k) && padd[k]) begin
      open_set[k] = nh;
      change = 1'b1;
      return;
    end
    if (pv_o[p].bkt < 0) begin
      int bkt;
      if (buckets_free(ipv6) == 0) begin
        code = RC_TABLE_FULL;
        return;
      end
      log_need = ipv6 ? 2 : 1;
      if (log_need > log_space) begin
        code = RC_TXN_TOO_LARGE;
        return;
      end
      void'(bucket_take(ipv6, 1'b0, bkt));
      pv_o[p] = '{bkt: bkt, occ: 1, pend: 1, priv: 1'b1};
      padd[k] = 1'b1;
      open_set[k] = nh;
      change = 1'b1;
      return;
    end
    if (pv_o[p].occ >= L3_SLOTS) begin
      code = predict_split(k, p);
      if (code != RC_OK) return;
      open_set[k] = nh;
      change = 1'b1;
      return;
    end
    log_need = (pv_o[p].pend > 0) ? 0 : (ipv6 ? 2 : 1);
    if (log_need > log_space) begin
      code = RC_TXN_TOO_LARGE;
      return;
    end
    pv_o[p].pend += vis ? 2 : 1;
    pv_o[p].occ++;
    padd[k] = 1'b1;
    open_set[k] = nh;
    change = 1'b1;
  endfunction

  // occupancy after the transaction ends
  function automatic void recount();
    padd.delete();
    vrf_logged.delete();
    taken_rows.delete();
    released_rows.delete();
    foreach (pv_o[p]) begin
      pv_o[p].occ  = 0;
      pv_o[p].pend = 0;
      pv_o[p].priv = 1'b0;
    end
    foreach (open_set[k]) begin
      pkey_t p;
      if ((k[70:64] != 0) && find_pivot(pv_o, k[83], rkey_full(k), rkey_klen(k), p)) begin
        pv_o[p].occ++;
      end
    end
  endfunction

  // the next row write of the table takes a double-bit error in one slot
  task automatic arm_double_error(input kc_table_e table_id, input int slot, input int bit_a, input int bit_b);
    err_inj = '0;
    err_inj.arm = 1'b1;
    err_inj.table_id = table_id;
    err_inj.slot = 4'(slot);
    err_inj.double_bit = 1'b1;
    err_inj.bit_a = 10'(bit_a);
    err_inj.bit_b = 10'(bit_b);
    inj_seen = 1'b0;
  endtask

  // controller model
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send(input kc_opcode_e op, input bit ipv6, input bit [11:0] vrf, input int len,
                      input bit [63:0] addr, input bit [15:0] nh, input int split_arg,
                      output kc_rcode_e code, output bit change);
    int space;
    int wait_count;
    // a back-to-back command is driven at once, so the engine sees it on the cycle after the last answer
    if (!back_to_back) @(negedge clk);
    space = (log_space_force >= 0) ? log_space_force : (TXN_LOG_DEPTH - log_q.size());
    ctrl_all_hdr = '0;
    ctrl_all_hdr.opcode = op;
    ctrl_all_hdr.flags[FLAG_LPM_IPV6] = ipv6;
    ctrl_all_hdr.cookie = 16'(cmd_count);
    if (op == OP_SET_SPLIT) begin
      ctrl_all_hdr.arg = 32'(split_arg);
    end else begin
      ctrl_all_hdr.arg = {9'd0, 7'(len), nh};
    end
    ctrl_all_beats = '0;
    ctrl_all_beats[0] = 64'(vrf) | (force_vrf_pad ? 64'h1000 : 64'h0);
    ctrl_all_beats[1] = ipv6 ? addr : {32'd0, addr[63:32]};
    ctrl_all_log_space = LOG_SPACE_W'(space);
    ctrl_lpm_start = 1'b1;
    cmd_log_rows = 0;
    @(negedge clk);
    ctrl_lpm_start = 1'b0;
    wait_count = 0;
    while (!lpm_ctrl_done) begin
      @(negedge clk);
      wait_count++;
      // an evacuation walks every entry of the family twice
      if (wait_count > ((op == OP_SET_SPLIT) ? EVAC_TIMEOUT : CMD_TIMEOUT)) begin
        fail_count++;
        $display("FAIL command timeout op=%h", op);
        verdict();
      end
    end
    code   = lpm_ctrl_code;
    change = lpm_ctrl_change;
    @(negedge clk);
    cmd_count++;
    code_seen[code]++;
    if (!change && (cmd_log_rows != 0)) begin
      fail_count++;
      $display("FAIL a command without change logged %0d rows", cmd_log_rows);
    end
    if (cmd_log_rows > space) begin
      fail_count++;
      $display("FAIL %0d log rows with space %0d", cmd_log_rows, space);
    end
  endtask

  task automatic route(input bit insert, input bit ipv6, input bit [11:0] vrf, input int len,
                       input bit [63:0] addr, input bit [15:0] nh);
    kc_rcode_e want;
    kc_rcode_e got;
    bit want_change;
    bit got_change;
    int space;
    bit [63:0] masked;
    masked = addr & prefix_mask(len);
    if (!ipv6) masked[31:0] = '0;
    space = (log_space_force >= 0) ? log_space_force : (TXN_LOG_DEPTH - log_q.size());
    predict(insert, ipv6, vrf, len, masked, nh, space, want, want_change);
    send(insert ? OP_LPM_INSERT : OP_LPM_DELETE, ipv6, vrf, len, addr, nh, 0, got, got_change);
    if ((got != want) || (got_change != want_change)) begin
      fail_count++;
      $display("FAIL %s v6=%0d vrf=%0d /%0d %h nh=%h: code %s change %0d, want %s change %0d",
               insert ? "insert" : "delete", ipv6, vrf, len, masked, nh, got.name(), got_change,
               want.name(), want_change);
    end
    if (want_change) begin
      txn_dirty = 1'b1;
    end
    if (insert && (len <= len_max(ipv6))) begin
      route_t r;
      r.ipv6 = ipv6;
      r.vrf = vrf;
      r.len = 7'(len);
      r.addr = masked;
      r.nexthop = nh;
      pool.push_back(r);
    end
  endtask

  task automatic set_split(input int target, input kc_rcode_e want);
    kc_rcode_e got;
    bit got_change;
    int moving;
    bit ipv6;
    ipv6 = (target > split_model);
    moving = (want == RC_OK) ? evac_count(target) : 0;
    evac_written.delete();
    evac_watch = 1'b1;
    send(OP_SET_SPLIT, 1'b0, '0, 0, '0, '0, target, got, got_change);
    evac_watch = 1'b0;
    if ((got != want) || (got_change != (moving != 0))) begin
      fail_count++;
      $display("FAIL set_split %0d: code %s change %0d, want %s change %0d", target, got.name(),
               got_change, want.name(), moving != 0);
    end
    if ((got == RC_OK) && got_change) begin
      evac_follow(ipv6, target);
      if (int'(lpm_split) != split_model) begin
        fail_count++;
        $display("FAIL split register %0d moved before the settle, want %0d", lpm_split, split_model);
      end
      txn_dirty = 1'b1;
      commit();
      evacs++;
    end
    if (got == RC_OK) begin
      split_model = target;
    end
    if ((got != RC_OK) && (evac_written.size() != 0)) begin
      fail_count++;
      $display("FAIL set_split %0d refused after %0d pivot writes", target, evac_written.size());
    end
    if (int'(lpm_split) != split_model) begin
      fail_count++;
      $display("FAIL split register %0d, want %0d", lpm_split, split_model);
    end
  endtask

  // the split check of the model: a move over free rows always passes, and outside a transaction the live
  // buckets of the rows that change family must fit in the free buckets beyond the new split
  function automatic kc_rcode_e split_expect(input int target);
    int lo;
    int hi;
    int live;
    int room;
    if (target > L3_ROWS) return RC_BAD_COMMAND;
    lo   = (target < split_model) ? target : split_model;
    hi   = (target < split_model) ? split_model : target;
    live = 0;
    for (int r = lo; r < hi; r++) begin
      live += int'(row_used[0][r]) + int'(row_used[1][r]);
    end
    if (live == 0) return RC_OK;
    if (txn_dirty) return RC_TABLE_FULL;

    // the check pass reads every marked bucket before it counts room, so an uncorrectable one decides
    foreach (poisoned[p]) begin
      if (pv_o.exists(p) && (pv_o[p].bkt >= 0) && (pv_o[p].bkt / 2 >= lo) && (pv_o[p].bkt / 2 < hi)) begin
        return RC_UNCORRECTABLE;
      end
    end

    room = 0;
    for (int r = 0; r < L3_ROWS; r++) begin
      if ((target < split_model) && (r < target)) room += int'(!row_used[0][r]) + int'(!row_used[1][r]);
      if ((target > split_model) && (r >= target)) room += int'(!row_used[0][r] && !row_used[1][r]);
    end
    return (evac_count(target) <= room) ? RC_OK : RC_TABLE_FULL;
  endfunction

  // buckets of the model's pivots in the rows that change family
  function automatic int evac_count(input int target);
    int lo;
    int hi;
    int n;
    lo = (target < split_model) ? target : split_model;
    hi = (target < split_model) ? split_model : target;
    n  = 0;
    foreach (pv_o[p]) begin
      if ((pv_o[p].bkt >= 0) && (pv_o[p].bkt / 2 >= lo) && (pv_o[p].bkt / 2 < hi)) n++;
    end
    return n;
  endfunction

  // the moved buckets must be exactly the lowest free ones beyond the new split, one per moved pivot; the
  // pivot writes seen on the l2 ports say which pivot took which
  task automatic evac_follow(input bit ipv6, input int target);
    int lo;
    int hi;
    int want[$];
    int got[$];
    lo = ipv6 ? split_model : target;
    hi = ipv6 ? target : split_model;
    for (int r = 0; r < L3_ROWS; r++) begin
      if (ipv6 && (r >= target) && !row_used[0][r] && !row_used[1][r]) want.push_back(2 * r);
      for (int h = 0; h < L3_HALVES; h++) begin
        if (!ipv6 && (r < target) && !row_used[h][r]) want.push_back(2 * r + h);
      end
    end
    foreach (pv_o[p]) begin
      if ((p[83] == ipv6) && (pv_o[p].bkt >= 0) && (pv_o[p].bkt / 2 >= lo) && (pv_o[p].bkt / 2 < hi)) begin
        int moved_to;
        moved_to = -1;
        foreach (evac_written[i]) begin
          if (make_pkey(ipv6, int'(evac_written[i].len), evac_written[i].key) == p) begin
            moved_to = int'(evac_written[i].bkt);
          end
        end
        if (moved_to < 0) begin
          fail_count++;
          $display("FAIL pivot /%0d %h kept bucket %0d in the rows that change family", pkey_len(p), p[75:0],
                   pv_o[p].bkt);
          continue;
        end
        got.push_back(moved_to);
        bucket_release(ipv6, pv_o[p].bkt);
        pv_o[p].bkt = moved_to;
      end
    end
    got.sort();
    while (want.size() > got.size()) want.pop_back();
    if (got != want) begin
      fail_count++;
      $display("FAIL evacuation took buckets %p, want the lowest free %p", got, want);
    end
    foreach (got[i]) begin
      row_used[got[i]%2][got[i]/2] = 1'b1;
      if (ipv6) row_used[1][got[i]/2] = 1'b1;
    end
    evac_moved += got.size();
  endtask

  task automatic walk_log(input bit abort);
    foreach (log_q[i]) begin
      ctrl_lpm_settle_valid = 1'b1;
      ctrl_all_settle_abort = abort;
      ctrl_all_settle_row   = log_q[i];
      while (!lpm_ctrl_settle_ready) @(negedge clk);
      @(negedge clk);
    end
    ctrl_lpm_settle_valid = 1'b0;
    while (!lpm_ctrl_settle_idle) @(negedge clk);
    log_q.delete();
  endtask

  // the engine's free maps against the model after the transaction ends, and every l2 row free without pivots
  task automatic check_maps();
    int wrong;
    wrong = 0;
    @(negedge clk);
    for (int h = 0; h < L3_HALVES; h++) begin
      for (int r = 0; r < L3_ROWS; r++) begin
        if (u_dut.u_alloc.l3_free_q[h][r] == row_used[h][r]) wrong++;
      end
    end
    if (wrong != 0) begin
      fail_count++;
      $display("FAIL %0d l3 buckets differ from the model's free map", wrong);
    end
    if ((pv_o.size() == 0) && (u_dut.u_alloc.l2_free_q != '1)) begin
      fail_count++;
      $display("FAIL l2 rows held with no pivot left");
    end
  endtask

  // after a settle or abort the tables hold exactly the reachable pivots and routes, as an audit counts them
  task automatic check_clean();
    int pivots_live;
    int slots_live;
    int slots_want;
    int stale;
    int pending;
    pending = 0;
    pivots_live = 0;
    slots_live = 0;
    slots_want = 0;
    stale = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int r = 0; r < L2_ROWS; r++) begin
        for (int s = 0; s < L2_PIVOTS; s++) begin
          if (l2_shadow[b][r][s].valid) pivots_live++;
        end
      end
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      for (int r = 0; r < L3_ROWS; r++) begin
        for (int s = 0; s < L3_SLOTS; s++) begin
          if (l3_shadow[h][r][s].state != ST_EMPTY) begin
            slots_live++;
            if (!row_used[h][r]) stale++;
          end
          if ((l3_shadow[h][r][s].state == ST_PEND_ADD) || (l3_shadow[h][r][s].state == ST_PEND_DEL)) begin
            pending++;
          end
        end
      end
    end
    foreach (committed[k]) begin
      if (k[70:64] != 0) slots_want += k[83] ? 2 : 1;
    end
    clean_checks++;
    if ((pivots_live != pv_c.size()) || (slots_live != slots_want) || (stale != 0)) begin
      fail_count++;
      $display("%0t FAIL after settle: %0d live pivots for %0d, %0d live route words for %0d, %0d in free buckets",
               $time, pivots_live, pv_c.size(), slots_live, slots_want, stale);
    end
    // only a word made uncorrectable keeps its pending state, because the settle cannot trust it
    if (pending != stuck_pending) begin
      fail_count++;
      $display("%0t FAIL after settle: %0d pending route words left, %0d expected", $time, pending,
               stuck_pending);
    end
  endtask

  // commit flips the lookup parity, then settle after a drain
  task automatic commit();
    if (!txn_dirty) begin
      recount();
      return;
    end
    @(negedge clk);
    epoch = epoch + 1'b1;
    ctrl_all_parity = ~epoch[0];
    committed = open_set;
    pv_c = pv_o;
    en_c = en_o;
    scan_pivots.delete();
    foreach (pv_c[p]) scan_pivots.push_back(p);
    scan_entries.delete();
    foreach (en_c[e]) scan_entries.push_back(e);
    rebuild_scan();
    wait_cycles(DRAIN_CYCLES);
    ctrl_all_txn_settle = 1'b1;
    @(negedge clk);
    ctrl_all_txn_settle = 1'b0;
    walk_log(1'b0);
    foreach (released_rows[i]) begin
      row_used[released_rows[i]%2][released_rows[i]/2] = 1'b0;
    end
    recount();
    check_maps();
    if (!fill_mode) check_clean();
    txn_dirty = 1'b0;
    commits++;
  endtask

  task automatic abort();
    @(negedge clk);
    ctrl_all_txn_abort = 1'b1;
    @(negedge clk);
    ctrl_all_txn_abort = 1'b0;
    walk_log(1'b1);
    open_set = committed;
    pv_o = pv_c;
    en_o = en_c;
    foreach (taken_rows[i]) begin
      row_used[taken_rows[i]%2][taken_rows[i]/2] = 1'b0;
    end
    recount();
    check_maps();
    if (!fill_mode) check_clean();
    txn_dirty = 1'b0;
    aborts++;
  endtask

  task automatic route1(input bit insert, input bit ipv6, input bit [11:0] vrf, input int len,
                        input bit [63:0] addr, input bit [15:0] nh);
    route(insert, ipv6, vrf, len, addr, nh);
    commit();
  endtask

  // directed cases
  task automatic case_defaults();
    route1(1, 0, 12'd5, 0, 64'd0, 16'h0100);
    route1(1, 0, 12'd5, 32, 64'h0a00_0001_0000_0000, 16'h0101);
    route1(1, 0, 12'd5, 8, 64'h0a00_0000_0000_0000, 16'h0102);
    route1(1, 0, 12'd5, 24, 64'h0a00_0100_0000_0000, 16'h0103);
    route1(1, 1, 12'd5, 0, 64'd0, 16'h0200);
    route1(1, 1, 12'd5, 64, 64'h2001_0db8_0000_0001, 16'h0201);
    route1(1, 1, 12'd5, 16, 64'h2001_0000_0000_0000, 16'h0202);
    route1(1, 1, 12'd5, 48, 64'h2001_0db8_0000_0000, 16'h0203);
    route1(1, 0, 12'd6, 0, 64'd0, 16'h0300);
    route1(1, 0, 12'd6, 32, 64'h0a00_0001_0000_0000, 16'h0301);
    route1(1, 1, 12'd7, 0, 64'd0, 16'h0400);
    wait_cycles(200);
    route1(0, 0, 12'd5, 0, 64'd0, 16'h0);
    route1(1, 0, 12'd5, 0, 64'd0, 16'h0110);
    route1(1, 0, 12'd5, 0, 64'd0, 16'h0110);
    route1(0, 1, 12'd5, 64, 64'h2001_0db8_0000_0001, 16'h0);
    wait_cycles(200);
  endtask

  task automatic bad_vrf_beat();
    kc_rcode_e got;
    bit got_change;
    force_vrf_pad = 1'b1;
    send(OP_LPM_INSERT, 1'b0, 12'd5, 24, 64'h0a0a_0000_0000_0000, 16'h0999, 0, got, got_change);
    force_vrf_pad = 1'b0;
    if ((got != RC_BAD_COMMAND) || got_change) begin
      fail_count++;
      $display("FAIL vrf beat with bits above the vrf: code %s, want BAD_COMMAND", got.name());
    end
  endtask

  // the last route of a family removes its pivot and frees the entry, committed or within one transaction
  task automatic case_empty();
    route1(1, 1, 12'd9, 32, 64'h2009_0000_0000_0000, 16'h0901);
    wait_cycles(60);
    route1(0, 1, 12'd9, 32, 64'h2009_0000_0000_0000, 16'h0);
    wait_cycles(60);
    route(1, 1, 12'd9, 40, 64'h2009_0100_0000_0000, 16'h0902);
    route(0, 1, 12'd9, 40, 64'h2009_0100_0000_0000, 16'h0);
    route(1, 1, 12'd9, 44, 64'h2009_0100_0000_0000, 16'h0903);
    commit();
    wait_cycles(60);
    route(0, 1, 12'd9, 44, 64'h2009_0100_0000_0000, 16'h0);
    abort();
    wait_cycles(60);
    route(0, 1, 12'd9, 44, 64'h2009_0100_0000_0000, 16'h0);
    route(1, 1, 12'd10, 44, 64'h2009_0100_0000_0000, 16'h0904);
    commit();
    wait_cycles(60);
  endtask

  task automatic case_errors();
    bad_vrf_beat();
    route1(0, 0, 12'd5, 16, 64'h0b0b_0000_0000_0000, 16'h0);
    route1(0, 0, 12'd900, 16, 64'h0b0b_0000_0000_0000, 16'h0);
    route1(0, 1, 12'd9, 0, 64'h0, 16'h0);
    route1(1, 0, 12'd5, 33, 64'h0a00_0001_0000_0000, 16'h0999);
    route1(1, 1, 12'd5, 65, 64'h2001_0db8_0000_0001, 16'h0999);
    route1(0, 1, 12'd5, 70, 64'h2001_0db8_0000_0001, 16'h0999);
  endtask

  task automatic case_bucket_full();
    for (int i = 0; i < L3_SLOTS + 2; i++) begin
      route1(1, 0, 12'd20, 16 + i, 64'hc0a8_0000_0000_0000 | (64'(i) << 40), 16'(16'h2000 + i));
    end
    route1(1, 0, 12'd20, 16, 64'hc0a8_0000_0000_0000, 16'h2fff);
    route1(0, 0, 12'd20, 17, 64'hc0a8_0100_0000_0000, 16'h0);
    route1(1, 0, 12'd20, 16, 64'hc0a8_0000_0000_0000, 16'h2ffe);
    route(1, 0, 12'd20, 30, 64'hc0a8_ff00_0000_0000, 16'h2a00);
    route(1, 0, 12'd20, 30, 64'hc0a8_ff00_0000_0000, 16'h2a01);
    route(0, 0, 12'd20, 30, 64'hc0a8_ff00_0000_0000, 16'h0);
    route(1, 0, 12'd20, 31, 64'hc0a8_ff00_0000_0000, 16'h2a02);
    commit();
    wait_cycles(100);
  endtask

  task automatic case_many_vrfs();
    for (int v = 0; v < 2 * PIVOTS_PER_ENTRY + 8; v++) begin
      route1(1, 0, 12'(100 + 29 * v), 24, 64'h0a0a_0a00_0000_0000, 16'(16'h3000 + v));
    end
    for (int v = 0; v < 8; v++) begin
      route(1, 0, 12'(100 + v), 28, 64'h0a0a_0a10_0000_0000, 16'(16'h3100 + v));
    end
    commit();
    wait_cycles(100);
    for (int v = 0; v < 2 * PIVOTS_PER_ENTRY + 8; v++) begin
      route(0, 0, 12'(100 + 29 * v), 24, 64'h0a0a_0a00_0000_0000, 16'h0);
      if (v < 8) route(0, 0, 12'(100 + v), 28, 64'h0a0a_0a10_0000_0000, 16'h0);
      if ((v % 8) == 7) commit();
    end
    commit();
    wait_cycles(100);
  endtask

  // many nested routes in one vrf of each family: bucket splits, pivot defaults, growth by rows, and every
  // bucket, pivot and row given back when the routes go
  task automatic case_bucket_split(input bit ipv6, input int count);
    rkey_t keys[$];
    bit [11:0] vrf;
    bit [63:0] base;
    vrf  = ipv6 ? 12'd31 : 12'd30;
    base = ipv6 ? 64'h2001_0db8_0000_0000 : 64'h0a00_0000_0000_0000;
    for (int i = 0; i < count; i++) begin
      int len;
      bit [63:0] addr;
      len = ipv6 ? ($urandom_range(3) == 0 ? $urandom_range(47) + 17 : 48) :
          ($urandom_range(3) == 0 ? $urandom_range(23) + 9 : 24);
      addr = base ^ ({$urandom, $urandom} >> ($urandom_range(6) + 12));
      if (!ipv6) addr[31:0] = '0;
      route(1, ipv6, vrf, len, addr, 16'($urandom));
      if ((i % 8) == 7) commit();
    end
    commit();
    wait_cycles(100);
    foreach (open_set[k]) begin
      if ((k[83] == ipv6) && (k[82:71] == vrf)) keys.push_back(k);
    end
    keys.shuffle();
    foreach (keys[i]) begin
      if ((i % 5) == 0) route(1, ipv6, vrf, keys[i][70:64], keys[i][63:0], 16'($urandom));
    end
    commit();
    foreach (keys[i]) begin
      route(0, ipv6, vrf, keys[i][70:64], keys[i][63:0], 16'h0);
      if ((i % 8) == 7) commit();
    end
    commit();
    wait_cycles(100);
  endtask

  // enough routes under one covering prefix for several entry splits, with covering routes that become l1
  // defaults, and their modifies and deletes
  task automatic case_entry_split(input bit ipv6, input int count);
    rkey_t keys[$];
    rkey_t wide[$];
    bit [11:0] vrf;
    bit [63:0] base;
    int cover_lens[4] = '{8, 11, 13, 15};
    route_t others[$];
    pkey_t roots[$];
    rkey_t in_root[$];
    vrf  = ipv6 ? 12'd41 : 12'd40;
    base = ipv6 ? 64'h2001_0db8_0000_0000 : 64'h0a00_0000_0000_0000;
    // lookups stay near the routes of this case while it runs
    others = pool;
    pool.delete();
    // the wide routes are weighted in the lookup pool, so lookups often fall between the longer routes and
    // reach the l1 defaults
    foreach (cover_lens[i]) begin
      route(1, ipv6, vrf, cover_lens[i], base, 16'(16'h4000 + i));
      repeat (LOOKUP_WEIGHT) pool.push_back(pool[$]);
    end
    commit();
    for (int i = 0; i < count; i++) begin
      int len;
      bit [63:0] addr;
      len = ipv6 ? ($urandom_range(3) == 0 ? $urandom_range(40) + 24 : 48) :
          ($urandom_range(3) == 0 ? $urandom_range(15) + 17 : 24);
      addr = base ^ ({$urandom, $urandom} >> 9);
      if (!ipv6) addr[31:0] = '0;
      route(1, ipv6, vrf, len, addr, 16'($urandom));
      if ((i % 8) == 7) commit();
      if ((i % 97) == 50) begin
        int clen;
        bit [63:0] caddr;
        clen  = 16 + $urandom_range(4);
        caddr = addr & prefix_mask(clen);
        route(1, ipv6, vrf, clen, caddr, 16'($urandom));
        repeat (LOOKUP_WEIGHT) pool.push_back(pool[$]);
      end
    end
    commit();
    wait_cycles(100);
    foreach (open_set[k]) begin
      if ((k[83] == ipv6) && (k[82:71] == vrf)) begin
        if (k[70:64] <= 20) wide.push_back(k);
        else keys.push_back(k);
      end
    end
    foreach (wide[i]) begin
      route(1, ipv6, vrf, wide[i][70:64], wide[i][63:0], 16'($urandom));
    end
    commit();
    wait_cycles(100);
    // the bucket of an entry's root is emptied, so the root stays without a bucket, and is then refilled
    foreach (en_o[e]) begin
      if ((e[83] == ipv6) && (pkey_len(e) >= VRF_W) && pv_o.exists(e) && (pv_o[e].bkt >= 0) &&
          (roots.size() == 0)) begin
        roots.push_back(e);
      end
    end
    if (roots.size() != 0) begin
      bucket_routes(roots[0], in_root);
      foreach (in_root[i]) begin
        route(0, ipv6, vrf, in_root[i][70:64], in_root[i][63:0], 16'h0);
      end
      commit();
      foreach (in_root[i]) begin
        route(1, ipv6, vrf, in_root[i][70:64], in_root[i][63:0], 16'($urandom));
      end
      commit();
      wait_cycles(100);
    end
    wide.shuffle();
    foreach (wide[i]) begin
      route(0, ipv6, vrf, wide[i][70:64], wide[i][63:0], 16'h0);
      if ((i % 3) == 2) commit();
    end
    commit();
    wait_cycles(100);
    keys.shuffle();
    foreach (keys[i]) begin
      route(0, ipv6, vrf, keys[i][70:64], keys[i][63:0], 16'h0);
      if ((i % 8) == 7) commit();
    end
    commit();
    wait_cycles(100);
    pool = {others, pool};
  endtask

  // splitmix64 and the length table of the allocation model's ipv4 mix set
  longint unsigned fill_state;

  function automatic longint unsigned fill_next();
    longint unsigned z;
    fill_state = fill_state + 64'h9e37_79b9_7f4a_7c15;
    z = fill_state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic int fill_length();
    int lens[25] = '{
        8,
        9,
        10,
        11,
        12,
        13,
        14,
        15,
        16,
        17,
        18,
        19,
        20,
        21,
        22,
        23,
        24,
        25,
        26,
        27,
        28,
        29,
        30,
        31,
        32
    };
    int weights[25] = '{
        1,
        1,
        2,
        2,
        3,
        3,
        4,
        4,
        20,
        15,
        25,
        40,
        50,
        60,
        100,
        90,
        500,
        8,
        8,
        8,
        10,
        10,
        10,
        6,
        20
    };
    longint unsigned x;
    longint unsigned bound;
    x = fill_next() % 64'd1000;
    bound = 0;
    foreach (lens[i]) begin
      bound += longint'(weights[i]);
      if (x < bound) return lens[i];
    end
    return 24;
  endfunction

  // commit of the fill run: the route model is brought up to date once at the end
  task automatic fill_commit();
    @(negedge clk);
    epoch = epoch + 1'b1;
    ctrl_all_parity = ~epoch[0];
    wait_cycles(DRAIN_CYCLES);
    ctrl_all_txn_settle = 1'b1;
    @(negedge clk);
    ctrl_all_txn_settle = 1'b0;
    walk_log(1'b0);
    commits++;
  endtask

  // the ipv4 mix set in one vrf (seed 101), 64 inserts per transaction up to the first failure, which
  // must be TABLE_FULL; lookups then check a sample of the filled table against the linear scan
  task automatic fill_run();
    bit seen[rkey_t];
    int routes;
    kc_rcode_e got;
    bit got_change;
    lkp_run = 1'b0;
    fill_mode = 1'b1;
    fill_state = 64'd101;
    for (int k = 0; k < 32; k++) void'(fill_next());
    routes = 0;
    forever begin
      int len;
      bit [63:0] addr;
      bit fresh;
      route_t r;
      fresh = 1'b0;
      while (!fresh) begin
        len = fill_length();
        for (int attempt = 0; (attempt < 16) && !fresh; attempt++) begin
          addr = (fill_next() >> 32) << 32;
          addr = addr & prefix_mask(len);
          if (!seen.exists(route_key(1'b0, 12'd1, len, addr))) begin
            seen[route_key(1'b0, 12'd1, len, addr)] = 1'b1;
            fresh = 1'b1;
          end
        end
      end
      send(OP_LPM_INSERT, 1'b0, 12'd1, len, addr, 16'(routes), 0, got, got_change);
      if ((got != RC_OK) || !got_change) begin
        if (got != RC_TABLE_FULL) begin
          fail_count++;
          $display("FAIL fill insert /%0d %h: code %s change %0d", len, addr, got.name(), got_change);
        end
        break;
      end
      open_set[route_key(1'b0, 12'd1, len, addr)] = 16'(routes);
      r.ipv6 = 1'b0;
      r.vrf = 12'd1;
      r.len = 7'(len);
      r.addr = addr;
      r.nexthop = 16'(routes);
      pool.push_back(r);
      routes++;
      if ((routes % 64) == 0) fill_commit();
      if ((routes % 10000) == 0) $display("fill: %0d routes", routes);
    end
    fill_commit();
    committed = open_set;
    rebuild_scan();
    $display("fill: %0d ipv4 routes (%0d.%02d%% of nominal %0d), first failure %s", routes,
             routes * 100 / V4_NOMINAL, (routes * 10000 / V4_NOMINAL) % 100, V4_NOMINAL,
             got.name());
    if (routes < V4_NOMINAL * 85 / 100) begin
      fail_count++;
      $display("FAIL fill: %0d routes, below the target of 85%% of nominal", routes);
    end
    lkp_run = 1'b1;
    wait_cycles(1000);
    lkp_run = 1'b0;
    wait_cycles(LKP_DEPTH + 8);
    $display("fill: %0d lookups checked, %0d hits", lookups_checked, lookups_hit);
    if (lookups_hit < 500) begin
      fail_count++;
      $display("FAIL fill lookups");
    end
  endtask

  task automatic case_log_space();
    log_space_force = 0;
    route1(1, 0, 12'd5, 20, 64'h0c0c_0000_0000_0000, 16'h0501);
    route1(1, 1, 12'd5, 20, 64'h2002_0000_0000_0000, 16'h0502);
    route1(1, 0, 12'd300, 0, 64'h0, 16'h0503);
    log_space_force = 1;
    route1(1, 1, 12'd5, 24, 64'h2002_0000_0000_0000, 16'h0504);
    route1(1, 0, 12'd5, 21, 64'h0c0c_0000_0000_0000, 16'h0505);
    log_space_force = -1;
  endtask

  task automatic case_split();
    set_split(L3_ROWS + 1, RC_BAD_COMMAND);
    set_split(split_model + 4, split_expect(split_model + 4));
    set_split(split_model - 4, split_expect(split_model - 4));
    set_split(3000, split_expect(3000));
    route1(1, 1, 12'd40, 32, 64'h2003_0000_0000_0000, 16'h0601);
    set_split(3001, split_expect(3001));
    set_split(2999, split_expect(2999));
    set_split(2, split_expect(2));
    set_split(2999, split_expect(2999));
    wait_cycles(100);
  endtask

  // random mixes over nested prefixes in a few vrfs of each family
  task automatic case_random(input int ops);
    bit [63:0] base[8];
    for (int i = 0; i < 8; i++) begin
      base[i] = {$urandom, $urandom};
    end
    for (int n = 0; n < ops; n++) begin
      int txn_len;
      txn_len = $urandom_range(3) + 1;
      for (int c = 0; c < txn_len; c++) begin
        bit ipv6;
        bit [11:0] vrf;
        int len;
        bit [63:0] addr;
        bit insert;
        ipv6 = $urandom_range(1);
        vrf  = ipv6 ? 12'(200 + $urandom_range(5)) : 12'(100 + $urandom_range(11));
        len  = (($urandom_range(19) == 0) ? 0 : $urandom_range(len_max(ipv6) - 1) + 1);
        addr = base[$urandom_range(7)] ^ ({$urandom, $urandom} >> ($urandom_range(40) + 16));
        if (!ipv6) addr[31:0] = '0;
        insert = ($urandom_range(99) < 55);
        if (!insert && (open_set.size() != 0) && ($urandom_range(9) < 7)) begin
          int pick;
          int i;
          pick = $urandom_range(open_set.size() - 1);
          i = 0;
          foreach (open_set[k]) begin
            if (i == pick) begin
              ipv6 = k[83];
              vrf  = k[82:71];
              len  = k[70:64];
              addr = k[63:0];
            end
            i++;
          end
        end
        if (insert && ($urandom_range(9) == 0) && (open_set.size() != 0)) begin
          rkey_t k;
          if (open_set.first(k)) begin
            ipv6 = k[83];
            vrf  = k[82:71];
            len  = k[70:64];
            addr = k[63:0];
          end
        end
        route(insert, ipv6, vrf, len, addr, 16'($urandom));
      end
      if ($urandom_range(9) == 0) begin
        abort();
      end else begin
        commit();
      end
      wait_cycles($urandom_range(8));
    end
  endtask

  // a double-bit error in an empty slot of a bucket row fails every later command on that bucket
  task automatic case_uncorrectable();
    poisoned_vrf = 12'd150;
    wait_cycles(LKP_DEPTH + 4);
    route1(1, 0, poisoned_vrf, 20, 64'h0d0d_0000_0000_0000, 16'h0700);
    @(negedge clk);
    arm_double_error(TBL_L3, 15, 3, 9);
    route(1, 0, poisoned_vrf, 22, 64'h0d0d_0400_0000_0000, 16'h0701);
    err_inj.arm = 1'b0;
    if (!inj_seen) begin
      fail_count++;
      $display("FAIL the armed error was not taken");
    end
    commit();
    begin
      pkey_t p;
      if (find_pivot(pv_o, 1'b0, {poisoned_vrf, 64'h0d0d_0000_0000_0000}, VRF_W + 20, p)) begin
        poisoned[p] = 1'b1;
      end
    end
    route1(1, 0, poisoned_vrf, 26, 64'h0d0d_0440_0000_0000, 16'h0702);
    route1(0, 0, poisoned_vrf, 20, 64'h0d0d_0000_0000_0000, 16'h0);
    route1(1, 0, poisoned_vrf, 22, 64'h0d0d_0400_0000_0000, 16'h0701);
    route1(1, 0, 12'd111, 27, 64'h0d0d_0440_0000_0000, 16'h0703);
    wait_cycles(100);
  endtask

  // the split moves over live buckets of both families while lookups run
  task automatic case_evac();
    bit [63:0] base;
    int top4;
    int low6;
    int target;
    base = {$urandom, $urandom};
    for (int i = 0; i < 360; i++) begin
      bit ipv6;
      bit [63:0] addr;
      ipv6 = ((i % 3) == 2);
      addr = base ^ ({$urandom, $urandom} >> ($urandom_range(24) + 8));
      if (!ipv6) addr[31:0] = '0;
      route(1, ipv6, 12'(600 + (i % 4)), ipv6 ? 24 + $urandom_range(40) : 12 + $urandom_range(20), addr,
            16'($urandom));
      if ((i % 8) == 7) commit();
    end
    commit();

    // down across the highest ipv4 buckets, then up across the lowest ipv6 buckets
    for (int round = 0; round < 3; round++) begin
      top4 = -1;
      low6 = L3_ROWS;
      for (int r = 0; r < split_model; r++) begin
        if (row_used[0][r] || row_used[1][r]) top4 = r;
      end
      for (int r = L3_ROWS - 1; r >= split_model; r--) begin
        if (row_used[0][r]) low6 = r;
      end
      if (top4 >= 16) begin
        target = top4 - 2 - $urandom_range(6);
        set_split(target, split_expect(target));
      end
      if (low6 < L3_ROWS - 16) begin
        target = low6 + 3 + $urandom_range(6);
        set_split(target, split_expect(target));
      end
      for (int i = 0; i < 24; i++) begin
        route(1, (i % 2) == 1, 12'(600 + (i % 4)), 20 + $urandom_range(12), base ^ {$urandom, 32'd0},
              16'($urandom));
      end
      commit();
    end

    // inside an open transaction only free rows can change family
    route(1, 1'b0, 12'd604, 28, base, 16'h0801);
    for (int r = split_model - 1; r >= 0; r--) begin
      if (row_used[0][r] || row_used[1][r]) begin
        set_split(r, split_expect(r));
        break;
      end
    end
    commit();

    // no room beyond the new split: refused, and the maps and lookups are unchanged
    set_split(1, split_expect(1));
    set_split(L3_ROWS, split_expect(L3_ROWS));
    check_maps();
    wait_cycles(100);
  endtask

  // an uncorrectable route word in a logged row: the next command on the bucket fails without a log row, the
  // row settles every other slot, and only the bad word stays pending
  task automatic case_uncorrectable_log();
    pkey_t p;
    stuck_vrf = 12'd160;
    wait_cycles(LKP_DEPTH + 4);
    route1(1, 0, stuck_vrf, 16, 64'h0e0e_0000_0000_0000, 16'h0800);
    route(1, 0, stuck_vrf, 24, 64'h0e0e_0100_0000_0000, 16'h0801);
    @(negedge clk);
    arm_double_error(TBL_L3, 1, 20, 27);
    route(1, 0, stuck_vrf, 24, 64'h0e0e_0200_0000_0000, 16'h0802);
    err_inj.arm = 1'b0;
    if (!inj_seen) begin
      fail_count++;
      $display("FAIL the armed error was not taken");
    end
    stuck_pending++;
    if (find_pivot(pv_o, 1'b0, {stuck_vrf, 64'h0e0e_0000_0000_0000}, VRF_W + 16, p)) begin
      poisoned[p] = 1'b1;
    end else begin
      fail_count++;
      $display("FAIL no pivot covers the routes of vrf %0d", stuck_vrf);
    end
    route(1, 0, stuck_vrf, 20, 64'h0e0e_1000_0000_0000, 16'h0803);
    route(0, 0, stuck_vrf, 16, 64'h0e0e_0000_0000_0000, 16'h0);
    commit();
    wait_cycles(100);
  endtask

  // an uncorrectable pivot fails the next command of its entry before any log row; lookups stop first because
  // every lookup that reads the entry's rows then reports the error
  task automatic case_uncorrectable_pivot();
    kc_rcode_e code;
    bit change;
    lkp_run = 1'b0;
    wait_cycles(LKP_DEPTH + 8);
    @(negedge clk);
    arm_double_error(TBL_L2, 0, 5, 40);
    route1(1, 0, 12'd170, 16, 64'h0f0f_0000_0000_0000, 16'h0900);
    err_inj.arm = 1'b0;
    if (!inj_seen) begin
      fail_count++;
      $display("FAIL the armed error was not taken");
    end
    send(OP_LPM_INSERT, 1'b0, 12'd170, 24, 64'h0f0f_0100_0000_0000, 16'h0901, 0, code, change);
    if ((code != RC_UNCORRECTABLE) || change || (cmd_log_rows != 0)) begin
      fail_count++;
      $display("FAIL insert beside an uncorrectable pivot: code %s change %0d, %0d log rows", code.name(),
               change, cmd_log_rows);
    end
  endtask

  task automatic maps_copy();
    before_l2_free    = u_dut.u_alloc.l2_free_q;
    before_l2_taken   = u_dut.u_alloc.l2_taken_q;
    before_l2_release = u_dut.u_alloc.l2_release_q;
    for (int h = 0; h < L3_HALVES; h++) begin
      before_l3_free[h]    = u_dut.u_alloc.l3_free_q[h];
      before_l3_taken[h]   = u_dut.u_alloc.l3_taken_q[h];
      before_l3_release[h] = u_dut.u_alloc.l3_release_q[h];
    end
  endtask

  // free maps against the copy, row by row, with the first differing rows named
  function automatic int maps_differ(input string tag);
    int n;
    n = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int r = 0; r < L2_ROWS; r++) begin
        logic [2:0] now;
        logic [2:0] was;
        now = {u_dut.u_alloc.l2_free_q[b][r], u_dut.u_alloc.l2_taken_q[b][r], u_dut.u_alloc.l2_release_q[b][r]};
        was = {before_l2_free[b][r], before_l2_taken[b][r], before_l2_release[b][r]};
        if (now !== was) begin
          n++;
          if (n <= 8) begin
            $display("FAIL %s: l2 bank %0d row %0d free/taken/released %b, before %b", tag, b, r, now, was);
          end
        end
      end
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      for (int r = 0; r < L3_ROWS; r++) begin
        logic [2:0] now;
        logic [2:0] was;
        now = {u_dut.u_alloc.l3_free_q[h][r], u_dut.u_alloc.l3_taken_q[h][r], u_dut.u_alloc.l3_release_q[h][r]};
        was = {before_l3_free[h][r], before_l3_taken[h][r], before_l3_release[h][r]};
        if (now !== was) begin
          n++;
          if (n <= 8) begin
            $display("FAIL %s: l3 half %0d row %0d free/taken/released %b, before %b", tag, h, r, now, was);
          end
        end
      end
    end
    return n;
  endfunction

  // an entry that was empty only has to be empty again, because the payload of an empty entry carries no meaning
  function automatic int l1_differ(input string tag);
    int n;
    n = 0;
    for (int i = 0; i < L1_N; i++) begin
      bit same;
      same = (before_l1[i].state == ST_EMPTY) ? (l1_upd_entries[i].state == ST_EMPTY) :
          (l1_upd_entries[i] === before_l1[i]);
      if (!same) begin
        n++;
        if (n <= 8) begin
          $display("FAIL %s: l1 entry %0d /%0d %h changed: state %s to %s, next_valid %0d to %0d", tag, i,
                   l1_upd_entries[i].len, l1_upd_entries[i].key, before_l1[i].state.name(),
                   l1_upd_entries[i].state.name(), before_l1[i].next_valid, l1_upd_entries[i].next_valid);
        end
      end
    end
    return n;
  endfunction

  // free l2 rows that still hold a pivot, from the shadow of the table
  function automatic int free_rows_dirty(input string tag);
    int n;
    n = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int r = 0; r < L2_ROWS; r++) begin
        bit live;
        live = 1'b0;
        for (int s = 0; s < L2_PIVOTS; s++) begin
          if (l2_shadow[b][r][s].valid) live = 1'b1;
        end
        if (u_dut.u_alloc.l2_free_q[b][r] && live) begin
          n++;
          if (n <= 8) $display("FAIL %s: free l2 bank %0d row %0d still holds pivots", tag, b, r);
        end
      end
    end
    return n;
  endfunction

  // rows taken by the open transaction before the command must be taken again and hold the same words
  function automatic int private_rows_wrong(input string tag);
    int n;
    n = 0;
    foreach (private_bank[i]) begin
      if (!u_dut.u_alloc.l2_taken_q[private_bank[i]][private_row[i]] ||
          (l2_shadow[private_bank[i]][private_row[i]] !== private_words[i])) begin
        n++;
        $display("FAIL %s: private l2 bank %0d row %0d taken %0d, words %s", tag, private_bank[i],
                 private_row[i], u_dut.u_alloc.l2_taken_q[private_bank[i]][private_row[i]],
                 (l2_shadow[private_bank[i]][private_row[i]] === private_words[i]) ? string'("kept") :
                 string'("changed"));
      end
    end
    return n;
  endfunction

  // rows freed inside a transaction keep their words until it ends, so only outside one must they be empty
  task automatic watch_answer(input string tag, input bit outside);
    while (!lpm_ctrl_done) @(negedge clk);
    answer_settle_idle   = lpm_ctrl_settle_idle;
    answer_l1_changed    = l1_differ(tag);
    answer_maps_changed  = maps_differ(tag);
    answer_dirty_rows    = outside ? free_rows_dirty(tag) : 0;
    answer_private_wrong = private_rows_wrong(tag);
  endtask

  // one lookup of every committed route, each checked against the scan like the random stream
  task automatic lookup_sweep(input string tag);
    int unsigned checked;
    int want;
    checked = lookups_checked;
    want = 0;
    foreach (committed[k]) begin
      route_t r;
      r.ipv6 = k[83];
      r.vrf = k[82:71];
      r.len = k[70:64];
      r.addr = k[63:0];
      r.nexthop = committed[k];
      lkp_queue.push_back(r);
      want++;
    end
    while (lkp_queue.size() != 0) @(negedge clk);
    wait_cycles(LKP_DEPTH + 4);
    if (lookups_checked - checked < want) begin
      fail_count++;
      $display("FAIL %s: %0d lookups checked for %0d committed routes", tag, lookups_checked - checked, want);
    end
  endtask

  // the split the model predicts for the full ipv4 entry of length 0, which must leave the new vrf pivot in the
  // old entry so that the insert meets the bad row when it starts again
  function automatic bit esplit_node(input bit [11:0] vrf, input bit [63:0] addr, output pkey_t node);
    pkey_t top;
    pkey_t list[$];
    bit saved_en[pkey_t];
    int saved_splits;
    bit found;
    top = make_pkey(1'b0, 0, '0);
    node = top;
    entry_pivots(top, list);
    if (!en_o.exists(top) || (list.size() != PIVOTS_PER_ENTRY)) begin
      fail_count++;
      $display("FAIL esplit set-up: the ipv4 entry of length 0 holds %0d pivots, want %0d", list.size(),
               PIVOTS_PER_ENTRY);
      return 1'b0;
    end
    saved_en = en_o;
    saved_splits = entry_splits;
    found = predict_entry_split(top);
    foreach (en_o[e]) begin
      if (!saved_en.exists(e)) node = e;
    end
    en_o = saved_en;
    entry_splits = saved_splits;
    if (!found || covers(node, 1'b0, {vrf, addr}, VRF_W)) begin
      fail_count++;
      $display("FAIL esplit set-up: split found %0d at /%0d %h, which must not cover vrf %0d", found,
               pkey_len(node), node[75:0], vrf);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // the engine's entry with four rows; it holds a next version exactly when the transaction has changed it
  function automatic bit esplit_entry(output int old_idx);
    kc_lpm_l1_ver_t ver;
    old_idx = -1;
    ver = '0;
    for (int i = 0; i < L1_N; i++) begin
      if ((l1_upd_entries[i].state == ST_VALID) && !l1_upd_entries[i].ipv6 && (l1_upd_entries[i].len == '0)) begin
        old_idx = i;
      end
    end
    if (old_idx >= 0) ver = l1_open_version(l1_upd_entries[old_idx], ctrl_all_parity);
    if ((old_idx < 0) || (ver.row_valid != '1) || (l1_upd_entries[old_idx].next_valid != txn_dirty)) begin
      fail_count++;
      $display("FAIL esplit set-up: no committed ipv4 entry of length 0 with four rows and next version %0d (index %0d)",
               txn_dirty, old_idx);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // the insert with a double-bit error armed on the next l2 row write, the engine state copied before it and
  // checked in the cycle it answers
  task automatic esplit_fail_insert(input bit [11:0] vrf, input bit [63:0] addr, input bit [15:0] nh,
                                    input string tag, output kc_rcode_e got, output bit got_change);
    @(negedge clk);
    before_l1 = l1_upd_entries;
    maps_copy();
    arm_double_error(TBL_L2, 0, 5, 40);
    watch_l1_idx.delete();
    watch_l1_entry.delete();
    watch_l2_bank.delete();
    watch_l2_row.delete();
    watch_l2_data.delete();
    cmd_watch = 1'b1;
    fork
      send(OP_LPM_INSERT, 1'b0, vrf, 24, addr, nh, 0, got, got_change);
      watch_answer(tag, !txn_dirty);
    join
    cmd_watch = 1'b0;
    err_inj.arm = 1'b0;
    if ((got != RC_UNCORRECTABLE) || got_change || (cmd_log_rows != 0)) begin
      fail_count++;
      $display("FAIL %s insert v4 vrf=%0d /24: code %s change %0d, %0d log rows, want UNCORRECTABLE change 0", tag,
               vrf, got.name(), got_change, cmd_log_rows);
    end
  endtask

  // the split ran and its first row write, the one that took the error, is a row of the old entry after it;
  // returns the index of the new entry's write among the watched ones. The first write of each entry is the
  // split's own, because a take-back writes both entries again
  function automatic int esplit_writes(input int old_idx, input pkey_t node, input string tag);
    int old_write;
    int new_write;
    kc_lpm_l1_ver_t written;
    if (!inj_seen) begin
      fail_count++;
      $display("FAIL %s: the armed l2 error was not taken", tag);
    end
    old_write = -1;
    new_write = -1;
    foreach (watch_l1_idx[i]) begin
      if ((old_write < 0) && (watch_l1_idx[i] == old_idx)) old_write = i;
      if ((new_write < 0) && !watch_l1_entry[i].ipv6 && (int'(watch_l1_entry[i].len) == pkey_len(node)) &&
          (watch_l1_entry[i].key == node[75:0])) begin
        new_write = i;
      end
    end
    $display("%s: %0d l1 writes, %0d l2 row writes (first bank %0d row %0d), node /%0d %h", tag,
             watch_l1_idx.size(), watch_l2_bank.size(), (watch_l2_bank.size() != 0) ? watch_l2_bank[0] : -1,
             (watch_l2_row.size() != 0) ? watch_l2_row[0] : -1, pkey_len(node), node[75:0]);
    if ((old_write < 0) || (new_write < 0)) begin
      fail_count++;
      $display("FAIL %s: the insert did not split entry %0d (old entry written %0d, new entry written %0d)", tag,
               old_idx, old_write >= 0, new_write >= 0);
      return -1;
    end
    written = watch_l1_entry[old_write].next_valid ? watch_l1_entry[old_write].nxt : watch_l1_entry[old_write].cur;
    if ((watch_l2_bank.size() == 0) || !written.row_valid[watch_l2_bank[0]] ||
        (int'(written.row[watch_l2_bank[0]]) != watch_l2_row[0])) begin
      fail_count++;
      $display("FAIL %s: the first l2 row write is not a row of the old entry after the split", tag);
    end
    return new_write;
  endfunction

  // an insert whose new vrf pivot splits a full entry, with a double-bit error in the first row the split writes;
  // the insert meets the error when it starts again, and with no transaction open its failure must leave
  // nothing pending and every freed row empty
  task automatic case_esplit_fail();
    bit [11:0] base_vrf;
    bit [11:0] vrf;
    bit [63:0] addr;
    pkey_t node;
    int old_idx;
    bit split_written;
    bit old_written;
    kc_rcode_e got;
    bit got_change;

    base_vrf = 12'h400;
    addr = 64'h0a0a_0a00_0000_0000;
    private_bank.delete();
    private_row.delete();
    private_words.delete();

    // 64 vrf pivots under the ipv4 entry of length 0
    for (int i = 0; i < PIVOTS_PER_ENTRY; i++) begin
      route(1, 1'b0, base_vrf + 12'(i), 24, addr, 16'h5000 + 16'(i));
      if ((i % 8) == 7) commit();
    end
    commit();
    wait_cycles(20);

    vrf = base_vrf + 12'(PIVOTS_PER_ENTRY);
    if (!esplit_node(vrf, addr, node) || !esplit_entry(old_idx)) return;
    if ((u_dut.u_alloc.l2_taken_q != '0) || (u_dut.u_alloc.l2_release_q != '0)) begin
      fail_count++;
      $display("FAIL esplit set-up: l2 rows taken or released with no transaction open");
      return;
    end

    esplit_fail_insert(vrf, addr, 16'h5100, "esplit", got, got_change);
    void'(esplit_writes(old_idx, node, "esplit"));

    // nothing pending at the answer, with no commit or abort to come
    if (!answer_settle_idle || (answer_l1_changed != 0) || (answer_maps_changed != 0) ||
        (answer_dirty_rows != 0)) begin
      fail_count++;
      $display("FAIL esplit at the answer: settle idle %0d, %0d l1 entries changed, %0d map changes, %0d free rows with pivots",
               answer_settle_idle, answer_l1_changed, answer_maps_changed, answer_dirty_rows);
    end
    check_maps();
    wait_cycles(100);

    // the same insert with nothing armed splits the entry and succeeds
    watch_l1_idx.delete();
    watch_l1_entry.delete();
    watch_l2_bank.delete();
    watch_l2_row.delete();
    watch_l2_data.delete();
    cmd_watch = 1'b1;
    route(1, 1'b0, vrf, 24, addr, 16'h5100);
    cmd_watch = 1'b0;
    split_written = 1'b0;
    old_written = 1'b0;
    foreach (watch_l1_idx[i]) begin
      if (watch_l1_idx[i] == old_idx) old_written = 1'b1;
      if ((watch_l1_entry[i].state == ST_PEND_ADD) && !watch_l1_entry[i].ipv6 &&
          (int'(watch_l1_entry[i].len) == pkey_len(node)) && (watch_l1_entry[i].key == node[75:0])) begin
        split_written = 1'b1;
      end
    end
    if (!split_written || !old_written) begin
      fail_count++;
      $display("FAIL esplit again: new entry /%0d %h written %0d, old entry %0d written %0d", pkey_len(node),
               node[75:0], split_written, old_idx, old_written);
    end
    commit();
    lookup_sweep("esplit again");
    wait_cycles(100);
  endtask

  // banks of the two packs of an entry split by the rule for a new row (most free rows, the lower bank on a
  // tie, the reserve kept), the remaining pivots' pack first; returns the banks of the moved pivots' pack
  function automatic bit [L2_BANKS-1:0] pack_banks(input int count[L2_BANKS], input int stay_rows,
                                                   input int go_rows);
    bit [L2_BANKS-1:0] used;
    int avail[L2_BANKS];
    avail = count;
    used = '0;
    for (int pack = 0; pack < 2; pack++) begin
      used = '0;
      for (int k = 0; k < ((pack == 0) ? stay_rows : go_rows); k++) begin
        int best;
        best = -1;
        for (int b = 0; b < L2_BANKS; b++) begin
          if (!used[b] && (avail[b] > L2_RESERVE) && ((best < 0) || (avail[b] > avail[best]))) best = b;
        end
        if (best >= 0) begin
          used[best] = 1'b1;
          avail[best]--;
        end
      end
    end
    return used;
  endfunction

  // a vrf whose pivot lies in a bank that the moved pivots' pack will use once that bank has given one more row
  // to the copy of the vrf's row; the second round of the split then takes the copy's row again. The row must
  // also hold a pivot that stays in the old entry, or the second round could write it with the words it holds
  function automatic bit hole_vrf(input pkey_t node, output bit [11:0] hole);
    pkey_t list[$];
    int count[L2_BANKS];
    bit [L2_BANKS-1:0] stays;
    bit [L2_BANKS-1:0] row_bank[pkey_t];
    int go_pivots;
    int stay_rows;
    int go_rows;
    int want;
    hole = '0;
    stays = '0;
    entry_pivots(make_pkey(1'b0, 0, '0), list);
    go_pivots = 0;
    foreach (list[i]) begin
      int bank;
      int row;
      int slot;
      if (covers(node, 1'b0, list[i][75:0], pkey_len(list[i]))) go_pivots++;
      else if (pivot_place(list[i], bank, row, slot)) stays[bank] = 1'b1;
    end
    stay_rows = (list.size() - go_pivots + L2_PIVOTS - 1) / L2_PIVOTS;
    go_rows = (go_pivots + L2_PIVOTS - 1) / L2_PIVOTS;
    for (int b = 0; b < L2_BANKS; b++) count[b] = $countones(u_dut.u_alloc.l2_free_q[b]);
    want = -1;
    for (int b = 0; b < L2_BANKS; b++) begin
      int trial[L2_BANKS];
      bit [L2_BANKS-1:0] go;
      trial = count;
      trial[b]--;
      go = pack_banks(trial, stay_rows, go_rows);
      if ((want < 0) && go[b] && stays[b]) want = b;
    end
    foreach (list[i]) begin
      int bank;
      int row;
      int slot;
      if ((want >= 0) && pivot_place(list[i], bank, row, slot) && (bank == want)) begin
        hole = list[i][75:64];
        $display("esplit txn: free rows %p, a free slot in bank %0d puts that bank in the moved pack", count, want);
        return 1'b1;
      end
    end
    fail_count++;
    $display("FAIL esplit txn set-up: no bank with free rows %p and remaining pivots %b serves both the copy and the moved pack",
             count, stays);
    return 1'b0;
  endfunction

  // the failed split inside an open transaction whose earlier insert copied one row of the entry on write; the
  // take-back must leave that row taken with its own words, also when the split's second round wrote it again
  // (reuse chooses the set-up that leads there), and the transaction must then commit or abort cleanly
  task automatic case_esplit_fail_txn(input bit end_abort, input bit reuse);
    bit [11:0] base_vrf;
    bit [11:0] vrf;
    int count;
    bit [11:0] fill_vrf;
    bit [11:0] inside_vrf;
    bit [11:0] outside_vrf;
    bit [63:0] addr;
    bit [63:0] more_addr;
    pkey_t node;
    int old_idx;
    int new_write;
    int released;
    bit reused;
    bit found_in;
    bit found_out;
    kc_lpm_l1_ver_t ver;
    kc_rcode_e got;
    bit got_change;
    pkey_t list[$];
    rkey_t mine[$];
    string tag;

    tag = end_abort ? "esplit txn abort" : "esplit txn commit";
    if (reuse) tag = {tag, " reuse"};
    base_vrf = 12'h400;
    vrf = base_vrf + 12'(PIVOTS_PER_ENTRY);
    addr = 64'h0a0a_0a00_0000_0000;
    more_addr = 64'h0a0a_0a10_0000_0000;

    // 63 committed vrf pivots; inserted in order they leave the free slot at the end of the last row, otherwise
    // the slot is made in a chosen bank by a delete. For the reuse the vrfs go in from the top, so that the first
    // row holds pivots that stay in the old entry
    // the loop bound is kept out of reach of the unroller, which would copy the inlined route task 64 times
    count = reuse ? PIVOTS_PER_ENTRY : (PIVOTS_PER_ENTRY - 1);
    for (int i = 0; i < count; i++) begin
      int v;
      v = reuse ? (count - 1 - i) : i;
      route(1, 1'b0, base_vrf + 12'(v), 24, addr, 16'h5200 + 16'(v));
      if ((i % 8) == 7) commit();
    end
    commit();
    fill_vrf = base_vrf + 12'(PIVOTS_PER_ENTRY - 1);
    if (reuse) begin
      if (!esplit_node(vrf, addr, node) || !hole_vrf(node, fill_vrf)) return;
      route1(0, 1'b0, fill_vrf, 24, addr, 16'h0);
    end
    wait_cycles(20);

    // the 64th pivot, in the open transaction, fills the free slot by a copy of its row
    route(1, 1'b0, fill_vrf, 24, addr, 16'h5200 + 16'(fill_vrf - base_vrf));
    if (!esplit_node(vrf, addr, node) || !esplit_entry(old_idx)) return;
    private_bank.delete();
    private_row.delete();
    private_words.delete();
    ver = l1_open_version(l1_upd_entries[old_idx], ctrl_all_parity);
    for (int b = 0; b < L2_BANKS; b++) begin
      if (u_dut.u_alloc.l2_taken_q[b][ver.row[b]]) begin
        private_bank.push_back(b);
        private_row.push_back(int'(ver.row[b]));
        private_words.push_back(l2_shadow[b][ver.row[b]]);
      end
    end
    released = $countones(u_dut.u_alloc.l2_release_q);
    if ((private_bank.size() != 1) || (released != 1)) begin
      fail_count++;
      $display("FAIL %s set-up: %0d private rows and %0d released rows after the copy, want 1 and 1", tag,
               private_bank.size(), released);
      return;
    end

    esplit_fail_insert(vrf, addr, 16'h5300, tag, got, got_change);
    new_write = esplit_writes(old_idx, node, tag);
    reused = 1'b0;
    if (new_write >= 0) begin
      reused = watch_l1_entry[new_write].cur.row_valid[private_bank[0]] &&
          (int'(watch_l1_entry[new_write].cur.row[private_bank[0]]) == private_row[0]);
    end
    $display("%s: the second round %s the private row (bank %0d row %0d)", tag,
             reused ? string'("reused") : string'("did not reuse"), private_bank[0], private_row[0]);
    if ((new_write >= 0) && (reused != reuse)) begin
      fail_count++;
      $display("FAIL %s set-up: private row reused %0d, want %0d", tag, reused, reuse);
    end
    // the first write of the private row is the second round's, a later one the take-back's
    if (reused) begin
      foreach (watch_l2_bank[i]) begin
        if ((watch_l2_bank[i] == private_bank[0]) && (watch_l2_row[i] == private_row[0])) begin
          if (watch_l2_data[i] === private_words[0]) begin
            fail_count++;
            $display("FAIL %s set-up: the second round wrote the private row with the words it held", tag);
          end
          break;
        end
      end
    end

    // the transaction as before the insert, and its private row with its own words
    if ((answer_l1_changed != 0) || (answer_maps_changed != 0) || (answer_private_wrong != 0)) begin
      fail_count++;
      $display("FAIL %s at the answer: %0d l1 entries changed, %0d map changes, %0d private rows wrong", tag,
               answer_l1_changed, answer_maps_changed, answer_private_wrong);
    end

    // one more route in a vrf of each half of the split that was taken back
    found_in = 1'b0;
    found_out = 1'b0;
    inside_vrf = base_vrf;
    outside_vrf = base_vrf;
    entry_pivots(make_pkey(1'b0, 0, '0), list);
    foreach (list[i]) begin
      if (!found_in && covers(node, 1'b0, list[i][75:0], pkey_len(list[i]))) begin
        inside_vrf = list[i][75:64];
        found_in = 1'b1;
      end
      if (!found_out && !covers(node, 1'b0, list[i][75:0], pkey_len(list[i]))) begin
        outside_vrf = list[i][75:64];
        found_out = 1'b1;
      end
    end
    if (!found_in || !found_out) begin
      fail_count++;
      $display("FAIL %s: no vrf pivot on %s side of the node", tag,
               found_in ? string'("the remaining") : string'("the moved"));
    end
    route(1, 1'b0, inside_vrf, 28, more_addr, 16'h5400);
    route(1, 1'b0, outside_vrf, 28, more_addr, 16'h5401);
    if (end_abort) abort();
    else commit();
    lookup_sweep(tag);

    // take-down, so that the next variant starts from the same table
    foreach (open_set[k]) begin
      if (!k[83] && (k[82:71] >= base_vrf) && (k[82:71] <= vrf)) mine.push_back(k);
    end
    foreach (mine[i]) begin
      route(0, 1'b0, mine[i][82:71], int'(mine[i][70:64]), mine[i][63:0], 16'h0);
      if ((i % 8) == 7) commit();
    end
    commit();
    for (int i = 0; i < L1_N; i++) begin
      if ((l1_upd_entries[i].state != ST_EMPTY) && !l1_upd_entries[i].ipv6) begin
        fail_count++;
        $display("FAIL %s take-down: ipv4 l1 entry %0d /%0d %h left with no ipv4 route", tag, i,
                 l1_upd_entries[i].len, l1_upd_entries[i].key);
      end
    end
    wait_cycles(100);
  endtask

  // path of the failed insert: a bucket split walk, one entry split, then after the restart a bucket read and
  // a plan that fails into the take-back
  function automatic int bucket_fail_path(input string tag);
    int walk_at;
    int split_at;
    int restart_at;
    int read_at;
    int undo_at;
    int splits_run;
    string trail;
    walk_at = -1;
    split_at = -1;
    restart_at = -1;
    read_at = -1;
    undo_at = -1;
    splits_run = 0;
    foreach (state_trail[i]) begin
      if ((walk_at < 0) && (state_trail[i] == LPM_SPLIT_WALK)) walk_at = i;
      if (state_trail[i] == LPM_ESPLIT_OLD) splits_run++;
      if ((split_at < 0) && (state_trail[i] == LPM_ESPLIT_OLD)) split_at = i;
      if ((split_at >= 0) && (restart_at < 0) && (state_trail[i] == LPM_DECODE)) restart_at = i;
      if ((restart_at >= 0) && (read_at < 0) && (state_trail[i] == LPM_L3_READ)) read_at = i;
      if ((undo_at < 0) && (state_trail[i] == LPM_UNSPLIT_OLD)) undo_at = i;
    end
    if ((walk_at >= 0) && (split_at > walk_at) && (splits_run == 1) && (restart_at > split_at) &&
        (read_at > restart_at) && (undo_at > read_at) && (state_trail[undo_at-1] == LPM_PLAN)) begin
      return 0;
    end
    trail = "";
    foreach (state_trail[i]) trail = {trail, " ", state_trail[i].name()};
    $display("FAIL %s set-up: not a bucket split, entry split and failed plan after the restart:%s", tag, trail);
    return 1;
  endfunction

  // a full bucket whose split needs a new pivot in a full entry, so the entry splits first; one word of the
  // bucket turns uncorrectable during the entry split, the restarted insert fails in its plan, and the split
  // is taken back before the answer
  task automatic case_esplit_fail_bucket();
    bit [11:0] base_vrf;
    bit [11:0] other_vrf;
    bit [63:0] addr;
    bit [63:0] last_addr;
    pkey_t mine;
    bit found;
    int old_idx;
    int held;
    int trail_wrong;
    rkey_t list[$];
    pkey_t pivots[$];
    route_t steps[$];
    kc_rcode_e got;
    bit got_change;
    string tag;

    tag = "esplit bucket";
    base_vrf = 12'h400;
    other_vrf = base_vrf + 12'h20;
    addr = 64'h0a0a_0a00_0000_0000;
    last_addr = 64'h0a0a_1000_0000_0000;
    private_bank.delete();
    private_row.delete();
    private_words.delete();
    flip_vrfs[base_vrf] = 1'b1;

    // 64 vrf pivots under the ipv4 entry of length 0, then 15 more routes in the first vrf
    for (int i = 0; i < PIVOTS_PER_ENTRY; i++) begin
      route_t r;
      r = '{ipv6: 1'b0, vrf: base_vrf + 12'(i), len: 7'd24, addr: addr, nexthop: 16'h5600 + 16'(i)};
      steps.push_back(r);
    end
    for (int i = 0; i < L3_SLOTS; i++) begin
      route_t r;
      r = '{ipv6: 1'b0, vrf: base_vrf, len: 7'd24, addr: 64'h0a0a_0000_0000_0000 | (64'(i) << 40),
            nexthop: 16'h5700 + 16'(i)};
      if (r.addr != addr) steps.push_back(r);
    end
    // a queue bound keeps the unroller from copying the inlined route task per step
    foreach (steps[i]) begin
      route(1, 1'b0, steps[i].vrf, 24, steps[i].addr, steps[i].nexthop);
      if (((i % 8) == 7) || (i == PIVOTS_PER_ENTRY - 1)) commit();
    end
    commit();
    wait_cycles(20);

    // the full bucket of the first vrf and the full entry
    found = 1'b0;
    foreach (pv_o[p]) begin
      if (!p[83] && (pkey_len(p) == VRF_W) && (p[75:64] == base_vrf) && (pv_o[p].bkt >= 0)) begin
        mine = p;
        found = 1'b1;
      end
    end
    if (!esplit_entry(old_idx)) return;
    bucket_routes(mine, list);
    entry_pivots(make_pkey(1'b0, 0, '0), pivots);
    if (!found || (list.size() != L3_SLOTS) || (pivots.size() != PIVOTS_PER_ENTRY) ||
        (u_dut.u_alloc.l2_taken_q != '0) || (u_dut.u_alloc.l2_release_q != '0)) begin
      fail_count++;
      $display("FAIL %s set-up: bucket of vrf %0d found %0d with %0d routes, %0d pivots in the entry, or l2 rows held",
               tag, base_vrf, found, list.size(), pivots.size());
      return;
    end

    // a live word of the bucket, in the half it lives in
    flip_l2 = 1'b0;
    flip_unit = pv_o[mine].bkt % 2;
    flip_row = pv_o[mine].bkt / 2;
    flip_slot = -1;
    for (int s = 0; s < L3_SLOTS; s++) begin
      if ((flip_slot < 0) && (l3_shadow[flip_unit][flip_row][s].state == ST_VALID)) flip_slot = s;
    end
    if (flip_slot < 0) begin
      fail_count++;
      $display("FAIL %s set-up: bucket %0d holds no route word", tag, pv_o[mine].bkt);
      return;
    end

    // the 17th route, with the engine state copied before it and checked in the cycle it answers
    @(negedge clk);
    before_l1 = l1_upd_entries;
    maps_copy();
    state_trail.delete();
    flip_done = 1'b0;
    flip_at_esplit = 1'b1;
    flip_armed = 1'b1;
    state_watch = 1'b1;
    fork
      send(OP_LPM_INSERT, 1'b0, base_vrf, 24, last_addr, 16'h5800, 0, got, got_change);
      watch_answer(tag, 1'b1);
    join
    state_watch = 1'b0;
    flip_armed = 1'b0;
    flip_at_esplit = 1'b0;
    if (!flip_done) begin
      fail_count++;
      $display("FAIL %s set-up: the word was not flipped during an entry split", tag);
    end
    trail_wrong = bucket_fail_path(tag);
    fail_count += trail_wrong;
    if ((got != RC_UNCORRECTABLE) || got_change || (cmd_log_rows != 0)) begin
      fail_count++;
      $display("FAIL %s insert v4 vrf=%0d /24: code %s change %0d, %0d log rows, want UNCORRECTABLE change 0", tag,
               base_vrf, got.name(), got_change, cmd_log_rows);
    end
    if (!answer_settle_idle || (answer_l1_changed != 0) || (answer_maps_changed != 0) ||
        (answer_dirty_rows != 0)) begin
      fail_count++;
      $display("FAIL %s at the answer: settle idle %0d, %0d l1 entries changed, %0d map changes, %0d free rows with pivots",
               tag, answer_settle_idle, answer_l1_changed, answer_maps_changed, answer_dirty_rows);
    end
    check_maps();
    wait_cycles(100);

    // the word stays bad; the other vrfs of the entry still answer and take routes
    lookup_sweep({tag, " with the bad word"});
    route(1, 1'b0, other_vrf, 24, 64'h0a0a_2000_0000_0000, 16'h5900);
    commit();
    lookup_sweep({tag, " after a route of another vrf"});

    // the word is flipped back, after which the same insert splits the entry and succeeds
    flip_codeword();
    flip_vrfs.delete(base_vrf);
    wait_cycles(LKP_DEPTH);
    route(1, 1'b0, base_vrf, 24, last_addr, 16'h5800);
    commit();
    lookup_sweep({tag, " again"});
    wait_cycles(100);
  endtask

  // the l2 row and slot of a pivot in the current version of its entry
  function automatic bit pivot_place(input pkey_t p, output int bank, output int row, output int slot);
    for (int i = 0; i < L1_N; i++) begin
      if (entry_visible(l1_upd_entries[i].state, l1_upd_entries[i].tag, epoch[0])) begin
        for (int b = 0; b < L2_BANKS; b++) begin
          if (l1_upd_entries[i].cur.row_valid[b]) begin
            for (int s = 0; s < L2_PIVOTS; s++) begin
              kc_lpm_pivot_t pv;
              pv = l2_shadow[b][l1_upd_entries[i].cur.row[b]][s];
              if (pv.valid && (make_pkey(p[83], int'(pv.len), pv.key) == p)) begin
                bank = b;
                row  = int'(l1_upd_entries[i].cur.row[b]);
                slot = s;
                return 1'b1;
              end
            end
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // a word of a bucket or row that the evacuation moves turns uncorrectable after the check pass has read it;
  // the move pass finds it, and the command fails with the tables, the free maps and the split as before
  task automatic case_evac_flip(input bit pivot);
    bit ipv6;
    bit [11:0] vrf;
    bit [63:0] base;
    pkey_t mine;
    int target;
    int row;
    int written;
    kc_rcode_e got;
    bit got_change;
    ipv6 = pivot;
    vrf  = pivot ? 12'd611 : 12'd610;
    base = pivot ? 64'h2610_0000_0000_0000 : 64'h0a61_0000_0000_0000;
    flip_vrfs[vrf] = 1'b1;
    for (int i = 0; i < 40; i++) begin
      route(1, ipv6, vrf, ipv6 ? 48 : 24, base | (64'(i) << (ipv6 ? 16 : 40)), 16'h0a00 + 16'(i));
      if ((i % 8) == 7) commit();
    end
    commit();

    // the pivot of the vrf whose bucket lies deepest inside its family's rows
    row = -1;
    foreach (pv_o[p]) begin
      if ((p[83] == ipv6) && (p[75:64] == vrf) && (pv_o[p].bkt >= 0)) begin
        if ((row < 0) || (ipv6 ? (pv_o[p].bkt / 2 < row) : (pv_o[p].bkt / 2 > row))) begin
          row  = pv_o[p].bkt / 2;
          mine = p;
        end
      end
    end
    target = ipv6 ? row + 1 : row;
    if ((row < 0) || (split_expect(target) != RC_OK) || (evac_count(target) == 0)) begin
      fail_count++;
      $display("FAIL flip case %0d: no evacuation over a bucket of vrf %0d (row %0d, split %0d)", pivot, vrf,
               row, split_model);
      return;
    end

    flip_l2 = pivot;
    if (pivot) begin
      if (!pivot_place(mine, flip_unit, flip_row, flip_slot)) begin
        fail_count++;
        $display("FAIL flip case: pivot /%0d %h not found in the rows of its entry", pkey_len(mine), mine[75:0]);
        return;
      end
    end else begin
      flip_unit = pv_o[mine].bkt % 2;
      flip_row  = row;
      flip_slot = -1;
      for (int s = 0; s < L3_SLOTS; s++) begin
        if ((flip_slot < 0) && (l3_shadow[flip_unit][row][s].state == ST_VALID)) flip_slot = s;
      end
      if (flip_slot < 0) begin
        fail_count++;
        $display("FAIL flip case: bucket %0d holds no route word", pv_o[mine].bkt);
        return;
      end
    end

    flip_done  = 1'b0;
    flip_armed = 1'b1;
    if (pivot) flip_v6_quiet = 1'b1;
    evac_written.delete();
    evac_watch = 1'b1;
    fork
      send(OP_SET_SPLIT, 1'b0, '0, 0, '0, '0, target, got, got_change);
      begin
        // the copies are freed and cleared, and no entry keeps a next version, by the time the command answers
        while (!lpm_ctrl_done) @(negedge clk);
        if (!lpm_ctrl_settle_idle) begin
          fail_count++;
          $display("%0t FAIL set_split %0d answered with the settle busy", $time, target);
        end
        for (int i = 0; i < L1_N; i++) begin
          if (l1_upd_entries[i].next_valid) begin
            fail_count++;
            $display("FAIL l1 entry %0d keeps a next version after a failed evacuation", i);
          end
        end
        check_maps();
        check_clean();
      end
    join
    evac_watch = 1'b0;
    flip_armed = 1'b0;
    written = evac_written.size();
    if (!flip_done) begin
      fail_count++;
      $display("FAIL flip case %0d: the move pass did not run (%0d pivot writes)", pivot, written);
    end
    if ((got != RC_UNCORRECTABLE) || got_change) begin
      fail_count++;
      $display("FAIL set_split %0d, %s uncorrectable in the move pass: code %s change %0d, want UNCORRECTABLE",
               target, pivot ? "pivot" : "route word", got.name(), got_change);
    end
    if (int'(lpm_split) != split_model) begin
      fail_count++;
      $display("FAIL split register %0d after a failed evacuation, want %0d", lpm_split, split_model);
    end

    if (!pivot) poisoned[mine] = 1'b1;

    // a route of a new vrf on the cycle after the answer takes the lowest free rows, among them the freed copies
    back_to_back = 1'b1;
    route(1, 1'b0, vrf + 12'd10, 24, base, 16'h0a80);
    back_to_back = 1'b0;
    commit();

    // the check pass of the same move now meets the word
    send(OP_SET_SPLIT, 1'b0, '0, 0, '0, '0, target, got, got_change);
    if ((got != RC_UNCORRECTABLE) || got_change || (int'(lpm_split) != split_model)) begin
      fail_count++;
      $display("FAIL set_split %0d again: code %s change %0d split %0d", target, got.name(), got_change,
               lpm_split);
    end
    wait_cycles(100);
  endtask

  task automatic verdict();
    string name;
    name = "kc_upd_lpm_tb";
    if (run_name != "") name = {name, " ", run_name};
    if (fail_count == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %0d failures", name, fail_count);
      $fatal(1);
    end
  endtask

  initial begin
    run_name = "";
    evac_watch = 1'b0;
    flip_armed = 1'b0;
    flip_done = 1'b0;
    flip_v6_quiet = 1'b0;
    flip_at_esplit = 1'b0;
    state_watch = 1'b0;
    lkp_run = 1'b0;
    fill_mode = 1'b0;
    cmd_watch = 1'b0;
    trace = $test$plusargs("trace");
    epoch = '0;
    ctrl_lpm_start = 1'b0;
    ctrl_all_hdr = '0;
    ctrl_all_beats = '0;
    ctrl_all_parity = 1'b1;
    ctrl_all_log_space = '0;
    ctrl_lpm_settle_valid = 1'b0;
    ctrl_all_settle_abort = 1'b0;
    ctrl_all_settle_row = '0;
    ctrl_all_txn_settle = 1'b0;
    ctrl_all_txn_abort = 1'b0;
    err_inj = '0;
    split_model = L3_ROWS;
    poisoned_vrf = 12'hfff;
    stuck_vrf = 12'hfff;
    stuck_pending = 0;
    force_vrf_pad = 1'b0;
    back_to_back = 1'b0;
    log_space_force = -1;
    txn_dirty = 1'b0;
    for (int r = 0; r < L3_ROWS; r++) begin
      row_used[0][r] = 1'b0;
      row_used[1][r] = 1'b0;
    end
    foreach (l2_shadow[b, r]) l2_shadow[b][r] = '0;
    foreach (l3_shadow[h, r]) l3_shadow[h][r] = '0;
    clean_checks = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (init_busy_q) @(negedge clk);
    wait_cycles(4);
    lkp_run = 1'b1;

    if ($test$plusargs("fill")) begin
      run_name = "fill";
      fill_run();
      verdict();
    end

    route1(1, 1, 12'd1, 16, 64'h2001_0000_0000_0000, 16'h0001);
    set_split(4096, split_expect(4096));

    if ($test$plusargs("esplit_fail_only")) begin
      run_name = "esplit_fail";
      case_esplit_fail();
      verdict();
    end

    if ($test$plusargs("esplit_fail_bucket_only")) begin
      run_name = "esplit_fail_bucket";
      case_esplit_fail_bucket();
      verdict();
    end

    // the split is taken back with and without a second round over the private row, then committed or aborted;
    // the variants share one call site because every task call is inlined
    if ($test$plusargs("esplit_fail_txn_only")) begin
      bit [1:0] variants[$] = '{2'b01, 2'b11, 2'b00, 2'b10};
      run_name = "esplit_fail_txn";
      foreach (variants[i]) case_esplit_fail_txn(variants[i][1], variants[i][0]);
      verdict();
    end

    // the soft-error cases of the evacuation alone, on a table holding only their own routes
    if ($test$plusargs("evac_flip_only")) begin
      run_name = "evac_flip";
      case_evac_flip(1'b0);
      case_evac_flip(1'b1);
      verdict();
    end
    case_empty();
    if ($test$plusargs("empty_only")) begin
      run_name = "empty";
      verdict();
    end
    case_defaults();
    case_errors();
    case_bucket_full();
    case_bucket_split(1'b0, 300);
    case_bucket_split(1'b1, 200);
    case_many_vrfs();
    case_entry_split(1'b0, 1200);
    case_entry_split(1'b1, 800);
    case_log_space();
    case_split();
    case_random(RANDOM_OPS);
    case_uncorrectable();
    case_evac();
    case_evac_flip(1'b0);
    case_evac_flip(1'b1);
    case_uncorrectable_log();
    case_uncorrectable_pivot();

    wait_cycles(LKP_DEPTH + 8);
    lkp_run = 1'b0;
    wait_cycles(LKP_DEPTH + 8);
    $display("commands %0d, commits %0d, aborts %0d, lookups %0d (%0d hits)", cmd_count, commits,
             aborts, lookups_checked, lookups_hit);
    $display("pivots removed %0d, entries freed %0d, l2 row writes %0d", pivots_removed,
             entries_freed, l2_writes);
    $display("bucket splits %0d, rewrites %0d, merges %0d, lookups answered by a pivot default %0d",
             splits, rewrites, merges, default_hits);
    $display("entry splits %0d, entry merges %0d, roots emptied %0d, lookups answered by an l1 default %0d",
             entry_splits, entry_merges, roots_emptied, l1_default_hits);
    $display("split evacuations %0d, buckets moved %0d, lookups checked during the moves %0d", evacs,
             evac_moved, evac_lookups);
    $display("live word counts checked after %0d settles and aborts", clean_checks);
    for (int c = 0; c < RCODE_N; c++) begin
      $display("  code %s: %0d", kc_rcode_e'(c), code_seen[c]);
    end
    if ((code_seen[RC_OK] == 0) || (code_seen[RC_TABLE_FULL] == 0) || (code_seen[RC_NOT_FOUND] == 0) ||
        (code_seen[RC_UNSUPPORTED_MASK] == 0) || (code_seen[RC_TXN_TOO_LARGE] == 0) ||
        (code_seen[RC_UNCORRECTABLE] < 3) || (code_seen[RC_BAD_COMMAND] == 0) ||
        (lookups_hit < 1000) || (pivots_removed == 0) || (entries_freed == 0) || (splits < 20) || (merges < 20) ||
        (default_hits < 100) || (entry_splits < 4) || (entry_merges < 2) || (roots_emptied == 0) ||
        (l1_default_hits < 100) || (evacs < 4) || (evac_moved < 20) || (evac_lookups < 1000) ||
        (clean_checks < 100)) begin
      fail_count++;
      $display("FAIL coverage: a result code or the lookup hits were not reached");
    end
    verdict();
  end

endmodule
