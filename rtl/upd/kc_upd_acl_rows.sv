module kc_upd_acl_rows
  import kc_pkg::*;
  import kc_upd_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // each unit reads its own fields
    // verilator lint_off UNUSEDSIGNAL
    input kc_upd_acl_cmd_t                 acl_rows_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                            acl_rows_parity,
    input logic            [ACL_BANKS-1:0] cfg_all_cand,
    input logic            [ACL_ROW_W-1:0] find_all_row   [ACL_BANKS],

    input  logic acl_rows_read_clear,
    input  logic acl_rows_read_en,
    output logic rows_acl_read_done,

    input  logic                      acl_rows_pick_en,
    output logic                      rows_acl_err,
    output logic                      rows_acl_found,
    output logic                      rows_acl_found_pend,
    output logic [ACL_BANK_IDX_W-1:0] rows_acl_found_bank,
    output logic [ACL_SLOT_IDX_W-1:0] rows_acl_found_slot,
    output logic [    ACL_PRIO_W-1:0] rows_acl_found_priority,
    output logic [  ACL_ACTION_W-1:0] rows_acl_found_action,
    output logic                      rows_acl_place,
    output logic [ACL_BANK_IDX_W-1:0] rows_acl_place_bank,
    output logic [ACL_SLOT_IDX_W-1:0] rows_acl_place_slot,

    // each unit reads its own fields
    // verilator lint_off UNUSEDSIGNAL
    input  kc_upd_acl_plan_t acl_rows_plan,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             acl_rows_write_start,
    output logic             rows_acl_write_idle,

    input  logic                        settle_rows_req  [ACL_BANKS],
    input  logic                        settle_rows_write[ACL_BANKS],
    input  logic        [ACL_ROW_W-1:0] settle_rows_row  [ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] settle_rows_wmask[ACL_BANKS],
    input  kc_acl_row_t                 settle_rows_wdata[ACL_BANKS],
    output logic                        rows_settle_gnt  [ACL_BANKS],

    output logic                        upd_tmem_acl_mnt_req   [ACL_BANKS],
    output logic                        upd_tmem_acl_mnt_write [ACL_BANKS],
    output logic        [ACL_ROW_W-1:0] upd_tmem_acl_mnt_row   [ACL_BANKS],
    output logic        [ACL_SLOTS-1:0] upd_tmem_acl_mnt_wmask [ACL_BANKS],
    output kc_acl_row_t                 upd_tmem_acl_mnt_wdata [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_gnt   [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_rvalid[ACL_BANKS],
    input  kc_acl_row_t                 tmem_upd_acl_mnt_rdata [ACL_BANKS],
    input  logic        [ACL_SLOTS-1:0] tmem_upd_acl_mnt_rerr  [ACL_BANKS],
    input  logic                        tmem_upd_acl_mnt_wdone [ACL_BANKS]
);

  localparam int TreeN = 2 * ACL_BANKS - 1;
  localparam int LeafBase = ACL_BANKS - 1;

  typedef struct packed {
    logic                      valid;
    logic [ACL_BANK_IDX_W-1:0] bank;
    logic                      pend;
    logic [ACL_SLOT_IDX_W-1:0] slot;
    logic [ACL_PRIO_W-1:0]     priority_value;
    logic [ACL_ACTION_W-1:0]   action;
  } found_node_t;

  typedef struct packed {
    logic [ACL_FREE_W-1:0]     free;
    logic [ACL_BANK_IDX_W-1:0] bank;
    logic [ACL_SLOT_IDX_W-1:0] slot;
  } place_node_t;

  kc_upd_acl_row_eval_t                 eval_c    [ACL_BANKS];
  kc_upd_acl_row_eval_t                 eval_q    [ACL_BANKS];
  logic                 [ACL_BANKS-1:0] issued_q;
  logic                 [ACL_BANKS-1:0] rd_wait_q;
  logic                 [ACL_BANKS-1:0] got_q;
  logic                 [ACL_BANKS-1:0] wr_pend_q;
  logic                 [ACL_BANKS-1:0] wr_wait_q;
  logic                 [ACL_BANKS-1:0] rd_req;
  logic                 [ACL_BANKS-1:0] wr_req;
  logic                 [ACL_BANKS-1:0] cmd_req;
  logic                 [ACL_BANKS-1:0] err_any;

  found_node_t                          found_tree[    TreeN];
  place_node_t                          place_tree[    TreeN];
  logic                                 err_s5;
  found_node_t                          found_s5;
  place_node_t                          place_s5;

  kc_acl_slot_t                         add_slot;
  kc_acl_slot_t                         old_slot;
  logic                 [ACL_SLOTS-1:0] wr_mask   [ACL_BANKS];
  kc_acl_row_t                          wr_data   [ACL_BANKS];

  // candidate row evaluation
  // one block per bank, so that synthesis maps each bank's four 340-bit compares on its own
  for (genvar b = 0; b < ACL_BANKS; b++) begin : g_eval
    kc_upd_acl_eval u_eval (
        .eval_wide      (acl_rows_cmd.wide),
        .eval_rule_id   (acl_rows_cmd.rule_id),
        .eval_value     (acl_rows_cmd.value),
        .tmem_eval_rdata(tmem_upd_acl_mnt_rdata[b]),
        .tmem_eval_rerr (tmem_upd_acl_mnt_rerr[b]),
        .eval_rows_row  (eval_c[b])
    );
  end

  // candidate reads, all banks at once
  assign rd_req = (acl_rows_read_en ? cfg_all_cand : '0) & ~issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q  <= '0;
      rd_wait_q <= '0;
      got_q     <= '0;
    end else if (acl_rows_read_clear) begin
      issued_q  <= '0;
      rd_wait_q <= '0;
      got_q     <= '0;
    end else begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        if (rd_req[b] && tmem_upd_acl_mnt_gnt[b]) begin
          issued_q[b]  <= 1'b1;
          rd_wait_q[b] <= 1'b1;
        end else if (rd_wait_q[b] && tmem_upd_acl_mnt_rvalid[b]) begin
          rd_wait_q[b] <= 1'b0;
          got_q[b]     <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      if (rd_wait_q[b] && tmem_upd_acl_mnt_rvalid[b]) begin
        eval_q[b] <= eval_c[b];
      end
    end
  end

  assign rows_acl_read_done = acl_rows_read_en && (&(got_q | ~cfg_all_cand));

  // found copy and least loaded row, lower bank on the left of each node
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      err_any[b] = cfg_all_cand[b] && eval_q[b].err;
      found_tree[LeafBase+b] = '{
          valid: cfg_all_cand[b] && eval_q[b].found,
          bank: ACL_BANK_IDX_W'(b),
          pend: eval_q[b].found_pend,
          slot: eval_q[b].found_slot,
          priority_value: eval_q[b].found_priority,
          action: eval_q[b].found_action
      };
      place_tree[LeafBase+b] = '{
          free: cfg_all_cand[b] ? eval_q[b].free : '0,
          bank: ACL_BANK_IDX_W'(b),
          slot: eval_q[b].free_slot
      };
    end
    for (int k = LeafBase - 1; k >= 0; k--) begin
      found_tree[k] = found_tree[2*k+1].valid ? found_tree[2*k+1] : found_tree[2*k+2];
      place_tree[k] = (place_tree[2*k+2].free > place_tree[2*k+1].free) ? place_tree[2*k+2] :
          place_tree[2*k+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_s5   <= 1'b0;
      found_s5 <= '0;
      place_s5 <= '0;
    end else if (acl_rows_pick_en) begin
      err_s5   <= |err_any;
      found_s5 <= found_tree[0];
      place_s5 <= place_tree[0];
    end
  end

  assign rows_acl_err            = err_s5;
  assign rows_acl_found          = found_s5.valid;
  assign rows_acl_found_pend     = found_s5.pend;
  assign rows_acl_found_bank     = found_s5.bank;
  assign rows_acl_found_slot     = found_s5.slot;
  assign rows_acl_found_priority = found_s5.priority_value;
  assign rows_acl_found_action   = found_s5.action;
  assign rows_acl_place          = (place_s5.free != '0);
  assign rows_acl_place_bank     = place_s5.bank;
  assign rows_acl_place_slot     = place_s5.slot;

  // slot images of the command
  always_comb begin
    add_slot                = '0;
    add_slot.state          = ST_PEND_ADD;
    add_slot.tag            = acl_rows_parity;
    add_slot.wide           = acl_rows_cmd.wide;
    add_slot.priority_value = acl_rows_cmd.priority_value;
    add_slot.rule_id        = acl_rows_cmd.rule_id;
    add_slot.action         = acl_rows_cmd.action;
    add_slot.value          = acl_rows_cmd.value;

    old_slot                = '0;
    if (!acl_rows_plan.old_empty) begin
      old_slot.state          = ST_PEND_DEL;
      old_slot.tag            = acl_rows_parity;
      old_slot.wide           = acl_rows_cmd.wide;
      old_slot.priority_value = acl_rows_plan.old_priority;
      old_slot.rule_id        = acl_rows_cmd.rule_id;
      old_slot.action         = acl_rows_plan.old_action;
      old_slot.value          = acl_rows_cmd.value;
    end
  end

  // row writes, at most two banks, or two slots of one row
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      wr_mask[b] = '0;
      for (int s = 0; s < ACL_SLOTS; s++) begin
        wr_data[b][s] = old_slot;
        if (acl_rows_plan.add_valid && !acl_rows_plan.add_loc.overflow &&
            (acl_rows_plan.add_loc.bank == ACL_BANK_IDX_W'(b)) &&
            (acl_rows_plan.add_loc.slot == ACL_SLOT_IDX_W'(s))) begin
          wr_mask[b][s] = 1'b1;
          wr_data[b][s] = add_slot;
        end
        if (acl_rows_plan.old_valid && !acl_rows_plan.old_loc.overflow &&
            (acl_rows_plan.old_loc.bank == ACL_BANK_IDX_W'(b)) &&
            (acl_rows_plan.old_loc.slot == ACL_SLOT_IDX_W'(s))) begin
          wr_mask[b][s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pend_q <= '0;
      wr_wait_q <= '0;
    end else begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        if (acl_rows_write_start) begin
          wr_pend_q[b] <= (wr_mask[b] != '0);
        end else if (wr_req[b] && tmem_upd_acl_mnt_gnt[b]) begin
          wr_pend_q[b] <= 1'b0;
          wr_wait_q[b] <= 1'b1;
        end else if (wr_wait_q[b] && tmem_upd_acl_mnt_wdone[b]) begin
          wr_wait_q[b] <= 1'b0;
        end
      end
    end
  end

  assign rows_acl_write_idle = !(|wr_pend_q) && !(|wr_wait_q) && !acl_rows_write_start;

  // maintenance ports, command first; commands and settles never overlap
  // a write waits until every lower bank's write is granted, so writes merge in bank order and an armed
  // error injection always lands in the lowest bank written
  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      wr_req[b] = wr_pend_q[b] && ((wr_pend_q & ((ACL_BANKS'(1) << b) - 1'b1)) == '0);
    end
  end

  assign cmd_req = rd_req | wr_req;

  always_comb begin
    for (int b = 0; b < ACL_BANKS; b++) begin
      upd_tmem_acl_mnt_req[b] = cmd_req[b] || settle_rows_req[b];
      if (cmd_req[b]) begin
        upd_tmem_acl_mnt_write[b] = wr_req[b];
        upd_tmem_acl_mnt_row[b]   = find_all_row[b];
        upd_tmem_acl_mnt_wmask[b] = wr_req[b] ? wr_mask[b] : '0;
        upd_tmem_acl_mnt_wdata[b] = wr_data[b];
      end else begin
        upd_tmem_acl_mnt_write[b] = settle_rows_write[b];
        upd_tmem_acl_mnt_row[b]   = settle_rows_row[b];
        upd_tmem_acl_mnt_wmask[b] = settle_rows_wmask[b];
        upd_tmem_acl_mnt_wdata[b] = settle_rows_wdata[b];
      end
      rows_settle_gnt[b] = tmem_upd_acl_mnt_gnt[b] && !cmd_req[b];
    end
  end

endmodule
