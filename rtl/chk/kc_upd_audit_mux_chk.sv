module kc_upd_audit_mux_chk (
    input logic clk,
    input logic rst_n,

    input logic audit_all_active,

    input logic upd_req,
    input logic upd_write,
    input logic audit_req,
    input logic audit_write,

    input logic tmem_mux_gnt,
    input logic tmem_mux_rvalid,
    input logic tmem_mux_wdone,
    input logic tmem_upd_gnt,
    input logic tmem_upd_rvalid,
    input logic tmem_upd_wdone,
    input logic tmem_audit_gnt,
    input logic tmem_audit_rvalid,
    input logic tmem_audit_wdone
);

  logic upd_take;
  logic audit_take;
  logic upd_write_busy;
  logic audit_write_busy;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  logic chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  assign upd_take   = upd_req && tmem_upd_gnt;
  assign audit_take = audit_req && tmem_audit_gnt;

  // row writes in flight per owner, until the bank's wdone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_write_busy <= 1'b0;
    end else if ((upd_take && upd_write) || tmem_mux_wdone) begin
      upd_write_busy <= upd_take && upd_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      audit_write_busy <= 1'b0;
    end else if ((audit_take && audit_write) || tmem_mux_wdone) begin
      audit_write_busy <= audit_take && audit_write;
    end
  end

  // the owner keeps the port until its accesses have returned
  a_engine_quiet :
  assert property (@(posedge clk) disable iff (!chk_live) audit_all_active |-> !upd_req);

  a_audit_quiet :
  assert property (@(posedge clk) disable iff (!chk_live) !audit_all_active |-> !audit_req);

  a_engine_read_returns :
  assert property (@(posedge clk) disable iff (!chk_live) upd_take && !upd_write |-> ##3
                                                                                      !audit_all_active);

  a_audit_read_returns :
  assert property (@(posedge clk) disable iff (!chk_live) audit_take && !audit_write |-> ##3
                                                                                          audit_all_active);

  a_engine_write_returns :
  assert property (@(posedge clk) disable iff (!chk_live) upd_write_busy |-> !audit_all_active);

  a_audit_write_returns :
  assert property (@(posedge clk) disable iff (!chk_live) audit_write_busy |-> audit_all_active);

  // handshakes reach exactly one owner
  a_gnt_split :
  assert property (@(posedge clk) disable iff (!chk_live)
    tmem_mux_gnt == (tmem_upd_gnt || tmem_audit_gnt) && !(tmem_upd_gnt && tmem_audit_gnt));

  a_rvalid_split :
  assert property (@(posedge clk) disable iff (!chk_live)
    tmem_mux_rvalid == (tmem_upd_rvalid || tmem_audit_rvalid) &&
        !(tmem_upd_rvalid && tmem_audit_rvalid));

  a_wdone_split :
  assert property (@(posedge clk) disable iff (!chk_live)
    tmem_mux_wdone == (tmem_upd_wdone || tmem_audit_wdone) &&
        !(tmem_upd_wdone && tmem_audit_wdone));

endmodule
