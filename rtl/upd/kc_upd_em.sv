module kc_upd_em
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     ctrl_em_start,
    input logic                     ctrl_em_delete,
    input logic                     ctrl_em_wide,
    input logic                     ctrl_em_static,
    input logic [  EM_RESULT_W-1:0] ctrl_em_result,
    input logic [EM_KEY_WIDE_W-1:0] ctrl_em_key,
    input logic                     ctrl_em_parity,
    input logic [       SEED_W-1:0] ctrl_em_seed_a,
    input logic [       SEED_W-1:0] ctrl_em_seed_b,
    input logic                     ctrl_em_gen_a,
    input logic                     ctrl_em_gen_b,
    input logic [              6:0] ctrl_em_bound,

    output logic                                em_ctrl_plan_valid,
    output kc_rcode_e                           em_ctrl_plan_code,
    output logic                                em_ctrl_plan_change,
    output logic      [$clog2(EM_CAND + 1)-1:0] em_ctrl_plan_rows,
    output logic                                em_ctrl_plan_count_inc,
    output logic                                em_ctrl_plan_count_dec,
    input  logic                                ctrl_em_apply,
    input  logic                                ctrl_em_cancel,
    output logic                                em_ctrl_log_valid,
    output logic      [      EM_BANK_IDX_W-1:0] em_ctrl_log_bank,
    output logic      [           EM_ROW_W-1:0] em_ctrl_log_row,
    output logic                                em_ctrl_apply_done,

    input  logic                     ctrl_em_settle_valid,
    input  logic [EM_BANK_IDX_W-1:0] ctrl_em_settle_bank,
    input  logic [     EM_ROW_W-1:0] ctrl_em_settle_row,
    output logic                     em_ctrl_settle_ready,
    output logic                     em_ctrl_settle_idle,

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

    output logic           upd_hitmem_clr_valid,
    output kc_em_hit_loc_t upd_hitmem_clr_loc,
    output logic           upd_hitmem_clr_wide
);

  localparam int LANES = EM_CAND;
  localparam int LANE_IDX_W = $clog2(LANES);
  localparam int PLAN_ROWS_W = $clog2(EM_CAND + 1);
  localparam int SLOT_CNT_W = $clog2(EM_SLOTS + 1);
  localparam int STASH_OVERFLOW_N = STASH_N - STASH_MOVE_RESERVE;
  localparam int WAY_LANES = LANES / EM_WAYS;

  localparam int BOUND_W = $clog2(CUCKOO_BOUND_MAX + 1);
  localparam int COPY_IDX_W = $clog2(STASH_MOVE_RESERVE);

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

  // first slot, or first aligned pair, of a slot mask
  function automatic logic [EM_SLOTS-1:0] first_entry(input logic [EM_SLOTS-1:0] mask,
                                                      input logic wide);
    logic [EM_SLOTS-1:0] first;
    first = '0;
    for (int s = EM_SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        first = '0;
        if (wide) begin
          first[s&~1] = 1'b1;
          first[s|1]  = 1'b1;
        end else begin
          first[s] = 1'b1;
        end
      end
    end
    return first;
  endfunction

  function automatic logic [EM_SLOTS-1:0] pair_free(input logic [EM_SLOTS-1:0] free);
    logic [EM_SLOTS-1:0] pairs;
    for (int s = 0; s < EM_SLOTS; s += 2) begin
      pairs[s]   = free[s] & free[s+1];
      pairs[s+1] = free[s] & free[s+1];
    end
    return pairs;
  endfunction

  // one slot of an entry, upper half in the even slot of a pair
  function automatic kc_em_slot_t entry_slot(
      input logic [EM_KEY_WIDE_W-1:0] key, input logic wide, input logic is_static,
      input logic [EM_RESULT_W-1:0] result, input logic odd, input kc_state_e state,
      input logic tag, input logic gen);
    kc_em_slot_t slot;
    slot = '0;
    slot.state = state;
    slot.tag = tag;
    slot.gen = gen;
    slot.wide = wide;
    slot.upper = wide && odd;
    slot.is_static = is_static;
    slot.result = result;
    slot.key = (wide && !odd) ? key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] : key[EM_KEY_NARROW_W-1:0];
    return slot;
  endfunction

  kc_upd_em_state_e                     state_q;
  kc_upd_em_state_e                     state_d;

  // mover of a cuckoo chain; the new key is the first
  logic             [EM_KEY_WIDE_W-1:0] mv_key_q;
  logic                                 mv_wide_q;
  logic                                 mv_static_q;
  logic             [  EM_RESULT_W-1:0] mv_result_q;
  logic                                 mv_new_q;
  logic             [   COPY_IDX_W-1:0] mv_copy_idx_q;
  logic                                 origin_valid_q;
  logic             [EM_BANK_IDX_W-1:0] origin_bank_q;
  logic             [     EM_ROW_W-1:0] origin_row_q;
  logic             [      BOUND_W-1:0] bound_q;
  logic                                 ch_active_q;
  logic                                 ch_ok_q;
  logic                                 ch_final_q;
  logic             [EM_BANK_IDX_W-1:0] k_bank_q;
  logic             [     EM_ROW_W-1:0] k_row_q;
  logic             [EM_SLOT_IDX_W-1:0] k_slot_q;

  // one chain row write
  logic             [   LANE_IDX_W-1:0] ch_lane_q;
  logic             [     EM_SLOTS-1:0] ch_wmask_q;
  kc_em_row_t                           ch_wdata_q;
  kc_stash_entry_t                      ch_victim_q;
  logic             [   COPY_IDX_W-1:0] ch_victim_idx_q;
  logic             [EM_SLOT_IDX_W-1:0] ch_mover_slot_q;
  logic                                 ch_wr_issue;
  logic                                 ch_wr_done;
  logic                                 ch_copy_req;
  logic                                 ch_end_go;
  logic                                 ch_eval_place;
  logic                                 ch_eval_bound;
  logic                                 ch_eval_pick;
  logic             [     EM_SLOTS-1:0] ch_place_mask;
  kc_em_row_t                           ch_place_data;
  logic             [     EM_SLOTS-1:0] ch_disp_mask;
  logic             [     EM_SLOTS-1:0] ch_disp_mover;
  kc_em_row_t                           ch_disp_data;
  logic             [EM_SLOT_IDX_W-1:0] ch_disp_slot;
  logic             [     EM_SLOTS-1:0] rb_mask;
  kc_em_row_t                           rb_data;
  logic             [EM_SLOT_IDX_W-1:0] rb_writer_slot;
  kc_stash_entry_t                      rb_writer;

  // chain datapath
  logic                                 pick_valid;
  logic             [   LANE_IDX_W-1:0] pick_lane;
  logic             [EM_SLOT_IDX_W-1:0] pick_slot;
  logic                                 pick_pair;
  kc_stash_entry_t                      pick_victim;
  logic                                 pick_take;
  logic                                 path_push;
  logic                                 path_pop;
  logic             [EM_BANK_IDX_W-1:0] path_bank;
  logic             [     EM_ROW_W-1:0] path_row;
  logic             [EM_SLOT_IDX_W-1:0] path_slot;
  logic                                 path_pair;
  logic             [      BOUND_W-1:0] path_depth;
  logic                                 copy_ack;
  logic             [   COPY_IDX_W-1:0] copy_idx;
  logic                                 copy_arm;
  logic                                 copies_free;
  logic                                 cuckoo_stash_we;
  logic             [  STASH_IDX_W-1:0] cuckoo_stash_idx;
  kc_stash_entry_t                      cuckoo_stash_entry;
  logic                                 apply_stash_we;
  logic             [  STASH_IDX_W-1:0] apply_stash_idx;
  kc_stash_entry_t                      apply_stash_entry;

  logic                                 new_tag;
  logic                                 parity;

  // hash and stash pipeline
  logic             [       HASH_W-1:0] hash_crc_s1;
  logic             [       HASH_W-1:0] hash_mix_a_s2;
  logic             [       HASH_W-1:0] hash_mix_b_s2;
  kc_em_bucket_t                        bucket_a;
  kc_em_bucket_t                        bucket_b;

  logic             [      STASH_N-1:0] stash_match_c0;
  logic             [      STASH_N-1:0] stash_free_c0;
  logic             [      STASH_N-1:0] stash_match_s1;
  logic             [      STASH_N-1:0] stash_free_s1;
  logic                                 stash_hit_c1;
  logic             [  STASH_IDX_W-1:0] stash_hit_idx_c1;
  logic             [      STASH_N-1:0] stash_hit_onehot_c1;
  logic                                 stash_free_c1;
  logic             [  STASH_IDX_W-1:0] stash_free_idx_c1;
  logic                                 stash_hit_s2;
  logic             [  STASH_IDX_W-1:0] stash_hit_idx_s2;
  logic             [      STASH_N-1:0] stash_hit_onehot_s2;
  logic                                 stash_free_s2;
  logic             [  STASH_IDX_W-1:0] stash_free_idx_s2;
  kc_stash_entry_t                      stash_old_c2;
  kc_stash_entry_t                      stash_old_s3;

  // lanes
  logic             [EM_BANK_IDX_W-1:0] lane_bank_q         [LANES];
  logic             [     EM_ROW_W-1:0] lane_row_q          [LANES];
  kc_em_row_t                           lane_buf_q          [LANES];
  logic             [     EM_SLOTS-1:0] lane_err_q          [LANES];
  logic             [        LANES-1:0] lane_rd_pend_q;
  logic             [        LANES-1:0] lane_rd_wait_q;
  logic             [        LANES-1:0] lane_got_q;
  logic             [        LANES-1:0] lane_wr_pend_q;
  logic             [        LANES-1:0] lane_wr_wait_q;
  logic             [        LANES-1:0] lane_settle_q;
  logic             [        LANES-1:0] lane_log_q;

  logic             [        LANES-1:0] lane_gnt;
  logic             [        LANES-1:0] lane_rvalid;
  logic             [        LANES-1:0] lane_wdone;
  logic             [     EM_SLOTS-1:0] lane_wmask          [LANES];
  kc_em_row_t                           lane_wdata          [LANES];
  logic             [     EM_SLOTS-1:0] lane_settle_mask    [LANES];
  kc_em_row_t                           lane_settle_row     [LANES];
  logic             [        LANES-1:0] lane_settle_eval;

  logic                                 settle_take;
  logic             [   LANE_IDX_W-1:0] settle_lane;
  logic                                 settle_lane_free;
  logic                                 settle_bank_busy;

  // compare and decision
  logic             [     EM_SLOTS-1:0] cmp_hit_c           [LANES];
  logic             [     EM_SLOTS-1:0] cmp_free_c          [LANES];
  logic             [     EM_SLOTS-1:0] cmp_hit_q           [LANES];
  logic             [     EM_SLOTS-1:0] cmp_free_q          [LANES];
  logic                                 cmp_err_q;

  kc_rcode_e                            dec_code_d;
  logic                                 dec_change_d;
  logic             [     EM_SLOTS-1:0] dec_del_mask_d      [LANES];
  logic             [     EM_SLOTS-1:0] dec_add_mask_d      [LANES];
  logic                                 dec_stash_del_d;
  logic                                 dec_stash_add_d;
  logic                                 dec_count_inc_d;
  logic                                 dec_count_dec_d;
  logic             [  PLAN_ROWS_W-1:0] dec_rows_d;
  logic             [   LANE_IDX_W-1:0] dec_add_lane_d;
  logic             [EM_SLOT_IDX_W-1:0] dec_add_slot_d;
  logic             [     EM_SLOTS-1:0] dec_move_to_d       [LANES];
  logic             [EM_SLOT_IDX_W-1:0] dec_move_from_d;
  logic                                 dec_chain_d;

  // placement of the mover
  logic                                 fit_valid;
  logic             [   LANE_IDX_W-1:0] fit_lane;
  logic             [     EM_SLOTS-1:0] fit_mask;
  logic             [     EM_SLOTS-1:0] fit_move_to;
  logic             [EM_SLOT_IDX_W-1:0] fit_move_from;

  kc_rcode_e                            dec_code_q;
  logic                                 dec_change_q;
  logic             [     EM_SLOTS-1:0] dec_del_mask_q      [LANES];
  logic             [     EM_SLOTS-1:0] dec_add_mask_q      [LANES];
  logic                                 dec_stash_del_q;
  logic                                 dec_stash_add_q;
  logic                                 dec_count_inc_q;
  logic                                 dec_count_dec_q;
  logic             [  PLAN_ROWS_W-1:0] dec_rows_q;
  logic             [   LANE_IDX_W-1:0] dec_add_lane_q;
  logic             [EM_SLOT_IDX_W-1:0] dec_add_slot_q;
  logic             [     EM_SLOTS-1:0] dec_move_to_q       [LANES];
  logic             [EM_SLOT_IDX_W-1:0] dec_move_from_q;
  logic                                 dec_log_only_q;

  // apply
  logic                                 apply_start;
  logic                                 apply_stash_del_q;
  logic                                 apply_stash_add_q;
  logic                                 apply_done;
  kc_stash_entry_t                      stash_new_entry;
  logic                                 clr_valid_q;
  kc_em_hit_loc_t                       clr_loc_q;
  logic                                 clr_wide_q;

  assign parity = ctrl_em_parity;
  assign new_tag = ~ctrl_em_parity;

  // state
  assign apply_start = (state_q == EM_PLAN) && ctrl_em_apply;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      EM_IDLE: if (ctrl_em_start) state_d = EM_HASH_MIX;
      EM_HASH_MIX: state_d = EM_HASH_BUCKET;
      EM_HASH_BUCKET: state_d = EM_READ;
      EM_READ: if (&lane_got_q) state_d = ch_active_q ? EM_CH_EVAL : EM_DECIDE;
      EM_DECIDE: state_d = dec_chain_d ? EM_CH_EVAL : EM_PLAN;
      EM_PLAN: begin
        if (ctrl_em_apply) state_d = EM_APPLY;
        else if (ctrl_em_cancel) state_d = EM_IDLE;
      end
      EM_APPLY: if (apply_done) state_d = EM_IDLE;
      EM_CH_EVAL: begin
        if (ch_eval_place || ch_eval_pick) state_d = EM_CH_COPY;
        else if (ch_eval_bound) state_d = EM_RB_ISSUE;
        else state_d = EM_CH_END;
      end
      EM_CH_COPY: if (copy_ack || ch_final_q) state_d = EM_CH_WRITE;
      EM_CH_WRITE: begin
        if (ch_wr_done) state_d = ch_final_q ? EM_CH_END : EM_CH_HASH;
      end
      EM_CH_HASH: state_d = EM_HASH_MIX;
      EM_RB_ISSUE: state_d = EM_RB_READ;
      EM_RB_READ:
      if (lane_got_q[0]) state_d = (path_depth == BOUND_W'(1)) ? EM_RB_WRITE : EM_RB_COPY;
      EM_RB_COPY: if (copy_ack) state_d = EM_RB_WRITE;
      EM_RB_WRITE: begin
        if (ch_wr_done) state_d = (path_depth == BOUND_W'(1)) ? EM_CH_END : EM_RB_ISSUE;
      end
      EM_CH_END: if (copies_free) state_d = EM_PLAN;
      default: state_d = EM_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EM_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // key hash
  always_ff @(posedge clk) begin
    if ((state_q == EM_IDLE) && ctrl_em_start) begin
      hash_crc_s1 <= crc32c_key(ctrl_em_key, ctrl_em_wide);
    end else if (state_q == EM_CH_HASH) begin
      hash_crc_s1 <= crc32c_key(mv_key_q, mv_wide_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EM_HASH_MIX) begin
      hash_mix_a_s2 <= hash_mix(hash_crc_s1 ^ ctrl_em_seed_a);
      hash_mix_b_s2 <= hash_mix(hash_crc_s1 ^ ctrl_em_seed_b);
    end
  end

  assign bucket_a = em_bucket(hash_mix_a_s2);
  assign bucket_b = em_bucket(hash_mix_b_s2);

  // stash compare
  always_comb begin
    for (int i = 0; i < STASH_N; i++) begin
      stash_match_c0[i] =
          entry_visible(stash_upd_entries[i].state, stash_upd_entries[i].tag, parity) &&
          (stash_upd_entries[i].wide == ctrl_em_wide) && (stash_upd_entries[i].key == ctrl_em_key);
      stash_free_c0[i] = (stash_upd_entries[i].state == ST_EMPTY) && (i < STASH_OVERFLOW_N);
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == EM_IDLE) && ctrl_em_start) begin
      stash_match_s1 <= stash_match_c0;
      stash_free_s1  <= stash_free_c0;
    end
  end

  // stash hit and free pick
  always_comb begin
    stash_hit_c1        = 1'b0;
    stash_hit_idx_c1    = '0;
    stash_hit_onehot_c1 = '0;
    stash_free_c1       = 1'b0;
    stash_free_idx_c1   = '0;
    for (int i = STASH_N - 1; i >= 0; i--) begin
      if (stash_match_s1[i]) begin
        stash_hit_c1           = 1'b1;
        stash_hit_idx_c1       = STASH_IDX_W'(i);
        stash_hit_onehot_c1    = '0;
        stash_hit_onehot_c1[i] = 1'b1;
      end
      if (stash_free_s1[i]) begin
        stash_free_c1     = 1'b1;
        stash_free_idx_c1 = STASH_IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == EM_HASH_MIX) && !ch_active_q) begin
      stash_hit_s2        <= stash_hit_c1;
      stash_hit_idx_s2    <= stash_hit_idx_c1;
      stash_hit_onehot_s2 <= stash_hit_onehot_c1;
      stash_free_s2       <= stash_free_c1;
      stash_free_idx_s2   <= stash_free_idx_c1;
    end
  end

  always_comb begin
    stash_old_c2 = '0;
    for (int i = 0; i < STASH_N; i++) begin
      stash_old_c2 = stash_old_c2 |
          (stash_upd_entries[i] & {$bits(kc_stash_entry_t) {stash_hit_onehot_s2[i]}});
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == EM_HASH_BUCKET) && !ch_active_q) begin
      stash_old_s3 <= stash_old_c2;
    end
  end

  // lane responses by bank
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_gnt[l]    = tmem_upd_em_mnt_gnt[lane_bank_q[l]];
      lane_rvalid[l] = tmem_upd_em_mnt_rvalid[lane_bank_q[l]];
      lane_wdone[l]  = tmem_upd_em_mnt_wdone[lane_bank_q[l]];
    end
  end

  // settle row update
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        lane_settle_row[l][s]  = '0;
        lane_settle_mask[l][s] = 1'b0;
        if (!lane_err_q[l][s]) begin
          if (lane_buf_q[l][s].state == ST_PEND_ADD) begin
            lane_settle_row[l][s]       = lane_buf_q[l][s];
            lane_settle_row[l][s].state = ST_VALID;
            lane_settle_row[l][s].tag   = 1'b0;
            lane_settle_mask[l][s]      = 1'b1;
          end else if (lane_buf_q[l][s].state == ST_PEND_DEL) begin
            lane_settle_mask[l][s] = 1'b1;
          end
        end
      end
      lane_settle_eval[l] = lane_settle_q[l] && lane_got_q[l];
    end
  end

  // lane write data
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (state_q == EM_APPLY) begin
        lane_wmask[l] = dec_del_mask_q[l] | dec_add_mask_q[l] | dec_move_to_q[l];
        for (int s = 0; s < EM_SLOTS; s++) begin
          lane_wdata[l][s] = lane_buf_q[l][s];
          if (dec_move_to_q[l][s]) begin
            lane_wdata[l][s] = lane_buf_q[l][dec_move_from_q];
          end else if (dec_del_mask_q[l][s]) begin
            lane_wdata[l][s].state = ST_PEND_DEL;
            lane_wdata[l][s].tag   = new_tag;
          end else if (dec_add_mask_q[l][s]) begin
            lane_wdata[l][s].state = ST_PEND_ADD;
            lane_wdata[l][s].tag = new_tag;
            lane_wdata[l][s].gen = (l < WAY_LANES) ? ctrl_em_gen_a : ctrl_em_gen_b;
            lane_wdata[l][s].wide = ctrl_em_wide;
            lane_wdata[l][s].upper = ctrl_em_wide && s[0];
            lane_wdata[l][s].is_static = ctrl_em_static;
            lane_wdata[l][s].result = ctrl_em_result;
            lane_wdata[l][s].key       = (ctrl_em_wide && !s[0]) ?
                ctrl_em_key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] : ctrl_em_key[EM_KEY_NARROW_W-1:0];
          end
        end
      end else if ((state_q == EM_CH_WRITE) || (state_q == EM_RB_WRITE)) begin
        lane_wmask[l] = (ch_lane_q == LANE_IDX_W'(l)) ? ch_wmask_q : '0;
        lane_wdata[l] = ch_wdata_q;
      end else begin
        lane_wmask[l] = lane_settle_mask[l];
        lane_wdata[l] = lane_settle_row[l];
      end
    end
  end

  // maintenance ports
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      upd_tmem_em_mnt_req[b]   = 1'b0;
      upd_tmem_em_mnt_write[b] = 1'b0;
      upd_tmem_em_mnt_row[b]   = '0;
      upd_tmem_em_mnt_wmask[b] = '0;
      upd_tmem_em_mnt_wdata[b] = '0;
      for (int l = 0; l < LANES; l++) begin
        if ((lane_rd_pend_q[l] || lane_wr_pend_q[l]) && (lane_bank_q[l] == EM_BANK_IDX_W'(b))) begin
          upd_tmem_em_mnt_req[b]   = 1'b1;
          upd_tmem_em_mnt_write[b] = lane_wr_pend_q[l];
          upd_tmem_em_mnt_row[b]   = lane_row_q[l];
          upd_tmem_em_mnt_wmask[b] = lane_wr_pend_q[l] ? lane_wmask[l] : '0;
          upd_tmem_em_mnt_wdata[b] = lane_wr_pend_q[l] ? lane_wdata[l] : '0;
        end
      end
    end
  end

  // settle intake
  always_comb begin
    settle_lane      = '0;
    settle_lane_free = 1'b0;
    settle_bank_busy = 1'b0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (!lane_settle_q[l]) begin
        settle_lane      = LANE_IDX_W'(l);
        settle_lane_free = 1'b1;
      end
      if (lane_settle_q[l] && (lane_bank_q[l] == ctrl_em_settle_bank)) begin
        settle_bank_busy = 1'b1;
      end
    end
  end

  // a second settle of a row already in a lane waits for that lane, because two reads before
  // the first write would lose a settle
  assign em_ctrl_settle_ready = (state_q == EM_IDLE) && settle_lane_free && !settle_bank_busy;
  assign settle_take = ctrl_em_settle_valid && em_ctrl_settle_ready;
  assign em_ctrl_settle_idle = !(|lane_settle_q);

  // lane control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_rd_pend_q <= '0;
      lane_rd_wait_q <= '0;
      lane_got_q     <= '0;
      lane_wr_pend_q <= '0;
      lane_wr_wait_q <= '0;
      lane_settle_q  <= '0;
      lane_log_q     <= '0;
      for (int l = 0; l < LANES; l++) begin
        lane_bank_q[l] <= '0;
        lane_row_q[l]  <= '0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (state_q == EM_HASH_BUCKET) begin
          lane_bank_q[l] <= (l < WAY_LANES) ?
              {1'b0, (l == 0) ? bucket_a.bank_first : bucket_a.bank_second} :
              {1'b1, (l == WAY_LANES) ? bucket_b.bank_first : bucket_b.bank_second};
          lane_row_q[l] <= (l < WAY_LANES) ? bucket_a.row : bucket_b.row;
          lane_rd_pend_q[l] <= 1'b1;
          lane_got_q[l] <= 1'b0;
        end else if ((state_q == EM_RB_ISSUE) && (l == 0)) begin
          lane_bank_q[l] <= path_bank;
          lane_row_q[l] <= path_row;
          lane_rd_pend_q[l] <= 1'b1;
          lane_got_q[l] <= 1'b0;
        end else if (ch_end_go && (l == 0)) begin
          lane_bank_q[l] <= k_bank_q;
          lane_row_q[l]  <= k_row_q;
        end else if (settle_take && (settle_lane == LANE_IDX_W'(l))) begin
          lane_bank_q[l] <= ctrl_em_settle_bank;
          lane_row_q[l] <= ctrl_em_settle_row;
          lane_rd_pend_q[l] <= 1'b1;
          lane_got_q[l] <= 1'b0;
          lane_settle_q[l] <= 1'b1;
        end else begin
          if (lane_rd_pend_q[l] && lane_gnt[l]) begin
            lane_rd_pend_q[l] <= 1'b0;
            lane_rd_wait_q[l] <= 1'b1;
          end
          if (lane_rd_wait_q[l] && lane_rvalid[l]) begin
            lane_rd_wait_q[l] <= 1'b0;
            lane_got_q[l] <= 1'b1;
          end
          if (lane_settle_eval[l]) begin
            lane_got_q[l] <= 1'b0;
            if (|lane_settle_mask[l]) begin
              lane_wr_pend_q[l] <= 1'b1;
            end else begin
              lane_settle_q[l] <= 1'b0;
            end
          end
          if (apply_start) begin
            lane_wr_pend_q[l] <= |(dec_del_mask_q[l] | dec_add_mask_q[l]);
            lane_log_q[l] <= (|(dec_del_mask_q[l] | dec_add_mask_q[l])) ||
                (dec_log_only_q && (l == 0));
          end
          if (ch_wr_issue && (ch_lane_q == LANE_IDX_W'(l))) begin
            lane_wr_pend_q[l] <= 1'b1;
          end
          if (lane_wr_pend_q[l] && lane_gnt[l]) begin
            lane_wr_pend_q[l] <= 1'b0;
            lane_wr_wait_q[l] <= 1'b1;
          end
          if (lane_wr_wait_q[l] && lane_wdone[l]) begin
            lane_wr_wait_q[l] <= 1'b0;
            lane_settle_q[l]  <= 1'b0;
          end
        end
      end
      if (em_ctrl_log_valid) begin
        lane_log_q <= lane_log_q & (lane_log_q - 1'b1);
      end
    end
  end

  // row capture
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (lane_rd_wait_q[l] && lane_rvalid[l]) begin
        lane_buf_q[l] <= tmem_upd_em_mnt_rdata[lane_bank_q[l]];
        lane_err_q[l] <= tmem_upd_em_mnt_rerr[lane_bank_q[l]];
      end
    end
  end

  // slot compare
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        logic                       visible;
        logic [EM_KEY_NARROW_W-1:0] key_part;
        visible = !lane_err_q[l][s] &&
            entry_visible(lane_buf_q[l][s].state, lane_buf_q[l][s].tag, parity) &&
            (lane_buf_q[l][s].gen == ((l < WAY_LANES) ? ctrl_em_gen_a : ctrl_em_gen_b));
        key_part = (ctrl_em_wide && !s[0]) ?
            ctrl_em_key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] : ctrl_em_key[EM_KEY_NARROW_W-1:0];
        cmp_hit_c[l][s] = visible && (lane_buf_q[l][s].wide == ctrl_em_wide) &&
            (lane_buf_q[l][s].upper == (ctrl_em_wide && s[0])) &&
            (lane_buf_q[l][s].key == key_part);
        cmp_free_c[l][s] = !lane_err_q[l][s] && (lane_buf_q[l][s].state == ST_EMPTY);
      end
      if (ctrl_em_wide) begin
        cmp_hit_c[l] = pair_free(cmp_hit_c[l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == EM_READ) && (&lane_got_q)) begin
      cmp_hit_q  <= cmp_hit_c;
      cmp_free_q <= cmp_free_c;
      cmp_err_q  <= |{lane_err_q[0], lane_err_q[1], lane_err_q[2], lane_err_q[3]};
    end
  end

  // least loaded candidate with room, ties to the lower lane; a wide mover may compact a row
  always_comb begin
    logic [   SLOT_CNT_W-1:0] fit_free;
    logic [   SLOT_CNT_W-1:0] lane_free;
    logic [     EM_SLOTS-1:0] lane_pairs;
    logic                     compact_ok;
    logic [EM_SLOT_IDX_W-1:0] compact_from;
    logic [EM_SLOT_IDX_W-1:0] compact_to;
    logic                     room;
    fit_valid     = 1'b0;
    fit_lane      = '0;
    fit_free      = '0;
    fit_mask      = '0;
    fit_move_to   = '0;
    fit_move_from = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_free = '0;
      for (int s = 0; s < EM_SLOTS; s++) begin
        lane_free = lane_free + SLOT_CNT_W'(cmp_free_q[l][s]);
      end
      lane_pairs = pair_free(cmp_free_q[l]);
      compact_from = cmp_free_q[l][2] ? 2'd3 : 2'd2;
      compact_to = cmp_free_q[l][0] ? 2'd0 : 2'd1;
      compact_ok   = (lane_free >= SLOT_CNT_W'(2)) && !(|lane_pairs) && !lane_err_q[l][compact_from] &&
          (lane_buf_q[l][compact_from].state == ST_VALID) && !lane_buf_q[l][compact_from].wide;
      room = mv_wide_q ? ((|lane_pairs) || compact_ok) : (|cmp_free_q[l]);
      if (room && (!fit_valid || (lane_free > fit_free))) begin
        fit_valid = 1'b1;
        fit_lane = LANE_IDX_W'(l);
        fit_free = lane_free;
        fit_mask = (mv_wide_q && !(|lane_pairs)) ? 4'b1100 :
            first_entry(mv_wide_q ? lane_pairs : cmp_free_q[l], mv_wide_q);
        fit_move_to = '0;
        fit_move_from = compact_from;
        if (mv_wide_q && !(|lane_pairs)) begin
          fit_move_to[compact_to] = 1'b1;
        end
      end
    end
  end

  // decision
  always_comb begin
    logic                   bucket_hit;
    logic [ LANE_IDX_W-1:0] hit_lane;
    logic                   found;
    logic [EM_RESULT_W-1:0] old_result;
    logic                   old_static;
    logic                   identical;
    logic                   place;
    logic                   delete_hit;

    bucket_hit = 1'b0;
    hit_lane   = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (|cmp_hit_q[l]) begin
        bucket_hit = 1'b1;
        hit_lane   = LANE_IDX_W'(l);
      end
    end
    found = bucket_hit || stash_hit_s2;

    old_result = stash_old_s3.result;
    old_static = stash_old_s3.is_static;
    if (bucket_hit) begin
      for (int s = EM_SLOTS - 1; s >= 0; s--) begin
        if (cmp_hit_q[hit_lane][s]) begin
          old_result = lane_buf_q[hit_lane][s].result;
          old_static = lane_buf_q[hit_lane][s].is_static;
        end
      end
    end
    identical       = found && (old_result == ctrl_em_result) && (old_static == ctrl_em_static);

    dec_code_d      = RC_OK;
    dec_change_d    = 1'b0;
    dec_stash_del_d = 1'b0;
    dec_stash_add_d = 1'b0;
    dec_count_inc_d = 1'b0;
    dec_count_dec_d = 1'b0;
    place           = 1'b0;
    delete_hit      = 1'b0;
    dec_chain_d     = 1'b0;
    if (cmp_err_q) begin
      dec_code_d = RC_UNCORRECTABLE;
    end else if (ctrl_em_delete) begin
      if (found) begin
        dec_change_d    = 1'b1;
        delete_hit      = 1'b1;
        dec_count_dec_d = 1'b1;
      end else begin
        dec_code_d = RC_NOT_FOUND;
      end
    end else if (!(found && identical)) begin
      if (fit_valid || stash_free_s2) begin
        dec_change_d    = 1'b1;
        place           = 1'b1;
        delete_hit      = found;
        dec_count_inc_d = !found;
      end else begin
        dec_code_d = RC_TABLE_FULL;
      end
      dec_chain_d = !found && !fit_valid && (bound_q != '0);
    end

    dec_stash_del_d = delete_hit && !bucket_hit;
    dec_stash_add_d = place && !fit_valid;
    dec_add_lane_d  = fit_lane;
    dec_move_from_d = fit_move_from;
    dec_add_slot_d  = '0;
    for (int s = EM_SLOTS - 1; s >= 0; s--) begin
      if (fit_mask[s]) begin
        dec_add_slot_d = EM_SLOT_IDX_W'(s);
      end
    end
    dec_rows_d = '0;
    for (int l = 0; l < LANES; l++) begin
      dec_del_mask_d[l] = (delete_hit && bucket_hit && (hit_lane == LANE_IDX_W'(l))) ?
          first_entry(cmp_hit_q[l], ctrl_em_wide) : '0;
      dec_add_mask_d[l] = (place && fit_valid && (fit_lane == LANE_IDX_W'(l))) ? fit_mask : '0;
      dec_move_to_d[l] = (place && fit_valid && (fit_lane == LANE_IDX_W'(l))) ? fit_move_to : '0;
      dec_rows_d = dec_rows_d + PLAN_ROWS_W'(|(dec_del_mask_d[l] | dec_add_mask_d[l]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_code_q      <= RC_OK;
      dec_change_q    <= 1'b0;
      dec_stash_del_q <= 1'b0;
      dec_stash_add_q <= 1'b0;
      dec_count_inc_q <= 1'b0;
      dec_count_dec_q <= 1'b0;
      dec_rows_q      <= '0;
      dec_add_lane_q  <= '0;
      dec_add_slot_q  <= '0;
      dec_move_from_q <= '0;
      dec_log_only_q  <= 1'b0;
      for (int l = 0; l < LANES; l++) begin
        dec_del_mask_q[l] <= '0;
        dec_add_mask_q[l] <= '0;
        dec_move_to_q[l]  <= '0;
      end
    end else if (ch_end_go) begin
      // chain outcome: the new key is already written, or goes to the stash
      dec_code_q      <= (ch_ok_q || stash_free_s2) ? RC_OK : RC_CHAIN_TOO_LONG;
      dec_change_q    <= ch_ok_q || stash_free_s2;
      dec_stash_del_q <= 1'b0;
      dec_stash_add_q <= !ch_ok_q && stash_free_s2;
      dec_count_inc_q <= ch_ok_q || stash_free_s2;
      dec_count_dec_q <= 1'b0;
      dec_rows_q      <= PLAN_ROWS_W'(ch_ok_q);
      dec_add_lane_q  <= '0;
      dec_add_slot_q  <= k_slot_q;
      dec_log_only_q  <= ch_ok_q;
      for (int l = 0; l < LANES; l++) begin
        dec_del_mask_q[l] <= '0;
        dec_add_mask_q[l] <= '0;
        dec_move_to_q[l]  <= '0;
      end
    end else if (state_q == EM_DECIDE) begin
      dec_move_from_q <= dec_move_from_d;
      dec_move_to_q   <= dec_move_to_d;
      dec_log_only_q  <= 1'b0;
      dec_code_q      <= dec_code_d;
      dec_change_q    <= dec_change_d;
      dec_stash_del_q <= dec_stash_del_d;
      dec_stash_add_q <= dec_stash_add_d;
      dec_count_inc_q <= dec_count_inc_d;
      dec_count_dec_q <= dec_count_dec_d;
      dec_rows_q      <= dec_rows_d;
      dec_add_lane_q  <= dec_add_lane_d;
      dec_add_slot_q  <= dec_add_slot_d;
      dec_del_mask_q  <= dec_del_mask_d;
      dec_add_mask_q  <= dec_add_mask_d;
    end
  end

  // chain decisions
  assign ch_eval_place = !mv_new_q && fit_valid;
  assign ch_eval_bound = !ch_eval_place && !mv_new_q && ((path_depth >= bound_q) || !pick_valid);
  assign ch_eval_pick = !ch_eval_place && !ch_eval_bound && pick_valid;
  assign pick_take = (state_q == EM_CH_EVAL) && ch_eval_pick;
  assign path_push = pick_take;
  assign path_pop = (state_q == EM_RB_WRITE) && ch_wr_done;
  assign ch_copy_req = ((state_q == EM_CH_COPY) && !ch_final_q) || (state_q == EM_RB_COPY);
  assign ch_wr_issue = ((state_q == EM_CH_COPY) && (copy_ack || ch_final_q)) ||
      ((state_q == EM_RB_COPY) && copy_ack) ||
      ((state_q == EM_RB_READ) && lane_got_q[0] && (path_depth == BOUND_W'(1)));
  assign ch_wr_done = ((state_q == EM_CH_WRITE) || (state_q == EM_RB_WRITE)) &&
      lane_wr_wait_q[ch_lane_q] && lane_wdone[ch_lane_q];
  assign copy_arm = ch_wr_done && !mv_new_q;
  assign ch_end_go = (state_q == EM_CH_END) && copies_free;

  // placement of a displaced entry, with compaction
  always_comb begin
    for (int s = 0; s < EM_SLOTS; s++) begin
      ch_place_mask[s] = fit_mask[s] || fit_move_to[s];
      ch_place_data[s] = '0;
      if (fit_move_to[s]) begin
        ch_place_data[s] = lane_buf_q[fit_lane][fit_move_from];
      end else if (fit_mask[s]) begin
        ch_place_data[s] = entry_slot(
          mv_key_q,
          mv_wide_q,
          mv_static_q,
          mv_result_q,
          s[0],
          ST_VALID,
          1'b0,
          lane_bank_q[fit_lane][EM_BANK_IDX_W-1] ? ctrl_em_gen_b : ctrl_em_gen_a
        );
      end
    end
  end

  // displacement: the mover takes the victim's slot or pair
  always_comb begin
    logic [EM_SLOT_IDX_W-1:0] even;
    even          = {pick_slot[1], 1'b0};
    ch_disp_slot  = pick_victim.wide ? even : pick_slot;
    ch_disp_mask  = '0;
    ch_disp_mover = '0;
    if (pick_pair) begin
      ch_disp_mask[even]      = 1'b1;
      ch_disp_mask[even|2'd1] = 1'b1;
    end else begin
      ch_disp_mask[pick_slot] = 1'b1;
    end
    if (mv_wide_q) begin
      ch_disp_mover = ch_disp_mask;
    end else begin
      ch_disp_mover[ch_disp_slot] = 1'b1;
    end
    for (int s = 0; s < EM_SLOTS; s++) begin
      ch_disp_data[s] = '0;
      if (ch_disp_mover[s]) begin
        ch_disp_data[s] = entry_slot(
          mv_key_q,
          mv_wide_q,
          mv_static_q,
          mv_result_q,
          s[0],
          mv_new_q ? ST_PEND_ADD : ST_VALID,
          mv_new_q && new_tag,
          lane_bank_q[pick_lane][EM_BANK_IDX_W-1] ? ctrl_em_gen_b : ctrl_em_gen_a
        );
      end
    end
  end

  // rollback: the mover goes back to its old place, and the entry there becomes the mover
  always_comb begin
    logic [EM_SLOT_IDX_W-1:0] even;
    even = {path_slot[1], 1'b0};
    rb_writer_slot = path_pair ? even : path_slot;
    rb_writer = '0;
    rb_writer.state = ST_VALID;
    rb_writer.move_copy = 1'b1;
    rb_writer.wide = lane_buf_q[0][rb_writer_slot].wide;
    rb_writer.is_static = lane_buf_q[0][rb_writer_slot].is_static;
    rb_writer.result = lane_buf_q[0][rb_writer_slot].result;
    rb_writer.key       = lane_buf_q[0][rb_writer_slot].wide ?
        {lane_buf_q[0][even].key, lane_buf_q[0][even|2'd1].key} :
        {{(EM_KEY_WIDE_W - EM_KEY_NARROW_W) {1'b0}}, lane_buf_q[0][rb_writer_slot].key};
    rb_mask = '0;
    if (path_pair) begin
      rb_mask[even]      = 1'b1;
      rb_mask[even|2'd1] = 1'b1;
    end else begin
      rb_mask[path_slot] = 1'b1;
    end
    for (int s = 0; s < EM_SLOTS; s++) begin
      rb_data[s] = '0;
      if (rb_mask[s] && (mv_wide_q || (EM_SLOT_IDX_W'(s) == path_slot))) begin
        rb_data[s] = entry_slot(
          mv_key_q,
          mv_wide_q,
          mv_static_q,
          mv_result_q,
          s[0],
          ST_VALID,
          1'b0,
          path_bank[EM_BANK_IDX_W-1] ? ctrl_em_gen_b : ctrl_em_gen_a
        );
      end
    end
  end

  // chain write registers
  always_ff @(posedge clk) begin
    if ((state_q == EM_CH_EVAL) && ch_eval_place) begin
      ch_lane_q  <= fit_lane;
      ch_wmask_q <= ch_place_mask;
      ch_wdata_q <= ch_place_data;
    end else if (pick_take) begin
      ch_lane_q       <= pick_lane;
      ch_wmask_q      <= ch_disp_mask;
      ch_wdata_q      <= ch_disp_data;
      ch_victim_q     <= pick_victim;
      ch_mover_slot_q <= mv_wide_q ? {pick_slot[1], 1'b0} : ch_disp_slot;
    end else if (state_q == EM_RB_ISSUE) begin
      ch_lane_q <= '0;
    end else if ((state_q == EM_RB_READ) && lane_got_q[0]) begin
      ch_wmask_q  <= rb_mask;
      ch_wdata_q  <= rb_data;
      ch_victim_q <= rb_writer;
    end
    if (ch_copy_req && copy_ack) begin
      ch_victim_idx_q <= copy_idx;
    end
  end

  // chain state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_new_q       <= 1'b0;
      mv_copy_idx_q  <= '0;
      origin_valid_q <= 1'b0;
      origin_bank_q  <= '0;
      origin_row_q   <= '0;
      bound_q        <= '0;
      ch_active_q    <= 1'b0;
      ch_ok_q        <= 1'b0;
      ch_final_q     <= 1'b0;
      k_bank_q       <= '0;
      k_row_q        <= '0;
      k_slot_q       <= '0;
    end else begin
      if ((state_q == EM_IDLE) && ctrl_em_start) begin
        mv_new_q <= 1'b1;
        origin_valid_q <= 1'b0;
        bound_q        <= (ctrl_em_bound > 7'(CUCKOO_BOUND_MAX)) ? BOUND_W'(CUCKOO_BOUND_MAX) :
            BOUND_W'(ctrl_em_bound);
        ch_ok_q <= 1'b0;
        ch_final_q <= 1'b0;
      end
      if ((state_q == EM_DECIDE) && dec_chain_d) begin
        ch_active_q <= 1'b1;
      end else if (ch_end_go) begin
        ch_active_q <= 1'b0;
      end
      if (state_q == EM_CH_EVAL) begin
        ch_final_q <= ch_eval_place;
      end
      if (ch_wr_done && (state_q == EM_CH_WRITE)) begin
        if (ch_final_q) begin
          ch_ok_q <= 1'b1;
        end else begin
          if (mv_new_q) begin
            k_bank_q <= lane_bank_q[ch_lane_q];
            k_row_q  <= lane_row_q[ch_lane_q];
            k_slot_q <= ch_mover_slot_q;
          end
          mv_new_q       <= 1'b0;
          mv_copy_idx_q  <= ch_victim_idx_q;
          origin_valid_q <= 1'b1;
          origin_bank_q  <= lane_bank_q[ch_lane_q];
          origin_row_q   <= lane_row_q[ch_lane_q];
        end
      end
      if (path_pop && (path_depth != BOUND_W'(1))) begin
        mv_copy_idx_q <= ch_victim_idx_q;
      end
    end
  end

  // mover entry
  always_ff @(posedge clk) begin
    if ((state_q == EM_IDLE) && ctrl_em_start) begin
      mv_key_q    <= ctrl_em_key;
      mv_wide_q   <= ctrl_em_wide;
      mv_static_q <= ctrl_em_static;
      mv_result_q <= ctrl_em_result;
    end else if ((ch_wr_done && (state_q == EM_CH_WRITE) && !ch_final_q) ||
                 (path_pop && (path_depth != BOUND_W'(1)))) begin
      mv_key_q    <= ch_victim_q.key;
      mv_wide_q   <= ch_victim_q.wide;
      mv_static_q <= ch_victim_q.is_static;
      mv_result_q <= ch_victim_q.result;
    end
  end

  kc_upd_cuckoo u_cuckoo (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .em_cuckoo_lane_bank   (lane_bank_q),
      .em_cuckoo_lane_row    (lane_buf_q),
      .em_cuckoo_lane_err    (lane_err_q),
      .em_cuckoo_mover_wide  (mv_wide_q),
      .em_cuckoo_origin_valid(origin_valid_q),
      .em_cuckoo_origin_bank (origin_bank_q),
      .em_cuckoo_origin_row  (origin_row_q),
      .em_cuckoo_lane_addr   (lane_row_q),
      .cuckoo_em_pick_valid  (pick_valid),
      .cuckoo_em_pick_lane   (pick_lane),
      .cuckoo_em_pick_slot   (pick_slot),
      .cuckoo_em_pick_pair   (pick_pair),
      .cuckoo_em_pick_victim (pick_victim),
      .em_cuckoo_pick_take   (pick_take),
      .em_cuckoo_path_clear  ((state_q == EM_IDLE) && ctrl_em_start),
      .em_cuckoo_path_push   (path_push),
      .em_cuckoo_path_bank   (lane_bank_q[pick_lane]),
      .em_cuckoo_path_row    (lane_row_q[pick_lane]),
      .em_cuckoo_path_slot   (ch_disp_slot),
      .em_cuckoo_path_pair   (pick_pair),
      .em_cuckoo_path_pop    (path_pop),
      .cuckoo_em_path_bank   (path_bank),
      .cuckoo_em_path_row    (path_row),
      .cuckoo_em_path_slot   (path_slot),
      .cuckoo_em_path_pair   (path_pair),
      .cuckoo_em_path_depth  (path_depth),
      .em_cuckoo_copy_req    (ch_copy_req),
      .em_cuckoo_copy_entry  (ch_victim_q),
      .cuckoo_em_copy_ack    (copy_ack),
      .cuckoo_em_copy_idx    (copy_idx),
      .em_cuckoo_copy_arm    (copy_arm),
      .em_cuckoo_copy_arm_idx(mv_copy_idx_q),
      .cuckoo_em_copies_free (copies_free),
      .cuckoo_stash_we       (cuckoo_stash_we),
      .cuckoo_stash_idx      (cuckoo_stash_idx),
      .cuckoo_stash_entry    (cuckoo_stash_entry)
  );

  // plan to control
  assign em_ctrl_plan_valid     = (state_q == EM_PLAN);
  assign em_ctrl_plan_code      = dec_code_q;
  assign em_ctrl_plan_change    = dec_change_q;
  assign em_ctrl_plan_rows      = dec_rows_q;
  assign em_ctrl_plan_count_inc = dec_count_inc_q;
  assign em_ctrl_plan_count_dec = dec_count_dec_q;

  // stash writes, old copy first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_stash_del_q <= 1'b0;
      apply_stash_add_q <= 1'b0;
    end else if (apply_start || apply_stash_we) begin
      apply_stash_del_q <= apply_start && dec_stash_del_q;
      apply_stash_add_q <= apply_start ? dec_stash_add_q : (apply_stash_add_q && apply_stash_del_q);
    end
  end

  always_comb begin
    stash_new_entry           = '0;
    stash_new_entry.state     = ST_PEND_ADD;
    stash_new_entry.tag       = new_tag;
    stash_new_entry.wide      = ctrl_em_wide;
    stash_new_entry.is_static = ctrl_em_static;
    stash_new_entry.result    = ctrl_em_result;
    stash_new_entry.key       = ctrl_em_key;

    apply_stash_we            = apply_stash_del_q || apply_stash_add_q;
    apply_stash_idx           = apply_stash_del_q ? stash_hit_idx_s2 : stash_free_idx_s2;
    apply_stash_entry         = stash_new_entry;
    if (apply_stash_del_q) begin
      apply_stash_entry       = stash_old_s3;
      apply_stash_entry.state = ST_PEND_DEL;
      apply_stash_entry.tag   = new_tag;
    end
  end

  // move copies and command writes never overlap
  assign upd_stash_we    = apply_stash_we || cuckoo_stash_we;
  assign upd_stash_idx   = cuckoo_stash_we ? cuckoo_stash_idx : apply_stash_idx;
  assign upd_stash_entry = cuckoo_stash_we ? cuckoo_stash_entry : apply_stash_entry;

  // hit and age clear of the new location
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= 1'b0;
      clr_wide_q  <= 1'b0;
      clr_loc_q   <= '0;
    end else if (apply_start || clr_valid_q) begin
      clr_valid_q         <= apply_start && (dec_stash_add_q || dec_log_only_q ||
                                             (|dec_add_mask_q[dec_add_lane_q]));
      clr_wide_q <= ctrl_em_wide;
      clr_loc_q.valid <= apply_start;
      clr_loc_q.stash <= dec_stash_add_q;
      clr_loc_q.bank <= dec_stash_add_q ? '0 : lane_bank_q[dec_add_lane_q];
      clr_loc_q.row <= dec_stash_add_q ? '0 : lane_row_q[dec_add_lane_q];
      clr_loc_q.slot <= dec_stash_add_q ? '0 : dec_add_slot_q;
      clr_loc_q.stash_idx <= dec_stash_add_q ? stash_free_idx_s2 : '0;
    end
  end

  assign upd_hitmem_clr_valid = clr_valid_q;
  assign upd_hitmem_clr_loc   = clr_loc_q;
  assign upd_hitmem_clr_wide  = clr_wide_q;

  // row log, one lane per cycle
  always_comb begin
    em_ctrl_log_valid = (state_q == EM_APPLY) && (|lane_log_q);
    em_ctrl_log_bank  = '0;
    em_ctrl_log_row   = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_log_q[l]) begin
        em_ctrl_log_bank = lane_bank_q[l];
        em_ctrl_log_row  = lane_row_q[l];
      end
    end
  end

  assign apply_done = (state_q == EM_APPLY) && !(|lane_wr_pend_q) && !(|lane_wr_wait_q) &&
      !(|lane_log_q) && !apply_stash_del_q && !apply_stash_add_q;
  assign em_ctrl_apply_done = apply_done;

endmodule
