module tb_upd_audit;
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
  import kc_upd_audit_pkg::*;
  import kc_upd_audit_tb_pkg::*;

  parameter int LOOKUP_PERCENT = 40;
  parameter int FILL_EM = 240;
  parameter int FILL_L2 = 60;
  parameter int FILL_L3 = 200;
  parameter int FILL_VRF = 120;
  parameter int FILL_ACL = 120;
  parameter int ERROR_PERCENT = 30;
  parameter int L3_SPAN = 1024;
  parameter int RANGE_MAX = 512;
  parameter int VRF_ERROR_ROWS = 700;
  parameter int L3_LIVE_ROWS = 2100;

  localparam int WaitLimit = 400000;
  localparam int InitRowW = $clog2(INIT_SWEEP_ROWS);

  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic                init_busy = 1'b0;
  logic [InitRowW-1:0] init_row = '0;
  int                  errors = 0;
  bit                  traffic = 1'b0;

  always #5 clk = !clk;

  // controller side
  logic                                     start = 1'b0;
  kc_cmd_hdr_t                              hdr = '0;
  logic             [CMD_BEATS_MAX-1:0][63:0] beats = '0;
  logic                                     done;
  kc_rcode_e                                code;
  kc_audit_result_t                         result;
  logic                                     active;
  logic                                     acl_count_valid;
  logic             [AUDIT_ACL_COUNT_W-1:0] acl_count[ACL_BANKS];

  // one port set per table: engine side, audit side, banks
`define TB_TABLE(T, N, RW, S, RT, CW)                                              \
  logic                 upd_tmem_``T``_mnt_req    [N];                             \
  logic                 upd_tmem_``T``_mnt_write  [N];                             \
  logic      [RW-1:0]   upd_tmem_``T``_mnt_row    [N];                             \
  logic      [S-1:0]    upd_tmem_``T``_mnt_wmask  [N];                             \
  RT                    upd_tmem_``T``_mnt_wdata  [N];                             \
  logic                 audit_tmem_``T``_mnt_req  [N];                             \
  logic                 audit_tmem_``T``_mnt_write[N];                             \
  logic      [RW-1:0]   audit_tmem_``T``_mnt_row  [N];                             \
  logic      [S-1:0]    audit_tmem_``T``_mnt_wmask[N];                             \
  RT                    audit_tmem_``T``_mnt_wdata[N];                             \
  logic                 mux_tmem_``T``_mnt_req    [N];                             \
  logic                 mux_tmem_``T``_mnt_write  [N];                             \
  logic      [RW-1:0]   mux_tmem_``T``_mnt_row    [N];                             \
  logic      [S-1:0]    mux_tmem_``T``_mnt_wmask  [N];                             \
  RT                    mux_tmem_``T``_mnt_wdata  [N];                             \
  logic                 tmem_mux_``T``_mnt_gnt    [N];                             \
  logic                 tmem_mux_``T``_mnt_rvalid [N];                             \
  logic                 tmem_mux_``T``_mnt_wdone  [N];                             \
  logic                 tmem_upd_``T``_mnt_gnt    [N];                             \
  logic                 tmem_upd_``T``_mnt_rvalid [N];                             \
  logic                 tmem_upd_``T``_mnt_wdone  [N];                             \
  logic                 tmem_audit_``T``_mnt_gnt  [N];                             \
  logic                 tmem_audit_``T``_mnt_rvalid[N];                            \
  logic                 tmem_audit_``T``_mnt_wdone[N];                             \
  RT                    tmem_all_``T``_mnt_rdata  [N];                             \
  logic      [S-1:0]    tmem_all_``T``_mnt_rerr   [N];                             \
  logic      [S-1:0]    tmem_all_``T``_mnt_rfix   [N];                             \
  logic                 T``_lkp_valid             [N];                             \
  logic      [RW-1:0]   T``_lkp_row               [N];                             \
  logic                 T``_inj_valid             [N];                             \
  logic      [$clog2(S)-1:0] T``_inj_slot         [N];                             \
  logic      [CW-1:0]   T``_inj_mask              [N];                             \
  logic                 T``_inj_taken             [N];

  `TB_TABLE(em, EM_BANKS, EM_ROW_W, EM_SLOTS, kc_em_row_t, EM_SLOT_CW_W)
  `TB_TABLE(l2, L2_BANKS, L2_ROW_W, L2_PIVOTS, kc_lpm_l2_row_t,
            L2_PIVOT_W + secded_check_w(L2_PIVOT_W))
  `TB_TABLE(l3, L3_HALVES, L3_ROW_W, L3_SLOTS, kc_lpm_l3_row_t,
            L3_SLOT_W + secded_check_w(L3_SLOT_W))
  `TB_TABLE(vrf, 1, VRF_W, VRF_FAMILIES, kc_lpm_vrf_row_t, VRF_DEF_W + secded_check_w(VRF_DEF_W))
  `TB_TABLE(acl, ACL_BANKS, ACL_ROW_W, ACL_SLOTS, kc_acl_row_t,
            ACL_SLOT_W + secded_check_w(ACL_SLOT_W))

  // banks
