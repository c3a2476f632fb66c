module kc_tmem_bank_chk #(
    parameter  int SLOT_W     = kc_pkg::EM_SLOT_W,
    parameter  int SLOTS      = kc_pkg::EM_SLOTS,
    parameter  int ROWS       = kc_pkg::EM_ROWS,
    parameter  int SUB_BANKS  = kc_pkg::SUB_BANKS,
    parameter  int INIT_ROW_W = $clog2(kc_pkg::INIT_SWEEP_ROWS),
    parameter  bit SHADOW     = 1'b1,
    localparam int CW_W       = SLOT_W + kc_pkg::secded_check_w(SLOT_W),
    localparam int ROW_W      = $clog2(ROWS),
    localparam int SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_busy,
    input logic [INIT_ROW_W-1:0] init_row,

    input logic                         lkp_valid,
    input logic [ROW_W-1:0]             lkp_row,
    input logic [SLOTS-1:0][SLOT_W-1:0] lkp_slots,
    input logic [SLOTS-1:0]             lkp_slot_err,
    input logic [SLOTS-1:0]             lkp_slot_fix,

    input logic                         mnt_req,
    input logic                         mnt_write,
    input logic [ROW_W-1:0]             mnt_row,
    input logic [SLOTS-1:0]             mnt_wmask,
    input logic [SLOTS-1:0][SLOT_W-1:0] mnt_wdata,
    input logic                         mnt_gnt,
    input logic                         mnt_rvalid,
    input logic [SLOTS-1:0][SLOT_W-1:0] mnt_rdata,
    input logic [SLOTS-1:0]             mnt_rerr,
    input logic [SLOTS-1:0]             mnt_rfix,
    input logic [SLOTS-1:0][  CW_W-1:0] mnt_rraw,
    input logic                         mnt_wdone,
    input logic                         mnt_stall,

    input logic                  inj_valid,
    input logic [SLOT_IDX_W-1:0] inj_slot,
    input logic                  inj_ready,
    input logic                  inj_taken,

    input logic                       lkp_valid_d3,
    input logic                       mnt_merge_d3,
    input logic                       wr_idle,
    input logic                       wr_go,
    input logic                       wr_fwd,
    input logic [ROW_W-1:0]           wr_row_q,
    input logic [SLOTS-1:0][CW_W-1:0] wr_cw_q
);

  localparam int SubW = (SUB_BANKS > 1) ? $clog2(SUB_BANKS) : 1;
  localparam int Latency = 3;
  localparam int SubRows = ROWS / SUB_BANKS;
  localparam int AddrW = $clog2(SubRows);
  localparam int AgeW = 3;
  localparam logic [AgeW-1:0] AgeMerge = AgeW'(3);
  localparam logic [AgeW-1:0] AgeWrite = AgeW'(4);
  localparam logic [AgeW-1:0] AgeDone = AgeW'(5);
  localparam logic [AgeW-1:0] AgeMax = '1;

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

  logic        [      1:0]             chk_age;
  logic                                chk_full;
  logic        [      1:0]             chk_writes;
  logic                                chk_take_write;

  logic                                chk_lkp_use;
  logic                                chk_take_read;
  logic                                chk_init_write;
  logic                                chk_wr_busy;
  logic        [ AgeW-1:0]             chk_wr_age;
  logic                                chk_wr_merge;
  logic        [ROW_W-1:0]             chk_wr_row;
  logic        [SLOTS-1:0]             chk_wr_mask;
  logic        [SLOTS-1:0][SLOT_W-1:0] chk_wr_data;
  logic        [SLOTS-1:0]             chk_wr_inj;
  logic        [SLOTS-1:0][SLOT_W-1:0] chk_obs_data;
  logic        [SLOTS-1:0]             chk_obs_err;
  logic        [SLOTS-1:0][  CW_W-1:0] chk_obs_raw;
  logic                                chk_land_due;
  shadow_row_t                         chk_wr_row_now;
  shadow_row_t                         chk_landed_row;
  shadow_row_t                         chk_wr_expect;

  logic        [ ROWS-1:0]             chk_row_seen;
  shadow_row_t                         chk_shadow        [ROWS];

  logic        [      3:1]             chk_lkp_pipe;
  logic        [ROW_W-1:0]             chk_lkp_row_d1;
  shadow_row_t                         chk_lkp_expect_d2;
  shadow_row_t                         chk_lkp_expect_d3;
  logic        [      3:1]             chk_rd_pipe;
  logic        [ROW_W-1:0]             chk_rd_row_d1;
  shadow_row_t                         chk_rd_expect_d2;
  shadow_row_t                         chk_rd_expect_d3;

  // each helper reads its own part of the rows
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_port(input logic [ROW_W-1:0] row_a, input logic [ROW_W-1:0] row_b);
    return (SUB_BANKS == 1) || (row_a[SubW-1:0] == row_b[SubW-1:0]);
  endfunction

  // rows share a port when their low bits name the same sub-bank
  function automatic logic port_free(input logic use_lkp, input logic [ROW_W-1:0] lkp,
                                     input logic [ROW_W-1:0] row);
    return !use_lkp || !same_port(lkp, row) || (lkp == row);
  endfunction

  function automatic logic init_hits(input logic [ROW_W-1:0] row);
    return chk_init_write && (init_row[AddrW-1:0] == row[ROW_W-1-:AddrW]);
  endfunction

  function automatic logic [ROW_W-1:0] init_row_in(input int sub_bank);
    logic [ROW_W-1:0] row;
    row = '0;
    row[ROW_W-1-:AddrW] = init_row[AddrW-1:0];
    if (SUB_BANKS > 1) begin
      row[SubW-1:0] = SubW'(sub_bank);
    end
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  function automatic shadow_row_t clean_zero_row();
    shadow_row_t row_value;
    row_value = '0;
    for (int s = 0; s < SLOTS; s++) begin
      row_value[s].kind = SH_CLEAN;
    end
    return row_value;
  endfunction

  // shadow row as stored now, and after this cycle's edge
  function automatic shadow_row_t row_now(input logic [ROW_W-1:0] row);
    return chk_row_seen[row] ? chk_shadow[row] : '0;
  endfunction

  function automatic shadow_row_t row_after(input logic [ROW_W-1:0] row);
    if (init_hits(row)) begin
      return clean_zero_row();
    end else if (mnt_wdone && chk_wr_row == row) begin
      return chk_landed_row;
    end
    return row_now(row);
  endfunction

  // cycles since reset, so that $past reaches only out-of-reset inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 2'd1;
    end
  end

  assign chk_full = (chk_age == 2'(Latency));

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  logic chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  // row writes in flight
  assign chk_take_write = mnt_req && mnt_gnt && mnt_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_writes <= '0;
    end else if (chk_take_write != mnt_wdone) begin
      chk_writes <= chk_take_write ? chk_writes + 2'd1 : chk_writes - 2'd1;
    end
  end

  // control outputs known
  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {mnt_gnt, mnt_rvalid, mnt_wdone, mnt_stall, inj_ready, lkp_valid_d3}
  ));

  // init sweep owns the port
  a_no_lkp_in_init :
  assert property (@(posedge clk) disable iff (!chk_live) init_busy |-> !lkp_valid);

  a_no_gnt_in_init :
  assert property (@(posedge clk) disable iff (!chk_live) init_busy |-> !mnt_gnt && !wr_go);

  // fixed read latency on both ports
  a_lkp_latency :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> lkp_valid_d3 == $past(
      lkp_valid && !init_busy, Latency
  ));

  a_mnt_read_latency :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> mnt_rvalid == $past(
      mnt_req && mnt_gnt && !mnt_write, Latency
  ));

  a_mnt_merge_latency :
  assert property (@(posedge clk) disable iff (!chk_live) chk_full |-> mnt_merge_d3 == $past(
      chk_take_write, Latency
  ));

  // request held until granted
  a_req_held :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_req && !mnt_gnt |=> mnt_req);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_req && !mnt_gnt |=> $stable(
      mnt_write
  ) && $stable(
      mnt_row
  ) && $stable(
      mnt_wmask
  ) && $stable(
      mnt_wdata
  ));

  // one row write in flight, no grant until it is done
  a_one_write :
  assert property (@(posedge clk) disable iff (!chk_live) chk_writes <= 2'd1);

  a_write_hold :
  assert property (@(posedge clk) disable iff (!chk_live)
    (chk_writes != '0) && !mnt_wdone |-> !mnt_gnt && !wr_idle);

  a_wdone_open :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_wdone |-> chk_writes == 2'd1);

  a_wdone_pulse :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_wdone |=> !mnt_wdone);

  a_wdone_after_go :
  assert property (@(posedge clk) disable iff (!chk_live) wr_go |=> mnt_wdone);

  // a maintenance access meets a lookup on its sub-bank only on the same row
  a_mnt_port :
  assert property (@(posedge clk) disable iff (!chk_live)
    mnt_req && mnt_gnt && lkp_valid |-> !same_port(
      mnt_row, lkp_row
  ) || (mnt_row == lkp_row));

  a_wr_port :
  assert property (@(posedge clk) disable iff (!chk_live) wr_go && lkp_valid |-> !same_port(
      wr_row_q, lkp_row
  ) || (wr_row_q == lkp_row));

  a_fwd_row :
  assert property (@(posedge clk) disable iff (!chk_live)
    wr_fwd |-> wr_go && lkp_valid && (wr_row_q == lkp_row));

  // forwarded data is decoded two cycles after the write
  a_fwd_data_stable :
  assert property (@(posedge clk) disable iff (!chk_live) wr_fwd |=> $stable(
      wr_cw_q
  ) ##1 $stable(
      wr_cw_q
  ));

  // injection only into a merge
  a_inj_taken :
  assert property (@(posedge clk) disable iff (!chk_live) inj_taken == (inj_valid && inj_ready));

  a_inj_ready_merge :
  assert property (@(posedge clk) disable iff (!chk_live) inj_ready == mnt_merge_d3);

  // row write in flight, age counted from the grant
  assign chk_lkp_use = lkp_valid && !init_busy;
  assign chk_take_read = mnt_req && mnt_gnt && !mnt_write;
  assign chk_init_write = init_busy && ({1'b0, init_row} < (INIT_ROW_W + 1)'(SubRows));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_busy <= 1'b0;
      chk_wr_age  <= '0;
    end else begin
      chk_wr_busy <= chk_take_write || (chk_wr_busy && !mnt_wdone);
      if (chk_take_write) begin
        chk_wr_age <= AgeW'(1);
      end else if (chk_wr_busy && chk_wr_age != AgeMax) begin
        chk_wr_age <= chk_wr_age + AgeW'(1);
      end
    end
  end

  assign chk_wr_merge = chk_wr_busy && (chk_wr_age == AgeMerge);

  always_ff @(posedge clk) begin
    if (chk_take_write) begin
      chk_wr_row  <= mnt_row;
      chk_wr_mask <= mnt_wmask;
      chk_wr_data <= mnt_wdata;
    end
    if (chk_wr_merge) begin
      chk_obs_data <= mnt_rdata;
      chk_obs_err  <= mnt_rerr;
      chk_obs_raw  <= mnt_rraw;
      for (int s = 0; s < SLOTS; s++) begin
        chk_wr_inj[s] <= inj_valid && (inj_slot == SLOT_IDX_W'(s));
      end
    end
  end

  // the write lands in the cycle before mnt_wdone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_land_due <= 1'b0;
    end else begin
      chk_land_due <= chk_wr_busy && !mnt_wdone && (chk_wr_age >= AgeWrite) &&
          port_free(chk_lkp_use, lkp_row, chk_wr_row);
    end
  end

  // shadow rows: unknown from reset, clean zero after the sweep, then as landed
  assign chk_wr_row_now = row_now(chk_wr_row);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      chk_landed_row[s] = SHADOW ? landed(
        chk_wr_row_now[s],
        chk_wr_mask[s],
        chk_wr_data[s],
        chk_wr_inj[s],
        chk_obs_data[s],
        chk_obs_err[s],
        chk_obs_raw[s]
      ) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_row_seen <= '0;
    end else if (chk_init_write) begin
      for (int sb = 0; sb < SUB_BANKS; sb++) begin
        chk_row_seen[init_row_in(sb)] <= 1'b1;
      end
    end else if (mnt_wdone) begin
      chk_row_seen[chk_wr_row] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (chk_init_write) begin
      for (int sb = 0; sb < SUB_BANKS; sb++) begin
        chk_shadow[init_row_in(sb)] <= clean_zero_row();
      end
    end else if (SHADOW && mnt_wdone) begin
      chk_shadow[chk_wr_row] <= chk_landed_row;
    end
  end

  // expected rows, taken one cycle after the access so that a write landing with it counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lkp_pipe <= '0;
      chk_rd_pipe  <= '0;
    end else begin
      chk_lkp_pipe <= {chk_lkp_pipe[2:1], chk_lkp_use};
      chk_rd_pipe  <= {chk_rd_pipe[2:1], chk_take_read};
    end
  end

  always_ff @(posedge clk) begin
    if (chk_lkp_use) begin
      chk_lkp_row_d1 <= lkp_row;
    end
    if (chk_take_read) begin
      chk_rd_row_d1 <= mnt_row;
    end
    if (SHADOW && chk_lkp_pipe[1]) begin
      chk_lkp_expect_d2 <= row_after(chk_lkp_row_d1);
    end
    if (SHADOW && chk_lkp_pipe[2]) begin
      chk_lkp_expect_d3 <= chk_lkp_expect_d2;
    end
    if (SHADOW && chk_rd_pipe[1]) begin
      chk_rd_expect_d2 <= row_after(chk_rd_row_d1);
    end
    if (SHADOW && chk_rd_pipe[2]) begin
      chk_rd_expect_d3 <= chk_rd_expect_d2;
    end
    if (SHADOW && chk_wr_busy && chk_wr_age == AgeW'(1)) begin
      chk_wr_expect <= row_after(chk_wr_row);
    end
  end

  // grant rule: no write in flight, and the lookup leaves the sub-bank or reads the same row
  a_gnt_rule :
  assert property (@(posedge clk) disable iff (!chk_live)
    mnt_gnt == (!init_busy && (!chk_wr_busy || mnt_wdone) && port_free(
      chk_lkp_use, lkp_row, mnt_row
  )));

  // write completion: never early, and in the cycle after a free port once merged
  a_wdone_age :
  assert property (@(posedge clk) disable iff (!chk_live)
    mnt_wdone |-> chk_wr_busy && chk_wr_age >= AgeDone);

  a_write_progress :
  assert property (@(posedge clk) disable iff (!chk_live) chk_land_due |-> mnt_wdone);

  a_merge_age :
  assert property (@(posedge clk) disable iff (!chk_live) mnt_merge_d3 == chk_wr_merge);

  // row contents seen by each read, against the shadow rows where the bind keeps them
  a_lkp_clean :
  assert property (@(posedge clk) disable iff (!chk_live || !SHADOW) chk_lkp_pipe[3] |-> clean_ok(
      chk_lkp_expect_d3, lkp_slots, lkp_slot_err, lkp_slot_fix
  ));

  a_lkp_poison :
  assert property (@(posedge clk) disable iff (!chk_live || !SHADOW) chk_lkp_pipe[3] |-> poison_ok(
      chk_lkp_expect_d3, lkp_slot_err, 1'b0, mnt_rraw
  ));

  a_mnt_clean :
  assert property (@(posedge clk) disable iff (!chk_live || !SHADOW) chk_rd_pipe[3] |-> clean_ok(
      chk_rd_expect_d3, mnt_rdata, mnt_rerr, mnt_rfix
  ));

  a_mnt_poison :
  assert property (@(posedge clk) disable iff (!chk_live || !SHADOW) chk_rd_pipe[3] |-> poison_ok(
      chk_rd_expect_d3, mnt_rerr, 1'b1, mnt_rraw
  ));

  a_merge_clean :
  assert property (@(posedge clk) disable iff (!chk_live || !SHADOW) chk_wr_merge |-> clean_ok(
      chk_wr_expect, mnt_rdata, mnt_rerr, mnt_rfix
  ));

  a_merge_poison :
  assert property (@(posedge clk) disable iff (!chk_live || !SHADOW) chk_wr_merge |-> poison_ok(
      chk_wr_expect, mnt_rerr, 1'b1, mnt_rraw
  ));

endmodule
