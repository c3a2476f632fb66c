module kc_upd_acl_tb;

  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
  import kc_upd_acl_tb_pkg::*;

  parameter longint unsigned SEED = 1;
  parameter int RANDOM_OPS = 4000;
  parameter int LOOKUP_PERCENT = 40;

  localparam int WAIT_LIMIT = 5000;
  localparam int INIT_CYCLES = 64;
  localparam int FILL_TXN = 100;
  localparam int REPORT_LIMIT = 20;

  logic clk;
  logic rst_n;
  logic init_busy;
  logic [$clog2(INIT_SWEEP_ROWS)-1:0] init_row;

  logic start;
  kc_cmd_hdr_t hdr;
  logic [ACL_CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] beats;
  logic parity;
  logic [ACL_LOG_SPACE_W-1:0] log_space;
  logic done;
  kc_rcode_e code;
  logic change;
  logic log_valid;
  kc_txn_row_t log_row;
  logic settle_valid;
  logic settle_abort;
  kc_txn_row_t settle_row;
  logic settle_ready;
  logic settle_idle;
  logic txn_settle;
  logic txn_abort;

  kc_acl_group_cfg_t group_cfg[ACL_GROUPS];
  kc_acl_bank_cfg_t bank_cfg[ACL_BANKS];

  logic mnt_req[ACL_BANKS];
  logic mnt_write[ACL_BANKS];
  logic [ACL_ROW_W-1:0] mnt_row[ACL_BANKS];
  logic [ACL_SLOTS-1:0] mnt_wmask[ACL_BANKS];
  kc_acl_row_t mnt_wdata[ACL_BANKS];
  logic mnt_gnt[ACL_BANKS];
  logic mnt_rvalid[ACL_BANKS];
  kc_acl_row_t mnt_rdata[ACL_BANKS];
  logic [ACL_SLOTS-1:0] mnt_rerr[ACL_BANKS];
  logic [ACL_SLOTS-1:0] mnt_rfix[ACL_BANKS];
  kc_acl_pkg::kc_acl_row_cw_t mnt_rraw[ACL_BANKS];
  logic mnt_wdone[ACL_BANKS];

  logic lkp_valid[ACL_BANKS];
  logic [ACL_ROW_W-1:0] lkp_row[ACL_BANKS];
  kc_acl_row_t lkp_data[ACL_BANKS];
  logic [ACL_SLOTS-1:0] lkp_err[ACL_BANKS];
  logic [ACL_SLOTS-1:0] lkp_fix[ACL_BANKS];

  kc_err_inj_t err_inj;
  logic inj_taken;
  logic [5:0] ecc_fix_count;
  logic [5:0] ecc_err_count;
  logic ecc_fix_any;
  logic ecc_err_any;
  kc_ecc_event_t ecc_event;
  logic mnt_stall;

  logic ovf_we;
  logic [ACL_OVF_IDX_W-1:0] ovf_idx;
  kc_acl_ovf_entry_t ovf_entry;
  kc_acl_ovf_entry_t ovf_entries[ACL_OVF_N];
  kc_acl_res_t ovf_res;
  logic [ACL_COUNT_W-1:0] audit_count[ACL_BANKS];

  // model of the tables, as the specification places rules
  kc_acl_slot_t m_slot[ACL_BANKS][ACL_ROWS][ACL_SLOTS];
  bit m_err[ACL_BANKS][ACL_ROWS][ACL_SLOTS];
  kc_acl_ovf_entry_t m_ovf[ACL_OVF_N];
  kc_acl_group_cfg_t m_group[ACL_GROUPS];
  kc_acl_bank_cfg_t m_bank[ACL_BANKS];
  bit m_parity;
  bit m_txn_change;
  int txn_rows[$];

  tb_rng rng;
  bit traffic_on;
  bit scan_on;
  logic scan_valid;
  logic [ACL_ROW_W-1:0] scan_row;
  int unsigned errors;
  int unsigned checks;
  int unsigned commands;
  int unsigned seen_code[RCODE_N];
  int unsigned seen_modify;
  int unsigned seen_rewrite;
  int unsigned seen_emptied;
  int unsigned seen_identical;
  int unsigned seen_ovf_add;
  int unsigned seen_two_rows;
  int unsigned seen_abort;
  int unsigned seen_stall;
  int unsigned seen_settle_wait;
  int unsigned fill_overflow;
  int unsigned fill_placed;

  initial begin
    for (int b = 0; b < ACL_BANKS; b++) audit_count[b] = '0;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // an injection is taken by the next row write
  int unsigned inj_count;
  always @(posedge clk) begin
    if (inj_taken) begin
      err_inj.arm <= 1'b0;
      inj_count++;
    end
  end

  kc_upd_acl u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_acl_start         (start),
      .ctrl_all_hdr           (hdr),
      .ctrl_all_beats         (beats),
      .ctrl_all_parity        (parity),
      .ctrl_all_log_space     (log_space),
      .acl_ctrl_done          (done),
      .acl_ctrl_code          (code),
      .acl_ctrl_change        (change),
      .acl_ctrl_log_valid     (log_valid),
      .acl_ctrl_log_row       (log_row),
      .ctrl_acl_settle_valid  (settle_valid),
      .ctrl_all_settle_abort  (settle_abort),
      .ctrl_all_settle_row    (settle_row),
      .acl_ctrl_settle_ready  (settle_ready),
      .acl_ctrl_settle_idle   (settle_idle),
      .upd_acl_group_cfg      (group_cfg),
      .upd_acl_bank_cfg       (bank_cfg),
      .upd_tmem_acl_mnt_req   (mnt_req),
      .upd_tmem_acl_mnt_write (mnt_write),
      .upd_tmem_acl_mnt_row   (mnt_row),
      .upd_tmem_acl_mnt_wmask (mnt_wmask),
      .upd_tmem_acl_mnt_wdata (mnt_wdata),
      .tmem_upd_acl_mnt_gnt   (mnt_gnt),
      .tmem_upd_acl_mnt_rvalid(mnt_rvalid),
      .tmem_upd_acl_mnt_rdata (mnt_rdata),
      .tmem_upd_acl_mnt_rerr  (mnt_rerr),
      .tmem_upd_acl_mnt_wdone (mnt_wdone),
      .audit_acl_count_valid  (1'b0),
      .audit_acl_count        (audit_count),
      .upd_ovf_we             (ovf_we),
      .upd_ovf_idx            (ovf_idx),
      .upd_ovf_entry          (ovf_entry),
      .ovf_upd_entries        (ovf_entries)
  );

  kc_tmem_acl u_tmem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_busy              (init_busy),
      .init_row               (init_row),
      .acl_tmem_lkp_valid     (lkp_valid),
      .acl_tmem_lkp_row       (lkp_row),
      .tmem_acl_lkp_row_s9    (lkp_data),
      .tmem_acl_lkp_err_s9    (lkp_err),
      .tmem_acl_lkp_fix_s9    (lkp_fix),
      .upd_tmem_acl_mnt_req   (mnt_req),
      .upd_tmem_acl_mnt_write (mnt_write),
      .upd_tmem_acl_mnt_row   (mnt_row),
      .upd_tmem_acl_mnt_wmask (mnt_wmask),
      .upd_tmem_acl_mnt_wdata (mnt_wdata),
      .tmem_upd_acl_mnt_gnt   (mnt_gnt),
      .tmem_upd_acl_mnt_rvalid(mnt_rvalid),
      .tmem_upd_acl_mnt_rdata (mnt_rdata),
      .tmem_upd_acl_mnt_rerr  (mnt_rerr),
      .tmem_upd_acl_mnt_rfix  (mnt_rfix),
      .tmem_upd_acl_mnt_rraw  (mnt_rraw),
      .tmem_upd_acl_mnt_wdone (mnt_wdone),
      .host_tmem_err_inj      (err_inj),
      .inj_hold               (1'b0),
      .inj_taken              (inj_taken),
      .ecc_fix_count          (ecc_fix_count),
      .ecc_err_count          (ecc_err_count),
      .ecc_fix_any            (ecc_fix_any),
      .ecc_err_any            (ecc_err_any),
      .ecc_event              (ecc_event),
      .mnt_stall              (mnt_stall)
  );

  kc_acl_ovf u_ovf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upd_ovf_we           (ovf_we),
      .upd_ovf_idx          (ovf_idx),
      .upd_ovf_entry        (ovf_entry),
      .ctrl_all_txn_settle  (txn_settle),
      .ctrl_all_txn_abort   (txn_abort),
      .ovf_upd_entries      (ovf_entries),
      .acl_ovf_lkp_valid_s5 (1'b0),
      .acl_ovf_lkp_wide_s5  (1'b0),
      .acl_ovf_lkp_parity_s5(1'b0),
      .acl_ovf_lkp_key_s5   ('0),
      .ovf_acl_lkp_res_s10  (ovf_res)
  );

  // lookup traffic on the banks' lookup ports, and the table scan through the same ports
  always @(negedge clk) begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (scan_on) begin
        lkp_valid[b] <= scan_valid;
        lkp_row[b]   <= scan_row;
      end else begin
        lkp_valid[b] <= traffic_on && (rng.below(100) < LOOKUP_PERCENT);
        lkp_row[b]   <= ACL_ROW_W'(rng.below(ACL_ROWS));
      end
    end
    if (mnt_stall) seen_stall++;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic wait_until(input string what, ref logic flag);
    int n;
    n = 0;
    while (flag !== 1'b1) begin
      @(negedge clk);
      if (++n > WAIT_LIMIT) $fatal(1, "timeout waiting for %s", what);
    end
  endtask

  // model: reset state
  function automatic void model_reset();
    for (int b = 0; b < ACL_BANKS; b++) begin
      m_bank[b] = '0;
      for (int r = 0; r < ACL_ROWS; r++) begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          m_slot[b][r][s] = '0;
          m_err[b][r][s]  = 1'b0;
        end
      end
    end
    for (int g = 0; g < ACL_GROUPS; g++) m_group[g] = '0;
    for (int i = 0; i < ACL_OVF_N; i++) m_ovf[i] = '0;
    m_parity = 1'b1;
    m_txn_change = 1'b0;
    txn_rows.delete();
  endfunction

  function automatic int model_count(input int bank);
    int n;
    n = 0;
    for (int r = 0; r < ACL_ROWS; r++) begin
      for (int s = 0; s < ACL_SLOTS; s++) n += (m_slot[bank][r][s].state != ST_EMPTY);
    end
    return n;
  endfunction

  function automatic int model_overflow_used();
    int n;
    n = 0;
    for (int i = 0; i < ACL_OVF_N; i++) n += (m_ovf[i].state != ST_EMPTY);
    return n;
  endfunction

  function automatic logic [ACL_KEY_WIDE_W-1:0] narrow_clear(input logic [ACL_KEY_WIDE_W-1:0] v,
                                                             input bit wide);
    return wide ? v : {{(ACL_KEY_WIDE_W - ACL_KEY_NARROW_W) {1'b0}}, v[ACL_KEY_NARROW_W-1:0]};
  endfunction

  function automatic kc_rcode_e model_group_cmd(
      input int g, input bit wide, input logic [31:0] bank_mask, input logic [31:0] seed,
      input logic [ACL_KEY_WIDE_W-1:0] mask);
    logic [ACL_KEY_WIDE_W-1:0] group_mask;
    bit mine;
    group_mask = narrow_clear(mask, wide);
    for (int b = 0; b < ACL_BANKS; b++) begin
      mine = m_bank[b].valid && (int'(m_bank[b].group) == g);
      if ((mine || bank_mask[b]) && (model_count(b) != 0)) return RC_BAD_COMMAND;
      if (bank_mask[b] && m_bank[b].valid && (int'(m_bank[b].group) != g)) return RC_BAD_COMMAND;
    end
    if (bank_mask != 0) begin
      for (int h = 0; h < ACL_GROUPS; h++) begin
        if ((h != g) && m_group[h].valid && (m_group[h].wide == wide) && (m_group[h].mask == group_mask)) begin
          return RC_BAD_COMMAND;
        end
      end
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (m_bank[b].valid && (int'(m_bank[b].group) == g)) m_bank[b] = '0;
      if (bank_mask[b]) begin
        m_bank[b].valid = 1'b1;
        m_bank[b].group = ACL_GROUP_IDX_W'(g);
        m_bank[b].seed  = tb_bank_seed(seed, b);
      end
    end
    m_group[g].valid = (bank_mask != 0);
    m_group[g].wide  = wide;
    m_group[g].mask  = group_mask;
    return RC_OK;
  endfunction

  // model: decide a rule command without changing the tables
  function automatic tb_plan_t model_plan(input bit is_delete, input tb_rule_t cmd,
                                          input int space);
    tb_plan_t plan;
    tb_rule_t rule;
    int group;
    int rows[ACL_BANKS];
    bit err;
    bit found;
    bit found_pend;
    tb_loc_t found_loc;
    int best_free;
    tb_loc_t place_loc;
    bit place;
    int free;
    int first;
    kc_acl_slot_t e;
    logic [ACL_PRIO_W-1:0] found_priority;
    logic [ACL_ACTION_W-1:0] found_action;

    rule = cmd;
    rule.mask = narrow_clear(cmd.mask, cmd.wide);
    rule.value = narrow_clear(cmd.value, cmd.wide) & rule.mask;
    plan = '{code: RC_OK, default: 0};

    group = -1;
    for (int g = ACL_GROUPS - 1; g >= 0; g--) begin
      if (m_group[g].valid && (m_group[g].wide == rule.wide) && (m_group[g].mask == rule.mask))
        group = g;
    end

    err = 0;
    found = 0;
    found_pend = 0;
    best_free = 0;
    place = 0;
    for (int b = 0; b < ACL_BANKS; b++) begin
      rows[b] = 0;
      if ((group < 0) || !m_bank[b].valid || (int'(m_bank[b].group) != group)) continue;
      rows[b] = tb_row(rule.value, rule.wide, m_bank[b].seed);
      free = 0;
      first = 0;
      for (int s = ACL_SLOTS - 1; s >= 0; s--) begin
        e = m_slot[b][rows[b]][s];
        if (m_err[b][rows[b]][s]) begin
          err = 1;
          continue;
        end
        if ((e.state == ST_EMPTY)) begin
          free++;
          first = s;
        end
        if (((e.state == ST_VALID) || (e.state == ST_PEND_ADD)) && (e.wide == rule.wide) &&
            (e.rule_id == rule.rule_id) && (e.value == rule.value)) begin
          found = 1;
          found_pend = (e.state == ST_PEND_ADD);
          found_loc = '{overflow: 0, bank: b, row: rows[b], slot: s, index: 0};
          found_priority = e.priority_value;
          found_action = e.action;
        end
      end
      if (free > best_free) begin
        best_free = free;
        place = 1;
        place_loc = '{overflow: 0, bank: b, row: rows[b], slot: first, index: 0};
      end
    end
    for (int i = ACL_OVF_N - 1; i >= 0; i--) begin
      if (((m_ovf[i].state == ST_VALID) || (m_ovf[i].state == ST_PEND_ADD)) && (m_ovf[i].wide == rule.wide) &&
          (m_ovf[i].rule_id == rule.rule_id) && (m_ovf[i].value == rule.value) && (m_ovf[i].mask == rule.mask)) begin
        found = 1;
        found_pend = (m_ovf[i].state == ST_PEND_ADD);
        found_loc = '{overflow: 1, bank: 0, row: 0, slot: 0, index: i};
        found_priority = m_ovf[i].priority_value;
        found_action = m_ovf[i].action;
      end
    end
    if (!place) begin
      for (int i = ACL_OVF_N - 1; i >= 0; i--) begin
        if (m_ovf[i].state == ST_EMPTY) begin
          place = 1;
          place_loc = '{overflow: 1, bank: 0, row: 0, slot: 0, index: i};
        end
      end
    end

    if (err) begin
      plan.code = RC_UNCORRECTABLE;
    end else if (is_delete) begin
      if (!found) begin
        plan.code = RC_NOT_FOUND;
      end else begin
        plan.old_valid = 1;
        plan.old_empty = found_pend;
        plan.old_loc   = found_loc;
      end
    end else if (found && found_pend) begin
      plan.add_valid = 1;
      plan.add_loc   = found_loc;
    end else if (found && (found_priority == rule.priority_value) && (found_action == rule.action)) begin
      plan.code = RC_OK;
    end else if (!place) begin
      plan.code = (group >= 0) ? RC_TABLE_FULL : RC_UNSUPPORTED_MASK;
    end else begin
      plan.add_valid = 1;
      plan.add_new   = 1;
      plan.add_loc   = place_loc;
      plan.old_valid = found;
      plan.old_loc   = found_loc;
    end

    plan.log_rows = 0;
    if (plan.add_valid && plan.add_new && !plan.add_loc.overflow) begin
      plan.log_first = plan.add_loc.bank * ACL_ROWS + plan.add_loc.row;
      plan.log_rows++;
    end
    if (plan.old_valid && !plan.old_empty && !plan.old_loc.overflow &&
        !((plan.log_rows != 0) && (plan.old_loc.bank == plan.add_loc.bank))) begin
      if (plan.log_rows == 0) plan.log_first = plan.old_loc.bank * ACL_ROWS + plan.old_loc.row;
      else plan.log_second = plan.old_loc.bank * ACL_ROWS + plan.old_loc.row;
      plan.log_rows++;
    end
    if ((plan.code == RC_OK) && (plan.log_rows > space)) plan.code = RC_TXN_TOO_LARGE;
    if (plan.code != RC_OK) begin
      plan.add_valid = 0;
      plan.old_valid = 0;
      plan.log_rows  = 0;
    end
    plan.change = plan.add_valid || plan.old_valid;
    return plan;
  endfunction

  // model: apply a decided rule command
  function automatic void model_apply(input tb_plan_t plan, input tb_rule_t cmd);
    kc_acl_slot_t slot;
    kc_acl_ovf_entry_t entry;
    tb_rule_t rule;
    rule = cmd;
    rule.mask = narrow_clear(cmd.mask, cmd.wide);
    rule.value = narrow_clear(cmd.value, cmd.wide) & rule.mask;
    if (plan.old_valid) begin
      if (plan.old_loc.overflow) begin
        if (plan.old_empty) begin
          m_ovf[plan.old_loc.index] = '0;
        end else begin
          m_ovf[plan.old_loc.index].state = ST_PEND_DEL;
          m_ovf[plan.old_loc.index].tag   = m_parity;
        end
      end else begin
        if (plan.old_empty) begin
          m_slot[plan.old_loc.bank][plan.old_loc.row][plan.old_loc.slot] = '0;
        end else begin
          m_slot[plan.old_loc.bank][plan.old_loc.row][plan.old_loc.slot].state = ST_PEND_DEL;
          m_slot[plan.old_loc.bank][plan.old_loc.row][plan.old_loc.slot].tag   = m_parity;
        end
      end
    end
    if (plan.add_valid) begin
      slot = '{
          state: ST_PEND_ADD,
          tag: m_parity,
          wide: rule.wide,
          priority_value: rule.priority_value,
          rule_id: rule.rule_id,
          action: rule.action,
          value: rule.value
      };
      entry = '{
          state: ST_PEND_ADD,
          tag: m_parity,
          wide: rule.wide,
          priority_value: rule.priority_value,
          rule_id: rule.rule_id,
          action: rule.action,
          value: rule.value,
          mask: rule.mask
      };
      if (plan.add_loc.overflow) m_ovf[plan.add_loc.index] = entry;
      else m_slot[plan.add_loc.bank][plan.add_loc.row][plan.add_loc.slot] = slot;
    end
    m_txn_change |= plan.change;
  endfunction

  // model: settle or abort every pending slot and entry
  function automatic void model_end(input bit is_abort);
    for (int b = 0; b < ACL_BANKS; b++) begin
      for (int r = 0; r < ACL_ROWS; r++) begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          if (m_err[b][r][s]) continue;
          if ((m_slot[b][r][s].state == ST_PEND_ADD) != is_abort && (m_slot[b][r][s].state inside {ST_PEND_ADD, ST_PEND_DEL})) begin
            m_slot[b][r][s].state = ST_VALID;
            m_slot[b][r][s].tag   = 1'b0;
          end else if (m_slot[b][r][s].state inside {ST_PEND_ADD, ST_PEND_DEL}) begin
            m_slot[b][r][s] = '0;
          end
        end
      end
    end
    for (int i = 0; i < ACL_OVF_N; i++) begin
      if (m_ovf[i].state inside {ST_PEND_ADD, ST_PEND_DEL}) begin
        m_ovf[i].state = ((m_ovf[i].state == ST_PEND_ADD) != is_abort) ? ST_VALID : ST_EMPTY;
      end
    end
  endfunction

  // command beats
  function automatic void rule_beats(input bit is_delete, input tb_rule_t r,
                                     input logic [15:0] cookie);
    hdr = '0;
    hdr.opcode = is_delete ? OP_ACL_DELETE : OP_ACL_INSERT;
    hdr.flags = {7'd0, r.wide};
    hdr.cookie = cookie;
    hdr.arg = {r.priority_value, r.rule_id};
    beats = '0;
    beats[0] = {40'd0, r.action};
    if (r.wide) begin
      for (int k = 0; k < 5; k++) begin
        beats[1+k] = r.value[64*k+:64];
        beats[6+k] = r.mask[64*k+:64];
      end
    end else begin
      beats[1] = r.value[63:0];
      beats[2] = r.value[127:64];
      beats[3] = {32'd0, r.value[159:128]};
      beats[4] = r.mask[63:0];
      beats[5] = r.mask[127:64];
      beats[6] = {32'd0, r.mask[159:128]};
    end
  endfunction

  function automatic void group_beats(input int g, input bit wide, input logic [31:0] bank_mask,
                                      input logic [31:0] seed,
                                      input logic [ACL_KEY_WIDE_W-1:0] mask);
    hdr = '0;
    hdr.opcode = OP_ACL_GROUP;
    hdr.flags = {7'd0, wide};
    hdr.arg = 32'(g);
    beats = '0;
    beats[0] = {bank_mask, seed};
    if (wide) begin
      for (int k = 0; k < 5; k++) beats[1+k] = mask[64*k+:64];
    end else begin
      beats[1] = mask[63:0];
      beats[2] = mask[127:64];
      beats[3] = {32'd0, mask[159:128]};
    end
  endfunction

  // run the command in hdr and beats, collect its log rows
  task automatic run_cmd(input kc_rcode_e exp_code, input bit exp_change, input tb_plan_t plan,
                         input bit check_log);
    int got_rows[$];
    int n;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    n = 0;
    while (done !== 1'b1) begin
      if (log_valid === 1'b1) begin
        got_rows.push_back(int'(log_row.bank) * ACL_ROWS + int'(log_row.row));
        if (log_row.table_id != TBL_ACL) fail("log row of another table");
      end
      @(negedge clk);
      if (++n > WAIT_LIMIT) $fatal(1, "command did not finish");
    end
    commands++;
    checks++;
    if (code != exp_code)
      fail($sformatf("opcode %0h code %0d, expected %0d", hdr.opcode, code, exp_code));
    if (change !== exp_change)
      fail($sformatf("opcode %0h change %0d, expected %0d", hdr.opcode, change, exp_change));
    seen_code[exp_code]++;
    if (check_log) begin
      if (got_rows.size() != plan.log_rows) begin
        fail($sformatf("%0d log rows, expected %0d", got_rows.size(), plan.log_rows));
      end else begin
        if ((plan.log_rows > 0) && (got_rows[0] != plan.log_first)) fail("first log row");
        if ((plan.log_rows > 1) && (got_rows[1] != plan.log_second)) fail("second log row");
      end
      seen_two_rows += (plan.log_rows == 2);
    end
    foreach (got_rows[i]) txn_rows.push_back(got_rows[i]);
  endtask

  task automatic rule_cmd(input bit is_delete, input tb_rule_t r, input int space);
    tb_plan_t plan;
    // the controller offers what is left of the log
    if (space > TXN_LOG_DEPTH - txn_rows.size()) space = TXN_LOG_DEPTH - txn_rows.size();
    plan = model_plan(is_delete, r, space);
    rule_beats(is_delete, r, 16'(rng.next()));
    log_space = ACL_LOG_SPACE_W'(space);
    parity = m_parity;
    if (plan.old_valid && plan.add_valid) seen_modify++;
    if (plan.add_valid && !plan.add_new) seen_rewrite++;
    if (plan.old_valid && plan.old_empty) seen_emptied++;
    if (!is_delete && (plan.code == RC_OK) && !plan.change) seen_identical++;
    if (plan.add_valid && plan.add_new && plan.add_loc.overflow) seen_ovf_add++;
    run_cmd(plan.code, plan.change, plan, 1'b1);
    model_apply(plan, r);
  endtask

  task automatic group_cmd(input int g, input bit wide, input logic [31:0] bank_mask,
                           input logic [31:0] seed, input logic [ACL_KEY_WIDE_W-1:0] mask);
    kc_rcode_e exp;
    tb_plan_t  none;
    none = '{code: RC_OK, default: 0};
    exp  = model_group_cmd(g, wide, bank_mask, seed, mask);
    group_beats(g, wide, bank_mask, seed, mask);
    run_cmd(exp, 1'b0, none, 1'b1);
  endtask

  // end of transaction: settle or abort the logged rows, then the overflow array
  task automatic end_txn(input bit is_abort);
    int n;
    foreach (txn_rows[i]) begin
      @(negedge clk);
      settle_valid = 1'b1;
      settle_abort = is_abort;
      settle_row = '{
          table_id: TBL_ACL,
          bank: 5'(txn_rows[i] / ACL_ROWS),
          row: 13'(txn_rows[i] % ACL_ROWS)
      };
      n = 0;
      while (settle_ready !== 1'b1) begin
        seen_settle_wait++;
        @(negedge clk);
        if (++n > WAIT_LIMIT) $fatal(1, "settle row not taken");
      end
    end
    @(negedge clk);
    settle_valid = 1'b0;
    wait_until("settle idle", settle_idle);
    if (is_abort) txn_abort = 1'b1;
    else txn_settle = 1'b1;
    @(negedge clk);
    txn_abort  = 1'b0;
    txn_settle = 1'b0;
    model_end(is_abort);
    if (m_txn_change && !is_abort) m_parity = !m_parity;
    if (is_abort && m_txn_change) seen_abort++;
    m_txn_change = 1'b0;
    txn_rows.delete();
  endtask

  // compare every bank slot through the lookup ports, and the overflow flops
  task automatic check_tables(input string where);
    kc_acl_slot_t m;
    kc_acl_slot_t d;
    traffic_on = 1'b0;
    scan_on = 1'b1;
    for (int r = 0; r < ACL_ROWS; r++) begin
      scan_valid = 1'b1;
      scan_row   = ACL_ROW_W'(r);
      @(negedge clk);
      @(negedge clk);
      scan_valid = 1'b0;
      repeat (5) @(negedge clk);
      for (int b = 0; b < ACL_BANKS; b++) begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          m = m_slot[b][r][s];
          d = lkp_data[b][s];
          checks++;
          if (lkp_err[b][s] != m_err[b][r][s]) begin
            fail($sformatf(
                 "%s: bank %0d row %0d slot %0d uncorrectable %0d", where, b, r, s, lkp_err[b][s]));
          end else if (!m_err[b][r][s] && ((d.state != m.state) ||
                     ((m.state != ST_EMPTY) && ((d.wide != m.wide) || (d.priority_value != m.priority_value) ||
                      (d.rule_id != m.rule_id) || (d.action != m.action) || (d.value != m.value))) ||
                     ((m.state inside {ST_PEND_ADD, ST_PEND_DEL}) && (d.tag != m.tag)))) begin
            fail($sformatf(
                 "%s: bank %0d row %0d slot %0d state %0d id %0h, expected state %0d id %0h",
                 where,
                 b,
                 r,
                 s,
                 d.state,
                 d.rule_id,
                 m.state,
                 m.rule_id
                 ));
          end
        end
      end
    end
    scan_on = 1'b0;
    for (int i = 0; i < ACL_OVF_N; i++) begin
      checks++;
      if ((ovf_entries[i].state != m_ovf[i].state) ||
          ((m_ovf[i].state != ST_EMPTY) && ((ovf_entries[i].wide != m_ovf[i].wide) ||
           (ovf_entries[i].priority_value != m_ovf[i].priority_value) ||
           (ovf_entries[i].rule_id != m_ovf[i].rule_id) || (ovf_entries[i].action != m_ovf[i].action) ||
           (ovf_entries[i].value != m_ovf[i].value) || (ovf_entries[i].mask != m_ovf[i].mask))) ||
          ((m_ovf[i].state inside {ST_PEND_ADD, ST_PEND_DEL}) && (ovf_entries[i].tag != m_ovf[i].tag))) begin
        fail($sformatf(
             "%s: overflow %0d state %0d id %0h, expected state %0d id %0h",
             where,
             i,
             ovf_entries[i].state,
             ovf_entries[i].rule_id,
             m_ovf[i].state,
             m_ovf[i].rule_id
             ));
      end
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      checks++;
      if ((bank_cfg[b].valid != m_bank[b].valid) ||
          (m_bank[b].valid && ((bank_cfg[b].group != m_bank[b].group) || (bank_cfg[b].seed != m_bank[b].seed)))) begin
        fail($sformatf("%s: bank %0d configuration", where, b));
      end
    end
    for (int g = 0; g < ACL_GROUPS; g++) begin
      checks++;
      if ((group_cfg[g].valid != m_group[g].valid) ||
          (m_group[g].valid && ((group_cfg[g].wide != m_group[g].wide) || (group_cfg[g].mask != m_group[g].mask)))) begin
        fail($sformatf("%s: group %0d configuration", where, g));
      end
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    start = 1'b0;
    hdr = '0;
    beats = '0;
    parity = 1'b1;
    log_space = ACL_LOG_SPACE_W'(TXN_LOG_DEPTH);
    settle_valid = 1'b0;
    settle_abort = 1'b0;
    settle_row = '0;
    txn_settle = 1'b0;
    txn_abort = 1'b0;
    err_inj = '0;
    init_busy = 1'b1;
    init_row = '0;
    traffic_on = 1'b0;
    scan_on = 1'b0;
    scan_valid = 1'b0;
    scan_row = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < INIT_CYCLES; i++) begin
      init_row = $bits(init_row)'(i);
      @(negedge clk);
    end
    init_busy = 1'b0;
    @(negedge clk);
  endtask

  function automatic tb_rule_t new_rule(input bit wide, input logic [ACL_KEY_WIDE_W-1:0] mask,
                                        input logic [RULE_ID_W-1:0] id);
    tb_rule_t r;
    r.wide = wide;
    r.mask = narrow_clear(mask, wide);
    r.value = narrow_clear(rng.bits320(), wide);
    r.rule_id = id;
    r.priority_value = 16'(rng.next());
    r.action = 24'(rng.next());
    return r;
  endfunction

  `include "kc_upd_acl_tb_tests.svh"

  initial begin
    rng = new(SEED);
    errors = 0;
    checks = 0;
    reset_all();
    test_groups();
    test_directed();
    test_uncorrectable();
    test_random();
    test_fill();

    $display("upd_acl: %0d commands, %0d checks, %0d errors", commands, checks, errors);
    $display(
        "upd_acl: codes ok %0d full %0d unsupported %0d not-found %0d uncorrectable %0d too-large %0d bad %0d",
        seen_code[RC_OK], seen_code[RC_TABLE_FULL], seen_code[RC_UNSUPPORTED_MASK],
        seen_code[RC_NOT_FOUND], seen_code[RC_UNCORRECTABLE], seen_code[RC_TXN_TOO_LARGE],
        seen_code[RC_BAD_COMMAND]);
    $display(
        "upd_acl: modify %0d rewrite %0d emptied %0d identical %0d overflow adds %0d two-row logs %0d aborts %0d",
        seen_modify, seen_rewrite, seen_emptied, seen_identical, seen_ovf_add, seen_two_rows,
        seen_abort);
    $display("upd_acl: maintenance stall cycles %0d, settle waits %0d", seen_stall,
             seen_settle_wait);
    $display("upd_acl: fill of 15 x 200 + 1096 rules placed %0d, overflow entries in use %0d",
             fill_placed, fill_overflow);
    if (seen_code[RC_TABLE_FULL] == 0 || seen_code[RC_UNSUPPORTED_MASK] == 0 || seen_code[RC_NOT_FOUND] == 0 ||
        seen_code[RC_UNCORRECTABLE] == 0 || seen_code[RC_TXN_TOO_LARGE] == 0 || seen_code[RC_BAD_COMMAND] == 0 ||
        seen_modify == 0 || seen_rewrite == 0 || seen_emptied == 0 || seen_identical == 0 || seen_ovf_add == 0 ||
        seen_two_rows == 0 || seen_abort == 0 || seen_stall == 0) begin
      fail("a case was not reached");
    end
    if (fill_placed != ACL_RULES) fail("fill did not place 4096 rules");
    if (errors != 0) $fatal(1, "upd_acl: FAILED");
    $display("upd_acl: PASSED");
    $finish;
  end

endmodule
