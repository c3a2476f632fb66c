module kc_upd_lpm_settle
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        lpm_settle_enable,
    input  logic        ctrl_lpm_settle_valid,
    input  logic        ctrl_all_settle_abort,
    input  kc_txn_row_t ctrl_all_settle_row,
    output logic        lpm_ctrl_settle_ready,
    output logic        lpm_ctrl_settle_idle,
    input  logic        ctrl_all_txn_settle,
    input  logic        ctrl_all_txn_abort,

    input logic                             alloc_settle_event,
    input logic [L2_BANKS-1:0][L2_ROWS-1:0] alloc_settle_l2_free_d,
    input logic [L2_BANKS-1:0][L2_ROWS-1:0] alloc_settle_l2_free_q,
    input logic [ L3_ROWS-1:0]              alloc_settle_l3_free_d[L3_HALVES],
    input logic [ L3_ROWS-1:0]              alloc_settle_l3_free_q[L3_HALVES],

    output logic                settle_l2_issue[L2_BANKS],
    output logic [L2_ROW_W-1:0] settle_l2_row  [L2_BANKS],
    input  logic [L2_BANKS-1:0] l2_settle_idle,
    input  logic [L2_BANKS-1:0] l2_settle_done,

    output logic                           settle_l3_issue[L3_HALVES],
    output logic                           settle_l3_write[L3_HALVES],
    output logic           [ L3_ROW_W-1:0] settle_l3_row  [L3_HALVES],
    output logic           [ L3_SLOTS-1:0] settle_l3_wmask[L3_HALVES],
    output kc_lpm_l3_row_t                 settle_l3_wdata[L3_HALVES],
    input  logic           [L3_HALVES-1:0] l3_settle_idle,
    input  logic                           l3_settle_done [L3_HALVES],
    input  kc_lpm_l3_row_t                 l3_settle_rdata[L3_HALVES],
    input  logic           [ L3_SLOTS-1:0] l3_settle_rerr [L3_HALVES],

    output logic                               settle_vrf_issue,
    output logic                               settle_vrf_write,
    output logic            [       VRF_W-1:0] settle_vrf_row,
    output logic            [VRF_FAMILIES-1:0] settle_vrf_wmask,
    output kc_lpm_vrf_row_t                    settle_vrf_wdata,
    input  logic                               vrf_settle_done,
    input  kc_lpm_vrf_row_t                    vrf_settle_rdata,
    input  logic            [VRF_FAMILIES-1:0] vrf_settle_rerr
);

  localparam int LANES = L3_HALVES + 1;
  localparam int VRF_LANE = L3_HALVES;

  typedef enum logic [1:0] {
    LANE_IDLE,
    LANE_READ,
    LANE_WRITE
  } lane_state_e;

  lane_state_e                        lane_state_q   [    LANES];
  logic            [       LANES-1:0] lane_abort_q;
  logic            [    L3_ROW_W-1:0] lane_row_q     [    LANES];
  logic            [       LANES-1:0] lane_take;
  logic            [       LANES-1:0] lane_done;
  logic            [       LANES-1:0] lane_write_go;
  logic            [       LANES-1:0] lane_idle;
  logic            [       LANES-1:0] row_lane;
  logic                               row_known;
  logic            [       LANES-1:0] lane_open;

  // clearing of freed rows
  logic                               clear_window_q;
  logic                               clear_enable;
  logic                               clear_done;
  // no settle lane shares an l2 port
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    L2_BANKS-1:0] l2_clear_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [    L2_BANKS-1:0] l2_clear_empty;
  logic            [   L3_HALVES-1:0] l3_clear_issue;
  logic            [    L3_ROW_W-1:0] l3_clear_row   [L3_HALVES];
  logic            [   L3_HALVES-1:0] l3_clear_grant;
  logic            [   L3_HALVES-1:0] l3_clear_busy;
  logic            [   L3_HALVES-1:0] l3_clear_empty;

  kc_lpm_l3_row_t                     l3_next        [L3_HALVES];
  logic            [    L3_SLOTS-1:0] l3_mask        [L3_HALVES];
  kc_lpm_vrf_row_t                    vrf_next;
  logic            [VRF_FAMILIES-1:0] vrf_mask;

  // lane of the offered row
  always_comb begin
    row_lane = '0;
    for (int h = 0; h < L3_HALVES; h++) begin
      row_lane[h] = (ctrl_all_settle_row.table_id == TBL_L3) &&
          (ctrl_all_settle_row.bank[0] == 1'(h));
    end
    row_lane[VRF_LANE] = (ctrl_all_settle_row.table_id == TBL_VRF);
    row_known = |row_lane;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_idle
    assign lane_idle[l] = (lane_state_q[l] == LANE_IDLE);
  end

  // an l3 lane waits while the clearing write of its half holds the port
  assign lane_open = lane_idle & {1'b1, ~l3_clear_busy};

  // rows of other tables carry nothing to settle and are taken at once
  assign lpm_ctrl_settle_ready = lpm_settle_enable && (!row_known || |(row_lane & lane_open));
  assign lpm_ctrl_settle_idle = (&lane_idle) && !clear_window_q && !ctrl_all_txn_settle &&
      !ctrl_all_txn_abort;
  assign lane_take = (ctrl_lpm_settle_valid && lpm_ctrl_settle_ready) ? row_lane : '0;

  // settled l3 rows
  always_comb begin
    for (int h = 0; h < L3_HALVES; h++) begin
      l3_next[h] = l3_settle_rdata[h];
      l3_mask[h] = '0;
      for (int s = 0; s < L3_SLOTS; s++) begin
        kc_state_e state;
        state = l3_settle_rdata[h][s].state;
        if (!l3_settle_rerr[h][s] && ((state == ST_PEND_ADD) || (state == ST_PEND_DEL))) begin
          l3_mask[h][s] = 1'b1;
          if ((state == ST_PEND_ADD) != lane_abort_q[h]) begin
            l3_next[h][s].state = ST_VALID;
            l3_next[h][s].tag   = 1'b0;
          end else begin
            l3_next[h][s] = '0;
          end
        end
      end
    end
  end

  // settled vrf defaults
  always_comb begin
    vrf_next = vrf_settle_rdata;
    vrf_mask = '0;
    for (int f = 0; f < VRF_FAMILIES; f++) begin
      if (!vrf_settle_rerr[f] && vrf_settle_rdata[f].next_pending) begin
        vrf_mask[f] = 1'b1;
        if (!lane_abort_q[VRF_LANE]) begin
          vrf_next[f].cur_valid   = vrf_settle_rdata[f].next_valid;
          vrf_next[f].cur_nexthop = vrf_settle_rdata[f].next_nexthop;
        end
        vrf_next[f].next_pending = 1'b0;
        vrf_next[f].next_tag     = 1'b0;
        vrf_next[f].next_valid   = 1'b0;
        vrf_next[f].next_nexthop = '0;
      end
    end
  end

  assign lane_done = {vrf_settle_done, l3_settle_done[1], l3_settle_done[0]};

  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3_write
    assign lane_write_go[h] = (lane_state_q[h] == LANE_READ) && lane_done[h] && (l3_mask[h] != '0);
  end
  assign lane_write_go[VRF_LANE] = (lane_state_q[VRF_LANE] == LANE_READ) && lane_done[VRF_LANE] &&
      (vrf_mask != '0);

  // lane sequence
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_state_q[l] <= LANE_IDLE;
        lane_abort_q[l] <= 1'b0;
        lane_row_q[l]   <= '0;
      end else begin
        unique case (lane_state_q[l])
          LANE_IDLE: begin
            if (lane_take[l]) begin
              lane_state_q[l] <= LANE_READ;
              lane_abort_q[l] <= ctrl_all_settle_abort;
              lane_row_q[l]   <= ctrl_all_settle_row.row;
            end
          end
          LANE_READ: begin
            if (lane_done[l]) begin
              lane_state_q[l] <= lane_write_go[l] ? LANE_WRITE : LANE_IDLE;
            end
          end
          LANE_WRITE: begin
            if (lane_done[l]) begin
              lane_state_q[l] <= LANE_IDLE;
            end
          end
          default: lane_state_q[l] <= LANE_IDLE;
        endcase
      end
    end
  end

  // freed rows are cleared after the transaction ends, before the settle reports idle, because a row freed
  // at settle is read by lookups of the old epoch until then
  assign clear_done = (&l2_clear_empty) && (&l3_clear_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_window_q <= 1'b0;
    end else if (ctrl_all_txn_settle || ctrl_all_txn_abort) begin
      clear_window_q <= 1'b1;
    end else if (clear_window_q && clear_done) begin
      clear_window_q <= 1'b0;
    end
  end

  assign clear_enable = clear_window_q && lpm_settle_enable;

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_clear
    kc_upd_lpm_clear #(
        .ROWS   (L2_ROWS),
        .GROUP_W(16)
    ) u_clear (
        .clk                (clk),
        .rst_n              (rst_n),
        .settle_clear_enable(clear_enable),
        .settle_clear_grant (l2_settle_idle[b]),
        .alloc_clear_event  (alloc_settle_event),
        .alloc_clear_free_d (alloc_settle_l2_free_d[b]),
        .alloc_clear_free_q (alloc_settle_l2_free_q[b]),
        .clear_port_issue   (settle_l2_issue[b]),
        .clear_port_row     (settle_l2_row[b]),
        .port_clear_done    (l2_settle_done[b]),
        .clear_settle_busy  (l2_clear_busy[b]),
        .clear_settle_empty (l2_clear_empty[b])
    );
  end

  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3_clear
    assign l3_clear_grant[h] = lane_idle[h] && !lane_take[h] && l3_settle_idle[h];

    kc_upd_lpm_clear #(
        .ROWS   (L3_ROWS),
        .GROUP_W(64)
    ) u_clear (
        .clk                (clk),
        .rst_n              (rst_n),
        .settle_clear_enable(clear_enable),
        .settle_clear_grant (l3_clear_grant[h]),
        .alloc_clear_event  (alloc_settle_event),
        .alloc_clear_free_d (alloc_settle_l3_free_d[h]),
        .alloc_clear_free_q (alloc_settle_l3_free_q[h]),
        .clear_port_issue   (l3_clear_issue[h]),
        .clear_port_row     (l3_clear_row[h]),
        .port_clear_done    (l3_settle_done[h]),
        .clear_settle_busy  (l3_clear_busy[h]),
        .clear_settle_empty (l3_clear_empty[h])
    );
  end

  // port requests, a clearing write puts the empty encoding in every slot
  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3_port
    assign settle_l3_issue[h] = lane_take[h] || lane_write_go[h] || l3_clear_issue[h];
    assign settle_l3_write[h] = lane_write_go[h] || l3_clear_issue[h];
    assign settle_l3_row[h]   = lane_take[h] ? ctrl_all_settle_row.row :
        (l3_clear_issue[h] ? l3_clear_row[h] : lane_row_q[h]);
    assign settle_l3_wmask[h] = l3_clear_issue[h] ? '1 : l3_mask[h];
    assign settle_l3_wdata[h] = l3_clear_issue[h] ? '0 : l3_next[h];
  end

  assign settle_vrf_issue = lane_take[VRF_LANE] || lane_write_go[VRF_LANE];
  assign settle_vrf_write = lane_write_go[VRF_LANE];
  assign settle_vrf_row   = lane_take[VRF_LANE] ? VRF_W'(ctrl_all_settle_row.row) :
      VRF_W'(lane_row_q[VRF_LANE]);
  assign settle_vrf_wmask = vrf_mask;
  assign settle_vrf_wdata = vrf_next;

endmodule
