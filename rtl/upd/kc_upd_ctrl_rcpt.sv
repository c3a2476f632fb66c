module kc_upd_ctrl_rcpt
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctrl_rcpt_cmd,
    input logic ctrl_rcpt_note,
    input logic ctrl_rcpt_aged,

    input logic                           ctrl_rcpt_load,
    input logic                           ctrl_rcpt_audit,
    input logic       [  AXIS_DATA_W-1:0] ctrl_rcpt_audit_result,
    input logic                           ctrl_rcpt_aged_load,
    input logic       [EM_KEY_WIDE_W-1:0] ctrl_rcpt_aged_key,
    input logic                           ctrl_rcpt_aged_wide,
    input logic                           ctrl_rcpt_aged_stash,
    input kc_opcode_e                     ctrl_rcpt_opcode,
    input kc_rcode_e                      ctrl_rcpt_code,
    input logic       [             15:0] ctrl_rcpt_cookie,
    input logic       [      EPOCH_W-1:0] ctrl_rcpt_epoch,
    input kc_rcode_e                      ctrl_rcpt_note_code,
    input logic       [             15:0] ctrl_rcpt_note_cookie,
    input logic       [             15:0] ctrl_rcpt_note_info,

    output logic                                     upd_rcpt_valid,
    input  logic                                     upd_rcpt_ready,
    output logic [                  AXIS_DATA_W-1:0] upd_rcpt_data,
    output logic                                     upd_rcpt_last,
    input  logic [$clog2(RCPT_FIFO_DEPTH + 1) - 1:0] rcpt_fifo_space,

    output logic      rcpt_ctrl_done,
    output kc_rcode_e rcpt_ctrl_code
);

  localparam int RCPT_SPACE_W = $clog2(RCPT_FIFO_DEPTH + 1);

  logic                           rcpt_valid_q;
  logic                           rcpt_take;
  logic                           rcpt_last;
  logic         [RCPT_BEAT_W-1:0] rcpt_beat_q;
  logic         [RCPT_BEAT_W-1:0] rcpt_tail_len_q;
  logic         [RCPT_BEAT_W-1:0] rcpt_tail_len;
  logic         [RCPT_BEAT_W-1:0] rcpt_load_len;
  logic         [AXIS_DATA_W-1:0] rcpt_load_data  [RCPT_TAIL_MAX];
  logic         [AXIS_DATA_W-1:0] rcpt_tail_q     [RCPT_TAIL_MAX];
  logic                           rcpt_room;
  kc_rcpt_hdr_t                   rcpt_hdr;

  assign rcpt_take = rcpt_valid_q && upd_rcpt_ready;
  assign rcpt_ctrl_done = rcpt_take && rcpt_last;

  // beats after the header
  always_comb begin
    rcpt_load_len = '0;
    for (int i = 0; i < RCPT_TAIL_MAX; i++) begin
      rcpt_load_data[i] = '0;
    end
    if (ctrl_rcpt_audit) begin
      rcpt_load_len     = RCPT_BEAT_W'(1);
      rcpt_load_data[0] = ctrl_rcpt_audit_result;
    end
    if (ctrl_rcpt_aged_load) begin
      rcpt_load_len = ctrl_rcpt_aged_wide ? RCPT_BEAT_W'(3) : RCPT_BEAT_W'(2);
      rcpt_load_data[0] = ctrl_rcpt_aged_key[AXIS_DATA_W-1:0];
      rcpt_load_data[1] = ctrl_rcpt_aged_wide ? ctrl_rcpt_aged_key[2*AXIS_DATA_W-1:AXIS_DATA_W] :
          AXIS_DATA_W'(ctrl_rcpt_aged_key[EM_KEY_NARROW_W-1:AXIS_DATA_W]);
      rcpt_load_data[2] = AXIS_DATA_W'(ctrl_rcpt_aged_key[EM_KEY_WIDE_W-1:2*AXIS_DATA_W]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_tail_len_q <= '0;
    end else if (ctrl_rcpt_load || ctrl_rcpt_audit || ctrl_rcpt_aged_load) begin
      rcpt_tail_len_q <= rcpt_load_len;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_rcpt_audit || ctrl_rcpt_aged_load) begin
      rcpt_tail_q <= rcpt_load_data;
    end
  end

  assign rcpt_tail_len = ctrl_rcpt_cmd ? rcpt_tail_len_q : '0;
  assign rcpt_last = (rcpt_beat_q == rcpt_tail_len);

  // a receipt starts only with room for all of its beats, so it is never split in the queue
  assign rcpt_room = rcpt_fifo_space > RCPT_SPACE_W'(rcpt_tail_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcpt_valid_q <= 1'b0;
      rcpt_beat_q  <= '0;
    end else if (ctrl_rcpt_cmd || ctrl_rcpt_note) begin
      if (rcpt_ctrl_done) begin
        rcpt_valid_q <= 1'b0;
        rcpt_beat_q  <= '0;
      end else if (rcpt_take) begin
        rcpt_beat_q <= rcpt_beat_q + 1'b1;
      end else if (!rcpt_valid_q && rcpt_room) begin
        rcpt_valid_q <= 1'b1;
      end
    end
  end

  // header
  always_comb begin
    rcpt_hdr        = '0;
    rcpt_hdr.opcode = ctrl_rcpt_opcode;
    rcpt_hdr.code   = ctrl_rcpt_code;
    rcpt_hdr.cookie = ctrl_rcpt_cookie;
    rcpt_hdr.epoch  = ctrl_rcpt_epoch;
    if (ctrl_rcpt_aged) begin
      rcpt_hdr.opcode = OP_AGED;
      rcpt_hdr.cookie = '0;
      rcpt_hdr.info   = {14'b0, ctrl_rcpt_aged_stash, ctrl_rcpt_aged_wide};
    end
    if (ctrl_rcpt_note) begin
      rcpt_hdr.opcode = OP_REHASH;
      rcpt_hdr.code   = ctrl_rcpt_note_code;
      rcpt_hdr.cookie = ctrl_rcpt_note_cookie;
      rcpt_hdr.info   = ctrl_rcpt_note_info;
    end
  end

  assign upd_rcpt_valid = rcpt_valid_q;
  assign upd_rcpt_data  = (rcpt_beat_q == '0) ? rcpt_hdr : rcpt_tail_q[rcpt_beat_q-1'b1];
  assign upd_rcpt_last  = rcpt_last;
  assign rcpt_ctrl_code = rcpt_hdr.code;

endmodule
