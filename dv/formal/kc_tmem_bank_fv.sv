module kc_tmem_bank_fv #(
    parameter  int SLOT_W     = 4,
    parameter  int SLOTS      = 2,
    parameter  int ROWS       = 4,
    parameter  int SUB_BANKS  = 2,
    parameter  int INIT_ROW_W = 2,
    localparam int CW_W       = SLOT_W + kc_pkg::secded_check_w(SLOT_W),
    localparam int ROW_W      = $clog2(ROWS),
    localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_busy,
    input logic [INIT_ROW_W-1:0] init_row,

    input logic             lkp_valid,
    input logic [ROW_W-1:0] lkp_row,

    input logic                         mnt_req,
    input logic                         mnt_write,
    input logic [ROW_W-1:0]             mnt_row,
    input logic [SLOTS-1:0]             mnt_wmask,
    input logic [SLOTS-1:0][SLOT_W-1:0] mnt_wdata,

    input logic                  inj_valid,
    input logic [SLOT_IDX_W-1:0] inj_slot,
    input logic [      CW_W-1:0] inj_mask
);

  localparam int SlotCountW = $clog2(SLOTS + 1);
  localparam int SubRows = ROWS / SUB_BANKS;
  localparam int SubW = (SUB_BANKS > 1) ? $clog2(SUB_BANKS) : 1;
  localparam int AddrW = $clog2(SubRows);
  localparam int AgeW = 3;
  localparam logic [AgeW-1:0] AgeMerge = AgeW'(3);
  localparam logic [AgeW-1:0] AgeWrite = AgeW'(4);
  localparam logic [AgeW-1:0] AgeDone = AgeW'(5);
  localparam logic [AgeW-1:0] AgeMax = '1;

  // encodings of the bank's write sequence
  localparam logic [1:0] BankIdle = 2'd0;
  localparam logic [1:0] BankWrite = 2'd2;

  typedef enum logic [1:0] {
    SH_UNKNOWN,
    SH_CLEAN,
    SH_POISON
  } shadow_kind_e;

  typedef struct packed {
    shadow_kind_e      kind;
    logic [SLOT_W-1:0] data;
    logic [CW_W-1:0]   raw;
  } shadow_slot_t;

  typedef shadow_slot_t [SLOTS-1:0] shadow_row_t;

  logic        [     SLOTS-1:0][SLOT_W-1:0] lkp_slots;
  logic        [     SLOTS-1:0]             lkp_slot_err;
  logic        [     SLOTS-1:0]             lkp_slot_fix;
  logic                                     mnt_gnt;
  logic                                     mnt_rvalid;
  logic        [     SLOTS-1:0][SLOT_W-1:0] mnt_rdata;
  logic        [     SLOTS-1:0]             mnt_rerr;
  logic        [     SLOTS-1:0]             mnt_rfix;
  logic        [     SLOTS-1:0][  CW_W-1:0] mnt_rraw;
  logic                                     mnt_wdone;
  logic                                     mnt_stall;
  logic                                     inj_ready;
  logic                                     inj_taken;
  logic        [SlotCountW-1:0]             lkp_ecc_fix_count;
  logic        [SlotCountW-1:0]             lkp_ecc_err_count;
  logic        [SLOT_IDX_W-1:0]             lkp_ecc_slot;
  logic        [     ROW_W-1:0]             lkp_ecc_row;
  logic        [SlotCountW-1:0]             mnt_ecc_fix_count;
  logic        [SlotCountW-1:0]             mnt_ecc_err_count;
  logic        [SLOT_IDX_W-1:0]             mnt_ecc_slot;
  logic        [     ROW_W-1:0]             mnt_ecc_row;

  logic                                     fv_first = 1'b1;
  logic                                     fv_live;
  logic                                     fv_init_over;
  logic        [     ROW_W-1:0]             fv_row;

  logic                                     fv_lkp_use;
  logic                                     fv_take_read;
  logic                                     fv_take_write;
  logic                                     fv_init_hit;
  logic                                     fv_land_hit;
  logic                                     fv_mnt_free;
  logic                                     fv_wr_free;

  logic                                     fv_wr_busy;
  logic        [      AgeW-1:0]             fv_wr_age;
  logic                                     fv_wr_merge;
  logic        [     ROW_W-1:0]             fv_wr_row;
  logic        [     SLOTS-1:0]             fv_wr_mask;
  logic        [     SLOTS-1:0][SLOT_W-1:0] fv_wr_data;
  logic        [     SLOTS-1:0]             fv_wr_inj;
  logic        [     SLOTS-1:0][SLOT_W-1:0] fv_obs_data;
  logic        [     SLOTS-1:0]             fv_obs_err;
  logic        [     SLOTS-1:0][  CW_W-1:0] fv_obs_raw;
  logic        [     SLOTS-1:0]             fv_obs_fix;
  logic                                     fv_land_due;

  shadow_row_t                              fv_shadow;
  shadow_row_t                              fv_shadow_next;
  shadow_row_t                              fv_wr_expect;

  logic        [           3:1]             fv_lkp_any;
  logic        [           3:1]             fv_lkp_hit;
  shadow_row_t                              fv_lkp_expect_d2;
  shadow_row_t                              fv_lkp_expect_d3;
  logic        [           3:1]             fv_rd_any;
  logic        [           3:1]             fv_rd_hit;
  shadow_row_t                              fv_rd_expect_d2;
  shadow_row_t                              fv_rd_expect_d3;

  kc_tmem_bank #(
      .SLOT_W    (SLOT_W),
      .SLOTS     (SLOTS),
      .ROWS      (ROWS),
      .SUB_BANKS (SUB_BANKS),
      .INIT_ROW_W(INIT_ROW_W)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_busy        (init_busy),
      .init_row         (init_row),
      .lkp_valid        (lkp_valid),
      .lkp_row          (lkp_row),
      .lkp_slots        (lkp_slots),
      .lkp_slot_err     (lkp_slot_err),
      .lkp_slot_fix     (lkp_slot_fix),
      .mnt_req          (mnt_req),
      .mnt_write        (mnt_write),
      .mnt_row          (mnt_row),
      .mnt_wmask        (mnt_wmask),
      .mnt_wdata        (mnt_wdata),
      .mnt_gnt          (mnt_gnt),
      .mnt_rvalid       (mnt_rvalid),
      .mnt_rdata        (mnt_rdata),
      .mnt_rerr         (mnt_rerr),
      .mnt_rfix         (mnt_rfix),
      .mnt_rraw         (mnt_rraw),
      .mnt_wdone        (mnt_wdone),
      .mnt_stall        (mnt_stall),
      .inj_valid        (inj_valid),
      .inj_slot         (inj_slot),
      .inj_mask         (inj_mask),
      .inj_ready        (inj_ready),
      .inj_taken        (inj_taken),
      .lkp_ecc_fix_count(lkp_ecc_fix_count),
      .lkp_ecc_err_count(lkp_ecc_err_count),
      .lkp_ecc_slot     (lkp_ecc_slot),
      .lkp_ecc_row      (lkp_ecc_row),
      .mnt_ecc_fix_count(mnt_ecc_fix_count),
      .mnt_ecc_err_count(mnt_ecc_err_count),
      .mnt_ecc_slot     (mnt_ecc_slot),
      .mnt_ecc_row      (mnt_ecc_row)
  );

  // rows share a port when their low bits name the same sub-bank
  function automatic logic same_port(input logic [ROW_W-1:0] row_a, input logic [ROW_W-1:0] row_b);
    return (SUB_BANKS == 1) || (row_a[SubW-1:0] == row_b[SubW-1:0]);
  endfunction

  function automatic logic port_free(input logic use_lkp, input logic [ROW_W-1:0] lkp,
                                     input logic [ROW_W-1:0] row);
    return !use_lkp || !same_port(lkp, row) || (lkp == row);
  endfunction

  // slot after a write lands, from the request and the read phase
  // an unknown slot takes what the read phase saw, so a run can start from any stored contents
  function automatic shadow_slot_t landed(input shadow_slot_t current, input logic written,
                                          input logic [SLOT_W-1:0] data, input logic injected,
                                          input logic [SLOT_W-1:0] seen_data, input logic seen_err,
                                          input logic [CW_W-1:0] seen_raw);
    shadow_slot_t next;
    next = current;
    if (injected) begin
      next.kind = SH_UNKNOWN;
    end else if (written) begin
      next.kind = SH_CLEAN;
      next.data = data;
    end else if (current.kind == SH_UNKNOWN) begin
      next.kind = seen_err ? SH_POISON : SH_CLEAN;
      next.data = seen_data;
      next.raw  = seen_raw;
    end
    return next;
  endfunction

  // every clean slot reads back its data with no error flag
  function automatic logic clean_ok(input shadow_row_t expect_row,
                                    input logic [SLOTS-1:0][SLOT_W-1:0] data,
                                    input logic [SLOTS-1:0] err, input logic [SLOTS-1:0] fix);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (expect_row[s].kind == SH_CLEAN) begin
        ok = ok && (data[s] == expect_row[s].data) && !err[s] && !fix[s];
      end
    end
    return ok;
  endfunction

  // every poisoned slot stays uncorrectable with its raw codeword
  function automatic logic poison_ok(input shadow_row_t expect_row, input logic [SLOTS-1:0] err,
                                     input logic check_raw, input logic [SLOTS-1:0][CW_W-1:0] raw);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (expect_row[s].kind == SH_POISON) begin
        ok = ok && err[s] && (!check_raw || raw[s] == expect_row[s].raw);
      end
    end
    return ok;
  endfunction

  // reset in the first cycle, the init sweep only right after it
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !fv_first);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_live      <= 1'b0;
      fv_init_over <= 1'b0;
    end else begin
      fv_live      <= 1'b1;
      fv_init_over <= fv_init_over || !init_busy;
    end
  end

  always_comb begin
    assume (!fv_init_over || !init_busy);
  end

  // watched row, any value and then constant
  always_ff @(posedge clk) begin
    fv_row <= fv_row;
  end

  // accesses
  assign fv_lkp_use = lkp_valid && !init_busy;
  assign fv_take_read = mnt_req && mnt_gnt && !mnt_write;
  assign fv_take_write = mnt_req && mnt_gnt && mnt_write;
  assign fv_mnt_free = port_free(fv_lkp_use, lkp_row, mnt_row);
  assign fv_wr_free = port_free(fv_lkp_use, lkp_row, fv_wr_row);

  // row write in flight, age counted from the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_wr_busy <= 1'b0;
      fv_wr_age  <= '0;
    end else begin
      fv_wr_busy <= fv_take_write || (fv_wr_busy && !mnt_wdone);
      if (fv_take_write) begin
        fv_wr_age <= AgeW'(1);
      end else if (fv_wr_busy && fv_wr_age != AgeMax) begin
        fv_wr_age <= fv_wr_age + AgeW'(1);
      end
    end
  end

  assign fv_wr_merge = fv_wr_busy && (fv_wr_age == AgeMerge);

  always_ff @(posedge clk) begin
    if (fv_take_write) begin
      fv_wr_row  <= mnt_row;
      fv_wr_mask <= mnt_wmask;
      fv_wr_data <= mnt_wdata;
    end
    if (fv_wr_merge) begin
      fv_obs_data <= mnt_rdata;
      fv_obs_err  <= mnt_rerr;
      fv_obs_raw  <= mnt_rraw;
      fv_obs_fix  <= mnt_rfix;
      for (int s = 0; s < SLOTS; s++) begin
        fv_wr_inj[s] <= inj_valid && (inj_slot == SLOT_IDX_W'(s));
      end
    end
  end

  // the write lands in the cycle before mnt_wdone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_land_due <= 1'b0;
    end else begin
      fv_land_due <= fv_wr_busy && !mnt_wdone && (fv_wr_age >= AgeWrite) && fv_wr_free;
    end
  end

  // shadow of the watched row
  assign fv_init_hit = init_busy && ({1'b0, init_row} < (INIT_ROW_W + 1)'(SubRows))
      && (init_row[AddrW-1:0] == fv_row[ROW_W-1-:AddrW]);
  assign fv_land_hit = mnt_wdone && (fv_wr_row == fv_row);

  always_comb begin
    fv_shadow_next = fv_shadow;
    if (fv_init_hit) begin
      for (int s = 0; s < SLOTS; s++) begin
        fv_shadow_next[s].kind = SH_CLEAN;
        fv_shadow_next[s].data = '0;
      end
    end else if (fv_land_hit) begin
      for (int s = 0; s < SLOTS; s++) begin
        fv_shadow_next[s] = landed(
          fv_shadow[s],
          fv_wr_mask[s],
          fv_wr_data[s],
          fv_wr_inj[s],
          fv_obs_data[s],
          fv_obs_err[s],
          fv_obs_raw[s]
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        fv_shadow[s].kind <= SH_UNKNOWN;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        fv_shadow[s].kind <= fv_shadow_next[s].kind;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      fv_shadow[s].data <= fv_shadow_next[s].data;
      fv_shadow[s].raw  <= fv_shadow_next[s].raw;
    end
  end

  // expected rows, taken one cycle after the access so that a write landing with it counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_lkp_any <= '0;
      fv_lkp_hit <= '0;
      fv_rd_any  <= '0;
      fv_rd_hit  <= '0;
    end else begin
      fv_lkp_any <= {fv_lkp_any[2:1], fv_lkp_use};
      fv_lkp_hit <= {fv_lkp_hit[2:1], fv_lkp_use && (lkp_row == fv_row)};
      fv_rd_any  <= {fv_rd_any[2:1], fv_take_read};
      fv_rd_hit  <= {fv_rd_hit[2:1], fv_take_read && (mnt_row == fv_row)};
    end
  end

  always_ff @(posedge clk) begin
    fv_lkp_expect_d2 <= fv_shadow_next;
    fv_lkp_expect_d3 <= fv_lkp_expect_d2;
    fv_rd_expect_d2  <= fv_shadow_next;
    fv_rd_expect_d3  <= fv_rd_expect_d2;
    if (fv_wr_busy && fv_wr_age == AgeW'(1)) begin
      fv_wr_expect <= fv_shadow_next;
    end
  end

  // induction lemmas, the stored row and the write in flight against the shadow
  typedef logic [SLOTS-1:0][CW_W-1:0] row_cw_t;

  row_cw_t                                 fv_mem_word;
  row_cw_t     [SUB_BANKS-1:0]             fv_sub_word;
  logic        [    SLOTS-1:0][SLOT_W-1:0] fv_mem_data;
  logic        [    SLOTS-1:0]             fv_mem_err;
  logic        [    SLOTS-1:0]             fv_mem_fix;
  logic        [    SLOTS-1:0][SLOT_W-1:0] fv_pend_data;
  logic        [    SLOTS-1:0]             fv_pend_err;
  logic        [    SLOTS-1:0]             fv_pend_fix;
  shadow_row_t                             fv_shadow_mem;
  shadow_row_t                             fv_shadow_land;
  logic                                    fv_wr_open;

  for (genvar sb = 0; sb < SUB_BANKS; sb++) begin : g_sub_word
    assign fv_sub_word[sb] = u_bank.g_sub[sb].u_sram.mem[fv_row[ROW_W-1-:AddrW]];
  end

  assign fv_mem_word = fv_sub_word[fv_row[SubW-1:0]];

  for (genvar s = 0; s < SLOTS; s++) begin : g_lemma_dec
    kc_secded_dec #(
        .DATA_W(SLOT_W)
    ) u_mem_dec (
        .codeword     (fv_mem_word[s]),
        .data         (fv_mem_data[s]),
        .corrected    (fv_mem_fix[s]),
        .uncorrectable(fv_mem_err[s])
    );

    kc_secded_dec #(
        .DATA_W(SLOT_W)
    ) u_pend_dec (
        .codeword     (u_bank.wr_cw_q[s]),
        .data         (fv_pend_data[s]),
        .corrected    (fv_pend_fix[s]),
        .uncorrectable(fv_pend_err[s])
    );

    assign fv_shadow_land[s] = landed(
        fv_shadow[s],
        fv_wr_mask[s],
        fv_wr_data[s],
        fv_wr_inj[s],
        fv_obs_data[s],
        fv_obs_err[s],
        fv_obs_raw[s]
    );
  end

  assign fv_shadow_mem = fv_land_hit ? fv_shadow_next : fv_shadow;
  assign fv_wr_open = fv_wr_busy && !mnt_wdone;

  l_mem_clean :
  assert property (@(posedge clk) clean_ok(fv_shadow_mem, fv_mem_data, fv_mem_err, fv_mem_fix));

  l_mem_poison :
  assert property (@(posedge clk) poison_ok(fv_shadow_mem, fv_mem_err, 1'b1, fv_mem_word));

  l_init_quiet :
  assert property (@(posedge clk)
    fv_init_over || (!fv_wr_busy && fv_lkp_any == '0 && fv_rd_any == '0 && !u_bank.mnt_valid_d1
      && !u_bank.mnt_valid_d2 && !u_bank.mnt_merge_d3 && !u_bank.mnt_read_d3));

  l_wr_state :
  assert property (@(posedge clk)
    (u_bank.wr_state_q != BankIdle) == fv_wr_open
      && (u_bank.wr_state_q == BankWrite) == (fv_wr_open && fv_wr_age >= AgeWrite));

  l_wr_request :
  assert property (@(posedge clk)
    !fv_wr_open || (u_bank.wr_row_q == fv_wr_row && u_bank.wr_mask_q == fv_wr_mask
      && u_bank.wr_data_q == fv_wr_data));

  l_wr_pending_clean :
  assert property (@(posedge clk)
    !fv_wr_open || fv_wr_age < AgeWrite || fv_wr_row != fv_row
      || clean_ok(
      fv_shadow_land, fv_pend_data, fv_pend_err, fv_pend_fix
  ));

  l_wr_pending_poison :
  assert property (@(posedge clk)
    !fv_wr_open || fv_wr_age < AgeWrite || fv_wr_row != fv_row
      || poison_ok(
      fv_shadow_land, fv_pend_err, 1'b1, u_bank.wr_cw_q
  ));

  // init sweep owns the port
  a_no_gnt_in_init :
  assert property (@(posedge clk) !fv_live || !init_busy || (!mnt_gnt && !u_bank.wr_go));

  // grant rule: no write in flight, and the lookup leaves the sub-bank or reads the same row
  a_gnt_rule :
  assert property (@(posedge clk)
    !fv_live || mnt_gnt == (!init_busy && (!fv_wr_busy || mnt_wdone) && fv_mnt_free));

  a_wr_port :
  assert property (@(posedge clk) !fv_live || !u_bank.wr_go || !lkp_valid || !same_port(
      u_bank.wr_row_q, lkp_row
  ) || u_bank.wr_row_q == lkp_row);

  // fixed latency on both ports
  a_lkp_latency :
  assert property (@(posedge clk) !fv_live || u_bank.lkp_valid_d3 == fv_lkp_any[3]);

  a_mnt_read_latency :
  assert property (@(posedge clk) !fv_live || mnt_rvalid == fv_rd_any[3]);

  a_merge_age :
  assert property (@(posedge clk) !fv_live || u_bank.mnt_merge_d3 == fv_wr_merge);

  a_inj_ready_merge :
  assert property (@(posedge clk) !fv_live || inj_ready == u_bank.mnt_merge_d3);

  a_inj_taken :
  assert property (@(posedge clk) !fv_live || inj_taken == (inj_valid && inj_ready));

  // write completion: never early, and in the cycle after a free port once merged
  a_wdone_age :
  assert property (@(posedge clk) !fv_live || !mnt_wdone || (fv_wr_busy && fv_wr_age >= AgeDone));

  a_write_progress :
  assert property (@(posedge clk) !fv_live || !fv_land_due || mnt_wdone);

  // row contents seen by each read
  a_lkp_clean :
  assert property (@(posedge clk) !fv_live || !fv_lkp_hit[3] || clean_ok(
      fv_lkp_expect_d3, lkp_slots, lkp_slot_err, lkp_slot_fix
  ));

  a_lkp_poison :
  assert property (@(posedge clk) !fv_live || !fv_lkp_hit[3] || poison_ok(
      fv_lkp_expect_d3, lkp_slot_err, 1'b0, mnt_rraw
  ));

  a_mnt_clean :
  assert property (@(posedge clk) !fv_live || !fv_rd_hit[3] || clean_ok(
      fv_rd_expect_d3, mnt_rdata, mnt_rerr, mnt_rfix
  ));

  a_mnt_poison :
  assert property (@(posedge clk) !fv_live || !fv_rd_hit[3] || poison_ok(
      fv_rd_expect_d3, mnt_rerr, 1'b1, mnt_rraw
  ));

  a_merge_clean :
  assert property (@(posedge clk) !fv_live || !fv_wr_merge || (fv_wr_row != fv_row) || clean_ok(
      fv_wr_expect, mnt_rdata, mnt_rerr, mnt_rfix
  ));

  a_merge_poison :
  assert property (@(posedge clk) !fv_live || !fv_wr_merge || (fv_wr_row != fv_row) || poison_ok(
      fv_wr_expect, mnt_rerr, 1'b1, mnt_rraw
  ));

  // reachability
  c_forward :
  cover property (@(posedge clk)
    fv_live && fv_lkp_hit[1] && fv_land_hit && fv_wr_mask != '0 && fv_shadow[0].kind == SH_CLEAN
      && fv_shadow_next[0].data != fv_shadow[0].data);

  c_share :
  cover property (@(posedge clk) fv_live && fv_take_read && fv_lkp_use && lkp_row == mnt_row);

  c_wait :
  cover property (@(posedge clk) fv_live && mnt_wdone && fv_wr_age == AgeMax);

  c_poison_kept :
  cover property (@(posedge clk)
    fv_live && fv_rd_hit[3] && fv_rd_expect_d3[1].kind == SH_POISON && fv_init_over);

  c_fix_cleaned :
  cover property (@(posedge clk)
    fv_live && fv_land_hit && !fv_wr_mask[0] && !fv_wr_inj[0] && fv_obs_fix[0]
      && fv_shadow[0].kind == SH_UNKNOWN);

endmodule
