module kc_tmem_acl
  import kc_pkg::*;
  import kc_acl_pkg::*;
#(
    localparam int INIT_ROW_W = $clog2(INIT_SWEEP_ROWS)
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_busy,
    input logic [INIT_ROW_W-1:0] init_row,

    input  logic                        acl_tmem_lkp_valid [ACL_BANKS],
    input  logic        [ACL_ROW_W-1:0] acl_tmem_lkp_row   [ACL_BANKS],
    output kc_acl_row_t                 tmem_acl_lkp_row_s9[ACL_BANKS],
    output logic        [ACL_SLOTS-1:0] tmem_acl_lkp_err_s9[ACL_BANKS],
    output logic        [ACL_SLOTS-1:0] tmem_acl_lkp_fix_s9[ACL_BANKS],

    input  logic                           upd_tmem_acl_mnt_req   [ACL_BANKS],
    input  logic                           upd_tmem_acl_mnt_write [ACL_BANKS],
    input  logic           [ACL_ROW_W-1:0] upd_tmem_acl_mnt_row   [ACL_BANKS],
    input  logic           [ACL_SLOTS-1:0] upd_tmem_acl_mnt_wmask [ACL_BANKS],
    input  kc_acl_row_t                    upd_tmem_acl_mnt_wdata [ACL_BANKS],
    output logic                           tmem_upd_acl_mnt_gnt   [ACL_BANKS],
    output logic                           tmem_upd_acl_mnt_rvalid[ACL_BANKS],
    output kc_acl_row_t                    tmem_upd_acl_mnt_rdata [ACL_BANKS],
    output logic           [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr  [ACL_BANKS],
    output logic           [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rfix  [ACL_BANKS],
    output kc_acl_row_cw_t                 tmem_upd_acl_mnt_rraw  [ACL_BANKS],
    output logic                           tmem_upd_acl_mnt_wdone [ACL_BANKS],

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

  localparam int SlotCountW = $clog2(ACL_SLOTS + 1);
  localparam int EccCountW = $bits(ecc_fix_count);
  localparam int EccSrcN = 2 * ACL_BANKS;

  logic          [    ACL_BANKS-1:0] bank_inj_ready;
  logic          [    ACL_BANKS-1:0] bank_inj_valid;
  logic          [    ACL_BANKS-1:0] bank_inj_taken;
  logic          [    ACL_BANKS-1:0] bank_inj_first;
  logic          [ACL_SLOT_CW_W-1:0] inj_mask;
  logic                              inj_offer;
  logic          [    ACL_BANKS-1:0] bank_mnt_stall;

  logic          [   SlotCountW-1:0] src_fix_count  [EccSrcN];
  logic          [   SlotCountW-1:0] src_err_count  [EccSrcN];
  kc_ecc_event_t                     src_event      [EccSrcN];

  // error injection
  assign inj_offer = host_tmem_err_inj.arm && (host_tmem_err_inj.table_id == TBL_ACL) && !inj_hold;
  assign bank_inj_first = bank_inj_ready & (~bank_inj_ready + 1'b1);
  assign bank_inj_valid = inj_offer ? bank_inj_first : '0;

  // a slot or bit outside the codeword flips nothing, and two equal bits cancel
  always_comb begin
    for (int k = 0; k < ACL_SLOT_CW_W; k++) begin
      inj_mask[k] = (int'(host_tmem_err_inj.bit_a) == k)
          ^ (host_tmem_err_inj.double_bit && (int'(host_tmem_err_inj.bit_b) == k));
    end
    if (int'(host_tmem_err_inj.slot) >= ACL_SLOTS) begin
      inj_mask = '0;
    end
  end

  assign inj_taken = |bank_inj_taken;

  // banks
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_bank
    logic          [    SlotCountW-1:0] lkp_ecc_fix_count;
    logic          [    SlotCountW-1:0] lkp_ecc_err_count;
    logic          [ACL_SLOT_IDX_W-1:0] lkp_ecc_slot;
    logic          [     ACL_ROW_W-1:0] lkp_ecc_row;
    logic          [    SlotCountW-1:0] mnt_ecc_fix_count;
    logic          [    SlotCountW-1:0] mnt_ecc_err_count;
    logic          [ACL_SLOT_IDX_W-1:0] mnt_ecc_slot;
    logic          [     ACL_ROW_W-1:0] mnt_ecc_row;
    kc_ecc_event_t                      lkp_event;
    kc_ecc_event_t                      mnt_event;

    kc_tmem_bank #(
        .SLOT_W    (ACL_SLOT_W),
        .SLOTS     (ACL_SLOTS),
        .ROWS      (ACL_ROWS),
        .SUB_BANKS (SUB_BANKS),
        .INIT_ROW_W(INIT_ROW_W)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_busy        (init_busy),
        .init_row         (init_row),
        .lkp_valid        (acl_tmem_lkp_valid[b]),
        .lkp_row          (acl_tmem_lkp_row[b]),
        .lkp_slots        (tmem_acl_lkp_row_s9[b]),
        .lkp_slot_err     (tmem_acl_lkp_err_s9[b]),
        .lkp_slot_fix     (tmem_acl_lkp_fix_s9[b]),
        .mnt_req          (upd_tmem_acl_mnt_req[b]),
        .mnt_write        (upd_tmem_acl_mnt_write[b]),
        .mnt_row          (upd_tmem_acl_mnt_row[b]),
        .mnt_wmask        (upd_tmem_acl_mnt_wmask[b]),
        .mnt_wdata        (upd_tmem_acl_mnt_wdata[b]),
        .mnt_gnt          (tmem_upd_acl_mnt_gnt[b]),
        .mnt_rvalid       (tmem_upd_acl_mnt_rvalid[b]),
        .mnt_rdata        (tmem_upd_acl_mnt_rdata[b]),
        .mnt_rerr         (tmem_upd_acl_mnt_rerr[b]),
        .mnt_rfix         (tmem_upd_acl_mnt_rfix[b]),
        .mnt_rraw         (tmem_upd_acl_mnt_rraw[b]),
        .mnt_wdone        (tmem_upd_acl_mnt_wdone[b]),
        .mnt_stall        (bank_mnt_stall[b]),
        .inj_valid        (bank_inj_valid[b]),
        .inj_slot         (host_tmem_err_inj.slot[ACL_SLOT_IDX_W-1:0]),
        .inj_mask         (inj_mask),
        .inj_ready        (bank_inj_ready[b]),
        .inj_taken        (bank_inj_taken[b]),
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
      lkp_event.table_id = TBL_ACL;
      lkp_event.bank[ACL_BANK_IDX_W-1:0] = ACL_BANK_IDX_W'(b);
      lkp_event.row[ACL_ROW_W-1:0] = lkp_ecc_row;
      lkp_event.slot[ACL_SLOT_IDX_W-1:0] = lkp_ecc_slot;
    end

    always_comb begin
      mnt_event = '0;
      mnt_event.valid = (mnt_ecc_fix_count != '0) || (mnt_ecc_err_count != '0);
      mnt_event.uncorrectable = (mnt_ecc_err_count != '0);
      mnt_event.table_id = TBL_ACL;
      mnt_event.bank[ACL_BANK_IDX_W-1:0] = ACL_BANK_IDX_W'(b);
      mnt_event.row[ACL_ROW_W-1:0] = mnt_ecc_row;
      mnt_event.slot[ACL_SLOT_IDX_W-1:0] = mnt_ecc_slot;
    end

    // event sources 2b (lookup) and 2b+1 (maintenance)
    assign src_fix_count[2*b] = lkp_ecc_fix_count;
    assign src_err_count[2*b] = lkp_ecc_err_count;
    assign src_event[2*b] = lkp_event;
    assign src_fix_count[2*b+1] = mnt_ecc_fix_count;
    assign src_err_count[2*b+1] = mnt_ecc_err_count;
    assign src_event[2*b+1] = mnt_event;
  end

  // ecc report
  kc_tmem_ecc_rpt #(
      .BANK_SRC_N (EccSrcN),
      .WRAP_SRC_N (0),
      .SRC_COUNT_W(SlotCountW),
      .COUNT_W    (EccCountW)
  ) u_ecc_rpt (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_fix_count(src_fix_count),
      .src_err_count(src_err_count),
      .src_event    (src_event),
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
      mnt_stall <= |bank_mnt_stall;
    end
  end

endmodule
