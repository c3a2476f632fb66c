module kc_upd_em_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          ctrl_em_start,
    input logic                          ctrl_em_wide,
    input logic      [EM_KEY_WIDE_W-1:0] ctrl_em_key,
    input logic                          ctrl_em_parity,
    input logic                          ctrl_em_apply,
    input logic                          ctrl_em_cancel,
    input logic                          em_ctrl_plan_valid,
    input kc_rcode_e                     em_ctrl_plan_code,
    input logic                          em_ctrl_plan_change,
    input logic                          em_ctrl_apply_done,

    input logic                     ctrl_em_settle_valid,
    input logic [EM_BANK_IDX_W-1:0] ctrl_em_settle_bank,
    input logic [     EM_ROW_W-1:0] ctrl_em_settle_row,
    input logic                     em_ctrl_settle_ready,

    input logic                      upd_tmem_em_mnt_req   [EM_BANKS],
    input logic                      upd_tmem_em_mnt_write [EM_BANKS],
    input logic       [EM_ROW_W-1:0] upd_tmem_em_mnt_row   [EM_BANKS],
    input logic       [EM_SLOTS-1:0] upd_tmem_em_mnt_wmask [EM_BANKS],
    input kc_em_row_t                upd_tmem_em_mnt_wdata [EM_BANKS],
    input logic                      tmem_upd_em_mnt_gnt   [EM_BANKS],
    input logic                      tmem_upd_em_mnt_rvalid[EM_BANKS],
    input logic                      tmem_upd_em_mnt_wdone [EM_BANKS],

    input logic                              upd_stash_we,
    input logic            [STASH_IDX_W-1:0] upd_stash_idx,
    input kc_stash_entry_t                   upd_stash_entry,
    input kc_stash_entry_t                   stash_upd_entries   [STASH_N],
    input logic                              upd_hitmem_clr_valid,
    input kc_em_hit_loc_t                    upd_hitmem_clr_loc,
    input logic                              upd_hitmem_clr_wide,

    input logic                     em_idle,
    input logic                     em_apply,
    input logic                     em_chain,
    input logic [EM_BANK_IDX_W-1:0] lane_bank_q   [EM_CAND],
    input logic [     EM_ROW_W-1:0] lane_row_q    [EM_CAND],
    input logic [      EM_CAND-1:0] lane_rd_pend_q,
    input logic [      EM_CAND-1:0] lane_rd_wait_q,
    input logic [      EM_CAND-1:0] lane_wr_pend_q,
    input logic [      EM_CAND-1:0] lane_wr_wait_q
);

  localparam int STASH_OVERFLOW_N = STASH_N - STASH_MOVE_RESERVE;

  logic            [ EM_CAND-1:0] lane_active;
  logic            [EM_BANKS-1:0] bank_rd_wait;
  logic            [EM_BANKS-1:0] bank_wr_wait;
  logic            [EM_BANKS-1:0] bank_cmd_write_ok;
  logic            [EM_BANKS-1:0] bank_settle_write_ok;
  logic            [EM_BANKS-1:0] bank_chain_write_ok;
  logic                           copies_empty;
  logic                           lanes_distinct;
  logic                           clr_in_lane;
  // only the fields a delete must keep are compared
  // verilator lint_off UNUSEDSIGNAL
  kc_stash_entry_t                stash_old;
  // verilator lint_on UNUSEDSIGNAL
  logic                           reset_active;

  assign lane_active = lane_rd_pend_q | lane_rd_wait_q | lane_wr_pend_q | lane_wr_wait_q;

  always_comb begin
    lanes_distinct = 1'b1;
    bank_rd_wait   = '0;
    bank_wr_wait   = '0;
    for (int l = 0; l < EM_CAND; l++) begin
      for (int m = l + 1; m < EM_CAND; m++) begin
        if (lane_active[l] && lane_active[m] && (lane_bank_q[l] == lane_bank_q[m])) begin
          lanes_distinct = 1'b0;
        end
      end
      bank_rd_wait[lane_bank_q[l]] = bank_rd_wait[lane_bank_q[l]] || lane_rd_wait_q[l];
      bank_wr_wait[lane_bank_q[l]] = bank_wr_wait[lane_bank_q[l]] || lane_wr_wait_q[l];
    end
  end

  // written slots carry the new pending tag in a command, and a settled state in a settle
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      bank_cmd_write_ok[b]    = 1'b1;
      bank_settle_write_ok[b] = 1'b1;
      bank_chain_write_ok[b]  = 1'b1;
      for (int s = 0; s < EM_SLOTS; s++) begin
        if (upd_tmem_em_mnt_wmask[b][s]) begin
          // a compaction carries one valid entry along with the new copy, and a delete of the
          // transaction's own pending-add empties its slot
          if (!(((upd_tmem_em_mnt_wdata[b][s].state inside {ST_PEND_ADD, ST_PEND_DEL}) &&
                 (upd_tmem_em_mnt_wdata[b][s].tag == !ctrl_em_parity)) ||
                (upd_tmem_em_mnt_wdata[b][s].state inside {ST_VALID, ST_EMPTY}))) begin
            bank_cmd_write_ok[b] = 1'b0;
          end
          if (!((upd_tmem_em_mnt_wdata[b][s].state inside {ST_VALID, ST_EMPTY}) ||
                ((upd_tmem_em_mnt_wdata[b][s].state == ST_PEND_ADD) &&
                 (upd_tmem_em_mnt_wdata[b][s].tag == !ctrl_em_parity)))) begin
            bank_chain_write_ok[b] = 1'b0;
          end
          if (!(upd_tmem_em_mnt_wdata[b][s].state inside {ST_VALID, ST_EMPTY})) begin
            bank_settle_write_ok[b] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    clr_in_lane = 1'b0;
    for (int l = 0; l < EM_CAND; l++) begin
      if ((lane_bank_q[l] == upd_hitmem_clr_loc.bank) && (lane_row_q[l] == upd_hitmem_clr_loc.row)) begin
        clr_in_lane = 1'b1;
      end
    end
  end

  assign stash_old = stash_upd_entries[upd_stash_idx];

  always_comb begin
    copies_empty = 1'b1;
    for (int i = STASH_OVERFLOW_N; i < STASH_N; i++) begin
      if (stash_upd_entries[i].state != ST_EMPTY) copies_empty = 1'b0;
    end
  end

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  assign reset_active = !rst_n || !chk_reset_seen;

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // maintenance port handshake per bank
  for (genvar b = 0; b < EM_BANKS; b++) begin : g_bank
    logic                      req;
    logic                      write;
    logic                      gnt;
    logic       [EM_ROW_W-1:0] row;
    logic       [EM_SLOTS-1:0] wmask;
    kc_em_row_t                wdata;
    logic                      wait_q;
    logic                      write_q;
    logic       [EM_ROW_W-1:0] row_q;
    logic       [EM_SLOTS-1:0] wmask_q;
    kc_em_row_t                wdata_q;

    assign req   = upd_tmem_em_mnt_req[b];
    assign write = upd_tmem_em_mnt_write[b];
    assign gnt   = tmem_upd_em_mnt_gnt[b];
    assign row   = upd_tmem_em_mnt_row[b];
    assign wmask = upd_tmem_em_mnt_wmask[b];
    assign wdata = upd_tmem_em_mnt_wdata[b];

    // previous request kept in flops, because $stable on the wide row is not reliable here
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 1'b0;
      end else begin
        wait_q <= req && !gnt;
      end
    end

    always_ff @(posedge clk) begin
      write_q <= write;
      row_q   <= row;
      wmask_q <= wmask;
      wdata_q <= wdata;
    end

    a_req_hold :
    assert property (wait_q |-> req && (write == write_q) && (row == row_q));
    a_wdata_hold :
    assert property (wait_q && write_q |-> (wmask == wmask_q) && (wdata == wdata_q));
    a_write_mask :
    assert property (req && write |-> wmask != '0);
    a_write_cmd_state :
    assert property (req && write && em_apply |-> bank_cmd_write_ok[b]);
    a_write_settle_state :
    assert property (req && write && !em_apply && !em_chain |-> bank_settle_write_ok[b]);
    a_write_chain_state :
    assert property (req && write && em_chain |-> bank_chain_write_ok[b]);
    a_no_read_in_apply :
    assert property (req && em_apply |-> write);
    a_rvalid_expected :
    assert property (tmem_upd_em_mnt_rvalid[b] |-> bank_rd_wait[b]);
    a_wdone_expected :
    assert property (tmem_upd_em_mnt_wdone[b] |-> bank_wr_wait[b]);
  end

  // one lane per bank, so two reads of a row never pass its write
  a_lanes_distinct :
  assert property (lanes_distinct);

  // command sequence
  a_start_idle :
  assert property (ctrl_em_start |-> em_idle);
  a_plan_answered :
  assert property (em_ctrl_plan_valid |-> ctrl_em_apply != ctrl_em_cancel);
  a_apply_planned :
  assert property ((ctrl_em_apply || ctrl_em_cancel) |-> em_ctrl_plan_valid);
  a_apply_ok :
  assert property (ctrl_em_apply |-> (em_ctrl_plan_code == RC_OK) && em_ctrl_plan_change);
  a_fail_no_change :
  assert property (em_ctrl_plan_valid && (em_ctrl_plan_code != RC_OK) |-> !em_ctrl_plan_change);
  a_done_in_apply :
  assert property (em_ctrl_apply_done |-> em_apply);
  a_key_stable :
  assert property (!em_idle && $past(
      !em_idle
  ) |-> $stable(
      ctrl_em_key
  ) && $stable(
      ctrl_em_wide
  ) && $stable(
      ctrl_em_parity
  ));

  // settle intake
  a_settle_idle :
  assert property (ctrl_em_settle_valid && em_ctrl_settle_ready |-> em_idle);
  a_settle_hold :
  assert property (ctrl_em_settle_valid && !em_ctrl_settle_ready |=>
      ctrl_em_settle_valid && $stable(
      ctrl_em_settle_bank
  ) && $stable(
      ctrl_em_settle_row
  ));

  // stash and hit memory writes
  a_stash_in_apply :
  assert property (upd_stash_we |-> em_apply || em_chain);
  a_stash_pending :
  assert property (upd_stash_we && em_apply |->
      (((upd_stash_entry.state inside {ST_PEND_ADD, ST_PEND_DEL}) &&
        (upd_stash_entry.tag == !ctrl_em_parity)) || (upd_stash_entry.state == ST_EMPTY)) &&
      !upd_stash_entry.move_copy);
  a_stash_empty_own :
  assert property (upd_stash_we && em_apply && (upd_stash_entry.state == ST_EMPTY) |->
      (stash_old.state == ST_PEND_ADD) && (stash_old.tag == !ctrl_em_parity));
  a_stash_overflow_only :
  assert property (upd_stash_we && (upd_stash_entry.state == ST_PEND_ADD) |->
      upd_stash_idx < STASH_IDX_W'(STASH_OVERFLOW_N));
  a_stash_del_keeps :
  assert property (upd_stash_we && (upd_stash_entry.state == ST_PEND_DEL) |->
      (stash_old.state == ST_VALID) && (upd_stash_entry.wide == stash_old.wide) &&
      (upd_stash_entry.is_static == stash_old.is_static) &&
      (upd_stash_entry.result == stash_old.result) && (upd_stash_entry.key == stash_old.key));
  a_stash_add_free :
  assert property (upd_stash_we && (upd_stash_entry.state == ST_PEND_ADD) |->
      (stash_old.state == ST_EMPTY) ||
      ((stash_old.state == ST_PEND_ADD) && (stash_old.tag == !ctrl_em_parity) &&
       (stash_old.wide == upd_stash_entry.wide) && (stash_old.key == upd_stash_entry.key)));
  // chain stash writes are move copies in the reserve, or their release
  a_stash_copy :
  assert property (upd_stash_we && em_chain |->
      (upd_stash_idx >= STASH_IDX_W'(STASH_OVERFLOW_N)) &&
      (((upd_stash_entry.state == ST_VALID) && upd_stash_entry.move_copy) ||
       (upd_stash_entry.state == ST_EMPTY)));
  a_copy_into_free :
  assert property (upd_stash_we && em_chain && (upd_stash_entry.state == ST_VALID) |->
      stash_old.state == ST_EMPTY);
  a_copies_freed :
  assert property (em_ctrl_plan_valid || em_idle |-> copies_empty);
  a_clr_in_apply :
  assert property (upd_hitmem_clr_valid |-> em_apply && upd_hitmem_clr_loc.valid);
  a_clr_bucket :
  assert property (upd_hitmem_clr_valid && !upd_hitmem_clr_loc.stash |->
      clr_in_lane && (!upd_hitmem_clr_wide || !upd_hitmem_clr_loc.slot[0]));
  a_clr_stash :
  assert property (upd_hitmem_clr_valid && upd_hitmem_clr_loc.stash |->
      upd_hitmem_clr_loc.stash_idx < STASH_IDX_W'(STASH_OVERFLOW_N));

  c_stash_add :
  cover property (upd_stash_we && (upd_stash_entry.state == ST_PEND_ADD));
  c_stash_del :
  cover property (upd_stash_we && (upd_stash_entry.state == ST_PEND_DEL));
  c_stash_rewrite :
  cover property (upd_stash_we && em_apply && (upd_stash_entry.state == ST_PEND_ADD) &&
                  (stash_old.state == ST_PEND_ADD));
  c_stash_empty_own :
  cover property (upd_stash_we && em_apply && (upd_stash_entry.state == ST_EMPTY));
  c_chain :
  cover property (em_chain && upd_stash_we && (upd_stash_entry.state == ST_VALID));
  c_chain_to_plan :
  cover property (em_chain ##1 em_ctrl_plan_valid && (em_ctrl_plan_code == RC_CHAIN_TOO_LONG));
  c_settle_wait_bank :
  cover property (ctrl_em_settle_valid && !em_ctrl_settle_ready);

endmodule
