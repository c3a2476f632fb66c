module kc_upd_em_lanes
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_upd_em_state_e                        seq_all_state,
    input kc_upd_em_cmd_t                          em_all_cmd,
    input kc_em_bucket_t                           em_lanes_bucket_a,
    input kc_em_bucket_t                           em_lanes_bucket_b,
    input logic                                    em_lanes_apply_start,
    input kc_upd_em_rows_t                         plan_lanes_rows,
    input logic                [EM_BANK_IDX_W-1:0] seq_lanes_back_bank,
    input logic                [     EM_ROW_W-1:0] seq_lanes_back_row,
    input logic                                    seq_all_chain_end,
    input logic                [EM_BANK_IDX_W-1:0] seq_lanes_home_bank,
    input logic                [     EM_ROW_W-1:0] seq_lanes_home_row,
    input logic                                    seq_lanes_wr_issue,
    input kc_upd_em_chain_wr_t                     seq_lanes_wr,

    output logic                     em_ctrl_log_valid,
    output logic [EM_BANK_IDX_W-1:0] em_ctrl_log_bank,
    output logic [     EM_ROW_W-1:0] em_ctrl_log_row,
    output logic                     lanes_em_apply_idle,

    input  logic                     ctrl_em_settle_valid,
    input  logic                     ctrl_em_settle_abort,
    input  logic [EM_BANK_IDX_W-1:0] ctrl_em_settle_bank,
    input  logic [     EM_ROW_W-1:0] ctrl_em_settle_row,
    output logic                     em_ctrl_settle_ready,
    output logic                     em_ctrl_settle_idle,

    output logic       [EM_BANK_IDX_W-1:0] lanes_all_bank   [UPD_LANES],
    output logic       [     EM_ROW_W-1:0] lanes_all_row    [UPD_LANES],
    output kc_em_row_t                     lanes_all_buf    [UPD_LANES],
    output logic       [     EM_SLOTS-1:0] lanes_all_err    [UPD_LANES],
    output logic       [    UPD_LANES-1:0] lanes_all_got,
    output logic       [    UPD_LANES-1:0] lanes_seq_wr_done,

    output logic                      upd_tmem_em_mnt_req   [EM_BANKS],
    output logic                      upd_tmem_em_mnt_write [EM_BANKS],
    output logic       [EM_ROW_W-1:0] upd_tmem_em_mnt_row   [EM_BANKS],
    output logic       [EM_SLOTS-1:0] upd_tmem_em_mnt_wmask [EM_BANKS],
    output kc_em_row_t                upd_tmem_em_mnt_wdata [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_gnt   [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_rvalid[EM_BANKS],
    input  kc_em_row_t                tmem_upd_em_mnt_rdata [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] tmem_upd_em_mnt_rerr  [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_wdone [EM_BANKS]
);

  localparam int LANES = UPD_LANES;
  localparam int LANE_IDX_W = UPD_LANE_IDX_W;
  localparam int WAY_LANES = LANES / EM_WAYS;

  logic       [EM_BANK_IDX_W-1:0] lane_bank_q      [LANES];
  logic       [     EM_ROW_W-1:0] lane_row_q       [LANES];
  kc_em_row_t                     lane_buf_q       [LANES];
  logic       [     EM_SLOTS-1:0] lane_err_q       [LANES];
  logic       [        LANES-1:0] lane_rd_pend_q;
  logic       [        LANES-1:0] lane_rd_wait_q;
  logic       [        LANES-1:0] lane_got_q;
  logic       [        LANES-1:0] lane_wr_pend_q;
  logic       [        LANES-1:0] lane_wr_wait_q;
  logic       [        LANES-1:0] lane_settle_q;
  logic       [        LANES-1:0] lane_log_q;

  logic       [        LANES-1:0] lane_gnt;
  logic       [        LANES-1:0] lane_rvalid;
  logic       [        LANES-1:0] lane_wdone;
  logic       [     EM_SLOTS-1:0] lane_wmask       [LANES];
  kc_em_row_t                     lane_wdata       [LANES];
  logic       [     EM_SLOTS-1:0] lane_settle_mask [LANES];
  kc_em_row_t                     lane_settle_row  [LANES];
  logic       [        LANES-1:0] lane_settle_eval;
  logic       [     EM_SLOTS-1:0] lane_cmd_mask    [LANES];
  logic       [        LANES-1:0] lane_cmd_write;
  logic       [        LANES-1:0] lane_cmd_log;

  logic                           settle_take;
  logic       [   LANE_IDX_W-1:0] settle_lane;
  logic                           settle_lane_free;
  logic                           settle_bank_busy;
  logic                           new_tag;

  assign new_tag = ~em_all_cmd.parity;

  // lane responses by bank
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_gnt[l]    = tmem_upd_em_mnt_gnt[lane_bank_q[l]];
      lane_rvalid[l] = tmem_upd_em_mnt_rvalid[lane_bank_q[l]];
      lane_wdone[l]  = tmem_upd_em_mnt_wdone[lane_bank_q[l]];
    end
  end

  // settle or abort row update
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        logic keep;
        keep = ctrl_em_settle_abort ? (lane_buf_q[l][s].state == ST_PEND_DEL) :
            (lane_buf_q[l][s].state == ST_PEND_ADD);
        lane_settle_row[l][s] = '0;
        lane_settle_mask[l][s] = !lane_err_q[l][s] &&
            ((lane_buf_q[l][s].state == ST_PEND_ADD) || (lane_buf_q[l][s].state == ST_PEND_DEL));
        if (keep) begin
          lane_settle_row[l][s]       = lane_buf_q[l][s];
          lane_settle_row[l][s].state = ST_VALID;
          lane_settle_row[l][s].tag   = 1'b0;
        end
      end
      lane_settle_eval[l] = lane_settle_q[l] && lane_got_q[l];
    end
  end

  // new pending slots take a log row, rewrites of the transaction's own slots do not
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_cmd_mask[l] = plan_lanes_rows.del_mask[l] | plan_lanes_rows.add_mask[l] |
          plan_lanes_rows.put_mask[l] | plan_lanes_rows.clr_mask[l];
      lane_cmd_write[l] = |lane_cmd_mask[l];
      lane_cmd_log[l] = (|(plan_lanes_rows.del_mask[l] | plan_lanes_rows.add_mask[l])) ||
          (plan_lanes_rows.log_only && (l == 0));
    end
  end

  // lane write data
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (seq_all_state == EM_APPLY) begin
        lane_wmask[l] = lane_cmd_mask[l] | plan_lanes_rows.move_to[l];
        for (int s = 0; s < EM_SLOTS; s++) begin
          lane_wdata[l][s] = lane_buf_q[l][s];
          if (plan_lanes_rows.move_to[l][s]) begin
            lane_wdata[l][s] = lane_buf_q[l][plan_lanes_rows.move_from];
          end else if (plan_lanes_rows.clr_mask[l][s]) begin
            lane_wdata[l][s] = '0;
          end else if (plan_lanes_rows.del_mask[l][s]) begin
            lane_wdata[l][s].state = ST_PEND_DEL;
            lane_wdata[l][s].tag   = new_tag;
          end else if (plan_lanes_rows.add_mask[l][s] || plan_lanes_rows.put_mask[l][s]) begin
            lane_wdata[l][s].state = ST_PEND_ADD;
            lane_wdata[l][s].tag = new_tag;
            lane_wdata[l][s].gen = (l < WAY_LANES) ? em_all_cmd.gen_a : em_all_cmd.gen_b;
            lane_wdata[l][s].wide = em_all_cmd.wide;
            lane_wdata[l][s].upper = em_all_cmd.wide && s[0];
            lane_wdata[l][s].is_static = em_all_cmd.is_static;
            lane_wdata[l][s].result = em_all_cmd.result;
            lane_wdata[l][s].key       = (em_all_cmd.wide && !s[0]) ?
                em_all_cmd.key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] :
                em_all_cmd.key[EM_KEY_NARROW_W-1:0];
          end
        end
      end else if ((seq_all_state == EM_CH_WRITE) || (seq_all_state == EM_RB_WRITE)) begin
        lane_wmask[l] = (seq_lanes_wr.lane == LANE_IDX_W'(l)) ? seq_lanes_wr.wmask : '0;
        lane_wdata[l] = seq_lanes_wr.wdata;
      end else begin
        lane_wmask[l] = lane_settle_mask[l];
        lane_wdata[l] = lane_settle_row[l];
      end
    end
  end

  // maintenance ports
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      upd_tmem_em_mnt_req[b]   = 1'b0;
      upd_tmem_em_mnt_write[b] = 1'b0;
      upd_tmem_em_mnt_row[b]   = '0;
      upd_tmem_em_mnt_wmask[b] = '0;
      upd_tmem_em_mnt_wdata[b] = '0;
      for (int l = 0; l < LANES; l++) begin
        if ((lane_rd_pend_q[l] || lane_wr_pend_q[l]) && (lane_bank_q[l] == EM_BANK_IDX_W'(b))) begin
          upd_tmem_em_mnt_req[b]   = 1'b1;
          upd_tmem_em_mnt_write[b] = lane_wr_pend_q[l];
          upd_tmem_em_mnt_row[b]   = lane_row_q[l];
          upd_tmem_em_mnt_wmask[b] = lane_wr_pend_q[l] ? lane_wmask[l] : '0;
          upd_tmem_em_mnt_wdata[b] = lane_wr_pend_q[l] ? lane_wdata[l] : '0;
        end
      end
    end
  end

  // settle intake
  always_comb begin
    settle_lane      = '0;
    settle_lane_free = 1'b0;
    settle_bank_busy = 1'b0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (!lane_settle_q[l]) begin
        settle_lane      = LANE_IDX_W'(l);
        settle_lane_free = 1'b1;
      end
      if (lane_settle_q[l] && (lane_bank_q[l] == ctrl_em_settle_bank)) begin
        settle_bank_busy = 1'b1;
      end
    end
  end

  // a second settle of a row already in a lane waits for that lane, because two reads before
  // the first write would lose a settle
  assign em_ctrl_settle_ready = (seq_all_state == EM_IDLE) && settle_lane_free && !settle_bank_busy;
  assign settle_take = ctrl_em_settle_valid && em_ctrl_settle_ready;
  assign em_ctrl_settle_idle = !(|lane_settle_q);

  // lane control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_rd_pend_q <= '0;
      lane_rd_wait_q <= '0;
      lane_got_q     <= '0;
      lane_wr_pend_q <= '0;
      lane_wr_wait_q <= '0;
      lane_settle_q  <= '0;
      lane_log_q     <= '0;
      for (int l = 0; l < LANES; l++) begin
        lane_bank_q[l] <= '0;
        lane_row_q[l]  <= '0;
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (seq_all_state == EM_HASH_BUCKET) begin
          lane_bank_q[l] <= (l < WAY_LANES) ?
              {1'b0, (l == 0) ? em_lanes_bucket_a.bank_first : em_lanes_bucket_a.bank_second} :
              {1'b1, (l == WAY_LANES) ? em_lanes_bucket_b.bank_first : em_lanes_bucket_b.bank_second};
          lane_row_q[l] <= (l < WAY_LANES) ? em_lanes_bucket_a.row : em_lanes_bucket_b.row;
          lane_rd_pend_q[l] <= 1'b1;
          lane_got_q[l] <= 1'b0;
        end else if ((seq_all_state == EM_RB_ISSUE) && (l == 0)) begin
          lane_bank_q[l] <= seq_lanes_back_bank;
          lane_row_q[l] <= seq_lanes_back_row;
          lane_rd_pend_q[l] <= 1'b1;
          lane_got_q[l] <= 1'b0;
        end else if (seq_all_chain_end && (l == 0)) begin
          lane_bank_q[l] <= seq_lanes_home_bank;
          lane_row_q[l]  <= seq_lanes_home_row;
        end else if (settle_take && (settle_lane == LANE_IDX_W'(l))) begin
          lane_bank_q[l] <= ctrl_em_settle_bank;
          lane_row_q[l] <= ctrl_em_settle_row;
          lane_rd_pend_q[l] <= 1'b1;
          lane_got_q[l] <= 1'b0;
          lane_settle_q[l] <= 1'b1;
        end else begin
          if (lane_rd_pend_q[l] && lane_gnt[l]) begin
            lane_rd_pend_q[l] <= 1'b0;
            lane_rd_wait_q[l] <= 1'b1;
          end
          if (lane_rd_wait_q[l] && lane_rvalid[l]) begin
            lane_rd_wait_q[l] <= 1'b0;
            lane_got_q[l] <= 1'b1;
          end
          if (lane_settle_eval[l]) begin
            lane_got_q[l] <= 1'b0;
            if (|lane_settle_mask[l]) begin
              lane_wr_pend_q[l] <= 1'b1;
            end else begin
              lane_settle_q[l] <= 1'b0;
            end
          end
          if (em_lanes_apply_start) begin
            lane_wr_pend_q[l] <= lane_cmd_write[l];
            lane_log_q[l]     <= lane_cmd_log[l];
          end
          if (seq_lanes_wr_issue && (seq_lanes_wr.lane == LANE_IDX_W'(l))) begin
            lane_wr_pend_q[l] <= 1'b1;
          end
          if (lane_wr_pend_q[l] && lane_gnt[l]) begin
            lane_wr_pend_q[l] <= 1'b0;
            lane_wr_wait_q[l] <= 1'b1;
          end
          if (lane_wr_wait_q[l] && lane_wdone[l]) begin
            lane_wr_wait_q[l] <= 1'b0;
            lane_settle_q[l]  <= 1'b0;
          end
        end
      end
      if (em_ctrl_log_valid) begin
        lane_log_q <= lane_log_q & (lane_log_q - 1'b1);
      end
    end
  end

  // row capture
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (lane_rd_wait_q[l] && lane_rvalid[l]) begin
        lane_buf_q[l] <= tmem_upd_em_mnt_rdata[lane_bank_q[l]];
        lane_err_q[l] <= tmem_upd_em_mnt_rerr[lane_bank_q[l]];
      end
    end
  end

  // row log, one lane per cycle
  always_comb begin
    em_ctrl_log_valid = (seq_all_state == EM_APPLY) && (|lane_log_q);
    em_ctrl_log_bank  = '0;
    em_ctrl_log_row   = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_log_q[l]) begin
        em_ctrl_log_bank = lane_bank_q[l];
        em_ctrl_log_row  = lane_row_q[l];
      end
    end
  end

  assign lanes_em_apply_idle = !(|lane_wr_pend_q) && !(|lane_wr_wait_q) && !(|lane_log_q);

  assign lanes_all_bank = lane_bank_q;
  assign lanes_all_row = lane_row_q;
  assign lanes_all_buf = lane_buf_q;
  assign lanes_all_err = lane_err_q;
  assign lanes_all_got = lane_got_q;
  assign lanes_seq_wr_done = lane_wr_wait_q & lane_wdone;

endmodule
