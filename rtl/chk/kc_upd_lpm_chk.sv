module kc_upd_lpm_chk
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        ctrl_lpm_start,
    input kc_cmd_hdr_t ctrl_all_hdr,
    input logic        ctrl_all_parity,
    input logic        lpm_ctrl_done,
    input kc_rcode_e   lpm_ctrl_code,
    input logic        lpm_ctrl_change,
    input logic        lpm_ctrl_log_valid,
    // only the table of a log row is checked
    // verilator lint_off UNUSEDSIGNAL
    input kc_txn_row_t lpm_ctrl_log_row,
    // verilator lint_on UNUSEDSIGNAL

    input logic        ctrl_lpm_settle_valid,
    input logic        ctrl_all_settle_abort,
    input kc_txn_row_t ctrl_all_settle_row,
    input logic        lpm_ctrl_settle_ready,
    input logic        lpm_ctrl_settle_idle,
    input logic        ctrl_all_txn_settle,
    input logic        ctrl_all_txn_abort,

    input logic             upd_l1_we,
    // verilator lint_off UNUSEDSIGNAL
    input kc_lpm_l1_entry_t upd_l1_entry,
    // verilator lint_on UNUSEDSIGNAL

    input logic                               upd_tmem_l2_mnt_req   [ L2_BANKS],
    input logic                               upd_tmem_l2_mnt_write [ L2_BANKS],
    input logic            [    L2_ROW_W-1:0] upd_tmem_l2_mnt_row   [ L2_BANKS],
    input logic            [   L2_PIVOTS-1:0] upd_tmem_l2_mnt_wmask [ L2_BANKS],
    input kc_lpm_l2_row_t                     upd_tmem_l2_mnt_wdata [ L2_BANKS],
    input logic                               tmem_upd_l2_mnt_gnt   [ L2_BANKS],
    input logic                               upd_tmem_l3_mnt_req   [L3_HALVES],
    input logic                               upd_tmem_l3_mnt_write [L3_HALVES],
    input logic            [    L3_ROW_W-1:0] upd_tmem_l3_mnt_row   [L3_HALVES],
    input logic            [    L3_SLOTS-1:0] upd_tmem_l3_mnt_wmask [L3_HALVES],
    input kc_lpm_l3_row_t                     upd_tmem_l3_mnt_wdata [L3_HALVES],
    input logic                               tmem_upd_l3_mnt_gnt   [L3_HALVES],
    input logic                               upd_tmem_vrf_mnt_req,
    input logic                               upd_tmem_vrf_mnt_write,
    input logic            [       VRF_W-1:0] upd_tmem_vrf_mnt_row,
    input logic            [VRF_FAMILIES-1:0] upd_tmem_vrf_mnt_wmask,
    input kc_lpm_vrf_row_t                    upd_tmem_vrf_mnt_wdata,
    input logic                               tmem_upd_vrf_mnt_gnt,

    input kc_upd_lpm_state_e state_q
);

  logic lpm_idle;
  logic lpm_clear;
  logic lpm_apply;
  logic lpm_esplit;
  logic esplit_seen_q;
  logic lpm_unsplit_seen_q;
  logic reset_active;
  logic [L3_HALVES-1:0] l3_cmd_write_ok;
  logic [L3_HALVES-1:0] l3_settle_write_ok;
  logic vrf_cmd_write_ok;

  assign lpm_idle = (state_q == LPM_IDLE);
  // the settle module runs while the engine is idle, and clears for a failed command in LPM_CLEAR
  assign lpm_clear = lpm_idle || (state_q == LPM_CLEAR);
  assign lpm_apply = (state_q == LPM_APPLY) || (state_q == LPM_APPLY_WAIT) ||
      (state_q == LPM_APPLY_NEXT);
  assign lpm_esplit = (state_q == LPM_ESPLIT_OLD) || (state_q == LPM_ESPLIT_OLD_WAIT) ||
      (state_q == LPM_ESPLIT_NEW) || (state_q == LPM_ESPLIT_NEW_WAIT) || (state_q == LPM_EMERGE_PARENT) ||
      (state_q == LPM_EMERGE_CHILD) || (state_q == LPM_EMERGE_WAIT) || (state_q == LPM_UNSPLIT_OLD) ||
      (state_q == LPM_UNSPLIT_NEW) || (state_q == LPM_UNSPLIT_WAIT);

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

  // written route slots carry the open transaction's tag, settled slots no pending state; a whole new
  // bucket of a split holds committed routes, because only the next version can reach it
  always_comb begin
    for (int h = 0; h < L3_HALVES; h++) begin
      l3_cmd_write_ok[h]    = 1'b1;
      l3_settle_write_ok[h] = 1'b1;
      for (int s = 0; s < L3_SLOTS; s++) begin
        if (upd_tmem_l3_mnt_wmask[h][s]) begin
          if (!((upd_tmem_l3_mnt_wdata[h][s].state == ST_EMPTY) ||
                ((upd_tmem_l3_mnt_wmask[h] == '1) &&
                 (upd_tmem_l3_mnt_wdata[h][s].state == ST_VALID)) ||
                (((upd_tmem_l3_mnt_wdata[h][s].state == ST_PEND_ADD) ||
                  (upd_tmem_l3_mnt_wdata[h][s].state == ST_PEND_DEL)) &&
                 (upd_tmem_l3_mnt_wdata[h][s].tag == ctrl_all_parity)))) begin
            l3_cmd_write_ok[h] = 1'b0;
          end
          if (!((upd_tmem_l3_mnt_wdata[h][s].state == ST_EMPTY) ||
                (upd_tmem_l3_mnt_wdata[h][s].state == ST_VALID))) begin
            l3_settle_write_ok[h] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    vrf_cmd_write_ok = 1'b1;
    for (int f = 0; f < VRF_FAMILIES; f++) begin
      if (upd_tmem_vrf_mnt_wmask[f] && (!upd_tmem_vrf_mnt_wdata[f].next_pending ||
                                         (upd_tmem_vrf_mnt_wdata[f].next_tag != ctrl_all_parity))) begin
        vrf_cmd_write_ok = 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // command handshake
  a_start_idle :
  assert property (ctrl_lpm_start |-> lpm_idle);
  a_done_pulse :
  assert property (lpm_ctrl_done |=> !lpm_ctrl_done && lpm_idle);
  a_change_ok :
  assert property (lpm_ctrl_done && lpm_ctrl_change |-> lpm_ctrl_code == RC_OK);
  // a command answers only after the rows it freed are cleared
  a_done_settled :
  assert property (lpm_ctrl_done |-> lpm_ctrl_settle_idle);
  a_hdr_stable :
  assert property (!lpm_idle && !$past(
      lpm_idle
  ) |-> $stable(
      ctrl_all_hdr
  ) && $stable(
      ctrl_all_parity
  ));
  a_no_overlap :
  assert property (ctrl_lpm_start |-> !ctrl_lpm_settle_valid && lpm_ctrl_settle_idle);

  // writes only after the plan accepted the command
  a_l1_write_apply :
  assert property (upd_l1_we |-> lpm_apply || (state_q == LPM_ESPLIT_OLD) ||
      (state_q == LPM_ESPLIT_NEW) || (state_q == LPM_EMERGE_PARENT) || (state_q == LPM_EMERGE_CHILD) ||
      (state_q == LPM_EVAC) || (state_q == LPM_UNSPLIT_OLD) || (state_q == LPM_UNSPLIT_NEW));
  a_l1_write_emerge_child :
  assert property ((state_q == LPM_EMERGE_CHILD) |-> upd_l1_we &&
      ((upd_l1_entry.state == ST_PEND_DEL) || (upd_l1_entry == '0)));
  a_l1_write_esplit_new :
  assert property ((state_q == LPM_ESPLIT_NEW) |-> upd_l1_we && (upd_l1_entry.state == ST_PEND_ADD));

  // an insert splits at most one entry, because both halves then have room for its pivot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esplit_seen_q      <= 1'b0;
      lpm_unsplit_seen_q <= 1'b0;
    end else if (ctrl_lpm_start) begin
      esplit_seen_q      <= 1'b0;
      lpm_unsplit_seen_q <= 1'b0;
    end else begin
      if (state_q == LPM_ESPLIT_OLD) begin
        esplit_seen_q <= 1'b1;
      end
      if (state_q == LPM_UNSPLIT_OLD) begin
        lpm_unsplit_seen_q <= 1'b1;
      end
    end
  end

  a_esplit_once :
  assert property ((state_q == LPM_ESPLIT_OLD) |-> !esplit_seen_q);

  // a split is taken back only by the insert that made it, after that insert failed, and the new entry is freed
  a_unsplit_after_split :
  assert property ((state_q == LPM_UNSPLIT_OLD) |-> esplit_seen_q && (lpm_ctrl_code != RC_OK) &&
      !lpm_ctrl_change);
  a_unsplit_new_empty :
  assert property ((state_q == LPM_UNSPLIT_OLD) |=> (state_q == LPM_UNSPLIT_NEW) && upd_l1_we &&
      (upd_l1_entry == '0));
  a_unsplit_answer :
  assert property (lpm_ctrl_done && lpm_unsplit_seen_q |-> (lpm_ctrl_code != RC_OK) && !lpm_ctrl_change);
  a_l1_write_tag :
  assert property (upd_l1_we |->
      (((upd_l1_entry.state == ST_PEND_ADD) || (upd_l1_entry.state == ST_PEND_DEL)) &&
       (upd_l1_entry.tag == ctrl_all_parity)) ||
      (upd_l1_entry.next_valid && (upd_l1_entry.next_tag == ctrl_all_parity)) ||
      ((state_q == LPM_EVAC) && !upd_l1_entry.next_valid) || (state_q == LPM_UNSPLIT_OLD) ||
      (upd_l1_entry == '0));
  a_log_apply :
  assert property (lpm_ctrl_log_valid |-> lpm_apply);
  a_log_table :
  assert property (lpm_ctrl_log_valid |->
      (lpm_ctrl_log_row.table_id == TBL_L3) || (lpm_ctrl_log_row.table_id == TBL_VRF));

  // settle intake
  a_settle_idle :
  assert property (ctrl_lpm_settle_valid && lpm_ctrl_settle_ready |-> lpm_idle);
  a_settle_hold :
  assert property (ctrl_lpm_settle_valid && !lpm_ctrl_settle_ready |=>
      ctrl_lpm_settle_valid && $stable(
      ctrl_all_settle_row
  ) && $stable(
      ctrl_all_settle_abort
  ));
  a_txn_end_idle :
  assert property (ctrl_all_txn_settle || ctrl_all_txn_abort |-> lpm_idle);
  a_txn_end_once :
  assert property (!(ctrl_all_txn_settle && ctrl_all_txn_abort));

  // maintenance ports, previous request kept in flops
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2
    logic                wait_q;
    logic                write_q;
    logic [L2_ROW_W-1:0] row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q  <= 1'b0;
        write_q <= 1'b0;
        row_q   <= '0;
      end else begin
        wait_q  <= upd_tmem_l2_mnt_req[b] && !tmem_upd_l2_mnt_gnt[b];
        write_q <= upd_tmem_l2_mnt_write[b];
        row_q   <= upd_tmem_l2_mnt_row[b];
      end
    end

    a_req_hold :
    assert property (wait_q |-> upd_tmem_l2_mnt_req[b] && (upd_tmem_l2_mnt_row[b] == row_q) &&
        (upd_tmem_l2_mnt_write[b] == write_q));
    // outside a command only the clearing of a freed row writes, and it writes the whole row empty
    a_write_apply :
    assert property (upd_tmem_l2_mnt_req[b] && upd_tmem_l2_mnt_write[b] |-> lpm_apply || lpm_esplit ||
        (state_q == LPM_EVAC) || (lpm_clear && (upd_tmem_l2_mnt_wmask[b] == '1) && (upd_tmem_l2_mnt_wdata[b] == '0)));
  end

  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3
    logic                wait_q;
    logic                write_q;
    logic [L3_ROW_W-1:0] row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q  <= 1'b0;
        write_q <= 1'b0;
        row_q   <= '0;
      end else begin
        wait_q  <= upd_tmem_l3_mnt_req[h] && !tmem_upd_l3_mnt_gnt[h];
        write_q <= upd_tmem_l3_mnt_write[h];
        row_q   <= upd_tmem_l3_mnt_row[h];
      end
    end

    a_req_hold :
    assert property (wait_q |-> upd_tmem_l3_mnt_req[h] && (upd_tmem_l3_mnt_row[h] == row_q) &&
        (upd_tmem_l3_mnt_write[h] == write_q));
    a_write_cmd :
    assert property (upd_tmem_l3_mnt_req[h] && upd_tmem_l3_mnt_write[h] && !lpm_clear |->
        (lpm_apply || (state_q == LPM_EVAC)) && l3_cmd_write_ok[h]);
    a_write_settle :
    assert property (upd_tmem_l3_mnt_req[h] && upd_tmem_l3_mnt_write[h] && lpm_clear |->
        l3_settle_write_ok[h]);
    // a failed command leaves only clearing writes, every slot empty
    a_write_clear :
    assert property (upd_tmem_l3_mnt_req[h] && (state_q == LPM_CLEAR) |->
        upd_tmem_l3_mnt_write[h] && (upd_tmem_l3_mnt_wmask[h] == '1) && (upd_tmem_l3_mnt_wdata[h] == '0));
  end

  a_vrf_req_hold :
  assert property (upd_tmem_vrf_mnt_req && !tmem_upd_vrf_mnt_gnt |=>
      upd_tmem_vrf_mnt_req && $stable(
      upd_tmem_vrf_mnt_row
  ) && $stable(
      upd_tmem_vrf_mnt_write
  ));
  a_vrf_write_cmd :
  assert property (upd_tmem_vrf_mnt_req && upd_tmem_vrf_mnt_write && !lpm_idle |->
      lpm_apply && vrf_cmd_write_ok);

  c_split :
  cover property (lpm_ctrl_done && (state_q == LPM_DONE) && (ctrl_all_hdr.opcode == OP_SET_SPLIT) &&
      (lpm_ctrl_code == RC_OK));
  c_table_full :
  cover property (lpm_ctrl_done && (lpm_ctrl_code == RC_TABLE_FULL));
  c_unsplit :
  cover property (state_q == LPM_UNSPLIT_WAIT);
  c_abort_row :
  cover property (ctrl_lpm_settle_valid && lpm_ctrl_settle_ready && ctrl_all_settle_abort);

endmodule
