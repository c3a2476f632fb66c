module kc_fifo_fv #(
    parameter  int WIDTH   = 4,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  localparam logic [COUNT_W-1:0] CountFull = COUNT_W'(DEPTH);

  logic                          in_ready;
  logic                          out_valid;
  logic [  WIDTH-1:0]            out_data;
  logic [COUNT_W-1:0]            space;
  logic [COUNT_W-1:0]            count;

  logic                          fv_first = 1'b1;
  logic                          fv_live;
  logic                          fv_full;
  logic [  COUNT_W:0]            fv_popped;
  logic                          fv_push;
  logic                          fv_pop;
  logic [COUNT_W-1:0]            fv_count;
  logic [  DEPTH-1:0][WIDTH-1:0] fv_queue;
  logic                          fv_held;
  logic [  WIDTH-1:0]            fv_held_data;

  kc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .space    (space),
      .count    (count)
  );

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !fv_first);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_live <= 1'b0;
      fv_full <= 1'b0;
    end else begin
      fv_live <= 1'b1;
      fv_full <= fv_live;
    end
  end

  // reference queue, head in entry 0
  assign fv_push = in_valid && in_ready;
  assign fv_pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_count <= '0;
    end else begin
      fv_count <= fv_count + COUNT_W'(fv_push) - COUNT_W'(fv_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (fv_push && (COUNT_W'(i) == fv_count - COUNT_W'(fv_pop))) begin
        fv_queue[i] <= in_data;
      end else if (fv_pop && (i + 1 < DEPTH)) begin
        fv_queue[i] <= fv_queue[(i+1)%DEPTH];
      end
    end
  end

  // output beat refused in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_held <= 1'b0;
    end else begin
      fv_held <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    fv_held_data <= out_data;
  end

  // beats out since reset, saturating past one lap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_popped <= '0;
    end else if (fv_pop && fv_popped <= (COUNT_W + 1)'(DEPTH)) begin
      fv_popped <= fv_popped + 1'b1;
    end
  end

  // fill level
  a_count_range :
  assert property (@(posedge clk) !fv_live || count <= CountFull);

  a_space_count :
  assert property (@(posedge clk) !fv_live || space == CountFull - count);

  a_count_step :
  assert property (@(posedge clk) !fv_full || count == $past(
      count
  ) + COUNT_W'($past(
      fv_push
  )) - COUNT_W'($past(
      fv_pop
  )));

  // no overflow or underflow
  a_no_overflow :
  assert property (@(posedge clk) !fv_live || !fv_push || count < CountFull);

  a_no_underflow :
  assert property (@(posedge clk) !fv_live || !fv_pop || count != '0);

  a_out_valid_count :
  assert property (@(posedge clk) !fv_live || out_valid == (count != '0));

  a_in_ready_count :
  assert property (@(posedge clk) !fv_live || in_ready == (count != CountFull));

  // order, nothing lost or duplicated
  a_level :
  assert property (@(posedge clk) !fv_live || count == fv_count);

  a_order :
  assert property (@(posedge clk) !fv_live || !out_valid || out_data == fv_queue[0]);

  a_out_held :
  assert property (@(posedge clk) !fv_live || !fv_held || (out_valid && out_data == fv_held_data));

  // reachability
  c_full_pass :
  cover property (@(posedge clk) fv_live && count == CountFull && in_valid && out_ready);

  c_lap_full :
  cover property (@(posedge clk) fv_live && fv_popped > (COUNT_W + 1)'(DEPTH) && count == CountFull);

endmodule
