module kc_tmem_acl_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the arm and table fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_err_inj_t                 host_tmem_err_inj,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        inj_hold,
    input logic                        inj_taken,
    input logic        [ACL_BANKS-1:0] bank_inj_taken,

    input logic          [5:0] ecc_fix_count,
    input logic          [5:0] ecc_err_count,
    input logic                ecc_fix_any,
    input logic                ecc_err_any,
    input kc_ecc_event_t       ecc_event
);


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
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // one bank takes an armed injection of this table
  a_inj_one_bank :
  assert property (@(posedge clk) disable iff (!chk_live) $onehot0(bank_inj_taken));

  a_inj_armed :
  assert property (@(posedge clk) disable iff (!chk_live)
    inj_taken |-> host_tmem_err_inj.arm && host_tmem_err_inj.table_id == TBL_ACL && !inj_hold);

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {inj_taken, ecc_fix_count, ecc_err_count, ecc_fix_any, ecc_err_any, ecc_event.valid}
  ));

  // counts cover lookups only, flags and the event every read
  a_fix_count_flag :
  assert property (@(posedge clk) disable iff (!chk_live) (ecc_fix_count != '0) |-> ecc_fix_any);

  a_err_count_flag :
  assert property (@(posedge clk) disable iff (!chk_live) (ecc_err_count != '0) |-> ecc_err_any);

  a_event_valid :
  assert property (@(posedge clk) disable iff (!chk_live)
    ecc_event.valid == (ecc_fix_any || ecc_err_any));

  a_event_uncorrectable_first :
  assert property (@(posedge clk) disable iff (!chk_live)
    ecc_event.valid |-> ecc_event.uncorrectable == ecc_err_any && ecc_event.table_id == TBL_ACL
      && ecc_event.row < 13'(ACL_ROWS)
      && ecc_event.slot < 4'(ACL_SLOTS));

  a_event_clean :
  assert property (@(posedge clk) disable iff (!chk_live) !ecc_event.valid |-> ecc_event == '0);

endmodule
