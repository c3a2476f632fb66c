module tb_upd_scan;
  import kc_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int HitBitsW = 3;
  localparam int HitRowW = EM_SLOTS * HitBitsW;
  localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W;
  localparam int ScanPosW = HitAddrW + 1;
  localparam int Rows = EM_BANKS * EM_ROWS;
  localparam int MaxFailPrints = 20;
  localparam int PassSteps = Rows + STASH_N;
  // a step starts within interval + longest work + StepSlack cycles of the previous one, plus removals and
  // the cycles it waits for the bit store
  localparam int StepSlack = 8;

  typedef logic [HitBitsW-1:0] bits_t;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b1;

  // lookup hits and engine clears
  kc_em_res_t                    em_res_s13;
  logic                          em_hitmem_wide_s13;
  logic                          upd_hitmem_clr_valid;
  kc_em_hit_loc_t                upd_hitmem_clr_loc;
  logic                          upd_hitmem_clr_wide;
  logic                          hitmem_host_hit_drop;

  // scan
  logic                          host_scan_enable;
  logic           [         1:0] host_scan_limit;
  logic           [        31:0] host_scan_interval;
  logic                          host_scan_peek_valid;
  logic                          host_scan_peek_stash;
  logic           [HitAddrW-1:0] host_scan_peek_addr;
  logic                          scan_host_peek_done;
  logic           [ HitRowW-1:0] scan_host_peek_data;
  logic           [ScanPosW-1:0] scan_host_cursor;
  logic           [        15:0] scan_host_passes;
  logic                          ctrl_scan_idle;
  logic                          scan_ctrl_due;
  logic                          scan_ctrl_busy;
  logic                          scan_ctrl_aged_valid;
  kc_em_hit_loc_t                scan_ctrl_aged_loc;
  logic                          ctrl_scan_aged_ready;
  logic                          scan_hitmem_req;
  logic                          scan_hitmem_stash;
  logic                          scan_hitmem_age;
  logic           [HitAddrW-1:0] scan_hitmem_addr;
  logic                          hitmem_scan_gnt;
  logic                          hitmem_scan_rvalid;
  logic           [ HitRowW-1:0] hitmem_scan_rdata;

  kc_hitmem u_hitmem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .em_res_s13           (em_res_s13),
      .em_hitmem_wide_s13   (em_hitmem_wide_s13),
      .upd_hitmem_clr_valid (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc   (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide  (upd_hitmem_clr_wide),
      .hitmem_host_hit_drop (hitmem_host_hit_drop),
      .upd_hitmem_move_valid(1'b0),
      .hitmem_upd_move_ready(),
      .upd_hitmem_move_merge(1'b0),
      .upd_hitmem_move_src  ('0),
      .upd_hitmem_move_dst  ('0),
      .upd_hitmem_move_wide (1'b0),
      .upd_hitmem_move_guard('0),
      .scan_hitmem_req      (scan_hitmem_req),
      .scan_hitmem_stash    (scan_hitmem_stash),
      .scan_hitmem_age      (scan_hitmem_age),
      .scan_hitmem_addr     (scan_hitmem_addr),
      .hitmem_scan_gnt      (hitmem_scan_gnt),
      .hitmem_scan_rvalid   (hitmem_scan_rvalid),
      .hitmem_scan_rdata    (hitmem_scan_rdata)
  );

  kc_upd_scan u_scan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_scan_enable    (host_scan_enable),
      .host_scan_limit     (host_scan_limit),
      .host_scan_interval  (host_scan_interval),
      .host_scan_peek_valid(host_scan_peek_valid),
      .host_scan_peek_stash(host_scan_peek_stash),
      .host_scan_peek_addr (host_scan_peek_addr),
      .scan_host_peek_done (scan_host_peek_done),
      .scan_host_peek_data (scan_host_peek_data),
      .scan_host_cursor    (scan_host_cursor),
      .scan_host_passes    (scan_host_passes),
      .ctrl_scan_idle      (ctrl_scan_idle),
      .scan_ctrl_due       (scan_ctrl_due),
      .scan_ctrl_busy      (scan_ctrl_busy),
      .scan_ctrl_aged_valid(scan_ctrl_aged_valid),
      .scan_ctrl_aged_loc  (scan_ctrl_aged_loc),
      .ctrl_scan_aged_ready(ctrl_scan_aged_ready),
      .scan_hitmem_req     (scan_hitmem_req),
      .scan_hitmem_stash   (scan_hitmem_stash),
      .scan_hitmem_age     (scan_hitmem_age),
      .scan_hitmem_addr    (scan_hitmem_addr),
      .hitmem_scan_gnt     (hitmem_scan_gnt),
      .hitmem_scan_rvalid  (hitmem_scan_rvalid),
      .hitmem_scan_rdata   (hitmem_scan_rdata)
  );

  // the controller's turn arbiter, driven by the controller stand-in below
  logic turn_boundary;
  logic turn_waiting;
  logic turn_other;
  logic turn_quiet;
  logic turn_hold;

  kc_upd_ctrl_turn u_turn (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_turn_open    (1'b0),
      .ctrl_turn_boundary(turn_boundary),
      .ctrl_turn_waiting (turn_waiting),
      .ctrl_turn_other   (turn_other),
      .ctrl_turn_quiet   (turn_quiet),
      .scan_ctrl_due     (scan_ctrl_due),
      .scan_ctrl_busy    (scan_ctrl_busy),
      .turn_ctrl_hold    (turn_hold),
      .ctrl_scan_idle    (ctrl_scan_idle)
  );

  always #1 clk = ~clk;

  // reference bits, written from the requests as the testbench issues them
  bits_t  model_row   [Rows][EM_SLOTS];
  bits_t  model_stash [STASH_N];

  function automatic bits_t model_aged(bits_t b);
    if (b[0]) return 3'b000;
    if (b[2:1] == 2'd3) return 3'b110;
    return {b[2:1] + 2'd1, 1'b0};
  endfunction

  int     fails = 0;
  longint cycle = 0;
  int     steps = 0;
  int     fresh_steps = 0;
  int     offers = 0;
  int     peeks = 0;
  int     starved_cycles = 0;
  int     saturated = 0;

  task automatic fail(input string msg);
    fails++;
    if (fails <= MaxFailPrints) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  // traffic settings of the running phase
  int    hit_percent = 30;
  int    clear_percent = 3;
  int    near_percent = 50;
  int    cmd_percent = 2;
  int    accept_percent = 70;

  // controller stand-in: commands and rehash rows are work of a random length, started at a boundary
  int    ctrl_busy = 0;
  logic  ctrl_take;
  bit    cmd_pending = 0;
  bit    back_to_back = 0;
  bit    rehash_rows = 0;
  int    read_start_percent = 0;
  bit    read_start = 0;
  int    read_drops = 0;
  longint read_drop_check = -1;

  // share measurement: longest command and row, removal and bit-store wait cycles since the last step
  bit    share_on = 0;
  bit    share_ok = 1;
  int    share_cmd_max = 0;
  int    share_row_max = 0;
  int    share_extra = 0;
  int    share_extra_total = 0;
  longint share_last_step = -1;
  int    share_gap_max = 0;
  longint share_pass_mark[$];
  logic  [15:0] share_passes_seen = '0;
  int    share_pass_extra[$];

  // step in flight as the testbench sees it
  bit    step_busy = 0;
  bit    step_age = 0;
  bit    step_fresh = 0;
  bit    step_stash = 0;
  int    step_addr = 0;
  bits_t step_expect           [EM_SLOTS];
  bit    expect_offer          [EM_SLOTS];
  bit    offered               [EM_SLOTS];
  bit    offers_open = 0;
  int    step_owner_addr = 0;
  bit    step_owner_stash = 0;

  int    peek_addr_q = 0;
  bit    peek_stash_q = 0;
  int    peek_addr_prev = 0;
  bit    peek_stash_prev = 0;
  int    last_window_addr = -1;
  bit    last_window_stash = 0;

  // requests of one cycle
  task automatic drive_requests();
    kc_em_res_t res;
    kc_em_hit_loc_t loc;
    int r;
    int slot;
    bit wide;
    res = '0;
    loc = '0;
    em_hitmem_wide_s13 = 1'b0;
    upd_hitmem_clr_valid = 1'b0;
    upd_hitmem_clr_loc = '0;
    upd_hitmem_clr_wide = 1'b0;

    if ($urandom_range(99) < hit_percent) begin
      loc.valid = 1'b1;
      if ($urandom_range(15) == 0) begin
        loc.stash = 1'b1;
        loc.stash_idx = STASH_IDX_W'($urandom_range(STASH_N - 1));
      end else begin
        r = ($urandom_range(99) < near_percent) ?
            (int'(scan_host_cursor) + $urandom_range(3)) % Rows : $urandom_range(Rows - 1);
        {loc.bank, loc.row} = HitAddrW'(r);
        wide = $urandom_range(1);
        slot = $urandom_range(EM_SLOTS - 1);
        if (wide) slot = slot & 2;
        loc.slot = EM_SLOT_IDX_W'(slot);
        em_hitmem_wide_s13 = wide;
      end
      res.hit = 1'b1;
      res.loc = loc;
    end
    em_res_s13 = res;

    if ($urandom_range(99) < clear_percent) begin
      loc = '0;
      loc.valid = 1'b1;
      r = ($urandom_range(99) < near_percent) ?
          (int'(scan_host_cursor) + $urandom_range(3)) % Rows : $urandom_range(Rows - 1);
      {loc.bank, loc.row} = HitAddrW'(r);
      wide = $urandom_range(1);
      slot = $urandom_range(EM_SLOTS - 1);
      if (wide) slot = slot & 2;
      loc.slot = EM_SLOT_IDX_W'(slot);
      if ($urandom_range(15) == 0) begin
        loc.stash = 1'b1;
        loc.stash_idx = STASH_IDX_W'($urandom_range(STASH_N - 1));
        wide = 1'b0;
      end
      upd_hitmem_clr_valid = 1'b1;
      upd_hitmem_clr_loc   = loc;
      upd_hitmem_clr_wide  = wide;
    end
  endtask

  // the model applies what the memory takes in this cycle, the clear winning over a hit
  task automatic model_requests();
    kc_em_hit_loc_t loc;
    bit set;
    bit wide;
    int a;
    if (upd_hitmem_clr_valid) begin
      loc  = upd_hitmem_clr_loc;
      set  = 1'b0;
      wide = upd_hitmem_clr_wide;
    end else if (em_res_s13.hit) begin
      loc  = em_res_s13.loc;
      set  = 1'b1;
      wide = em_hitmem_wide_s13;
    end else begin
      return;
    end
    if (loc.stash) begin
      model_stash[loc.stash_idx] = set ? 3'b001 : 3'b000;
    end else begin
      a = int'({loc.bank, loc.row});
      model_row[a][loc.slot] = set ? 3'b001 : 3'b000;
      if (wide) model_row[a][loc.slot^1] = set ? 3'b001 : 3'b000;
    end
  endtask

  assign ctrl_scan_aged_ready = ctrl_take;

  task automatic close_step_offers();
    if (!offers_open) return;
    for (int s = 0; s < EM_SLOTS; s++) begin
      if (expect_offer[s] && !offered[s]) begin
        fail($sformatf(
             "%s %0d slot %0d aged but not offered",
             step_owner_stash ? "stash" : "row",
             step_owner_addr,
             s
             ));
      end
    end
    offers_open = 0;
  endtask


  bit peek_pending = 0;
  int limit = 1;
  bit starved = 0;

  // settings take effect at the next falling edge, away from the sampling edge
  int next_limit = 1;
  int next_interval = 0;
  bit next_enable = 0;

  // one clock cycle: drive after the falling edge, sample just before the rising edge
  task automatic run_cycle();
    int busy_next;
    bit cmd_start;
    int cmd_len;
    int row_len;
    @(negedge clk);
    limit = next_limit;
    host_scan_limit = 2'(next_limit);
    host_scan_interval = 32'(next_interval);
    host_scan_enable = next_enable;
    drive_requests();

    // the controller takes an offer only while idle, and starts a command only outside the scan's turn
    if (back_to_back || $urandom_range(99) < cmd_percent) cmd_pending = 1;
    turn_boundary = (ctrl_busy == 0);
    turn_waiting  = cmd_pending;
    #0.1;
    ctrl_take = 1'b0;
    cmd_start = 0;
    if (ctrl_busy == 0) begin
      if (ctrl_scan_idle && scan_ctrl_aged_valid) begin
        if ($urandom_range(99) < accept_percent) ctrl_take = 1'b1;
      end else if (cmd_pending && !turn_hold) begin
        cmd_start = 1;
      end else if (hitmem_scan_rvalid && step_age && $urandom_range(99) < read_start_percent) begin
        // work that starts as the step's read returns, before the first offer, which the scan must drop
        cmd_start  = 1;
        read_start = 1;
      end
    end
    turn_other = cmd_start;
    turn_quiet = (ctrl_busy == 0) && !cmd_start && !ctrl_take;

    // a new window request may overtake one in flight
    host_scan_peek_valid = 1'b0;
    peek_addr_prev = peek_addr_q;
    peek_stash_prev = peek_stash_q;
    if ((!peek_pending && $urandom_range(
            999
        ) < 3) || (peek_pending && $urandom_range(
            999
        ) < 20)) begin
      host_scan_peek_valid = 1'b1;
      host_scan_peek_stash = ($urandom_range(7) == 0);
      host_scan_peek_addr = host_scan_peek_stash ? HitAddrW'($urandom_range(STASH_N - 1)) :
          HitAddrW'($urandom_range(Rows - 1));
      peek_pending = 1;
      peek_addr_q = int'(host_scan_peek_addr);
      peek_stash_q = host_scan_peek_stash;
    end

    #0.3;
    if ($test$plusargs("trace") && cycle < 40)
      $display(
          "c%0d st=%0d req=%b age=%b gnt=%b rv=%b rd=%h val=%b rdy=%b idle=%b cand=%b own=%b loc=%0d hit=%b clr=%b",
          cycle,
          u_scan.scan_state,
          scan_hitmem_req,
          scan_hitmem_age,
          hitmem_scan_gnt,
          hitmem_scan_rvalid,
          hitmem_scan_rdata,
          scan_ctrl_aged_valid,
          ctrl_scan_aged_ready,
          ctrl_scan_idle,
          u_scan.scan_cand,
          u_scan.scan_owned,
          scan_ctrl_aged_loc.slot,
          em_res_s13.hit,
          upd_hitmem_clr_valid
      );

    // read data of the request granted two cycles ago
    if (hitmem_scan_rvalid) begin
      if (!step_busy) fail("read data without a grant");
      for (int s = 0; s < EM_SLOTS; s++) begin
        if ((!step_stash || s == 0) && hitmem_scan_rdata[s*3+:3] != step_expect[s]) begin
          fail($sformatf(
               "%s %s %0d slot %0d bits %b, model %b",
               step_age ? "step" : "window",
               step_stash ? "stash" : "row",
               step_addr,
               s,
               hitmem_scan_rdata[s*3+:3],
               step_expect[s]
               ));
        end
      end
      if (step_age) begin
        step_fresh = step_fresh && ctrl_scan_idle;
        close_step_offers();
        if (step_fresh) begin
          fresh_steps++;
          offers_open = 1;
          step_owner_addr = step_addr;
          step_owner_stash = step_stash;
          for (int s = 0; s < EM_SLOTS; s++) begin
            expect_offer[s] = (!step_stash || s == 0) && step_expect[s][2:1] >= 2'(limit);
            offered[s] = 0;
          end
        end
        steps++;
      end
      step_busy = 0;
    end else if (step_busy && !ctrl_scan_idle) begin
      step_fresh = 0;
    end

    // an answer in the cycle of a new request belongs to the older one, and the register block drops it
    if (scan_host_peek_done && !host_scan_peek_valid) begin
      peeks++;
      peek_pending = 0;
      if (last_window_stash != peek_stash_q || last_window_addr != peek_addr_q) begin
        fail("window answer for an overtaken request");
      end
    end

    // grant of this cycle, aged in the same cycle
    if (hitmem_scan_gnt) begin
      if (starved && scan_hitmem_age) fail("scan granted under a hit in every cycle");
      if (scan_hitmem_age && !ctrl_scan_idle) fail("aging step while the controller is busy");
      if (!scan_hitmem_age && (scan_hitmem_stash != peek_stash_prev || int'(scan_hitmem_addr) != peek_addr_prev)) begin
        fail("window read of another address");
      end
      if (!scan_hitmem_age) begin
        last_window_stash = scan_hitmem_stash;
        last_window_addr  = int'(scan_hitmem_addr);
      end
      step_busy  = 1;
      step_age   = scan_hitmem_age;
      step_stash = scan_hitmem_stash;
      step_addr  = int'(scan_hitmem_addr);
      step_fresh = ctrl_scan_idle;
      if (scan_hitmem_stash) begin
        if (scan_hitmem_age)
          model_stash[step_addr%STASH_N] = model_aged(model_stash[step_addr%STASH_N]);
        for (int s = 0; s < EM_SLOTS; s++)
        step_expect[s] = (s == 0) ? model_stash[step_addr%STASH_N] : 3'b000;
      end else begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          if (scan_hitmem_age && model_row[step_addr][s] == 3'b110) saturated++;
          if (scan_hitmem_age) model_row[step_addr][s] = model_aged(model_row[step_addr][s]);
          step_expect[s] = model_row[step_addr][s];
        end
      end
    end
    model_requests();

    // a step waits for the bit store while a lookup hit or a window read goes first
    if (share_on) begin
      if ((scan_hitmem_req && scan_hitmem_age && !hitmem_scan_gnt) ||
          (scan_ctrl_due && ctrl_scan_idle && u_scan.scan_state inside {u_scan.ScanPeek, u_scan.ScanRead} &&
           !u_scan.scan_step_read)) begin
        share_extra++;
      end
      if (ctrl_take) share_extra += 4;
      if (hitmem_scan_gnt && scan_hitmem_age) begin
        if (share_last_step >= 0) begin
          int gap;
          int bound;
          gap   = int'(cycle - share_last_step);
          bound = next_interval + share_cmd_max + share_row_max + StepSlack + share_extra;
          if (gap > share_gap_max) share_gap_max = gap;
          if (gap > bound && share_ok) begin
            fail($sformatf("%0d cycles between steps, bound %0d", gap, bound));
            share_ok = 0;
          end
        end
        share_extra_total += share_extra;
        share_extra = 0;
        share_last_step = cycle;
      end
      if (scan_host_passes != share_passes_seen) begin
        share_passes_seen = scan_host_passes;
        share_pass_mark.push_back(cycle);
        share_pass_extra.push_back(share_extra_total);
      end
    end

    // a dropped row is no longer offered once the controller is busy
    if (cycle == read_drop_check && scan_ctrl_aged_valid) fail("offer kept after other work started");

    // offers; other work started before the first offer makes the scan drop the row
    busy_next = (ctrl_busy > 0) ? ctrl_busy - 1 : 0;
    if (scan_ctrl_aged_valid && ctrl_scan_aged_ready) begin
      offers++;
      if (!offers_open) begin
        fail("offer without an open step");
      end else if (scan_ctrl_aged_loc.stash != step_owner_stash ||
                   (step_owner_stash ? int'(scan_ctrl_aged_loc.stash_idx) != step_owner_addr
                                      : int'({scan_ctrl_aged_loc.bank, scan_ctrl_aged_loc.row})
                                        != step_owner_addr)) begin
        fail("offer names another row");
      end else if (!expect_offer[scan_ctrl_aged_loc.slot] || offered[scan_ctrl_aged_loc.slot]) begin
        fail($sformatf("offer of slot %0d, not aged or offered before", scan_ctrl_aged_loc.slot));
      end else begin
        offered[scan_ctrl_aged_loc.slot] = 1;
      end
      busy_next = $urandom_range(3, 30);
      if (share_on) share_extra += busy_next;
    end else if (cmd_start) begin
      // a row and the command that waits for it start at the same boundary
      cmd_len = back_to_back ? $urandom_range(5, 40) : $urandom_range(1, 20);
      row_len = rehash_rows ? $urandom_range(20, 120) : 0;
      if (cmd_len > share_cmd_max) share_cmd_max = cmd_len;
      if (row_len > share_row_max) share_row_max = row_len;
      busy_next = cmd_len + row_len;
      cmd_pending = 0;
      if (read_start && offers_open) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          if (expect_offer[s]) begin
            read_drops++;
            read_drop_check = cycle + 2;
            break;
          end
        end
      end
      offers_open = 0;
    end
    read_start = 0;

    @(posedge clk);
    ctrl_busy <= busy_next;
    cycle++;
  endtask

  initial begin
    int phase_cycles;

    host_scan_enable = 1'b0;
    host_scan_limit = 2'd1;
    host_scan_interval = 32'd0;
    host_scan_peek_valid = 1'b0;
    host_scan_peek_stash = 1'b0;
    host_scan_peek_addr = '0;
    em_res_s13 = '0;
    em_hitmem_wide_s13 = 1'b0;
    upd_hitmem_clr_valid = 1'b0;
    upd_hitmem_clr_loc = '0;
    upd_hitmem_clr_wide = 1'b0;
    ctrl_take = 1'b0;

    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // clear every slot so that the model knows the whole memory
    for (int a = 0; a < Rows; a++) begin
      for (int p = 0; p < 2; p++) begin
        @(negedge clk);
        upd_hitmem_clr_valid = 1'b1;
        upd_hitmem_clr_loc = '0;
        upd_hitmem_clr_loc.valid = 1'b1;
        {upd_hitmem_clr_loc.bank, upd_hitmem_clr_loc.row} = HitAddrW'(a);
        upd_hitmem_clr_loc.slot = EM_SLOT_IDX_W'(2 * p);
        upd_hitmem_clr_wide = 1'b1;
      end
      for (int s = 0; s < EM_SLOTS; s++) model_row[a][s] = 3'b000;
    end
    for (int i = 0; i < STASH_N; i++) begin
      @(negedge clk);
      upd_hitmem_clr_loc = '0;
      upd_hitmem_clr_loc.valid = 1'b1;
      upd_hitmem_clr_loc.stash = 1'b1;
      upd_hitmem_clr_loc.stash_idx = STASH_IDX_W'(i);
      upd_hitmem_clr_wide = 1'b0;
      model_stash[i] = 3'b000;
    end
    @(negedge clk);
    upd_hitmem_clr_valid = 1'b0;

    // phases: limit 1..3, interval, hit load, command load, slow acceptance
    for (int phase = 0; phase < 7; phase++) begin
      next_limit = (phase % 3) + 1;
      next_interval = (phase == 4) ? 40 : phase % 2;
      next_enable = 1;
      hit_percent = (phase == 3) ? 90 : 30;
      cmd_percent = (phase == 5) ? 20 : 2;
      accept_percent = (phase == 6) ? 10 : 70;
      phase_cycles = (phase == 4) ? 60000 : 120000;
      if (phase == 2) begin
        // a starved scan ages nothing
        hit_percent = 100;
        starved = 1;
        for (int c = 0; c < 2000; c++) run_cycle();
        starved = 0;
        starved_cycles += 2000;
        hit_percent = 30;
      end
      for (int c = 0; c < phase_cycles; c++) run_cycle();
      $display("phase %0d: limit %0d, %0d steps, %0d counted, %0d offers taken, passes %0d", phase,
               next_limit, steps, fresh_steps, offers, scan_host_passes);
    end

    // other work that starts as a step's read returns, at limit 1
    next_limit = 1;
    next_interval = 0;
    hit_percent = 10;
    cmd_percent = 2;
    accept_percent = 100;
    read_start_percent = 30;
    for (int c = 0; c < 20000; c++) run_cycle();
    read_start_percent = 0;
    $display("read-time work: %0d rows dropped before their first offer", read_drops);
    if (read_drops < 10) fail($sformatf("only %0d rows dropped by work that starts as the read returns", read_drops));

    // share of the scan: a pass under back-to-back commands, then with a rehash row before every command;
    // limit 3 keeps every idle slot at age 3
    for (int phase = 7; phase < 9; phase++) begin
      longint spent;
      longint bound;
      int extra;
      next_limit = 3;
      next_interval = (phase == 7) ? 12 : 3;
      hit_percent = 20;
      clear_percent = 0;
      accept_percent = 100;
      back_to_back = 1;
      rehash_rows = (phase == 8);
      share_cmd_max = 0;
      share_row_max = 0;
      share_extra = 0;
      share_extra_total = 0;
      share_last_step = -1;
      share_gap_max = 0;
      share_pass_mark.delete();
      share_pass_extra.delete();
      share_on = 1;
      share_passes_seen = scan_host_passes;
      while (share_pass_mark.size() < 2 && cycle < 40_000_000) run_cycle();
      share_on = 0;
      if (share_pass_mark.size() < 2) begin
        fail($sformatf("phase %0d: no whole pass under load", phase));
      end else begin
        spent = share_pass_mark[1] - share_pass_mark[0];
        extra = share_pass_extra[1] - share_pass_extra[0];
        bound = longint'(PassSteps) * (next_interval + share_cmd_max + share_row_max + StepSlack) + extra;
        $display(
            "phase %0d: pass in %0d cycles, bound %0d (interval %0d, longest command %0d, longest row %0d, removal and wait %0d), longest gap %0d",
            phase, spent, bound, next_interval, share_cmd_max, share_row_max, extra, share_gap_max);
        if (spent > bound) fail($sformatf("phase %0d: pass of %0d cycles over the bound", phase, spent));
      end
      back_to_back = 0;
      rehash_rows = 0;
      clear_percent = 3;
      cmd_percent = 2;
    end
    // without hits or clears every slot reaches age 3 and stays there
    next_limit = 3;
    next_interval = 0;
    hit_percent = 0;
    clear_percent = 0;
    cmd_percent = 0;
    accept_percent = 100;
    saturated = 0;
    begin
      int passes_from;
      passes_from = scan_host_passes;
      while (scan_host_passes < passes_from + 5 && cycle < 60_000_000) run_cycle();
    end
    $display("saturation: %0d steps of a slot at age 3", saturated);
    if (saturated < Rows * EM_SLOTS) fail($sformatf("only %0d steps of a slot at age 3", saturated));
    for (int a = 0; a < Rows; a++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        if (model_row[a][s] != 3'b110) begin
          fail($sformatf("row %0d slot %0d at %b after passes without hits", a, s, model_row[a][s]));
          break;
        end
      end
    end

    // drain
    next_enable = 0;
    hit_percent = 0;
    clear_percent = 0;
    cmd_percent = 0;
    accept_percent = 100;
    for (int c = 0; c < 400; c++) run_cycle();
    close_step_offers();

    if (scan_host_passes < 16'd4) fail($sformatf("only %0d passes", scan_host_passes));
    if (offers == 0) fail("no offer taken");
    if (peeks == 0) fail("no window read");
    $display("steps %0d, counted %0d, offers %0d, window reads %0d, passes %0d, saturated %0d", steps,
             fresh_steps, offers, peeks, scan_host_passes, saturated);
    if (fails != 0) begin
      $display("%0d failures", fails);
      $fatal(1, "scan test failed");
    end
    $display("PASS tb_upd_scan");
    $finish;
  end

endmodule
