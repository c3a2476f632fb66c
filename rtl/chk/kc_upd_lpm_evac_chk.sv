module kc_upd_lpm_evac_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             lpm_evac_start,
    input logic                             lpm_evac_parity,
    input kc_lpm_l1_entry_t                 l1_upd_entries    [    L1_N],
    input logic             [ L2_BANKS-1:0] alloc_evac_l2_free,
    input logic                             alloc_evac_l3_free,
    input logic                             evac_lpm_done,
    input kc_rcode_e                        evac_lpm_code,
    input logic                             evac_lpm_change,
    input logic                             evac_lpm_l2_issue [L2_BANKS],
    input logic                             evac_lpm_l2_write,
    input logic             [L3_HALVES-1:0] evac_lpm_l3_issue,
    input logic                             evac_lpm_l3_write,
    input logic             [ L3_ROW_W-1:0] evac_lpm_l3_row,
    input logic                             evac_lpm_l1_we,
    input logic             [ L1_IDX_W-1:0] evac_lpm_l1_idx,
    input kc_lpm_l1_entry_t                 evac_lpm_l1_entry,

    input logic                     evac_alloc_l2_take,
    input logic [L2_BANK_IDX_W-1:0] evac_alloc_l2_take_bank,
    input logic                     evac_alloc_l3_take,
    input logic [     L3_BKT_W-1:0] evac_alloc_l3_take_bkt,
    input logic                     evac_alloc_drop,

    input logic                move_pass_q,
    input logic                undo_q,
    input logic                pivot_err_c,
    input logic                bucket_err,
    input logic                ipv6_q,
    input logic [L3_ROW_W-1:0] lo_q,
    input logic [L3_ROW_W-1:0] hi_q,
    input logic [  L3_BKT_W:0] bucket_need_q,
    input logic [  L3_BKT_W:0] room_count
);

  logic                reset_active;
  logic                l2_write_any;
  logic [L3_ROW_W-1:0] take_row;
  logic                take_side_ok;
  logic                write_side_ok;
  logic                busy_q;
  logic [    L1_N-1:0] next_valid_now;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                chk_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  assign reset_active = !rst_n || !chk_reset_seen;
  assign take_row = evac_alloc_l3_take_bkt[L3_BKT_W-1:1];
  assign take_side_ok = ipv6_q ? ((take_row >= hi_q) && !evac_alloc_l3_take_bkt[0]) : (take_row < lo_q);
  assign write_side_ok = ipv6_q ? (evac_lpm_l3_row >= hi_q) : (evac_lpm_l3_row < lo_q);

  always_comb begin
    l2_write_any = 1'b0;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (evac_lpm_l2_issue[b] && evac_lpm_l2_write) begin
        l2_write_any = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (lpm_evac_start || evac_lpm_done) begin
      busy_q <= lpm_evac_start;
    end
  end

  always_comb begin
    for (int i = 0; i < L1_N; i++) begin
      next_valid_now[i] = l1_upd_entries[i].next_valid;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // one evacuation at a time, ending in one done pulse
  a_start_idle :
  assert property (lpm_evac_start |-> !busy_q);
  a_done_pulse :
  assert property (evac_lpm_done |=> !evac_lpm_done);
  a_change_ok :
  assert property (evac_lpm_done && evac_lpm_change |-> evac_lpm_code == RC_OK);

  // nothing is written before the check pass has found room for every bucket and row
  a_check_pass_reads :
  assert property (l2_write_any || (evac_lpm_l3_write && (evac_lpm_l3_issue != '0)) || evac_lpm_l1_we ||
      evac_alloc_l2_take || evac_alloc_l3_take |-> move_pass_q);
  a_room_kept :
  assert property (move_pass_q |-> bucket_need_q <= room_count);

  // copies land on the family's side of the new split, in buckets the maps hold free
  a_take_side :
  assert property (evac_alloc_l3_take |-> take_side_ok);
  a_take_free :
  assert property (evac_alloc_l3_take |-> alloc_evac_l3_free);
  a_write_side :
  assert property (evac_lpm_l3_write && (evac_lpm_l3_issue != '0) |-> write_side_ok);
  a_row_free :
  assert property (evac_alloc_l2_take |-> alloc_evac_l2_free[evac_alloc_l2_take_bank]);

  // a copy is made only from words read clean in the move pass
  a_l3_copy_clean :
  assert property (evac_lpm_l3_write && (evac_lpm_l3_issue != '0) |-> !bucket_err);
  a_l2_copy_clean :
  assert property (l2_write_any |-> !pivot_err_c);

  // an evacuation starts with no transaction open, so a failed move pass takes back every next version it
  // wrote by clearing them all, and drops its takes outside any other step
  a_undo_after_copy :
  assert property (undo_q |-> !l2_write_any && !(evac_lpm_l3_write && (evac_lpm_l3_issue != '0)) &&
      !evac_alloc_l2_take && !evac_alloc_l3_take);
  a_drop_undone :
  assert property (evac_alloc_drop |-> undo_q && move_pass_q);
  a_undo_entry :
  assert property (evac_lpm_l1_we && undo_q |-> !evac_lpm_l1_entry.next_valid &&
      (evac_lpm_l1_entry.cur == l1_upd_entries[evac_lpm_l1_idx].cur) &&
      (evac_lpm_l1_entry.state == l1_upd_entries[evac_lpm_l1_idx].state) &&
      (evac_lpm_l1_entry.tag == l1_upd_entries[evac_lpm_l1_idx].tag));
  a_start_no_next :
  assert property (lpm_evac_start |-> next_valid_now == '0);
  a_fail_no_next :
  assert property (evac_lpm_done && (evac_lpm_code != RC_OK) |-> next_valid_now == '0);

  // the current version stays as lookups of the committed epoch read it
  a_l1_next_only :
  assert property (evac_lpm_l1_we && !undo_q |-> evac_lpm_l1_entry.next_valid &&
      (evac_lpm_l1_entry.next_tag == lpm_evac_parity) &&
      (evac_lpm_l1_entry.cur == l1_upd_entries[evac_lpm_l1_idx].cur) &&
      (evac_lpm_l1_entry.state == l1_upd_entries[evac_lpm_l1_idx].state) &&
      (evac_lpm_l1_entry.key == l1_upd_entries[evac_lpm_l1_idx].key) &&
      (evac_lpm_l1_entry.ipv6 == l1_upd_entries[evac_lpm_l1_idx].ipv6) &&
      (evac_lpm_l1_entry.len == l1_upd_entries[evac_lpm_l1_idx].len) &&
      (evac_lpm_l1_entry.tag == l1_upd_entries[evac_lpm_l1_idx].tag));

  // the next version keeps the banks and the default, and only row numbers change
  a_l1_next_same :
  assert property (evac_lpm_l1_we && !undo_q |->
      (evac_lpm_l1_entry.nxt.row_valid == evac_lpm_l1_entry.cur.row_valid) &&
      (evac_lpm_l1_entry.nxt.def_valid == evac_lpm_l1_entry.cur.def_valid) &&
      (evac_lpm_l1_entry.nxt.def_len == evac_lpm_l1_entry.cur.def_len) &&
      (evac_lpm_l1_entry.nxt.def_nexthop == evac_lpm_l1_entry.cur.def_nexthop));

  c_moved :
  cover property (evac_lpm_done && evac_lpm_change);
  c_table_full :
  cover property (evac_lpm_done && (evac_lpm_code == RC_TABLE_FULL));
  c_undone :
  cover property (evac_alloc_drop);

endmodule
