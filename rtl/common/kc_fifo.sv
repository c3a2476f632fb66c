module kc_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [COUNT_W-1:0] space,
    output logic [COUNT_W-1:0] count
);

  localparam int PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrW-1:0] PtrLast = PtrW'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] CountFull = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] store    [DEPTH];
  logic [   PtrW-1:0] wr_ptr_q;
  logic [   PtrW-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign in_ready = (count_q != CountFull);
  assign out_valid = (count_q != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // pointers and fill level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= (rd_ptr_q == PtrLast) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      store[wr_ptr_q] <= in_data;
    end
  end

  assign out_data = store[rd_ptr_q];
  assign count = count_q;
  assign space = CountFull - count_q;

endmodule
