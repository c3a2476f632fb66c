module kc_host_cmd
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axis_cmd_tvalid,
    output logic                   s_axis_cmd_tready,
    input  logic [AXIS_DATA_W-1:0] s_axis_cmd_tdata,
    input  logic                   s_axis_cmd_tlast,

    input logic tmem_host_init_done,

    output logic                   cmd_upd_valid,
    input  logic                   cmd_upd_ready,
    output logic [AXIS_DATA_W-1:0] cmd_upd_data,
    output logic                   cmd_upd_last,

    input  logic                   upd_rcpt_valid,
    output logic                   upd_rcpt_ready,
    input  logic [AXIS_DATA_W-1:0] upd_rcpt_data,
    input  logic                   upd_rcpt_last,

    output logic                   m_axis_rcpt_tvalid,
    input  logic                   m_axis_rcpt_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_rcpt_tdata,
    output logic                   m_axis_rcpt_tlast,

    output logic [$clog2(RCPT_FIFO_DEPTH+1)-1:0] rcpt_fifo_space,
    output logic                                 cmd_host_empty,
    output logic                                 rcpt_host_full
);

  localparam int BeatW = AXIS_DATA_W + 1;
  localparam int CmdCountW = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int RcptCountW = $clog2(RCPT_FIFO_DEPTH + 1);

  logic                  host_run;

  logic                  host_cmd_in_valid;
  logic                  host_cmd_in_ready;
  logic [     BeatW-1:0] host_cmd_out_beat;
  logic [ CmdCountW-1:0] host_cmd_space;
  logic [ CmdCountW-1:0] host_cmd_count;

  logic [     BeatW-1:0] host_rcpt_out_beat;
  logic [RcptCountW-1:0] host_rcpt_space;
  logic [RcptCountW-1:0] host_rcpt_count;

  logic                  host_unused;

  // fill levels only feed status
  assign host_unused = ^{host_cmd_space, host_rcpt_count};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_run <= 1'b0;
    end else begin
      host_run <= 1'b1;
    end
  end

  // command queue, closed until the init sweep ends
  assign host_cmd_in_valid = s_axis_cmd_tvalid & host_run & tmem_host_init_done;
  assign s_axis_cmd_tready = host_cmd_in_ready & host_run & tmem_host_init_done;

  kc_fifo #(
      .WIDTH(BeatW),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (host_cmd_in_valid),
      .in_ready (host_cmd_in_ready),
      .in_data  ({s_axis_cmd_tlast, s_axis_cmd_tdata}),
      .out_valid(cmd_upd_valid),
      .out_ready(cmd_upd_ready),
      .out_data (host_cmd_out_beat),
      .space    (host_cmd_space),
      .count    (host_cmd_count)
  );

  assign {cmd_upd_last, cmd_upd_data} = host_cmd_out_beat;
  assign cmd_host_empty = host_cmd_count == '0;

  // receipt queue
  kc_fifo #(
      .WIDTH(BeatW),
      .DEPTH(RCPT_FIFO_DEPTH)
  ) u_rcpt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (upd_rcpt_valid),
      .in_ready (upd_rcpt_ready),
      .in_data  ({upd_rcpt_last, upd_rcpt_data}),
      .out_valid(m_axis_rcpt_tvalid),
      .out_ready(m_axis_rcpt_tready),
      .out_data (host_rcpt_out_beat),
      .space    (host_rcpt_space),
      .count    (host_rcpt_count)
  );

  assign {m_axis_rcpt_tlast, m_axis_rcpt_tdata} = host_rcpt_out_beat;
  assign rcpt_fifo_space = host_rcpt_space;
  assign rcpt_host_full = host_rcpt_space == '0;

endmodule
