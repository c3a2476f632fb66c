module kc_upd_audit_mux_bank #(
    parameter int ROW_W  = kc_pkg::EM_ROW_W,
    parameter int SLOTS  = kc_pkg::EM_SLOTS,
    parameter int SLOT_W = kc_pkg::EM_SLOT_W
) (
    // clock and reset serve the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic audit_all_active,

    input logic                         upd_req,
    input logic                         upd_write,
    input logic [ROW_W-1:0]             upd_row,
    input logic [SLOTS-1:0]             upd_wmask,
    input logic [SLOTS-1:0][SLOT_W-1:0] upd_wdata,

    input logic                         audit_req,
    input logic                         audit_write,
    input logic [ROW_W-1:0]             audit_row,
    input logic [SLOTS-1:0]             audit_wmask,
    input logic [SLOTS-1:0][SLOT_W-1:0] audit_wdata,

    output logic                         mux_tmem_req,
    output logic                         mux_tmem_write,
    output logic [ROW_W-1:0]             mux_tmem_row,
    output logic [SLOTS-1:0]             mux_tmem_wmask,
    output logic [SLOTS-1:0][SLOT_W-1:0] mux_tmem_wdata,

    input logic tmem_mux_gnt,
    input logic tmem_mux_rvalid,
    input logic tmem_mux_wdone,

    output logic tmem_upd_gnt,
    output logic tmem_upd_rvalid,
    output logic tmem_upd_wdone,
    output logic tmem_audit_gnt,
    output logic tmem_audit_rvalid,
    output logic tmem_audit_wdone
);

  // requests
  assign mux_tmem_req      = audit_all_active ? audit_req : upd_req;
  assign mux_tmem_write    = audit_all_active ? audit_write : upd_write;
  assign mux_tmem_row      = audit_all_active ? audit_row : upd_row;
  assign mux_tmem_wmask    = audit_all_active ? audit_wmask : upd_wmask;
  assign mux_tmem_wdata    = audit_all_active ? audit_wdata : upd_wdata;

  // handshakes back to the owner only
  assign tmem_upd_gnt      = tmem_mux_gnt && !audit_all_active;
  assign tmem_upd_rvalid   = tmem_mux_rvalid && !audit_all_active;
  assign tmem_upd_wdone    = tmem_mux_wdone && !audit_all_active;
  assign tmem_audit_gnt    = tmem_mux_gnt && audit_all_active;
  assign tmem_audit_rvalid = tmem_mux_rvalid && audit_all_active;
  assign tmem_audit_wdone  = tmem_mux_wdone && audit_all_active;

endmodule
