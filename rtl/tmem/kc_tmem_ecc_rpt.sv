module kc_tmem_ecc_rpt
  import kc_pkg::*;
#(
    parameter  int BANK_SRC_N  = 2,
    parameter  int WRAP_SRC_N  = 0,
    parameter  int SRC_COUNT_W = 3,
    parameter  int COUNT_W     = 6,
    localparam int SRC_N       = BANK_SRC_N + WRAP_SRC_N
) (
    input logic clk,
    input logic rst_n,

    input logic          [SRC_COUNT_W-1:0] src_fix_count[SRC_N],
    input logic          [SRC_COUNT_W-1:0] src_err_count[SRC_N],
    input kc_ecc_event_t                   src_event    [SRC_N],
    input logic                            wrap_fix_any,
    input logic                            wrap_err_any,

    output logic          [COUNT_W-1:0] rpt_fix_count,
    output logic          [COUNT_W-1:0] rpt_err_count,
    output logic                        rpt_fix_any,
    output logic                        rpt_err_any,
    output kc_ecc_event_t               rpt_event
);

  localparam int SumW = SRC_COUNT_W + $clog2(SRC_N);
  localparam logic [COUNT_W-1:0] CountMax = '1;

  logic          [SumW-1:0] fix_sum;
  logic          [SumW-1:0] err_sum;
  logic                     fix_any;
  logic                     err_any;
  kc_ecc_event_t            pick;

  // counts see lookup reads only, the any flags see every read
  // bank sources alternate lookup and maintenance, wrapper sources count lookups only
  always_comb begin
    fix_sum = '0;
    err_sum = '0;
    fix_any = wrap_fix_any;
    err_any = wrap_err_any;
    for (int src = 0; src < SRC_N; src++) begin
      if ((src % 2 == 0) || (src >= BANK_SRC_N)) begin
        fix_sum = fix_sum + SumW'(src_fix_count[src]);
        err_sum = err_sum + SumW'(src_err_count[src]);
      end
      fix_any = fix_any || (src_fix_count[src] != '0);
      err_any = err_any || (src_err_count[src] != '0);
    end
  end

  // logged event, uncorrectable first, then the lowest source
  always_comb begin
    pick = '0;
    for (int src = SRC_N - 1; src >= 0; src--) begin
      if (src_event[src].valid && !src_event[src].uncorrectable) begin
        pick = src_event[src];
      end
    end
    for (int src = SRC_N - 1; src >= 0; src--) begin
      if (src_event[src].uncorrectable) begin
        pick = src_event[src];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_fix_count <= '0;
      rpt_err_count <= '0;
      rpt_fix_any   <= 1'b0;
      rpt_err_any   <= 1'b0;
      rpt_event     <= '0;
    end else begin
      rpt_fix_count <= (fix_sum > SumW'(CountMax)) ? CountMax : COUNT_W'(fix_sum);
      rpt_err_count <= (err_sum > SumW'(CountMax)) ? CountMax : COUNT_W'(err_sum);
      rpt_fix_any   <= fix_any;
      rpt_err_any   <= err_any;
      rpt_event     <= pick;
    end
  end

endmodule
