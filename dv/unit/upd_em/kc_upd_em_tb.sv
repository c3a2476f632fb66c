module kc_upd_em_tb;

  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
  import kc_upd_em_tb_pkg::*;

  import "DPI-C" function void exit(input int code);

  parameter int LOG_DEPTH = TXN_LOG_DEPTH;
  parameter longint unsigned SEED = 1;
  parameter int RANDOM_OPS = 4000;

  localparam int HISTORY = LOOKUP_LATENCY + 1;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam int POOL_NARROW = 500;
  localparam int POOL_WIDE = 500;
  localparam int HitBitsW = 3;
  localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W;
  // a lookup reads its rows six cycles before its hit reaches the bit store
  localparam int LookupToHit = 6;
  localparam int SCAN_PASS_STEPS = EM_BANKS * EM_ROWS + STASH_N;

  typedef struct {
    kc_em_hit_loc_t loc;
    logic           wide;
  } tb_clear_t;

  logic clk;
  logic rst_n;
  logic init_done;

  logic cmd_valid;
  logic cmd_ready;
  logic [AXIS_DATA_W-1:0] cmd_data;
  logic cmd_last;

  logic rcpt_valid;
  logic rcpt_ready;
  logic [AXIS_DATA_W-1:0] rcpt_data;
  logic rcpt_last;
  logic [$clog2(RCPT_FIFO_DEPTH + 1) - 1:0] rcpt_space;

  logic [EPOCH_W-1:0] epoch;
  logic [1:0] seed_we;
  logic [SEED_W-1:0] seed_wdata;
  logic [6:0] cuckoo_bound;
  logic [SEED_W-1:0] seed_a;
  logic [SEED_W-1:0] seed_b;
  logic gen_a;
  logic gen_b;
  logic rehash_active;
  logic rehash_way;
  logic [SEED_W-1:0] rehash_seed;
  logic [EM_ROW_W-1:0] rehash_cursor;

  logic mnt_req[EM_BANKS];
  logic mnt_write[EM_BANKS];
  logic [EM_ROW_W-1:0] mnt_row[EM_BANKS];
  logic [EM_SLOTS-1:0] mnt_wmask[EM_BANKS];
  kc_em_row_t mnt_wdata[EM_BANKS];
  logic mnt_gnt[EM_BANKS];
  logic mnt_rvalid[EM_BANKS];
  kc_em_row_t mnt_rdata[EM_BANKS];
  logic [EM_SLOTS-1:0] mnt_rerr[EM_BANKS];
  logic mnt_wdone[EM_BANKS];

  logic stash_we;
  logic [STASH_IDX_W-1:0] stash_idx;
  kc_stash_entry_t stash_entry;
  logic stash_settle;
  logic stash_abort;
  kc_stash_entry_t stash_entries[STASH_N];

  logic clr_valid;
  kc_em_hit_loc_t clr_loc;
  logic clr_wide;

  // hit and age bits, lookups of one watched entry, and a write hold per bank
  logic move_valid;
  logic move_ready;
  logic move_merge;
  kc_em_hit_loc_t move_src;
  kc_em_hit_loc_t move_dst;
  logic move_wide;
  logic [EM_SLOTS-1:0] move_guard;
  kc_em_res_t lkp_res_s13;
  logic lkp_wide_s13;
  logic hit_drop;
  logic hit_scan_req;
  logic hit_scan_age;
  logic [HitAddrW-1:0] hit_scan_addr;
  logic hit_scan_gnt;
  logic hit_scan_rvalid;
  logic [EM_SLOTS*HitBitsW-1:0] hit_scan_rdata;
  logic [EM_BANKS-1:0] write_hold;

  logic busy;
  logic rehash_paused;
  logic txn_open;
  logic [15:0] em_count;
  logic evt_command;
  logic [RCODE_N-1:0] evt_receipt_code;
  logic evt_commit;
  logic evt_abort;

  // lpm and acl engine ports, to scripted engines that the engine phase switches on
  logic lpm_on;
  logic acl_on;
  logic audit_on;
  logic audit_start;
  logic audit_done;
  kc_rcode_e audit_code;
  logic [AXIS_DATA_W-1:0] audit_result;
  int unsigned audit_starts;
  int unsigned audit_wait;

  // aging scan stand-in
  logic scan_idle;
  logic scan_due;
  logic scan_busy;
  logic scan_valid;
  kc_em_hit_loc_t scan_loc;
  logic scan_ready;
  logic evt_aged;
  bit scan_directed;
  bit aging_on;
  int unsigned aged_percent;
  int unsigned scan_interval;
  int unsigned scan_wait;
  int unsigned scan_read;
  bit scan_fresh;
  int unsigned scan_steps;
  int unsigned scan_step_cycle;

  // share of the scan: longest command and rehash row, removal cycles, gaps between steps
  bit share_on;
  int unsigned share_clock;
  int unsigned share_head;
  int unsigned share_cmd_max;
  int unsigned share_row_start;
  bit share_row_on;
  int unsigned share_row_max;
  int unsigned share_removal;
  int unsigned share_removal_total;
  int unsigned share_first_step;
  int unsigned share_last_step;
  int unsigned share_gap_max;
  int unsigned share_steps;
  bit share_gaps_ok;
  kc_em_hit_loc_t aged_directed_q[$];
  tb_rng scan_rng;
  bit aged_quiet;
  bit aged_prev;
  bit aged_rules_ok;
  int unsigned aged_mark_mem;
  int unsigned aged_mark_stash;
  int unsigned aged_offers;
  int unsigned aged_drops;
  int unsigned aged_takes;
  int unsigned aged_skipped;
  int unsigned aged_failed;
  int unsigned aged_expected;
  int unsigned aged_received;
  int unsigned aged_events;
  int unsigned aged_wide;
  int unsigned aged_stash;
  int unsigned aged_upper;
  int unsigned aged_static;
  int unsigned aged_resumes;
  logic [AXIS_DATA_W-1:0] tail_q[$];
  int unsigned tail_beats;
  logic lpm_done;
  kc_rcode_e lpm_code;
  logic lpm_change;
  logic lpm_log_valid;
  kc_txn_row_t lpm_log_row;
  logic lpm_settle_ready;
  logic lpm_settle_idle;
  logic acl_done;
  kc_rcode_e acl_code;
  logic acl_change;
  logic acl_log_valid;
  kc_txn_row_t acl_log_row;
  logic acl_settle_ready;
  logic acl_settle_idle;
  logic lpm_start;
  logic acl_start;
  kc_cmd_hdr_t all_hdr;
  logic [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] all_beats;
  logic all_parity;
  logic [LOG_SPACE_W-1:0] all_log_space;
  logic lpm_settle_valid;
  logic acl_settle_valid;
  logic all_settle_abort;
  kc_txn_row_t all_settle_row;
  logic all_txn_settle;
  logic all_txn_abort;

  // watched entry of the compaction test
  bit watch_on;
  bit watch_armed;
  bit watch_old_only;
  logic [EM_BANK_IDX_W-1:0] watch_bank;
  logic [EM_ROW_W-1:0] watch_row;
  logic [EM_KEY_NARROW_W-1:0] watch_key;
  int watch_from;
  int watch_pipe[LookupToHit];
  int unsigned watch_hits[$];
  int unsigned watch_handovers[$];
  int unsigned watch_writes[$];
  int unsigned watch_clears[$];
  int unsigned watch_drops;
  int unsigned watch_misses;

  // test state
  tb_model model;
  tb_rng stim_rng;
  tb_rng bp_rng;
  tb_beat_t beat_q[$];
  tb_expect exp_q[$];
  tb_clear_t clear_q[$];
  logic [EM_KEY_WIDE_W-1:0] pool_key[$];
  bit pool_wide[$];
  logic [EPOCH_W-1:0] epoch_hist[HISTORY];

  int unsigned pass_count;
  int unsigned fail_count;
  int unsigned issued;
  int unsigned received;
  int unsigned commits_expected;
  int unsigned code_expected[RCODE_N];
  int unsigned command_events;
  int unsigned commit_events;
  int unsigned code_events[RCODE_N];
  int unsigned mem_write_mark;
  int unsigned stash_write_mark;
  int unsigned stash_settle_mark;
  int unsigned stash_abort_mark;
  int unsigned aborts_expected;
  int unsigned abort_events;
  int unsigned seen_txn_commit;
  int unsigned seen_txn_abort;
  int unsigned seen_aon_aborted;
  int unsigned seen_rewrite;
  int unsigned seen_stash_rewrite;
  int unsigned seen_clear_pending;
  int unsigned seen_readd;
  int unsigned seen_txn_too_large;
  int unsigned seen_txn_chain;
  int unsigned cycle;
  int unsigned seen_stash_add;
  int unsigned seen_wide_add;
  int unsigned seen_narrow_add;
  int unsigned seen_modify;
  int unsigned seen_stash_old;
  int unsigned seen_two_rows;
  int unsigned seen_same_row;
  int unsigned seen_identical;
  int unsigned seen_other_lane;
  int unsigned seen_chain;
  int unsigned seen_chain_moves;
  int unsigned seen_rollback;
  int unsigned seen_compact;
  int unsigned seen_too_long;
  int unsigned move_checks;
  bit seen_bad[string];
  bit inactive_ok;
  bit rh_phase;
  bit rh_watch;
  int unsigned yield_seen;
  int yield_cursor;
  bit yield_active;
  int unsigned rh_clear_events;
  int unsigned rh_notices_ok;
  int unsigned rh_notices_full;
  int unsigned rh_watch_checks;
  int unsigned rh_moved_cmds;
  int unsigned rh_freeing_deletes;
  int unsigned rh_unmoved_cmds;
  bit rh_watch_ok;
  logic [31:0] crc_cache[tb_key_t];
  logic [95:0] mix_cache[tb_key_t];
  logic [95:0] mix_seeds;
  bit stream_ok;
  logic rcpt_valid_prev;
  logic rcpt_ready_prev;
  logic [AXIS_DATA_W-1:0] rcpt_data_prev;
  logic [$clog2(RCPT_FIFO_DEPTH + 1) - 1:0] rcpt_space_prev;
  logic [15:0] cookie;

  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned space_zero_percent;
  int unsigned grant_percent;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  kc_upd_ctrl #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tmem_all_init_done    (init_done),
      .lpm_present           (lpm_on),
      .acl_present           (acl_on),
      .audit_present         (audit_on),
      .cmd_upd_valid         (cmd_valid),
      .cmd_upd_ready         (cmd_ready),
      .cmd_upd_data          (cmd_data),
      .cmd_upd_last          (cmd_last),
      .upd_rcpt_valid        (rcpt_valid),
      .upd_rcpt_ready        (rcpt_ready),
      .upd_rcpt_data         (rcpt_data),
      .upd_rcpt_last         (rcpt_last),
      .rcpt_fifo_space       (rcpt_space),
      .upd_all_epoch         (epoch),
      .host_upd_seed_we      (seed_we),
      .host_upd_seed_wdata   (seed_wdata),
      .host_upd_cuckoo_bound (cuckoo_bound),
      .upd_all_seed_a        (seed_a),
      .upd_all_seed_b        (seed_b),
      .upd_em_gen_a          (gen_a),
      .upd_em_gen_b          (gen_b),
      .upd_em_rehash_active  (rehash_active),
      .upd_em_rehash_way     (rehash_way),
      .upd_em_rehash_seed    (rehash_seed),
      .upd_em_rehash_cursor  (rehash_cursor),
      .upd_tmem_em_mnt_req   (mnt_req),
      .upd_tmem_em_mnt_write (mnt_write),
      .upd_tmem_em_mnt_row   (mnt_row),
      .upd_tmem_em_mnt_wmask (mnt_wmask),
      .upd_tmem_em_mnt_wdata (mnt_wdata),
      .tmem_upd_em_mnt_gnt   (mnt_gnt),
      .tmem_upd_em_mnt_rvalid(mnt_rvalid),
      .tmem_upd_em_mnt_rdata (mnt_rdata),
      .tmem_upd_em_mnt_rerr  (mnt_rerr),
      .tmem_upd_em_mnt_wdone (mnt_wdone),
      .upd_stash_we          (stash_we),
      .upd_stash_idx         (stash_idx),
      .upd_stash_entry       (stash_entry),
      .upd_stash_settle      (stash_settle),
      .upd_stash_abort       (stash_abort),
      .stash_upd_entries     (stash_entries),
      .upd_hitmem_clr_valid  (clr_valid),
      .upd_hitmem_clr_loc    (clr_loc),
      .upd_hitmem_clr_wide   (clr_wide),
      .upd_hitmem_move_valid (move_valid),
      .hitmem_upd_move_ready (move_ready),
      .upd_hitmem_move_merge (move_merge),
      .upd_hitmem_move_src   (move_src),
      .upd_hitmem_move_dst   (move_dst),
      .upd_hitmem_move_wide  (move_wide),
      .upd_hitmem_move_guard (move_guard),
      .ctrl_scan_idle        (scan_idle),
      .scan_ctrl_due         (scan_due),
      .scan_ctrl_busy        (scan_busy),
      .scan_ctrl_aged_valid  (scan_valid),
      .scan_ctrl_aged_loc    (scan_loc),
      .ctrl_scan_aged_ready  (scan_ready),
      .ctrl_lpm_start        (lpm_start),
      .ctrl_acl_start        (acl_start),
      .ctrl_audit_start      (audit_start),
      .ctrl_all_hdr          (all_hdr),
      .ctrl_all_beats        (all_beats),
      .ctrl_all_parity       (all_parity),
      .ctrl_all_log_space    (all_log_space),
      .lpm_ctrl_done         (lpm_done),
      .lpm_ctrl_code         (lpm_code),
      .lpm_ctrl_change       (lpm_change),
      .lpm_ctrl_log_valid    (lpm_log_valid),
      .lpm_ctrl_log_row      (lpm_log_row),
      .acl_ctrl_done         (acl_done),
      .acl_ctrl_code         (acl_code),
      .acl_ctrl_change       (acl_change),
      .acl_ctrl_log_valid    (acl_log_valid),
      .acl_ctrl_log_row      (acl_log_row),
      .audit_ctrl_done       (audit_done),
      .audit_ctrl_code       (audit_code),
      .audit_ctrl_result     (audit_result),
      .ctrl_lpm_settle_valid (lpm_settle_valid),
      .ctrl_acl_settle_valid (acl_settle_valid),
      .ctrl_all_settle_abort (all_settle_abort),
      .ctrl_all_settle_row   (all_settle_row),
      .lpm_ctrl_settle_ready (lpm_settle_ready),
      .lpm_ctrl_settle_idle  (lpm_settle_idle),
      .acl_ctrl_settle_ready (acl_settle_ready),
      .acl_ctrl_settle_idle  (acl_settle_idle),
      .ctrl_all_txn_settle   (all_txn_settle),
      .ctrl_all_txn_abort    (all_txn_abort),
      .upd_host_busy         (busy),
      .upd_host_rehash_paused(rehash_paused),
      .upd_host_txn_open     (txn_open),
      .upd_host_em_count     (em_count),
      .upd_host_command      (evt_command),
      .upd_host_receipt_code (evt_receipt_code),
      .upd_host_commit       (evt_commit),
      .upd_host_abort        (evt_abort),
      .upd_host_aged         (evt_aged)
  );

  kc_upd_em_tb_mem #(
      .SEED(SEED + 1)
  ) u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .grant_percent         (grant_percent),
      .write_hold            (write_hold),
      .upd_tmem_em_mnt_req   (mnt_req),
      .upd_tmem_em_mnt_write (mnt_write),
      .upd_tmem_em_mnt_row   (mnt_row),
      .upd_tmem_em_mnt_wmask (mnt_wmask),
      .upd_tmem_em_mnt_wdata (mnt_wdata),
      .tmem_upd_em_mnt_gnt   (mnt_gnt),
      .tmem_upd_em_mnt_rvalid(mnt_rvalid),
      .tmem_upd_em_mnt_rdata (mnt_rdata),
      .tmem_upd_em_mnt_rerr  (mnt_rerr),
      .tmem_upd_em_mnt_wdone (mnt_wdone)
  );

  kc_hitmem u_hitmem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .em_res_s13           (lkp_res_s13),
      .em_hitmem_wide_s13   (lkp_wide_s13),
      .upd_hitmem_clr_valid (clr_valid),
      .upd_hitmem_clr_loc   (clr_loc),
      .upd_hitmem_clr_wide  (clr_wide),
      .upd_hitmem_move_valid(move_valid),
      .hitmem_upd_move_ready(move_ready),
      .upd_hitmem_move_merge(move_merge),
      .upd_hitmem_move_src  (move_src),
      .upd_hitmem_move_dst  (move_dst),
      .upd_hitmem_move_wide (move_wide),
      .upd_hitmem_move_guard(move_guard),
      .hitmem_host_hit_drop (hit_drop),
      .scan_hitmem_req      (hit_scan_req),
      .scan_hitmem_stash    (1'b0),
      .scan_hitmem_age      (hit_scan_age),
      .scan_hitmem_addr     (hit_scan_addr),
      .hitmem_scan_gnt      (hit_scan_gnt),
      .hitmem_scan_rvalid   (hit_scan_rvalid),
      .hitmem_scan_rdata    (hit_scan_rdata)
  );

  kc_upd_em_tb_engine #(
      .SEED(SEED + 3)
  ) u_lpm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_x_start         (lpm_start),
      .ctrl_all_hdr         (all_hdr),
      .ctrl_all_beats       (all_beats),
      .ctrl_all_parity      (all_parity),
      .ctrl_all_log_space   (all_log_space),
      .x_ctrl_done          (lpm_done),
      .x_ctrl_code          (lpm_code),
      .x_ctrl_change        (lpm_change),
      .x_ctrl_log_valid     (lpm_log_valid),
      .x_ctrl_log_row       (lpm_log_row),
      .ctrl_x_settle_valid  (lpm_settle_valid),
      .ctrl_all_settle_abort(all_settle_abort),
      .ctrl_all_settle_row  (all_settle_row),
      .x_ctrl_settle_ready  (lpm_settle_ready),
      .x_ctrl_settle_idle   (lpm_settle_idle)
  );

  kc_upd_em_tb_engine #(
      .SEED(SEED + 4)
  ) u_acl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_x_start         (acl_start),
      .ctrl_all_hdr         (all_hdr),
      .ctrl_all_beats       (all_beats),
      .ctrl_all_parity      (all_parity),
      .ctrl_all_log_space   (all_log_space),
      .x_ctrl_done          (acl_done),
      .x_ctrl_code          (acl_code),
      .x_ctrl_change        (acl_change),
      .x_ctrl_log_valid     (acl_log_valid),
      .x_ctrl_log_row       (acl_log_row),
      .ctrl_x_settle_valid  (acl_settle_valid),
      .ctrl_all_settle_abort(all_settle_abort),
      .ctrl_all_settle_row  (all_settle_row),
      .x_ctrl_settle_ready  (acl_settle_ready),
      .x_ctrl_settle_idle   (acl_settle_idle)
  );

  // audit stand-in: answers arg[11:8] after a few cycles, result from beat 1 and the cookie
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      audit_done   <= 1'b0;
      audit_code   <= RC_OK;
      audit_result <= '0;
      audit_wait = 0;
    end else begin
      audit_done <= 1'b0;
      if (audit_start) begin
        audit_starts++;
        audit_wait = 1 + int'(bp_rng.below(5));
      end else if (audit_wait > 0) begin
        audit_wait--;
        if (audit_wait == 0) begin
          audit_done   <= 1'b1;
          audit_code   <= kc_rcode_e'(all_hdr.arg[11:8]);
          audit_result <= all_beats[0] ^ {48'b0, all_hdr.cookie};
        end
      end
    end
  end

  // aging scan stand-in: a step is due scan_interval cycles after the last one and waits for its turn,
  // reads for two cycles and then offers at most one entry; an offer the controller leaves for other
  // work is dropped
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_due   <= 1'b0;
      scan_busy  <= 1'b0;
      scan_valid <= 1'b0;
      scan_loc   <= '0;
      scan_directed = 1'b0;
      scan_wait = 0;
      scan_read = 0;
      scan_fresh = 1'b0;
    end else begin
      if (scan_wait > 0) scan_wait--;
      if (scan_valid && scan_ready) begin
        aged_take_model(scan_loc);
        scan_valid <= 1'b0;
        scan_busy  <= 1'b0;
      end else if (scan_valid && !scan_idle) begin
        aged_drops++;
        if (scan_directed) aged_directed_q.push_front(scan_loc);
        scan_valid <= 1'b0;
        scan_busy  <= 1'b0;
      end else if (scan_read > 0) begin
        scan_fresh = scan_fresh && scan_idle;
        scan_read--;
        if (scan_read == 0) begin
          kc_em_hit_loc_t loc;
          loc = '0;
          scan_directed = 1'b0;
          if (scan_fresh) begin
            scan_directed = (aged_directed_q.size() > 0);
            if (scan_directed) loc = aged_directed_q.pop_front();
            else if (aging_on && scan_rng.chance(aged_percent)) loc = aged_pick();
          end
          if (loc.valid) begin
            scan_valid <= 1'b1;
            scan_loc   <= loc;
            aged_offers++;
          end else begin
            scan_busy <= 1'b0;
          end
        end
      end else if (scan_due && scan_idle) begin
        scan_steps++;
        scan_step_cycle = cycle;
        scan_busy  <= 1'b1;
        scan_read  = 2;
        scan_fresh = 1'b1;
        scan_wait  = scan_interval;
      end
      scan_due <= (aging_on || (aged_directed_q.size() > 0)) && (scan_wait == 0) && !scan_busy &&
          !(scan_due && scan_idle);
    end
  end

  // the candidate as the controller must judge it, from the model
  function automatic bit aged_keep(kc_em_hit_loc_t loc, output bit wide,
                                   output logic [EM_KEY_WIDE_W-1:0] key);
    if (loc.stash) begin
      kc_stash_entry_t x;
      x    = model.stash[loc.stash_idx];
      wide = x.wide;
      key  = x.key;
      return (x.state == ST_VALID) && !x.is_static && !x.move_copy;
    end else begin
      kc_em_slot_t x;
      kc_em_slot_t y;
      int pair;
      pair = int'(loc.slot) | 1;
      x    = model.slot[loc.bank][loc.row][loc.slot];
      y    = model.slot[loc.bank][loc.row][pair];
      wide = x.wide;
      key  = x.wide ? {x.key, y.key} : {72'(0), x.key};
      return (x.state == ST_VALID) && !x.is_static && !x.upper &&
          !model.poison[loc.bank][loc.row][loc.slot] &&
          !(x.wide && model.poison[loc.bank][loc.row][pair]);
    end
  endfunction

  // a live entry, the upper half of one, a stash entry or any slot; never a backdoor filler,
  // which the model does not hold as a live key
  function automatic kc_em_hit_loc_t aged_pick();
    kc_em_hit_loc_t loc;
    bit wide;
    logic [EM_KEY_WIDE_W-1:0] key;
    loc = '0;
    loc.valid = 1'b1;
    if (scan_rng.chance(15)) begin
      loc.stash = 1'b1;
      loc.stash_idx = STASH_IDX_W'(scan_rng.below(STASH_N));
    end else if (scan_rng.chance(70) && (pool_key.size() > 0)) begin
      loc.bank = EM_BANK_IDX_W'(scan_rng.below(EM_BANKS));
      loc.row  = EM_ROW_W'(scan_rng.below(EM_ROWS));
      loc.slot = EM_SLOT_IDX_W'(scan_rng.below(EM_SLOTS));
      for (int tries = 0; tries < 20; tries++) begin
        int unsigned pick;
        int lane;
        int slot;
        logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
        logic [EM_ROW_W-1:0] row[EM_CAND];
        pick = scan_rng.below(pool_key.size());
        if (!model.live.exists({pool_wide[pick], pool_key[pick]})) continue;
        locate(pool_key[pick], pool_wide[pick], lane, slot, bank, row);
        if (lane < 0) continue;
        loc.bank = bank[lane];
        loc.row  = row[lane];
        loc.slot = EM_SLOT_IDX_W'(slot + ((pool_wide[pick] && scan_rng.chance(20)) ? 1 : 0));
        break;
      end
    end else begin
      loc.bank = EM_BANK_IDX_W'(scan_rng.below(EM_BANKS));
      loc.row  = EM_ROW_W'(scan_rng.below(EM_ROWS));
      loc.slot = EM_SLOT_IDX_W'(scan_rng.below(EM_SLOTS));
    end
    if (aged_keep(loc, wide, key) && !model.live.exists({wide, key})) loc.valid = 1'b0;
    return loc;
  endfunction

  // model step of a taken candidate: skipped, a failed delete, or a delete with its notice
  function automatic void aged_take_model(kc_em_hit_loc_t loc);
    bit wide;
    logic [EM_KEY_WIDE_W-1:0] key;
    tb_cmd c;
    tb_expect e;
    bit paused;
    aged_takes++;
    check((exp_q.size() == 0) && !model.txn_open,
          "aged candidate taken with a command or a transaction outstanding");
    if (rh_phase) rh_catch_up(int'(rehash_cursor), rehash_active);
    mem_write_mark  = u_mem.write_count;
    aged_mark_mem   = u_mem.write_count;
    aged_mark_stash = u_stash.write_count;
    clear_q.delete();
    aged_quiet = 1'b1;
    if (!aged_keep(loc, wide, key)) begin
      aged_skipped++;
      if (!loc.stash && model.slot[loc.bank][loc.row][loc.slot].upper) aged_upper++;
      if (!loc.stash && model.slot[loc.bank][loc.row][loc.slot].is_static &&
          (model.slot[loc.bank][loc.row][loc.slot].state == ST_VALID)) begin
        aged_static++;
      end
      return;
    end
    paused = model.rh_active && model.rh_paused;
    c = new();
    c.build_em(OP_EM_DELETE, wide, 1'b0, '0, key, 16'h0);
    e = model.run(c);
    if (e.code != RC_OK) begin
      aged_failed++;
      return;
    end
    aged_quiet = 1'b0;
    e.aged = 1'b1;
    e.info = {14'b0, loc.stash, wide};
    for (int i = 1; i < c.beats.size(); i++) e.tail.push_back(c.beats[i][AXIS_DATA_W-1:0]);
    exp_q.push_back(e);
    aged_expected++;
    code_expected[RC_OK]++;
    if (e.commit) commits_expected++;
    if (wide) aged_wide++;
    if (loc.stash) aged_stash++;
    if (paused && !model.rh_paused) aged_resumes++;
  endfunction

  // the rules of the scan handshake, seen from outside
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_aged) aged_events++;
      if (scan_ready && !scan_idle) begin
        aged_rules_ok = 1'b0;
        $display("AGED [cycle %0d] ready while not idle", cycle);
      end
      if (scan_idle && (busy || txn_open || !u_dut.rehash_idle || u_dut.rehash_notice ||
                        u_dut.aged_q)) begin
        aged_rules_ok = 1'b0;
        $display("AGED [cycle %0d] idle while busy", cycle);
      end
      if (scan_idle && scan_valid && cmd_ready) begin
        aged_rules_ok = 1'b0;
        $display("AGED [cycle %0d] command taken beside an offer", cycle);
      end
      if (aged_prev && !u_dut.aged_q && aged_quiet) begin
        check((u_mem.write_count == aged_mark_mem) && (u_stash.write_count == aged_mark_stash),
              "skipped or failed aged candidate changes nothing");
      end
      aged_prev = u_dut.aged_q;
    end
  end

  task automatic aged_directed(kc_em_hit_loc_t loc);
    int unsigned mark;
    int unsigned waited;
    mark = aged_takes;
    loc.valid = 1'b1;
    aged_directed_q.push_back(loc);
    waited = 0;
    while ((aged_takes == mark) || u_dut.aged_q || (exp_q.size() > 0)) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        check(1'b0, "aged candidate never finished");
        finish_run();
      end
    end
  endtask

  kc_upd_em_tb_stash u_stash (
      .clk              (clk),
      .rst_n            (rst_n),
      .upd_stash_we     (stash_we),
      .upd_stash_idx    (stash_idx),
      .upd_stash_entry  (stash_entry),
      .upd_stash_settle (stash_settle),
      .upd_stash_abort  (stash_abort),
      .stash_upd_entries(stash_entries)
  );

  // results
  function automatic void check(bit ok, string what);
    if (ok) begin
      pass_count++;
    end else begin
      fail_count++;
      $display("FAIL [cycle %0d] %s", cycle, what);
      $fflush();
    end
  endfunction

  function automatic void finish_run();
    check(model.errors == 0, $sformatf("model found %0d internal errors", model.errors));
    $display("%0d passed, %0d failed", pass_count, fail_count);
    exit((fail_count == 0) ? 0 : 1);
  endfunction

  // command stream driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_data  <= '0;
      cmd_last  <= 1'b0;
    end else begin
      bit take;
      take = cmd_valid && cmd_ready;
      if (take) void'(beat_q.pop_front());
      if (!cmd_valid || take) begin
        if ((beat_q.size() > 0) && bp_rng.chance(valid_percent)) begin
          cmd_valid <= 1'b1;
          cmd_last  <= beat_q[0][AXIS_DATA_W];
          cmd_data  <= beat_q[0][AXIS_DATA_W-1:0];
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  // receipt backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_ready <= 1'b0;
      rcpt_space <= '0;
    end else begin
      rcpt_ready <= bp_rng.chance(ready_percent);
      rcpt_space <= bp_rng.chance(
          space_zero_percent
      ) ? '0 : ($bits(
          rcpt_space
      ))'(bp_rng.below(
          RCPT_FIFO_DEPTH + 1
      ));
    end
  end

  // lookup-side view of one key, as a lookup of the given parity would see it
  function automatic void lookup(tb_expect e, logic parity, output int hits,
                                 output tb_value_t value);
    hits  = 0;
    value = '0;
    for (int c = 0; c < EM_CAND; c++) begin
      logic [EM_BANK_IDX_W-1:0] b;
      logic [EM_ROW_W-1:0] r;
      bit usable[EM_SLOTS];
      b = e.cand_bank[c];
      r = e.cand_row[c];
      for (int s = 0; s < EM_SLOTS; s++) begin
        kc_em_slot_t x;
        x = u_mem.slots[b][r][s];
        usable[s] = !u_mem.poison[b][r][s] && tb_visible(x.state, x.tag, parity) &&
            (x.gen == e.cand_gen[c]);
      end
      for (int s = 0; s < EM_SLOTS; s++) begin
        kc_em_slot_t x;
        kc_em_slot_t y;
        x = u_mem.slots[b][r][s];
        if (!e.cmd.wide && usable[s] && !x.wide && !x.upper && (x.key == e.cmd.key[71:0])) begin
          hits++;
          value = '{result: x.result, is_static: x.is_static};
        end
        if (e.cmd.wide && ((s % 2) == 0)) begin
          y = u_mem.slots[b][r][s+1];
          if (usable[s] && usable[s+1] && x.wide && !x.upper && y.wide && y.upper &&
              (x.key == e.cmd.key[143:72]) && (y.key == e.cmd.key[71:0])) begin
            hits++;
            value = '{result: x.result, is_static: x.is_static};
          end
        end
      end
    end
    for (int i = 0; i < STASH_N; i++) begin
      kc_stash_entry_t x;
      x = u_stash.entries[i];
      if (tb_visible(
              x.state, x.tag, parity
          ) && (x.wide == e.cmd.wide) && (x.key == e.cmd.key)) begin
        hits++;
        value = '{result: x.result, is_static: x.is_static};
      end
    end
  endfunction

  // lookup of any key, in its four buckets and the stash
  function automatic void lookup_key(logic [EM_KEY_WIDE_W-1:0] key, bit wide, logic parity,
                                     output int hits, output bit value_ok, input tb_value_t want);
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    hits = 0;
    value_ok = 1'b1;
    model.cands(key, wide, bank, row);
    for (int c = 0; c < EM_CAND; c++) begin
      bit gen;
      gen = model.key_gen(key, wide, c / 2);
      for (int s = 0; s < EM_SLOTS; s++) begin
        kc_em_slot_t x;
        kc_em_slot_t y;
        bit usable_x;
        bit usable_y;
        x = u_mem.slots[bank[c]][row[c]][s];
        usable_x = !u_mem.poison[bank[c]][row[c]][s] && tb_visible(x.state, x.tag, parity) &&
            (x.gen == gen);
        if (!wide && usable_x && !x.wide && (x.key == key[71:0])) begin
          hits++;
          value_ok = value_ok && (x.result == want.result) && (x.is_static == want.is_static);
        end
        if (wide && ((s % 2) == 0)) begin
          y = u_mem.slots[bank[c]][row[c]][s+1];
          usable_y = !u_mem.poison[bank[c]][row[c]][s+1] && tb_visible(y.state, y.tag, parity) &&
              (y.gen == gen);
          if (usable_x && usable_y && x.wide && !x.upper && y.wide && y.upper &&
              (x.key == key[143:72]) && (y.key == key[71:0])) begin
            hits++;
            value_ok = value_ok && (x.result == want.result) && (x.is_static == want.is_static);
          end
        end
      end
    end
    for (int i = 0; i < STASH_N; i++) begin
      kc_stash_entry_t x;
      x = u_stash.entries[i];
      if (tb_visible(x.state, x.tag, parity) && (x.wide == wide) && (x.key == key)) begin
        hits++;
        value_ok = value_ok && (x.result == want.result) && (x.is_static == want.is_static);
      end
    end
  endfunction

  // entries moved by a chain stay findable with their value in every cycle
  function automatic void observe_moved(tb_expect e);
    for (int i = 0; i < e.moved_key.size(); i++) begin
      int hits;
      bit value_ok;
      lookup_key(e.moved_key[i][EM_KEY_WIDE_W-1:0], e.moved_key[i][EM_KEY_WIDE_W], epoch[0], hits,
                 value_ok, e.moved_value[i]);
      move_checks++;
      if (!e.observe_failed && ((hits == 0) || !value_ok)) begin
        e.observe_failed = 1'b1;
        $display("OBSERVE [cycle %0d] moved key %h: %0d hits, value ok %0d", cycle, e.moved_key[i],
                 hits, value_ok);
      end
    end
  endfunction

  // every epoch still in the pipe must see exactly its own table
  function automatic void observe(tb_expect e);
    bit seen_before;
    bit seen_after;
    int hits;
    tb_value_t value;
    seen_before = 1'b0;
    seen_after  = 1'b0;
    for (int i = 0; i < HISTORY; i++) begin
      if (epoch_hist[i] == e.epoch_before) begin
        seen_before = 1'b1;
      end else if (e.commit && (epoch_hist[i] == e.epoch_before + 1'b1)) begin
        seen_after = 1'b1;
      end else if (!e.observe_failed) begin
        e.observe_failed = 1'b1;
        $display("OBSERVE [cycle %0d] epoch %0d in flight during command at epoch %0d", cycle,
                 epoch_hist[i], e.epoch_before);
      end
    end
    if (seen_before) begin
      lookup(e, e.epoch_before[0], hits, value);
      if (!e.observe_failed && ((hits != int'(e.old_present)) ||
                                (e.old_present && (value != e.old_value)))) begin
        e.observe_failed = 1'b1;
        $display("OBSERVE [cycle %0d] %s key %h at epoch %0d: %0d hits, value %h, expected %0d %h",
                 cycle, e.cmd.label, e.cmd.key, e.epoch_before, hits, value, e.old_present,
                 e.old_value);
      end
    end
    if (seen_after) begin
      lookup(e, !e.epoch_before[0], hits, value);
      if (!e.observe_failed && ((hits != int'(e.new_present)) ||
                                (e.new_present && (value != e.new_value)))) begin
        e.observe_failed = 1'b1;
        $display("OBSERVE [cycle %0d] %s key %h at epoch %0d: %0d hits, value %h, expected %0d %h",
                 cycle, e.cmd.label, e.cmd.key, e.epoch_after, hits, value, e.new_present,
                 e.new_value);
      end
    end
  endfunction

  // what the scripted engines saw at their start, and the rows they were given to settle
  function automatic void check_engines(tb_expect e);
    bit ok;
    ok = 1'b1;
    if (e.engine) begin
      bit acl;
      int unsigned n;
      acl = e.cmd.opcode inside {OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_GROUP};
      n   = acl ? u_acl.start_hdr.size() : u_lpm.start_hdr.size();
      if ((n != 1) || ((acl ? u_lpm.start_hdr.size() : u_acl.start_hdr.size()) != 0)) begin
        ok = 1'b0;
      end else begin
        kc_cmd_hdr_t hdr;
        logic [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] beats;
        bit parity;
        int unsigned space;
        hdr = acl ? u_acl.start_hdr.pop_front() : u_lpm.start_hdr.pop_front();
        beats = acl ? u_acl.start_beats.pop_front() : u_lpm.start_beats.pop_front();
        parity = acl ? u_acl.start_parity.pop_front() : u_lpm.start_parity.pop_front();
        space = acl ? u_acl.start_space.pop_front() : u_lpm.start_space.pop_front();
        ok = (hdr == kc_cmd_hdr_t'(e.cmd.beats[0][AXIS_DATA_W-1:0])) &&
            (parity == !e.epoch_before[0]) && (space == e.space_before);
        for (int i = 1; i < e.cmd.beats.size(); i++) begin
          if (beats[i-1] != e.cmd.beats[i][AXIS_DATA_W-1:0]) ok = 1'b0;
        end
      end
    end else begin
      ok = (u_lpm.start_hdr.size() == 0) && (u_acl.start_hdr.size() == 0);
    end
    check(ok, $sformatf("%s cookie %h: engine start", e.cmd.label, e.cmd.cookie));

    // rows in log order, each to the engine of its table, with the settle or abort flag
    ok = 1'b1;
    foreach (e.eng_rows[i]) begin
      bit acl;
      acl = (e.eng_rows[i].table_id == TBL_ACL);
      if ((acl ? u_acl.settled.size() : u_lpm.settled.size()) == 0) begin
        ok = 1'b0;
      end else begin
        tb_settled_t got;
        got = acl ? u_acl.settled.pop_front() : u_lpm.settled.pop_front();
        if ((got.row != e.eng_rows[i]) || (got.abort != e.eng_abort)) ok = 1'b0;
      end
    end
    ok = ok && (u_lpm.settled.size() == 0) && (u_acl.settled.size() == 0);
    u_lpm.settled.delete();
    u_acl.settled.delete();
    check(ok, $sformatf(
          "%s cookie %h: %0d engine rows settled or aborted",
          e.cmd.label,
          e.cmd.cookie,
          e.eng_rows.size()
          ));
  endfunction

  function automatic void check_receipt();
    kc_rcpt_hdr_t hdr;
    tb_expect     e;
    int unsigned  mem_writes;
    int unsigned  stash_writes;
    int unsigned  stash_settles;
    int unsigned  stash_aborts;
    bit           rows_ok;
    bit           stash_ok;
    hdr = kc_rcpt_hdr_t'(rcpt_data);
    if (exp_q.size() == 0) begin
      check(1'b0, $sformatf("receipt %h with no command outstanding", rcpt_data));
      return;
    end
    e = exp_q.pop_front();
    if (e.aged) aged_received++;
    else received++;
    foreach (e.tail[i]) tail_q.push_back(e.tail[i]);

    check(
        (hdr.opcode == (e.aged ? OP_AGED : kc_opcode_e'(e.cmd.opcode))) && (hdr.code == e.code) &&
          (hdr.cookie == e.cmd.cookie) && (hdr.epoch == e.epoch_after) && (hdr.info == e.info) &&
          (rcpt_last == (e.tail.size() == 0)),
        $sformatf(
        "receipt of %s cookie %h: got op %h code %0d cookie %h epoch %0d, expected op %h code %0d epoch %0d",
        e.cmd.label,
        e.cmd.cookie,
        hdr.opcode,
        hdr.code,
        hdr.cookie,
        hdr.epoch,
        e.cmd.opcode,
        e.code,
        e.epoch_after
        ));
    check(em_count == 16'(e.em_count), $sformatf("em_count %0d, expected %0d", em_count, e.em_count
          ));
    if (e.observe || (e.moved_key.size() > 0)) begin
      check(!e.observe_failed, $sformatf("lookup view of %s key %h", e.cmd.label, e.cmd.key));
    end

    // writes issued for this command only
    mem_writes        = u_mem.write_count - mem_write_mark;
    stash_writes      = u_stash.write_count - stash_write_mark;
    stash_settles     = u_stash.settle_count - stash_settle_mark;
    stash_aborts      = u_stash.abort_count - stash_abort_mark;
    stash_abort_mark  = u_stash.abort_count;
    mem_write_mark    = u_mem.write_count;
    stash_write_mark  = u_stash.write_count;
    stash_settle_mark = u_stash.settle_count;
    if (!e.skip_phys) begin
      check(mem_writes == e.row_writes, $sformatf(
            "%s cookie %h: %0d row writes, expected %0d",
            e.cmd.label,
            e.cmd.cookie,
            mem_writes,
            e.row_writes
            ));
    end
    check(
        (stash_writes == e.stash_writes) && (stash_settles == (e.commit ? 1 : 0)) &&
              (stash_aborts == (e.aborted ? 1 : 0)),
        $sformatf(
        "%s cookie %h: %0d stash writes, %0d settles and %0d aborts, expected %0d, %0d and %0d",
        e.cmd.label,
        e.cmd.cookie,
        stash_writes,
        stash_settles,
        stash_aborts,
        e.stash_writes,
        e.commit ? 1 : 0,
        e.aborted ? 1 : 0
        ));
    check_engines(e);
    check(txn_open == e.open_after, $sformatf(
          "%s cookie %h: txn_open %0d", e.cmd.label, e.cmd.cookie, txn_open));

    // hit and age clear of the new location
    if (e.placed) begin
      bit clear_ok;
      clear_ok = (clear_q.size() == 1);
      if (clear_ok) begin
        clear_ok = clear_q[0].loc.valid && (clear_q[0].loc.stash == e.new_in_stash) &&
            (clear_q[0].wide == e.cmd.wide);
        if (e.new_in_stash) begin
          clear_ok = clear_ok && (clear_q[0].loc.stash_idx == STASH_IDX_W'(e.new_stash_idx));
        end else begin
          clear_ok = clear_ok && (clear_q[0].loc.bank == e.cand_bank[e.new_lane]) &&
              (clear_q[0].loc.row == e.cand_row[e.new_lane]) &&
              (clear_q[0].loc.slot == EM_SLOT_IDX_W'(e.new_slot));
        end
      end
      check(clear_ok, $sformatf(
            "%s cookie %h: hit clear of the new location", e.cmd.label, e.cmd.cookie));
    end else begin
      check(clear_q.size() == 0, $sformatf(
            "%s cookie %h: unexpected hit clear", e.cmd.label, e.cmd.cookie));
    end
    clear_q.delete();

    // candidate rows and stash against the model
    if (e.has_cands && !e.skip_phys) begin
      rows_ok = 1'b1;
      for (int c = 0; c < EM_CAND; c++) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          if (u_mem.slots[e.cand_bank[c]][e.cand_row[c]][s] != e.rows_after[c][s]) begin
            rows_ok = 1'b0;
            $display("  bank %0d row %0d slot %0d: %h, expected %h", e.cand_bank[c], e.cand_row[c],
                     s, u_mem.slots[e.cand_bank[c]][e.cand_row[c]][s], e.rows_after[c][s]);
          end
        end
      end
      check(rows_ok, $sformatf(
            "%s cookie %h key %h: candidate rows", e.cmd.label, e.cmd.cookie, e.cmd.key));
    end
    stash_ok = 1'b1;
    for (int i = 0; i < STASH_N; i++) begin
      if (!tb_stash_same(u_stash.entries[i], e.stash_after[i])) begin
        stash_ok = 1'b0;
        $display("  stash %0d: %h, expected %h", i, u_stash.entries[i], e.stash_after[i]);
      end
    end
    check(stash_ok, $sformatf("%s cookie %h: stash", e.cmd.label, e.cmd.cookie));
  endfunction


  // the model replays the rows the engine has finished
  function automatic void rh_catch_up(int cursor, bit active);
    int rows;
    rows = 0;
    while (model.rh_active && !model.rh_paused && (active ? (model.rh_cursor != cursor) : 1'b1) &&
           (rows <= EM_ROWS)) begin
      if (!model.rehash_row()) begin
        check(1'b0, $sformatf("rehash: model row %0d has no room the engine found", model.rh_cursor
              ));
        model.rh_paused = 1'b1;
      end
      rows++;
    end
    check((model.rh_active == active) && (!active || (model.rh_cursor == cursor)), $sformatf(
          "rehash: engine cursor %0d active %0d, model cursor %0d active %0d",
          cursor,
          active,
          model.rh_cursor,
          model.rh_active
          ));
  endfunction

  // unsolicited receipt at the row boundary where the rehash ends or pauses
  function automatic void check_notice(kc_rcpt_hdr_t hdr);
    int rows;
    bit ok;
    rows = 0;
    ok   = 1'b1;
    $display("rehash notice [cycle %0d]: code %0d info %0d cookie %h", cycle, hdr.code, hdr.info,
             hdr.cookie);
    $fflush();
    if (hdr.code == RC_OK) begin
      while (model.rh_active && ok && (rows <= EM_ROWS)) begin
        ok = model.rehash_row();
        rows++;
      end
      rh_notices_ok++;
      check(ok && (hdr.info == 16'(EM_ROWS)), $sformatf(
            "rehash end notice: info %0d, model rows ok %0d", hdr.info, ok));
    end else begin
      while (model.rh_active && ok && (rows <= EM_ROWS)) begin
        ok = model.rehash_row();
        rows++;
      end
      model.rh_paused = 1'b1;
      rh_notices_full++;
      check(!ok && (hdr.code == RC_TABLE_FULL) && (hdr.info == 16'(model.rh_cursor)), $sformatf(
            "rehash pause notice: code %0d info %0d, model pauses at %0d (%0d)",
            hdr.code,
            hdr.info,
            model.rh_cursor,
            !ok
            ));
    end
    check(rh_phase && (hdr.cookie == model.rh_cookie) && (hdr.epoch == model.epoch) && rcpt_last,
          $sformatf("rehash notice cookie %h epoch %0d", hdr.cookie, hdr.epoch));
    code_expected[hdr.code]++;
  endfunction

  function automatic logic [31:0] key_crc(tb_key_t k);
    if (!crc_cache.exists(k)) crc_cache[k] = tb_crc32c(k[EM_KEY_WIDE_W-1:0], k[EM_KEY_WIDE_W]);
    return crc_cache[k];
  endfunction

  // every live key, at every epoch in flight, by the lookup's own cursor rule
  function automatic void rehash_watch();
    bit par_seen[2];
    int stash_hits[tb_key_t];
    tb_value_t stash_value[tb_key_t];
    tb_key_t skip;
    bit skip_valid;
    par_seen[0] = 1'b0;
    par_seen[1] = 1'b0;
    for (int i = 0; i < HISTORY; i++) par_seen[epoch_hist[i][0]] = 1'b1;
    skip_valid = (exp_q.size() > 0) && exp_q[0].has_cands;
    if (mix_seeds != {seed_a, seed_b, rehash_seed}) begin
      mix_cache.delete();
      mix_seeds = {seed_a, seed_b, rehash_seed};
    end
    if ((cycle % 20000) == 0) begin
      $display("rehash watch: cycle %0d cursor %0d active %0d way %0d", cycle, rehash_cursor,
               rehash_active, rehash_way);
      $fflush();
    end
    if (skip_valid) skip = {exp_q[0].cmd.wide, exp_q[0].cmd.key};
    for (int p = 0; p < 2; p++) begin
      if (!par_seen[p]) continue;
      stash_hits.delete();
      stash_value.delete();
      for (int i = 0; i < STASH_N; i++) begin
        kc_stash_entry_t x;
        x = u_stash.entries[i];
        if (tb_visible(x.state, x.tag, 1'(p))) begin
          if (!stash_hits.exists({x.wide, x.key})) stash_hits[{x.wide, x.key}] = 0;
          stash_hits[{x.wide, x.key}]++;
          stash_value[{x.wide, x.key}] = '{result: x.result, is_static: x.is_static};
        end
      end
      foreach (model.live[k]) begin
        int hits;
        bit value_ok;
        bit moving;
        logic [31:0] crc;
        if (skip_valid && (k == skip)) continue;
        if (!mix_cache.exists(k)) begin
          crc = key_crc(k);
          mix_cache[k] = {tb_mix(crc ^ seed_a), tb_mix(crc ^ seed_b), tb_mix(crc ^ rehash_seed)};
        end
        hits = 0;
        value_ok = 1'b1;
        for (int way = 0; way < 2; way++) begin
          logic [31:0] mixed;
          bit gen;
          mixed = way[0] ? mix_cache[k][63:32] : mix_cache[k][95:64];
          gen   = way[0] ? gen_b : gen_a;
          if (rehash_active && (rehash_way == way[0]) && (mixed[9:0] < rehash_cursor)) begin
            mixed = mix_cache[k][31:0];
            gen   = !gen;
          end
          for (int l = 0; l < 2; l++) begin
            int b;
            int r;
            b = 4 * way + ((l == 0) ? int'(mixed[11:10]) : int'(mixed[11:10] ^ {mixed[12], 1'b1}));
            r = int'(mixed[9:0]);
            for (int t = 0; t < EM_SLOTS; t += (k[EM_KEY_WIDE_W] ? 2 : 1)) begin
              kc_em_slot_t x;
              kc_em_slot_t y;
              bit hit;
              x = u_mem.slots[b][r][t];
              hit = !u_mem.poison[b][r][t] && tb_visible(x.state, x.tag, 1'(p)) && (x.gen == gen) &&
                  (x.wide == k[EM_KEY_WIDE_W]) && !x.upper;
              if (k[EM_KEY_WIDE_W]) begin
                y = u_mem.slots[b][r][t+1];
                hit = hit && !u_mem.poison[b][r][t+1] && tb_visible(y.state, y.tag, 1'(p)) &&
                    (y.gen == gen) && y.wide && y.upper && (x.key == k[143:72]) &&
                    (y.key == k[71:0]);
              end else begin
                hit = hit && (x.key == k[71:0]);
              end
              if (hit) begin
                hits++;
                value_ok = value_ok && (x.result == model.live[k].result) &&
                    (x.is_static == model.live[k].is_static);
              end
            end
          end
        end
        if (stash_hits.exists(k)) begin
          hits += stash_hits[k];
          value_ok = value_ok && (stash_value[k] == model.live[k]);
        end
        moving = 1'b0;
        if (exp_q.size() > 0) begin
          foreach (exp_q[0].moved_key[m]) if (exp_q[0].moved_key[m] == k) moving = 1'b1;
        end
        rh_watch_checks++;
        if (!value_ok || (hits == 0) || ((hits > 1) && !moving)) begin
          if (rh_watch_ok) begin
            $display(
                "REHASH WATCH [cycle %0d] key %h parity %0d: %0d hits, value ok %0d, cursor %0d",
                cycle, k, p, hits, value_ok, rehash_cursor);
          end
          rh_watch_ok = 1'b0;
        end
      end
    end
  endfunction

  // a command whose model step runs where the engine starts it, after any rehash rows
  task automatic issue_sync(tb_cmd cmd, output tb_expect e);
    int unsigned mark;
    int unsigned waited;
    mark = yield_seen;
    foreach (cmd.beats[i]) beat_q.push_back(cmd.beats[i]);
    waited = 0;
    while (yield_seen == mark) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * WATCHDOG_CYCLES) begin
        check(1'b0, "rehash: command never started");
        finish_run();
      end
    end
    rh_catch_up(yield_cursor, yield_active);
    mem_write_mark = u_mem.write_count;
    clear_q.delete();
    e = issue(cmd, 1'b0);
    if (e.has_cands && e.old_present && model.rh_active) begin
      if (e.rh_moved) rh_moved_cmds++;
      else rh_unmoved_cmds++;
    end
  endtask

  task automatic wait_rcpt();
    int unsigned waited;
    waited = 0;
    while ((exp_q.size() > 0) || busy || (beat_q.size() > 0)) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * WATCHDOG_CYCLES) begin
        check(1'b0, "rehash: receipt missing");
        finish_run();
      end
    end
  endtask

  // monitors
  always @(posedge clk) begin
    cycle++;
    for (int i = HISTORY - 1; i > 0; i--) epoch_hist[i] = epoch_hist[i-1];
    epoch_hist[0] = epoch;
    if (rst_n) begin
      if (evt_command) command_events++;
      if (evt_commit) commit_events++;
      if (evt_abort) abort_events++;
      for (int c = 0; c < RCODE_N; c++) begin
        if (evt_receipt_code[c]) code_events[c]++;
      end
      if (!rh_phase && (rehash_active || gen_a || gen_b)) inactive_ok = 1'b0;
      if (u_dut.yield_go) begin
        yield_seen++;
        yield_cursor = int'(rehash_cursor);
        yield_active = rehash_active;
      end
      if (clr_valid && !u_dut.rehash_idle) rh_clear_events++;
      if (rh_watch) rehash_watch();

      // receipt stream rules
      if (rcpt_valid && !rcpt_valid_prev && (rcpt_space_prev == '0)) begin
        stream_ok = 1'b0;
        $display("STREAM [cycle %0d] receipt started with no room", cycle);
      end
      if (rcpt_valid_prev && !rcpt_ready_prev && (!rcpt_valid || (rcpt_data != rcpt_data_prev))) begin
        stream_ok = 1'b0;
        $display("STREAM [cycle %0d] receipt dropped or changed while stalled", cycle);
      end
      rcpt_valid_prev = rcpt_valid;
      rcpt_ready_prev = rcpt_ready;
      rcpt_data_prev  = rcpt_data;
      rcpt_space_prev = rcpt_space;
      if (clr_valid && u_dut.rehash_idle) clear_q.push_back('{loc: clr_loc, wide: clr_wide});
      if ((exp_q.size() > 0) && exp_q[0].observe && exp_q[0].has_cands) observe(exp_q[0]);
      if ((exp_q.size() > 0) && (exp_q[0].moved_key.size() > 0)) observe_moved(exp_q[0]);
      if (rcpt_valid && rcpt_ready && (tail_q.size() > 0)) begin
        logic [AXIS_DATA_W-1:0] want;
        want = tail_q.pop_front();
        tail_beats++;
        check((rcpt_data == want) && (rcpt_last == (tail_q.size() == 0)), $sformatf(
              "receipt beat %h last %0d, expected %h last %0d",
              rcpt_data,
              rcpt_last,
              want,
              tail_q.size() == 0
              ));
      end else if (rcpt_valid && rcpt_ready) begin
        kc_rcpt_hdr_t hdr;
        hdr = kc_rcpt_hdr_t'(rcpt_data);
        if ((hdr.opcode == OP_REHASH) && ((exp_q.size() == 0) || (exp_q[0].cmd.opcode != OP_REHASH) ||
                                          (exp_q[0].cmd.cookie != hdr.cookie))) begin
          check_notice(hdr);
        end else begin
          check_receipt();
        end
      end
    end
  end

  // lookups of the watched entry, read from the table memory and presented to the bit store six cycles later.
  // Inputs are driven and events sampled at the falling edge, where every value of the cycle has settled.
  always @(negedge clk) begin
    int found;
    lkp_res_s13  = '0;
    lkp_wide_s13 = 1'b0;
    if (watch_pipe[LookupToHit-1] >= 0) begin
      lkp_res_s13.hit       = 1'b1;
      lkp_res_s13.loc.valid = 1'b1;
      lkp_res_s13.loc.bank  = watch_bank;
      lkp_res_s13.loc.row   = watch_row;
      lkp_res_s13.loc.slot  = EM_SLOT_IDX_W'(watch_pipe[LookupToHit-1]);
      watch_hits.push_back(cycle);
    end
    for (int p = LookupToHit - 1; p > 0; p--) watch_pipe[p] = watch_pipe[p-1];
    watch_pipe[0] = -1;
    if (watch_on) begin
      found = -1;
      for (int s = 0; s < EM_SLOTS; s++) begin
        kc_em_slot_t x;
        x = u_mem.slots[watch_bank][watch_row][s];
        if ((x.state == ST_VALID) && !x.wide && (x.key == watch_key)) found = s;
      end
      if (found < 0) watch_misses++;
      else if (watch_old_only && (found != watch_from)) watch_on = 1'b0;
      else watch_pipe[0] = found;
    end
    if (watch_armed) begin
      if (hit_drop) watch_drops++;
      if (clr_valid) watch_clears.push_back(cycle);
      if (mnt_wdone[watch_bank]) watch_writes.push_back(cycle);
      if (move_valid && move_ready && (move_guard != '0) &&
          ({move_src.bank, move_src.row} == {watch_bank, watch_row})) begin
        watch_handovers.push_back(cycle);
      end
    end
  end

  // stimulus helpers
  function automatic logic [15:0] next_cookie();
    cookie++;
    return cookie;
  endfunction

  function automatic tb_expect issue(tb_cmd cmd, bit push = 1'b1);
    tb_expect e;
    e = model.run(cmd);
    if (push) foreach (cmd.beats[i]) beat_q.push_back(cmd.beats[i]);
    exp_q.push_back(e);
    issued++;
    code_expected[e.code]++;
    if (e.commit) commits_expected++;
    if (e.aborted) aborts_expected++;
    if (e.commit && e.in_txn) seen_txn_commit++;
    if (e.aborted && (e.code == RC_OK)) seen_txn_abort++;
    if (e.aborted && (e.code == RC_ABORTED)) seen_aon_aborted++;
    if (e.rewrite && !e.old_in_stash) seen_rewrite++;
    if (e.rewrite && e.old_in_stash) seen_stash_rewrite++;
    if (e.clear_pending) seen_clear_pending++;
    if (e.readd && e.placed) seen_readd++;
    if (e.in_txn && (e.code == RC_TXN_TOO_LARGE)) seen_txn_too_large++;
    if (e.in_txn && e.chain && e.placed) seen_txn_chain++;

    // scenario tallies
    if (cmd.malformed) seen_bad[cmd.label] = 1'b1;
    if (e.commit && e.placed && e.new_in_stash) seen_stash_add++;
    if (e.commit && e.placed && !e.new_in_stash && cmd.wide) seen_wide_add++;
    if (e.commit && e.placed && !e.new_in_stash && !cmd.wide) seen_narrow_add++;
    if (e.commit && e.placed && e.old_present) seen_modify++;
    if (e.commit && e.old_in_stash) seen_stash_old++;
    if (e.commit && (e.rows == 2)) seen_two_rows++;
    if (e.commit && e.placed && e.old_present && (e.rows == 1) && !e.old_in_stash &&
        !e.new_in_stash) begin
      seen_same_row++;
    end
    if (!e.commit && (e.code == RC_OK)) seen_identical++;
    if (e.commit && e.placed && !e.new_in_stash && (e.new_lane > 0)) seen_other_lane++;
    if (e.chain && !e.rolled_back && e.commit) seen_chain++;
    if (e.chain && !e.rolled_back && (e.displaced > 1)) seen_chain_moves++;
    if (e.rolled_back) seen_rollback++;
    if (e.compact && e.commit) seen_compact++;
    if (e.code == RC_CHAIN_TOO_LONG) seen_too_long++;
    return e;
  endfunction

  function automatic tb_cmd em_cmd(kc_opcode_e op, bit wide, logic [EM_KEY_WIDE_W-1:0] key,
                                   tb_value_t value);
    tb_cmd c;
    c = new();
    c.build_em(op, wide, value.is_static, value.result, key, next_cookie());
    return c;
  endfunction

  function automatic tb_value_t random_value();
    return '{result: EM_RESULT_W'(stim_rng.next()), is_static: stim_rng.chance(30)};
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic throttle(int unsigned depth);
    int unsigned waited;
    waited = 0;
    while ((issued - received) >= depth) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        check(1'b0, $sformatf(
              "no receipt for %0d cycles, %0d outstanding", waited, issued - received));
        finish_run();
      end
    end
  endtask

  task automatic wait_idle();
    int unsigned waited;
    throttle(1);
    waited = 0;
    while (busy || (beat_q.size() > 0)) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        check(1'b0, "engine stays busy");
        finish_run();
      end
    end
    wait_cycles(2);
  endtask

  task automatic run_and_wait(tb_cmd cmd, output tb_expect e);
    e = issue(cmd);
    wait_idle();
  endtask

  function automatic bit way_gen(logic [EM_BANK_IDX_W-1:0] b);
    return b[EM_BANK_IDX_W-1] ? model.gen_b : model.gen_a;
  endfunction

  // backdoor writes, only while the engine is idle
  function automatic void bd_slot(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r, int s,
                                  kc_em_slot_t value);
    kc_em_slot_t old;
    old = model.slot[b][r][s];
    if ((old.state == ST_VALID) && !old.wide && (old.gen == way_gen(b)))
      model.filler.delete({1'b0, 72'(0), old.key});
    if ((value.state == ST_VALID) && !value.wide && (value.gen == way_gen(b))) begin
      model.filler[{
        1'b0, 72'(0), value.key
      }] =
      '{result: value.result, is_static: value.is_static};
    end
    model.slot[b][r][s]  = value;
    u_mem.slots[b][r][s] = value;
  endfunction

  function automatic void bd_stash(int i, kc_stash_entry_t value);
    kc_stash_entry_t old;
    old = model.stash[i];
    if (old.state == ST_VALID) model.filler.delete({old.wide, old.key});
    if (value.state == ST_VALID) begin
      model.filler[{value.wide, value.key}] = '{result: value.result, is_static: value.is_static};
    end
    model.stash[i] = value;
    u_stash.entries[i] = value;
  endfunction

  function automatic void bd_poison(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r, int s,
                                    bit value);
    model.poison[b][r][s] = value;
    u_mem.poison[b][r][s] = value;
  endfunction

  function automatic void bd_pair(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r, int s,
                                  logic [EM_KEY_WIDE_W-1:0] key, logic gen);
    tb_value_t value;
    value = random_value();
    model.slot[b][r][s] = model.make_slot(key, 1'b1, 1'b0, value);
    model.slot[b][r][s+1] = model.make_slot(key, 1'b1, 1'b1, value);
    model.slot[b][r][s].gen = gen;
    model.slot[b][r][s+1].gen = gen;
    u_mem.slots[b][r][s] = model.slot[b][r][s];
    u_mem.slots[b][r][s+1] = model.slot[b][r][s+1];
    if (gen == way_gen(b)) model.filler[{1'b1, key}] = value;
  endfunction

  function automatic kc_em_slot_t near_slot(logic [EM_KEY_NARROW_W-1:0] key, logic gen);
    kc_em_slot_t s;
    s     = filler_slot();
    s.key = key;
    s.gen = gen;
    return s;
  endfunction

  function automatic kc_em_slot_t filler_slot();
    kc_em_slot_t s;
    s           = '0;
    s.state     = ST_VALID;
    s.result    = EM_RESULT_W'(stim_rng.next());
    s.is_static = stim_rng.chance(50);
    s.key       = {FILLER_TOP, stim_rng.next()};
    return s;
  endfunction

  function automatic kc_stash_entry_t filler_stash();
    kc_stash_entry_t e;
    e        = '0;
    e.state  = ST_VALID;
    e.result = EM_RESULT_W'(stim_rng.next());
    e.key    = {72'(0), FILLER_TOP, stim_rng.next()};
    return e;
  endfunction

  function automatic void fill_row(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r, int level);
    int used;
    used = 0;
    for (int s = 0; s < EM_SLOTS; s++) used += int'(model.slot[b][r][s].state != ST_EMPTY);
    while (used < level) begin
      int s;
      s = int'(stim_rng.below(EM_SLOTS));
      if (model.slot[b][r][s].state == ST_EMPTY) begin
        kc_em_slot_t f;
        f = filler_slot();
        f.gen = way_gen(b);
        bd_slot(b, r, s, f);
        used++;
      end
    end
  endfunction

  function automatic logic [EM_KEY_WIDE_W-1:0] fresh_key(bit wide);
    logic [EM_KEY_WIDE_W-1:0] k;
    do begin
      k = stim_rng.key(wide);
    end while ((!wide && (k[71:64] == FILLER_TOP)) || model.live.exists(
        {wide, k}
    ));
    return k;
  endfunction

  // malformed commands; inside a transaction COMMIT and ABORT are not malformed
  function automatic tb_cmd bad_cmd(int kind, bit in_txn = 1'b0);
    tb_cmd c;
    logic [7:0] op;
    bit wide;
    int key_beats;
    int n;
    c           = new();
    c.malformed = 1'b1;
    c.cookie    = next_cookie();
    c.flags     = 8'(stim_rng.next());
    c.arg       = 32'(stim_rng.next());
    wide        = c.flags[FLAG_EM_WIDE];
    key_beats   = wide ? 3 : 2;
    op          = stim_rng.chance(50) ? OP_EM_INSERT : OP_EM_DELETE;
    case (kind)
      0: begin
        c.label = "nop";
        op = OP_NOP;
        n = 0;
      end
      1: begin
        kc_opcode_e later[11] = '{
            OP_BEGIN,
            OP_COMMIT,
            OP_ABORT,
            OP_LPM_INSERT,
            OP_LPM_DELETE,
            OP_ACL_INSERT,
            OP_ACL_DELETE,
            OP_ACL_GROUP,
            OP_SET_SPLIT,
            OP_AUDIT,
            OP_AGED
        };
        c.label = "unsupported opcode";
        op = later[stim_rng.below(11)];
        n = int'(stim_rng.below(5));
        // a BEGIN of one beat would open a transaction
        if ((op == OP_BEGIN) && (n == 0)) n = 1;
        if (in_txn && ((op == OP_COMMIT) || (op == OP_ABORT))) op = OP_AUDIT;
        // with the scripted engines on, the right beat count would make a good command
        if (model.lpm_present && (int'(kc_upd_cmd_beats(kc_opcode_e'(op), c.flags[0])) == n + 1))
          n++;
      end
      2: begin
        c.label = "unknown opcode";
        do
        op = 8'(stim_rng.next());
        while ((op == OP_EM_INSERT) || (op == OP_EM_DELETE) || (op == OP_REHASH) ||
               ((op >= OP_BEGIN) && (op <= OP_ABORT)));
        n = int'(stim_rng.below(4));
      end
      3: begin
        c.label = "header with last";
        n = 0;
      end
      4: begin
        c.label = "early last";
        n = 1 + int'(stim_rng.below(key_beats - 1));
      end
      5: begin
        c.label = "missing last";
        n = key_beats + 1 + int'(stim_rng.below(4));
      end
      default: begin
        c.label = "nonzero padding";
        n = key_beats;
      end
    endcase
    c.opcode = op;
    c.beats.push_back({(n == 0), op, c.flags, c.cookie, c.arg});
    for (int i = 1; i <= n; i++) begin
      logic [AXIS_DATA_W-1:0] data;
      data = stim_rng.next();
      // junk after a missing last sometimes looks like a command header
      if ((kind == 5) && (i > key_beats) && stim_rng.chance(50)) begin
        data = {OP_EM_INSERT, 8'h00, 16'(stim_rng.next()), 32'(stim_rng.next())};
      end
      if ((kind == 6) && (i == key_beats)) begin
        if (wide) data[15:0] = 16'(stim_rng.next());
        else data[7:0] = 8'(stim_rng.next());
        if (wide) data[AXIS_DATA_W-1:16] = 48'h1 << stim_rng.below(48);
        else data[AXIS_DATA_W-1:8] = 56'h1 << stim_rng.below(56);
      end
      c.beats.push_back({(i == n), data});
    end
    return c;
  endfunction

  // phases
  task automatic phase_reset();
    tb_cmd    c;
    tb_expect e;
    int       hold;
    rst_n        = 1'b0;
    init_done    = 1'b0;
    cuckoo_bound = 7'(model.bound);
    seed_we      = '0;
    seed_wdata   = '0;
    wait_cycles(4);
    rst_n = 1'b1;

    // a command waiting during the init sweep is not taken before init is done
    c = bad_cmd(0);
    e = issue(c);
    hold = 0;
    for (int i = 0; i < 60; i++) begin
      @(posedge clk);
      if (cmd_ready) hold++;
    end
    check((hold == 0) && (beat_q.size() == 1), "no command beat taken before init done");
    check(
        (seed_a == EM_SEED_A_RESET) && (seed_b == EM_SEED_B_RESET) && (epoch == '0) &&
          (em_count == '0) && !busy && !txn_open,
        "reset values");
    init_done = 1'b1;
    wait_idle();
  endtask

  task automatic write_seed(logic [1:0] we, logic [SEED_W-1:0] value);
    @(posedge clk);
    seed_we    <= we;
    seed_wdata <= value;
    @(posedge clk);
    seed_we <= '0;
    wait_cycles(2);
  endtask

  task automatic phase_seeds();
    logic [SEED_W-1:0] value;
    logic [EM_KEY_WIDE_W-1:0] key;
    tb_expect e;

    // applied while idle with an empty table
    value = SEED_W'(stim_rng.next());
    write_seed(2'b01, value);
    check((seed_a == value) && (seed_b == EM_SEED_B_RESET), "seed a written while empty");
    model.seed_a = value;
    value = SEED_W'(stim_rng.next());
    write_seed(2'b10, value);
    check((seed_b == value) && (seed_a == model.seed_a), "seed b written while empty");
    model.seed_b = value;

    // ignored while a command runs
    key = fresh_key(1'b0);
    e = issue(em_cmd(OP_EM_INSERT, 1'b0, key, random_value()));
    while (!busy) @(posedge clk);
    write_seed(2'b11, SEED_W'(stim_rng.next()));
    check((seed_a == model.seed_a) && (seed_b == model.seed_b), "seed write ignored while busy");
    wait_idle();

    // ignored while the table holds entries
    check(em_count == 16'd1, "one entry after the first insert");
    write_seed(2'b11, SEED_W'(stim_rng.next()));
    check((seed_a == model.seed_a) && (seed_b == model.seed_b),
          "seed write ignored with entries present");
    e = issue(em_cmd(OP_EM_DELETE, 1'b0, key, '0));
    wait_idle();

    // empty again, so both seeds take a new value
    value = SEED_W'(stim_rng.next());
    write_seed(2'b11, value);
    check((seed_a == value) && (seed_b == value), "both seeds written while empty");
    model.seed_a = value;
    model.seed_b = value ^ 32'h5bd1_e995;
    write_seed(2'b10, model.seed_b);
    check((seed_a == model.seed_a) && (seed_b == model.seed_b), "seed b written again");
  endtask

  // pool keys with partly filled candidate rows, so placement choices and overflow happen
  task automatic phase_prefill();
    int levels[10] = '{0, 0, 0, 0, 1, 1, 2, 2, 3, 4};
    for (int i = 0; i < POOL_NARROW + POOL_WIDE; i++) begin
      logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
      logic [EM_ROW_W-1:0] row[EM_CAND];
      bit wide;
      wide = (i >= POOL_NARROW);
      pool_key.push_back(fresh_key(wide));
      pool_wide.push_back(wide);
      model.cands(pool_key[i], wide, bank, row);
      for (int c = 0; c < EM_CAND; c++) fill_row(bank[c], row[c], levels[stim_rng.below(10)]);
    end
  endtask

  task automatic phase_random(int ops);
    for (int n = 0; n < ops; n++) begin
      int unsigned choice;
      int unsigned pick;
      tb_key_t k;
      tb_value_t value;
      tb_expect e;
      choice = stim_rng.below(100);
      pick = stim_rng.below(pool_key.size());
      k = {pool_wide[pick], pool_key[pick]};
      if (choice < 45) begin
        value = random_value();
        if (model.live.exists(k) && stim_rng.chance(20)) value = model.live[k];
        e = issue(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], value));
      end else if (choice < 75) begin
        e = issue(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], random_value()));
      end else if (choice < 80) begin
        bit wide;
        wide = stim_rng.chance(50);
        e = issue(em_cmd(OP_EM_DELETE, wide, fresh_key(wide), '0));
      end else if (choice < 90) begin
        e = issue(bad_cmd(int'(stim_rng.below(7))));
      end else begin
        bit wide;
        wide = stim_rng.chance(50);
        e = issue(em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value()));
      end
      throttle(2);
    end
    wait_idle();
  endtask

  // whole table and stash against the model, then decoded into logical entries
  task automatic full_check(string when);
    tb_value_t decoded[tb_key_t];
    bit phys_ok;
    bit logic_ok;
    int mismatches;
    int entries;
    wait_idle();
    phys_ok    = 1'b1;
    logic_ok   = 1'b1;
    mismatches = 0;
    entries    = 0;
    foreach (u_mem.slots[b, r, s]) begin
      if ((u_mem.slots[b][r][s] != model.slot[b][r][s]) ||
          (u_mem.poison[b][r][s] != model.poison[b][r][s])) begin
        phys_ok = 1'b0;
        if (mismatches++ < 8) begin
          $display("  bank %0d row %0d slot %0d: %h, expected %h", b, r, s, u_mem.slots[b][r][s],
                   model.slot[b][r][s]);
        end
      end
    end
    foreach (u_stash.entries[i]) begin
      if (!tb_stash_same(u_stash.entries[i], model.stash[i])) phys_ok = 1'b0;
    end
    check(phys_ok, $sformatf("%s: table memory and stash", when));

    for (int b = 0; b < EM_BANKS; b++) begin
      for (int r = 0; r < EM_ROWS; r++) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          kc_em_slot_t x;
          x = u_mem.slots[b][r][s];
          // at a row boundary of a rehash every entry of its way is in exactly one generation
          if ((x.state == ST_EMPTY) || ((x.gen != way_gen(
                  3'(b)
              )) && !(model.rh_active && (model.rh_way == (b >= EM_BANKS_PER_WAY)))))
            continue;
          if (x.state != ST_VALID) begin
            logic_ok = 1'b0;
            $display("  pending state left at bank %0d row %0d slot %0d", b, r, s);
          end else if (!x.wide) begin
            decoded[{1'b0, 72'(0), x.key}] = '{result: x.result, is_static: x.is_static};
            entries++;
          end else if (!x.upper) begin
            kc_em_slot_t y;
            y = u_mem.slots[b][r][s|1];
            if (((s % 2) != 0) || (y.state != ST_VALID) || !y.wide || !y.upper || (y.gen != x.gen) ||
                (y.result != x.result) || (y.is_static != x.is_static)) begin
              logic_ok = 1'b0;
              $display("  broken wide pair at bank %0d row %0d slot %0d", b, r, s);
            end else begin
              decoded[{1'b1, x.key, y.key}] = '{result: x.result, is_static: x.is_static};
              entries++;
            end
          end
        end
      end
    end
    foreach (u_stash.entries[i]) begin
      kc_stash_entry_t x;
      x = u_stash.entries[i];
      if (x.state == ST_VALID) begin
        decoded[{x.wide, x.key}] = '{result: x.result, is_static: x.is_static};
        entries++;
      end else if (x.state != ST_EMPTY) begin
        logic_ok = 1'b0;
        $display("  pending state left in stash entry %0d", i);
      end
    end
    if (entries != decoded.size()) begin
      logic_ok = 1'b0;
      $display("  %0d entries hold %0d keys", entries, decoded.size());
    end
    if (decoded.size() != (model.live.size() + model.filler.size())) begin
      logic_ok = 1'b0;
      $display("  %0d entries decoded, expected %0d live and %0d filler", decoded.size(),
               model.live.size(), model.filler.size());
    end
    foreach (model.live[k]) begin
      if (!decoded.exists(k) || (decoded[k] != model.live[k])) begin
        logic_ok = 1'b0;
        $display("  live key %h missing or wrong", k);
      end
    end
    foreach (model.filler[k]) begin
      if (!decoded.exists(k) || (decoded[k] != model.filler[k])) begin
        logic_ok = 1'b0;
        $display("  filler key %h missing or wrong", k);
      end
    end
    check(logic_ok, $sformatf("%s: logical table (%0d live entries)", when, model.live.size()));
    check(em_count == 16'(model.em_count), $sformatf("%s: em_count", when));
    check(epoch == model.epoch, $sformatf("%s: epoch %0d, expected %0d", when, epoch, model.epoch));
    check(
        (seed_a == model.seed_a) && (seed_b == model.seed_b) && (gen_a == model.gen_a) &&
              (gen_b == model.gen_b) && (rehash_active == model.rh_active),
        $sformatf("%s: seeds, generations and rehash state", when));
  endtask

  task automatic phase_malformed();
    tb_expect e;
    for (int kind = 0; kind < 7; kind++) begin
      for (int rep = 0; rep < 4; rep++) begin
        bit wide;
        e = issue(bad_cmd(kind));
        wide = stim_rng.chance(50);
        e = issue(em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value()));
        throttle(2);
      end
    end
    wait_idle();
  endtask

  task automatic set_bound(int bound);
    model.bound  = bound;
    cuckoo_bound = 7'(bound);
    wait_cycles(1);
  endtask

  // a full row of fillers of the way's generation, each pair wide or two narrow ones
  function automatic void fill_row_mixed(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r);
    for (int p = 0; p < EM_SLOTS; p += 2) begin
      if ((model.slot[b][r][p].state != ST_EMPTY) || (model.slot[b][r][p+1].state != ST_EMPTY)) begin
        for (int s = p; s < p + 2; s++) begin
          if (model.slot[b][r][s].state == ST_EMPTY) bd_slot(b, r, s, gen_filler(b));
        end
      end else if (stim_rng.chance(50)) begin
        logic [EM_KEY_WIDE_W-1:0] k;
        k = stim_rng.key(1'b1);
        k[143:136] = FILLER_TOP;
        bd_pair(b, r, p, k, way_gen(b));
      end else begin
        bd_slot(b, r, p, gen_filler(b));
        bd_slot(b, r, p + 1, gen_filler(b));
      end
    end
  endfunction

  function automatic kc_em_slot_t gen_filler(logic [EM_BANK_IDX_W-1:0] b);
    kc_em_slot_t f;
    f = filler_slot();
    f.gen = way_gen(b);
    return f;
  endfunction

  // every entry of a row, with its key
  function automatic void row_keys(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r,
                                   ref tb_key_t keys[$]);
    for (int s = 0; s < EM_SLOTS; s++) begin
      kc_em_slot_t x;
      x = model.slot[b][r][s];
      if (x.state != ST_VALID) continue;
      if (!x.wide) keys.push_back({1'b0, 72'(0), x.key});
      else if (!x.upper) keys.push_back({1'b1, x.key, model.slot[b][r][s+1].key});
    end
  endfunction

  // the model's answer to a command, worked out on a copy so that the model itself is left as it was
  function automatic tb_expect model_probe(tb_cmd cmd);
    tb_model copy;
    copy = new model;
    return copy.run(cmd);
  endfunction

  function automatic bit is_cand(tb_key_t k, int b, int r);
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    model.cands(k[EM_KEY_WIDE_W-1:0], k[EM_KEY_WIDE_W], bank, row);
    for (int c = 0; c < EM_CAND; c++) begin
      if ((int'(bank[c]) == b) && (int'(row[c]) == r)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A chain that the model rolls back at the bound, whose word of the given move reads uncorrectable when the
  // rollback reads it. The poison goes on just after the move has written the word, or with late set just after
  // the rollback step above it has written its row, where the rollback read is the only read that sees it.
  task automatic rollback_poison_case(int bound, int move, bit entry_wide, bit late,
                                      output bit found);
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    kc_em_slot_t rows_before[CUCKOO_BOUND_MAX][EM_SLOTS];
    tb_cmd cmd;
    tb_expect e;
    tb_expect e_delete;
    tb_key_t entry;
    kc_stash_entry_t new_entry;
    string what;
    int b;
    int r;
    int stash_free;
    int target;
    int unsigned mark;
    int unsigned waited;
    bit word_ok;
    bit rows_ok;
    bit poison_ok;

    what = $sformatf(
        "rollback poison, bound %0d move %0d, %0s entry, %0s poison",
        bound,
        move,
        entry_wide ? "wide" : "narrow",
        late ? "late" : "early"
    );
    wait_idle();
    set_bound(bound);

    // new keys until the model rolls one back at the bound with an entry of the wanted width in the word
    found = 1'b0;
    for (int tries = 0; (tries < 24) && !found; tries++) begin
      bit wide;
      wide = (move == 1) ? entry_wide : stim_rng.chance(50);
      cmd  = em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value());
      model.cands(cmd.key, wide, bank, row);
      for (int c = 0; c < EM_CAND; c++) fill_row_mixed(bank[c], row[c]);

      // a mover that finds room gets its buckets filled, so the next probe walks one move further
      for (int step = 0; step <= bound + 2; step++) begin
        tb_key_t last;
        e = model_probe(cmd);
        if (!e.chain || e.rolled_back) break;
        last = e.chain_mover[e.chain_mover.size()-1];
        model.cands(last[EM_KEY_WIDE_W-1:0], last[EM_KEY_WIDE_W], bank, row);
        for (int c = 0; c < EM_CAND; c++) fill_row_mixed(bank[c], row[c]);
      end
      if (!e.chain || !e.rolled_back || (e.displaced != bound) || !e.new_in_stash) continue;
      entry = e.chain_mover[move-1];
      if (entry[EM_KEY_WIDE_W] != entry_wide) continue;
      b = e.chain_bank[move-1];
      r = e.chain_row[move-1];
      found = 1'b1;

      // an early poison must stay out of the bucket reads of later movers, because the model's walk does not
      // see it
      if (!late) begin
        for (int j = move + 1; j <= bound; j++) begin
          if (is_cand(e.chain_mover[j], b, r)) found = 1'b0;
        end
      end
    end
    check(found, $sformatf("%s: chain found", what));
    if (!found) begin
      set_bound(CUCKOO_BOUND_MAX);
      return;
    end

    // rows of the moves and the lowest free overflow entry, before the command
    for (int j = 0; j < bound; j++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        rows_before[j][s] = model.slot[e.chain_bank[j]][e.chain_row[j]][s];
      end
    end
    stash_free = -1;
    for (int i = STASH_OVERFLOW_N - 1; i >= 0; i--) begin
      if (model.stash[i].state == ST_EMPTY) stash_free = i;
    end

    mark = u_mem.write_count;
    e = issue(cmd);
    // a lookup misses the entry while its only word reads uncorrectable
    for (int i = e.moved_key.size() - 1; i >= 0; i--) begin
      if (e.moved_key[i] == entry) begin
        e.moved_key.delete(i);
        e.moved_value.delete(i);
      end
    end

    // moves write first, then the rollback writes from the last move down
    target = late ? (2 * bound - move) : move;
    waited = 0;
    while ((u_mem.write_count - mark) < target) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        check(1'b0, $sformatf(
              "%s: %0d row writes, waiting for %0d", what, u_mem.write_count - mark, target));
        finish_run();
      end
    end
    word_ok = (u_mem.write_count - mark) == target;
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (e.chain_mask[move-1][s]) begin
        kc_em_slot_t x;
        x = u_mem.slots[b][r][s];
        word_ok = word_ok && (x.state != ST_EMPTY) && (x.wide == entry_wide) &&
            (x.upper == (entry_wide && (s % 2 == 1))) &&
            (x.key == ((entry_wide && (s % 2 == 0)) ? entry[143:72] : entry[71:0])) &&
            !u_mem.poison[b][r][s];
        u_mem.poison[b][r][s] = 1'b1;
      end
    end
    wait_idle();
    check(word_ok, $sformatf("%s: the move's word holds its entry when poisoned", what));
    check(
        e.rolled_back && (e.displaced == bound) && (e.code == RC_OK) && e.new_in_stash &&
              (e.new_stash_idx == stash_free),
        $sformatf("%s: model rolls back into stash entry %0d", what, stash_free));

    // every slot of every row the chain wrote is as before, and the rollback has rewritten the poisoned word
    rows_ok = 1'b1;
    for (int j = 0; j < bound; j++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        if (u_mem.slots[e.chain_bank[j]][e.chain_row[j]][s] != rows_before[j][s]) begin
          rows_ok = 1'b0;
          $display("  move %0d bank %0d row %0d slot %0d: %h, expected %h", j + 1, e.chain_bank[j],
                   e.chain_row[j], s, u_mem.slots[e.chain_bank[j]][e.chain_row[j]][s],
                   rows_before[j][s]);
        end
      end
    end
    check(rows_ok, $sformatf("%s: rows of the chain as before the command", what));
    poison_ok = 1'b1;
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (e.chain_mask[move-1][s] && u_mem.poison[b][r][s]) poison_ok = 1'b0;
    end
    check(poison_ok, $sformatf("%s: no poisoned slot left", what));
    new_entry =
        model.make_stash(cmd.key, cmd.wide, '{result: cmd.result, is_static: cmd.is_static});
    check(tb_stash_same(u_stash.entries[stash_free], new_entry), $sformatf(
          "%s: new key in stash entry %0d", what, stash_free));
    full_check(what);

    run_and_wait(em_cmd(OP_EM_DELETE, cmd.wide, cmd.key, '0), e_delete);
    check(e_delete.code == RC_OK, $sformatf("%s: new key deleted again", what));
    set_bound(CUCKOO_BOUND_MAX);
  endtask

  // chains that succeed, chains that reach the bound, and the stash behind them
  task automatic phase_chain();
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    logic [EM_KEY_WIDE_W-1:0] key;
    tb_expect e;
    int ok_chains;

    wait_idle();
    ok_chains = 0;
    for (int n = 0; n < 40; n++) begin
      bit wide;
      wide = n[0];
      key  = fresh_key(wide);
      model.cands(key, wide, bank, row);
      for (int c = 0; c < EM_CAND; c++) fill_row_mixed(bank[c], row[c]);
      run_and_wait(em_cmd(OP_EM_INSERT, wide, key, random_value()), e);
      check(e.code == RC_OK, "forced chain: insert done");
      if (e.chain && !e.rolled_back) ok_chains++;
    end
    check(ok_chains >= 20, $sformatf("forced chains: %0d ended in a bucket", ok_chains));
    full_check("after forced chains");

    // bound 1 with the rows of every first victim full: rollback, then the stash
    for (int n = 0; n < 12; n++) begin
      bit wide;
      tb_key_t victims[$];
      wide = n[0];
      set_bound(((n >= 8) && (n < 11)) ? 2 : 1);
      key = fresh_key(wide);
      model.cands(key, wide, bank, row);
      for (int c = 0; c < EM_CAND; c++) fill_row_mixed(bank[c], row[c]);
      for (int c = 0; c < EM_CAND; c++) row_keys(bank[c], row[c], victims);
      foreach (victims[v]) begin
        logic [EM_BANK_IDX_W-1:0] vb[EM_CAND];
        logic [EM_ROW_W-1:0] vr[EM_CAND];
        model.cands(victims[v][EM_KEY_WIDE_W-1:0], victims[v][EM_KEY_WIDE_W], vb, vr);
        for (int c = 0; c < EM_CAND; c++) fill_row_mixed(vb[c], vr[c]);
      end
      if (n == 11) begin
        for (int i = 0; i < STASH_OVERFLOW_N; i++) begin
          if (model.stash[i].state == ST_EMPTY) bd_stash(i, filler_stash());
        end
      end
      run_and_wait(em_cmd(OP_EM_INSERT, wide, key, random_value()), e);
      if (n == 11) begin
        check((e.code == RC_CHAIN_TOO_LONG) && e.rolled_back,
              "bound reached, stash full: chain too long");
      end else if (n < 8) begin
        check((e.code == RC_OK) && e.rolled_back && e.new_in_stash,
              "bound 1 reached: rolled back into the stash");
      end else begin
        check(e.code == RC_OK, "bound 2: insert done");
      end
    end
    for (int i = 0; i < STASH_N; i++) begin
      if ((model.stash[i].state == ST_VALID) && model.filler.exists(
              {model.stash[i].wide, model.stash[i].key}
          )) begin
        bd_stash(i, '0);
      end
    end
    set_bound(CUCKOO_BOUND_MAX);
    full_check("after bound reached");
  endtask

  // rolled-back chains whose move word reads uncorrectable at the rollback, with 72-bit and 144-bit entries in it
  task automatic phase_chain_poison();
    int poisoned_rollbacks;
    poisoned_rollbacks = 0;
    for (int bound = 2; bound <= 4; bound++) begin
      for (int move = ((bound == 2) ? 1 : 2); move < bound; move++) begin
        for (int variant = 0; variant < 4; variant++) begin
          bit found;
          rollback_poison_case(bound, move, variant[0], variant[1], found);
          poisoned_rollbacks += int'(found);
        end
      end
    end
    $display("rollbacks with a poisoned move word: %0d", poisoned_rollbacks);
  endtask

  // one step of the bit store's scan port on a row: a read, or an aging step that returns the aged bits
  task automatic hit_scan(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r, bit age,
                          output logic [EM_SLOTS*HitBitsW-1:0] bits);
    int waited;
    @(negedge clk);
    hit_scan_req  = 1'b1;
    hit_scan_age  = age;
    hit_scan_addr = {b, r};
    @(negedge clk);
    hit_scan_req = 1'b0;
    hit_scan_age = 1'b0;
    waited = 0;
    while (!hit_scan_rvalid && (waited < 4)) begin
      @(negedge clk);
      waited++;
    end
    check(hit_scan_rvalid === 1'b1, "hit-bit scan step answered");
    bits = hit_scan_rdata;
  endtask

  function automatic string hit_row_text(logic [EM_SLOTS*HitBitsW-1:0] bits);
    string text;
    text = "";
    for (int s = EM_SLOTS - 1; s >= 0; s--)
    text = {text, $sformatf(" %03b", bits[s*HitBitsW+:HitBitsW])};
    return text;
  endfunction

  // a wide insert compacts a row whose write waits at the table port for longer than a lookup takes, while
  // lookups keep hitting the entry that the compaction moves. Every hit of that entry ends in the entry's own bits
  // or is dropped and counted, and the bits of the new key stay clear.
  task automatic compact_hold_case(int hold, bit old_only, bit layout);
    logic [EM_KEY_WIDE_W-1:0] key;
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    logic [EM_BANK_IDX_W-1:0] b;
    logic [EM_ROW_W-1:0] r;
    logic [EM_SLOTS*HitBitsW-1:0] bits;
    logic [EM_SLOTS*HitBitsW-1:0] want;
    kc_em_slot_t moved;
    tb_expect e;
    int lane;
    int kept;
    int to;
    int request;
    int waited;
    int applied;
    int dropped;
    int handover;
    bit found;

    // a wide key with one candidate row free for a compaction and three full ones
    wait_idle();
    found = 1'b0;
    for (int tries = 0; (tries < 1000) && !found; tries++) begin
      key  = fresh_key(1'b1);
      lane = int'(stim_rng.below(EM_CAND));
      model.cands(key, 1'b1, bank, row);
      found = 1'b1;
      for (int s = 0; s < EM_SLOTS; s++) found = found && model.is_free(bank[lane], row[lane], s);
    end
    check(found, "compaction under a held write: an empty candidate row");
    if (!found) return;
    b = bank[lane];
    r = row[lane];
    for (int c = 0; c < EM_CAND; c++) if (c != lane) fill_row_mixed(bank[c], row[c]);
    kept = layout ? 1 : 0;
    watch_from = layout ? 3 : 2;
    to = layout ? 0 : 1;
    moved = gen_filler(b);
    bd_slot(b, r, kept, gen_filler(b));
    bd_slot(b, r, watch_from, moved);

    // four aging steps leave every slot of the row at age 3 with no hit, whatever it held
    for (int n = 0; n < 4; n++) hit_scan(b, r, 1'b1, bits);
    hit_scan(b, r, 1'b0, bits);
    check(bits == {EM_SLOTS{3'b110}}, $sformatf("aged row bits%s", hit_row_text(bits)));

    // the watched lookups start once the row write waits at the port
    watch_bank = b;
    watch_row = r;
    watch_key = moved.key;
    watch_old_only = old_only;
    watch_hits.delete();
    watch_handovers.delete();
    watch_writes.delete();
    watch_clears.delete();
    watch_drops = 0;
    watch_misses = 0;
    watch_armed = 1'b1;
    write_hold[b] = 1'b1;
    e = issue(em_cmd(OP_EM_INSERT, 1'b1, key, random_value()));
    waited = 0;
    while (!(mnt_req[b] && mnt_write[b]) && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    request  = int'(cycle);
    watch_on = 1'b1;
    wait_cycles(hold);
    write_hold[b] = 1'b0;
    waited = 0;
    while ((watch_writes.size() == 0) && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    wait_idle();
    if (!old_only) wait_cycles(60);
    watch_on = 1'b0;
    wait_cycles(LookupToHit + LOOKUP_LATENCY + 8);
    watch_armed = 1'b0;
    check(e.compact && (e.code == RC_OK) && e.commit, "compaction under a held write: insert done");
    // the second write of the row is the commit's settle
    check((watch_writes.size() > 0) && (int'(watch_writes[0]) > request + LOOKUP_LATENCY),
          $sformatf(
          "row write held past the lookup latency: request cycle %0d, %0d writes",
          request,
          watch_writes.size()
          ));
    check(
        (watch_handovers.size() == 1) && (watch_writes.size() > 0) &&
              (watch_handovers[0] > watch_writes[0]) &&
              ((watch_writes.size() < 2) || (watch_handovers[0] < watch_writes[1])),
        $sformatf(
        "compaction bits move after the row write is done: %0d moves, first %0d, write %0d",
        watch_handovers.size(),
        (watch_handovers.size() > 0) ? watch_handovers[0] : 0,
        (watch_writes.size() > 0) ? watch_writes[0] : 0
        ));
    check(watch_misses == 0, "watched entry found by every lookup");

    // hits inside the guard after the move or beside an engine clear are dropped, and the rest belong to the entry
    handover = (watch_handovers.size() > 0) ? int'(watch_handovers[0]) : -LOOKUP_LATENCY - 1;
    applied  = 0;
    dropped  = 0;
    foreach (watch_hits[h]) begin
      bit drop;
      drop = (int'(watch_hits[h]) > handover) && (int'(watch_hits[h]) <= handover + LOOKUP_LATENCY);
      foreach (watch_clears[c]) drop = drop || (watch_clears[c] == watch_hits[h]);
      if (drop) dropped++;
      else applied++;
    end
    check((applied > 0) && (dropped > 0), $sformatf(
          "watched hits both applied (%0d) and dropped (%0d)", applied, dropped));
    check(watch_drops == dropped, $sformatf(
          "%0d hit updates dropped, expected %0d", watch_drops, dropped));

    // the kept filler was never hit, the moved entry was, and the new key's pair is clear
    want = '0;
    want[kept*HitBitsW+:HitBitsW] = 3'b110;
    want[to*HitBitsW+:HitBitsW] = (applied > 0) ? 3'b001 : 3'b110;
    hit_scan(b, r, 1'b0, bits);
    $display(
        "compaction under a held write: hold %0d, %s, write %0d cycles after its request, move %0d cycles after the write, hits applied %0d, dropped %0d, bits%s",
        hold, old_only ? "old row only" : "both rows",
        (watch_writes.size() > 0) ? int'(watch_writes[0]) - request : -1,
        ((watch_handovers.size() > 0) && (watch_writes.size() > 0)) ? int'(watch_handovers[0]) - int'(watch_writes[0]) : -1,
        applied, dropped, hit_row_text(bits));
    check(bits == want, $sformatf(
          "hit and age bits after a compaction under a held write (hold %0d, %s):%s, expected%s",
          hold,
          old_only ? "old row only" : "both rows",
          hit_row_text(
              bits
          ),
          hit_row_text(
              want
          )
          ));
  endtask

  task automatic phase_compact_hold();
    for (int n = 0; n < 4; n++) compact_hold_case((n < 2) ? 30 : 80, n[0], n[1]);
    full_check("after compactions under held writes");
  endtask

  // random keys until the first failed insert, then the load factor
  task automatic phase_fill(int mix);
    tb_expect e;
    int used;
    int inserted;
    int stashed;
    real load;
    string name;
    name = (mix == 0) ? "72-bit" : (mix == 1) ? "144-bit" : "mixed";
    inserted = 0;
    do begin
      bit wide;
      wide = (mix == 1) || ((mix == 2) && stim_rng.chance(50));
      e = issue(em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value()));
      e.observe = 1'b0;
      if (e.code == RC_OK) inserted++;
      throttle(2);
    end while (e.code == RC_OK);
    wait_idle();
    used = 0;
    foreach (model.slot[b, r, s]) used += int'(model.slot[b][r][s].state != ST_EMPTY);
    load = real'(used) / real'(EM_BANKS * EM_ROWS * EM_SLOTS);
    stashed = 0;
    foreach (model.stash[i]) stashed += int'(model.stash[i].state != ST_EMPTY);
    $display(
        "fill %s: first failure code %0d after %0d inserts, %0d slots used, load factor %0.4f, %0d in the stash",
        name, e.code, inserted, used, load, stashed);
    check(load >= 0.90, $sformatf("fill %s: load factor %0.4f at the first failure", name, load));
    full_check("after fill");
  endtask

  // fills candidate rows and the stash to reach overflow and table full
  task automatic phase_full();
    logic [EM_KEY_WIDE_W-1:0] key_one;
    logic [EM_KEY_WIDE_W-1:0] key_two;
    logic [EM_KEY_WIDE_W-1:0] key_wide;
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    tb_expect e;
    int keep;
    int freed;
    bit pattern_ok;

    wait_idle();
    key_one = fresh_key(1'b0);
    model.cands(key_one, 1'b0, bank, row);
    for (int c = 0; c < EM_CAND; c++) fill_row(bank[c], row[c], EM_SLOTS);
    keep = -1;
    for (int i = 0; i < STASH_OVERFLOW_N; i++) begin
      if (model.stash[i].state == ST_EMPTY) keep = i;
    end
    for (int i = 0; i < STASH_OVERFLOW_N; i++) begin
      if ((model.stash[i].state == ST_EMPTY) && (i != keep)) bd_stash(i, filler_stash());
    end
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key_one, random_value()), e);
    check((keep >= 0) && (e.code == RC_OK) && e.new_in_stash && (e.new_stash_idx == keep),
          "full buckets: insert goes to the last free overflow entry");

    key_two = fresh_key(1'b0);
    model.cands(key_two, 1'b0, bank, row);
    for (int c = 0; c < EM_CAND; c++) fill_row(bank[c], row[c], EM_SLOTS);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key_two, random_value()), e);
    check(e.code == RC_TABLE_FULL, "full buckets and overflow: table full");
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key_one, random_value()), e);
    check(e.code == RC_TABLE_FULL, "modify with no free place: table full");

    // a freed overflow entry takes the new copy of a modify
    freed = -1;
    for (int i = STASH_OVERFLOW_N - 1; i >= 0; i--) begin
      if ((model.stash[i].state == ST_VALID) && model.filler.exists(
              {model.stash[i].wide, model.stash[i].key}
          )) begin
        freed = i;
      end
    end
    check(freed >= 0, "overflow entries hold fillers");
    if (freed >= 0) bd_stash(freed, '0);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key_one, random_value()), e);
    check((e.code == RC_OK) && e.old_in_stash && e.new_in_stash && (e.new_stash_idx == freed),
          "modify moves a stash entry to another stash entry");

    // the move reserve is never used for overflow
    pattern_ok = 1'b1;
    for (int i = STASH_OVERFLOW_N; i < STASH_N; i++) begin
      if (u_stash.entries[i].state != ST_EMPTY) pattern_ok = 1'b0;
    end
    check(pattern_ok, "move reserve stays empty");

    // one free slot per row and no chain, so a wide key overflows into the entry just freed
    do begin
      key_wide = fresh_key(1'b1);
      model.cands(key_wide, 1'b1, bank, row);
      pattern_ok = 1'b1;
      for (int c = 0; c < EM_CAND; c++) begin
        for (int s = 1; s < 3; s++) begin
          kc_em_slot_t x;
          x = model.slot[bank[c]][row[c]][s];
          if ((x.state != ST_EMPTY) && ((x.key[71:64] != FILLER_TOP) || x.wide)) pattern_ok = 1'b0;
        end
        for (int s = 0; s < EM_SLOTS; s += 3) begin
          kc_em_slot_t x;
          x = model.slot[bank[c]][row[c]][s];
          if ((x.state != ST_EMPTY) && x.wide) pattern_ok = 1'b0;
        end
      end
    end while (!pattern_ok);
    for (int c = 0; c < EM_CAND; c++) begin
      bd_slot(bank[c], row[c], 1, '0);
      if (model.slot[bank[c]][row[c]][2].state == ST_EMPTY)
        bd_slot(bank[c], row[c], 2, filler_slot());
      for (int s = 0; s < EM_SLOTS; s += 3) begin
        if (model.slot[bank[c]][row[c]][s].state == ST_EMPTY)
          bd_slot(bank[c], row[c], s, filler_slot());
      end
    end
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b1, key_wide, random_value()), e);
    check((e.code == RC_OK) && e.new_in_stash, "wide key without an aligned pair overflows");

    run_and_wait(em_cmd(OP_EM_DELETE, 1'b1, key_wide, '0), e);
    check((e.code == RC_OK) && e.old_in_stash, "delete of a stash entry");
    run_and_wait(em_cmd(OP_EM_DELETE, 1'b0, key_one, '0), e);
    check((e.code == RC_OK) && e.old_in_stash, "delete of a moved stash entry");

    // clear the stash fillers again
    for (int i = 0; i < STASH_N; i++) begin
      if ((model.stash[i].state == ST_VALID) && model.filler.exists(
              {model.stash[i].wide, model.stash[i].key}
          )) begin
        bd_stash(i, '0);
      end
    end
    full_check("after overflow");
  endtask


  // look-alike entries in the candidate rows must never match
  task automatic phase_near_miss();
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    logic [EM_KEY_WIDE_W-1:0] key;
    tb_expect e;
    bit room;
    int tries;
    int spare;

    for (int round = 0; round < 8; round++) begin
      bit wide;
      wide = round[0];
      wait_idle();
      tries = 0;
      do begin
        key = fresh_key(wide);
        model.cands(key, wide, bank, row);
        room = 1'b1;
        for (int c = 0; c < EM_CAND; c++) begin
          for (int t = 0; t < EM_SLOTS; t++) begin
            if (model.slot[bank[c]][row[c]][t].state != ST_EMPTY) room = 1'b0;
          end
        end
        tries++;
      end while (!room && (tries < 100000));
      check(room, "near miss: candidate rows found empty");
      if (!room) return;

      spare = -1;
      for (int i = 0; i < STASH_OVERFLOW_N; i++) begin
        if (model.stash[i].state == ST_EMPTY) spare = i;
      end
      if (wide) begin
        bd_pair(bank[0], row[0], 0, key ^ (144'h1 << stim_rng.below(72)), 1'b0);
        bd_pair(bank[1], row[1], 0, key ^ (144'h1 << (72 + stim_rng.below(72))), 1'b0);
        bd_slot(bank[2], row[2], 0, near_slot(key[143:72], 1'b0));
        bd_slot(bank[2], row[2], 1, near_slot(key[71:0], 1'b0));
        bd_pair(bank[3], row[3], 0, key, 1'b1);
      end else begin
        bd_pair(bank[0], row[0], 0, {72'(stim_rng.next()), key[71:0]}, 1'b0);
        bd_slot(bank[1], row[1], 0, near_slot(key[71:0] ^ (72'h1 << stim_rng.below(72)), 1'b0));
        bd_slot(bank[2], row[2], 0, near_slot(key[71:0], 1'b1));
        bd_pair(bank[3], row[3], 0, {key[71:0], 72'(stim_rng.next())}, 1'b0);
      end
      if (spare >= 0) begin
        bd_stash(spare,
                 '{
                     state: ST_VALID,
                     tag: 1'b0,
                     wide: !wide,
                     is_static: 1'b0,
                     move_copy: 1'b0,
                     result: 24'h1,
                     key: key
                 });
      end

      run_and_wait(em_cmd(OP_EM_DELETE, wide, key, '0), e);
      check(e.code == RC_NOT_FOUND, "near miss: look-alikes are not found");
      run_and_wait(em_cmd(OP_EM_INSERT, wide, key, random_value()), e);
      check((e.code == RC_OK) && e.placed && !e.new_in_stash, "near miss: insert as a new key");
      run_and_wait(em_cmd(OP_EM_INSERT, wide, key, random_value()), e);
      check(
          (e.old_lane >= 0) && ((e.code == RC_OK) || ((e.rows > LOG_DEPTH) &&
                                                       (e.code == RC_TXN_TOO_LARGE))),
          "near miss: modify finds only the real entry");
      run_and_wait(em_cmd(OP_EM_DELETE, wide, key, '0), e);
      check(e.code == RC_OK, "near miss: delete");
      if (spare >= 0) bd_stash(spare, '0);
    end
    full_check("after near misses");
  endtask

  function automatic int find_bucket_key();
    for (int tries = 0; tries < 10000; tries++) begin
      int unsigned pick;
      pick = stim_rng.below(pool_key.size());
      if (!model.live.exists({pool_wide[pick], pool_key[pick]})) continue;
      for (int i = 0; i < STASH_N; i++) begin
        if ((model.stash[i].state == ST_VALID) && (model.stash[i].wide == pool_wide[pick]) &&
            (model.stash[i].key == pool_key[pick])) begin
          pick = pool_key.size();
        end
      end
      if (pick < pool_key.size()) return int'(pick);
    end
    return -1;
  endfunction

  function automatic void locate(logic [EM_KEY_WIDE_W-1:0] key, bit wide, output int lane,
                                 output int slot, output logic [EM_BANK_IDX_W-1:0] bank[EM_CAND],
                                 output logic [EM_ROW_W-1:0] row[EM_CAND]);
    lane = -1;
    slot = -1;
    model.cands(key, wide, bank, row);
    for (int c = 0; c < EM_CAND; c++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        if ((lane < 0) && model.slot_match(
                model.slot[bank[c]][row[c]][s], key, wide, 1'b0, model.key_gen(key, wide, c / 2)
            )) begin
          lane = c;
          slot = s;
        end
      end
    end
  endfunction

  // uncorrectable slots in a candidate row stop every command on the key
  task automatic phase_poison();
    logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
    logic [EM_ROW_W-1:0] row[EM_CAND];
    int pick;
    int lane;
    int slot;
    int other;
    tb_key_t k;
    tb_expect e;

    wait_idle();
    pick = find_bucket_key();
    check(pick >= 0, "poison: a live bucket key exists");
    if (pick < 0) return;
    k = {pool_wide[pick], pool_key[pick]};
    locate(pool_key[pick], pool_wide[pick], lane, slot, bank, row);
    other = (lane + 1) % EM_CAND;
    bd_poison(bank[other], row[other], 2, 1'b1);
    run_and_wait(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], random_value()), e);
    check(e.code == RC_UNCORRECTABLE, "poison: modify refused");
    run_and_wait(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], model.live[k]), e);
    check(e.code == RC_UNCORRECTABLE, "poison: identical insert refused");
    run_and_wait(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
    check(e.code == RC_UNCORRECTABLE, "poison: delete refused");
    bd_poison(bank[other], row[other], 2, 1'b0);

    // the key's own slot, which lookups then miss
    bd_poison(bank[lane], row[lane], slot, 1'b1);
    e = issue(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0));
    e.observe = 1'b0;
    wait_idle();
    check(e.code == RC_UNCORRECTABLE, "poison: delete of a poisoned entry refused");
    bd_poison(bank[lane], row[lane], slot, 1'b0);
    run_and_wait(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
    check(e.code == RC_OK, "poison cleared: delete done");
    full_check("after poison");
  endtask

  // a slot that turns uncorrectable between commit and settle is left as stored
  task automatic phase_poison_in_flight();
    tb_expect e;
    tb_cmd c;
    int tries;
    logic [EM_BANK_IDX_W-1:0] b;
    logic [EM_ROW_W-1:0] r;
    int s;

    wait_idle();
    tries = 0;
    do begin
      bit wide;
      wide = stim_rng.chance(50);
      c = em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value());
      e = issue(c);
      e.observe = 1'b0;
      e.skip_phys = 1'b1;
      if (!(e.commit && !e.new_in_stash)) wait_idle();
      tries++;
    end while (!(e.commit && !e.new_in_stash) && (tries < 50));
    check(e.commit && !e.new_in_stash, "in-flight poison: insert placed in a bucket");
    if (!(e.commit && !e.new_in_stash)) return;
    b = e.cand_bank[e.new_lane];
    r = e.cand_row[e.new_lane];
    s = e.new_slot;
    while (!evt_commit) @(posedge clk);
    u_mem.poison[b][r][s] = 1'b1;
    wait_idle();
    check(
        u_mem.poison[b][r][s] && (u_mem.slots[b][r][s].state == ST_PEND_ADD) &&
          (u_mem.slots[b][r][s].tag == e.epoch_after[0]),
        "in-flight poison: settle leaves the uncorrectable pending slot as stored");
    for (int t = 0; t < EM_SLOTS; t++) begin
      if (t != s) begin
        check(u_mem.slots[b][r][t] == model.slot[b][r][t],
              "in-flight poison: other slots of the row settled");
      end
    end

    // repair as an audit would
    u_mem.poison[b][r][s] = 1'b0;
    u_mem.slots[b][r][s]  = model.slot[b][r][s];
    full_check("after in-flight poison");
  endtask


  function automatic tb_cmd rehash_cmd(bit way, logic [SEED_W-1:0] seed);
    tb_cmd c;
    c = new();
    c.build_rehash(way, seed, next_cookie());
    return c;
  endfunction

  function automatic bit blocker_key(output tb_key_t k);
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < EM_SLOTS; t++) begin
        kc_em_slot_t x;
        x = model.slot[model.rh_fail_bank[l]][model.rh_fail_row][t];
        if ((x.state != ST_VALID) || (x.wide && x.upper)) continue;
        k = x.wide ? {1'b1, x.key, model.slot[model.rh_fail_bank[l]][model.rh_fail_row][t|1].key} :
            {1'b0, 72'(0), x.key};
        if (model.live.exists(k)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // commands between the rehash rows until the rehash ends or pauses
  task automatic rehash_traffic(bit stop_on_pause);
    int unsigned n;
    n = 0;
    while ((model.rh_active || rehash_active) && !(stop_on_pause && model.rh_paused)) begin
      int unsigned choice;
      int unsigned pick;
      tb_key_t k;
      tb_value_t value;
      tb_expect e;
      choice = stim_rng.below(100);
      pick = stim_rng.below(pool_key.size());
      k = {pool_wide[pick], pool_key[pick]};
      if (model.rh_paused && blocker_key(k)) begin
        // a live key in a bucket the paused row needs
        issue_sync(em_cmd(OP_EM_DELETE, k[EM_KEY_WIDE_W], k[EM_KEY_WIDE_W-1:0], '0), e);
        rh_freeing_deletes++;
      end else if (choice < 40) begin
        value = random_value();
        if (model.live.exists(k) && stim_rng.chance(10)) value = model.live[k];
        issue_sync(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], value), e);
      end else if (choice < 80) begin
        issue_sync(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
      end else if (choice < 85) begin
        issue_sync(bad_cmd(int'(stim_rng.below(7))), e);
      end else begin
        bit wide;
        wide = stim_rng.chance(50);
        issue_sync(em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value()), e);
      end
      wait_rcpt();
      wait_cycles(int'(stim_rng.below(400)));
      n++;
      if (n > 5000) begin
        check(1'b0, "rehash does not end");
        finish_run();
      end
    end
  endtask

  task automatic wait_rehash_quiet();
    int unsigned waited;
    waited = 0;
    while (!u_dut.rehash_idle || u_dut.rehash_notice || busy) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * WATCHDOG_CYCLES) begin
        check(1'b0, "rehash: no row boundary");
        finish_run();
      end
    end
    wait_cycles(2);
  endtask

  // whole-way rehashes with commands between the rows, then a pause on full buckets
  task automatic phase_rehash();
    tb_expect e;
    int unsigned notices_full;
    int blk_bank[$];
    int blk_row[$];
    int blk_slot[$];

    wait_idle();
    rh_phase = 1'b1;
    // look-alikes of the other generation would turn visible when the generation flips
    foreach (model.slot[b, r, s]) begin
      if ((model.slot[b][r][s].state != ST_EMPTY) && model.slot[b][r][s].gen) begin
        model.slot[b][r][s]  = '0;
        u_mem.slots[b][r][s] = '0;
      end
    end
    // fillers are dropped to keep the rehash short; the pause case adds its own
    foreach (model.slot[b, r, s]) begin
      kc_em_slot_t x;
      x = model.slot[b][r][s];
      if ((x.state != ST_VALID) || x.gen || (x.wide && x.upper)) continue;
      if (x.wide ? model.filler.exists(
              {1'b1, x.key, model.slot[b][r][s|1].key}
          ) : model.filler.exists(
              {1'b0, 72'(0), x.key}
          )) begin
        model.slot[b][r][s]  = '0;
        u_mem.slots[b][r][s] = '0;
        if (x.wide) begin
          model.slot[b][r][s|1]  = '0;
          u_mem.slots[b][r][s|1] = '0;
        end
      end
    end
    for (int i = 0; i < STASH_N; i++) begin
      if ((model.stash[i].state == ST_VALID) && model.filler.exists(
              {model.stash[i].wide, model.stash[i].key}
          )) begin
        bd_stash(i, '0);
      end
    end
    model.filler.delete();
    full_check("before rehash");
    mix_seeds = '0;
    rh_watch  = 1'b1;

    for (int way = 0; way < 2; way++) begin
      issue_sync(rehash_cmd(way[0], SEED_W'(stim_rng.next())), e);
      check(e.code == RC_OK, "rehash accepted");
      issue_sync(rehash_cmd(!way[0], SEED_W'(stim_rng.next())), e);
      check(e.code == RC_BAD_COMMAND, "second rehash while one runs is refused");
      wait_rcpt();
      rehash_traffic(1'b0);
      wait_rehash_quiet();
      full_check($sformatf("after rehash of way %0d", way));
    end

    // both new buckets of an entry ahead of the cursor are full
    begin
      logic [SEED_W-1:0] seed;
      bit found;
      seed  = SEED_W'(stim_rng.next());
      found = 1'b0;
      for (int r = 0; (r < EM_ROWS) && !found; r++) begin
        for (int i = 0; (i < EM_BANKS_PER_WAY) && !found; i++) begin
          for (int t = 0; (t < EM_SLOTS) && !found; t++) begin
            kc_em_slot_t x;
            logic [31:0] mixed;
            x = model.slot[i][r][t];
            if ((x.state != ST_VALID) || x.wide || (x.gen != model.gen_a) || ((i == 0) && (t == 0)))
              continue;
            mixed = tb_mix(tb_crc32c({72'(0), x.key}, 1'b0) ^ seed);
            if (int'(mixed[9:0]) <= r) continue;
            found = 1'b1;
            // an entry ahead of it in the row is copied first and erased at the failure
            if (model.slot[0][r][0].state == ST_EMPTY) begin
              kc_em_slot_t f;
              f = filler_slot();
              f.gen = model.gen_a;
              bd_slot(3'd0, 10'(r), 0, f);
            end
            for (int l = 0; l < 2; l++) begin
              int b;
              b = (l == 0) ? int'(mixed[11:10]) : int'(mixed[11:10] ^ {mixed[12], 1'b1});
              for (int u = 0; u < EM_SLOTS; u++) begin
                if (model.slot[b][mixed[9:0]][u].state == ST_EMPTY) begin
                  kc_em_slot_t f;
                  f = filler_slot();
                  f.gen = model.gen_a;
                  bd_slot(3'(b), mixed[9:0], u, f);
                  blk_bank.push_back(b);
                  blk_row.push_back(int'(mixed[9:0]));
                  blk_slot.push_back(u);
                end
              end
            end
          end
        end
      end
      check(found, "rehash pause: an entry with full new buckets");
      notices_full = rh_notices_full;
      issue_sync(rehash_cmd(1'b0, seed), e);
      check(e.code == RC_OK, "rehash toward full buckets accepted");
      wait_rcpt();
      rehash_traffic(1'b1);
      wait_rehash_quiet();
      check(model.rh_paused && rehash_paused && rehash_active && (rh_notices_full > notices_full),
            "rehash paused with a table-full notice");
      issue_sync(rehash_cmd(1'b1, seed), e);
      check(e.code == RC_BAD_COMMAND, "rehash while one is paused is refused");
      wait_rcpt();
      full_check("while the rehash is paused");

      // an aged delete resumes it, and the same row fails again
      notices_full = rh_notices_full;
      begin
        int unsigned resumes;
        kc_em_hit_loc_t loc;
        resumes = aged_resumes;
        check(aged_bucket_loc(loc), "aged delete while paused: a live entry in its bucket");
        aged_directed(loc);
        check(aged_resumes == resumes + 1, "aged delete while paused resumes the rehash");
      end
      wait_cycles(2000);
      wait_rehash_quiet();
      check(rh_notices_full > notices_full, "resumed rehash pauses again at the full row");

      // room made while paused, then a delete resumes it to the end
      if (model.rh_paused) begin
        foreach (blk_bank[i]) begin
          if (model.filler.exists(
                  {1'b0, 72'(0), model.slot[blk_bank[i]][blk_row[i]][blk_slot[i]].key}
              ) && (model.slot[blk_bank[i]][blk_row[i]][blk_slot[i]].gen == model.gen_a)) begin
            bd_slot(3'(blk_bank[i]), 10'(blk_row[i]), blk_slot[i], '0);
          end
        end
      end
      rehash_traffic(1'b0);
      wait_rehash_quiet();
    end
    rh_watch = 1'b0;
    full_check("after the paused rehash");
    check(rh_watch_ok && (rh_watch_checks > 0), $sformatf(
          "every live key found once at every cycle of the rehash (%0d key checks)", rh_watch_checks
          ));
    check(rh_clear_events == model.rh_copies, $sformatf(
          "hit clears of rehash copies: %0d, expected %0d", rh_clear_events, model.rh_copies));
    check(
        (rh_notices_ok == 3) && (rh_moved_cmds >= 20) && (rh_unmoved_cmds >= 20) &&
              (model.rh_undone > 0),
        $sformatf(
        "rehash counts: end notices %0d, pause notices %0d, commands on moved keys %0d, on unmoved keys %0d, copies %0d, erased %0d",
        rh_notices_ok,
        rh_notices_full,
        rh_moved_cmds,
        rh_unmoved_cmds,
        model.rh_copies,
        model.rh_undone
        ));
    $display(
        "rehash: end notices %0d, pause notices %0d, commands on moved keys %0d, on unmoved keys %0d, copies %0d, erased %0d, freeing deletes %0d, key checks %0d",
        rh_notices_ok, rh_notices_full, rh_moved_cmds, rh_unmoved_cmds, model.rh_copies,
        model.rh_undone, rh_freeing_deletes, rh_watch_checks);
  endtask

  function automatic tb_cmd txn_cmd(kc_opcode_e op, bit aon = 1'b0);
    tb_cmd c;
    c = new();
    c.build_txn(op, aon, next_cookie());
    return c;
  endfunction

  // a live key that sits in a bucket, or -1
  function automatic int pick_live(bit in_bucket);
    int pick;
    pick = find_bucket_key();
    if ((pick < 0) && !in_bucket) begin
      for (int i = 0; i < pool_key.size(); i++) begin
        if (model.live.exists({pool_wide[i], pool_key[i]})) pick = i;
      end
    end
    return pick;
  endfunction

  // one random command of a transaction, on a small set of keys so that they meet again
  task automatic txn_random_cmd(ref tb_key_t keys[$], input bit aon);
    int unsigned choice;
    tb_key_t k;
    tb_expect e;
    tb_value_t value;
    choice = stim_rng.below(100);
    k = keys[stim_rng.below(keys.size())];
    if (choice < 45) begin
      value = random_value();
      if (model.live.exists(k) && stim_rng.chance(15)) value = model.live[k];
      e = issue(em_cmd(OP_EM_INSERT, k[EM_KEY_WIDE_W], k[EM_KEY_WIDE_W-1:0], value));
    end else if (choice < 80) begin
      e = issue(em_cmd(OP_EM_DELETE, k[EM_KEY_WIDE_W], k[EM_KEY_WIDE_W-1:0], '0));
    end else if (choice < 90) begin
      bit wide;
      tb_key_t fresh;
      wide  = stim_rng.chance(50);
      fresh = {wide, fresh_key(wide)};
      keys.push_back(fresh);
      e = issue(em_cmd(OP_EM_INSERT, wide, fresh[EM_KEY_WIDE_W-1:0], random_value()));
    end else if (choice < 95) begin
      e = issue(bad_cmd(int'(stim_rng.below(7)), 1'b1));
    end else if (choice < 98) begin
      e = issue(txn_cmd(OP_BEGIN, aon));
    end else begin
      bit wide;
      wide = stim_rng.chance(50);
      e = issue(em_cmd(OP_EM_DELETE, wide, fresh_key(wide), '0));
    end
    throttle(2);
  endtask

  // directed outcomes need room in the log, which the one-row build does not have
  function automatic void expect_case(bit ok, string what);
    check(ok || (LOG_DEPTH < 16), what);
  endfunction

  // multi-command transactions: the pending-add rules, commit, abort, all-or-nothing, log limit
  task automatic phase_txn();
    tb_expect e;
    tb_key_t keys[$];
    logic [EM_KEY_WIDE_W-1:0] key;
    logic [EM_KEY_WIDE_W-1:0] key_wide;
    logic [EPOCH_W-1:0] epoch_start;
    int pick;
    int modified;
    tb_value_t value;

    wait_idle();
    full_check("before transactions");
    // the last rehash rows finish after the last receipt of the rehash phase
    mem_write_mark = u_mem.write_count;
    clear_q.delete();

    // protocol errors outside a transaction
    run_and_wait(txn_cmd(OP_COMMIT), e);
    check(e.code == RC_BAD_COMMAND, "commit with no transaction open");
    run_and_wait(txn_cmd(OP_ABORT), e);
    check(e.code == RC_BAD_COMMAND, "abort with no transaction open");

    // empty transactions leave the epoch alone
    epoch_start = model.epoch;
    run_and_wait(txn_cmd(OP_BEGIN), e);
    check((e.code == RC_OK) && txn_open, "begin opens a transaction");
    run_and_wait(txn_cmd(OP_BEGIN, 1'b1), e);
    check(e.code == RC_BAD_COMMAND, "begin inside a transaction");
    run_and_wait(txn_cmd(OP_COMMIT), e);
    check((e.code == RC_OK) && !e.commit && !txn_open, "empty commit");
    run_and_wait(txn_cmd(OP_BEGIN), e);
    run_and_wait(txn_cmd(OP_ABORT), e);
    check((e.code == RC_OK) && e.aborted && (model.epoch == epoch_start), "empty abort");

    // pending-adds rewritten and emptied, committed keys deleted and inserted again
    run_and_wait(txn_cmd(OP_BEGIN), e);
    key = fresh_key(1'b0);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key, random_value()), e);
    expect_case((e.code == RC_OK) && e.placed && !e.commit, "insert inside a transaction");
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key, random_value()), e);
    expect_case((e.code == RC_OK) && e.rewrite && (e.rows == 0), "pending-add rewritten in place");
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key, model.live[{1'b0, key}]), e);
    expect_case((e.code == RC_OK) && !e.rewrite && !e.placed, "pending-add repeated exactly");
    run_and_wait(em_cmd(OP_EM_DELETE, 1'b0, key, '0), e);
    expect_case((e.code == RC_OK) && e.clear_pending, "pending-add deleted");
    run_and_wait(em_cmd(OP_EM_DELETE, 1'b0, key, '0), e);
    expect_case(e.code == RC_NOT_FOUND, "emptied pending-add is gone");
    key_wide = fresh_key(1'b1);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b1, key_wide, random_value()), e);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b1, key_wide, random_value()), e);
    expect_case((e.code == RC_OK) && e.rewrite, "wide pending-add rewritten");
    pick = pick_live(1'b1);
    expect_case(pick >= 0, "a committed bucket key for the transaction");
    if (pick >= 0) begin
      run_and_wait(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
      expect_case((e.code == RC_OK) && !e.clear_pending && (e.rows == 1),
                  "committed key pending-delete");
      run_and_wait(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
      expect_case(e.code == RC_NOT_FOUND, "pending-deleted key is not found again");
      run_and_wait(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], random_value()), e);
      expect_case((e.code == RC_OK) && e.readd, "pending-deleted key inserted again elsewhere");
      run_and_wait(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
      expect_case((e.code == RC_OK) && e.clear_pending, "its new pending-add emptied");
    end
    modified = pick_live(1'b1);
    if (modified >= 0) begin
      run_and_wait(em_cmd(OP_EM_INSERT, pool_wide[modified], pool_key[modified], random_value()),
                   e);
      expect_case((e.code == RC_OK) && e.placed, "committed key modified in a transaction");
      run_and_wait(em_cmd(OP_EM_INSERT, pool_wide[modified], pool_key[modified], random_value()),
                   e);
      expect_case((e.code == RC_OK) && e.rewrite, "its new copy rewritten");
    end
    run_and_wait(txn_cmd(OP_COMMIT), e);
    expect_case((e.code == RC_OK) && e.commit, "transaction committed");
    full_check("after a committed transaction");

    // abort restores the committed table
    run_and_wait(txn_cmd(OP_BEGIN), e);
    keys.delete();
    for (int i = 0; i < 6; i++) begin
      pick = int'(stim_rng.below(pool_key.size()));
      keys.push_back({pool_wide[pick], pool_key[pick]});
    end
    for (int n = 0; n < 12; n++) txn_random_cmd(keys, 1'b0);
    wait_idle();
    run_and_wait(txn_cmd(OP_ABORT), e);
    check((e.code == RC_OK) && e.aborted && !txn_open, "abort");
    full_check("after an aborted transaction");

    // all-or-nothing: a failed command aborts the whole transaction at commit
    epoch_start = model.epoch;
    run_and_wait(txn_cmd(OP_BEGIN, 1'b1), e);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, fresh_key(1'b0), random_value()), e);
    run_and_wait(em_cmd(OP_EM_DELETE, 1'b1, fresh_key(1'b1), '0), e);
    check(e.code == RC_NOT_FOUND, "failed command in an all-or-nothing transaction");
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b1, fresh_key(1'b1), random_value()), e);
    run_and_wait(txn_cmd(OP_COMMIT), e);
    check((e.code == RC_ABORTED) && e.aborted && (model.epoch == epoch_start),
          "all-or-nothing commit aborted");
    full_check("after an aborted all-or-nothing commit");

    // a malformed command fails it too; without the flag the rest commits
    run_and_wait(txn_cmd(OP_BEGIN, 1'b1), e);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, fresh_key(1'b0), random_value()), e);
    run_and_wait(bad_cmd(int'(stim_rng.below(7)), 1'b1), e);
    run_and_wait(txn_cmd(OP_COMMIT), e);
    check(e.code == RC_ABORTED, "malformed command aborts an all-or-nothing transaction");
    run_and_wait(txn_cmd(OP_BEGIN), e);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, fresh_key(1'b0), random_value()), e);
    run_and_wait(em_cmd(OP_EM_DELETE, 1'b0, fresh_key(1'b0), '0), e);
    run_and_wait(txn_cmd(OP_COMMIT), e);
    check((e.code == RC_OK) && e.commit, "a failed command does not stop a plain transaction");
    full_check("after failed commands in transactions");

    // pending-adds in the stash
    set_bound(0);
    key = fresh_key(1'b0);
    begin
      logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
      logic [EM_ROW_W-1:0] row[EM_CAND];
      model.cands(key, 1'b0, bank, row);
      for (int c = 0; c < EM_CAND; c++) fill_row(bank[c], row[c], EM_SLOTS);
    end
    run_and_wait(txn_cmd(OP_BEGIN), e);
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key, random_value()), e);
    expect_case((e.code == RC_OK) && e.new_in_stash, "pending-add in the stash");
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key, random_value()), e);
    expect_case((e.code == RC_OK) && e.rewrite && e.old_in_stash, "stash pending-add rewritten");
    run_and_wait(em_cmd(OP_EM_DELETE, 1'b0, key, '0), e);
    expect_case((e.code == RC_OK) && e.clear_pending && e.old_in_stash,
                "stash pending-add emptied");
    run_and_wait(em_cmd(OP_EM_INSERT, 1'b0, key, random_value()), e);
    run_and_wait(txn_cmd(OP_COMMIT), e);
    expect_case((e.code == RC_OK) && e.commit, "stash transaction committed");
    set_bound(CUCKOO_BOUND_MAX);
    full_check("after a stash transaction");

    // a chain inside a transaction moves only committed entries
    run_and_wait(txn_cmd(OP_BEGIN), e);
    for (int n = 0; n < 6; n++) begin
      logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
      logic [EM_ROW_W-1:0] row[EM_CAND];
      bit wide;
      wide = n[0];
      run_and_wait(em_cmd(OP_EM_INSERT, wide, fresh_key(wide), random_value()), e);
      key = fresh_key(wide);
      model.cands(key, wide, bank, row);
      for (int c = 0; c < EM_CAND; c++) fill_row_mixed(bank[c], row[c]);
      run_and_wait(em_cmd(OP_EM_INSERT, wide, key, random_value()), e);
    end
    run_and_wait(txn_cmd(OP_COMMIT), e);
    full_check("after chains in a transaction");

    // the log limit: inserts until one no longer fits
    run_and_wait(txn_cmd(OP_BEGIN), e);
    keys.delete();
    for (int n = 0; n < LOG_DEPTH + 8; n++) begin
      bit wide;
      wide = stim_rng.chance(50);
      key  = fresh_key(wide);
      e    = issue(em_cmd(OP_EM_INSERT, wide, key, random_value()));
      if (e.code == RC_OK) keys.push_back({wide, key});
      throttle(2);
    end
    wait_idle();
    check(seen_txn_too_large > 0, "log overflow answered with too large");
    if (keys.size() > 0) begin
      run_and_wait(em_cmd(OP_EM_DELETE, keys[0][EM_KEY_WIDE_W], keys[0][EM_KEY_WIDE_W-1:0], '0), e);
      expect_case(e.code == RC_OK, "delete of a pending-add needs no log row");
    end
    run_and_wait(txn_cmd(OP_COMMIT), e);
    expect_case((e.code == RC_OK) && e.commit, "full log committed");
    full_check("after a full log");

    // random transactions
    for (int t = 0; t < 120; t++) begin
      bit aon;
      aon = stim_rng.chance(30);
      e   = issue(txn_cmd(OP_BEGIN, aon));
      keys.delete();
      for (int i = 0; i < 4; i++) begin
        pick = int'(stim_rng.below(pool_key.size()));
        keys.push_back({pool_wide[pick], pool_key[pick]});
      end
      for (int n = 1 + int'(stim_rng.below(10)); n > 0; n--) txn_random_cmd(keys, aon);
      e = issue(txn_cmd(stim_rng.chance(80) ? OP_COMMIT : OP_ABORT));
      throttle(2);
      if ((t % 30) == 29) full_check($sformatf("after %0d random transactions", t + 1));
    end
    full_check("after random transactions");
    check(
        (seen_txn_commit >= 20) && (seen_txn_abort >= 5) && (seen_aon_aborted >= 3) &&
          (seen_txn_too_large >= 1) && ((LOG_DEPTH < 16) || ((seen_rewrite >= 10) &&
          (seen_stash_rewrite >= 1) && (seen_clear_pending >= 10) && (seen_readd >= 1) &&
          (seen_txn_chain >= 1))),
        $sformatf(
        "transaction counts: commits %0d, aborts %0d, aborted commits %0d, rewrites %0d, stash rewrites %0d, emptied %0d, inserted again %0d, too large %0d, chains %0d",
        seen_txn_commit,
        seen_txn_abort,
        seen_aon_aborted,
        seen_rewrite,
        seen_stash_rewrite,
        seen_clear_pending,
        seen_readd,
        seen_txn_too_large,
        seen_txn_chain
        ));
    $display(
        "transactions: commits %0d, aborts %0d, aborted commits %0d, rewrites %0d, stash rewrites %0d, emptied %0d, inserted again %0d, too large %0d, chains %0d",
        seen_txn_commit, seen_txn_abort, seen_aon_aborted, seen_rewrite, seen_stash_rewrite,
        seen_clear_pending, seen_readd, seen_txn_too_large, seen_txn_chain);
  endtask

  // lpm or acl command to a scripted engine, with the beat count of its opcode
  function automatic tb_cmd engine_cmd(bit may_fail);
    tb_cmd c;
    kc_opcode_e ops[6] = '{
        OP_LPM_INSERT,
        OP_LPM_DELETE,
        OP_SET_SPLIT,
        OP_ACL_INSERT,
        OP_ACL_DELETE,
        OP_ACL_GROUP
    };
    kc_rcode_e fails[4] = '{RC_TABLE_FULL, RC_NOT_FOUND, RC_UNSUPPORTED_MASK, RC_BAD_COMMAND};
    kc_opcode_e op;
    bit wide;
    bit acl;
    int body;
    logic [31:0] script;
    op = ops[stim_rng.below(6)];
    wide = stim_rng.chance(50);
    acl = op inside {OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_GROUP};
    body = int'(kc_upd_cmd_beats(op, wide)) - 1;
    script = '0;
    script[3:0] = 4'(stim_rng.below((LOG_DEPTH > 1) ? 9 : 3));
    script[11:8] = 4'((may_fail && stim_rng.chance(25)) ? fails[stim_rng.below(4)] : RC_OK);
    script[12] = stim_rng.chance(85);
    script[18:16] = acl ? 3'(TBL_ACL) : 3'(1 + stim_rng.below(3));
    script[23:19] = 5'(stim_rng.next());
    c = new();
    c.build_engine(op, wide, script, body, stim_rng.next(), next_cookie());
    return c;
  endfunction

  function automatic tb_cmd audit_cmd(kc_rcode_e answer);
    tb_cmd c;
    c = new();
    c.build_audit(answer, {stim_rng.next(), stim_rng.next()}, next_cookie());
    return c;
  endfunction

  // a live entry outside the stash that an aged delete removes
  function automatic bit aged_bucket_loc(output kc_em_hit_loc_t loc);
    loc = '0;
    for (int tries = 0; tries < 10000; tries++) begin
      int unsigned pick;
      int lane;
      int slot;
      logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
      logic [EM_ROW_W-1:0] row[EM_CAND];
      bit wide;
      logic [EM_KEY_WIDE_W-1:0] key;
      pick = stim_rng.below(pool_key.size());
      if (!model.live.exists({pool_wide[pick], pool_key[pick]})) continue;
      locate(pool_key[pick], pool_wide[pick], lane, slot, bank, row);
      if (lane < 0) continue;
      loc.valid = 1'b1;
      loc.bank  = bank[lane];
      loc.row   = row[lane];
      loc.slot  = EM_SLOT_IDX_W'(slot);
      if (aged_keep(loc, wide, key)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // gaps between step starts against the bound, counted while share_on is set
  always @(posedge clk) begin
    if (rst_n && share_on) begin
      share_clock++;
      if (u_dut.cmd_ctrl_head) share_head = share_clock;
      if (u_dut.cmd_release && (share_clock - share_head + 1 > share_cmd_max)) begin
        share_cmd_max = share_clock - share_head + 1;
      end
      if (!u_dut.rehash_idle && !share_row_on) begin
        share_row_on = 1'b1;
        share_row_start = share_clock;
      end else if (share_row_on && u_dut.rehash_idle && !u_dut.rehash_notice) begin
        share_row_on = 1'b0;
        if (share_clock - share_row_start > share_row_max) share_row_max = share_clock - share_row_start;
      end
      if (scan_valid && scan_ready) share_removal += 5;
      if (u_dut.aged_q) share_removal++;
      if (scan_due && scan_idle) begin
        if (share_steps > 0) begin
          int unsigned gap;
          int unsigned bound;
          gap   = share_clock - share_last_step;
          bound = scan_interval + share_cmd_max + share_row_max + 8 + share_removal;
          if (gap > share_gap_max) share_gap_max = gap;
          if (gap > bound) begin
            if (share_gaps_ok) begin
              $display("SHARE [cycle %0d] %0d cycles between steps, bound %0d", cycle, gap, bound);
            end
            share_gaps_ok = 1'b0;
          end
        end else begin
          share_first_step = share_clock;
        end
        share_removal_total += share_removal;
        share_removal = 0;
        share_last_step = share_clock;
        share_steps++;
      end
    end
  end

  // one pass of the scan under back-to-back commands, and with rehashes running
  task automatic share_pass(bit with_rehash);
    int unsigned interval;
    int unsigned bound;
    int unsigned spent;
    int unsigned rehashes;
    int unsigned commands;
    bit way;
    tb_expect e;
    wait_idle();
    interval = with_rehash ? 3 : 12;
    valid_percent = 100;
    ready_percent = 100;
    space_zero_percent = 0;
    grant_percent = 100;
    share_clock = 0;
    share_head = 0;
    share_cmd_max = 0;
    share_row_max = 0;
    share_row_on = 1'b0;
    share_removal = 0;
    share_removal_total = 0;
    share_gap_max = 0;
    share_steps = 0;
    share_gaps_ok = 1'b1;
    scan_interval = interval;
    aged_percent = 3;
    aging_on = 1'b1;
    share_on = 1'b1;
    rehashes = 0;
    commands = 0;
    way = 1'b0;

    while (share_steps <= SCAN_PASS_STEPS) begin
      int unsigned pick;
      tb_key_t k;
      if (with_rehash && !model.rh_active && !rehash_active && !u_dut.rehash_notice) begin
        issue_sync(rehash_cmd(way, SEED_W'(stim_rng.next())), e);
        check(e.code == RC_OK, "share: rehash accepted");
        way = !way;
        rehashes++;
      end
      pick = stim_rng.below(pool_key.size());
      k = {pool_wide[pick], pool_key[pick]};
      if (with_rehash && model.rh_paused && blocker_key(k)) begin
        issue_sync(em_cmd(OP_EM_DELETE, k[EM_KEY_WIDE_W], k[EM_KEY_WIDE_W-1:0], '0), e);
      end else if (stim_rng.chance(50)) begin
        issue_sync(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], random_value()), e);
      end else begin
        issue_sync(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
      end
      commands++;
      if (share_clock > SCAN_PASS_STEPS * 600) begin
        check(1'b0, "share: the scan made no pass");
        break;
      end
    end
    spent = share_last_step - share_first_step;
    bound = SCAN_PASS_STEPS * (interval + share_cmd_max + share_row_max + 8) + share_removal_total;
    $display(
        "share%s: pass of %0d steps in %0d cycles, bound %0d (interval %0d, longest command %0d, longest row %0d, removal %0d), %0d commands, %0d rehashes, longest gap %0d",
        with_rehash ? " with rehash" : "", SCAN_PASS_STEPS, spent, bound, interval, share_cmd_max,
        share_row_max, share_removal_total, commands, rehashes, share_gap_max);
    check(share_gaps_ok, "share: every step starts within its bound");
    check(spent <= bound, "share: a pass completes within the bound");
    check(!with_rehash || (rehashes >= 2), "share: rehashes ran during the pass");
    aging_on = 1'b0;
    wait_rcpt();
    while (scan_valid || scan_busy || u_dut.aged_q) @(posedge clk);
    share_on = 1'b0;
    if (with_rehash) begin
      while (model.rh_active || rehash_active) begin
        rehash_traffic(1'b0);
      end
      wait_rehash_quiet();
    end
    wait_idle();
    full_check(with_rehash ? "after the scan share with rehashes" : "after the scan share");
  endtask

  // aged deletes from the scan stand-in, alone, between commands and next to errors
  task automatic phase_aging();
    tb_expect e;
    kc_em_hit_loc_t loc;
    int unsigned mark;
    int live_stash;
    wait_idle();

    // offers into an idle controller
    aging_on     = 1'b1;
    aged_percent = 20;
    wait_cycles(20000);

    // offers between commands and transactions, whose model step runs where they start
    for (int n = 0; n < 400; n++) begin
      int unsigned pick;
      pick = stim_rng.below(pool_key.size());
      if (stim_rng.chance(10)) begin
        issue_sync(txn_cmd(OP_BEGIN, stim_rng.chance(50)), e);
        for (int i = int'(stim_rng.below(3)); i >= 0; i--) begin
          pick = stim_rng.below(pool_key.size());
          issue_sync(em_cmd(
                     stim_rng.chance(
                         50
                     ) ? OP_EM_INSERT : OP_EM_DELETE,
                     pool_wide[pick],
                     pool_key[pick],
                     random_value()
                     ), e);
        end
        issue_sync(txn_cmd(stim_rng.chance(75) ? OP_COMMIT : OP_ABORT), e);
      end else if (stim_rng.chance(60)) begin
        issue_sync(em_cmd(OP_EM_INSERT, pool_wide[pick], pool_key[pick], random_value()), e);
      end else begin
        issue_sync(em_cmd(OP_EM_DELETE, pool_wide[pick], pool_key[pick], '0), e);
      end
      if (stim_rng.chance(50)) wait_rcpt();
      if (stim_rng.chance(30)) wait_cycles(int'(stim_rng.below(100)));
    end
    wait_rcpt();
    aging_on = 1'b0;
    wait_idle();
    while (scan_valid || u_dut.aged_q) @(posedge clk);
    wait_cycles(2);
    full_check("after aged deletes");

    // an uncorrectable slot of the candidate skips it, one in another candidate row fails the delete
    if (aged_bucket_loc(loc)) begin
      mark = aged_skipped;
      bd_poison(loc.bank, loc.row, int'(loc.slot), 1'b1);
      aged_directed(loc);
      bd_poison(loc.bank, loc.row, int'(loc.slot), 1'b0);
      check(aged_skipped == mark + 1, "aged candidate with an uncorrectable slot is skipped");
    end
    for (int t = 0; t < 4; t++) begin
      logic [EM_BANK_IDX_W-1:0] bank[EM_CAND];
      logic [EM_ROW_W-1:0] row[EM_CAND];
      bit wide;
      logic [EM_KEY_WIDE_W-1:0] key;
      int other;
      if (!aged_bucket_loc(loc)) break;
      void'(aged_keep(loc, wide, key));
      model.cands(key, wide, bank, row);
      other = -1;
      for (int c = 0; c < EM_CAND; c++) begin
        if ((other < 0) && ((bank[c] != loc.bank) || (row[c] != loc.row))) other = c;
      end
      if (other < 0) continue;
      mark = aged_failed;
      bd_poison(bank[other], row[other], t, 1'b1);
      aged_directed(loc);
      bd_poison(bank[other], row[other], t, 1'b0);
      check(aged_failed == mark + 1,
            "aged delete with an uncorrectable candidate row sends nothing");
    end

    // every live stash entry, including wide ones
    live_stash = 0;
    for (int i = 0; i < STASH_N; i++) begin
      kc_stash_entry_t x;
      x = model.stash[i];
      if ((x.state == ST_VALID) && model.live.exists({x.wide, x.key})) begin
        live_stash++;
        loc = '0;
        loc.stash = 1'b1;
        loc.stash_idx = STASH_IDX_W'(i);
        aged_directed(loc);
      end
    end
    wait_idle();
    full_check("after aged deletes of uncorrectable and stash entries");

    $display(
        "aged: offers %0d, drops %0d, taken %0d, skipped %0d (upper %0d, static %0d), failed %0d, deleted %0d (wide %0d, stash %0d), live stash entries %0d",
        aged_offers, aged_drops, aged_takes, aged_skipped, aged_upper, aged_static, aged_failed,
        aged_expected, aged_wide, aged_stash, live_stash);
    check(
        (aged_expected >= 100) && (aged_wide >= 20) && (aged_skipped >= 100) &&
              (aged_upper >= 5) && (aged_static >= 5) && (aged_failed >= 1) &&
              (aged_stash >= 1) && (aged_drops == 0),
        "aged scenario counts, and no offer dropped since every offer is taken in its turn");
  endtask

  // two-beat audit receipts under backpressure, and an audit refused inside a transaction
  task automatic phase_audit();
    tb_expect    e;
    int unsigned starts;
    int unsigned beats;
    wait_idle();
    audit_on            = 1'b1;
    model.audit_present = 1'b1;
    starts              = audit_starts;
    beats               = tail_beats;
    for (int n = 0; n < 40; n++) begin
      e = issue(audit_cmd(stim_rng.chance(75) ? RC_OK : RC_BAD_COMMAND));
      throttle(3);
    end
    wait_idle();
    check(audit_starts == starts + 40, $sformatf("audit starts %0d", audit_starts - starts));
    check(tail_beats > beats, "no two-beat audit receipt seen");

    starts = audit_starts;
    for (int t = 0; t < 4; t++) begin
      e = issue(txn_cmd(OP_BEGIN, t[0]));
      e = issue(audit_cmd(RC_OK));
      e = issue(txn_cmd(t[1] ? OP_ABORT : OP_COMMIT));
      wait_idle();
    end
    check(audit_starts == starts, "audit started inside a transaction");
    check(tail_q.size() == 0, "receipt beats missing");
    audit_on            = 1'b0;
    model.audit_present = 1'b0;
  endtask

  // the generic engine ports: starts, codes, log rows from two engines, settle and abort routing
  task automatic phase_engines();
    tb_expect e;
    tb_key_t  keys      [$];
    int       too_large;
    wait_idle();
    mem_write_mark = u_mem.write_count;
    lpm_on = 1'b1;
    acl_on = 1'b1;
    model.lpm_present = 1'b1;
    model.acl_present = 1'b1;
    for (int n = 0; n < 40; n++) begin
      e = issue(engine_cmd(1'b1));
      throttle(2);
    end
    wait_idle();
    for (int t = 0; t < 60; t++) begin
      bit aon;
      aon = stim_rng.chance(25);
      e   = issue(txn_cmd(OP_BEGIN, aon));
      keys.delete();
      for (int i = 0; i < 3; i++) begin
        int pick;
        pick = int'(stim_rng.below(pool_key.size()));
        keys.push_back({pool_wide[pick], pool_key[pick]});
      end
      for (int n = 1 + int'(stim_rng.below(8)); n > 0; n--) begin
        if (stim_rng.chance(60)) begin
          e = issue(engine_cmd(1'b1));
          throttle(2);
        end else begin
          txn_random_cmd(keys, aon);
        end
      end
      e = issue(txn_cmd(stim_rng.chance(75) ? OP_COMMIT : OP_ABORT));
      throttle(2);
    end
    wait_idle();

    // engine rows until the log is full
    too_large = 0;
    e = issue(txn_cmd(OP_BEGIN));
    for (int n = 0; (n < LOG_DEPTH + 40) && (too_large < 3); n++) begin
      e = issue(engine_cmd(1'b0));
      if (e.code == RC_TXN_TOO_LARGE) too_large++;
      throttle(2);
    end
    e = issue(txn_cmd(OP_COMMIT));
    wait_idle();
    check(too_large == 3, "engine commands past the end of the log answered too large");
    full_check("after engine commands");
    lpm_on = 1'b0;
    acl_on = 1'b0;
    model.lpm_present = 1'b0;
    model.acl_present = 1'b0;
    check(u_lpm.starts + u_acl.starts >= 200, $sformatf(
          "engine starts: lpm %0d, acl %0d", u_lpm.starts, u_acl.starts));
  endtask

  initial begin
    int unsigned ops;
    model    = new(LOG_DEPTH);
    stim_rng = new(SEED);
    bp_rng   = new(SEED + 2);
    pass_count = 0;
    fail_count = 0;
    issued = 0;
    received = 0;
    commits_expected = 0;
    command_events = 0;
    commit_events = 0;
    mem_write_mark = 0;
    stash_write_mark = 0;
    stash_settle_mark = 0;
    stash_abort_mark = 0;
    aborts_expected = 0;
    abort_events = 0;
    seen_txn_commit = 0;
    seen_txn_abort = 0;
    seen_aon_aborted = 0;
    seen_rewrite = 0;
    seen_stash_rewrite = 0;
    seen_clear_pending = 0;
    seen_readd = 0;
    seen_txn_too_large = 0;
    seen_txn_chain = 0;
    cycle = 0;
    inactive_ok = 1'b1;
    rh_phase = 1'b0;
    rh_watch = 1'b0;
    yield_seen = 0;
    yield_cursor = 0;
    yield_active = 1'b0;
    rh_clear_events = 0;
    rh_notices_ok = 0;
    rh_notices_full = 0;
    rh_watch_checks = 0;
    rh_moved_cmds = 0;
    rh_freeing_deletes = 0;
    rh_unmoved_cmds = 0;
    rh_watch_ok = 1'b1;
    seen_stash_add = 0;
    seen_wide_add = 0;
    seen_narrow_add = 0;
    seen_modify = 0;
    seen_stash_old = 0;
    seen_two_rows = 0;
    seen_same_row = 0;
    seen_identical = 0;
    seen_other_lane = 0;
    seen_stash_add = 0;
    seen_wide_add = 0;
    seen_narrow_add = 0;
    seen_modify = 0;
    seen_stash_old = 0;
    seen_two_rows = 0;
    seen_same_row = 0;
    seen_identical = 0;
    seen_other_lane = 0;
    seen_chain = 0;
    seen_chain_moves = 0;
    seen_rollback = 0;
    seen_compact = 0;
    seen_too_long = 0;
    move_checks = 0;
    stream_ok = 1'b1;
    rcpt_valid_prev = 1'b0;
    rcpt_ready_prev = 1'b0;
    rcpt_data_prev = '0;
    rcpt_space_prev = '0;
    cookie = '0;
    foreach (code_expected[i]) code_expected[i] = 0;
    foreach (code_events[i]) code_events[i] = 0;
    foreach (epoch_hist[i]) epoch_hist[i] = '0;
    valid_percent = 70;
    ready_percent = 60;
    space_zero_percent = 20;
    grant_percent = 70;
    write_hold = '0;
    watch_on = 1'b0;
    watch_armed = 1'b0;
    watch_pipe = '{default: -1};
    lkp_res_s13 = '0;
    lkp_wide_s13 = 1'b0;
    hit_scan_req = 1'b0;
    hit_scan_age = 1'b0;
    hit_scan_addr = '0;
    rst_n = 1'b0;
    init_done = 1'b0;
    lpm_on = 1'b0;
    acl_on = 1'b0;
    audit_on = 1'b0;
    audit_starts = 0;
    tail_beats = 0;
    scan_rng = new(SEED + 5);
    aging_on = 1'b0;
    aged_percent = 0;
    scan_interval = 0;
    scan_steps = 0;
    share_on = 1'b0;
    aged_quiet = 1'b0;
    aged_prev = 1'b0;
    aged_rules_ok = 1'b1;
    aged_mark_mem = 0;
    aged_mark_stash = 0;
    aged_offers = 0;
    aged_drops = 0;
    aged_takes = 0;
    aged_skipped = 0;
    aged_failed = 0;
    aged_expected = 0;
    aged_received = 0;
    aged_events = 0;
    aged_wide = 0;
    aged_stash = 0;
    aged_upper = 0;
    aged_static = 0;
    aged_resumes = 0;
    if ($test$plusargs("trace")) begin
      $dumpfile("kc_upd_em_tb.fst");
      $dumpvars(0, kc_upd_em_tb);
    end

    // the test hash against the crc-32c check value
    check(tb_crc32c(144'h31_3233_3435_3637_3839, 1'b0) == 32'he306_9283, "crc-32c check value");

    phase_reset();
    if ($test$plusargs("fill")) begin
      int mix;
      void'($value$plusargs("fill=%d", mix));
      valid_percent = 100;
      ready_percent = 100;
      space_zero_percent = 0;
      grant_percent = 100;
      phase_fill(mix);
      finish_run();
    end
    phase_seeds();
    phase_prefill();
    full_check("after prefill");

    ops = RANDOM_OPS / 2;
    phase_random(int'(ops));
    full_check("after first random run");

    // heavy backpressure and grant stalls
    valid_percent = 30;
    ready_percent = 15;
    space_zero_percent = 60;
    grant_percent = 25;
    phase_random(int'(RANDOM_OPS - ops));
    full_check("after second random run");

    valid_percent = 100;
    ready_percent = 100;
    space_zero_percent = 0;
    grant_percent = 100;
    phase_malformed();
    full_check("after malformed commands");

    valid_percent = 80;
    ready_percent = 70;
    space_zero_percent = 10;
    grant_percent = 60;
    phase_near_miss();
    set_bound(0);
    phase_full();
    set_bound(CUCKOO_BOUND_MAX);
    phase_chain();
    phase_compact_hold();
    phase_poison();
    phase_poison_in_flight();
    phase_rehash();
    share_pass(1'b1);
    phase_txn();
    phase_engines();
    phase_audit();
    phase_aging();
    share_pass(1'b0);
    // last, so that the phases before it keep the stimulus they had without it
    phase_chain_poison();

    wait_idle();
    check(command_events == issued, $sformatf(
          "%0d command events for %0d commands", command_events, issued));
    check(commit_events == commits_expected, $sformatf(
          "%0d commit events, expected %0d", commit_events, commits_expected));
    for (int c = 0; c < RCODE_N; c++) begin
      check(code_events[c] == code_expected[c], $sformatf(
            "%0d receipt events for code %0d, expected %0d", code_events[c], c, code_expected[c]));
    end
    check(inactive_ok, "the rehash stays inactive outside its phase");
    check(abort_events == aborts_expected, $sformatf(
          "%0d abort events, expected %0d", abort_events, aborts_expected));
    check(
        (seen_chain >= 30) && (seen_chain_moves >= 3) && (seen_rollback >= 6) &&
              (seen_compact >= 5) && (seen_too_long >= 1) && (move_checks >= 300),
        $sformatf(
        "chain counts: chains %0d, longer chains %0d, rollbacks %0d, compactions %0d, too long %0d, move checks %0d",
        seen_chain,
        seen_chain_moves,
        seen_rollback,
        seen_compact,
        seen_too_long,
        move_checks
        ));
    $display(
        "chains %0d, longer chains %0d, rollbacks %0d, compactions %0d, too long %0d, move checks %0d",
        seen_chain, seen_chain_moves, seen_rollback, seen_compact, seen_too_long, move_checks);
    check(stream_ok, "receipt stream rules");
    check(received == issued, $sformatf("%0d receipts for %0d commands", received, issued));
    check(aged_rules_ok, "aging scan handshake rules");
    check((aged_received == aged_expected) && (aged_events == aged_expected), $sformatf(
          "%0d aged notices and %0d aged events for %0d aged deletes",
          aged_received,
          aged_events,
          aged_expected
          ));
    // the stimulus must keep reaching every case it is meant to cover
    check(
        (seen_stash_add >= 10) && (seen_wide_add >= 50) && (seen_narrow_add >= 50) &&
          (seen_modify >= 20) && (seen_stash_old >= 5) && (seen_same_row >= 5) &&
          (seen_identical >= 10) && (seen_other_lane >= 50) &&
          ((LOG_DEPTH < 2) || (seen_two_rows >= 50)),
        $sformatf(
        "scenario counts: stash add %0d, wide %0d, narrow %0d, modify %0d, stash old %0d, two rows %0d, same row %0d, identical %0d, other lane %0d",
        seen_stash_add,
        seen_wide_add,
        seen_narrow_add,
        seen_modify,
        seen_stash_old,
        seen_two_rows,
        seen_same_row,
        seen_identical,
        seen_other_lane
        ));
    check(
        (seen_bad.size() == 7) && (code_expected[RC_TABLE_FULL] >= 2) &&
          (code_expected[RC_UNCORRECTABLE] >= 4) && (code_expected[RC_NOT_FOUND] >= 100) &&
          ((LOG_DEPTH > 1) || (code_expected[RC_TXN_TOO_LARGE] >= 20)),
        $sformatf("receipt code counts and %0d malformed kinds", seen_bad.size()));
    $display(
        "scenarios: stash add %0d, wide %0d, narrow %0d, modify %0d, stash old %0d, two rows %0d, same row %0d, identical %0d",
        seen_stash_add, seen_wide_add, seen_narrow_add, seen_modify, seen_stash_old, seen_two_rows,
        seen_same_row, seen_identical);
    $display(
        "commands %0d, commits %0d, codes ok %0d full %0d not_found %0d uncorrectable %0d too_large %0d bad %0d",
        issued, commits_expected, code_expected[RC_OK], code_expected[RC_TABLE_FULL],
        code_expected[RC_NOT_FOUND], code_expected[RC_UNCORRECTABLE],
        code_expected[RC_TXN_TOO_LARGE], code_expected[RC_BAD_COMMAND]);
    finish_run();
  end

endmodule