`define TB_BANKS(T, N, NR, S, SW)                                                \
  for (genvar b = 0; b < N; b++) begin : g_``T``_bank                              \
    kc_tmem_bank #(                                                                \
        .SLOT_W(SW),                                                               \
        .SLOTS (S),                                                                \
        .ROWS  (NR)                                                                \
    ) u_bank (                                                                     \
        .clk              (clk),                                                   \
        .rst_n            (rst_n),                                                 \
        .init_busy        (init_busy),                                             \
        .init_row         (init_row),                                              \
        .lkp_valid        (T``_lkp_valid[b]),                                      \
        .lkp_row          (T``_lkp_row[b]),                                        \
        .lkp_slots        (),                                                      \
        .lkp_slot_err     (),                                                      \
        .lkp_slot_fix     (),                                                      \
        .mnt_req          (mux_tmem_``T``_mnt_req[b]),                             \
        .mnt_write        (mux_tmem_``T``_mnt_write[b]),                           \
        .mnt_row          (mux_tmem_``T``_mnt_row[b]),                             \
        .mnt_wmask        (mux_tmem_``T``_mnt_wmask[b]),                           \
        .mnt_wdata        (mux_tmem_``T``_mnt_wdata[b]),                           \
        .mnt_gnt          (tmem_mux_``T``_mnt_gnt[b]),                             \
        .mnt_rvalid       (tmem_mux_``T``_mnt_rvalid[b]),                          \
        .mnt_rdata        (tmem_all_``T``_mnt_rdata[b]),                           \
        .mnt_rerr         (tmem_all_``T``_mnt_rerr[b]),                            \
        .mnt_rfix         (tmem_all_``T``_mnt_rfix[b]),                            \
        .mnt_rraw         (),                                                      \
        .mnt_wdone        (tmem_mux_``T``_mnt_wdone[b]),                           \
        .mnt_stall        (),                                                      \
        .inj_valid        (T``_inj_valid[b]),                                      \
        .inj_slot         (T``_inj_slot[b]),                                       \
        .inj_mask         (T``_inj_mask[b]),                                       \
        .inj_ready        (),                                                      \
        .inj_taken        (T``_inj_taken[b]),                                      \
        .lkp_ecc_fix_count(),                                                      \
        .lkp_ecc_err_count(),                                                      \
        .lkp_ecc_slot     (),                                                      \
        .lkp_ecc_row      (),                                                      \
        .mnt_ecc_fix_count(),                                                      \
        .mnt_ecc_err_count(),                                                      \
        .mnt_ecc_slot     (),                                                      \
        .mnt_ecc_row      ()                                                       \
    );                                                                             \
  end

  `TB_BANKS(em, EM_BANKS, EM_ROWS, EM_SLOTS, EM_SLOT_W)
  `TB_BANKS(l2, L2_BANKS, L2_ROWS, L2_PIVOTS, L2_PIVOT_W)
  `TB_BANKS(l3, L3_HALVES, L3_ROWS, L3_SLOTS, L3_SLOT_W)
  `TB_BANKS(vrf, 1, VRF_N, VRF_FAMILIES, VRF_DEF_W)
  `TB_BANKS(acl, ACL_BANKS, ACL_ROWS, ACL_SLOTS, ACL_SLOT_W)

  kc_upd_audit u_audit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_audit_start         (start),
      .ctrl_all_hdr             (hdr),
      .ctrl_all_beats           (beats),
      .audit_ctrl_done          (done),
      .audit_ctrl_code          (code),
      .audit_ctrl_result        (result),
      .audit_all_active         (active),
      .audit_acl_count_valid    (acl_count_valid),
      .audit_acl_count          (acl_count),
      .audit_tmem_em_mnt_req    (audit_tmem_em_mnt_req),
      .audit_tmem_em_mnt_write  (audit_tmem_em_mnt_write),
      .audit_tmem_em_mnt_row    (audit_tmem_em_mnt_row),
      .audit_tmem_em_mnt_wmask  (audit_tmem_em_mnt_wmask),
      .audit_tmem_em_mnt_wdata  (audit_tmem_em_mnt_wdata),
      .tmem_audit_em_mnt_gnt    (tmem_audit_em_mnt_gnt),
      .tmem_audit_em_mnt_rvalid (tmem_audit_em_mnt_rvalid),
      .tmem_audit_em_mnt_rdata  (tmem_all_em_mnt_rdata),
      .tmem_audit_em_mnt_rerr   (tmem_all_em_mnt_rerr),
      .tmem_audit_em_mnt_rfix   (tmem_all_em_mnt_rfix),
      .tmem_audit_em_mnt_wdone  (tmem_audit_em_mnt_wdone),
      .audit_tmem_l2_mnt_req    (audit_tmem_l2_mnt_req),
      .audit_tmem_l2_mnt_write  (audit_tmem_l2_mnt_write),
      .audit_tmem_l2_mnt_row    (audit_tmem_l2_mnt_row),
      .audit_tmem_l2_mnt_wmask  (audit_tmem_l2_mnt_wmask),
      .audit_tmem_l2_mnt_wdata  (audit_tmem_l2_mnt_wdata),
      .tmem_audit_l2_mnt_gnt    (tmem_audit_l2_mnt_gnt),
      .tmem_audit_l2_mnt_rvalid (tmem_audit_l2_mnt_rvalid),
      .tmem_audit_l2_mnt_rdata  (tmem_all_l2_mnt_rdata),
      .tmem_audit_l2_mnt_rerr   (tmem_all_l2_mnt_rerr),
      .tmem_audit_l2_mnt_rfix   (tmem_all_l2_mnt_rfix),
      .tmem_audit_l2_mnt_wdone  (tmem_audit_l2_mnt_wdone),
      .audit_tmem_l3_mnt_req    (audit_tmem_l3_mnt_req),
      .audit_tmem_l3_mnt_write  (audit_tmem_l3_mnt_write),
      .audit_tmem_l3_mnt_row    (audit_tmem_l3_mnt_row),
      .audit_tmem_l3_mnt_wmask  (audit_tmem_l3_mnt_wmask),
      .audit_tmem_l3_mnt_wdata  (audit_tmem_l3_mnt_wdata),
      .tmem_audit_l3_mnt_gnt    (tmem_audit_l3_mnt_gnt),
      .tmem_audit_l3_mnt_rvalid (tmem_audit_l3_mnt_rvalid),
      .tmem_audit_l3_mnt_rdata  (tmem_all_l3_mnt_rdata),
      .tmem_audit_l3_mnt_rerr   (tmem_all_l3_mnt_rerr),
      .tmem_audit_l3_mnt_rfix   (tmem_all_l3_mnt_rfix),
      .tmem_audit_l3_mnt_wdone  (tmem_audit_l3_mnt_wdone),
      .audit_tmem_vrf_mnt_req   (audit_tmem_vrf_mnt_req[0]),
      .audit_tmem_vrf_mnt_write (audit_tmem_vrf_mnt_write[0]),
      .audit_tmem_vrf_mnt_row   (audit_tmem_vrf_mnt_row[0]),
      .audit_tmem_vrf_mnt_wmask (audit_tmem_vrf_mnt_wmask[0]),
      .audit_tmem_vrf_mnt_wdata (audit_tmem_vrf_mnt_wdata[0]),
      .tmem_audit_vrf_mnt_gnt   (tmem_audit_vrf_mnt_gnt[0]),
      .tmem_audit_vrf_mnt_rvalid(tmem_audit_vrf_mnt_rvalid[0]),
      .tmem_audit_vrf_mnt_rdata (tmem_all_vrf_mnt_rdata[0]),
      .tmem_audit_vrf_mnt_rerr  (tmem_all_vrf_mnt_rerr[0]),
      .tmem_audit_vrf_mnt_rfix  (tmem_all_vrf_mnt_rfix[0]),
      .tmem_audit_vrf_mnt_wdone (tmem_audit_vrf_mnt_wdone[0]),
      .audit_tmem_acl_mnt_req   (audit_tmem_acl_mnt_req),
      .audit_tmem_acl_mnt_write (audit_tmem_acl_mnt_write),
      .audit_tmem_acl_mnt_row   (audit_tmem_acl_mnt_row),
      .audit_tmem_acl_mnt_wmask (audit_tmem_acl_mnt_wmask),
      .audit_tmem_acl_mnt_wdata (audit_tmem_acl_mnt_wdata),
      .tmem_audit_acl_mnt_gnt   (tmem_audit_acl_mnt_gnt),
      .tmem_audit_acl_mnt_rvalid(tmem_audit_acl_mnt_rvalid),
      .tmem_audit_acl_mnt_rdata (tmem_all_acl_mnt_rdata),
      .tmem_audit_acl_mnt_rerr  (tmem_all_acl_mnt_rerr),
      .tmem_audit_acl_mnt_rfix  (tmem_all_acl_mnt_rfix),
      .tmem_audit_acl_mnt_wdone (tmem_audit_acl_mnt_wdone)
  );

