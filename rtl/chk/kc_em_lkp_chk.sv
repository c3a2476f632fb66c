module kc_em_lkp_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the valid bits are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_key_t keybld_em_key_s4,
    input kc_lkp_meta_t keybld_em_meta_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic keybld_em_init_s4,

    input logic                em_tmem_lkp_valid    [EM_BANKS],
    input logic [EM_ROW_W-1:0] em_tmem_lkp_row      [EM_BANKS],
    input logic                em_stash_lkp_valid_s8,
    input logic                stash_em_lkp_hit_s10,

    input kc_em_res_t em_res_s13,
    input logic       em_hitmem_wide_s13
);

  localparam int ReqDelay = 3;
  localparam int StashDelay = 4;
  localparam int StashHitDelay = 6;
  localparam int ResDelay = 9;
  localparam int ReadToRes = ResDelay - ReqDelay;
  localparam int AgeW = 4;

  logic [    AgeW-1:0]               chk_age;
  logic                              chk_full;
  logic                              chk_lookup_s4;
  logic                              chk_init_zero_s4;
  logic [EM_BANKS-1:0]               chk_req_vec;
  logic [EM_BANKS-1:0][EM_ROW_W-1:0] chk_req_row;
  logic [EM_BANKS-1:0]               chk_req_vec_line [1:ReadToRes];
  logic [EM_BANKS-1:0][EM_ROW_W-1:0] chk_req_row_line [1:ReadToRes];
  logic                              chk_bucket_hit;

  // cycles since reset, so that $past reaches only out-of-reset values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= '0;
    end else if (!chk_full) begin
      chk_age <= chk_age + 1'b1;
    end
  end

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

  // disable from a flop so that rst_n stays a pure asynchronous reset for lint
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
    end
  end

  assign chk_full = (chk_age == AgeW'(ResDelay));

  assign chk_lookup_s4 = keybld_em_key_s4.valid && keybld_em_meta_s4.valid && keybld_em_init_s4;
  assign chk_init_zero_s4 = keybld_em_key_s4.valid && keybld_em_meta_s4.valid && !keybld_em_init_s4;
  assign chk_bucket_hit = em_res_s13.hit && !em_res_s13.stash;

  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      chk_req_vec[b] = em_tmem_lkp_valid[b];
      chk_req_row[b] = em_tmem_lkp_row[b];
    end
  end

  // request of the lookup that reaches the result stage now
  always_ff @(posedge clk) begin
    chk_req_vec_line[1] <= chk_req_vec;
    chk_req_row_line[1] <= chk_req_row;
    for (int d = 2; d <= ReadToRes; d++) begin
      chk_req_vec_line[d] <= chk_req_vec_line[d-1];
      chk_req_row_line[d] <= chk_req_row_line[d-1];
    end
  end

  // control outputs known
  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {
        chk_req_vec,
        em_stash_lkp_valid_s8,
        em_res_s13.hit,
        em_res_s13.err,
        em_res_s13.stash,
        em_res_s13.loc.valid,
        em_hitmem_wide_s13
      }
  ));

  // fixed latency of the request, the stash compare and the result
  a_req_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> ((chk_req_vec != '0) == $past(
      chk_lookup_s4, ReqDelay
  )));

  a_no_req_during_init :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_init_zero_s4 |-> ##ReqDelay (chk_req_vec == '0));

  a_stash_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> (em_stash_lkp_valid_s8 == $past(
      chk_lookup_s4, StashDelay
  )));

  a_stash_hit_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && stash_em_lkp_hit_s10 |-> $past(
      chk_lookup_s4, StashHitDelay
  ));

  a_res_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && (em_res_s13.hit || em_res_s13.err) |-> $past(
      chk_lookup_s4, ResDelay
  ));

  a_init_zero_miss :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_init_zero_s4 |-> ##ResDelay (!em_res_s13.hit && !em_res_s13.err));

  // two banks of each way, one bucket per candidate
  a_req_two_per_way :
  assert property (@(posedge clk) disable iff (!chk_live) (chk_req_vec != '0) |-> $countones(
      chk_req_vec[EM_BANKS_PER_WAY-1:0]
  ) == 2 && $countones(
      chk_req_vec[EM_BANKS-1:EM_BANKS_PER_WAY]
  ) == 2);

  // one hit location, in the stash or in a bucket that was read
  a_loc_valid :
  assert property (@(posedge clk) disable iff (!chk_live)
    em_res_s13.loc.valid == em_res_s13.hit && em_res_s13.loc.stash == em_res_s13.stash);

  a_stash_only_hit :
  assert property (@(posedge clk) disable iff (!chk_live) em_res_s13.stash |-> em_res_s13.hit);

  a_miss_clean :
  assert property (@(posedge clk) disable iff (!chk_live)
    !em_res_s13.hit |-> em_res_s13.result == '0 && em_res_s13.loc == '0);

  a_hit_bank_read :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && chk_bucket_hit |->
      chk_req_vec_line[ReadToRes][em_res_s13.loc.bank]
      && chk_req_row_line[ReadToRes][em_res_s13.loc.bank] == em_res_s13.loc.row);

  a_wide_pair_even :
  assert property (@(posedge clk) disable iff (!chk_live)
    em_hitmem_wide_s13 |-> chk_bucket_hit && !em_res_s13.loc.slot[0]);

endmodule
