module kc_alpm
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     pv_valid,
    input  logic [         PV_W-1:0] pv_data,
    input  logic [PROFILE_IDX_W-1:0] pv_profile,
    input  logic [     PV_TAG_W-1:0] pv_tag,
    output logic                     pv_ready,

    output logic                          res_valid,
    output logic           [PV_TAG_W-1:0] res_tag,
    output kc_res_record_t                res_record,

    input  logic                     s_axi_awvalid,
    output logic                     s_axi_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axi_awaddr,
    input  logic [              2:0] s_axi_awprot,
    input  logic                     s_axi_wvalid,
    output logic                     s_axi_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axi_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axi_wstrb,
    output logic                     s_axi_bvalid,
    input  logic                     s_axi_bready,
    output logic [              1:0] s_axi_bresp,
    input  logic                     s_axi_arvalid,
    output logic                     s_axi_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axi_araddr,
    input  logic [              2:0] s_axi_arprot,
    output logic                     s_axi_rvalid,
    input  logic                     s_axi_rready,
    output logic [  AXIL_DATA_W-1:0] s_axi_rdata,
    output logic [              1:0] s_axi_rresp,

    input  logic                   s_axis_cmd_tvalid,
    output logic                   s_axis_cmd_tready,
    input  logic [AXIS_DATA_W-1:0] s_axis_cmd_tdata,
    input  logic                   s_axis_cmd_tlast,

    output logic                   m_axis_rcpt_tvalid,
    input  logic                   m_axis_rcpt_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_rcpt_tdata,
    output logic                   m_axis_rcpt_tlast,

    output logic irq
);

  localparam int RcptSpaceW = $clog2(RCPT_FIFO_DEPTH + 1);

  logic rst_sync_n;

  // key builder
  kc_lkp_meta_t keybld_all_meta_s4;
  logic keybld_all_init_s4;
  kc_em_key_t keybld_em_key_s4;
  kc_lpm_key_t keybld_lpm_key_s4;
  kc_acl_key_t keybld_acl_key_s4;
  logic [RANGE_N-1:0] keybld_res_range_hits_s4;
  logic [2:0] keybld_res_enables_s4;
  logic keybld_res_em_first_s4;
  logic keybld_res_em_fallback_s4;

  // lpm and acl results
  kc_lpm_res_t lpm_res_s19;
  kc_acl_res_t acl_res_s19;

  // exact match
  logic em_tmem_lkp_valid[EM_BANKS];
  logic [EM_ROW_W-1:0] em_tmem_lkp_row[EM_BANKS];
  kc_em_row_t tmem_em_lkp_row_s10[EM_BANKS];
  logic [EM_SLOTS-1:0] tmem_em_lkp_err_s10[EM_BANKS];
  logic [EM_SLOTS-1:0] tmem_em_lkp_fix_s10[EM_BANKS];
  logic em_stash_lkp_valid_s8;
  logic em_stash_lkp_wide_s8;
  logic em_stash_lkp_parity_s8;
  logic [EM_KEY_WIDE_W-1:0] em_stash_lkp_key_s8;
  logic stash_em_lkp_hit_s10;
  logic [STASH_IDX_W-1:0] stash_em_lkp_idx_s10;
  logic [EM_RESULT_W-1:0] stash_em_lkp_result_s10;
  kc_em_res_t em_res_s13;
  logic em_hitmem_wide_s13;

  // table memory maintenance
  logic upd_tmem_em_mnt_req[EM_BANKS];
  logic upd_tmem_em_mnt_write[EM_BANKS];
  logic [EM_ROW_W-1:0] upd_tmem_em_mnt_row[EM_BANKS];
  logic [EM_SLOTS-1:0] upd_tmem_em_mnt_wmask[EM_BANKS];
  kc_em_row_t upd_tmem_em_mnt_wdata[EM_BANKS];
  logic tmem_upd_em_mnt_gnt[EM_BANKS];
  logic tmem_upd_em_mnt_rvalid[EM_BANKS];
  kc_em_row_t tmem_upd_em_mnt_rdata[EM_BANKS];
  logic [EM_SLOTS-1:0] tmem_upd_em_mnt_rerr[EM_BANKS];
  logic [EM_SLOTS-1:0] tmem_upd_em_mnt_rfix[EM_BANKS];
  logic [EM_SLOTS-1:0][EM_SLOT_CW_W-1:0] tmem_upd_em_mnt_rraw[EM_BANKS];
  logic tmem_upd_em_mnt_wdone[EM_BANKS];
  logic tmem_all_init_done;
  logic tmem_all_init_busy;
  logic [$clog2(INIT_SWEEP_ROWS)-1:0] tmem_all_init_row;
  logic tmem_all_inj_hold;

  // stash and hit bits
  logic upd_stash_we;
  logic [STASH_IDX_W-1:0] upd_stash_idx;
  kc_stash_entry_t upd_stash_entry;
  logic upd_stash_settle;
  logic upd_stash_abort;
  kc_stash_entry_t stash_upd_entries[STASH_N];
  logic upd_hitmem_clr_valid;
  kc_em_hit_loc_t upd_hitmem_clr_loc;
  logic upd_hitmem_clr_wide;
  logic hitmem_host_hit_drop;
  logic hitmem_scan_gnt;
  logic hitmem_scan_rvalid;
  logic [EM_SLOTS*3-1:0] hitmem_scan_rdata;

  // update engine
  logic cmd_upd_valid;
  logic cmd_upd_ready;
  logic [AXIS_DATA_W-1:0] cmd_upd_data;
  logic cmd_upd_last;
  logic upd_rcpt_valid;
  logic upd_rcpt_ready;
  logic [AXIS_DATA_W-1:0] upd_rcpt_data;
  logic upd_rcpt_last;
  logic [RcptSpaceW-1:0] rcpt_fifo_space;
  logic [EPOCH_W-1:0] upd_all_epoch;
  logic [SEED_W-1:0] upd_all_seed_a;
  logic [SEED_W-1:0] upd_all_seed_b;
  logic upd_em_gen_a;
  logic upd_em_gen_b;
  logic upd_em_rehash_active;
  logic upd_host_rehash_paused;
  logic upd_em_rehash_way;
  logic [SEED_W-1:0] upd_em_rehash_seed;
  logic [EM_ROW_W-1:0] upd_em_rehash_cursor;
  logic upd_host_busy;
  logic upd_host_txn_open;
  logic [15:0] upd_host_em_count;
  logic upd_host_command;
  logic [RCODE_N-1:0] upd_host_receipt_code;
  logic upd_host_commit;
  logic upd_host_abort;

  // host side
  logic [1:0] host_upd_seed_we;
  logic [SEED_W-1:0] host_upd_seed_wdata;
  logic [6:0] host_upd_cuckoo_bound;
  kc_err_inj_t host_tmem_err_inj;
  logic tmem_host_inj_taken;
  kc_ecc_event_t tmem_host_ecc_event;
  logic [5:0] tmem_host_ecc_corrected_count;
  logic [5:0] tmem_host_ecc_uncorrectable_count;
  logic tmem_host_mnt_stall;
  logic tmem_host_ecc_corr_any;
  logic tmem_host_ecc_uncorr_any;
  logic host_keybld_prof_we;
  logic [PROFILE_IDX_W-1:0] host_keybld_prof_addr;
  kc_profile_t host_keybld_prof_wdata;
  kc_range_cfg_t host_keybld_range_cfg[RANGE_N];
  logic cmd_host_empty;
  logic rcpt_host_full;
  logic res_host_lookup;
  logic res_host_em_hit;
  logic res_host_stash_hit;
  logic res_host_lpm_hit;
  logic res_host_acl_hit;
  kc_evt_t all_host_evt;

  // reset and lookup admission
  kc_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      pv_ready <= 1'b0;
    end else if (!pv_ready) begin
      pv_ready <= 1'b1;
    end
  end

  kc_keybld u_keybld (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .pv_enable                (pv_ready),
      .pv_valid                 (pv_valid),
      .pv_data                  (pv_data),
      .pv_profile               (pv_profile),
      .pv_tag                   (pv_tag),
      .upd_keybld_epoch         (upd_all_epoch),
      .tmem_keybld_init_done    (tmem_all_init_done),
      .host_keybld_prof_we      (host_keybld_prof_we),
      .host_keybld_prof_addr    (host_keybld_prof_addr),
      .host_keybld_prof_wdata   (host_keybld_prof_wdata),
      .host_keybld_range_cfg    (host_keybld_range_cfg),
      .keybld_all_meta_s4       (keybld_all_meta_s4),
      .keybld_all_init_s4       (keybld_all_init_s4),
      .keybld_em_key_s4         (keybld_em_key_s4),
      .keybld_lpm_key_s4        (keybld_lpm_key_s4),
      .keybld_acl_key_s4        (keybld_acl_key_s4),
      .keybld_res_range_hits_s4 (keybld_res_range_hits_s4),
      .keybld_res_enables_s4    (keybld_res_enables_s4),
      .keybld_res_em_first_s4   (keybld_res_em_first_s4),
      .keybld_res_em_fallback_s4(keybld_res_em_fallback_s4)
  );

  kc_em_lkp u_em_lkp (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .keybld_em_key_s4       (keybld_em_key_s4),
      .keybld_em_meta_s4      (keybld_all_meta_s4),
      .keybld_em_init_s4      (keybld_all_init_s4),
      .upd_all_seed_a         (upd_all_seed_a),
      .upd_all_seed_b         (upd_all_seed_b),
      .upd_em_gen_a           (upd_em_gen_a),
      .upd_em_gen_b           (upd_em_gen_b),
      .upd_em_rehash_active   (upd_em_rehash_active),
      .upd_em_rehash_way      (upd_em_rehash_way),
      .upd_em_rehash_seed     (upd_em_rehash_seed),
      .upd_em_rehash_cursor   (upd_em_rehash_cursor),
      .em_tmem_lkp_valid      (em_tmem_lkp_valid),
      .em_tmem_lkp_row        (em_tmem_lkp_row),
      .tmem_em_lkp_row_s10    (tmem_em_lkp_row_s10),
      .tmem_em_lkp_err_s10    (tmem_em_lkp_err_s10),
      .tmem_em_lkp_fix_s10    (tmem_em_lkp_fix_s10),
      .em_stash_lkp_valid_s8  (em_stash_lkp_valid_s8),
      .em_stash_lkp_wide_s8   (em_stash_lkp_wide_s8),
      .em_stash_lkp_parity_s8 (em_stash_lkp_parity_s8),
      .em_stash_lkp_key_s8    (em_stash_lkp_key_s8),
      .stash_em_lkp_hit_s10   (stash_em_lkp_hit_s10),
      .stash_em_lkp_idx_s10   (stash_em_lkp_idx_s10),
      .stash_em_lkp_result_s10(stash_em_lkp_result_s10),
      .em_res_s13             (em_res_s13),
      .em_hitmem_wide_s13     (em_hitmem_wide_s13)
  );

  kc_em_stash u_em_stash (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .upd_stash_we           (upd_stash_we),
      .upd_stash_idx          (upd_stash_idx),
      .upd_stash_entry        (upd_stash_entry),
      .upd_stash_settle       (upd_stash_settle),
      .upd_stash_abort        (upd_stash_abort),
      .stash_upd_entries      (stash_upd_entries),
      .em_stash_lkp_valid_s8  (em_stash_lkp_valid_s8),
      .em_stash_lkp_wide_s8   (em_stash_lkp_wide_s8),
      .em_stash_lkp_parity_s8 (em_stash_lkp_parity_s8),
      .em_stash_lkp_key_s8    (em_stash_lkp_key_s8),
      .stash_em_lkp_hit_s10   (stash_em_lkp_hit_s10),
      .stash_em_lkp_idx_s10   (stash_em_lkp_idx_s10),
      .stash_em_lkp_result_s10(stash_em_lkp_result_s10)
  );

  kc_tmem u_tmem (
      .clk                              (clk),
      .rst_n                            (rst_sync_n),
      .em_tmem_lkp_valid                (em_tmem_lkp_valid),
      .em_tmem_lkp_row                  (em_tmem_lkp_row),
      .tmem_em_lkp_row_s10              (tmem_em_lkp_row_s10),
      .tmem_em_lkp_err_s10              (tmem_em_lkp_err_s10),
      .tmem_em_lkp_fix_s10              (tmem_em_lkp_fix_s10),
      .upd_tmem_em_mnt_req              (upd_tmem_em_mnt_req),
      .upd_tmem_em_mnt_write            (upd_tmem_em_mnt_write),
      .upd_tmem_em_mnt_row              (upd_tmem_em_mnt_row),
      .upd_tmem_em_mnt_wmask            (upd_tmem_em_mnt_wmask),
      .upd_tmem_em_mnt_wdata            (upd_tmem_em_mnt_wdata),
      .tmem_upd_em_mnt_gnt              (tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid           (tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata            (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr             (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_rfix             (tmem_upd_em_mnt_rfix),
      .tmem_upd_em_mnt_rraw             (tmem_upd_em_mnt_rraw),
      .tmem_upd_em_mnt_wdone            (tmem_upd_em_mnt_wdone),
      .host_tmem_err_inj                (host_tmem_err_inj),
      .tmem_host_inj_taken              (tmem_host_inj_taken),
      .tmem_host_ecc_event              (tmem_host_ecc_event),
      .tmem_host_ecc_corrected_count    (tmem_host_ecc_corrected_count),
      .tmem_host_ecc_uncorrectable_count(tmem_host_ecc_uncorrectable_count),
      .tmem_host_ecc_corr_any           (tmem_host_ecc_corr_any),
      .tmem_host_ecc_uncorr_any         (tmem_host_ecc_uncorr_any),
      .tmem_host_mnt_stall              (tmem_host_mnt_stall),
      .lpm_tmem_inj_taken               (1'b0),
      .lpm_tmem_ecc_fix_count           ('0),
      .lpm_tmem_ecc_err_count           ('0),
      .lpm_tmem_ecc_fix_any             (1'b0),
      .lpm_tmem_ecc_err_any             (1'b0),
      .lpm_tmem_ecc_event               ('0),
      .lpm_tmem_mnt_stall               (1'b0),
      .acl_tmem_inj_taken               (1'b0),
      .acl_tmem_ecc_fix_count           ('0),
      .acl_tmem_ecc_err_count           ('0),
      .acl_tmem_ecc_fix_any             (1'b0),
      .acl_tmem_ecc_err_any             (1'b0),
      .acl_tmem_ecc_event               ('0),
      .acl_tmem_mnt_stall               (1'b0),
      .tmem_all_init_busy               (tmem_all_init_busy),
      .tmem_all_init_row                (tmem_all_init_row),
      .tmem_all_inj_hold                (tmem_all_inj_hold),
      .tmem_all_init_done               (tmem_all_init_done)
  );

  kc_hitmem u_hitmem (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .em_res_s13          (em_res_s13),
      .em_hitmem_wide_s13  (em_hitmem_wide_s13),
      .upd_hitmem_clr_valid(upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc  (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide (upd_hitmem_clr_wide),
      .hitmem_host_hit_drop(hitmem_host_hit_drop),
      .scan_hitmem_req     (1'b0),
      .scan_hitmem_stash   (1'b0),
      .scan_hitmem_addr    ('0),
      .hitmem_scan_gnt     (hitmem_scan_gnt),
      .hitmem_scan_rvalid  (hitmem_scan_rvalid),
      .hitmem_scan_rdata   (hitmem_scan_rdata)
  );

  // the lpm and acl engines are not wired yet
  assign lpm_res_s19 = '0;
  assign acl_res_s19 = '0;

  kc_resolve u_resolve (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .keybld_res_meta_s4       (keybld_all_meta_s4),
      .keybld_res_init_s4       (keybld_all_init_s4),
      .keybld_res_range_hits_s4 (keybld_res_range_hits_s4),
      .keybld_res_enables_s4    (keybld_res_enables_s4),
      .keybld_res_em_first_s4   (keybld_res_em_first_s4),
      .keybld_res_em_fallback_s4(keybld_res_em_fallback_s4),
      .em_res_s13               (em_res_s13),
      .lpm_res_s19              (lpm_res_s19),
      .acl_res_s19              (acl_res_s19),
      .res_valid                (res_valid),
      .res_tag                  (res_tag),
      .res_record               (res_record),
      .res_host_lookup          (res_host_lookup),
      .res_host_em_hit          (res_host_em_hit),
      .res_host_stash_hit       (res_host_stash_hit),
      .res_host_lpm_hit         (res_host_lpm_hit),
      .res_host_acl_hit         (res_host_acl_hit)
  );

  kc_upd_ctrl u_upd_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .tmem_all_init_done    (tmem_all_init_done),
      .cmd_upd_valid         (cmd_upd_valid),
      .cmd_upd_ready         (cmd_upd_ready),
      .cmd_upd_data          (cmd_upd_data),
      .cmd_upd_last          (cmd_upd_last),
      .upd_rcpt_valid        (upd_rcpt_valid),
      .upd_rcpt_ready        (upd_rcpt_ready),
      .upd_rcpt_data         (upd_rcpt_data),
      .upd_rcpt_last         (upd_rcpt_last),
      .rcpt_fifo_space       (rcpt_fifo_space),
      .upd_all_epoch         (upd_all_epoch),
      .host_upd_seed_we      (host_upd_seed_we),
      .host_upd_seed_wdata   (host_upd_seed_wdata),
      .host_upd_cuckoo_bound (host_upd_cuckoo_bound),
      .upd_all_seed_a        (upd_all_seed_a),
      .upd_all_seed_b        (upd_all_seed_b),
      .upd_em_gen_a          (upd_em_gen_a),
      .upd_em_gen_b          (upd_em_gen_b),
      .upd_em_rehash_active  (upd_em_rehash_active),
      .upd_em_rehash_way     (upd_em_rehash_way),
      .upd_em_rehash_seed    (upd_em_rehash_seed),
      .upd_em_rehash_cursor  (upd_em_rehash_cursor),
      .upd_tmem_em_mnt_req   (upd_tmem_em_mnt_req),
      .upd_tmem_em_mnt_write (upd_tmem_em_mnt_write),
      .upd_tmem_em_mnt_row   (upd_tmem_em_mnt_row),
      .upd_tmem_em_mnt_wmask (upd_tmem_em_mnt_wmask),
      .upd_tmem_em_mnt_wdata (upd_tmem_em_mnt_wdata),
      .tmem_upd_em_mnt_gnt   (tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid(tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr  (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_wdone (tmem_upd_em_mnt_wdone),
      .upd_stash_we          (upd_stash_we),
      .upd_stash_idx         (upd_stash_idx),
      .upd_stash_entry       (upd_stash_entry),
      .upd_stash_settle      (upd_stash_settle),
      .upd_stash_abort       (upd_stash_abort),
      .stash_upd_entries     (stash_upd_entries),
      .upd_hitmem_clr_valid  (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc    (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide   (upd_hitmem_clr_wide),
      .upd_host_busy         (upd_host_busy),
      .upd_host_rehash_paused(upd_host_rehash_paused),
      .upd_host_txn_open     (upd_host_txn_open),
      .upd_host_em_count     (upd_host_em_count),
      .upd_host_command      (upd_host_command),
      .upd_host_receipt_code (upd_host_receipt_code),
      .upd_host_commit       (upd_host_commit),
      .upd_host_abort        (upd_host_abort)
  );

  kc_host_cmd u_host_cmd (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axis_cmd_tvalid  (s_axis_cmd_tvalid),
      .s_axis_cmd_tready  (s_axis_cmd_tready),
      .s_axis_cmd_tdata   (s_axis_cmd_tdata),
      .s_axis_cmd_tlast   (s_axis_cmd_tlast),
      .tmem_host_init_done(tmem_all_init_done),
      .cmd_upd_valid      (cmd_upd_valid),
      .cmd_upd_ready      (cmd_upd_ready),
      .cmd_upd_data       (cmd_upd_data),
      .cmd_upd_last       (cmd_upd_last),
      .upd_rcpt_valid     (upd_rcpt_valid),
      .upd_rcpt_ready     (upd_rcpt_ready),
      .upd_rcpt_data      (upd_rcpt_data),
      .upd_rcpt_last      (upd_rcpt_last),
      .m_axis_rcpt_tvalid (m_axis_rcpt_tvalid),
      .m_axis_rcpt_tready (m_axis_rcpt_tready),
      .m_axis_rcpt_tdata  (m_axis_rcpt_tdata),
      .m_axis_rcpt_tlast  (m_axis_rcpt_tlast),
      .rcpt_fifo_space    (rcpt_fifo_space),
      .cmd_host_empty     (cmd_host_empty),
      .rcpt_host_full     (rcpt_host_full)
  );

  // counter events
  always_comb begin
    all_host_evt                   = '0;
    all_host_evt.lookup            = res_host_lookup;
    all_host_evt.em_hit            = res_host_em_hit;
    all_host_evt.stash_hit         = res_host_stash_hit;
    all_host_evt.lpm_hit           = res_host_lpm_hit;
    all_host_evt.acl_hit           = res_host_acl_hit;
    all_host_evt.ecc_corrected     = tmem_host_ecc_corrected_count;
    all_host_evt.ecc_uncorrectable = tmem_host_ecc_uncorrectable_count;
    all_host_evt.command           = upd_host_command;
    all_host_evt.receipt_code      = upd_host_receipt_code;
    all_host_evt.txn_commit        = upd_host_commit;
    all_host_evt.txn_abort         = upd_host_abort;
    all_host_evt.mnt_stall         = tmem_host_mnt_stall;
    all_host_evt.hit_drop          = hitmem_host_hit_drop;
  end

  kc_host_regs u_host_regs (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .s_axi_awvalid           (s_axi_awvalid),
      .s_axi_awready           (s_axi_awready),
      .s_axi_awaddr            (s_axi_awaddr),
      .s_axi_awprot            (s_axi_awprot),
      .s_axi_wvalid            (s_axi_wvalid),
      .s_axi_wready            (s_axi_wready),
      .s_axi_wdata             (s_axi_wdata),
      .s_axi_wstrb             (s_axi_wstrb),
      .s_axi_bvalid            (s_axi_bvalid),
      .s_axi_bready            (s_axi_bready),
      .s_axi_bresp             (s_axi_bresp),
      .s_axi_arvalid           (s_axi_arvalid),
      .s_axi_arready           (s_axi_arready),
      .s_axi_araddr            (s_axi_araddr),
      .s_axi_arprot            (s_axi_arprot),
      .s_axi_rvalid            (s_axi_rvalid),
      .s_axi_rready            (s_axi_rready),
      .s_axi_rdata             (s_axi_rdata),
      .s_axi_rresp             (s_axi_rresp),
      .tmem_host_init_done     (tmem_all_init_done),
      .upd_host_busy           (upd_host_busy),
      .upd_host_txn_open       (upd_host_txn_open),
      .upd_host_rehash_active  (upd_em_rehash_active),
      .upd_host_rehash_paused  (upd_host_rehash_paused),
      .upd_host_rehash_way     (upd_em_rehash_way),
      .upd_host_rehash_cursor  (upd_em_rehash_cursor),
      .cmd_host_empty          (cmd_host_empty),
      .rcpt_host_full          (rcpt_host_full),
      .upd_host_epoch          (upd_all_epoch),
      .upd_host_em_count       (upd_host_em_count),
      .upd_host_seed_a         (upd_all_seed_a),
      .upd_host_seed_b         (upd_all_seed_b),
      .host_upd_seed_we        (host_upd_seed_we),
      .host_upd_seed_wdata     (host_upd_seed_wdata),
      .host_upd_cuckoo_bound   (host_upd_cuckoo_bound),
      .tmem_host_ecc_event     (tmem_host_ecc_event),
      .tmem_host_ecc_corr_any  (tmem_host_ecc_corr_any),
      .tmem_host_ecc_uncorr_any(tmem_host_ecc_uncorr_any),
      .hitmem_host_hit_drop    (hitmem_host_hit_drop),
      .host_tmem_err_inj       (host_tmem_err_inj),
      .tmem_host_inj_taken     (tmem_host_inj_taken),
      .all_host_evt            (all_host_evt),
      .host_keybld_prof_we     (host_keybld_prof_we),
      .host_keybld_prof_addr   (host_keybld_prof_addr),
      .host_keybld_prof_wdata  (host_keybld_prof_wdata),
      .host_keybld_range_cfg   (host_keybld_range_cfg),
      .irq                     (irq)
  );

endmodule
