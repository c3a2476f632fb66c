module kc_lpm_lkp_tb;

  import kc_pkg::*;
  import kc_lpm_pkg::*;
  import kc_lpm_lkp_tb_pkg::*;

  parameter int LOOKUP_CYCLES = 6000;

  localparam int InitRowW = $clog2(INIT_SWEEP_ROWS);
  localparam int ResDelay = 15;
  localparam int DrainCycles = 40;
  localparam int MaxFailPrints = 20;
  localparam int L3RowKey = 8192;
  localparam int L2RowKey = 512;

  typedef struct packed {
    logic        lookup;
    logic        hit;
    logic        err;
    logic        fix;
    logic        vrf_default;
    logic [15:0] nexthop;
    logic        ipv6;
    logic [11:0] vrf;
    logic [63:0] addr;
    logic        parity;
  } tb_expect_t;

  typedef struct packed {
    logic [1:0]  half_mask;
    logic [12:0] row;
    logic [3:0]  slot;
  } tb_loc_t;

  // dut ports
  logic                                                    clk = 1'b0;
  logic                                                    rst_n = 1'b1;
  logic                                                    init_busy;
  logic             [     InitRowW-1:0]                    init_row;

  kc_lpm_key_t                                             lkp_key;
  kc_lkp_meta_t                                            lkp_meta;
  logic                                                    lkp_init;

  logic                                                    l1_we = 1'b0;
  logic             [     L1_IDX_W-1:0]                    l1_idx = '0;
  kc_lpm_l1_entry_t                                        l1_entry = '0;
  logic                                                    txn_settle = 1'b0;
  logic                                                    txn_abort = 1'b0;
  kc_lpm_l1_entry_t                                        l1_entries           [      L1_N];

  logic                                                    l1_valid_s5;
  logic                                                    l1_parity_s5;
  logic                                                    l1_ipv6_s5;
  kc_lpm_full_key_t                                        l1_key_s5;
  logic                                                    l1_hit_s9;
  logic             [     L1_IDX_W-1:0]                    l1_idx_s9;
  logic             [LPM_KEY_LEN_W-1:0]                    l1_len_s9;
  kc_lpm_l1_ver_t                                          l1_ver_s9;

  logic                                                    l2_lkp_valid         [  L2_BANKS];
  logic             [     L2_ROW_W-1:0]                    l2_lkp_row           [  L2_BANKS];
  kc_lpm_l2_row_t                                          l2_lkp_data          [  L2_BANKS];
  logic             [    L2_PIVOTS-1:0]                    l2_lkp_err           [  L2_BANKS];
  logic                                                    l3_lkp_valid         [ L3_HALVES];
  logic             [     L3_ROW_W-1:0]                    l3_lkp_row           [ L3_HALVES];
  kc_lpm_l3_row_t                                          l3_lkp_data          [ L3_HALVES];
  logic             [     L3_SLOTS-1:0]                    l3_lkp_err           [ L3_HALVES];
  logic                                                    vrf_lkp_valid;
  logic             [        VRF_W-1:0]                    vrf_lkp_row;
  kc_lpm_vrf_row_t                                         vrf_lkp_data;
  logic             [ VRF_FAMILIES-1:0]                    vrf_lkp_err;

  logic                                                    l2_req               [  L2_BANKS];
  logic                                                    l2_write             [  L2_BANKS];
  logic             [     L2_ROW_W-1:0]                    l2_row               [  L2_BANKS];
  logic             [    L2_PIVOTS-1:0]                    l2_wmask             [  L2_BANKS];
  kc_lpm_l2_row_t                                          l2_wdata             [  L2_BANKS];
  logic                                                    l2_gnt               [  L2_BANKS];
  logic                                                    l2_rvalid            [  L2_BANKS];
  kc_lpm_l2_row_t                                          l2_rdata             [  L2_BANKS];
  logic             [    L2_PIVOTS-1:0]                    l2_rerr              [  L2_BANKS];
  logic             [    L2_PIVOTS-1:0]                    l2_rfix              [  L2_BANKS];
  logic             [    L2_PIVOTS-1:0][L2_PIVOT_CW_W-1:0] l2_rraw              [  L2_BANKS];
  logic                                                    l2_wdone             [  L2_BANKS];
  logic                                                    l3_req               [ L3_HALVES];
  logic                                                    l3_write             [ L3_HALVES];
  logic             [     L3_ROW_W-1:0]                    l3_row               [ L3_HALVES];
  logic             [     L3_SLOTS-1:0]                    l3_wmask             [ L3_HALVES];
  kc_lpm_l3_row_t                                          l3_wdata             [ L3_HALVES];
  logic                                                    l3_gnt               [ L3_HALVES];
  logic                                                    l3_rvalid            [ L3_HALVES];
  kc_lpm_l3_row_t                                          l3_rdata             [ L3_HALVES];
  logic             [     L3_SLOTS-1:0]                    l3_rerr              [ L3_HALVES];
  logic             [     L3_SLOTS-1:0]                    l3_rfix              [ L3_HALVES];
  logic             [     L3_SLOTS-1:0][ L3_SLOT_CW_W-1:0] l3_rraw              [ L3_HALVES];
  logic                                                    l3_wdone             [ L3_HALVES];
  logic                                                    vrf_req = 1'b0;
  logic                                                    vrf_write = 1'b0;
  logic             [        VRF_W-1:0]                    vrf_row = '0;
  logic             [ VRF_FAMILIES-1:0]                    vrf_wmask = '0;
  kc_lpm_vrf_row_t                                         vrf_wdata = '0;
  logic                                                    vrf_gnt;
  logic                                                    vrf_rvalid;
  kc_lpm_vrf_row_t                                         vrf_rdata;
  logic             [ VRF_FAMILIES-1:0]                    vrf_rerr;
  logic             [ VRF_FAMILIES-1:0]                    vrf_rfix;
  logic             [ VRF_FAMILIES-1:0][ VRF_DEF_CW_W-1:0] vrf_rraw;
  logic                                                    vrf_wdone;

  kc_err_inj_t                                             err_inj = '0;
  logic                                                    inj_hold;
  logic                                                    inj_taken;
  logic             [              5:0]                    ecc_fix_count;
  logic             [              5:0]                    ecc_err_count;
  logic                                                    ecc_fix_any;
  logic                                                    ecc_err_any;
  kc_ecc_event_t                                           ecc_event;
  logic                                                    mnt_stall;

  kc_lpm_res_t                                             lpm_res_s19;

  // testbench state
  tb_version                                               model                [         2];
  bit                                                      allow_parity         [         2];
  bit                                                      traffic_on = 0;
  bit                                                      traffic_init = 0;
  int unsigned                                             epoch = 0;
  tb_route_t                                               target_routes        [         $];
  tb_expect_t                                              expect_line          [         $];
  kc_lpm_l2_row_t                                          l2_image             [int];
  kc_lpm_l3_row_t                                          l3_image             [int];
  kc_lpm_vrf_row_t                                         vrf_image            [int];
  kc_lpm_l1_entry_t                                        l1_image             [int];
  bit                                                      l2_used              [int];
  bit                                                      l3_used              [int];
  bit                                                      l1_used              [int];
  tb_loc_t                                                 route_loc            [tb_route_t];
  logic             [        VRF_W-1:0]                    vrf_list             [         $];

  bit                                                      inj_on = 0;
  tb_route_t                                               inj_route;
  int                                                      inj_half;
  int                                                      inj_row;
  int                                                      inj_target_share = 0;
  longint                                                  ecc_err_expected = 0;
  longint                                                  ecc_err_seen = 0;
  bit                                                      fix_on = 0;
  int                                                      fix_bank;
  int                                                      fix_row;
  longint                                                  ecc_fix_expected = 0;
  longint                                                  ecc_fix_seen = 0;

  longint                                                  checked = 0;
  longint                                                  failures = 0;
  longint                                                  source_seen          [         8];
  longint                                                  err_seen = 0;
  longint                                                  idle_seen = 0;
  longint                                                  parity_seen          [         2];

  always #5 clk = ~clk;

  // init sweep as the table memory runs it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_row  <= '0;
    end else if (init_busy) begin
      init_busy <= (init_row != InitRowW'(INIT_SWEEP_ROWS - 1));
      init_row  <= init_row + 1'b1;
    end
  end

  // the table memory's hold flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_hold <= 1'b0;
    end else if (inj_taken || !err_inj.arm) begin
      inj_hold <= inj_taken;
    end
  end

  kc_tmem_lpm u_tmem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_busy               (init_busy),
      .init_row                (init_row),
      .lpm_tmem_l2_lkp_valid   (l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (l2_lkp_data),
      .tmem_lpm_l2_lkp_err_s12 (l2_lkp_err),
      .lpm_tmem_l3_lkp_valid   (l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (l3_lkp_data),
      .tmem_lpm_l3_lkp_err_s17 (l3_lkp_err),
      .lpm_tmem_vrf_lkp_valid  (vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(vrf_lkp_data),
      .tmem_lpm_vrf_lkp_err_s17(vrf_lkp_err),
      .upd_tmem_l2_mnt_req     (l2_req),
      .upd_tmem_l2_mnt_write   (l2_write),
      .upd_tmem_l2_mnt_row     (l2_row),
      .upd_tmem_l2_mnt_wmask   (l2_wmask),
      .upd_tmem_l2_mnt_wdata   (l2_wdata),
      .tmem_upd_l2_mnt_gnt     (l2_gnt),
      .tmem_upd_l2_mnt_rvalid  (l2_rvalid),
      .tmem_upd_l2_mnt_rdata   (l2_rdata),
      .tmem_upd_l2_mnt_rerr    (l2_rerr),
      .tmem_upd_l2_mnt_rfix    (l2_rfix),
      .tmem_upd_l2_mnt_rraw    (l2_rraw),
      .tmem_upd_l2_mnt_wdone   (l2_wdone),
      .upd_tmem_l3_mnt_req     (l3_req),
      .upd_tmem_l3_mnt_write   (l3_write),
      .upd_tmem_l3_mnt_row     (l3_row),
      .upd_tmem_l3_mnt_wmask   (l3_wmask),
      .upd_tmem_l3_mnt_wdata   (l3_wdata),
      .tmem_upd_l3_mnt_gnt     (l3_gnt),
      .tmem_upd_l3_mnt_rvalid  (l3_rvalid),
      .tmem_upd_l3_mnt_rdata   (l3_rdata),
      .tmem_upd_l3_mnt_rerr    (l3_rerr),
      .tmem_upd_l3_mnt_rfix    (l3_rfix),
      .tmem_upd_l3_mnt_rraw    (l3_rraw),
      .tmem_upd_l3_mnt_wdone   (l3_wdone),
      .upd_tmem_vrf_mnt_req    (vrf_req),
      .upd_tmem_vrf_mnt_write  (vrf_write),
      .upd_tmem_vrf_mnt_row    (vrf_row),
      .upd_tmem_vrf_mnt_wmask  (vrf_wmask),
      .upd_tmem_vrf_mnt_wdata  (vrf_wdata),
      .tmem_upd_vrf_mnt_gnt    (vrf_gnt),
      .tmem_upd_vrf_mnt_rvalid (vrf_rvalid),
      .tmem_upd_vrf_mnt_rdata  (vrf_rdata),
      .tmem_upd_vrf_mnt_rerr   (vrf_rerr),
      .tmem_upd_vrf_mnt_rfix   (vrf_rfix),
      .tmem_upd_vrf_mnt_rraw   (vrf_rraw),
      .tmem_upd_vrf_mnt_wdone  (vrf_wdone),
      .host_tmem_err_inj       (err_inj),
      .inj_hold                (inj_hold),
      .inj_taken               (inj_taken),
      .ecc_fix_count           (ecc_fix_count),
      .ecc_err_count           (ecc_err_count),
      .ecc_fix_any             (ecc_fix_any),
      .ecc_err_any             (ecc_err_any),
      .ecc_event               (ecc_event),
      .mnt_stall               (mnt_stall)
  );

  kc_lpm_l1 u_l1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upd_l1_we           (l1_we),
      .upd_l1_idx          (l1_idx),
      .upd_l1_entry        (l1_entry),
      .ctrl_all_txn_settle (txn_settle),
      .ctrl_all_txn_abort  (txn_abort),
      .l1_upd_entries      (l1_entries),
      .lpm_l1_lkp_valid_s5 (l1_valid_s5),
      .lpm_l1_lkp_parity_s5(l1_parity_s5),
      .lpm_l1_lkp_ipv6_s5  (l1_ipv6_s5),
      .lpm_l1_lkp_key_s5   (l1_key_s5),
      .l1_lpm_hit_s9       (l1_hit_s9),
      .l1_lpm_idx_s9       (l1_idx_s9),
      .l1_lpm_len_s9       (l1_len_s9),
      .l1_lpm_ver_s9       (l1_ver_s9)
  );

  kc_lpm_lkp u_lkp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .keybld_lpm_key_s4       (lkp_key),
      .keybld_lpm_meta_s4      (lkp_meta),
      .keybld_lpm_init_s4      (lkp_init),
      .lpm_l1_lkp_valid_s5     (l1_valid_s5),
      .lpm_l1_lkp_parity_s5    (l1_parity_s5),
      .lpm_l1_lkp_ipv6_s5      (l1_ipv6_s5),
      .lpm_l1_lkp_key_s5       (l1_key_s5),
      .l1_lpm_hit_s9           (l1_hit_s9),
      .l1_lpm_len_s9           (l1_len_s9),
      .l1_lpm_ver_s9           (l1_ver_s9),
      .lpm_tmem_l2_lkp_valid   (l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (l2_lkp_data),
      .tmem_lpm_l2_lkp_err_s12 (l2_lkp_err),
      .lpm_tmem_l3_lkp_valid   (l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (l3_lkp_data),
      .tmem_lpm_l3_lkp_err_s17 (l3_lkp_err),
      .lpm_tmem_vrf_lkp_valid  (vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(vrf_lkp_data),
      .tmem_lpm_vrf_lkp_err_s17(vrf_lkp_err),
      .lpm_res_s19             (lpm_res_s19)
  );

  // lookup stream and reference answers
  function automatic tb_expect_t reference(bit ipv6, logic [VRF_W-1:0] vrf,
                                           logic [LPM_ADDR_W-1:0] addr, bit parity);
    tb_expect_t answer;
    tb_route_t  route;
    bit         hit;
    bit         reads_bad;
    tb_entry    entry;
    tb_pivot    pivot;
    answer = '0;
    answer.lookup = 1;
    answer.ipv6 = ipv6;
    answer.vrf = vrf;
    answer.addr = addr;
    answer.parity = parity;
    reads_bad = 0;
    if (inj_on) begin
      entry = model[parity].longest_entry(ipv6, {vrf, addr}, KeyW);
      pivot = (entry == null) ? null : entry.longest_pivot({vrf, addr}, KeyW);
      if (pivot != null && pivot.has_bucket && (pivot.bkt >> 1) == inj_row
          && (ipv6 || (pivot.bkt & 1) == inj_half)) begin
        reads_bad = 1;
      end
    end
    if (fix_on) begin
      entry = model[parity].longest_entry(ipv6, {vrf, addr}, KeyW);
      if (entry != null) begin
        foreach (entry.banks[i]) begin
          if (entry.banks[i] == fix_bank && entry.rows[i] == fix_row) answer.fix = 1;
        end
      end
    end
    model[parity].best_route(ipv6, vrf, addr, reads_bad, inj_route, hit, route);
    answer.hit = hit;
    answer.err = reads_bad;
    answer.vrf_default = hit && (route.len == 0);
    answer.nexthop = hit ? route.nexthop : '0;
    return answer;
  endfunction

  function automatic void next_lookup(output kc_lpm_key_t key, output tb_expect_t answer,
                                      output bit parity);
    tb_route_t                  target;
    int                         pick;
    logic      [LPM_ADDR_W-1:0] addr;
    logic      [     VRF_W-1:0] vrf;
    bit                         ipv6;
    do begin
      parity = 1'($urandom_range(1));
    end while (!allow_parity[parity]);
    pick = $urandom_range(99);
    if (inj_on && pick < inj_target_share) begin
      target = inj_route;
    end else begin
      target = target_routes[$urandom_range(target_routes.size()-1)];
    end
    ipv6 = target.ipv6;
    vrf  = target.vrf;
    addr = fill_below(target.addr, int'(target.len), ipv6);
    if (pick >= 90) begin
      vrf  = vrf_list[$urandom_range(vrf_list.size()-1)];
      addr = fill_below('0, 0, ipv6);
    end else if (pick >= 85 && target.len > 0) begin
      addr = fill_below(target.addr, $urandom_range(int'(target.len) - 1), ipv6);
    end
    key.valid = 1'b1;
    key.ipv6 = ipv6;
    key.vrf = vrf;
    key.addr = addr;
    answer = reference(ipv6, vrf, addr, parity);
  endfunction

  always @(posedge clk) begin
    tb_expect_t  answer;
    kc_lpm_key_t key;
    bit          parity;
    int          kind;
    answer = '0;
    key = '0;
    parity = 1'($urandom_range(1));
    kind = $urandom_range(99);
    if (traffic_on && kind < 85) begin
      next_lookup(key, answer, parity);
      if (traffic_init || kind >= 80) begin
        // a lookup of the init sweep or one disabled by its profile reads nothing
        answer = '0;
        if (kind >= 80) key.valid = 1'b0;
      end
    end
    lkp_key <= key;
    lkp_meta.valid <= traffic_on && kind < 85;
    lkp_meta.tag <= 16'($urandom);
    lkp_meta.profile <= '0;
    lkp_meta.epoch <= {15'($urandom), parity};
    lkp_init <= !traffic_init;
    expect_line.push_back(answer);
  end

  always @(negedge clk) begin
    tb_expect_t  answer;
    kc_lpm_res_t got;
    bit          bad;
    if (rst_n && expect_line.size() > ResDelay) begin
      answer = expect_line.pop_front();
      got = lpm_res_s19;
      bad = 0;
      if (!answer.lookup) begin
        bad = (got != '0);
        idle_seen++;
      end else begin
        bad = (got.hit != answer.hit) || (got.err != answer.err)
            || (answer.hit && (got.nexthop != answer.nexthop))
            || (answer.hit && ((got.source == LPM_SRC_VRF_DEFAULT) != answer.vrf_default))
            || (answer.hit == (got.source == LPM_SRC_MISS))
            || (!answer.hit && got.nexthop != '0);
        checked++;
        if (answer.err) ecc_err_expected++;
        if (answer.fix) ecc_fix_expected++;
        source_seen[got.source]++;
        if (got.err) err_seen++;
        parity_seen[answer.parity]++;
      end
      if (bad) begin
        failures++;
        if (failures <= MaxFailPrints) begin
          $display(
              "FAIL t=%0t %s v%0d addr %h parity %0d: got hit %0d err %0d src %0d nh %h, expected hit %0d err %0d vrf_default %0d nh %h",
              $time, answer.ipv6 ? "ipv6" : "ipv4", answer.vrf, answer.addr, answer.parity,
              got.hit, got.err, got.source, got.nexthop, answer.hit, answer.err,
              answer.vrf_default, answer.nexthop);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      ecc_err_seen += longint'(ecc_err_count);
      ecc_fix_seen += longint'(ecc_fix_count);
    end
  end

  // maintenance and l1 writes, each held until the bank grants it
  task automatic l2_put(int bank, int row, kc_lpm_l2_row_t data, logic [L2_PIVOTS-1:0] mask);
    @(negedge clk);
    l2_req[bank]   = 1'b1;
    l2_write[bank] = 1'b1;
    l2_row[bank]   = L2_ROW_W'(row);
    l2_wmask[bank] = mask;
    l2_wdata[bank] = data;
    #1;
    while (!l2_gnt[bank]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    l2_req[bank] = 1'b0;
  endtask

  task automatic l3_put(int half, int row, kc_lpm_l3_row_t data, logic [L3_SLOTS-1:0] mask);
    @(negedge clk);
    l3_req[half]   = 1'b1;
    l3_write[half] = 1'b1;
    l3_row[half]   = L3_ROW_W'(row);
    l3_wmask[half] = mask;
    l3_wdata[half] = data;
    #1;
    while (!l3_gnt[half]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    l3_req[half] = 1'b0;
  endtask

  task automatic vrf_put(int row, kc_lpm_vrf_row_t data);
    @(negedge clk);
    vrf_req   = 1'b1;
    vrf_write = 1'b1;
    vrf_row   = VRF_W'(row);
    vrf_wmask = '1;
    vrf_wdata = data;
    #1;
    while (!vrf_gnt) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    vrf_req = 1'b0;
  endtask

  task automatic l1_put(int idx, kc_lpm_l1_entry_t data);
    @(negedge clk);
    l1_we = 1'b1;
    l1_idx = L1_IDX_W'(idx);
    l1_entry = data;
    @(posedge clk);
    #1;
    l1_we = 1'b0;
  endtask

  task automatic pulse(bit abort);
    @(negedge clk);
    if (abort) txn_abort = 1'b1;
    else txn_settle = 1'b1;
    @(posedge clk);
    #1;
    txn_abort  = 1'b0;
    txn_settle = 1'b0;
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // route sets
  function automatic tb_route_t make_route(bit ipv6, logic [VRF_W-1:0] vrf,
                                           logic [LPM_ADDR_W-1:0] addr, int len);
    tb_route_t route;
    route.ipv6 = ipv6;
    route.vrf = vrf;
    route.len = 7'(len);
    route.addr = addr & tb_addr_cut(len);
    route.nexthop = 16'($urandom_range(1, 65535));
    return route;
  endfunction

  function automatic void add_unique(tb_version version, tb_route_t route);
    if (!version.has_prefix(route)) version.routes.push_back(route);
  endfunction

  function automatic void add_family(tb_version version, logic [VRF_W-1:0] vrf, bit ipv6);
    int        width;
    tb_route_t base;
    tb_route_t child;
    width = family_width(ipv6);
    if ($urandom_range(9) < 6) add_unique(version, make_route(ipv6, vrf, '0, 0));
    repeat ($urandom_range(
        3, 6
    )) begin
      base = make_route(ipv6, vrf, {$urandom, $urandom}, $urandom_range(2, ipv6 ? 40 : 16));
      add_unique(version, base);
      repeat ($urandom_range(
          0, 6
      )) begin
        child = make_route(
            ipv6,
            vrf,
            fill_below(
                base.addr, int'(base.len), ipv6
            ),
            $urandom_range(
                int'(base.len) + 1, width)
        );
        add_unique(version, child);
        if ($urandom_range(2) == 0 && int'(child.len) < width) begin
          base = child;
        end
      end
    end
    repeat ($urandom_range(
        0, 5
    )) begin
      add_unique(version, make_route(ipv6, vrf, {$urandom, $urandom}, $urandom_range(1, width)));
    end
  endfunction

  function automatic tb_version first_version();
    tb_version version;
    version = new();
    vrf_list = '{
        12'h010,
        12'h013,
        12'h01c,
        12'h2a5,
        12'(16 * $urandom_range(48, 255) + 5),
        12'h011,
        12'h012
    };
    for (int v = 0; v < 5; v++) begin
      add_family(version, vrf_list[v], 0);
      add_family(version, vrf_list[v], 1);
    end
    // a vrf with defaults only and one with nothing
    add_unique(version, make_route(0, 12'h012, '0, 0));
    add_unique(version, make_route(1, 12'h012, '0, 0));
    return version;
  endfunction

  // deletes, next-hop changes and inserts of one transaction
  function automatic tb_version next_version(tb_version old);
    tb_version version;
    tb_route_t route;
    version = new();
    foreach (old.routes[r]) begin
      int roll;
      roll = $urandom_range(99);
      if (roll < 12) continue;
      route = old.routes[r];
      if (roll < 22) route.nexthop = 16'($urandom_range(1, 65535));
      version.routes.push_back(route);
    end
    repeat (old.routes.size() / 6) begin
      tb_route_t base;
      int width;
      base  = old.routes[$urandom_range(old.routes.size()-1)];
      width = family_width(base.ipv6);
      if (int'(base.len) < width) begin
        add_unique(version, make_route(
                   base.ipv6,
                   base.vrf,
                   fill_below(
                       base.addr, int'(base.len), base.ipv6
                   ),
                   $urandom_range(
                       int'(base.len) + 1, width)
                   ));
      end
    end
    for (int v = 0; v < 5; v++) begin
      if ($urandom_range(3) == 0) add_unique(version, make_route(0, vrf_list[v], '0, 0));
    end
    return version;
  endfunction

  // l1 keys: fixed anchors that every route falls under, and random deeper entries
  typedef struct packed {
    tb_entry_key_t spec;
    logic [1:0]    owner;
  } tb_key_plan_t;

  function automatic bit plan_has(tb_key_plan_t plan[$], tb_entry_key_t spec);
    foreach (plan[p]) begin
      if (plan[p].spec.ipv6 == spec.ipv6 && plan[p].spec.len == spec.len
          && plan[p].spec.key == (spec.key & tb_cut(
              spec.len
          ))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void plan_keys(tb_version old, tb_version young, ref tb_key_plan_t plan[$]);
    tb_route_t     all  [$];
    tb_entry_key_t spec;
    tb_key_plan_t  item;
    plan.delete();
    all = old.routes;
    foreach (young.routes[r]) all.push_back(young.routes[r]);
    item.owner = 2'b11;
    item.spec  = '{ipv6: 1'b0, key: '0, len: 0};
    plan.push_back(item);
    item.spec = '{ipv6: 1'b0, key: {8'h01, 68'd0}, len: 8};
    plan.push_back(item);
    item.spec = '{ipv6: 1'b0, key: {12'h010, 64'd0} & tb_cut(10), len: 10};
    plan.push_back(item);
    foreach (all[r]) begin
      spec = '{ipv6: 1'b1, key: {all[r].vrf, 64'd0}, len: VRF_W};
      if (all[r].ipv6 && all[r].len != 0 && !plan_has(plan, spec)) begin
        item.spec = spec;
        plan.push_back(item);
      end
    end
    repeat (24) begin
      tb_route_t route;
      int        len;
      route = all[$urandom_range(all.size()-1)];
      if (route.len == 0) continue;
      len = ($urandom_range(3) == 0) ? route_key_len(route) :
          VRF_W + $urandom_range(1, int'(route.len));
      spec = '{ipv6: route.ipv6, key: route_key(route) & tb_cut(len), len: len};
      if (plan_has(plan, spec)) continue;
      item.spec = spec;
      case ($urandom_range(
          9
      ))
        0, 1: item.owner = 2'b01;
        2, 3: item.owner = 2'b10;
        default: item.owner = 2'b11;
      endcase
      plan.push_back(item);
    end
  endfunction

  // physical rows
  function automatic int take_l2_row(int bank);
    int row;
    do begin
      row = $urandom_range(L2_ROWS - 1);
    end while (l2_used.exists(
        bank * L2RowKey + row
    ));
    l2_used[bank*L2RowKey+row] = 1;
    return row;
  endfunction

  function automatic int take_bucket(bit ipv6);
    int row;
    int half;
    forever begin
      row  = $urandom_range(L3_ROWS - 1);
      half = ipv6 ? 0 : $urandom_range(1);
      if (ipv6 && !l3_used.exists(row) && !l3_used.exists(L3RowKey + row)) begin
        l3_used[row] = 1;
        l3_used[L3RowKey+row] = 1;
        return 2 * row;
      end
      if (!ipv6 && !l3_used.exists(half * L3RowKey + row)) begin
        l3_used[half*L3RowKey+row] = 1;
        return 2 * row + half;
      end
    end
  endfunction

  function automatic int take_l1_slot();
    int idx;
    do begin
      idx = $urandom_range(L1_N - 1);
    end while (l1_used.exists(
        idx
    ));
    l1_used[idx] = 1;
    return idx;
  endfunction

  function automatic tb_entry find_entry(tb_version version, tb_entry_key_t spec);
    foreach (version.entries[e]) begin
      if (version.entries[e].ipv6 == spec.ipv6 && version.entries[e].len == spec.len
          && version.entries[e].key == (spec.key & tb_cut(
              spec.len
          ))) begin
        return version.entries[e];
      end
    end
    return null;
  endfunction

  // l2 rows of one entry version, the pivots spread over random slots
  function automatic kc_lpm_l1_ver_t place_entry(tb_entry entry);
    kc_lpm_l1_ver_t ver;
    int             rows;
    int             bank_order[$];
    int             slots     [$];
    rows = (entry.pivots.size() + L2_PIVOTS - 1) / L2_PIVOTS;
    rows = (rows < 1) ? 1 : rows;
    if (rows < L2_BANKS && $urandom_range(2) == 0) rows = $urandom_range(rows, L2_BANKS);
    bank_order = '{0, 1, 2, 3};
    bank_order.shuffle();
    ver = '0;
    for (int i = 0; i < rows; i++) begin
      int bank;
      int row;
      bank = bank_order[i];
      row  = take_l2_row(bank);
      entry.banks.push_back(bank);
      entry.rows.push_back(row);
      ver.row_valid[bank] = 1'b1;
      ver.row[bank] = L2_ROW_W'(row);
      l2_image[bank*L2RowKey+row] = '0;
      for (int s = 0; s < L2_PIVOTS; s++) slots.push_back(i * L2_PIVOTS + s);
    end
    slots.shuffle();
    foreach (entry.pivots[p]) begin
      kc_lpm_pivot_t pivot;
      int            key;
      tb_pivot       source;
      source = entry.pivots[p];
      pivot = '0;
      pivot.valid = 1'b1;
      pivot.len = 7'(source.len);
      pivot.key = source.key;
      if ($urandom_range(1) == 0)
        pivot.key = pivot.key | ({$urandom, $urandom, $urandom} & ~tb_cut(source.len));
      pivot.bkt_valid = source.has_bucket;
      pivot.bkt = L3_BKT_W'(source.bkt);
      pivot.def_valid = source.def_valid;
      pivot.def_nexthop = source.def_valid ? source.def_nexthop : 16'($urandom);
      key = entry.banks[slots[p]/L2_PIVOTS] * L2RowKey + entry.rows[slots[p]/L2_PIVOTS];
      l2_image[key][slots[p]%L2_PIVOTS] = pivot;
    end
    // an entry below the vrf field length has no default, whatever its flag says
    ver.def_valid   = entry.def_valid;
    ver.def_nexthop = entry.def_valid ? entry.def_nexthop : 16'($urandom);
    if (entry.len < VRF_W && $urandom_range(1) == 0) ver.def_valid = 1'b1;
    return ver;
  endfunction

  // one l3 bucket; routes of both versions share it when they fit, the difference as pending slots
  function automatic void place_bucket(int bkt, bit ipv6, tb_route_t old_routes[$],
                                       tb_route_t young_routes[$], bit young_side, bit parity_new);
    kc_lpm_route_t slot_image;
    int            slots      [$];
    int            used;
    int            row;
    int            half;
    row  = bkt >> 1;
    half = bkt & 1;
    for (int s = 0; s < L3_SLOTS; s++) slots.push_back(s);
    slots.shuffle();
    if (ipv6) begin
      l3_image[row] = '0;
      l3_image[L3RowKey+row] = '0;
    end else begin
      l3_image[half*L3RowKey+row] = '0;
    end
    used = 0;
    foreach (old_routes[r]) begin
      bit kept;
      kept = 0;
      foreach (young_routes[y]) if (young_routes[y] == old_routes[r]) kept = 1;
      write_slot(ipv6, row, half, slots[used], old_routes[r], kept ? ST_VALID : ST_PEND_DEL,
                 parity_new, !young_side);
      used++;
    end
    foreach (young_routes[y]) begin
      bit known;
      known = 0;
      foreach (old_routes[r]) if (young_routes[y] == old_routes[r]) known = 1;
      if (known) begin
        foreach (old_routes[r]) begin
          if (young_routes[y] == old_routes[r])
            mark_location(young_routes[y], ipv6, row, half, r, slots);
        end
        continue;
      end
      write_slot(ipv6, row, half, slots[used], young_routes[y],
                 (old_routes.size() == 0) ? ST_VALID : ST_PEND_ADD, parity_new, young_side);
      used++;
    end
    if (used > L3_SLOTS) $fatal(1, "bucket overfilled");
  endfunction

  function automatic void mark_location(tb_route_t route, bit ipv6, int row, int half, int index,
                                        int slots[$]);
    tb_loc_t loc;
    loc.half_mask = ipv6 ? 2'b11 : 2'(1 << half);
    loc.row = 13'(row);
    loc.slot = 4'(slots[index]);
    route_loc[route] = loc;
  endfunction

  function automatic void write_slot(bit ipv6, int row, int half, int slot, tb_route_t route,
                                     kc_state_e state, bit tag, bit young);
    kc_lpm_route_t word;
    logic [LPM_ADDR_W-1:0] addr;
    tb_loc_t loc;
    addr = route.addr;
    if ($urandom_range(1) == 0) addr = fill_below(addr, int'(route.len), ipv6);
    word.state = state;
    word.tag = (state == ST_VALID) ? 1'($urandom) : tag;
    word.len = route.len;
    word.nexthop = route.nexthop;
    word.addr = addr[63:32];
    if (ipv6) begin
      l3_image[row][slot] = word;
      word.addr = addr[31:0];
      l3_image[L3RowKey+row][slot] = word;
    end else begin
      l3_image[half*L3RowKey+row][slot] = word;
    end
    if (young) begin
      loc.half_mask = ipv6 ? 2'b11 : 2'(1 << half);
      loc.row = 13'(row);
      loc.slot = 4'(slot);
      route_loc[route] = loc;
    end
  endfunction

  // both versions laid out in one table, the young one pending with tag parity_new
  function automatic void layout(tb_version old, tb_version young, bit parity_new);
    tb_key_plan_t plan[$];
    tb_entry_key_t old_keys[$];
    tb_entry_key_t young_keys[$];
    route_loc.delete();
    plan_keys(old, young, plan);
    foreach (plan[p]) begin
      if (plan[p].owner[0]) old_keys.push_back(plan[p].spec);
      if (plan[p].owner[1]) young_keys.push_back(plan[p].spec);
    end
    old.build(old_keys, 3);
    young.build(young_keys, 3);

    foreach (plan[p]) begin
      tb_entry          old_entry;
      tb_entry          young_entry;
      kc_lpm_l1_ver_t   old_ver;
      kc_lpm_l1_ver_t   young_ver;
      kc_lpm_l1_entry_t word;
      tb_route_t        none        [$];
      old_entry   = find_entry(old, plan[p].spec);
      young_entry = find_entry(young, plan[p].spec);

      // buckets, shared by equal pivots of the two versions where they fit
      if (young_entry != null) begin
        foreach (young_entry.pivots[y]) begin
          tb_pivot young_pivot;
          young_pivot = young_entry.pivots[y];
          if (young_pivot.routes.size() == 0) continue;
          if (old_entry != null && $urandom_range(4) != 0) begin
            foreach (old_entry.pivots[o]) begin
              tb_pivot old_pivot;
              int      total;
              old_pivot = old_entry.pivots[o];
              if (old_pivot.len != young_pivot.len || old_pivot.key != young_pivot.key) continue;
              if (old_pivot.routes.size() == 0 || old_pivot.has_bucket) continue;
              total = old_pivot.routes.size();
              foreach (young_pivot.routes[r]) begin
                bit known;
                known = 0;
                foreach (old_pivot.routes[q])
                if (old_pivot.routes[q] == young_pivot.routes[r]) known = 1;
                if (!known) total++;
              end
              if (total > L3_SLOTS) continue;
              old_pivot.has_bucket = 1;
              old_pivot.bkt = take_bucket(young_entry.ipv6);
              young_pivot.has_bucket = 1;
              young_pivot.bkt = old_pivot.bkt;
              place_bucket(young_pivot.bkt, young_entry.ipv6, old_pivot.routes, young_pivot.routes,
                           1, parity_new);
            end
          end
          if (!young_pivot.has_bucket) begin
            young_pivot.has_bucket = 1;
            young_pivot.bkt = take_bucket(young_entry.ipv6);
            place_bucket(young_pivot.bkt, young_entry.ipv6, none, young_pivot.routes, 1,
                         parity_new);
          end
        end
      end
      if (old_entry != null) begin
        foreach (old_entry.pivots[o]) begin
          tb_pivot old_pivot;
          old_pivot = old_entry.pivots[o];
          if (old_pivot.routes.size() == 0 || old_pivot.has_bucket) continue;
          old_pivot.has_bucket = 1;
          old_pivot.bkt = take_bucket(old_entry.ipv6);
          place_bucket(old_pivot.bkt, old_entry.ipv6, none, old_pivot.routes, 0, parity_new);
        end
      end

      // l1 entry or entries
      word = '0;
      word.ipv6 = plan[p].spec.ipv6;
      word.len = 7'(plan[p].spec.len);
      word.key = plan[p].spec.key & tb_cut(plan[p].spec.len);
      if ($urandom_range(1) == 0)
        word.key = word.key | ({$urandom, $urandom, $urandom} & ~tb_cut(plan[p].spec.len));
      word.nxt = {$urandom, $urandom};
      word.next_tag = 1'($urandom);
      if (old_entry != null) old_ver = place_entry(old_entry);
      if (young_entry != null) young_ver = place_entry(young_entry);
      if (old_entry != null && young_entry != null && $urandom_range(2) != 0) begin
        word.state = ST_VALID;
        word.tag = 1'($urandom);
        word.cur = old_ver;
        word.next_valid = 1'b1;
        word.next_tag = parity_new;
        word.nxt = young_ver;
        l1_image[take_l1_slot()] = word;
      end else begin
        if (old_entry != null) begin
          word.state = (young_entry != null || plan[p].owner[1] == 1'b0) ? ST_PEND_DEL : ST_VALID;
          word.tag = parity_new;
          word.cur = old_ver;
          l1_image[take_l1_slot()] = word;
        end
        if (young_entry != null) begin
          word.state = ST_PEND_ADD;
          word.tag = parity_new;
          word.cur = young_ver;
          word.next_valid = 1'b0;
          l1_image[take_l1_slot()] = word;
        end
      end
    end

    // vrf defaults
    foreach (vrf_list[v]) begin
      kc_lpm_vrf_row_t row_word;
      row_word = '0;
      for (int family = 0; family < VRF_FAMILIES; family++) begin
        tb_route_t route;
        bit        old_hit;
        bit        young_hit;
        tb_route_t old_route;
        tb_route_t young_route;
        old_hit   = 0;
        young_hit = 0;
        foreach (old.routes[r]) begin
          if (old.routes[r].vrf == vrf_list[v] && old.routes[r].ipv6 == 1'(family) && old.routes[r].len == 0) begin
            old_hit   = 1;
            old_route = old.routes[r];
          end
        end
        foreach (young.routes[r]) begin
          if (young.routes[r].vrf == vrf_list[v] && young.routes[r].ipv6 == 1'(family)
              && young.routes[r].len == 0) begin
            young_hit   = 1;
            young_route = young.routes[r];
          end
        end
        row_word[family].cur_valid = old_hit;
        row_word[family].cur_nexthop = old_hit ? old_route.nexthop : 16'($urandom);
        row_word[family].next_pending = (old_hit != young_hit) || (old_route.nexthop != young_route.nexthop)
            || ($urandom_range(1) == 0);
        row_word[family].next_tag = parity_new;
        row_word[family].next_valid = young_hit;
        row_word[family].next_nexthop = young_hit ? young_route.nexthop : 16'($urandom);
      end
      vrf_image[vrf_list[v]] = row_word;
    end
  endfunction

  task automatic load_images();
    foreach (l2_image[key]) l2_put(key / L2RowKey, key % L2RowKey, l2_image[key], '1);
    foreach (l3_image[key]) l3_put(key / L3RowKey, key % L3RowKey, l3_image[key], '1);
    foreach (vrf_image[key]) vrf_put(key, vrf_image[key]);
    foreach (l1_image[idx]) l1_put(idx, l1_image[idx]);
    wait_cycles(DrainCycles);
  endtask

  task automatic clear_tables();
    foreach (l2_image[key]) l2_put(key / L2RowKey, key % L2RowKey, '0, '1);
    foreach (l3_image[key]) l3_put(key / L3RowKey, key % L3RowKey, '0, '1);
    foreach (vrf_image[key]) vrf_put(key, '0);
    for (int i = 0; i < L1_N; i++) l1_put(i, '0);
    l2_image.delete();
    l3_image.delete();
    vrf_image.delete();
    l1_image.delete();
    l2_used.delete();
    l3_used.delete();
    l1_used.delete();
    wait_cycles(DrainCycles);
  endtask

  // the update engine's settle of sram rows, done here under traffic of the new epoch
  task automatic settle_rows();
    foreach (l3_image[key]) begin
      kc_lpm_l3_row_t row_word;
      bit             changed;
      row_word = l3_image[key];
      changed  = 0;
      for (int s = 0; s < L3_SLOTS; s++) begin
        if (row_word[s].state == ST_PEND_ADD) begin
          row_word[s].state = ST_VALID;
          changed = 1;
        end else if (row_word[s].state == ST_PEND_DEL) begin
          row_word[s] = '0;
          changed = 1;
        end
      end
      if (changed) begin
        l3_image[key] = row_word;
        l3_put(key / L3RowKey, key % L3RowKey, row_word, '1);
      end
    end
    foreach (vrf_image[key]) begin
      kc_lpm_vrf_row_t row_word;
      row_word = vrf_image[key];
      for (int family = 0; family < VRF_FAMILIES; family++) begin
        if (row_word[family].next_pending) begin
          row_word[family].cur_valid = row_word[family].next_valid;
          row_word[family].cur_nexthop = row_word[family].next_nexthop;
          row_word[family].next_pending = 1'b0;
        end
      end
      vrf_image[key] = row_word;
      vrf_put(key, row_word);
    end
  endtask

  // the update engine's abort of sram rows; the l1 array aborts by itself
  task automatic abort_rows();
    foreach (l3_image[key]) begin
      kc_lpm_l3_row_t row_word;
      bit             changed;
      row_word = l3_image[key];
      changed  = 0;
      for (int s = 0; s < L3_SLOTS; s++) begin
        if (row_word[s].state == ST_PEND_ADD) begin
          row_word[s] = '0;
          changed = 1;
        end else if (row_word[s].state == ST_PEND_DEL) begin
          row_word[s].state = ST_VALID;
          changed = 1;
        end
      end
      if (changed) begin
        l3_image[key] = row_word;
        l3_put(key / L3RowKey, key % L3RowKey, row_word, '1);
      end
    end
    foreach (vrf_image[key]) begin
      kc_lpm_vrf_row_t row_word;
      row_word = vrf_image[key];
      for (int family = 0; family < VRF_FAMILIES; family++) begin
        row_word[family].next_pending = 1'b0;
      end
      vrf_image[key] = row_word;
      vrf_put(key, row_word);
    end
  endtask

  task automatic traffic(int cycles, bit parity_a, bit parity_b);
    allow_parity[0] = parity_a;
    allow_parity[1] = parity_b;
    traffic_on = 1;
    wait_cycles(cycles);
  endtask

  task automatic stop_traffic();
    traffic_on = 0;
    wait_cycles(DrainCycles);
  endtask

  function automatic void set_targets(tb_version a, tb_version b);
    target_routes = a.routes;
    foreach (b.routes[r]) target_routes.push_back(b.routes[r]);
  endfunction

  // uncorrectable word in one l3 slot of a route of the settled table
  task automatic inject_route(tb_version version);
    tb_loc_t loc;
    int      half;
    int      bit_a;
    int      bit_b;
    do begin
      inj_route = version.routes[$urandom_range(version.routes.size()-1)];
    end while (inj_route.len == 0 || !route_loc.exists(
        inj_route
    ));
    loc   = route_loc[inj_route];
    half  = (loc.half_mask == 2'b11) ? $urandom_range(1) : ((loc.half_mask == 2'b10) ? 1 : 0);
    bit_a = $urandom_range(L3_SLOT_CW_W - 1);
    do begin
      bit_b = $urandom_range(L3_SLOT_CW_W - 1);
    end while (bit_b == bit_a);
    inj_half = inj_route.ipv6 ? 0 : half;
    inj_row  = int'(loc.row);
    @(negedge clk);
    err_inj.arm = 1'b1;
    err_inj.table_id = TBL_L3;
    err_inj.slot = loc.slot;
    err_inj.double_bit = 1'b1;
    err_inj.bit_a = 10'(bit_a);
    err_inj.bit_b = 10'(bit_b);
    l3_put(half, int'(loc.row), l3_image[half*L3RowKey+int'(loc.row)], '0);
    while (!inj_taken) @(posedge clk);
    @(negedge clk);
    err_inj.arm = 1'b0;
    wait_cycles(DrainCycles);
    $display("injected: %s v%0d /%0d in half %0d row %0d slot %0d",
             inj_route.ipv6 ? "ipv6" : "ipv4", inj_route.vrf, inj_route.len, half, loc.row,
             loc.slot);
    inj_half = half;
    inj_on   = 1;
  endtask

  task automatic repair_route();
    inj_on = 0;
    for (int half = 0; half < L3_HALVES; half++) begin
      if (l3_image.exists(half * L3RowKey + inj_row)) begin
        l3_put(half, inj_row, l3_image[half*L3RowKey+inj_row], '1);
      end
    end
    wait_cycles(DrainCycles);
  endtask

  // one flipped bit in an l2 row of the settled table, corrected on every read
  task automatic inject_pivot_bit(tb_version version);
    tb_entry entry;
    int      pick;
    do begin
      entry = version.entries[$urandom_range(version.entries.size()-1)];
    end while (entry.banks.size() == 0);
    pick = $urandom_range(entry.banks.size() - 1);
    fix_bank = entry.banks[pick];
    fix_row = entry.rows[pick];
    @(negedge clk);
    err_inj.arm = 1'b1;
    err_inj.table_id = TBL_L2;
    err_inj.slot = 4'($urandom_range(L2_PIVOTS - 1));
    err_inj.double_bit = 1'b0;
    err_inj.bit_a = 10'($urandom_range(L2_PIVOT_CW_W - 1));
    l2_put(fix_bank, fix_row, l2_image[fix_bank*L2RowKey+fix_row], '0);
    while (!inj_taken) @(posedge clk);
    @(negedge clk);
    err_inj.arm = 1'b0;
    wait_cycles(DrainCycles);
    fix_on = 1;
  endtask

  initial begin
    tb_version first;
    tb_version second;
    tb_version third;
    bit        parity_old;
    bit        parity_new;

    for (int b = 0; b < L2_BANKS; b++) begin
      l2_req[b]   = 1'b0;
      l2_write[b] = 1'b0;
      l2_row[b]   = '0;
      l2_wmask[b] = '0;
      l2_wdata[b] = '0;
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      l3_req[h]   = 1'b0;
      l3_write[h] = 1'b0;
      l3_row[h]   = '0;
      l3_wmask[h] = '0;
      l3_wdata[h] = '0;
    end
    allow_parity = '{1, 1};

    first = first_version();
    second = next_version(first);
    third = next_version(second);
    set_targets(first, second);
    model[0] = first;
    model[1] = first;

    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // lookups of the init sweep return zeros
    traffic_init = 1;
    traffic(INIT_SWEEP_ROWS + 20, 1, 1);
    stop_traffic();
    traffic_init = 0;

    // first transaction open: the committed epoch sees the first set, the pending one the second
    epoch = $urandom;
    parity_old = epoch[0];
    parity_new = !parity_old;
    layout(first, second, parity_new);
    load_images();
    model[parity_old] = first;
    model[parity_new] = second;
    $display("loaded %0d and %0d routes, %0d l1 slots, %0d l2 rows, %0d l3 rows",
             first.routes.size(), second.routes.size(), l1_image.size(), l2_image.size(),
             l3_image.size());
    traffic(LOOKUP_CYCLES, 1, 1);

    // commit, drain, then settle under traffic of the new epoch
    traffic(ResDelay + 5, parity_new == 0, parity_new == 1);
    fork
      traffic(LOOKUP_CYCLES / 2, parity_new == 0, parity_new == 1);
      begin
        wait_cycles($urandom_range(50, 200));
        pulse(0);
        wait_cycles($urandom_range(20, 60));
        settle_rows();
      end
    join
    stop_traffic();

    // uncorrectable route slot
    set_targets(second, second);
    inject_route(second);
    inj_target_share = 40;
    ecc_err_expected = 0;
    ecc_err_seen = 0;
    traffic(LOOKUP_CYCLES / 2, parity_new == 0, parity_new == 1);
    stop_traffic();
    if (ecc_err_seen != ecc_err_expected) begin
      $display("FAIL uncorrectable lookup count %0d, expected %0d", ecc_err_seen, ecc_err_expected);
      failures++;
    end
    repair_route();
    inj_target_share = 0;

    // correctable pivot word: same answers, every read counted
    inject_pivot_bit(second);
    ecc_fix_expected = 0;
    ecc_fix_seen = 0;
    traffic(LOOKUP_CYCLES / 4, parity_new == 0, parity_new == 1);
    stop_traffic();
    fix_on = 0;
    if (ecc_fix_seen != ecc_fix_expected || ecc_fix_expected == 0) begin
      $display("FAIL corrected lookup count %0d, expected %0d", ecc_fix_seen, ecc_fix_expected);
      failures++;
    end
    l2_put(fix_bank, fix_row, l2_image[fix_bank*L2RowKey+fix_row], '1);
    wait_cycles(DrainCycles);

    // second transaction, aborted under traffic of the committed epoch
    clear_tables();
    second = second.copy();
    third  = next_version(second);
    set_targets(second, third);
    layout(second, third, parity_old);
    load_images();
    model[parity_new] = second;
    model[parity_old] = third;
    traffic(LOOKUP_CYCLES, 1, 1);
    traffic(ResDelay + 5, parity_new == 0, parity_new == 1);
    fork
      traffic(LOOKUP_CYCLES / 2, parity_new == 0, parity_new == 1);
      begin
        wait_cycles($urandom_range(50, 200));
        pulse(1);
      end
    join
    stop_traffic();

    // after the abort rows are cleaned, both parities see the committed set, so a later epoch finds no stale
    // next version or pending entry
    abort_rows();
    model[parity_old] = second;
    traffic(LOOKUP_CYCLES / 2, 1, 1);
    stop_traffic();

    $display("checked %0d lookups (parity 0: %0d, parity 1: %0d), %0d idle cycles, %0d with error",
             checked, parity_seen[0], parity_seen[1], idle_seen, err_seen);
    $display("sources: miss %0d, route %0d, pivot default %0d, l1 default %0d, vrf default %0d",
             source_seen[0], source_seen[1], source_seen[2], source_seen[3], source_seen[4]);
    for (int s = 0; s <= 4; s++) begin
      if (source_seen[s] == 0) begin
        $display("FAIL source %0d never seen", s);
        failures++;
      end
    end
    if (err_seen == 0 || ecc_err_expected == 0) begin
      $display("FAIL no lookup read the uncorrectable word");
      failures++;
    end
    if (failures != 0) begin
      $display("FAILED: %0d mismatches", failures);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
