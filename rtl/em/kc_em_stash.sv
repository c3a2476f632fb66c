module kc_em_stash
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              upd_stash_we,
    input logic            [STASH_IDX_W-1:0] upd_stash_idx,
    input kc_stash_entry_t                   upd_stash_entry,
    input logic                              upd_stash_settle,
    input logic                              upd_stash_abort,

    output kc_stash_entry_t stash_upd_entries[STASH_N],

    input logic                     em_stash_lkp_valid_s8,
    input logic                     em_stash_lkp_wide_s8,
    input logic                     em_stash_lkp_parity_s8,
    input logic [EM_KEY_WIDE_W-1:0] em_stash_lkp_key_s8,

    output logic                   stash_em_lkp_hit_s10,
    output logic [STASH_IDX_W-1:0] stash_em_lkp_idx_s10,
    output logic [EM_RESULT_W-1:0] stash_em_lkp_result_s10
);

  localparam int NarrowW = EM_KEY_NARROW_W;
  localparam int PickNodes = 2 * STASH_N;

  kc_state_e                     stash_state_q        [      STASH_N];
  logic                          stash_tag_q          [      STASH_N];
  logic                          stash_wide_q         [      STASH_N];
  logic                          stash_static_q       [      STASH_N];
  logic                          stash_move_copy_q    [      STASH_N];
  logic      [  EM_RESULT_W-1:0] stash_result_q       [      STASH_N];
  logic      [EM_KEY_WIDE_W-1:0] stash_key_q          [      STASH_N];

  logic      [      STASH_N-1:0] stash_match_c9;
  logic      [      STASH_N-1:0] stash_match_s9;
  logic      [  EM_RESULT_W-1:0] stash_result_s9      [      STASH_N];

  logic                          stash_pick_any_c10   [1:PickNodes-1];
  logic      [  STASH_IDX_W-1:0] stash_pick_idx_c10   [1:PickNodes-1];
  logic      [  EM_RESULT_W-1:0] stash_pick_result_c10[1:PickNodes-1];

  function automatic kc_state_e settle_state(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_VALID;
      ST_PEND_DEL: return ST_EMPTY;
      default:     return state;
    endcase
  endfunction

  function automatic kc_state_e abort_state(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_EMPTY;
      ST_PEND_DEL: return ST_VALID;
      default:     return state;
    endcase
  endfunction

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STASH_N; i++) begin
        stash_state_q[i]     <= ST_EMPTY;
        stash_tag_q[i]       <= 1'b0;
        stash_wide_q[i]      <= 1'b0;
        stash_static_q[i]    <= 1'b0;
        stash_move_copy_q[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < STASH_N; i++) begin
        if (upd_stash_we && upd_stash_idx == STASH_IDX_W'(i)) begin
          stash_state_q[i]     <= upd_stash_entry.state;
          stash_tag_q[i]       <= upd_stash_entry.tag;
          stash_wide_q[i]      <= upd_stash_entry.wide;
          stash_static_q[i]    <= upd_stash_entry.is_static;
          stash_move_copy_q[i] <= upd_stash_entry.move_copy;
        end else if (upd_stash_settle) begin
          stash_state_q[i] <= settle_state(stash_state_q[i]);
        end else if (upd_stash_abort) begin
          stash_state_q[i] <= abort_state(stash_state_q[i]);
        end
      end
    end
  end

  // entry payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < STASH_N; i++) begin
      if (upd_stash_we && upd_stash_idx == STASH_IDX_W'(i)) begin
        stash_result_q[i] <= upd_stash_entry.result;
        stash_key_q[i]    <= upd_stash_entry.key;
      end
    end
  end

  for (genvar i = 0; i < STASH_N; i++) begin : g_entry_out
    assign stash_upd_entries[i].state     = stash_state_q[i];
    assign stash_upd_entries[i].tag       = stash_tag_q[i];
    assign stash_upd_entries[i].wide      = stash_wide_q[i];
    assign stash_upd_entries[i].is_static = stash_static_q[i];
    assign stash_upd_entries[i].move_copy = stash_move_copy_q[i];
    assign stash_upd_entries[i].result    = stash_result_q[i];
    assign stash_upd_entries[i].key       = stash_key_q[i];
  end

  // every field of an entry, result included, is taken in this one cycle. A settle or a rewrite of the entry one
  // cycle later must not reach the lookup.
  always_comb begin
    for (int i = 0; i < STASH_N; i++) begin
      stash_match_c9[i] = em_stash_lkp_valid_s8 &&
          entry_visible(stash_state_q[i], stash_tag_q[i], em_stash_lkp_parity_s8) &&
          (stash_wide_q[i] == em_stash_lkp_wide_s8) &&
          (stash_key_q[i][NarrowW-1:0] == em_stash_lkp_key_s8[NarrowW-1:0]) &&
          (!em_stash_lkp_wide_s8 ||
           stash_key_q[i][EM_KEY_WIDE_W-1:NarrowW] == em_stash_lkp_key_s8[EM_KEY_WIDE_W-1:NarrowW]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_match_s9 <= '0;
    end else begin
      stash_match_s9 <= stash_match_c9;
    end
  end

  always_ff @(posedge clk) begin
    if (em_stash_lkp_valid_s8) begin
      stash_result_s9 <= stash_result_q;
    end
  end

  // lowest matching entry, as a tree
  always_comb begin
    for (int i = 0; i < STASH_N; i++) begin
      stash_pick_any_c10[STASH_N+i]    = stash_match_s9[i];
      stash_pick_idx_c10[STASH_N+i]    = STASH_IDX_W'(i);
      stash_pick_result_c10[STASH_N+i] = stash_result_s9[i];
    end
    for (int k = STASH_N - 1; k >= 1; k--) begin
      stash_pick_any_c10[k] = stash_pick_any_c10[2*k] || stash_pick_any_c10[2*k+1];
      if (stash_pick_any_c10[2*k]) begin
        stash_pick_idx_c10[k]    = stash_pick_idx_c10[2*k];
        stash_pick_result_c10[k] = stash_pick_result_c10[2*k];
      end else begin
        stash_pick_idx_c10[k]    = stash_pick_idx_c10[2*k+1];
        stash_pick_result_c10[k] = stash_pick_result_c10[2*k+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_em_lkp_hit_s10 <= 1'b0;
    end else begin
      stash_em_lkp_hit_s10 <= stash_pick_any_c10[1];
    end
  end

  always_ff @(posedge clk) begin
    if (stash_pick_any_c10[1]) begin
      stash_em_lkp_idx_s10    <= stash_pick_idx_c10[1];
      stash_em_lkp_result_s10 <= stash_pick_result_c10[1];
    end
  end

endmodule
