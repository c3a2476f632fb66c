module kc_hitmem
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W
) (
    input logic clk,
    input logic rst_n,

    // only the hit flag and its location are used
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

    // moves of the update engine
    input  logic                          upd_hitmem_move_valid,
    output logic                          hitmem_upd_move_ready,
    input  logic                          upd_hitmem_move_merge,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_em_hit_loc_t                upd_hitmem_move_src,
    input  kc_em_hit_loc_t                upd_hitmem_move_dst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          upd_hitmem_move_wide,
    input  logic           [EM_SLOTS-1:0] upd_hitmem_move_guard,

    output logic hitmem_host_hit_drop,

    input  logic                scan_hitmem_req,
    input  logic                scan_hitmem_stash,
    input  logic                scan_hitmem_age,
    input  logic [HitAddrW-1:0] scan_hitmem_addr,
    output logic                hitmem_scan_gnt,
    output logic                hitmem_scan_rvalid,
    output logic [ HitRowW-1:0] hitmem_scan_rdata
);

  localparam int HitDepth = EM_BANKS * EM_ROWS;
  // a hit leaves the slot with its hit bit set and its age at zero
  localparam logic [HitBitsW-1:0] HitBitsSet = 3'b001;
  localparam logic [HitBitsW-1:0] HitBitsClear = 3'b000;
  localparam int HitFlag = 0;
  localparam int AgeLsb = 1;
  localparam int AgeW = HitBitsW - 1;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam int ReserveN = STASH_MOVE_RESERVE;
  localparam int ReserveIdxW = $clog2(ReserveN);
  localparam int ReserveBase = STASH_N - STASH_MOVE_RESERVE;
  localparam int GuardN = 4;
  localparam int GuardIdxW = $clog2(GuardN);
  // a lookup reads its rows well inside its latency, so no hit of a row read before a move arrives later
  localparam int GuardCycles = LOOKUP_LATENCY;
  localparam int GuardTimerW = $clog2(GuardCycles + 1);

  typedef enum logic [1:0] {
    SRC_CONST,
    SRC_ROW,
    SRC_CARRY,
    SRC_STASH
  } hit_src_e;

  typedef enum logic [1:0] {
    DST_ROW,
    DST_STASH,
    DST_CARRY
  } hit_dst_e;

  // one step of the bit store: the bits of a source go to a destination
  typedef struct packed {
    logic                     valid;
    logic                     scan;
    logic                     age;
    logic                     merge;
    logic                     wide;
    hit_src_e                 src_sel;
    logic [EM_SLOT_IDX_W-1:0] src_slot;
    logic [STASH_IDX_W-1:0]   src_idx;
    logic [HitBitsW-1:0]      src_const;
    hit_dst_e                 dst_sel;
    logic [EM_SLOT_IDX_W-1:0] dst_slot;
    logic [STASH_IDX_W-1:0]   dst_idx;
    logic [HitAddrW-1:0]      addr;
  } hit_step_t;

  typedef struct packed {
    logic           merge;
    kc_em_hit_loc_t src;
    kc_em_hit_loc_t dst;
    logic           wide;
  } hit_move_t;

  typedef struct packed {
    logic                     valid;
    logic [HitAddrW-1:0]      addr;
    logic [EM_SLOT_IDX_W-1:0] slot;
    logic                     wide;
  } hit_fwd_t;

  typedef struct packed {
    logic                   valid;
    logic [HitAddrW-1:0]    addr;
    logic [EM_SLOTS-1:0]    mask;
    logic [GuardTimerW-1:0] timer;
  } hit_guard_t;

  // one scan step: a hit clears to age 0, otherwise the age counts up to its maximum
  function automatic logic [HitBitsW-1:0] hit_aged(input logic [HitBitsW-1:0] bits);
    logic [AgeW-1:0] age;
    age = bits[AgeLsb+:AgeW];
    if (bits[HitFlag]) begin
      age = '0;
    end else if (age != AgeMax) begin
      age = age + 1'b1;
    end
    return {age, 1'b0};
  endfunction

  // two holders of one entry: a hit in either, and the younger age
  function automatic logic [HitBitsW-1:0] hit_merged(input logic [HitBitsW-1:0] first,
                                                     input logic [HitBitsW-1:0] second);
    logic [AgeW-1:0] age;
    age = (first[AgeLsb+:AgeW] < second[AgeLsb+:AgeW]) ? first[AgeLsb+:AgeW] : second[AgeLsb+:AgeW];
    return {age, first[HitFlag] || second[HitFlag]};
  endfunction

  function automatic logic [EM_SLOTS-1:0] slot_mask(input logic [EM_SLOT_IDX_W-1:0] slot,
                                                    input logic wide);
    logic [EM_SLOTS-1:0] mask;
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (wide) begin
        mask[s] = (slot[EM_SLOT_IDX_W-1:1] == (EM_SLOT_IDX_W - 1)'(s / 2));
      end else begin
        mask[s] = (slot == EM_SLOT_IDX_W'(s));
      end
    end
    return mask;
  endfunction

  // only the row of a location is used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HitAddrW-1:0] loc_addr(input kc_em_hit_loc_t loc);
    return {loc.bank, loc.row};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_reserve(input logic [STASH_IDX_W-1:0] idx);
    return idx >= STASH_IDX_W'(ReserveBase);
  endfunction

  // requests
  logic                                       hit_set_req;
  logic                                       hit_clr_req;
  logic       [ReserveIdxW-1:0]               hit_reserve;
  logic                                       hit_redirect;
  logic       [   EM_SLOTS-1:0]               hit_slots;
  logic                                       hit_guarded;
  logic                                       hit_set_take;
  hit_step_t                                  hit_step_c0;

  // move held for its steps
  logic                                       move_take;
  logic                                       move_valid_q;
  hit_move_t                                  move_q;
  logic                                       move_fetched_q;
  logic                                       move_two_rows;
  logic                                       move_step;
  logic                                       move_fetch;
  logic                                       move_done;

  // reserve forwards and row guards
  hit_fwd_t                                   fwd_q              [ReserveN];
  hit_guard_t                                 guard_q            [  GuardN];
  logic       [     GuardN-1:0]               guard_free;
  logic       [     GuardN-1:0]               guard_same;
  logic                                       guard_insert;
  logic       [   HitAddrW-1:0]               guard_addr;
  logic       [  GuardIdxW-1:0]               guard_pick;

  // stash bits
  logic       [   HitBitsW-1:0]               hit_stash_bits_q   [ STASH_N];

  logic                                       sram_re;
  logic       [   HitAddrW-1:0]               sram_raddr;
  logic       [    HitRowW-1:0]               sram_rdata;
  logic                                       sram_we;
  logic       [   HitAddrW-1:0]               sram_waddr;
  logic       [    HitRowW-1:0]               sram_wdata;

  // the stage valid is kept apart from the step so that the step needs no reset
  /* verilator lint_off UNUSEDSIGNAL */
  hit_step_t                                  hit_mod_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       hit_mod_valid;
  logic                                       hit_mod_write;
  logic                                       hit_mod_stash;
  logic       [   HitAddrW-1:0]               hit_mod_addr;
  logic                                       hit_mod_forward;
  logic       [    HitRowW-1:0]               hit_mod_base;
  logic       [    HitRowW-1:0]               hit_mod_data;
  logic       [            1:0][HitBitsW-1:0] hit_mod_src;
  logic       [   HitBitsW-1:0]               hit_mod_src_one;
  logic       [   HitBitsW-1:0]               hit_mod_stash_bits;
  logic       [   HitBitsW-1:0]               hit_mod_stash_next;
  logic       [   EM_SLOTS-1:0]               hit_mod_mask;
  logic       [            1:0][HitBitsW-1:0] hit_carry_q;

  logic                                       hit_wr_scan;
  logic                                       hit_wr_write;
  logic       [   HitAddrW-1:0]               hit_wr_addr;
  logic       [    HitRowW-1:0]               hit_wr_data;

  // lookup hit, redirected when it names a move copy that has been put back
  assign hit_set_req = em_res_s13.hit && em_res_s13.loc.valid;
  assign hit_clr_req = upd_hitmem_clr_valid;
  assign hit_reserve = em_res_s13.loc.stash_idx[ReserveIdxW-1:0];
  assign hit_redirect = em_res_s13.loc.stash && is_reserve(
      em_res_s13.loc.stash_idx
  ) && fwd_q[hit_reserve].valid;
  assign hit_slots = slot_mask(em_res_s13.loc.slot, em_hitmem_wide_s13);

  always_comb begin
    hit_guarded = 1'b0;
    for (int g = 0; g < GuardN; g++) begin
      if (guard_q[g].valid && (guard_q[g].addr == loc_addr(
              em_res_s13.loc
          )) && ((guard_q[g].mask & hit_slots) != '0)) begin
        hit_guarded = 1'b1;
      end
    end
    hit_guarded = hit_guarded && !em_res_s13.loc.stash;
  end

  // engine clear first, then a move step, then the hit, then the scan
  assign move_two_rows = !move_q.src.stash && !move_q.dst.stash && (loc_addr(
      move_q.src
  ) != loc_addr(
      move_q.dst
  ));
  assign move_step = move_valid_q && !hit_clr_req;
  assign move_fetch = move_step && move_two_rows && !move_fetched_q;
  assign move_done = move_step && !move_fetch;
  assign hit_set_take = hit_set_req && !hit_clr_req && !move_step && !hit_guarded;
  assign hitmem_scan_gnt = scan_hitmem_req && !hit_clr_req && !move_step && !hit_set_req;

  always_comb begin
    hit_step_c0           = '0;
    hit_step_c0.src_const = HitBitsSet;
    if (hit_clr_req) begin
      hit_step_c0.valid     = 1'b1;
      hit_step_c0.wide      = upd_hitmem_clr_wide;
      hit_step_c0.src_sel   = SRC_CONST;
      hit_step_c0.src_const = HitBitsClear;
      hit_step_c0.dst_sel   = upd_hitmem_clr_loc.stash ? DST_STASH : DST_ROW;
      hit_step_c0.dst_slot  = upd_hitmem_clr_loc.slot;
      hit_step_c0.dst_idx   = upd_hitmem_clr_loc.stash_idx;
      hit_step_c0.addr      = loc_addr(upd_hitmem_clr_loc);
    end else if (move_step) begin
      hit_step_c0.valid = 1'b1;
      hit_step_c0.merge = move_q.merge;
      hit_step_c0.wide = move_q.wide;
      hit_step_c0.src_slot = move_q.src.slot;
      hit_step_c0.src_idx = move_q.src.stash_idx;
      hit_step_c0.dst_slot = move_q.dst.slot;
      hit_step_c0.dst_idx = move_q.dst.stash_idx;
      hit_step_c0.addr = loc_addr(move_q.dst);
      if (move_fetch) begin
        hit_step_c0.merge   = 1'b0;
        hit_step_c0.src_sel = SRC_ROW;
        hit_step_c0.dst_sel = DST_CARRY;
        hit_step_c0.addr    = loc_addr(move_q.src);
      end else if (move_two_rows) begin
        hit_step_c0.src_sel = SRC_CARRY;
        hit_step_c0.dst_sel = DST_ROW;
      end else if (move_q.src.stash) begin
        hit_step_c0.src_sel = SRC_STASH;
        hit_step_c0.dst_sel = DST_ROW;
      end else begin
        hit_step_c0.src_sel = SRC_ROW;
        hit_step_c0.dst_sel = move_q.dst.stash ? DST_STASH : DST_ROW;
        hit_step_c0.addr    = loc_addr(move_q.src);
      end
    end else if (hit_set_take) begin
      hit_step_c0.valid    = 1'b1;
      hit_step_c0.wide     = em_hitmem_wide_s13;
      hit_step_c0.src_sel  = SRC_CONST;
      hit_step_c0.dst_sel  = em_res_s13.loc.stash ? DST_STASH : DST_ROW;
      hit_step_c0.dst_slot = em_res_s13.loc.slot;
      hit_step_c0.dst_idx  = em_res_s13.loc.stash_idx;
      hit_step_c0.addr     = loc_addr(em_res_s13.loc);
      if (hit_redirect) begin
        hit_step_c0.wide     = fwd_q[hit_reserve].wide;
        hit_step_c0.dst_sel  = DST_ROW;
        hit_step_c0.dst_slot = fwd_q[hit_reserve].slot;
        hit_step_c0.addr     = fwd_q[hit_reserve].addr;
      end
    end else if (hitmem_scan_gnt) begin
      hit_step_c0.valid   = 1'b1;
      hit_step_c0.scan    = 1'b1;
      hit_step_c0.age     = scan_hitmem_age;
      hit_step_c0.dst_sel = scan_hitmem_stash ? DST_STASH : DST_ROW;
      hit_step_c0.dst_idx = scan_hitmem_addr[STASH_IDX_W-1:0];
      hit_step_c0.addr    = scan_hitmem_addr;
    end
  end

  // move hold
  assign hitmem_upd_move_ready = !move_valid_q;
  assign move_take = upd_hitmem_move_valid && hitmem_upd_move_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_q   <= 1'b0;
      move_fetched_q <= 1'b0;
    end else if (move_take || move_step) begin
      move_valid_q   <= move_take || !move_done;
      move_fetched_q <= move_fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (move_take) begin
      move_q <= '{
          merge: upd_hitmem_move_merge,
          src: upd_hitmem_move_src,
          dst: upd_hitmem_move_dst,
          wide: upd_hitmem_move_wide
      };
    end
  end

  // a move copy that has been put back forwards its late hits to the slot it went to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < ReserveN; r++) begin
        fwd_q[r] <= '0;
      end
    end else if (move_done) begin
      if (move_q.src.stash && is_reserve(move_q.src.stash_idx) && !move_q.dst.stash) begin
        fwd_q[move_q.src.stash_idx[ReserveIdxW-1:0]] <= '{
            valid: 1'b1,
            addr: loc_addr(move_q.dst),
            slot: move_q.dst.slot,
            wide: move_q.wide
        };
      end
      if (move_q.dst.stash && is_reserve(move_q.dst.stash_idx)) begin
        fwd_q[move_q.dst.stash_idx[ReserveIdxW-1:0]].valid <= 1'b0;
      end
    end
  end

  // guards: hits on a slot that a row write has just given to another entry are dropped
  always_comb begin
    guard_pick = '0;
    for (int g = 0; g < GuardN; g++) begin
      guard_free[g] = !guard_q[g].valid;
      guard_same[g] = guard_q[g].valid && (guard_q[g].addr == guard_addr);
    end
    for (int g = GuardN - 1; g >= 0; g--) begin
      if (guard_free[g]) begin
        guard_pick = GuardIdxW'(g);
      end
    end
    for (int g = GuardN - 1; g >= 0; g--) begin
      if (guard_same[g]) begin
        guard_pick = GuardIdxW'(g);
      end
    end
  end

  // the guarded row is the row end of the move
  assign guard_addr = upd_hitmem_move_dst.stash ? loc_addr(
      upd_hitmem_move_src
  ) : loc_addr(
      upd_hitmem_move_dst
  );
  assign guard_insert = move_take && (upd_hitmem_move_guard != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GuardN; g++) begin
        guard_q[g] <= '0;
      end
    end else begin
      for (int g = 0; g < GuardN; g++) begin
        if (guard_insert && (guard_pick == GuardIdxW'(g))) begin
          guard_q[g].valid <= 1'b1;
          guard_q[g].addr  <= guard_addr;
          guard_q[g].mask  <= upd_hitmem_move_guard | (guard_same[g] ? guard_q[g].mask : '0);
          guard_q[g].timer <= GuardTimerW'(GuardCycles);
        end else if (guard_q[g].valid) begin
          guard_q[g].valid <= (guard_q[g].timer != GuardTimerW'(1));
          guard_q[g].timer <= guard_q[g].timer - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hitmem_host_hit_drop <= 1'b0;
    end else begin
      hitmem_host_hit_drop <= hit_set_req && (hit_clr_req || move_step || hit_guarded);
    end
  end

  // row read
  assign sram_re = hit_step_c0.valid && (hit_step_c0.dst_sel != DST_STASH ||
                                          hit_step_c0.src_sel == SRC_ROW);
  assign sram_raddr = hit_step_c0.addr;

  kc_sram_1r1w #(
      .WIDTH(HitRowW),
      .DEPTH(HitDepth)
  ) u_sram (
      .clk  (clk),
      .re   (sram_re),
      .raddr(sram_raddr),
      .rdata(sram_rdata),
      .we   (sram_we),
      .waddr(sram_waddr),
      .wdata(sram_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_mod_valid <= 1'b0;
    end else begin
      hit_mod_valid <= hit_step_c0.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_step_c0.valid) begin
      hit_mod_q <= hit_step_c0;
    end
  end

  assign hit_mod_stash = hit_mod_q.dst_sel == DST_STASH;
  assign hit_mod_addr = hit_mod_q.addr;
  assign hit_mod_write = hit_mod_valid && (hit_mod_q.dst_sel == DST_ROW) &&
      (!hit_mod_q.scan || hit_mod_q.age);

  // the row being written this cycle was read before its write, so its data comes from the write stage. A row
  // written one cycle later is covered by the wrapper's write-first bypass.
  assign hit_mod_forward = hit_wr_write && (hit_wr_addr == hit_mod_addr);
  assign hit_mod_base = hit_mod_forward ? hit_wr_data : sram_rdata;

  // source bits, the even slot of a pair first
  always_comb begin
    int first;
    first = hit_mod_q.wide ? int'({hit_mod_q.src_slot[EM_SLOT_IDX_W-1:1], 1'b0}) :
        int'(hit_mod_q.src_slot);
    unique case (hit_mod_q.src_sel)
      SRC_ROW: begin
        hit_mod_src[0] = hit_mod_base[first*HitBitsW+:HitBitsW];
        hit_mod_src[1] = hit_mod_q.wide ? hit_mod_base[(first+1)*HitBitsW+:HitBitsW] :
            hit_mod_src[0];
      end
      SRC_CARRY: hit_mod_src = hit_carry_q;
      SRC_STASH: begin
        hit_mod_src[0] = hit_stash_bits_q[hit_mod_q.src_idx];
        hit_mod_src[1] = hit_stash_bits_q[hit_mod_q.src_idx];
      end
      default: begin
        hit_mod_src[0] = hit_mod_q.src_const;
        hit_mod_src[1] = hit_mod_q.src_const;
      end
    endcase
    hit_mod_src_one = hit_merged(hit_mod_src[0], hit_mod_src[1]);
    if (hit_mod_q.src_sel == SRC_CONST) begin
      hit_mod_src_one = hit_mod_q.src_const;
    end
  end

  // stash entry
  assign hit_mod_stash_bits = hit_stash_bits_q[hit_mod_q.dst_idx];

  always_comb begin
    hit_mod_stash_next = hit_mod_stash_bits;
    if (hit_mod_q.scan) begin
      if (hit_mod_q.age) begin
        hit_mod_stash_next = hit_aged(hit_mod_stash_bits);
      end
    end else if (hit_mod_q.merge) begin
      hit_mod_stash_next = hit_merged(hit_mod_stash_bits, hit_mod_src_one);
    end else begin
      hit_mod_stash_next = hit_mod_src_one;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STASH_N; i++) begin
        hit_stash_bits_q[i] <= HitBitsClear;
      end
    end else if (hit_mod_valid && hit_mod_stash) begin
      hit_stash_bits_q[hit_mod_q.dst_idx] <= hit_mod_stash_next;
    end
  end

  // fetched bits of a move between two rows
  always_ff @(posedge clk) begin
    if (hit_mod_valid && (hit_mod_q.dst_sel == DST_CARRY)) begin
      hit_carry_q <= hit_mod_src;
    end
  end

  // row data
  assign hit_mod_mask = (hit_mod_q.scan || hit_mod_q.dst_sel != DST_ROW) ? '0 : slot_mask(
      hit_mod_q.dst_slot, hit_mod_q.wide
  );

  always_comb begin
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (hit_mod_mask[s]) begin
        if (hit_mod_q.merge) begin
          hit_mod_data[s*HitBitsW+:HitBitsW] =
              hit_merged(hit_mod_base[s*HitBitsW+:HitBitsW], hit_mod_src[s%2]);
        end else begin
          hit_mod_data[s*HitBitsW+:HitBitsW] = hit_mod_src[s%2];
        end
      end else if (hit_mod_q.scan && hit_mod_q.age) begin
        hit_mod_data[s*HitBitsW+:HitBitsW] = hit_aged(hit_mod_base[s*HitBitsW+:HitBitsW]);
      end else begin
        hit_mod_data[s*HitBitsW+:HitBitsW] = hit_mod_base[s*HitBitsW+:HitBitsW];
      end
    end
    if (hit_mod_stash) begin
      hit_mod_data = HitRowW'(hit_mod_stash_next);
    end
  end

  // row write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_wr_scan  <= 1'b0;
      hit_wr_write <= 1'b0;
    end else begin
      hit_wr_scan  <= hit_mod_valid && hit_mod_q.scan;
      hit_wr_write <= hit_mod_write;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_mod_valid) begin
      hit_wr_addr <= hit_mod_addr;
      hit_wr_data <= hit_mod_data;
    end
  end

  assign sram_we            = hit_wr_write;
  assign sram_waddr         = hit_wr_addr;
  assign sram_wdata         = hit_wr_data;
  assign hitmem_scan_rvalid = hit_wr_scan;
  assign hitmem_scan_rdata  = hit_wr_data;

endmodule
