module kc_upd_lpm_clear #(
    parameter  int ROWS    = kc_pkg::L3_ROWS,
    parameter  int GROUP_W = 64,
    localparam int ROW_W   = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic            settle_clear_enable,
    input logic            settle_clear_grant,
    input logic            alloc_clear_event,
    input logic [ROWS-1:0] alloc_clear_free_d,
    input logic [ROWS-1:0] alloc_clear_free_q,

    output logic             clear_port_issue,
    output logic [ROW_W-1:0] clear_port_row,
    input  logic             port_clear_done,

    output logic clear_settle_busy,
    output logic clear_settle_empty
);

  localparam int GROUPS = ROWS / GROUP_W;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int BIT_IDX_W = $clog2(GROUP_W);
  localparam int PICK_DEPTH = 3;
  localparam int STABLE_W = $clog2(PICK_DEPTH + 1);

  typedef enum logic {
    CLEAR_IDLE,
    CLEAR_WAIT
  } clear_state_e;

  clear_state_e                   state_q;
  logic         [       ROWS-1:0] dirty_q;
  logic         [       ROWS-1:0] dirty_d;
  logic                           dirty_we;
  logic         [      ROW_W-1:0] row_q;
  logic         [   STABLE_W-1:0] stable_q;
  logic                           pick_valid;
  logic                           issue;

  logic         [     GROUPS-1:0] group_any_s1;
  logic                           group_found_s2;
  logic         [GROUP_IDX_W-1:0] group_s2;
  logic         [    GROUP_W-1:0] bits_c2;
  logic         [      ROW_W-1:0] row_c2;
  logic                           row_found_s3;
  logic         [      ROW_W-1:0] row_s3;

  // rows that became free hold stale words until cleared, and a taken row is rewritten whole by its command
  always_comb begin
    dirty_d = (dirty_q | (alloc_clear_free_d & ~alloc_clear_free_q)) & alloc_clear_free_d;
    if ((state_q == CLEAR_WAIT) && port_clear_done) begin
      dirty_d[row_q] = 1'b0;
    end
  end

  assign dirty_we = alloc_clear_event || ((state_q == CLEAR_WAIT) && port_clear_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else if (dirty_we) begin
      dirty_q <= dirty_d;
    end
  end

  // lowest dirty row, group summary then bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_s1 <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any_s1[g] <= |dirty_q[g*GROUP_W+:GROUP_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_found_s2 <= 1'b0;
      group_s2       <= '0;
    end else begin
      group_found_s2 <= |group_any_s1;
      group_s2       <= '0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (group_any_s1[g]) begin
          group_s2 <= GROUP_IDX_W'(g);
        end
      end
    end
  end

  assign bits_c2 = dirty_q[group_s2*GROUP_W+:GROUP_W];

  always_comb begin
    row_c2 = '0;
    for (int k = GROUP_W - 1; k >= 0; k--) begin
      if (bits_c2[k]) begin
        row_c2 = ROW_W'({group_s2, BIT_IDX_W'(k)});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_found_s3 <= 1'b0;
      row_s3       <= '0;
    end else begin
      row_found_s3 <= group_found_s2 && (|bits_c2);
      row_s3       <= row_c2;
    end
  end

  // the pick is trusted once the pipe has run on the current map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_q <= '0;
    end else if (dirty_we) begin
      stable_q <= '0;
    end else if (stable_q != STABLE_W'(PICK_DEPTH)) begin
      stable_q <= stable_q + 1'b1;
    end
  end

  assign pick_valid = (stable_q == STABLE_W'(PICK_DEPTH)) && !alloc_clear_event;

  // one clearing write in flight
  assign issue = settle_clear_enable && settle_clear_grant && (state_q == CLEAR_IDLE) && pick_valid &&
      row_found_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CLEAR_IDLE;
      row_q   <= '0;
    end else begin
      unique case (state_q)
        CLEAR_IDLE: begin
          if (issue) begin
            state_q <= CLEAR_WAIT;
            row_q   <= row_s3;
          end
        end
        CLEAR_WAIT: begin
          if (port_clear_done) begin
            state_q <= CLEAR_IDLE;
          end
        end
        default: state_q <= CLEAR_IDLE;
      endcase
    end
  end

  assign clear_port_issue   = issue;
  assign clear_port_row     = row_s3;
  assign clear_settle_busy  = (state_q == CLEAR_WAIT);
  assign clear_settle_empty = (state_q == CLEAR_IDLE) && pick_valid && !row_found_s3;

endmodule
