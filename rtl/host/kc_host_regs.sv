module kc_host_regs
  import kc_pkg::*;
(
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
  localparam int CntHalfW = 32;
  localparam int CntIncW = 6;
  localparam int IrqN = 5;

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

  // counter indices
  localparam int CntLookups = 0;
  localparam int CntEmHits = 1;
  localparam int CntStashHits = 2;
  localparam int CntLpmHits = 3;
  localparam int CntAclHits = 4;
  localparam int CntEccCorrected = 5;
  localparam int CntEccUncorrectable = 6;
  localparam int CntCommands = 7;
  localparam int CntReceipts = 8;
  localparam int CntCommits = 17;
  localparam int CntAborts = 18;
  localparam int CntAged = 19;
  localparam int CntMntStalls = 20;
  localparam int CntHitDrops = 21;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef enum logic [4:0] {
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
    RegCntHi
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
      AddrId:           sel.id = RegId;
      AddrVersion:      sel.id = RegVersion;
      AddrStatus:       sel.id = RegStatus;
      AddrEpoch:        sel.id = RegEpoch;
      AddrIrqStatus:    sel.id = RegIrqStatus;
      AddrIrqMask:      sel.id = RegIrqMask;
      AddrEmCount:      sel.id = RegEmCount;
      AddrRehashStatus: sel.id = RegRehashStatus;
      AddrSeedA:        sel.id = RegSeedA;
      AddrSeedB:        sel.id = RegSeedB;
      AddrCuckooBound:  sel.id = RegCuckooBound;
      AddrErrLogInfo:   sel.id = RegErrLogInfo;
      AddrErrLogRow:    sel.id = RegErrLogRow;
      AddrErrLogClear:  sel.id = RegErrLogClear;
      AddrErrInjCtrl:   sel.id = RegErrInjCtrl;
      AddrErrInjBits:   sel.id = RegErrInjBits;
      AddrWinCtrl:      sel.id = RegWinCtrl;
      AddrCntSnapshot:  sel.id = RegCntSnapshot;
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
  kc_range_cfg_t                                    host_range_cfg        [RANGE_N];

  // counters
  kc_evt_t                                          host_evt;
  logic                                             host_cnt_snap;
  logic          [    CntIncW-1:0]                  host_cnt_inc          [   CntN];
  logic          [   CntHalfW-1:0]                  host_cnt_lo           [   CntN];
  logic          [   CntHalfW-1:0]                  host_cnt_hi           [   CntN];
  logic          [       CntN-1:0]                  host_cnt_carry;
  logic          [   CntHalfW-1:0]                  host_snap_lo          [   CntN];
  logic          [   CntHalfW-1:0]                  host_snap_hi          [   CntN];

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

  // counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_evt <= '0;
    end else begin
      host_evt <= all_host_evt;
    end
  end

  always_comb begin
    host_cnt_inc[CntLookups]          = CntIncW'(host_evt.lookup);
    host_cnt_inc[CntEmHits]           = CntIncW'(host_evt.em_hit);
    host_cnt_inc[CntStashHits]        = CntIncW'(host_evt.stash_hit);
    host_cnt_inc[CntLpmHits]          = CntIncW'(host_evt.lpm_hit);
    host_cnt_inc[CntAclHits]          = CntIncW'(host_evt.acl_hit);
    host_cnt_inc[CntEccCorrected]     = host_evt.ecc_corrected;
    host_cnt_inc[CntEccUncorrectable] = host_evt.ecc_uncorrectable;
    host_cnt_inc[CntCommands]         = CntIncW'(host_evt.command);
    for (int c = 0; c < RCODE_N; c++) begin
      host_cnt_inc[CntReceipts+c] = CntIncW'(host_evt.receipt_code[c]);
    end
    host_cnt_inc[CntCommits]   = CntIncW'(host_evt.txn_commit);
    host_cnt_inc[CntAborts]    = CntIncW'(host_evt.txn_abort);
    host_cnt_inc[CntAged]      = CntIncW'(host_evt.aged);
    host_cnt_inc[CntMntStalls] = CntIncW'(host_evt.mnt_stall);
    host_cnt_inc[CntHitDrops]  = CntIncW'(host_evt.hit_drop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cnt_snap <= 1'b0;
    end else begin
      host_cnt_snap <= host_wr_cnt_snapshot;
    end
  end

  // the high half trails the low half by one cycle through the carry flop.
  // the snapshot takes the high half's next value, which matches the low
  // half it copies in the same edge.
  for (genvar k = 0; k < CntN; k++) begin : g_cnt
    logic [  CntHalfW:0] lo_sum;
    logic [CntHalfW-1:0] hi_next;

    assign lo_sum  = {1'b0, host_cnt_lo[k]} + (CntHalfW + 1)'(host_cnt_inc[k]);
    assign hi_next = host_cnt_hi[k] + CntHalfW'(host_cnt_carry[k]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_cnt_lo[k]    <= '0;
        host_cnt_carry[k] <= 1'b0;
      end else begin
        host_cnt_carry[k] <= lo_sum[CntHalfW];
        if (host_cnt_inc[k] != '0) begin
          host_cnt_lo[k] <= lo_sum[CntHalfW-1:0];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_cnt_hi[k] <= '0;
      end else if (host_cnt_carry[k]) begin
        host_cnt_hi[k] <= hi_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        host_snap_lo[k] <= '0;
        host_snap_hi[k] <= '0;
      end else if (host_cnt_snap) begin
        host_snap_lo[k] <= host_cnt_lo[k];
        host_snap_hi[k] <= hi_next;
      end
    end
  end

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
      RegId:          host_rd_word = ID_VALUE;
      RegVersion:     host_rd_word = VERSION_VALUE;
      RegStatus: begin
        host_rd_word[StatusInitDone] = tmem_host_init_done;
        host_rd_word[StatusBusy]     = upd_host_busy;
        host_rd_word[StatusTxnOpen]  = upd_host_txn_open;
        host_rd_word[StatusRehash]   = upd_host_rehash_active;
        host_rd_word[StatusCmdEmpty] = cmd_host_empty;
        host_rd_word[StatusRcptFull] = rcpt_host_full;
      end
      RegEpoch:       host_rd_word[EPOCH_W-1:0] = upd_host_epoch;
      RegIrqStatus:   host_rd_word[IrqN-1:0] = host_irq_status;
      RegIrqMask:     host_rd_word[IrqN-1:0] = host_irq_mask;
      RegEmCount:     host_rd_word[15:0] = upd_host_em_count;
      RegRehashStatus: begin
        host_rd_word[EM_ROW_W-1:0] = upd_host_rehash_cursor;
        host_rd_word[RehashWay]    = upd_host_rehash_way;
        host_rd_word[RehashPaused] = upd_host_rehash_paused;
      end
      RegSeedA:       host_rd_word = upd_host_seed_a;
      RegSeedB:       host_rd_word = upd_host_seed_b;
      RegCuckooBound: host_rd_word[CuckooW-1:0] = host_cuckoo_bound;
      RegErrLogInfo: begin
        host_rd_word[LogValid]       = host_err_log.valid;
        host_rd_word[LogUncorr]      = host_err_log.uncorrectable;
        host_rd_word[LogTableLsb+:4] = host_err_log.table_id;
        host_rd_word[LogBankLsb+:5]  = host_err_log.bank;
        host_rd_word[LogSlotLsb+:4]  = host_err_log.slot;
      end
      RegErrLogRow:   host_rd_word[12:0] = host_err_log.row;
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
      RegWinData:     host_rd_word = host_win_data[host_rd_sel.index];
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
      RegCntLo:       host_rd_word = host_snap_lo[host_rd_sel.index[CntIdxW-1:0]];
      RegCntHi:       host_rd_word = host_snap_hi[host_rd_sel.index[CntIdxW-1:0]];
      default:        host_rd_word = '0;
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
