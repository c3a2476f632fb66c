module kc_host_regs
  import kc_pkg::*;
#(
    localparam int AclHitWords = (ACL_BANKS * ACL_ROWS * ACL_SLOTS + ACL_OVF_N) / AXIL_DATA_W,
    localparam int AclWordW = $clog2(AclHitWords)
) (
    input logic clk,
    input logic rst_n,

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

    input logic                tmem_host_init_done,
    input logic                upd_host_busy,
    input logic                upd_host_txn_open,
    input logic                upd_host_rehash_active,
    input logic                upd_host_rehash_paused,
    input logic                upd_host_rehash_way,
    input logic [EM_ROW_W-1:0] upd_host_rehash_cursor,
    input logic                cmd_host_empty,
    input logic                rcpt_host_full,
    input logic [ EPOCH_W-1:0] upd_host_epoch,
    input logic [        15:0] upd_host_em_count,

    input  logic [SEED_W-1:0] upd_host_seed_a,
    input  logic [SEED_W-1:0] upd_host_seed_b,
    output logic [       1:0] host_upd_seed_we,
    output logic [SEED_W-1:0] host_upd_seed_wdata,
    output logic [       6:0] host_upd_cuckoo_bound,

    input  kc_ecc_event_t tmem_host_ecc_event,
    input  logic          tmem_host_ecc_corr_any,
    input  logic          tmem_host_ecc_uncorr_any,
    input  logic          hitmem_host_hit_drop,
    output kc_err_inj_t   host_tmem_err_inj,
    input  logic          tmem_host_inj_taken,

    input kc_evt_t all_host_evt,

    output logic                              host_scan_enable,
    output logic [                       1:0] host_scan_limit,
    output logic [                      31:0] host_scan_interval,
    output logic                              host_scan_peek_valid,
    output logic                              host_scan_peek_stash,
    output logic [EM_BANK_IDX_W+EM_ROW_W-1:0] host_scan_peek_addr,
    input  logic                              scan_host_peek_done,
    input  logic [            EM_SLOTS*3-1:0] scan_host_peek_data,
    input  logic [  EM_BANK_IDX_W+EM_ROW_W:0] scan_host_cursor,
    input  logic [                      15:0] scan_host_passes,
    input  logic [              L3_ROW_W-1:0] lpm_host_split,

    output logic                   host_aclhit_rd_valid,
    output logic                   host_aclhit_rd_clear,
    output logic [   AclWordW-1:0] host_aclhit_rd_word,
    input  logic                   aclhit_host_rd_done,
    input  logic [AXIL_DATA_W-1:0] aclhit_host_rd_data,

    output logic                              host_keybld_prof_we,
    output logic          [PROFILE_IDX_W-1:0] host_keybld_prof_addr,
    output kc_profile_t                       host_keybld_prof_wdata,
    output kc_range_cfg_t                     host_keybld_range_cfg [RANGE_N],

    output logic irq
);

  localparam int CuckooW = $clog2(CUCKOO_BOUND_MAX + 1);
  localparam int WinIdxW = $clog2(WIN_WORDS);
  localparam int RangeIdxW = $clog2(RANGE_N);
  localparam int WinOpW = 2;
  localparam int CntN = 22;
  localparam int CntIdxW = $clog2(CntN);
  localparam int IrqN = 5;
  localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W;
  localparam int HitRowW = EM_SLOTS * 3;
  localparam int ScanPosW = HitAddrW + 1;
  localparam int AgingLimitW = 2;
  localparam logic [AgingLimitW-1:0] AgingLimitReset = 2'd3;
  localparam logic [31:0] AgingIntervalReset = 32'h0001_0000;

  // addresses
  localparam logic [AXIL_ADDR_W-1:0] AddrId = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] AddrVersion = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] AddrStatus = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] AddrEpoch = 16'h000c;
  localparam logic [AXIL_ADDR_W-1:0] AddrIrqStatus = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] AddrIrqMask = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] AddrEmCount = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] AddrRehashStatus = 16'h001c;
  localparam logic [AXIL_ADDR_W-1:0] AddrSeedA = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] AddrSeedB = 16'h0024;
  localparam logic [AXIL_ADDR_W-1:0] AddrCuckooBound = 16'h0028;
  localparam logic [AXIL_ADDR_W-1:0] AddrErrLogInfo = 16'h0030;
  localparam logic [AXIL_ADDR_W-1:0] AddrErrLogRow = 16'h0034;
  localparam logic [AXIL_ADDR_W-1:0] AddrErrLogClear = 16'h0038;
  localparam logic [AXIL_ADDR_W-1:0] AddrErrInjCtrl = 16'h0040;
  localparam logic [AXIL_ADDR_W-1:0] AddrErrInjBits = 16'h0044;
  localparam logic [AXIL_ADDR_W-1:0] AddrWinCtrl = 16'h0050;
  localparam logic [AXIL_ADDR_W-1:0] AddrAgingCtrl = 16'h0058;
  localparam logic [AXIL_ADDR_W-1:0] AddrAgingInterval = 16'h005c;
  localparam logic [AXIL_ADDR_W-1:0] AddrAgingStatus = 16'h0060;
  localparam logic [AXIL_ADDR_W-1:0] AddrHitWinAddr = 16'h0064;
  localparam logic [AXIL_ADDR_W-1:0] AddrHitWinData = 16'h0068;
  localparam logic [AXIL_ADDR_W-1:0] AddrLpmSplit = 16'h006c;
  localparam logic [AXIL_ADDR_W-1:0] AddrAclHitWinAddr = 16'h0070;
  localparam logic [AXIL_ADDR_W-1:0] AddrAclHitWinData = 16'h0074;
  localparam logic [AXIL_ADDR_W-1:0] AddrWinData = 16'h0080;
  localparam logic [AXIL_ADDR_W-1:0] AddrRange = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] AddrCntSnapshot = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] AddrCnt = 16'h0300;

  // field positions
  localparam int StatusInitDone = 0;
  localparam int StatusBusy = 1;
  localparam int StatusTxnOpen = 2;
  localparam int StatusRehash = 3;
  localparam int StatusCmdEmpty = 4;
  localparam int StatusRcptFull = 5;
  localparam int RehashWay = 16;
  localparam int RehashPaused = 17;
  localparam int IrqEccCorr = 0;
  localparam int IrqEccUncorr = 1;
  localparam int IrqBadCommand = 2;
  localparam int IrqInitDone = 3;
  localparam int IrqHitDrop = 4;
  localparam int RcptBadCommand = 32'(RC_BAD_COMMAND);
  localparam int LogValid = 31;
  localparam int LogUncorr = 30;
  localparam int LogTableLsb = 24;
  localparam int LogBankLsb = 16;
  localparam int LogSlotLsb = 0;
  localparam int InjArm = 0;
  localparam int InjTableLsb = 4;
  localparam int InjSlotLsb = 8;
  localparam int InjDouble = 12;
  localparam int InjBitALsb = 0;
  localparam int InjBitBLsb = 16;
  localparam int WinOpLsb = 30;
  localparam int RangeLowLsb = 0;
  localparam int RangeHighLsb = 16;
  localparam int RangeEnable = 31;
  localparam logic [WinOpW-1:0] WinOpProfile = 2'd1;
  localparam logic [WinOpW-1:0] WinOpRange = 2'd2;
  localparam int AgingEnable = 0;
  localparam int AgingLimitLsb = 4;
  localparam int AgingPassesLsb = 16;
  localparam int HitWinStash = 16;
  localparam int HitWinValid = 31;
  localparam int AclHitWinValid = 30;
  localparam int AclHitWinClear = 31;


  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [5:0] {
    RegNone,
    RegId,
    RegVersion,
    RegStatus,
    RegEpoch,
    RegIrqStatus,
    RegIrqMask,
    RegEmCount,
    RegRehashStatus,
    RegSeedA,
    RegSeedB,
    RegCuckooBound,
    RegErrLogInfo,
    RegErrLogRow,
    RegErrLogClear,
    RegErrInjCtrl,
    RegErrInjBits,
    RegWinCtrl,
    RegWinData,
    RegRangeBounds,
    RegRangeSel,
    RegCntSnapshot,
    RegCntLo,
    RegCntHi,
    RegAgingCtrl,
    RegAgingInterval,
    RegAgingStatus,
    RegHitWinAddr,
    RegHitWinData,
    RegLpmSplit,
    RegAclHitWinAddr,
    RegAclHitWinData
  } kc_host_reg_e;

  typedef struct packed {
    kc_host_reg_e       id;
    logic [WinIdxW-1:0] index;
  } kc_host_sel_t;

  // address decode, shared by both channels
  function automatic kc_host_sel_t host_decode(input logic [AXIL_ADDR_W-1:0] addr);
    kc_host_sel_t sel;
    sel.id    = RegNone;
    sel.index = '0;
    case (addr)
      AddrId:            sel.id = RegId;
      AddrVersion:       sel.id = RegVersion;
      AddrStatus:        sel.id = RegStatus;
      AddrEpoch:         sel.id = RegEpoch;
      AddrIrqStatus:     sel.id = RegIrqStatus;
      AddrIrqMask:       sel.id = RegIrqMask;
      AddrEmCount:       sel.id = RegEmCount;
      AddrRehashStatus:  sel.id = RegRehashStatus;
      AddrSeedA:         sel.id = RegSeedA;
      AddrSeedB:         sel.id = RegSeedB;
      AddrCuckooBound:   sel.id = RegCuckooBound;
      AddrErrLogInfo:    sel.id = RegErrLogInfo;
      AddrErrLogRow:     sel.id = RegErrLogRow;
      AddrErrLogClear:   sel.id = RegErrLogClear;
      AddrErrInjCtrl:    sel.id = RegErrInjCtrl;
      AddrErrInjBits:    sel.id = RegErrInjBits;
      AddrWinCtrl:       sel.id = RegWinCtrl;
      AddrCntSnapshot:   sel.id = RegCntSnapshot;
      AddrAgingCtrl:     sel.id = RegAgingCtrl;
      AddrAgingInterval: sel.id = RegAgingInterval;
      AddrAgingStatus:   sel.id = RegAgingStatus;
      AddrHitWinAddr:    sel.id = RegHitWinAddr;
      AddrHitWinData:    sel.id = RegHitWinData;
      AddrLpmSplit:      sel.id = RegLpmSplit;
      AddrAclHitWinAddr: sel.id = RegAclHitWinAddr;
      AddrAclHitWinData: sel.id = RegAclHitWinData;
      default: begin
        if (addr[1:0] == 2'b00) begin
          if (addr[AXIL_ADDR_W-1:7] == AddrWinData[AXIL_ADDR_W-1:7]) begin
            sel.id    = RegWinData;
            sel.index = addr[2+:WinIdxW];
          end else if (addr[AXIL_ADDR_W-1:7] == AddrRange[AXIL_ADDR_W-1:7]) begin
            sel.id    = addr[2] ? RegRangeSel : RegRangeBounds;
            sel.index = WinIdxW'(addr[3+:RangeIdxW]);
          end else if (addr[AXIL_ADDR_W-1:8] == AddrCnt[AXIL_ADDR_W-1:8]
                       && addr[3+:CntIdxW] < CntIdxW'(CntN)) begin
            sel.id    = addr[2] ? RegCntHi : RegCntLo;
            sel.index = WinIdxW'(addr[3+:CntIdxW]);
          end
        end
      end
    endcase
    return sel;
  endfunction

  logic                                             host_run;

  // write channel
  logic                                             host_aw_held;
  logic          [AXIL_ADDR_W-1:0]                  host_aw_addr;
  logic                                             host_w_held;
  logic          [AXIL_DATA_W-1:0]                  host_w_data;
  logic                                             host_wr_fire;
  kc_host_sel_t                                     host_wr_sel;
  logic                                             host_bvalid;
  logic          [            1:0]                  host_bresp;

  // read channel
  logic                                             host_ar_early;
  logic                                             host_ar_held;
  logic          [AXIL_ADDR_W-1:0]                  host_ar_addr;
  kc_host_sel_t                                     host_rd_sel;
  logic          [AXIL_DATA_W-1:0]                  host_rd_word;
  logic                                             host_rvalid;
  logic          [AXIL_DATA_W-1:0]                  host_rdata;
  logic          [            1:0]                  host_rresp;

  // register writes
  logic                                             host_wr_irq_status;
  logic                                             host_wr_irq_mask;
  logic                                             host_wr_seed_a;
  logic                                             host_wr_seed_b;
  logic                                             host_wr_cuckoo_bound;
  logic                                             host_wr_err_log_clear;
  logic                                             host_wr_err_inj_ctrl;
  logic                                             host_wr_err_inj_bits;
  logic                                             host_wr_win_ctrl;
  logic                                             host_wr_win_data;
  logic                                             host_wr_cnt_snapshot;
  logic                                             host_wr_aging_ctrl;
  logic                                             host_wr_aging_interval;
  logic                                             host_wr_hit_win_addr;
  logic                                             host_wr_acl_hit_win_addr;
  logic                                             host_acl_hit_win_clear;
  logic          [   AclWordW-1:0]                  host_acl_hit_win_word;
  logic                                             host_acl_hit_win_valid;
  logic          [AXIL_DATA_W-1:0]                  host_acl_hit_win_data;

  // registers
  logic          [       IrqN-1:0]                  host_irq_status;
  logic          [       IrqN-1:0]                  host_irq_mask;
  logic          [       IrqN-1:0]                  host_irq_set;
  logic          [       IrqN-1:0]                  host_irq_clear;
  logic                                             host_init_done_seen;
  logic          [    CuckooW-1:0]                  host_cuckoo_bound;
  logic          [    CuckooW-1:0]                  host_cuckoo_wdata;
  kc_ecc_event_t                                    host_err_log;
  logic                                             host_err_log_open;
  kc_err_inj_t                                      host_err_inj;
  logic          [  WIN_WORDS-1:0][AXIL_DATA_W-1:0] host_win_data;
  logic          [     WinOpW-1:0]                  host_win_op;
  logic                                             host_range_we;
  logic          [  RangeIdxW-1:0]                  host_range_idx;
  kc_range_cfg_t                                    host_range_cfg           [RANGE_N];
  logic                                             host_aging_enable;
  logic          [AgingLimitW-1:0]                  host_aging_limit;
  logic          [AgingLimitW-1:0]                  host_aging_limit_wdata;
  logic          [           31:0]                  host_aging_interval;
  logic                                             host_hit_win_stash;
  logic          [   HitAddrW-1:0]                  host_hit_win_addr;
  logic                                             host_hit_win_valid;
  logic          [    HitRowW-1:0]                  host_hit_win_data;

  // counters
  logic          [AXIL_DATA_W-1:0]                  cnt_host_rd_lo;
  logic          [AXIL_DATA_W-1:0]                  cnt_host_rd_hi;

  logic                                             host_unused;

  // prot and strobes are ignored by definition
  assign host_unused = ^{s_axi_awprot, s_axi_arprot, s_axi_wstrb};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_run <= 1'b0;
    end else begin
      host_run <= 1'b1;
    end
  end

  // write address and data, either order
  assign s_axi_awready = host_run & tmem_host_init_done & ~host_aw_held & ~host_bvalid;
  assign s_axi_wready  = host_run & tmem_host_init_done & ~host_w_held & ~host_bvalid;
  assign host_wr_fire  = host_aw_held & host_w_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aw_held <= 1'b0;
      host_aw_addr <= '0;
    end else if (s_axi_awvalid && s_axi_awready) begin
      host_aw_held <= 1'b1;
      host_aw_addr <= s_axi_awaddr;
    end else if (host_wr_fire) begin
      host_aw_held <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_w_held <= 1'b0;
      host_w_data <= '0;
    end else if (s_axi_wvalid && s_axi_wready) begin
      host_w_held <= 1'b1;
      host_w_data <= s_axi_wdata;
    end else if (host_wr_fire) begin
      host_w_held <= 1'b0;
    end
  end

  // write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bvalid <= 1'b0;
      host_bresp  <= RespOkay;
    end else if (host_wr_fire) begin
      host_bvalid <= 1'b1;
      host_bresp  <= (host_wr_sel.id == RegNone) ? RespSlvErr : RespOkay;
    end else if (s_axi_bready) begin
      host_bvalid <= 1'b0;
    end
  end

  assign s_axi_bvalid = host_bvalid;
  assign s_axi_bresp = host_bresp;

  // write decode
  assign host_wr_sel = host_decode(host_aw_addr);
  assign host_wr_irq_status = host_wr_fire && host_wr_sel.id == RegIrqStatus;
  assign host_wr_irq_mask = host_wr_fire && host_wr_sel.id == RegIrqMask;
  assign host_wr_seed_a = host_wr_fire && host_wr_sel.id == RegSeedA;
  assign host_wr_seed_b = host_wr_fire && host_wr_sel.id == RegSeedB;
  assign host_wr_cuckoo_bound = host_wr_fire && host_wr_sel.id == RegCuckooBound;
  assign host_wr_err_log_clear = host_wr_fire && host_wr_sel.id == RegErrLogClear && host_w_data[0];
  assign host_wr_err_inj_ctrl = host_wr_fire && host_wr_sel.id == RegErrInjCtrl;
  assign host_wr_err_inj_bits = host_wr_fire && host_wr_sel.id == RegErrInjBits;
  assign host_wr_win_ctrl = host_wr_fire && host_wr_sel.id == RegWinCtrl;
  assign host_wr_win_data = host_wr_fire && host_wr_sel.id == RegWinData;
  assign host_wr_cnt_snapshot = host_wr_fire && host_wr_sel.id == RegCntSnapshot;
  assign host_wr_aging_ctrl = host_wr_fire && host_wr_sel.id == RegAgingCtrl;
  assign host_wr_aging_interval = host_wr_fire && host_wr_sel.id == RegAgingInterval;
  assign host_wr_hit_win_addr = host_wr_fire && host_wr_sel.id == RegHitWinAddr;
  assign host_wr_acl_hit_win_addr = host_wr_fire && host_wr_sel.id == RegAclHitWinAddr;

  // irq status and mask
  always_comb begin
    host_irq_set                = '0;
    host_irq_set[IrqEccCorr]    = tmem_host_ecc_corr_any;
    host_irq_set[IrqEccUncorr]  = tmem_host_ecc_uncorr_any;
    host_irq_set[IrqBadCommand] = all_host_evt.receipt_code[RcptBadCommand];
    host_irq_set[IrqInitDone]   = tmem_host_init_done & ~host_init_done_seen;
    host_irq_set[IrqHitDrop]    = hitmem_host_hit_drop;
  end

  assign host_irq_clear = host_wr_irq_status ? host_w_data[IrqN-1:0] : '0;

  // a set in the cycle of its own clear survives, so no event is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_irq_status <= '0;
    end else if (|{host_irq_set, host_irq_clear}) begin
      host_irq_status <= (host_irq_status & ~host_irq_clear) | host_irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_init_done_seen <= 1'b0;
    end else if (tmem_host_init_done) begin
      host_init_done_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_irq_mask <= '0;
    end else if (host_wr_irq_mask) begin
      host_irq_mask <= host_w_data[IrqN-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(host_irq_status & host_irq_mask);
    end
  end

  // seeds and cuckoo bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_upd_seed_we <= '0;
    end else begin
      host_upd_seed_we <= {host_wr_seed_b, host_wr_seed_a};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_upd_seed_wdata <= '0;
    end else if (host_wr_seed_a || host_wr_seed_b) begin
      host_upd_seed_wdata <= host_w_data;
    end
  end

  assign host_cuckoo_wdata = (host_w_data > CUCKOO_BOUND_MAX) ?
      CuckooW'(CUCKOO_BOUND_MAX) : host_w_data[CuckooW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cuckoo_bound <= CuckooW'(CUCKOO_BOUND_MAX);
    end else if (host_wr_cuckoo_bound) begin
      host_cuckoo_bound <= host_cuckoo_wdata;
    end
  end

  assign host_upd_cuckoo_bound = host_cuckoo_bound;

  // aging scan settings, a limit of 0 is stored as 1
  assign host_aging_limit_wdata = (host_w_data[AgingLimitLsb+:AgingLimitW] == '0) ?
      AgingLimitW'(1) : host_w_data[AgingLimitLsb+:AgingLimitW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aging_enable <= 1'b0;
      host_aging_limit  <= AgingLimitReset;
    end else if (host_wr_aging_ctrl) begin
      host_aging_enable <= host_w_data[AgingEnable];
      host_aging_limit  <= host_aging_limit_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_aging_interval <= AgingIntervalReset;
    end else if (host_wr_aging_interval) begin
      host_aging_interval <= host_w_data;
    end
  end

  assign host_scan_enable   = host_aging_enable;
  assign host_scan_limit    = host_aging_limit;
  assign host_scan_interval = host_aging_interval;

  // hit-bit window. The valid bit stays clear until the request has reached the scan, so that the answer to an
  // older request that was still in flight is not taken for the new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_hit_win_stash <= 1'b0;
      host_hit_win_addr  <= '0;
    end else if (host_wr_hit_win_addr) begin
      host_hit_win_stash <= host_w_data[HitWinStash];
      host_hit_win_addr  <= host_w_data[HitAddrW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_hit_win_valid <= 1'b0;
      host_hit_win_data  <= '0;
    end else if (host_wr_hit_win_addr || host_scan_peek_valid) begin
      host_hit_win_valid <= 1'b0;
    end else if (scan_host_peek_done) begin
      host_hit_win_valid <= 1'b1;
      host_hit_win_data  <= scan_host_peek_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_scan_peek_valid <= 1'b0;
    end else begin
      host_scan_peek_valid <= host_wr_hit_win_addr;
    end
  end

  assign host_scan_peek_stash = host_hit_win_stash;
  assign host_scan_peek_addr  = host_hit_win_addr;

  // acl hit-bit window; the read takes a fixed two cycles, so no older answer can arrive after a new request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_acl_hit_win_clear <= 1'b0;
      host_acl_hit_win_word  <= '0;
    end else if (host_wr_acl_hit_win_addr) begin
      host_acl_hit_win_clear <= host_w_data[AclHitWinClear];
      host_acl_hit_win_word  <= host_w_data[AclWordW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_acl_hit_win_valid <= 1'b0;
      host_acl_hit_win_data  <= '0;
    end else if (host_wr_acl_hit_win_addr) begin
      host_acl_hit_win_valid <= 1'b0;
    end else if (aclhit_host_rd_done) begin
      host_acl_hit_win_valid <= 1'b1;
      host_acl_hit_win_data  <= aclhit_host_rd_data;
    end
  end

  assign host_aclhit_rd_valid = host_wr_acl_hit_win_addr;
  assign host_aclhit_rd_clear = host_w_data[AclHitWinClear];
  assign host_aclhit_rd_word = host_w_data[AclWordW-1:0];

  // error log, uncorrectable replaces correctable
  assign host_err_log_open = !host_err_log.valid || host_wr_err_log_clear
      || (tmem_host_ecc_event.uncorrectable && !host_err_log.uncorrectable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_err_log <= '0;
    end else if (tmem_host_ecc_event.valid && host_err_log_open) begin
      host_err_log <= tmem_host_ecc_event;
    end else if (host_wr_err_log_clear) begin
      host_err_log <= '0;
    end
  end

  // error injection, a new arm wins over the take of the old one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_err_inj <= '0;
    end else begin
      if (host_wr_err_inj_ctrl) begin
        host_err_inj.arm        <= host_w_data[InjArm];
        host_err_inj.table_id   <= kc_table_e'(host_w_data[InjTableLsb+:4]);
        host_err_inj.slot       <= host_w_data[InjSlotLsb+:4];
        host_err_inj.double_bit <= host_w_data[InjDouble];
      end else if (tmem_host_inj_taken) begin
        host_err_inj.arm <= 1'b0;
      end
      if (host_wr_err_inj_bits) begin
        host_err_inj.bit_a <= host_w_data[InjBitALsb+:10];
        host_err_inj.bit_b <= host_w_data[InjBitBLsb+:10];
      end
    end
  end

  assign host_tmem_err_inj = host_err_inj;

  // window data
  for (genvar w = 0; w < WIN_WORDS; w++) begin : g_win_data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_win_data[w] <= '0;
      end else if (host_wr_win_data && host_wr_sel.index == WinIdxW'(w)) begin
        host_win_data[w] <= host_w_data;
      end
    end
  end

  // profile commit, straight from the window words
  assign host_win_op = host_w_data[WinOpLsb+:WinOpW];
  assign host_keybld_prof_we = host_wr_win_ctrl && host_win_op == WinOpProfile;
  assign host_keybld_prof_addr = host_w_data[PROFILE_IDX_W-1:0];
  assign host_keybld_prof_wdata = kc_profile_t'(host_win_data);

  // range checkers sample their settings three cycles after the vector, so
  // the range commit lands one cycle after the profile commit. This keeps a
  // vector accepted before the write handshake on the old settings.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_range_we  <= 1'b0;
      host_range_idx <= '0;
    end else begin
      host_range_we <= host_wr_win_ctrl && host_win_op == WinOpRange
          && host_w_data[PROFILE_IDX_W-1:RangeIdxW] == '0;
      if (host_wr_win_ctrl) begin
        host_range_idx <= host_w_data[RangeIdxW-1:0];
      end
    end
  end

  for (genvar n = 0; n < RANGE_N; n++) begin : g_range
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_range_cfg[n] <= '0;
      end else if (host_range_we && host_range_idx == RangeIdxW'(n)) begin
        host_range_cfg[n].low     <= host_win_data[0][RangeLowLsb+:RANGE_FIELD_W];
        host_range_cfg[n].high    <= host_win_data[0][RangeHighLsb+:RANGE_FIELD_W];
        host_range_cfg[n].enable  <= host_win_data[1][RangeEnable];
        host_range_cfg[n].pv_byte <= host_win_data[1][PV_BYTE_IDX_W-1:0];
      end
    end
    assign host_keybld_range_cfg[n] = host_range_cfg[n];
  end

  // counters
  kc_host_regs_cnt #(
      .CNT_N(CntN)
  ) u_cnt (
      .clk              (clk),
      .rst_n            (rst_n),
      .all_host_evt     (all_host_evt),
      .host_cnt_snapshot(host_wr_cnt_snapshot),
      .host_cnt_rd_idx  (host_rd_sel.index[CntIdxW-1:0]),
      .cnt_host_rd_lo   (cnt_host_rd_lo),
      .cnt_host_rd_hi   (cnt_host_rd_hi)
  );

  // read address; during the sweep only the identity and status words pass
  assign host_ar_early = s_axi_araddr == AddrId || s_axi_araddr == AddrVersion
      || s_axi_araddr == AddrStatus;
  assign s_axi_arready = host_run & ~host_ar_held & ~host_rvalid
      & (tmem_host_init_done | host_ar_early);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ar_held <= 1'b0;
      host_ar_addr <= '0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      host_ar_held <= 1'b1;
      host_ar_addr <= s_axi_araddr;
    end else begin
      host_ar_held <= 1'b0;
    end
  end

  // read mux
  assign host_rd_sel = host_decode(host_ar_addr);

  always_comb begin
    host_rd_word = '0;
    case (host_rd_sel.id)
      RegId:            host_rd_word = ID_VALUE;
      RegVersion:       host_rd_word = VERSION_VALUE;
      RegStatus: begin
        host_rd_word[StatusInitDone] = tmem_host_init_done;
        host_rd_word[StatusBusy]     = upd_host_busy;
        host_rd_word[StatusTxnOpen]  = upd_host_txn_open;
        host_rd_word[StatusRehash]   = upd_host_rehash_active;
        host_rd_word[StatusCmdEmpty] = cmd_host_empty;
        host_rd_word[StatusRcptFull] = rcpt_host_full;
      end
      RegEpoch:         host_rd_word[EPOCH_W-1:0] = upd_host_epoch;
      RegIrqStatus:     host_rd_word[IrqN-1:0] = host_irq_status;
      RegIrqMask:       host_rd_word[IrqN-1:0] = host_irq_mask;
      RegEmCount:       host_rd_word[15:0] = upd_host_em_count;
      RegRehashStatus: begin
        host_rd_word[EM_ROW_W-1:0] = upd_host_rehash_cursor;
        host_rd_word[RehashWay]    = upd_host_rehash_way;
        host_rd_word[RehashPaused] = upd_host_rehash_paused;
      end
      RegSeedA:         host_rd_word = upd_host_seed_a;
      RegSeedB:         host_rd_word = upd_host_seed_b;
      RegCuckooBound:   host_rd_word[CuckooW-1:0] = host_cuckoo_bound;
      RegErrLogInfo: begin
        host_rd_word[LogValid]       = host_err_log.valid;
        host_rd_word[LogUncorr]      = host_err_log.uncorrectable;
        host_rd_word[LogTableLsb+:4] = host_err_log.table_id;
        host_rd_word[LogBankLsb+:5]  = host_err_log.bank;
        host_rd_word[LogSlotLsb+:4]  = host_err_log.slot;
      end
      RegErrLogRow:     host_rd_word[12:0] = host_err_log.row;
      RegErrInjCtrl: begin
        host_rd_word[InjArm]         = host_err_inj.arm;
        host_rd_word[InjTableLsb+:4] = host_err_inj.table_id;
        host_rd_word[InjSlotLsb+:4]  = host_err_inj.slot;
        host_rd_word[InjDouble]      = host_err_inj.double_bit;
      end
      RegErrInjBits: begin
        host_rd_word[InjBitALsb+:10] = host_err_inj.bit_a;
        host_rd_word[InjBitBLsb+:10] = host_err_inj.bit_b;
      end
      RegWinData:       host_rd_word = host_win_data[host_rd_sel.index];
      RegRangeBounds: begin
        host_rd_word[RangeLowLsb+:RANGE_FIELD_W] =
            host_range_cfg[host_rd_sel.index[RangeIdxW-1:0]].low;
        host_rd_word[RangeHighLsb+:RANGE_FIELD_W] =
            host_range_cfg[host_rd_sel.index[RangeIdxW-1:0]].high;
      end
      RegRangeSel: begin
        host_rd_word[RangeEnable] = host_range_cfg[host_rd_sel.index[RangeIdxW-1:0]].enable;
        host_rd_word[PV_BYTE_IDX_W-1:0] = host_range_cfg[host_rd_sel.index[RangeIdxW-1:0]].pv_byte;
      end
      RegAgingCtrl: begin
        host_rd_word[AgingEnable]                = host_aging_enable;
        host_rd_word[AgingLimitLsb+:AgingLimitW] = host_aging_limit;
      end
      RegAgingInterval: host_rd_word = host_aging_interval;
      RegAgingStatus: begin
        host_rd_word[ScanPosW-1:0]       = scan_host_cursor;
        host_rd_word[AgingPassesLsb+:16] = scan_host_passes;
      end
      RegHitWinAddr: begin
        host_rd_word[HitAddrW-1:0] = host_hit_win_addr;
        host_rd_word[HitWinStash]  = host_hit_win_stash;
      end
      RegHitWinData: begin
        host_rd_word[HitRowW-1:0] = host_hit_win_data;
        host_rd_word[HitWinValid] = host_hit_win_valid;
      end
      RegLpmSplit:      host_rd_word[L3_ROW_W-1:0] = lpm_host_split;
      RegAclHitWinAddr: begin
        host_rd_word[AclWordW-1:0]   = host_acl_hit_win_word;
        host_rd_word[AclHitWinValid] = host_acl_hit_win_valid;
        host_rd_word[AclHitWinClear] = host_acl_hit_win_clear;
      end
      RegAclHitWinData: host_rd_word = host_acl_hit_win_data;
      RegCntLo:         host_rd_word = cnt_host_rd_lo;
      RegCntHi:         host_rd_word = cnt_host_rd_hi;
      default:          host_rd_word = '0;
    endcase
  end

  // read response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rvalid <= 1'b0;
      host_rdata  <= '0;
      host_rresp  <= RespOkay;
    end else if (host_ar_held) begin
      host_rvalid <= 1'b1;
      host_rdata  <= host_rd_word;
      host_rresp  <= (host_rd_sel.id == RegNone) ? RespSlvErr : RespOkay;
    end else if (s_axi_rready) begin
      host_rvalid <= 1'b0;
    end
  end

  assign s_axi_rvalid = host_rvalid;
  assign s_axi_rdata  = host_rdata;
  assign s_axi_rresp  = host_rresp;

endmodule
