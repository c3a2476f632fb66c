module kc_upd_em
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       ctrl_em_start,
    input logic                       ctrl_em_delete,
    input logic                       ctrl_em_wide,
    input logic                       ctrl_em_static,
    input logic [    EM_RESULT_W-1:0] ctrl_em_result,
    input logic [  EM_KEY_WIDE_W-1:0] ctrl_em_key,
    input logic                       ctrl_em_parity,
    input logic [UPD_LOG_SPACE_W-1:0] ctrl_em_log_space,
    input logic [         SEED_W-1:0] ctrl_em_seed_a,
    input logic [         SEED_W-1:0] ctrl_em_seed_b,
    input logic                       ctrl_em_gen_a,
    input logic                       ctrl_em_gen_b,
    input logic                       ctrl_em_rehash_active,
    input logic                       ctrl_em_rehash_way,
    input logic [         SEED_W-1:0] ctrl_em_rehash_seed,
    input logic [       EM_ROW_W-1:0] ctrl_em_rehash_cursor,
    input logic [                6:0] ctrl_em_bound,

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

    input  logic                     ctrl_em_settle_valid,
    input  logic                     ctrl_em_settle_abort,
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
    output logic           upd_hitmem_clr_wide,

    output kc_upd_em_move_t upd_hitmem_move,
    input  logic            hitmem_upd_move_ready
);

  localparam int LANES = UPD_LANES;
  localparam int LANE_IDX_W = UPD_LANE_IDX_W;
  localparam int STASH_OVERFLOW_N = STASH_N - STASH_MOVE_RESERVE;

  // sequencer
  kc_upd_em_state_e                        seq_all_state;
  logic                                    seq_all_chain_active;
  logic                                    seq_all_chain_end;
  logic                                    seq_all_mover_wide;
  logic                [EM_KEY_WIDE_W-1:0] seq_em_mover_key;
  logic                [EM_BANK_IDX_W-1:0] seq_lanes_back_bank;
  logic                [     EM_ROW_W-1:0] seq_lanes_back_row;
  logic                [EM_BANK_IDX_W-1:0] seq_lanes_home_bank;
  logic                [     EM_ROW_W-1:0] seq_lanes_home_row;
  logic                                    seq_lanes_wr_issue;
  kc_upd_em_chain_wr_t                     seq_lanes_wr;
  logic                                    seq_plan_chain_enable;
  logic                                    seq_plan_chain_placed;
  logic                [EM_SLOT_IDX_W-1:0] seq_plan_home_slot;
  logic                                    seq_em_stash_we;
  logic                [  STASH_IDX_W-1:0] seq_em_stash_idx;
  kc_stash_entry_t                         seq_em_stash_entry;

  // lanes
  logic                [EM_BANK_IDX_W-1:0] lanes_all_bank        [LANES];
  logic                [     EM_ROW_W-1:0] lanes_all_row         [LANES];
  kc_em_row_t                              lanes_all_buf         [LANES];
  logic                [     EM_SLOTS-1:0] lanes_all_err         [LANES];
  logic                [        LANES-1:0] lanes_all_got;
  logic                [        LANES-1:0] lanes_seq_wr_done;
  logic                                    lanes_em_apply_idle;

  // decision
  kc_upd_em_plan_t                         plan_em_plan;
  kc_upd_em_rows_t                         plan_lanes_rows;
  kc_upd_em_fit_t                          plan_seq_fit;
  logic                                    plan_seq_chain;

  // command and stash writes
  kc_upd_em_cmd_t                          em_all_cmd;
  kc_upd_em_stash_t                        em_plan_stash;
  logic                                    apply_stash_we;
  logic                [  STASH_IDX_W-1:0] apply_stash_idx;
  kc_stash_entry_t                         apply_stash_entry;
  logic                                    new_tag;

  // hash and stash pipeline
  logic                [       HASH_W-1:0] hash_crc_s1;
  logic                [       HASH_W-1:0] hash_crc_c0;
  logic                [EM_KEY_WIDE_W-1:0] hash_key_sel;
  logic                                    hash_wide_sel;
  logic                [       HASH_W-1:0] hash_mix_a_s2;
  logic                [       HASH_W-1:0] hash_mix_b_s2;
  logic                [       HASH_W-1:0] hash_mix_new_s2;
  kc_em_bucket_t                           bucket_a_old;
  kc_em_bucket_t                           bucket_b_old;
  kc_em_bucket_t                           bucket_new;
  logic                                    rehash_new_a;
  logic                                    rehash_new_b;
  kc_em_bucket_t                           bucket_a;
  kc_em_bucket_t                           bucket_b;
  logic                                    gen_a_q;
  logic                                    gen_b_q;

  logic                [      STASH_N-1:0] stash_match_c0;
  logic                [      STASH_N-1:0] stash_free_c0;
  logic                [      STASH_N-1:0] stash_match_s1;
  logic                [      STASH_N-1:0] stash_free_s1;
  logic                                    stash_hit_c1;
  logic                [  STASH_IDX_W-1:0] stash_hit_idx_c1;
  logic                [      STASH_N-1:0] stash_hit_onehot_c1;
  logic                                    stash_free_c1;
  logic                [  STASH_IDX_W-1:0] stash_free_idx_c1;
  logic                                    stash_hit_s2;
  logic                [  STASH_IDX_W-1:0] stash_hit_idx_s2;
  logic                [      STASH_N-1:0] stash_hit_onehot_s2;
  logic                                    stash_free_s2;
  logic                [  STASH_IDX_W-1:0] stash_free_idx_s2;
  kc_stash_entry_t                         stash_old_c2;
  kc_stash_entry_t                         stash_old_s3;

  // apply
  logic                                    apply_start;
  logic                                    apply_stash_hit_q;
  logic                                    apply_stash_add_q;
  logic                                    apply_done;
  kc_stash_entry_t                         stash_new_entry;
  logic                                    clr_valid_q;
  kc_em_hit_loc_t                          clr_loc_q;
  logic                                    clr_wide_q;
  logic                                    clr_want;
  logic                                    clr_defer_q;
  logic                                    clr_fire;

  // hit and age bits that follow moved entries
  kc_upd_em_move_t                         seq_em_move_first;
  kc_upd_em_move_t                         seq_em_move_second;
  kc_upd_em_move_t                         compact_move;
  logic                [   LANE_IDX_W-1:0] compact_lane;
  kc_upd_em_move_t                         compact_move_q;
  logic                [   LANE_IDX_W-1:0] compact_lane_q;
  logic                                    compact_pend_q;
  logic                                    compact_fire;
  kc_upd_em_move_t                         apply_move;
  logic                                    move_event;
  kc_upd_em_move_t                         move_first;
  kc_upd_em_move_t                         move_second;
  kc_upd_em_move_t                         move_head_q;
  kc_upd_em_move_t                         move_next_q;
  logic                                    move_pop;

  assign new_tag = ~ctrl_em_parity;
  assign apply_start = (seq_all_state == EM_PLAN) && ctrl_em_apply;

  // command to the lanes, plan and chain
  assign em_all_cmd = '{
          wide: ctrl_em_wide,
          is_static: ctrl_em_static,
          result: ctrl_em_result,
          key: ctrl_em_key,
          parity: ctrl_em_parity,
          gen_a: gen_a_q,
          gen_b: gen_b_q
      };

  // key hash
  assign hash_key_sel = (seq_all_state == EM_CH_HASH) ? seq_em_mover_key : ctrl_em_key;
  assign hash_wide_sel = (seq_all_state == EM_CH_HASH) ? seq_all_mover_wide : ctrl_em_wide;

  kc_em_crc u_crc (
      .key_wide(hash_wide_sel),
      .key     (hash_key_sel),
      .crc     (hash_crc_c0)
  );

  always_ff @(posedge clk) begin
    if (((seq_all_state == EM_IDLE) && ctrl_em_start) || (seq_all_state == EM_CH_HASH)) begin
      hash_crc_s1 <= hash_crc_c0;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_all_state == EM_HASH_MIX) begin
      hash_mix_a_s2   <= hash_mix(hash_crc_s1 ^ ctrl_em_seed_a);
      hash_mix_b_s2   <= hash_mix(hash_crc_s1 ^ ctrl_em_seed_b);
      hash_mix_new_s2 <= hash_mix(hash_crc_s1 ^ ctrl_em_rehash_seed);
    end
  end

  // rehash cursor rule, as the lookup applies it, for every key the command hashes
  assign bucket_a_old = em_bucket(hash_mix_a_s2);
  assign bucket_b_old = em_bucket(hash_mix_b_s2);
  assign bucket_new = em_bucket(hash_mix_new_s2);
  assign rehash_new_a = ctrl_em_rehash_active && !ctrl_em_rehash_way &&
      (bucket_a_old.row < ctrl_em_rehash_cursor);
  assign rehash_new_b = ctrl_em_rehash_active && ctrl_em_rehash_way &&
      (bucket_b_old.row < ctrl_em_rehash_cursor);
  assign bucket_a = rehash_new_a ? bucket_new : bucket_a_old;
  assign bucket_b = rehash_new_b ? bucket_new : bucket_b_old;

  // generation of the key just hashed, used by its compare and its writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_a_q <= 1'b0;
      gen_b_q <= 1'b0;
    end else if (seq_all_state == EM_HASH_BUCKET) begin
      gen_a_q <= ctrl_em_gen_a ^ rehash_new_a;
      gen_b_q <= ctrl_em_gen_b ^ rehash_new_b;
    end
  end

  // stash compare, in the view of the open transaction
  always_comb begin
    for (int i = 0; i < STASH_N; i++) begin
      stash_match_c0[i] =
          entry_visible(stash_upd_entries[i].state, stash_upd_entries[i].tag, new_tag) &&
          (stash_upd_entries[i].wide == ctrl_em_wide) && (stash_upd_entries[i].key == ctrl_em_key);
      stash_free_c0[i] = (stash_upd_entries[i].state == ST_EMPTY) && (i < STASH_OVERFLOW_N);
    end
  end

  always_ff @(posedge clk) begin
    if ((seq_all_state == EM_IDLE) && ctrl_em_start) begin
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
    if ((seq_all_state == EM_HASH_MIX) && !seq_all_chain_active) begin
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
    if ((seq_all_state == EM_HASH_BUCKET) && !seq_all_chain_active) begin
      stash_old_s3 <= stash_old_c2;
    end
  end

  // plan to control
  assign em_ctrl_plan_valid     = (seq_all_state == EM_PLAN);
  assign em_ctrl_plan_code      = plan_em_plan.code;
  assign em_ctrl_plan_change    = plan_em_plan.change;
  assign em_ctrl_plan_count_inc = plan_em_plan.count_inc;
  assign em_ctrl_plan_count_dec = plan_em_plan.count_dec;

  // stash writes, old copy first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_stash_hit_q <= 1'b0;
      apply_stash_add_q <= 1'b0;
    end else if (apply_start || apply_stash_we) begin
      apply_stash_hit_q <= apply_start && (plan_em_plan.stash_del || plan_em_plan.stash_put);
      apply_stash_add_q <= apply_start ? plan_em_plan.stash_add : (apply_stash_add_q && apply_stash_hit_q);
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

    apply_stash_we            = apply_stash_hit_q || apply_stash_add_q;
    apply_stash_idx           = apply_stash_hit_q ? stash_hit_idx_s2 : stash_free_idx_s2;
    apply_stash_entry         = stash_new_entry;
    // a committed entry becomes pending-delete, a pending-add of the transaction is emptied
    if (apply_stash_hit_q && !plan_em_plan.stash_put) begin
      apply_stash_entry       = stash_old_s3;
      apply_stash_entry.state = (stash_old_s3.state == ST_PEND_ADD) ? ST_EMPTY : ST_PEND_DEL;
      apply_stash_entry.tag   = new_tag;
    end
  end

  // move copies and command writes never overlap
  assign upd_stash_we    = apply_stash_we || seq_em_stash_we;
  assign upd_stash_idx   = seq_em_stash_we ? seq_em_stash_idx : apply_stash_idx;
  assign upd_stash_entry = seq_em_stash_we ? seq_em_stash_entry : apply_stash_entry;

  // compaction of the applied row
  always_comb begin
    compact_move = '0;
    compact_lane = '0;
    for (int l = UPD_LANES - 1; l >= 0; l--) begin
      if (plan_lanes_rows.move_to[l] != '0) begin
        compact_move.valid                            = 1'b1;
        compact_move.src                              = '0;
        compact_move.src.valid                        = 1'b1;
        compact_move.src.bank                         = lanes_all_bank[l];
        compact_move.src.row                          = lanes_all_row[l];
        compact_move.src.slot                         = plan_lanes_rows.move_from;
        compact_move.dst                              = compact_move.src;
        compact_move.guard                            = plan_lanes_rows.move_to[l];
        compact_move.guard[plan_lanes_rows.move_from] = 1'b1;
        compact_lane                                  = LANE_IDX_W'(l);
        for (int s = EM_SLOTS - 1; s >= 0; s--) begin
          if (plan_lanes_rows.move_to[l][s]) begin
            compact_move.dst.slot = EM_SLOT_IDX_W'(s);
          end
        end
      end
    end
  end

  // the bits move when the row write is done, not when it is issued. The guard that hides late hits of the old
  // row lasts a fixed time from the move, while the write can wait for its port for any time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_pend_q <= 1'b0;
    end else if (apply_start || compact_fire) begin
      compact_pend_q <= apply_start && compact_move.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_start) begin
      compact_move_q <= compact_move;
      compact_lane_q <= compact_lane;
    end
  end

  assign compact_fire = compact_pend_q && lanes_seq_wr_done[compact_lane_q];

  always_comb begin
    apply_move       = compact_move_q;
    apply_move.valid = compact_fire;
  end

  // move queue, at most two moves per event
  assign move_event = seq_em_move_first.valid || seq_em_move_second.valid || apply_move.valid;
  assign move_first = apply_move.valid ? apply_move : seq_em_move_first;
  assign move_second = apply_move.valid ? '0 : seq_em_move_second;
  assign move_pop = move_head_q.valid && hitmem_upd_move_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_head_q <= '0;
      move_next_q <= '0;
    end else if (move_event) begin
      move_head_q <= move_first.valid ? move_first : move_second;
      move_next_q <= move_first.valid ? move_second : '0;
    end else if (move_pop) begin
      move_head_q <= move_next_q;
      move_next_q <= '0;
    end
  end

  assign upd_hitmem_move = move_head_q;

  // hit and age clear of the new location, after a compaction has moved its bits
  assign clr_want = apply_start && (plan_em_plan.stash_add || plan_em_plan.log_only ||
                                    plan_em_plan.add_bucket);
  assign clr_fire = clr_defer_q && !compact_pend_q && !move_head_q.valid && hitmem_upd_move_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= 1'b0;
      clr_defer_q <= 1'b0;
    end else if (apply_start || clr_valid_q || clr_defer_q) begin
      clr_valid_q <= (clr_want && !compact_move.valid) || clr_fire;
      clr_defer_q <= (clr_want && compact_move.valid) || (clr_defer_q && !clr_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_wide_q <= 1'b0;
      clr_loc_q  <= '0;
    end else if (apply_start) begin
      clr_wide_q          <= ctrl_em_wide;
      clr_loc_q.valid     <= 1'b1;
      clr_loc_q.stash     <= plan_em_plan.stash_add;
      clr_loc_q.bank      <= plan_em_plan.stash_add ? '0 : lanes_all_bank[plan_em_plan.add_lane];
      clr_loc_q.row       <= plan_em_plan.stash_add ? '0 : lanes_all_row[plan_em_plan.add_lane];
      clr_loc_q.slot      <= plan_em_plan.stash_add ? '0 : plan_em_plan.add_slot;
      clr_loc_q.stash_idx <= plan_em_plan.stash_add ? stash_free_idx_s2 : '0;
    end
  end

  assign upd_hitmem_clr_valid = clr_valid_q;
  assign upd_hitmem_clr_loc = clr_loc_q;
  assign upd_hitmem_clr_wide = clr_wide_q;

  assign apply_done = (seq_all_state == EM_APPLY) && lanes_em_apply_idle && !apply_stash_hit_q &&
      !apply_stash_add_q && !compact_pend_q && !clr_defer_q;
  assign em_ctrl_apply_done = apply_done;

  assign em_plan_stash = '{
          hit: stash_hit_s2,
          pending: stash_old_s3.state == ST_PEND_ADD,
          free: stash_free_s2,
          old_result: stash_old_s3.result,
          old_static: stash_old_s3.is_static
      };

  kc_upd_em_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_em_start        (ctrl_em_start),
      .ctrl_em_apply        (ctrl_em_apply),
      .ctrl_em_cancel       (ctrl_em_cancel),
      .ctrl_em_bound        (ctrl_em_bound),
      .em_all_cmd           (em_all_cmd),
      .em_seq_apply_done    (apply_done),
      .seq_all_state        (seq_all_state),
      .seq_all_chain_active (seq_all_chain_active),
      .seq_all_chain_end    (seq_all_chain_end),
      .seq_all_mover_wide   (seq_all_mover_wide),
      .seq_em_mover_key     (seq_em_mover_key),
      .lanes_all_bank       (lanes_all_bank),
      .lanes_all_row        (lanes_all_row),
      .lanes_all_buf        (lanes_all_buf),
      .lanes_all_err        (lanes_all_err),
      .lanes_all_got        (lanes_all_got),
      .lanes_seq_wr_done    (lanes_seq_wr_done),
      .seq_lanes_back_bank  (seq_lanes_back_bank),
      .seq_lanes_back_row   (seq_lanes_back_row),
      .seq_lanes_home_bank  (seq_lanes_home_bank),
      .seq_lanes_home_row   (seq_lanes_home_row),
      .seq_lanes_wr_issue   (seq_lanes_wr_issue),
      .seq_lanes_wr         (seq_lanes_wr),
      .plan_seq_fit         (plan_seq_fit),
      .plan_seq_chain       (plan_seq_chain),
      .seq_plan_chain_enable(seq_plan_chain_enable),
      .seq_plan_chain_placed(seq_plan_chain_placed),
      .seq_plan_home_slot   (seq_plan_home_slot),
      .seq_em_stash_we      (seq_em_stash_we),
      .seq_em_stash_idx     (seq_em_stash_idx),
      .seq_em_stash_entry   (seq_em_stash_entry),
      .seq_em_move_first    (seq_em_move_first),
      .seq_em_move_second   (seq_em_move_second)
  );

  kc_upd_em_plan u_plan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_all_state        (seq_all_state),
      .em_all_cmd           (em_all_cmd),
      .em_plan_delete       (ctrl_em_delete),
      .em_plan_log_space    (ctrl_em_log_space),
      .em_plan_stash        (em_plan_stash),
      .lanes_all_buf        (lanes_all_buf),
      .lanes_all_err        (lanes_all_err),
      .lanes_all_got        (lanes_all_got),
      .seq_all_mover_wide   (seq_all_mover_wide),
      .seq_plan_chain_enable(seq_plan_chain_enable),
      .seq_all_chain_end    (seq_all_chain_end),
      .seq_plan_chain_placed(seq_plan_chain_placed),
      .seq_plan_home_slot   (seq_plan_home_slot),
      .plan_em_plan         (plan_em_plan),
      .plan_lanes_rows      (plan_lanes_rows),
      .plan_seq_fit         (plan_seq_fit),
      .plan_seq_chain       (plan_seq_chain)
  );

  kc_upd_em_lanes u_lanes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_all_state         (seq_all_state),
      .em_all_cmd            (em_all_cmd),
      .em_lanes_bucket_a     (bucket_a),
      .em_lanes_bucket_b     (bucket_b),
      .em_lanes_apply_start  (apply_start),
      .plan_lanes_rows       (plan_lanes_rows),
      .seq_lanes_back_bank   (seq_lanes_back_bank),
      .seq_lanes_back_row    (seq_lanes_back_row),
      .seq_all_chain_end     (seq_all_chain_end),
      .seq_lanes_home_bank   (seq_lanes_home_bank),
      .seq_lanes_home_row    (seq_lanes_home_row),
      .seq_lanes_wr_issue    (seq_lanes_wr_issue),
      .seq_lanes_wr          (seq_lanes_wr),
      .em_ctrl_log_valid     (em_ctrl_log_valid),
      .em_ctrl_log_bank      (em_ctrl_log_bank),
      .em_ctrl_log_row       (em_ctrl_log_row),
      .lanes_em_apply_idle   (lanes_em_apply_idle),
      .ctrl_em_settle_valid  (ctrl_em_settle_valid),
      .ctrl_em_settle_abort  (ctrl_em_settle_abort),
      .ctrl_em_settle_bank   (ctrl_em_settle_bank),
      .ctrl_em_settle_row    (ctrl_em_settle_row),
      .em_ctrl_settle_ready  (em_ctrl_settle_ready),
      .em_ctrl_settle_idle   (em_ctrl_settle_idle),
      .lanes_all_bank        (lanes_all_bank),
      .lanes_all_row         (lanes_all_row),
      .lanes_all_buf         (lanes_all_buf),
      .lanes_all_err         (lanes_all_err),
      .lanes_all_got         (lanes_all_got),
      .lanes_seq_wr_done     (lanes_seq_wr_done),
      .upd_tmem_em_mnt_req   (upd_tmem_em_mnt_req),
      .upd_tmem_em_mnt_write (upd_tmem_em_mnt_write),
      .upd_tmem_em_mnt_row   (upd_tmem_em_mnt_row),
      .upd_tmem_em_mnt_wmask (upd_tmem_em_mnt_wmask),
      .upd_tmem_em_mnt_wdata (upd_tmem_em_mnt_wdata),
      .tmem_upd_em_mnt_gnt   (tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid(tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr  (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_wdone (tmem_upd_em_mnt_wdone)
  );

endmodule
