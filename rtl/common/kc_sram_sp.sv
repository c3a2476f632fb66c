module kc_sram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef KC_ASAP7_MACROS

  // fakeram7 shapes
  // the footprint in um2 counts the 2 um placement halo on every side, so fewer large macros win
  // over many narrow ones of the same bit area
  localparam int ShapeN = 5;
  localparam int ShapeDepth[ShapeN] = '{64, 128, 256, 256, 2048};
  localparam int ShapeWidth[ShapeN] = '{256, 64, 32, 256, 39};
  localparam int ShapeArea[ShapeN] = '{1892, 530, 569, 3278, 4151};

  // shape indices are small, the constant functions use their low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int shape_footprint(input int shape);
    return ((DEPTH + ShapeDepth[shape] - 1) / ShapeDepth[shape])
        * ((WIDTH + ShapeWidth[shape] - 1) / ShapeWidth[shape]) * ShapeArea[shape];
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
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int TileW = Cols * MacroWidth;

  logic [MacroAddrW-1:0]            macro_addr;
  logic [     TileW-1:0]            macro_wdata;
  logic [      Rows-1:0]            row_ce;
  logic [      Rows-1:0][TileW-1:0] row_rdata;

  // pad bits of the last macro column are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     TileW-1:0]            tile_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_addr  = MacroAddrW'(addr);
  assign macro_wdata = TileW'(wdata);

  // row decode
  // the row select loads with the macro output register, on a read only, so rdata holds through
  // writes and idle cycles as in the behavioural model. Like the read data it has no reset.
  if (Rows > 1) begin : g_rows
    localparam int RowW = ADDR_W - MacroAddrW;

    logic [RowW-1:0] row_sel;
    logic [RowW-1:0] row_sel_q;

    assign row_sel = addr[ADDR_W-1:MacroAddrW];

    for (genvar r = 0; r < Rows; r++) begin : g_ce
      assign row_ce[r] = ce && (row_sel == RowW'(r));
    end

    always_ff @(posedge clk) begin
      if (ce && !we) begin
        row_sel_q <= row_sel;
      end
    end

    assign tile_rdata = row_rdata[row_sel_q];
  end else begin : g_one_row
    assign row_ce     = ce;
    assign tile_rdata = row_rdata[0];
  end

  assign rdata = tile_rdata[WIDTH-1:0];

  // macro array
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (Shape == 0) begin : g_macro
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Shape == 1) begin : g_macro
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (row_ce[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Shape == 2) begin : g_macro
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_ce[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else if (Shape == 3) begin : g_macro
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_macro
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_ce[r]),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // behavioural macro model
  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`endif

endmodule
