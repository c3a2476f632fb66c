package kc_upd_cmd_pkg;
  import kc_pkg::*;

  // beats after the header of the longest command (a wide acl rule)
  localparam int CMD_BEATS_MAX = 11;
  localparam int CMD_BEAT_CNT_W = $clog2(CMD_BEATS_MAX + 2);
  localparam int LOG_SPACE_W = $clog2(TXN_LOG_DEPTH + 1);

  // receipt beats after the header (an aged 144-bit key)
  localparam int RCPT_TAIL_MAX = 3;
  localparam int RCPT_BEAT_W = $clog2(RCPT_TAIL_MAX + 1);

  // engine that runs a well-formed command
  typedef enum logic [2:0] {
    CMD_EM,
    CMD_LPM,
    CMD_ACL,
    CMD_BEGIN,
    CMD_COMMIT,
    CMD_ABORT,
    CMD_REHASH,
    CMD_AUDIT
  } kc_upd_cmd_kind_e;

  // beats of a command, header included, from its opcode and flags[0]; 0 for an opcode without a
  // format
  function automatic logic [CMD_BEAT_CNT_W-1:0] kc_upd_cmd_beats(input kc_opcode_e opcode,
                                                                 input logic wide);
    logic [CMD_BEAT_CNT_W-1:0] beats;
    unique case (opcode)
      OP_EM_INSERT, OP_EM_DELETE: beats = wide ? 4'd4 : 4'd3;
      OP_LPM_INSERT, OP_LPM_DELETE: beats = 4'd3;
      OP_SET_SPLIT: beats = 4'd1;
      OP_ACL_INSERT, OP_ACL_DELETE: beats = wide ? 4'd12 : 4'd8;
      OP_ACL_GROUP: beats = wide ? 4'd7 : 4'd5;
      OP_BEGIN, OP_COMMIT, OP_ABORT, OP_REHASH: beats = 4'd1;
      OP_AUDIT: beats = 4'd2;
      default: beats = '0;
    endcase
    return beats;
  endfunction

endpackage
