module kc_tmem_bank_chk #(
    parameter  int SLOT_W    = kc_pkg::EM_SLOT_W,
    parameter  int SLOTS     = kc_pkg::EM_SLOTS,
    parameter  int ROWS      = kc_pkg::EM_ROWS,
    parameter  int SUB_BANKS = kc_pkg::SUB_BANKS,
    localparam int CW_W      = SLOT_W + kc_pkg::secded_check_w(SLOT_W),
    localparam int ROW_W     = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic init_busy,

    input logic             lkp_valid,
    input logic [ROW_W-1:0] lkp_row,

    input logic                         mnt_req,
    input logic                         mnt_write,
    input logic [ROW_W-1:0]             mnt_row,
    input logic [SLOTS-1:0]             mnt_wmask,
    input logic [SLOTS-1:0][SLOT_W-1:0] mnt_wdata,
    input logic                         mnt_gnt,
    input logic                         mnt_rvalid,
    input logic                         mnt_wdone,
    input logic                         mnt_stall,

    input logic inj_valid,
    input logic inj_ready,
    input logic inj_taken,

    input logic                       lkp_valid_d3,
    input logic                       mnt_merge_d3,
    input logic                       wr_idle,
    input logic                       wr_go,
    input logic                       wr_fwd,
    input logic [ROW_W-1:0]           wr_row_q,
    input logic [SLOTS-1:0][CW_W-1:0] wr_cw_q
);

  localparam int SubW = (SUB_BANKS > 1) ? $clog2(SUB_BANKS) : 1;
  localparam int Latency = 3;

  logic [1:0] chk_age;
  logic       chk_full;
  logic       chk_live;
  logic [1:0] chk_writes;
  logic       chk_take_write;

  // each helper reads its own part of the rows
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_port(input logic [ROW_W-1:0] row_a, input logic [ROW_W-1:0] row_b);
    return (SUB_BANKS == 1) || (row_a[SubW-1:0] == row_b[SubW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // cycles since reset, so that $past reaches only out-of-reset inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 2'd1;
    end
  end

  assign chk_full = (chk_age == 2'(Latency));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= 1'b1;
    end
  end

  // row writes in flight
  assign chk_take_write = mnt_req && mnt_gnt && mnt_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_writes <= '0;
    end else if (chk_take_write != mnt_wdone) begin
      chk_writes <= chk_take_write ? chk_writes + 2'd1 : chk_writes - 2'd1;
    end
  end

  // control outputs known
  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {mnt_gnt, mnt_rvalid, mnt_wdone, mnt_stall, inj_ready, lkp_valid_d3}
  ));

  // init sweep owns the port
  a_no_lkp_in_init :
  assert property (@(posedge clk) disable iff (!chk_live) init_busy |-> !lkp_valid);

  a_no_gnt_in_init :
  assert property (@(posedge clk) disable iff (!chk_live) init_busy |-> !mnt_gnt && !wr_go);

  // fixed read latency on both ports
  a_lkp_latency :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> lkp_valid_d3 == $past(
      lkp_valid && !init_busy, Latency
  ));

  a_mnt_read_latency :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> mnt_rvalid == $past(
      mnt_req && mnt_gnt && !mnt_write, Latency
  ));

  a_mnt_merge_latency :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> mnt_merge_d3 == $past(
      chk_take_write, Latency
  ));

  // request held until granted
  a_req_held :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_req && !mnt_gnt |=> mnt_req);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_req && !mnt_gnt |=> $stable(
      mnt_write
  ) && $stable(
      mnt_row
  ) && $stable(
      mnt_wmask
  ) && $stable(
      mnt_wdata
  ));

  // one row write in flight, no grant until it is done
  a_one_write :
  assert property (@(posedge clk) disable iff (!chk_live) chk_writes <= 2'd1);

  a_write_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    (chk_writes != '0) && !mnt_wdone |-> !mnt_gnt && !wr_idle);

  a_wdone_open :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_wdone |-> chk_writes == 2'd1);

  a_wdone_pulse :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_wdone |=> !mnt_wdone);

  a_wdone_after_go :
  assert property (@(posedge clk) disable iff (!chk_live) wr_go |=> mnt_wdone);

  // a maintenance access meets a lookup on its sub-bank only on the same row
  a_mnt_port :
  assert property (@(posedge clk) disable iff (!chk_live)
    mnt_req && mnt_gnt && lkp_valid |-> !same_port(
      mnt_row, lkp_row
  ) || (mnt_row == lkp_row));

  a_wr_port :
  assert property (@(posedge clk) disable iff (!chk_live) wr_go && lkp_valid |-> !same_port(
      wr_row_q, lkp_row
  ) || (wr_row_q == lkp_row));

  a_fwd_row :
  assert property (@(posedge clk) disable iff (!chk_live)
    wr_fwd |-> wr_go && lkp_valid && (wr_row_q == lkp_row));

  // forwarded data is decoded two cycles after the write
  a_fwd_data_stable :
  assert property (@(posedge clk) disable iff (!chk_live) wr_fwd |=> $stable(
      wr_cw_q
  ) ##1 $stable(
      wr_cw_q
  ));

  // injection only into a merge
  a_inj_taken :
  assert property (@(posedge clk) disable iff (!chk_live) inj_taken == (inj_valid && inj_ready));

  a_inj_ready_merge :
  assert property (@(posedge clk) disable iff (!chk_live) inj_ready == mnt_merge_d3);

endmodule
