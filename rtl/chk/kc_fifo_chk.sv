module kc_fifo_chk #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,

    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,

    input logic [COUNT_W-1:0] space,
    input logic [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] CountFull = COUNT_W'(DEPTH);

  logic                          push;
  logic                          pop;
  logic [COUNT_W-1:0]            chk_level;
  logic [  DEPTH-1:0][WIDTH-1:0] chk_queue;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                          chk_reset_seen = 1'b0;
  logic                          chk_live = 1'b0;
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

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // reference queue, head in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_level <= '0;
    end else begin
      chk_level <= chk_level + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && (COUNT_W'(i) == chk_level - COUNT_W'(pop))) begin
        chk_queue[i] <= in_data;
      end else if (pop && (i + 1 < DEPTH)) begin
        chk_queue[i] <= chk_queue[(i+1)%DEPTH];
      end
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {in_ready, out_valid, count, space}
  ));

  // fill level
  a_count_range :
  assert property (@(posedge clk) disable iff (!chk_live) count <= CountFull);

  a_space_count :
  assert property (@(posedge clk) disable iff (!chk_live) space == CountFull - count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!chk_live) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // no overflow or underflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!chk_live) push |-> count < CountFull);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!chk_live) pop |-> count != '0);

  a_out_valid_count :
  assert property (@(posedge clk) disable iff (!chk_live) out_valid == (count != '0));

  a_in_ready_count :
  assert property (@(posedge clk) disable iff (!chk_live) in_ready == (count != CountFull));

  // order, nothing lost or duplicated
  a_level :
  assert property (@(posedge clk) disable iff (!chk_live) count == chk_level);

  a_order :
  assert property (@(posedge clk) disable iff (!chk_live) out_valid |-> out_data == chk_queue[0]);

  // valid held until ready on both sides
  a_out_held :
  assert property (@(posedge clk) disable iff (!chk_live)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_in_held :
  assert property (@(posedge clk) disable iff (!chk_live)
    in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

endmodule
