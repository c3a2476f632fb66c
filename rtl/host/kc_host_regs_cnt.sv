module kc_host_regs_cnt
  import kc_pkg::*;
#(
    parameter  int CNT_N    = 22,
    localparam int CntIdxW  = $clog2(CNT_N),
    localparam int CntHalfW = AXIL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    input kc_evt_t all_host_evt,

    input  logic                host_cnt_snapshot,
    input  logic [ CntIdxW-1:0] host_cnt_rd_idx,
    output logic [CntHalfW-1:0] cnt_host_rd_lo,
    output logic [CntHalfW-1:0] cnt_host_rd_hi
);

  localparam int CntIncW = 6;

  // counter indices
  localparam int CntLookups = 0;
  localparam int CntEmHits = 1;
  localparam int CntStashHits = 2;
  localparam int CntLpmHits = 3;
  localparam int CntAclHits = 4;
  localparam int CntEccCorrected = 5;
  localparam int CntEccUncorrectable = 6;
  localparam int CntCommands = 7;
  localparam int CntReceipts = 8;
  localparam int CntCommits = 17;
  localparam int CntAborts = 18;
  localparam int CntAged = 19;
  localparam int CntMntStalls = 20;
  localparam int CntHitDrops = 21;

  kc_evt_t                cnt_evt;
  logic                   cnt_snap;
  logic    [ CntIncW-1:0] cnt_inc    [CNT_N];
  logic    [CntHalfW-1:0] cnt_lo     [CNT_N];
  logic    [CntHalfW-1:0] cnt_hi     [CNT_N];
  logic    [   CNT_N-1:0] cnt_carry;
  logic    [CntHalfW-1:0] cnt_snap_lo[CNT_N];
  logic    [CntHalfW-1:0] cnt_snap_hi[CNT_N];

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_evt <= '0;
    end else begin
      cnt_evt <= all_host_evt;
    end
  end

  always_comb begin
    cnt_inc[CntLookups]          = CntIncW'(cnt_evt.lookup);
    cnt_inc[CntEmHits]           = CntIncW'(cnt_evt.em_hit);
    cnt_inc[CntStashHits]        = CntIncW'(cnt_evt.stash_hit);
    cnt_inc[CntLpmHits]          = CntIncW'(cnt_evt.lpm_hit);
    cnt_inc[CntAclHits]          = CntIncW'(cnt_evt.acl_hit);
    cnt_inc[CntEccCorrected]     = cnt_evt.ecc_corrected;
    cnt_inc[CntEccUncorrectable] = cnt_evt.ecc_uncorrectable;
    cnt_inc[CntCommands]         = CntIncW'(cnt_evt.command);
    for (int c = 0; c < RCODE_N; c++) begin
      cnt_inc[CntReceipts+c] = CntIncW'(cnt_evt.receipt_code[c]);
    end
    cnt_inc[CntCommits]   = CntIncW'(cnt_evt.txn_commit);
    cnt_inc[CntAborts]    = CntIncW'(cnt_evt.txn_abort);
    cnt_inc[CntAged]      = CntIncW'(cnt_evt.aged);
    cnt_inc[CntMntStalls] = CntIncW'(cnt_evt.mnt_stall);
    cnt_inc[CntHitDrops]  = CntIncW'(cnt_evt.hit_drop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_snap <= 1'b0;
    end else begin
      cnt_snap <= host_cnt_snapshot;
    end
  end

  // the high half trails the low half by one cycle through the carry flop.
  // the snapshot takes the high half's next value, which matches the low
  // half it copies in the same edge.
  for (genvar k = 0; k < CNT_N; k++) begin : g_cnt
    logic [  CntHalfW:0] lo_sum;
    logic [CntHalfW-1:0] hi_next;

    assign lo_sum  = {1'b0, cnt_lo[k]} + (CntHalfW + 1)'(cnt_inc[k]);
    assign hi_next = cnt_hi[k] + CntHalfW'(cnt_carry[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_lo[k]    <= '0;
        cnt_carry[k] <= 1'b0;
      end else begin
        cnt_carry[k] <= lo_sum[CntHalfW];
        if (cnt_inc[k] != '0) begin
          cnt_lo[k] <= lo_sum[CntHalfW-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_hi[k] <= '0;
      end else if (cnt_carry[k]) begin
        cnt_hi[k] <= hi_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_snap_lo[k] <= '0;
        cnt_snap_hi[k] <= '0;
      end else if (cnt_snap) begin
        cnt_snap_lo[k] <= cnt_lo[k];
        cnt_snap_hi[k] <= hi_next;
      end
    end
  end

  assign cnt_host_rd_lo = cnt_snap_lo[host_cnt_rd_idx];
  assign cnt_host_rd_hi = cnt_snap_hi[host_cnt_rd_idx];

endmodule
