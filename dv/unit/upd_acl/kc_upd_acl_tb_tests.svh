// group configuration and its refusals
task automatic test_groups();
  logic [ACL_KEY_WIDE_W-1:0] mask_narrow;
  logic [ACL_KEY_WIDE_W-1:0] mask_wide;
  tb_rule_t rule;
  tb_plan_t none;
  none = '{code: RC_OK, default: 0};
  mask_narrow = rng.mask(0);
  mask_wide = rng.mask(1);

  group_cmd(0, 0, 32'h0000_0001, 32'h1234_5678, mask_narrow);
  group_cmd(1, 0, 32'h0000_0002, 32'h1234_5678, mask_narrow);
  group_cmd(1, 1, 32'h0000_0003, 32'h0bad_cafe, mask_wide);
  group_cmd(1, 1, 32'h0000_000e, 32'h0bad_cafe, mask_wide);
  check_tables("groups set");

  // a set zero-padding bit makes a command malformed
  group_beats(2, 0, 32'h0000_0010, 32'h1, mask_narrow);
  beats[3][40] = 1'b1;
  run_cmd(RC_BAD_COMMAND, 1'b0, none, 1'b1);
  rule = new_rule(0, mask_narrow, 16'h0100);
  rule_beats(0, rule, 16'h1);
  beats[0][30] = 1'b1;
  run_cmd(RC_BAD_COMMAND, 1'b0, none, 1'b1);
  rule_beats(0, rule, 16'h2);
  beats[6][63] = 1'b1;
  run_cmd(RC_BAD_COMMAND, 1'b0, none, 1'b1);

  // a pending rule keeps its bank busy until it is settled away
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  group_cmd(0, 0, 32'h0000_0001, 32'h5555_aaaa, mask_narrow);
  end_txn(0);
  group_cmd(0, 0, 32'h0000_0001, 32'h5555_aaaa, mask_narrow);
  rule_cmd(1, rule, TXN_LOG_DEPTH);
  end_txn(0);
  group_cmd(0, 0, 32'h0000_0011, 32'h5555_aaaa, mask_narrow);
  check_tables("group moved");
  group_cmd(1, 1, 32'h0, 32'h0, mask_wide);
  group_cmd(0, 0, 32'h0, 32'h0, mask_narrow);
  check_tables("groups removed");
endtask

// modify, rewrite, empty, abort, log space, overflow and full tables
task automatic test_directed();
  logic [ACL_KEY_WIDE_W-1:0] mask_one;
  logic [ACL_KEY_WIDE_W-1:0] mask_two;
  tb_rule_t rule;
  tb_rule_t other;
  tb_rule_t loose[$];
  tb_rule_t single[$];
  int tries;
  mask_one = rng.mask(0);
  mask_two = rng.mask(1);
  group_cmd(0, 0, 32'h0000_0001, 32'h0000_0007, mask_one);
  group_cmd(1, 1, 32'h0000_0006, 32'h0000_0009, mask_two);
  traffic_on = 1'b1;

  // modify in one and in two banks
  rule = new_rule(0, mask_one, 16'h0200);
  other = new_rule(1, mask_two, 16'h0201);
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  rule_cmd(0, other, TXN_LOG_DEPTH);
  end_txn(0);
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  rule.priority_value++;
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  other.action++;
  rule_cmd(0, other, TXN_LOG_DEPTH);
  check_tables("modify pending");
  end_txn(0);
  check_tables("modify settled");

  // a pending-add is rewritten, then emptied, in its own transaction
  rule = new_rule(0, mask_one, 16'h0202);
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  rule.action = ~rule.action;
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  check_tables("rewrite");
  rule_cmd(1, rule, TXN_LOG_DEPTH);
  rule_cmd(1, rule, TXN_LOG_DEPTH);
  rule_cmd(1, other, 0);
  rule_cmd(0, new_rule(1, mask_two, 16'h0203), 0);
  end_txn(0);

  // abort restores deletes and drops adds
  rule_cmd(1, other, TXN_LOG_DEPTH);
  rule_cmd(0, new_rule(1, mask_two, 16'h0204), TXN_LOG_DEPTH);
  check_tables("before abort");
  end_txn(1);
  check_tables("after abort");

  // rules of no group fill the overflow array
  for (int i = 0; i <= ACL_OVF_N; i++) begin
    loose.push_back(new_rule(i[0], rng.mask(i[0]), 16'(16'h1000 + i)));
    rule_cmd(0, loose[i], TXN_LOG_DEPTH);
    if ((i % FILL_TXN) == FILL_TXN - 1) end_txn(0);
  end
  end_txn(0);
  check_tables("overflow full");

  // a single-bank group then meets a full row
  tries = 0;
  while ((seen_code[RC_TABLE_FULL] == 0) && (tries < 2 * ACL_ROWS * ACL_SLOTS)) begin
    single.push_back(new_rule(0, mask_one, 16'(16'h2000 + tries)));
    rule_cmd(0, single[tries], TXN_LOG_DEPTH);
    if ((tries % FILL_TXN) == FILL_TXN - 1) end_txn(0);
    tries++;
  end
  end_txn(0);
  check_tables("rows full");

  // empty the tables again
  foreach (loose[i]) begin
    rule_cmd(1, loose[i], TXN_LOG_DEPTH);
    if ((i % FILL_TXN) == FILL_TXN - 1) end_txn(0);
  end
  foreach (single[i]) begin
    rule_cmd(1, single[i], TXN_LOG_DEPTH);
    if ((i % FILL_TXN) == FILL_TXN - 1) end_txn(0);
  end
  end_txn(0);
  rule_cmd(1, other, TXN_LOG_DEPTH);
  rule_cmd(1, new_rule(0, mask_one, 16'h0200), TXN_LOG_DEPTH);
  end_txn(0);
  traffic_on = 1'b0;
  check_tables("directed end");
endtask

// a double-bit error in a candidate row stops inserts and deletes there
task automatic test_uncorrectable();
  logic [ACL_KEY_WIDE_W-1:0] mask;
  tb_rule_t rule;
  tb_rule_t neighbour;
  tb_plan_t plan;
  int row;
  mask = rng.mask(0);
  group_cmd(2, 0, 32'h0000_0020, 32'h0000_00aa, mask);
  rule = new_rule(0, mask, 16'h0300);
  plan = model_plan(0, rule, TXN_LOG_DEPTH);
  row = plan.add_loc.row;
  err_inj = '{arm: 1'b1, table_id: TBL_ACL, slot: 4'(ACL_SLOTS - 1), double_bit: 1'b1, bit_a: 10'd3, bit_b: 10'd9};
  rule_cmd(0, rule, TXN_LOG_DEPTH);
  if (inj_count != 1) fail("injection not taken by the insert");
  m_err[plan.add_loc.bank][row][ACL_SLOTS-1] = 1'b1;
  do begin
    neighbour = new_rule(0, mask, 16'h0301);
  end while (tb_row(neighbour.value & neighbour.mask, 0, m_bank[plan.add_loc.bank].seed) != row);
  rule_cmd(0, neighbour, TXN_LOG_DEPTH);
  rule_cmd(1, rule, TXN_LOG_DEPTH);
  end_txn(0);
  check_tables("uncorrectable");
endtask

// random inserts, modifies and deletes in transactions that commit or abort
task automatic test_random();
  logic [ACL_KEY_WIDE_W-1:0] masks[4];
  tb_rule_t pool[$];
  tb_rule_t rule;
  int ops;
  int length;
  int pick;
  masks[0] = rng.mask(0);
  masks[1] = rng.mask(1);
  masks[2] = rng.mask(0);
  masks[3] = rng.mask(1);
  group_cmd(3, 0, 32'h0000_0040, 32'h0000_0033, masks[0]);
  group_cmd(4, 1, 32'h0000_0180, 32'h0000_0044, masks[1]);
  group_cmd(5, 0, 32'h0000_0e00, 32'h0000_0055, masks[2]);
  group_cmd(6, 1, 32'h0000_f000, 32'h0000_0066, masks[3]);
  for (int i = 0; i < 900; i++) begin
    pick = rng.below(10);
    if (pick < 3) rule = new_rule(0, masks[0], 16'(16'h4000 + i));
    else if (pick < 5) rule = new_rule(1, masks[1], 16'(16'h4000 + i));
    else if (pick < 7) rule = new_rule(0, masks[2], 16'(16'h4000 + i));
    else if (pick < 8) rule = new_rule(1, masks[3], 16'(16'h4000 + i));
    else rule = new_rule(i[0], rng.mask(i[0]), 16'(16'h4000 + i));
    pool.push_back(rule);
  end
  traffic_on = 1'b1;
  ops = 0;
  while (ops < RANDOM_OPS) begin
    length = 1 + rng.below(6);
    for (int k = 0; k < length; k++) begin
      pick = rng.below(pool.size());
      rule = pool[pick];
      if (rng.below(100) < ((ops < RANDOM_OPS / 2) ? 75 : 50)) begin
        if (rng.below(4) == 0) begin
          rule.priority_value = 16'(rng.next());
          pool[pick] = rule;
        end
        rule_cmd(0, rule, (rng.below(10) == 0) ? rng.below(3) : TXN_LOG_DEPTH);
      end else begin
        rule_cmd(1, rule, (rng.below(10) == 0) ? rng.below(3) : TXN_LOG_DEPTH);
      end
      ops++;
    end
    end_txn(rng.below(100) < 15);
    if ((ops % 200) < length) check_tables("random");
  end
  traffic_on = 1'b0;
  check_tables("random end");
endtask

// 4,096 rules in 15 groups of 200 and one of 1,096, banks by the proportional rule
task automatic test_fill();
  int sizes[];
  int banks[];
  int order[$];
  int next_bank;
  logic [31:0] bank_mask;
  logic [ACL_KEY_WIDE_W-1:0] masks[ACL_GROUPS];
  bit wides[ACL_GROUPS];
  tb_plan_t plan;
  tb_rule_t rule;
  int dut_overflow;

  reset_all();
  sizes = new[ACL_GROUPS];
  foreach (sizes[g]) sizes[g] = (g == ACL_GROUPS - 1) ? 1096 : 200;
  tb_bank_counts(sizes, banks);
  next_bank = 0;
  for (int g = 0; g < ACL_GROUPS; g++) begin
    wides[g] = (g % 4) == 3;
    masks[g] = rng.mask(wides[g]);
    bank_mask = '0;
    for (int k = 0; k < banks[g]; k++) bank_mask[next_bank++] = 1'b1;
    group_cmd(g, wides[g], bank_mask, 32'(rng.next()), masks[g]);
    for (int k = 0; k < sizes[g]; k++) order.push_back(g);
  end
  order.shuffle();
  traffic_on = 1'b1;
  fill_placed = 0;
  foreach (order[i]) begin
    rule = new_rule(wides[order[i]], masks[order[i]], 16'(i));
    plan = model_plan(0, rule, TXN_LOG_DEPTH);
    rule_cmd(0, rule, TXN_LOG_DEPTH);
    fill_placed += (plan.code == RC_OK);
    if ((i % FILL_TXN) == FILL_TXN - 1) end_txn(0);
  end
  end_txn(0);
  traffic_on = 1'b0;
  check_tables("fill");
  fill_overflow = model_overflow_used();
  dut_overflow = 0;
  for (int i = 0; i < ACL_OVF_N; i++) dut_overflow += (ovf_entries[i].state != ST_EMPTY);
  if (dut_overflow != fill_overflow) fail("overflow use after the fill");
endtask
