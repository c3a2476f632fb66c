module kc_host_cmd_fv
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axis_cmd_tvalid,
    input logic [AXIS_DATA_W-1:0] s_axis_cmd_tdata,
    input logic                   s_axis_cmd_tlast,

    input logic tmem_host_init_done,

    input logic cmd_upd_ready,

    input logic                   upd_rcpt_valid,
    input logic [AXIS_DATA_W-1:0] upd_rcpt_data,
    input logic                   upd_rcpt_last,

    input logic m_axis_rcpt_tready
);

  localparam int BeatW = AXIS_DATA_W + 1;
  localparam int CmdLevelW = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int RcptLevelW = $clog2(RCPT_FIFO_DEPTH + 1);

  logic                                  s_axis_cmd_tready;
  logic                                  cmd_upd_valid;
  logic [    AXIS_DATA_W-1:0]            cmd_upd_data;
  logic                                  cmd_upd_last;
  logic                                  upd_rcpt_ready;
  logic                                  m_axis_rcpt_tvalid;
  logic [    AXIS_DATA_W-1:0]            m_axis_rcpt_tdata;
  logic                                  m_axis_rcpt_tlast;
  logic [     RcptLevelW-1:0]            rcpt_fifo_space;
  logic                                  cmd_host_empty;
  logic                                  rcpt_host_full;

  logic                                  fv_first = 1'b1;
  logic                                  fv_live;
  logic                                  fv_cmd_in;
  logic                                  fv_cmd_out;
  logic                                  fv_rcpt_in;
  logic                                  fv_rcpt_out;
  logic [      CmdLevelW-1:0]            fv_cmd_level;
  logic [     RcptLevelW-1:0]            fv_rcpt_level;
  logic [ CMD_FIFO_DEPTH-1:0][BeatW-1:0] fv_cmd_queue;
  logic [RCPT_FIFO_DEPTH-1:0][BeatW-1:0] fv_rcpt_queue;
  logic                                  fv_cmd_held;
  logic                                  fv_rcpt_held;
  logic [          BeatW-1:0]            fv_cmd_held_beat;
  logic [          BeatW-1:0]            fv_rcpt_held_beat;

  kc_host_cmd u_host_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_cmd_tvalid  (s_axis_cmd_tvalid),
      .s_axis_cmd_tready  (s_axis_cmd_tready),
      .s_axis_cmd_tdata   (s_axis_cmd_tdata),
      .s_axis_cmd_tlast   (s_axis_cmd_tlast),
      .tmem_host_init_done(tmem_host_init_done),
      .cmd_upd_valid      (cmd_upd_valid),
      .cmd_upd_ready      (cmd_upd_ready),
      .cmd_upd_data       (cmd_upd_data),
      .cmd_upd_last       (cmd_upd_last),
      .upd_rcpt_valid     (upd_rcpt_valid),
      .upd_rcpt_ready     (upd_rcpt_ready),
      .upd_rcpt_data      (upd_rcpt_data),
      .upd_rcpt_last      (upd_rcpt_last),
      .m_axis_rcpt_tvalid (m_axis_rcpt_tvalid),
      .m_axis_rcpt_tready (m_axis_rcpt_tready),
      .m_axis_rcpt_tdata  (m_axis_rcpt_tdata),
      .m_axis_rcpt_tlast  (m_axis_rcpt_tlast),
      .rcpt_fifo_space    (rcpt_fifo_space),
      .cmd_host_empty     (cmd_host_empty),
      .rcpt_host_full     (rcpt_host_full)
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
    end else begin
      fv_live <= 1'b1;
    end
  end

  // beats held in each queue
  assign fv_cmd_in   = s_axis_cmd_tvalid && s_axis_cmd_tready;
  assign fv_cmd_out  = cmd_upd_valid && cmd_upd_ready;
  assign fv_rcpt_in  = upd_rcpt_valid && upd_rcpt_ready;
  assign fv_rcpt_out = m_axis_rcpt_tvalid && m_axis_rcpt_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_cmd_level  <= '0;
      fv_rcpt_level <= '0;
    end else begin
      fv_cmd_level  <= fv_cmd_level + CmdLevelW'(fv_cmd_in) - CmdLevelW'(fv_cmd_out);
      fv_rcpt_level <= fv_rcpt_level + RcptLevelW'(fv_rcpt_in) - RcptLevelW'(fv_rcpt_out);
    end
  end

  // reference queues, head in entry 0
  always_ff @(posedge clk) begin
    for (int i = 0; i < CMD_FIFO_DEPTH; i++) begin
      if (fv_cmd_in && (CmdLevelW'(i) == fv_cmd_level - CmdLevelW'(fv_cmd_out))) begin
        fv_cmd_queue[i] <= {s_axis_cmd_tlast, s_axis_cmd_tdata};
      end else if (fv_cmd_out && (i + 1 < CMD_FIFO_DEPTH)) begin
        fv_cmd_queue[i] <= fv_cmd_queue[(i+1)%CMD_FIFO_DEPTH];
      end
    end
    for (int i = 0; i < RCPT_FIFO_DEPTH; i++) begin
      if (fv_rcpt_in && (RcptLevelW'(i) == fv_rcpt_level - RcptLevelW'(fv_rcpt_out))) begin
        fv_rcpt_queue[i] <= {upd_rcpt_last, upd_rcpt_data};
      end else if (fv_rcpt_out && (i + 1 < RCPT_FIFO_DEPTH)) begin
        fv_rcpt_queue[i] <= fv_rcpt_queue[(i+1)%RCPT_FIFO_DEPTH];
      end
    end
  end

  // beats refused in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_cmd_held  <= 1'b0;
      fv_rcpt_held <= 1'b0;
    end else begin
      fv_cmd_held  <= cmd_upd_valid && !cmd_upd_ready;
      fv_rcpt_held <= m_axis_rcpt_tvalid && !m_axis_rcpt_tready;
    end
  end

  always_ff @(posedge clk) begin
    fv_cmd_held_beat  <= {cmd_upd_last, cmd_upd_data};
    fv_rcpt_held_beat <= {m_axis_rcpt_tlast, m_axis_rcpt_tdata};
  end

  // induction lemmas, queue contents against the reference queues
  // both queue depths are powers of two, so the pointers wrap with their width
  localparam int CmdPtrW = $clog2(CMD_FIFO_DEPTH);
  localparam int RcptPtrW = $clog2(RCPT_FIFO_DEPTH);

  logic fv_cmd_store_ok;
  logic fv_rcpt_store_ok;

  always_comb begin
    fv_cmd_store_ok = 1'b1;
    for (int i = 0; i < CMD_FIFO_DEPTH; i++) begin
      if (CmdLevelW'(i) < fv_cmd_level) begin
        fv_cmd_store_ok = fv_cmd_store_ok
            && u_host_cmd.u_cmd_fifo.store[u_host_cmd.u_cmd_fifo.rd_ptr_q + CmdPtrW'(i)]
            == fv_cmd_queue[i];
      end
    end
  end

  always_comb begin
    fv_rcpt_store_ok = 1'b1;
    for (int i = 0; i < RCPT_FIFO_DEPTH; i++) begin
      if (RcptLevelW'(i) < fv_rcpt_level) begin
        fv_rcpt_store_ok = fv_rcpt_store_ok
            && u_host_cmd.u_rcpt_fifo.store[u_host_cmd.u_rcpt_fifo.rd_ptr_q + RcptPtrW'(i)]
            == fv_rcpt_queue[i];
      end
    end
  end

  l_cmd_pointers :
  assert property (@(posedge clk)
    (fv_cmd_level <= CmdLevelW'(CMD_FIFO_DEPTH) && u_host_cmd.u_cmd_fifo.count_q == fv_cmd_level
      && u_host_cmd.u_cmd_fifo.wr_ptr_q
      == u_host_cmd.u_cmd_fifo.rd_ptr_q + CmdPtrW'(fv_cmd_level)));

  l_rcpt_pointers :
  assert property (@(posedge clk)
    (fv_rcpt_level <= RcptLevelW'(RCPT_FIFO_DEPTH) && u_host_cmd.u_rcpt_fifo.count_q == fv_rcpt_level
      && u_host_cmd.u_rcpt_fifo.wr_ptr_q
      == u_host_cmd.u_rcpt_fifo.rd_ptr_q + RcptPtrW'(fv_rcpt_level)));

  l_cmd_store :
  assert property (@(posedge clk) fv_cmd_store_ok);

  l_rcpt_store :
  assert property (@(posedge clk) fv_rcpt_store_ok);

  // quiet in reset and the cycle after
  a_reset_quiet :
  assert property (@(posedge clk)
    fv_live || (!s_axis_cmd_tready && !m_axis_rcpt_tvalid && !cmd_upd_valid));

  // no command before the sweep ends
  a_cmd_after_init :
  assert property (@(posedge clk) !fv_live || !s_axis_cmd_tready || tmem_host_init_done);

  // queues hold their output beats
  a_cmd_out_hold :
  assert property (@(posedge clk)
    !fv_live || !fv_cmd_held || (cmd_upd_valid && {cmd_upd_last, cmd_upd_data} == fv_cmd_held_beat));

  a_rcpt_out_hold :
  assert property (@(posedge clk)
    !fv_live || !fv_rcpt_held
      || (m_axis_rcpt_tvalid && {m_axis_rcpt_tlast, m_axis_rcpt_tdata} == fv_rcpt_held_beat));

  // every beat in leaves once, in order
  a_cmd_level :
  assert property (@(posedge clk)
    !fv_live || (fv_cmd_level <= CmdLevelW'(CMD_FIFO_DEPTH)
      && cmd_host_empty == (fv_cmd_level == '0) && cmd_upd_valid == (fv_cmd_level != '0)));

  a_rcpt_level :
  assert property (@(posedge clk)
    !fv_live || (fv_rcpt_level <= RcptLevelW'(RCPT_FIFO_DEPTH)
      && rcpt_fifo_space == RcptLevelW'(RCPT_FIFO_DEPTH) - fv_rcpt_level
      && m_axis_rcpt_tvalid == (fv_rcpt_level != '0)));

  a_cmd_order :
  assert property (@(posedge clk)
    !fv_live || !cmd_upd_valid || {cmd_upd_last, cmd_upd_data} == fv_cmd_queue[0]);

  a_rcpt_order :
  assert property (@(posedge clk)
    !fv_live || !m_axis_rcpt_tvalid || {m_axis_rcpt_tlast, m_axis_rcpt_tdata} == fv_rcpt_queue[0]);

  a_rcpt_full :
  assert property (@(posedge clk) !fv_live || rcpt_host_full == (rcpt_fifo_space == '0));

  a_rcpt_full_stops :
  assert property (@(posedge clk) !fv_live || !rcpt_host_full || !upd_rcpt_ready);

  // reachability
  c_cmd_full :
  cover property (@(posedge clk) fv_live && !s_axis_cmd_tready && tmem_host_init_done && fv_cmd_out);

  c_rcpt_full :
  cover property (@(posedge clk) fv_live && rcpt_host_full && fv_rcpt_out);

endmodule
