module kc_upd_acl_chk
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        ctrl_acl_start,
    input logic        ctrl_all_parity,
    input logic        acl_ctrl_done,
    input kc_rcode_e   acl_ctrl_code,
    input logic        acl_ctrl_change,
    input logic        acl_ctrl_log_valid,
    input kc_txn_row_t acl_ctrl_log_row,

    input logic        ctrl_acl_settle_valid,
    input logic        ctrl_all_settle_abort,
    input kc_txn_row_t ctrl_all_settle_row,
    input logic        acl_ctrl_settle_ready,
    input logic        acl_ctrl_settle_idle,

    input kc_acl_group_cfg_t upd_acl_group_cfg[ACL_GROUPS],
    input kc_acl_bank_cfg_t  upd_acl_bank_cfg [ ACL_BANKS],

    input logic                        upd_tmem_acl_mnt_req   [ACL_BANKS],
    input logic                        upd_tmem_acl_mnt_write [ACL_BANKS],
    input logic        [ACL_ROW_W-1:0] upd_tmem_acl_mnt_row   [ACL_BANKS],
    input logic        [ACL_SLOTS-1:0] upd_tmem_acl_mnt_wmask [ACL_BANKS],
    input kc_acl_row_t                 upd_tmem_acl_mnt_wdata [ACL_BANKS],
    input logic                        tmem_upd_acl_mnt_gnt   [ACL_BANKS],
    input logic                        tmem_upd_acl_mnt_rvalid[ACL_BANKS],
    input kc_acl_row_t                 tmem_upd_acl_mnt_rdata [ACL_BANKS],
    input logic        [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr  [ACL_BANKS],

    input logic upd_ovf_we,
    // priority, rule id and action are free
    // verilator lint_off UNUSEDSIGNAL
    input kc_acl_ovf_entry_t upd_ovf_entry,
    // verilator lint_on UNUSEDSIGNAL

    input logic                   acl_idle,
    input logic                   acl_write,
    input logic                   acl_read,
    input logic [  ACL_BANKS-1:0] cmd_req,
    input logic [  ACL_BANKS-1:0] cand,
    input logic [  ACL_BANKS-1:0] rd_wait,
    input logic                   settle_req[ACL_BANKS],
    input logic [ACL_COUNT_W-1:0] count     [ACL_BANKS],
    input logic [ ACL_FREE_W-1:0] settle_dec[ACL_BANKS]
);

  logic        [ACL_BANKS-1:0] bank_cmd_write_ok;
  logic        [ACL_BANKS-1:0] bank_settle_write_ok;
  logic        [ACL_BANKS-1:0] bank_read_tag_ok;
  logic        [ACL_BANKS-1:0] bank_count_ok;
  logic                        groups_distinct;
  logic                        ovf_write_ok;
  logic                        reset_active;
  logic                        settle_wait_q;
  kc_txn_row_t                 settle_row_q;
  logic                        settle_abort_q;

  // written slots: pending states of the open transaction or empty in a command, settled states in a settle
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      bank_cmd_write_ok[b]    = 1'b1;
      bank_settle_write_ok[b] = 1'b1;
      bank_read_tag_ok[b]     = 1'b1;
      for (int s = 0; s < ACL_SLOTS; s++) begin
        if (upd_tmem_acl_mnt_wmask[b][s]) begin
          if (!((upd_tmem_acl_mnt_wdata[b][s].state == ST_EMPTY) ||
                ((upd_tmem_acl_mnt_wdata[b][s].state inside {ST_PEND_ADD, ST_PEND_DEL}) &&
                 (upd_tmem_acl_mnt_wdata[b][s].tag == ctrl_all_parity)))) begin
            bank_cmd_write_ok[b] = 1'b0;
          end
          if (!(upd_tmem_acl_mnt_wdata[b][s].state inside {ST_EMPTY, ST_VALID})) begin
            bank_settle_write_ok[b] = 1'b0;
          end
        end
        if (rd_wait[b] && tmem_upd_acl_mnt_rvalid[b] && !tmem_upd_acl_mnt_rerr[b][s] &&
            (tmem_upd_acl_mnt_rdata[b][s].state inside {ST_PEND_ADD, ST_PEND_DEL}) &&
            (tmem_upd_acl_mnt_rdata[b][s].tag != ctrl_all_parity)) begin
          bank_read_tag_ok[b] = 1'b0;
        end
      end
      bank_count_ok[b] = (upd_acl_bank_cfg[b].valid || (count[b] == '0)) &&
          (ACL_COUNT_W'(settle_dec[b]) <= count[b]);
    end
  end

  // at most one group can take a rule
  always_comb begin
    groups_distinct = 1'b1;
    for (int g = 0; g < ACL_GROUPS; g++) begin
      for (int h = g + 1; h < ACL_GROUPS; h++) begin
        if (upd_acl_group_cfg[g].valid && upd_acl_group_cfg[h].valid &&
            (upd_acl_group_cfg[g].wide == upd_acl_group_cfg[h].wide) &&
            (upd_acl_group_cfg[g].mask == upd_acl_group_cfg[h].mask)) begin
          groups_distinct = 1'b0;
        end
      end
    end
  end

  // an overflow entry is written empty, or pending with its value under its mask
  assign ovf_write_ok = (upd_ovf_entry.state == ST_EMPTY) ||
      ((upd_ovf_entry.state inside {ST_PEND_ADD, ST_PEND_DEL}) && (upd_ovf_entry.tag == ctrl_all_parity) &&
       ((upd_ovf_entry.value & ~upd_ovf_entry.mask) == '0) &&
       (upd_ovf_entry.wide || (upd_ovf_entry.mask[ACL_KEY_WIDE_W-1:ACL_KEY_NARROW_W] == '0)));

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic chk_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  assign reset_active = !rst_n || !chk_reset_seen;

  // a settle row that waits must be offered again unchanged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_wait_q <= 1'b0;
    end else begin
      settle_wait_q <= ctrl_acl_settle_valid && !acl_ctrl_settle_ready;
    end
  end

  always_ff @(posedge clk) begin
    settle_row_q   <= ctrl_all_settle_row;
    settle_abort_q <= ctrl_all_settle_abort;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (reset_active);

  // command handshake
  a_start_idle :
  assert property (ctrl_acl_start |-> acl_idle);
  a_done_pulse :
  assert property (acl_ctrl_done |=> !acl_ctrl_done);
  a_done_known :
  assert property (!$isunknown(acl_ctrl_done));
  a_change_ok :
  assert property (acl_ctrl_done && acl_ctrl_change |-> (acl_ctrl_code == RC_OK));
  a_log_in_write :
  assert property (
                   acl_ctrl_log_valid |-> acl_write && (acl_ctrl_log_row.table_id == TBL_ACL) &&
                   upd_acl_bank_cfg[acl_ctrl_log_row.bank].valid &&
                   (acl_ctrl_log_row.row < 13'(ACL_ROWS)));
  a_ovf_in_write :
  assert property (upd_ovf_we |-> acl_write && ovf_write_ok);

  // settle handshake, rows held until taken
  a_settle_hold :
  assert property (settle_wait_q |-> ctrl_acl_settle_valid && (ctrl_all_settle_row == settle_row_q) &&
                   (ctrl_all_settle_abort == settle_abort_q));
  a_settle_idle :
  assert property (ctrl_acl_settle_valid && acl_ctrl_settle_ready |-> acl_idle);
  a_no_start_in_settle :
  assert property (ctrl_acl_start |-> acl_ctrl_settle_idle);

  // maintenance ports
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_bank
    logic                 req_b;
    logic                 gnt_b;
    logic                 write_b;
    logic [ACL_ROW_W-1:0] row_b;
    logic                 cmd_b;
    logic                 settle_b;
    logic                 cand_b;
    logic                 valid_b;
    logic                 cmd_ok_b;
    logic                 settle_ok_b;
    logic                 tag_ok_b;
    logic                 count_ok_b;
    logic                 wait_q;
    logic                 write_q;
    logic [ACL_ROW_W-1:0] row_q;

    // copies of the array elements, sampled by the properties below
    assign req_b       = upd_tmem_acl_mnt_req[b];
    assign gnt_b       = tmem_upd_acl_mnt_gnt[b];
    assign write_b     = upd_tmem_acl_mnt_write[b];
    assign row_b       = upd_tmem_acl_mnt_row[b];
    assign cmd_b       = cmd_req[b];
    assign settle_b    = settle_req[b];
    assign cand_b      = cand[b];
    assign valid_b     = upd_acl_bank_cfg[b].valid;
    assign cmd_ok_b    = bank_cmd_write_ok[b];
    assign settle_ok_b = bank_settle_write_ok[b];
    assign tag_ok_b    = bank_read_tag_ok[b];
    assign count_ok_b  = bank_count_ok[b];

    // the previous request is kept in flops, because sampled values of these copies are not reliable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 1'b0;
      end else begin
        wait_q <= req_b && !gnt_b;
      end
    end

    always_ff @(posedge clk) begin
      write_q <= write_b;
      row_q   <= row_b;
    end

    a_one_user :
    assert property (!(cmd_b && settle_b));
    a_req_hold :
    assert property (wait_q |-> req_b && (write_b == write_q) && (row_b == row_q));
    a_read_cand :
    assert property (acl_read && cmd_b |-> cand_b && valid_b);
    a_cmd_write :
    assert property (cmd_b && write_b |-> acl_write && cmd_ok_b);
    a_settle_write :
    assert property (settle_b && write_b |-> settle_ok_b);
    a_read_tag :
    assert property (tag_ok_b);
    a_count :
    assert property (count_ok_b);
  end

  // configuration
  a_groups_distinct :
  assert property (groups_distinct);

endmodule
