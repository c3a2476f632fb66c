module kc_tmem_bank #(
    parameter  int SLOT_W       = kc_pkg::EM_SLOT_W,
    parameter  int SLOTS        = kc_pkg::EM_SLOTS,
    parameter  int ROWS         = kc_pkg::EM_ROWS,
    parameter  int SUB_BANKS    = kc_pkg::SUB_BANKS,
    parameter  int INIT_ROW_W   = $clog2(kc_pkg::INIT_SWEEP_ROWS),
    localparam int CW_W         = SLOT_W + kc_pkg::secded_check_w(SLOT_W),
    localparam int ROW_W        = $clog2(ROWS),
    localparam int SLOT_IDX_W   = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int SLOT_COUNT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_busy,
    input logic [INIT_ROW_W-1:0] init_row,

    input  logic                         lkp_valid,
    input  logic [ROW_W-1:0]             lkp_row,
    output logic [SLOTS-1:0][SLOT_W-1:0] lkp_slots,
    output logic [SLOTS-1:0]             lkp_slot_err,
    output logic [SLOTS-1:0]             lkp_slot_fix,

    input  logic                         mnt_req,
    input  logic                         mnt_write,
    input  logic [ROW_W-1:0]             mnt_row,
    input  logic [SLOTS-1:0]             mnt_wmask,
    input  logic [SLOTS-1:0][SLOT_W-1:0] mnt_wdata,
    output logic                         mnt_gnt,
    output logic                         mnt_rvalid,
    output logic [SLOTS-1:0][SLOT_W-1:0] mnt_rdata,
    output logic [SLOTS-1:0]             mnt_rerr,
    output logic [SLOTS-1:0]             mnt_rfix,
    output logic [SLOTS-1:0][  CW_W-1:0] mnt_rraw,
    output logic                         mnt_wdone,
    output logic                         mnt_stall,

    input  logic                  inj_valid,
    input  logic [SLOT_IDX_W-1:0] inj_slot,
    input  logic [      CW_W-1:0] inj_mask,
    output logic                  inj_ready,
    output logic                  inj_taken,

    output logic [SLOT_COUNT_W-1:0] lkp_ecc_fix_count,
    output logic [SLOT_COUNT_W-1:0] lkp_ecc_err_count,
    output logic [  SLOT_IDX_W-1:0] lkp_ecc_slot,
    output logic [       ROW_W-1:0] lkp_ecc_row,
    output logic [SLOT_COUNT_W-1:0] mnt_ecc_fix_count,
    output logic [SLOT_COUNT_W-1:0] mnt_ecc_err_count,
    output logic [  SLOT_IDX_W-1:0] mnt_ecc_slot,
    output logic [       ROW_W-1:0] mnt_ecc_row
);

  localparam int SubRows = ROWS / SUB_BANKS;
  localparam int SubW = (SUB_BANKS > 1) ? $clog2(SUB_BANKS) : 1;
  localparam int AddrW = $clog2(SubRows);
  localparam logic [INIT_ROW_W:0] InitRowEnd = (INIT_ROW_W + 1)'(SubRows);

  typedef logic [SLOTS-1:0][CW_W-1:0] row_cw_t;
  typedef logic [SLOTS-1:0][SLOT_W-1:0] row_data_t;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_READ,
    WR_WRITE
  } wr_state_e;

  // each helper reads its own part of the row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SubW-1:0] sub_of(input logic [ROW_W-1:0] row);
    return (SUB_BANKS > 1) ? row[SubW-1:0] : '0;
  endfunction

  function automatic logic [AddrW-1:0] addr_of(input logic [ROW_W-1:0] row);
    return row[ROW_W-1-:AddrW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SLOT_COUNT_W-1:0] count_ones(input logic [SLOTS-1:0] flags);
    logic [SLOT_COUNT_W-1:0] total;
    total = '0;
    for (int s = 0; s < SLOTS; s++) begin
      total = total + SLOT_COUNT_W'(flags[s]);
    end
    return total;
  endfunction

  // lowest uncorrectable slot, else lowest corrected slot
  function automatic logic [SLOT_IDX_W-1:0] event_slot(input logic [SLOTS-1:0] err,
                                                       input logic [SLOTS-1:0] fix);
    logic [SLOT_IDX_W-1:0] slot;
    slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (fix[s]) begin
        slot = SLOT_IDX_W'(s);
      end
    end
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (err[s]) begin
        slot = SLOT_IDX_W'(s);
      end
    end
    return slot;
  endfunction

  logic                      lkp_use;
  logic      [     SubW-1:0] lkp_sub;
  logic                      mnt_port_free;
  logic                      mnt_take;
  logic                      wr_port_free;
  logic                      wr_go;
  logic                      wr_fwd;
  logic                      init_write;

  wr_state_e                 wr_state_q;
  wr_state_e                 wr_state_next;
  logic                      wr_idle;
  logic      [    ROW_W-1:0] wr_row_q;
  logic      [    SLOTS-1:0] wr_mask_q;
  row_data_t                 wr_data_q;
  row_cw_t                   wr_cw_q;
  logic                      wr_done_q;

  row_cw_t   [SUB_BANKS-1:0] sub_rdata_d2;

  logic                      lkp_valid_d1;
  logic                      lkp_valid_d2;
  logic                      lkp_valid_d3;
  logic                      lkp_fwd_d1;
  logic                      lkp_fwd_d2;
  logic      [     SubW-1:0] lkp_sub_d1;
  logic      [     SubW-1:0] lkp_sub_d2;
  logic      [    ROW_W-1:0] lkp_row_d1;
  logic      [    ROW_W-1:0] lkp_row_d2;
  logic      [    ROW_W-1:0] lkp_row_d3;
  row_cw_t                   lkp_cw_c3;
  row_data_t                 lkp_data_c3;
  logic      [    SLOTS-1:0] lkp_fix_c3;
  logic      [    SLOTS-1:0] lkp_err_c3;

  logic                      mnt_valid_d1;
  logic                      mnt_valid_d2;
  logic                      mnt_write_d1;
  logic                      mnt_write_d2;
  logic                      mnt_read_d3;
  logic                      mnt_merge_d3;
  logic      [     SubW-1:0] mnt_sub_d1;
  logic      [     SubW-1:0] mnt_sub_d2;
  logic      [    ROW_W-1:0] mnt_row_d1;
  logic      [    ROW_W-1:0] mnt_row_d2;
  logic      [    ROW_W-1:0] mnt_row_d3;
  row_cw_t                   mnt_cw_c3;
  row_data_t                 mnt_data_c3;
  logic      [    SLOTS-1:0] mnt_fix_c3;
  logic      [    SLOTS-1:0] mnt_err_c3;

  row_data_t                 merge_data;
  row_cw_t                   merge_enc;
  row_cw_t                   merge_cw;

  // port arbitration
  // the lookup always wins its sub-bank, a maintenance access joins it only on the same row
  assign lkp_use = lkp_valid && !init_busy;
  assign lkp_sub = sub_of(lkp_row);
  assign mnt_port_free = !lkp_use || (sub_of(mnt_row) != lkp_sub) || (mnt_row == lkp_row);
  assign wr_port_free = !lkp_use || (sub_of(wr_row_q) != lkp_sub) || (wr_row_q == lkp_row);
  assign wr_idle = (wr_state_q == WR_IDLE);

  assign mnt_gnt = !init_busy && wr_idle && mnt_port_free;
  assign mnt_take = mnt_req && mnt_gnt;
  assign wr_go = !init_busy && (wr_state_q == WR_WRITE) && wr_port_free;
  assign wr_fwd = wr_go && lkp_use && (lkp_row == wr_row_q);
  assign mnt_stall = (mnt_req && !init_busy && wr_idle && !mnt_port_free)
      || ((wr_state_q == WR_WRITE) && !wr_port_free);

  assign init_write = init_busy && ({1'b0, init_row} < InitRowEnd);

  // sub-banks
  for (genvar sb = 0; sb < SUB_BANKS; sb++) begin : g_sub
    logic                lkp_here;
    logic                mnt_here;
    logic                wr_here;
    logic                ce;
    logic                we;
    logic    [AddrW-1:0] addr;
    row_cw_t             wdata;
    row_cw_t             rdata;
    logic                read_d1;
    row_cw_t             rdata_d2;

    assign lkp_here = lkp_use && (lkp_sub == SubW'(sb));
    assign mnt_here = mnt_take && (sub_of(mnt_row) == SubW'(sb));
    assign wr_here = wr_go && (sub_of(wr_row_q) == SubW'(sb));
    assign ce = init_write || lkp_here || mnt_here || wr_here;
    assign we = init_write || wr_here;

    always_comb begin
      if (init_busy) begin
        addr = init_row[AddrW-1:0];
      end else if (wr_here) begin
        addr = addr_of(wr_row_q);
      end else if (lkp_here) begin
        addr = addr_of(lkp_row);
      end else begin
        addr = addr_of(mnt_row);
      end
    end

    // the init sweep writes the all-zero codeword, which decodes as clean zero data
    assign wdata = init_busy ? '0 : wr_cw_q;

    kc_sram_sp #(
        .WIDTH(SLOTS * CW_W),
        .DEPTH(SubRows)
    ) u_sram (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // macro output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_d1 <= 1'b0;
      end else begin
        read_d1 <= ce && !we;
      end
    end

    always_ff @(posedge clk) begin
      if (read_d1) begin
        rdata_d2 <= rdata;
      end
    end

    assign sub_rdata_d2[sb] = rdata_d2;
  end

  // lookup pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_valid_d1 <= 1'b0;
      lkp_valid_d2 <= 1'b0;
      lkp_valid_d3 <= 1'b0;
    end else begin
      lkp_valid_d1 <= lkp_use;
      lkp_valid_d2 <= lkp_valid_d1;
      lkp_valid_d3 <= lkp_valid_d2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_fwd_d1 <= 1'b0;
      lkp_sub_d1 <= '0;
    end else if (lkp_use) begin
      lkp_fwd_d1 <= wr_fwd;
      lkp_sub_d1 <= lkp_sub;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_fwd_d2 <= 1'b0;
      lkp_sub_d2 <= '0;
    end else if (lkp_valid_d1) begin
      lkp_fwd_d2 <= lkp_fwd_d1;
      lkp_sub_d2 <= lkp_sub_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (lkp_use) begin
      lkp_row_d1 <= lkp_row;
    end
    if (lkp_valid_d1) begin
      lkp_row_d2 <= lkp_row_d1;
    end
  end

  // a forwarded row comes from the write register, which holds until the next merge
  assign lkp_cw_c3 = lkp_fwd_d2 ? wr_cw_q : sub_rdata_d2[lkp_sub_d2];

  for (genvar s = 0; s < SLOTS; s++) begin : g_lkp_dec
    kc_secded_dec #(
        .DATA_W(SLOT_W)
    ) u_dec (
        .codeword     (lkp_cw_c3[s]),
        .data         (lkp_data_c3[s]),
        .corrected    (lkp_fix_c3[s]),
        .uncorrectable(lkp_err_c3[s])
    );
  end

  always_ff @(posedge clk) begin
    if (lkp_valid_d2) begin
      lkp_row_d3   <= lkp_row_d2;
      lkp_slots    <= lkp_data_c3;
      lkp_slot_err <= lkp_err_c3;
      lkp_slot_fix <= lkp_fix_c3;
    end
  end

  // maintenance read pipe, also the read phase of a write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_valid_d1 <= 1'b0;
      mnt_valid_d2 <= 1'b0;
      mnt_read_d3  <= 1'b0;
      mnt_merge_d3 <= 1'b0;
    end else begin
      mnt_valid_d1 <= mnt_take;
      mnt_valid_d2 <= mnt_valid_d1;
      mnt_read_d3  <= mnt_valid_d2 && !mnt_write_d2;
      mnt_merge_d3 <= mnt_valid_d2 && mnt_write_d2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_write_d1 <= 1'b0;
      mnt_sub_d1   <= '0;
    end else if (mnt_take) begin
      mnt_write_d1 <= mnt_write;
      mnt_sub_d1   <= sub_of(mnt_row);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_write_d2 <= 1'b0;
      mnt_sub_d2   <= '0;
    end else if (mnt_valid_d1) begin
      mnt_write_d2 <= mnt_write_d1;
      mnt_sub_d2   <= mnt_sub_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (mnt_take) begin
      mnt_row_d1 <= mnt_row;
    end
    if (mnt_valid_d1) begin
      mnt_row_d2 <= mnt_row_d1;
    end
  end

  assign mnt_cw_c3 = sub_rdata_d2[mnt_sub_d2];

  for (genvar s = 0; s < SLOTS; s++) begin : g_mnt_dec
    kc_secded_dec #(
        .DATA_W(SLOT_W)
    ) u_dec (
        .codeword     (mnt_cw_c3[s]),
        .data         (mnt_data_c3[s]),
        .corrected    (mnt_fix_c3[s]),
        .uncorrectable(mnt_err_c3[s])
    );
  end

  always_ff @(posedge clk) begin
    if (mnt_valid_d2) begin
      mnt_row_d3 <= mnt_row_d2;
      mnt_rdata  <= mnt_data_c3;
      mnt_rerr   <= mnt_err_c3;
      mnt_rfix   <= mnt_fix_c3;
      mnt_rraw   <= mnt_cw_c3;
    end
  end

  assign mnt_rvalid = mnt_read_d3;

  // write request
  always_ff @(posedge clk) begin
    if (mnt_take && mnt_write) begin
      wr_row_q  <= mnt_row;
      wr_mask_q <= mnt_wmask;
      wr_data_q <= mnt_wdata;
    end
  end

  // merge and encode
  // an uncorrectable slot that the write does not change goes back as its raw stored codeword
  for (genvar s = 0; s < SLOTS; s++) begin : g_merge
    assign merge_data[s] = wr_mask_q[s] ? wr_data_q[s] : mnt_rdata[s];

    kc_secded_enc #(
        .DATA_W(SLOT_W)
    ) u_enc (
        .data    (merge_data[s]),
        .codeword(merge_enc[s])
    );

    always_comb begin
      merge_cw[s] = (!wr_mask_q[s] && mnt_rerr[s]) ? mnt_rraw[s] : merge_enc[s];
      if (inj_valid && (inj_slot == SLOT_IDX_W'(s))) begin
        merge_cw[s] = merge_cw[s] ^ inj_mask;
      end
    end
  end

  assign inj_ready = mnt_merge_d3;
  assign inj_taken = inj_valid && mnt_merge_d3;

  always_ff @(posedge clk) begin
    if (mnt_merge_d3) begin
      wr_cw_q <= merge_cw;
    end
  end

  // write sequence
  always_comb begin
    wr_state_next = wr_state_q;
    unique case (wr_state_q)
      WR_IDLE: begin
        if (mnt_take && mnt_write) begin
          wr_state_next = WR_READ;
        end
      end
      WR_READ: begin
        if (mnt_merge_d3) begin
          wr_state_next = WR_WRITE;
        end
      end
      WR_WRITE: begin
        if (wr_go) begin
          wr_state_next = WR_IDLE;
        end
      end
      default: wr_state_next = WR_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
    end else if (wr_state_next != wr_state_q) begin
      wr_state_q <= wr_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_q <= 1'b0;
    end else begin
      wr_done_q <= wr_go;
    end
  end

  assign mnt_wdone = wr_done_q;

  // ecc events
  assign lkp_ecc_fix_count = lkp_valid_d3 ? count_ones(lkp_slot_fix) : '0;
  assign lkp_ecc_err_count = lkp_valid_d3 ? count_ones(lkp_slot_err) : '0;
  assign lkp_ecc_slot = event_slot(lkp_slot_err, lkp_slot_fix);
  assign lkp_ecc_row = lkp_row_d3;

  assign mnt_ecc_fix_count = (mnt_read_d3 || mnt_merge_d3) ? count_ones(mnt_rfix) : '0;
  assign mnt_ecc_err_count = (mnt_read_d3 || mnt_merge_d3) ? count_ones(mnt_rerr) : '0;
  assign mnt_ecc_slot = event_slot(mnt_rerr, mnt_rfix);
  assign mnt_ecc_row = mnt_row_d3;

endmodule