`define TB_MUX(T)                                                                  \
      .upd_tmem_``T``_mnt_req     (upd_tmem_``T``_mnt_req),                        \
      .upd_tmem_``T``_mnt_write   (upd_tmem_``T``_mnt_write),                      \
      .upd_tmem_``T``_mnt_row     (upd_tmem_``T``_mnt_row),                        \
      .upd_tmem_``T``_mnt_wmask   (upd_tmem_``T``_mnt_wmask),                      \
      .upd_tmem_``T``_mnt_wdata   (upd_tmem_``T``_mnt_wdata),                      \
      .audit_tmem_``T``_mnt_req   (audit_tmem_``T``_mnt_req),                      \
      .audit_tmem_``T``_mnt_write (audit_tmem_``T``_mnt_write),                    \
      .audit_tmem_``T``_mnt_row   (audit_tmem_``T``_mnt_row),                      \
      .audit_tmem_``T``_mnt_wmask (audit_tmem_``T``_mnt_wmask),                    \
      .audit_tmem_``T``_mnt_wdata (audit_tmem_``T``_mnt_wdata),                    \
      .mux_tmem_``T``_mnt_req     (mux_tmem_``T``_mnt_req),                        \
      .mux_tmem_``T``_mnt_write   (mux_tmem_``T``_mnt_write),                      \
      .mux_tmem_``T``_mnt_row     (mux_tmem_``T``_mnt_row),                        \
      .mux_tmem_``T``_mnt_wmask   (mux_tmem_``T``_mnt_wmask),                      \
      .mux_tmem_``T``_mnt_wdata   (mux_tmem_``T``_mnt_wdata),                      \
      .tmem_mux_``T``_mnt_gnt     (tmem_mux_``T``_mnt_gnt),                        \
      .tmem_mux_``T``_mnt_rvalid  (tmem_mux_``T``_mnt_rvalid),                     \
      .tmem_mux_``T``_mnt_wdone   (tmem_mux_``T``_mnt_wdone),                      \
      .tmem_upd_``T``_mnt_gnt     (tmem_upd_``T``_mnt_gnt),                        \
      .tmem_upd_``T``_mnt_rvalid  (tmem_upd_``T``_mnt_rvalid),                     \
      .tmem_upd_``T``_mnt_wdone   (tmem_upd_``T``_mnt_wdone),                      \
      .tmem_audit_``T``_mnt_gnt   (tmem_audit_``T``_mnt_gnt),                      \
      .tmem_audit_``T``_mnt_rvalid(tmem_audit_``T``_mnt_rvalid),                   \
      .tmem_audit_``T``_mnt_wdone (tmem_audit_``T``_mnt_wdone),

  kc_upd_audit_mux u_mux (
      .clk(clk),
      .rst_n(rst_n),
      `TB_MUX(em)
      `TB_MUX(l2)
      `TB_MUX(l3)
      .upd_tmem_vrf_mnt_req     (upd_tmem_vrf_mnt_req[0]),
      .upd_tmem_vrf_mnt_write   (upd_tmem_vrf_mnt_write[0]),
      .upd_tmem_vrf_mnt_row     (upd_tmem_vrf_mnt_row[0]),
      .upd_tmem_vrf_mnt_wmask   (upd_tmem_vrf_mnt_wmask[0]),
      .upd_tmem_vrf_mnt_wdata   (upd_tmem_vrf_mnt_wdata[0]),
      .audit_tmem_vrf_mnt_req   (audit_tmem_vrf_mnt_req[0]),
      .audit_tmem_vrf_mnt_write (audit_tmem_vrf_mnt_write[0]),
      .audit_tmem_vrf_mnt_row   (audit_tmem_vrf_mnt_row[0]),
      .audit_tmem_vrf_mnt_wmask (audit_tmem_vrf_mnt_wmask[0]),
      .audit_tmem_vrf_mnt_wdata (audit_tmem_vrf_mnt_wdata[0]),
      .mux_tmem_vrf_mnt_req     (mux_tmem_vrf_mnt_req[0]),
      .mux_tmem_vrf_mnt_write   (mux_tmem_vrf_mnt_write[0]),
      .mux_tmem_vrf_mnt_row     (mux_tmem_vrf_mnt_row[0]),
      .mux_tmem_vrf_mnt_wmask   (mux_tmem_vrf_mnt_wmask[0]),
      .mux_tmem_vrf_mnt_wdata   (mux_tmem_vrf_mnt_wdata[0]),
      .tmem_mux_vrf_mnt_gnt     (tmem_mux_vrf_mnt_gnt[0]),
      .tmem_mux_vrf_mnt_rvalid  (tmem_mux_vrf_mnt_rvalid[0]),
      .tmem_mux_vrf_mnt_wdone   (tmem_mux_vrf_mnt_wdone[0]),
      .tmem_upd_vrf_mnt_gnt     (tmem_upd_vrf_mnt_gnt[0]),
      .tmem_upd_vrf_mnt_rvalid  (tmem_upd_vrf_mnt_rvalid[0]),
      .tmem_upd_vrf_mnt_wdone   (tmem_upd_vrf_mnt_wdone[0]),
      .tmem_audit_vrf_mnt_gnt   (tmem_audit_vrf_mnt_gnt[0]),
      .tmem_audit_vrf_mnt_rvalid(tmem_audit_vrf_mnt_rvalid[0]),
      .tmem_audit_vrf_mnt_wdone (tmem_audit_vrf_mnt_wdone[0]),
      `TB_MUX(acl)
      .audit_all_active         (active)
  );

  // lookup traffic on every bank after the init sweep, changed half a cycle before the maintenance handshakes are sampled
  always @(posedge clk) begin
    #1;
    for (int b = 0; b < EM_BANKS; b++) begin
      em_lkp_valid[b] = traffic && ($urandom_range(99) < LOOKUP_PERCENT);
      em_lkp_row[b]   = EM_ROW_W'($urandom_range(EM_ROWS - 1));
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      l2_lkp_valid[b] = traffic && ($urandom_range(99) < LOOKUP_PERCENT);
      l2_lkp_row[b]   = L2_ROW_W'($urandom_range(L2_ROWS - 1));
    end
    for (int b = 0; b < L3_HALVES; b++) begin
      l3_lkp_valid[b] = traffic && ($urandom_range(99) < LOOKUP_PERCENT);
      l3_lkp_row[b]   = L3_ROW_W'($urandom_range(L3_ROWS - 1));
    end
    vrf_lkp_valid[0] = traffic && ($urandom_range(99) < LOOKUP_PERCENT);
    vrf_lkp_row[0]   = VRF_W'($urandom_range(VRF_N - 1));
    for (int b = 0; b < ACL_BANKS; b++) begin
      acl_lkp_valid[b] = traffic && ($urandom_range(99) < LOOKUP_PERCENT);
      acl_lkp_row[b]   = ACL_ROW_W'($urandom_range(ACL_ROWS - 1));
    end
  end

`include "kc_upd_audit_tb_tasks.svh"

endmodule
