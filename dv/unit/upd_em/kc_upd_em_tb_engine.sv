module kc_upd_em_tb_engine
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
#(
    parameter longint unsigned SEED = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                                             ctrl_x_start,
    input  kc_cmd_hdr_t                                      ctrl_all_hdr,
    input  logic        [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] ctrl_all_beats,
    input  logic                                             ctrl_all_parity,
    input  logic        [  LOG_SPACE_W-1:0]                  ctrl_all_log_space,
    output logic                                             x_ctrl_done,
    output kc_rcode_e                                        x_ctrl_code,
    output logic                                             x_ctrl_change,
    output logic                                             x_ctrl_log_valid,
    output kc_txn_row_t                                      x_ctrl_log_row,

    input  logic        ctrl_x_settle_valid,
    input  logic        ctrl_all_settle_abort,
    input  kc_txn_row_t ctrl_all_settle_row,
    output logic        x_ctrl_settle_ready,
    output logic        x_ctrl_settle_idle
);

  import kc_upd_em_tb_pkg::*;

  // script in arg: [3:0] rows to log, [11:8] code, [12] change, [18:16] table, [23:19] bank
  tb_rng                                            rng;
  int unsigned                                      starts;
  kc_cmd_hdr_t                                      start_hdr   [$];
  logic        [CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] start_beats [$];
  bit                                               start_parity[$];
  int unsigned                                      start_space [$];
  tb_settled_t                                      settled     [$];

  int                                               busy_cycles;
  int                                               rows_left;
  int                                               row_index;
  int                                               hold_cycles;
  bit                                               running;

  initial begin
    rng         = new(SEED);
    starts      = 0;
    running     = 1'b0;
    hold_cycles = 0;
  end

  function automatic kc_txn_row_t script_row(kc_cmd_hdr_t hdr, int index);
    kc_txn_row_t r;
    r.table_id = kc_table_e'(hdr.arg[18:16]);
    r.bank     = 5'(hdr.arg[23:19] + 5'(index));
    r.row      = 13'(hdr.cookie[12:0] + 13'(index));
    return r;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_ctrl_done         <= 1'b0;
      x_ctrl_code         <= RC_OK;
      x_ctrl_change       <= 1'b0;
      x_ctrl_log_valid    <= 1'b0;
      x_ctrl_log_row      <= '0;
      x_ctrl_settle_ready <= 1'b0;
      x_ctrl_settle_idle  <= 1'b1;
      running = 1'b0;
    end else begin
      x_ctrl_done      <= 1'b0;
      x_ctrl_log_valid <= 1'b0;
      if (ctrl_x_start) begin
        starts++;
        start_hdr.push_back(ctrl_all_hdr);
        start_beats.push_back(ctrl_all_beats);
        start_parity.push_back(ctrl_all_parity);
        start_space.push_back(int'(ctrl_all_log_space));
        running = 1'b1;
        row_index = 0;
        rows_left   = (ctrl_all_hdr.arg[12] && (ctrl_all_hdr.arg[11:8] == 4'(RC_OK)) &&
                       (int'(ctrl_all_hdr.arg[3:0]) <= int'(ctrl_all_log_space))) ?
            int'(ctrl_all_hdr.arg[3:0]) : 0;
        busy_cycles = 1 + int'(rng.below(6));
      end else if (running) begin
        if ((rows_left > 0) && rng.chance(70)) begin
          x_ctrl_log_valid <= 1'b1;
          x_ctrl_log_row   <= script_row(ctrl_all_hdr, row_index);
          row_index++;
          rows_left--;
        end else if ((rows_left == 0) && (busy_cycles-- <= 0)) begin
          running = 1'b0;
          x_ctrl_done <= 1'b1;
          if (int'(ctrl_all_hdr.arg[3:0]) > int'(ctrl_all_log_space)) begin
            x_ctrl_code   <= RC_TXN_TOO_LARGE;
            x_ctrl_change <= 1'b0;
          end else begin
            x_ctrl_code   <= kc_rcode_e'(ctrl_all_hdr.arg[11:8]);
            x_ctrl_change <= ctrl_all_hdr.arg[12];
          end
        end
      end

      // a settle row takes a few cycles, with idle low meanwhile
      if (ctrl_x_settle_valid && x_ctrl_settle_ready) begin
        settled.push_back('{row: ctrl_all_settle_row, abort: ctrl_all_settle_abort});
        hold_cycles = 1 + int'(rng.below(4));
        x_ctrl_settle_idle  <= 1'b0;
        x_ctrl_settle_ready <= 1'b0;
      end else if (hold_cycles > 0) begin
        hold_cycles--;
        if (hold_cycles == 0) x_ctrl_settle_idle <= 1'b1;
      end else begin
        x_ctrl_settle_ready <= rng.chance(60);
      end
    end
  end

endmodule
