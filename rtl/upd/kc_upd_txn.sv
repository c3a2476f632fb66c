module kc_upd_txn
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic lpm_present,
    input logic acl_present,

    input  logic ctrl_txn_begin,
    input  logic ctrl_txn_begin_aon,
    input  logic ctrl_txn_result,
    input  logic ctrl_txn_result_fail,
    input  logic ctrl_txn_result_change,
    input  logic ctrl_txn_result_inc,
    input  logic ctrl_txn_result_dec,
    input  logic ctrl_txn_result_em_delete,
    input  logic ctrl_txn_commit,
    input  logic ctrl_txn_abort,
    input  logic ctrl_txn_close,
    output logic txn_ctrl_open,
    output logic txn_ctrl_failed,
    output logic txn_ctrl_changed,
    output logic txn_ctrl_done,
    output logic txn_rehash_resume,

    output logic [    EPOCH_W-1:0] txn_all_epoch,
    output logic [           15:0] txn_host_em_count,
    output logic [LOG_SPACE_W-1:0] txn_all_log_space,

    input logic                            em_txn_log_valid,
    input logic        [EM_BANK_IDX_W-1:0] em_txn_log_bank,
    input logic        [     EM_ROW_W-1:0] em_txn_log_row,
    input logic                            lpm_txn_log_valid,
    input kc_txn_row_t                     lpm_txn_log_row,
    input logic                            acl_txn_log_valid,
    input kc_txn_row_t                     acl_txn_log_row,

    output logic        txn_all_settle_abort,
    output kc_txn_row_t txn_all_settle_row,
    output logic        txn_em_settle_valid,
    output logic        txn_lpm_settle_valid,
    output logic        txn_acl_settle_valid,
    input  logic        em_txn_settle_ready,
    input  logic        em_txn_settle_idle,
    input  logic        lpm_txn_settle_ready,
    input  logic        lpm_txn_settle_idle,
    input  logic        acl_txn_settle_ready,
    input  logic        acl_txn_settle_idle,
    output logic        txn_all_txn_settle,
    output logic        txn_all_txn_abort
);

  localparam int LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int LOG_MEM_DEPTH = (LOG_DEPTH > 1) ? LOG_DEPTH : 2;
  localparam int LOG_ADDR_W = $clog2(LOG_MEM_DEPTH);
  localparam int LOG_ROW_W = $bits(kc_txn_row_t);
  localparam int LOG_BANK_W = 5;
  localparam int LOG_TABLE_ROW_W = 13;
  localparam int DRAIN_W = $clog2(LOOKUP_LATENCY);
  localparam int EM_COUNT_W = 16;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_DRAIN,
    TX_WALK
  } kc_upd_txn_state_e;

  kc_upd_txn_state_e                  state_q;
  kc_upd_txn_state_e                  state_d;

  // open transaction
  logic                               open_q;
  logic                               aon_q;
  logic                               failed_q;
  logic                               changed_q;
  logic                               em_delete_q;
  logic              [EM_COUNT_W-1:0] delta_q;
  logic              [EM_COUNT_W-1:0] delta_step;

  // committed state
  logic              [   EPOCH_W-1:0] epoch_q;
  logic              [EM_COUNT_W-1:0] em_count_q;
  logic              [   DRAIN_W-1:0] drain_q;
  logic                               drain_done;

  // row log
  logic                               log_append;
  kc_txn_row_t                        log_append_row;
  logic              [ LOG_CNT_W-1:0] log_count_q;
  logic              [ LOG_CNT_W-1:0] log_rd_ptr_q;
  logic                               log_re;
  logic              [ LOG_ROW_W-1:0] log_rdata;

  // walk
  logic                               walk_abort_q;
  logic                               walk_start_q;
  logic                               walk_more;
  logic                               walk_data_q;
  logic                               walk_move;
  logic                               out_valid_q;
  kc_txn_row_t                        out_row_q;
  logic                               out_em;
  logic                               out_lpm;
  logic                               out_ready;
  logic                               out_take;
  logic                               engines_idle;
  logic                               walk_done;

  // bookkeeping of the open transaction
  assign delta_step = EM_COUNT_W'(ctrl_txn_result_inc) - EM_COUNT_W'(ctrl_txn_result_dec);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      aon_q       <= 1'b0;
      failed_q    <= 1'b0;
      changed_q   <= 1'b0;
      em_delete_q <= 1'b0;
      delta_q     <= '0;
    end else if (ctrl_txn_begin || ctrl_txn_result || ctrl_txn_commit || ctrl_txn_abort ||
                 ctrl_txn_close) begin
      if (ctrl_txn_commit || ctrl_txn_abort || ctrl_txn_close) begin
        open_q      <= 1'b0;
        aon_q       <= 1'b0;
        failed_q    <= 1'b0;
        changed_q   <= 1'b0;
        em_delete_q <= 1'b0;
        delta_q     <= '0;
      end else if (ctrl_txn_begin) begin
        open_q   <= 1'b1;
        aon_q    <= ctrl_txn_begin_aon;
        failed_q <= 1'b0;
      end else begin
        failed_q    <= failed_q || (open_q && ctrl_txn_result_fail);
        changed_q   <= changed_q || ctrl_txn_result_change;
        em_delete_q <= em_delete_q || (ctrl_txn_result_change && ctrl_txn_result_em_delete);
        delta_q     <= delta_q + delta_step;
      end
    end
  end

  // epoch step at commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q    <= '0;
      em_count_q <= '0;
    end else if (ctrl_txn_commit) begin
      epoch_q    <= epoch_q + 1'b1;
      em_count_q <= em_count_q + delta_q;
    end
  end

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TX_IDLE: begin
        if (ctrl_txn_commit) state_d = TX_DRAIN;
        else if (ctrl_txn_abort) state_d = TX_WALK;
      end
      TX_DRAIN: if (drain_done) state_d = TX_WALK;
      TX_WALK:  if (walk_done) state_d = TX_IDLE;
      default:  state_d = TX_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TX_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // the drain covers a whole pipe latency, so no lookup stamped with the old epoch is left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (ctrl_txn_commit || (state_q == TX_DRAIN)) begin
      drain_q <= ctrl_txn_commit ? DRAIN_W'(LOOKUP_LATENCY - 1) : drain_q - 1'b1;
    end
  end

  assign drain_done = (state_q == TX_DRAIN) && (drain_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_abort_q <= 1'b0;
    end else if (ctrl_txn_commit || ctrl_txn_abort) begin
      walk_abort_q <= ctrl_txn_abort;
    end
  end

  // flop arrays settle or abort in one cycle as the row walk starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_start_q <= 1'b0;
    end else if (drain_done || ctrl_txn_abort || walk_start_q) begin
      walk_start_q <= drain_done || ctrl_txn_abort;
    end
  end

  // row log append, one engine at a time
  always_comb begin
    log_append     = em_txn_log_valid || lpm_txn_log_valid || acl_txn_log_valid;
    log_append_row = '0;
    if (em_txn_log_valid) begin
      log_append_row.table_id = TBL_EM;
      log_append_row.bank     = LOG_BANK_W'(em_txn_log_bank);
      log_append_row.row      = LOG_TABLE_ROW_W'(em_txn_log_row);
    end else if (lpm_txn_log_valid) begin
      log_append_row = lpm_txn_log_row;
    end else if (acl_txn_log_valid) begin
      log_append_row = acl_txn_log_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count_q <= '0;
    end else if (log_append || walk_done) begin
      log_count_q <= walk_done ? '0 : log_count_q + 1'b1;
    end
  end

  kc_sram_1r1w #(
      .WIDTH(LOG_ROW_W),
      .DEPTH(LOG_MEM_DEPTH)
  ) u_log (
      .clk  (clk),
      .re   (log_re),
      .raddr(LOG_ADDR_W'(log_rd_ptr_q)),
      .rdata(log_rdata),
      .we   (log_append),
      .waddr(LOG_ADDR_W'(log_count_q)),
      .wdata(log_append_row)
  );

  // log walk, one read per cycle
  // the wrapper holds its read data until the next read, so a row can wait there for the output stage
  assign walk_more = (state_q == TX_WALK) && (log_rd_ptr_q != log_count_q);
  assign walk_move = walk_data_q && (!out_valid_q || out_take);
  assign log_re = walk_more && (!walk_data_q || walk_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_ptr_q <= '0;
      walk_data_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else if ((state_q == TX_WALK) || walk_data_q || out_valid_q) begin
      if (walk_done) begin
        log_rd_ptr_q <= '0;
      end else if (log_re) begin
        log_rd_ptr_q <= log_rd_ptr_q + 1'b1;
      end
      if (log_re || walk_move) begin
        walk_data_q <= log_re;
      end
      if (walk_move || out_take) begin
        out_valid_q <= walk_move;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_move) begin
      out_row_q <= kc_txn_row_t'(log_rdata);
    end
  end

  // each row goes to the engine that owns its table
  assign out_em = (out_row_q.table_id == TBL_EM);
  assign out_lpm = (out_row_q.table_id == TBL_L2) || (out_row_q.table_id == TBL_L3) ||
      (out_row_q.table_id == TBL_VRF);
  assign out_ready = out_em ? em_txn_settle_ready : out_lpm ? lpm_txn_settle_ready :
      acl_txn_settle_ready;
  assign out_take = out_valid_q && out_ready;

  assign engines_idle = em_txn_settle_idle && (!lpm_present || lpm_txn_settle_idle) &&
      (!acl_present || acl_txn_settle_idle);
  assign walk_done = (state_q == TX_WALK) && !walk_more && !walk_data_q && !out_valid_q &&
      engines_idle;

  // outputs
  assign txn_ctrl_open = open_q;
  assign txn_ctrl_failed = aon_q && failed_q;
  assign txn_ctrl_changed = changed_q;
  assign txn_ctrl_done = walk_done;
  assign txn_rehash_resume = ctrl_txn_commit && em_delete_q;
  assign txn_all_epoch = epoch_q;
  assign txn_host_em_count = em_count_q;
  assign txn_all_log_space = LOG_SPACE_W'(LOG_DEPTH) - LOG_SPACE_W'(log_count_q);
  assign txn_all_settle_abort = walk_abort_q;
  assign txn_all_settle_row = out_row_q;
  assign txn_em_settle_valid = out_valid_q && out_em;
  assign txn_lpm_settle_valid = out_valid_q && out_lpm;
  assign txn_acl_settle_valid = out_valid_q && !out_em && !out_lpm;
  assign txn_all_txn_settle = walk_start_q && !walk_abort_q;
  assign txn_all_txn_abort = walk_start_q && walk_abort_q;

endmodule
