module kc_upd_acl_settle
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        acl_settle_enable,
    input  logic        ctrl_acl_settle_valid,
    input  logic        ctrl_all_settle_abort,
    // the table id and the upper row bits are the controller's
    // verilator lint_off UNUSEDSIGNAL
    input  kc_txn_row_t ctrl_all_settle_row,
    // verilator lint_on UNUSEDSIGNAL
    output logic        acl_ctrl_settle_ready,
    output logic        acl_ctrl_settle_idle,

    output logic                        settle_rows_req        [ACL_BANKS],
    output logic                        settle_rows_write      [ACL_BANKS],
    output logic        [ACL_ROW_W-1:0] settle_rows_row        [ACL_BANKS],
    output logic        [ACL_SLOTS-1:0] settle_rows_wmask      [ACL_BANKS],
    output kc_acl_row_t                 settle_rows_wdata      [ACL_BANKS],
    input  logic                        rows_settle_gnt        [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_rvalid[ACL_BANKS],
    input  kc_acl_row_t                 tmem_upd_acl_mnt_rdata [ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr  [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_wdone [ACL_BANKS],

    output logic [ACL_FREE_W-1:0] settle_cfg_dec[ACL_BANKS]
);

  localparam int LANES = ACL_SETTLE_LANES;
  localparam int LANE_IDX_W = ACL_SETTLE_LANE_IDX_W;

  typedef enum logic [2:0] {
    LANE_IDLE,
    LANE_READ,
    LANE_WAIT,
    LANE_EVAL,
    LANE_WRITE,
    LANE_WDONE
  } lane_state_e;

  lane_state_e                      lane_state_q [LANES];
  logic        [ACL_BANK_IDX_W-1:0] lane_bank_q  [LANES];
  logic        [     ACL_ROW_W-1:0] lane_row_q   [LANES];
  logic                             lane_abort_q [LANES];
  kc_acl_row_t                      lane_buf_q   [LANES];
  logic        [     ACL_SLOTS-1:0] lane_err_q   [LANES];
  logic        [     ACL_SLOTS-1:0] lane_mask_q  [LANES];

  kc_acl_row_t                      lane_new_row [LANES];
  logic        [     ACL_SLOTS-1:0] lane_new_mask[LANES];
  logic        [    ACL_FREE_W-1:0] lane_emptied [LANES];
  logic        [         LANES-1:0] lane_gnt;
  logic        [         LANES-1:0] lane_rvalid;
  logic        [         LANES-1:0] lane_wdone;

  logic                             take;
  logic        [    LANE_IDX_W-1:0] take_lane;
  logic                             lane_free;
  logic                             bank_busy;

  // settled or restored row image, uncorrectable slots untouched
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_new_row[l]  = lane_buf_q[l];
      lane_new_mask[l] = '0;
      lane_emptied[l]  = '0;
      for (int s = 0; s < ACL_SLOTS; s++) begin
        if (!lane_err_q[l][s] && (lane_buf_q[l][s].state inside {ST_PEND_ADD, ST_PEND_DEL})) begin
          lane_new_mask[l][s] = 1'b1;
          if ((lane_buf_q[l][s].state == ST_PEND_ADD) != lane_abort_q[l]) begin
            lane_new_row[l][s].state = ST_VALID;
            lane_new_row[l][s].tag   = 1'b0;
          end else begin
            lane_new_row[l][s] = '0;
            lane_emptied[l]    = lane_emptied[l] + 1'b1;
          end
        end
      end
      lane_gnt[l]    = rows_settle_gnt[lane_bank_q[l]];
      lane_rvalid[l] = tmem_upd_acl_mnt_rvalid[lane_bank_q[l]];
      lane_wdone[l]  = tmem_upd_acl_mnt_wdone[lane_bank_q[l]];
    end
  end

  // intake; one row per bank at a time, so a second settle of a row reads what the first wrote
  always_comb begin
    take_lane = '0;
    lane_free = 1'b0;
    bank_busy = 1'b0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_state_q[l] == LANE_IDLE) begin
        take_lane = LANE_IDX_W'(l);
        lane_free = 1'b1;
      end else if (lane_bank_q[l] == ctrl_all_settle_row.bank) begin
        bank_busy = 1'b1;
      end
    end
  end

  assign acl_ctrl_settle_ready = acl_settle_enable && lane_free && !bank_busy;
  assign take = ctrl_acl_settle_valid && acl_ctrl_settle_ready;

  always_comb begin
    acl_ctrl_settle_idle = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (lane_state_q[l] != LANE_IDLE) begin
        acl_ctrl_settle_idle = 1'b0;
      end
    end
  end

  // lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        lane_state_q[l] <= LANE_IDLE;
        lane_bank_q[l]  <= '0;
        lane_row_q[l]   <= '0;
        lane_abort_q[l] <= 1'b0;
        lane_mask_q[l]  <= '0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        unique case (lane_state_q[l])
          LANE_IDLE: begin
            if (take && (take_lane == LANE_IDX_W'(l))) begin
              lane_state_q[l] <= LANE_READ;
              lane_bank_q[l]  <= ctrl_all_settle_row.bank;
              lane_row_q[l]   <= ctrl_all_settle_row.row[ACL_ROW_W-1:0];
              lane_abort_q[l] <= ctrl_all_settle_abort;
            end
          end
          LANE_READ: if (lane_gnt[l]) lane_state_q[l] <= LANE_WAIT;
          LANE_WAIT: if (lane_rvalid[l]) lane_state_q[l] <= LANE_EVAL;
          LANE_EVAL: begin
            lane_mask_q[l]  <= lane_new_mask[l];
            lane_state_q[l] <= (lane_new_mask[l] != '0) ? LANE_WRITE : LANE_IDLE;
          end
          LANE_WRITE: if (lane_gnt[l]) lane_state_q[l] <= LANE_WDONE;
          LANE_WDONE: if (lane_wdone[l]) lane_state_q[l] <= LANE_IDLE;
          default: lane_state_q[l] <= LANE_IDLE;
        endcase
      end
    end
  end

  // row buffers, rewritten in place with the new image before the write
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if ((lane_state_q[l] == LANE_WAIT) && lane_rvalid[l]) begin
        lane_buf_q[l] <= tmem_upd_acl_mnt_rdata[lane_bank_q[l]];
        lane_err_q[l] <= tmem_upd_acl_mnt_rerr[lane_bank_q[l]];
      end else if (lane_state_q[l] == LANE_EVAL) begin
        lane_buf_q[l] <= lane_new_row[l];
      end
    end
  end

  // bank ports and count updates, at most one lane per bank
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      settle_rows_req[b]   = 1'b0;
      settle_rows_write[b] = 1'b0;
      settle_rows_row[b]   = '0;
      settle_rows_wmask[b] = '0;
      settle_rows_wdata[b] = '0;
      settle_cfg_dec[b]    = '0;
      for (int l = 0; l < LANES; l++) begin
        if ((lane_state_q[l] != LANE_IDLE) && (lane_bank_q[l] == ACL_BANK_IDX_W'(b))) begin
          settle_rows_req[b]   = (lane_state_q[l] == LANE_READ) || (lane_state_q[l] == LANE_WRITE);
          settle_rows_write[b] = (lane_state_q[l] == LANE_WRITE);
          settle_rows_row[b]   = lane_row_q[l];
          settle_rows_wmask[b] = (lane_state_q[l] == LANE_WRITE) ? lane_mask_q[l] : '0;
          settle_rows_wdata[b] = lane_buf_q[l];
          settle_cfg_dec[b]    = (lane_state_q[l] == LANE_EVAL) ? lane_emptied[l] : '0;
        end
      end
    end
  end

endmodule
