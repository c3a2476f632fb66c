module kc_upd_em_rb_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // a rollback step has read the row of the top step, and a step below it displaced an entry
    input logic                                rb_read,
    input kc_em_row_t                          rb_row,
    input logic            [     EM_SLOTS-1:0] rb_err,
    input logic            [EM_SLOT_IDX_W-1:0] rb_slot,
    input kc_stash_entry_t                     rb_writer
);

  logic            [EM_SLOT_IDX_W-1:0] chk_even;
  logic                                chk_word_clean;
  kc_stash_entry_t                     chk_word_entry;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                                chk_reset_seen = 1'b0;
  logic                                chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // the entry that the word holds in the writer's slot or pair, where every slot of it reads clean
  always_comb begin
    chk_even = {rb_slot[1], 1'b0};
    chk_word_clean = !rb_err[rb_slot] && (!rb_row[rb_slot].wide || !rb_err[chk_even|2'd1]);
    chk_word_entry = '0;
    chk_word_entry.state = ST_VALID;
    chk_word_entry.move_copy = 1'b1;
    chk_word_entry.wide = rb_row[rb_slot].wide;
    chk_word_entry.is_static = rb_row[rb_slot].is_static;
    chk_word_entry.result = rb_row[rb_slot].result;
    chk_word_entry.key = rb_row[rb_slot].wide ? {rb_row[chk_even].key, rb_row[chk_even|2'd1].key} :
        {{(EM_KEY_WIDE_W - EM_KEY_NARROW_W) {1'b0}}, rb_row[rb_slot].key};
  end

  // the entry that a rollback step puts back comes from the chain's own copy; where the word the move wrote
  // still reads clean, the two agree, and the slot holds a valid entry
  a_rb_copy_is_word :
  assert property (@(posedge clk) disable iff (!chk_live)
    rb_read && chk_word_clean |-> (rb_row[rb_slot].state == ST_VALID) && (rb_writer == chk_word_entry));

  // a rollback step whose word reads uncorrectable, so that only the copy holds the entry
  c_rb_word_bad :
  cover property (@(posedge clk) disable iff (!chk_live) rb_read && !chk_word_clean);

endmodule
