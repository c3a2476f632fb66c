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

  logic [WIDTH-1:0] array_rdata;
  logic             bypass_hit;
  logic             bypass_sel;
  logic [WIDTH-1:0] bypass_data;

`ifdef KC_ASAP7_MACROS

  // fakeregfile shapes
  // the footprint in um2 counts the 2 um placement halo on every side
  localparam int ShapeN = 3;
  localparam int ShapeDepth[ShapeN] = '{32, 64, 128};
  localparam int ShapeWidth[ShapeN] = '{46, 64, 64};
  localparam int ShapeArea[ShapeN] = '{210, 396, 465};

  // shape indices are small, the constant functions use their low bits only
  /* verilator lint_off UNUSEDSIGNAL */

  // words packed side by side in one macro row, written through the bit mask
  function automatic int shape_lanes(input int shape);
    int lanes;
    lanes = 1;
    while ((2 * lanes * WIDTH <= ShapeWidth[shape]) && (2 * lanes < (1 << ADDR_W))) begin
      lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  function automatic int shape_rows(input int shape);
    int lines;
    lines = (DEPTH + shape_lanes(shape) - 1) / shape_lanes(shape);
    return (lines + ShapeDepth[shape] - 1) / ShapeDepth[shape];
  endfunction

  function automatic int shape_cols(input int shape);
    return (shape_lanes(shape) * WIDTH + ShapeWidth[shape] - 1) / ShapeWidth[shape];
  endfunction

  function automatic int shape_footprint(input int shape);
    return shape_rows(shape) * shape_cols(shape) * ShapeArea[shape];
  endfunction

  function automatic int pick_shape();
    int best;
    best = 0;
    for (int s = 1; s < ShapeN; s++) begin
      if (shape_footprint(s) < shape_footprint(best)) begin
        best = s;
      end
    end
    return best;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int Shape = pick_shape();
  localparam int MacroDepth = ShapeDepth[Shape];
  localparam int MacroWidth = ShapeWidth[Shape];
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int Lanes = shape_lanes(Shape);
  localparam int LaneW = $clog2(Lanes);
  localparam int Rows = shape_rows(Shape);
  localparam int Cols = shape_cols(Shape);
  localparam int LineW = Lanes * WIDTH;
  localparam int TileW = Cols * MacroWidth;
  localparam int LineAddrW = ADDR_W - LaneW;

  logic [ LineAddrW-1:0]            read_line;
  logic [ LineAddrW-1:0]            write_line;
  logic [MacroAddrW-1:0]            macro_raddr;
  logic [MacroAddrW-1:0]            macro_waddr;
  logic [     TileW-1:0]            macro_wdata;
  logic [     TileW-1:0]            macro_wmask;
  logic [     LineW-1:0]            line_wmask;
  logic [      Rows-1:0]            row_re;
  logic [      Rows-1:0]            row_we;
  logic [      Rows-1:0][TileW-1:0] row_wmask;
  logic [      Rows-1:0][TileW-1:0] row_rdata;

  // pad bits of the last macro column are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     TileW-1:0]            tile_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // lane decode
  // the lane and row selects load with the macro output register, on a read only, so array_rdata
  // holds while re is low. Like the read data they have no reset.
  if (Lanes > 1) begin : g_lanes
    logic [LaneW-1:0] read_lane_q;

    assign read_line  = raddr[ADDR_W-1:LaneW];
    assign write_line = waddr[ADDR_W-1:LaneW];

    for (genvar l = 0; l < Lanes; l++) begin : g_mask
      assign line_wmask[l*WIDTH+:WIDTH] = {WIDTH{waddr[LaneW-1:0] == LaneW'(l)}};
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_lane_q <= raddr[LaneW-1:0];
      end
    end

    assign array_rdata = tile_rdata[read_lane_q*WIDTH+:WIDTH];
  end else begin : g_one_lane
    assign read_line   = raddr;
    assign write_line  = waddr;
    assign line_wmask  = '1;
    assign array_rdata = tile_rdata[WIDTH-1:0];
  end

  assign macro_raddr = MacroAddrW'(read_line);
  assign macro_waddr = MacroAddrW'(write_line);
  assign macro_wdata = TileW'({Lanes{wdata}});
  assign macro_wmask = TileW'(line_wmask);

  // row decode
  if (Rows > 1) begin : g_rows
    localparam int RowW = LineAddrW - MacroAddrW;

    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row_q;

    assign read_row  = read_line[LineAddrW-1:MacroAddrW];
    assign write_row = write_line[LineAddrW-1:MacroAddrW];

    for (genvar r = 0; r < Rows; r++) begin : g_enable
      assign row_re[r] = re && (read_row == RowW'(r));
      assign row_we[r] = we && (write_row == RowW'(r));
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign tile_rdata = row_rdata[read_row_q];
  end else begin : g_one_row
    assign row_re     = re;
    assign row_we     = we;
    assign tile_rdata = row_rdata[0];
  end

  // row write masks
  // with several lanes and rows, every row gates its own copy of the lane mask with its write
  // enable, so that no lane decode drives the mask pins of every row. A mask of all ones stays a
  // constant.
  for (genvar r = 0; r < Rows; r++) begin : g_row_mask
    if (Lanes > 1 && Rows > 1) begin : g_gated
      assign row_wmask[r] = macro_wmask & {TileW{row_we[r]}};
    end else begin : g_shared
      assign row_wmask[r] = macro_wmask;
    end
  end

  // macro array
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (Shape == 0) begin : g_macro
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (row_wmask[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Shape == 1) begin : g_macro
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (row_wmask[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (row_wmask[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // behavioural macro model, read-old on a collision
  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      array_rdata <= mem[raddr];
    end
  end

`endif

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
