module tb_acl_lkp;
  import kc_pkg::*;
  import kc_acl_pkg::*;

  localparam int KeyW = ACL_KEY_WIDE_W;
  localparam int NarrowW = ACL_KEY_NARROW_W;
  localparam int CwW = ACL_SLOT_CW_W;
  localparam int InitRowW = $clog2(INIT_SWEEP_ROWS);
  localparam int InitRows = ACL_ROWS;
  localparam int ResDelay = 15;
  localparam int EccDelay = 6;
  localparam int MaxFailPrints = 20;
  localparam int LookupsPerPhase = 1500;
  localparam int FamiliesBase = 500;
  localparam int FamiliesPending = 60;
  localparam int ScenarioN = 7;
  localparam int ScenarioGroups[ScenarioN] = '{1, 1, 2, 4, 8, 16, 16};
  localparam int ScenarioWidth[ScenarioN] = '{0, 1, 2, 2, 2, 2, 2};

  typedef logic [KeyW-1:0] key_t;

  typedef struct {
    bit          in_ovf;
    int          bank;
    int          row;
    int          slot;
    int          ovf_idx;
    kc_state_e   state;
    bit          tag;
    bit          wide;
    logic [15:0] priority_value;
    logic [15:0] rule_id;
    logic [23:0] action;
    key_t        value;
    key_t        mask;
    bit          gone;
  } rule_t;

  typedef struct {
    int           row;
    int           slot;
    kc_acl_slot_t data;
  } mnt_op_t;

  typedef struct {
    int                idx;
    kc_acl_ovf_entry_t entry;
  } ovf_op_t;

  typedef struct {
    longint      due;
    kc_acl_res_t res;
    int          rule;
  } res_expect_t;

  typedef struct {
    longint due;
    int     fix;
    int     err;
  } ecc_expect_t;

  // dut ports
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b1;
  logic                                  init_busy = 1'b0;
  logic              [     InitRowW-1:0] init_row = '0;

  kc_acl_key_t                           keybld_acl_key_s4 = '0;
  kc_lkp_meta_t                          keybld_acl_meta_s4 = '0;
  logic                                  keybld_acl_init_s4 = 1'b0;
  kc_acl_group_cfg_t                     group_cfg                 [ACL_GROUPS];
  kc_acl_bank_cfg_t                      bank_cfg                  [ ACL_BANKS];

  logic                                  acl_tmem_lkp_valid        [ ACL_BANKS];
  logic              [    ACL_ROW_W-1:0] acl_tmem_lkp_row          [ ACL_BANKS];
  kc_acl_row_t                           tmem_acl_lkp_row_s9       [ ACL_BANKS];
  logic              [    ACL_SLOTS-1:0] tmem_acl_lkp_err_s9       [ ACL_BANKS];
  logic              [    ACL_SLOTS-1:0] tmem_acl_lkp_fix_s9       [ ACL_BANKS];

  logic                                  mnt_req                   [ ACL_BANKS];
  logic                                  mnt_write                 [ ACL_BANKS];
  logic              [    ACL_ROW_W-1:0] mnt_row                   [ ACL_BANKS];
  logic              [    ACL_SLOTS-1:0] mnt_wmask                 [ ACL_BANKS];
  kc_acl_row_t                           mnt_wdata                 [ ACL_BANKS];
  logic                                  mnt_gnt                   [ ACL_BANKS];
  logic                                  mnt_rvalid                [ ACL_BANKS];
  kc_acl_row_t                           mnt_rdata                 [ ACL_BANKS];
  logic              [    ACL_SLOTS-1:0] mnt_rerr                  [ ACL_BANKS];
  logic              [    ACL_SLOTS-1:0] mnt_rfix                  [ ACL_BANKS];
  kc_acl_row_cw_t                        mnt_rraw                  [ ACL_BANKS];
  logic                                  mnt_wdone                 [ ACL_BANKS];

  kc_err_inj_t                           err_inj = '0;
  logic                                  inj_taken;
  logic              [              5:0] ecc_fix_count;
  logic              [              5:0] ecc_err_count;
  logic                                  ecc_fix_any;
  logic                                  ecc_err_any;
  kc_ecc_event_t                         ecc_event;
  logic                                  mnt_stall;

  logic                                  upd_ovf_we = 1'b0;
  logic              [ACL_OVF_IDX_W-1:0] upd_ovf_idx = '0;
  kc_acl_ovf_entry_t                     upd_ovf_entry = '0;
  logic                                  txn_settle = 1'b0;
  logic                                  txn_abort = 1'b0;
  kc_acl_ovf_entry_t                     ovf_upd_entries           [ ACL_OVF_N];

  logic                                  acl_ovf_lkp_valid_s5;
  logic                                  acl_ovf_lkp_wide_s5;
  logic                                  acl_ovf_lkp_parity_s5;
  logic              [         KeyW-1:0] acl_ovf_lkp_key_s5;
  kc_acl_res_t                           ovf_acl_lkp_res_s10;
  kc_acl_res_t                           acl_res_s19;

  always #5 clk = ~clk;

  kc_tmem_acl u_tmem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .init_busy              (init_busy),
      .init_row               (init_row),
      .acl_tmem_lkp_valid     (acl_tmem_lkp_valid),
      .acl_tmem_lkp_row       (acl_tmem_lkp_row),
      .tmem_acl_lkp_row_s9    (tmem_acl_lkp_row_s9),
      .tmem_acl_lkp_err_s9    (tmem_acl_lkp_err_s9),
      .tmem_acl_lkp_fix_s9    (tmem_acl_lkp_fix_s9),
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

  kc_acl_lkp u_lkp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .keybld_acl_key_s4    (keybld_acl_key_s4),
      .keybld_acl_meta_s4   (keybld_acl_meta_s4),
      .keybld_acl_init_s4   (keybld_acl_init_s4),
      .upd_acl_group_cfg    (group_cfg),
      .upd_acl_bank_cfg     (bank_cfg),
      .acl_tmem_lkp_valid   (acl_tmem_lkp_valid),
      .acl_tmem_lkp_row     (acl_tmem_lkp_row),
      .tmem_acl_lkp_row_s9  (tmem_acl_lkp_row_s9),
      .tmem_acl_lkp_err_s9  (tmem_acl_lkp_err_s9),
      .acl_ovf_lkp_valid_s5 (acl_ovf_lkp_valid_s5),
      .acl_ovf_lkp_wide_s5  (acl_ovf_lkp_wide_s5),
      .acl_ovf_lkp_parity_s5(acl_ovf_lkp_parity_s5),
      .acl_ovf_lkp_key_s5   (acl_ovf_lkp_key_s5),
      .ovf_acl_lkp_res_s10  (ovf_acl_lkp_res_s10),
      .acl_res_s19          (acl_res_s19)
  );

  kc_acl_ovf u_ovf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .upd_ovf_we           (upd_ovf_we),
      .upd_ovf_idx          (upd_ovf_idx),
      .upd_ovf_entry        (upd_ovf_entry),
      .ctrl_all_txn_settle  (txn_settle),
      .ctrl_all_txn_abort   (txn_abort),
      .ovf_upd_entries      (ovf_upd_entries),
      .acl_ovf_lkp_valid_s5 (acl_ovf_lkp_valid_s5),
      .acl_ovf_lkp_wide_s5  (acl_ovf_lkp_wide_s5),
      .acl_ovf_lkp_parity_s5(acl_ovf_lkp_parity_s5),
      .acl_ovf_lkp_key_s5   (acl_ovf_lkp_key_s5),
      .ovf_acl_lkp_res_s10  (ovf_acl_lkp_res_s10)
  );

  // results
  int     n_pass = 0;
  int     n_fail = 0;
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

  // coverage of the cases the test is meant to reach
  int cov_bank_hit = 0;
  int cov_ovf_hit = 0;
  int cov_multi = 0;
  int cov_bank_and_ovf = 0;
  int cov_tie_id = 0;
  int cov_range_hit = 0;
  int cov_err = 0;
  int cov_err_hidden = 0;
  int cov_fix = 0;
  int cov_pend_seen = 0;
  int cov_pend_hidden = 0;
  int cov_wide_hit = 0;
  int cov_narrow_hit = 0;
  int cov_off = 0;
  int cov_mnt_busy = 0;

  // reference crc-32c, table driven, and the mix
  logic [31:0] crc_table[256];

  function automatic void crc_init();
    logic [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i);
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? ((c >> 1) ^ 32'h82f6_3b78) : (c >> 1);
      end
      crc_table[i] = c;
    end
  endfunction

  function automatic logic [31:0] ref_crc(input key_t key, input bit wide);
    logic [31:0] crc;
    int nbytes;
    logic [7:0] data_byte;
    nbytes = wide ? KeyW / 8 : NarrowW / 8;
    crc = 32'hffff_ffff;
    for (int b = 0; b < nbytes; b++) begin
      data_byte = key[8*(nbytes-1-b)+:8];
      crc = crc_table[crc[7:0]^data_byte] ^ (crc >> 8);
    end
    return ~crc;
  endfunction

  localparam logic [3:0] Sbox[16] = '{
      4'hc,
      4'h5,
      4'h6,
      4'hb,
      4'h9,
      4'h0,
      4'ha,
      4'hd,
      4'h3,
      4'he,
      4'hf,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  function automatic logic [31:0] ref_mix(input logic [31:0] x);
    logic [31:0] s;
    for (int n = 0; n < 8; n++) begin
      s[4*n+:4] = Sbox[x[4*n+:4]];
    end
    return s ^ ((s << 7) | (s >> 25)) ^ ((s << 19) | (s >> 13));
  endfunction

  function automatic int ref_row(input int bank, input key_t key, input bit wide);
    logic [31:0] mixed;
    mixed =
        ref_mix(ref_crc(key & group_cfg[bank_cfg[bank].group].mask, wide) ^ bank_cfg[bank].seed);
    return int'(mixed[ACL_ROW_W-1:0]);
  endfunction

  function automatic bit bank_reads(input int bank, input bit wide);
    return bank_cfg[bank].valid && group_cfg[bank_cfg[bank].group].valid
        && (group_cfg[bank_cfg[bank].group].wide == wide);
  endfunction

  function automatic bit ref_visible(input kc_state_e state, input bit tag, input bit parity);
    case (state)
      ST_VALID:    return 1'b1;
      ST_PEND_ADD: return tag == parity;
      ST_PEND_DEL: return tag != parity;
      default:     return 1'b0;
    endcase
  endfunction

  // table model
  rule_t rules[$];
  int    slot_rule[ACL_BANKS][ACL_ROWS][ACL_SLOTS];
  bit    slot_err[ACL_BANKS][ACL_ROWS][ACL_SLOTS];
  bit    slot_fix[ACL_BANKS][ACL_ROWS][ACL_SLOTS];
  int    ovf_rule[ACL_OVF_N];
  int    group_n;
  int    next_rule_id;
  key_t  family_key[$];
  bit    family_wide[$];

  function automatic key_t rand_key(input bit wide);
    key_t key;
    for (int w = 0; w < KeyW / 32; w++) begin
      key[32*w+:32] = $urandom;
    end
    if (!wide) begin
      key[KeyW-1:NarrowW] = '0;
    end
    return key;
  endfunction

  // byte-wise masks with some fully cared bytes, some partial ones and the range bits
  function automatic key_t rand_mask(input bit wide);
    key_t mask;
    int   mode;
    int   bytes;
    mask  = '0;
    bytes = (wide ? KeyW : NarrowW) / 8;
    for (int b = 0; b < bytes; b++) begin
      mode = $urandom_range(0, 9);
      if (mode < 3) begin
        mask[8*b+:8] = 8'hff;
      end else if (mode < 5) begin
        mask[8*b+:8] = 8'($urandom);
      end
    end
    mask[RANGE_N-1:0] = RANGE_N'($urandom) & RANGE_N'($urandom);
    return mask;
  endfunction

  function automatic kc_acl_slot_t slot_of(input rule_t rule);
    kc_acl_slot_t slot;
    slot.state          = rule.state;
    slot.tag            = rule.tag;
    slot.wide           = rule.wide;
    slot.priority_value = rule.priority_value;
    slot.rule_id        = rule.rule_id;
    slot.action         = rule.action;
    slot.value          = rule.value;
    return slot;
  endfunction

  function automatic kc_acl_ovf_entry_t entry_of(input rule_t rule);
    kc_acl_ovf_entry_t entry;
    entry.state          = rule.state;
    entry.tag            = rule.tag;
    entry.wide           = rule.wide;
    entry.priority_value = rule.priority_value;
    entry.rule_id        = rule.rule_id;
    entry.action         = rule.action;
    entry.value          = rule.value;
    entry.mask           = rule.mask;
    return entry;
  endfunction

  // priority-ordered linear scan over every rule
  function automatic int ref_best(input key_t key, input bit wide, input bit parity,
                                  output int match_count);
    int best;
    best = -1;
    match_count = 0;
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].gone || rules[i].wide != wide) continue;
      if (!rules[i].in_ovf && slot_err[rules[i].bank][rules[i].row][rules[i].slot]) continue;
      if (!ref_visible(rules[i].state, rules[i].tag, parity)) continue;
      if ((key & rules[i].mask) != rules[i].value) continue;
      match_count++;
      if (best < 0 || rules[i].priority_value > rules[best].priority_value
          || (rules[i].priority_value == rules[best].priority_value
              && rules[i].rule_id < rules[best].rule_id)) begin
        best = i;
      end
    end
    return best;
  endfunction

  // lookup driver and scoreboard
  res_expect_t res_q                       [$];
  ecc_expect_t ecc_q                       [$];
  bit          traffic_on = 1'b0;
  bit          traffic_parity_fixed = 1'b0;
  bit          traffic_parity = 1'b0;
  bit          ecc_check_on = 1'b1;
  int          lookups_left = 0;

  function automatic key_t pick_key(input bit wide);
    key_t key;
    int   pick;
    int   tries;
    key = rand_key(wide);
    if ($urandom_range(0, 3) == 0) begin
      return key;
    end
    tries = 0;
    while (tries < 20) begin
      pick = $urandom_range(0, family_key.size() - 1);
      if (family_wide[pick] == wide) begin
        key = family_key[pick];
        if ($urandom_range(0, 3) == 0) begin
          key[$urandom_range(0, (wide?KeyW : NarrowW)-1)] ^= 1'b1;
        end
        return key;
      end
      tries++;
    end
    return key;
  endfunction

  function automatic void drive_lookup();
    kc_acl_res_t exp;
    int          best;
    int          match_count;
    int          mode;
    int          second;
    int          fix;
    int          err;
    int          row;
    bit          wide;
    bit          parity;
    key_t        key;

    keybld_acl_key_s4  = '0;
    keybld_acl_meta_s4 = '0;
    keybld_acl_init_s4 = !init_busy;
    exp                = '0;
    best               = -1;
    fix                = 0;
    err                = 0;
    if (!traffic_on || lookups_left == 0) begin
      res_q.push_back('{due: cycle + ResDelay, res: exp, rule: -1});
      ecc_q.push_back('{due: cycle + EccDelay, fix: 0, err: 0});
      return;
    end
    lookups_left--;
    mode = $urandom_range(0, 19);
    if (family_wide.size() == 0) begin
      wide = 1'($urandom);
      key  = rand_key(wide);
    end else begin
      wide = family_wide[$urandom_range(0, family_wide.size()-1)];
      key  = pick_key(wide);
    end
    parity = traffic_parity_fixed ? traffic_parity : 1'($urandom);
    keybld_acl_meta_s4.valid = 1'b1;
    keybld_acl_meta_s4.epoch = EPOCH_W'($urandom);
    keybld_acl_meta_s4.epoch[0] = parity;
    keybld_acl_meta_s4.tag = PV_TAG_W'($urandom);
    keybld_acl_key_s4.valid = (mode != 0);
    keybld_acl_key_s4.wide = wide;
    keybld_acl_key_s4.key = key;
    if (mode == 1) begin
      keybld_acl_init_s4 = 1'b0;
    end
    if (!keybld_acl_key_s4.valid || !keybld_acl_init_s4) begin
      cov_off++;
    end else begin
      best = ref_best(key, wide, parity, match_count);
      for (int b = 0; b < ACL_BANKS; b++) begin
        if (!bank_reads(b, wide)) continue;
        row = ref_row(b, key, wide);
        for (int s = 0; s < ACL_SLOTS; s++) begin
          err += int'(slot_err[b][row][s]);
          fix += int'(slot_fix[b][row][s]);
          if (slot_err[b][row][s] && slot_rule[b][row][s] >= 0
              && (key & rules[slot_rule[b][row][s]].mask) == rules[slot_rule[b][row][s]].value
              && rules[slot_rule[b][row][s]].wide == wide) begin
            cov_err_hidden++;
          end
        end
      end
      exp.err = (err != 0);
      cov_err += int'(err != 0);
      cov_fix += int'(fix != 0);
      if (best >= 0) begin
        exp.hit            = 1'b1;
        exp.overflow       = rules[best].in_ovf;
        exp.action         = rules[best].action;
        exp.priority_value = rules[best].priority_value;
        exp.rule_id        = rules[best].rule_id;
        cov_bank_hit += int'(!rules[best].in_ovf);
        cov_ovf_hit += int'(rules[best].in_ovf);
        cov_multi += int'(match_count > 1);
        cov_range_hit += int'(rules[best].mask[RANGE_N-1:0] != '0);
        cov_wide_hit += int'(wide);
        cov_narrow_hit += int'(!wide);
        cov_pend_seen += int'(rules[best].state != ST_VALID);
        second = -1;
        for (int i = 0; i < rules.size(); i++) begin
          if (i == best || rules[i].gone || rules[i].wide != wide) continue;
          if (!rules[i].in_ovf && slot_err[rules[i].bank][rules[i].row][rules[i].slot]) continue;
          if ((key & rules[i].mask) != rules[i].value) continue;
          if (!ref_visible(rules[i].state, rules[i].tag, parity)) begin
            cov_pend_hidden++;
            continue;
          end
          if (rules[i].priority_value == rules[best].priority_value) begin
            cov_tie_id++;
          end
          if (rules[i].in_ovf != rules[best].in_ovf) begin
            second = i;
          end
        end
        cov_bank_and_ovf += int'(second >= 0);
      end
    end
    res_q.push_back('{due: cycle + ResDelay, res: exp, rule: best});
    ecc_q.push_back('{due: cycle + EccDelay, fix: ecc_check_on ? fix : -1,
                    err: ecc_check_on ? err : -1});
  endfunction

  function automatic void check_outputs();
    while (res_q.size() > 0 && res_q[0].due == cycle) begin
      check(acl_res_s19 == res_q[0].res, $sformatf(
            "result hit %0d err %0d ovf %0d prio %0d id %0d act %0h, expected hit %0d err %0d ovf %0d prio %0d id %0d act %0h",
            acl_res_s19.hit,
            acl_res_s19.err,
            acl_res_s19.overflow,
            acl_res_s19.priority_value,
            acl_res_s19.rule_id,
            acl_res_s19.action,
            res_q[0].res.hit,
            res_q[0].res.err,
            res_q[0].res.overflow,
            res_q[0].res.priority_value,
            res_q[0].res.rule_id,
            res_q[0].res.action
            ));
      void'(res_q.pop_front());
    end
    while (ecc_q.size() > 0 && ecc_q[0].due == cycle) begin
      if (ecc_q[0].err >= 0) begin
        check(int'(ecc_err_count) == ecc_q[0].err && int'(ecc_fix_count) == ecc_q[0].fix, $sformatf(
              "ecc counts fix %0d err %0d, expected %0d %0d",
              ecc_fix_count,
              ecc_err_count,
              ecc_q[0].fix,
              ecc_q[0].err
              ));
      end
      void'(ecc_q.pop_front());
    end
  endfunction

  // maintenance writers, one queue per bank
  mnt_op_t mnt_q               [ACL_BANKS] [$];
  int      mnt_state           [ACL_BANKS];
  bit      mnt_take            [ACL_BANKS];
  ovf_op_t ovf_q               [        $];
  bit      pulse_settle = 1'b0;
  bit      pulse_abort = 1'b0;
  bit      inj_seen = 1'b0;

  function automatic void mnt_drive();
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (mnt_state[b] == 1 && mnt_take[b]) begin
        mnt_state[b] = 2;
        void'(mnt_q[b].pop_front());
      end
      if (mnt_state[b] == 2 && mnt_wdone[b]) begin
        mnt_state[b] = 0;
      end
      if (mnt_state[b] == 0 && mnt_q[b].size() > 0) begin
        mnt_state[b] = 1;
      end
      mnt_req[b]   = (mnt_state[b] == 1);
      mnt_write[b] = 1'b1;
      if (mnt_state[b] == 1) begin
        mnt_row[b] = ACL_ROW_W'(mnt_q[b][0].row);
        mnt_wmask[b] = ACL_SLOTS'(1) << mnt_q[b][0].slot;
        mnt_wdata[b] = '0;
        mnt_wdata[b][mnt_q[b][0].slot] = mnt_q[b][0].data;
      end
    end
  endfunction

  function automatic bit mnt_idle();
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (mnt_state[b] != 0 || mnt_q[b].size() > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every cycle: checks, new inputs, then the grant that the next edge will see
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    check_outputs();
    upd_ovf_we = 1'b0;
    if (ovf_q.size() > 0) begin
      upd_ovf_we    = 1'b1;
      upd_ovf_idx   = ACL_OVF_IDX_W'(ovf_q[0].idx);
      upd_ovf_entry = ovf_q[0].entry;
      void'(ovf_q.pop_front());
    end
    txn_settle   = pulse_settle;
    txn_abort    = pulse_abort;
    pulse_settle = 1'b0;
    pulse_abort  = 1'b0;
    // the arm drops one edge after the bank took it, so that the taking write keeps its flip
    if (inj_seen) begin
      err_inj.arm = 1'b0;
      inj_seen    = 1'b0;
    end else if (inj_taken) begin
      inj_seen = 1'b1;
    end
    mnt_drive();
    drive_lookup();
    #1;
    for (int b = 0; b < ACL_BANKS; b++) begin
      mnt_take[b] = mnt_req[b] && mnt_gnt[b];
      cov_mnt_busy += int'(mnt_req[b] && !mnt_gnt[b]);
    end
  end

  function automatic bit quiet();
    return mnt_idle() && ovf_q.size() == 0 && !pulse_settle && !pulse_abort
        && !(traffic_on && lookups_left > 0);
  endfunction

  task automatic run_until_quiet();
    while (!quiet()) begin
      @(posedge clk);
    end
    repeat (ResDelay + 2) @(posedge clk);
  endtask

  // model writes follow the bank: the written slot is clean, the others come back corrected or stay raw
  function automatic void model_slot_write(input int bank, input int row, input int slot);
    slot_err[bank][row][slot] = 1'b0;
    for (int s = 0; s < ACL_SLOTS; s++) begin
      slot_fix[bank][row][s] = 1'b0;
    end
  endfunction

  function automatic void queue_bank_write(input int idx);
    mnt_q[rules[idx].bank].push_back('{row: rules[idx].row, slot: rules[idx].slot,
                                     data: slot_of(rules[idx])});
    model_slot_write(rules[idx].bank, rules[idx].row, rules[idx].slot);
  endfunction

  function automatic void ovf_write(input int idx, input kc_acl_ovf_entry_t entry);
    ovf_q.push_back('{idx: idx, entry: entry});
  endfunction

  // placement: a free slot in one of the group's hashed rows, else the overflow array
  function automatic void add_rule(input bit wide, input key_t key, input int group,
                                   input bit use_ovf, input kc_state_e state, input bit tag,
                                   input logic [15:0] priority_value);
    rule_t rule;
    int    candidates[$];
    int    bank;
    int    row;
    int    slot;
    int    ovf_free[$];
    rule.state          = state;
    rule.tag            = tag;
    rule.wide           = wide;
    rule.priority_value = priority_value;
    rule.rule_id        = 16'(next_rule_id);
    rule.action         = 24'($urandom);
    rule.gone           = 1'b0;
    next_rule_id        = next_rule_id + 1 + $urandom_range(0, 3);
    rule.in_ovf         = 1'b1;
    if (!use_ovf) begin
      rule.mask = group_cfg[group].mask;
      for (int b = 0; b < ACL_BANKS; b++) begin
        if (bank_cfg[b].valid && bank_cfg[b].group == ACL_GROUP_IDX_W'(group)) begin
          row = ref_row(b, key, wide);
          for (int s = 0; s < ACL_SLOTS; s++) begin
            if (slot_rule[b][row][s] < 0) begin
              candidates.push_back(b * ACL_ROWS * ACL_SLOTS + row * ACL_SLOTS + s);
            end
          end
        end
      end
      if (candidates.size() > 0) begin
        slot = candidates[$urandom_range(0, candidates.size()-1)];
        rule.in_ovf = 1'b0;
        rule.bank = slot / (ACL_ROWS * ACL_SLOTS);
        rule.row = (slot / ACL_SLOTS) % ACL_ROWS;
        rule.slot = slot % ACL_SLOTS;
      end
    end else begin
      rule.mask = rand_mask(wide);
    end
    rule.value = key & rule.mask;
    if (rule.in_ovf) begin
      for (int i = 0; i < ACL_OVF_N; i++) begin
        if (ovf_rule[i] < 0) ovf_free.push_back(i);
      end
      if (ovf_free.size() == 0) return;
      rule.ovf_idx = ovf_free[$urandom_range(0, ovf_free.size()-1)];
    end
    rules.push_back(rule);
    if (rule.in_ovf) begin
      ovf_rule[rule.ovf_idx] = rules.size() - 1;
      ovf_write(rule.ovf_idx, entry_of(rule));
    end else begin
      slot_rule[rule.bank][rule.row][rule.slot] = rules.size() - 1;
      queue_bank_write(rules.size() - 1);
    end
  endfunction

  // a family is several rules of one base key in different groups and the overflow array
  function automatic void add_family(input kc_state_e state, input bit tag);
    bit          wide;
    key_t        key;
    int          group;
    int          members;
    logic [15:0] priority_value;
    group = $urandom_range(0, group_n - 1);
    wide  = group_cfg[group].wide;
    key   = rand_key(wide);
    family_key.push_back(key);
    family_wide.push_back(wide);
    members = $urandom_range(1, 4);
    priority_value = 16'($urandom_range(0, 3));
    for (int m = 0; m < members; m++) begin
      if ($urandom_range(0, 5) == 0) begin
        add_rule(wide, key, 0, 1'b1, state, tag, priority_value);
      end else begin
        for (int tries = 0; tries < 8; tries++) begin
          group = $urandom_range(0, group_n - 1);
          if (group_cfg[group].wide == wide) break;
        end
        if (group_cfg[group].wide == wide) begin
          add_rule(wide, key, group, 1'b0, state, tag, priority_value);
        end
      end
      if ($urandom_range(0, 1) == 0) begin
        priority_value = 16'($urandom_range(0, 3));
      end
    end
  endfunction

  // groups and banks; each group gets at least one bank and a few banks stay unassigned
  function automatic void configure(input int groups, input int wide_mode);
    int owner [$];
    int spare;
    group_n = groups;
    for (int g = 0; g < ACL_GROUPS; g++) begin
      group_cfg[g] = '0;
      if (g < groups) begin
        group_cfg[g].valid = 1'b1;
        group_cfg[g].wide  = (wide_mode == 2) ? 1'($urandom) : 1'(wide_mode);
        group_cfg[g].mask  = rand_mask(group_cfg[g].wide);
      end else if ($urandom_range(0, 1) == 0) begin
        group_cfg[g].mask = rand_mask(1'b1);
      end
    end
    spare = (groups < ACL_BANKS) ? $urandom_range(0, 2) : 0;
    for (int b = 0; b < ACL_BANKS; b++) begin
      owner.push_back((b < groups) ? b : $urandom_range(0, groups - 1));
    end
    owner.shuffle();
    for (int b = 0; b < ACL_BANKS; b++) begin
      bank_cfg[b].valid = 1'b1;
      bank_cfg[b].group = ACL_GROUP_IDX_W'(owner[b]);
      bank_cfg[b].seed  = $urandom;
    end
    // unassigned banks are taken from groups that own more than one
    for (int k = 0; k < spare; k++) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        int count;
        count = 0;
        for (int c = 0; c < ACL_BANKS; c++) begin
          count += int'(bank_cfg[c].valid && bank_cfg[c].group == bank_cfg[b].group);
        end
        if (bank_cfg[b].valid && count > 1) begin
          bank_cfg[b].valid = 1'b0;
          break;
        end
      end
    end
  endfunction

  task automatic reset_and_init();
    rst_n = 1'b0;
    traffic_on = 1'b0;
    for (int b = 0; b < ACL_BANKS; b++) begin
      mnt_q[b].delete();
      mnt_state[b] = 0;
      mnt_take[b]  = 1'b0;
      mnt_req[b]   = 1'b0;
      mnt_write[b] = 1'b0;
      mnt_row[b]   = '0;
      mnt_wmask[b] = '0;
      mnt_wdata[b] = '0;
      for (int r = 0; r < ACL_ROWS; r++) begin
        for (int s = 0; s < ACL_SLOTS; s++) begin
          slot_rule[b][r][s] = -1;
          slot_err[b][r][s]  = 1'b0;
          slot_fix[b][r][s]  = 1'b0;
        end
      end
    end
    for (int i = 0; i < ACL_OVF_N; i++) begin
      ovf_rule[i] = -1;
    end
    rules.delete();
    family_key.delete();
    family_wide.delete();
    res_q.delete();
    ecc_q.delete();
    next_rule_id = $urandom_range(0, 99);
    repeat (3) @(negedge clk);
    check(!ecc_event.valid && ecc_fix_count == '0 && ecc_err_count == '0 && !ecc_fix_any && !ecc_err_any,
          "ecc report idle in reset");
    rst_n = 1'b1;
    init_busy = 1'b1;
    for (int r = 0; r < InitRows; r++) begin
      init_row = InitRowW'(r);
      @(negedge clk);
      check(!ecc_event.valid, "no ecc event during the init sweep");
    end
    init_busy = 1'b0;
    init_row  = '0;
    @(negedge clk);
  endtask

  // one injected error in the slot of a rule, through a rewrite of that slot
  task automatic inject(input bit double_bit);
    int idx;
    int a;
    for (int tries = 0; tries < 200; tries++) begin
      idx = $urandom_range(0, rules.size() - 1);
      if (!rules[idx].in_ovf && !rules[idx].gone
          && !slot_err[rules[idx].bank][rules[idx].row][rules[idx].slot]) begin
        break;
      end
      idx = -1;
    end
    if (idx < 0) return;
    a                  = $urandom_range(0, CwW - 1);
    err_inj.arm        = 1'b1;
    err_inj.table_id   = TBL_ACL;
    err_inj.slot       = 4'(rules[idx].slot);
    err_inj.double_bit = double_bit;
    err_inj.bit_a      = 10'(a);
    err_inj.bit_b      = 10'((a + 1 + $urandom_range(0, CwW - 2)) % CwW);
    queue_bank_write(idx);
    run_until_quiet();
    check(!err_inj.arm, "injection taken");
    if (double_bit) begin
      slot_err[rules[idx].bank][rules[idx].row][rules[idx].slot] = 1'b1;
    end else begin
      slot_fix[rules[idx].bank][rules[idx].row][rules[idx].slot] = 1'b1;
    end
  endtask

  function automatic void traffic(input int lookups, input bit fixed, input bit parity,
                                  input bit ecc_on);
    traffic_on           = 1'b1;
    traffic_parity_fixed = fixed;
    traffic_parity       = parity;
    ecc_check_on         = ecc_on;
    lookups_left         = lookups;
  endfunction

  // a transaction: pending adds and deletes, lookups of both parities, then settle or abort under traffic
  task automatic transaction(input bit settle);
    bit tag;
    int dels[$];
    int first_new;
    tag = 1'($urandom);
    first_new = rules.size();
    for (int f = 0; f < FamiliesPending; f++) begin
      add_family(ST_PEND_ADD, tag);
    end
    for (int k = 0; k < 80; k++) begin
      int idx;
      idx = $urandom_range(0, first_new - 1);
      if (rules[idx].gone || rules[idx].state != ST_VALID) continue;
      if (!rules[idx].in_ovf && slot_err[rules[idx].bank][rules[idx].row][rules[idx].slot])
        continue;
      rules[idx].state = ST_PEND_DEL;
      rules[idx].tag   = tag;
      dels.push_back(idx);
      if (rules[idx].in_ovf) begin
        ovf_write(rules[idx].ovf_idx, entry_of(rules[idx]));
      end else begin
        queue_bank_write(idx);
      end
    end
    run_until_quiet();

    traffic(LookupsPerPhase, 1'b0, 1'b0, 1'b1);
    run_until_quiet();

    // a lookup of the parity that keeps every pending slot's visibility may overlap the rewrites
    traffic(LookupsPerPhase / 2, 1'b1, settle ? tag : !tag, 1'b0);
    repeat (20) @(posedge clk);
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].gone || rules[i].state == ST_VALID || rules[i].state == ST_EMPTY) continue;
      if (rules[i].in_ovf) continue;
      if (slot_err[rules[i].bank][rules[i].row][rules[i].slot]) continue;
      rules[i].state = (settle == (rules[i].state == ST_PEND_ADD)) ? ST_VALID : ST_EMPTY;
      queue_bank_write(i);
    end
    pulse_settle = settle;
    pulse_abort  = !settle;
    @(posedge clk);
    while (pulse_settle || pulse_abort) begin
      @(posedge clk);
    end
    for (int i = 0; i < ACL_OVF_N; i++) begin
      int idx;
      idx = ovf_rule[i];
      if (idx < 0 || rules[idx].state == ST_VALID || rules[idx].state == ST_EMPTY) continue;
      rules[idx].state = (settle == (rules[idx].state == ST_PEND_ADD)) ? ST_VALID : ST_EMPTY;
    end
    run_until_quiet();

    // emptied rules leave the model and free their places
    for (int i = 0; i < rules.size(); i++) begin
      if (rules[i].gone || rules[i].state != ST_EMPTY) continue;
      rules[i].gone = 1'b1;
      if (rules[i].in_ovf) begin
        ovf_rule[rules[i].ovf_idx] = -1;
      end else if (!slot_err[rules[i].bank][rules[i].row][rules[i].slot]) begin
        slot_rule[rules[i].bank][rules[i].row][rules[i].slot] = -1;
      end
    end
    for (int i = 0; i < ACL_OVF_N; i++) begin
      if (ovf_rule[i] >= 0) begin
        check(ovf_upd_entries[i] == entry_of(rules[ovf_rule[i]]), $sformatf(
              "overflow entry %0d state %0d after %s",
              i,
              ovf_upd_entries[i].state,
              settle ? "settle" : "abort"
              ));
      end else begin
        check(ovf_upd_entries[i].state == ST_EMPTY, $sformatf("overflow entry %0d not empty", i));
      end
    end

    traffic(LookupsPerPhase, 1'b0, 1'b0, 1'b1);
    run_until_quiet();
  endtask

  task automatic scenario(input int groups, input int wide_mode, input bit settle);
    $display("scenario: %0d groups, width mode %0d, %s", groups, wide_mode,
             settle ? "settle" : "abort");
    configure(groups, wide_mode);
    reset_and_init();

    // lookups during the init sweep and right after it
    traffic(100, 1'b0, 1'b0, 1'b1);
    run_until_quiet();

    for (int f = 0; f < FamiliesBase; f++) begin
      add_family(ST_VALID, 1'b0);
    end
    run_until_quiet();
    for (int k = 0; k < 3; k++) begin
      inject(k < 2);
    end

    traffic(LookupsPerPhase, 1'b0, 1'b0, 1'b1);
    run_until_quiet();
    transaction(settle);
  endtask

  initial begin
    // a reset edge after time zero, so that every asynchronous reset sees it
    #1;
    crc_init();
    for (int g = 0; g < ACL_GROUPS; g++) begin
      group_cfg[g] = '0;
    end
    for (int b = 0; b < ACL_BANKS; b++) begin
      bank_cfg[b] = '0;
    end

    // the reference hash against the package definition
    for (int k = 0; k < 50; k++) begin
      key_t key;
      bit   wide;
      wide = 1'($urandom);
      key  = rand_key(wide);
      check(ref_crc(key, wide) == crc32c_acl_key(key, wide), "reference crc");
    end

    // width mode 0 narrow, 1 wide, 2 mixed
    for (int k = 0; k < ScenarioN; k++) begin
      scenario(ScenarioGroups[k], ScenarioWidth[k], k % 2 == 0);
    end

    $display(
        "coverage: bank hits %0d, overflow hits %0d, several matches %0d, bank and overflow %0d",
        cov_bank_hit, cov_ovf_hit, cov_multi, cov_bank_and_ovf);
    $display("coverage: equal priority %0d, range bits %0d, narrow %0d, wide %0d", cov_tie_id,
             cov_range_hit, cov_narrow_hit, cov_wide_hit);
    $display("coverage: uncorrectable rows %0d, hidden by error %0d, corrected rows %0d", cov_err,
             cov_err_hidden, cov_fix);
    $display("coverage: pending seen %0d, pending hidden %0d, off %0d, maintenance waits %0d",
             cov_pend_seen, cov_pend_hidden, cov_off, cov_mnt_busy);
    check(cov_bank_hit > 0 && cov_ovf_hit > 0 && cov_multi > 0 && cov_bank_and_ovf > 0,
          "coverage of hits");
    check(cov_tie_id > 0 && cov_range_hit > 0 && cov_narrow_hit > 0 && cov_wide_hit > 0,
          "coverage of ties, range bits and widths");
    check(cov_err > 0 && cov_err_hidden > 0 && cov_fix > 0, "coverage of ecc");
    check(cov_pend_seen > 0 && cov_pend_hidden > 0 && cov_off > 0, "coverage of pending states");
    $display("checks: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) begin
      $fatal(1, "acl lookup test failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
