module kc_alpm_chk
  import kc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                pv_ready,
    input logic                pv_valid,
    input logic [PV_TAG_W-1:0] pv_tag,
    input logic                res_valid,
    input logic [PV_TAG_W-1:0] res_tag,
    input logic [ EPOCH_W-1:0] epoch
);

  logic                accept_q              [LOOKUP_LATENCY];
  logic [PV_TAG_W-1:0] tag_q                 [LOOKUP_LATENCY];

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                chk_reset_seen = 1'b0;
  logic                checking_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= chk_reset_seen;
    end
  end

  // accepted vectors, one per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LOOKUP_LATENCY; s++) begin
        accept_q[s] <= 1'b0;
        tag_q[s]    <= '0;
      end
    end else begin
      accept_q[0] <= pv_valid && pv_ready;
      tag_q[0]    <= pv_tag;
      for (int s = 1; s < LOOKUP_LATENCY; s++) begin
        accept_q[s] <= accept_q[s-1];
        tag_q[s]    <= tag_q[s-1];
      end
    end
  end

  // fixed latency and tag order
  a_res_latency :
  assert property (@(posedge clk) disable iff (!checking_q)
    res_valid == accept_q[LOOKUP_LATENCY-1]);

  a_res_tag :
  assert property (@(posedge clk) disable iff (!checking_q)
    res_valid |-> res_tag == tag_q[LOOKUP_LATENCY-1]);

  // the committed epoch moves by one at a time
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!checking_q) $changed(
      epoch
  ) |-> epoch == $past(
      epoch
  ) + 1'b1);

  a_ready_stays :
  assert property (@(posedge clk) disable iff (!checking_q) pv_ready |=> pv_ready);

endmodule
