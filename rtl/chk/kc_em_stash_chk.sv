module kc_em_stash_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              upd_stash_we,
    input logic            [STASH_IDX_W-1:0] upd_stash_idx,
    input kc_stash_entry_t                   upd_stash_entry,
    input logic                              upd_stash_settle,
    input logic                              upd_stash_abort,
    input kc_stash_entry_t                   stash_upd_entries[STASH_N],

    input logic                     em_stash_lkp_valid_s8,
    input logic                     em_stash_lkp_wide_s8,
    input logic                     em_stash_lkp_parity_s8,
    input logic [EM_KEY_WIDE_W-1:0] em_stash_lkp_key_s8,
    input logic [      STASH_N-1:0] stash_match_s9,
    input logic                     stash_em_lkp_hit_s10,
    input logic [  STASH_IDX_W-1:0] stash_em_lkp_idx_s10,
    input logic [  EM_RESULT_W-1:0] stash_em_lkp_result_s10
);

  logic                              chk_full;
  logic            [    STASH_N-1:0] chk_match_prev;
  logic            [    STASH_N-1:0] chk_below_idx;
  kc_stash_entry_t                   chk_entry       [STASH_N];
  kc_stash_entry_t                   chk_entry_prev  [STASH_N];
  kc_stash_entry_t                   chk_write_prev;
  logic                              chk_we_prev;
  logic            [STASH_IDX_W-1:0] chk_idx_prev;
  logic                              chk_settle_prev;
  logic                              chk_abort_prev;
  logic            [    STASH_N-1:0] chk_here_prev;
  logic            [    STASH_N-1:0] chk_answer_s8;
  logic            [    STASH_N-1:0] chk_answer_s9;
  logic            [    STASH_N-1:0] chk_answer_s10;
  logic            [            2:1] chk_lookup;
  logic            [EM_RESULT_W-1:0] chk_result_s9   [STASH_N];
  logic            [EM_RESULT_W-1:0] chk_result_s10  [STASH_N];

  function automatic kc_state_e chk_settled(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_VALID;
      ST_PEND_DEL: return ST_EMPTY;
      default:     return state;
    endcase
  endfunction

  function automatic kc_state_e chk_aborted(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_EMPTY;
      ST_PEND_DEL: return ST_VALID;
      default:     return state;
    endcase
  endfunction

  function automatic kc_stash_entry_t chk_restated(input kc_stash_entry_t entry,
                                                   input kc_state_e state);
    kc_stash_entry_t next;
    next = entry;
    next.state = state;
    return next;
  endfunction

  // an entry answers a lookup of its key, width and epoch parity
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic chk_answers(input kc_stash_entry_t entry, input logic wide,
                                       input logic parity, input logic [EM_KEY_WIDE_W-1:0] key);
    logic seen;
    case (entry.state)
      ST_VALID:    seen = 1'b1;
      ST_PEND_ADD: seen = (entry.tag == parity);
      ST_PEND_DEL: seen = (entry.tag != parity);
      default:     seen = 1'b0;
    endcase
    if (wide) begin
      return seen && entry.wide && (entry.key == key);
    end
    return seen && !entry.wide && (entry.key[EM_KEY_NARROW_W-1:0] == key[EM_KEY_NARROW_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  logic chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
      chk_full <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
      chk_full <= chk_live;
    end
  end

  // previous cycle, kept in flops rather than $past on the entry array
  always_comb begin
    for (int i = 0; i < STASH_N; i++) begin
      chk_entry[i] = stash_upd_entries[i];
    end
  end

  always_ff @(posedge clk) begin
    chk_match_prev  <= stash_match_s9;
    chk_entry_prev  <= chk_entry;
    chk_write_prev  <= upd_stash_entry;
    chk_we_prev     <= upd_stash_we;
    chk_idx_prev    <= upd_stash_idx;
    chk_settle_prev <= upd_stash_settle;
    chk_abort_prev  <= upd_stash_abort;
    for (int i = 0; i < STASH_N; i++) begin
      chk_here_prev[i] <= upd_stash_we && (upd_stash_idx == STASH_IDX_W'(i));
    end
  end

  // entries answering each lookup in its compare cycle, with their results of that cycle
  always_comb begin
    for (int i = 0; i < STASH_N; i++) begin
      chk_answer_s8[i] = em_stash_lkp_valid_s8 && chk_answers(
          chk_entry[i], em_stash_lkp_wide_s8, em_stash_lkp_parity_s8, em_stash_lkp_key_s8);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lookup     <= '0;
      chk_answer_s9  <= '0;
      chk_answer_s10 <= '0;
    end else begin
      chk_lookup     <= {chk_lookup[1], em_stash_lkp_valid_s8};
      chk_answer_s9  <= chk_answer_s8;
      chk_answer_s10 <= chk_answer_s9;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STASH_N; i++) begin
      chk_result_s9[i]  <= chk_entry[i].result;
      chk_result_s10[i] <= chk_result_s9[i];
    end
  end

  assign chk_below_idx = (STASH_N'(1) << stash_em_lkp_idx_s10) - 1'b1;

  // write port against the parallel operations
  a_no_we_with_settle :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_stash_we && upd_stash_settle));

  a_no_we_with_abort :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_stash_we && upd_stash_abort));

  a_settle_abort_apart :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_stash_settle && upd_stash_abort));

  a_control_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {upd_stash_we, upd_stash_settle, upd_stash_abort, stash_em_lkp_hit_s10}
  ));

  a_write_known :
  assert property (@(posedge clk) disable iff (!chk_live) upd_stash_we |-> !$isunknown(
      {upd_stash_idx, upd_stash_entry.state}
  ));

  // every entry changes only through the write port, settle or abort
  for (genvar i = 0; i < STASH_N; i++) begin : g_entry
    a_write :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_we_prev && chk_idx_prev == STASH_IDX_W'(i) |-> chk_entry[i] == chk_write_prev);

    a_hold :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && !chk_here_prev[i] && !chk_settle_prev && !chk_abort_prev |->
        chk_entry[i] == chk_entry_prev[i]);

    a_settle_pending_only :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_settle_prev && !chk_here_prev[i] |->
        chk_entry[i] == chk_restated(
        chk_entry_prev[i], chk_settled(chk_entry_prev[i].state)
    ));

    a_abort_pending_only :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_abort_prev && !chk_settle_prev && !chk_here_prev[i] |->
        chk_entry[i] == chk_restated(
        chk_entry_prev[i], chk_aborted(chk_entry_prev[i].state)
    ));

    // the lowest answering entry of the compare cycle wins, with its result of that cycle
    a_hit_found :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_answer_s10[i] |-> stash_em_lkp_hit_s10 && !chk_below_idx[i]);

    a_hit_entry :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && stash_em_lkp_hit_s10 && stash_em_lkp_idx_s10 == STASH_IDX_W'(i) |->
        chk_answer_s10[i] && stash_em_lkp_result_s10 == chk_result_s10[i]);
  end

  // compare only for a lookup, select the lowest match
  a_hit_needs_lookup :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && stash_em_lkp_hit_s10 |-> chk_lookup[2]);

  a_match_needs_lookup :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (stash_match_s9 != '0) |-> $past(
      em_stash_lkp_valid_s8
  ));

  a_hit_any_match :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> stash_em_lkp_hit_s10 == (chk_match_prev != '0));

  a_hit_lowest :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && stash_em_lkp_hit_s10 |->
      chk_match_prev[stash_em_lkp_idx_s10] && (chk_match_prev & chk_below_idx) == '0);

endmodule
