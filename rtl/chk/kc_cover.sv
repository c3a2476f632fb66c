module kc_cover
  import kc_pkg::*;
  import kc_upd_em_pkg::*;
#(
    parameter int LOG_DEPTH = TXN_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // lookup entry and result port, of which a few fields are sampled
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_lkp_meta_t   keybld_all_meta_s4,
    input kc_em_key_t     keybld_em_key_s4,
    input kc_lpm_key_t    keybld_lpm_key_s4,
    input kc_acl_key_t    keybld_acl_key_s4,
    input logic           keybld_res_em_first_s4,
    input logic           keybld_res_em_fallback_s4,
    input logic           res_valid,
    input kc_res_record_t res_record,
    /* verilator lint_on UNUSEDSIGNAL */

    // acl merge tree, compared on hit and priority
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        merge_active_s11,
    input kc_acl_res_t merge_lane_res_s11[ACL_LANES],
    input logic        merge_active_s13,
    input kc_acl_res_t merge_bank_s13,
    input kc_acl_res_t merge_ovf_s13,
    /* verilator lint_on UNUSEDSIGNAL */

    // cuckoo chain of the em update engine
    input kc_upd_em_state_e                   em_seq_state_q,
    input logic                               em_seq_ch_eval_place,
    input logic                               em_seq_ch_eval_bound,
    input logic                               em_seq_pick_valid,
    input logic             [UPD_BOUND_W-1:0] em_seq_path_depth,
    input logic             [UPD_BOUND_W-1:0] em_seq_bound_q,

    // transactions and receipts
    input logic                           ctrl_all_txn_settle,
    input logic                           ctrl_all_txn_abort,
    input logic                           ctrl_all_settle_abort,
    input logic [$clog2(LOG_DEPTH+1)-1:0] txn_log_count_q,
    input logic                           upd_host_command,
    input logic [            RCODE_N-1:0] upd_host_receipt_code,

    // uncorrectable words on the lookup ports
    input logic                    tmem_all_init_done,
    input logic [    EM_SLOTS-1:0] tmem_em_lkp_err_s10     [ EM_BANKS],
    input logic [   L2_PIVOTS-1:0] tmem_lpm_l2_lkp_err_s12 [ L2_BANKS],
    input logic [    L3_SLOTS-1:0] tmem_lpm_l3_lkp_err_s17 [L3_HALVES],
    input logic [VRF_FAMILIES-1:0] tmem_lpm_vrf_lkp_err_s17,
    input logic [   ACL_SLOTS-1:0] tmem_acl_lkp_err_s9     [ACL_BANKS],

    // uncorrectable words on the maintenance ports
    input logic                    tmem_upd_em_mnt_rvalid [ EM_BANKS],
    input logic [    EM_SLOTS-1:0] tmem_upd_em_mnt_rerr   [ EM_BANKS],
    input logic                    tmem_upd_l2_mnt_rvalid [ L2_BANKS],
    input logic [   L2_PIVOTS-1:0] tmem_upd_l2_mnt_rerr   [ L2_BANKS],
    input logic                    tmem_upd_l3_mnt_rvalid [L3_HALVES],
    input logic [    L3_SLOTS-1:0] tmem_upd_l3_mnt_rerr   [L3_HALVES],
    input logic                    tmem_upd_vrf_mnt_rvalid,
    input logic [VRF_FAMILIES-1:0] tmem_upd_vrf_mnt_rerr,
    input logic                    tmem_upd_acl_mnt_rvalid[ACL_BANKS],
    input logic [   ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr  [ACL_BANKS]
);

  // the result register is this many stages behind the key builder
  localparam int ResDelay = 17;
  localparam int CountW = $clog2(LOG_DEPTH + 1);

  typedef struct packed {
    logic valid;
    logic em_wide;
    logic lpm_ipv6;
    logic acl_wide;
    logic em_first;
    logic em_fallback;
  } cover_lkp_t;

  cover_lkp_t                cover_lkp_line        [ResDelay];
  cover_lkp_t                cover_lkp_out;
  kc_acl_disp_e              cover_acl_disp;
  logic                      cover_acl_deny;
  logic                      cover_acl_trap;
  logic                      cover_fwd_lpm;
  logic                      cover_lane_tie;
  logic                      cover_walk_q;
  logic                      cover_walk_commit;
  logic                      cover_walk_abort;
  logic                      cover_chain_place;
  logic                      cover_chain_stop;
  logic         [CountW-1:0] cover_txn_rows;
  logic                      cover_lkp_err_em;
  logic                      cover_lkp_err_l2;
  logic                      cover_lkp_err_l3;
  logic                      cover_lkp_err_acl;
  logic                      cover_mnt_err_em;
  logic                      cover_mnt_err_l2;
  logic                      cover_mnt_err_l3;
  logic                      cover_mnt_err_vrf;
  logic                      cover_mnt_err_acl;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                      chk_reset_seen = 1'b0;
  logic                      checking_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= chk_reset_seen;
    end
  end

  // lookup attributes carried to the result port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < ResDelay; s++) begin
        cover_lkp_line[s] <= '0;
      end
    end else begin
      cover_lkp_line[0].valid       <= keybld_all_meta_s4.valid;
      cover_lkp_line[0].em_wide     <= keybld_em_key_s4.wide;
      cover_lkp_line[0].lpm_ipv6    <= keybld_lpm_key_s4.ipv6;
      cover_lkp_line[0].acl_wide    <= keybld_acl_key_s4.wide;
      cover_lkp_line[0].em_first    <= keybld_res_em_first_s4;
      cover_lkp_line[0].em_fallback <= keybld_res_em_fallback_s4;
      for (int s = 1; s < ResDelay; s++) begin
        cover_lkp_line[s] <= cover_lkp_line[s-1];
      end
    end
  end

  assign cover_lkp_out = cover_lkp_line[ResDelay-1];

  a_cover_line_aligned :
  assert property (@(posedge clk) disable iff (!checking_q) res_valid == cover_lkp_out.valid);

  // answer fields
  assign cover_acl_disp = kc_acl_disp_e'(res_record.acl_action[ACL_ACTION_W-1-:$bits(
      kc_acl_disp_e
  )]);
  assign cover_acl_deny = res_record.acl_hit && (cover_acl_disp == ACL_DENY);
  assign cover_acl_trap = res_record.acl_hit && (cover_acl_disp == ACL_TRAP);
  assign cover_fwd_lpm = (res_record.fwd_source == FWD_LPM_ROUTE) ||
      (res_record.fwd_source == FWD_L2_DEFAULT) || (res_record.fwd_source == FWD_L1_DEFAULT) ||
      (res_record.fwd_source == FWD_VRF_DEFAULT);

  // two lanes of equal priority, so the rule id decides
  always_comb begin
    cover_lane_tie = 1'b0;
    for (int a = 0; a < ACL_LANES; a++) begin
      for (int b = a + 1; b < ACL_LANES; b++) begin
        if (merge_lane_res_s11[a].hit && merge_lane_res_s11[b].hit &&
            (merge_lane_res_s11[a].priority_value == merge_lane_res_s11[b].priority_value)) begin
          cover_lane_tie = 1'b1;
        end
      end
    end
  end

  // settle and abort walks, up to the receipt that closes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_walk_q <= 1'b0;
    end else if (ctrl_all_txn_settle || ctrl_all_txn_abort || upd_host_command) begin
      cover_walk_q <= ctrl_all_txn_settle || ctrl_all_txn_abort;
    end
  end

  assign cover_walk_commit = cover_walk_q && !ctrl_all_settle_abort;
  assign cover_walk_abort = cover_walk_q && ctrl_all_settle_abort;
  assign cover_txn_rows = txn_log_count_q;

  // cuckoo chain ends
  assign cover_chain_place = (em_seq_state_q == EM_CH_EVAL) && em_seq_ch_eval_place;
  assign cover_chain_stop = (em_seq_state_q == EM_CH_EVAL) && em_seq_ch_eval_bound;

  // uncorrectable words per table
  always_comb begin
    cover_lkp_err_em  = 1'b0;
    cover_lkp_err_l2  = 1'b0;
    cover_lkp_err_l3  = 1'b0;
    cover_lkp_err_acl = 1'b0;
    cover_mnt_err_em  = 1'b0;
    cover_mnt_err_l2  = 1'b0;
    cover_mnt_err_l3  = 1'b0;
    cover_mnt_err_acl = 1'b0;
    for (int b = 0; b < EM_BANKS; b++) begin
      cover_lkp_err_em = cover_lkp_err_em || (tmem_em_lkp_err_s10[b] != '0);
      cover_mnt_err_em = cover_mnt_err_em || (tmem_upd_em_mnt_rvalid[b] &&
                                               (tmem_upd_em_mnt_rerr[b] != '0));
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      cover_lkp_err_l2 = cover_lkp_err_l2 || (tmem_lpm_l2_lkp_err_s12[b] != '0);
      cover_mnt_err_l2 = cover_mnt_err_l2 || (tmem_upd_l2_mnt_rvalid[b] &&
                                               (tmem_upd_l2_mnt_rerr[b] != '0));
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      cover_lkp_err_l3 = cover_lkp_err_l3 || (tmem_lpm_l3_lkp_err_s17[h] != '0);
      cover_mnt_err_l3 = cover_mnt_err_l3 || (tmem_upd_l3_mnt_rvalid[h] &&
                                               (tmem_upd_l3_mnt_rerr[h] != '0));
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      cover_lkp_err_acl = cover_lkp_err_acl || (tmem_acl_lkp_err_s9[b] != '0);
      cover_mnt_err_acl = cover_mnt_err_acl || (tmem_upd_acl_mnt_rvalid[b] &&
                                                 (tmem_upd_acl_mnt_rerr[b] != '0));
    end
  end

  assign cover_mnt_err_vrf = tmem_upd_vrf_mnt_rvalid && (tmem_upd_vrf_mnt_rerr != '0);

  // lpm answer source per family
  c_lpm_route_ipv4 :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_L3));
  c_lpm_route_ipv6 :
  cover property (@(posedge clk) res_valid && cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_L3));
  c_lpm_pivot_default_ipv4 :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_L2_DEFAULT));
  c_lpm_pivot_default_ipv6 :
  cover property (@(posedge clk) res_valid && cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_L2_DEFAULT));
  c_lpm_l1_default_ipv4 :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_L1_DEFAULT));
  c_lpm_l1_default_ipv6 :
  cover property (@(posedge clk) res_valid && cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_L1_DEFAULT));
  c_lpm_vrf_default_ipv4 :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_VRF_DEFAULT));
  c_lpm_vrf_default_ipv6 :
  cover property (@(posedge clk) res_valid && cover_lkp_out.lpm_ipv6 && res_record.lpm_hit &&
                  (res_record.lpm_source == LPM_SRC_VRF_DEFAULT));
  c_lpm_miss_ipv4 :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.lpm_ipv6 && res_record.lpm_valid &&
                  !res_record.init_miss && !res_record.lpm_hit && !res_record.lpm_err);
  c_lpm_miss_ipv6 :
  cover property (@(posedge clk) res_valid && cover_lkp_out.lpm_ipv6 && res_record.lpm_valid &&
                  !res_record.init_miss && !res_record.lpm_hit && !res_record.lpm_err);

  // acl winner
  c_acl_bank_narrow :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.acl_wide && res_record.acl_hit &&
                  !res_record.acl_overflow);
  c_acl_bank_wide :
  cover property (@(posedge clk) res_valid && cover_lkp_out.acl_wide && res_record.acl_hit &&
                  !res_record.acl_overflow);
  c_acl_overflow_narrow :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.acl_wide && res_record.acl_hit &&
                  res_record.acl_overflow);
  c_acl_overflow_wide :
  cover property (@(posedge clk) res_valid && cover_lkp_out.acl_wide && res_record.acl_hit &&
                  res_record.acl_overflow);
  c_acl_tie_lanes :
  cover property (@(posedge clk) merge_active_s11 && cover_lane_tie);
  c_acl_tie_bank_overflow :
  cover property (@(posedge clk) merge_active_s13 && merge_bank_s13.hit && merge_ovf_s13.hit &&
                  (merge_bank_s13.priority_value == merge_ovf_s13.priority_value));

  // em hit place and width
  c_em_bucket_narrow :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.em_wide && res_record.em_hit &&
                  !res_record.em_stash);
  c_em_bucket_wide :
  cover property (@(posedge clk) res_valid && cover_lkp_out.em_wide && res_record.em_hit &&
                  !res_record.em_stash);
  c_em_stash_narrow :
  cover property (@(posedge clk) res_valid && !cover_lkp_out.em_wide && res_record.em_hit &&
                  res_record.em_stash);
  c_em_stash_wide :
  cover property (@(posedge clk) res_valid && cover_lkp_out.em_wide && res_record.em_hit &&
                  res_record.em_stash);

  // cuckoo chains
  c_chain_one :
  cover property (@(posedge clk) cover_chain_place && (em_seq_path_depth == UPD_BOUND_W'(1)));
  c_chain_two :
  cover property (@(posedge clk) cover_chain_place && (em_seq_path_depth == UPD_BOUND_W'(2)));
  c_chain_long :
  cover property (@(posedge clk) cover_chain_place && (em_seq_path_depth > UPD_BOUND_W'(2)) &&
                  (em_seq_path_depth < em_seq_bound_q));
  c_chain_at_bound :
  cover property (@(posedge clk) cover_chain_place && (em_seq_path_depth != '0) &&
                  (em_seq_path_depth == em_seq_bound_q));
  c_chain_bound_max :
  cover property (@(posedge clk) cover_chain_place &&
                  (em_seq_path_depth == UPD_BOUND_W'(CUCKOO_BOUND_MAX)));
  c_rollback_bound :
  cover property (@(posedge clk) cover_chain_stop && (em_seq_path_depth != '0) &&
                  (em_seq_path_depth >= em_seq_bound_q));
  c_rollback_no_victim :
  cover property (@(posedge clk) cover_chain_stop && (em_seq_path_depth != '0) &&
                  (em_seq_path_depth < em_seq_bound_q) && !em_seq_pick_valid);

  // transaction sizes in log rows
  c_txn_rows_one :
  cover property (@(posedge clk) ctrl_all_txn_settle && (cover_txn_rows == CountW'(1)));
  c_txn_rows_few :
  cover property (@(posedge clk) ctrl_all_txn_settle && (cover_txn_rows > CountW'(1)) &&
                  (cover_txn_rows <= CountW'(16)));
  c_txn_rows_many :
  cover property (@(posedge clk) ctrl_all_txn_settle && (cover_txn_rows > CountW'(16)) &&
                  (cover_txn_rows < CountW'(LOG_DEPTH)));
  c_txn_rows_full :
  cover property (@(posedge clk) ctrl_all_txn_settle && (cover_txn_rows == CountW'(LOG_DEPTH)));
  c_txn_abort_rows :
  cover property (@(posedge clk) ctrl_all_txn_abort && (cover_txn_rows != '0));

  // receipt codes
  c_rcpt_ok :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_OK)));
  c_rcpt_table_full :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_TABLE_FULL)));
  c_rcpt_chain_too_long :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_CHAIN_TOO_LONG)));
  c_rcpt_unsupported_mask :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_UNSUPPORTED_MASK)));
  c_rcpt_not_found :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_NOT_FOUND)));
  c_rcpt_uncorrectable :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_UNCORRECTABLE)));
  c_rcpt_aborted :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_ABORTED)));
  c_rcpt_txn_too_large :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_TXN_TOO_LARGE)));
  c_rcpt_bad_command :
  cover property (@(posedge clk) (upd_host_receipt_code == (RCODE_N'(1) << RC_BAD_COMMAND)));

  // uncorrectable words during lookup
  c_err_lookup_em :
  cover property (@(posedge clk) tmem_all_init_done && cover_lkp_err_em);
  c_err_lookup_l2 :
  cover property (@(posedge clk) tmem_all_init_done && cover_lkp_err_l2);
  c_err_lookup_l3 :
  cover property (@(posedge clk) tmem_all_init_done && cover_lkp_err_l3);
  c_err_lookup_vrf :
  cover property (@(posedge clk) tmem_all_init_done && (tmem_lpm_vrf_lkp_err_s17 != '0));
  c_err_lookup_acl :
  cover property (@(posedge clk) tmem_all_init_done && cover_lkp_err_acl);

  // uncorrectable words read by a settle walk
  c_err_settle_em :
  cover property (@(posedge clk) cover_walk_commit && cover_mnt_err_em);
  c_err_settle_l2 :
  cover property (@(posedge clk) cover_walk_commit && cover_mnt_err_l2);
  c_err_settle_l3 :
  cover property (@(posedge clk) cover_walk_commit && cover_mnt_err_l3);
  c_err_settle_vrf :
  cover property (@(posedge clk) cover_walk_commit && cover_mnt_err_vrf);
  c_err_settle_acl :
  cover property (@(posedge clk) cover_walk_commit && cover_mnt_err_acl);

  // uncorrectable words read by an abort walk
  c_err_abort_em :
  cover property (@(posedge clk) cover_walk_abort && cover_mnt_err_em);
  c_err_abort_l2 :
  cover property (@(posedge clk) cover_walk_abort && cover_mnt_err_l2);
  c_err_abort_l3 :
  cover property (@(posedge clk) cover_walk_abort && cover_mnt_err_l3);
  c_err_abort_vrf :
  cover property (@(posedge clk) cover_walk_abort && cover_mnt_err_vrf);
  c_err_abort_acl :
  cover property (@(posedge clk) cover_walk_abort && cover_mnt_err_acl);

  // resolver precedence
  c_res_deny_over_forward :
  cover property (@(posedge clk) res_valid && cover_acl_deny &&
                  (res_record.fwd_source != FWD_NONE) && (res_record.decision == DEC_DROP));
  c_res_trap_over_forward :
  cover property (@(posedge clk) res_valid && cover_acl_trap &&
                  (res_record.fwd_source != FWD_NONE) && (res_record.decision == DEC_TRAP));
  c_res_redirect_over_em :
  cover property (@(posedge clk) res_valid && res_record.em_hit &&
                  (res_record.fwd_source == FWD_ACL_REDIRECT));
  c_res_redirect_over_lpm :
  cover property (@(posedge clk) res_valid && res_record.lpm_hit && !res_record.em_hit &&
                  (res_record.fwd_source == FWD_ACL_REDIRECT));
  c_res_em_first :
  cover property (@(posedge clk) res_valid && res_record.em_hit && res_record.lpm_hit &&
                  cover_lkp_out.em_first && (res_record.fwd_source == FWD_EM));
  c_res_lpm_over_em :
  cover property (@(posedge clk) res_valid && res_record.em_hit && res_record.lpm_hit &&
                  !cover_lkp_out.em_first && cover_fwd_lpm);
  c_res_em_only :
  cover property (@(posedge clk) res_valid && res_record.em_hit && !res_record.lpm_hit &&
                  (res_record.fwd_source == FWD_EM));
  c_res_em_miss_fallback :
  cover property (@(posedge clk) res_valid && res_record.em_valid && !res_record.em_hit &&
                  res_record.lpm_hit && cover_lkp_out.em_fallback && cover_fwd_lpm);
  c_res_em_miss_no_fallback :
  cover property (@(posedge clk) res_valid && res_record.em_valid && !res_record.em_hit &&
                  res_record.lpm_hit && !cover_lkp_out.em_fallback && !res_record.acl_hit &&
                  (res_record.fwd_source == FWD_NONE) && (res_record.decision == DEC_DROP));
  c_res_em_error_fallback :
  cover property (@(posedge clk) res_valid && res_record.em_err && res_record.lpm_hit &&
                  cover_fwd_lpm);
  c_res_lpm_without_em :
  cover property (@(posedge clk) res_valid && !res_record.init_miss && !res_record.em_valid &&
                  res_record.lpm_hit && cover_fwd_lpm);
  c_res_permit_no_forward :
  cover property (@(posedge clk) res_valid && res_record.acl_hit &&
                  (cover_acl_disp == ACL_PERMIT) && (res_record.fwd_source == FWD_NONE) &&
                  (res_record.decision == DEC_DROP));
  c_res_no_answer :
  cover property (@(posedge clk) res_valid && !res_record.init_miss && !res_record.em_hit &&
                  !res_record.lpm_hit && !res_record.acl_hit && (res_record.decision == DEC_DROP));
  c_res_init_miss :
  cover property (@(posedge clk) res_valid && res_record.init_miss &&
                  (res_record.decision == DEC_DROP));

endmodule
