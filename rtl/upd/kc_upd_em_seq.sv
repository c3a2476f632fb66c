module kc_upd_em_seq
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 ctrl_em_start,
    input logic                 ctrl_em_apply,
    input logic                 ctrl_em_cancel,
    input logic           [6:0] ctrl_em_bound,
    input kc_upd_em_cmd_t       em_all_cmd,
    input logic                 em_seq_apply_done,

    output kc_upd_em_state_e                     seq_all_state,
    output logic                                 seq_all_chain_active,
    output logic                                 seq_all_chain_end,
    output logic                                 seq_all_mover_wide,
    output logic             [EM_KEY_WIDE_W-1:0] seq_em_mover_key,

    input logic       [EM_BANK_IDX_W-1:0] lanes_all_bank   [UPD_LANES],
    input logic       [     EM_ROW_W-1:0] lanes_all_row    [UPD_LANES],
    input kc_em_row_t                     lanes_all_buf    [UPD_LANES],
    input logic       [     EM_SLOTS-1:0] lanes_all_err    [UPD_LANES],
    input logic       [    UPD_LANES-1:0] lanes_all_got,
    input logic       [    UPD_LANES-1:0] lanes_seq_wr_done,

    output logic                [EM_BANK_IDX_W-1:0] seq_lanes_back_bank,
    output logic                [     EM_ROW_W-1:0] seq_lanes_back_row,
    output logic                [EM_BANK_IDX_W-1:0] seq_lanes_home_bank,
    output logic                [     EM_ROW_W-1:0] seq_lanes_home_row,
    output logic                                    seq_lanes_wr_issue,
    output kc_upd_em_chain_wr_t                     seq_lanes_wr,

    input  kc_upd_em_fit_t                     plan_seq_fit,
    input  logic                               plan_seq_chain,
    output logic                               seq_plan_chain_enable,
    output logic                               seq_plan_chain_placed,
    output logic           [EM_SLOT_IDX_W-1:0] seq_plan_home_slot,

    output logic                              seq_em_stash_we,
    output logic            [STASH_IDX_W-1:0] seq_em_stash_idx,
    output kc_stash_entry_t                   seq_em_stash_entry,

    output kc_upd_em_move_t seq_em_move_first,
    output kc_upd_em_move_t seq_em_move_second
);

  localparam int LANE_IDX_W = UPD_LANE_IDX_W;
  localparam int BOUND_W = UPD_BOUND_W;
  localparam int COPY_IDX_W = $clog2(STASH_MOVE_RESERVE);
  localparam int COPY_BASE = STASH_N - STASH_MOVE_RESERVE;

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
  logic                                 path_gen;
  logic             [      BOUND_W-1:0] path_depth;
  kc_stash_entry_t                      path_prev_victim;
  logic                                 copy_ack;
  logic             [   COPY_IDX_W-1:0] copy_idx;
  logic                                 copy_arm;
  logic                                 copies_free;

  // hit and age bits that follow the chain
  logic             [EM_SLOT_IDX_W-1:0] ch_victim_slot_q;
  logic             [EM_SLOT_IDX_W-1:0] ch_place_slot_q;
  logic                                 ch_compact_q;
  logic             [EM_SLOT_IDX_W-1:0] ch_compact_from_q;
  logic             [EM_SLOT_IDX_W-1:0] ch_compact_to_q;
  logic             [EM_SLOT_IDX_W-1:0] place_slot;
  logic             [EM_SLOT_IDX_W-1:0] compact_to;
  logic                                 move_copy_ch;
  logic                                 move_copy_rb;
  logic                                 move_write_ch;
  logic                                 move_write_rb;

  logic                                 new_tag;

  function automatic kc_em_hit_loc_t row_loc(input logic [EM_BANK_IDX_W-1:0] bank,
                                             input logic [EM_ROW_W-1:0] row,
                                             input logic [EM_SLOT_IDX_W-1:0] slot);
    kc_em_hit_loc_t loc;
    loc       = '0;
    loc.valid = 1'b1;
    loc.bank  = bank;
    loc.row   = row;
    loc.slot  = slot;
    return loc;
  endfunction

  function automatic kc_em_hit_loc_t copy_loc(input logic [COPY_IDX_W-1:0] idx);
    kc_em_hit_loc_t loc;
    loc           = '0;
    loc.valid     = 1'b1;
    loc.stash     = 1'b1;
    loc.stash_idx = STASH_IDX_W'(COPY_BASE) + STASH_IDX_W'(idx);
    return loc;
  endfunction

  assign new_tag = ~em_all_cmd.parity;

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      EM_IDLE: if (ctrl_em_start) state_d = EM_HASH_MIX;
      EM_HASH_MIX: state_d = EM_HASH_BUCKET;
      EM_HASH_BUCKET: state_d = EM_READ;
      EM_READ: if (&lanes_all_got) state_d = ch_active_q ? EM_CH_EVAL : EM_DECIDE;
      EM_DECIDE: state_d = plan_seq_chain ? EM_CH_EVAL : EM_PLAN;
      EM_PLAN: begin
        if (ctrl_em_apply) state_d = EM_APPLY;
        else if (ctrl_em_cancel) state_d = EM_IDLE;
      end
      EM_APPLY: if (em_seq_apply_done) state_d = EM_IDLE;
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
      if (lanes_all_got[0]) state_d = (path_depth == BOUND_W'(1)) ? EM_RB_WRITE : EM_RB_COPY;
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

  // chain decisions
  assign ch_eval_place = !mv_new_q && plan_seq_fit.valid;
  assign ch_eval_bound = !ch_eval_place && !mv_new_q && ((path_depth >= bound_q) || !pick_valid);
  assign ch_eval_pick = !ch_eval_place && !ch_eval_bound && pick_valid;
  assign pick_take = (state_q == EM_CH_EVAL) && ch_eval_pick;
  assign path_push = pick_take;
  assign path_pop = (state_q == EM_RB_WRITE) && ch_wr_done;
  assign ch_copy_req = ((state_q == EM_CH_COPY) && !ch_final_q) || (state_q == EM_RB_COPY);
  assign ch_wr_issue = ((state_q == EM_CH_COPY) && (copy_ack || ch_final_q)) ||
      ((state_q == EM_RB_COPY) && copy_ack) ||
      ((state_q == EM_RB_READ) && lanes_all_got[0] && (path_depth == BOUND_W'(1)));
  assign ch_wr_done = ((state_q == EM_CH_WRITE) || (state_q == EM_RB_WRITE)) &&
      lanes_seq_wr_done[ch_lane_q];
  assign copy_arm = ch_wr_done && !mv_new_q;
  assign ch_end_go = (state_q == EM_CH_END) && copies_free;

  // placement of a displaced entry, with compaction
  always_comb begin
    for (int s = 0; s < EM_SLOTS; s++) begin
      ch_place_mask[s] = plan_seq_fit.mask[s] || plan_seq_fit.move_to[s];
      ch_place_data[s] = '0;
      if (plan_seq_fit.move_to[s]) begin
        ch_place_data[s] = lanes_all_buf[plan_seq_fit.lane][plan_seq_fit.move_from];
      end else if (plan_seq_fit.mask[s]) begin
        ch_place_data[s] = entry_slot(
          mv_key_q,
          mv_wide_q,
          mv_static_q,
          mv_result_q,
          s[0],
          ST_VALID,
          1'b0,
          lanes_all_bank[plan_seq_fit.lane][EM_BANK_IDX_W-1] ? em_all_cmd.gen_b : em_all_cmd.gen_a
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
          lanes_all_bank[pick_lane][EM_BANK_IDX_W-1] ? em_all_cmd.gen_b : em_all_cmd.gen_a
        );
      end
    end
  end

  // rollback: the mover goes back to its old place, and the entry there becomes the mover
  always_comb begin
    logic [EM_SLOT_IDX_W-1:0] even;
    even = {path_slot[1], 1'b0};
    rb_writer_slot = path_pair ? even : path_slot;
    // the entry in the slot is the one the step below displaced, taken from the path's copy and never from the
    // word just read, which may have gone bad since the move wrote it
    rb_writer = path_prev_victim;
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
        rb_data[s] = entry_slot(mv_key_q, mv_wide_q, mv_static_q, mv_result_q, s[0], ST_VALID, 1'b0,
                                path_gen);
      end
    end
  end

  // placed slot and compaction of a placement
  always_comb begin
    place_slot = '0;
    compact_to = '0;
    for (int s = EM_SLOTS - 1; s >= 0; s--) begin
      if (plan_seq_fit.mask[s]) begin
        place_slot = EM_SLOT_IDX_W'(s);
      end
      if (plan_seq_fit.move_to[s]) begin
        compact_to = EM_SLOT_IDX_W'(s);
      end
    end
  end

  // chain write registers
  always_ff @(posedge clk) begin
    if ((state_q == EM_CH_EVAL) && ch_eval_place) begin
      ch_lane_q         <= plan_seq_fit.lane;
      ch_wmask_q        <= ch_place_mask;
      ch_wdata_q        <= ch_place_data;
      ch_place_slot_q   <= place_slot;
      ch_compact_q      <= plan_seq_fit.move_to != '0;
      ch_compact_from_q <= plan_seq_fit.move_from;
      ch_compact_to_q   <= compact_to;
    end else if (pick_take) begin
      ch_lane_q        <= pick_lane;
      ch_wmask_q       <= ch_disp_mask;
      ch_wdata_q       <= ch_disp_data;
      ch_victim_q      <= pick_victim;
      ch_victim_slot_q <= ch_disp_slot;
      ch_mover_slot_q  <= mv_wide_q ? {pick_slot[1], 1'b0} : ch_disp_slot;
    end else if (state_q == EM_RB_ISSUE) begin
      ch_lane_q <= '0;
    end else if ((state_q == EM_RB_READ) && lanes_all_got[0]) begin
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
      if ((state_q == EM_DECIDE) && plan_seq_chain) begin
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
            k_bank_q <= lanes_all_bank[ch_lane_q];
            k_row_q  <= lanes_all_row[ch_lane_q];
            k_slot_q <= ch_mover_slot_q;
          end
          mv_new_q       <= 1'b0;
          mv_copy_idx_q  <= ch_victim_idx_q;
          origin_valid_q <= 1'b1;
          origin_bank_q  <= lanes_all_bank[ch_lane_q];
          origin_row_q   <= lanes_all_row[ch_lane_q];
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
      mv_key_q    <= em_all_cmd.key;
      mv_wide_q   <= em_all_cmd.wide;
      mv_static_q <= em_all_cmd.is_static;
      mv_result_q <= em_all_cmd.result;
    end else if ((ch_wr_done && (state_q == EM_CH_WRITE) && !ch_final_q) ||
                 (path_pop && (path_depth != BOUND_W'(1)))) begin
      mv_key_q    <= ch_victim_q.key;
      mv_wide_q   <= ch_victim_q.wide;
      mv_static_q <= ch_victim_q.is_static;
      mv_result_q <= ch_victim_q.result;
    end
  end

  kc_upd_cuckoo u_cuckoo (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .em_cuckoo_lane_bank       (lanes_all_bank),
      .em_cuckoo_lane_row        (lanes_all_buf),
      .em_cuckoo_lane_err        (lanes_all_err),
      .em_cuckoo_mover_wide      (mv_wide_q),
      .em_cuckoo_origin_valid    (origin_valid_q),
      .em_cuckoo_origin_bank     (origin_bank_q),
      .em_cuckoo_origin_row      (origin_row_q),
      .em_cuckoo_lane_addr       (lanes_all_row),
      .cuckoo_em_pick_valid      (pick_valid),
      .cuckoo_em_pick_lane       (pick_lane),
      .cuckoo_em_pick_slot       (pick_slot),
      .cuckoo_em_pick_pair       (pick_pair),
      .cuckoo_em_pick_victim     (pick_victim),
      .em_cuckoo_pick_take       (pick_take),
      .em_cuckoo_path_clear      ((state_q == EM_IDLE) && ctrl_em_start),
      .em_cuckoo_path_push       (path_push),
      .em_cuckoo_path_bank       (lanes_all_bank[pick_lane]),
      .em_cuckoo_path_row        (lanes_all_row[pick_lane]),
      .em_cuckoo_path_slot       (ch_disp_slot),
      .em_cuckoo_path_pair       (pick_pair),
      .em_cuckoo_path_gen        (lanes_all_buf[pick_lane][pick_slot].gen),
      .em_cuckoo_path_pop        (path_pop),
      .cuckoo_em_path_bank       (path_bank),
      .cuckoo_em_path_row        (path_row),
      .cuckoo_em_path_slot       (path_slot),
      .cuckoo_em_path_pair       (path_pair),
      .cuckoo_em_path_gen        (path_gen),
      .cuckoo_em_path_depth      (path_depth),
      .em_cuckoo_path_prev_read  (state_q == EM_RB_ISSUE),
      .cuckoo_em_path_prev_victim(path_prev_victim),
      .em_cuckoo_copy_req        (ch_copy_req),
      .em_cuckoo_copy_entry      (ch_victim_q),
      .cuckoo_em_copy_ack        (copy_ack),
      .cuckoo_em_copy_idx        (copy_idx),
      .em_cuckoo_copy_arm        (copy_arm),
      .em_cuckoo_copy_arm_idx    (mv_copy_idx_q),
      .cuckoo_em_copies_free     (copies_free),
      .cuckoo_stash_we           (seq_em_stash_we),
      .cuckoo_stash_idx          (seq_em_stash_idx),
      .cuckoo_stash_entry        (seq_em_stash_entry)
  );

  // hit and age bits: a displaced entry's bits go with its stash copy, and a mover's bits come from its copy. The
  // bits of the old slot are merged into the copy again at the overwrite, for the hits that came in between.
  assign move_copy_ch  = (state_q == EM_CH_COPY) && !ch_final_q && copy_ack;
  assign move_copy_rb  = (state_q == EM_RB_COPY) && copy_ack;
  assign move_write_ch = (state_q == EM_CH_WRITE) && ch_wr_done;
  assign move_write_rb = path_pop;

  always_comb begin
    seq_em_move_first  = '0;
    seq_em_move_second = '0;
    if (move_copy_ch) begin
      seq_em_move_first = '{
          valid: 1'b1,
          merge: 1'b0,
          src: row_loc(lanes_all_bank[ch_lane_q], lanes_all_row[ch_lane_q], ch_victim_slot_q),
          dst: copy_loc(copy_idx),
          wide: ch_victim_q.wide,
          guard: '0
      };
    end else if (move_copy_rb) begin
      seq_em_move_first = '{
          valid: 1'b1,
          merge: 1'b0,
          src: row_loc(lanes_all_bank[0], lanes_all_row[0], rb_writer_slot),
          dst: copy_loc(copy_idx),
          wide: ch_victim_q.wide,
          guard: '0
      };
    end else if (move_write_ch && !ch_final_q) begin
      seq_em_move_first = '{
          valid: 1'b1,
          merge: 1'b1,
          src: row_loc(lanes_all_bank[ch_lane_q], lanes_all_row[ch_lane_q], ch_victim_slot_q),
          dst: copy_loc(ch_victim_idx_q),
          wide: ch_victim_q.wide,
          guard: ch_wmask_q
      };
      seq_em_move_second = '{
          valid: !mv_new_q,
          merge: 1'b0,
          src: copy_loc(mv_copy_idx_q),
          dst: row_loc(lanes_all_bank[ch_lane_q], lanes_all_row[ch_lane_q], ch_mover_slot_q),
          wide: mv_wide_q,
          guard: ch_wmask_q
      };
    end else if (move_write_ch) begin
      seq_em_move_first = '{
          valid: ch_compact_q,
          merge: 1'b0,
          src: row_loc(lanes_all_bank[ch_lane_q], lanes_all_row[ch_lane_q], ch_compact_from_q),
          dst: row_loc(lanes_all_bank[ch_lane_q], lanes_all_row[ch_lane_q], ch_compact_to_q),
          wide: 1'b0,
          guard: ch_wmask_q
      };
      seq_em_move_second = '{
          valid: 1'b1,
          merge: 1'b0,
          src: copy_loc(mv_copy_idx_q),
          dst: row_loc(lanes_all_bank[ch_lane_q], lanes_all_row[ch_lane_q], ch_place_slot_q),
          wide: mv_wide_q,
          guard: ch_wmask_q
      };
    end else if (move_write_rb) begin
      seq_em_move_first = '{
          valid: path_depth != BOUND_W'(1),
          merge: 1'b1,
          src: row_loc(lanes_all_bank[0], lanes_all_row[0], rb_writer_slot),
          dst: copy_loc(ch_victim_idx_q),
          wide: ch_victim_q.wide,
          guard: ch_wmask_q
      };
      seq_em_move_second = '{
          valid: 1'b1,
          merge: 1'b0,
          src: copy_loc(mv_copy_idx_q),
          dst: row_loc(lanes_all_bank[0], lanes_all_row[0], path_slot),
          wide: mv_wide_q,
          guard: ch_wmask_q
      };
    end
  end

  // chain to lanes, plan and hash
  assign seq_all_state         = state_q;
  assign seq_all_chain_active  = ch_active_q;
  assign seq_all_chain_end     = ch_end_go;
  assign seq_all_mover_wide    = mv_wide_q;
  assign seq_em_mover_key      = mv_key_q;
  assign seq_lanes_back_bank   = path_bank;
  assign seq_lanes_back_row    = path_row;
  assign seq_lanes_home_bank   = k_bank_q;
  assign seq_lanes_home_row    = k_row_q;
  assign seq_lanes_wr_issue    = ch_wr_issue;
  assign seq_lanes_wr          = '{lane: ch_lane_q, wmask: ch_wmask_q, wdata: ch_wdata_q};
  assign seq_plan_chain_enable = (bound_q != '0);
  assign seq_plan_chain_placed = ch_ok_q;
  assign seq_plan_home_slot    = k_slot_q;

endmodule
