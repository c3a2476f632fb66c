module kc_em_lkp
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_em_key_t keybld_em_key_s4,
    // only the valid bit and the epoch parity are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_lkp_meta_t keybld_em_meta_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic keybld_em_init_s4,

    input logic [  SEED_W-1:0] upd_all_seed_a,
    input logic [  SEED_W-1:0] upd_all_seed_b,
    input logic                upd_em_gen_a,
    input logic                upd_em_gen_b,
    input logic                upd_em_rehash_active,
    input logic                upd_em_rehash_way,
    input logic [  SEED_W-1:0] upd_em_rehash_seed,
    input logic [EM_ROW_W-1:0] upd_em_rehash_cursor,

    output logic                      em_tmem_lkp_valid  [EM_BANKS],
    output logic       [EM_ROW_W-1:0] em_tmem_lkp_row    [EM_BANKS],
    // lookups do not need the static flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  kc_em_row_t                tmem_em_lkp_row_s10[EM_BANKS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [EM_SLOTS-1:0] tmem_em_lkp_err_s10[EM_BANKS],
    // corrected slots are counted by the table memory
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [EM_SLOTS-1:0] tmem_em_lkp_fix_s10[EM_BANKS],
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     em_stash_lkp_valid_s8,
    output logic                     em_stash_lkp_wide_s8,
    output logic                     em_stash_lkp_parity_s8,
    output logic [EM_KEY_WIDE_W-1:0] em_stash_lkp_key_s8,
    input  logic                     stash_em_lkp_hit_s10,
    input  logic [  STASH_IDX_W-1:0] stash_em_lkp_idx_s10,
    input  logic [  EM_RESULT_W-1:0] stash_em_lkp_result_s10,

    output kc_em_res_t em_res_s13,
    output logic       em_hitmem_wide_s13
);

  localparam int WayIdxW = $clog2(EM_WAYS);
  localparam int WayBankW = $clog2(EM_BANKS_PER_WAY);
  localparam int CandPerWay = EM_CAND / EM_WAYS;
  localparam int CandIdxW = $clog2(EM_CAND);
  localparam int PickN = EM_CAND * EM_SLOTS;
  localparam int PickIdxW = $clog2(PickN);
  localparam int PickNodes = 2 * PickN;
  localparam int NarrowW = EM_KEY_NARROW_W;
  // seeds 0 and 1 belong to ways A and B, seed 2 is the new seed of the way under rehash
  localparam int SeedN = EM_WAYS + 1;
  localparam int SeedNew = EM_WAYS;

  typedef struct packed {
    logic                     wide;
    logic                     parity;
    logic [EM_KEY_WIDE_W-1:0] key;
  } em_lkp_key_t;

  typedef struct packed {
    logic [EM_CAND-1:0][WayBankW-1:0] bank;
    logic [EM_WAYS-1:0][EM_ROW_W-1:0] row;
  } em_lkp_cand_t;

  logic                              em_active_s4;
  logic                              em_active_s5;
  logic                              em_active_s6;
  logic                              em_active_s7;
  logic                              em_active_s8;
  logic                              em_active_s9;
  logic                              em_active_s10;
  logic                              em_active_s11;

  em_lkp_key_t                       em_key_s5;
  em_lkp_key_t                       em_key_s6;
  em_lkp_key_t                       em_key_s7;
  em_lkp_key_t                       em_key_s8;
  em_lkp_key_t                       em_key_s9;
  em_lkp_key_t                       em_key_s10;

  logic          [       SEED_W-1:0] em_hash_seed         [        SeedN];
  logic          [      EM_WAYS-1:0] em_gen_way;
  logic          [      EM_WAYS-1:0] em_gen_way_s6;
  logic                              em_rh_active_s6;
  logic                              em_rh_way_s6;
  logic          [     EM_ROW_W-1:0] em_rh_cursor_s6;
  kc_em_bucket_t                     em_hash_bucket_s6    [        SeedN];
  // the crc and the raw mix are for the update engine's instance
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [       HASH_W-1:0] em_hash_crc_s5;
  logic          [       HASH_W-1:0] em_hash_mixed_s6     [        SeedN];
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [      EM_WAYS-1:0] em_rehash_new_c7;
  kc_em_bucket_t                     em_bucket_c7         [      EM_WAYS];
  em_lkp_cand_t                      em_cand_c7;
  logic                              em_req_valid_c7      [     EM_BANKS];
  em_lkp_cand_t                      em_cand_s7;
  em_lkp_cand_t                      em_cand_s8;
  em_lkp_cand_t                      em_cand_s9;
  em_lkp_cand_t                      em_cand_s10;
  em_lkp_cand_t                      em_cand_s11;
  logic          [      EM_WAYS-1:0] em_gen_c7;
  logic          [      EM_WAYS-1:0] em_gen_s7;
  logic          [      EM_WAYS-1:0] em_gen_s8;
  logic          [      EM_WAYS-1:0] em_gen_s9;
  logic          [      EM_WAYS-1:0] em_gen_s10;

  logic          [        PickN-1:0] em_slot_ok_c11;
  logic          [        PickN-1:0] em_slot_err_c11;
  logic          [  EM_RESULT_W-1:0] em_slot_result_c11   [        PickN];
  logic          [        PickN-1:0] em_slot_ok_s11;
  logic                              em_err_s11;
  logic          [  EM_RESULT_W-1:0] em_slot_result_s11   [        PickN];
  logic                              em_wide_s11;
  logic                              em_stash_hit_s11;
  logic          [  STASH_IDX_W-1:0] em_stash_idx_s11;
  logic          [  EM_RESULT_W-1:0] em_stash_result_s11;

  logic          [        PickN-1:0] em_pick_vec_c12;
  logic                              em_pick_any_c12      [1:PickNodes-1];
  logic          [     PickIdxW-1:0] em_pick_idx_c12      [1:PickNodes-1];
  logic          [  EM_RESULT_W-1:0] em_pick_result_c12   [1:PickNodes-1];
  logic          [      WayIdxW-1:0] em_pick_way_c12;
  logic          [     CandIdxW-1:0] em_pick_cand_c12;

  logic                              em_bucket_hit_s12;
  logic          [  EM_RESULT_W-1:0] em_bucket_result_s12;
  logic          [EM_BANK_IDX_W-1:0] em_bucket_bank_s12;
  logic          [     EM_ROW_W-1:0] em_bucket_row_s12;
  logic          [EM_SLOT_IDX_W-1:0] em_bucket_slot_s12;
  logic                              em_err_s12;
  logic                              em_wide_s12;
  logic                              em_stash_hit_s12;
  logic          [  STASH_IDX_W-1:0] em_stash_idx_s12;
  logic          [  EM_RESULT_W-1:0] em_stash_result_s12;

  kc_em_res_t                        em_res_c13;

  // a lookup that entered during the init sweep never reads the table.
  assign em_active_s4 = keybld_em_key_s4.valid && keybld_em_meta_s4.valid && keybld_em_init_s4;

  // key pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_active_s7  <= 1'b0;
      em_active_s8  <= 1'b0;
      em_active_s9  <= 1'b0;
      em_active_s10 <= 1'b0;
      em_active_s11 <= 1'b0;
    end else begin
      em_active_s7  <= em_active_s6;
      em_active_s8  <= em_active_s7;
      em_active_s9  <= em_active_s8;
      em_active_s10 <= em_active_s9;
      em_active_s11 <= em_active_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (em_active_s4) begin
      em_key_s5.wide   <= keybld_em_key_s4.wide;
      em_key_s5.parity <= keybld_em_meta_s4.epoch[0];
      em_key_s5.key    <= keybld_em_key_s4.key;
    end
    if (em_active_s5) begin
      em_key_s6 <= em_key_s5;
    end
    if (em_active_s6) begin
      em_key_s7 <= em_key_s6;
    end
    if (em_active_s7) begin
      em_key_s8 <= em_key_s7;
    end
    if (em_active_s8) begin
      em_key_s9 <= em_key_s8;
    end
    if (em_active_s9) begin
      em_key_s10 <= em_key_s9;
    end
  end

  // hash, stages 5 and 6
  assign em_hash_seed[0] = upd_all_seed_a;
  assign em_hash_seed[1] = upd_all_seed_b;
  assign em_hash_seed[SeedNew] = upd_em_rehash_seed;

  // the rehash state is sampled in the same cycle as the seeds that the mix uses, because the end of a rehash
  // swaps the seed, flips the generation and clears the rehash at one edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_gen_way_s6   <= '0;
      em_rh_active_s6 <= 1'b0;
      em_rh_way_s6    <= 1'b0;
      em_rh_cursor_s6 <= '0;
    end else if (em_active_s5) begin
      em_gen_way_s6   <= {upd_em_gen_b, upd_em_gen_a};
      em_rh_active_s6 <= upd_em_rehash_active;
      em_rh_way_s6    <= upd_em_rehash_way;
      em_rh_cursor_s6 <= upd_em_rehash_cursor;
    end
  end

  assign em_gen_way = em_gen_way_s6;

  kc_em_hash #(
      .SEED_N(SeedN)
  ) u_hash (
      .clk           (clk),
      .rst_n         (rst_n),
      .hash_key_valid(em_active_s4),
      .hash_key_wide (keybld_em_key_s4.wide),
      .hash_key      (keybld_em_key_s4.key),
      .hash_seed     (em_hash_seed),
      .hash_crc_valid(em_active_s5),
      .hash_crc      (em_hash_crc_s5),
      .hash_valid    (em_active_s6),
      .hash_mixed    (em_hash_mixed_s6),
      .hash_bucket   (em_hash_bucket_s6)
  );

  // rehash choice and candidate buckets
  always_comb begin
    em_cand_c7 = '0;
    for (int w = 0; w < EM_WAYS; w++) begin
      em_rehash_new_c7[w] = em_rh_active_s6 && (em_rh_way_s6 == WayIdxW'(w))
          && (em_hash_bucket_s6[w].row < em_rh_cursor_s6);
      em_bucket_c7[w] = em_rehash_new_c7[w] ? em_hash_bucket_s6[SeedNew] : em_hash_bucket_s6[w];
      em_cand_c7.row[w] = em_bucket_c7[w].row;
      em_gen_c7[w] = em_gen_way[w] ^ em_rehash_new_c7[w];
      // candidates in bank order, so the pick below prefers the lower bank
      if (em_bucket_c7[w].bank_first < em_bucket_c7[w].bank_second) begin
        em_cand_c7.bank[w*CandPerWay]   = em_bucket_c7[w].bank_first;
        em_cand_c7.bank[w*CandPerWay+1] = em_bucket_c7[w].bank_second;
      end else begin
        em_cand_c7.bank[w*CandPerWay]   = em_bucket_c7[w].bank_second;
        em_cand_c7.bank[w*CandPerWay+1] = em_bucket_c7[w].bank_first;
      end
    end
    for (int b = 0; b < EM_BANKS; b++) begin
      em_req_valid_c7[b] = em_active_s6
          && (em_bucket_c7[b/EM_BANKS_PER_WAY].bank_first == WayBankW'(b % EM_BANKS_PER_WAY)
              || em_bucket_c7[b/EM_BANKS_PER_WAY].bank_second == WayBankW'(b % EM_BANKS_PER_WAY));
    end
  end

  // table request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        em_tmem_lkp_valid[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < EM_BANKS; b++) begin
        em_tmem_lkp_valid[b] <= em_req_valid_c7[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (em_active_s6) begin
      for (int b = 0; b < EM_BANKS; b++) begin
        em_tmem_lkp_row[b] <= em_bucket_c7[b/EM_BANKS_PER_WAY].row;
      end
      em_cand_s7 <= em_cand_c7;
      em_gen_s7  <= em_gen_c7;
    end
  end

  // candidate pipe
  always_ff @(posedge clk) begin
    if (em_active_s7) begin
      em_cand_s8 <= em_cand_s7;
      em_gen_s8  <= em_gen_s7;
    end
    if (em_active_s8) begin
      em_cand_s9 <= em_cand_s8;
      em_gen_s9  <= em_gen_s8;
    end
    if (em_active_s9) begin
      em_cand_s10 <= em_cand_s9;
      em_gen_s10  <= em_gen_s9;
    end
    if (em_active_s10) begin
      em_cand_s11 <= em_cand_s10;
    end
  end

  // stash request
  assign em_stash_lkp_valid_s8  = em_active_s8;
  assign em_stash_lkp_wide_s8   = em_key_s8.wide;
  assign em_stash_lkp_parity_s8 = em_key_s8.parity;
  assign em_stash_lkp_key_s8    = em_key_s8.key;

  // slot compares
  always_comb begin
    logic [EM_BANK_IDX_W-1:0] bank;
    logic [      NarrowW-1:0] key_part;
    logic                     upper;
    for (int c = 0; c < EM_CAND; c++) begin
      bank = {WayIdxW'(c / CandPerWay), em_cand_s10.bank[c]};
      for (int s = 0; s < EM_SLOTS; s++) begin
        upper = em_key_s10.wide && (s % 2 == 1);
        key_part = (em_key_s10.wide && s % 2 == 0) ? em_key_s10.key[EM_KEY_WIDE_W-1:NarrowW]
            : em_key_s10.key[NarrowW-1:0];
        em_slot_err_c11[c*EM_SLOTS+s] = em_active_s10 && tmem_em_lkp_err_s10[bank][s];
        em_slot_ok_c11[c*EM_SLOTS+s] = em_active_s10 && !tmem_em_lkp_err_s10[bank][s]
            && (tmem_em_lkp_row_s10[bank][s].key == key_part)
            && (tmem_em_lkp_row_s10[bank][s].wide == em_key_s10.wide)
            && (tmem_em_lkp_row_s10[bank][s].upper == upper)
            && entry_visible(tmem_em_lkp_row_s10[bank][s].state, tmem_em_lkp_row_s10[bank][s].tag,
                             em_key_s10.parity) &&
            (tmem_em_lkp_row_s10[bank][s].gen == em_gen_s10[c/CandPerWay]);
        em_slot_result_c11[c*EM_SLOTS+s] = tmem_em_lkp_row_s10[bank][s].result;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_slot_ok_s11   <= '0;
      em_err_s11       <= 1'b0;
      em_stash_hit_s11 <= 1'b0;
    end else begin
      em_slot_ok_s11   <= em_slot_ok_c11;
      em_err_s11       <= |em_slot_err_c11;
      em_stash_hit_s11 <= stash_em_lkp_hit_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (em_active_s10) begin
      em_slot_result_s11 <= em_slot_result_c11;
      em_wide_s11        <= em_key_s10.wide;
    end
    if (stash_em_lkp_hit_s10) begin
      em_stash_idx_s11    <= stash_em_lkp_idx_s10;
      em_stash_result_s11 <= stash_em_lkp_result_s10;
    end
  end

  // pair combine
  always_comb begin
    int even;
    for (int c = 0; c < EM_CAND; c++) begin
      for (int p = 0; p < EM_SLOTS / 2; p++) begin
        even = c * EM_SLOTS + 2 * p;
        if (em_wide_s11) begin
          em_pick_vec_c12[even]   = em_slot_ok_s11[even] && em_slot_ok_s11[even+1];
          em_pick_vec_c12[even+1] = 1'b0;
        end else begin
          em_pick_vec_c12[even]   = em_slot_ok_s11[even];
          em_pick_vec_c12[even+1] = em_slot_ok_s11[even+1];
        end
      end
    end
  end

  // lowest bank, then lowest slot, as a tree
  always_comb begin
    for (int i = 0; i < PickN; i++) begin
      em_pick_any_c12[PickN+i]    = em_pick_vec_c12[i];
      em_pick_idx_c12[PickN+i]    = PickIdxW'(i);
      em_pick_result_c12[PickN+i] = em_slot_result_s11[i];
    end
    for (int k = PickN - 1; k >= 1; k--) begin
      em_pick_any_c12[k] = em_pick_any_c12[2*k] || em_pick_any_c12[2*k+1];
      if (em_pick_any_c12[2*k]) begin
        em_pick_idx_c12[k]    = em_pick_idx_c12[2*k];
        em_pick_result_c12[k] = em_pick_result_c12[2*k];
      end else begin
        em_pick_idx_c12[k]    = em_pick_idx_c12[2*k+1];
        em_pick_result_c12[k] = em_pick_result_c12[2*k+1];
      end
    end
  end

  assign em_pick_cand_c12 = em_pick_idx_c12[1][PickIdxW-1-:CandIdxW];
  assign em_pick_way_c12  = em_pick_idx_c12[1][PickIdxW-1-:WayIdxW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_bucket_hit_s12 <= 1'b0;
      em_err_s12        <= 1'b0;
      em_stash_hit_s12  <= 1'b0;
    end else begin
      em_bucket_hit_s12 <= em_pick_any_c12[1];
      em_err_s12        <= em_err_s11;
      em_stash_hit_s12  <= em_stash_hit_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (em_active_s11) begin
      em_bucket_result_s12 <= em_pick_result_c12[1];
      em_bucket_bank_s12   <= {em_pick_way_c12, em_cand_s11.bank[em_pick_cand_c12]};
      em_bucket_row_s12    <= em_cand_s11.row[em_pick_way_c12];
      em_bucket_slot_s12   <= em_pick_idx_c12[1][EM_SLOT_IDX_W-1:0];
      em_wide_s12          <= em_wide_s11;
    end
    if (em_stash_hit_s11) begin
      em_stash_idx_s12    <= em_stash_idx_s11;
      em_stash_result_s12 <= em_stash_result_s11;
    end
  end

  // merge, the bucket copy first
  always_comb begin
    em_res_c13     = '0;
    em_res_c13.err = em_err_s12;
    if (em_bucket_hit_s12) begin
      em_res_c13.hit       = 1'b1;
      em_res_c13.result    = em_bucket_result_s12;
      em_res_c13.loc.valid = 1'b1;
      em_res_c13.loc.bank  = em_bucket_bank_s12;
      em_res_c13.loc.row   = em_bucket_row_s12;
      em_res_c13.loc.slot  = em_bucket_slot_s12;
    end else if (em_stash_hit_s12) begin
      em_res_c13.hit           = 1'b1;
      em_res_c13.stash         = 1'b1;
      em_res_c13.result        = em_stash_result_s12;
      em_res_c13.loc.valid     = 1'b1;
      em_res_c13.loc.stash     = 1'b1;
      em_res_c13.loc.stash_idx = em_stash_idx_s12;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_res_s13         <= '0;
      em_hitmem_wide_s13 <= 1'b0;
    end else begin
      em_res_s13         <= em_res_c13;
      em_hitmem_wide_s13 <= em_bucket_hit_s12 && em_wide_s12;
    end
  end

endmodule
