module kc_upd_scan_chk
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W,
    localparam int ScanPosW = HitAddrW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] host_scan_limit,

    input logic host_scan_peek_valid,
    input logic scan_host_peek_done,

    input logic [ScanPosW-1:0] scan_host_cursor,

    input logic           ctrl_scan_idle,
    input logic           scan_ctrl_aged_valid,
    input kc_em_hit_loc_t scan_ctrl_aged_loc,
    input logic           ctrl_scan_aged_ready,

    input logic                scan_hitmem_req,
    input logic                scan_hitmem_stash,
    input logic                scan_hitmem_age,
    input logic [HitAddrW-1:0] scan_hitmem_addr,
    input logic                hitmem_scan_gnt,
    input logic                hitmem_scan_rvalid,
    input logic [ HitRowW-1:0] hitmem_scan_rdata
);

  localparam int RowSteps = EM_BANKS * EM_ROWS;
  localparam int StepsPerPass = RowSteps + STASH_N;


  // the read in flight
  logic                chk_busy;
  logic                chk_busy_age;
  logic                chk_fresh;
  logic                chk_step_stash;
  logic [HitAddrW-1:0] chk_step_addr;

  // the last aging read whose candidates may be offered
  logic [ HitRowW-1:0] chk_step_bits;
  logic [EM_SLOTS-1:0] chk_offered;
  logic                chk_offer_ok;
  logic                chk_offer_aged;
  logic [ScanPosW-1:0] chk_cursor;
  logic                chk_cursor_stash;
  logic [HitAddrW-1:0] chk_cursor_addr;
  logic [         1:0] chk_offer_age;
  logic [         1:0] chk_step_limit;
  logic                chk_take;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                chk_reset_seen = 1'b0;
  logic                chk_live = 1'b0;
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

  // read tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_busy       <= 1'b0;
      chk_busy_age   <= 1'b0;
      chk_fresh      <= 1'b0;
      chk_step_stash <= 1'b0;
      chk_step_addr  <= '0;
    end else if (hitmem_scan_gnt) begin
      chk_busy       <= 1'b1;
      chk_busy_age   <= scan_hitmem_age;
      chk_fresh      <= ctrl_scan_idle;
      chk_step_stash <= scan_hitmem_stash;
      chk_step_addr  <= scan_hitmem_addr;
    end else begin
      if (hitmem_scan_rvalid) begin
        chk_busy <= 1'b0;
      end
      if (!ctrl_scan_idle) begin
        chk_fresh <= 1'b0;
      end
    end
  end

  // reference cursor, one step per aging read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cursor <= '0;
    end else if (hitmem_scan_rvalid && chk_busy_age) begin
      chk_cursor <= (chk_cursor == ScanPosW'(StepsPerPass - 1)) ? '0 : chk_cursor + 1'b1;
    end
  end

  assign chk_cursor_stash = chk_cursor >= ScanPosW'(RowSteps);
  assign chk_cursor_addr = chk_cursor_stash ? HitAddrW'(chk_cursor[STASH_IDX_W-1:0]) :
      chk_cursor[HitAddrW-1:0];

  // offer bookkeeping
  assign chk_take = scan_ctrl_aged_valid && ctrl_scan_aged_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_step_bits  <= '0;
      chk_step_limit <= '0;
      chk_offered    <= '0;
      chk_offer_ok   <= 1'b0;
      chk_offer_aged <= 1'b0;
    end else if (hitmem_scan_rvalid && chk_busy_age) begin
      chk_step_bits  <= hitmem_scan_rdata;
      chk_step_limit <= host_scan_limit;
      chk_offered    <= '0;
      chk_offer_ok   <= chk_fresh && ctrl_scan_idle;
      chk_offer_aged <= 1'b1;
    end else if (chk_take) begin
      chk_offered[scan_ctrl_aged_loc.slot] <= 1'b1;
    end
  end

  assign chk_offer_age = chk_step_bits[scan_ctrl_aged_loc.slot*HitBitsW+1+:2];

  // settings and knowns
  a_limit_range :
  assert property (@(posedge clk) disable iff (!chk_live) host_scan_limit != 2'd0);

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        scan_hitmem_req,
        scan_ctrl_aged_valid,
        scan_host_peek_done,
        ctrl_scan_idle,
        ctrl_scan_aged_ready
      }
  ));

  // hit memory port
  a_one_read :
  assert property (@(posedge clk) disable iff (!chk_live) chk_busy |-> !scan_hitmem_req);

  a_rvalid_expected :
  assert property (@(posedge clk) disable iff (!chk_live) hitmem_scan_rvalid |-> chk_busy);

  a_read_latency :
  assert property (@(posedge clk) disable iff (!chk_live) hitmem_scan_gnt |-> ##2 hitmem_scan_rvalid);

  a_age_only_idle :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_hitmem_req && scan_hitmem_age |-> ctrl_scan_idle);

  a_step_order :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_hitmem_req && scan_hitmem_age |->
      scan_hitmem_stash == chk_cursor_stash && scan_hitmem_addr == chk_cursor_addr
      && scan_host_cursor == chk_cursor);

  // offers
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_ctrl_aged_valid && !ctrl_scan_aged_ready && ctrl_scan_idle |=>
      scan_ctrl_aged_valid && $stable(
      scan_ctrl_aged_loc
  ));

  a_offer_from_fresh_step :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_ctrl_aged_valid |-> chk_offer_ok && chk_offer_aged && !chk_busy);

  a_offer_location :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_ctrl_aged_valid |->
      scan_ctrl_aged_loc.valid && scan_ctrl_aged_loc.stash == chk_step_stash
      && (chk_step_stash ? scan_ctrl_aged_loc.stash_idx == chk_step_addr[STASH_IDX_W-1:0]
                           && scan_ctrl_aged_loc.slot == '0
                         : {scan_ctrl_aged_loc.bank, scan_ctrl_aged_loc.row} == chk_step_addr));

  a_offer_aged :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_ctrl_aged_valid |-> chk_offer_age >= chk_step_limit);

  a_offer_once :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_ctrl_aged_valid |-> !chk_offered[scan_ctrl_aged_loc.slot]);

  // controller side of the handshake
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!chk_live) ctrl_scan_aged_ready |-> ctrl_scan_idle);

  a_busy_only_by_taking :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_ctrl_aged_valid && ctrl_scan_idle && !ctrl_scan_aged_ready |=> ctrl_scan_idle);

  // window reads
  a_peek_done_after_read :
  assert property (@(posedge clk) disable iff (!chk_live) scan_host_peek_done |-> $past(
      hitmem_scan_rvalid && !chk_busy_age
  ));

  c_offer_taken :
  cover property (@(posedge clk) disable iff (!chk_live) chk_take);

  c_stash_offer :
  cover property (@(posedge clk) disable iff (!chk_live) chk_take && scan_ctrl_aged_loc.stash);

  c_peek :
  cover property (@(posedge clk) disable iff (!chk_live) host_scan_peek_valid ##[1:8] scan_host_peek_done);

endmodule
