module kc_upd_em_loaded_check
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                ctrl_em_start,
    input logic                                                ctrl_em_delete,
    input logic                                                ctrl_em_wide,
    input logic                                                ctrl_em_static,
    input logic            [    EM_RESULT_W-1:0]               ctrl_em_result,
    input logic            [  EM_KEY_WIDE_W-1:0]               ctrl_em_key,
    input logic                                                ctrl_em_parity,
    input logic            [UPD_LOG_SPACE_W-1:0]               ctrl_em_log_space,
    input logic            [         SEED_W-1:0]               ctrl_em_seed_a,
    input logic            [         SEED_W-1:0]               ctrl_em_seed_b,
    input logic                                                ctrl_em_gen_a,
    input logic                                                ctrl_em_gen_b,
    input logic                                                ctrl_em_rehash_active,
    input logic                                                ctrl_em_rehash_way,
    input logic            [         SEED_W-1:0]               ctrl_em_rehash_seed,
    input logic            [       EM_ROW_W-1:0]               ctrl_em_rehash_cursor,
    input logic            [                6:0]               ctrl_em_bound,
    input logic                                                ctrl_em_apply,
    input logic                                                ctrl_em_cancel,
    input logic                                                ctrl_em_settle_valid,
    input logic                                                ctrl_em_settle_abort,
    input logic            [  EM_BANK_IDX_W-1:0]               ctrl_em_settle_bank,
    input logic            [       EM_ROW_W-1:0]               ctrl_em_settle_row,
    input logic            [       EM_BANKS-1:0]               tmem_upd_em_mnt_gnt,
    input logic            [       EM_BANKS-1:0]               tmem_upd_em_mnt_rvalid,
    input kc_em_row_t      [       EM_BANKS-1:0]               tmem_upd_em_mnt_rdata,
    input logic            [       EM_BANKS-1:0][EM_SLOTS-1:0] tmem_upd_em_mnt_rerr,
    input logic            [       EM_BANKS-1:0]               tmem_upd_em_mnt_wdone,
    input kc_stash_entry_t [        STASH_N-1:0]               stash_upd_entries,
    input logic                                                hitmem_upd_move_ready
);

  logic                                gnt_u          [EM_BANKS];
  logic                                rvalid_u       [EM_BANKS];
  kc_em_row_t                          rdata_u        [EM_BANKS];
  logic            [     EM_SLOTS-1:0] rerr_u         [EM_BANKS];
  logic                                wdone_u        [EM_BANKS];
  kc_stash_entry_t                     stash_u        [ STASH_N];

  logic                                plan_valid;
  kc_rcode_e                           plan_code;
  logic                                plan_change;
  logic                                plan_count_inc;
  logic                                plan_count_dec;
  logic                                log_valid;
  logic            [EM_BANK_IDX_W-1:0] log_bank;
  logic            [     EM_ROW_W-1:0] log_row;
  logic                                apply_done;
  logic                                settle_ready;
  logic                                settle_idle;
  logic                                mnt_req        [EM_BANKS];
  logic                                mnt_write      [EM_BANKS];
  logic            [     EM_ROW_W-1:0] mnt_row        [EM_BANKS];
  logic            [     EM_SLOTS-1:0] mnt_wmask      [EM_BANKS];
  kc_em_row_t                          mnt_wdata      [EM_BANKS];
  logic                                stash_we;
  logic            [  STASH_IDX_W-1:0] stash_idx;
  kc_stash_entry_t                     stash_entry;
  logic                                clr_valid;
  kc_em_hit_loc_t                      clr_loc;
  logic                                clr_wide;
  kc_upd_em_move_t                     move;

  logic                                loaded;

  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      gnt_u[b]    = tmem_upd_em_mnt_gnt[b];
      rvalid_u[b] = tmem_upd_em_mnt_rvalid[b];
      rdata_u[b]  = tmem_upd_em_mnt_rdata[b];
      rerr_u[b]   = tmem_upd_em_mnt_rerr[b];
      wdone_u[b]  = tmem_upd_em_mnt_wdone[b];
    end
    for (int i = 0; i < STASH_N; i++) begin
      stash_u[i] = stash_upd_entries[i];
    end
  end

  kc_upd_em dut (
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
      .ctrl_em_seed_a        (ctrl_em_seed_a),
      .ctrl_em_seed_b        (ctrl_em_seed_b),
      .ctrl_em_gen_a         (ctrl_em_gen_a),
      .ctrl_em_gen_b         (ctrl_em_gen_b),
      .ctrl_em_rehash_active (ctrl_em_rehash_active),
      .ctrl_em_rehash_way    (ctrl_em_rehash_way),
      .ctrl_em_rehash_seed   (ctrl_em_rehash_seed),
      .ctrl_em_rehash_cursor (ctrl_em_rehash_cursor),
      .ctrl_em_bound         (ctrl_em_bound),
      .em_ctrl_plan_valid    (plan_valid),
      .em_ctrl_plan_code     (plan_code),
      .em_ctrl_plan_change   (plan_change),
      .em_ctrl_plan_count_inc(plan_count_inc),
      .em_ctrl_plan_count_dec(plan_count_dec),
      .ctrl_em_apply         (ctrl_em_apply),
      .ctrl_em_cancel        (ctrl_em_cancel),
      .em_ctrl_log_valid     (log_valid),
      .em_ctrl_log_bank      (log_bank),
      .em_ctrl_log_row       (log_row),
      .em_ctrl_apply_done    (apply_done),
      .ctrl_em_settle_valid  (ctrl_em_settle_valid),
      .ctrl_em_settle_abort  (ctrl_em_settle_abort),
      .ctrl_em_settle_bank   (ctrl_em_settle_bank),
      .ctrl_em_settle_row    (ctrl_em_settle_row),
      .em_ctrl_settle_ready  (settle_ready),
      .em_ctrl_settle_idle   (settle_idle),
      .upd_tmem_em_mnt_req   (mnt_req),
      .upd_tmem_em_mnt_write (mnt_write),
      .upd_tmem_em_mnt_row   (mnt_row),
      .upd_tmem_em_mnt_wmask (mnt_wmask),
      .upd_tmem_em_mnt_wdata (mnt_wdata),
      .tmem_upd_em_mnt_gnt   (gnt_u),
      .tmem_upd_em_mnt_rvalid(rvalid_u),
      .tmem_upd_em_mnt_rdata (rdata_u),
      .tmem_upd_em_mnt_rerr  (rerr_u),
      .tmem_upd_em_mnt_wdone (wdone_u),
      .upd_stash_we          (stash_we),
      .upd_stash_idx         (stash_idx),
      .upd_stash_entry       (stash_entry),
      .stash_upd_entries     (stash_u),
      .upd_hitmem_clr_valid  (clr_valid),
      .upd_hitmem_clr_loc    (clr_loc),
      .upd_hitmem_clr_wide   (clr_wide),
      .upd_hitmem_move       (move),
      .hitmem_upd_move_ready (hitmem_upd_move_ready)
  );

  // the same watch as in kc_upd_em_plan_miter.sv, on the plan's own inputs: a decision or the end of a chain has
  // loaded the plan since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (dut.u_plan.seq_all_chain_end || (dut.u_plan.seq_all_state == EM_DECIDE)) begin
      loaded <= 1'b1;
    end
  end

  // add_lane is read only for clr_loc_q, at apply_start of a plan that does not go to the stash, and apply_start
  // needs EM_PLAN
  always_comb begin
    if (dut.apply_start && !dut.plan_em_plan.stash_add) begin
      assert (loaded);
    end
    if (dut.seq_all_state == EM_PLAN) begin
      assert (loaded);
    end
  end

endmodule
