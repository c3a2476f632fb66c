module kc_host_cmd_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axis_cmd_tvalid,
    input logic                   s_axis_cmd_tready,
    input logic [AXIS_DATA_W-1:0] s_axis_cmd_tdata,
    input logic                   s_axis_cmd_tlast,

    input logic tmem_host_init_done,

    input logic                   cmd_upd_valid,
    input logic                   cmd_upd_ready,
    input logic [AXIS_DATA_W-1:0] cmd_upd_data,
    input logic                   cmd_upd_last,

    input logic                   upd_rcpt_valid,
    input logic                   upd_rcpt_ready,
    input logic [AXIS_DATA_W-1:0] upd_rcpt_data,
    input logic                   upd_rcpt_last,

    input logic                   m_axis_rcpt_tvalid,
    input logic                   m_axis_rcpt_tready,
    input logic [AXIS_DATA_W-1:0] m_axis_rcpt_tdata,
    input logic                   m_axis_rcpt_tlast,

    input logic [$clog2(RCPT_FIFO_DEPTH+1)-1:0] rcpt_fifo_space,
    input logic                                 cmd_host_empty,
    input logic                                 rcpt_host_full
);

  localparam int CmdLevelW = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int RcptLevelW = $clog2(RCPT_FIFO_DEPTH + 1);
  localparam int BeatW = AXIS_DATA_W + 1;

  logic                                  chk_cmd_in;
  logic                                  chk_cmd_out;
  logic                                  chk_rcpt_in;
  logic                                  chk_rcpt_out;
  logic [      CmdLevelW-1:0]            chk_cmd_level;
  logic [     RcptLevelW-1:0]            chk_rcpt_level;

  logic [ CMD_FIFO_DEPTH-1:0][BeatW-1:0] chk_cmd_queue;
  logic [RCPT_FIFO_DEPTH-1:0][BeatW-1:0] chk_rcpt_queue;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                                  chk_reset_seen = 1'b0;
  logic                                  chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // beats held in each queue
  assign chk_cmd_in   = s_axis_cmd_tvalid && s_axis_cmd_tready;
  assign chk_cmd_out  = cmd_upd_valid && cmd_upd_ready;
  assign chk_rcpt_in  = upd_rcpt_valid && upd_rcpt_ready;
  assign chk_rcpt_out = m_axis_rcpt_tvalid && m_axis_rcpt_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cmd_level  <= '0;
      chk_rcpt_level <= '0;
    end else begin
      chk_cmd_level  <= chk_cmd_level + CmdLevelW'(chk_cmd_in) - CmdLevelW'(chk_cmd_out);
      chk_rcpt_level <= chk_rcpt_level + RcptLevelW'(chk_rcpt_in) - RcptLevelW'(chk_rcpt_out);
    end
  end

  // reference queues, head in entry 0
  always_ff @(posedge clk) begin
    for (int i = 0; i < CMD_FIFO_DEPTH; i++) begin
      if (chk_cmd_in && (CmdLevelW'(i) == chk_cmd_level - CmdLevelW'(chk_cmd_out))) begin
        chk_cmd_queue[i] <= {s_axis_cmd_tlast, s_axis_cmd_tdata};
      end else if (chk_cmd_out && (i + 1 < CMD_FIFO_DEPTH)) begin
        chk_cmd_queue[i] <= chk_cmd_queue[(i+1)%CMD_FIFO_DEPTH];
      end
    end
    for (int i = 0; i < RCPT_FIFO_DEPTH; i++) begin
      if (chk_rcpt_in && (RcptLevelW'(i) == chk_rcpt_level - RcptLevelW'(chk_rcpt_out))) begin
        chk_rcpt_queue[i] <= {upd_rcpt_last, upd_rcpt_data};
      end else if (chk_rcpt_out && (i + 1 < RCPT_FIFO_DEPTH)) begin
        chk_rcpt_queue[i] <= chk_rcpt_queue[(i+1)%RCPT_FIFO_DEPTH];
      end
    end
  end

  // quiet in reset and the cycle after
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!chk_reset_seen)
    !chk_live |-> !s_axis_cmd_tready && !m_axis_rcpt_tvalid && !cmd_upd_valid);

  a_control_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        s_axis_cmd_tready,
        cmd_upd_valid,
        upd_rcpt_ready,
        m_axis_rcpt_tvalid,
        cmd_host_empty,
        rcpt_host_full
      }
  ));

  // no command before the sweep ends
  a_cmd_after_init :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axis_cmd_tready |-> tmem_host_init_done);

  // producers hold their beats
  a_cmd_in_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axis_cmd_tvalid && !s_axis_cmd_tready |=>
      s_axis_cmd_tvalid && $stable(
      s_axis_cmd_tdata
  ) && $stable(
      s_axis_cmd_tlast
  ));

  a_cmd_out_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    cmd_upd_valid && !cmd_upd_ready |=>
      cmd_upd_valid && $stable(
      cmd_upd_data
  ) && $stable(
      cmd_upd_last
  ));

  a_rcpt_in_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    upd_rcpt_valid && !upd_rcpt_ready |=>
      upd_rcpt_valid && $stable(
      upd_rcpt_data
  ) && $stable(
      upd_rcpt_last
  ));

  a_rcpt_out_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    m_axis_rcpt_tvalid && !m_axis_rcpt_tready |=>
      m_axis_rcpt_tvalid && $stable(
      m_axis_rcpt_tdata
  ) && $stable(
      m_axis_rcpt_tlast
  ));

  // every beat in leaves once
  a_cmd_level :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_cmd_level <= CmdLevelW'(CMD_FIFO_DEPTH)
    && cmd_host_empty == (chk_cmd_level == '0)
    && cmd_upd_valid == (chk_cmd_level != '0));

  a_rcpt_level :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_rcpt_level <= RcptLevelW'(RCPT_FIFO_DEPTH)
    && rcpt_fifo_space == RcptLevelW'(RCPT_FIFO_DEPTH) - chk_rcpt_level
    && m_axis_rcpt_tvalid == (chk_rcpt_level != '0));

  a_cmd_order :
  assert property (@(posedge clk) disable iff (!chk_live)
    cmd_upd_valid |-> {cmd_upd_last, cmd_upd_data} == chk_cmd_queue[0]);

  a_rcpt_order :
  assert property (@(posedge clk) disable iff (!chk_live)
    m_axis_rcpt_tvalid |-> {m_axis_rcpt_tlast, m_axis_rcpt_tdata} == chk_rcpt_queue[0]);

  a_rcpt_full :
  assert property (@(posedge clk) disable iff (!chk_live)
    rcpt_host_full == (rcpt_fifo_space == '0));

  a_rcpt_full_stops :
  assert property (@(posedge clk) disable iff (!chk_live) rcpt_host_full |-> !upd_rcpt_ready);

endmodule
