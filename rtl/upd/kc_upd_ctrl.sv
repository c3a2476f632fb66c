module kc_upd_ctrl
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic tmem_all_init_done,
    input logic lpm_present,
    input logic acl_present,
    input logic audit_present,

    input  logic                   cmd_upd_valid,
    output logic                   cmd_upd_ready,
    input  logic [AXIS_DATA_W-1:0] cmd_upd_data,
    input  logic                   cmd_upd_last,

    output logic                                     upd_rcpt_valid,
    input  logic                                     upd_rcpt_ready,
    output logic [                  AXIS_DATA_W-1:0] upd_rcpt_data,
    output logic                                     upd_rcpt_last,
    input  logic [$clog2(RCPT_FIFO_DEPTH + 1) - 1:0] rcpt_fifo_space,

    output logic [EPOCH_W-1:0] upd_all_epoch,

    input  logic [         1:0] host_upd_seed_we,
    input  logic [  SEED_W-1:0] host_upd_seed_wdata,
    input  logic [         6:0] host_upd_cuckoo_bound,
    output logic [  SEED_W-1:0] upd_all_seed_a,
    output logic [  SEED_W-1:0] upd_all_seed_b,
    output logic                upd_em_gen_a,
    output logic                upd_em_gen_b,
    output logic                upd_em_rehash_active,
    output logic                upd_em_rehash_way,
    output logic [  SEED_W-1:0] upd_em_rehash_seed,
    output logic [EM_ROW_W-1:0] upd_em_rehash_cursor,

    output logic                      upd_tmem_em_mnt_req   [EM_BANKS],
    output logic                      upd_tmem_em_mnt_write [EM_BANKS],
    output logic       [EM_ROW_W-1:0] upd_tmem_em_mnt_row   [EM_BANKS],
    output logic       [EM_SLOTS-1:0] upd_tmem_em_mnt_wmask [EM_BANKS],
    output kc_em_row_t                upd_tmem_em_mnt_wdata [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_gnt   [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_rvalid[EM_BANKS],
    input  kc_em_row_t                tmem_upd_em_mnt_rdata [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] tmem_upd_em_mnt_rerr  [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_wdone [EM_BANKS],

    output logic                              upd_stash_we,
    output logic            [STASH_IDX_W-1:0] upd_stash_idx,
    output kc_stash_entry_t                   upd_stash_entry,
    output logic                              upd_stash_settle,
    output logic                              upd_stash_abort,
    input  kc_stash_entry_t                   stash_upd_entries[STASH_N],

    output logic           upd_hitmem_clr_valid,
    output kc_em_hit_loc_t upd_hitmem_clr_loc,
    output logic           upd_hitmem_clr_wide,

    output logic                          ctrl_scan_idle,
    input  logic                          scan_ctrl_due,
    input  logic                          scan_ctrl_busy,
    input  logic                          scan_ctrl_aged_valid,
    input  kc_em_hit_loc_t                scan_ctrl_aged_loc,
    output logic                          ctrl_scan_aged_ready,
    output logic                          upd_hitmem_move_valid,
    input  logic                          hitmem_upd_move_ready,
    output logic                          upd_hitmem_move_merge,
    output kc_em_hit_loc_t                upd_hitmem_move_src,
    output kc_em_hit_loc_t                upd_hitmem_move_dst,
    output logic                          upd_hitmem_move_wide,
    output logic           [EM_SLOTS-1:0] upd_hitmem_move_guard,

    output logic                                             ctrl_lpm_start,
    output logic                                             ctrl_acl_start,
    output logic                                             ctrl_audit_start,
    output kc_cmd_hdr_t                                      ctrl_all_hdr,
    output logic        [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] ctrl_all_beats,
    output logic                                             ctrl_all_parity,
    output logic        [  LOG_SPACE_W-1:0]                  ctrl_all_log_space,
    input  logic                                             lpm_ctrl_done,
    input  kc_rcode_e                                        lpm_ctrl_code,
    input  logic                                             lpm_ctrl_change,
    input  logic                                             lpm_ctrl_log_valid,
    input  kc_txn_row_t                                      lpm_ctrl_log_row,
    input  logic                                             acl_ctrl_done,
    input  kc_rcode_e                                        acl_ctrl_code,
    input  logic                                             acl_ctrl_change,
    input  logic                                             acl_ctrl_log_valid,
    input  kc_txn_row_t                                      acl_ctrl_log_row,
    input  logic                                             audit_ctrl_done,
    input  kc_rcode_e                                        audit_ctrl_code,
    input  logic        [  AXIS_DATA_W-1:0]                  audit_ctrl_result,

    output logic        ctrl_lpm_settle_valid,
    output logic        ctrl_acl_settle_valid,
    output logic        ctrl_all_settle_abort,
    output kc_txn_row_t ctrl_all_settle_row,
    input  logic        lpm_ctrl_settle_ready,
    input  logic        lpm_ctrl_settle_idle,
    input  logic        acl_ctrl_settle_ready,
    input  logic        acl_ctrl_settle_idle,
    output logic        ctrl_all_txn_settle,
    output logic        ctrl_all_txn_abort,

    output logic               upd_host_busy,
    output logic               upd_host_rehash_paused,
    output logic               upd_host_txn_open,
    output logic [       15:0] upd_host_em_count,
    output logic               upd_host_command,
    output logic [RCODE_N-1:0] upd_host_receipt_code,
    output logic               upd_host_commit,
    output logic               upd_host_abort,
    output logic               upd_host_aged
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_YIELD,
    ST_NOTE,
    ST_EM_PLAN,
    ST_EM_APPLY,
    ST_ENGINE,
    ST_CLOSE,
    ST_COMMIT,
    ST_ABORT,
    ST_WAIT,
    ST_RCPT,
    ST_AGED
  } kc_upd_state_e;

  kc_upd_state_e                        state_q;
  kc_upd_state_e                        state_d;

  // command unit
  logic                                 cmd_ctrl_idle;
  logic                                 cmd_ctrl_head;
  logic                                 cmd_ctrl_valid;
  logic                                 cmd_ctrl_bad;
  kc_upd_cmd_kind_e                     cmd_ctrl_kind;
  kc_cmd_hdr_t                          cmd_all_hdr;
  logic             [EM_KEY_WIDE_W-1:0] cmd_em_key;
  logic                                 cmd_accept;
  logic                                 cmd_release;

  // dispatch
  logic                                 idle;
  logic                                 yield_go;
  logic                                 go_em;
  logic                                 go_engine;
  logic                                 go_audit;
  logic                                 go_commit;
  logic                                 go_abort;
  logic                                 go_close;
  logic                                 go_begin;
  logic                                 go_rehash;
  logic                                 em_start;
  logic                                 note_from_yield_q;

  // command outcome
  kc_rcode_e                            cmd_code;
  logic                                 result_change;
  logic                                 result_inc;
  logic                                 result_dec;
  logic                                 engine_done;
  logic                                 audit_done;
  logic                                 plan_apply;
  logic                                 plan_cancel;

  // transaction unit
  logic                                 txn_ctrl_open;
  logic                                 txn_ctrl_failed;
  logic                                 txn_ctrl_changed;
  logic                                 txn_ctrl_done;
  logic                                 txn_rehash_resume;
  logic                                 txn_result;
  logic                                 txn_result_fail;
  logic             [      EPOCH_W-1:0] epoch;
  logic             [             15:0] em_count;
  logic             [  LOG_SPACE_W-1:0] log_space;
  logic             [  LOG_SPACE_W-1:0] log_space_q;
  logic                                 settle_abort;
  kc_txn_row_t                          settle_row;
  logic                                 settle_em;
  logic                                 txn_settle;
  logic                                 txn_abort;

  logic                                 seed_write_ok;

  // em engine
  logic                                 em_ctrl_plan_valid;
  kc_rcode_e                            em_ctrl_plan_code;
  logic                                 em_ctrl_plan_change;
  logic                                 em_ctrl_plan_count_inc;
  logic                                 em_ctrl_plan_count_dec;
  logic                                 em_ctrl_log_valid;
  logic             [EM_BANK_IDX_W-1:0] em_ctrl_log_bank;
  logic             [     EM_ROW_W-1:0] em_ctrl_log_row;
  logic                                 em_ctrl_apply_done;
  logic                                 em_ctrl_settle_ready;
  logic                                 em_ctrl_settle_idle;

  // background rehash
  logic                                 rehash_start;
  logic                                 rehash_idle;
  logic                                 rehash_notice;
  kc_rcode_e                            rehash_notice_code;
  logic             [             15:0] rehash_notice_info;
  logic                                 rehash_paused;
  logic             [             15:0] rehash_cookie_q;

  // scan turns and aged deletes
  logic                                 turn_hold;
  logic                                 turn_boundary;
  logic                                 turn_quiet;
  logic                                 scan_idle;
  logic                                 aged_take;
  logic                                 aged_q;
  logic                                 aged_done;
  logic                                 aged_keep;
  logic                                 aged_go;
  logic             [EM_KEY_WIDE_W-1:0] aged_key;
  logic                                 aged_wide;
  logic                                 aged_stash;

  // receipt
  logic                                 rcpt_done;
  kc_rcode_e                            rcpt_code;

  // events
  logic                                 command_evt_q;
  logic             [      RCODE_N-1:0] receipt_evt_q;
  logic                                 commit_evt_q;
  logic                                 abort_evt_q;
  logic                                 aged_evt_q;

  assign idle = (state_q == ST_IDLE) && cmd_ctrl_idle;
  assign cmd_accept = (state_q == ST_IDLE) && !rehash_notice && !turn_hold &&
      !(scan_idle && scan_ctrl_aged_valid);
  assign cmd_release = (state_q == ST_RCPT) && rcpt_done && !aged_q;

  kc_upd_cmd u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .tmem_all_init_done(tmem_all_init_done),
      .lpm_present       (lpm_present),
      .acl_present       (acl_present),
      .audit_present     (audit_present),
      .cmd_upd_valid     (cmd_upd_valid),
      .cmd_upd_ready     (cmd_upd_ready),
      .cmd_upd_data      (cmd_upd_data),
      .cmd_upd_last      (cmd_upd_last),
      .ctrl_cmd_accept   (cmd_accept),
      .ctrl_cmd_release  (cmd_release),
      .cmd_ctrl_idle     (cmd_ctrl_idle),
      .cmd_ctrl_head     (cmd_ctrl_head),
      .cmd_ctrl_valid    (cmd_ctrl_valid),
      .cmd_ctrl_bad      (cmd_ctrl_bad),
      .cmd_ctrl_kind     (cmd_ctrl_kind),
      .cmd_all_hdr       (cmd_all_hdr),
      .cmd_all_beats     (ctrl_all_beats),
      .cmd_em_key        (cmd_em_key)
  );

  // a command starts only at a row boundary of the rehash, after any notice it has raised
  assign yield_go = (state_q == ST_YIELD) && rehash_idle && !rehash_notice;

  kc_upd_ctrl_disp u_disp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .audit_present         (audit_present),
      .ctrl_disp_yield_go    (yield_go),
      .ctrl_disp_aged_go     (aged_go),
      .ctrl_disp_plan        (state_q == ST_EM_PLAN),
      .ctrl_disp_engine      (state_q == ST_ENGINE),
      .ctrl_disp_close       (state_q == ST_CLOSE),
      .cmd_ctrl_bad          (cmd_ctrl_bad),
      .cmd_ctrl_kind         (cmd_ctrl_kind),
      .txn_ctrl_open         (txn_ctrl_open),
      .txn_ctrl_failed       (txn_ctrl_failed),
      .txn_ctrl_changed      (txn_ctrl_changed),
      .upd_em_rehash_active  (upd_em_rehash_active),
      .em_ctrl_plan_valid    (em_ctrl_plan_valid),
      .em_ctrl_plan_code     (em_ctrl_plan_code),
      .em_ctrl_plan_change   (em_ctrl_plan_change),
      .em_ctrl_plan_count_inc(em_ctrl_plan_count_inc),
      .em_ctrl_plan_count_dec(em_ctrl_plan_count_dec),
      .lpm_ctrl_done         (lpm_ctrl_done),
      .lpm_ctrl_code         (lpm_ctrl_code),
      .lpm_ctrl_change       (lpm_ctrl_change),
      .acl_ctrl_done         (acl_ctrl_done),
      .acl_ctrl_code         (acl_ctrl_code),
      .acl_ctrl_change       (acl_ctrl_change),
      .audit_ctrl_done       (audit_ctrl_done),
      .audit_ctrl_code       (audit_ctrl_code),
      .go_em                 (go_em),
      .go_engine             (go_engine),
      .go_audit              (go_audit),
      .go_commit             (go_commit),
      .go_abort              (go_abort),
      .go_close              (go_close),
      .go_begin              (go_begin),
      .go_rehash             (go_rehash),
      .em_start_q            (em_start),
      .lpm_start_q           (ctrl_lpm_start),
      .acl_start_q           (ctrl_acl_start),
      .audit_start_q         (ctrl_audit_start),
      .plan_apply            (plan_apply),
      .plan_cancel           (plan_cancel),
      .audit_done            (audit_done),
      .engine_done           (engine_done),
      .rcpt_code_q           (cmd_code),
      .result_change_q       (result_change),
      .result_inc_q          (result_inc),
      .result_dec_q          (result_dec),
      .txn_result            (txn_result),
      .txn_result_fail       (txn_result_fail)
  );

  assign rehash_start = yield_go && go_rehash;

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (aged_take) state_d = ST_AGED;
        else if (rehash_notice && cmd_ctrl_idle) state_d = ST_NOTE;
        else if (cmd_ctrl_valid) state_d = ST_YIELD;
      end
      ST_AGED: if (aged_done) state_d = aged_keep ? ST_EM_PLAN : ST_IDLE;
      ST_YIELD: begin
        if (rehash_idle && rehash_notice) state_d = ST_NOTE;
        else if (yield_go) begin
          if (go_em) state_d = ST_EM_PLAN;
          else if (go_engine || go_audit) state_d = ST_ENGINE;
          else if (go_commit) state_d = ST_COMMIT;
          else if (go_abort) state_d = ST_ABORT;
          else state_d = ST_RCPT;
        end
      end
      ST_NOTE: if (rcpt_done) state_d = note_from_yield_q ? ST_YIELD : ST_IDLE;
      ST_EM_PLAN: begin
        if (plan_apply) state_d = ST_EM_APPLY;
        else if (plan_cancel) state_d = ST_CLOSE;
      end
      ST_EM_APPLY: if (em_ctrl_apply_done) state_d = ST_CLOSE;
      ST_ENGINE: if (engine_done) state_d = ST_CLOSE;
      ST_CLOSE: begin
        // a failed aged delete sends no receipt
        if (!txn_ctrl_open && result_change) state_d = ST_COMMIT;
        else state_d = aged_q ? ST_IDLE : ST_RCPT;
      end
      ST_COMMIT: state_d = ST_WAIT;
      ST_ABORT: state_d = ST_WAIT;
      ST_WAIT: if (txn_ctrl_done) state_d = ST_RCPT;
      ST_RCPT: if (rcpt_done) state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_from_yield_q <= 1'b0;
    end else if ((state_d == ST_NOTE) && (state_q != ST_NOTE)) begin
      note_from_yield_q <= (state_q == ST_YIELD);
    end
  end

  // turns of the aging scan between commands and rehash rows
  assign turn_boundary = (state_q == ST_IDLE) && cmd_ctrl_idle && !txn_ctrl_open && rehash_idle &&
      !rehash_notice && em_ctrl_settle_idle && tmem_all_init_done;
  assign turn_quiet = turn_boundary && (state_d == ST_IDLE) && !cmd_ctrl_head && !aged_take;

  kc_upd_ctrl_turn u_turn (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_turn_open    (txn_ctrl_open),
      .ctrl_turn_boundary(turn_boundary),
      .ctrl_turn_waiting (cmd_upd_valid || (upd_em_rehash_active && !rehash_paused)),
      .ctrl_turn_other   (cmd_ctrl_head || !rehash_idle),
      .ctrl_turn_quiet   (turn_quiet),
      .scan_ctrl_due     (scan_ctrl_due),
      .scan_ctrl_busy    (scan_ctrl_busy),
      .turn_ctrl_hold    (turn_hold),
      .ctrl_scan_idle    (scan_idle)
  );

  // aged deletes, only while the controller was idle for a whole cycle
  assign aged_take = scan_idle && scan_ctrl_aged_valid;
  assign aged_go   = (state_q == ST_AGED) && aged_done && aged_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_q <= 1'b0;
    end else if (aged_take || ((state_q != ST_IDLE) && (state_d == ST_IDLE))) begin
      aged_q <= aged_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rehash_cookie_q <= '0;
    end else if (rehash_start) begin
      rehash_cookie_q <= cmd_all_hdr.cookie;
    end
  end

  kc_upd_txn #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_txn (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lpm_present              (lpm_present),
      .acl_present              (acl_present),
      .ctrl_txn_begin           (yield_go && go_begin),
      .ctrl_txn_begin_aon       (cmd_all_hdr.flags[FLAG_ALL_OR_NOTHING]),
      .ctrl_txn_result          (txn_result),
      .ctrl_txn_result_fail     (txn_result_fail),
      .ctrl_txn_result_change   ((state_q == ST_CLOSE) && result_change),
      .ctrl_txn_result_inc      ((state_q == ST_CLOSE) && result_inc),
      .ctrl_txn_result_dec      ((state_q == ST_CLOSE) && result_dec),
      .ctrl_txn_result_em_delete(aged_q || (cmd_all_hdr.opcode == OP_EM_DELETE)),
      .ctrl_txn_commit          (state_q == ST_COMMIT),
      .ctrl_txn_abort           (state_q == ST_ABORT),
      .ctrl_txn_close           (yield_go && go_close),
      .txn_ctrl_open            (txn_ctrl_open),
      .txn_ctrl_failed          (txn_ctrl_failed),
      .txn_ctrl_changed         (txn_ctrl_changed),
      .txn_ctrl_done            (txn_ctrl_done),
      .txn_rehash_resume        (txn_rehash_resume),
      .txn_all_epoch            (epoch),
      .txn_host_em_count        (em_count),
      .txn_all_log_space        (log_space),
      .em_txn_log_valid         (em_ctrl_log_valid),
      .em_txn_log_bank          (em_ctrl_log_bank),
      .em_txn_log_row           (em_ctrl_log_row),
      .lpm_txn_log_valid        (lpm_present && lpm_ctrl_log_valid),
      .lpm_txn_log_row          (lpm_ctrl_log_row),
      .acl_txn_log_valid        (acl_present && acl_ctrl_log_valid),
      .acl_txn_log_row          (acl_ctrl_log_row),
      .txn_all_settle_abort     (settle_abort),
      .txn_all_settle_row       (settle_row),
      .txn_em_settle_valid      (settle_em),
      .txn_lpm_settle_valid     (ctrl_lpm_settle_valid),
      .txn_acl_settle_valid     (ctrl_acl_settle_valid),
      .em_txn_settle_ready      (em_ctrl_settle_ready),
      .em_txn_settle_idle       (em_ctrl_settle_idle),
      .lpm_txn_settle_ready     (lpm_ctrl_settle_ready),
      .lpm_txn_settle_idle      (lpm_ctrl_settle_idle),
      .acl_txn_settle_ready     (acl_ctrl_settle_ready),
      .acl_txn_settle_idle      (acl_ctrl_settle_idle),
      .txn_all_txn_settle       (txn_settle),
      .txn_all_txn_abort        (txn_abort)
  );

  // the free log rows an engine sees stay fixed while its own rows are appended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_space_q <= LOG_SPACE_W'(LOG_DEPTH);
    end else if (yield_go || aged_go) begin
      log_space_q <= log_space;
    end
  end

  // seeds
  assign seed_write_ok = idle && !txn_ctrl_open && (em_count == '0) && !upd_em_rehash_active &&
      rehash_idle;

  kc_upd_ctrl_rcpt u_rcpt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_rcpt_cmd         (state_q == ST_RCPT),
      .ctrl_rcpt_note        (state_q == ST_NOTE),
      .ctrl_rcpt_aged        (aged_q),
      .ctrl_rcpt_load        (yield_go),
      .ctrl_rcpt_audit       (audit_done && (audit_ctrl_code == RC_OK)),
      .ctrl_rcpt_audit_result(audit_ctrl_result),
      .ctrl_rcpt_aged_load   (aged_go),
      .ctrl_rcpt_aged_key    (aged_key),
      .ctrl_rcpt_aged_wide   (aged_wide),
      .ctrl_rcpt_aged_stash  (aged_stash),
      .ctrl_rcpt_opcode      (cmd_all_hdr.opcode),
      .ctrl_rcpt_code        (cmd_code),
      .ctrl_rcpt_cookie      (cmd_all_hdr.cookie),
      .ctrl_rcpt_epoch       (epoch),
      .ctrl_rcpt_note_code   (rehash_notice_code),
      .ctrl_rcpt_note_cookie (rehash_cookie_q),
      .ctrl_rcpt_note_info   (rehash_notice_info),
      .upd_rcpt_valid        (upd_rcpt_valid),
      .upd_rcpt_ready        (upd_rcpt_ready),
      .upd_rcpt_data         (upd_rcpt_data),
      .upd_rcpt_last         (upd_rcpt_last),
      .rcpt_fifo_space       (rcpt_fifo_space),
      .rcpt_ctrl_done        (rcpt_done),
      .rcpt_ctrl_code        (rcpt_code)
  );

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_evt_q <= 1'b0;
      receipt_evt_q <= '0;
      commit_evt_q  <= 1'b0;
      abort_evt_q   <= 1'b0;
      aged_evt_q    <= 1'b0;
    end else begin
      command_evt_q <= cmd_ctrl_head;
      receipt_evt_q <= rcpt_done ? (RCODE_N'(1) << rcpt_code) : '0;
      commit_evt_q  <= (state_q == ST_COMMIT);
      abort_evt_q   <= (state_q == ST_ABORT);
      aged_evt_q    <= rcpt_done && aged_q;
    end
  end

  // outputs
  assign upd_all_epoch          = epoch;
  assign upd_stash_settle       = txn_settle;
  assign upd_stash_abort        = txn_abort;
  assign upd_host_busy          = !idle;
  assign upd_host_rehash_paused = rehash_paused;
  assign upd_host_txn_open      = txn_ctrl_open;
  assign upd_host_em_count      = em_count;
  assign upd_host_command       = command_evt_q;
  assign upd_host_receipt_code  = receipt_evt_q;
  assign upd_host_commit        = commit_evt_q;
  assign upd_host_abort         = abort_evt_q;
  assign upd_host_aged          = aged_evt_q;
  assign ctrl_scan_idle         = scan_idle;
  assign ctrl_scan_aged_ready   = scan_idle;

  assign ctrl_all_hdr           = cmd_all_hdr;
  assign ctrl_all_parity        = !epoch[0];
  assign ctrl_all_log_space     = log_space_q;
  assign ctrl_all_settle_abort  = settle_abort;
  assign ctrl_all_settle_row    = settle_row;
  assign ctrl_all_txn_settle    = txn_settle;
  assign ctrl_all_txn_abort     = txn_abort;

  // exact-match engine, background rehash and aged reads on the em table
  kc_upd_ctrl_em u_em (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_em_start          (em_start),
      .ctrl_em_delete         (aged_q || (cmd_all_hdr.opcode == OP_EM_DELETE)),
      .ctrl_em_wide           (aged_q ? aged_wide : cmd_all_hdr.flags[FLAG_EM_WIDE]),
      .ctrl_em_static         (!aged_q && cmd_all_hdr.flags[FLAG_EM_STATIC]),
      .ctrl_em_result         (cmd_all_hdr.arg[EM_RESULT_W-1:0]),
      .ctrl_em_key            (aged_q ? aged_key : cmd_em_key),
      .ctrl_em_parity         (epoch[0]),
      .ctrl_em_log_space      (log_space_q),
      .host_upd_cuckoo_bound  (host_upd_cuckoo_bound),
      .em_ctrl_plan_valid     (em_ctrl_plan_valid),
      .em_ctrl_plan_code      (em_ctrl_plan_code),
      .em_ctrl_plan_change    (em_ctrl_plan_change),
      .em_ctrl_plan_count_inc (em_ctrl_plan_count_inc),
      .em_ctrl_plan_count_dec (em_ctrl_plan_count_dec),
      .ctrl_em_apply          (plan_apply),
      .ctrl_em_cancel         (plan_cancel),
      .em_ctrl_log_valid      (em_ctrl_log_valid),
      .em_ctrl_log_bank       (em_ctrl_log_bank),
      .em_ctrl_log_row        (em_ctrl_log_row),
      .em_ctrl_apply_done     (em_ctrl_apply_done),
      .ctrl_em_settle_valid   (settle_em),
      .ctrl_em_settle_abort   (settle_abort),
      .ctrl_em_settle_bank    (EM_BANK_IDX_W'(settle_row.bank)),
      .ctrl_em_settle_row     (EM_ROW_W'(settle_row.row)),
      .em_ctrl_settle_ready   (em_ctrl_settle_ready),
      .em_ctrl_settle_idle    (em_ctrl_settle_idle),
      .ctrl_rehash_start      (rehash_start),
      .ctrl_rehash_way        (cmd_all_hdr.flags[0]),
      .ctrl_rehash_seed       (cmd_all_hdr.arg),
      .ctrl_rehash_hold       (!idle || txn_ctrl_open || turn_hold),
      .ctrl_rehash_resume     (txn_rehash_resume),
      .ctrl_rehash_notice_take((state_q == ST_NOTE) && rcpt_done),
      .rehash_ctrl_idle       (rehash_idle),
      .rehash_ctrl_notice     (rehash_notice),
      .rehash_ctrl_notice_code(rehash_notice_code),
      .rehash_ctrl_notice_info(rehash_notice_info),
      .rehash_ctrl_paused     (rehash_paused),
      .upd_em_gen_a           (upd_em_gen_a),
      .upd_em_gen_b           (upd_em_gen_b),
      .upd_em_rehash_active   (upd_em_rehash_active),
      .upd_em_rehash_way      (upd_em_rehash_way),
      .upd_em_rehash_seed     (upd_em_rehash_seed),
      .upd_em_rehash_cursor   (upd_em_rehash_cursor),
      .host_upd_seed_we       (host_upd_seed_we),
      .host_upd_seed_wdata    (host_upd_seed_wdata),
      .ctrl_seed_write_ok     (seed_write_ok),
      .upd_all_seed_a         (upd_all_seed_a),
      .upd_all_seed_b         (upd_all_seed_b),
      .ctrl_aged_take         (aged_take),
      .scan_ctrl_aged_loc     (scan_ctrl_aged_loc),
      .aged_ctrl_done         (aged_done),
      .aged_ctrl_keep         (aged_keep),
      .aged_ctrl_key          (aged_key),
      .aged_ctrl_wide         (aged_wide),
      .aged_ctrl_stash        (aged_stash),
      .upd_tmem_em_mnt_req    (upd_tmem_em_mnt_req),
      .upd_tmem_em_mnt_write  (upd_tmem_em_mnt_write),
      .upd_tmem_em_mnt_row    (upd_tmem_em_mnt_row),
      .upd_tmem_em_mnt_wmask  (upd_tmem_em_mnt_wmask),
      .upd_tmem_em_mnt_wdata  (upd_tmem_em_mnt_wdata),
      .tmem_upd_em_mnt_gnt    (tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid (tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata  (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr   (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_wdone  (tmem_upd_em_mnt_wdone),
      .upd_stash_we           (upd_stash_we),
      .upd_stash_idx          (upd_stash_idx),
      .upd_stash_entry        (upd_stash_entry),
      .stash_upd_entries      (stash_upd_entries),
      .upd_hitmem_clr_valid   (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc     (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide    (upd_hitmem_clr_wide),
      .upd_hitmem_move_valid  (upd_hitmem_move_valid),
      .hitmem_upd_move_ready  (hitmem_upd_move_ready),
      .upd_hitmem_move_merge  (upd_hitmem_move_merge),
      .upd_hitmem_move_src    (upd_hitmem_move_src),
      .upd_hitmem_move_dst    (upd_hitmem_move_dst),
      .upd_hitmem_move_wide   (upd_hitmem_move_wide),
      .upd_hitmem_move_guard  (upd_hitmem_move_guard)
  );

endmodule
