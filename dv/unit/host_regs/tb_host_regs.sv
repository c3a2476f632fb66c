module tb_host_regs;
  import kc_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic s_axi_awvalid, s_axi_awready, s_axi_wvalid, s_axi_wready, s_axi_bvalid, s_axi_bready;
  logic s_axi_arvalid, s_axi_arready, s_axi_rvalid, s_axi_rready;
  logic [15:0] s_axi_awaddr, s_axi_araddr;
  logic [31:0] s_axi_wdata, s_axi_rdata;
  logic [1:0] s_axi_bresp, s_axi_rresp;
  logic [1:0] host_upd_seed_we;
  logic [31:0] host_upd_seed_wdata;
  logic [6:0] host_upd_cuckoo_bound;
  kc_err_inj_t host_tmem_err_inj;
  kc_evt_t all_host_evt;
  logic host_scan_enable;
  logic [1:0] host_scan_limit;
  logic [31:0] host_scan_interval;
  logic host_scan_peek_valid, host_scan_peek_stash;
  logic [12:0] host_scan_peek_addr;
  logic scan_host_peek_done = 1'b0;
  logic [11:0] scan_host_peek_data = '0;
  logic [13:0] scan_host_cursor = 14'd8200;
  logic [15:0] scan_host_passes = 16'h00a5;
  logic [L3_ROW_W-1:0] lpm_host_split = 13'd4321;
  logic host_aclhit_rd_valid, host_aclhit_rd_clear;
  logic [8:0] host_aclhit_rd_word;
  logic aclhit_host_rd_done = 1'b0;
  logic [31:0] aclhit_host_rd_data = '0;
  logic host_keybld_prof_we;
  logic [PROFILE_IDX_W-1:0] host_keybld_prof_addr;
  kc_profile_t host_keybld_prof_wdata;
  kc_range_cfg_t host_keybld_range_cfg[RANGE_N];
  logic irq;

  kc_host_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axi_awvalid           (s_axi_awvalid),
      .s_axi_awready           (s_axi_awready),
      .s_axi_awaddr            (s_axi_awaddr),
      .s_axi_awprot            (3'b000),
      .s_axi_wvalid            (s_axi_wvalid),
      .s_axi_wready            (s_axi_wready),
      .s_axi_wdata             (s_axi_wdata),
      .s_axi_wstrb             (4'hf),
      .s_axi_bvalid            (s_axi_bvalid),
      .s_axi_bready            (s_axi_bready),
      .s_axi_bresp             (s_axi_bresp),
      .s_axi_arvalid           (s_axi_arvalid),
      .s_axi_arready           (s_axi_arready),
      .s_axi_araddr            (s_axi_araddr),
      .s_axi_arprot            (3'b000),
      .s_axi_rvalid            (s_axi_rvalid),
      .s_axi_rready            (s_axi_rready),
      .s_axi_rdata             (s_axi_rdata),
      .s_axi_rresp             (s_axi_rresp),
      .tmem_host_init_done     (1'b1),
      .upd_host_busy           (1'b0),
      .upd_host_txn_open       (1'b0),
      .upd_host_rehash_active  (1'b0),
      .upd_host_rehash_paused  (1'b0),
      .upd_host_rehash_way     (1'b0),
      .upd_host_rehash_cursor  ('0),
      .cmd_host_empty          (1'b1),
      .rcpt_host_full          (1'b0),
      .upd_host_epoch          ('0),
      .upd_host_em_count       ('0),
      .upd_host_seed_a         ('0),
      .upd_host_seed_b         ('0),
      .host_upd_seed_we        (host_upd_seed_we),
      .host_upd_seed_wdata     (host_upd_seed_wdata),
      .host_upd_cuckoo_bound   (host_upd_cuckoo_bound),
      .tmem_host_ecc_event     ('0),
      .tmem_host_ecc_corr_any  (1'b0),
      .tmem_host_ecc_uncorr_any(1'b0),
      .hitmem_host_hit_drop    (1'b0),
      .host_tmem_err_inj       (host_tmem_err_inj),
      .tmem_host_inj_taken     (1'b0),
      .all_host_evt            (all_host_evt),
      .host_scan_enable        (host_scan_enable),
      .host_scan_limit         (host_scan_limit),
      .host_scan_interval      (host_scan_interval),
      .host_scan_peek_valid    (host_scan_peek_valid),
      .host_scan_peek_stash    (host_scan_peek_stash),
      .host_scan_peek_addr     (host_scan_peek_addr),
      .scan_host_peek_done     (scan_host_peek_done),
      .scan_host_peek_data     (scan_host_peek_data),
      .scan_host_cursor        (scan_host_cursor),
      .scan_host_passes        (scan_host_passes),
      .lpm_host_split          (lpm_host_split),
      .host_aclhit_rd_valid    (host_aclhit_rd_valid),
      .host_aclhit_rd_clear    (host_aclhit_rd_clear),
      .host_aclhit_rd_word     (host_aclhit_rd_word),
      .aclhit_host_rd_done     (aclhit_host_rd_done),
      .aclhit_host_rd_data     (aclhit_host_rd_data),
      .host_keybld_prof_we     (host_keybld_prof_we),
      .host_keybld_prof_addr   (host_keybld_prof_addr),
      .host_keybld_prof_wdata  (host_keybld_prof_wdata),
      .host_keybld_range_cfg   (host_keybld_range_cfg),
      .irq                     (irq)
  );

  int fails = 0;

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      fails++;
      $display("FAIL %s: got %h want %h", what, got, want);
    end
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = addr;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = data;
    s_axi_bready  = 1'b1;
    do @(posedge clk); while (!(s_axi_awready && s_axi_wready));
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid  = 1'b0;
    while (!s_axi_bvalid) @(negedge clk);
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = addr;
    s_axi_rready  = 1'b1;
    do @(posedge clk); while (!s_axi_arready);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    while (!s_axi_rvalid) @(negedge clk);
    data = s_axi_rdata;
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  // a window read answered by a stand-in scan a few cycles after the request
  int peek_seen = 0;
  logic [12:0] peek_addr_seen;
  logic peek_stash_seen;
  initial begin
    forever begin
      @(posedge clk);
      if (host_scan_peek_valid) begin
        peek_seen++;
        peek_addr_seen  = host_scan_peek_addr;
        peek_stash_seen = host_scan_peek_stash;
        repeat (5) @(posedge clk);
        @(negedge clk);
        scan_host_peek_done = 1'b1;
        scan_host_peek_data = 12'h5a3 ^ 12'(peek_addr_seen);
        @(negedge clk);
        scan_host_peek_done = 1'b0;
      end
    end
  end

  // an acl window read answered by a stand-in bit store after a set delay
  function automatic logic [31:0] acl_word_value(input logic [8:0] word);
    return {word, 7'h35, ~word, 7'h4a};
  endfunction

  int acl_seen = 0;
  int acl_delay = 2;
  logic [8:0] acl_word_seen;
  logic acl_clear_seen;
  initial begin
    forever begin
      @(posedge clk);
      if (host_aclhit_rd_valid) begin
        acl_seen++;
        acl_word_seen  = host_aclhit_rd_word;
        acl_clear_seen = host_aclhit_rd_clear;
        repeat (acl_delay - 1) @(posedge clk);
        @(negedge clk);
        aclhit_host_rd_done = 1'b1;
        aclhit_host_rd_data = acl_word_value(acl_word_seen);
        @(negedge clk);
        aclhit_host_rd_done = 1'b0;
      end
    end
  end

  initial begin
    logic [31:0] r;
    s_axi_awvalid = 0;
    s_axi_wvalid  = 0;
    s_axi_bready  = 0;
    s_axi_arvalid = 0;
    s_axi_rready  = 0;
    s_axi_awaddr  = '0;
    s_axi_araddr  = '0;
    s_axi_wdata   = '0;
    all_host_evt  = '0;
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // reset values
    axi_read(16'h0058, r);
    check("AGING_CTRL reset", r, 32'h0000_0030);
    axi_read(16'h005c, r);
    check("AGING_INTERVAL reset", r, 32'h0001_0000);
    check("scan enable reset", 32'(host_scan_enable), 0);
    check("scan limit reset", 32'(host_scan_limit), 3);

    // settings reach the scan
    axi_write(16'h0058, 32'h0000_0021);
    axi_read(16'h0058, r);
    check("AGING_CTRL", r, 32'h0000_0021);
    check("scan enable", 32'(host_scan_enable), 1);
    check("scan limit", 32'(host_scan_limit), 2);
    axi_write(16'h0058, 32'h0000_0001);
    axi_read(16'h0058, r);
    check("AGING_CTRL limit 0 stored as 1", r, 32'h0000_0011);
    check("scan limit 1", 32'(host_scan_limit), 1);
    axi_write(16'h005c, 32'hdead_0007);
    axi_read(16'h005c, r);
    check("AGING_INTERVAL", r, 32'hdead_0007);
    check("scan interval", host_scan_interval, 32'hdead_0007);

    // status and split views
    axi_read(16'h0060, r);
    check("AGING_STATUS", r, {16'h00a5, 2'b00, 14'd8200});
    axi_read(16'h006c, r);
    check("LPM_SPLIT", r, 32'd4321);
    axi_write(16'h006c, 32'h0);
    axi_read(16'h006c, r);
    check("LPM_SPLIT read only", r, 32'd4321);

    // hit-bit window
    axi_write(16'h0064, 32'h0001_0025);
    axi_read(16'h0064, r);
    check("HIT_WIN_ADDR", r, 32'h0001_0025);
    repeat (12) @(posedge clk);
    check("window request count", 32'(peek_seen), 1);
    check("window request address", 32'(peek_addr_seen), 32'h25);
    check("window request stash", 32'(peek_stash_seen), 1);
    axi_read(16'h0068, r);
    check("HIT_WIN_DATA", r, {1'b1, 19'd0, 12'h5a3 ^ 12'h025});
    axi_write(16'h0064, 32'h0000_1abc);
    axi_read(16'h0068, r);
    check("HIT_WIN_DATA cleared by the write", r[31], 1'b0);
    repeat (12) @(posedge clk);
    axi_read(16'h0068, r);
    check("HIT_WIN_DATA second read", r, {1'b1, 19'd0, 12'h5a3 ^ 12'habc});
    check("window request stash 0", 32'(peek_stash_seen), 0);

    // acl hit-bit window
    axi_write(16'h0070, 32'h8000_0105);
    repeat (4) @(posedge clk);
    check("acl window request count", 32'(acl_seen), 1);
    check("acl window word", 32'(acl_word_seen), 32'h105);
    check("acl window clear", 32'(acl_clear_seen), 1);
    axi_read(16'h0070, r);
    check("ACL_HIT_WIN_ADDR", r, 32'hc000_0105);
    axi_read(16'h0074, r);
    check("ACL_HIT_WIN_DATA", r, acl_word_value(9'h105));
    acl_delay = 20;
    axi_write(16'h0070, 32'h0000_0021);
    axi_read(16'h0070, r);
    check("ACL_HIT_WIN_ADDR valid cleared by the write", r, 32'h0000_0021);
    check("acl window clear 0", 32'(acl_clear_seen), 0);
    repeat (24) @(posedge clk);
    axi_read(16'h0070, r);
    check("ACL_HIT_WIN_ADDR valid", r, 32'h4000_0021);
    axi_read(16'h0074, r);
    check("ACL_HIT_WIN_DATA second read", r, acl_word_value(9'h021));
    axi_write(16'h0074, 32'h0);
    axi_read(16'h0074, r);
    check("ACL_HIT_WIN_DATA read only", r, acl_word_value(9'h021));
    check("acl window request count 2", 32'(acl_seen), 2);

    // lpm, acl and aged counters
    for (int i = 0; i < 7; i++) begin
      @(negedge clk);
      all_host_evt = '0;
      all_host_evt.lpm_hit = 1'b1;
      all_host_evt.acl_hit = (i < 3);
      all_host_evt.aged = (i == 4);
    end
    @(negedge clk);
    all_host_evt = '0;
    repeat (4) @(posedge clk);
    axi_write(16'h0200, 32'h1);
    axi_read(16'h0300 + 8 * 3, r);
    check("LPM_HITS", r, 7);
    axi_read(16'h0300 + 8 * 4, r);
    check("ACL_HITS", r, 3);
    axi_read(16'h0300 + 8 * 19, r);
    check("AGED", r, 1);
    axi_read(16'h0304 + 8 * 19, r);
    check("AGED high", r, 0);

    if (fails != 0) $fatal(1, "%0d failures", fails);
    $display("PASS tb_host_regs");
    $finish;
  end

endmodule
