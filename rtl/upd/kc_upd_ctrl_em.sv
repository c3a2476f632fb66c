module kc_upd_ctrl_em
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
  import kc_upd_em_pkg::kc_upd_em_move_t;
(
    input logic clk,
    input logic rst_n,

    input  logic                          ctrl_em_start,
    input  logic                          ctrl_em_delete,
    input  logic                          ctrl_em_wide,
    input  logic                          ctrl_em_static,
    input  logic      [  EM_RESULT_W-1:0] ctrl_em_result,
    input  logic      [EM_KEY_WIDE_W-1:0] ctrl_em_key,
    input  logic                          ctrl_em_parity,
    input  logic      [  LOG_SPACE_W-1:0] ctrl_em_log_space,
    input  logic      [              6:0] host_upd_cuckoo_bound,
    output logic                          em_ctrl_plan_valid,
    output kc_rcode_e                     em_ctrl_plan_code,
    output logic                          em_ctrl_plan_change,
    output logic                          em_ctrl_plan_count_inc,
    output logic                          em_ctrl_plan_count_dec,
    input  logic                          ctrl_em_apply,
    input  logic                          ctrl_em_cancel,
    output logic                          em_ctrl_log_valid,
    output logic      [EM_BANK_IDX_W-1:0] em_ctrl_log_bank,
    output logic      [     EM_ROW_W-1:0] em_ctrl_log_row,
    output logic                          em_ctrl_apply_done,
    input  logic                          ctrl_em_settle_valid,
    input  logic                          ctrl_em_settle_abort,
    input  logic      [EM_BANK_IDX_W-1:0] ctrl_em_settle_bank,
    input  logic      [     EM_ROW_W-1:0] ctrl_em_settle_row,
    output logic                          em_ctrl_settle_ready,
    output logic                          em_ctrl_settle_idle,

    input  logic                     ctrl_rehash_start,
    input  logic                     ctrl_rehash_way,
    input  logic      [  SEED_W-1:0] ctrl_rehash_seed,
    input  logic                     ctrl_rehash_hold,
    input  logic                     ctrl_rehash_resume,
    input  logic                     ctrl_rehash_notice_take,
    output logic                     rehash_ctrl_idle,
    output logic                     rehash_ctrl_notice,
    output kc_rcode_e                rehash_ctrl_notice_code,
    output logic      [        15:0] rehash_ctrl_notice_info,
    output logic                     rehash_ctrl_paused,
    output logic                     upd_em_gen_a,
    output logic                     upd_em_gen_b,
    output logic                     upd_em_rehash_active,
    output logic                     upd_em_rehash_way,
    output logic      [  SEED_W-1:0] upd_em_rehash_seed,
    output logic      [EM_ROW_W-1:0] upd_em_rehash_cursor,

    input  logic [       1:0] host_upd_seed_we,
    input  logic [SEED_W-1:0] host_upd_seed_wdata,
    input  logic              ctrl_seed_write_ok,
    output logic [SEED_W-1:0] upd_all_seed_a,
    output logic [SEED_W-1:0] upd_all_seed_b,

    input  logic                               ctrl_aged_take,
    input  kc_em_hit_loc_t                     scan_ctrl_aged_loc,
    output logic                               aged_ctrl_done,
    output logic                               aged_ctrl_keep,
    output logic           [EM_KEY_WIDE_W-1:0] aged_ctrl_key,
    output logic                               aged_ctrl_wide,
    output logic                               aged_ctrl_stash,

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
    input  kc_stash_entry_t                   stash_upd_entries[STASH_N],

    output logic                          upd_hitmem_clr_valid,
    output kc_em_hit_loc_t                upd_hitmem_clr_loc,
    output logic                          upd_hitmem_clr_wide,
    output logic                          upd_hitmem_move_valid,
    input  logic                          hitmem_upd_move_ready,
    output logic                          upd_hitmem_move_merge,
    output kc_em_hit_loc_t                upd_hitmem_move_src,
    output kc_em_hit_loc_t                upd_hitmem_move_dst,
    output logic                          upd_hitmem_move_wide,
    output logic           [EM_SLOTS-1:0] upd_hitmem_move_guard
);

  logic                           rehash_done;
  logic            [  SEED_W-1:0] seed_a_q;
  logic            [  SEED_W-1:0] seed_b_q;

  // maintenance ports of the command, the rehash and the aged read
  logic                           em_tmem_mnt_req          [EM_BANKS];
  logic                           em_tmem_mnt_write        [EM_BANKS];
  logic            [EM_ROW_W-1:0] em_tmem_mnt_row          [EM_BANKS];
  logic            [EM_SLOTS-1:0] em_tmem_mnt_wmask        [EM_BANKS];
  kc_em_row_t                     em_tmem_mnt_wdata        [EM_BANKS];
  logic                           tmem_em_mnt_gnt          [EM_BANKS];
  logic                           tmem_em_mnt_rvalid       [EM_BANKS];
  logic                           tmem_em_mnt_wdone        [EM_BANKS];
  logic                           rehash_tmem_mnt_req      [EM_BANKS];
  logic                           rehash_tmem_mnt_write    [EM_BANKS];
  logic            [EM_ROW_W-1:0] rehash_tmem_mnt_row      [EM_BANKS];
  logic            [EM_SLOTS-1:0] rehash_tmem_mnt_wmask    [EM_BANKS];
  kc_em_row_t                     rehash_tmem_mnt_wdata    [EM_BANKS];
  logic                           aged_tmem_mnt_req        [EM_BANKS];
  logic            [EM_ROW_W-1:0] aged_tmem_mnt_row;
  logic                           tmem_aged_mnt_gnt        [EM_BANKS];
  logic                           tmem_aged_mnt_rvalid     [EM_BANKS];
  logic                           aged_read;

  // hit-bit requests
  logic                           em_hitmem_clr_valid;
  kc_em_hit_loc_t                 em_hitmem_clr_loc;
  logic                           em_hitmem_clr_wide;
  kc_upd_em_move_t                em_hitmem_move;
  logic                           rehash_hitmem_clr_valid;
  kc_em_hit_loc_t                 rehash_hitmem_clr_loc;
  logic                           rehash_hitmem_clr_wide;
  logic                           rehash_hitmem_move_valid;
  logic                           rehash_hitmem_move_merge;
  kc_em_hit_loc_t                 rehash_hitmem_move_src;
  kc_em_hit_loc_t                 rehash_hitmem_move_dst;
  logic                           rehash_hitmem_move_wide;

  kc_upd_em u_em (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_em_start         (ctrl_em_start),
      .ctrl_em_delete        (ctrl_em_delete),
      .ctrl_em_wide          (ctrl_em_wide),
      .ctrl_em_static        (ctrl_em_static),
      .ctrl_em_result        (ctrl_em_result),
      .ctrl_em_key           (ctrl_em_key),
      .ctrl_em_parity        (ctrl_em_parity),
      .ctrl_em_log_space     (ctrl_em_log_space),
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
      .em_ctrl_plan_count_inc(em_ctrl_plan_count_inc),
      .em_ctrl_plan_count_dec(em_ctrl_plan_count_dec),
      .ctrl_em_apply         (ctrl_em_apply),
      .ctrl_em_cancel        (ctrl_em_cancel),
      .em_ctrl_log_valid     (em_ctrl_log_valid),
      .em_ctrl_log_bank      (em_ctrl_log_bank),
      .em_ctrl_log_row       (em_ctrl_log_row),
      .em_ctrl_apply_done    (em_ctrl_apply_done),
      .ctrl_em_settle_valid  (ctrl_em_settle_valid),
      .ctrl_em_settle_abort  (ctrl_em_settle_abort),
      .ctrl_em_settle_bank   (ctrl_em_settle_bank),
      .ctrl_em_settle_row    (ctrl_em_settle_row),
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
      .upd_hitmem_clr_wide   (em_hitmem_clr_wide),
      .upd_hitmem_move       (em_hitmem_move),
      .hitmem_upd_move_ready (hitmem_upd_move_ready && !rehash_hitmem_move_valid)
  );

  kc_upd_rehash u_rehash (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_rehash_start       (ctrl_rehash_start),
      .ctrl_rehash_way         (ctrl_rehash_way),
      .ctrl_rehash_seed        (ctrl_rehash_seed),
      .ctrl_rehash_hold        (ctrl_rehash_hold),
      .ctrl_rehash_resume      (ctrl_rehash_resume),
      .ctrl_rehash_notice_take (ctrl_rehash_notice_take),
      .rehash_ctrl_idle        (rehash_ctrl_idle),
      .rehash_ctrl_notice      (rehash_ctrl_notice),
      .rehash_ctrl_notice_code (rehash_ctrl_notice_code),
      .rehash_ctrl_notice_info (rehash_ctrl_notice_info),
      .rehash_ctrl_done        (rehash_done),
      .rehash_ctrl_paused      (rehash_ctrl_paused),
      .rehash_all_active       (upd_em_rehash_active),
      .rehash_all_way          (upd_em_rehash_way),
      .rehash_all_seed         (upd_em_rehash_seed),
      .rehash_all_cursor       (upd_em_rehash_cursor),
      .rehash_all_gen_a        (upd_em_gen_a),
      .rehash_all_gen_b        (upd_em_gen_b),
      .rehash_tmem_mnt_req     (rehash_tmem_mnt_req),
      .rehash_tmem_mnt_write   (rehash_tmem_mnt_write),
      .rehash_tmem_mnt_row     (rehash_tmem_mnt_row),
      .rehash_tmem_mnt_wmask   (rehash_tmem_mnt_wmask),
      .rehash_tmem_mnt_wdata   (rehash_tmem_mnt_wdata),
      .tmem_upd_em_mnt_gnt     (tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid  (tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata   (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr    (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_wdone   (tmem_upd_em_mnt_wdone),
      .rehash_hitmem_clr_valid (rehash_hitmem_clr_valid),
      .rehash_hitmem_clr_loc   (rehash_hitmem_clr_loc),
      .rehash_hitmem_clr_wide  (rehash_hitmem_clr_wide),
      .rehash_hitmem_move_valid(rehash_hitmem_move_valid),
      .hitmem_rehash_move_ready(hitmem_upd_move_ready),
      .rehash_hitmem_move_merge(rehash_hitmem_move_merge),
      .rehash_hitmem_move_src  (rehash_hitmem_move_src),
      .rehash_hitmem_move_dst  (rehash_hitmem_move_dst),
      .rehash_hitmem_move_wide (rehash_hitmem_move_wide)
  );

  kc_upd_aged u_aged (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_aged_take         (ctrl_aged_take),
      .scan_ctrl_aged_loc     (scan_ctrl_aged_loc),
      .aged_tmem_em_mnt_req   (aged_tmem_mnt_req),
      .aged_tmem_em_mnt_row   (aged_tmem_mnt_row),
      .tmem_aged_em_mnt_gnt   (tmem_aged_mnt_gnt),
      .tmem_aged_em_mnt_rvalid(tmem_aged_mnt_rvalid),
      .tmem_upd_em_mnt_rdata  (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr   (tmem_upd_em_mnt_rerr),
      .stash_upd_entries      (stash_upd_entries),
      .aged_ctrl_read         (aged_read),
      .aged_ctrl_done         (aged_ctrl_done),
      .aged_ctrl_keep         (aged_ctrl_keep),
      .aged_ctrl_key          (aged_ctrl_key),
      .aged_ctrl_wide         (aged_ctrl_wide),
      .aged_ctrl_stash        (aged_ctrl_stash)
  );

  // the rehash owns the ports between its row start and its row boundary, the aged read while
  // the candidate is read
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      tmem_em_mnt_gnt[b] = rehash_ctrl_idle && !aged_read && tmem_upd_em_mnt_gnt[b];
      tmem_em_mnt_rvalid[b] = rehash_ctrl_idle && !aged_read && tmem_upd_em_mnt_rvalid[b];
      tmem_em_mnt_wdone[b] = rehash_ctrl_idle && !aged_read && tmem_upd_em_mnt_wdone[b];
      tmem_aged_mnt_gnt[b] = rehash_ctrl_idle && aged_read && tmem_upd_em_mnt_gnt[b];
      tmem_aged_mnt_rvalid[b] = rehash_ctrl_idle && aged_read && tmem_upd_em_mnt_rvalid[b];
      upd_tmem_em_mnt_req[b]   = !rehash_ctrl_idle ? rehash_tmem_mnt_req[b] :
          aged_read ? aged_tmem_mnt_req[b] : em_tmem_mnt_req[b];
      upd_tmem_em_mnt_write[b] = !rehash_ctrl_idle ? rehash_tmem_mnt_write[b] :
          !aged_read && em_tmem_mnt_write[b];
      upd_tmem_em_mnt_row[b]   = !rehash_ctrl_idle ? rehash_tmem_mnt_row[b] :
          aged_read ? aged_tmem_mnt_row : em_tmem_mnt_row[b];
      upd_tmem_em_mnt_wmask[b] = rehash_ctrl_idle ? em_tmem_mnt_wmask[b] : rehash_tmem_mnt_wmask[b];
      upd_tmem_em_mnt_wdata[b] = rehash_ctrl_idle ? em_tmem_mnt_wdata[b] : rehash_tmem_mnt_wdata[b];
    end
  end

  assign upd_hitmem_clr_valid = em_hitmem_clr_valid || rehash_hitmem_clr_valid;
  assign upd_hitmem_clr_loc = rehash_hitmem_clr_valid ? rehash_hitmem_clr_loc : em_hitmem_clr_loc;
  assign upd_hitmem_clr_wide = rehash_hitmem_clr_valid ? rehash_hitmem_clr_wide : em_hitmem_clr_wide;

  // hit-bit moves, the rehash first
  assign upd_hitmem_move_valid = rehash_hitmem_move_valid || em_hitmem_move.valid;
  assign upd_hitmem_move_merge = rehash_hitmem_move_valid ? rehash_hitmem_move_merge : em_hitmem_move.merge;
  assign upd_hitmem_move_src = rehash_hitmem_move_valid ? rehash_hitmem_move_src : em_hitmem_move.src;
  assign upd_hitmem_move_dst = rehash_hitmem_move_valid ? rehash_hitmem_move_dst : em_hitmem_move.dst;
  assign upd_hitmem_move_wide = rehash_hitmem_move_valid ? rehash_hitmem_move_wide : em_hitmem_move.wide;
  assign upd_hitmem_move_guard = rehash_hitmem_move_valid ? '0 : em_hitmem_move.guard;

  // the way's seed takes the new value at the edge where the rehash ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_a_q <= EM_SEED_A_RESET;
    end else if (rehash_done && !upd_em_rehash_way) begin
      seed_a_q <= upd_em_rehash_seed;
    end else if (ctrl_seed_write_ok && host_upd_seed_we[0]) begin
      seed_a_q <= host_upd_seed_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_b_q <= EM_SEED_B_RESET;
    end else if (rehash_done && upd_em_rehash_way) begin
      seed_b_q <= upd_em_rehash_seed;
    end else if (ctrl_seed_write_ok && host_upd_seed_we[1]) begin
      seed_b_q <= host_upd_seed_wdata;
    end
  end

  assign upd_all_seed_a = seed_a_q;
  assign upd_all_seed_b = seed_b_q;

endmodule
