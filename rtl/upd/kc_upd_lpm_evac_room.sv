module kc_upd_lpm_evac_room
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                lpm_room_start,
    input logic                lpm_room_ipv6,
    input logic [L3_ROW_W-1:0] lpm_room_split,
    input logic [ L3_ROWS-1:0] alloc_room_l3_free[L3_HALVES],

    output logic              room_lpm_valid,
    output logic [L3_BKT_W:0] room_lpm_count
);

  localparam int GROUP_W = 64;
  localparam int GROUPS = L3_ROWS / GROUP_W;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int BIT_IDX_W = $clog2(GROUP_W);
  localparam int GROUP_COUNT_W = $clog2(L3_HALVES * GROUP_W + 1);

  logic                     run_q;
  logic                     ipv6_q;
  logic [     L3_ROW_W-1:0] split_q;
  logic [  GROUP_IDX_W-1:0] group_q;
  logic [      GROUP_W-1:0] side_c0;
  logic                     bits_valid_s1;
  logic                     bits_last_s1;
  logic [      GROUP_W-1:0] half0_s1;
  logic [      GROUP_W-1:0] half1_s1;
  logic                     count_valid_s2;
  logic                     count_last_s2;
  logic [GROUP_COUNT_W-1:0] group_count_s2;
  logic [       L3_BKT_W:0] total_q;
  logic                     done_q;

  // one group of 64 rows a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      ipv6_q  <= 1'b0;
      split_q <= '0;
      group_q <= '0;
    end else if (lpm_room_start) begin
      run_q   <= 1'b1;
      ipv6_q  <= lpm_room_ipv6;
      split_q <= lpm_room_split;
      group_q <= '0;
    end else if (run_q) begin
      run_q   <= (group_q != GROUP_IDX_W'(GROUPS - 1));
      group_q <= group_q + 1'b1;
    end
  end

  // rows of the group on the family's side of the new split
  always_comb begin
    for (int k = 0; k < GROUP_W; k++) begin
      side_c0[k] = ipv6_q ? ({group_q, BIT_IDX_W'(k)} >= split_q) : ({group_q, BIT_IDX_W'(k)} < split_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_valid_s1 <= 1'b0;
      bits_last_s1  <= 1'b0;
      half0_s1      <= '0;
      half1_s1      <= '0;
    end else begin
      bits_valid_s1 <= run_q;
      bits_last_s1  <= run_q && (group_q == GROUP_IDX_W'(GROUPS - 1));
      half0_s1      <= alloc_room_l3_free[0][group_q*GROUP_W+:GROUP_W] & side_c0;
      half1_s1      <= alloc_room_l3_free[1][group_q*GROUP_W+:GROUP_W] & side_c0;
    end
  end

  // an ipv6 bucket needs both halves of its row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_s2 <= 1'b0;
      count_last_s2  <= 1'b0;
      group_count_s2 <= '0;
    end else begin
      count_valid_s2 <= bits_valid_s1;
      count_last_s2  <= bits_last_s1;
      if (ipv6_q) begin
        group_count_s2 <= GROUP_COUNT_W'($countones(half0_s1 & half1_s1));
      end else begin
        group_count_s2 <= GROUP_COUNT_W'($countones(half0_s1)) +
            GROUP_COUNT_W'($countones(half1_s1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
      done_q  <= 1'b0;
    end else if (lpm_room_start) begin
      total_q <= '0;
      done_q  <= 1'b0;
    end else if (count_valid_s2) begin
      total_q <= total_q + (L3_BKT_W + 1)'(group_count_s2);
      done_q  <= count_last_s2;
    end
  end

  assign room_lpm_valid = done_q;
  assign room_lpm_count = total_q;

endmodule
