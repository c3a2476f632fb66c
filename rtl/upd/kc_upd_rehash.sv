module kc_upd_rehash
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     ctrl_rehash_start,
    input  logic                     ctrl_rehash_way,
    input  logic      [  SEED_W-1:0] ctrl_rehash_seed,
    input  logic                     ctrl_rehash_hold,
    input  logic                     ctrl_rehash_resume,
    input  logic                     ctrl_rehash_notice_take,
    output logic                     rehash_ctrl_idle,
    output logic                     rehash_ctrl_notice,
    output kc_rcode_e                rehash_ctrl_notice_code,
    output logic      [        15:0] rehash_ctrl_notice_info,
    output logic                     rehash_ctrl_done,
    output logic                     rehash_ctrl_paused,
    output logic                     rehash_all_active,
    output logic                     rehash_all_way,
    output logic      [  SEED_W-1:0] rehash_all_seed,
    output logic      [EM_ROW_W-1:0] rehash_all_cursor,
    output logic                     rehash_all_gen_a,
    output logic                     rehash_all_gen_b,

    output logic                      rehash_tmem_mnt_req   [EM_BANKS],
    output logic                      rehash_tmem_mnt_write [EM_BANKS],
    output logic       [EM_ROW_W-1:0] rehash_tmem_mnt_row   [EM_BANKS],
    output logic       [EM_SLOTS-1:0] rehash_tmem_mnt_wmask [EM_BANKS],
    output kc_em_row_t                rehash_tmem_mnt_wdata [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_gnt   [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_rvalid[EM_BANKS],
    input  kc_em_row_t                tmem_upd_em_mnt_rdata [EM_BANKS],
    input  logic       [EM_SLOTS-1:0] tmem_upd_em_mnt_rerr  [EM_BANKS],
    input  logic                      tmem_upd_em_mnt_wdone [EM_BANKS],

    output logic           rehash_hitmem_clr_valid,
    output kc_em_hit_loc_t rehash_hitmem_clr_loc,
    output logic           rehash_hitmem_clr_wide,

    output logic           rehash_hitmem_move_valid,
    input  logic           hitmem_rehash_move_ready,
    output logic           rehash_hitmem_move_merge,
    output kc_em_hit_loc_t rehash_hitmem_move_src,
    output kc_em_hit_loc_t rehash_hitmem_move_dst,
    output logic           rehash_hitmem_move_wide
);

  localparam int BANKS = EM_BANKS_PER_WAY;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ENTRY_N = BANKS * EM_SLOTS;
  localparam int ENTRY_IDX_W = $clog2(ENTRY_N);
  localparam int ENTRY_CNT_W = $clog2(ENTRY_N + 1);
  localparam int DRAIN_W = $clog2(LOOKUP_LATENCY + 1);
  localparam int INFO_W = 16;
  localparam int DST_N = 2;

  typedef enum logic [3:0] {
    RH_IDLE,
    RH_SRC,
    RH_PICK,
    RH_CRC,
    RH_MIX,
    RH_DST_ISSUE,
    RH_DST,
    RH_FIT,
    RH_COPY,
    RH_UNDO_ISSUE,
    RH_UNDO,
    RH_DRAIN,
    RH_CLEAR
  } kc_rehash_state_e;

  // one new copy of the row, for the undo
  typedef struct packed {
    logic [BANK_W-1:0]   bank;
    logic [EM_ROW_W-1:0] row;
    logic [EM_SLOTS-1:0] mask;
  } kc_rehash_copy_t;

  kc_rehash_state_e                                   state_q;
  kc_rehash_state_e                                   state_d;

  // rehash in force
  logic                                               active_q;
  logic                                               paused_q;
  logic                                               way_q;
  logic             [       SEED_W-1:0]               seed_q;
  logic             [     EM_ROW_W-1:0]               cursor_q;
  logic                                               gen_a_q;
  logic                                               gen_b_q;
  logic                                               gen_old;
  logic             [     EM_ROW_W-1:0]               src_row_q;
  logic                                               ending;
  logic                                               notice_set;
  logic                                               notice_q;
  kc_rcode_e                                          notice_code_q;
  logic             [       INFO_W-1:0]               notice_info_q;

  // per-bank maintenance requests of the way
  logic             [        BANKS-1:0]               port_pend_q;
  logic             [        BANKS-1:0]               port_wait_q;
  logic             [        BANKS-1:0]               port_write_q;
  logic             [        BANKS-1:0]               port_got_q;
  logic             [     EM_ROW_W-1:0]               port_row_q       [  BANKS];
  logic             [     EM_SLOTS-1:0]               port_wmask_q     [  BANKS];
  logic             [        BANKS-1:0]               port_gnt;
  logic             [        BANKS-1:0]               port_rvalid;
  logic             [        BANKS-1:0]               port_wdone;
  logic                                               port_issue;
  logic             [        BANKS-1:0]               port_issue_mask;
  logic                                               port_issue_write;
  logic             [     EM_ROW_W-1:0]               port_issue_row;
  logic             [     EM_SLOTS-1:0]               port_issue_wmask;
  logic                                               port_all_done;
  kc_em_row_t                                         copy_data_q;

  // source rows and their old-generation entries
  kc_em_row_t                                         src_buf_q        [  BANKS];
  logic             [     EM_SLOTS-1:0]               src_err_q        [  BANKS];
  logic             [        BANKS-1:0][EM_SLOTS-1:0] todo_q;
  logic             [        BANKS-1:0][EM_SLOTS-1:0] old_q;
  logic             [        BANKS-1:0][EM_SLOTS-1:0] todo_c;
  logic             [        BANKS-1:0][EM_SLOTS-1:0] old_c;
  logic                                               pick_valid;
  logic             [  ENTRY_IDX_W-1:0]               pick_idx;
  logic             [       BANK_W-1:0]               pick_bank;
  logic             [EM_SLOT_IDX_W-1:0]               pick_slot;

  // entry being copied
  logic             [  ENTRY_IDX_W-1:0]               ent_idx_q;
  logic             [EM_KEY_WIDE_W-1:0]               ent_key_q;
  logic                                               ent_wide_q;
  logic                                               ent_static_q;
  logic             [  EM_RESULT_W-1:0]               ent_result_q;
  logic             [       HASH_W-1:0]               crc_q;
  logic             [       HASH_W-1:0]               crc_c;
  logic             [       HASH_W-1:0]               mix_q;
  kc_em_bucket_t                                      bucket;
  logic             [       BANK_W-1:0]               dst_bank_q       [  DST_N];
  kc_em_row_t                                         dst_buf_q        [  BANKS];
  logic             [     EM_SLOTS-1:0]               dst_err_q        [  BANKS];

  // placement
  logic                                               fit_valid;
  logic             [       BANK_W-1:0]               fit_bank;
  logic             [     EM_SLOTS-1:0]               fit_mask;
  kc_em_row_t                                         fit_data;

  // copies of the row, for the undo
  kc_rehash_copy_t                                    copies_q         [ENTRY_N];
  logic             [  ENTRY_CNT_W-1:0]               copy_count_q;
  logic             [  ENTRY_CNT_W-1:0]               undo_idx_q;
  logic             [      DRAIN_W-1:0]               drain_q;
  logic                                               row_start;
  logic                                               row_advance;
  logic                                               row_fail;

  // hit and age bits of the copies
  logic             [  ENTRY_IDX_W-1:0]               merge_idx;
  logic                                               merges_done;
  logic                                               move_valid;

  assign gen_old = way_q ? gen_b_q : gen_a_q;
  assign row_start = (state_q == RH_IDLE) && active_q && !paused_q && !notice_q && !ctrl_rehash_hold;
  assign row_advance = (state_q == RH_PICK) && !pick_valid;
  assign row_fail = (state_q == RH_FIT) && !fit_valid;
  assign ending = !active_q || rehash_ctrl_done;
  assign notice_set = (state_q != RH_IDLE) && (state_d == RH_IDLE) &&
      (ending || (state_q == RH_FIT) || (state_q == RH_UNDO));

  // maintenance responses of the way
  always_comb begin
    for (int i = 0; i < BANKS; i++) begin
      port_gnt[i]    = tmem_upd_em_mnt_gnt[{way_q, BANK_W'(i)}];
      port_rvalid[i] = tmem_upd_em_mnt_rvalid[{way_q, BANK_W'(i)}];
      port_wdone[i]  = tmem_upd_em_mnt_wdone[{way_q, BANK_W'(i)}];
    end
  end

  assign port_all_done = !(|port_pend_q) && !(|port_wait_q);

  // old-generation entries of the source rows; an uncorrectable half leaves the entry in place
  always_comb begin
    for (int i = 0; i < BANKS; i++) begin
      for (int s = 0; s < EM_SLOTS; s++) begin
        logic x_ok;
        logic y_ok;
        x_ok = !src_err_q[i][s] && (src_buf_q[i][s].state == ST_VALID) &&
            (src_buf_q[i][s].gen == gen_old);
        y_ok = !src_err_q[i][s^1] && (src_buf_q[i][s^1].state == ST_VALID) &&
            (src_buf_q[i][s^1].gen == gen_old) && src_buf_q[i][s^1].wide;
        todo_c[i][s] = x_ok && (!src_buf_q[i][s].wide ||
                                (!s[0] && !src_buf_q[i][s].upper && y_ok && src_buf_q[i][s^1].upper));
        old_c[i][s] = x_ok && (!src_buf_q[i][s].wide ||
                               (y_ok && (src_buf_q[i][s].upper != src_buf_q[i][s^1].upper)));
      end
    end
  end

  // next entry, bank order then slot order
  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = '0;
    for (int n = ENTRY_N - 1; n >= 0; n--) begin
      if (todo_q[n>>EM_SLOT_IDX_W][n&(EM_SLOTS-1)]) begin
        pick_valid = 1'b1;
        pick_idx   = ENTRY_IDX_W'(n);
      end
    end
  end

  assign pick_bank = pick_idx[ENTRY_IDX_W-1:EM_SLOT_IDX_W];
  assign pick_slot = pick_idx[EM_SLOT_IDX_W-1:0];
  assign bucket = em_bucket(mix_q);

  kc_upd_rehash_fit u_fit (
      .rehash_fit_rows   (dst_buf_q),
      .rehash_fit_err    (dst_err_q),
      .rehash_fit_banks  (dst_bank_q),
      .rehash_fit_wide   (ent_wide_q),
      .rehash_fit_static (ent_static_q),
      .rehash_fit_result (ent_result_q),
      .rehash_fit_key    (ent_key_q),
      .rehash_fit_gen_old(gen_old),
      .fit_rehash_valid  (fit_valid),
      .fit_rehash_bank   (fit_bank),
      .fit_rehash_mask   (fit_mask),
      .fit_rehash_data   (fit_data)
  );

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RH_IDLE: if (row_start) state_d = RH_SRC;
      RH_SRC: if (&port_got_q) state_d = RH_PICK;
      RH_PICK: begin
        if (pick_valid) state_d = RH_CRC;
        else if (copy_count_q != '0) state_d = RH_DRAIN;
        else state_d = RH_IDLE;
      end
      RH_CRC: state_d = RH_MIX;
      RH_MIX: state_d = RH_DST_ISSUE;
      RH_DST_ISSUE: state_d = RH_DST;
      RH_DST: if (port_got_q[dst_bank_q[0]] && port_got_q[dst_bank_q[1]]) state_d = RH_FIT;
      RH_FIT: begin
        if (fit_valid) state_d = RH_COPY;
        else if (copy_count_q != '0) state_d = RH_UNDO_ISSUE;
        else state_d = RH_IDLE;
      end
      RH_COPY: if (port_all_done && !move_valid) state_d = RH_PICK;
      RH_UNDO_ISSUE: state_d = RH_UNDO;
      RH_UNDO: begin
        if (port_all_done) state_d = (undo_idx_q == copy_count_q) ? RH_IDLE : RH_UNDO_ISSUE;
      end
      RH_DRAIN: if (drain_q == '0) state_d = RH_CLEAR;
      RH_CLEAR: if (port_all_done && merges_done) state_d = RH_IDLE;
      default: state_d = RH_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RH_IDLE;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // requests issued by the row step
  always_comb begin
    port_issue       = 1'b0;
    port_issue_mask  = '0;
    port_issue_write = 1'b0;
    port_issue_row   = cursor_q;
    port_issue_wmask = '0;
    unique case (state_q)
      RH_IDLE: begin
        port_issue      = row_start;
        port_issue_mask = '1;
      end
      RH_DST_ISSUE: begin
        port_issue                          = 1'b1;
        port_issue_mask[bucket.bank_first]  = 1'b1;
        port_issue_mask[bucket.bank_second] = 1'b1;
        port_issue_row                      = bucket.row;
      end
      RH_FIT: begin
        port_issue                = fit_valid;
        port_issue_mask[fit_bank] = 1'b1;
        port_issue_write          = 1'b1;
        port_issue_row            = bucket.row;
        port_issue_wmask          = fit_mask;
      end
      RH_UNDO_ISSUE: begin
        port_issue = 1'b1;
        port_issue_mask[copies_q[ENTRY_IDX_W'(undo_idx_q)].bank] = 1'b1;
        port_issue_write = 1'b1;
        port_issue_row = copies_q[ENTRY_IDX_W'(undo_idx_q)].row;
        port_issue_wmask = copies_q[ENTRY_IDX_W'(undo_idx_q)].mask;
      end
      default: ;
    endcase
  end

  // per-bank request flags; the clear writes every source bank that held old entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_pend_q  <= '0;
      port_wait_q  <= '0;
      port_write_q <= '0;
      port_got_q   <= '0;
      for (int i = 0; i < BANKS; i++) begin
        port_row_q[i]   <= '0;
        port_wmask_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < BANKS; i++) begin
        if (port_issue && port_issue_mask[i]) begin
          port_pend_q[i]  <= 1'b1;
          port_write_q[i] <= port_issue_write;
          port_got_q[i]   <= 1'b0;
          port_row_q[i]   <= port_issue_row;
          port_wmask_q[i] <= port_issue_wmask;
        end else if ((state_q == RH_DRAIN) && (drain_q == '0) && (|old_q[i])) begin
          port_pend_q[i]  <= 1'b1;
          port_write_q[i] <= 1'b1;
          port_got_q[i]   <= 1'b0;
          port_row_q[i]   <= src_row_q;
          port_wmask_q[i] <= old_q[i];
        end else begin
          if (port_pend_q[i] && port_gnt[i]) begin
            port_pend_q[i] <= 1'b0;
            port_wait_q[i] <= 1'b1;
          end
          if (port_wait_q[i] && (port_write_q[i] ? port_wdone[i] : port_rvalid[i])) begin
            port_wait_q[i] <= 1'b0;
            port_got_q[i]  <= !port_write_q[i];
          end
        end
      end
    end
  end

  // source rows keep their row index for the clear
  always_ff @(posedge clk) begin
    for (int i = 0; i < BANKS; i++) begin
      if (port_wait_q[i] && !port_write_q[i] && port_rvalid[i]) begin
        if (state_q == RH_SRC) begin
          src_buf_q[i] <= tmem_upd_em_mnt_rdata[{way_q, BANK_W'(i)}];
          src_err_q[i] <= tmem_upd_em_mnt_rerr[{way_q, BANK_W'(i)}];
        end else begin
          dst_buf_q[i] <= tmem_upd_em_mnt_rdata[{way_q, BANK_W'(i)}];
          dst_err_q[i] <= tmem_upd_em_mnt_rerr[{way_q, BANK_W'(i)}];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_row_q <= '0;
    end else if (row_start) begin
      src_row_q <= cursor_q;
    end
  end

  // entries of the row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      todo_q <= '0;
      old_q  <= '0;
    end else if (((state_q == RH_SRC) && (&port_got_q)) ||
                 ((state_q == RH_COPY) && port_all_done)) begin
      if (state_q == RH_SRC) begin
        todo_q <= todo_c;
        old_q  <= old_c;
      end else begin
        todo_q[ent_idx_q[ENTRY_IDX_W-1:EM_SLOT_IDX_W]][ent_idx_q[EM_SLOT_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == RH_PICK) && pick_valid) begin
      ent_idx_q <= pick_idx;
      ent_wide_q <= src_buf_q[pick_bank][pick_slot].wide;
      ent_static_q <= src_buf_q[pick_bank][pick_slot].is_static;
      ent_result_q <= src_buf_q[pick_bank][pick_slot].result;
      ent_key_q    <= src_buf_q[pick_bank][pick_slot].wide ?
          {src_buf_q[pick_bank][pick_slot].key, src_buf_q[pick_bank][pick_slot|EM_SLOT_IDX_W'(1)].key} :
          {{(EM_KEY_WIDE_W - EM_KEY_NARROW_W) {1'b0}}, src_buf_q[pick_bank][pick_slot].key};
    end
  end

  // new-seed hash of the entry
  kc_em_crc u_crc (
      .key_wide(ent_wide_q),
      .key     (ent_key_q),
      .crc     (crc_c)
  );

  always_ff @(posedge clk) begin
    if (state_q == RH_CRC) begin
      crc_q <= crc_c;
    end
    if (state_q == RH_MIX) begin
      mix_q <= hash_mix(crc_q ^ seed_q);
    end
    if (state_q == RH_DST_ISSUE) begin
      dst_bank_q[0] <= bucket.bank_first;
      dst_bank_q[1] <= bucket.bank_second;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == RH_FIT) && fit_valid) begin
      copy_data_q <= fit_data;
    end else if (state_q == RH_UNDO_ISSUE || state_q == RH_DRAIN) begin
      copy_data_q <= '0;
    end
  end

  // copy list of the row
  always_ff @(posedge clk) begin
    if ((state_q == RH_FIT) && fit_valid) begin
      copies_q[ENTRY_IDX_W'(copy_count_q)] <= '{bank: fit_bank, row: bucket.row, mask: fit_mask};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_count_q <= '0;
      undo_idx_q   <= '0;
    end else if (row_start || ((state_q == RH_FIT) && fit_valid) ||
                 (state_q == RH_UNDO_ISSUE)) begin
      if (row_start) begin
        copy_count_q <= '0;
        undo_idx_q   <= '0;
      end else if (state_q == RH_FIT) begin
        copy_count_q <= copy_count_q + 1'b1;
      end else begin
        undo_idx_q <= undo_idx_q + 1'b1;
      end
    end
  end

  // the old copies stay until every lookup that chose the old seed has read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (row_advance || (state_q == RH_DRAIN)) begin
      drain_q <= row_advance ? DRAIN_W'(LOOKUP_LATENCY - 1) : drain_q - 1'b1;
    end
  end

  // cursor, generation and seed; the last row ends the rehash at its advance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      paused_q <= 1'b0;
      way_q    <= 1'b0;
      seed_q   <= '0;
      cursor_q <= '0;
      gen_a_q  <= 1'b0;
      gen_b_q  <= 1'b0;
    end else begin
      if (ctrl_rehash_start) begin
        active_q <= 1'b1;
        paused_q <= 1'b0;
        way_q    <= ctrl_rehash_way;
        seed_q   <= ctrl_rehash_seed;
        cursor_q <= '0;
      end else if (row_advance) begin
        if (cursor_q == EM_ROW_W'(EM_ROWS - 1)) begin
          active_q <= 1'b0;
          cursor_q <= '0;
          gen_a_q  <= gen_a_q ^ !way_q;
          gen_b_q  <= gen_b_q ^ way_q;
        end else begin
          cursor_q <= cursor_q + 1'b1;
        end
      end
      if (row_fail && (copy_count_q == '0)) begin
        paused_q <= 1'b1;
      end else if ((state_q == RH_UNDO) && port_all_done && (undo_idx_q == copy_count_q)) begin
        paused_q <= 1'b1;
      end else if (ctrl_rehash_resume) begin
        paused_q <= 1'b0;
      end
    end
  end

  // notice at the row boundary where the rehash ends or pauses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_q      <= 1'b0;
      notice_code_q <= RC_OK;
      notice_info_q <= '0;
    end else if (notice_set) begin
      notice_q      <= 1'b1;
      notice_code_q <= ending ? RC_OK : RC_TABLE_FULL;
      notice_info_q <= ending ? INFO_W'(EM_ROWS) : INFO_W'(cursor_q);
    end else if (ctrl_rehash_notice_take) begin
      notice_q <= 1'b0;
    end
  end

  // hit and age bits: copied with the entry, merged again when the old slots are emptied
  kc_upd_rehash_bits u_bits (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rehash_bits_row_start   (row_start),
      .rehash_bits_fit         ((state_q == RH_FIT) && fit_valid),
      .rehash_bits_clear       (state_q == RH_CLEAR),
      .rehash_bits_way         (way_q),
      .rehash_bits_fit_bank    (fit_bank),
      .rehash_bits_fit_row     (bucket.row),
      .rehash_bits_fit_mask    (fit_mask),
      .rehash_bits_wide        (ent_wide_q),
      .rehash_bits_idx         (ent_idx_q),
      .rehash_bits_src_row     (src_row_q),
      .rehash_bits_copy_count  (copy_count_q),
      .bits_rehash_merge_idx   (merge_idx),
      .rehash_bits_merge_bank  (copies_q[merge_idx].bank),
      .rehash_bits_merge_row   (copies_q[merge_idx].row),
      .rehash_bits_merge_mask  (copies_q[merge_idx].mask),
      .bits_rehash_merges_done (merges_done),
      .bits_rehash_move_busy   (move_valid),
      .rehash_hitmem_clr_valid (rehash_hitmem_clr_valid),
      .rehash_hitmem_clr_loc   (rehash_hitmem_clr_loc),
      .rehash_hitmem_clr_wide  (rehash_hitmem_clr_wide),
      .rehash_hitmem_move_valid(rehash_hitmem_move_valid),
      .hitmem_rehash_move_ready(hitmem_rehash_move_ready),
      .rehash_hitmem_move_merge(rehash_hitmem_move_merge),
      .rehash_hitmem_move_src  (rehash_hitmem_move_src),
      .rehash_hitmem_move_dst  (rehash_hitmem_move_dst),
      .rehash_hitmem_move_wide (rehash_hitmem_move_wide)
  );

  // maintenance ports of the way
  always_comb begin
    for (int b = 0; b < EM_BANKS; b++) begin
      rehash_tmem_mnt_req[b]   = 1'b0;
      rehash_tmem_mnt_write[b] = 1'b0;
      rehash_tmem_mnt_row[b]   = '0;
      rehash_tmem_mnt_wmask[b] = '0;
      rehash_tmem_mnt_wdata[b] = '0;
    end
    for (int i = 0; i < BANKS; i++) begin
      rehash_tmem_mnt_req[{way_q, BANK_W'(i)}]   = port_pend_q[i];
      rehash_tmem_mnt_write[{way_q, BANK_W'(i)}] = port_write_q[i];
      rehash_tmem_mnt_row[{way_q, BANK_W'(i)}]   = port_row_q[i];
      rehash_tmem_mnt_wmask[{way_q, BANK_W'(i)}] = port_write_q[i] ? port_wmask_q[i] : '0;
      rehash_tmem_mnt_wdata[{way_q, BANK_W'(i)}] = copy_data_q;
    end
  end

  assign rehash_ctrl_idle        = (state_q == RH_IDLE);
  assign rehash_ctrl_notice      = notice_q;
  assign rehash_ctrl_notice_code = notice_code_q;
  assign rehash_ctrl_notice_info = notice_info_q;
  assign rehash_ctrl_done        = row_advance && (cursor_q == EM_ROW_W'(EM_ROWS - 1)) && active_q;
  assign rehash_ctrl_paused      = paused_q;
  assign rehash_all_active       = active_q;
  assign rehash_all_way          = way_q;
  assign rehash_all_seed         = seed_q;
  assign rehash_all_cursor       = cursor_q;
  assign rehash_all_gen_a        = gen_a_q;
  assign rehash_all_gen_b        = gen_b_q;

endmodule
