module kc_lpm_l1_chk
  import kc_pkg::*;
  import kc_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            upd_l1_we,
    input logic             [L1_IDX_W-1:0] upd_l1_idx,
    input kc_lpm_l1_entry_t                upd_l1_entry,
    input logic                            ctrl_all_txn_settle,
    input logic                            ctrl_all_txn_abort,
    input kc_lpm_l1_entry_t                l1_upd_entries     [L1_N],

    input logic             lpm_l1_lkp_valid_s5,
    input logic             lpm_l1_lkp_parity_s5,
    input logic             lpm_l1_lkp_ipv6_s5,
    input kc_lpm_full_key_t lpm_l1_lkp_key_s5,

    input logic                               l1_lpm_hit_s9,
    input logic           [     L1_IDX_W-1:0] l1_lpm_idx_s9,
    input logic           [LPM_KEY_LEN_W-1:0] l1_lpm_len_s9,
    input kc_lpm_l1_ver_t                     l1_lpm_ver_s9
);

  localparam int Delay = 4;

  typedef struct packed {
    logic                     hit;
    logic [L1_IDX_W-1:0]      idx;
    logic [LPM_KEY_LEN_W-1:0] len;
    kc_lpm_l1_ver_t           ver;
  } chk_answer_t;

  logic                        chk_full;
  kc_lpm_l1_entry_t            chk_entry_prev  [   L1_N];
  kc_lpm_l1_entry_t            chk_write_prev;
  logic                        chk_settle_prev;
  logic                        chk_abort_prev;
  logic             [L1_N-1:0] chk_here_prev;
  chk_answer_t                 chk_answer_s5;
  chk_answer_t                 chk_answer_line [1:Delay];
  logic             [ Delay:1] chk_lookup_line;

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

  function automatic kc_lpm_l1_entry_t chk_after_settle(input kc_lpm_l1_entry_t entry);
    kc_lpm_l1_entry_t next;
    next = entry;
    next.state = chk_settled(entry.state);
    next.next_valid = 1'b0;
    if (entry.next_valid) begin
      next.cur = entry.nxt;
    end
    return next;
  endfunction

  function automatic kc_lpm_l1_entry_t chk_after_abort(input kc_lpm_l1_entry_t entry);
    kc_lpm_l1_entry_t next;
    next = entry;
    next.state = chk_aborted(entry.state);
    next.next_valid = 1'b0;
    return next;
  endfunction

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

  always_ff @(posedge clk) begin
    chk_entry_prev  <= l1_upd_entries;
    chk_write_prev  <= upd_l1_entry;
    chk_settle_prev <= ctrl_all_txn_settle;
    chk_abort_prev  <= ctrl_all_txn_abort;
    for (int i = 0; i < L1_N; i++) begin
      chk_here_prev[i] <= upd_l1_we && (upd_l1_idx == L1_IDX_W'(i));
    end
  end

  // reference pick over the entries of the compare cycle: longest visible entry, lowest index on a tie
  always_comb begin
    chk_answer_s5 = '0;
    for (int i = 0; i < L1_N; i++) begin
      if (lpm_l1_lkp_valid_s5 && entry_visible(
              l1_upd_entries[i].state, l1_upd_entries[i].tag, lpm_l1_lkp_parity_s5
          ) && (l1_upd_entries[i].ipv6 == lpm_l1_lkp_ipv6_s5) && lpm_key_covers(
              l1_upd_entries[i].key, l1_upd_entries[i].len, lpm_l1_lkp_key_s5
          ) && (!chk_answer_s5.hit || (l1_upd_entries[i].len > chk_answer_s5.len))) begin
        chk_answer_s5.hit = 1'b1;
        chk_answer_s5.idx = L1_IDX_W'(i);
        chk_answer_s5.len = l1_upd_entries[i].len;
        chk_answer_s5.ver = l1_version(l1_upd_entries[i], lpm_l1_lkp_parity_s5);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lookup_line <= '0;
    end else begin
      chk_lookup_line <= {chk_lookup_line[Delay-1:1], lpm_l1_lkp_valid_s5};
    end
  end

  always_ff @(posedge clk) begin
    chk_answer_line[1] <= chk_answer_s5;
    for (int d = 2; d <= Delay; d++) begin
      chk_answer_line[d] <= chk_answer_line[d-1];
    end
  end

  // write port against the parallel operations
  a_no_we_with_settle :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_l1_we && ctrl_all_txn_settle));

  a_no_we_with_abort :
  assert property (@(posedge clk) disable iff (!chk_live) !(upd_l1_we && ctrl_all_txn_abort));

  a_settle_abort_apart :
  assert property (@(posedge clk) disable iff (!chk_live) !(ctrl_all_txn_settle && ctrl_all_txn_abort));

  a_control_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {upd_l1_we, ctrl_all_txn_settle, ctrl_all_txn_abort, lpm_l1_lkp_valid_s5, l1_lpm_hit_s9}
  ));

  a_write_known :
  assert property (@(posedge clk) disable iff (!chk_live) upd_l1_we |-> !$isunknown(
      {upd_l1_idx, upd_l1_entry.state, upd_l1_entry.next_valid}
  ));

  // every entry changes only through the write port, settle or abort
  for (genvar i = 0; i < L1_N; i++) begin : g_entry
    a_write :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_here_prev[i] |-> l1_upd_entries[i] == chk_write_prev);

    a_hold :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && !chk_here_prev[i] && !chk_settle_prev && !chk_abort_prev |->
        l1_upd_entries[i] == chk_entry_prev[i]);

    a_settle :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_settle_prev && !chk_here_prev[i] |->
        l1_upd_entries[i] == chk_after_settle(
        chk_entry_prev[i]
    ));

    a_abort :
    assert property (@(posedge clk) disable iff (!chk_live)
      chk_full && chk_abort_prev && !chk_settle_prev && !chk_here_prev[i] |->
        l1_upd_entries[i] == chk_after_abort(
        chk_entry_prev[i]
    ));
  end

  // the result is the reference pick of the compare cycle
  a_result :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_lookup_line[Delay] |->
      l1_lpm_hit_s9 == chk_answer_line[Delay].hit
      && l1_lpm_idx_s9 == chk_answer_line[Delay].idx
      && l1_lpm_len_s9 == chk_answer_line[Delay].len
      && l1_lpm_ver_s9 == chk_answer_line[Delay].ver);

  a_hit_needs_lookup :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && l1_lpm_hit_s9 |-> chk_lookup_line[Delay]);

  // a miss reads no l2 row
  a_miss_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    !l1_lpm_hit_s9 |-> l1_lpm_ver_s9 == '0 && l1_lpm_idx_s9 == '0 && l1_lpm_len_s9 == '0);

endmodule
