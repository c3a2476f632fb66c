module kc_lpm_l2_fv
  import kc_pkg::*;
  import kc_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lpm_key_t  keybld_lpm_key_s4,
    input kc_lkp_meta_t keybld_lpm_meta_s4,
    input logic         keybld_lpm_init_s4,

    input logic                               l1_lpm_hit_s9,
    input logic           [LPM_KEY_LEN_W-1:0] l1_lpm_len_s9,
    input kc_lpm_l1_ver_t                     l1_lpm_ver_s9,

    input kc_lpm_l2_row_t  [    L2_BANKS-1:0]                tmem_lpm_l2_lkp_row_s12,
    input logic            [    L2_BANKS-1:0][L2_PIVOTS-1:0] tmem_lpm_l2_lkp_err_s12,
    input kc_lpm_l3_row_t  [   L3_HALVES-1:0]                tmem_lpm_l3_lkp_row_s17,
    input logic            [   L3_HALVES-1:0][ L3_SLOTS-1:0] tmem_lpm_l3_lkp_err_s17,
    input kc_lpm_vrf_row_t                                   tmem_lpm_vrf_lkp_row_s17,
    input logic            [VRF_FAMILIES-1:0]                tmem_lpm_vrf_lkp_err_s17
);

  localparam int PivotN = L2_BANKS * L2_PIVOTS;
  localparam int PivotIdxW = $clog2(PivotN);

  kc_lpm_l2_row_t                   l2_row_s12         [ L2_BANKS];
  logic             [L2_PIVOTS-1:0] l2_err_s12         [ L2_BANKS];
  kc_lpm_l3_row_t                   l3_row_s17         [L3_HALVES];
  logic             [ L3_SLOTS-1:0] l3_err_s17         [L3_HALVES];
  logic                             l2_lkp_valid       [ L2_BANKS];
  logic             [ L2_ROW_W-1:0] l2_lkp_row         [ L2_BANKS];
  logic                             l3_lkp_valid       [L3_HALVES];
  logic             [ L3_ROW_W-1:0] l3_lkp_row         [L3_HALVES];
  logic                             vrf_lkp_valid;
  logic             [    VRF_W-1:0] vrf_lkp_row;
  logic                             l1_valid_s5;
  logic                             l1_parity_s5;
  logic                             l1_ipv6_s5;
  kc_lpm_full_key_t                 l1_key_s5;
  kc_lpm_res_t                      lpm_res_s19;

  logic                             fv_first = 1'b1;
  logic                             fv_live;
  logic                             fv_lookup_s13;
  logic             [PivotIdxW-1:0] fv_watch;
  logic                             fv_watch_match_c13;
  kc_lpm_pivot_t    [   PivotN-1:0] fv_pivot_c13;
  logic             [   PivotN-1:0] fv_match_s13;
  kc_lpm_pivot_t    [   PivotN-1:0] fv_pivot_s13;
  logic                             fv_longer;
  logic                             fv_first_found;
  kc_lpm_pivot_t                    fv_first_pivot;

  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2
    assign l2_row_s12[b] = tmem_lpm_l2_lkp_row_s12[b];
    assign l2_err_s12[b] = tmem_lpm_l2_lkp_err_s12[b];
  end

  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3
    assign l3_row_s17[h] = tmem_lpm_l3_lkp_row_s17[h];
    assign l3_err_s17[h] = tmem_lpm_l3_lkp_err_s17[h];
  end

  kc_lpm_lkp u_lkp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .keybld_lpm_key_s4       (keybld_lpm_key_s4),
      .keybld_lpm_meta_s4      (keybld_lpm_meta_s4),
      .keybld_lpm_init_s4      (keybld_lpm_init_s4),
      .lpm_l1_lkp_valid_s5     (l1_valid_s5),
      .lpm_l1_lkp_parity_s5    (l1_parity_s5),
      .lpm_l1_lkp_ipv6_s5      (l1_ipv6_s5),
      .lpm_l1_lkp_key_s5       (l1_key_s5),
      .l1_lpm_hit_s9           (l1_lpm_hit_s9),
      .l1_lpm_len_s9           (l1_lpm_len_s9),
      .l1_lpm_ver_s9           (l1_lpm_ver_s9),
      .lpm_tmem_l2_lkp_valid   (l2_lkp_valid),
      .lpm_tmem_l2_lkp_row     (l2_lkp_row),
      .tmem_lpm_l2_lkp_row_s12 (l2_row_s12),
      .tmem_lpm_l2_lkp_err_s12 (l2_err_s12),
      .lpm_tmem_l3_lkp_valid   (l3_lkp_valid),
      .lpm_tmem_l3_lkp_row     (l3_lkp_row),
      .tmem_lpm_l3_lkp_row_s17 (l3_row_s17),
      .tmem_lpm_l3_lkp_err_s17 (l3_err_s17),
      .lpm_tmem_vrf_lkp_valid  (vrf_lkp_valid),
      .lpm_tmem_vrf_lkp_row    (vrf_lkp_row),
      .tmem_lpm_vrf_lkp_row_s17(tmem_lpm_vrf_lkp_row_s17),
      .tmem_lpm_vrf_lkp_err_s17(tmem_lpm_vrf_lkp_err_s17),
      .lpm_res_s19             (lpm_res_s19)
  );

  // a prefix of len bits covers the key when the top len bits agree
  function automatic logic fv_covers(input kc_lpm_full_key_t prefix,
                                     input logic [LPM_KEY_LEN_W-1:0] len,
                                     input kc_lpm_full_key_t key);
    kc_lpm_full_key_t top;
    top = '1;
    if (int'(len) < LPM_KEY_W) begin
      top = top << (LPM_KEY_W - int'(len));
    end
    return (prefix & top) == (key & top);
  endfunction

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !fv_first);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_live <= 1'b0;
    end else begin
      fv_live <= 1'b1;
    end
  end

  // watched pivot, picked by the solver once for each run
  always_ff @(posedge clk) begin
    fv_watch <= fv_watch;
  end

  // pivots of the compare cycle, one cycle on. the compare is checked for the watched pivot, and the select
  // takes the compare results of every pivot
  always_comb begin
    kc_lpm_pivot_t pivot;
    pivot = tmem_lpm_l2_lkp_row_s12[fv_watch/L2_PIVOTS][fv_watch%L2_PIVOTS];
    fv_watch_match_c13 = u_lkp.lpm_l2_read_s12[fv_watch/L2_PIVOTS]
        && !tmem_lpm_l2_lkp_err_s12[fv_watch/L2_PIVOTS][fv_watch%L2_PIVOTS] && pivot.valid
        && fv_covers(pivot.key, pivot.len, u_lkp.lpm_line_s12.key);
    for (int p = 0; p < PivotN; p++) begin
      fv_pivot_c13[p] = tmem_lpm_l2_lkp_row_s12[p/L2_PIVOTS][p%L2_PIVOTS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_lookup_s13 <= 1'b0;
    end else begin
      fv_lookup_s13 <= u_lkp.lpm_active_s12;
    end
  end

  always_ff @(posedge clk) begin
    fv_match_s13 <= u_lkp.lpm_pivot_match_c13;
    fv_pivot_s13 <= fv_pivot_c13;
  end

  // a linear scan returns the first of the longest matching pivots, bank 0 first. it is stated here through
  // the length the select returns: no match is longer, and the first match of that length is the pivot picked
  always_comb begin
    fv_first_found = 1'b0;
    fv_first_pivot = '0;
    fv_longer      = 1'b0;
    for (int p = 0; p < PivotN; p++) begin
      if (fv_match_s13[p] && fv_pivot_s13[p].len > u_lkp.lpm_pivot_len_c14) begin
        fv_longer = 1'b1;
      end
      if (!fv_first_found && fv_match_s13[p] && fv_pivot_s13[p].len == u_lkp.lpm_pivot_len_c14) begin
        fv_first_found = 1'b1;
        fv_first_pivot = fv_pivot_s13[p];
      end
    end
  end

  a_l2_match :
  assert property (@(posedge clk)
    !fv_live || !u_lkp.lpm_active_s12 || u_lkp.lpm_pivot_match_c13[fv_watch] == fv_watch_match_c13);

  a_l2_hit :
  assert property (@(posedge clk)
    !fv_live || !fv_lookup_s13 || u_lkp.lpm_pivot_hit_c14 == (fv_match_s13 != '0));

  a_l2_longest :
  assert property (@(posedge clk)
    !fv_live || !fv_lookup_s13 || !u_lkp.lpm_pivot_hit_c14 || (!fv_longer && fv_first_found));

  a_l2_pivot :
  assert property (@(posedge clk)
    !fv_live || !fv_lookup_s13 || !u_lkp.lpm_pivot_hit_c14
      || (u_lkp.lpm_pivot_cand_c14.bkt_valid == fv_first_pivot.bkt_valid
          && u_lkp.lpm_pivot_cand_c14.bkt == fv_first_pivot.bkt
          && u_lkp.lpm_pivot_cand_c14.def.valid
             == (fv_first_pivot.def_valid && fv_first_pivot.len >= LPM_DEF_LEN_MIN)
          && u_lkp.lpm_pivot_cand_c14.def.nexthop == fv_first_pivot.def_nexthop));

  c_pivot_default :
  cover property (@(posedge clk)
    fv_live && fv_lookup_s13 && u_lkp.lpm_pivot_hit_c14 && u_lkp.lpm_pivot_cand_c14.def.valid);

endmodule
