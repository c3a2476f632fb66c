module kc_upd_lpm_emerge
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            lpm_emerge_parity,
    input kc_lpm_l1_entry_t                lpm_emerge_child,
    input logic             [L1_IDX_W-1:0] lpm_emerge_child_idx,
    input logic                            lpm_emerge_parent_found,
    input kc_lpm_l1_entry_t                lpm_emerge_parent,
    input logic             [L1_IDX_W-1:0] lpm_emerge_parent_idx,

    input kc_lpm_l2_row_t                               port_emerge_l2_rdata[L2_BANKS],
    input logic           [L2_BANKS-1:0][L2_PIVOTS-1:0] port_emerge_l2_rerr,

    input logic [  L2_ROW_W:0] alloc_emerge_l2_count[L2_BANKS],
    input logic [L2_ROW_W-1:0] alloc_emerge_l2_row  [L2_BANKS],

    input logic lpm_emerge_child_capture,
    input logic lpm_emerge_check,
    input logic lpm_emerge_apply_parent,
    input logic lpm_emerge_apply_child,

    output logic emerge_lpm_merge,
    output logic emerge_lpm_free,
    output logic emerge_lpm_busy,

    output logic           [L2_BANKS-1:0] emerge_lpm_l2_we,
    output logic           [L2_ROW_W-1:0] emerge_lpm_l2_row [L2_BANKS],
    output kc_lpm_l2_row_t                emerge_lpm_l2_data[L2_BANKS],

    output logic                            emerge_lpm_l1_we,
    output logic             [L1_IDX_W-1:0] emerge_lpm_l1_idx,
    output kc_lpm_l1_entry_t                emerge_lpm_l1_entry,

    output logic                     emerge_alloc_l2_take,
    output logic [L2_BANK_IDX_W-1:0] emerge_alloc_l2_take_bank,
    output logic [     L2_ROW_W-1:0] emerge_alloc_l2_take_row,
    output logic                     emerge_alloc_l2_release,
    output logic [L2_BANK_IDX_W-1:0] emerge_alloc_l2_release_bank,
    output logic [     L2_ROW_W-1:0] emerge_alloc_l2_release_row
);

  localparam int COUNT_W = L1_PIVOT_IDX_W + 1;
  localparam int STEPS = 2 * L2_BANKS;
  localparam int STEP_W = $clog2(STEPS + 1);

  // the defaults of the versions are used through the entries
  /* verilator lint_off UNUSEDSIGNAL */
  kc_lpm_l1_ver_t                   child_version;
  kc_lpm_l1_ver_t                   parent_version;
  kc_lpm_l1_ver_t                   parent_version_q;
  kc_lpm_l1_ver_t                   child_version_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_lpm_pivot_t    [L1_PIVOTS-1:0] child_pivots_q;
  logic                             child_err_q;
  logic             [L1_PIVOTS-1:0] child_move;
  logic             [L1_PIVOTS-1:0] parent_keep;
  logic             [  COUNT_W-1:0] total;
  logic                             parent_err;
  logic             [ L2_BANKS-1:0] banks;
  logic                             banks_ok;
  kc_lpm_l2_row_t                   rows             [L2_BANKS];
  logic                             merge_c;
  logic                             free_c;

  // registered plan
  logic                             merge_q;
  logic             [ L2_BANKS-1:0] banks_q;
  kc_lpm_l2_row_t                   rows_q           [L2_BANKS];
  kc_lpm_l1_entry_t                 parent_q;
  kc_lpm_l1_entry_t                 child_q;
  logic             [ L1_IDX_W-1:0] parent_idx_q;
  logic             [ L1_IDX_W-1:0] child_idx_q;

  // free map steps
  logic             [   STEP_W-1:0] step_q;
  logic             [ L2_BANKS-1:0] take_q;
  logic             [ L2_ROW_W-1:0] take_row_q       [L2_BANKS];

  assign child_version  = l1_open_version(lpm_emerge_child, lpm_emerge_parity);
  assign parent_version = l1_open_version(lpm_emerge_parent, lpm_emerge_parity);

  // the child's rows are read first and held while the parent's are read
  always_ff @(posedge clk) begin
    if (lpm_emerge_child_capture) begin
      child_err_q <= 1'b0;
      for (int b = 0; b < L2_BANKS; b++) begin
        for (int p = 0; p < L2_PIVOTS; p++) begin
          child_pivots_q[b*L2_PIVOTS+p] <= child_version.row_valid[b] ? port_emerge_l2_rdata[b][p] : '0;
        end
        if (child_version.row_valid[b] && (port_emerge_l2_rerr[b] != '0)) begin
          child_err_q <= 1'b1;
        end
      end
    end
  end

  // pivots that stay or move; the child's root without a bucket is dropped
  always_comb begin
    parent_err = 1'b0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        parent_keep[b*L2_PIVOTS+p] = lpm_emerge_parent_found && parent_version.row_valid[b] &&
            port_emerge_l2_rdata[b][p].valid;
        child_move[b*L2_PIVOTS+p] = child_pivots_q[b*L2_PIVOTS+p].valid &&
            child_pivots_q[b*L2_PIVOTS+p].bkt_valid;
      end
      if (lpm_emerge_parent_found && parent_version.row_valid[b] && (port_emerge_l2_rerr[b] != '0)) begin
        parent_err = 1'b1;
      end
    end
    total = COUNT_W'($countones(parent_keep)) + COUNT_W'($countones(child_move));
  end

  // banks of the parent's new rows, each with the most free rows and the reserve kept
  always_comb begin
    logic [ L2_ROW_W:0] avail[L2_BANKS];
    logic [COUNT_W-1:0] need;
    for (int b = 0; b < L2_BANKS; b++) begin
      avail[b] = alloc_emerge_l2_count[b];
    end
    need = total + COUNT_W'(L2_PIVOTS - 1);
    banks = '0;
    banks_ok = 1'b1;
    for (int k = 0; k < L2_BANKS; k++) begin
      logic found;
      logic [L2_BANK_IDX_W-1:0] best;
      found = 1'b0;
      best  = '0;
      for (int b = 0; b < L2_BANKS; b++) begin
        if (!banks[b] && (avail[b] > (L2_ROW_W + 1)'(L2_RESERVE)) && (!found || (avail[b] > avail[best]))) begin
          found = 1'b1;
          best  = L2_BANK_IDX_W'(b);
        end
      end
      if (k < 32'(need >> L2_PIVOT_IDX_W)) begin
        if (!found) begin
          banks_ok = 1'b0;
        end else begin
          avail[best] = avail[best] - 1'b1;
          banks[best] = 1'b1;
        end
      end
    end
  end

  // pack: the parent's pivots, then the child's with the child's default where the parent allows it
  always_comb begin
    kc_lpm_pivot_t [L1_PIVOTS-1:0] list;
    int fill;
    int row;
    list = '0;
    fill = 0;
    for (int i = 0; i < L1_PIVOTS; i++) begin
      if (parent_keep[i] && (fill < L1_PIVOTS)) begin
        list[fill] = port_emerge_l2_rdata[i/L2_PIVOTS][i%L2_PIVOTS];
        fill++;
      end
    end
    for (int i = 0; i < L1_PIVOTS; i++) begin
      kc_lpm_pivot_t pivot;
      pivot = child_pivots_q[i];
      if (!pivot.def_valid && child_version.def_valid &&
          (child_version.def_len >= lpm_emerge_parent.len)) begin
        pivot.def_valid   = 1'b1;
        pivot.def_len     = child_version.def_len;
        pivot.def_nexthop = child_version.def_nexthop;
      end
      if (child_move[i] && (fill < L1_PIVOTS)) begin
        list[fill] = pivot;
        fill++;
      end
    end
    row = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      rows[b] = list[row*L2_PIVOTS+:L2_PIVOTS];
      if (banks[b]) row++;
    end
  end

  // a child that holds no route is freed even when it does not fit into its parent
  assign merge_c = lpm_emerge_parent_found && !child_err_q && !parent_err && banks_ok &&
      (total <= COUNT_W'(ENTRY_MERGE_LIMIT));
  assign free_c = !child_err_q && (child_move == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= 1'b0;
    end else if (lpm_emerge_check) begin
      merge_q <= merge_c;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_emerge_check) begin
      banks_q          <= banks;
      rows_q           <= rows;
      parent_q         <= lpm_emerge_parent;
      child_q          <= lpm_emerge_child;
      parent_idx_q     <= lpm_emerge_parent_idx;
      child_idx_q      <= lpm_emerge_child_idx;
      parent_version_q <= parent_version;
      child_version_q  <= child_version;
    end
  end

  assign emerge_lpm_merge = merge_c;
  assign emerge_lpm_free  = merge_c || free_c;

  // parent rows and entry, then the child entry
  always_comb begin
    kc_lpm_l1_ver_t ver;
    ver = parent_version_q;
    emerge_lpm_l2_we = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      emerge_lpm_l2_row[b]  = alloc_emerge_l2_row[b];
      emerge_lpm_l2_data[b] = rows_q[b];
      emerge_lpm_l2_we[b]   = lpm_emerge_apply_parent && banks_q[b];
      ver.row_valid[b]      = banks_q[b];
      ver.row[b]            = banks_q[b] ? alloc_emerge_l2_row[b] : '0;
    end
    emerge_lpm_l1_we = lpm_emerge_apply_parent || lpm_emerge_apply_child;
    emerge_lpm_l1_idx = lpm_emerge_apply_child ? child_idx_q : parent_idx_q;
    emerge_lpm_l1_entry = parent_q;
    if (lpm_emerge_apply_child) begin
      emerge_lpm_l1_entry = child_q;
      if (child_q.state == ST_PEND_ADD) begin
        emerge_lpm_l1_entry = '0;
      end else begin
        emerge_lpm_l1_entry.state = ST_PEND_DEL;
        emerge_lpm_l1_entry.tag   = lpm_emerge_parity;
      end
    end else if (parent_q.state == ST_PEND_ADD) begin
      emerge_lpm_l1_entry.cur = ver;
    end else begin
      emerge_lpm_l1_entry.next_valid = 1'b1;
      emerge_lpm_l1_entry.next_tag   = lpm_emerge_parity;
      emerge_lpm_l1_entry.nxt        = ver;
    end
  end

  // free map updates: the parent's banks, then the child's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      take_q <= '0;
    end else if (lpm_emerge_apply_parent) begin
      step_q <= STEP_W'(STEPS);
      take_q <= banks_q;
    end else if (lpm_emerge_apply_child && (step_q == '0)) begin
      step_q <= STEP_W'(L2_BANKS);
      take_q <= '0;
    end else if (step_q != '0) begin
      step_q <= step_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_emerge_apply_parent) begin
      for (int b = 0; b < L2_BANKS; b++) begin
        take_row_q[b] <= alloc_emerge_l2_row[b];
      end
    end
  end

  always_comb begin
    logic [L2_BANK_IDX_W-1:0] bank;
    logic child_step;
    child_step = (step_q <= STEP_W'(L2_BANKS));
    bank = L2_BANK_IDX_W'(child_step ? (L2_BANKS - 32'(step_q)) : (STEPS - 32'(step_q)));
    emerge_alloc_l2_take = (step_q != '0) && !child_step && take_q[bank];
    emerge_alloc_l2_take_bank = bank;
    emerge_alloc_l2_take_row = take_row_q[bank];
    emerge_alloc_l2_release_bank = bank;
    if (child_step) begin
      emerge_alloc_l2_release = (step_q != '0) && child_version_q.row_valid[bank];
      emerge_alloc_l2_release_row = child_version_q.row[bank];
    end else begin
      emerge_alloc_l2_release = merge_q && parent_version_q.row_valid[bank];
      emerge_alloc_l2_release_row = parent_version_q.row[bank];
    end
  end

  assign emerge_lpm_busy = (step_q != '0);

endmodule
