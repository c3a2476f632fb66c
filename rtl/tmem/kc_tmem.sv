module kc_tmem
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                      em_tmem_lkp_valid  [EM_BANKS],
    input  logic       [EM_ROW_W-1:0] em_tmem_lkp_row    [EM_BANKS],
    output kc_em_row_t                tmem_em_lkp_row_s10[EM_BANKS],
    output logic       [EM_SLOTS-1:0] tmem_em_lkp_err_s10[EM_BANKS],
    output logic       [EM_SLOTS-1:0] tmem_em_lkp_fix_s10[EM_BANKS],

    input  logic                                        upd_tmem_em_mnt_req   [EM_BANKS],
    input  logic                                        upd_tmem_em_mnt_write [EM_BANKS],
    input  logic       [EM_ROW_W-1:0]                   upd_tmem_em_mnt_row   [EM_BANKS],
    input  logic       [EM_SLOTS-1:0]                   upd_tmem_em_mnt_wmask [EM_BANKS],
    input  kc_em_row_t                                  upd_tmem_em_mnt_wdata [EM_BANKS],
    output logic                                        tmem_upd_em_mnt_gnt   [EM_BANKS],
    output logic                                        tmem_upd_em_mnt_rvalid[EM_BANKS],
    output kc_em_row_t                                  tmem_upd_em_mnt_rdata [EM_BANKS],
    output logic       [EM_SLOTS-1:0]                   tmem_upd_em_mnt_rerr  [EM_BANKS],
    output logic       [EM_SLOTS-1:0]                   tmem_upd_em_mnt_rfix  [EM_BANKS],
    output logic       [EM_SLOTS-1:0][EM_SLOT_CW_W-1:0] tmem_upd_em_mnt_rraw  [EM_BANKS],
    output logic                                        tmem_upd_em_mnt_wdone [EM_BANKS],

    input  kc_err_inj_t         host_tmem_err_inj,
    output logic                tmem_host_inj_taken,
    output kc_ecc_event_t       tmem_host_ecc_event,
    output logic          [5:0] tmem_host_ecc_corrected_count,
    output logic          [5:0] tmem_host_ecc_uncorrectable_count,
    output logic                tmem_host_ecc_corr_any,
    output logic                tmem_host_ecc_uncorr_any,
    output logic                tmem_host_mnt_stall,

    input logic                lpm_tmem_inj_taken,
    input logic          [5:0] lpm_tmem_ecc_fix_count,
    input logic          [5:0] lpm_tmem_ecc_err_count,
    input logic                lpm_tmem_ecc_fix_any,
    input logic                lpm_tmem_ecc_err_any,
    input kc_ecc_event_t       lpm_tmem_ecc_event,
    input logic                lpm_tmem_mnt_stall,
    input logic                acl_tmem_inj_taken,
    input logic          [5:0] acl_tmem_ecc_fix_count,
    input logic          [5:0] acl_tmem_ecc_err_count,
    input logic                acl_tmem_ecc_fix_any,
    input logic                acl_tmem_ecc_err_any,
    input kc_ecc_event_t       acl_tmem_ecc_event,
    input logic                acl_tmem_mnt_stall,

    output logic                               tmem_all_init_busy,
    output logic [$clog2(INIT_SWEEP_ROWS)-1:0] tmem_all_init_row,
    output logic                               tmem_all_inj_hold,
    output logic                               tmem_all_init_done
);

  localparam int InitRowW = $clog2(INIT_SWEEP_ROWS);
  localparam logic [InitRowW-1:0] InitRowLast = InitRowW'(INIT_SWEEP_ROWS - 1);
  localparam int EmSlotCountW = $clog2(EM_SLOTS + 1);
  localparam int EccCountW = $bits(tmem_host_ecc_corrected_count);

  // one event source per em bank port, then the alpm and acl wrappers
  localparam int EmSrcN = 2 * EM_BANKS;
  localparam int EccSrcN = EmSrcN + 2;

  logic                             init_busy_q;
  logic          [    InitRowW-1:0] init_row_q;

  logic          [    EM_BANKS-1:0] em_inj_ready;
  logic          [    EM_BANKS-1:0] em_inj_valid;
  logic          [    EM_BANKS-1:0] em_inj_taken;
  logic          [    EM_BANKS-1:0] em_inj_first;
  logic          [EM_SLOT_CW_W-1:0] em_inj_mask;
  logic                             em_inj_offer;
  logic                             inj_any_taken;
  logic                             inj_hold_q;
  logic          [    EM_BANKS-1:0] em_mnt_stall;

  logic          [   EccCountW-1:0] ecc_src_fix_count[EccSrcN];
  logic          [   EccCountW-1:0] ecc_src_err_count[EccSrcN];
  kc_ecc_event_t                    ecc_src_event    [EccSrcN];
  logic                             ecc_wrap_fix_any;
  logic                             ecc_wrap_err_any;

  // init sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= (init_row_q != InitRowLast);
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign tmem_all_init_done = !init_busy_q;
  assign tmem_all_init_busy = init_busy_q;
  assign tmem_all_init_row = init_row_q;
  assign tmem_all_inj_hold = inj_hold_q;

  // error injection
  // the hold flag keeps a second bank from taking the same arm before the register clears it
  assign em_inj_offer = host_tmem_err_inj.arm && (host_tmem_err_inj.table_id == TBL_EM)
      && !inj_hold_q;
  assign em_inj_first = em_inj_ready & (~em_inj_ready + 1'b1);
  assign em_inj_valid = em_inj_offer ? em_inj_first : '0;

  // a slot or bit outside the codeword flips nothing, and two equal bits cancel
  always_comb begin
    for (int k = 0; k < EM_SLOT_CW_W; k++) begin
      em_inj_mask[k] = (int'(host_tmem_err_inj.bit_a) == k)
          ^ (host_tmem_err_inj.double_bit && (int'(host_tmem_err_inj.bit_b) == k));
    end
    if (int'(host_tmem_err_inj.slot) >= EM_SLOTS) begin
      em_inj_mask = '0;
    end
  end

  assign inj_any_taken = (|em_inj_taken) || lpm_tmem_inj_taken || acl_tmem_inj_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_hold_q <= 1'b0;
    end else if (inj_any_taken || !host_tmem_err_inj.arm) begin
      inj_hold_q <= inj_any_taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmem_host_inj_taken <= 1'b0;
    end else begin
      tmem_host_inj_taken <= inj_any_taken;
    end
  end

  // em banks
  for (genvar b = 0; b < EM_BANKS; b++) begin : g_em_bank
    logic [EmSlotCountW-1:0] lkp_ecc_fix_count;
    logic [EmSlotCountW-1:0] lkp_ecc_err_count;
    logic [EM_SLOT_IDX_W-1:0] lkp_ecc_slot;
    logic [EM_ROW_W-1:0] lkp_ecc_row;
    logic [EmSlotCountW-1:0] mnt_ecc_fix_count;
    logic [EmSlotCountW-1:0] mnt_ecc_err_count;
    logic [EM_SLOT_IDX_W-1:0] mnt_ecc_slot;
    logic [EM_ROW_W-1:0] mnt_ecc_row;

    kc_tmem_bank #(
        .SLOT_W    (EM_SLOT_W),
        .SLOTS     (EM_SLOTS),
        .ROWS      (EM_ROWS),
        .SUB_BANKS (SUB_BANKS),
        .INIT_ROW_W(InitRowW)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_busy        (init_busy_q),
        .init_row         (init_row_q),
        .lkp_valid        (em_tmem_lkp_valid[b]),
        .lkp_row          (em_tmem_lkp_row[b]),
        .lkp_slots        (tmem_em_lkp_row_s10[b]),
        .lkp_slot_err     (tmem_em_lkp_err_s10[b]),
        .lkp_slot_fix     (tmem_em_lkp_fix_s10[b]),
        .mnt_req          (upd_tmem_em_mnt_req[b]),
        .mnt_write        (upd_tmem_em_mnt_write[b]),
        .mnt_row          (upd_tmem_em_mnt_row[b]),
        .mnt_wmask        (upd_tmem_em_mnt_wmask[b]),
        .mnt_wdata        (upd_tmem_em_mnt_wdata[b]),
        .mnt_gnt          (tmem_upd_em_mnt_gnt[b]),
        .mnt_rvalid       (tmem_upd_em_mnt_rvalid[b]),
        .mnt_rdata        (tmem_upd_em_mnt_rdata[b]),
        .mnt_rerr         (tmem_upd_em_mnt_rerr[b]),
        .mnt_rfix         (tmem_upd_em_mnt_rfix[b]),
        .mnt_rraw         (tmem_upd_em_mnt_rraw[b]),
        .mnt_wdone        (tmem_upd_em_mnt_wdone[b]),
        .mnt_stall        (em_mnt_stall[b]),
        .inj_valid        (em_inj_valid[b]),
        .inj_slot         (host_tmem_err_inj.slot[EM_SLOT_IDX_W-1:0]),
        .inj_mask         (em_inj_mask),
        .inj_ready        (em_inj_ready[b]),
        .inj_taken        (em_inj_taken[b]),
        .lkp_ecc_fix_count(lkp_ecc_fix_count),
        .lkp_ecc_err_count(lkp_ecc_err_count),
        .lkp_ecc_slot     (lkp_ecc_slot),
        .lkp_ecc_row      (lkp_ecc_row),
        .mnt_ecc_fix_count(mnt_ecc_fix_count),
        .mnt_ecc_err_count(mnt_ecc_err_count),
        .mnt_ecc_slot     (mnt_ecc_slot),
        .mnt_ecc_row      (mnt_ecc_row)
    );

    kc_ecc_event_t lkp_event;
    kc_ecc_event_t mnt_event;

    always_comb begin
      lkp_event = '0;
      lkp_event.valid = (lkp_ecc_fix_count != '0) || (lkp_ecc_err_count != '0);
      lkp_event.uncorrectable = (lkp_ecc_err_count != '0);
      lkp_event.table_id = TBL_EM;
      lkp_event.bank[EM_BANK_IDX_W-1:0] = EM_BANK_IDX_W'(b);
      lkp_event.row[EM_ROW_W-1:0] = lkp_ecc_row;
      lkp_event.slot[EM_SLOT_IDX_W-1:0] = lkp_ecc_slot;
    end

    always_comb begin
      mnt_event = '0;
      mnt_event.valid = (mnt_ecc_fix_count != '0) || (mnt_ecc_err_count != '0);
      mnt_event.uncorrectable = (mnt_ecc_err_count != '0);
      mnt_event.table_id = TBL_EM;
      mnt_event.bank[EM_BANK_IDX_W-1:0] = EM_BANK_IDX_W'(b);
      mnt_event.row[EM_ROW_W-1:0] = mnt_ecc_row;
      mnt_event.slot[EM_SLOT_IDX_W-1:0] = mnt_ecc_slot;
    end

    // event sources 2b (lookup) and 2b+1 (maintenance)
    assign ecc_src_fix_count[2*b] = EccCountW'(lkp_ecc_fix_count);
    assign ecc_src_err_count[2*b] = EccCountW'(lkp_ecc_err_count);
    assign ecc_src_event[2*b] = lkp_event;
    assign ecc_src_fix_count[2*b+1] = EccCountW'(mnt_ecc_fix_count);
    assign ecc_src_err_count[2*b+1] = EccCountW'(mnt_ecc_err_count);
    assign ecc_src_event[2*b+1] = mnt_event;
  end

  // wrapper sources carry lookup counts, their any flags cover maintenance reads too
  assign ecc_src_fix_count[EmSrcN] = lpm_tmem_ecc_fix_count;
  assign ecc_src_err_count[EmSrcN] = lpm_tmem_ecc_err_count;
  assign ecc_src_event[EmSrcN] = lpm_tmem_ecc_event;
  assign ecc_src_fix_count[EmSrcN+1] = acl_tmem_ecc_fix_count;
  assign ecc_src_err_count[EmSrcN+1] = acl_tmem_ecc_err_count;
  assign ecc_src_event[EmSrcN+1] = acl_tmem_ecc_event;

  // ecc report
  assign ecc_wrap_fix_any = lpm_tmem_ecc_fix_any || acl_tmem_ecc_fix_any;
  assign ecc_wrap_err_any = lpm_tmem_ecc_err_any || acl_tmem_ecc_err_any;

  kc_tmem_ecc_rpt #(
      .BANK_SRC_N (EmSrcN),
      .WRAP_SRC_N (EccSrcN - EmSrcN),
      .SRC_COUNT_W(EccCountW),
      .COUNT_W    (EccCountW)
  ) u_ecc_rpt (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_fix_count(ecc_src_fix_count),
      .src_err_count(ecc_src_err_count),
      .src_event    (ecc_src_event),
      .wrap_fix_any (ecc_wrap_fix_any),
      .wrap_err_any (ecc_wrap_err_any),
      .rpt_fix_count(tmem_host_ecc_corrected_count),
      .rpt_err_count(tmem_host_ecc_uncorrectable_count),
      .rpt_fix_any  (tmem_host_ecc_corr_any),
      .rpt_err_any  (tmem_host_ecc_uncorr_any),
      .rpt_event    (tmem_host_ecc_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmem_host_mnt_stall <= 1'b0;
    end else begin
      tmem_host_mnt_stall <= (|em_mnt_stall) || lpm_tmem_mnt_stall || acl_tmem_mnt_stall;
    end
  end

endmodule
