module kc_upd_cuckoo
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [EM_BANK_IDX_W-1:0] em_cuckoo_lane_bank   [EM_CAND],
    input kc_em_row_t                     em_cuckoo_lane_row    [EM_CAND],
    input logic       [     EM_SLOTS-1:0] em_cuckoo_lane_err    [EM_CAND],
    input logic                           em_cuckoo_mover_wide,
    input logic                           em_cuckoo_origin_valid,
    input logic       [EM_BANK_IDX_W-1:0] em_cuckoo_origin_bank,
    input logic       [     EM_ROW_W-1:0] em_cuckoo_origin_row,
    input logic       [     EM_ROW_W-1:0] em_cuckoo_lane_addr   [EM_CAND],

    output logic                                  cuckoo_em_pick_valid,
    output logic            [$clog2(EM_CAND)-1:0] cuckoo_em_pick_lane,
    output logic            [  EM_SLOT_IDX_W-1:0] cuckoo_em_pick_slot,
    output logic                                  cuckoo_em_pick_pair,
    output kc_stash_entry_t                       cuckoo_em_pick_victim,
    input  logic                                  em_cuckoo_pick_take,

    input  logic                                             em_cuckoo_path_clear,
    input  logic                                             em_cuckoo_path_push,
    input  logic            [             EM_BANK_IDX_W-1:0] em_cuckoo_path_bank,
    input  logic            [                  EM_ROW_W-1:0] em_cuckoo_path_row,
    input  logic            [             EM_SLOT_IDX_W-1:0] em_cuckoo_path_slot,
    input  logic                                             em_cuckoo_path_pair,
    input  logic                                             em_cuckoo_path_gen,
    input  logic                                             em_cuckoo_path_pop,
    output logic            [             EM_BANK_IDX_W-1:0] cuckoo_em_path_bank,
    output logic            [                  EM_ROW_W-1:0] cuckoo_em_path_row,
    output logic            [             EM_SLOT_IDX_W-1:0] cuckoo_em_path_slot,
    output logic                                             cuckoo_em_path_pair,
    output logic                                             cuckoo_em_path_gen,
    output logic            [$clog2(CUCKOO_BOUND_MAX+1)-1:0] cuckoo_em_path_depth,
    input  logic                                             em_cuckoo_path_prev_read,
    output kc_stash_entry_t                                  cuckoo_em_path_prev_victim,

    input  logic                                             em_cuckoo_copy_req,
    input  kc_stash_entry_t                                  em_cuckoo_copy_entry,
    output logic                                             cuckoo_em_copy_ack,
    output logic            [$clog2(STASH_MOVE_RESERVE)-1:0] cuckoo_em_copy_idx,
    input  logic                                             em_cuckoo_copy_arm,
    input  logic            [$clog2(STASH_MOVE_RESERVE)-1:0] em_cuckoo_copy_arm_idx,
    output logic                                             cuckoo_em_copies_free,

    output logic                              cuckoo_stash_we,
    output logic            [STASH_IDX_W-1:0] cuckoo_stash_idx,
    output kc_stash_entry_t                   cuckoo_stash_entry
);

  localparam int LANE_IDX_W = $clog2(EM_CAND);
  localparam int LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_RESET = 16'hace1;
  localparam int PATH_DEPTH = CUCKOO_BOUND_MAX;
  localparam int PATH_IDX_W = $clog2(PATH_DEPTH);
  localparam int PATH_CNT_W = $clog2(PATH_DEPTH + 1);
  localparam int COPY_N = STASH_MOVE_RESERVE;
  localparam int COPY_IDX_W = $clog2(COPY_N);
  localparam int COPY_TIMER_W = $clog2(LOOKUP_LATENCY + 1);
  localparam int COPY_BASE = STASH_N - STASH_MOVE_RESERVE;

  typedef struct packed {
    logic [EM_BANK_IDX_W-1:0] bank;
    logic [EM_ROW_W-1:0]      row;
    logic [EM_SLOT_IDX_W-1:0] slot;
    logic                     pair;
    logic                     gen;
  } kc_cuckoo_step_t;

  // the entry that a displacement took, as it was in its bucket before the move
  typedef struct packed {
    logic                     wide;
    logic                     is_static;
    logic [EM_RESULT_W-1:0]   result;
    logic [EM_KEY_WIDE_W-1:0] key;
  } kc_cuckoo_victim_t;

  logic              [      LFSR_W-1:0] lfsr_q;
  logic              [      LFSR_W-1:0] lfsr_next;

  logic              [  LANE_IDX_W-1:0] pick_start;
  logic              [     EM_CAND-1:0] lane_origin;
  logic              [    EM_SLOTS-1:0] slot_valid    [   EM_CAND];
  logic              [    EM_SLOTS-1:0] slot_free     [   EM_CAND];
  logic              [    EM_SLOTS-1:0] slot_eligible [   EM_CAND];

  kc_cuckoo_step_t                      path_q        [PATH_DEPTH];
  logic              [  PATH_CNT_W-1:0] path_depth_q;
  kc_cuckoo_step_t                      path_top;
  kc_cuckoo_victim_t                    path_victim;
  kc_cuckoo_victim_t                    path_prev;

  logic              [      COPY_N-1:0] copy_busy_q;
  logic              [      COPY_N-1:0] copy_armed_q;
  logic              [COPY_TIMER_W-1:0] copy_timer_q  [    COPY_N];
  logic              [      COPY_N-1:0] copy_expired;
  logic                                 free_valid;
  logic              [  COPY_IDX_W-1:0] free_idx;
  logic                                 copy_free_any;
  logic              [  COPY_IDX_W-1:0] copy_free_idx;

  // random walk lfsr
  assign lfsr_next = {lfsr_q[LFSR_W-2:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= LFSR_RESET;
    end else if (em_cuckoo_pick_take) begin
      lfsr_q <= lfsr_next;
    end
  end

  // slot classes
  always_comb begin
    for (int l = 0; l < EM_CAND; l++) begin
      lane_origin[l] = em_cuckoo_origin_valid && (em_cuckoo_lane_bank[l] == em_cuckoo_origin_bank) &&
          (em_cuckoo_lane_addr[l] == em_cuckoo_origin_row);
      for (int s = 0; s < EM_SLOTS; s++) begin
        slot_valid[l][s] = !em_cuckoo_lane_err[l][s] && (em_cuckoo_lane_row[l][s].state == ST_VALID);
        slot_free[l][s] = !em_cuckoo_lane_err[l][s] && (em_cuckoo_lane_row[l][s].state == ST_EMPTY);
      end
    end
  end

  // eligible victims, indexed by the slot the search visits
  always_comb begin
    for (int l = 0; l < EM_CAND; l++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        logic partner_valid;
        logic partner_free;
        logic own_wide;
        partner_valid = slot_valid[l][s^1];
        partner_free  = slot_free[l][s^1];
        own_wide      = em_cuckoo_lane_row[l][s].wide;
        if (!em_cuckoo_mover_wide) begin
          slot_eligible[l][s] = slot_valid[l][s] && (!own_wide || partner_valid);
        end else begin
          slot_eligible[l][s] = slot_valid[l][s] &&
              ((own_wide && partner_valid) || (!own_wide && partner_free));
        end
      end
    end
  end

  // victim search: start bucket and slot from the lfsr, then cyclic
  always_comb begin
    pick_start = lfsr_q[1:0];
    for (int l = 0; l < EM_CAND; l++) begin
      if (lane_origin[l] && (pick_start == LANE_IDX_W'(l))) begin
        pick_start = lfsr_q[1:0] ^ {lfsr_q[2], 1'b1};
      end
    end
  end

  always_comb begin
    logic [   LANE_IDX_W-1:0] lane;
    logic [EM_SLOT_IDX_W-1:0] slot;
    logic                     found;
    found               = 1'b0;
    cuckoo_em_pick_lane = '0;
    cuckoo_em_pick_slot = '0;
    for (int k = 0; k < EM_CAND; k++) begin
      lane = pick_start + LANE_IDX_W'(k);
      for (int j = 0; j < EM_SLOTS; j++) begin
        if (em_cuckoo_mover_wide) begin
          // pair order r[4] then the other, low slot of a pair first
          slot = {lfsr_q[4] ^ j[1], j[0]};
        end else begin
          slot = lfsr_q[5:4] + EM_SLOT_IDX_W'(j);
        end
        if (!found && !lane_origin[lane] && slot_eligible[lane][slot]) begin
          found               = 1'b1;
          cuckoo_em_pick_lane = lane;
          cuckoo_em_pick_slot = slot;
        end
      end
    end
    cuckoo_em_pick_valid = found;
  end

  // victim as a move copy
  always_comb begin
    logic                       victim_wide;
    logic                       victim_static;
    logic [    EM_RESULT_W-1:0] victim_result;
    logic [EM_KEY_NARROW_W-1:0] victim_key;
    logic [EM_KEY_NARROW_W-1:0] victim_even;
    logic [EM_KEY_NARROW_W-1:0] victim_odd;
    victim_wide = em_cuckoo_lane_row[cuckoo_em_pick_lane][cuckoo_em_pick_slot].wide;
    victim_static = em_cuckoo_lane_row[cuckoo_em_pick_lane][cuckoo_em_pick_slot].is_static;
    victim_result = em_cuckoo_lane_row[cuckoo_em_pick_lane][cuckoo_em_pick_slot].result;
    victim_key = em_cuckoo_lane_row[cuckoo_em_pick_lane][cuckoo_em_pick_slot].key;
    victim_even = em_cuckoo_lane_row[cuckoo_em_pick_lane][{cuckoo_em_pick_slot[1], 1'b0}].key;
    victim_odd = em_cuckoo_lane_row[cuckoo_em_pick_lane][{cuckoo_em_pick_slot[1], 1'b1}].key;
    cuckoo_em_pick_victim = '0;
    cuckoo_em_pick_victim.state = ST_VALID;
    cuckoo_em_pick_victim.move_copy = 1'b1;
    cuckoo_em_pick_victim.wide = victim_wide;
    cuckoo_em_pick_victim.is_static = victim_static;
    cuckoo_em_pick_victim.result = victim_result;
    cuckoo_em_pick_victim.key       = victim_wide ? {victim_even, victim_odd} :
        {{(EM_KEY_WIDE_W - EM_KEY_NARROW_W) {1'b0}}, victim_key};
    cuckoo_em_pick_pair = victim_wide || em_cuckoo_mover_wide;
  end

  // displacement path, for the rollback
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_depth_q <= '0;
    end else if (em_cuckoo_path_clear) begin
      path_depth_q <= '0;
    end else if (em_cuckoo_path_push || em_cuckoo_path_pop) begin
      path_depth_q <= em_cuckoo_path_push ? path_depth_q + 1'b1 : path_depth_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (em_cuckoo_path_push) begin
      path_q[PATH_IDX_W'(path_depth_q)] <= '{
          bank: em_cuckoo_path_bank,
          row: em_cuckoo_path_row,
          slot: em_cuckoo_path_slot,
          pair: em_cuckoo_path_pair,
          gen: em_cuckoo_path_gen
      };
    end
  end

  assign path_top             = path_q[PATH_IDX_W'(path_depth_q-1'b1)];
  assign cuckoo_em_path_bank  = path_top.bank;
  assign cuckoo_em_path_row   = path_top.row;
  assign cuckoo_em_path_slot  = path_top.slot;
  assign cuckoo_em_path_pair  = path_top.pair;
  assign cuckoo_em_path_gen   = path_top.gen;
  assign cuckoo_em_path_depth = path_depth_q;

  // displaced entries, for the rollback
  // The slot of the top step holds the entry that the step below displaced, as the chain wrote it there. The
  // rollback puts that entry back from this copy, so a word that went bad since the move loses nothing. The read
  // is made when a rollback step starts, and its data hold until the next read.
  always_comb begin
    path_victim.wide      = cuckoo_em_pick_victim.wide;
    path_victim.is_static = cuckoo_em_pick_victim.is_static;
    path_victim.result    = cuckoo_em_pick_victim.result;
    path_victim.key       = cuckoo_em_pick_victim.key;
  end

  kc_sram_1r1w #(
      .WIDTH($bits(kc_cuckoo_victim_t)),
      .DEPTH(PATH_DEPTH)
  ) u_path_victim (
      .clk  (clk),
      .re   (em_cuckoo_path_prev_read),
      .raddr(PATH_IDX_W'(path_depth_q - 2'd2)),
      .rdata(path_prev),
      .we   (em_cuckoo_path_push),
      .waddr(PATH_IDX_W'(path_depth_q)),
      .wdata(path_victim)
  );

  always_comb begin
    cuckoo_em_path_prev_victim           = '0;
    cuckoo_em_path_prev_victim.state     = ST_VALID;
    cuckoo_em_path_prev_victim.move_copy = 1'b1;
    cuckoo_em_path_prev_victim.wide      = path_prev.wide;
    cuckoo_em_path_prev_victim.is_static = path_prev.is_static;
    cuckoo_em_path_prev_victim.result    = path_prev.result;
    cuckoo_em_path_prev_victim.key       = path_prev.key;
  end

  // move copies: one stash write per cycle, frees first
  always_comb begin
    free_valid    = 1'b0;
    free_idx      = '0;
    copy_free_any = 1'b0;
    copy_free_idx = '0;
    for (int r = COPY_N - 1; r >= 0; r--) begin
      copy_expired[r] = copy_armed_q[r] && (copy_timer_q[r] == '0);
      if (copy_expired[r]) begin
        free_valid = 1'b1;
        free_idx   = COPY_IDX_W'(r);
      end
      if (!copy_busy_q[r]) begin
        copy_free_any = 1'b1;
        copy_free_idx = COPY_IDX_W'(r);
      end
    end
  end

  assign cuckoo_em_copy_ack    = em_cuckoo_copy_req && copy_free_any && !free_valid;
  assign cuckoo_em_copy_idx    = copy_free_idx;
  assign cuckoo_em_copies_free = !(|copy_busy_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q  <= '0;
      copy_armed_q <= '0;
      for (int r = 0; r < COPY_N; r++) begin
        copy_timer_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < COPY_N; r++) begin
        if (cuckoo_em_copy_ack && (copy_free_idx == COPY_IDX_W'(r))) begin
          copy_busy_q[r] <= 1'b1;
        end
        if (em_cuckoo_copy_arm && (em_cuckoo_copy_arm_idx == COPY_IDX_W'(r))) begin
          copy_armed_q[r] <= 1'b1;
          copy_timer_q[r] <= COPY_TIMER_W'(LOOKUP_LATENCY);
        end else if (copy_armed_q[r] && (copy_timer_q[r] != '0)) begin
          copy_timer_q[r] <= copy_timer_q[r] - 1'b1;
        end
        if (free_valid && (free_idx == COPY_IDX_W'(r))) begin
          copy_busy_q[r]  <= 1'b0;
          copy_armed_q[r] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    cuckoo_stash_we = free_valid || cuckoo_em_copy_ack;
    cuckoo_stash_idx   = STASH_IDX_W'(COPY_BASE) + STASH_IDX_W'(free_valid ? free_idx : copy_free_idx);
    cuckoo_stash_entry = free_valid ? '0 : em_cuckoo_copy_entry;
  end

endmodule
