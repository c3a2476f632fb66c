module kc_upd_lpm_evac
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                lpm_evac_start,
    input logic                lpm_evac_ipv6,
    input logic [L3_ROW_W-1:0] lpm_evac_lo,
    input logic [L3_ROW_W-1:0] lpm_evac_hi,
    input logic                lpm_evac_parity,

    input kc_lpm_l1_entry_t l1_upd_entries[L1_N],

    input logic                                          port_evac_idle,
    input kc_lpm_l2_row_t                                port_evac_l2_rdata[ L2_BANKS],
    input logic           [ L2_BANKS-1:0][L2_PIVOTS-1:0] port_evac_l2_rerr,
    input kc_lpm_l3_row_t                                port_evac_l3_rdata[L3_HALVES],
    input logic           [L3_HALVES-1:0][ L3_SLOTS-1:0] port_evac_l3_rerr,

    input logic                alloc_evac_ready,
    // the check pass guarantees the picks, and the bound checker asserts them
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [L2_BANKS-1:0] alloc_evac_l2_free,
    input logic                alloc_evac_l3_free,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [L2_ROW_W-1:0] alloc_evac_l2_row  [ L2_BANKS],
    input logic [  L2_ROW_W:0] alloc_evac_l2_count[ L2_BANKS],
    input logic [L3_BKT_W-1:0] alloc_evac_l3_bkt,
    input logic [ L3_ROWS-1:0] alloc_evac_l3_map  [L3_HALVES],

    output logic      evac_lpm_done,
    output kc_rcode_e evac_lpm_code,
    output logic      evac_lpm_change,
    output logic      evac_alloc_pick,
    output logic      evac_alloc_drop,

    output logic                           evac_lpm_l2_issue[ L2_BANKS],
    output logic                           evac_lpm_l2_write,
    output logic           [ L2_ROW_W-1:0] evac_lpm_l2_row  [ L2_BANKS],
    output kc_lpm_l2_row_t                 evac_lpm_l2_data [ L2_BANKS],
    output logic           [L3_HALVES-1:0] evac_lpm_l3_issue,
    output logic                           evac_lpm_l3_write,
    output logic           [ L3_ROW_W-1:0] evac_lpm_l3_row,
    output kc_lpm_l3_row_t                 evac_lpm_l3_data [L3_HALVES],

    output logic                            evac_lpm_l1_we,
    output logic             [L1_IDX_W-1:0] evac_lpm_l1_idx,
    output kc_lpm_l1_entry_t                evac_lpm_l1_entry,

    output logic                     evac_alloc_l2_take,
    output logic [L2_BANK_IDX_W-1:0] evac_alloc_l2_take_bank,
    output logic [     L2_ROW_W-1:0] evac_alloc_l2_take_row,
    output logic                     evac_alloc_l2_release,
    output logic [L2_BANK_IDX_W-1:0] evac_alloc_l2_release_bank,
    output logic [     L2_ROW_W-1:0] evac_alloc_l2_release_row,
    output logic                     evac_alloc_l3_take,
    output logic [     L3_BKT_W-1:0] evac_alloc_l3_take_bkt,
    output logic                     evac_alloc_l3_release,
    output logic [     L3_BKT_W-1:0] evac_alloc_l3_release_bkt
);

  localparam int ENTRY_GROUP_W = 32;
  localparam int ENTRY_GROUPS = L1_N / ENTRY_GROUP_W;
  localparam int ENTRY_GROUP_IDX_W = $clog2(ENTRY_GROUPS);
  localparam int ENTRY_BIT_IDX_W = $clog2(ENTRY_GROUP_W);
  localparam int NEED_W = L3_BKT_W + 1;

  typedef enum logic [4:0] {
    EV_IDLE,
    EV_NEXT,
    EV_LOAD,
    EV_ROWS_READ,
    EV_ROWS_WAIT,
    EV_MARK,
    EV_PIVOT,
    EV_BUCKET_READ,
    EV_BUCKET_WAIT,
    EV_COPY_PICK,
    EV_COPY_WAIT,
    EV_ROWS_WRITE,
    EV_ENTRY,
    EV_CHECK,
    EV_UNDO,
    EV_DROP,
    EV_DONE
  } evac_state_e;

  evac_state_e                                          state_q;
  evac_state_e                                          state_d;
  logic                                                 move_pass_q;
  logic                                                 undo_q;
  logic                                                 move_err;
  logic                                                 ipv6_q;
  logic             [      L3_ROW_W-1:0]                lo_q;
  logic             [      L3_ROW_W-1:0]                hi_q;
  kc_rcode_e                                            code_q;

  // entries still to visit, with a summary bit per group of 32
  logic             [          L1_N-1:0]                pending_q;
  logic             [          L1_N-1:0]                pending_d;
  logic             [  ENTRY_GROUPS-1:0]                pending_group_q;
  logic                                                 pending_clear;
  logic                                                 pending_fill;
  logic             [      L1_IDX_W-1:0]                next_idx;
  logic             [      L1_IDX_W-1:0]                entry_idx_q;
  kc_lpm_l1_entry_t                                     entry_q;
  kc_lpm_l1_ver_t                                       version;

  // pivots that name a bucket in the moving rows
  logic             [      L2_BANKS-1:0][L2_PIVOTS-1:0] named_c;
  logic                                                 pivot_err_c;
  logic             [      L2_BANKS-1:0][L2_PIVOTS-1:0] moved_q;
  logic             [      L2_BANKS-1:0][L2_PIVOTS-1:0] todo_q;
  logic             [      L2_BANKS-1:0]                bank_todo_q;
  logic             [      L2_BANKS-1:0][L2_PIVOTS-1:0] first_todo;
  logic             [ L2_BANK_IDX_W-1:0]                pivot_bank_q;
  logic             [L2_PIVOT_IDX_W-1:0]                pivot_slot_q;
  logic             [      L3_BKT_W-1:0]                old_bkt_q;
  logic             [      L3_BKT_W-1:0]                new_bkt_q       [L2_BANKS] [L2_PIVOTS];
  logic             [      L2_ROW_W-1:0]                new_row_q       [L2_BANKS];
  logic             [ L2_BANK_IDX_W-1:0]                write_bank;

  // counts of the check pass
  logic             [        NEED_W-1:0]                bucket_need_q;
  logic             [        L2_ROW_W:0]                row_need_q      [L2_BANKS];
  logic                                                 room_valid;
  logic             [        L3_BKT_W:0]                room_count;
  logic                                                 rows_fit;
  logic                                                 bucket_err;

  assign version = l1_open_version(entry_q, lpm_evac_parity);

  // sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      EV_IDLE: if (lpm_evac_start) state_d = EV_NEXT;
      EV_NEXT: begin
        if (pending_group_q != '0) state_d = EV_LOAD;
        else if (undo_q) state_d = EV_DROP;
        else state_d = move_pass_q ? EV_DONE : EV_CHECK;
      end
      EV_LOAD: state_d = undo_q ? EV_UNDO : EV_ROWS_READ;
      EV_ROWS_READ: state_d = EV_ROWS_WAIT;
      EV_ROWS_WAIT: if (port_evac_idle) state_d = EV_MARK;
      EV_MARK: begin
        if (pivot_err_c) state_d = move_pass_q ? EV_NEXT : EV_DONE;
        else if (named_c == '0) state_d = EV_NEXT;
        else state_d = EV_PIVOT;
      end
      EV_PIVOT: begin
        if (todo_q != '0) state_d = EV_BUCKET_READ;
        else state_d = move_pass_q ? EV_ROWS_WRITE : EV_NEXT;
      end
      EV_BUCKET_READ: state_d = EV_BUCKET_WAIT;
      EV_BUCKET_WAIT: begin
        if (port_evac_idle) begin
          if (!move_pass_q) state_d = bucket_err ? EV_DONE : EV_PIVOT;
          else state_d = bucket_err ? EV_NEXT : EV_COPY_PICK;
        end
      end
      EV_COPY_PICK: if (alloc_evac_ready) state_d = EV_COPY_WAIT;
      EV_COPY_WAIT: if (port_evac_idle) state_d = EV_PIVOT;
      EV_ROWS_WRITE: if ((bank_todo_q == '0) && port_evac_idle) state_d = EV_ENTRY;
      EV_ENTRY: state_d = EV_NEXT;
      EV_CHECK: begin
        if (room_valid && alloc_evac_ready) begin
          state_d = ((bucket_need_q != '0) && (bucket_need_q <= room_count) && rows_fit) ? EV_NEXT : EV_DONE;
        end
      end
      EV_UNDO: state_d = EV_NEXT;
      EV_DROP: state_d = EV_DONE;
      EV_DONE: state_d = EV_IDLE;
      default: state_d = EV_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EV_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pass_q <= 1'b0;
      ipv6_q      <= 1'b0;
      lo_q        <= '0;
      hi_q        <= '0;
    end else if (lpm_evac_start) begin
      move_pass_q <= 1'b0;
      ipv6_q      <= lpm_evac_ipv6;
      lo_q        <= lpm_evac_lo;
      hi_q        <= lpm_evac_hi;
    end else if ((state_q == EV_CHECK) && (state_d == EV_NEXT)) begin
      move_pass_q <= 1'b1;
    end
  end

  // a word that turned uncorrectable after the check pass stops the move pass, which then takes back the next
  // versions it wrote and drops the rows and buckets it took, because its copies must not carry the word
  assign move_err = move_pass_q && (((state_q == EV_MARK) && pivot_err_c) ||
                                    ((state_q == EV_BUCKET_WAIT) && port_evac_idle && bucket_err));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undo_q <= 1'b0;
    end else if (lpm_evac_start || move_err) begin
      undo_q <= move_err;
    end
  end

  // outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= RC_OK;
    end else if (lpm_evac_start) begin
      code_q <= RC_OK;
    end else if ((state_q == EV_MARK) && pivot_err_c) begin
      code_q <= RC_UNCORRECTABLE;
    end else if ((state_q == EV_BUCKET_WAIT) && port_evac_idle && bucket_err) begin
      code_q <= RC_UNCORRECTABLE;
    end else if ((state_q == EV_CHECK) && (state_d == EV_DONE)) begin
      code_q <= (bucket_need_q == '0) ? RC_OK : RC_TABLE_FULL;
    end
  end

  assign evac_lpm_done = (state_q == EV_DONE);
  assign evac_lpm_code = code_q;
  assign evac_lpm_change = move_pass_q && !undo_q;
  assign evac_alloc_pick = move_pass_q && (state_q != EV_IDLE);
  assign evac_alloc_drop = (state_q == EV_DROP);

  // entries of the family, visited in index order in both passes, and those the move pass visited for the undo
  assign pending_fill = lpm_evac_start || ((state_q == EV_CHECK) && (state_d == EV_NEXT)) || move_err;
  assign pending_clear = (state_q == EV_NEXT) && (pending_group_q != '0);

  always_comb begin
    logic [ENTRY_GROUP_IDX_W-1:0] group;
    logic [  ENTRY_BIT_IDX_W-1:0] bit_idx;
    logic [    ENTRY_GROUP_W-1:0] bits;
    group = '0;
    for (int g = ENTRY_GROUPS - 1; g >= 0; g--) begin
      if (pending_group_q[g]) group = ENTRY_GROUP_IDX_W'(g);
    end
    bits = pending_q[group*ENTRY_GROUP_W+:ENTRY_GROUP_W];
    bit_idx = '0;
    for (int k = ENTRY_GROUP_W - 1; k >= 0; k--) begin
      if (bits[k]) bit_idx = ENTRY_BIT_IDX_W'(k);
    end
    next_idx = {group, bit_idx};
  end

  always_comb begin
    pending_d = pending_q;
    if (pending_fill) begin
      for (int i = 0; i < L1_N; i++) begin
        pending_d[i] = entry_visible(l1_upd_entries[i].state, l1_upd_entries[i].tag, lpm_evac_parity
            ) && (l1_upd_entries[i].ipv6 == (lpm_evac_start ? lpm_evac_ipv6 : ipv6_q)) &&
            !(move_err && pending_q[i]);
      end
    end else if (pending_clear) begin
      pending_d[next_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_group_q <= '0;
    end else if (pending_fill || pending_clear) begin
      pending_q <= pending_d;
      for (int g = 0; g < ENTRY_GROUPS; g++) begin
        pending_group_q[g] <= |pending_d[g*ENTRY_GROUP_W+:ENTRY_GROUP_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_idx_q <= '0;
    end else if (pending_clear) begin
      entry_idx_q <= next_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (state_q == EV_LOAD) begin
      entry_q <= l1_upd_entries[entry_idx_q];
    end
  end

  // pivots of the entry that name a bucket in the moving rows
  always_comb begin
    pivot_err_c = 1'b0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        logic [L3_ROW_W-1:0] row;
        row = port_evac_l2_rdata[b][p].bkt[L3_BKT_W-1:1];
        named_c[b][p] = version.row_valid[b] && port_evac_l2_rdata[b][p].valid &&
            port_evac_l2_rdata[b][p].bkt_valid && (row >= lo_q) && (row < hi_q);
        if (version.row_valid[b] && port_evac_l2_rerr[b][p]) begin
          pivot_err_c = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    first_todo = '0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        if (todo_q[b][p] && !found) begin
          found = 1'b1;
          first_todo[b][p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q      <= '0;
      todo_q       <= '0;
      pivot_bank_q <= '0;
      pivot_slot_q <= '0;
      old_bkt_q    <= '0;
    end else begin
      if (state_q == EV_MARK) begin
        moved_q <= named_c;
        todo_q  <= named_c;
      end else if ((state_q == EV_PIVOT) && (todo_q != '0)) begin
        todo_q <= todo_q & ~first_todo;
        for (int b = 0; b < L2_BANKS; b++) begin
          for (int p = 0; p < L2_PIVOTS; p++) begin
            if (first_todo[b][p]) begin
              pivot_bank_q <= L2_BANK_IDX_W'(b);
              pivot_slot_q <= L2_PIVOT_IDX_W'(p);
              old_bkt_q    <= port_evac_l2_rdata[b][p].bkt;
            end
          end
        end
      end
    end
  end

  // bucket copy
  assign bucket_err = ipv6_q ? (port_evac_l3_rerr != '0) : (port_evac_l3_rerr[old_bkt_q[0]] != '0);

  always_comb begin
    evac_lpm_l3_issue = '0;
    evac_lpm_l3_write = 1'b0;
    evac_lpm_l3_row   = old_bkt_q[L3_BKT_W-1:1];
    if (state_q == EV_BUCKET_READ) begin
      evac_lpm_l3_issue = ipv6_q ? '1 : L3_HALVES'(1) << old_bkt_q[0];
    end
    if ((state_q == EV_COPY_PICK) && alloc_evac_ready) begin
      evac_lpm_l3_issue = ipv6_q ? '1 : L3_HALVES'(1) << alloc_evac_l3_bkt[0];
      evac_lpm_l3_write = 1'b1;
      evac_lpm_l3_row   = alloc_evac_l3_bkt[L3_BKT_W-1:1];
    end
    for (int h = 0; h < L3_HALVES; h++) begin
      evac_lpm_l3_data[h] = ipv6_q ? port_evac_l3_rdata[h] : port_evac_l3_rdata[old_bkt_q[0]];
    end
  end

  // the old bucket stays readable until the settle frees it
  assign evac_alloc_l3_take        = (state_q == EV_COPY_PICK) && alloc_evac_ready;
  assign evac_alloc_l3_take_bkt    = alloc_evac_l3_bkt;
  assign evac_alloc_l3_release     = evac_alloc_l3_take;
  assign evac_alloc_l3_release_bkt = old_bkt_q;

  always_ff @(posedge clk) begin
    if (evac_alloc_l3_take) begin
      new_bkt_q[pivot_bank_q][pivot_slot_q] <= alloc_evac_l3_bkt;
    end
  end

  // new rows of the entry, one bank at a time because every take restarts the alloc picks
  always_comb begin
    write_bank = '0;
    for (int b = L2_BANKS - 1; b >= 0; b--) begin
      if (bank_todo_q[b]) write_bank = L2_BANK_IDX_W'(b);
    end
  end

  assign evac_alloc_l2_take = (state_q == EV_ROWS_WRITE) && (bank_todo_q != '0) && alloc_evac_ready;
  assign evac_alloc_l2_take_bank = write_bank;
  assign evac_alloc_l2_take_row = alloc_evac_l2_row[write_bank];
  assign evac_alloc_l2_release = evac_alloc_l2_take;
  assign evac_alloc_l2_release_bank = write_bank;
  assign evac_alloc_l2_release_row = version.row[write_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_todo_q <= '0;
    end else if ((state_q == EV_MARK) && move_pass_q) begin
      for (int b = 0; b < L2_BANKS; b++) begin
        bank_todo_q[b] <= |named_c[b];
      end
    end else if (evac_alloc_l2_take) begin
      bank_todo_q[write_bank] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (evac_alloc_l2_take) begin
      new_row_q[write_bank] <= alloc_evac_l2_row[write_bank];
    end
  end

  always_comb begin
    evac_lpm_l2_write = 1'b1;
    for (int b = 0; b < L2_BANKS; b++) begin
      evac_lpm_l2_issue[b] = 1'b0;
      evac_lpm_l2_row[b]   = version.row[b];
      evac_lpm_l2_data[b]  = port_evac_l2_rdata[b];
      for (int p = 0; p < L2_PIVOTS; p++) begin
        if (moved_q[b][p]) begin
          evac_lpm_l2_data[b][p].bkt = new_bkt_q[b][p];
        end
      end
      if ((state_q == EV_ROWS_READ) && version.row_valid[b]) begin
        evac_lpm_l2_issue[b] = 1'b1;
      end
      if (evac_alloc_l2_take && (write_bank == L2_BANK_IDX_W'(b))) begin
        evac_lpm_l2_issue[b] = 1'b1;
        evac_lpm_l2_row[b]   = alloc_evac_l2_row[b];
      end
    end
    if (state_q == EV_ROWS_READ) begin
      evac_lpm_l2_write = 1'b0;
    end
  end

  // next version of the entry, picked by lookups of the new epoch from the commit on
  always_comb begin
    kc_lpm_l1_ver_t next;
    next = version;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (moved_q[b] != '0) begin
        next.row[b] = new_row_q[b];
      end
    end
    evac_lpm_l1_we    = (state_q == EV_ENTRY) || (state_q == EV_UNDO);
    evac_lpm_l1_idx   = entry_idx_q;
    evac_lpm_l1_entry = entry_q;
    if (undo_q) begin
      evac_lpm_l1_entry.next_valid = 1'b0;
    end else begin
      evac_lpm_l1_entry.next_valid = 1'b1;
      evac_lpm_l1_entry.next_tag   = lpm_evac_parity;
      evac_lpm_l1_entry.nxt        = next;
    end
  end

  // check pass counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_need_q <= '0;
      for (int b = 0; b < L2_BANKS; b++) begin
        row_need_q[b] <= '0;
      end
    end else if (lpm_evac_start) begin
      bucket_need_q <= '0;
      for (int b = 0; b < L2_BANKS; b++) begin
        row_need_q[b] <= '0;
      end
    end else if (!move_pass_q) begin
      if ((state_q == EV_PIVOT) && (todo_q != '0)) begin
        bucket_need_q <= bucket_need_q + 1'b1;
      end
      if ((state_q == EV_MARK) && !pivot_err_c) begin
        for (int b = 0; b < L2_BANKS; b++) begin
          if (named_c[b] != '0) begin
            row_need_q[b] <= row_need_q[b] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    rows_fit = 1'b1;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (row_need_q[b] > alloc_evac_l2_count[b]) begin
        rows_fit = 1'b0;
      end
    end
  end

  // free buckets of the family beyond the moving rows
  kc_upd_lpm_evac_room u_room (
      .clk               (clk),
      .rst_n             (rst_n),
      .lpm_room_start    (lpm_evac_start),
      .lpm_room_ipv6     (lpm_evac_ipv6),
      .lpm_room_split    (lpm_evac_ipv6 ? lpm_evac_hi : lpm_evac_lo),
      .alloc_room_l3_free(alloc_evac_l3_map),
      .room_lpm_valid    (room_valid),
      .room_lpm_count    (room_count)
  );

endmodule
