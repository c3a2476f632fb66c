module kc_upd_acl
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                 ctrl_acl_start,
    // the cookie stays with the controller
    // verilator lint_off UNUSEDSIGNAL
    input kc_cmd_hdr_t                                          ctrl_all_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [ACL_CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] ctrl_all_beats,
    input logic                                                 ctrl_all_parity,
    input logic        [  ACL_LOG_SPACE_W-1:0]                  ctrl_all_log_space,

    output logic        acl_ctrl_done,
    output kc_rcode_e   acl_ctrl_code,
    output logic        acl_ctrl_change,
    output logic        acl_ctrl_log_valid,
    output kc_txn_row_t acl_ctrl_log_row,

    input  logic        ctrl_acl_settle_valid,
    input  logic        ctrl_all_settle_abort,
    input  kc_txn_row_t ctrl_all_settle_row,
    output logic        acl_ctrl_settle_ready,
    output logic        acl_ctrl_settle_idle,

    output kc_acl_group_cfg_t upd_acl_group_cfg[ACL_GROUPS],
    output kc_acl_bank_cfg_t  upd_acl_bank_cfg [ ACL_BANKS],

    output logic                        upd_tmem_acl_mnt_req   [ACL_BANKS],
    output logic                        upd_tmem_acl_mnt_write [ACL_BANKS],
    output logic        [ACL_ROW_W-1:0] upd_tmem_acl_mnt_row   [ACL_BANKS],
    output logic        [ACL_SLOTS-1:0] upd_tmem_acl_mnt_wmask [ACL_BANKS],
    output kc_acl_row_t                 upd_tmem_acl_mnt_wdata [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_gnt   [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_rvalid[ACL_BANKS],
    input  kc_acl_row_t                 tmem_upd_acl_mnt_rdata [ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr  [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_wdone [ACL_BANKS],

    input logic                   audit_acl_count_valid,
    input logic [ACL_COUNT_W-1:0] audit_acl_count      [ACL_BANKS],

    output logic                                  upd_ovf_we,
    output logic              [ACL_OVF_IDX_W-1:0] upd_ovf_idx,
    output kc_acl_ovf_entry_t                     upd_ovf_entry,
    input  kc_acl_ovf_entry_t                     ovf_upd_entries[ACL_OVF_N],

    output logic                            upd_aclhit_clr_valid,
    output kc_upd_acl_loc_t                 upd_aclhit_clr_loc,
    output logic            [ACL_ROW_W-1:0] upd_aclhit_clr_row
);

  localparam int NarrowBeats = ACL_KEY_NARROW_W / AXIS_DATA_W + 1;
  localparam int WideBeats = ACL_KEY_WIDE_W / AXIS_DATA_W;
  localparam int NarrowTopW = ACL_KEY_NARROW_W - (NarrowBeats - 1) * AXIS_DATA_W;

  kc_upd_acl_state_e                      state_q;
  kc_upd_acl_state_e                      state_d;
  kc_upd_acl_cmd_t                        cmd_c;
  kc_upd_acl_cmd_t                        cmd_q;
  kc_upd_acl_plan_t                       plan_c;
  kc_upd_acl_plan_t                       plan_q;
  kc_rcode_e                              code_q;
  logic                                   change_q;
  logic                                   write_first_q;
  logic                                   ovf_add_pend_q;
  logic                                   ovf_old_pend_q;
  logic                                   log_add_pend_q;
  logic                                   log_old_pend_q;

  // decode
  logic              [ACL_KEY_WIDE_W-1:0] field_value;
  logic              [ACL_KEY_WIDE_W-1:0] field_mask;
  logic                                   pad_value;
  logic                                   pad_mask;
  logic                                   pad_action;

  // decision inputs
  logic                                   group_hit;
  logic                                   group_refuse;
  logic              [     ACL_BANKS-1:0] cand;
  logic              [     ACL_ROW_W-1:0] bank_row            [ACL_BANKS];
  logic                                   ovf_done;
  logic                                   ovf_found;
  logic                                   ovf_pend;
  logic              [ ACL_OVF_IDX_W-1:0] ovf_found_idx;
  logic              [    ACL_PRIO_W-1:0] ovf_priority;
  logic              [  ACL_ACTION_W-1:0] ovf_action;
  logic                                   ovf_free;
  logic              [ ACL_OVF_IDX_W-1:0] ovf_free_idx;
  logic                                   rows_err;
  logic                                   rows_found;
  logic                                   rows_found_pend;
  logic              [ACL_BANK_IDX_W-1:0] rows_found_bank;
  logic              [ACL_SLOT_IDX_W-1:0] rows_found_slot;
  logic              [    ACL_PRIO_W-1:0] rows_found_priority;
  logic              [  ACL_ACTION_W-1:0] rows_found_action;
  logic                                   rows_place;
  logic              [ACL_BANK_IDX_W-1:0] rows_place_bank;
  logic              [ACL_SLOT_IDX_W-1:0] rows_place_slot;
  logic                                   read_done;
  logic                                   write_idle;

  logic                                   found;
  logic                                   found_pend;
  kc_upd_acl_loc_t                        found_loc;
  kc_upd_acl_loc_t                        place_loc;
  logic              [    ACL_PRIO_W-1:0] found_priority;
  logic              [  ACL_ACTION_W-1:0] found_action;
  logic                                   log_add;
  logic                                   log_old;
  logic                                   write_done;

  // settle lanes and count updates
  logic                                   settle_rows_req     [ACL_BANKS];
  logic                                   settle_rows_write   [ACL_BANKS];
  logic              [     ACL_ROW_W-1:0] settle_rows_row     [ACL_BANKS];
  logic              [     ACL_SLOTS-1:0] settle_rows_wmask   [ACL_BANKS];
  kc_acl_row_t                            settle_rows_wdata   [ACL_BANKS];
  logic                                   rows_settle_gnt     [ACL_BANKS];
  logic              [    ACL_FREE_W-1:0] settle_cfg_dec      [ACL_BANKS];
  logic                                   count_inc;
  logic                                   count_dec;

  // command fields from the beats
  always_comb begin
    logic [ACL_CMD_BEATS_MAX-1:0][AXIS_DATA_W-1:0] beats;
    int                                            first_value;
    int                                            first_mask;
    beats       = ctrl_all_beats;
    first_value = 1;
    first_mask  = 1;

    cmd_c       = '0;
    unique case (ctrl_all_hdr.opcode)
      OP_ACL_INSERT: cmd_c.op = AU_OP_INSERT;
      OP_ACL_DELETE: cmd_c.op = AU_OP_DELETE;
      OP_ACL_GROUP:  cmd_c.op = AU_OP_GROUP;
      default:       cmd_c.op = AU_OP_OTHER;
    endcase
    cmd_c.wide = ctrl_all_hdr.flags[FLAG_ACL_WIDE];
    cmd_c.rule_id = ctrl_all_hdr.arg[RULE_ID_W-1:0];
    cmd_c.priority_value = ctrl_all_hdr.arg[31-:ACL_PRIO_W];
    cmd_c.group = ctrl_all_hdr.arg[ACL_GROUP_IDX_W-1:0];
    cmd_c.bank_mask = beats[0][63-:ACL_BANKS];
    cmd_c.seed = beats[0][SEED_W-1:0];
    cmd_c.action = beats[0][ACL_ACTION_W-1:0];
    pad_action = (cmd_c.op != AU_OP_GROUP) && (beats[0][AXIS_DATA_W-1:ACL_ACTION_W] != '0);

    if (cmd_c.op != AU_OP_GROUP) begin
      first_mask = cmd_c.wide ? 1 + WideBeats : 1 + NarrowBeats;
    end

    // a narrow field is three beats, the last one holding its top 32 bits
    field_value = '0;
    field_mask  = '0;
    pad_value   = 1'b0;
    pad_mask    = 1'b0;
    if (cmd_c.wide) begin
      for (int k = 0; k < WideBeats; k++) begin
        field_value[AXIS_DATA_W*k+:AXIS_DATA_W] = beats[first_value+k];
        field_mask[AXIS_DATA_W*k+:AXIS_DATA_W]  = beats[first_mask+k];
      end
    end else begin
      for (int k = 0; k < NarrowBeats - 1; k++) begin
        field_value[AXIS_DATA_W*k+:AXIS_DATA_W] = beats[first_value+k];
        field_mask[AXIS_DATA_W*k+:AXIS_DATA_W]  = beats[first_mask+k];
      end
      field_value[AXIS_DATA_W*(NarrowBeats-1)+:NarrowTopW] =
          beats[first_value+NarrowBeats-1][NarrowTopW-1:0];
      field_mask[AXIS_DATA_W*(NarrowBeats-1)+:NarrowTopW] =
          beats[first_mask+NarrowBeats-1][NarrowTopW-1:0];
      pad_value = (cmd_c.op != AU_OP_GROUP) &&
          (beats[first_value+NarrowBeats-1][AXIS_DATA_W-1:NarrowTopW] != '0);
      pad_mask = beats[first_mask+NarrowBeats-1][AXIS_DATA_W-1:NarrowTopW] != '0;
    end
    cmd_c.mask      = field_mask;
    cmd_c.value     = field_value & field_mask;
    cmd_c.malformed = (cmd_c.op == AU_OP_OTHER) || pad_action || pad_value || pad_mask;
  end

  always_ff @(posedge clk) begin
    if ((state_q == AU_IDLE) && ctrl_acl_start) begin
      cmd_q <= cmd_c;
    end
  end

  // sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AU_IDLE:  if (ctrl_acl_start) state_d = AU_MATCH;
      AU_MATCH: begin
        if (cmd_q.malformed) state_d = AU_DONE;
        else if (cmd_q.op == AU_OP_GROUP) state_d = AU_GROUP;
        else state_d = AU_HASH;
      end
      AU_HASH:  state_d = AU_READ;
      AU_READ:  if (read_done && ovf_done) state_d = AU_PICK;
      AU_PICK:  state_d = AU_PLAN;
      AU_PLAN:  state_d = (plan_c.add_valid || plan_c.old_valid) ? AU_WRITE : AU_DONE;
      AU_WRITE: if (write_done) state_d = AU_DONE;
      AU_GROUP: state_d = AU_DONE;
      AU_DONE:  state_d = AU_IDLE;
      default:  state_d = AU_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AU_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // decision
  always_comb begin
    found = rows_found || ovf_found;
    found_pend = rows_found ? rows_found_pend : ovf_pend;
    found_priority = rows_found ? rows_found_priority : ovf_priority;
    found_action = rows_found ? rows_found_action : ovf_action;
    found_loc = '{
        overflow: !rows_found,
        bank: rows_found_bank,
        slot: rows_found_slot,
        index: ovf_found_idx
    };
    place_loc = '{
        overflow: !rows_place,
        bank: rows_place_bank,
        slot: rows_place_slot,
        index: ovf_free_idx
    };

    plan_c = '0;
    plan_c.code = RC_OK;
    if (rows_err) begin
      plan_c.code = RC_UNCORRECTABLE;
    end else if (cmd_q.op == AU_OP_DELETE) begin
      if (!found) begin
        plan_c.code = RC_NOT_FOUND;
      end else begin
        plan_c.old_valid = 1'b1;
        plan_c.old_empty = found_pend;
        plan_c.old_loc   = found_loc;
      end
    end else if (found && found_pend) begin
      plan_c.add_valid = 1'b1;
      plan_c.add_loc   = found_loc;
    end else if (found && (found_priority == cmd_q.priority_value) &&
                 (found_action == cmd_q.action)) begin
      plan_c.code = RC_OK;
    end else if (!rows_place && !ovf_free) begin
      plan_c.code = group_hit ? RC_TABLE_FULL : RC_UNSUPPORTED_MASK;
    end else begin
      plan_c.add_valid = 1'b1;
      plan_c.add_new   = 1'b1;
      plan_c.add_loc   = place_loc;
      plan_c.old_valid = found;
      plan_c.old_loc   = found_loc;
    end
    plan_c.old_priority = found_priority;
    plan_c.old_action = found_action;

    // rows that get a new pending slot go to the log, a row holding both copies once
    log_add = plan_c.add_valid && plan_c.add_new && !plan_c.add_loc.overflow;
    log_old = plan_c.old_valid && !plan_c.old_empty && !plan_c.old_loc.overflow &&
        !(log_add && (plan_c.old_loc.bank == plan_c.add_loc.bank));
    if ((plan_c.code == RC_OK) &&
        ((ACL_LOG_SPACE_W'(log_add) + ACL_LOG_SPACE_W'(log_old)) > ctrl_all_log_space)) begin
      plan_c.code = RC_TXN_TOO_LARGE;
    end
    if (plan_c.code != RC_OK) begin
      plan_c.add_valid = 1'b0;
      plan_c.old_valid = 1'b0;
    end
    plan_c.change = plan_c.add_valid || plan_c.old_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q <= '0;
    end else if (state_q == AU_PLAN) begin
      plan_q <= plan_c;
    end
  end

  // hit bit of a newly placed rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_aclhit_clr_valid <= 1'b0;
      upd_aclhit_clr_loc   <= '0;
      upd_aclhit_clr_row   <= '0;
    end else begin
      upd_aclhit_clr_valid <= (state_q == AU_PLAN) && (state_d == AU_WRITE) && plan_c.add_valid &&
          plan_c.add_new;
      if ((state_q == AU_PLAN) && (state_d == AU_WRITE)) begin
        upd_aclhit_clr_loc <= plan_c.add_loc;
        upd_aclhit_clr_row <= bank_row[plan_c.add_loc.bank];
      end
    end
  end

  // receipt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q   <= RC_OK;
      change_q <= 1'b0;
    end else if (state_q == AU_MATCH) begin
      code_q   <= RC_BAD_COMMAND;
      change_q <= 1'b0;
    end else if (state_q == AU_GROUP) begin
      code_q <= group_refuse ? RC_BAD_COMMAND : RC_OK;
    end else if (state_q == AU_PLAN) begin
      code_q   <= plan_c.code;
      change_q <= plan_c.change;
    end
  end

  assign acl_ctrl_done   = (state_q == AU_DONE);
  assign acl_ctrl_code   = code_q;
  assign acl_ctrl_change = change_q;

  // overflow writes and log rows, one per cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_first_q  <= 1'b0;
      ovf_add_pend_q <= 1'b0;
      ovf_old_pend_q <= 1'b0;
      log_add_pend_q <= 1'b0;
      log_old_pend_q <= 1'b0;
    end else if ((state_q == AU_PLAN) && (state_d == AU_WRITE)) begin
      write_first_q  <= 1'b1;
      ovf_add_pend_q <= plan_c.add_valid && plan_c.add_loc.overflow;
      ovf_old_pend_q <= plan_c.old_valid && plan_c.old_loc.overflow;
      log_add_pend_q <= log_add;
      log_old_pend_q <= log_old;
    end else begin
      write_first_q <= 1'b0;
      if (ovf_add_pend_q) begin
        ovf_add_pend_q <= 1'b0;
      end else begin
        ovf_old_pend_q <= 1'b0;
      end
      if (log_add_pend_q) begin
        log_add_pend_q <= 1'b0;
      end else begin
        log_old_pend_q <= 1'b0;
      end
    end
  end

  always_comb begin
    upd_ovf_we    = ovf_add_pend_q || ovf_old_pend_q;
    upd_ovf_idx   = ovf_add_pend_q ? plan_q.add_loc.index : plan_q.old_loc.index;
    upd_ovf_entry = '0;
    if (ovf_add_pend_q) begin
      upd_ovf_entry.state          = ST_PEND_ADD;
      upd_ovf_entry.tag            = ctrl_all_parity;
      upd_ovf_entry.wide           = cmd_q.wide;
      upd_ovf_entry.priority_value = cmd_q.priority_value;
      upd_ovf_entry.rule_id        = cmd_q.rule_id;
      upd_ovf_entry.action         = cmd_q.action;
      upd_ovf_entry.value          = cmd_q.value;
      upd_ovf_entry.mask           = cmd_q.mask;
    end else if (!plan_q.old_empty) begin
      upd_ovf_entry.state          = ST_PEND_DEL;
      upd_ovf_entry.tag            = ctrl_all_parity;
      upd_ovf_entry.wide           = cmd_q.wide;
      upd_ovf_entry.priority_value = plan_q.old_priority;
      upd_ovf_entry.rule_id        = cmd_q.rule_id;
      upd_ovf_entry.action         = plan_q.old_action;
      upd_ovf_entry.value          = cmd_q.value;
      upd_ovf_entry.mask           = cmd_q.mask;
    end
  end

  always_comb begin
    acl_ctrl_log_valid        = log_add_pend_q || log_old_pend_q;
    acl_ctrl_log_row          = '0;
    acl_ctrl_log_row.table_id = TBL_ACL;
    acl_ctrl_log_row.bank     = log_add_pend_q ? plan_q.add_loc.bank : plan_q.old_loc.bank;
    acl_ctrl_log_row.row      = $bits(acl_ctrl_log_row.row)'(bank_row[acl_ctrl_log_row.bank]);
  end

  assign write_done = !write_first_q && write_idle && !ovf_add_pend_q && !ovf_old_pend_q &&
      !log_add_pend_q && !log_old_pend_q;

  // rule counts follow new copies and emptied pending-adds
  assign count_inc = write_first_q && plan_q.add_valid && plan_q.add_new && !plan_q.add_loc.overflow;
  assign count_dec = write_first_q && plan_q.old_valid && plan_q.old_empty && !plan_q.old_loc.overflow;

  kc_upd_acl_cfg u_cfg (
      .clk                  (clk),
      .rst_n                (rst_n),
      .acl_cfg_cmd          (cmd_q),
      .acl_cfg_match_en     (state_q == AU_MATCH),
      .acl_cfg_hash_en      (state_q == AU_HASH),
      .acl_cfg_group_apply  ((state_q == AU_GROUP) && !group_refuse),
      .acl_cfg_count_inc    (count_inc),
      .acl_cfg_inc_bank     (plan_q.add_loc.bank),
      .acl_cfg_count_dec    (count_dec),
      .acl_cfg_dec_bank     (plan_q.old_loc.bank),
      .settle_cfg_dec       (settle_cfg_dec),
      .audit_acl_count_valid(audit_acl_count_valid),
      .audit_acl_count      (audit_acl_count),
      .cfg_acl_group_hit    (group_hit),
      .cfg_acl_group_refuse (group_refuse),
      .cfg_all_cand         (cand),
      .upd_acl_group_cfg    (upd_acl_group_cfg),
      .upd_acl_bank_cfg     (upd_acl_bank_cfg)
  );

  kc_upd_acl_find u_find (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .acl_find_cmd          (cmd_q),
      .acl_find_match_en     (state_q == AU_MATCH),
      .acl_find_hash_en      (state_q == AU_HASH),
      .cfg_find_bank         (upd_acl_bank_cfg),
      .ovf_upd_entries       (ovf_upd_entries),
      .find_all_row          (bank_row),
      .find_acl_ovf_done     (ovf_done),
      .find_acl_ovf_found    (ovf_found),
      .find_acl_ovf_pend     (ovf_pend),
      .find_acl_ovf_found_idx(ovf_found_idx),
      .find_acl_ovf_priority (ovf_priority),
      .find_acl_ovf_action   (ovf_action),
      .find_acl_ovf_free     (ovf_free),
      .find_acl_ovf_free_idx (ovf_free_idx)
  );

  kc_upd_acl_rows u_rows (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .acl_rows_cmd           (cmd_q),
      .acl_rows_parity        (ctrl_all_parity),
      .cfg_all_cand           (cand),
      .find_all_row           (bank_row),
      .acl_rows_read_clear    (state_q == AU_HASH),
      .acl_rows_read_en       (state_q == AU_READ),
      .rows_acl_read_done     (read_done),
      .acl_rows_pick_en       (state_q == AU_PICK),
      .rows_acl_err           (rows_err),
      .rows_acl_found         (rows_found),
      .rows_acl_found_pend    (rows_found_pend),
      .rows_acl_found_bank    (rows_found_bank),
      .rows_acl_found_slot    (rows_found_slot),
      .rows_acl_found_priority(rows_found_priority),
      .rows_acl_found_action  (rows_found_action),
      .rows_acl_place         (rows_place),
      .rows_acl_place_bank    (rows_place_bank),
      .rows_acl_place_slot    (rows_place_slot),
      .acl_rows_plan          (plan_q),
      .acl_rows_write_start   (write_first_q),
      .rows_acl_write_idle    (write_idle),
      .settle_rows_req        (settle_rows_req),
      .settle_rows_write      (settle_rows_write),
      .settle_rows_row        (settle_rows_row),
      .settle_rows_wmask      (settle_rows_wmask),
      .settle_rows_wdata      (settle_rows_wdata),
      .rows_settle_gnt        (rows_settle_gnt),
      .upd_tmem_acl_mnt_req   (upd_tmem_acl_mnt_req),
      .upd_tmem_acl_mnt_write (upd_tmem_acl_mnt_write),
      .upd_tmem_acl_mnt_row   (upd_tmem_acl_mnt_row),
      .upd_tmem_acl_mnt_wmask (upd_tmem_acl_mnt_wmask),
      .upd_tmem_acl_mnt_wdata (upd_tmem_acl_mnt_wdata),
      .tmem_upd_acl_mnt_gnt   (tmem_upd_acl_mnt_gnt),
      .tmem_upd_acl_mnt_rvalid(tmem_upd_acl_mnt_rvalid),
      .tmem_upd_acl_mnt_rdata (tmem_upd_acl_mnt_rdata),
      .tmem_upd_acl_mnt_rerr  (tmem_upd_acl_mnt_rerr),
      .tmem_upd_acl_mnt_wdone (tmem_upd_acl_mnt_wdone)
  );

  kc_upd_acl_settle u_settle (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .acl_settle_enable      (state_q == AU_IDLE),
      .ctrl_acl_settle_valid  (ctrl_acl_settle_valid),
      .ctrl_all_settle_abort  (ctrl_all_settle_abort),
      .ctrl_all_settle_row    (ctrl_all_settle_row),
      .acl_ctrl_settle_ready  (acl_ctrl_settle_ready),
      .acl_ctrl_settle_idle   (acl_ctrl_settle_idle),
      .settle_rows_req        (settle_rows_req),
      .settle_rows_write      (settle_rows_write),
      .settle_rows_row        (settle_rows_row),
      .settle_rows_wmask      (settle_rows_wmask),
      .settle_rows_wdata      (settle_rows_wdata),
      .rows_settle_gnt        (rows_settle_gnt),
      .tmem_upd_acl_mnt_rvalid(tmem_upd_acl_mnt_rvalid),
      .tmem_upd_acl_mnt_rdata (tmem_upd_acl_mnt_rdata),
      .tmem_upd_acl_mnt_rerr  (tmem_upd_acl_mnt_rerr),
      .tmem_upd_acl_mnt_wdone (tmem_upd_acl_mnt_wdone),
      .settle_cfg_dec         (settle_cfg_dec)
  );

endmodule
