module kc_sram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  logic [WIDTH-1:0] mem         [DEPTH];
  logic [WIDTH-1:0] array_rdata;
  logic             bypass_hit;
  logic             bypass_sel;
  logic [WIDTH-1:0] bypass_data;

  // behavioural macro model, read-old on a collision
  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      array_rdata <= mem[raddr];
    end
  end

  // write-first bypass
  // the select is part of the read data and follows the macro output, so it has no reset
  assign bypass_hit = re && we && (raddr == waddr);

  always_ff @(posedge clk) begin
    if (re) begin
      bypass_sel <= bypass_hit;
    end
    if (bypass_hit) begin
      bypass_data <= wdata;
    end
  end

  assign rdata = bypass_sel ? bypass_data : array_rdata;

endmodule
