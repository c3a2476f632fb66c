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
  logic upd_hitmem_move_valid;
  logic hitmem_upd_move_ready;
  logic upd_hitmem_move_merge;
  kc_em_hit_loc_t upd_hitmem_move_src;
  kc_em_hit_loc_t upd_hitmem_move_dst;
  logic upd_hitmem_move_wide;
  logic [EM_SLOTS-1:0] upd_hitmem_move_guard;
  logic hitmem_scan_gnt;
  logic hitmem_scan_rvalid;
  logic [EM_SLOTS*3-1:0] hitmem_scan_rdata;

  // aging scan
  logic scan_hitmem_req;
  logic scan_hitmem_stash;
  logic scan_hitmem_age;
  logic [EM_BANK_IDX_W+EM_ROW_W-1:0] scan_hitmem_addr;
  logic ctrl_scan_idle;
  logic scan_ctrl_due;
  logic scan_ctrl_busy;
  logic scan_ctrl_aged_valid;
  kc_em_hit_loc_t scan_ctrl_aged_loc;
  logic ctrl_scan_aged_ready;
  logic upd_host_aged;
  logic host_scan_enable;
  logic [1:0] host_scan_limit;
  logic [31:0] host_scan_interval;
  logic host_scan_peek_valid;
  logic host_scan_peek_stash;
  logic [EM_BANK_IDX_W+EM_ROW_W-1:0] host_scan_peek_addr;
  logic scan_host_peek_done;
  logic [EM_SLOTS*3-1:0] scan_host_peek_data;
  logic [EM_BANK_IDX_W+EM_ROW_W:0] scan_host_cursor;
  logic [15:0] scan_host_passes;
  logic [L3_ROW_W-1:0] lpm_host_split;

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

  // alpm and acl update engines
  logic ctrl_lpm_start;
  kc_cmd_hdr_t ctrl_all_hdr;
  logic [kc_upd_cmd_pkg::CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] ctrl_all_beats;
  logic ctrl_all_parity;
  logic [kc_upd_cmd_pkg::LOG_SPACE_W-1:0] ctrl_all_log_space;
  logic lpm_ctrl_done;
  kc_rcode_e lpm_ctrl_code;
  logic lpm_ctrl_change;
  logic lpm_ctrl_log_valid;
  kc_txn_row_t lpm_ctrl_log_row;
  logic ctrl_lpm_settle_valid;
  logic ctrl_all_settle_abort;
  kc_txn_row_t ctrl_all_settle_row;
  logic lpm_ctrl_settle_ready;
  logic lpm_ctrl_settle_idle;
  logic ctrl_acl_start;
  logic acl_ctrl_done;
  kc_rcode_e acl_ctrl_code;
  logic acl_ctrl_change;
  logic acl_ctrl_log_valid;
  kc_txn_row_t acl_ctrl_log_row;
  logic ctrl_acl_settle_valid;
  logic acl_ctrl_settle_ready;
  logic acl_ctrl_settle_idle;
  logic audit_acl_count_valid;
  logic [kc_upd_acl_pkg::ACL_COUNT_W-1:0] audit_acl_count[ACL_BANKS];

  // alpm and acl lookups
  logic [L1_IDX_W-1:0] l1_lpm_idx_s9;
  logic [L2_PIVOTS-1:0] tmem_upd_l2_mnt_rfix[L2_BANKS];
  logic [L2_PIVOTS-1:0][kc_lpm_pkg::L2_PIVOT_CW_W-1:0] tmem_upd_l2_mnt_rraw[L2_BANKS];
  logic [L3_SLOTS-1:0] tmem_upd_l3_mnt_rfix[L3_HALVES];
  logic [L3_SLOTS-1:0][kc_lpm_pkg::L3_SLOT_CW_W-1:0] tmem_upd_l3_mnt_rraw[L3_HALVES];
  logic [VRF_FAMILIES-1:0] tmem_upd_vrf_mnt_rfix;
  logic [VRF_FAMILIES-1:0][kc_lpm_pkg::VRF_DEF_CW_W-1:0] tmem_upd_vrf_mnt_rraw;
  logic [ACL_SLOTS-1:0] tmem_acl_lkp_fix_s9[ACL_BANKS];
  logic [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rfix[ACL_BANKS];
  kc_acl_pkg::kc_acl_row_cw_t tmem_upd_acl_mnt_rraw[ACL_BANKS];
  logic lpm_l1_lkp_valid_s5;
  logic lpm_l1_lkp_parity_s5;
  logic lpm_l1_lkp_ipv6_s5;
  kc_lpm_full_key_t lpm_l1_lkp_key_s5;
  logic l1_lpm_hit_s9;
  logic [LPM_KEY_LEN_W-1:0] l1_lpm_len_s9;
  kc_lpm_l1_ver_t l1_lpm_ver_s9;
  logic lpm_tmem_l2_lkp_valid[L2_BANKS];
  logic [L2_ROW_W-1:0] lpm_tmem_l2_lkp_row[L2_BANKS];
  kc_lpm_l2_row_t tmem_lpm_l2_lkp_row_s12[L2_BANKS];
  logic [L2_PIVOTS-1:0] tmem_lpm_l2_lkp_err_s12[L2_BANKS];
  logic lpm_tmem_l3_lkp_valid[L3_HALVES];
  logic [L3_ROW_W-1:0] lpm_tmem_l3_lkp_row[L3_HALVES];
  kc_lpm_l3_row_t tmem_lpm_l3_lkp_row_s17[L3_HALVES];
  logic [L3_SLOTS-1:0] tmem_lpm_l3_lkp_err_s17[L3_HALVES];
  logic lpm_tmem_vrf_lkp_valid;
  logic [VRF_W-1:0] lpm_tmem_vrf_lkp_row;
  kc_lpm_vrf_row_t tmem_lpm_vrf_lkp_row_s17;
  logic [VRF_FAMILIES-1:0] tmem_lpm_vrf_lkp_err_s17;
  logic upd_l1_we;
  logic [L1_IDX_W-1:0] upd_l1_idx;
  kc_lpm_l1_entry_t upd_l1_entry;
  logic ctrl_all_txn_settle;
  logic ctrl_all_txn_abort;
  kc_lpm_l1_entry_t l1_upd_entries[L1_N];
  logic upd_tmem_l2_mnt_req[L2_BANKS];
  logic upd_tmem_l2_mnt_write[L2_BANKS];
  logic [L2_ROW_W-1:0] upd_tmem_l2_mnt_row[L2_BANKS];
  logic [L2_PIVOTS-1:0] upd_tmem_l2_mnt_wmask[L2_BANKS];
  kc_lpm_l2_row_t upd_tmem_l2_mnt_wdata[L2_BANKS];
  logic tmem_upd_l2_mnt_gnt[L2_BANKS];
  logic tmem_upd_l2_mnt_rvalid[L2_BANKS];
  kc_lpm_l2_row_t tmem_upd_l2_mnt_rdata[L2_BANKS];
  logic [L2_PIVOTS-1:0] tmem_upd_l2_mnt_rerr[L2_BANKS];
  logic tmem_upd_l2_mnt_wdone[L2_BANKS];
  logic upd_tmem_l3_mnt_req[L3_HALVES];
  logic upd_tmem_l3_mnt_write[L3_HALVES];
  logic [L3_ROW_W-1:0] upd_tmem_l3_mnt_row[L3_HALVES];
  logic [L3_SLOTS-1:0] upd_tmem_l3_mnt_wmask[L3_HALVES];
  kc_lpm_l3_row_t upd_tmem_l3_mnt_wdata[L3_HALVES];
  logic tmem_upd_l3_mnt_gnt[L3_HALVES];
  logic tmem_upd_l3_mnt_rvalid[L3_HALVES];
  kc_lpm_l3_row_t tmem_upd_l3_mnt_rdata[L3_HALVES];
  logic [L3_SLOTS-1:0] tmem_upd_l3_mnt_rerr[L3_HALVES];
  logic tmem_upd_l3_mnt_wdone[L3_HALVES];
  logic upd_tmem_vrf_mnt_req;
  logic upd_tmem_vrf_mnt_write;
  logic [VRF_W-1:0] upd_tmem_vrf_mnt_row;
  logic [VRF_FAMILIES-1:0] upd_tmem_vrf_mnt_wmask;
  kc_lpm_vrf_row_t upd_tmem_vrf_mnt_wdata;
  logic tmem_upd_vrf_mnt_gnt;
  logic tmem_upd_vrf_mnt_rvalid;
  kc_lpm_vrf_row_t tmem_upd_vrf_mnt_rdata;
  logic [VRF_FAMILIES-1:0] tmem_upd_vrf_mnt_rerr;
  logic tmem_upd_vrf_mnt_wdone;
  logic lpm_tmem_inj_taken;
  logic [5:0] lpm_tmem_ecc_fix_count;
  logic [5:0] lpm_tmem_ecc_err_count;
  logic lpm_tmem_ecc_fix_any;
  logic lpm_tmem_ecc_err_any;
  kc_ecc_event_t lpm_tmem_ecc_event;
  logic lpm_tmem_mnt_stall;
  kc_acl_group_cfg_t upd_acl_group_cfg[ACL_GROUPS];
  kc_acl_bank_cfg_t upd_acl_bank_cfg[ACL_BANKS];
  logic acl_tmem_lkp_valid[ACL_BANKS];
  logic [ACL_ROW_W-1:0] acl_tmem_lkp_row[ACL_BANKS];
  kc_acl_row_t tmem_acl_lkp_row_s9[ACL_BANKS];
  logic [ACL_SLOTS-1:0] tmem_acl_lkp_err_s9[ACL_BANKS];
  logic acl_ovf_lkp_valid_s5;
  logic acl_ovf_lkp_wide_s5;
  logic acl_ovf_lkp_parity_s5;
  logic [ACL_KEY_WIDE_W-1:0] acl_ovf_lkp_key_s5;
  kc_acl_res_t ovf_acl_lkp_res_s10;
  logic [ACL_OVF_IDX_W-1:0] ovf_acl_lkp_idx_s10;
  logic acl_hit_lane_valid_s11[ACL_LANES];
  logic [ACL_BANK_IDX_W-1:0] acl_hit_lane_bank_s11[ACL_LANES];
  logic [ACL_SLOT_IDX_W-1:0] acl_hit_lane_slot_s11[ACL_LANES];
  logic upd_aclhit_clr_valid;
  kc_upd_acl_pkg::kc_upd_acl_loc_t upd_aclhit_clr_loc;
  logic [ACL_ROW_W-1:0] upd_aclhit_clr_row;
  logic host_aclhit_rd_valid;
  logic host_aclhit_rd_clear;
  logic [8:0] host_aclhit_rd_word;
  logic aclhit_host_rd_done;
  logic [AXIL_DATA_W-1:0] aclhit_host_rd_data;
  logic upd_ovf_we;
  logic [ACL_OVF_IDX_W-1:0] upd_ovf_idx;
  kc_acl_ovf_entry_t upd_ovf_entry;
  kc_acl_ovf_entry_t ovf_upd_entries[ACL_OVF_N];
  logic upd_tmem_acl_mnt_req[ACL_BANKS];
  logic upd_tmem_acl_mnt_write[ACL_BANKS];
  logic [ACL_ROW_W-1:0] upd_tmem_acl_mnt_row[ACL_BANKS];
  logic [ACL_SLOTS-1:0] upd_tmem_acl_mnt_wmask[ACL_BANKS];
  kc_acl_row_t upd_tmem_acl_mnt_wdata[ACL_BANKS];
  logic tmem_upd_acl_mnt_gnt[ACL_BANKS];
  logic tmem_upd_acl_mnt_rvalid[ACL_BANKS];
  kc_acl_row_t tmem_upd_acl_mnt_rdata[ACL_BANKS];
  logic [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr[ACL_BANKS];
  logic tmem_upd_acl_mnt_wdone[ACL_BANKS];
  logic acl_tmem_inj_taken;
  logic [5:0] acl_tmem_ecc_fix_count;
  logic [5:0] acl_tmem_ecc_err_count;
  logic acl_tmem_ecc_fix_any;
  logic acl_tmem_ecc_err_any;
  kc_ecc_event_t acl_tmem_ecc_event;
  logic acl_tmem_mnt_stall;
  kc_evt_t all_host_evt;

  // audit and its port mux in front of the table memories
  logic ctrl_audit_start;
  logic audit_ctrl_done;
  kc_rcode_e audit_ctrl_code;
  kc_upd_audit_pkg::kc_audit_result_t audit_ctrl_result;
  logic audit_all_active;
  logic mux_tmem_em_mnt_req[EM_BANKS];
  logic mux_tmem_em_mnt_write[EM_BANKS];
  logic [EM_ROW_W-1:0] mux_tmem_em_mnt_row[EM_BANKS];
  logic [EM_SLOTS-1:0] mux_tmem_em_mnt_wmask[EM_BANKS];
  kc_em_row_t mux_tmem_em_mnt_wdata[EM_BANKS];
  logic audit_tmem_em_mnt_req[EM_BANKS];
  logic audit_tmem_em_mnt_write[EM_BANKS];
  logic [EM_ROW_W-1:0] audit_tmem_em_mnt_row[EM_BANKS];
  logic [EM_SLOTS-1:0] audit_tmem_em_mnt_wmask[EM_BANKS];
  kc_em_row_t audit_tmem_em_mnt_wdata[EM_BANKS];
  logic tmem_mux_em_mnt_gnt[EM_BANKS];
  logic tmem_mux_em_mnt_rvalid[EM_BANKS];
  logic tmem_mux_em_mnt_wdone[EM_BANKS];
  logic tmem_audit_em_mnt_gnt[EM_BANKS];
  logic tmem_audit_em_mnt_rvalid[EM_BANKS];
  logic tmem_audit_em_mnt_wdone[EM_BANKS];
  logic mux_tmem_l2_mnt_req[L2_BANKS];
  logic mux_tmem_l2_mnt_write[L2_BANKS];
  logic [L2_ROW_W-1:0] mux_tmem_l2_mnt_row[L2_BANKS];
  logic [L2_PIVOTS-1:0] mux_tmem_l2_mnt_wmask[L2_BANKS];
  kc_lpm_l2_row_t mux_tmem_l2_mnt_wdata[L2_BANKS];
  logic audit_tmem_l2_mnt_req[L2_BANKS];
  logic audit_tmem_l2_mnt_write[L2_BANKS];
  logic [L2_ROW_W-1:0] audit_tmem_l2_mnt_row[L2_BANKS];
  logic [L2_PIVOTS-1:0] audit_tmem_l2_mnt_wmask[L2_BANKS];
  kc_lpm_l2_row_t audit_tmem_l2_mnt_wdata[L2_BANKS];
  logic tmem_mux_l2_mnt_gnt[L2_BANKS];
  logic tmem_mux_l2_mnt_rvalid[L2_BANKS];
  logic tmem_mux_l2_mnt_wdone[L2_BANKS];
  logic tmem_audit_l2_mnt_gnt[L2_BANKS];
  logic tmem_audit_l2_mnt_rvalid[L2_BANKS];
  logic tmem_audit_l2_mnt_wdone[L2_BANKS];
  logic mux_tmem_l3_mnt_req[L3_HALVES];
  logic mux_tmem_l3_mnt_write[L3_HALVES];
  logic [L3_ROW_W-1:0] mux_tmem_l3_mnt_row[L3_HALVES];
  logic [L3_SLOTS-1:0] mux_tmem_l3_mnt_wmask[L3_HALVES];
  kc_lpm_l3_row_t mux_tmem_l3_mnt_wdata[L3_HALVES];
  logic audit_tmem_l3_mnt_req[L3_HALVES];
  logic audit_tmem_l3_mnt_write[L3_HALVES];
  logic [L3_ROW_W-1:0] audit_tmem_l3_mnt_row[L3_HALVES];
  logic [L3_SLOTS-1:0] audit_tmem_l3_mnt_wmask[L3_HALVES];
  kc_lpm_l3_row_t audit_tmem_l3_mnt_wdata[L3_HALVES];
  logic tmem_mux_l3_mnt_gnt[L3_HALVES];
  logic tmem_mux_l3_mnt_rvalid[L3_HALVES];
  logic tmem_mux_l3_mnt_wdone[L3_HALVES];
  logic tmem_audit_l3_mnt_gnt[L3_HALVES];
  logic tmem_audit_l3_mnt_rvalid[L3_HALVES];
  logic tmem_audit_l3_mnt_wdone[L3_HALVES];
  logic mux_tmem_vrf_mnt_req;
  logic mux_tmem_vrf_mnt_write;
  logic [VRF_W-1:0] mux_tmem_vrf_mnt_row;
  logic [VRF_FAMILIES-1:0] mux_tmem_vrf_mnt_wmask;
  kc_lpm_vrf_row_t mux_tmem_vrf_mnt_wdata;
  logic audit_tmem_vrf_mnt_req;
  logic audit_tmem_vrf_mnt_write;
  logic [VRF_W-1:0] audit_tmem_vrf_mnt_row;
  logic [VRF_FAMILIES-1:0] audit_tmem_vrf_mnt_wmask;
  kc_lpm_vrf_row_t audit_tmem_vrf_mnt_wdata;
  logic tmem_mux_vrf_mnt_gnt;
  logic tmem_mux_vrf_mnt_rvalid;
  logic tmem_mux_vrf_mnt_wdone;
  logic tmem_audit_vrf_mnt_gnt;
  logic tmem_audit_vrf_mnt_rvalid;
  logic tmem_audit_vrf_mnt_wdone;
  logic mux_tmem_acl_mnt_req[ACL_BANKS];
  logic mux_tmem_acl_mnt_write[ACL_BANKS];
  logic [ACL_ROW_W-1:0] mux_tmem_acl_mnt_row[ACL_BANKS];
  logic [ACL_SLOTS-1:0] mux_tmem_acl_mnt_wmask[ACL_BANKS];
  kc_acl_row_t mux_tmem_acl_mnt_wdata[ACL_BANKS];
  logic audit_tmem_acl_mnt_req[ACL_BANKS];
  logic audit_tmem_acl_mnt_write[ACL_BANKS];
  logic [ACL_ROW_W-1:0] audit_tmem_acl_mnt_row[ACL_BANKS];
  logic [ACL_SLOTS-1:0] audit_tmem_acl_mnt_wmask[ACL_BANKS];
  kc_acl_row_t audit_tmem_acl_mnt_wdata[ACL_BANKS];
  logic tmem_mux_acl_mnt_gnt[ACL_BANKS];
  logic tmem_mux_acl_mnt_rvalid[ACL_BANKS];
  logic tmem_mux_acl_mnt_wdone[ACL_BANKS];
  logic tmem_audit_acl_mnt_gnt[ACL_BANKS];
  logic tmem_audit_acl_mnt_rvalid[ACL_BANKS];
  logic tmem_audit_acl_mnt_wdone[ACL_BANKS];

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
      .upd_tmem_em_mnt_req              (mux_tmem_em_mnt_req),
      .upd_tmem_em_mnt_write            (mux_tmem_em_mnt_write),
      .upd_tmem_em_mnt_row              (mux_tmem_em_mnt_row),
      .upd_tmem_em_mnt_wmask            (mux_tmem_em_mnt_wmask),
      .upd_tmem_em_mnt_wdata            (mux_tmem_em_mnt_wdata),
      .tmem_upd_em_mnt_gnt              (tmem_mux_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid           (tmem_mux_em_mnt_rvalid),
      .tmem_upd_em_mnt_rdata            (tmem_upd_em_mnt_rdata),
      .tmem_upd_em_mnt_rerr             (tmem_upd_em_mnt_rerr),
      .tmem_upd_em_mnt_rfix             (tmem_upd_em_mnt_rfix),
      .tmem_upd_em_mnt_rraw             (tmem_upd_em_mnt_rraw),
      .tmem_upd_em_mnt_wdone            (tmem_mux_em_mnt_wdone),
      .host_tmem_err_inj                (host_tmem_err_inj),
      .tmem_host_inj_taken              (tmem_host_inj_taken),
      .tmem_host_ecc_event              (tmem_host_ecc_event),
      .tmem_host_ecc_corrected_count    (tmem_host_ecc_corrected_count),
      .tmem_host_ecc_uncorrectable_count(tmem_host_ecc_uncorrectable_count),
      .tmem_host_ecc_corr_any           (tmem_host_ecc_corr_any),
      .tmem_host_ecc_uncorr_any         (tmem_host_ecc_uncorr_any),
      .tmem_host_mnt_stall              (tmem_host_mnt_stall),
      .lpm_tmem_inj_taken               (lpm_tmem_inj_taken),
      .lpm_tmem_ecc_fix_count           (lpm_tmem_ecc_fix_count),
      .lpm_tmem_ecc_err_count           (lpm_tmem_ecc_err_count),
      .lpm_tmem_ecc_fix_any             (lpm_tmem_ecc_fix_any),
      .lpm_tmem_ecc_err_any             (lpm_tmem_ecc_err_any),
      .lpm_tmem_ecc_event               (lpm_tmem_ecc_event),
      .lpm_tmem_mnt_stall               (lpm_tmem_mnt_stall),
      .acl_tmem_inj_taken               (acl_tmem_inj_taken),
      .acl_tmem_ecc_fix_count           (acl_tmem_ecc_fix_count),
      .acl_tmem_ecc_err_count           (acl_tmem_ecc_err_count),
      .acl_tmem_ecc_fix_any             (acl_tmem_ecc_fix_any),
      .acl_tmem_ecc_err_any             (acl_tmem_ecc_err_any),
      .acl_tmem_ecc_event               (acl_tmem_ecc_event),
      .acl_tmem_mnt_stall               (acl_tmem_mnt_stall),
      .tmem_all_init_busy               (tmem_all_init_busy),
      .tmem_all_init_row                (tmem_all_init_row),
      .tmem_all_inj_hold                (tmem_all_inj_hold),
      .tmem_all_init_done               (tmem_all_init_done)
  );

  kc_hitmem u_hitmem (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .em_res_s13           (em_res_s13),
      .em_hitmem_wide_s13   (em_hitmem_wide_s13),
      .upd_hitmem_clr_valid (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc   (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide  (upd_hitmem_clr_wide),
      .upd_hitmem_move_valid(upd_hitmem_move_valid),
      .hitmem_upd_move_ready(hitmem_upd_move_ready),
      .upd_hitmem_move_merge(upd_hitmem_move_merge),
      .upd_hitmem_move_src  (upd_hitmem_move_src),
      .upd_hitmem_move_dst  (upd_hitmem_move_dst),
      .upd_hitmem_move_wide (upd_hitmem_move_wide),
      .upd_hitmem_move_guard(upd_hitmem_move_guard),
      .hitmem_host_hit_drop (hitmem_host_hit_drop),
      .scan_hitmem_req      (scan_hitmem_req),
      .scan_hitmem_stash    (scan_hitmem_stash),
      .scan_hitmem_age      (scan_hitmem_age),
      .scan_hitmem_addr     (scan_hitmem_addr),
      .hitmem_scan_gnt      (hitmem_scan_gnt),
      .hitmem_scan_rvalid   (hitmem_scan_rvalid),
      .hitmem_scan_rdata    (hitmem_scan_rdata)
  );

  kc_upd_audit u_upd_audit (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ctrl_audit_start(ctrl_audit_start),
      .ctrl_all_hdr(ctrl_all_hdr),
      .ctrl_all_beats(ctrl_all_beats),
      .audit_ctrl_done(audit_ctrl_done),
      .audit_ctrl_code(audit_ctrl_code),
      .audit_ctrl_result(audit_ctrl_result),
      .audit_all_active(audit_all_active),
      .audit_acl_count_valid(audit_acl_count_valid),
      .audit_acl_count(audit_acl_count),
      .audit_tmem_em_mnt_req(audit_tmem_em_mnt_req),
      .audit_tmem_em_mnt_write(audit_tmem_em_mnt_write),
      .audit_tmem_em_mnt_row(audit_tmem_em_mnt_row),
      .audit_tmem_em_mnt_wmask(audit_tmem_em_mnt_wmask),
      .audit_tmem_em_mnt_wdata(audit_tmem_em_mnt_wdata),
      .tmem_audit_em_mnt_gnt(tmem_audit_em_mnt_gnt),
      .tmem_audit_em_mnt_rvalid(tmem_audit_em_mnt_rvalid),
      .tmem_audit_em_mnt_rdata(tmem_upd_em_mnt_rdata),
      .tmem_audit_em_mnt_rerr(tmem_upd_em_mnt_rerr),
      .tmem_audit_em_mnt_rfix(tmem_upd_em_mnt_rfix),
      .tmem_audit_em_mnt_wdone(tmem_audit_em_mnt_wdone),
      .audit_tmem_l2_mnt_req(audit_tmem_l2_mnt_req),
      .audit_tmem_l2_mnt_write(audit_tmem_l2_mnt_write),
      .audit_tmem_l2_mnt_row(audit_tmem_l2_mnt_row),
      .audit_tmem_l2_mnt_wmask(audit_tmem_l2_mnt_wmask),
      .audit_tmem_l2_mnt_wdata(audit_tmem_l2_mnt_wdata),
      .tmem_audit_l2_mnt_gnt(tmem_audit_l2_mnt_gnt),
      .tmem_audit_l2_mnt_rvalid(tmem_audit_l2_mnt_rvalid),
      .tmem_audit_l2_mnt_rdata(tmem_upd_l2_mnt_rdata),
      .tmem_audit_l2_mnt_rerr(tmem_upd_l2_mnt_rerr),
      .tmem_audit_l2_mnt_rfix(tmem_upd_l2_mnt_rfix),
      .tmem_audit_l2_mnt_wdone(tmem_audit_l2_mnt_wdone),
      .audit_tmem_l3_mnt_req(audit_tmem_l3_mnt_req),
      .audit_tmem_l3_mnt_write(audit_tmem_l3_mnt_write),
      .audit_tmem_l3_mnt_row(audit_tmem_l3_mnt_row),
      .audit_tmem_l3_mnt_wmask(audit_tmem_l3_mnt_wmask),
      .audit_tmem_l3_mnt_wdata(audit_tmem_l3_mnt_wdata),
      .tmem_audit_l3_mnt_gnt(tmem_audit_l3_mnt_gnt),
      .tmem_audit_l3_mnt_rvalid(tmem_audit_l3_mnt_rvalid),
      .tmem_audit_l3_mnt_rdata(tmem_upd_l3_mnt_rdata),
      .tmem_audit_l3_mnt_rerr(tmem_upd_l3_mnt_rerr),
      .tmem_audit_l3_mnt_rfix(tmem_upd_l3_mnt_rfix),
      .tmem_audit_l3_mnt_wdone(tmem_audit_l3_mnt_wdone),
      .audit_tmem_vrf_mnt_req(audit_tmem_vrf_mnt_req),
      .audit_tmem_vrf_mnt_write(audit_tmem_vrf_mnt_write),
      .audit_tmem_vrf_mnt_row(audit_tmem_vrf_mnt_row),
      .audit_tmem_vrf_mnt_wmask(audit_tmem_vrf_mnt_wmask),
      .audit_tmem_vrf_mnt_wdata(audit_tmem_vrf_mnt_wdata),
      .tmem_audit_vrf_mnt_gnt(tmem_audit_vrf_mnt_gnt),
      .tmem_audit_vrf_mnt_rvalid(tmem_audit_vrf_mnt_rvalid),
      .tmem_audit_vrf_mnt_rdata(tmem_upd_vrf_mnt_rdata),
      .tmem_audit_vrf_mnt_rerr(tmem_upd_vrf_mnt_rerr),
      .tmem_audit_vrf_mnt_rfix(tmem_upd_vrf_mnt_rfix),
      .tmem_audit_vrf_mnt_wdone(tmem_audit_vrf_mnt_wdone),
      .audit_tmem_acl_mnt_req(audit_tmem_acl_mnt_req),
      .audit_tmem_acl_mnt_write(audit_tmem_acl_mnt_write),
      .audit_tmem_acl_mnt_row(audit_tmem_acl_mnt_row),
      .audit_tmem_acl_mnt_wmask(audit_tmem_acl_mnt_wmask),
      .audit_tmem_acl_mnt_wdata(audit_tmem_acl_mnt_wdata),
      .tmem_audit_acl_mnt_gnt(tmem_audit_acl_mnt_gnt),
      .tmem_audit_acl_mnt_rvalid(tmem_audit_acl_mnt_rvalid),
      .tmem_audit_acl_mnt_rdata(tmem_upd_acl_mnt_rdata),
      .tmem_audit_acl_mnt_rerr(tmem_upd_acl_mnt_rerr),
      .tmem_audit_acl_mnt_rfix(tmem_upd_acl_mnt_rfix),
      .tmem_audit_acl_mnt_wdone(tmem_audit_acl_mnt_wdone)
  );

  kc_upd_audit_mux u_upd_audit_mux (
      .clk(clk),
      .rst_n(rst_sync_n),
      .audit_all_active(audit_all_active),
      .upd_tmem_em_mnt_req(upd_tmem_em_mnt_req),
      .upd_tmem_em_mnt_write(upd_tmem_em_mnt_write),
      .upd_tmem_em_mnt_row(upd_tmem_em_mnt_row),
      .upd_tmem_em_mnt_wmask(upd_tmem_em_mnt_wmask),
      .upd_tmem_em_mnt_wdata(upd_tmem_em_mnt_wdata),
      .audit_tmem_em_mnt_req(audit_tmem_em_mnt_req),
      .audit_tmem_em_mnt_write(audit_tmem_em_mnt_write),
      .audit_tmem_em_mnt_row(audit_tmem_em_mnt_row),
      .audit_tmem_em_mnt_wmask(audit_tmem_em_mnt_wmask),
      .audit_tmem_em_mnt_wdata(audit_tmem_em_mnt_wdata),
      .mux_tmem_em_mnt_req(mux_tmem_em_mnt_req),
      .mux_tmem_em_mnt_write(mux_tmem_em_mnt_write),
      .mux_tmem_em_mnt_row(mux_tmem_em_mnt_row),
      .mux_tmem_em_mnt_wmask(mux_tmem_em_mnt_wmask),
      .mux_tmem_em_mnt_wdata(mux_tmem_em_mnt_wdata),
      .tmem_mux_em_mnt_gnt(tmem_mux_em_mnt_gnt),
      .tmem_mux_em_mnt_rvalid(tmem_mux_em_mnt_rvalid),
      .tmem_mux_em_mnt_wdone(tmem_mux_em_mnt_wdone),
      .tmem_upd_em_mnt_gnt(tmem_upd_em_mnt_gnt),
      .tmem_upd_em_mnt_rvalid(tmem_upd_em_mnt_rvalid),
      .tmem_upd_em_mnt_wdone(tmem_upd_em_mnt_wdone),
      .tmem_audit_em_mnt_gnt(tmem_audit_em_mnt_gnt),
      .tmem_audit_em_mnt_rvalid(tmem_audit_em_mnt_rvalid),
      .tmem_audit_em_mnt_wdone(tmem_audit_em_mnt_wdone),
      .upd_tmem_l2_mnt_req(upd_tmem_l2_mnt_req),
      .upd_tmem_l2_mnt_write(upd_tmem_l2_mnt_write),
      .upd_tmem_l2_mnt_row(upd_tmem_l2_mnt_row),
      .upd_tmem_l2_mnt_wmask(upd_tmem_l2_mnt_wmask),
      .upd_tmem_l2_mnt_wdata(upd_tmem_l2_mnt_wdata),
      .audit_tmem_l2_mnt_req(audit_tmem_l2_mnt_req),
      .audit_tmem_l2_mnt_write(audit_tmem_l2_mnt_write),
      .audit_tmem_l2_mnt_row(audit_tmem_l2_mnt_row),
      .audit_tmem_l2_mnt_wmask(audit_tmem_l2_mnt_wmask),
      .audit_tmem_l2_mnt_wdata(audit_tmem_l2_mnt_wdata),
      .mux_tmem_l2_mnt_req(mux_tmem_l2_mnt_req),
      .mux_tmem_l2_mnt_write(mux_tmem_l2_mnt_write),
      .mux_tmem_l2_mnt_row(mux_tmem_l2_mnt_row),
      .mux_tmem_l2_mnt_wmask(mux_tmem_l2_mnt_wmask),
      .mux_tmem_l2_mnt_wdata(mux_tmem_l2_mnt_wdata),
      .tmem_mux_l2_mnt_gnt(tmem_mux_l2_mnt_gnt),
      .tmem_mux_l2_mnt_rvalid(tmem_mux_l2_mnt_rvalid),
      .tmem_mux_l2_mnt_wdone(tmem_mux_l2_mnt_wdone),
      .tmem_upd_l2_mnt_gnt(tmem_upd_l2_mnt_gnt),
      .tmem_upd_l2_mnt_rvalid(tmem_upd_l2_mnt_rvalid),
      .tmem_upd_l2_mnt_wdone(tmem_upd_l2_mnt_wdone),
      .tmem_audit_l2_mnt_gnt(tmem_audit_l2_mnt_gnt),
      .tmem_audit_l2_mnt_rvalid(tmem_audit_l2_mnt_rvalid),
      .tmem_audit_l2_mnt_wdone(tmem_audit_l2_mnt_wdone),
      .upd_tmem_l3_mnt_req(upd_tmem_l3_mnt_req),
      .upd_tmem_l3_mnt_write(upd_tmem_l3_mnt_write),
      .upd_tmem_l3_mnt_row(upd_tmem_l3_mnt_row),
      .upd_tmem_l3_mnt_wmask(upd_tmem_l3_mnt_wmask),
      .upd_tmem_l3_mnt_wdata(upd_tmem_l3_mnt_wdata),
      .audit_tmem_l3_mnt_req(audit_tmem_l3_mnt_req),
      .audit_tmem_l3_mnt_write(audit_tmem_l3_mnt_write),
      .audit_tmem_l3_mnt_row(audit_tmem_l3_mnt_row),
      .audit_tmem_l3_mnt_wmask(audit_tmem_l3_mnt_wmask),
      .audit_tmem_l3_mnt_wdata(audit_tmem_l3_mnt_wdata),
      .mux_tmem_l3_mnt_req(mux_tmem_l3_mnt_req),
      .mux_tmem_l3_mnt_write(mux_tmem_l3_mnt_write),
      .mux_tmem_l3_mnt_row(mux_tmem_l3_mnt_row),
      .mux_tmem_l3_mnt_wmask(mux_tmem_l3_mnt_wmask),
      .mux_tmem_l3_mnt_wdata(mux_tmem_l3_mnt_wdata),
      .tmem_mux_l3_mnt_gnt(tmem_mux_l3_mnt_gnt),
      .tmem_mux_l3_mnt_rvalid(tmem_mux_l3_mnt_rvalid),
      .tmem_mux_l3_mnt_wdone(tmem_mux_l3_mnt_wdone),
      .tmem_upd_l3_mnt_gnt(tmem_upd_l3_mnt_gnt),
      .tmem_upd_l3_mnt_rvalid(tmem_upd_l3_mnt_rvalid),
      .tmem_upd_l3_mnt_wdone(tmem_upd_l3_mnt_wdone),
      .tmem_audit_l3_mnt_gnt(tmem_audit_l3_mnt_gnt),
      .tmem_audit_l3_mnt_rvalid(tmem_audit_l3_mnt_rvalid),
      .tmem_audit_l3_mnt_wdone(tmem_audit_l3_mnt_wdone),
      .upd_tmem_vrf_mnt_req(upd_tmem_vrf_mnt_req),
      .upd_tmem_vrf_mnt_write(upd_tmem_vrf_mnt_write),
      .upd_tmem_vrf_mnt_row(upd_tmem_vrf_mnt_row),
      .upd_tmem_vrf_mnt_wmask(upd_tmem_vrf_mnt_wmask),
      .upd_tmem_vrf_mnt_wdata(upd_tmem_vrf_mnt_wdata),
      .audit_tmem_vrf_mnt_req(audit_tmem_vrf_mnt_req),
      .audit_tmem_vrf_mnt_write(audit_tmem_vrf_mnt_write),
      .audit_tmem_vrf_mnt_row(audit_tmem_vrf_mnt_row),
      .audit_tmem_vrf_mnt_wmask(audit_tmem_vrf_mnt_wmask),
      .audit_tmem_vrf_mnt_wdata(audit_tmem_vrf_mnt_wdata),
      .mux_tmem_vrf_mnt_req(mux_tmem_vrf_mnt_req),
      .mux_tmem_vrf_mnt_write(mux_tmem_vrf_mnt_write),
      .mux_tmem_vrf_mnt_row(mux_tmem_vrf_mnt_row),
      .mux_tmem_vrf_mnt_wmask(mux_tmem_vrf_mnt_wmask),
      .mux_tmem_vrf_mnt_wdata(mux_tmem_vrf_mnt_wdata),
      .tmem_mux_vrf_mnt_gnt(tmem_mux_vrf_mnt_gnt),
      .tmem_mux_vrf_mnt_rvalid(tmem_mux_vrf_mnt_rvalid),
      .tmem_mux_vrf_mnt_wdone(tmem_mux_vrf_mnt_wdone),
      .tmem_upd_vrf_mnt_gnt(tmem_upd_vrf_mnt_gnt),
      .tmem_upd_vrf_mnt_rvalid(tmem_upd_vrf_mnt_rvalid),
      .tmem_upd_vrf_mnt_wdone(tmem_upd_vrf_mnt_wdone),
      .tmem_audit_vrf_mnt_gnt(tmem_audit_vrf_mnt_gnt),
      .tmem_audit_vrf_mnt_rvalid(tmem_audit_vrf_mnt_rvalid),
      .tmem_audit_vrf_mnt_wdone(tmem_audit_vrf_mnt_wdone),
      .upd_tmem_acl_mnt_req(upd_tmem_acl_mnt_req),
      .upd_tmem_acl_mnt_write(upd_tmem_acl_mnt_write),
      .upd_tmem_acl_mnt_row(upd_tmem_acl_mnt_row),
      .upd_tmem_acl_mnt_wmask(upd_tmem_acl_mnt_wmask),
      .upd_tmem_acl_mnt_wdata(upd_tmem_acl_mnt_wdata),
      .audit_tmem_acl_mnt_req(audit_tmem_acl_mnt_req),
      .audit_tmem_acl_mnt_write(audit_tmem_acl_mnt_write),
      .audit_tmem_acl_mnt_row(audit_tmem_acl_mnt_row),
      .audit_tmem_acl_mnt_wmask(audit_tmem_acl_mnt_wmask),
      .audit_tmem_acl_mnt_wdata(audit_tmem_acl_mnt_wdata),
      .mux_tmem_acl_mnt_req(mux_tmem_acl_mnt_req),
      .mux_tmem_acl_mnt_write(mux_tmem_acl_mnt_write),
      .mux_tmem_acl_mnt_row(mux_tmem_acl_mnt_row),
      .mux_tmem_acl_mnt_wmask(mux_tmem_acl_mnt_wmask),
      .mux_tmem_acl_mnt_wdata(mux_tmem_acl_mnt_wdata),
      .tmem_mux_acl_mnt_gnt(tmem_mux_acl_mnt_gnt),
      .tmem_mux_acl_mnt_rvalid(tmem_mux_acl_mnt_rvalid),
      .tmem_mux_acl_mnt_wdone(tmem_mux_acl_mnt_wdone),
      .tmem_upd_acl_mnt_gnt(tmem_upd_acl_mnt_gnt),
      .tmem_upd_acl_mnt_rvalid(tmem_upd_acl_mnt_rvalid),
      .tmem_upd_acl_mnt_wdone(tmem_upd_acl_mnt_wdone),
      .tmem_audit_acl_mnt_gnt(tmem_audit_acl_mnt_gnt),
      .tmem_audit_acl_mnt_rvalid(tmem_audit_acl_mnt_rvalid),
      .tmem_audit_acl_mnt_wdone(tmem_audit_acl_mnt_wdone)
  );

  kc_upd_lpm u_upd_lpm (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_lpm_start         (ctrl_lpm_start),
      .ctrl_all_hdr           (ctrl_all_hdr),
      .ctrl_all_beats         (ctrl_all_beats),
      .ctrl_all_parity        (ctrl_all_parity),
      .ctrl_all_log_space     (ctrl_all_log_space),
      .ctrl_lpm_txn_open      (upd_host_txn_open),
      .lpm_ctrl_done          (lpm_ctrl_done),
      .lpm_ctrl_code          (lpm_ctrl_code),
      .lpm_ctrl_change        (lpm_ctrl_change),
      .lpm_ctrl_log_valid     (lpm_ctrl_log_valid),
      .lpm_ctrl_log_row       (lpm_ctrl_log_row),
      .ctrl_lpm_settle_valid  (ctrl_lpm_settle_valid),
      .ctrl_all_settle_abort  (ctrl_all_settle_abort),
      .ctrl_all_settle_row    (ctrl_all_settle_row),
      .lpm_ctrl_settle_ready  (lpm_ctrl_settle_ready),
      .lpm_ctrl_settle_idle   (lpm_ctrl_settle_idle),
      .ctrl_all_txn_settle    (ctrl_all_txn_settle),
      .ctrl_all_txn_abort     (ctrl_all_txn_abort),
      .upd_l1_we              (upd_l1_we),
      .upd_l1_idx             (upd_l1_idx),
      .upd_l1_entry           (upd_l1_entry),
      .l1_upd_entries         (l1_upd_entries),
      .upd_tmem_l2_mnt_req    (upd_tmem_l2_mnt_req),
      .upd_tmem_l2_mnt_write  (upd_tmem_l2_mnt_write),
      .upd_tmem_l2_mnt_row    (upd_tmem_l2_mnt_row),
      .upd_tmem_l2_mnt_wmask  (upd_tmem_l2_mnt_wmask),
      .upd_tmem_l2_mnt_wdata  (upd_tmem_l2_mnt_wdata),
      .tmem_upd_l2_mnt_gnt    (tmem_upd_l2_mnt_gnt),
      .tmem_upd_l2_mnt_rvalid (tmem_upd_l2_mnt_rvalid),
      .tmem_upd_l2_mnt_rdata  (tmem_upd_l2_mnt_rdata),
      .tmem_upd_l2_mnt_rerr   (tmem_upd_l2_mnt_rerr),
      .tmem_upd_l2_mnt_wdone  (tmem_upd_l2_mnt_wdone),
      .upd_tmem_l3_mnt_req    (upd_tmem_l3_mnt_req),
      .upd_tmem_l3_mnt_write  (upd_tmem_l3_mnt_write),
      .upd_tmem_l3_mnt_row    (upd_tmem_l3_mnt_row),
      .upd_tmem_l3_mnt_wmask  (upd_tmem_l3_mnt_wmask),
      .upd_tmem_l3_mnt_wdata  (upd_tmem_l3_mnt_wdata),
      .tmem_upd_l3_mnt_gnt    (tmem_upd_l3_mnt_gnt),
      .tmem_upd_l3_mnt_rvalid (tmem_upd_l3_mnt_rvalid),
      .tmem_upd_l3_mnt_rdata  (tmem_upd_l3_mnt_rdata),
      .tmem_upd_l3_mnt_rerr   (tmem_upd_l3_mnt_rerr),
      .tmem_upd_l3_mnt_wdone  (tmem_upd_l3_mnt_wdone),
      .upd_tmem_vrf_mnt_req   (upd_tmem_vrf_mnt_req),
      .upd_tmem_vrf_mnt_write (upd_tmem_vrf_mnt_write),
      .upd_tmem_vrf_mnt_row   (upd_tmem_vrf_mnt_row),
      .upd_tmem_vrf_mnt_wmask (upd_tmem_vrf_mnt_wmask),
      .upd_tmem_vrf_mnt_wdata (upd_tmem_vrf_mnt_wdata),
      .tmem_upd_vrf_mnt_gnt   (tmem_upd_vrf_mnt_gnt),
      .tmem_upd_vrf_mnt_rvalid(tmem_upd_vrf_mnt_rvalid),
      .tmem_upd_vrf_mnt_rdata (tmem_upd_vrf_mnt_rdata),
      .tmem_upd_vrf_mnt_rerr  (tmem_upd_vrf_mnt_rerr),
      .tmem_upd_vrf_mnt_wdone (tmem_upd_vrf_mnt_wdone),
      .upd_all_lpm_split      (lpm_host_split)
  );

  kc_upd_acl u_upd_acl (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_acl_start         (ctrl_acl_start),
      .ctrl_all_hdr           (ctrl_all_hdr),
      .ctrl_all_beats         (ctrl_all_beats),
      .ctrl_all_parity        (ctrl_all_parity),
      .ctrl_all_log_space     (ctrl_all_log_space),
      .acl_ctrl_done          (acl_ctrl_done),
      .acl_ctrl_code          (acl_ctrl_code),
      .acl_ctrl_change        (acl_ctrl_change),
      .acl_ctrl_log_valid     (acl_ctrl_log_valid),
      .acl_ctrl_log_row       (acl_ctrl_log_row),
      .ctrl_acl_settle_valid  (ctrl_acl_settle_valid),
      .ctrl_all_settle_abort  (ctrl_all_settle_abort),
      .ctrl_all_settle_row    (ctrl_all_settle_row),
      .acl_ctrl_settle_ready  (acl_ctrl_settle_ready),
      .acl_ctrl_settle_idle   (acl_ctrl_settle_idle),
      .upd_acl_group_cfg      (upd_acl_group_cfg),
      .upd_acl_bank_cfg       (upd_acl_bank_cfg),
      .upd_tmem_acl_mnt_req   (upd_tmem_acl_mnt_req),
      .upd_tmem_acl_mnt_write (upd_tmem_acl_mnt_write),
      .upd_tmem_acl_mnt_row   (upd_tmem_acl_mnt_row),
      .upd_tmem_acl_mnt_wmask (upd_tmem_acl_mnt_wmask),
      .upd_tmem_acl_mnt_wdata (upd_tmem_acl_mnt_wdata),
      .tmem_upd_acl_mnt_gnt   (tmem_upd_acl_mnt_gnt),
      .tmem_upd_acl_mnt_rvalid(tmem_upd_acl_mnt_rvalid),
      .tmem_upd_acl_mnt_rdata (tmem_upd_acl_mnt_rdata),
      .tmem_upd_acl_mnt_rerr  (tmem_upd_acl_mnt_rerr),
      .tmem_upd_acl_mnt_wdone (tmem_upd_acl_mnt_wdone),
      .audit_acl_count_valid  (audit_acl_count_valid),
      .audit_acl_count        (audit_acl_count),
      .upd_ovf_we             (upd_ovf_we),
      .upd_ovf_idx            (upd_ovf_idx),
      .upd_ovf_entry          (upd_ovf_entry),
      .ovf_upd_entries        (ovf_upd_entries),
      .upd_aclhit_clr_valid   (upd_aclhit_clr_valid),
      .upd_aclhit_clr_loc     (upd_aclhit_clr_loc),
      .upd_aclhit_clr_row     (upd_aclhit_clr_row)
  );

  kc_lpm_lkp u_lpm_lkp (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .keybld_lpm_key_s4       (keybld_lpm_key_s4),
      .keybld_lpm_meta_s4      (keybld_all_meta_s4),
      .keybld_lpm_init_s4      (keybld_all_init_s4),
      .lpm_l1_lkp_valid_s5     (lpm_l1_lkp_valid_s5),
      .lpm_l1_lkp_parity_s5    (lpm_l1_lkp_parity_s5),
      .lpm_l1_lkp_ipv6_s5      (lpm_l1_lkp_ipv6_s5),
      .lpm_l1_lkp_key_s5       (lpm_l1_lkp_key_s5),
      .l1_lpm_hit_s9           (l1_lpm_hit_s9),
      .l1_lpm_len_s9           (l1_lpm_len_s9),
      .l1_lpm_ver_s9           (l1_lpm_ver_s9),
      .lpm_tmem_l2_lkp_valid   (lpm_tmem_l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (lpm_tmem_l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (tmem_lpm_l2_lkp_row_s12),
      .tmem_lpm_l2_lkp_err_s12 (tmem_lpm_l2_lkp_err_s12),
      .lpm_tmem_l3_lkp_valid   (lpm_tmem_l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (lpm_tmem_l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (tmem_lpm_l3_lkp_row_s17),
      .tmem_lpm_l3_lkp_err_s17 (tmem_lpm_l3_lkp_err_s17),
      .lpm_tmem_vrf_lkp_valid  (lpm_tmem_vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (lpm_tmem_vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(tmem_lpm_vrf_lkp_row_s17),
      .tmem_lpm_vrf_lkp_err_s17(tmem_lpm_vrf_lkp_err_s17),
      .lpm_res_s19             (lpm_res_s19)
  );

  kc_lpm_l1 u_lpm_l1 (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .upd_l1_we           (upd_l1_we),
      .upd_l1_idx          (upd_l1_idx),
      .upd_l1_entry        (upd_l1_entry),
      .ctrl_all_txn_settle (ctrl_all_txn_settle),
      .ctrl_all_txn_abort  (ctrl_all_txn_abort),
      .l1_upd_entries      (l1_upd_entries),
      .lpm_l1_lkp_valid_s5 (lpm_l1_lkp_valid_s5),
      .lpm_l1_lkp_parity_s5(lpm_l1_lkp_parity_s5),
      .lpm_l1_lkp_ipv6_s5  (lpm_l1_lkp_ipv6_s5),
      .lpm_l1_lkp_key_s5   (lpm_l1_lkp_key_s5),
      .l1_lpm_hit_s9       (l1_lpm_hit_s9),
      .l1_lpm_idx_s9       (l1_lpm_idx_s9),
      .l1_lpm_len_s9       (l1_lpm_len_s9),
      .l1_lpm_ver_s9       (l1_lpm_ver_s9)
  );

  kc_tmem_lpm u_tmem_lpm (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .init_busy               (tmem_all_init_busy),
      .init_row                (tmem_all_init_row),
      .lpm_tmem_l2_lkp_valid   (lpm_tmem_l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (lpm_tmem_l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (tmem_lpm_l2_lkp_row_s12),
      .tmem_lpm_l2_lkp_err_s12 (tmem_lpm_l2_lkp_err_s12),
      .lpm_tmem_l3_lkp_valid   (lpm_tmem_l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (lpm_tmem_l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (tmem_lpm_l3_lkp_row_s17),
      .tmem_lpm_l3_lkp_err_s17 (tmem_lpm_l3_lkp_err_s17),
      .lpm_tmem_vrf_lkp_valid  (lpm_tmem_vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (lpm_tmem_vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(tmem_lpm_vrf_lkp_row_s17),
      .tmem_lpm_vrf_lkp_err_s17(tmem_lpm_vrf_lkp_err_s17),
      .upd_tmem_l2_mnt_req     (mux_tmem_l2_mnt_req),
      .upd_tmem_l2_mnt_write   (mux_tmem_l2_mnt_write),
      .upd_tmem_l2_mnt_row     (mux_tmem_l2_mnt_row),
      .upd_tmem_l2_mnt_wmask   (mux_tmem_l2_mnt_wmask),
      .upd_tmem_l2_mnt_wdata   (mux_tmem_l2_mnt_wdata),
      .tmem_upd_l2_mnt_gnt     (tmem_mux_l2_mnt_gnt),
      .tmem_upd_l2_mnt_rvalid  (tmem_mux_l2_mnt_rvalid),
      .tmem_upd_l2_mnt_rdata   (tmem_upd_l2_mnt_rdata),
      .tmem_upd_l2_mnt_rerr    (tmem_upd_l2_mnt_rerr),
      .tmem_upd_l2_mnt_rfix    (tmem_upd_l2_mnt_rfix),
      .tmem_upd_l2_mnt_rraw    (tmem_upd_l2_mnt_rraw),
      .tmem_upd_l2_mnt_wdone   (tmem_mux_l2_mnt_wdone),
      .upd_tmem_l3_mnt_req     (mux_tmem_l3_mnt_req),
      .upd_tmem_l3_mnt_write   (mux_tmem_l3_mnt_write),
      .upd_tmem_l3_mnt_row     (mux_tmem_l3_mnt_row),
      .upd_tmem_l3_mnt_wmask   (mux_tmem_l3_mnt_wmask),
      .upd_tmem_l3_mnt_wdata   (mux_tmem_l3_mnt_wdata),
      .tmem_upd_l3_mnt_gnt     (tmem_mux_l3_mnt_gnt),
      .tmem_upd_l3_mnt_rvalid  (tmem_mux_l3_mnt_rvalid),
      .tmem_upd_l3_mnt_rdata   (tmem_upd_l3_mnt_rdata),
      .tmem_upd_l3_mnt_rerr    (tmem_upd_l3_mnt_rerr),
      .tmem_upd_l3_mnt_rfix    (tmem_upd_l3_mnt_rfix),
      .tmem_upd_l3_mnt_rraw    (tmem_upd_l3_mnt_rraw),
      .tmem_upd_l3_mnt_wdone   (tmem_mux_l3_mnt_wdone),
      .upd_tmem_vrf_mnt_req    (mux_tmem_vrf_mnt_req),
      .upd_tmem_vrf_mnt_write  (mux_tmem_vrf_mnt_write),
      .upd_tmem_vrf_mnt_row    (mux_tmem_vrf_mnt_row),
      .upd_tmem_vrf_mnt_wmask  (mux_tmem_vrf_mnt_wmask),
      .upd_tmem_vrf_mnt_wdata  (mux_tmem_vrf_mnt_wdata),
      .tmem_upd_vrf_mnt_gnt    (tmem_mux_vrf_mnt_gnt),
      .tmem_upd_vrf_mnt_rvalid (tmem_mux_vrf_mnt_rvalid),
      .tmem_upd_vrf_mnt_rdata  (tmem_upd_vrf_mnt_rdata),
      .tmem_upd_vrf_mnt_rerr   (tmem_upd_vrf_mnt_rerr),
      .tmem_upd_vrf_mnt_rfix   (tmem_upd_vrf_mnt_rfix),
      .tmem_upd_vrf_mnt_rraw   (tmem_upd_vrf_mnt_rraw),
      .tmem_upd_vrf_mnt_wdone  (tmem_mux_vrf_mnt_wdone),
      .host_tmem_err_inj       (host_tmem_err_inj),
      .inj_hold                (tmem_all_inj_hold),
      .inj_taken               (lpm_tmem_inj_taken),
      .ecc_fix_count           (lpm_tmem_ecc_fix_count),
      .ecc_err_count           (lpm_tmem_ecc_err_count),
      .ecc_fix_any             (lpm_tmem_ecc_fix_any),
      .ecc_err_any             (lpm_tmem_ecc_err_any),
      .ecc_event               (lpm_tmem_ecc_event),
      .mnt_stall               (lpm_tmem_mnt_stall)
  );

  kc_acl_lkp u_acl_lkp (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .keybld_acl_key_s4     (keybld_acl_key_s4),
      .keybld_acl_meta_s4    (keybld_all_meta_s4),
      .keybld_acl_init_s4    (keybld_all_init_s4),
      .upd_acl_group_cfg     (upd_acl_group_cfg),
      .upd_acl_bank_cfg      (upd_acl_bank_cfg),
      .acl_tmem_lkp_valid    (acl_tmem_lkp_valid),
      .acl_tmem_lkp_row      (acl_tmem_lkp_row),
      .tmem_acl_lkp_row_s9   (tmem_acl_lkp_row_s9),
      .tmem_acl_lkp_err_s9   (tmem_acl_lkp_err_s9),
      .acl_ovf_lkp_valid_s5  (acl_ovf_lkp_valid_s5),
      .acl_ovf_lkp_wide_s5   (acl_ovf_lkp_wide_s5),
      .acl_ovf_lkp_parity_s5 (acl_ovf_lkp_parity_s5),
      .acl_ovf_lkp_key_s5    (acl_ovf_lkp_key_s5),
      .ovf_acl_lkp_res_s10   (ovf_acl_lkp_res_s10),
      .acl_res_s19           (acl_res_s19),
      .acl_hit_lane_valid_s11(acl_hit_lane_valid_s11),
      .acl_hit_lane_bank_s11 (acl_hit_lane_bank_s11),
      .acl_hit_lane_slot_s11 (acl_hit_lane_slot_s11)
  );

  kc_acl_ovf u_acl_ovf (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .upd_ovf_we           (upd_ovf_we),
      .upd_ovf_idx          (upd_ovf_idx),
      .upd_ovf_entry        (upd_ovf_entry),
      .ctrl_all_txn_settle  (ctrl_all_txn_settle),
      .ctrl_all_txn_abort   (ctrl_all_txn_abort),
      .ovf_upd_entries      (ovf_upd_entries),
      .acl_ovf_lkp_valid_s5 (acl_ovf_lkp_valid_s5),
      .acl_ovf_lkp_wide_s5  (acl_ovf_lkp_wide_s5),
      .acl_ovf_lkp_parity_s5(acl_ovf_lkp_parity_s5),
      .acl_ovf_lkp_key_s5   (acl_ovf_lkp_key_s5),
      .ovf_acl_lkp_res_s10  (ovf_acl_lkp_res_s10),
      .ovf_acl_lkp_idx_s10  (ovf_acl_lkp_idx_s10)
  );

  kc_acl_hit u_acl_hit (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .acl_tmem_lkp_valid    (acl_tmem_lkp_valid),
      .acl_tmem_lkp_row      (acl_tmem_lkp_row),
      .acl_hit_lane_valid_s11(acl_hit_lane_valid_s11),
      .acl_hit_lane_bank_s11 (acl_hit_lane_bank_s11),
      .acl_hit_lane_slot_s11 (acl_hit_lane_slot_s11),
      .ovf_acl_lkp_res_s10   (ovf_acl_lkp_res_s10),
      .ovf_acl_lkp_idx_s10   (ovf_acl_lkp_idx_s10),
      .upd_aclhit_clr_valid  (upd_aclhit_clr_valid),
      .upd_aclhit_clr_loc    (upd_aclhit_clr_loc),
      .upd_aclhit_clr_row    (upd_aclhit_clr_row),
      .host_aclhit_rd_valid  (host_aclhit_rd_valid),
      .host_aclhit_rd_clear  (host_aclhit_rd_clear),
      .host_aclhit_rd_word   (host_aclhit_rd_word),
      .aclhit_host_rd_done   (aclhit_host_rd_done),
      .aclhit_host_rd_data   (aclhit_host_rd_data)
  );

  kc_tmem_acl u_tmem_acl (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .init_busy              (tmem_all_init_busy),
      .init_row               (tmem_all_init_row),
      .acl_tmem_lkp_valid     (acl_tmem_lkp_valid),
      .acl_tmem_lkp_row       (acl_tmem_lkp_row),
      .tmem_acl_lkp_row_s9    (tmem_acl_lkp_row_s9),
      .tmem_acl_lkp_err_s9    (tmem_acl_lkp_err_s9),
      .tmem_acl_lkp_fix_s9    (tmem_acl_lkp_fix_s9),
      .upd_tmem_acl_mnt_req   (mux_tmem_acl_mnt_req),
      .upd_tmem_acl_mnt_write (mux_tmem_acl_mnt_write),
      .upd_tmem_acl_mnt_row   (mux_tmem_acl_mnt_row),
      .upd_tmem_acl_mnt_wmask (mux_tmem_acl_mnt_wmask),
      .upd_tmem_acl_mnt_wdata (mux_tmem_acl_mnt_wdata),
      .tmem_upd_acl_mnt_gnt   (tmem_mux_acl_mnt_gnt),
      .tmem_upd_acl_mnt_rvalid(tmem_mux_acl_mnt_rvalid),
      .tmem_upd_acl_mnt_rdata (tmem_upd_acl_mnt_rdata),
      .tmem_upd_acl_mnt_rerr  (tmem_upd_acl_mnt_rerr),
      .tmem_upd_acl_mnt_rfix  (tmem_upd_acl_mnt_rfix),
      .tmem_upd_acl_mnt_rraw  (tmem_upd_acl_mnt_rraw),
      .tmem_upd_acl_mnt_wdone (tmem_mux_acl_mnt_wdone),
      .host_tmem_err_inj      (host_tmem_err_inj),
      .inj_hold               (tmem_all_inj_hold),
      .inj_taken              (acl_tmem_inj_taken),
      .ecc_fix_count          (acl_tmem_ecc_fix_count),
      .ecc_err_count          (acl_tmem_ecc_err_count),
      .ecc_fix_any            (acl_tmem_ecc_fix_any),
      .ecc_err_any            (acl_tmem_ecc_err_any),
      .ecc_event              (acl_tmem_ecc_event),
      .mnt_stall              (acl_tmem_mnt_stall)
  );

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
      .lpm_present           (1'b1),
      .acl_present           (1'b1),
      .audit_present         (1'b1),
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
      .ctrl_lpm_start        (ctrl_lpm_start),
      .ctrl_acl_start        (ctrl_acl_start),
      .ctrl_audit_start      (ctrl_audit_start),
      .ctrl_all_hdr          (ctrl_all_hdr),
      .ctrl_all_beats        (ctrl_all_beats),
      .ctrl_all_parity       (ctrl_all_parity),
      .ctrl_all_log_space    (ctrl_all_log_space),
      .lpm_ctrl_done         (lpm_ctrl_done),
      .lpm_ctrl_code         (lpm_ctrl_code),
      .lpm_ctrl_change       (lpm_ctrl_change),
      .lpm_ctrl_log_valid    (lpm_ctrl_log_valid),
      .lpm_ctrl_log_row      (lpm_ctrl_log_row),
      .acl_ctrl_done         (acl_ctrl_done),
      .acl_ctrl_code         (acl_ctrl_code),
      .acl_ctrl_change       (acl_ctrl_change),
      .acl_ctrl_log_valid    (acl_ctrl_log_valid),
      .acl_ctrl_log_row      (acl_ctrl_log_row),
      .audit_ctrl_done       (audit_ctrl_done),
      .audit_ctrl_code       (audit_ctrl_code),
      .audit_ctrl_result     (audit_ctrl_result),
      .ctrl_lpm_settle_valid (ctrl_lpm_settle_valid),
      .ctrl_acl_settle_valid (ctrl_acl_settle_valid),
      .ctrl_all_settle_abort (ctrl_all_settle_abort),
      .ctrl_all_settle_row   (ctrl_all_settle_row),
      .lpm_ctrl_settle_ready (lpm_ctrl_settle_ready),
      .lpm_ctrl_settle_idle  (lpm_ctrl_settle_idle),
      .acl_ctrl_settle_ready (acl_ctrl_settle_ready),
      .acl_ctrl_settle_idle  (acl_ctrl_settle_idle),
      .ctrl_all_txn_settle   (ctrl_all_txn_settle),
      .ctrl_all_txn_abort    (ctrl_all_txn_abort),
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
      .ctrl_scan_idle        (ctrl_scan_idle),
      .scan_ctrl_due         (scan_ctrl_due),
      .scan_ctrl_busy        (scan_ctrl_busy),
      .scan_ctrl_aged_valid  (scan_ctrl_aged_valid),
      .scan_ctrl_aged_loc    (scan_ctrl_aged_loc),
      .ctrl_scan_aged_ready  (ctrl_scan_aged_ready),
      .upd_hitmem_move_valid (upd_hitmem_move_valid),
      .hitmem_upd_move_ready (hitmem_upd_move_ready),
      .upd_hitmem_move_merge (upd_hitmem_move_merge),
      .upd_hitmem_move_src   (upd_hitmem_move_src),
      .upd_hitmem_move_dst   (upd_hitmem_move_dst),
      .upd_hitmem_move_wide  (upd_hitmem_move_wide),
      .upd_hitmem_move_guard (upd_hitmem_move_guard),
      .upd_host_busy         (upd_host_busy),
      .upd_host_rehash_paused(upd_host_rehash_paused),
      .upd_host_txn_open     (upd_host_txn_open),
      .upd_host_em_count     (upd_host_em_count),
      .upd_host_command      (upd_host_command),
      .upd_host_receipt_code (upd_host_receipt_code),
      .upd_host_commit       (upd_host_commit),
      .upd_host_abort        (upd_host_abort),
      .upd_host_aged         (upd_host_aged)
  );

  kc_upd_scan u_upd_scan (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .host_scan_enable    (host_scan_enable),
      .host_scan_limit     (host_scan_limit),
      .host_scan_interval  (host_scan_interval),
      .host_scan_peek_valid(host_scan_peek_valid),
      .host_scan_peek_stash(host_scan_peek_stash),
      .host_scan_peek_addr (host_scan_peek_addr),
      .scan_host_peek_done (scan_host_peek_done),
      .scan_host_peek_data (scan_host_peek_data),
      .scan_host_cursor    (scan_host_cursor),
      .scan_host_passes    (scan_host_passes),
      .ctrl_scan_idle      (ctrl_scan_idle),
      .scan_ctrl_due       (scan_ctrl_due),
      .scan_ctrl_busy      (scan_ctrl_busy),
      .scan_ctrl_aged_valid(scan_ctrl_aged_valid),
      .scan_ctrl_aged_loc  (scan_ctrl_aged_loc),
      .ctrl_scan_aged_ready(ctrl_scan_aged_ready),
      .scan_hitmem_req     (scan_hitmem_req),
      .scan_hitmem_stash   (scan_hitmem_stash),
      .scan_hitmem_age     (scan_hitmem_age),
      .scan_hitmem_addr    (scan_hitmem_addr),
      .hitmem_scan_gnt     (hitmem_scan_gnt),
      .hitmem_scan_rvalid  (hitmem_scan_rvalid),
      .hitmem_scan_rdata   (hitmem_scan_rdata)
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
    all_host_evt.aged              = upd_host_aged;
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

endmodule
