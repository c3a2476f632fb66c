  // reference state: rows written so far and the error kind of each slot (0 clean, 1 single, 2 double)
  typedef int kinds_t[SLOTS_MAX];

  row_bits_t model_row [int];
  kinds_t    model_kind[int];
  crc32_ref  crc = new();

  function automatic logic [ACL_SLOT_W-1:0] slot_bits(input row_bits_t row, input int t, input int s);
    logic [ACL_SLOT_W-1:0] value;
    value = '0;
    for (int i = 0; i < geom(t).slot_w; i++) value[i] = row[s*geom(t).slot_w+i];
    return value;
  endfunction

  function automatic int row_key(input int t, input int b, input int row);
    return (t << 24) | (b << 16) | row;
  endfunction

  // generic access to the engine-side ports
  function automatic bit port_gnt(input int t, input int b);
    unique case (t)
      0: return tmem_upd_em_mnt_gnt[b];
      1: return tmem_upd_l2_mnt_gnt[b];
      2: return tmem_upd_l3_mnt_gnt[b];
      3: return tmem_upd_vrf_mnt_gnt[b];
      default: return tmem_upd_acl_mnt_gnt[b];
    endcase
  endfunction

  function automatic bit port_rvalid(input int t, input int b);
    unique case (t)
      0: return tmem_upd_em_mnt_rvalid[b];
      1: return tmem_upd_l2_mnt_rvalid[b];
      2: return tmem_upd_l3_mnt_rvalid[b];
      3: return tmem_upd_vrf_mnt_rvalid[b];
      default: return tmem_upd_acl_mnt_rvalid[b];
    endcase
  endfunction

  function automatic bit port_wdone(input int t, input int b);
    unique case (t)
      0: return tmem_upd_em_mnt_wdone[b];
      1: return tmem_upd_l2_mnt_wdone[b];
      2: return tmem_upd_l3_mnt_wdone[b];
      3: return tmem_upd_vrf_mnt_wdone[b];
      default: return tmem_upd_acl_mnt_wdone[b];
    endcase
  endfunction

  // the engine side of every bank stays silent while the audit holds the ports
  always @(posedge clk) begin
    if (rst_n && active) begin
      for (int t = 0; t < TABLES; t++) begin
        for (int b = 0; b < geom(t).banks; b++) begin
          if (port_gnt(t, b) || port_rvalid(t, b) || port_wdone(t, b)) begin
            $error("%s bank %0d answered the engine side during an audit", geom(t).name, b);
            errors++;
          end
        end
      end
    end
  end

  task automatic port_read_data(input int t, input int b, output row_bits_t data,
                                output logic [SLOTS_MAX-1:0] err, output logic [SLOTS_MAX-1:0] fix);
    unique case (t)
      0: begin
        data = ROW_BITS'(tmem_all_em_mnt_rdata[b]);
        err  = SLOTS_MAX'(tmem_all_em_mnt_rerr[b]);
        fix  = SLOTS_MAX'(tmem_all_em_mnt_rfix[b]);
      end
      1: begin
        data = ROW_BITS'(tmem_all_l2_mnt_rdata[b]);
        err  = SLOTS_MAX'(tmem_all_l2_mnt_rerr[b]);
        fix  = SLOTS_MAX'(tmem_all_l2_mnt_rfix[b]);
      end
      2: begin
        data = ROW_BITS'(tmem_all_l3_mnt_rdata[b]);
        err  = SLOTS_MAX'(tmem_all_l3_mnt_rerr[b]);
        fix  = SLOTS_MAX'(tmem_all_l3_mnt_rfix[b]);
      end
      3: begin
        data = ROW_BITS'(tmem_all_vrf_mnt_rdata[b]);
        err  = SLOTS_MAX'(tmem_all_vrf_mnt_rerr[b]);
        fix  = SLOTS_MAX'(tmem_all_vrf_mnt_rfix[b]);
      end
      default: begin
        data = ROW_BITS'(tmem_all_acl_mnt_rdata[b]);
        err  = SLOTS_MAX'(tmem_all_acl_mnt_rerr[b]);
        fix  = SLOTS_MAX'(tmem_all_acl_mnt_rfix[b]);
      end
    endcase
  endtask

  task automatic drive_req(input int t, input int b, input bit req, input bit write, input int row,
                           input row_bits_t data, input logic [SLOTS_MAX-1:0] wmask);
    unique case (t)
      0: begin
        upd_tmem_em_mnt_req[b]   = req;
        upd_tmem_em_mnt_write[b] = write;
        upd_tmem_em_mnt_row[b]   = EM_ROW_W'(row);
        upd_tmem_em_mnt_wmask[b] = EM_SLOTS'(wmask);
        upd_tmem_em_mnt_wdata[b] = data[$bits(kc_em_row_t)-1:0];
      end
      1: begin
        upd_tmem_l2_mnt_req[b]   = req;
        upd_tmem_l2_mnt_write[b] = write;
        upd_tmem_l2_mnt_row[b]   = L2_ROW_W'(row);
        upd_tmem_l2_mnt_wmask[b] = L2_PIVOTS'(wmask);
        upd_tmem_l2_mnt_wdata[b] = data[$bits(kc_lpm_l2_row_t)-1:0];
      end
      2: begin
        upd_tmem_l3_mnt_req[b]   = req;
        upd_tmem_l3_mnt_write[b] = write;
        upd_tmem_l3_mnt_row[b]   = L3_ROW_W'(row);
        upd_tmem_l3_mnt_wmask[b] = L3_SLOTS'(wmask);
        upd_tmem_l3_mnt_wdata[b] = data[$bits(kc_lpm_l3_row_t)-1:0];
      end
      3: begin
        upd_tmem_vrf_mnt_req[b]   = req;
        upd_tmem_vrf_mnt_write[b] = write;
        upd_tmem_vrf_mnt_row[b]   = VRF_W'(row);
        upd_tmem_vrf_mnt_wmask[b] = VRF_FAMILIES'(wmask);
        upd_tmem_vrf_mnt_wdata[b] = data[$bits(kc_lpm_vrf_row_t)-1:0];
      end
      default: begin
        upd_tmem_acl_mnt_req[b]   = req;
        upd_tmem_acl_mnt_write[b] = write;
        upd_tmem_acl_mnt_row[b]   = ACL_ROW_W'(row);
        upd_tmem_acl_mnt_wmask[b] = ACL_SLOTS'(wmask);
        upd_tmem_acl_mnt_wdata[b] = data[$bits(kc_acl_row_t)-1:0];
      end
    endcase
  endtask

  task automatic drive_inj(input int t, input int b, input bit valid, input int slot,
                           input cw_bits_t mask);
    unique case (t)
      0: begin
        em_inj_valid[b] = valid;
        em_inj_slot[b]  = $bits(em_inj_slot[b])'(slot);
        em_inj_mask[b]  = $bits(em_inj_mask[b])'(mask);
      end
      1: begin
        l2_inj_valid[b] = valid;
        l2_inj_slot[b]  = $bits(l2_inj_slot[b])'(slot);
        l2_inj_mask[b]  = $bits(l2_inj_mask[b])'(mask);
      end
      2: begin
        l3_inj_valid[b] = valid;
        l3_inj_slot[b]  = $bits(l3_inj_slot[b])'(slot);
        l3_inj_mask[b]  = $bits(l3_inj_mask[b])'(mask);
      end
      3: begin
        vrf_inj_valid[b] = valid;
        vrf_inj_slot[b]  = $bits(vrf_inj_slot[b])'(slot);
        vrf_inj_mask[b]  = $bits(vrf_inj_mask[b])'(mask);
      end
      default: begin
        acl_inj_valid[b] = valid;
        acl_inj_slot[b]  = $bits(acl_inj_slot[b])'(slot);
        acl_inj_mask[b]  = $bits(acl_inj_mask[b])'(mask);
      end
    endcase
  endtask

  task automatic idle_ports();
    for (int t = 0; t < TABLES; t++) begin
      for (int b = 0; b < geom(t).banks; b++) begin
        drive_req(t, b, 1'b0, 1'b0, 0, '0, '0);
        drive_inj(t, b, 1'b0, 0, '0);
      end
    end
  endtask

  // the grant depends on the row just driven, so it is sampled a moment later
  task automatic wait_gnt(input int t, input int b);
    int n;
    n = 0;
    #1;
    while (!port_gnt(t, b)) begin
      @(negedge clk);
      #1;
      n++;
      if (n > WaitLimit) $fatal(1, "no grant from %s bank %0d", geom(t).name, b);
    end
  endtask

  // one row write through the engine side, optionally with a flipped codeword bit or two
  task automatic row_write(input int t, input int b, input int row, input row_bits_t data,
                           input logic [SLOTS_MAX-1:0] wmask, input int inj_kind,
                           input int inj_slot);
    cw_bits_t mask;
    int       bit_a;
    int       bit_b;
    int       key;
    int       n;
    mask  = '0;
    bit_a = $urandom_range(geom(t).cw_w - 1);
    bit_b = (bit_a + 1 + $urandom_range(geom(t).cw_w - 2)) % geom(t).cw_w;
    mask[bit_a] = 1'b1;
    if (inj_kind == 2) mask[bit_b] = 1'b1;

    @(negedge clk);
    drive_req(t, b, 1'b1, 1'b1, row, data, wmask);
    drive_inj(t, b, inj_kind != 0, inj_slot, mask);
    wait_gnt(t, b);
    @(negedge clk);
    drive_req(t, b, 1'b0, 1'b0, 0, '0, '0);
    n = 0;
    while (!port_wdone(t, b)) begin
      @(negedge clk);
      n++;
      if (n > WaitLimit) $fatal(1, "no write done from %s bank %0d", geom(t).name, b);
    end
    drive_inj(t, b, 1'b0, 0, '0);

    key = row_key(t, b, row);
    if (!model_row.exists(key)) begin
      model_row[key] = '0;
      for (int s = 0; s < SLOTS_MAX; s++) model_kind[key][s] = 0;
    end
    for (int s = 0; s < geom(t).slots; s++) begin
      if (wmask[s]) begin
        for (int i = 0; i < geom(t).slot_w; i++) begin
          model_row[key][s*geom(t).slot_w+i] = data[s*geom(t).slot_w+i];
        end
        model_kind[key][s] = 0;
      end else if (model_kind[key][s] == 1) begin
        model_kind[key][s] = 0;
      end
    end
    if (inj_kind != 0) model_kind[key][inj_slot] = inj_kind;
  endtask

  task automatic row_read(input int t, input int b, input int row, output row_bits_t data,
                          output logic [SLOTS_MAX-1:0] err, output logic [SLOTS_MAX-1:0] fix);
    int n;
    @(negedge clk);
    drive_req(t, b, 1'b1, 1'b0, row, '0, '0);
    wait_gnt(t, b);
    @(negedge clk);
    drive_req(t, b, 1'b0, 1'b0, 0, '0, '0);
    n = 0;
    while (!port_rvalid(t, b)) begin
      @(negedge clk);
      n++;
      if (n > WaitLimit) $fatal(1, "no read data from %s bank %0d", geom(t).name, b);
    end
    port_read_data(t, b, data, err, fix);
  endtask

  // random slot with a state mix that includes a few pending entries
  function automatic row_bits_t random_row(input int t);
    row_bits_t row;
    int        w;
    int        pick;
    w = geom(t).slot_w;
    for (int i = 0; i < ROW_BITS / 32 + 1; i++) begin
      row[i*32+:32] = $urandom();
    end
    row = row & ((ROW_BITS'(1) << (w * geom(t).slots)) - 1);
    for (int s = 0; s < geom(t).slots; s++) begin
      pick = $urandom_range(99);
      if ((t == 1) || (t == 3)) begin
        row[s*w+w-1] = (pick < 70);
      end else begin
        row[s*w+w-1-:2] = (pick < 35) ? ST_EMPTY : (pick < 92) ? ST_VALID :
            (pick < 96) ? ST_PEND_ADD : ST_PEND_DEL;
      end
    end
    return row;
  endfunction

  // l3 rows are filled and audited in full only below L3_SPAN, to keep the run short
  function automatic int span_last(input int t);
    return (t == 2) ? L3_SPAN - 1 : geom(t).rows - 1;
  endfunction

  task automatic fill_table(input int t, input int rows, input int error_percent);
    int        b;
    int        row;
    int        key;
    int        kind;
    int        slot;
    int        clean[$];
    row_bits_t data;
    for (int n = 0; n < rows; n++) begin
      do begin
        b   = $urandom_range(geom(t).banks - 1);
        row = $urandom_range(span_last(t));
      end while (model_row.exists(row_key(t, b, row)));
      key  = row_key(t, b, row);
      data = random_row(t);
      kind = ($urandom_range(99) < error_percent) ? 1 + $urandom_range(1) : 0;
      row_write(t, b, row, data, '1, kind, $urandom_range(geom(t).slots - 1));

      // a second error in the row, on top of a kept uncorrectable one
      if ((kind == 2) && ($urandom_range(99) < 50)) begin
        clean.delete();
        for (int s = 0; s < geom(t).slots; s++) begin
          if (model_kind[key][s] != 2) clean.push_back(s);
        end
        slot = clean[$urandom_range(clean.size() - 1)];
        data = random_row(t);
        row_write(t, b, row, data, SLOTS_MAX'(1) << slot, 1 + $urandom_range(1), slot);
      end
    end
  endtask

  // whole rows of live l3 routes above the random span, in both halves
  task automatic fill_l3_live(input int first, input int rows);
    row_bits_t data;
    int        w;
    w = L3_SLOT_W;
    for (int row = first; row < first + rows; row++) begin
      for (int h = 0; h < L3_HALVES; h++) begin
        data = random_row(2);
        for (int s = 0; s < L3_SLOTS; s++) data[s*w+w-1-:2] = ST_VALID;
        row_write(2, h, row, data, '1, 0, 0);
      end
    end
  endtask

  // a row that holds written data, so that short ranges are not empty
  function automatic int pick_row(input int t);
    int rows[$];
    foreach (model_row[key]) begin
      if ((key >> 24) == t) rows.push_back(key & 16'hffff);
    end
    return rows[$urandom_range(rows.size() - 1)];
  endfunction

  // digest, counts and scrub of the reference
  function automatic bit orphan(input int t, input int key, input int s);
    return (t == 0) && (model_kind[key][s] != 2) && (model_kind[key][s^1] == 2) &&
        em_pair_half(model_row[key], s);
  endfunction

  function automatic bit in_range(input int t, input int key, input int first, input int last);
    int row;
    row = key & 16'hffff;
    return ((key >> 24) == t) && (row >= first) && (row <= last);
  endfunction

  function automatic kc_audit_result_t expected(input int t, input int first, input int last);
    kc_audit_result_t r;
    byte unsigned     data[$];
    int               live;
    int               fix;
    int               err;
    bit        [31:0] sum;
    live = 0;
    fix  = 0;
    err  = 0;
    sum  = '0;
    foreach (model_row[key]) begin
      if (in_range(t, key, first, last)) begin
        for (int s = 0; s < geom(t).slots; s++) begin
          if (model_kind[key][s] == 1) fix++;
          if (model_kind[key][s] == 2) err++;
          if ((model_kind[key][s] != 2) && slot_valid(t, model_row[key], s) && !orphan(t, key, s)) begin
            to_bytes(fields_of(t, model_row[key], s), geom(t).digest_bytes, data);
            sum = sum + crc.bytes(data);
            live++;
          end
        end
      end
    end
    r.crc_sum = sum;
    r.live_count = (live > 65535) ? 16'hffff : 16'(live);
    r.corrected = (fix > 255) ? 8'hff : 8'(fix);
    r.uncorrectable = (err > 255) ? 8'hff : 8'(err);
    return r;
  endfunction

  task automatic scrub_model(input int t, input int first, input int last);
    bit clear[SLOTS_MAX];
    int w;
    w = geom(t).slot_w;
    foreach (model_row[key]) begin
      if (in_range(t, key, first, last)) begin
        for (int s = 0; s < geom(t).slots; s++) begin
          clear[s] = geom(t).clearable && ((model_kind[key][s] == 2) || orphan(t, key, s));
        end
        for (int s = 0; s < geom(t).slots; s++) begin
          if (model_kind[key][s] == 1) model_kind[key][s] = 0;
          if (clear[s]) begin
            for (int i = 0; i < w; i++) model_row[key][s*w+i] = 1'b0;
            model_kind[key][s] = 0;
          end
        end
      end
    end
  endtask

  task automatic run_audit(input int t, input int first, input int last, input bit check_only,
                           output kc_rcode_e c, output kc_audit_result_t r, output bit acl_valid);
    kc_audit_range_t range;
    int              n;
    range = '0;
    range.first_row = AUDIT_ROW_IDX_W'(first);
    range.last_row = AUDIT_ROW_IDX_W'(last);
    @(negedge clk);
    hdr.opcode = OP_AUDIT;
    hdr.flags = {7'd0, check_only};
    hdr.cookie = 16'($urandom());
    hdr.arg = 32'(t);
    beats = '0;
    beats[0] = range;
    for (int i = 1; i < CMD_BEATS_MAX; i++) beats[i] = {$urandom(), $urandom()};
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    n = 0;
    while (!done) begin
      @(negedge clk);
      n++;
      if (n > WaitLimit) $fatal(1, "audit of %s did not finish", geom(t).name);
    end
    c = code;
    r = result;
    acl_valid = acl_count_valid;
    if (acl_valid) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        int live;
        live = 0;
        foreach (model_row[key]) begin
          if (in_range(4, key, 0, ACL_ROWS - 1) && (((key >> 16) & 8'hff) == b)) begin
            for (int s = 0; s < ACL_SLOTS; s++) begin
              if (slot_valid(4, model_row[key], s) && (model_kind[key][s] == 0)) live++;
            end
          end
        end
        if (!check_only && (acl_count[b] != AUDIT_ACL_COUNT_W'(live))) begin
          $error("acl bank %0d count %0d, expected %0d", b, acl_count[b], live);
          errors++;
        end
      end
    end
  endtask

  task automatic check_audit(input int t, input int first, input int last, input bit check_only);
    kc_audit_result_t want;
    kc_audit_result_t got;
    kc_rcode_e        c;
    bit               acl_valid;
    want = expected(t, first, last);
    if (!check_only) scrub_model(t, first, last);
    run_audit(t, first, last, check_only, c, got, acl_valid);
    if ((c != RC_OK) || (got != want)) begin
      $error("%s rows %0d..%0d%s: code %0d crc %08x live %0d fix %0d err %0d, expected crc %08x live %0d fix %0d err %0d",
             geom(t).name, first, last, check_only ? " check" : "", c, got.crc_sum, got.live_count,
             got.corrected, got.uncorrectable, want.crc_sum, want.live_count, want.corrected,
             want.uncorrectable);
      errors++;
    end else begin
      $display("%s rows %0d..%0d%s: crc %08x live %0d fix %0d err %0d", geom(t).name, first, last,
               check_only ? " check" : "", got.crc_sum, got.live_count, got.corrected,
               got.uncorrectable);
    end
    if (acl_valid != ((t == 4) && !check_only && (first == 0) && (last == ACL_ROWS - 1))) begin
      $error("acl count valid %0d for %s rows %0d..%0d", acl_valid, geom(t).name, first, last);
      errors++;
    end
  endtask

  // every touched row reads back as the reference says
  task automatic check_rows();
    row_bits_t            data;
    logic [SLOTS_MAX-1:0] err;
    logic [SLOTS_MAX-1:0] fix;
    int                   t;
    foreach (model_row[key]) begin
      t = key >> 24;
      row_read(t, (key >> 16) & 8'hff, key & 16'hffff, data, err, fix);
      for (int s = 0; s < geom(t).slots; s++) begin
        if (err[s] != (model_kind[key][s] == 2) || fix[s] != (model_kind[key][s] == 1) ||
            ((model_kind[key][s] != 2) && (slot_bits(data, t, s) != slot_bits(model_row[key], t, s)))) begin
          $error("%s bank %0d row %0d slot %0d reads err %0d fix %0d, expected kind %0d",
                 geom(t).name, (key >> 16) & 8'hff, key & 16'hffff, s, err[s], fix[s],
                 model_kind[key][s]);
          errors++;
        end
      end
    end
  endtask

  task automatic check_refused(input int t, input int first, input int last, input bit pad_low,
                               input bit pad_high);
    kc_audit_range_t range;
    int              n;
    range = '0;
    range.first_row = AUDIT_ROW_IDX_W'(first);
    range.last_row = AUDIT_ROW_IDX_W'(last);
    range.zero_low[0] = pad_low;
    range.zero_high[34] = pad_high;
    @(negedge clk);
    hdr = '0;
    hdr.opcode = OP_AUDIT;
    hdr.arg = 32'(t);
    beats[0] = range;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    n = 0;
    while (!done) begin
      if (active) begin
        $error("refused audit took the ports");
        errors++;
      end
      @(negedge clk);
      n++;
      if (n > 10) $fatal(1, "refused audit did not answer");
    end
    if (code != RC_BAD_COMMAND) begin
      $error("table %0d rows %0d..%0d pad %0d/%0d answered %0d", t, first, last, pad_low, pad_high,
             code);
      errors++;
    end
  endtask

  initial begin
    byte unsigned     text[$];
    int               first;
    int               last;
    int               fills[TABLES];
    kc_audit_result_t want;

    fills = '{FILL_EM, FILL_L2, FILL_L3, FILL_VRF, FILL_ACL};
    idle_ports();
    text = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    if (crc.bytes(text) != 32'hcbf43926) $fatal(1, "reference crc-32 is wrong");

    // reset and init sweep
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init_busy = 1'b1;
    for (int i = 0; i < INIT_SWEEP_ROWS; i++) begin
      init_row = InitRowW'(i);
      @(negedge clk);
    end
    init_busy = 1'b0;
    traffic   = 1'b1;

    for (int t = 0; t < TABLES; t++) fill_table(t, fills[t], ERROR_PERCENT);
    $display("filled %0d rows", model_row.size());

    for (int t = 0; t < TABLES; t++) begin
      check_audit(t, 0, span_last(t), 1'b1);
      first = pick_row(t);
      last  = first + $urandom_range((span_last(t) - first < RANGE_MAX) ? span_last(t) - first : RANGE_MAX);
      check_audit(t, first, first, 1'b0);
      check_audit(t, first, last, 1'b0);
      check_audit(t, 0, span_last(t), 1'b0);
      check_audit(t, 0, span_last(t), 1'b1);
    end

    // error counts past 255 in the vrf table
    fill_table(3, VRF_ERROR_ROWS, 100);
    want = expected(3, 0, VRF_N - 1);
    if ((want.corrected != 8'hff) || (want.uncorrectable != 8'hff)) begin
      $fatal(1, "vrf error rows do not saturate the counts");
    end
    check_audit(3, 0, VRF_N - 1, 1'b1);
    check_audit(3, 0, VRF_N - 1, 1'b0);
    check_audit(3, 0, VRF_N - 1, 1'b1);

    // a live count past 65,535 over the whole l3 table
    fill_l3_live(L3_SPAN, L3_LIVE_ROWS);
    want = expected(2, 0, L3_ROWS - 1);
    if (want.live_count != 16'hffff) $fatal(1, "l3 live rows do not saturate the live count");
    check_audit(2, 0, L3_ROWS - 1, 1'b1);
    check_rows();

    for (int t = 5; t < 16; t++) check_refused(t, 0, 0, 1'b0, 1'b0);
    for (int t = 0; t < TABLES; t++) begin
      check_refused(t, 1, 0, 1'b0, 1'b0);
      check_refused(t, 0, geom(t).rows, 1'b0, 1'b0);
      check_refused(t, 0, 0, 1'b1, 1'b0);
      check_refused(t, 0, 0, 1'b0, 1'b1);
    end

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end
