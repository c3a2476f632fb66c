module kc_upd_lpm_port #(
    parameter  int SLOT_W = kc_pkg::L3_SLOT_W,
    parameter  int SLOTS  = kc_pkg::L3_SLOTS,
    parameter  int ROWS   = kc_pkg::L3_ROWS,
    localparam int ROW_W  = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                         lpm_port_issue,
    input  logic                         lpm_port_write,
    input  logic [ROW_W-1:0]             lpm_port_row,
    input  logic [SLOTS-1:0]             lpm_port_wmask,
    input  logic [SLOTS-1:0][SLOT_W-1:0] lpm_port_wdata,
    output logic                         port_lpm_idle,
    output logic                         port_lpm_done,
    output logic [SLOTS-1:0][SLOT_W-1:0] port_lpm_rdata,
    output logic [SLOTS-1:0]             port_lpm_rerr,

    output logic                         upd_tmem_mnt_req,
    output logic                         upd_tmem_mnt_write,
    output logic [ROW_W-1:0]             upd_tmem_mnt_row,
    output logic [SLOTS-1:0]             upd_tmem_mnt_wmask,
    output logic [SLOTS-1:0][SLOT_W-1:0] upd_tmem_mnt_wdata,
    input  logic                         tmem_upd_mnt_gnt,
    input  logic                         tmem_upd_mnt_rvalid,
    input  logic [SLOTS-1:0][SLOT_W-1:0] tmem_upd_mnt_rdata,
    input  logic [SLOTS-1:0]             tmem_upd_mnt_rerr,
    input  logic                         tmem_upd_mnt_wdone
);

  typedef enum logic [1:0] {
    PORT_IDLE,
    PORT_REQ,
    PORT_WAIT
  } port_state_e;

  port_state_e                         state_q;
  port_state_e                         state_d;
  logic                                write_q;
  logic        [ROW_W-1:0]             row_q;
  logic        [SLOTS-1:0]             wmask_q;
  logic        [SLOTS-1:0][SLOT_W-1:0] wdata_q;
  logic                                finish;

  assign finish = (state_q == PORT_WAIT) && (write_q ? tmem_upd_mnt_wdone : tmem_upd_mnt_rvalid);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PORT_IDLE: if (lpm_port_issue) state_d = PORT_REQ;
      PORT_REQ:  if (tmem_upd_mnt_gnt) state_d = PORT_WAIT;
      PORT_WAIT: if (finish) state_d = PORT_IDLE;
      default:   state_d = PORT_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PORT_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      row_q   <= '0;
    end else if ((state_q == PORT_IDLE) && lpm_port_issue) begin
      write_q <= lpm_port_write;
      row_q   <= lpm_port_row;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == PORT_IDLE) && lpm_port_issue) begin
      wmask_q <= lpm_port_wmask;
      wdata_q <= lpm_port_wdata;
    end
  end

  // read data
  always_ff @(posedge clk) begin
    if (finish && !write_q) begin
      port_lpm_rdata <= tmem_upd_mnt_rdata;
      port_lpm_rerr  <= tmem_upd_mnt_rerr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_lpm_done <= 1'b0;
    end else begin
      port_lpm_done <= finish;
    end
  end

  assign port_lpm_idle      = (state_q == PORT_IDLE);
  assign upd_tmem_mnt_req   = (state_q == PORT_REQ);
  assign upd_tmem_mnt_write = write_q;
  assign upd_tmem_mnt_row   = row_q;
  assign upd_tmem_mnt_wmask = wmask_q;
  assign upd_tmem_mnt_wdata = wdata_q;

endmodule
