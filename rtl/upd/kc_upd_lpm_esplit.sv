module kc_upd_lpm_esplit
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 lpm_esplit_start,
    input logic                                 lpm_esplit_ipv6,
    input logic                                 lpm_esplit_parity,
    input kc_lpm_l1_entry_t                     lpm_esplit_entry,
    input logic             [     L1_IDX_W-1:0] lpm_esplit_entry_idx,
    input logic                                 lpm_esplit_l1_free,
    input logic             [     L1_IDX_W-1:0] lpm_esplit_l1_free_idx,
    input kc_lpm_full_key_t                     lpm_esplit_target_key,
    input logic             [LPM_KEY_LEN_W-1:0] lpm_esplit_target_len,
    input kc_lpm_l2_row_t                       port_esplit_l2_rdata  [L2_BANKS],

    input logic [  L2_ROW_W:0] alloc_esplit_l2_count  [L2_BANKS],
    input logic [L2_ROW_W-1:0] alloc_esplit_l2_row    [L2_BANKS],
    input logic [L2_BANKS-1:0] alloc_esplit_l2_private,

    input logic lpm_esplit_check,
    input logic lpm_esplit_apply_old,
    input logic lpm_esplit_apply_new,
    input logic lpm_esplit_undo_old,
    input logic lpm_esplit_undo_new,

    output logic esplit_lpm_valid,
    output logic esplit_lpm_ok,
    output logic esplit_lpm_busy,

    output logic           [L2_BANKS-1:0] esplit_lpm_l2_we,
    output logic           [L2_ROW_W-1:0] esplit_lpm_l2_row [L2_BANKS],
    output kc_lpm_l2_row_t                esplit_lpm_l2_data[L2_BANKS],

    output logic                            esplit_lpm_l1_we,
    output logic             [L1_IDX_W-1:0] esplit_lpm_l1_idx,
    output kc_lpm_l1_entry_t                esplit_lpm_l1_entry,

    output logic                     esplit_alloc_l2_take,
    output logic [L2_BANK_IDX_W-1:0] esplit_alloc_l2_take_bank,
    output logic [     L2_ROW_W-1:0] esplit_alloc_l2_take_row,
    output logic                     esplit_alloc_l2_release,
    output logic [L2_BANK_IDX_W-1:0] esplit_alloc_l2_release_bank,
    output logic [     L2_ROW_W-1:0] esplit_alloc_l2_release_row,
    output logic                     esplit_alloc_l2_restore,
    output logic [L2_BANK_IDX_W-1:0] esplit_alloc_l2_restore_bank,
    output logic [     L2_ROW_W-1:0] esplit_alloc_l2_restore_row
);

  localparam logic [LPM_KEY_LEN_W-1:0] VrfKeyLen = LPM_KEY_LEN_W'(VRF_W);
  localparam int COUNT_W = L1_PIVOT_IDX_W + 1;
  localparam int STEPS = L2_BANKS;
  localparam int STEP_W = $clog2(STEPS + 1);

  // free map rounds, one bank per step
  typedef enum logic [2:0] {
    MAP_OLD,
    MAP_NEW,
    MAP_UNDO_STAY,
    MAP_UNDO_GO,
    MAP_UNDO_OLD
  } map_round_e;

  // captured pivots, in ascending bank and slot order
  kc_lpm_pivot_t    [    L1_PIVOTS-1:0]                    pivots_q;
  logic             [    L1_PIVOTS-1:0]                    start_in;
  kc_lpm_full_key_t [    L1_PIVOTS-1:0]                    pivot_keys;
  logic             [    L1_PIVOTS-1:0][LPM_KEY_LEN_W-1:0] pivot_lens;
  logic                                                    walk_done;
  logic             [LPM_KEY_LEN_W-1:0]                    key_len_max;
  logic                                                    walked_q;
  logic                                                    node_found;
  logic             [LPM_KEY_LEN_W-1:0]                    node_len;
  // the pivots that move are found again from the node key
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [    L1_PIVOTS-1:0]                    node_under;
  /* verilator lint_on UNUSEDSIGNAL */

  // split plan
  // the old rows are released from the registered copy, and its default stays
  /* verilator lint_off UNUSEDSIGNAL */
  kc_lpm_l1_ver_t                                          version;
  kc_lpm_l1_ver_t                                          old_version;
  /* verilator lint_on UNUSEDSIGNAL */
  kc_lpm_full_key_t                                        node_key;
  logic             [    L1_PIVOTS-1:0]                    go;
  logic             [    L1_PIVOTS-1:0]                    stay;
  logic             [      COUNT_W-1:0]                    go_count;
  logic             [      COUNT_W-1:0]                    stay_count;
  logic             [     L2_BANKS-1:0]                    stay_banks;
  logic             [     L2_BANKS-1:0]                    go_banks;
  logic                                                    banks_ok;
  logic                                                    target_new;
  kc_lpm_l2_row_t                                          stay_rows        [L2_BANKS];
  kc_lpm_l2_row_t                                          go_rows          [L2_BANKS];
  logic                                                    root_def_valid;
  logic             [LPM_KEY_LEN_W-1:0]                    root_def_len;
  logic             [    NEXTHOP_W-1:0]                    root_def_nexthop;

  // registered plan
  logic             [     L2_BANKS-1:0]                    stay_banks_q;
  logic             [     L2_BANKS-1:0]                    go_banks_q;
  kc_lpm_l2_row_t                                          stay_rows_q      [L2_BANKS];
  kc_lpm_l2_row_t                                          go_rows_q        [L2_BANKS];
  kc_lpm_l1_entry_t                                        old_entry_q;
  kc_lpm_l1_entry_t                                        new_entry_q;
  logic             [     L1_IDX_W-1:0]                    old_idx_q;
  logic             [     L1_IDX_W-1:0]                    new_idx_q;

  // free map steps
  map_round_e                                              round_q;
  logic             [       STEP_W-1:0]                    step_q;
  logic             [     L2_ROW_W-1:0]                    stay_row_q       [L2_BANKS];
  logic             [     L2_ROW_W-1:0]                    go_row_q         [L2_BANKS];
  logic             [     L2_BANKS-1:0]                    old_private_q;

  assign version = l1_open_version(lpm_esplit_entry, lpm_esplit_parity);
  assign old_version = l1_open_version(old_entry_q, lpm_esplit_parity);

  always_comb begin
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        start_in[b*L2_PIVOTS+p] = version.row_valid[b] && port_esplit_l2_rdata[b][p].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_esplit_start) begin
      for (int b = 0; b < L2_BANKS; b++) begin
        for (int p = 0; p < L2_PIVOTS; p++) begin
          pivots_q[b*L2_PIVOTS+p] <= port_esplit_l2_rdata[b][p];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < L1_PIVOTS; i++) begin
      pivot_keys[i] = pivots_q[i].key;
      pivot_lens[i] = pivots_q[i].len;
    end
  end

  assign key_len_max = lpm_esplit_ipv6 ? LPM_KEY_LEN_W'(LPM_V6_KEY_LEN) : LPM_KEY_LEN_W'(LPM_V4_KEY_LEN);

  // heavy-path walk over the pivot keys from the entry's key
  kc_upd_lpm_heavy #(
      .ITEMS    (L1_PIVOTS),
      .PART_MAX (L1_PIVOTS - 1),
      .REST_MIN (1),
      .REST_MAX (L1_PIVOTS - 1),
      .AT_ITEM  (1'b1),
      .HALF_STOP(1'b0)
  ) u_heavy (
      .clk(clk),
      .rst_n(rst_n),
      .lpm_heavy_start(lpm_esplit_start),
      .lpm_heavy_walk(1'b1),
      .lpm_heavy_in(start_in),
      .lpm_heavy_len_start(lpm_esplit_entry.len),
      .lpm_heavy_len_max(key_len_max),
      .lpm_heavy_keys(pivot_keys),
      .lpm_heavy_lens(pivot_lens),
      .heavy_lpm_done(walk_done),
      .heavy_lpm_found(node_found),
      .heavy_lpm_len(node_len),
      .heavy_lpm_key(node_key),
      .heavy_lpm_under(node_under)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= 1'b0;
    end else if (lpm_esplit_start || walk_done) begin
      walked_q <= walk_done;
    end
  end

  // pivots that move
  always_comb begin
    for (int i = 0; i < L1_PIVOTS; i++) begin
      go[i] = pivots_q[i].valid && version.row_valid[i/L2_PIVOTS] && (pivots_q[i].len >= node_len) &&
          (((pivots_q[i].key ^ node_key) & key_mask(node_len)) == '0);
      stay[i] = pivots_q[i].valid && version.row_valid[i/L2_PIVOTS] && !go[i];
    end
    go_count = COUNT_W'($countones(go));
    stay_count = COUNT_W'($countones(stay));
    target_new = (lpm_esplit_target_len >= node_len) &&
        (((lpm_esplit_target_key ^ node_key) & key_mask(node_len)) == '0);
  end

  // banks of the two packs, the remaining pivots first, then a row the insert may grow into
  always_comb begin
    logic [L2_ROW_W:0] avail[L2_BANKS];
    logic [COUNT_W-1:0] rows;
    logic [L2_BANKS-1:0] target_banks;
    logic [L2_PIVOT_IDX_W-1:0] target_count;
    logic grow_found;
    for (int b = 0; b < L2_BANKS; b++) begin
      avail[b] = alloc_esplit_l2_count[b];
    end
    banks_ok   = 1'b1;
    stay_banks = '0;
    go_banks   = '0;
    for (int pack = 0; pack < 2; pack++) begin
      rows = ((pack == 0) ? stay_count : go_count) + COUNT_W'(L2_PIVOTS - 1);
      for (int k = 0; k < L2_BANKS; k++) begin
        logic found;
        logic [L2_BANK_IDX_W-1:0] best;
        found = 1'b0;
        best  = '0;
        for (int b = 0; b < L2_BANKS; b++) begin
          if (!((pack == 0) ? stay_banks[b] : go_banks[b]) &&
              (avail[b] > (L2_ROW_W + 1)'(L2_RESERVE)) && (!found || (avail[b] > avail[best]))) begin
            found = 1'b1;
            best  = L2_BANK_IDX_W'(b);
          end
        end
        if (k < 32'(rows >> L2_PIVOT_IDX_W)) begin
          if (!found) begin
            banks_ok = 1'b0;
          end else begin
            avail[best] = avail[best] - 1'b1;
            if (pack == 0) stay_banks[best] = 1'b1;
            else go_banks[best] = 1'b1;
          end
        end
      end
    end
    target_banks = target_new ? go_banks : stay_banks;
    target_count = target_new ? go_count[L2_PIVOT_IDX_W-1:0] : stay_count[L2_PIVOT_IDX_W-1:0];
    grow_found   = 1'b0;
    for (int b = 0; b < L2_BANKS; b++) begin
      if (!target_banks[b] && (avail[b] > (L2_ROW_W + 1)'(L2_RESERVE))) begin
        grow_found = 1'b1;
      end
    end
    if (target_count == '0) begin
      banks_ok = banks_ok && grow_found;
    end
  end

  // default of the new entry: that of the pivot at its key, else the old entry's, none across vrfs
  always_comb begin
    root_def_valid   = version.def_valid;
    root_def_len     = version.def_len;
    root_def_nexthop = version.def_nexthop;
    for (int i = 0; i < L1_PIVOTS; i++) begin
      if (go[i] && (pivots_q[i].len == node_len) && pivots_q[i].def_valid) begin
        root_def_valid   = 1'b1;
        root_def_len     = pivots_q[i].def_len;
        root_def_nexthop = pivots_q[i].def_nexthop;
      end
    end
    if (node_len < VrfKeyLen) begin
      root_def_valid = 1'b0;
    end
  end

  // packs, 16 pivots a row in list order into the chosen banks in ascending order
  always_comb begin
    kc_lpm_pivot_t [L1_PIVOTS-1:0] stay_list;
    kc_lpm_pivot_t [L1_PIVOTS-1:0] go_list;
    int stay_fill;
    int go_fill;
    int stay_row;
    int go_row;
    stay_list = '0;
    go_list   = '0;
    stay_fill = 0;
    go_fill   = 0;
    for (int i = 0; i < L1_PIVOTS; i++) begin
      kc_lpm_pivot_t pivot;
      pivot = pivots_q[i];
      if (stay[i]) begin
        stay_list[stay_fill] = pivot;
        stay_fill++;
      end
      if (pivot.def_valid && (pivot.def_len < node_len)) begin
        pivot.def_valid   = 1'b0;
        pivot.def_len     = '0;
        pivot.def_nexthop = '0;
      end
      if (go[i]) begin
        go_list[go_fill] = pivot;
        go_fill++;
      end
    end
    stay_row = 0;
    go_row   = 0;
    for (int b = 0; b < L2_BANKS; b++) begin
      stay_rows[b] = stay_list[stay_row*L2_PIVOTS+:L2_PIVOTS];
      go_rows[b]   = go_list[go_row*L2_PIVOTS+:L2_PIVOTS];
      if (stay_banks[b]) stay_row++;
      if (go_banks[b]) go_row++;
    end
  end

  assign esplit_lpm_valid = walked_q;
  assign esplit_lpm_ok = walked_q && node_found && lpm_esplit_l1_free && banks_ok;

  // registered plan and the entries it writes
  always_ff @(posedge clk) begin
    if (lpm_esplit_check) begin
      stay_banks_q <= stay_banks;
      go_banks_q   <= go_banks;
      stay_rows_q  <= stay_rows;
      go_rows_q    <= go_rows;
      old_idx_q    <= lpm_esplit_entry_idx;
      new_idx_q    <= lpm_esplit_l1_free_idx;
      old_entry_q  <= lpm_esplit_entry;
      old_private_q <= alloc_esplit_l2_private;
      new_entry_q  <= '0;
      new_entry_q.state <= ST_PEND_ADD;
      new_entry_q.tag <= lpm_esplit_parity;
      new_entry_q.ipv6 <= lpm_esplit_ipv6;
      new_entry_q.len <= node_len;
      new_entry_q.key <= node_key;
      new_entry_q.cur.def_valid <= root_def_valid;
      new_entry_q.cur.def_len <= root_def_valid ? root_def_len : '0;
      new_entry_q.cur.def_nexthop <= root_def_valid ? root_def_nexthop : '0;
    end
  end

  // l2 rows and l1 entries of the two rounds
  always_comb begin
    kc_lpm_l1_ver_t ver;
    esplit_lpm_l2_we = '0;
    esplit_lpm_l1_we = lpm_esplit_apply_old || lpm_esplit_apply_new;
    esplit_lpm_l1_idx = lpm_esplit_apply_new ? new_idx_q : old_idx_q;
    esplit_lpm_l1_entry = lpm_esplit_apply_new ? new_entry_q : old_entry_q;
    ver = lpm_esplit_apply_new ? new_entry_q.cur : old_version;
    for (int b = 0; b < L2_BANKS; b++) begin
      esplit_lpm_l2_row[b] = alloc_esplit_l2_row[b];
      esplit_lpm_l2_data[b] = lpm_esplit_apply_new ? go_rows_q[b] : stay_rows_q[b];
      ver.row_valid[b] = lpm_esplit_apply_new ? go_banks_q[b] : stay_banks_q[b];
      ver.row[b] = ver.row_valid[b] ? alloc_esplit_l2_row[b] : '0;
      esplit_lpm_l2_we[b] = (lpm_esplit_apply_old && stay_banks_q[b]) ||
          (lpm_esplit_apply_new && go_banks_q[b]);
    end
    if (lpm_esplit_apply_new || (old_entry_q.state == ST_PEND_ADD)) begin
      esplit_lpm_l1_entry.cur = ver;
    end else begin
      esplit_lpm_l1_entry.next_valid = 1'b1;
      esplit_lpm_l1_entry.next_tag   = lpm_esplit_parity;
      esplit_lpm_l1_entry.nxt        = ver;
    end

    // take-back: the old entry as it was, its private rows rewritten from the captured pivots because the second
    // round may have reused them, and the new entry empty
    if (lpm_esplit_undo_old || lpm_esplit_undo_new) begin
      esplit_lpm_l1_we    = 1'b1;
      esplit_lpm_l1_idx   = lpm_esplit_undo_new ? new_idx_q : old_idx_q;
      esplit_lpm_l1_entry = lpm_esplit_undo_new ? '0 : old_entry_q;
      for (int b = 0; b < L2_BANKS; b++) begin
        esplit_lpm_l2_row[b]  = old_version.row[b];
        esplit_lpm_l2_data[b] = pivots_q[b*L2_PIVOTS+:L2_PIVOTS];
        esplit_lpm_l2_we[b]   = lpm_esplit_undo_old && old_version.row_valid[b] && old_private_q[b];
      end
    end
  end

  // free map updates, one bank per cycle after each round. A take-back releases the rows of both packs first,
  // then takes the old entry's private rows again and keeps its committed rows, so a row the second round reused
  // is free before it is taken back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= MAP_OLD;
      step_q  <= '0;
    end else if (lpm_esplit_apply_old || lpm_esplit_apply_new || lpm_esplit_undo_old) begin
      round_q <= lpm_esplit_undo_old ? MAP_UNDO_STAY : (lpm_esplit_apply_new ? MAP_NEW : MAP_OLD);
      step_q  <= STEP_W'(STEPS);
    end else if ((step_q == STEP_W'(1)) && ((round_q == MAP_UNDO_STAY) || (round_q == MAP_UNDO_GO))) begin
      round_q <= (round_q == MAP_UNDO_STAY) ? MAP_UNDO_GO : MAP_UNDO_OLD;
      step_q  <= STEP_W'(STEPS);
    end else if (step_q != '0) begin
      step_q <= step_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_esplit_apply_old) begin
      stay_row_q <= alloc_esplit_l2_row;
    end
    if (lpm_esplit_apply_new) begin
      go_row_q <= alloc_esplit_l2_row;
    end
  end

  always_comb begin
    logic [L2_BANK_IDX_W-1:0] bank;
    logic                     step;
    logic                     old_row;
    bank    = L2_BANK_IDX_W'(STEPS - 32'(step_q));
    step    = (step_q != '0);
    old_row = step && old_version.row_valid[bank];
    esplit_alloc_l2_take = 1'b0;
    esplit_alloc_l2_take_bank = bank;
    esplit_alloc_l2_take_row = stay_row_q[bank];
    esplit_alloc_l2_release = 1'b0;
    esplit_alloc_l2_release_bank = bank;
    esplit_alloc_l2_release_row = old_version.row[bank];
    esplit_alloc_l2_restore = 1'b0;
    esplit_alloc_l2_restore_bank = bank;
    esplit_alloc_l2_restore_row = old_version.row[bank];
    unique case (round_q)
      MAP_OLD: begin
        esplit_alloc_l2_take    = step && stay_banks_q[bank];
        esplit_alloc_l2_release = old_row;
      end
      MAP_NEW: begin
        esplit_alloc_l2_take     = step && go_banks_q[bank];
        esplit_alloc_l2_take_row = go_row_q[bank];
      end
      MAP_UNDO_STAY: begin
        esplit_alloc_l2_release     = step && stay_banks_q[bank];
        esplit_alloc_l2_release_row = stay_row_q[bank];
      end
      MAP_UNDO_GO: begin
        esplit_alloc_l2_release     = step && go_banks_q[bank];
        esplit_alloc_l2_release_row = go_row_q[bank];
      end
      MAP_UNDO_OLD: begin
        esplit_alloc_l2_take     = old_row && old_private_q[bank];
        esplit_alloc_l2_take_row = old_version.row[bank];
        esplit_alloc_l2_restore  = old_row && !old_private_q[bank];
      end
      default: ;
    endcase
  end

  assign esplit_lpm_busy = (step_q != '0);

endmodule
