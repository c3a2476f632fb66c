module kc_upd_rehash_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                ctrl_rehash_start,
    input logic                ctrl_rehash_hold,
    input logic                rehash_ctrl_idle,
    input logic                rehash_ctrl_notice,
    input logic                rehash_all_active,
    input logic [EM_ROW_W-1:0] rehash_all_cursor,
    input logic                rehash_all_way,
    input logic                rehash_all_gen_a,
    input logic                rehash_all_gen_b,

    input logic                      rehash_tmem_mnt_req  [EM_BANKS],
    input logic                      rehash_tmem_mnt_write[EM_BANKS],
    input logic       [EM_ROW_W-1:0] rehash_tmem_mnt_row  [EM_BANKS],
    input logic       [EM_SLOTS-1:0] rehash_tmem_mnt_wmask[EM_BANKS],
    input kc_em_row_t                rehash_tmem_mnt_wdata[EM_BANKS],

    input logic                row_start,
    input logic                row_advance,
    input logic                gen_old,
    input logic [EM_ROW_W-1:0] src_row,
    input logic                state_src,
    input logic                state_copy,
    input logic                state_drain,
    input logic                state_clear
);

  localparam int SINCE_W = $clog2(LOOKUP_LATENCY + 2);

  logic               reset_active;
  logic [SINCE_W-1:0] since_advance_q;
  logic               req_any;
  logic               req_other_way;
  logic               req_bad_row;
  logic               clear_bad;
  logic               copy_bad;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic               chk_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  assign reset_active = !rst_n || !chk_reset_seen;

  // cycles since the cursor last moved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_advance_q <= '0;
    end else if (row_advance) begin
      since_advance_q <= '0;
    end else if (since_advance_q != SINCE_W'(LOOKUP_LATENCY + 1)) begin
      since_advance_q <= since_advance_q + 1'b1;
    end
  end

  always_comb begin
    req_any       = 1'b0;
    req_other_way = 1'b0;
    req_bad_row   = 1'b0;
    clear_bad     = 1'b0;
    copy_bad      = 1'b0;
    for (int b = 0; b < EM_BANKS; b++) begin
      if (rehash_tmem_mnt_req[b]) begin
        req_any = 1'b1;
        if (b[EM_BANK_IDX_W-1] != rehash_all_way) req_other_way = 1'b1;
        if (state_src && (rehash_tmem_mnt_row[b] != src_row)) req_bad_row = 1'b1;
        if (state_clear && (!rehash_tmem_mnt_write[b] || (rehash_tmem_mnt_row[b] != src_row))) begin
          clear_bad = 1'b1;
        end
        for (int s = 0; s < EM_SLOTS; s++) begin
          if (state_clear && rehash_tmem_mnt_wmask[b][s] &&
              (rehash_tmem_mnt_wdata[b][s].state != ST_EMPTY)) begin
            clear_bad = 1'b1;
          end
          if (state_copy && rehash_tmem_mnt_wmask[b][s] &&
              ((rehash_tmem_mnt_wdata[b][s].gen == gen_old) ||
               (rehash_tmem_mnt_wdata[b][s].state != ST_VALID))) begin
            copy_bad = 1'b1;
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // cursor moves forward one row at a time
  a_cursor_step :
  assert property (!ctrl_rehash_start && rehash_all_active && $past(
      rehash_all_active
  ) |-> (rehash_all_cursor == $past(
      rehash_all_cursor
  )) || (rehash_all_cursor == $past(
      rehash_all_cursor
  ) + 1'b1));
  a_cursor_at_advance :
  assert property (!$stable(rehash_all_cursor) |-> $past(row_advance || ctrl_rehash_start));
  a_start_at_zero :
  assert property (ctrl_rehash_start |=> rehash_all_active && (rehash_all_cursor == '0));
  a_gen_at_end :
  assert property (!$stable(
      {rehash_all_gen_a, rehash_all_gen_b}
  ) |-> $past(
      row_advance && rehash_all_active
  ) && !rehash_all_active);

  // a row works on the cursor row and its new buckets, then clears only after a drain
  a_src_row :
  assert property (state_src |-> rehash_all_cursor == src_row);
  a_copy_before_advance :
  assert property (state_copy |-> rehash_all_active && (rehash_all_cursor == src_row));
  a_copy_new_gen :
  assert property (!copy_bad);
  a_read_rows :
  assert property (!req_bad_row);
  a_own_way :
  assert property (!req_other_way);
  a_clear_after_drain :
  assert property (state_clear && req_any |-> since_advance_q >= SINCE_W'(LOOKUP_LATENCY));
  a_clear_old_row :
  assert property (!clear_bad);
  a_clear_row_passed :
  assert property (state_clear |->
      (rehash_all_active && (rehash_all_cursor == src_row + 1'b1)) ||
      (!rehash_all_active && (src_row == EM_ROW_W'(EM_ROWS - 1))));
  a_drain_quiet :
  assert property (state_drain |-> !req_any);

  // between commands only
  a_row_start_free :
  assert property (row_start |-> !ctrl_rehash_hold && !rehash_ctrl_notice);
  a_idle_quiet :
  assert property (rehash_ctrl_idle |-> !req_any);

  c_row_clear :
  cover property (state_clear && req_any);
  c_notice :
  cover property (rehash_ctrl_notice);

endmodule
