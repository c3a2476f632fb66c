module tb_hitmem;
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int HitBitsW = 3;
  localparam int HitRowW = EM_SLOTS * HitBitsW;
  localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W;
  localparam int TestRows = 16;
  localparam int ReserveBase = STASH_N - STASH_MOVE_RESERVE;
  localparam int GuardCycles = LOOKUP_LATENCY;
  localparam int GuardN = 4;
  localparam int AclWords = 264;
  localparam int AclWordW = 9;
  localparam int AclRowPipe = 5;
  localparam int MaxFailPrints = 20;

  typedef logic [HitBitsW-1:0] bits_t;

  typedef struct {
    bit    valid;
    bit    merge;
    bit    wide;
    kc_em_hit_loc_t src;
    kc_em_hit_loc_t dst;
    bit    fetched;
  } tb_move_t;

  typedef struct {
    bit valid;
    int row;
    bit [EM_SLOTS-1:0] mask;
    longint last_cycle;
  } tb_guard_t;

  typedef struct {
    bit valid;
    int row;
    int slot;
    bit wide;
  } tb_fwd_t;

  typedef struct {
    longint cycle;
    bit stash;
    bits_t bits[EM_SLOTS];
  } tb_read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // exact-match bits
  kc_em_res_t em_res_s13;
  logic em_hitmem_wide_s13;
  logic upd_hitmem_clr_valid;
  kc_em_hit_loc_t upd_hitmem_clr_loc;
  logic upd_hitmem_clr_wide;
  logic upd_hitmem_move_valid;
  logic hitmem_upd_move_ready;
  logic upd_hitmem_move_merge;
  kc_em_hit_loc_t upd_hitmem_move_src;
  kc_em_hit_loc_t upd_hitmem_move_dst;
  logic upd_hitmem_move_wide;
  logic [EM_SLOTS-1:0] upd_hitmem_move_guard;
  logic hitmem_host_hit_drop;
  logic scan_hitmem_req;
  logic scan_hitmem_stash;
  logic scan_hitmem_age;
  logic [HitAddrW-1:0] scan_hitmem_addr;
  logic hitmem_scan_gnt;
  logic hitmem_scan_rvalid;
  logic [HitRowW-1:0] hitmem_scan_rdata;

  // acl bits
  logic acl_tmem_lkp_valid[ACL_BANKS];
  logic [ACL_ROW_W-1:0] acl_tmem_lkp_row[ACL_BANKS];
  logic acl_hit_lane_valid_s11[ACL_LANES];
  logic [ACL_BANK_IDX_W-1:0] acl_hit_lane_bank_s11[ACL_LANES];
  logic [ACL_SLOT_IDX_W-1:0] acl_hit_lane_slot_s11[ACL_LANES];
  kc_acl_res_t ovf_acl_lkp_res_s10;
  logic [ACL_OVF_IDX_W-1:0] ovf_acl_lkp_idx_s10;
  logic upd_aclhit_clr_valid;
  kc_upd_acl_loc_t upd_aclhit_clr_loc;
  logic [ACL_ROW_W-1:0] upd_aclhit_clr_row;
  logic host_aclhit_rd_valid;
  logic host_aclhit_rd_clear;
  logic [AclWordW-1:0] host_aclhit_rd_word;
  logic aclhit_host_rd_done;
  logic [AXIL_DATA_W-1:0] aclhit_host_rd_data;

  kc_hitmem u_hitmem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .em_res_s13           (em_res_s13),
      .em_hitmem_wide_s13   (em_hitmem_wide_s13),
      .upd_hitmem_clr_valid (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc   (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide  (upd_hitmem_clr_wide),
      .upd_hitmem_move_valid(upd_hitmem_move_valid),
      .hitmem_upd_move_ready(hitmem_upd_move_ready),
      .upd_hitmem_move_merge(upd_hitmem_move_merge),
      .upd_hitmem_move_src  (upd_hitmem_move_src),
      .upd_hitmem_move_dst  (upd_hitmem_move_dst),
      .upd_hitmem_move_wide (upd_hitmem_move_wide),
      .upd_hitmem_move_guard(upd_hitmem_move_guard),
      .hitmem_host_hit_drop (hitmem_host_hit_drop),
      .scan_hitmem_req      (scan_hitmem_req),
      .scan_hitmem_stash    (scan_hitmem_stash),
      .scan_hitmem_age      (scan_hitmem_age),
      .scan_hitmem_addr     (scan_hitmem_addr),
      .hitmem_scan_gnt      (hitmem_scan_gnt),
      .hitmem_scan_rvalid   (hitmem_scan_rvalid),
      .hitmem_scan_rdata    (hitmem_scan_rdata)
  );

  kc_acl_hit u_acl_hit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .acl_tmem_lkp_valid    (acl_tmem_lkp_valid),
      .acl_tmem_lkp_row      (acl_tmem_lkp_row),
      .acl_hit_lane_valid_s11(acl_hit_lane_valid_s11),
      .acl_hit_lane_bank_s11 (acl_hit_lane_bank_s11),
      .acl_hit_lane_slot_s11 (acl_hit_lane_slot_s11),
      .ovf_acl_lkp_res_s10   (ovf_acl_lkp_res_s10),
      .ovf_acl_lkp_idx_s10   (ovf_acl_lkp_idx_s10),
      .upd_aclhit_clr_valid  (upd_aclhit_clr_valid),
      .upd_aclhit_clr_loc    (upd_aclhit_clr_loc),
      .upd_aclhit_clr_row    (upd_aclhit_clr_row),
      .host_aclhit_rd_valid  (host_aclhit_rd_valid),
      .host_aclhit_rd_clear  (host_aclhit_rd_clear),
      .host_aclhit_rd_word   (host_aclhit_rd_word),
      .aclhit_host_rd_done   (aclhit_host_rd_done),
      .aclhit_host_rd_data   (aclhit_host_rd_data)
  );

  always #2.5 clk = ~clk;

  int fails = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    fails++;
    if (fails <= MaxFailPrints) $display("FAIL [cycle %0d] %s", cycle, msg);
  endfunction

  // exact-match model
  bits_t m_row[TestRows][EM_SLOTS];
  bits_t m_stash[STASH_N];
  tb_move_t m_move;
  bits_t m_carry[2];
  tb_guard_t m_guard[GuardN];
  tb_fwd_t m_fwd[STASH_MOVE_RESERVE];
  tb_read_t read_q[$];
  bit exp_drop = 0;
  bit move_taken = 0;
  kc_em_hit_loc_t prev_loc;
  bit prev_wide;
  int cnt_hits = 0;
  int cnt_drops = 0;
  int cnt_guard_drops = 0;
  int cnt_redirects = 0;
  int cnt_moves[4];
  int cnt_reads = 0;

  int p_hit = 40;
  int p_clear = 5;
  int p_move = 10;
  int p_scan = 30;

  function automatic bits_t aged(bits_t b);
    bit [1:0] age;
    if (b[0]) return 3'b000;
    age = b[2:1];
    if (age != 2'b11) age++;
    return {age, 1'b0};
  endfunction

  function automatic bits_t merged(bits_t a, bits_t b);
    bit [1:0] age;
    age = (a[2:1] < b[2:1]) ? a[2:1] : b[2:1];
    return {age, a[0] | b[0]};
  endfunction

  function automatic int row_index(kc_em_hit_loc_t loc);
    return int'(loc.bank) * 4 + int'(loc.row);
  endfunction

  function automatic kc_em_hit_loc_t row_loc(int index, int slot);
    kc_em_hit_loc_t loc;
    loc = '0;
    loc.valid = 1'b1;
    loc.bank = EM_BANK_IDX_W'(index / 4);
    loc.row = EM_ROW_W'(index % 4);
    loc.slot = EM_SLOT_IDX_W'(slot);
    return loc;
  endfunction

  function automatic kc_em_hit_loc_t stash_loc(int index);
    kc_em_hit_loc_t loc;
    loc = '0;
    loc.valid = 1'b1;
    loc.stash = 1'b1;
    loc.stash_idx = STASH_IDX_W'(index);
    return loc;
  endfunction

  function automatic int pick_stash();
    return ($urandom_range(1) == 0) ? ReserveBase + $urandom_range(STASH_MOVE_RESERVE - 1) :
        $urandom_range(3);
  endfunction

  // set or clear of a location
  function automatic void model_put(kc_em_hit_loc_t loc, bit wide, bits_t value);
    if (loc.stash) begin
      m_stash[loc.stash_idx] = value;
    end else begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        if (wide ? (s / 2 == int'(loc.slot) / 2) : (s == int'(loc.slot))) begin
          m_row[row_index(loc)][s] = value;
        end
      end
    end
  endfunction

  function automatic void model_source(kc_em_hit_loc_t src, bit wide, output bits_t pair[2]);
    int first;
    if (src.stash) begin
      pair[0] = m_stash[src.stash_idx];
      pair[1] = m_stash[src.stash_idx];
    end else begin
      first   = wide ? (int'(src.slot) & 2) : int'(src.slot);
      pair[0] = m_row[row_index(src)][first];
      pair[1] = wide ? m_row[row_index(src)][first+1] : pair[0];
    end
  endfunction

  function automatic void model_deposit(tb_move_t mv, bits_t pair[2]);
    bits_t one;
    if (mv.dst.stash) begin
      one = mv.wide ? merged(pair[0], pair[1]) : pair[0];
      m_stash[mv.dst.stash_idx] = mv.merge ? merged(m_stash[mv.dst.stash_idx], one) : one;
    end else begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        if (mv.wide ? (s / 2 == int'(mv.dst.slot) / 2) : (s == int'(mv.dst.slot))) begin
          m_row[row_index(mv.dst)][s] = mv.merge ? merged(m_row[row_index(mv.dst)][s], pair[s%2]) :
              pair[s%2];
        end
      end
    end
    if (mv.src.stash && int'(mv.src.stash_idx) >= ReserveBase && !mv.dst.stash) begin
      m_fwd[int'(mv.src.stash_idx)-ReserveBase] = '{
          1'b1,
          row_index(mv.dst),
          int'(mv.dst.slot),
          mv.wide
      };
    end
    if (mv.dst.stash && int'(mv.dst.stash_idx) >= ReserveBase) begin
      m_fwd[int'(mv.dst.stash_idx)-ReserveBase].valid = 0;
    end
  endfunction

  function automatic bit guarded(kc_em_hit_loc_t loc, bit wide);
    if (loc.stash) return 0;
    for (int g = 0; g < GuardN; g++) begin
      if (m_guard[g].valid && cycle <= m_guard[g].last_cycle && m_guard[g].row == row_index(
              loc
          )) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          if (m_guard[g].mask[s] && (wide ? (s / 2 == int'(loc.slot) / 2) : (s == int'(loc.slot)))) begin
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  function automatic int guards_active();
    int n;
    n = 0;
    for (int g = 0; g < GuardN; g++) begin
      if (m_guard[g].valid && cycle < m_guard[g].last_cycle) n++;
    end
    return n;
  endfunction

  function automatic void guard_insert(int row, bit [EM_SLOTS-1:0] mask);
    for (int g = 0; g < GuardN; g++) begin
      if (m_guard[g].valid && cycle <= m_guard[g].last_cycle && m_guard[g].row == row) begin
        m_guard[g].mask |= mask;
        m_guard[g].last_cycle = cycle + GuardCycles;
        return;
      end
    end
    for (int g = 0; g < GuardN; g++) begin
      if (!m_guard[g].valid || cycle > m_guard[g].last_cycle) begin
        m_guard[g] = '{1'b1, row, mask, cycle + GuardCycles};
        return;
      end
    end
    fail("guard table full in the model");
  endfunction

  // acl model
  bit a_bank[ACL_BANKS][ACL_ROWS][ACL_SLOTS];
  bit a_ovf[ACL_OVF_N];
  int a_row_hist[AclRowPipe+1][ACL_BANKS];
  bit a_set_next_valid[ACL_BANKS];
  int a_set_next_row[ACL_BANKS];
  int a_set_next_slot[ACL_BANKS];
  bit a_ovf_next_valid;
  int a_ovf_next_idx;
  bit a_rd_pend;
  bit a_rd_clear;
  int a_rd_word;
  bit a_rd_exp_valid;
  logic [AXIL_DATA_W-1:0] a_rd_exp;
  int a_reads = 0;
  int a_diff_prints = 0;
  int a_sets = 0;
  int a_nonzero_reads = 0;
  int p_acl = 20;

  function automatic logic [AXIL_DATA_W-1:0] acl_word(int word);
    logic [AXIL_DATA_W-1:0] data;
    int bank;
    int base;
    data = '0;
    if (word < ACL_BANKS * 8) begin
      bank = word / 8;
      base = (word % 8) * AXIL_DATA_W;
      for (int k = 0; k < AXIL_DATA_W; k++) begin
        data[k] = a_bank[bank][(base+k)/ACL_SLOTS][(base+k)%ACL_SLOTS];
      end
    end else if (word < AclWords) begin
      for (int k = 0; k < AXIL_DATA_W; k++) begin
        data[k] = a_ovf[(word-ACL_BANKS*8)*AXIL_DATA_W+k];
      end
    end
    return data;
  endfunction

  function automatic void acl_clear_word(int word);
    int bank;
    int base;
    if (word < ACL_BANKS * 8) begin
      bank = word / 8;
      base = (word % 8) * AXIL_DATA_W;
      for (int k = 0; k < AXIL_DATA_W; k++) begin
        a_bank[bank][(base+k)/ACL_SLOTS][(base+k)%ACL_SLOTS] = 0;
      end
    end else if (word < AclWords) begin
      for (int k = 0; k < AXIL_DATA_W; k++) begin
        a_ovf[(word-ACL_BANKS*8)*AXIL_DATA_W+k] = 0;
      end
    end
  endfunction

  // inputs of one cycle
  task automatic drive_idle();
    em_res_s13 = '0;
    em_hitmem_wide_s13 = 1'b0;
    upd_hitmem_clr_valid = 1'b0;
    upd_hitmem_clr_loc = '0;
    upd_hitmem_clr_wide = 1'b0;
    scan_hitmem_req = 1'b0;
    scan_hitmem_stash = 1'b0;
    scan_hitmem_age = 1'b0;
    scan_hitmem_addr = '0;
    for (int l = 0; l < ACL_LANES; l++) begin
      acl_hit_lane_valid_s11[l] = 1'b0;
      acl_hit_lane_bank_s11[l]  = '0;
      acl_hit_lane_slot_s11[l]  = '0;
    end
    ovf_acl_lkp_res_s10  = '0;
    ovf_acl_lkp_idx_s10  = '0;
    upd_aclhit_clr_valid = 1'b0;
    upd_aclhit_clr_loc   = '0;
    upd_aclhit_clr_row   = '0;
    host_aclhit_rd_valid = 1'b0;
    host_aclhit_rd_clear = 1'b0;
    host_aclhit_rd_word  = '0;
  endtask

  function automatic kc_em_hit_loc_t random_loc(bit allow_stash, output bit wide);
    int slot;
    wide = $urandom_range(1);
    if (allow_stash && $urandom_range(3) == 0) begin
      wide = 0;
      return stash_loc(pick_stash());
    end
    slot = $urandom_range(EM_SLOTS - 1);
    if (wide) slot = slot & 2;
    return row_loc($urandom_range(TestRows - 1), slot);
  endfunction

  task automatic drive_em();
    kc_em_hit_loc_t loc;
    bit wide;
    int kind;
    int a;
    int b;
    if ($urandom_range(99) < p_hit) begin
      loc = random_loc(1, wide);
      em_res_s13.hit = 1'b1;
      em_res_s13.loc = loc;
      em_hitmem_wide_s13 = wide;
    end
    if ($urandom_range(99) < p_clear) begin
      loc = random_loc(1, wide);
      if (loc.stash && int'(loc.stash_idx) >= ReserveBase) loc = stash_loc(0);
      upd_hitmem_clr_valid = 1'b1;
      upd_hitmem_clr_loc   = loc;
      upd_hitmem_clr_wide  = wide;
    end
    if (!upd_hitmem_move_valid && $urandom_range(99) < p_move) begin
      kind = $urandom_range(3);
      wide = $urandom_range(1);
      a = $urandom_range(TestRows - 1);
      b = $urandom_range(TestRows - 1);
      upd_hitmem_move_merge = $urandom_range(1);
      upd_hitmem_move_wide = wide;
      case (kind)
        0: begin
          upd_hitmem_move_src = row_loc(a, wide ? 2 * $urandom_range(1) : $urandom_range(3));
          upd_hitmem_move_dst = stash_loc(ReserveBase + $urandom_range(STASH_MOVE_RESERVE - 1));
        end
        1: begin
          upd_hitmem_move_src = stash_loc(ReserveBase + $urandom_range(STASH_MOVE_RESERVE - 1));
          upd_hitmem_move_dst = row_loc(a, wide ? 2 * $urandom_range(1) : $urandom_range(3));
        end
        2: begin
          upd_hitmem_move_src = row_loc(a, wide ? 2 * $urandom_range(1) : $urandom_range(3));
          upd_hitmem_move_dst = row_loc(a, wide ? 2 * $urandom_range(1) : $urandom_range(3));
        end
        default: begin
          if (b == a) b = (a + 1) % TestRows;
          upd_hitmem_move_src = row_loc(a, wide ? 2 * $urandom_range(1) : $urandom_range(3));
          upd_hitmem_move_dst = row_loc(b, wide ? 2 * $urandom_range(1) : $urandom_range(3));
        end
      endcase
      upd_hitmem_move_guard = '0;
      if ($urandom_range(1) == 0 && guards_active() < GuardN - 1) begin
        upd_hitmem_move_guard = EM_SLOTS'($urandom_range(1, (1 << EM_SLOTS) - 1));
      end
      upd_hitmem_move_valid = 1'b1;
    end
    if ($urandom_range(99) < p_scan) begin
      scan_hitmem_req = 1'b1;
      scan_hitmem_stash = ($urandom_range(3) == 0);
      scan_hitmem_age = ($urandom_range(3) == 0);
      scan_hitmem_addr = scan_hitmem_stash ? HitAddrW'(pick_stash()) :
          HitAddrW'({row_loc($urandom_range(TestRows - 1), 0).bank, row_loc(0, 0).row});
      if (!scan_hitmem_stash) begin
        a = $urandom_range(TestRows - 1);
        scan_hitmem_addr = {row_loc(a, 0).bank, row_loc(a, 0).row};
      end
    end
  endtask

  task automatic drive_acl();
    for (int b = 0; b < ACL_BANKS; b++) begin
      acl_tmem_lkp_valid[b] = 1'b1;
      acl_tmem_lkp_row[b] =
          ACL_ROW_W'($urandom_range(3) == 0 ? $urandom_range(ACL_ROWS - 1) : $urandom_range(3));
    end
    // a lane winner needs the rows of its lookup, read five cycles earlier
    for (int l = 0; l < ACL_LANES; l++) begin
      if (cycle > AclRowPipe && $urandom_range(99) < p_acl) begin
        acl_hit_lane_valid_s11[l] = 1'b1;
        acl_hit_lane_bank_s11[l]  = ACL_BANK_IDX_W'(2 * l + $urandom_range(1));
        acl_hit_lane_slot_s11[l]  = ACL_SLOT_IDX_W'($urandom_range(ACL_SLOTS - 1));
      end
    end
    if ($urandom_range(99) < p_acl) begin
      ovf_acl_lkp_res_s10.hit = 1'b1;
      ovf_acl_lkp_idx_s10 = ACL_OVF_IDX_W'($urandom_range(ACL_OVF_N - 1));
    end
    if ($urandom_range(99) < 5) begin
      upd_aclhit_clr_valid = 1'b1;
      upd_aclhit_clr_loc.overflow = ($urandom_range(3) == 0);
      upd_aclhit_clr_loc.bank = ACL_BANK_IDX_W'($urandom_range(ACL_BANKS - 1));
      upd_aclhit_clr_loc.slot = ACL_SLOT_IDX_W'($urandom_range(ACL_SLOTS - 1));
      upd_aclhit_clr_loc.index = ACL_OVF_IDX_W'($urandom_range(ACL_OVF_N - 1));
      upd_aclhit_clr_row = ACL_ROW_W'($urandom_range(3));
    end
    if ($urandom_range(99) < 10) begin
      host_aclhit_rd_valid = 1'b1;
      host_aclhit_rd_clear = ($urandom_range(2) == 0);
      host_aclhit_rd_word = AclWordW
          '($urandom_range(9) == 0 ? $urandom_range(511) :
            ($urandom_range(1) ? $urandom_range(AclWords - 1) : 8 * $urandom_range(ACL_BANKS - 1)));
    end
  endtask

  // exact-match expectations and model step of one cycle, before its clock edge
  task automatic check_em();
    bit hit;
    bit clr;
    bit step;
    bit grd;
    bit redirect;
    bit exp_gnt;
    bit ready;
    bits_t pair[2];
    tb_read_t rd;
    kc_em_hit_loc_t loc;
    bit wide;
    int r;

    if ($test$plusargs("trace") && cycle < 60) begin
      $display("c%0d mv_in=%b rdy=%b src=%p dst=%p clr=%b hit=%b mvq=%b step=%b fetch=%b", cycle,
               upd_hitmem_move_valid, hitmem_upd_move_ready, upd_hitmem_move_src,
               upd_hitmem_move_dst, upd_hitmem_clr_valid, em_res_s13.hit, u_hitmem.move_valid_q,
               u_hitmem.move_step, u_hitmem.move_fetch);
    end
    hit = em_res_s13.hit;
    ready = !m_move.valid;
    clr = upd_hitmem_clr_valid;
    step = m_move.valid && !clr;
    redirect = hit && em_res_s13.loc.stash && int'(em_res_s13.loc.stash_idx) >= ReserveBase &&
        m_fwd[int'(em_res_s13.loc.stash_idx)-ReserveBase].valid;
    grd = hit && guarded(em_res_s13.loc, em_hitmem_wide_s13);
    exp_gnt = scan_hitmem_req && !clr && !step && !hit;

    if (hitmem_scan_gnt !== exp_gnt)
      fail($sformatf("scan grant %b, model %b", hitmem_scan_gnt, exp_gnt));
    if (hitmem_upd_move_ready !== !m_move.valid)
      fail($sformatf(
           "move ready %b, model busy %b (clr %b step %b fetched %b)",
           hitmem_upd_move_ready,
           m_move.valid,
           clr,
           step,
           m_move.fetched
           ));
    if (hitmem_host_hit_drop !== exp_drop) begin
      fail($sformatf("drop %b, model %b", hitmem_host_hit_drop, exp_drop));
      if ($test$plusargs("trace")) begin
        $display("  prev hit loc %p wide %b", prev_loc, prev_wide);
        for (int g = 0; g < GuardN; g++) begin
          $display("  dut guard %0d: %p   model: %p", g, u_hitmem.guard_q[g], m_guard[g]);
        end
      end
    end
    prev_loc  = em_res_s13.loc;
    prev_wide = em_hitmem_wide_s13;
    exp_drop  = hit && (clr || step || grd);
    if (hit) cnt_hits++;
    if (exp_drop) cnt_drops++;
    if (hit && grd && !clr && !step) cnt_guard_drops++;

    // read data of a grant two cycles ago
    if (read_q.size() > 0 && read_q[0].cycle == cycle) begin
      rd = read_q.pop_front();
      if (!hitmem_scan_rvalid) begin
        fail("no read data");
      end else begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          if ((!rd.stash || s == 0) && hitmem_scan_rdata[s*3+:3] !== rd.bits[s]) begin
            fail($sformatf(
                 "%s slot %0d bits %b, model %b",
                 rd.stash ? "stash" : "row",
                 s,
                 hitmem_scan_rdata[s*3+:3],
                 rd.bits[s]
                 ));
          end
        end
      end
      cnt_reads++;
    end else if (hitmem_scan_rvalid) begin
      fail("read data without a grant");
    end

    // one operation of the bit store
    if (clr) begin
      model_put(upd_hitmem_clr_loc, upd_hitmem_clr_wide, 3'b000);
    end else if (step) begin
      if (!m_move.src.stash && !m_move.dst.stash && row_index(
              m_move.src
          ) != row_index(
              m_move.dst
          ) && !m_move.fetched) begin
        model_source(m_move.src, m_move.wide, m_carry);
        m_move.fetched = 1;
      end else begin
        if (m_move.fetched) begin
          pair = m_carry;
        end else begin
          model_source(m_move.src, m_move.wide, pair);
        end
        model_deposit(m_move, pair);
        m_move.valid = 0;
      end
    end else if (hit && !grd) begin
      if (redirect) begin
        r = int'(em_res_s13.loc.stash_idx) - ReserveBase;
        loc = row_loc(m_fwd[r].row, m_fwd[r].slot);
        wide = m_fwd[r].wide;
        cnt_redirects++;
      end else begin
        loc  = em_res_s13.loc;
        wide = em_hitmem_wide_s13 && !loc.stash;
      end
      model_put(loc, wide, 3'b001);
    end else if (exp_gnt) begin
      rd.cycle = cycle + 2;
      rd.stash = scan_hitmem_stash;
      for (int s = 0; s < EM_SLOTS; s++) begin
        if (scan_hitmem_stash) begin
          rd.bits[s] = scan_hitmem_age ? aged(m_stash[scan_hitmem_addr[STASH_IDX_W-1:0]]) :
              m_stash[scan_hitmem_addr[STASH_IDX_W-1:0]];
        end else begin
          r = int'(scan_hitmem_addr[HitAddrW-1:EM_ROW_W]) * 4 + int'(scan_hitmem_addr[EM_ROW_W-1:0]);
          rd.bits[s] = scan_hitmem_age ? aged(m_row[r][s]) : m_row[r][s];
        end
      end
      read_q.push_back(rd);
      if (scan_hitmem_age) begin
        if (scan_hitmem_stash) begin
          m_stash[scan_hitmem_addr[STASH_IDX_W-1:0]] = rd.bits[0];
        end else begin
          for (int s = 0; s < EM_SLOTS; s++) m_row[r][s] = rd.bits[s];
        end
      end
    end

    // a move taken in this cycle steps from the next one
    if (upd_hitmem_move_valid && ready) begin
      m_move = '{
          1'b1,
          upd_hitmem_move_merge,
          upd_hitmem_move_wide,
          upd_hitmem_move_src,
          upd_hitmem_move_dst,
          1'b0
      };
      cnt_moves[{upd_hitmem_move_src.stash, upd_hitmem_move_dst.stash}]++;
      move_taken = 1;
      if (upd_hitmem_move_guard != '0) begin
        guard_insert(upd_hitmem_move_dst.stash ? row_index(upd_hitmem_move_src) : row_index(
                     upd_hitmem_move_dst), upd_hitmem_move_guard);
      end
    end
  endtask

  // acl expectations and model step of one cycle
  task automatic check_acl();
    bit [ACL_SLOTS-1:0] set_mask[ACL_BANKS][ACL_ROWS];
    bit ovf_set[ACL_OVF_N];
    int row;

    if (aclhit_host_rd_done !== a_rd_exp_valid) fail("acl read done differs from the model");
    if (a_rd_exp_valid && aclhit_host_rd_data !== a_rd_exp) begin
      fail($sformatf("acl word %0d read %h, model %h", a_rd_word, aclhit_host_rd_data, a_rd_exp));
    end
    if (a_rd_exp_valid && a_rd_exp != '0) a_nonzero_reads++;
    if (a_rd_exp_valid) a_reads++;

    // the word asked for last cycle is read in this one
    a_rd_exp_valid = a_rd_pend;
    if (a_rd_pend) a_rd_exp = acl_word(a_rd_word);

    if ($test$plusargs("acltrace")) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        for (int r = 0; r < ACL_ROWS; r++) begin
          for (int q = 0; q < ACL_SLOTS; q++) begin
            if (u_acl_hit.hit_bank_q[b][r*ACL_SLOTS+q] !== a_bank[b][r][q] && a_diff_prints < 10) begin
              a_diff_prints++;
              $display("acl diff c%0d bank %0d row %0d slot %0d dut %b model %b", cycle, b, r, q,
                       u_acl_hit.hit_bank_q[b][r*ACL_SLOTS+q], a_bank[b][r][q]);
            end
          end
        end
      end
    end

    // row history for the lane winners
    for (int p = AclRowPipe; p > 0; p--) a_row_hist[p] = a_row_hist[p-1];
    for (int b = 0; b < ACL_BANKS; b++) a_row_hist[0][b] = int'(acl_tmem_lkp_row[b]);

    // updates at this clock edge
    for (int b = 0; b < ACL_BANKS; b++) begin
      for (int r = 0; r < ACL_ROWS; r++) set_mask[b][r] = '0;
      if (a_set_next_valid[b]) set_mask[b][a_set_next_row[b]][a_set_next_slot[b]] = 1;
    end
    foreach (ovf_set[i]) ovf_set[i] = 0;
    if (a_ovf_next_valid) ovf_set[a_ovf_next_idx] = 1;
    if (a_rd_pend && a_rd_clear) acl_clear_word(a_rd_word);
    if (upd_aclhit_clr_valid) begin
      if (upd_aclhit_clr_loc.overflow) begin
        ovf_set[upd_aclhit_clr_loc.index] = 0;
        a_ovf[upd_aclhit_clr_loc.index]   = 0;
      end else begin
        set_mask[upd_aclhit_clr_loc.bank][upd_aclhit_clr_row][upd_aclhit_clr_loc.slot] = 0;
        a_bank[upd_aclhit_clr_loc.bank][upd_aclhit_clr_row][upd_aclhit_clr_loc.slot]   = 0;
      end
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      for (int r = 0; r < ACL_ROWS; r++) begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          if (set_mask[b][r][s]) a_bank[b][r][s] = 1;
        end
      end
    end
    foreach (ovf_set[i]) if (ovf_set[i]) a_ovf[i] = 1;

    // sets of this cycle's winners land at the next edge, on the row read five cycles earlier
    for (int b = 0; b < ACL_BANKS; b++) a_set_next_valid[b] = 0;
    for (int l = 0; l < ACL_LANES; l++) begin
      if (acl_hit_lane_valid_s11[l]) begin
        row = a_row_hist[AclRowPipe][acl_hit_lane_bank_s11[l]];
        a_set_next_valid[acl_hit_lane_bank_s11[l]] = 1;
        a_set_next_row[acl_hit_lane_bank_s11[l]] = row;
        a_set_next_slot[acl_hit_lane_bank_s11[l]] = int'(acl_hit_lane_slot_s11[l]);
        a_sets++;
      end
    end
    a_ovf_next_valid = ovf_acl_lkp_res_s10.hit;
    a_ovf_next_idx = int'(ovf_acl_lkp_idx_s10);

    a_rd_pend = host_aclhit_rd_valid;
    a_rd_clear = host_aclhit_rd_clear;
    a_rd_word = int'(host_aclhit_rd_word);
  endtask

  task automatic run_cycle();
    @(negedge clk);
    drive_idle();
    if (move_taken) upd_hitmem_move_valid = 1'b0;
    move_taken = 0;
    drive_em();
    drive_acl();
    #0.5;
    check_em();
    check_acl();
    cycle++;
  endtask

  initial begin
    drive_idle();
    upd_hitmem_move_valid = 1'b0;
    upd_hitmem_move_merge = 1'b0;
    upd_hitmem_move_src   = '0;
    upd_hitmem_move_dst   = '0;
    upd_hitmem_move_wide  = 1'b0;
    upd_hitmem_move_guard = '0;
    for (int b = 0; b < ACL_BANKS; b++) begin
      acl_tmem_lkp_valid[b] = 1'b0;
      acl_tmem_lkp_row[b]   = '0;
    end
    m_move = '{default: 0};
    foreach (m_guard[g]) m_guard[g] = '{default: 0};
    foreach (m_fwd[r]) m_fwd[r] = '{default: 0};
    foreach (m_stash[i]) m_stash[i] = 3'b000;
    foreach (a_bank[b, r, s]) a_bank[b][r][s] = 0;
    foreach (a_ovf[i]) a_ovf[i] = 0;
    foreach (a_row_hist[p, b]) a_row_hist[p][b] = 0;
    foreach (a_set_next_valid[b]) a_set_next_valid[b] = 0;
    a_ovf_next_valid = 0;
    a_rd_pend = 0;
    a_rd_exp_valid = 0;
    cnt_moves = '{default: 0};
    // a reset edge, so that every flop with an asynchronous reset starts known
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // the row memory starts unknown, so every test row is cleared first
    for (int r = 0; r < TestRows; r++) begin
      for (int p = 0; p < 2; p++) begin
        @(negedge clk);
        drive_idle();
        upd_hitmem_clr_valid = 1'b1;
        upd_hitmem_clr_loc = row_loc(r, 2 * p);
        upd_hitmem_clr_wide = 1'b1;
        m_row[r][2*p] = 3'b000;
        m_row[r][2*p+1] = 3'b000;
      end
    end
    @(negedge clk);
    drive_idle();

    // phases: mixed load, heavy moves, heavy hits, aging only
    for (int phase = 0; phase < 4; phase++) begin
      p_hit   = (phase == 2) ? 90 : 40;
      p_move  = (phase == 1) ? 40 : 10;
      p_clear = (phase == 3) ? 0 : 5;
      p_scan  = (phase == 3) ? 80 : 30;
      for (int c = 0; c < 40000; c++) run_cycle();
      $display("phase %0d: hits %0d, drops %0d (guard %0d), redirects %0d, reads %0d", phase,
               cnt_hits, cnt_drops, cnt_guard_drops, cnt_redirects, cnt_reads);
    end

    // drain and final compare of every test row and stash entry
    p_hit   = 0;
    p_move  = 0;
    p_clear = 0;
    p_scan  = 0;
    p_acl   = 0;
    for (int c = 0; c < 40; c++) run_cycle();
    for (int i = 0; i < TestRows + STASH_N; i++) begin
      @(negedge clk);
      drive_idle();
      scan_hitmem_req = 1'b1;
      scan_hitmem_stash = (i >= TestRows);
      scan_hitmem_addr = (i >= TestRows) ?
          HitAddrW'(i - TestRows) : {row_loc(i, 0).bank, row_loc(i, 0).row};
      #0.5;
      check_em();
      check_acl();
      cycle++;
    end
    for (int c = 0; c < 4; c++) run_cycle();
    for (int w = 0; w < AclWords; w++) begin
      @(negedge clk);
      drive_idle();
      host_aclhit_rd_valid = 1'b1;
      host_aclhit_rd_word  = AclWordW'(w);
      #0.5;
      check_em();
      check_acl();
      cycle++;
    end
    for (int c = 0; c < 4; c++) run_cycle();

    $display(
        "moves row-row %0d, row-stash %0d, stash-row %0d; acl sets %0d, reads %0d (%0d nonzero)",
        cnt_moves[0], cnt_moves[1], cnt_moves[2], a_sets, a_reads, a_nonzero_reads);
    if (cnt_moves[0] == 0 || cnt_moves[1] == 0 || cnt_moves[2] == 0)
      fail("a move kind was never taken");
    if (cnt_redirects == 0) fail("no hit was forwarded from a move copy");
    if (cnt_guard_drops == 0) fail("no hit met a guard");
    if (cnt_reads < 1000) fail("too few reads");
    if (a_nonzero_reads < 100) fail("too few acl reads with hit bits");
    if (fails != 0) begin
      $display("%0d failures", fails);
      $fatal(1, "hit-bit test failed");
    end
    $display("PASS tb_hitmem");
    $finish;
  end

endmodule
