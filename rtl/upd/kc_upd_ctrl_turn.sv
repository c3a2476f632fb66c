module kc_upd_ctrl_turn (
    input logic clk,
    input logic rst_n,

    input logic ctrl_turn_open,
    input logic ctrl_turn_boundary,
    input logic ctrl_turn_waiting,
    input logic ctrl_turn_other,
    input logic ctrl_turn_quiet,

    input  logic scan_ctrl_due,
    input  logic scan_ctrl_busy,
    output logic turn_ctrl_hold,
    output logic ctrl_scan_idle
);

  // a step that the bit store keeps refusing gives its turn back after this many cycles
  localparam int TurnWait = 16;
  localparam int TurnWaitW = $clog2(TurnWait + 1);

  logic                 turn_q;
  logic                 turn_set;
  logic                 turn_end;
  logic                 turn_expired;
  logic [TurnWaitW-1:0] turn_wait_q;
  logic                 turn_busy_q;
  logic                 share_q;
  logic                 scan_idle_q;
  logic                 scan_idle_d;

  // a turn goes to the scan at a boundary when it is owed one or nothing else waits
  assign turn_set = !turn_q && scan_ctrl_due && ctrl_turn_boundary && (share_q || !ctrl_turn_waiting);
  assign turn_expired = (turn_wait_q == TurnWaitW'(TurnWait));
  // an expired turn takes the idle away one cycle before it ends
  assign turn_end = turn_q && !scan_ctrl_busy &&
      (turn_busy_q || !scan_ctrl_due || (turn_expired && !scan_idle_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (turn_set || turn_end) begin
      turn_q <= turn_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_busy_q <= 1'b0;
    end else if (turn_busy_q != scan_ctrl_busy) begin
      turn_busy_q <= scan_ctrl_busy;
    end
  end

  // wait for the bit store, counted until the step is granted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_wait_q <= '0;
    end else if (turn_set) begin
      turn_wait_q <= '0;
    end else if (turn_q && !scan_ctrl_busy && !turn_expired) begin
      turn_wait_q <= turn_wait_q + 1'b1;
    end
  end

  // the scan is owed a turn once a command or a rehash row has run since its last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_q <= 1'b0;
    end else if (ctrl_turn_other) begin
      share_q <= 1'b1;
    end else if (turn_set) begin
      share_q <= 1'b0;
    end
  end

  assign scan_idle_d = turn_q && !turn_end && !(turn_expired && !scan_ctrl_busy) && ctrl_turn_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_idle_q <= 1'b0;
    end else if (scan_idle_d != scan_idle_q) begin
      scan_idle_q <= scan_idle_d;
    end
  end

  // an owed step also stops new work from starting before the boundary, except inside a transaction
  assign turn_ctrl_hold = turn_q || turn_set || (scan_ctrl_due && share_q && !ctrl_turn_open);
  assign ctrl_scan_idle = scan_idle_q;

endmodule
