module tb_tmem;
  import kc_pkg::*;

  localparam int SlotW = EM_SLOT_W;
  localparam int Slots = EM_SLOTS;
  localparam int Rows = EM_ROWS;
  localparam int RowW = EM_ROW_W;
  localparam int SubRows = Rows / 2;
  localparam int InitRows = INIT_SWEEP_ROWS;
  localparam int InitRowW = $clog2(InitRows);
  localparam int Latency = 3;
  localparam longint RandomCycles = 300000;
  localparam int HotRows = 8;
  localparam int MaxFailPrints = 20;

  // codeword: data in the low bits, 7 hamming bits, overall parity on top
  localparam int CwW = 111;
  localparam int HamW = CwW - SlotW - 1;
  localparam int HamLast = SlotW + HamW;

  typedef logic [SlotW-1:0] data_t;
  typedef logic [CwW-1:0] cw_t;
  typedef data_t [Slots-1:0] row_data_t;
  typedef cw_t [Slots-1:0] row_cw_t;

  typedef struct {
    data_t data;
    bit    fix;
    bit    err;
  } decoded_t;

  typedef struct {
    longint  due;
    int      row;
    bit      known;
    bit      read;
    row_cw_t cw;
  } expect_t;

  typedef enum {
    LKP_OFF,
    LKP_FIXED,
    LKP_RANDOM,
    LKP_HOT
  } lkp_mode_e;

  typedef enum {
    M_IDLE,
    M_READ,
    M_WRITE
  } model_state_e;

  // dut ports
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  logic                     init_busy = 1'b0;
  logic      [InitRowW-1:0] init_row = '0;
  logic                     lkp_valid = 1'b0;
  logic      [    RowW-1:0] lkp_row = '0;
  row_data_t                lkp_slots;
  logic      [   Slots-1:0] lkp_slot_err;
  logic      [   Slots-1:0] lkp_slot_fix;
  logic                     mnt_req = 1'b0;
  logic                     mnt_write = 1'b0;
  logic      [    RowW-1:0] mnt_row = '0;
  logic      [   Slots-1:0] mnt_wmask = '0;
  row_data_t                mnt_wdata = '0;
  logic                     mnt_gnt;
  logic                     mnt_rvalid;
  row_data_t                mnt_rdata;
  logic      [   Slots-1:0] mnt_rerr;
  logic      [   Slots-1:0] mnt_rfix;
  row_cw_t                  mnt_rraw;
  logic                     mnt_wdone;
  logic                     mnt_stall;
  logic                     inj_valid = 1'b0;
  logic      [         1:0] inj_slot = '0;
  cw_t                      inj_mask = '0;
  logic                     inj_ready;
  logic                     inj_taken;
  logic      [         2:0] lkp_ecc_fix_count;
  logic      [         2:0] lkp_ecc_err_count;
  logic      [         1:0] lkp_ecc_slot;
  logic      [    RowW-1:0] lkp_ecc_row;
  logic      [         2:0] mnt_ecc_fix_count;
  logic      [         2:0] mnt_ecc_err_count;
  logic      [         1:0] mnt_ecc_slot;
  logic      [    RowW-1:0] mnt_ecc_row;

  always #5 clk = ~clk;

  kc_tmem_bank #(
      .SLOT_W    (SlotW),
      .SLOTS     (Slots),
      .ROWS      (Rows),
      .SUB_BANKS (2),
      .INIT_ROW_W(InitRowW)
  ) u_dut (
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

  // results
  int n_pass = 0;
  int n_fail = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= MaxFailPrints) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // random numbers, xorshift on a fixed seed
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int rand_below(input int limit);
    return int'(rand32() % 32'(limit));
  endfunction

  function automatic data_t rand_data();
    return data_t'({rand32(), rand32(), rand32(), rand32()});
  endfunction

  function automatic row_data_t rand_row_data();
    row_data_t row;
    for (int s = 0; s < Slots; s++) begin
      row[s] = rand_data();
    end
    return row;
  endfunction

  // reference secded, written as an xor of hamming positions
  int data_pos[  SlotW];
  int pos_data[1<<HamW];

  function automatic void ref_tables();
    int position;
    position = 3;
    for (int p = 0; p < (1 << HamW); p++) begin
      pos_data[p] = -1;
    end
    for (int j = 0; j < SlotW; j++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      data_pos[j] = position;
      pos_data[position] = j;
      position++;
    end
  endfunction

  function automatic cw_t ref_encode(input data_t data);
    int  syndrome;
    cw_t cw;
    syndrome = 0;
    for (int j = 0; j < SlotW; j++) begin
      if (data[j]) begin
        syndrome ^= data_pos[j];
      end
    end
    cw = '0;
    cw[SlotW-1:0] = data;
    for (int i = 0; i < HamW; i++) begin
      cw[SlotW+i] = syndrome[i];
    end
    cw[CwW-1] = ^cw[CwW-2:0];
    return cw;
  endfunction

  function automatic decoded_t ref_decode(input cw_t cw);
    decoded_t result;
    int syndrome;
    syndrome = 0;
    for (int j = 0; j < SlotW; j++) begin
      if (cw[j]) begin
        syndrome ^= data_pos[j];
      end
    end
    for (int i = 0; i < HamW; i++) begin
      if (cw[SlotW+i]) begin
        syndrome ^= (1 << i);
      end
    end
    result.data = cw[SlotW-1:0];
    result.fix  = 1'b0;
    result.err  = 1'b0;
    if (^cw) begin
      if (syndrome > HamLast) begin
        result.err = 1'b1;
      end else begin
        result.fix = 1'b1;
        if (pos_data[syndrome] >= 0) begin
          result.data[pos_data[syndrome]] = ~result.data[pos_data[syndrome]];
        end
      end
    end else if (syndrome != 0) begin
      result.err = 1'b1;
    end
    return result;
  endfunction

  function automatic row_cw_t ref_encode_row(input row_data_t data);
    row_cw_t row;
    for (int s = 0; s < Slots; s++) begin
      row[s] = ref_encode(data[s]);
    end
    return row;
  endfunction

  function automatic bit same_sub(input int row_a, input int row_b);
    return (row_a % 2) == (row_b % 2);
  endfunction

  // expected bank state
  row_cw_t                  model_mem             [   Rows];
  bit                       model_known           [   Rows];
  model_state_e             model_state = M_IDLE;
  longint                   model_grant = 0;
  int                       model_wr_row = 0;
  logic         [Slots-1:0] model_wr_mask = '0;
  row_data_t                model_wr_data;
  row_cw_t                  model_wr_old;
  row_cw_t                  model_wr_new;
  bit                       model_wdone = 1'b0;
  expect_t                  lkp_expect            [      $];
  expect_t                  mnt_expect            [      $];

  // lookup results by issue cycle, for the directed checks
  bit                       lkp_log_on = 1'b0;
  row_data_t                lkp_log_data          [longint];

  // coverage of the cases the test must reach
  int                       cov_share = 0;
  int                       cov_fwd = 0;
  int                       cov_stall_read = 0;
  int                       cov_stall_write = 0;
  int                       cov_poison_kept = 0;
  int                       cov_fix_written = 0;
  int                       cov_inj = 0;
  int                       cov_lkp_err = 0;
  int                       cov_lkp_fix = 0;
  int                       cov_rmw_follow = 0;
  int                       unknown_nonzero = 0;
  int                       zero_reads = 0;
  int                       last_wr_row = -1;
  longint                   last_wdone = -10;

  // stimulus state
  lkp_mode_e                lkp_mode = LKP_OFF;
  int                       lkp_fixed_row = 0;
  longint                   lkp_burst_end = -1;
  int                       hot_row               [HotRows];
  bit                       init_go = 1'b0;
  int                       init_index = 0;
  longint                   init_end_cycle = -1;
  bit                       drv_req = 1'b0;
  bit                       drv_write = 1'b0;
  int                       drv_row = 0;
  logic         [Slots-1:0] drv_wmask = '0;
  row_data_t                drv_wdata = '0;
  bit                       inj_pending = 1'b0;
  int                       inj_pending_slot = 0;
  cw_t                      inj_pending_mask = '0;
  bit                       inj_seen = 1'b0;
  int                       inj_count = 0;
  longint                   last_grant_cycle = 0;
  longint                   last_write_cycle = 0;
  int                       last_waited = 0;

  function automatic void check_decoded(input row_cw_t cw, input row_data_t data,
                                        input logic [Slots-1:0] err, input logic [Slots-1:0] fix,
                                        input string what);
    decoded_t expect_slot;
    for (int s = 0; s < Slots; s++) begin
      expect_slot = ref_decode(cw[s]);
      check(err[s] == expect_slot.err, {what, " err"});
      check(fix[s] == expect_slot.fix, {what, " fix"});
      if (!expect_slot.err) begin
        check(data[s] == expect_slot.data, {what, " data"});
      end
    end
  endfunction

  function automatic void check_events(
      input row_cw_t cw, input int row, input logic [2:0] fix_count, input logic [2:0] err_count,
      input logic [1:0] slot, input logic [RowW-1:0] event_row, input string what);
    decoded_t expect_slot;
    int fixes;
    int errs;
    int first_fix;
    int first_err;
    fixes = 0;
    errs = 0;
    first_fix = -1;
    first_err = -1;
    for (int s = 0; s < Slots; s++) begin
      expect_slot = ref_decode(cw[s]);
      if (expect_slot.fix) begin
        fixes++;
        if (first_fix < 0) first_fix = s;
      end
      if (expect_slot.err) begin
        errs++;
        if (first_err < 0) first_err = s;
      end
    end
    check(int'(fix_count) == fixes, {what, " corrected count"});
    check(int'(err_count) == errs, {what, " uncorrectable count"});
    if (errs + fixes > 0) begin
      check(int'(slot) == ((errs > 0) ? first_err : first_fix), {what, " event slot"});
      check(int'(event_row) == row, {what, " event row"});
    end
  endfunction

  function automatic row_cw_t model_merge(input row_cw_t old, input logic [Slots-1:0] mask,
                                          input row_data_t data);
    row_cw_t  merged;
    decoded_t stored;
    for (int s = 0; s < Slots; s++) begin
      stored = ref_decode(old[s]);
      if (mask[s]) begin
        merged[s] = ref_encode(data[s]);
      end else if (stored.err) begin
        merged[s] = old[s];
        cov_poison_kept++;
      end else begin
        merged[s] = ref_encode(stored.data);
        if (stored.fix) cov_fix_written++;
      end
    end
    return merged;
  endfunction

  // model, one step per clock edge on the values of the cycle that ends there
  always @(posedge clk) begin
    bit           lkp_use;
    bit           port_ok_mnt;
    bit           port_ok_wr;
    bit           gnt_expect;
    bit           stall_expect;
    bit           merge_now;
    bit           lkp_due;
    bit           mnt_due;
    model_state_e state_next;
    expect_t      due;
    expect_t      entry;

    if (!rst_n) begin
      model_state = M_IDLE;
      model_wdone = 1'b0;
      lkp_expect.delete();
      mnt_expect.delete();
    end else begin
      lkp_use = lkp_valid && !init_busy;
      port_ok_mnt = !lkp_use || !same_sub(int'(mnt_row), int'(lkp_row)) || (mnt_row == lkp_row);
      port_ok_wr = !lkp_use || !same_sub(model_wr_row, int'(lkp_row)) ||
          (model_wr_row == int'(lkp_row));
      merge_now = (model_state == M_READ) && (cycle == model_grant + longint'(Latency));

      // lookup port output
      lkp_due = (lkp_expect.size() != 0) && (lkp_expect[0].due == cycle);
      if (lkp_due) begin
        due = lkp_expect.pop_front();
        if (due.known) begin
          check_decoded(due.cw, lkp_slots, lkp_slot_err, lkp_slot_fix, "lookup");
          for (int s = 0; s < Slots; s++) begin
            if (lkp_slot_err[s]) cov_lkp_err++;
            if (lkp_slot_fix[s]) cov_lkp_fix++;
          end
          check_events(due.cw, due.row, lkp_ecc_fix_count, lkp_ecc_err_count, lkp_ecc_slot,
                       lkp_ecc_row, "lookup");
        end
        if (lkp_log_on) begin
          lkp_log_data[cycle-longint'(Latency)] = lkp_slots;
        end
      end else begin
        check(lkp_ecc_fix_count == '0 && lkp_ecc_err_count == '0, "lookup events when idle");
      end

      // maintenance port output
      mnt_due = (mnt_expect.size() != 0) && (mnt_expect[0].due == cycle);
      if (mnt_due) begin
        due = mnt_expect.pop_front();
        check(mnt_rvalid == due.read, "read valid");
        if (due.known) begin
          if (due.read) begin
            check_decoded(due.cw, mnt_rdata, mnt_rerr, mnt_rfix, "read");
            check(mnt_rraw == due.cw, "read raw");
            if (mnt_rraw == '0 && mnt_rerr == '0 && mnt_rfix == '0) zero_reads++;
          end
          check_events(due.cw, due.row, mnt_ecc_fix_count, mnt_ecc_err_count, mnt_ecc_slot,
                       mnt_ecc_row, "maintenance");
        end else if (mnt_rraw != '0) begin
          unknown_nonzero++;
        end
      end else begin
        check(!mnt_rvalid, "read valid when idle");
        check(mnt_ecc_fix_count == '0 && mnt_ecc_err_count == '0, "maintenance events when idle");
      end

      // handshakes
      gnt_expect = !init_busy && (model_state == M_IDLE) && port_ok_mnt;
      stall_expect = (mnt_req && !init_busy && (model_state == M_IDLE) && !port_ok_mnt)
          || ((model_state == M_WRITE) && !port_ok_wr);
      if (mnt_req) begin
        check(mnt_gnt == gnt_expect, "grant");
      end
      check(mnt_stall == stall_expect, "stall");
      check(mnt_wdone == model_wdone, "write done");
      check(inj_ready == merge_now, "injection ready");
      check(inj_taken == (inj_valid && merge_now), "injection taken");
      if (mnt_req && !gnt_expect && !init_busy && model_state == M_IDLE) cov_stall_read++;
      if (model_state == M_WRITE && !port_ok_wr) cov_stall_write++;

      // state update
      state_next  = model_state;
      model_wdone = 1'b0;

      if (init_busy && init_row < InitRowW'(SubRows)) begin
        for (int sb = 0; sb < 2; sb++) begin
          model_mem[2*int'(init_row)+sb]   = '0;
          model_known[2*int'(init_row)+sb] = 1'b1;
        end
      end

      // write phase, before the lookup samples the row
      if (model_state == M_WRITE && port_ok_wr) begin
        model_mem[model_wr_row] = model_wr_new;
        model_wdone = 1'b1;
        state_next = M_IDLE;
        if (lkp_use && int'(lkp_row) == model_wr_row) cov_fwd++;
        last_wr_row = model_wr_row;
        last_wdone  = cycle + 1;
      end

      if (merge_now) begin
        model_wr_new = model_merge(model_wr_old, model_wr_mask, model_wr_data);
        if (inj_valid) begin
          model_wr_new[inj_slot] = model_wr_new[inj_slot] ^ inj_mask;
          inj_seen = 1'b1;
          cov_inj++;
        end
        state_next = M_WRITE;
      end

      if (lkp_use) begin
        entry.due = cycle + longint'(Latency);
        entry.row = int'(lkp_row);
        entry.known = model_known[lkp_row];
        entry.read = 1'b1;
        entry.cw = model_mem[lkp_row];
        lkp_expect.push_back(entry);
      end

      if (mnt_req && gnt_expect) begin
        entry.due = cycle + longint'(Latency);
        entry.row = int'(mnt_row);
        entry.known = model_known[mnt_row];
        entry.read = !mnt_write;
        entry.cw = model_mem[mnt_row];
        mnt_expect.push_back(entry);
        if (lkp_use && mnt_row == lkp_row) cov_share++;
        if (mnt_write) begin
          state_next = M_READ;
          model_grant = cycle;
          model_wr_row = int'(mnt_row);
          model_wr_mask = mnt_wmask;
          model_wr_data = mnt_wdata;
          model_wr_old = model_mem[mnt_row];
          if (last_wdone == cycle && last_wr_row == int'(mnt_row)) cov_rmw_follow++;
        end
      end

      model_state = state_next;
    end
    cycle <= cycle + 1;
  end

  // port drivers, on the falling edge
  always @(negedge clk) begin
    mnt_req   = drv_req;
    mnt_write = drv_write;
    mnt_row   = RowW'(drv_row);
    mnt_wmask = drv_wmask;
    mnt_wdata = drv_wdata;

    if (init_go && init_index < InitRows) begin
      init_busy = 1'b1;
      init_row  = InitRowW'(init_index);
      init_index++;
    end else if (init_busy) begin
      init_busy = 1'b0;
      init_end_cycle = cycle;
    end

    if (lkp_burst_end >= 0 && cycle >= lkp_burst_end) begin
      lkp_mode = LKP_HOT;
      lkp_burst_end = -1;
    end

    if (init_busy) begin
      lkp_valid = 1'b0;
    end else begin
      unique case (lkp_mode)
        LKP_FIXED: begin
          lkp_valid = 1'b1;
          lkp_row   = RowW'(lkp_fixed_row);
        end
        LKP_RANDOM: begin
          lkp_valid = 1'b1;
          lkp_row   = RowW'(rand_below(Rows));
        end
        LKP_HOT: begin
          lkp_valid = 1'b1;
          lkp_row = (rand_below(2) == 0) ? RowW'(hot_row[rand_below(HotRows)]) :
              RowW'(rand_below(Rows));
        end
        default: lkp_valid = 1'b0;
      endcase
    end

    if (inj_seen) begin
      inj_seen  = 1'b0;
      inj_valid = 1'b0;
      inj_count++;
    end else if (inj_pending && !inj_valid) begin
      inj_pending = 1'b0;
      inj_valid   = 1'b1;
      inj_slot    = 2'(inj_pending_slot);
      inj_mask    = inj_pending_mask;
    end
  end

  // sequencing helpers, each entered and left just after a rising edge
  // the drivers apply their requests at the next falling edge
  task automatic mnt_request(input bit write, input int row, input logic [Slots-1:0] mask,
                             input row_data_t data);
    drv_req   = 1'b1;
    drv_write = write;
    drv_row   = row;
    drv_wmask = mask;
    drv_wdata = data;
  endtask

  // waits up to limit cycles for the grant, and drops the request when granted
  task automatic wait_grant(input int limit, output bit granted);
    granted = 1'b0;
    last_waited = 0;
    while (!granted && last_waited < limit) begin
      @(posedge clk);
      if (mnt_gnt) begin
        granted = 1'b1;
        last_grant_cycle = cycle;
        drv_req = 1'b0;
      end else begin
        last_waited++;
      end
    end
  endtask

  task automatic mnt_issue(input bit write, input int row, input logic [Slots-1:0] mask,
                           input row_data_t data);
    bit granted;
    mnt_request(write, row, mask, data);
    wait_grant(1 << 20, granted);
    check(granted, "request granted");
  endtask

  task automatic read_row(input int row, output row_data_t data, output logic [Slots-1:0] err,
                          output logic [Slots-1:0] fix, output row_cw_t raw);
    mnt_issue(1'b0, row, '0, '0);
    while (cycle != last_grant_cycle + longint'(Latency)) begin
      @(posedge clk);
    end
    check(mnt_rvalid, "directed read valid");
    data = mnt_rdata;
    err  = mnt_rerr;
    fix  = mnt_rfix;
    raw  = mnt_rraw;
  endtask

  task automatic wait_wdone(input int limit, output bit done);
    int waited;
    done   = 1'b0;
    waited = 0;
    while (!done && waited < limit) begin
      @(posedge clk);
      if (mnt_wdone) begin
        done = 1'b1;
        last_write_cycle = cycle - 1;
      end
      waited++;
    end
  endtask

  task automatic write_row(input int row, input logic [Slots-1:0] mask, input row_data_t data);
    bit done;
    mnt_issue(1'b1, row, mask, data);
    wait_wdone(1 << 20, done);
    check(done, "directed write done");
  endtask

  task automatic arm_injection(input int slot, input cw_t mask);
    inj_pending_slot = slot;
    inj_pending_mask = mask;
    inj_pending = 1'b1;
  endtask

  task automatic set_lookups(input lkp_mode_e mode, input int row);
    lkp_mode = mode;
    lkp_fixed_row = row;
    // the driver picks the mode up at the next falling edge
    @(posedge clk);
  endtask

  function automatic cw_t bit_mask(input int position);
    cw_t mask;
    mask = '0;
    mask[position] = 1'b1;
    return mask;
  endfunction

  // directed: random contents before the sweep, so the sweep check below can fail
  task automatic test_before_sweep();
    for (int r = 0; r < 32; r++) begin
      mnt_issue(1'b0, r, '0, '0);
    end
    repeat (Latency + 1) @(posedge clk);
    check(unknown_nonzero > 0, "random contents before the sweep");
  endtask

  // directed: a request held over the sweep is granted in the first cycle after it
  task automatic test_sweep();
    bit granted;
    init_go = 1'b1;
    mnt_request(1'b0, 7, '0, '0);
    wait_grant(InitRows + 8, granted);
    check(granted, "grant after the sweep");
    check(last_grant_cycle == init_end_cycle, "grant in the first cycle after the sweep");
    repeat (Latency + 1) @(posedge clk);
  endtask

  // directed: every row reads back as clean zero, under random lookups
  task automatic test_readback();
    int zero_before;
    zero_before = zero_reads;
    set_lookups(LKP_RANDOM, 0);
    for (int r = 0; r < Rows; r++) begin
      mnt_issue(1'b0, r, '0, '0);
    end
    repeat (Latency + 1) @(posedge clk);
    check(zero_reads - zero_before == Rows, "every row clean zero after the sweep");
  endtask

  // directed: back-to-back read-modify-writes of one row
  task automatic test_back_to_back(input int row);
    row_data_t             data        [6];
    row_data_t             expect_data;
    row_data_t             got;
    logic      [Slots-1:0] err;
    logic      [Slots-1:0] fix;
    row_cw_t               raw;
    bit                    done;
    hot_row[1] = row;
    set_lookups(LKP_HOT, 0);
    for (int n = 0; n < 6; n++) begin
      data[n] = rand_row_data();
    end
    for (int s = 0; s < Slots; s++) begin
      mnt_issue(1'b1, row, Slots'(1 << s), data[s]);
    end
    mnt_issue(1'b1, row, 4'b0011, data[4]);
    mnt_issue(1'b1, row, 4'b0110, data[5]);
    wait_wdone(1 << 20, done);
    check(done, "last back-to-back write done");
    expect_data = {data[3][3], data[5][2], data[5][1], data[4][0]};
    read_row(row, got, err, fix, raw);
    check(err == '0 && fix == '0, "back-to-back writes clean");
    check(got == expect_data, "back-to-back writes all kept");
    check(raw == ref_encode_row(expect_data), "back-to-back writes encoded");
  endtask

  // directed: same-row read share and a blocked read of another row
  task automatic test_share(input int row);
    bit granted;
    set_lookups(LKP_FIXED, row);
    mnt_request(1'b0, row, '0, '0);
    wait_grant(4, granted);
    check(granted && last_waited == 0, "same-row read granted at once");
    mnt_request(1'b0, (row + 2) % Rows, '0, '0);
    wait_grant(24, granted);
    check(!granted, "other row of a busy sub-bank waits");
    lkp_fixed_row = (row + 1) % Rows;
    wait_grant(4, granted);
    check(granted, "read granted once the sub-bank is free");
    repeat (Latency + 1) @(posedge clk);
  endtask

  // directed: a write forwards its row to the lookup of the same cycle
  task automatic test_forward(input int row);
    row_data_t             old_data;
    row_data_t             new_data;
    row_data_t             update;
    logic      [Slots-1:0] err;
    logic      [Slots-1:0] fix;
    row_cw_t               raw;
    bit                    granted;
    bit                    done;
    longint                grant_cycle;
    longint                write_cycle;
    int                    other;
    int                    blocker;

    read_row(row, old_data, err, fix, raw);
    update = rand_row_data();
    new_data = old_data;
    new_data[1] = update[1];
    check(err == '0 && fix == '0, "forward row clean");
    lkp_log_data.delete();
    lkp_log_on = 1'b1;
    set_lookups(LKP_FIXED, row);
    mnt_issue(1'b1, row, 4'b0010, update);
    grant_cycle = last_grant_cycle;
    wait_wdone(64, done);
    write_cycle = last_write_cycle;
    check(done && write_cycle == grant_cycle + longint'(Latency) + 1,
          "same-row write goes at once");
    repeat (Latency + 2) @(posedge clk);
    check(lkp_log_data.exists(write_cycle) && lkp_log_data[write_cycle] == new_data,
          "lookup in the write cycle sees the new row");
    check(lkp_log_data.exists(write_cycle - 1) && lkp_log_data[write_cycle-1] == old_data,
          "lookup before the write sees the old row");
    check(lkp_log_data.exists(write_cycle + 1) && lkp_log_data[write_cycle+1] == new_data,
          "lookup after the write sees the new row");

    // write phase held off by lookups on another row of its sub-bank
    other   = (row + 1) % Rows;
    blocker = (other + 2) % Rows;
    update  = rand_row_data();
    read_row(other, old_data, err, fix, raw);
    check(err == '0 && fix == '0 && raw == ref_encode_row(old_data), "held write row clean");
    new_data = old_data;
    new_data[2] = update[2];
    mnt_request(1'b1, other, 4'b0100, update);
    wait_grant(4, granted);
    check(granted, "write to the free sub-bank granted");
    lkp_fixed_row = blocker;
    wait_wdone(24, done);
    check(!done, "write phase waits for its sub-bank");
    lkp_fixed_row = other;
    wait_wdone(4, done);
    write_cycle = last_write_cycle;
    check(done, "write phase goes on the same row");
    repeat (Latency + 2) @(posedge clk);
    check(lkp_log_data.exists(write_cycle) && lkp_log_data[write_cycle] == new_data,
          "held write forwards to the lookup");
    lkp_log_on = 1'b0;
    lkp_log_data.delete();
  endtask

  // directed: poison rule and write-back of corrected neighbours
  task automatic test_poison(input int row);
    row_data_t             base;
    row_data_t             update;
    row_data_t             got;
    logic      [Slots-1:0] err;
    logic      [Slots-1:0] fix;
    row_cw_t               raw;
    cw_t                   poisoned;
    cw_t                   double_mask;
    int                    bit_a;
    int                    bit_b;
    int                    bit_c;
    int                    taken;

    set_lookups(LKP_HOT, 0);
    hot_row[0] = row;
    base = rand_row_data();
    write_row(row, 4'b1111, base);

    // double-bit error into slot 1 while slot 0 is written
    bit_a = rand_below(CwW);
    bit_b = (bit_a + 1 + rand_below(CwW - 1)) % CwW;
    double_mask = bit_mask(bit_a) | bit_mask(bit_b);
    poisoned = ref_encode(base[1]) ^ double_mask;
    taken = inj_count;
    arm_injection(1, double_mask);
    update  = rand_row_data();
    base[0] = update[0];
    write_row(row, 4'b0001, update);
    @(posedge clk);
    check(inj_count == taken + 1, "double-bit injection taken");
    read_row(row, got, err, fix, raw);
    check(err == 4'b0010 && fix == '0, "injected slot uncorrectable");
    check(raw[1] == poisoned, "injected slot stored as flipped");
    check(got[0] == base[0] && got[2] == base[2] && got[3] == base[3], "row around the poison");

    // single-bit error into slot 3 while slot 0 is written
    bit_c = rand_below(CwW);
    taken = inj_count;
    arm_injection(3, bit_mask(bit_c));
    update  = rand_row_data();
    base[0] = update[0];
    write_row(row, 4'b0001, update);
    @(posedge clk);
    check(inj_count == taken + 1, "single-bit injection taken");
    read_row(row, got, err, fix, raw);
    check(err == 4'b0010 && fix == 4'b1000, "single-bit slot corrected");
    check(got[3] == base[3], "single-bit slot data");
    check(raw[3] == (ref_encode(base[3]) ^ bit_mask(bit_c)), "single-bit slot stored flipped");
    check(raw[1] == poisoned, "poison kept by the first neighbour write");

    // neighbour write: poison stays, correctable slot goes back clean
    update  = rand_row_data();
    base[2] = update[2];
    write_row(row, 4'b0100, update);
    read_row(row, got, err, fix, raw);
    check(err == 4'b0010, "poisoned slot still uncorrectable");
    check(raw[1] == poisoned, "poisoned slot written back raw");
    check(fix == '0, "corrected slot written back clean");
    check(raw[3] == ref_encode(base[3]), "corrected slot re-encoded");
    check(got[0] == base[0] && got[2] == base[2] && got[3] == base[3],
          "row after the neighbour write");

    // injection into the slot being written
    update  = rand_row_data();
    base[2] = update[2];
    arm_injection(2, bit_mask(rand_below(CwW)));
    write_row(row, 4'b0100, update);
    read_row(row, got, err, fix, raw);
    check(fix == 4'b0100 && got[2] == base[2], "injection into a written slot");

    // a full-row write replaces the poisoned slot
    base = rand_row_data();
    write_row(row, 4'b1111, base);
    read_row(row, got, err, fix, raw);
    check(err == '0 && fix == '0 && got == base, "full write clears the row");
  endtask

  // random traffic with lookups in every cycle
  task automatic test_random();
    longint stop_cycle;
    int     row;
    int     pick;
    cw_t    mask;
    int     bit_a;
    for (int h = 0; h < HotRows; h++) begin
      hot_row[h] = rand_below(Rows);
    end
    set_lookups(LKP_HOT, 0);
    stop_cycle = cycle + RandomCycles;
    while (cycle < stop_cycle) begin
      // short bursts of lookups on one hot row
      if (lkp_burst_end < 0 && rand_below(100) == 0) begin
        lkp_fixed_row = hot_row[rand_below(HotRows)];
        lkp_burst_end = cycle + 64'(4 + rand_below(40));
        lkp_mode = LKP_FIXED;
      end

      row  = (rand_below(10) < 7) ? hot_row[rand_below(HotRows)] : rand_below(Rows);
      pick = rand_below(100);
      if (pick < 45) begin
        mnt_issue(1'b0, row, '0, '0);
      end else begin
        if (rand_below(10) == 0 && !inj_pending && !inj_valid) begin
          bit_a = rand_below(CwW);
          mask  = bit_mask(bit_a);
          if (rand_below(2) == 0) mask = mask | bit_mask((bit_a + 1 + rand_below(CwW - 1)) % CwW);
          arm_injection(rand_below(Slots), mask);
        end
        mnt_issue(1'b1, row, Slots'(1 + rand_below(15)), rand_row_data());
      end
      if (rand_below(5) == 0) begin
        repeat (rand_below(4)) @(posedge clk);
      end
    end
    lkp_burst_end = -1;
    lkp_mode = LKP_OFF;
    repeat (16) @(posedge clk);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = rng_state ^ 64'(seed);
    end
    ref_tables();
    for (int h = 0; h < HotRows; h++) begin
      hot_row[h] = 8 * h;
    end

    // reset with a falling edge before the first clock edge
    #1 rst_n <= 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_before_sweep();
    test_sweep();
    test_readback();
    test_back_to_back(36);
    test_share(100);
    test_forward(200);
    test_poison(300);
    test_random();

    check(cov_share > 0, "coverage: same-row read share");
    check(cov_fwd > 0, "coverage: write forwarded to a lookup");
    check(cov_stall_read > 0, "coverage: request stalled by a lookup");
    check(cov_stall_write > 0, "coverage: write phase stalled by a lookup");
    check(cov_poison_kept > 0, "coverage: uncorrectable neighbour kept raw");
    check(cov_fix_written > 0, "coverage: correctable neighbour written back");
    check(cov_inj > 0, "coverage: injection");
    check(cov_lkp_err > 0, "coverage: lookup of an uncorrectable slot");
    check(cov_lkp_fix > 0, "coverage: lookup of a correctable slot");
    check(cov_rmw_follow > 0, "coverage: write granted right after a write of its row");
    check(lkp_expect.size() == 0 && mnt_expect.size() == 0, "every expected result seen");

    $display("coverage: share %0d forward %0d read stall %0d write stall %0d poison %0d fix %0d",
             cov_share, cov_fwd, cov_stall_read, cov_stall_write, cov_poison_kept, cov_fix_written);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) begin
      $fatal(1, "tmem bank test failed");
    end
    $finish;
  end

endmodule
