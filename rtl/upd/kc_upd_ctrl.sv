module kc_upd_ctrl
  import kc_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic tmem_all_init_done,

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

    output logic               upd_host_busy,
    output logic               upd_host_rehash_paused,
    output logic               upd_host_txn_open,
    output logic [       15:0] upd_host_em_count,
    output logic               upd_host_command,
    output logic [RCODE_N-1:0] upd_host_receipt_code,
    output logic               upd_host_commit,
    output logic               upd_host_abort
);

  localparam int LOG_IDX_W = (LOG_DEPTH > 1) ? $clog2(LOG_DEPTH) : 1;
  localparam int LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int LOG_SUM_W = LOG_CNT_W + 1;
  localparam int LOG_BANK_W = 5;
  localparam int LOG_ROW_W = 13;
  localparam int PLAN_ROWS_W = $clog2(EM_CAND + 1);
  localparam int DRAIN_W = $clog2(LOOKUP_LATENCY);
  localparam int BEAT_W = 2;
  localparam int EM_COUNT_W = 16;
  localparam int NARROW_PAD_W = AXIS_DATA_W - (EM_KEY_NARROW_W - AXIS_DATA_W);
  localparam int WIDE_TAIL_W = EM_KEY_WIDE_W - 2 * AXIS_DATA_W;

  typedef enum logic [3:0] {
    ST_HEAD,
    ST_KEY,
    ST_EXEC,
    ST_APPLY,
    ST_COMMIT,
    ST_DRAIN,
    ST_SETTLE,
    ST_RCPT,
    ST_DISCARD,
    ST_YIELD,
    ST_NOTE
  } kc_upd_state_e;

  kc_upd_state_e state_q;
  kc_upd_state_e state_d;

  // command assembly
  logic beat_take;
  logic head_em;
  logic head_rehash;
  logic cmd_rehash;
  logic head_wide;
  logic [BEAT_W-1:0] beat_last_idx;
  logic key_pad_bad;
  logic key_beat_final;
  logic cmd_good;
  logic cmd_bad;
  logic cmd_resync;

  kc_cmd_hdr_t cmd_hdr_q;
  kc_cmd_hdr_t cmd_hdr_in;
  logic [BEAT_W-1:0] beat_idx_q;
  logic [EM_KEY_WIDE_W-1:0] cmd_key_q;
  logic resync_q;
  logic em_start_q;
  logic yield_em_q;
  logic yield_rehash_q;
  logic yield_go;
  logic note_from_yield_q;

  // plan and transaction
  logic [LOG_SUM_W-1:0] log_need;
  logic plan_too_large;
  logic plan_apply;
  logic plan_cancel;
  kc_rcode_e rcpt_code_q;
  logic count_inc_q;
  logic count_dec_q;
  logic txn_open_q;
  logic [DRAIN_W-1:0] drain_q;
  logic drain_done;
  logic settle_done;

  // committed state
  logic [EPOCH_W-1:0] epoch_q;
  logic [EM_COUNT_W-1:0] em_count_q;
  logic [SEED_W-1:0] seed_a_q;
  logic [SEED_W-1:0] seed_b_q;
  logic seed_write_ok;

  // row log
  kc_txn_row_t log_rows_q[LOG_DEPTH];
  logic [LOG_CNT_W-1:0] log_count_q;
  logic [LOG_CNT_W-1:0] log_rd_ptr_q;
  kc_txn_row_t log_wr_row;
  logic settle_valid_q;
  kc_txn_row_t settle_row_q;
  logic settle_stash_q;
  logic settle_em;
  logic settle_ready;

  // em engine
  logic em_ctrl_plan_valid;
  kc_rcode_e em_ctrl_plan_code;
  logic em_ctrl_plan_change;
  logic [PLAN_ROWS_W-1:0] em_ctrl_plan_rows;
  logic em_ctrl_plan_count_inc;
  logic em_ctrl_plan_count_dec;
  logic em_ctrl_log_valid;
  logic [EM_BANK_IDX_W-1:0] em_ctrl_log_bank;
  logic [EM_ROW_W-1:0] em_ctrl_log_row;
  logic em_ctrl_apply_done;
  logic em_ctrl_settle_ready;
  logic em_ctrl_settle_idle;

  // background rehash
  logic rehash_start;
  logic rehash_resume;
  logic rehash_idle;
  logic rehash_notice;
  kc_rcode_e rehash_notice_code;
  logic [15:0] rehash_notice_info;
  logic rehash_done;
  logic rehash_paused;
  logic [15:0] rehash_cookie_q;

  // maintenance ports of the command and of the rehash
  logic em_tmem_mnt_req[EM_BANKS];
  logic em_tmem_mnt_write[EM_BANKS];
  logic [EM_ROW_W-1:0] em_tmem_mnt_row[EM_BANKS];
  logic [EM_SLOTS-1:0] em_tmem_mnt_wmask[EM_BANKS];
  kc_em_row_t em_tmem_mnt_wdata[EM_BANKS];
  logic tmem_em_mnt_gnt[EM_BANKS];
  logic tmem_em_mnt_rvalid[EM_BANKS];
  logic tmem_em_mnt_wdone[EM_BANKS];
  logic rehash_tmem_mnt_req[EM_BANKS];
  logic rehash_tmem_mnt_write[EM_BANKS];
  logic [EM_ROW_W-1:0] rehash_tmem_mnt_row[EM_BANKS];
  logic [EM_SLOTS-1:0] rehash_tmem_mnt_wmask[EM_BANKS];
  kc_em_row_t rehash_tmem_mnt_wdata[EM_BANKS];
  logic em_hitmem_clr_valid;
  kc_em_hit_loc_t em_hitmem_clr_loc;
  logic em_hitmem_clr_wide;
  logic rehash_hitmem_clr_valid;
  kc_em_hit_loc_t rehash_hitmem_clr_loc;
  logic rehash_hitmem_clr_wide;

  // receipt
  logic rcpt_valid_q;
  logic rcpt_take;
  kc_rcpt_hdr_t rcpt_hdr;

  // events
  logic command_evt_q;
  logic [RCODE_N-1:0] receipt_evt_q;
  logic commit_evt_q;

  // beat decode
  assign cmd_upd_ready = tmem_all_init_done &&
      (((state_q == ST_HEAD) && !rehash_notice) || (state_q == ST_KEY) || (state_q == ST_DISCARD));
  assign beat_take = cmd_upd_valid && cmd_upd_ready;
  assign cmd_hdr_in = kc_cmd_hdr_t'(cmd_upd_data);

  assign head_em = (cmd_hdr_in.opcode == OP_EM_INSERT) || (cmd_hdr_in.opcode == OP_EM_DELETE);
  assign head_rehash = (cmd_hdr_in.opcode == OP_REHASH);
  assign head_wide = cmd_hdr_q.flags[FLAG_EM_WIDE];
  assign beat_last_idx = head_wide ? BEAT_W'(3) : BEAT_W'(2);
  assign key_beat_final = (beat_idx_q == beat_last_idx);
  assign key_pad_bad = head_wide ? (|cmd_upd_data[AXIS_DATA_W-1:WIDE_TAIL_W]) :
      (|cmd_upd_data[AXIS_DATA_W-1:AXIS_DATA_W-NARROW_PAD_W]);

  always_comb begin
    cmd_good   = 1'b0;
    cmd_bad    = 1'b0;
    cmd_resync = 1'b0;
    cmd_rehash = 1'b0;
    if (beat_take && (state_q == ST_HEAD) && head_rehash) begin
      cmd_rehash = cmd_upd_last;
      cmd_bad    = !cmd_upd_last;
      cmd_resync = !cmd_upd_last;
    end else if (beat_take && (state_q == ST_HEAD)) begin
      if (!head_em || cmd_upd_last) begin
        cmd_bad    = 1'b1;
        cmd_resync = !cmd_upd_last;
      end
    end else if (beat_take && (state_q == ST_KEY)) begin
      if (key_beat_final) begin
        cmd_good   = cmd_upd_last && !key_pad_bad;
        cmd_bad    = !cmd_good;
        cmd_resync = !cmd_upd_last;
      end else begin
        cmd_bad = cmd_upd_last;
      end
    end
  end

  // transaction row log check
  assign log_need = LOG_SUM_W'(log_count_q) + LOG_SUM_W'(em_ctrl_plan_rows);
  assign plan_too_large = em_ctrl_plan_change && (log_need > LOG_SUM_W'(LOG_DEPTH));
  assign plan_apply = (state_q == ST_EXEC) && em_ctrl_plan_valid && (em_ctrl_plan_code == RC_OK) &&
      em_ctrl_plan_change && !plan_too_large;
  assign plan_cancel = (state_q == ST_EXEC) && em_ctrl_plan_valid && !plan_apply;

  assign drain_done = (drain_q == '0);
  assign settle_em = settle_valid_q && (settle_row_q.table_id == TBL_EM);
  assign settle_ready = (settle_row_q.table_id == TBL_EM) ? em_ctrl_settle_ready : 1'b1;
  assign settle_done = (state_q == ST_SETTLE) && (log_rd_ptr_q == log_count_q) && !settle_valid_q &&
      em_ctrl_settle_idle;
  assign rcpt_take = rcpt_valid_q && upd_rcpt_ready;

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_HEAD: begin
        if (rehash_notice) state_d = ST_NOTE;
        else if (cmd_bad || cmd_rehash) state_d = ST_YIELD;
        else if (beat_take) state_d = ST_KEY;
      end
      ST_KEY: if (cmd_good || cmd_bad) state_d = ST_YIELD;
      ST_YIELD: begin
        if (rehash_idle && rehash_notice) state_d = ST_NOTE;
        else if (yield_go) state_d = yield_em_q ? ST_EXEC : ST_RCPT;
      end
      ST_NOTE: if (rcpt_take) state_d = note_from_yield_q ? ST_YIELD : ST_HEAD;
      ST_EXEC: begin
        if (plan_apply) state_d = ST_APPLY;
        else if (plan_cancel) state_d = ST_RCPT;
      end
      ST_APPLY: if (em_ctrl_apply_done) state_d = ST_COMMIT;
      ST_COMMIT: state_d = ST_DRAIN;
      ST_DRAIN: if (drain_done) state_d = ST_SETTLE;
      ST_SETTLE: if (settle_done) state_d = ST_RCPT;
      ST_RCPT: if (rcpt_take) state_d = resync_q ? ST_DISCARD : ST_HEAD;
      ST_DISCARD: if (beat_take && cmd_upd_last) state_d = ST_HEAD;
      default: state_d = ST_HEAD;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_HEAD;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // command header and key beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_hdr_q  <= '0;
      beat_idx_q <= '0;
      resync_q   <= 1'b0;
    end else if (beat_take && (state_q != ST_DISCARD)) begin
      if (state_q == ST_HEAD) begin
        cmd_hdr_q  <= cmd_hdr_in;
        beat_idx_q <= BEAT_W'(1);
      end else begin
        beat_idx_q <= beat_idx_q + 1'b1;
      end
      resync_q <= cmd_resync;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && (state_q == ST_HEAD)) begin
      cmd_key_q <= '0;
    end else if (beat_take && (state_q == ST_KEY)) begin
      unique case (beat_idx_q)
        BEAT_W'(1): cmd_key_q[AXIS_DATA_W-1:0] <= cmd_upd_data;
        BEAT_W'(2): begin
          cmd_key_q[2*AXIS_DATA_W-1:AXIS_DATA_W] <= head_wide ? cmd_upd_data :
              {{NARROW_PAD_W{1'b0}}, cmd_upd_data[AXIS_DATA_W-NARROW_PAD_W-1:0]};
        end
        default: cmd_key_q[EM_KEY_WIDE_W-1:2*AXIS_DATA_W] <= cmd_upd_data[WIDE_TAIL_W-1:0];
      endcase
    end
  end

  // a command starts only at a row boundary of the rehash, after any notice it has raised
  assign yield_go = (state_q == ST_YIELD) && rehash_idle && !rehash_notice;
  assign rehash_start = yield_go && yield_rehash_q && !upd_em_rehash_active;
  assign rehash_resume = (state_q == ST_COMMIT) && (cmd_hdr_q.opcode == OP_EM_DELETE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      yield_em_q     <= 1'b0;
      yield_rehash_q <= 1'b0;
    end else if (cmd_good || cmd_bad || cmd_rehash) begin
      yield_em_q     <= cmd_good;
      yield_rehash_q <= cmd_rehash;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_from_yield_q <= 1'b0;
    end else if ((state_d == ST_NOTE) && (state_q != ST_NOTE)) begin
      note_from_yield_q <= (state_q == ST_YIELD);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_start_q <= 1'b0;
    end else if ((yield_go && yield_em_q) || em_start_q) begin
      em_start_q <= yield_go && yield_em_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rehash_cookie_q <= '0;
    end else if (rehash_start) begin
      rehash_cookie_q <= cmd_hdr_q.cookie;
    end
  end

  // plan outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_code_q <= RC_OK;
      count_inc_q <= 1'b0;
      count_dec_q <= 1'b0;
    end else if (cmd_bad) begin
      rcpt_code_q <= RC_BAD_COMMAND;
      count_inc_q <= 1'b0;
      count_dec_q <= 1'b0;
    end else if (yield_go && yield_rehash_q) begin
      rcpt_code_q <= upd_em_rehash_active ? RC_BAD_COMMAND : RC_OK;
      count_inc_q <= 1'b0;
      count_dec_q <= 1'b0;
    end else if ((state_q == ST_EXEC) && em_ctrl_plan_valid) begin
      rcpt_code_q <= plan_too_large ? RC_TXN_TOO_LARGE : em_ctrl_plan_code;
      count_inc_q <= plan_apply && em_ctrl_plan_count_inc;
      count_dec_q <= plan_apply && em_ctrl_plan_count_dec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txn_open_q <= 1'b0;
    end else if (plan_apply || (state_q == ST_COMMIT)) begin
      txn_open_q <= plan_apply;
    end
  end

  // commit and drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q    <= '0;
      em_count_q <= '0;
    end else if (state_q == ST_COMMIT) begin
      epoch_q    <= epoch_q + 1'b1;
      em_count_q <= em_count_q + EM_COUNT_W'(count_inc_q) - EM_COUNT_W'(count_dec_q);
    end
  end

  // the drain covers a whole pipe latency, so no lookup stamped with the old epoch is left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if ((state_q == ST_COMMIT) || (state_q == ST_DRAIN)) begin
      drain_q <= (state_q == ST_COMMIT) ? DRAIN_W'(LOOKUP_LATENCY - 1) : drain_q - 1'b1;
    end
  end

  // seeds
  assign seed_write_ok = (state_q == ST_HEAD) && (em_count_q == '0) && !upd_em_rehash_active &&
      rehash_idle;

  // the way's seed takes the new value at the edge where the rehash ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_a_q <= EM_SEED_A_RESET;
    end else if (rehash_done && !upd_em_rehash_way) begin
      seed_a_q <= upd_em_rehash_seed;
    end else if (seed_write_ok && host_upd_seed_we[0]) begin
      seed_a_q <= host_upd_seed_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_b_q <= EM_SEED_B_RESET;
    end else if (rehash_done && upd_em_rehash_way) begin
      seed_b_q <= upd_em_rehash_seed;
    end else if (seed_write_ok && host_upd_seed_we[1]) begin
      seed_b_q <= host_upd_seed_wdata;
    end
  end

  // row log append
  always_comb begin
    log_wr_row          = '0;
    log_wr_row.table_id = TBL_EM;
    log_wr_row.bank     = LOG_BANK_W'(em_ctrl_log_bank);
    log_wr_row.row      = LOG_ROW_W'(em_ctrl_log_row);
  end

  always_ff @(posedge clk) begin
    if (em_ctrl_log_valid) begin
      log_rows_q[LOG_IDX_W'(log_count_q)] <= log_wr_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count_q <= '0;
    end else if (em_ctrl_log_valid || settle_done) begin
      log_count_q <= settle_done ? '0 : log_count_q + 1'b1;
    end
  end

  // settle walk over the log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_ptr_q   <= '0;
      settle_valid_q <= 1'b0;
    end else if (state_q == ST_SETTLE) begin
      if (settle_done) begin
        log_rd_ptr_q <= '0;
      end else if (!settle_valid_q || settle_ready) begin
        settle_valid_q <= (log_rd_ptr_q != log_count_q);
        if (log_rd_ptr_q != log_count_q) begin
          log_rd_ptr_q <= log_rd_ptr_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == ST_SETTLE) && (!settle_valid_q || settle_ready)) begin
      settle_row_q <= log_rows_q[LOG_IDX_W'(log_rd_ptr_q)];
    end
  end

  // flop arrays settle in one cycle as the row walk starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_stash_q <= 1'b0;
    end else if (((state_q == ST_DRAIN) && drain_done) || settle_stash_q) begin
      settle_stash_q <= (state_q == ST_DRAIN) && drain_done;
    end
  end

  // receipt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_valid_q <= 1'b0;
    end else if ((state_q == ST_RCPT) || (state_q == ST_NOTE)) begin
      if (rcpt_take) begin
        rcpt_valid_q <= 1'b0;
      end else if (!rcpt_valid_q && (rcpt_fifo_space != '0)) begin
        rcpt_valid_q <= 1'b1;
      end
    end
  end

  always_comb begin
    rcpt_hdr        = '0;
    rcpt_hdr.opcode = cmd_hdr_q.opcode;
    rcpt_hdr.code   = rcpt_code_q;
    rcpt_hdr.cookie = cmd_hdr_q.cookie;
    rcpt_hdr.epoch  = epoch_q;
    if (state_q == ST_NOTE) begin
      rcpt_hdr.opcode = OP_REHASH;
      rcpt_hdr.code   = rehash_notice_code;
      rcpt_hdr.cookie = rehash_cookie_q;
      rcpt_hdr.info   = rehash_notice_info;
    end
  end

  assign upd_rcpt_valid = rcpt_valid_q;
  assign upd_rcpt_data  = rcpt_hdr;
  assign upd_rcpt_last  = 1'b1;

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_evt_q <= 1'b0;
      receipt_evt_q <= '0;
      commit_evt_q  <= 1'b0;
    end else begin
      command_evt_q <= beat_take && (state_q == ST_HEAD);
      receipt_evt_q <= rcpt_take ? (RCODE_N'(1) << rcpt_hdr.code) : '0;
      commit_evt_q  <= (state_q == ST_COMMIT);
    end
  end

  // outputs
  assign upd_all_epoch          = epoch_q;
  assign upd_all_seed_a         = seed_a_q;
  assign upd_all_seed_b         = seed_b_q;
  assign upd_stash_settle       = settle_stash_q;
  assign upd_stash_abort        = 1'b0;
  assign upd_host_busy          = (state_q != ST_HEAD);
  assign upd_host_rehash_paused = rehash_paused;
  assign upd_host_txn_open      = txn_open_q;
  assign upd_host_em_count      = em_count_q;
  assign upd_host_command       = command_evt_q;
  assign upd_host_receipt_code  = receipt_evt_q;
  assign upd_host_commit        = commit_evt_q;
  assign upd_host_abort         = 1'b0;

  kc_upd_em u_em (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_em_start         (em_start_q),
      .ctrl_em_delete        (cmd_hdr_q.opcode == OP_EM_DELETE),
      .ctrl_em_wide          (head_wide),
      .ctrl_em_static        (cmd_hdr_q.flags[FLAG_EM_STATIC]),
      .ctrl_em_result        (cmd_hdr_q.arg[EM_RESULT_W-1:0]),
      .ctrl_em_key           (cmd_key_q),
      .ctrl_em_parity        (epoch_q[0]),
      .ctrl_em_seed_a        (seed_a_q),
      .ctrl_em_seed_b        (seed_b_q),
      .ctrl_em_gen_a         (upd_em_gen_a),
      .ctrl_em_gen_b         (upd_em_gen_b),
      .ctrl_em_rehash_active (upd_em_rehash_active),
      .ctrl_em_rehash_way    (upd_em_rehash_way),
      .ctrl_em_rehash_seed   (upd_em_rehash_seed),
      .ctrl_em_rehash_cursor (upd_em_rehash_cursor),
      .ctrl_em_bound         (host_upd_cuckoo_bound),
      .em_ctrl_plan_valid    (em_ctrl_plan_valid),
      .em_ctrl_plan_code     (em_ctrl_plan_code),
      .em_ctrl_plan_change   (em_ctrl_plan_change),
      .em_ctrl_plan_rows     (em_ctrl_plan_rows),
      .em_ctrl_plan_count_inc(em_ctrl_plan_count_inc),
      .em_ctrl_plan_count_dec(em_ctrl_plan_count_dec),
      .ctrl_em_apply         (plan_apply),
      .ctrl_em_cancel        (plan_cancel),
      .em_ctrl_log_valid     (em_ctrl_log_valid),
      .em_ctrl_log_bank      (em_ctrl_log_bank),
      .em_ctrl_log_row       (em_ctrl_log_row),
      .em_ctrl_apply_done    (em_ctrl_apply_done),
      .ctrl_em_settle_valid  (settle_em),
      .ctrl_em_settle_bank   (EM_BANK_IDX_W'(settle_row_q.bank)),
      .ctrl_em_settle_row    (EM_ROW_W'(settle_row_q.row)),
      .em_ctrl_settle_ready  (em_ctrl_settle_ready),
      .em_ctrl_settle_idle   (em_ctrl_settle_idle),
      .upd_tmem_em_mnt_req   (em_tmem_mnt_req),
      .upd_tmem_em_mnt_write (em_tmem_mnt_write),
      .upd_tmem_em_mnt_row   (em_tmem_mnt_row),
      .upd_tmem_em_mnt_wmask (em_tmem_mnt_wmask),
      .upd_tmem_em_mnt_wdata (em_tmem_mnt_wdata),
      .tmem_upd_em_mnt_gnt   (tmem_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid(tmem_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr  (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_wdone (tmem_em_mnt_wdone),
      .upd_stash_we          (upd_stash_we),
      .upd_stash_idx         (upd_stash_idx),
      .upd_stash_entry       (upd_stash_entry),
      .stash_upd_entries     (stash_upd_entries),
      .upd_hitmem_clr_valid  (em_hitmem_clr_valid),
      .upd_hitmem_clr_loc    (em_hitmem_clr_loc),
      .upd_hitmem_clr_wide   (em_hitmem_clr_wide)
  );

  kc_upd_rehash u_rehash (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_rehash_start      (rehash_start),
      .ctrl_rehash_way        (cmd_hdr_q.flags[0]),
      .ctrl_rehash_seed       (cmd_hdr_q.arg),
      .ctrl_rehash_hold       (state_q != ST_HEAD),
      .ctrl_rehash_resume     (rehash_resume),
      .ctrl_rehash_notice_take((state_q == ST_NOTE) && rcpt_take),
      .rehash_ctrl_idle       (rehash_idle),
      .rehash_ctrl_notice     (rehash_notice),
      .rehash_ctrl_notice_code(rehash_notice_code),
      .rehash_ctrl_notice_info(rehash_notice_info),
      .rehash_ctrl_done       (rehash_done),
      .rehash_ctrl_paused     (rehash_paused),
      .rehash_all_active      (upd_em_rehash_active),
      .rehash_all_way         (upd_em_rehash_way),
      .rehash_all_seed        (upd_em_rehash_seed),
      .rehash_all_cursor      (upd_em_rehash_cursor),
      .rehash_all_gen_a       (upd_em_gen_a),
      .rehash_all_gen_b       (upd_em_gen_b),
      .rehash_tmem_mnt_req    (rehash_tmem_mnt_req),
      .rehash_tmem_mnt_write  (rehash_tmem_mnt_write),
      .rehash_tmem_mnt_row    (rehash_tmem_mnt_row),
      .rehash_tmem_mnt_wmask  (rehash_tmem_mnt_wmask),
      .rehash_tmem_mnt_wdata  (rehash_tmem_mnt_wdata),
      .tmem_upd_em_mnt_gnt    (tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid (tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata  (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr   (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_wdone  (tmem_upd_em_mnt_wdone),
      .rehash_hitmem_clr_valid(rehash_hitmem_clr_valid),
      .rehash_hitmem_clr_loc  (rehash_hitmem_clr_loc),
      .rehash_hitmem_clr_wide (rehash_hitmem_clr_wide)
  );

  // the rehash owns the ports between its row start and its row boundary
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      tmem_em_mnt_gnt[b]       = rehash_idle && tmem_upd_em_mnt_gnt[b];
      tmem_em_mnt_rvalid[b]    = rehash_idle && tmem_upd_em_mnt_rvalid[b];
      tmem_em_mnt_wdone[b]     = rehash_idle && tmem_upd_em_mnt_wdone[b];
      upd_tmem_em_mnt_req[b]   = rehash_idle ? em_tmem_mnt_req[b] : rehash_tmem_mnt_req[b];
      upd_tmem_em_mnt_write[b] = rehash_idle ? em_tmem_mnt_write[b] : rehash_tmem_mnt_write[b];
      upd_tmem_em_mnt_row[b]   = rehash_idle ? em_tmem_mnt_row[b] : rehash_tmem_mnt_row[b];
      upd_tmem_em_mnt_wmask[b] = rehash_idle ? em_tmem_mnt_wmask[b] : rehash_tmem_mnt_wmask[b];
      upd_tmem_em_mnt_wdata[b] = rehash_idle ? em_tmem_mnt_wdata[b] : rehash_tmem_mnt_wdata[b];
    end
  end

  assign upd_hitmem_clr_valid = em_hitmem_clr_valid || rehash_hitmem_clr_valid;
  assign upd_hitmem_clr_loc = rehash_hitmem_clr_valid ? rehash_hitmem_clr_loc : em_hitmem_clr_loc;
  assign upd_hitmem_clr_wide  = rehash_hitmem_clr_valid ? rehash_hitmem_clr_wide : em_hitmem_clr_wide;

endmodule
