module kc_tmem_lpm
  import kc_pkg::*;
  import kc_lpm_pkg::*;
#(
    localparam int INIT_ROW_W = $clog2(INIT_SWEEP_ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_busy,
    input logic [INIT_ROW_W-1:0] init_row,

    input  logic                               lpm_tmem_l2_lkp_valid   [ L2_BANKS],
    input  logic            [    L2_ROW_W-1:0] lpm_tmem_l2_lkp_row     [ L2_BANKS],
    output kc_lpm_l2_row_t                     tmem_lpm_l2_lkp_row_s12 [ L2_BANKS],
    output logic            [   L2_PIVOTS-1:0] tmem_lpm_l2_lkp_err_s12 [ L2_BANKS],
    input  logic                               lpm_tmem_l3_lkp_valid   [L3_HALVES],
    input  logic            [    L3_ROW_W-1:0] lpm_tmem_l3_lkp_row     [L3_HALVES],
    output kc_lpm_l3_row_t                     tmem_lpm_l3_lkp_row_s17 [L3_HALVES],
    output logic            [    L3_SLOTS-1:0] tmem_lpm_l3_lkp_err_s17 [L3_HALVES],
    input  logic                               lpm_tmem_vrf_lkp_valid,
    input  logic            [       VRF_W-1:0] lpm_tmem_vrf_lkp_row,
    output kc_lpm_vrf_row_t                    tmem_lpm_vrf_lkp_row_s17,
    output logic            [VRF_FAMILIES-1:0] tmem_lpm_vrf_lkp_err_s17,

    input  logic                                              upd_tmem_l2_mnt_req   [L2_BANKS],
    input  logic                                              upd_tmem_l2_mnt_write [L2_BANKS],
    input  logic           [ L2_ROW_W-1:0]                    upd_tmem_l2_mnt_row   [L2_BANKS],
    input  logic           [L2_PIVOTS-1:0]                    upd_tmem_l2_mnt_wmask [L2_BANKS],
    input  kc_lpm_l2_row_t                                    upd_tmem_l2_mnt_wdata [L2_BANKS],
    output logic                                              tmem_upd_l2_mnt_gnt   [L2_BANKS],
    output logic                                              tmem_upd_l2_mnt_rvalid[L2_BANKS],
    output kc_lpm_l2_row_t                                    tmem_upd_l2_mnt_rdata [L2_BANKS],
    output logic           [L2_PIVOTS-1:0]                    tmem_upd_l2_mnt_rerr  [L2_BANKS],
    output logic           [L2_PIVOTS-1:0]                    tmem_upd_l2_mnt_rfix  [L2_BANKS],
    output logic           [L2_PIVOTS-1:0][L2_PIVOT_CW_W-1:0] tmem_upd_l2_mnt_rraw  [L2_BANKS],
    output logic                                              tmem_upd_l2_mnt_wdone [L2_BANKS],

    input  logic                                            upd_tmem_l3_mnt_req   [L3_HALVES],
    input  logic                                            upd_tmem_l3_mnt_write [L3_HALVES],
    input  logic           [L3_ROW_W-1:0]                   upd_tmem_l3_mnt_row   [L3_HALVES],
    input  logic           [L3_SLOTS-1:0]                   upd_tmem_l3_mnt_wmask [L3_HALVES],
    input  kc_lpm_l3_row_t                                  upd_tmem_l3_mnt_wdata [L3_HALVES],
    output logic                                            tmem_upd_l3_mnt_gnt   [L3_HALVES],
    output logic                                            tmem_upd_l3_mnt_rvalid[L3_HALVES],
    output kc_lpm_l3_row_t                                  tmem_upd_l3_mnt_rdata [L3_HALVES],
    output logic           [L3_SLOTS-1:0]                   tmem_upd_l3_mnt_rerr  [L3_HALVES],
    output logic           [L3_SLOTS-1:0]                   tmem_upd_l3_mnt_rfix  [L3_HALVES],
    output logic           [L3_SLOTS-1:0][L3_SLOT_CW_W-1:0] tmem_upd_l3_mnt_rraw  [L3_HALVES],
    output logic                                            tmem_upd_l3_mnt_wdone [L3_HALVES],

    input  logic                                                 upd_tmem_vrf_mnt_req,
    input  logic                                                 upd_tmem_vrf_mnt_write,
    input  logic            [       VRF_W-1:0]                   upd_tmem_vrf_mnt_row,
    input  logic            [VRF_FAMILIES-1:0]                   upd_tmem_vrf_mnt_wmask,
    input  kc_lpm_vrf_row_t                                      upd_tmem_vrf_mnt_wdata,
    output logic                                                 tmem_upd_vrf_mnt_gnt,
    output logic                                                 tmem_upd_vrf_mnt_rvalid,
    output kc_lpm_vrf_row_t                                      tmem_upd_vrf_mnt_rdata,
    output logic            [VRF_FAMILIES-1:0]                   tmem_upd_vrf_mnt_rerr,
    output logic            [VRF_FAMILIES-1:0]                   tmem_upd_vrf_mnt_rfix,
    output logic            [VRF_FAMILIES-1:0][VRF_DEF_CW_W-1:0] tmem_upd_vrf_mnt_rraw,
    output logic                                                 tmem_upd_vrf_mnt_wdone,

    input  kc_err_inj_t host_tmem_err_inj,
    input  logic        inj_hold,
    output logic        inj_taken,

    output logic          [5:0] ecc_fix_count,
    output logic          [5:0] ecc_err_count,
    output logic                ecc_fix_any,
    output logic                ecc_err_any,
    output kc_ecc_event_t       ecc_event,
    output logic                mnt_stall
);

  // the injection mask spans the widest of the three codewords
  localparam int InjMaskW = (L2_PIVOT_CW_W > L3_SLOT_CW_W) ?
      ((L2_PIVOT_CW_W > VRF_DEF_CW_W) ? L2_PIVOT_CW_W : VRF_DEF_CW_W) :
      ((L3_SLOT_CW_W > VRF_DEF_CW_W) ? L3_SLOT_CW_W : VRF_DEF_CW_W);
  localparam int L2CountW = $clog2(L2_PIVOTS + 1);
  localparam int L3CountW = $clog2(L3_SLOTS + 1);
  localparam int VrfCountW = $clog2(VRF_FAMILIES + 1);
  localparam int VrfSlotIdxW = $clog2(VRF_FAMILIES);
  localparam int EccCountW = $bits(ecc_fix_count);

  // lookup and maintenance source of every bank, l2 banks first, then l3 halves, then the vrf bank
  localparam int L3SrcBase = 2 * L2_BANKS;
  localparam int VrfSrcBase = L3SrcBase + 2 * L3_HALVES;
  localparam int EccSrcN = VrfSrcBase + 2;
  localparam int SrcCountW = L2CountW;

  // flips of one injection in a codeword of cw_w bits, none for a slot the table lacks
  function automatic logic [InjMaskW-1:0] inj_flips(
      input logic [3:0] slot, input logic double_bit, input logic [9:0] bit_a,
      input logic [9:0] bit_b, input int cw_w, input int slots);
    logic [InjMaskW-1:0] flips;
    for (int k = 0; k < InjMaskW; k++) begin
      flips[k] = (k < cw_w) && ((int'(bit_a) == k) ^ (double_bit && (int'(bit_b) == k)));
    end
    if (int'(slot) >= slots) begin
      flips = '0;
    end
    return flips;
  endfunction

  logic          [     L2_BANKS-1:0] l2_inj_ready;
  logic          [     L2_BANKS-1:0] l2_inj_valid;
  logic          [     L2_BANKS-1:0] l2_inj_taken;
  logic          [L2_PIVOT_CW_W-1:0] l2_inj_mask;
  logic                              l2_inj_offer;
  logic          [    L3_HALVES-1:0] l3_inj_ready;
  logic          [    L3_HALVES-1:0] l3_inj_valid;
  logic          [    L3_HALVES-1:0] l3_inj_taken;
  logic          [ L3_SLOT_CW_W-1:0] l3_inj_mask;
  logic                              l3_inj_offer;
  logic                              vrf_inj_ready;
  logic                              vrf_inj_valid;
  logic                              vrf_inj_taken;
  logic          [ VRF_DEF_CW_W-1:0] vrf_inj_mask;
  logic                              vrf_inj_offer;

  logic          [     L2_BANKS-1:0] l2_mnt_stall;
  logic          [    L3_HALVES-1:0] l3_mnt_stall;
  logic                              vrf_mnt_stall;

  logic          [    SrcCountW-1:0] ecc_src_fix_count[EccSrcN];
  logic          [    SrcCountW-1:0] ecc_src_err_count[EccSrcN];
  kc_ecc_event_t                     ecc_src_event    [EccSrcN];

  // error injection
  // each table offers the arm to its first ready bank, and the table id selects one table at most
  assign l2_inj_offer = host_tmem_err_inj.arm && (host_tmem_err_inj.table_id == TBL_L2) && !inj_hold;
  assign l3_inj_offer = host_tmem_err_inj.arm && (host_tmem_err_inj.table_id == TBL_L3) && !inj_hold;
  assign vrf_inj_offer = host_tmem_err_inj.arm && (host_tmem_err_inj.table_id == TBL_VRF)
      && !inj_hold;

  assign l2_inj_valid = l2_inj_offer ? (l2_inj_ready & (~l2_inj_ready + 1'b1)) : '0;
  assign l3_inj_valid = l3_inj_offer ? (l3_inj_ready & (~l3_inj_ready + 1'b1)) : '0;
  assign vrf_inj_valid = vrf_inj_offer && vrf_inj_ready;

  assign l2_inj_mask = L2_PIVOT_CW_W'(inj_flips(
      host_tmem_err_inj.slot,
      host_tmem_err_inj.double_bit,
      host_tmem_err_inj.bit_a,
      host_tmem_err_inj.bit_b,
      L2_PIVOT_CW_W,
      L2_PIVOTS
  ));
  assign l3_inj_mask = L3_SLOT_CW_W'(inj_flips(
      host_tmem_err_inj.slot,
      host_tmem_err_inj.double_bit,
      host_tmem_err_inj.bit_a,
      host_tmem_err_inj.bit_b,
      L3_SLOT_CW_W,
      L3_SLOTS
  ));
  assign vrf_inj_mask = VRF_DEF_CW_W'(inj_flips(
      host_tmem_err_inj.slot,
      host_tmem_err_inj.double_bit,
      host_tmem_err_inj.bit_a,
      host_tmem_err_inj.bit_b,
      VRF_DEF_CW_W,
      VRF_FAMILIES
  ));

  assign inj_taken = (|l2_inj_taken) || (|l3_inj_taken) || vrf_inj_taken;

  // l2 banks
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_bank
    // corrected slots are counted here through the bank's own counts
    /* verilator lint_off UNUSEDSIGNAL */
    logic          [     L2_PIVOTS-1:0] lkp_slot_fix;
    /* verilator lint_on UNUSEDSIGNAL */
    logic          [      L2CountW-1:0] lkp_ecc_fix_count;
    logic          [      L2CountW-1:0] lkp_ecc_err_count;
    logic          [L2_PIVOT_IDX_W-1:0] lkp_ecc_slot;
    logic          [      L2_ROW_W-1:0] lkp_ecc_row;
    logic          [      L2CountW-1:0] mnt_ecc_fix_count;
    logic          [      L2CountW-1:0] mnt_ecc_err_count;
    logic          [L2_PIVOT_IDX_W-1:0] mnt_ecc_slot;
    logic          [      L2_ROW_W-1:0] mnt_ecc_row;
    kc_ecc_event_t                      lkp_event;
    kc_ecc_event_t                      mnt_event;

    kc_tmem_bank #(
        .SLOT_W    (L2_PIVOT_W),
        .SLOTS     (L2_PIVOTS),
        .ROWS      (L2_ROWS),
        .SUB_BANKS (SUB_BANKS),
        .INIT_ROW_W(INIT_ROW_W)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_busy        (init_busy),
        .init_row         (init_row),
        .lkp_valid        (lpm_tmem_l2_lkp_valid[b]),
        .lkp_row          (lpm_tmem_l2_lkp_row[b]),
        .lkp_slots        (tmem_lpm_l2_lkp_row_s12[b]),
        .lkp_slot_err     (tmem_lpm_l2_lkp_err_s12[b]),
        .lkp_slot_fix     (lkp_slot_fix),
        .mnt_req          (upd_tmem_l2_mnt_req[b]),
        .mnt_write        (upd_tmem_l2_mnt_write[b]),
        .mnt_row          (upd_tmem_l2_mnt_row[b]),
        .mnt_wmask        (upd_tmem_l2_mnt_wmask[b]),
        .mnt_wdata        (upd_tmem_l2_mnt_wdata[b]),
        .mnt_gnt          (tmem_upd_l2_mnt_gnt[b]),
        .mnt_rvalid       (tmem_upd_l2_mnt_rvalid[b]),
        .mnt_rdata        (tmem_upd_l2_mnt_rdata[b]),
        .mnt_rerr         (tmem_upd_l2_mnt_rerr[b]),
        .mnt_rfix         (tmem_upd_l2_mnt_rfix[b]),
        .mnt_rraw         (tmem_upd_l2_mnt_rraw[b]),
        .mnt_wdone        (tmem_upd_l2_mnt_wdone[b]),
        .mnt_stall        (l2_mnt_stall[b]),
        .inj_valid        (l2_inj_valid[b]),
        .inj_slot         (host_tmem_err_inj.slot),
        .inj_mask         (l2_inj_mask),
        .inj_ready        (l2_inj_ready[b]),
        .inj_taken        (l2_inj_taken[b]),
        .lkp_ecc_fix_count(lkp_ecc_fix_count),
        .lkp_ecc_err_count(lkp_ecc_err_count),
        .lkp_ecc_slot     (lkp_ecc_slot),
        .lkp_ecc_row      (lkp_ecc_row),
        .mnt_ecc_fix_count(mnt_ecc_fix_count),
        .mnt_ecc_err_count(mnt_ecc_err_count),
        .mnt_ecc_slot     (mnt_ecc_slot),
        .mnt_ecc_row      (mnt_ecc_row)
    );

    always_comb begin
      lkp_event = '0;
      lkp_event.valid = (lkp_ecc_fix_count != '0) || (lkp_ecc_err_count != '0);
      lkp_event.uncorrectable = (lkp_ecc_err_count != '0);
      lkp_event.table_id = TBL_L2;
      lkp_event.bank[L2_BANK_IDX_W-1:0] = L2_BANK_IDX_W'(b);
      lkp_event.row[L2_ROW_W-1:0] = lkp_ecc_row;
      lkp_event.slot = lkp_ecc_slot;
    end

    always_comb begin
      mnt_event = '0;
      mnt_event.valid = (mnt_ecc_fix_count != '0) || (mnt_ecc_err_count != '0);
      mnt_event.uncorrectable = (mnt_ecc_err_count != '0);
      mnt_event.table_id = TBL_L2;
      mnt_event.bank[L2_BANK_IDX_W-1:0] = L2_BANK_IDX_W'(b);
      mnt_event.row[L2_ROW_W-1:0] = mnt_ecc_row;
      mnt_event.slot = mnt_ecc_slot;
    end

    assign ecc_src_fix_count[2*b] = lkp_ecc_fix_count;
    assign ecc_src_err_count[2*b] = lkp_ecc_err_count;
    assign ecc_src_event[2*b] = lkp_event;
    assign ecc_src_fix_count[2*b+1] = mnt_ecc_fix_count;
    assign ecc_src_err_count[2*b+1] = mnt_ecc_err_count;
    assign ecc_src_event[2*b+1] = mnt_event;
  end

  // l3 halves
  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3_half
    /* verilator lint_off UNUSEDSIGNAL */
    logic          [     L3_SLOTS-1:0] lkp_slot_fix;
    /* verilator lint_on UNUSEDSIGNAL */
    logic          [     L3CountW-1:0] lkp_ecc_fix_count;
    logic          [     L3CountW-1:0] lkp_ecc_err_count;
    logic          [L3_SLOT_IDX_W-1:0] lkp_ecc_slot;
    logic          [     L3_ROW_W-1:0] lkp_ecc_row;
    logic          [     L3CountW-1:0] mnt_ecc_fix_count;
    logic          [     L3CountW-1:0] mnt_ecc_err_count;
    logic          [L3_SLOT_IDX_W-1:0] mnt_ecc_slot;
    logic          [     L3_ROW_W-1:0] mnt_ecc_row;
    kc_ecc_event_t                     lkp_event;
    kc_ecc_event_t                     mnt_event;

    kc_tmem_bank #(
        .SLOT_W    (L3_SLOT_W),
        .SLOTS     (L3_SLOTS),
        .ROWS      (L3_ROWS),
        .SUB_BANKS (SUB_BANKS),
        .INIT_ROW_W(INIT_ROW_W)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_busy        (init_busy),
        .init_row         (init_row),
        .lkp_valid        (lpm_tmem_l3_lkp_valid[h]),
        .lkp_row          (lpm_tmem_l3_lkp_row[h]),
        .lkp_slots        (tmem_lpm_l3_lkp_row_s17[h]),
        .lkp_slot_err     (tmem_lpm_l3_lkp_err_s17[h]),
        .lkp_slot_fix     (lkp_slot_fix),
        .mnt_req          (upd_tmem_l3_mnt_req[h]),
        .mnt_write        (upd_tmem_l3_mnt_write[h]),
        .mnt_row          (upd_tmem_l3_mnt_row[h]),
        .mnt_wmask        (upd_tmem_l3_mnt_wmask[h]),
        .mnt_wdata        (upd_tmem_l3_mnt_wdata[h]),
        .mnt_gnt          (tmem_upd_l3_mnt_gnt[h]),
        .mnt_rvalid       (tmem_upd_l3_mnt_rvalid[h]),
        .mnt_rdata        (tmem_upd_l3_mnt_rdata[h]),
        .mnt_rerr         (tmem_upd_l3_mnt_rerr[h]),
        .mnt_rfix         (tmem_upd_l3_mnt_rfix[h]),
        .mnt_rraw         (tmem_upd_l3_mnt_rraw[h]),
        .mnt_wdone        (tmem_upd_l3_mnt_wdone[h]),
        .mnt_stall        (l3_mnt_stall[h]),
        .inj_valid        (l3_inj_valid[h]),
        .inj_slot         (host_tmem_err_inj.slot),
        .inj_mask         (l3_inj_mask),
        .inj_ready        (l3_inj_ready[h]),
        .inj_taken        (l3_inj_taken[h]),
        .lkp_ecc_fix_count(lkp_ecc_fix_count),
        .lkp_ecc_err_count(lkp_ecc_err_count),
        .lkp_ecc_slot     (lkp_ecc_slot),
        .lkp_ecc_row      (lkp_ecc_row),
        .mnt_ecc_fix_count(mnt_ecc_fix_count),
        .mnt_ecc_err_count(mnt_ecc_err_count),
        .mnt_ecc_slot     (mnt_ecc_slot),
        .mnt_ecc_row      (mnt_ecc_row)
    );

    always_comb begin
      lkp_event = '0;
      lkp_event.valid = (lkp_ecc_fix_count != '0) || (lkp_ecc_err_count != '0);
      lkp_event.uncorrectable = (lkp_ecc_err_count != '0);
      lkp_event.table_id = TBL_L3;
      lkp_event.bank = 5'(h);
      lkp_event.row = lkp_ecc_row;
      lkp_event.slot = lkp_ecc_slot;
    end

    always_comb begin
      mnt_event = '0;
      mnt_event.valid = (mnt_ecc_fix_count != '0) || (mnt_ecc_err_count != '0);
      mnt_event.uncorrectable = (mnt_ecc_err_count != '0);
      mnt_event.table_id = TBL_L3;
      mnt_event.bank = 5'(h);
      mnt_event.row = mnt_ecc_row;
      mnt_event.slot = mnt_ecc_slot;
    end

    assign ecc_src_fix_count[L3SrcBase+2*h] = lkp_ecc_fix_count;
    assign ecc_src_err_count[L3SrcBase+2*h] = lkp_ecc_err_count;
    assign ecc_src_event[L3SrcBase+2*h] = lkp_event;
    assign ecc_src_fix_count[L3SrcBase+2*h+1] = mnt_ecc_fix_count;
    assign ecc_src_err_count[L3SrcBase+2*h+1] = mnt_ecc_err_count;
    assign ecc_src_event[L3SrcBase+2*h+1] = mnt_event;
  end

  // vrf default bank
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [VRF_FAMILIES-1:0] vrf_lkp_slot_fix;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [   VrfCountW-1:0] vrf_lkp_ecc_fix_count;
  logic          [   VrfCountW-1:0] vrf_lkp_ecc_err_count;
  logic          [ VrfSlotIdxW-1:0] vrf_lkp_ecc_slot;
  logic          [       VRF_W-1:0] vrf_lkp_ecc_row;
  logic          [   VrfCountW-1:0] vrf_mnt_ecc_fix_count;
  logic          [   VrfCountW-1:0] vrf_mnt_ecc_err_count;
  logic          [ VrfSlotIdxW-1:0] vrf_mnt_ecc_slot;
  logic          [       VRF_W-1:0] vrf_mnt_ecc_row;
  kc_ecc_event_t                    vrf_lkp_event;
  kc_ecc_event_t                    vrf_mnt_event;

  kc_tmem_bank #(
      .SLOT_W    (VRF_DEF_W),
      .SLOTS     (VRF_FAMILIES),
      .ROWS      (VRF_N),
      .SUB_BANKS (SUB_BANKS),
      .INIT_ROW_W(INIT_ROW_W)
  ) u_vrf_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy),
      .init_row         (init_row),
      .lkp_valid        (lpm_tmem_vrf_lkp_valid),
      .lkp_row          (lpm_tmem_vrf_lkp_row),
      .lkp_slots        (tmem_lpm_vrf_lkp_row_s17),
      .lkp_slot_err     (tmem_lpm_vrf_lkp_err_s17),
      .lkp_slot_fix     (vrf_lkp_slot_fix),
      .mnt_req          (upd_tmem_vrf_mnt_req),
      .mnt_write        (upd_tmem_vrf_mnt_write),
      .mnt_row          (upd_tmem_vrf_mnt_row),
      .mnt_wmask        (upd_tmem_vrf_mnt_wmask),
      .mnt_wdata        (upd_tmem_vrf_mnt_wdata),
      .mnt_gnt          (tmem_upd_vrf_mnt_gnt),
      .mnt_rvalid       (tmem_upd_vrf_mnt_rvalid),
      .mnt_rdata        (tmem_upd_vrf_mnt_rdata),
      .mnt_rerr         (tmem_upd_vrf_mnt_rerr),
      .mnt_rfix         (tmem_upd_vrf_mnt_rfix),
      .mnt_rraw         (tmem_upd_vrf_mnt_rraw),
      .mnt_wdone        (tmem_upd_vrf_mnt_wdone),
      .mnt_stall        (vrf_mnt_stall),
      .inj_valid        (vrf_inj_valid),
      .inj_slot         (host_tmem_err_inj.slot[VrfSlotIdxW-1:0]),
      .inj_mask         (vrf_inj_mask),
      .inj_ready        (vrf_inj_ready),
      .inj_taken        (vrf_inj_taken),
      .lkp_ecc_fix_count(vrf_lkp_ecc_fix_count),
      .lkp_ecc_err_count(vrf_lkp_ecc_err_count),
      .lkp_ecc_slot     (vrf_lkp_ecc_slot),
      .lkp_ecc_row      (vrf_lkp_ecc_row),
      .mnt_ecc_fix_count(vrf_mnt_ecc_fix_count),
      .mnt_ecc_err_count(vrf_mnt_ecc_err_count),
      .mnt_ecc_slot     (vrf_mnt_ecc_slot),
      .mnt_ecc_row      (vrf_mnt_ecc_row)
  );

  always_comb begin
    vrf_lkp_event = '0;
    vrf_lkp_event.valid = (vrf_lkp_ecc_fix_count != '0) || (vrf_lkp_ecc_err_count != '0);
    vrf_lkp_event.uncorrectable = (vrf_lkp_ecc_err_count != '0);
    vrf_lkp_event.table_id = TBL_VRF;
    vrf_lkp_event.row[VRF_W-1:0] = vrf_lkp_ecc_row;
    vrf_lkp_event.slot[VrfSlotIdxW-1:0] = vrf_lkp_ecc_slot;
  end

  always_comb begin
    vrf_mnt_event = '0;
    vrf_mnt_event.valid = (vrf_mnt_ecc_fix_count != '0) || (vrf_mnt_ecc_err_count != '0);
    vrf_mnt_event.uncorrectable = (vrf_mnt_ecc_err_count != '0);
    vrf_mnt_event.table_id = TBL_VRF;
    vrf_mnt_event.row[VRF_W-1:0] = vrf_mnt_ecc_row;
    vrf_mnt_event.slot[VrfSlotIdxW-1:0] = vrf_mnt_ecc_slot;
  end

  assign ecc_src_fix_count[VrfSrcBase] = SrcCountW'(vrf_lkp_ecc_fix_count);
  assign ecc_src_err_count[VrfSrcBase] = SrcCountW'(vrf_lkp_ecc_err_count);
  assign ecc_src_event[VrfSrcBase] = vrf_lkp_event;
  assign ecc_src_fix_count[VrfSrcBase+1] = SrcCountW'(vrf_mnt_ecc_fix_count);
  assign ecc_src_err_count[VrfSrcBase+1] = SrcCountW'(vrf_mnt_ecc_err_count);
  assign ecc_src_event[VrfSrcBase+1] = vrf_mnt_event;

  // summary register, merged by the table memory one cycle after the em banks
  kc_tmem_ecc_rpt #(
      .BANK_SRC_N (EccSrcN),
      .WRAP_SRC_N (0),
      .SRC_COUNT_W(SrcCountW),
      .COUNT_W    (EccCountW)
  ) u_ecc_rpt (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_fix_count(ecc_src_fix_count),
      .src_err_count(ecc_src_err_count),
      .src_event    (ecc_src_event),
      .wrap_fix_any (1'b0),
      .wrap_err_any (1'b0),
      .rpt_fix_count(ecc_fix_count),
      .rpt_err_count(ecc_err_count),
      .rpt_fix_any  (ecc_fix_any),
      .rpt_err_any  (ecc_err_any),
      .rpt_event    (ecc_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_stall <= 1'b0;
    end else begin
      mnt_stall <= (|l2_mnt_stall) || (|l3_mnt_stall) || vrf_mnt_stall;
    end
  end

endmodule
