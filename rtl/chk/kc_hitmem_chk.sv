module kc_hitmem_chk
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W
) (
    input logic clk,
    input logic rst_n,

    // only the hit flag and its location are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_res_t em_res_s13,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       em_hitmem_wide_s13,

    input logic           upd_hitmem_clr_valid,
    // the request valid stands for the location's own valid bit
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_em_hit_loc_t upd_hitmem_clr_loc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           upd_hitmem_clr_wide,
    input logic           hitmem_host_hit_drop,

    // moves and the decisions of the bit store
    input logic                             upd_hitmem_move_valid,
    input logic                             hitmem_upd_move_ready,
    input logic                             upd_hitmem_move_merge,
    input kc_em_hit_loc_t                   upd_hitmem_move_src,
    input kc_em_hit_loc_t                   upd_hitmem_move_dst,
    input logic                             upd_hitmem_move_wide,
    input logic           [   EM_SLOTS-1:0] upd_hitmem_move_guard,
    input logic                             move_step,
    input logic                             hit_redirect,
    input logic                             hit_guarded,
    input logic                             step_dst_row,
    input logic                             step_dst_stash,
    input logic           [   HitAddrW-1:0] step_addr,
    input logic           [STASH_IDX_W-1:0] step_idx,
    input logic           [            3:0] guard_free,
    input logic           [            3:0] guard_same,

    input logic                scan_hitmem_req,
    input logic                scan_hitmem_stash,
    input logic                scan_hitmem_age,
    input logic [HitAddrW-1:0] scan_hitmem_addr,
    input logic                hitmem_scan_gnt,
    input logic                hitmem_scan_rvalid,
    input logic [ HitRowW-1:0] hitmem_scan_rdata,

    input logic                sram_re,
    input logic                sram_we,
    input logic [HitAddrW-1:0] sram_waddr,
    input logic [ HitRowW-1:0] sram_wdata,
    input logic                hit_mod_valid,
    input logic                hit_mod_write,
    input logic                hit_mod_stash,
    input logic [HitAddrW-1:0] hit_mod_addr,
    input logic                hit_mod_forward,
    input logic [ HitRowW-1:0] hit_mod_base,
    input logic                hit_wr_write,
    input logic [HitAddrW-1:0] hit_wr_addr,
    input logic [ HitRowW-1:0] hit_wr_data
);

  localparam int HitDepth = EM_BANKS * EM_ROWS;
  localparam int PipeDelay = 2;
  localparam int AgeW = HitBitsW - 1;

  // reference aging of one slot
  function automatic logic [HitBitsW-1:0] chk_aged(input logic [HitBitsW-1:0] bits);
    logic [AgeW-1:0] age;
    if (bits[0]) begin
      age = '0;
    end else begin
      age = (bits[HitBitsW-1:1] == '1) ? bits[HitBitsW-1:1] : bits[HitBitsW-1:1] + 1'b1;
    end
    return {age, 1'b0};
  endfunction

  function automatic logic [HitRowW-1:0] chk_aged_row(input logic [HitRowW-1:0] row);
    logic [HitRowW-1:0] aged;
    for (int s = 0; s < EM_SLOTS; s++) begin
      aged[s*HitBitsW+:HitBitsW] = chk_aged(row[s*HitBitsW+:HitBitsW]);
    end
    return aged;
  endfunction

  // reference model of the bits, updated when a request is taken
  typedef struct packed {
    logic                valid;
    logic                age;
    logic [HitAddrW-1:0] addr;
    logic [HitRowW-1:0]  data;
    logic [HitRowW-1:0]  known;
  } chk_expect_t;

  logic                          chk_full;
  logic                          chk_set;
  logic                          chk_clr;
  logic                          chk_op;
  logic                          chk_op_set;
  kc_em_hit_loc_t                chk_op_loc;
  logic                          chk_op_wide;
  logic           [HitAddrW-1:0] chk_op_addr;
  logic           [ HitRowW-1:0] chk_op_mask;
  logic           [ HitRowW-1:0] chk_op_bits;
  logic           [ HitRowW-1:0] chk_model_data        [   HitDepth];
  logic           [ HitRowW-1:0] chk_model_known       [   HitDepth];
  logic           [HitBitsW-1:0] chk_model_stash       [    STASH_N];
  logic           [ STASH_N-1:0] chk_stash_known;
  logic                          chk_hit;
  logic                          chk_unmodeled;
  logic                          chk_scan_age;
  logic           [HitAddrW-1:0] chk_write_addr;
  chk_expect_t                   chk_write_c0;
  chk_expect_t                   chk_write_line        [1:PipeDelay];
  chk_expect_t                   chk_scan_c0;
  chk_expect_t                   chk_scan_line         [1:PipeDelay];

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic                          chk_reset_seen = 1'b0;
  logic                          chk_live = 1'b0;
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
      chk_full <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
      chk_full <= chk_live;
    end
  end

  // request decode; moves and forwarded hits are not modeled, and the bits they write become unknown
  assign chk_hit       = em_res_s13.hit;
  assign chk_clr       = upd_hitmem_clr_valid;
  assign chk_set       = chk_hit && !chk_clr && !move_step && !hit_guarded && !hit_redirect;
  assign chk_unmodeled = move_step || (chk_hit && !chk_clr && !hit_guarded && hit_redirect);
  assign chk_op        = chk_set || chk_clr;
  assign chk_op_set    = !chk_clr;
  always_comb begin
    chk_op_loc       = chk_clr ? upd_hitmem_clr_loc : em_res_s13.loc;
    chk_op_loc.valid = chk_op;
  end
  assign chk_op_wide = chk_clr ? upd_hitmem_clr_wide : em_hitmem_wide_s13;
  assign chk_op_addr = {chk_op_loc.bank, chk_op_loc.row};

  always_comb begin
    chk_op_mask = '0;
    chk_op_bits = '0;
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (s == int'(chk_op_loc.slot) || (chk_op_wide && s == int'({chk_op_loc.slot[1], !chk_op_loc.slot[0]}))) begin
        chk_op_mask[s*HitBitsW+:HitBitsW] = '1;
        chk_op_bits[s*HitBitsW+:HitBitsW] = {2'b00, chk_op_set};
      end
    end
  end

  // a granted scan of a row with aging writes the aged row back
  assign chk_scan_age = hitmem_scan_gnt && scan_hitmem_age;

  always_comb begin
    chk_scan_c0       = '0;
    chk_scan_c0.valid = hitmem_scan_gnt;
    chk_scan_c0.age   = scan_hitmem_age;
    chk_scan_c0.addr  = scan_hitmem_addr;
    if (scan_hitmem_stash) begin
      chk_scan_c0.data = HitRowW'(chk_model_stash[scan_hitmem_addr[STASH_IDX_W-1:0]]);
      chk_scan_c0.known = {
        {(HitRowW - HitBitsW) {1'b0}},
        {HitBitsW{chk_stash_known[scan_hitmem_addr[STASH_IDX_W-1:0]]}}
      };
      if (scan_hitmem_age) begin
        chk_scan_c0.data = HitRowW'(chk_aged(chk_model_stash[scan_hitmem_addr[STASH_IDX_W-1:0]]));
      end
    end else begin
      chk_scan_c0.data  = chk_model_data[scan_hitmem_addr];
      chk_scan_c0.known = chk_model_known[scan_hitmem_addr];
      if (scan_hitmem_age) begin
        chk_scan_c0.data = chk_aged_row(chk_model_data[scan_hitmem_addr]);
      end
    end

    chk_write_c0 = '0;
    if (chk_op_loc.valid) begin
      chk_write_c0.valid = !chk_op_loc.stash;
      chk_write_c0.addr  = chk_op_addr;
      chk_write_c0.data  = (chk_model_data[chk_op_addr] & ~chk_op_mask) | chk_op_bits;
      chk_write_c0.known = chk_model_known[chk_op_addr] | chk_op_mask;
    end else if (chk_unmodeled) begin
      chk_write_c0.valid = step_dst_row;
      chk_write_c0.addr  = step_addr;
      chk_write_c0.data  = chk_model_data[step_addr];
      chk_write_c0.known = '0;
    end else if (chk_scan_age && !scan_hitmem_stash) begin
      chk_write_c0.valid = 1'b1;
      chk_write_c0.age   = 1'b1;
      chk_write_c0.addr  = scan_hitmem_addr;
      chk_write_c0.data  = chk_scan_c0.data;
      chk_write_c0.known = chk_scan_c0.known;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < HitDepth; a++) begin
        chk_model_known[a] <= '0;
      end
      for (int i = 0; i < STASH_N; i++) begin
        chk_model_stash[i] <= '0;
      end
      chk_stash_known <= '1;
    end else if (chk_op) begin
      if (chk_op_loc.stash) begin
        chk_model_stash[chk_op_loc.stash_idx] <= {2'b00, chk_op_set};
        chk_stash_known[chk_op_loc.stash_idx] <= 1'b1;
      end else begin
        chk_model_known[chk_op_addr] <= chk_write_c0.known;
      end
    end else if (chk_unmodeled) begin
      if (step_dst_row) begin
        chk_model_known[step_addr] <= '0;
      end else if (step_dst_stash) begin
        chk_stash_known[step_idx] <= 1'b0;
      end
    end else if (chk_scan_age && scan_hitmem_stash) begin
      chk_model_stash[scan_hitmem_addr[STASH_IDX_W-1:0]] <= chk_scan_c0.data[HitBitsW-1:0];
    end
  end

  assign chk_write_addr = chk_write_c0.addr;

  always_ff @(posedge clk) begin
    if (chk_write_c0.valid) begin
      chk_model_data[chk_write_addr] <= chk_write_c0.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_write_line[1] <= '0;
      chk_scan_line[1]  <= '0;
      chk_write_line[2] <= '0;
      chk_scan_line[2]  <= '0;
    end else begin
      chk_write_line[1] <= chk_write_c0;
      chk_scan_line[1]  <= chk_scan_c0;
      chk_write_line[2] <= chk_write_line[1];
      chk_scan_line[2]  <= chk_scan_line[1];
    end
  end

  // arbitration
  a_drop :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> hitmem_host_hit_drop == $past(
      chk_hit && (chk_clr || move_step || hit_guarded)
  ));

  a_scan_idle_only :
  assert property (@(posedge clk) disable iff (!chk_live)
    hitmem_scan_gnt |-> !chk_hit && !chk_clr && !move_step && scan_hitmem_req);

  a_scan_served_when_idle :
  assert property (@(posedge clk) disable iff (!chk_live)
    scan_hitmem_req && !chk_hit && !chk_clr && !move_step |-> hitmem_scan_gnt);

  a_hit_loc_valid :
  assert property (@(posedge clk) disable iff (!chk_live) chk_hit |-> em_res_s13.loc.valid);

  // move handshake and shapes
  a_move_stable :
  assert property (@(posedge clk) disable iff (!chk_live)
    upd_hitmem_move_valid && !hitmem_upd_move_ready |=> upd_hitmem_move_valid && $stable(
      {upd_hitmem_move_merge, upd_hitmem_move_src, upd_hitmem_move_dst, upd_hitmem_move_wide,
       upd_hitmem_move_guard}
  ));

  a_move_shape :
  assert property (@(posedge clk) disable iff (!chk_live)
    upd_hitmem_move_valid |-> upd_hitmem_move_src.valid && upd_hitmem_move_dst.valid
      && !(upd_hitmem_move_src.stash && upd_hitmem_move_dst.stash)
      && (!upd_hitmem_move_wide || upd_hitmem_move_src.stash || !upd_hitmem_move_src.slot[0])
      && (!upd_hitmem_move_wide || upd_hitmem_move_dst.stash || !upd_hitmem_move_dst.slot[0]));

  a_move_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {upd_hitmem_move_valid, hitmem_upd_move_ready, move_step}
  ));

  // a guard is never lost for want of room
  a_guard_room :
  assert property (@(posedge clk) disable iff (!chk_live)
    upd_hitmem_move_valid && hitmem_upd_move_ready && (upd_hitmem_move_guard != '0) |->
      (guard_free != '0) || (guard_same != '0));

  a_redirect_reserve :
  assert property (@(posedge clk) disable iff (!chk_live)
    hit_redirect |-> em_res_s13.loc.stash
      && em_res_s13.loc.stash_idx >= STASH_IDX_W'(STASH_N - STASH_MOVE_RESERVE));

  a_guard_rows_only :
  assert property (@(posedge clk) disable iff (!chk_live) hit_guarded |-> !em_res_s13.loc.stash);

  a_wide_even :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_op && chk_op_wide && !chk_op_loc.stash |-> !chk_op_loc.slot[0]);

  a_known :
  assert property (@(posedge clk) disable iff (!chk_live) !$isunknown(
      {sram_re, sram_we, hitmem_scan_gnt, hitmem_scan_rvalid, hitmem_host_hit_drop}
  ));

  // forwarding from the write stage
  a_forward_when_same_row :
  assert property (@(posedge clk) disable iff (!chk_live)
    hit_mod_valid && hit_wr_write && hit_wr_addr == hit_mod_addr |-> hit_mod_forward);

  a_forward_data :
  assert property (@(posedge clk) disable iff (!chk_live)
    hit_mod_valid && hit_mod_forward && !hit_mod_stash |-> hit_mod_base == hit_wr_data);

  a_write_only_rows :
  assert property (@(posedge clk) disable iff (!chk_live) hit_wr_write |-> $past(
      hit_mod_valid && hit_mod_write
  ));

  // nothing lost: every write and scan read equals the model on the bits it knows
  a_write_order :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> sram_we == chk_write_line[PipeDelay].valid);

  a_write_data :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && sram_we |->
      sram_waddr == chk_write_line[PipeDelay].addr
      && (sram_wdata & chk_write_line[PipeDelay].known)
         == (chk_write_line[PipeDelay].data & chk_write_line[PipeDelay].known));

  a_scan_order :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full |-> hitmem_scan_rvalid == chk_scan_line[PipeDelay].valid);

  a_scan_age_clears_hits :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && hitmem_scan_rvalid && chk_scan_line[PipeDelay].age |->
      (hitmem_scan_rdata & {EM_SLOTS{3'b001}}) == '0);

  a_scan_known :
  assert property (@(posedge clk) disable iff (!chk_live) scan_hitmem_req |-> !$isunknown(
      {scan_hitmem_stash, scan_hitmem_age, scan_hitmem_addr}
  ));

  a_scan_data :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_full && hitmem_scan_rvalid |->
      (hitmem_scan_rdata & chk_scan_line[PipeDelay].known)
      == (chk_scan_line[PipeDelay].data & chk_scan_line[PipeDelay].known));

endmodule
