module kc_host_regs_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic [AXIL_ADDR_W-1:0] s_axi_awaddr,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic [AXIL_DATA_W-1:0] s_axi_wdata,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic [            1:0] s_axi_bresp,
    input logic                   s_axi_arvalid,
    input logic                   s_axi_arready,
    input logic [AXIL_ADDR_W-1:0] s_axi_araddr,
    input logic                   s_axi_rvalid,
    input logic                   s_axi_rready,
    input logic [AXIL_DATA_W-1:0] s_axi_rdata,
    input logic [            1:0] s_axi_rresp,

    input logic tmem_host_init_done,

    input logic                     host_keybld_prof_we,
    input logic [PROFILE_IDX_W-1:0] host_keybld_prof_addr,
    input logic [              1:0] host_upd_seed_we,
    input logic [              6:0] host_upd_cuckoo_bound,
    input logic                     host_tmem_err_inj_arm,
    input logic                     tmem_host_inj_taken,
    input logic                     host_wr_err_inj_ctrl,
    input logic [              4:0] host_irq_status,
    input logic [              4:0] host_irq_mask,
    input logic                     irq,

    input logic       host_scan_enable,
    input logic [1:0] host_scan_limit,
    input logic       host_scan_peek_valid,
    input logic       host_wr_hit_win_addr,
    input logic       scan_host_peek_done,
    input logic       host_hit_win_valid
);

  localparam logic [AXIL_ADDR_W-1:0] AddrId = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] AddrVersion = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] AddrStatus = 16'h0008;

  logic [1:0] chk_aw_pend;
  logic [1:0] chk_w_pend;
  logic [1:0] chk_ar_pend;
  logic       chk_aw_take;
  logic       chk_w_take;
  logic       chk_b_take;
  logic       chk_ar_take;
  logic       chk_r_take;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic       chk_reset_seen = 1'b0;
  logic       chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // requests not yet answered
  assign chk_aw_take = s_axi_awvalid && s_axi_awready;
  assign chk_w_take  = s_axi_wvalid && s_axi_wready;
  assign chk_b_take  = s_axi_bvalid && s_axi_bready;
  assign chk_ar_take = s_axi_arvalid && s_axi_arready;
  assign chk_r_take  = s_axi_rvalid && s_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_aw_pend <= '0;
      chk_w_pend  <= '0;
      chk_ar_pend <= '0;
    end else begin
      chk_aw_pend <= chk_aw_pend + 2'(chk_aw_take) - 2'(chk_b_take);
      chk_w_pend  <= chk_w_pend + 2'(chk_w_take) - 2'(chk_b_take);
      chk_ar_pend <= chk_ar_pend + 2'(chk_ar_take) - 2'(chk_r_take);
    end
  end

  // quiet in reset and the cycle after
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!chk_reset_seen)
    !chk_live |-> !s_axi_awready && !s_axi_wready && !s_axi_arready
               && !s_axi_bvalid && !s_axi_rvalid && !irq);

  a_control_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        s_axi_awready,
        s_axi_wready,
        s_axi_arready,
        s_axi_bvalid,
        s_axi_rvalid,
        irq,
        host_keybld_prof_we,
        host_upd_seed_we
      }
  ));

  // master side holds its request
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

  // slave side holds its response
  a_b_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));

  a_resp_code :
  assert property (@(posedge clk) disable iff (!chk_live)
    (s_axi_bvalid |-> s_axi_bresp inside {2'b00, 2'b10})
    and (s_axi_rvalid |-> s_axi_rresp inside {2'b00, 2'b10}));

  // one response per request, one of each at a time
  a_write_outstanding :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_aw_pend <= 2'd1 && chk_w_pend <= 2'd1);

  a_read_outstanding :
  assert property (@(posedge clk) disable iff (!chk_live) chk_ar_pend <= 2'd1);

  a_b_has_request :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_bvalid |-> chk_aw_pend == 2'd1 && chk_w_pend == 2'd1);

  a_r_has_request :
  assert property (@(posedge clk) disable iff (!chk_live) s_axi_rvalid |-> chk_ar_pend == 2'd1);

  a_b_follows :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_aw_pend == 2'd1 && chk_w_pend == 2'd1 && !s_axi_bvalid |=> s_axi_bvalid);

  a_r_follows :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_ar_pend == 2'd1 && !s_axi_rvalid |=> s_axi_rvalid);

  // init sweep
  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!chk_live)
    s_axi_awready || s_axi_wready |-> tmem_host_init_done);

  a_sweep_reads :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_ar_take && !tmem_host_init_done |->
      s_axi_araddr inside {AddrId, AddrVersion, AddrStatus});

  // window commit no later than the response
  a_prof_commit :
  assert property (@(posedge clk) disable iff (!chk_live)
    host_keybld_prof_we |-> !s_axi_bvalid ##1 s_axi_bvalid);

  a_prof_addr_known :
  assert property (@(posedge clk) disable iff (!chk_live) host_keybld_prof_we |-> !$isunknown(
      host_keybld_prof_addr
  ));

  // configuration outputs
  a_seed_we_onehot :
  assert property (@(posedge clk) disable iff (!chk_live) $onehot0(host_upd_seed_we));

  a_cuckoo_bound :
  assert property (@(posedge clk) disable iff (!chk_live)
    host_upd_cuckoo_bound <= 7'(CUCKOO_BOUND_MAX));

  a_inj_disarm :
  assert property (@(posedge clk) disable iff (!chk_live)
    tmem_host_inj_taken && !host_wr_err_inj_ctrl |=> !host_tmem_err_inj_arm);

  // aging settings and the hit-bit window
  a_aging_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {host_scan_enable, host_scan_limit, host_scan_peek_valid}
  ));

  a_aging_limit :
  assert property (@(posedge clk) disable iff (!chk_live) host_scan_limit != 2'd0);

  a_peek_from_write :
  assert property (@(posedge clk) disable iff (!chk_live) host_scan_peek_valid == $past(
      host_wr_hit_win_addr
  ));

  a_hit_win_valid_from_done :
  assert property (@(posedge clk) disable iff (!chk_live) host_hit_win_valid && !$past(
      host_hit_win_valid
  ) |-> $past(
      scan_host_peek_done
  ));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!chk_live) irq == $past(
      |(host_irq_status & host_irq_mask)
  ));

endmodule
