module kc_upd_audit
  import kc_pkg::*;
  import kc_upd_cmd_pkg::*;
  import kc_upd_audit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                                       ctrl_audit_start,
    // the audit reads the flags, the table and beat 1
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_cmd_hdr_t                                ctrl_all_hdr,
    input  logic             [CMD_BEATS_MAX-1:0][63:0] ctrl_all_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       audit_ctrl_done,
    output kc_rcode_e                                  audit_ctrl_code,
    output kc_audit_result_t                           audit_ctrl_result,
    output logic                                       audit_all_active,

    output logic                         audit_acl_count_valid,
    output logic [AUDIT_ACL_COUNT_W-1:0] audit_acl_count      [ACL_BANKS],

    output logic                      audit_tmem_em_mnt_req   [EM_BANKS],
    output logic                      audit_tmem_em_mnt_write [EM_BANKS],
    output logic       [EM_ROW_W-1:0] audit_tmem_em_mnt_row   [EM_BANKS],
    output logic       [EM_SLOTS-1:0] audit_tmem_em_mnt_wmask [EM_BANKS],
    output kc_em_row_t                audit_tmem_em_mnt_wdata [EM_BANKS],
    input  logic                      tmem_audit_em_mnt_gnt   [EM_BANKS],
    input  logic                      tmem_audit_em_mnt_rvalid[EM_BANKS],
    input  kc_em_row_t                tmem_audit_em_mnt_rdata [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] tmem_audit_em_mnt_rerr  [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] tmem_audit_em_mnt_rfix  [EM_BANKS],
    input  logic                      tmem_audit_em_mnt_wdone [EM_BANKS],

    output logic                           audit_tmem_l2_mnt_req   [L2_BANKS],
    output logic                           audit_tmem_l2_mnt_write [L2_BANKS],
    output logic           [ L2_ROW_W-1:0] audit_tmem_l2_mnt_row   [L2_BANKS],
    output logic           [L2_PIVOTS-1:0] audit_tmem_l2_mnt_wmask [L2_BANKS],
    output kc_lpm_l2_row_t                 audit_tmem_l2_mnt_wdata [L2_BANKS],
    input  logic                           tmem_audit_l2_mnt_gnt   [L2_BANKS],
    input  logic                           tmem_audit_l2_mnt_rvalid[L2_BANKS],
    input  kc_lpm_l2_row_t                 tmem_audit_l2_mnt_rdata [L2_BANKS],
    input  logic           [L2_PIVOTS-1:0] tmem_audit_l2_mnt_rerr  [L2_BANKS],
    input  logic           [L2_PIVOTS-1:0] tmem_audit_l2_mnt_rfix  [L2_BANKS],
    input  logic                           tmem_audit_l2_mnt_wdone [L2_BANKS],

    output logic                          audit_tmem_l3_mnt_req   [L3_HALVES],
    output logic                          audit_tmem_l3_mnt_write [L3_HALVES],
    output logic           [L3_ROW_W-1:0] audit_tmem_l3_mnt_row   [L3_HALVES],
    output logic           [L3_SLOTS-1:0] audit_tmem_l3_mnt_wmask [L3_HALVES],
    output kc_lpm_l3_row_t                audit_tmem_l3_mnt_wdata [L3_HALVES],
    input  logic                          tmem_audit_l3_mnt_gnt   [L3_HALVES],
    input  logic                          tmem_audit_l3_mnt_rvalid[L3_HALVES],
    input  kc_lpm_l3_row_t                tmem_audit_l3_mnt_rdata [L3_HALVES],
    input  logic           [L3_SLOTS-1:0] tmem_audit_l3_mnt_rerr  [L3_HALVES],
    input  logic           [L3_SLOTS-1:0] tmem_audit_l3_mnt_rfix  [L3_HALVES],
    input  logic                          tmem_audit_l3_mnt_wdone [L3_HALVES],

    output logic                               audit_tmem_vrf_mnt_req,
    output logic                               audit_tmem_vrf_mnt_write,
    output logic            [       VRF_W-1:0] audit_tmem_vrf_mnt_row,
    output logic            [VRF_FAMILIES-1:0] audit_tmem_vrf_mnt_wmask,
    output kc_lpm_vrf_row_t                    audit_tmem_vrf_mnt_wdata,
    input  logic                               tmem_audit_vrf_mnt_gnt,
    input  logic                               tmem_audit_vrf_mnt_rvalid,
    input  kc_lpm_vrf_row_t                    tmem_audit_vrf_mnt_rdata,
    input  logic            [VRF_FAMILIES-1:0] tmem_audit_vrf_mnt_rerr,
    input  logic            [VRF_FAMILIES-1:0] tmem_audit_vrf_mnt_rfix,
    input  logic                               tmem_audit_vrf_mnt_wdone,

    output logic                        audit_tmem_acl_mnt_req   [ACL_BANKS],
    output logic                        audit_tmem_acl_mnt_write [ACL_BANKS],
    output logic        [ACL_ROW_W-1:0] audit_tmem_acl_mnt_row   [ACL_BANKS],
    output logic        [ACL_SLOTS-1:0] audit_tmem_acl_mnt_wmask [ACL_BANKS],
    output kc_acl_row_t                 audit_tmem_acl_mnt_wdata [ACL_BANKS],
    input  logic                        tmem_audit_acl_mnt_gnt   [ACL_BANKS],
    input  logic                        tmem_audit_acl_mnt_rvalid[ACL_BANKS],
    input  kc_acl_row_t                 tmem_audit_acl_mnt_rdata [ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] tmem_audit_acl_mnt_rerr  [ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] tmem_audit_acl_mnt_rfix  [ACL_BANKS],
    input  logic                        tmem_audit_acl_mnt_wdone [ACL_BANKS]
);

  localparam int WqCountW = $clog2(AUDIT_WQ_DEPTH + 1);
  localparam int PendW = 3;
  localparam logic [AUDIT_ROW_IDX_W-1:0] AclRowLast = AUDIT_ROW_IDX_W'(ACL_ROWS - 1);

  typedef enum logic [1:0] {
    AU_IDLE,
    AU_READ,
    AU_DRAIN,
    AU_DONE
  } audit_state_e;

  audit_state_e                          state_q;
  audit_state_e                          state_next;
  kc_rcode_e                             code_q;

  kc_audit_range_t                       cmd_range;
  kc_table_e                             cmd_table;
  logic            [AUDIT_ROW_IDX_W-1:0] cmd_rows;
  logic                                  cmd_bad;

  logic                                  tbl_em_q;
  logic                                  tbl_l2_q;
  logic                                  tbl_l3_q;
  logic                                  tbl_vrf_q;
  logic                                  tbl_acl_q;
  logic                                  scrub_q;
  logic                                  clearable_q;
  logic                                  acl_full_q;
  logic            [   AUDIT_BANK_W-1:0] bank_last_q;
  logic            [   AUDIT_BEAT_W-1:0] beat_last_q;
  logic            [               31:0] crc_zero_q;
  logic            [AUDIT_ROW_IDX_W-1:0] row_last_q;

  logic            [AUDIT_BANKS_MAX-1:0] port_gnt;
  logic            [AUDIT_BANKS_MAX-1:0] port_rvalid;
  logic            [AUDIT_BANKS_MAX-1:0] port_wdone;
  logic            [AUDIT_BANKS_MAX-1:0] port_req;
  logic            [AUDIT_BANKS_MAX-1:0] port_write;
  logic            [AUDIT_BANKS_MAX-1:0] port_read;
  logic            [AUDIT_ROW_IDX_W-1:0] port_row      [AUDIT_BANKS_MAX];
  logic            [AUDIT_SLOTS_MAX-1:0] port_wmask    [AUDIT_BANKS_MAX];

  logic                                  rd_more_q;
  logic            [   AUDIT_BANK_W-1:0] rd_bank_q;
  logic            [AUDIT_ROW_IDX_W-1:0] rd_row_q;
  logic            [   AUDIT_BEAT_W-1:0] rd_gap_q;
  logic                                  rd_want;
  logic                                  rd_hold_q;
  logic                                  rd_take;
  logic                                  rd_last;
  logic            [          PendW-1:0] pend_count_q;
  logic                                  credit_ok;

  logic                                  pend_valid_d1;
  logic                                  pend_valid_d2;
  logic            [   AUDIT_BANK_W-1:0] pend_bank_d1;
  logic            [   AUDIT_BANK_W-1:0] pend_bank_d2;
  logic            [   AUDIT_BANK_W-1:0] pend_bank_d3;
  logic            [AUDIT_ROW_IDX_W-1:0] pend_row_d1;
  logic            [AUDIT_ROW_IDX_W-1:0] pend_row_d2;
  logic            [AUDIT_ROW_IDX_W-1:0] pend_row_d3;

  logic            [    AUDIT_ROW_W-1:0] cap_data;
  logic                                  cap_valid;
  logic            [AUDIT_SLOTS_MAX-1:0] cap_err;
  logic            [AUDIT_SLOTS_MAX-1:0] cap_fix;

  logic                                  row_valid_a1;
  logic            [    AUDIT_ROW_W-1:0] row_data_a1;
  logic            [AUDIT_SLOTS_MAX-1:0] row_err_a1;
  logic            [AUDIT_SLOTS_MAX-1:0] row_fix_a1;
  logic            [   AUDIT_BANK_W-1:0] row_bank_a1;
  logic            [AUDIT_ROW_IDX_W-1:0] row_idx_a1;
  logic            [AUDIT_SLOTS_MAX-1:0] row_orphan_a1;
  logic            [AUDIT_SLOTS_MAX-1:0] row_clear_a1;
  logic                                  row_write_a1;

  kc_em_row_t                            em_row_a1;

  kc_audit_write_t                       wq_in;
  // room is reserved by the read credit, the checker watches it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  wq_out_valid;
  logic                                  wq_out_ready;
  kc_audit_write_t                       wq_out;
  logic            [       WqCountW-1:0] wq_count;
  logic            [       WqCountW-1:0] wq_space;
  logic            [AUDIT_BANKS_MAX-1:0] wr_busy_q;
  logic            [AUDIT_BANKS_MAX-1:0] wr_busy_next;

  logic                                  digest_busy;
  logic                                  drained;

  // command check
  assign cmd_range = kc_audit_range_t'(ctrl_all_beats[0]);
  assign cmd_table = kc_table_e'(ctrl_all_hdr.arg[3:0]);

  always_comb begin
    unique case (cmd_table)
      TBL_EM:  cmd_rows = AUDIT_ROW_IDX_W'(EM_ROWS);
      TBL_L2:  cmd_rows = AUDIT_ROW_IDX_W'(L2_ROWS);
      TBL_L3:  cmd_rows = AUDIT_ROW_IDX_W'(L3_ROWS);
      TBL_VRF: cmd_rows = AUDIT_ROW_IDX_W'(VRF_N);
      TBL_ACL: cmd_rows = AUDIT_ROW_IDX_W'(ACL_ROWS);
      default: cmd_rows = '0;
    endcase
  end

  assign cmd_bad = (cmd_range.zero_high != '0) || (cmd_range.zero_low != '0) ||
      (cmd_range.first_row > cmd_range.last_row) || (cmd_range.last_row >= cmd_rows);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_em_q    <= 1'b0;
      tbl_l2_q    <= 1'b0;
      tbl_l3_q    <= 1'b0;
      tbl_vrf_q   <= 1'b0;
      tbl_acl_q   <= 1'b0;
      scrub_q     <= 1'b0;
      clearable_q <= 1'b0;
      acl_full_q  <= 1'b0;
      bank_last_q <= '0;
      beat_last_q <= '0;
      crc_zero_q  <= '0;
      row_last_q  <= '0;
    end else if (ctrl_audit_start) begin
      tbl_em_q <= (cmd_table == TBL_EM);
      tbl_l2_q <= (cmd_table == TBL_L2);
      tbl_l3_q <= (cmd_table == TBL_L3);
      tbl_vrf_q <= (cmd_table == TBL_VRF);
      tbl_acl_q <= (cmd_table == TBL_ACL);
      scrub_q <= !ctrl_all_hdr.flags[0];
      clearable_q <= (cmd_table == TBL_EM) || (cmd_table == TBL_VRF) || (cmd_table == TBL_ACL);
      acl_full_q <= !ctrl_all_hdr.flags[0] && (cmd_table == TBL_ACL) &&
          (cmd_range.first_row == '0) && (cmd_range.last_row == AclRowLast);
      row_last_q <= cmd_range.last_row;
      unique case (cmd_table)
        TBL_EM: begin
          bank_last_q <= AUDIT_BANK_W'(EM_BANKS - 1);
          beat_last_q <= '0;
          crc_zero_q  <= AUDIT_EM_CRC_ZERO;
        end
        TBL_L2: begin
          bank_last_q <= AUDIT_BANK_W'(L2_BANKS - 1);
          beat_last_q <= AUDIT_BEAT_W'(L2_PIVOTS / AUDIT_LANES - 1);
          crc_zero_q  <= AUDIT_L2_CRC_ZERO;
        end
        TBL_L3: begin
          bank_last_q <= AUDIT_BANK_W'(L3_HALVES - 1);
          beat_last_q <= AUDIT_BEAT_W'(L3_SLOTS / AUDIT_LANES - 1);
          crc_zero_q  <= AUDIT_L3_CRC_ZERO;
        end
        TBL_VRF: begin
          bank_last_q <= '0;
          beat_last_q <= '0;
          crc_zero_q  <= AUDIT_VRF_CRC_ZERO;
        end
        default: begin
          bank_last_q <= AUDIT_BANK_W'(ACL_BANKS - 1);
          beat_last_q <= '0;
          crc_zero_q  <= AUDIT_ACL_CRC_ZERO;
        end
      endcase
    end
  end

  // command sequence
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      AU_IDLE: begin
        if (ctrl_audit_start) begin
          state_next = cmd_bad ? AU_DONE : AU_READ;
        end
      end
      AU_READ: begin
        if (rd_take && rd_last) begin
          state_next = AU_DRAIN;
        end
      end
      AU_DRAIN: begin
        if (drained) begin
          state_next = AU_DONE;
        end
      end
      default: state_next = AU_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AU_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= RC_OK;
    end else if (ctrl_audit_start) begin
      code_q <= cmd_bad ? RC_BAD_COMMAND : RC_OK;
    end
  end

  assign drained = (pend_count_q == '0) && !digest_busy && (wq_count == '0) && (wr_busy_q == '0);

  assign audit_all_active = (state_q == AU_READ) || (state_q == AU_DRAIN);
  assign audit_ctrl_done = (state_q == AU_DONE);
  assign audit_ctrl_code = code_q;
  assign audit_acl_count_valid = (state_q == AU_DONE) && acl_full_q && (code_q == RC_OK);

  // read cursor, bank first so that a row write never holds up the next read of its bank
  assign rd_last = (rd_bank_q == bank_last_q) && (rd_row_q == row_last_q);
  assign credit_ok = (WqCountW'(pend_count_q) < wq_space);
  assign rd_want = (state_q == AU_READ) && rd_more_q && (rd_gap_q == '0) && credit_ok;
  assign rd_take = rd_want && port_gnt[rd_bank_q] && !port_write[rd_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_more_q <= 1'b0;
      rd_bank_q <= '0;
      rd_row_q  <= '0;
    end else if (ctrl_audit_start) begin
      rd_more_q <= 1'b1;
      rd_bank_q <= '0;
      rd_row_q  <= cmd_range.first_row;
    end else if (rd_take) begin
      rd_more_q <= !rd_last;
      rd_bank_q <= (rd_bank_q == bank_last_q) ? '0 : rd_bank_q + 1'b1;
      rd_row_q  <= (rd_bank_q == bank_last_q) ? rd_row_q + 1'b1 : rd_row_q;
    end
  end

  // a row of sixteen slots takes four digest beats, so its reads are spaced by four cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_gap_q <= '0;
    end else if (rd_take) begin
      rd_gap_q <= beat_last_q;
    end else if (rd_gap_q != '0) begin
      rd_gap_q <= rd_gap_q - 1'b1;
    end
  end

  // reads in flight until their scrub decision, to keep room in the write queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_count_q <= '0;
    end else if (rd_take != row_valid_a1) begin
      pend_count_q <= rd_take ? pend_count_q + 1'b1 : pend_count_q - 1'b1;
    end
  end

  // port requests, a queued row write goes ahead of the read of its bank unless that read already waits for
  // its grant, because the bank wants a waiting request held unchanged
  always_comb begin
    for (int b = 0; b < AUDIT_BANKS_MAX; b++) begin
      port_write[b] = wq_out_valid && (wq_out.bank == AUDIT_BANK_W'(b)) &&
          !(rd_hold_q && (rd_bank_q == AUDIT_BANK_W'(b)));
      port_read[b] = rd_want && (rd_bank_q == AUDIT_BANK_W'(b)) && !port_write[b];
      port_req[b] = port_write[b] || port_read[b];
      port_row[b] = port_write[b] ? wq_out.row : rd_row_q;
      port_wmask[b] = port_write[b] ? wq_out.clear : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hold_q <= 1'b0;
    end else begin
      rd_hold_q <= port_read[rd_bank_q] && !port_gnt[rd_bank_q];
    end
  end

  assign wq_out_ready = port_write[wq_out.bank] && port_gnt[wq_out.bank];

  // table ports
  for (genvar b = 0; b < EM_BANKS; b++) begin : g_em_port
    assign audit_tmem_em_mnt_req[b]   = tbl_em_q && port_req[b];
    assign audit_tmem_em_mnt_write[b] = port_write[b];
    assign audit_tmem_em_mnt_row[b]   = EM_ROW_W'(port_row[b]);
    assign audit_tmem_em_mnt_wmask[b] = EM_SLOTS'(port_wmask[b]);
    assign audit_tmem_em_mnt_wdata[b] = '0;
  end

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_port
    assign audit_tmem_l2_mnt_req[b]   = tbl_l2_q && port_req[b];
    assign audit_tmem_l2_mnt_write[b] = port_write[b];
    assign audit_tmem_l2_mnt_row[b]   = L2_ROW_W'(port_row[b]);
    assign audit_tmem_l2_mnt_wmask[b] = L2_PIVOTS'(port_wmask[b]);
    assign audit_tmem_l2_mnt_wdata[b] = '0;
  end

  for (genvar b = 0; b < L3_HALVES; b++) begin : g_l3_port
    assign audit_tmem_l3_mnt_req[b]   = tbl_l3_q && port_req[b];
    assign audit_tmem_l3_mnt_write[b] = port_write[b];
    assign audit_tmem_l3_mnt_row[b]   = L3_ROW_W'(port_row[b]);
    assign audit_tmem_l3_mnt_wmask[b] = L3_SLOTS'(port_wmask[b]);
    assign audit_tmem_l3_mnt_wdata[b] = '0;
  end

  assign audit_tmem_vrf_mnt_req   = tbl_vrf_q && port_req[0];
  assign audit_tmem_vrf_mnt_write = port_write[0];
  assign audit_tmem_vrf_mnt_row   = VRF_W'(port_row[0]);
  assign audit_tmem_vrf_mnt_wmask = VRF_FAMILIES'(port_wmask[0]);
  assign audit_tmem_vrf_mnt_wdata = '0;

  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_acl_port
    assign audit_tmem_acl_mnt_req[b]   = tbl_acl_q && port_req[b];
    assign audit_tmem_acl_mnt_write[b] = port_write[b];
    assign audit_tmem_acl_mnt_row[b]   = ACL_ROW_W'(port_row[b]);
    assign audit_tmem_acl_mnt_wmask[b] = ACL_SLOTS'(port_wmask[b]);
    assign audit_tmem_acl_mnt_wdata[b] = '0;
  end

  always_comb begin
    port_gnt    = '0;
    port_rvalid = '0;
    port_wdone  = '0;
    for (int b = 0; b < EM_BANKS; b++) begin
      if (tbl_em_q) begin
        port_gnt[b]    = tmem_audit_em_mnt_gnt[b];
        port_rvalid[b] = tmem_audit_em_mnt_rvalid[b];
        port_wdone[b]  = tmem_audit_em_mnt_wdone[b];
      end
    end
    for (int b = 0; b < L2_BANKS; b++) begin
      if (tbl_l2_q) begin
        port_gnt[b]    = tmem_audit_l2_mnt_gnt[b];
        port_rvalid[b] = tmem_audit_l2_mnt_rvalid[b];
        port_wdone[b]  = tmem_audit_l2_mnt_wdone[b];
      end
    end
    for (int b = 0; b < L3_HALVES; b++) begin
      if (tbl_l3_q) begin
        port_gnt[b]    = tmem_audit_l3_mnt_gnt[b];
        port_rvalid[b] = tmem_audit_l3_mnt_rvalid[b];
        port_wdone[b]  = tmem_audit_l3_mnt_wdone[b];
      end
    end
    if (tbl_vrf_q) begin
      port_gnt[0]    = tmem_audit_vrf_mnt_gnt;
      port_rvalid[0] = tmem_audit_vrf_mnt_rvalid;
      port_wdone[0]  = tmem_audit_vrf_mnt_wdone;
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (tbl_acl_q) begin
        port_gnt[b]    = tmem_audit_acl_mnt_gnt[b];
        port_rvalid[b] = tmem_audit_acl_mnt_rvalid[b];
        port_wdone[b]  = tmem_audit_acl_mnt_wdone[b];
      end
    end
  end

  // read returns, three cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_d1 <= 1'b0;
      pend_valid_d2 <= 1'b0;
    end else begin
      pend_valid_d1 <= rd_take;
      pend_valid_d2 <= pend_valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      pend_bank_d1 <= rd_bank_q;
      pend_row_d1  <= rd_row_q;
    end
    if (pend_valid_d1) begin
      pend_bank_d2 <= pend_bank_d1;
      pend_row_d2  <= pend_row_d1;
    end
    if (pend_valid_d2) begin
      pend_bank_d3 <= pend_bank_d2;
      pend_row_d3  <= pend_row_d2;
    end
  end

  // only the audit's own reads return while it holds the ports
  assign cap_valid = (port_rvalid != '0);

  always_comb begin
    cap_data = '0;
    cap_err  = '0;
    cap_fix  = '0;
    if (tbl_em_q) begin
      cap_data = AUDIT_ROW_W'(tmem_audit_em_mnt_rdata[pend_bank_d3[EM_BANK_IDX_W-1:0]]);
      cap_err  = AUDIT_SLOTS_MAX'(tmem_audit_em_mnt_rerr[pend_bank_d3[EM_BANK_IDX_W-1:0]]);
      cap_fix  = AUDIT_SLOTS_MAX'(tmem_audit_em_mnt_rfix[pend_bank_d3[EM_BANK_IDX_W-1:0]]);
    end
    if (tbl_l2_q) begin
      cap_data = AUDIT_ROW_W'(tmem_audit_l2_mnt_rdata[pend_bank_d3[L2_BANK_IDX_W-1:0]]);
      cap_err  = AUDIT_SLOTS_MAX'(tmem_audit_l2_mnt_rerr[pend_bank_d3[L2_BANK_IDX_W-1:0]]);
      cap_fix  = AUDIT_SLOTS_MAX'(tmem_audit_l2_mnt_rfix[pend_bank_d3[L2_BANK_IDX_W-1:0]]);
    end
    if (tbl_l3_q) begin
      cap_data = AUDIT_ROW_W'(tmem_audit_l3_mnt_rdata[pend_bank_d3[0]]);
      cap_err  = AUDIT_SLOTS_MAX'(tmem_audit_l3_mnt_rerr[pend_bank_d3[0]]);
      cap_fix  = AUDIT_SLOTS_MAX'(tmem_audit_l3_mnt_rfix[pend_bank_d3[0]]);
    end
    if (tbl_vrf_q) begin
      cap_data = AUDIT_ROW_W'(tmem_audit_vrf_mnt_rdata);
      cap_err  = AUDIT_SLOTS_MAX'(tmem_audit_vrf_mnt_rerr);
      cap_fix  = AUDIT_SLOTS_MAX'(tmem_audit_vrf_mnt_rfix);
    end
    if (tbl_acl_q) begin
      cap_data = AUDIT_ROW_W'(tmem_audit_acl_mnt_rdata[pend_bank_d3]);
      cap_err  = AUDIT_SLOTS_MAX'(tmem_audit_acl_mnt_rerr[pend_bank_d3]);
      cap_fix  = AUDIT_SLOTS_MAX'(tmem_audit_acl_mnt_rfix[pend_bank_d3]);
    end
  end

  // row register, held for the digest beats of the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_a1 <= 1'b0;
    end else begin
      row_valid_a1 <= cap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid) begin
      row_data_a1 <= cap_data;
      row_err_a1  <= cap_err;
      row_fix_a1  <= cap_fix;
      row_bank_a1 <= pend_bank_d3;
      row_idx_a1  <= pend_row_d3;
    end
  end

  assign em_row_a1 = kc_em_row_t'(row_data_a1[$bits(kc_em_row_t)-1:0]);

  // half of a 144-bit pair whose other half is uncorrectable
  always_comb begin
    row_orphan_a1 = '0;
    if (tbl_em_q) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        row_orphan_a1[s] = !row_err_a1[s] && row_err_a1[s^1] && em_row_a1[s].wide &&
            (em_row_a1[s].state != ST_EMPTY);
      end
    end
  end

  // scrub decision, one row write per row with a corrected or cleared slot
  assign row_clear_a1 = (row_err_a1 | row_orphan_a1) & {AUDIT_SLOTS_MAX{clearable_q}};
  assign row_write_a1 = row_valid_a1 && scrub_q && ((row_fix_a1 != '0) || (row_clear_a1 != '0));

  assign wq_in.bank = row_bank_a1;
  assign wq_in.row = row_idx_a1;
  assign wq_in.clear = row_clear_a1;

  kc_fifo #(
      .WIDTH($bits(kc_audit_write_t)),
      .DEPTH(AUDIT_WQ_DEPTH)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_write_a1),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out),
      .space    (wq_space),
      .count    (wq_count)
  );

  // one row write in flight per bank at most, until its wdone
  always_comb begin
    for (int b = 0; b < AUDIT_BANKS_MAX; b++) begin
      wr_busy_next[b] = (wr_busy_q[b] && !port_wdone[b]) || (port_write[b] && port_gnt[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q <= '0;
    end else if (wr_busy_next != wr_busy_q) begin
      wr_busy_q <= wr_busy_next;
    end
  end

  // digest and counts
  kc_upd_audit_digest u_digest (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_audit_start(ctrl_audit_start),
      .audit_em        (tbl_em_q),
      .audit_l2        (tbl_l2_q),
      .audit_l3        (tbl_l3_q),
      .audit_vrf       (tbl_vrf_q),
      .audit_acl       (tbl_acl_q),
      .audit_beat_last (beat_last_q),
      .audit_crc_zero  (crc_zero_q),
      .row_load        (cap_valid),
      .row_valid_a1    (row_valid_a1),
      .row_data_a1     (row_data_a1),
      .row_err_a1      (row_err_a1),
      .row_fix_a1      (row_fix_a1),
      .row_orphan_a1   (row_orphan_a1),
      .row_bank_a1     (row_bank_a1),
      .digest_busy     (digest_busy),
      .digest_result   (audit_ctrl_result),
      .digest_acl_count(audit_acl_count)
  );

endmodule
