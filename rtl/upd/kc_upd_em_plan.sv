module kc_upd_em_plan
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_upd_em_state_e                       seq_all_state,
    input kc_upd_em_cmd_t                         em_all_cmd,
    input logic                                   em_plan_delete,
    input logic             [UPD_LOG_SPACE_W-1:0] em_plan_log_space,
    input kc_upd_em_stash_t                       em_plan_stash,
    input kc_em_row_t                             lanes_all_buf        [UPD_LANES],
    input logic             [       EM_SLOTS-1:0] lanes_all_err        [UPD_LANES],
    input logic             [      UPD_LANES-1:0] lanes_all_got,
    input logic                                   seq_all_mover_wide,
    input logic                                   seq_plan_chain_enable,
    input logic                                   seq_all_chain_end,
    input logic                                   seq_plan_chain_placed,
    input logic             [  EM_SLOT_IDX_W-1:0] seq_plan_home_slot,

    output kc_upd_em_plan_t plan_em_plan,
    output kc_upd_em_rows_t plan_lanes_rows,
    output kc_upd_em_fit_t  plan_seq_fit,
    output logic            plan_seq_chain
);

  localparam int LANES = UPD_LANES;
  localparam int LANE_IDX_W = UPD_LANE_IDX_W;
  localparam int PLAN_ROWS_W = UPD_PLAN_ROWS_W;
  localparam int SLOT_CNT_W = $clog2(EM_SLOTS + 1);
  localparam int WAY_LANES = LANES / EM_WAYS;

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

  // compare and decision
  logic      [     EM_SLOTS-1:0] cmp_hit_c       [LANES];
  logic      [     EM_SLOTS-1:0] cmp_free_c      [LANES];
  logic      [     EM_SLOTS-1:0] cmp_hit_q       [LANES];
  logic      [     EM_SLOTS-1:0] cmp_free_q      [LANES];
  logic                          cmp_err_q;

  kc_rcode_e                     dec_code_d;
  logic                          dec_change_d;
  logic      [     EM_SLOTS-1:0] dec_del_mask_d  [LANES];
  logic      [     EM_SLOTS-1:0] dec_add_mask_d  [LANES];
  logic      [     EM_SLOTS-1:0] dec_put_mask_d  [LANES];
  logic      [     EM_SLOTS-1:0] dec_clr_mask_d  [LANES];
  logic                          dec_stash_del_d;
  logic                          dec_stash_put_d;
  logic                          dec_stash_add_d;
  logic                          dec_count_inc_d;
  logic                          dec_count_dec_d;
  logic      [  PLAN_ROWS_W-1:0] dec_rows_d;
  logic      [   LANE_IDX_W-1:0] dec_add_lane_d;
  logic      [EM_SLOT_IDX_W-1:0] dec_add_slot_d;
  logic      [     EM_SLOTS-1:0] dec_move_to_d   [LANES];
  logic      [EM_SLOT_IDX_W-1:0] dec_move_from_d;
  logic                          dec_chain_d;

  // placement of the mover
  logic                          fit_valid;
  logic      [   LANE_IDX_W-1:0] fit_lane;
  logic      [     EM_SLOTS-1:0] fit_mask;
  logic      [     EM_SLOTS-1:0] fit_move_to;
  logic      [EM_SLOT_IDX_W-1:0] fit_move_from;

  kc_rcode_e                     dec_code_q;
  logic                          dec_change_q;
  logic      [     EM_SLOTS-1:0] dec_del_mask_q  [LANES];
  logic      [     EM_SLOTS-1:0] dec_add_mask_q  [LANES];
  logic      [     EM_SLOTS-1:0] dec_put_mask_q  [LANES];
  logic      [     EM_SLOTS-1:0] dec_clr_mask_q  [LANES];
  logic                          dec_stash_del_q;
  logic                          dec_stash_put_q;
  logic                          dec_stash_add_q;
  logic                          dec_count_inc_q;
  logic                          dec_count_dec_q;
  logic      [   LANE_IDX_W-1:0] dec_add_lane_q;
  logic      [EM_SLOT_IDX_W-1:0] dec_add_slot_q;
  logic      [     EM_SLOTS-1:0] dec_move_to_q   [LANES];
  logic      [EM_SLOT_IDX_W-1:0] dec_move_from_q;
  logic                          dec_log_only_q;

  // slot compare
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        logic                       visible;
        logic [EM_KEY_NARROW_W-1:0] key_part;
        visible = !lanes_all_err[l][s] &&
            entry_visible(lanes_all_buf[l][s].state, lanes_all_buf[l][s].tag, !em_all_cmd.parity) &&
            (lanes_all_buf[l][s].gen == ((l < WAY_LANES) ? em_all_cmd.gen_a : em_all_cmd.gen_b));
        key_part = (em_all_cmd.wide && !s[0]) ?
            em_all_cmd.key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] : em_all_cmd.key[EM_KEY_NARROW_W-1:0];
        cmp_hit_c[l][s] = visible && (lanes_all_buf[l][s].wide == em_all_cmd.wide) &&
            (lanes_all_buf[l][s].upper == (em_all_cmd.wide && s[0])) &&
            (lanes_all_buf[l][s].key == key_part);
        cmp_free_c[l][s] = !lanes_all_err[l][s] && (lanes_all_buf[l][s].state == ST_EMPTY);
      end
      if (em_all_cmd.wide) begin
        cmp_hit_c[l] = pair_free(cmp_hit_c[l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((seq_all_state == EM_READ) && (&lanes_all_got)) begin
      cmp_hit_q  <= cmp_hit_c;
      cmp_free_q <= cmp_free_c;
      cmp_err_q  <= |{lanes_all_err[0], lanes_all_err[1], lanes_all_err[2], lanes_all_err[3]};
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
      compact_ok   = (lane_free >= SLOT_CNT_W'(2)) && !(|lane_pairs) && !lanes_all_err[l][compact_from] &&
          (lanes_all_buf[l][compact_from].state == ST_VALID) && !lanes_all_buf[l][compact_from].wide;
      room = seq_all_mover_wide ? ((|lane_pairs) || compact_ok) : (|cmp_free_q[l]);
      if (room && (!fit_valid || (lane_free > fit_free))) begin
        fit_valid = 1'b1;
        fit_lane = LANE_IDX_W'(l);
        fit_free = lane_free;
        fit_mask = (seq_all_mover_wide && !(|lane_pairs)) ? 4'b1100 :
            first_entry(seq_all_mover_wide ? lane_pairs : cmp_free_q[l], seq_all_mover_wide);
        fit_move_to = '0;
        fit_move_from = compact_from;
        if (seq_all_mover_wide && !(|lane_pairs)) begin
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
    logic                   hit_pending;
    logic                   rewrite;
    logic                   chain_want;

    bucket_hit = 1'b0;
    hit_lane   = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (|cmp_hit_q[l]) begin
        bucket_hit = 1'b1;
        hit_lane   = LANE_IDX_W'(l);
      end
    end
    found = bucket_hit || em_plan_stash.hit;

    old_result = em_plan_stash.old_result;
    old_static = em_plan_stash.old_static;
    hit_pending = em_plan_stash.pending;
    if (bucket_hit) begin
      for (int s = EM_SLOTS - 1; s >= 0; s--) begin
        if (cmp_hit_q[hit_lane][s]) begin
          old_result  = lanes_all_buf[hit_lane][s].result;
          old_static  = lanes_all_buf[hit_lane][s].is_static;
          hit_pending = (lanes_all_buf[hit_lane][s].state == ST_PEND_ADD);
        end
      end
    end
    identical = found && (old_result == em_all_cmd.result) && (old_static == em_all_cmd.is_static);

    dec_code_d = RC_OK;
    dec_change_d = 1'b0;
    dec_stash_del_d = 1'b0;
    dec_stash_put_d = 1'b0;
    dec_stash_add_d = 1'b0;
    dec_count_inc_d = 1'b0;
    dec_count_dec_d = 1'b0;
    place = 1'b0;
    delete_hit = 1'b0;
    rewrite = 1'b0;
    chain_want = 1'b0;
    if (cmp_err_q) begin
      dec_code_d = RC_UNCORRECTABLE;
    end else if (em_plan_delete) begin
      if (found) begin
        dec_change_d    = 1'b1;
        delete_hit      = 1'b1;
        dec_count_dec_d = 1'b1;
      end else begin
        dec_code_d = RC_NOT_FOUND;
      end
    end else if (found && hit_pending && !identical) begin
      // a pending-add of the open transaction is rewritten where it is
      dec_change_d = 1'b1;
      rewrite      = 1'b1;
    end else if (!(found && identical)) begin
      if (fit_valid || em_plan_stash.free) begin
        dec_change_d    = 1'b1;
        place           = 1'b1;
        delete_hit      = found;
        dec_count_inc_d = !found;
      end else begin
        dec_code_d = RC_TABLE_FULL;
      end
      chain_want = !found && !fit_valid && seq_plan_chain_enable;
    end

    dec_stash_del_d = delete_hit && !bucket_hit;
    dec_stash_put_d = rewrite && !bucket_hit;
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
      logic hit_here;
      hit_here = bucket_hit && (hit_lane == LANE_IDX_W'(l));
      dec_del_mask_d[l] = (delete_hit && hit_here && !hit_pending) ?
          first_entry(cmp_hit_q[l], em_all_cmd.wide) : '0;
      dec_clr_mask_d[l] = (delete_hit && hit_here && hit_pending) ?
          first_entry(cmp_hit_q[l], em_all_cmd.wide) : '0;
      dec_put_mask_d[l] = (rewrite && hit_here) ? first_entry(cmp_hit_q[l], em_all_cmd.wide) : '0;
      dec_add_mask_d[l] = (place && fit_valid && (fit_lane == LANE_IDX_W'(l))) ? fit_mask : '0;
      dec_move_to_d[l] = (place && fit_valid && (fit_lane == LANE_IDX_W'(l))) ? fit_move_to : '0;
      dec_rows_d = dec_rows_d + PLAN_ROWS_W'(|(dec_del_mask_d[l] | dec_add_mask_d[l]));
    end

    // every row that gets a new pending slot takes a log row, and a chain keeps one for its home row
    dec_chain_d = chain_want && (em_plan_log_space != '0);
    if ((chain_want && (em_plan_log_space == '0)) ||
        (UPD_LOG_SPACE_W'(dec_rows_d) > em_plan_log_space)) begin
      dec_code_d      = RC_TXN_TOO_LARGE;
      dec_change_d    = 1'b0;
      dec_count_inc_d = 1'b0;
      dec_count_dec_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_code_q      <= RC_OK;
      dec_change_q    <= 1'b0;
      dec_stash_del_q <= 1'b0;
      dec_stash_put_q <= 1'b0;
      dec_stash_add_q <= 1'b0;
      dec_count_inc_q <= 1'b0;
      dec_count_dec_q <= 1'b0;
      dec_add_lane_q  <= '0;
      dec_add_slot_q  <= '0;
      dec_move_from_q <= '0;
      dec_log_only_q  <= 1'b0;
      for (int l = 0; l < LANES; l++) begin
        dec_del_mask_q[l] <= '0;
        dec_add_mask_q[l] <= '0;
        dec_put_mask_q[l] <= '0;
        dec_clr_mask_q[l] <= '0;
        dec_move_to_q[l]  <= '0;
      end
    end else if (seq_all_chain_end) begin
      // chain outcome: the new key is already written, or goes to the stash
      dec_code_q      <= (seq_plan_chain_placed || em_plan_stash.free) ? RC_OK : RC_CHAIN_TOO_LONG;
      dec_change_q    <= seq_plan_chain_placed || em_plan_stash.free;
      dec_stash_del_q <= 1'b0;
      dec_stash_put_q <= 1'b0;
      dec_stash_add_q <= !seq_plan_chain_placed && em_plan_stash.free;
      dec_count_inc_q <= seq_plan_chain_placed || em_plan_stash.free;
      dec_count_dec_q <= 1'b0;
      dec_add_lane_q  <= '0;
      dec_add_slot_q  <= seq_plan_home_slot;
      dec_log_only_q  <= seq_plan_chain_placed;
      for (int l = 0; l < LANES; l++) begin
        dec_del_mask_q[l] <= '0;
        dec_add_mask_q[l] <= '0;
        dec_put_mask_q[l] <= '0;
        dec_clr_mask_q[l] <= '0;
        dec_move_to_q[l]  <= '0;
      end
    end else if (seq_all_state == EM_DECIDE) begin
      dec_move_from_q <= dec_move_from_d;
      dec_move_to_q   <= dec_move_to_d;
      dec_log_only_q  <= 1'b0;
      dec_code_q      <= dec_code_d;
      dec_change_q    <= dec_change_d;
      dec_stash_del_q <= dec_stash_del_d;
      dec_stash_put_q <= dec_stash_put_d;
      dec_stash_add_q <= dec_stash_add_d;
      dec_count_inc_q <= dec_count_inc_d;
      dec_count_dec_q <= dec_count_dec_d;
      dec_add_lane_q  <= dec_add_lane_d;
      dec_add_slot_q  <= dec_add_slot_d;
      dec_del_mask_q  <= dec_del_mask_d;
      dec_add_mask_q  <= dec_add_mask_d;
      dec_put_mask_q  <= dec_put_mask_d;
      dec_clr_mask_q  <= dec_clr_mask_d;
    end
  end

  // decision out
  always_comb begin
    plan_em_plan.code         = dec_code_q;
    plan_em_plan.change       = dec_change_q;
    plan_em_plan.stash_del    = dec_stash_del_q;
    plan_em_plan.stash_put    = dec_stash_put_q;
    plan_em_plan.stash_add    = dec_stash_add_q;
    plan_em_plan.count_inc    = dec_count_inc_q;
    plan_em_plan.count_dec    = dec_count_dec_q;
    plan_em_plan.add_lane     = dec_add_lane_q;
    plan_em_plan.add_slot     = dec_add_slot_q;
    plan_em_plan.add_bucket   = |dec_add_mask_q[dec_add_lane_q];
    plan_em_plan.log_only     = dec_log_only_q;

    plan_lanes_rows.log_only  = dec_log_only_q;
    plan_lanes_rows.move_from = dec_move_from_q;
    for (int l = 0; l < LANES; l++) begin
      plan_lanes_rows.del_mask[l] = dec_del_mask_q[l];
      plan_lanes_rows.add_mask[l] = dec_add_mask_q[l];
      plan_lanes_rows.put_mask[l] = dec_put_mask_q[l];
      plan_lanes_rows.clr_mask[l] = dec_clr_mask_q[l];
      plan_lanes_rows.move_to[l]  = dec_move_to_q[l];
    end
  end

  assign plan_seq_fit = '{
          valid: fit_valid,
          lane: fit_lane,
          mask: fit_mask,
          move_to: fit_move_to,
          move_from: fit_move_from
      };
  assign plan_seq_chain = dec_chain_d;

endmodule
