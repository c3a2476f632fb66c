module kc_upd_cmd
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tmem_all_init_done,
    input logic lpm_present,
    input logic acl_present,
    input logic audit_present,

    input  logic                   cmd_upd_valid,
    output logic                   cmd_upd_ready,
    input  logic [AXIS_DATA_W-1:0] cmd_upd_data,
    input  logic                   cmd_upd_last,

    input  logic ctrl_cmd_accept,
    input  logic ctrl_cmd_release,
    output logic cmd_ctrl_idle,
    output logic cmd_ctrl_head,
    output logic cmd_ctrl_valid,
    output logic cmd_ctrl_bad,

    output kc_upd_cmd_kind_e                                      cmd_ctrl_kind,
    output kc_cmd_hdr_t                                           cmd_all_hdr,
    output logic             [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] cmd_all_beats,
    output logic             [EM_KEY_WIDE_W-1:0]                  cmd_em_key
);

  localparam int NARROW_PAD_W = AXIS_DATA_W - (EM_KEY_NARROW_W - AXIS_DATA_W);
  localparam int WIDE_TAIL_W = EM_KEY_WIDE_W - 2 * AXIS_DATA_W;

  typedef enum logic [1:0] {
    CS_HEAD,
    CS_BODY,
    CS_HOLD,
    CS_DISCARD
  } kc_upd_cmd_state_e;

  kc_upd_cmd_state_e                                       state_q;
  kc_upd_cmd_state_e                                       state_d;

  logic                                                    beat_take;
  kc_cmd_hdr_t                                             hdr_in;
  logic              [CMD_BEAT_CNT_W-1:0]                  head_need;
  logic                                                    head_known;
  kc_upd_cmd_kind_e                                        head_kind;
  logic                                                    head_bad;
  logic                                                    head_done;
  logic                                                    body_final;
  logic                                                    body_pad_bad;
  logic                                                    body_bad;
  logic                                                    body_done;
  logic                                                    cmd_end;
  logic                                                    cmd_end_bad;
  logic                                                    cmd_end_resync;

  kc_cmd_hdr_t                                             hdr_q;
  kc_upd_cmd_kind_e                                        kind_q;
  logic              [CMD_BEAT_CNT_W-1:0]                  need_q;
  logic              [CMD_BEAT_CNT_W-1:0]                  count_q;
  logic                                                    bad_q;
  logic                                                    resync_q;
  logic              [ CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] beats_q;

  assign cmd_upd_ready = tmem_all_init_done &&
      (((state_q == CS_HEAD) && ctrl_cmd_accept) || (state_q == CS_BODY) ||
       (state_q == CS_DISCARD));
  assign beat_take = cmd_upd_valid && cmd_upd_ready;
  assign hdr_in = kc_cmd_hdr_t'(cmd_upd_data);

  // header decode
  always_comb begin
    head_need  = kc_upd_cmd_beats(hdr_in.opcode, hdr_in.flags[0]);
    head_known = (head_need != '0);
    head_kind  = CMD_EM;
    unique case (hdr_in.opcode)
      OP_LPM_INSERT, OP_LPM_DELETE, OP_SET_SPLIT: begin
        head_kind  = CMD_LPM;
        head_known = head_known && lpm_present;
      end
      OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_GROUP: begin
        head_kind  = CMD_ACL;
        head_known = head_known && acl_present;
      end
      OP_BEGIN:  head_kind = CMD_BEGIN;
      OP_COMMIT: head_kind = CMD_COMMIT;
      OP_ABORT:  head_kind = CMD_ABORT;
      OP_REHASH: head_kind = CMD_REHASH;
      OP_AUDIT: begin
        head_kind  = CMD_AUDIT;
        head_known = head_known && audit_present;
      end
      default:   head_kind = CMD_EM;
    endcase
    head_bad  = !head_known || (cmd_upd_last != (head_need == CMD_BEAT_CNT_W'(1)));
    head_done = head_bad || cmd_upd_last;
  end

  // key padding is checked on the last key beat of an exact-match command
  assign body_final = (count_q + 1'b1) == need_q;
  assign body_pad_bad = (kind_q == CMD_EM) && (hdr_q.flags[FLAG_EM_WIDE] ?
      (|cmd_upd_data[AXIS_DATA_W-1:WIDE_TAIL_W]) :
      (|cmd_upd_data[AXIS_DATA_W-1:AXIS_DATA_W-NARROW_PAD_W]));
  assign body_bad = cmd_upd_last ? (!body_final || body_pad_bad) : body_final;
  assign body_done = cmd_upd_last || body_final;

  assign cmd_end = beat_take && (((state_q == CS_HEAD) && head_done) ||
                                 ((state_q == CS_BODY) && body_done));
  assign cmd_end_bad = (state_q == CS_HEAD) ? head_bad : body_bad;
  assign cmd_end_resync = !cmd_upd_last;

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CS_HEAD: begin
        if (cmd_end) state_d = CS_HOLD;
        else if (beat_take) state_d = CS_BODY;
      end
      CS_BODY: if (cmd_end) state_d = CS_HOLD;
      CS_HOLD: if (ctrl_cmd_release) state_d = resync_q ? CS_DISCARD : CS_HEAD;
      CS_DISCARD: if (beat_take && cmd_upd_last) state_d = CS_HEAD;
      default: state_d = CS_HEAD;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CS_HEAD;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // header and outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q    <= '0;
      kind_q   <= CMD_EM;
      need_q   <= '0;
      count_q  <= '0;
      bad_q    <= 1'b0;
      resync_q <= 1'b0;
    end else if (beat_take && ((state_q == CS_HEAD) || (state_q == CS_BODY))) begin
      if (state_q == CS_HEAD) begin
        hdr_q   <= hdr_in;
        kind_q  <= head_kind;
        need_q  <= head_need;
        count_q <= CMD_BEAT_CNT_W'(1);
      end else begin
        count_q <= count_q + 1'b1;
      end
      bad_q    <= cmd_end && cmd_end_bad;
      resync_q <= cmd_end && cmd_end_bad && cmd_end_resync;
    end
  end

  // beats after the header
  always_ff @(posedge clk) begin
    for (int i = 0; i < CMD_BEATS_MAX; i++) begin
      if (beat_take && (state_q == CS_BODY) && (count_q == CMD_BEAT_CNT_W'(i + 1))) begin
        beats_q[i] <= cmd_upd_data;
      end
    end
  end

  // a narrow key ignores the upper beats, so nothing needs clearing between commands
  assign cmd_em_key = hdr_q.flags[FLAG_EM_WIDE] ?
      {beats_q[2][WIDE_TAIL_W-1:0], beats_q[1], beats_q[0]} :
      {{(EM_KEY_WIDE_W - EM_KEY_NARROW_W) {1'b0}},
       beats_q[1][EM_KEY_NARROW_W-AXIS_DATA_W-1:0],
       beats_q[0]};

  assign cmd_ctrl_idle = (state_q == CS_HEAD);
  assign cmd_ctrl_head = beat_take && (state_q == CS_HEAD);
  assign cmd_ctrl_valid = (state_q == CS_HOLD);
  assign cmd_ctrl_bad = bad_q;
  assign cmd_ctrl_kind = kind_q;
  assign cmd_all_hdr = hdr_q;
  assign cmd_all_beats = beats_q;

endmodule
