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

  typedef enum logic [2:0] {
    EM_IDLE,
    EM_HASH_MIX,
    EM_HASH_BUCKET,
    EM_READ,
    EM_DECIDE,
    EM_PLAN,
    EM_APPLY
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

  kc_upd_em_state_e                     state_q;
  kc_upd_em_state_e                     state_d;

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
      EM_IDLE:        if (ctrl_em_start) state_d = EM_HASH_MIX;
      EM_HASH_MIX:    state_d = EM_HASH_BUCKET;
      EM_HASH_BUCKET: state_d = EM_READ;
      EM_READ:        if (&lane_got_q) state_d = EM_DECIDE;
      EM_DECIDE:      state_d = EM_PLAN;
      EM_PLAN: begin
        if (ctrl_em_apply) state_d = EM_APPLY;
        else if (ctrl_em_cancel) state_d = EM_IDLE;
      end
      EM_APPLY:       if (apply_done) state_d = EM_IDLE;
      default:        state_d = EM_IDLE;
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
    if (state_q == EM_HASH_MIX) begin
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
    if (state_q == EM_HASH_BUCKET) begin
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
        lane_wmask[l] = dec_del_mask_q[l] | dec_add_mask_q[l];
        for (int s = 0; s < EM_SLOTS; s++) begin
          lane_wdata[l][s] = lane_buf_q[l][s];
          if (dec_del_mask_q[l][s]) begin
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
            lane_log_q[l] <= |(dec_del_mask_q[l] | dec_add_mask_q[l]);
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

  // decision
  always_comb begin
    logic                   bucket_hit;
    logic [ LANE_IDX_W-1:0] hit_lane;
    logic                   found;
    logic [EM_RESULT_W-1:0] old_result;
    logic                   old_static;
    logic                   identical;
    logic                   fit_valid;
    logic [ LANE_IDX_W-1:0] fit_lane;
    logic [ SLOT_CNT_W-1:0] fit_free;
    logic [ SLOT_CNT_W-1:0] lane_free;
    logic [   EM_SLOTS-1:0] lane_room;
    logic [   EM_SLOTS-1:0] fit_mask;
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
    identical = found && (old_result == ctrl_em_result) && (old_static == ctrl_em_static);

    // least loaded candidate with room, ties to the lower lane
    fit_valid = 1'b0;
    fit_lane  = '0;
    fit_free  = '0;
    fit_mask  = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_free = '0;
      for (int s = 0; s < EM_SLOTS; s++) begin
        lane_free = lane_free + SLOT_CNT_W'(cmp_free_q[l][s]);
      end
      lane_room = ctrl_em_wide ? pair_free(cmp_free_q[l]) : cmp_free_q[l];
      if ((|lane_room) && (!fit_valid || (lane_free > fit_free))) begin
        fit_valid = 1'b1;
        fit_lane  = LANE_IDX_W'(l);
        fit_free  = lane_free;
        fit_mask  = first_entry(lane_room, ctrl_em_wide);
      end
    end

    dec_code_d      = RC_OK;
    dec_change_d    = 1'b0;
    dec_stash_del_d = 1'b0;
    dec_stash_add_d = 1'b0;
    dec_count_inc_d = 1'b0;
    dec_count_dec_d = 1'b0;
    place           = 1'b0;
    delete_hit      = 1'b0;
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
    end

    dec_stash_del_d = delete_hit && !bucket_hit;
    dec_stash_add_d = place && !fit_valid;
    dec_add_lane_d  = fit_lane;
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
      for (int l = 0; l < LANES; l++) begin
        dec_del_mask_q[l] <= '0;
        dec_add_mask_q[l] <= '0;
      end
    end else if (state_q == EM_DECIDE) begin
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
    end else if (apply_start || upd_stash_we) begin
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

    upd_stash_we              = apply_stash_del_q || apply_stash_add_q;
    upd_stash_idx             = apply_stash_del_q ? stash_hit_idx_s2 : stash_free_idx_s2;
    upd_stash_entry           = stash_new_entry;
    if (apply_stash_del_q) begin
      upd_stash_entry       = stash_old_s3;
      upd_stash_entry.state = ST_PEND_DEL;
      upd_stash_entry.tag   = new_tag;
    end
  end

  // hit and age clear of the new location
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= 1'b0;
      clr_wide_q  <= 1'b0;
      clr_loc_q   <= '0;
    end else if (apply_start || clr_valid_q) begin
      clr_valid_q         <= apply_start && (dec_stash_add_q || (|dec_add_mask_q[dec_add_lane_q]));
      clr_wide_q          <= ctrl_em_wide;
      clr_loc_q.valid     <= apply_start;
      clr_loc_q.stash     <= dec_stash_add_q;
      clr_loc_q.bank      <= dec_stash_add_q ? '0 : lane_bank_q[dec_add_lane_q];
      clr_loc_q.row       <= dec_stash_add_q ? '0 : lane_row_q[dec_add_lane_q];
      clr_loc_q.slot      <= dec_stash_add_q ? '0 : dec_add_slot_q;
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
