module kc_lpm_lkp
  import kc_pkg::*;
  import kc_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lpm_key_t keybld_lpm_key_s4,
    // only the valid bit and the epoch parity are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input kc_lkp_meta_t keybld_lpm_meta_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic keybld_lpm_init_s4,

    output logic             lpm_l1_lkp_valid_s5,
    output logic             lpm_l1_lkp_parity_s5,
    output logic             lpm_l1_lkp_ipv6_s5,
    output kc_lpm_full_key_t lpm_l1_lkp_key_s5,

    input logic                               l1_lpm_hit_s9,
    input logic           [LPM_KEY_LEN_W-1:0] l1_lpm_len_s9,
    input kc_lpm_l1_ver_t                     l1_lpm_ver_s9,

    output logic                               lpm_tmem_l2_lkp_valid   [ L2_BANKS],
    output logic            [    L2_ROW_W-1:0] lpm_tmem_l2_lkp_row     [ L2_BANKS],
    input  kc_lpm_l2_row_t                     tmem_lpm_l2_lkp_row_s12 [ L2_BANKS],
    input  logic            [   L2_PIVOTS-1:0] tmem_lpm_l2_lkp_err_s12 [ L2_BANKS],
    output logic                               lpm_tmem_l3_lkp_valid   [L3_HALVES],
    output logic            [    L3_ROW_W-1:0] lpm_tmem_l3_lkp_row     [L3_HALVES],
    input  kc_lpm_l3_row_t                     tmem_lpm_l3_lkp_row_s17 [L3_HALVES],
    input  logic            [    L3_SLOTS-1:0] tmem_lpm_l3_lkp_err_s17 [L3_HALVES],
    output logic                               lpm_tmem_vrf_lkp_valid,
    output logic            [       VRF_W-1:0] lpm_tmem_vrf_lkp_row,
    input  kc_lpm_vrf_row_t                    tmem_lpm_vrf_lkp_row_s17,
    input  logic            [VRF_FAMILIES-1:0] tmem_lpm_vrf_lkp_err_s17,

    output kc_lpm_res_t lpm_res_s19
);

  localparam int LenW = LPM_KEY_LEN_W;
  localparam int PivotN = L2_BANKS * L2_PIVOTS;
  localparam int PivotGroup13 = 4;
  localparam int PivotCand13 = PivotN / PivotGroup13;
  localparam int RouteGroup18 = 4;
  localparam int RouteCand18 = L3_SLOTS / RouteGroup18;
  localparam int L3AddrLowW = LPM_ADDR_W - L3_PART_W;

  typedef struct packed {
    logic             ipv6;
    logic             parity;
    kc_lpm_full_key_t key;
  } lpm_line_t;

  typedef struct packed {
    logic                 valid;
    logic [NEXTHOP_W-1:0] nexthop;
  } lpm_def_t;

  typedef struct packed {
    logic                bkt_valid;
    logic [L3_BKT_W-1:0] bkt;
    lpm_def_t            def;
  } lpm_pivot_cand_t;

  localparam int PivotCandW = $bits(lpm_pivot_cand_t);

  // lookup line, stages 5 to 17
  logic                                             lpm_active_s5;
  logic                                             lpm_active_s6;
  logic                                             lpm_active_s7;
  logic                                             lpm_active_s8;
  logic                                             lpm_active_s9;
  logic                                             lpm_active_s10;
  logic                                             lpm_active_s11;
  logic                                             lpm_active_s12;
  logic                                             lpm_active_s13;
  logic                                             lpm_active_s14;
  logic                                             lpm_active_s15;
  logic                                             lpm_active_s16;
  logic                                             lpm_active_s17;
  logic                                             lpm_active_s18;
  logic                                             lpm_active_c5;
  lpm_line_t                                        lpm_line_s5;
  lpm_line_t                                        lpm_line_s6;
  lpm_line_t                                        lpm_line_s7;
  lpm_line_t                                        lpm_line_s8;
  lpm_line_t                                        lpm_line_s9;
  lpm_line_t                                        lpm_line_s10;
  lpm_line_t                                        lpm_line_s11;
  lpm_line_t                                        lpm_line_s12;
  lpm_line_t                                        lpm_line_s13;
  lpm_line_t                                        lpm_line_s14;
  lpm_line_t                                        lpm_line_s15;
  lpm_line_t                                        lpm_line_s16;
  lpm_line_t                                        lpm_line_s17;

  // l1 default and l2 read
  lpm_def_t                                         lpm_l1_def_c10;
  lpm_def_t                                         lpm_l1_def_s10;
  lpm_def_t                                         lpm_l1_def_s11;
  lpm_def_t                                         lpm_l1_def_s12;
  lpm_def_t                                         lpm_l1_def_s13;
  lpm_def_t                                         lpm_l1_def_s14;
  lpm_def_t                                         lpm_l1_def_s15;
  lpm_def_t                                         lpm_l1_def_s16;
  lpm_def_t                                         lpm_l1_def_s17;
  lpm_def_t                                         lpm_l1_def_s18;
  logic            [   L2_BANKS-1:0]                lpm_l2_read_s10;
  logic            [   L2_BANKS-1:0]                lpm_l2_read_s11;
  logic            [   L2_BANKS-1:0]                lpm_l2_read_s12;

  // pivot compare and select
  logic            [     PivotN-1:0]                lpm_pivot_match_c13;
  logic            [     PivotN-1:0][     LenW-1:0] lpm_pivot_len_c13;
  lpm_pivot_cand_t [     PivotN-1:0]                lpm_pivot_cand_c13;
  logic                                             lpm_l2_err_c13;
  logic            [PivotCand13-1:0]                lpm_pick_valid_c13;
  logic            [PivotCand13-1:0][     LenW-1:0] lpm_pick_len_c13;
  lpm_pivot_cand_t [PivotCand13-1:0]                lpm_pick_cand_c13;
  logic            [PivotCand13-1:0]                lpm_pivot_valid_s13;
  logic            [PivotCand13-1:0][     LenW-1:0] lpm_pivot_len_s13;
  lpm_pivot_cand_t [PivotCand13-1:0]                lpm_pivot_cand_s13;
  logic                                             lpm_err_s13;

  logic                                             lpm_pivot_hit_c14;
  // the pivot length only orders the candidates
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [       LenW-1:0]                lpm_pivot_len_c14;
  /* verilator lint_on UNUSEDSIGNAL */
  lpm_pivot_cand_t                                  lpm_pivot_cand_c14;
  logic            [  L3_HALVES-1:0]                lpm_l3_read_c14;
  logic            [  L3_HALVES-1:0]                lpm_l3_read_s14;
  logic            [  L3_HALVES-1:0]                lpm_l3_read_s15;
  logic            [  L3_HALVES-1:0]                lpm_l3_read_s16;
  logic            [  L3_HALVES-1:0]                lpm_l3_read_s17;
  logic                                             lpm_l3_half_s14;
  logic                                             lpm_l3_half_s15;
  logic                                             lpm_l3_half_s16;
  logic                                             lpm_l3_half_s17;
  lpm_def_t                                         lpm_l2_def_s14;
  lpm_def_t                                         lpm_l2_def_s15;
  lpm_def_t                                         lpm_l2_def_s16;
  lpm_def_t                                         lpm_l2_def_s17;
  lpm_def_t                                         lpm_l2_def_s18;
  logic                                             lpm_err_s14;
  logic                                             lpm_err_s15;
  logic                                             lpm_err_s16;
  logic                                             lpm_err_s17;

  // route compare and select
  logic            [   L3_SLOTS-1:0]                lpm_route_match_c18;
  logic            [   L3_SLOTS-1:0][     LenW-1:0] lpm_route_len_c18;
  logic            [   L3_SLOTS-1:0][NEXTHOP_W-1:0] lpm_route_nexthop_c18;
  logic                                             lpm_l3_err_c18;
  logic                                             lpm_vrf_err_c18;
  lpm_def_t                                         lpm_vrf_def_c18;
  logic            [RouteCand18-1:0]                lpm_pick_valid_c18;
  logic            [RouteCand18-1:0][     LenW-1:0] lpm_pick_len_c18;
  logic            [RouteCand18-1:0][NEXTHOP_W-1:0] lpm_pick_nexthop_c18;
  logic            [RouteCand18-1:0]                lpm_route_valid_s18;
  logic            [RouteCand18-1:0][     LenW-1:0] lpm_route_len_s18;
  logic            [RouteCand18-1:0][NEXTHOP_W-1:0] lpm_route_nexthop_s18;
  lpm_def_t                                         lpm_vrf_def_s18;
  logic                                             lpm_err_s18;

  logic                                             lpm_route_hit_c19;
  // the route length only orders the candidates
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [       LenW-1:0]                lpm_route_len_c19;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [  NEXTHOP_W-1:0]                lpm_route_nexthop_c19;
  kc_lpm_res_t                                      lpm_res_c19;

  // a lookup disabled by its profile or entered during the init sweep reads no table
  assign lpm_active_c5 = keybld_lpm_key_s4.valid && keybld_lpm_meta_s4.valid && keybld_lpm_init_s4;

  // lookup line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_active_s5  <= 1'b0;
      lpm_active_s6  <= 1'b0;
      lpm_active_s7  <= 1'b0;
      lpm_active_s8  <= 1'b0;
      lpm_active_s9  <= 1'b0;
      lpm_active_s10 <= 1'b0;
      lpm_active_s11 <= 1'b0;
      lpm_active_s12 <= 1'b0;
      lpm_active_s13 <= 1'b0;
      lpm_active_s14 <= 1'b0;
      lpm_active_s15 <= 1'b0;
      lpm_active_s16 <= 1'b0;
      lpm_active_s17 <= 1'b0;
      lpm_active_s18 <= 1'b0;
    end else begin
      lpm_active_s5  <= lpm_active_c5;
      lpm_active_s6  <= lpm_active_s5;
      lpm_active_s7  <= lpm_active_s6;
      lpm_active_s8  <= lpm_active_s7;
      lpm_active_s9  <= lpm_active_s8;
      lpm_active_s10 <= lpm_active_s9;
      lpm_active_s11 <= lpm_active_s10;
      lpm_active_s12 <= lpm_active_s11;
      lpm_active_s13 <= lpm_active_s12;
      lpm_active_s14 <= lpm_active_s13;
      lpm_active_s15 <= lpm_active_s14;
      lpm_active_s16 <= lpm_active_s15;
      lpm_active_s17 <= lpm_active_s16;
      lpm_active_s18 <= lpm_active_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_active_c5) begin
      lpm_line_s5.ipv6   <= keybld_lpm_key_s4.ipv6;
      lpm_line_s5.parity <= keybld_lpm_meta_s4.epoch[0];
      lpm_line_s5.key    <= {keybld_lpm_key_s4.vrf, keybld_lpm_key_s4.addr};
    end
    if (lpm_active_s5) begin
      lpm_line_s6 <= lpm_line_s5;
    end
    if (lpm_active_s6) begin
      lpm_line_s7 <= lpm_line_s6;
    end
    if (lpm_active_s7) begin
      lpm_line_s8 <= lpm_line_s7;
    end
    if (lpm_active_s8) begin
      lpm_line_s9 <= lpm_line_s8;
    end
    if (lpm_active_s9) begin
      lpm_line_s10 <= lpm_line_s9;
    end
    if (lpm_active_s10) begin
      lpm_line_s11 <= lpm_line_s10;
    end
    if (lpm_active_s11) begin
      lpm_line_s12 <= lpm_line_s11;
    end
    if (lpm_active_s12) begin
      lpm_line_s13 <= lpm_line_s12;
    end
    if (lpm_active_s13) begin
      lpm_line_s14 <= lpm_line_s13;
    end
    if (lpm_active_s14) begin
      lpm_line_s15 <= lpm_line_s14;
    end
    if (lpm_active_s15) begin
      lpm_line_s16 <= lpm_line_s15;
    end
    if (lpm_active_s16) begin
      lpm_line_s17 <= lpm_line_s16;
    end
  end

  // l1 request, stage 5
  assign lpm_l1_lkp_valid_s5  = lpm_active_s5;
  assign lpm_l1_lkp_parity_s5 = lpm_line_s5.parity;
  assign lpm_l1_lkp_ipv6_s5   = lpm_line_s5.ipv6;
  assign lpm_l1_lkp_key_s5    = lpm_line_s5.key;

  // l2 read, stage 9
  // the l1 result register is the request register, so the rows come back in stage 12
  for (genvar b = 0; b < L2_BANKS; b++) begin : g_l2_req
    assign lpm_tmem_l2_lkp_valid[b] = l1_lpm_ver_s9.row_valid[b];
    assign lpm_tmem_l2_lkp_row[b]   = l1_lpm_ver_s9.row[b];
  end

  // an entry shorter than the vrf field has no default
  assign lpm_l1_def_c10.valid = l1_lpm_hit_s9 && l1_lpm_ver_s9.def_valid
      && (l1_lpm_len_s9 >= LPM_DEF_LEN_MIN);
  assign lpm_l1_def_c10.nexthop = l1_lpm_ver_s9.def_nexthop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_l2_read_s10 <= '0;
      lpm_l2_read_s11 <= '0;
      lpm_l2_read_s12 <= '0;
    end else begin
      lpm_l2_read_s10 <= l1_lpm_ver_s9.row_valid;
      lpm_l2_read_s11 <= lpm_l2_read_s10;
      lpm_l2_read_s12 <= lpm_l2_read_s11;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_active_s9) begin
      lpm_l1_def_s10 <= lpm_l1_def_c10;
    end
    if (lpm_active_s10) begin
      lpm_l1_def_s11 <= lpm_l1_def_s10;
    end
    if (lpm_active_s11) begin
      lpm_l1_def_s12 <= lpm_l1_def_s11;
    end
    if (lpm_active_s12) begin
      lpm_l1_def_s13 <= lpm_l1_def_s12;
    end
    if (lpm_active_s13) begin
      lpm_l1_def_s14 <= lpm_l1_def_s13;
    end
    if (lpm_active_s14) begin
      lpm_l1_def_s15 <= lpm_l1_def_s14;
    end
    if (lpm_active_s15) begin
      lpm_l1_def_s16 <= lpm_l1_def_s15;
    end
    if (lpm_active_s16) begin
      lpm_l1_def_s17 <= lpm_l1_def_s16;
    end
    if (lpm_active_s17) begin
      lpm_l1_def_s18 <= lpm_l1_def_s17;
    end
  end

  // pivot compare, stage 13
  // an uncorrectable pivot is treated as empty
  always_comb begin
    kc_lpm_pivot_t pivot;
    lpm_l2_err_c13 = 1'b0;
    for (int b = 0; b < L2_BANKS; b++) begin
      for (int p = 0; p < L2_PIVOTS; p++) begin
        pivot = tmem_lpm_l2_lkp_row_s12[b][p];
        lpm_l2_err_c13 = lpm_l2_err_c13 || (lpm_l2_read_s12[b] && tmem_lpm_l2_lkp_err_s12[b][p]);
        lpm_pivot_match_c13[b*L2_PIVOTS+p] = lpm_l2_read_s12[b] && !tmem_lpm_l2_lkp_err_s12[b][p]
            && pivot.valid && lpm_key_covers(pivot.key, pivot.len, lpm_line_s12.key);
        lpm_pivot_len_c13[b*L2_PIVOTS+p] = pivot.len;
        lpm_pivot_cand_c13[b*L2_PIVOTS+p].bkt_valid = pivot.bkt_valid;
        lpm_pivot_cand_c13[b*L2_PIVOTS+p].bkt = pivot.bkt;
        lpm_pivot_cand_c13[b*L2_PIVOTS+p].def.valid = pivot.def_valid
            && (pivot.len >= LPM_DEF_LEN_MIN);
        lpm_pivot_cand_c13[b*L2_PIVOTS+p].def.nexthop = pivot.def_nexthop;
      end
    end
  end

  kc_lpm_pick #(
      .IN_N  (PivotN),
      .GROUP (PivotGroup13),
      .LEN_W (LenW),
      .DATA_W(PivotCandW)
  ) u_pivot_pick_c13 (
      .pick_in_valid (lpm_pivot_match_c13),
      .pick_in_len   (lpm_pivot_len_c13),
      .pick_in_data  (lpm_pivot_cand_c13),
      .pick_out_valid(lpm_pick_valid_c13),
      .pick_out_len  (lpm_pick_len_c13),
      .pick_out_data (lpm_pick_cand_c13)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_pivot_valid_s13 <= '0;
      lpm_err_s13         <= 1'b0;
    end else begin
      lpm_pivot_valid_s13 <= lpm_pick_valid_c13;
      lpm_err_s13         <= lpm_l2_err_c13;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_active_s12) begin
      lpm_pivot_len_s13  <= lpm_pick_len_c13;
      lpm_pivot_cand_s13 <= lpm_pick_cand_c13;
    end
  end

  // pivot select and l3 request, stage 14
  kc_lpm_pick #(
      .IN_N  (PivotCand13),
      .GROUP (PivotCand13),
      .LEN_W (LenW),
      .DATA_W(PivotCandW)
  ) u_pivot_pick_c14 (
      .pick_in_valid (lpm_pivot_valid_s13),
      .pick_in_len   (lpm_pivot_len_s13),
      .pick_in_data  (lpm_pivot_cand_s13),
      .pick_out_valid(lpm_pivot_hit_c14),
      .pick_out_len  (lpm_pivot_len_c14),
      .pick_out_data (lpm_pivot_cand_c14)
  );

  // an ipv4 bucket is one half of its row, an ipv6 bucket the row in both halves
  always_comb begin
    for (int h = 0; h < L3_HALVES; h++) begin
      lpm_l3_read_c14[h] = lpm_pivot_hit_c14 && lpm_pivot_cand_c14.bkt_valid
          && (lpm_line_s13.ipv6 || (lpm_pivot_cand_c14.bkt[0] == 1'(h)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_l3_read_s14        <= '0;
      lpm_l3_read_s15        <= '0;
      lpm_l3_read_s16        <= '0;
      lpm_l3_read_s17        <= '0;
      lpm_tmem_vrf_lkp_valid <= 1'b0;
      lpm_err_s14            <= 1'b0;
      lpm_err_s15            <= 1'b0;
      lpm_err_s16            <= 1'b0;
      lpm_err_s17            <= 1'b0;
    end else begin
      lpm_l3_read_s14        <= lpm_l3_read_c14;
      lpm_l3_read_s15        <= lpm_l3_read_s14;
      lpm_l3_read_s16        <= lpm_l3_read_s15;
      lpm_l3_read_s17        <= lpm_l3_read_s16;
      lpm_tmem_vrf_lkp_valid <= lpm_active_s13;
      lpm_err_s14            <= lpm_err_s13;
      lpm_err_s15            <= lpm_err_s14;
      lpm_err_s16            <= lpm_err_s15;
      lpm_err_s17            <= lpm_err_s16;
    end
  end

  for (genvar h = 0; h < L3_HALVES; h++) begin : g_l3_req
    assign lpm_tmem_l3_lkp_valid[h] = lpm_l3_read_s14[h];
  end

  always_ff @(posedge clk) begin
    if (lpm_active_s13) begin
      for (int h = 0; h < L3_HALVES; h++) begin
        lpm_tmem_l3_lkp_row[h] <= lpm_pivot_cand_c14.bkt[L3_BKT_W-1:1];
      end
      lpm_tmem_vrf_lkp_row <= lpm_line_s13.key[LPM_KEY_W-1-:VRF_W];
      lpm_l3_half_s14 <= lpm_pivot_cand_c14.bkt[0];
      lpm_l2_def_s14.valid <= lpm_pivot_hit_c14 && lpm_pivot_cand_c14.def.valid;
      lpm_l2_def_s14.nexthop <= lpm_pivot_cand_c14.def.nexthop;
    end
    if (lpm_active_s14) begin
      lpm_l3_half_s15 <= lpm_l3_half_s14;
      lpm_l2_def_s15  <= lpm_l2_def_s14;
    end
    if (lpm_active_s15) begin
      lpm_l3_half_s16 <= lpm_l3_half_s15;
      lpm_l2_def_s16  <= lpm_l2_def_s15;
    end
    if (lpm_active_s16) begin
      lpm_l3_half_s17 <= lpm_l3_half_s16;
      lpm_l2_def_s17  <= lpm_l2_def_s16;
    end
    if (lpm_active_s17) begin
      lpm_l2_def_s18 <= lpm_l2_def_s17;
    end
  end

  // route compare, stage 18
  // an ipv6 route takes state, length and next hop from half 0 and the low address word from half 1, and an
  // uncorrectable word in either half empties the slot
  always_comb begin
    kc_lpm_route_t                  route;
    logic          [L3AddrLowW-1:0] addr_low;
    logic                           slot_err;
    logic                           half;
    half = lpm_line_s17.ipv6 ? 1'b0 : lpm_l3_half_s17;
    lpm_l3_err_c18 = 1'b0;
    for (int h = 0; h < L3_HALVES; h++) begin
      lpm_l3_err_c18 = lpm_l3_err_c18 || (lpm_l3_read_s17[h] && (tmem_lpm_l3_lkp_err_s17[h] != '0));
    end
    for (int s = 0; s < L3_SLOTS; s++) begin
      route = tmem_lpm_l3_lkp_row_s17[half][s];
      addr_low = lpm_line_s17.ipv6 ? tmem_lpm_l3_lkp_row_s17[1][s].addr : '0;
      slot_err = tmem_lpm_l3_lkp_err_s17[half][s]
          || (lpm_line_s17.ipv6 && tmem_lpm_l3_lkp_err_s17[1][s]);
      lpm_route_match_c18[s] = lpm_l3_read_s17[half] && !slot_err &&
          entry_visible(route.state, route.tag, lpm_line_s17.parity) &&
          lpm_addr_covers({route.addr, addr_low}, route.len, lpm_line_s17.key[LPM_ADDR_W-1:0]);
      lpm_route_len_c18[s] = route.len;
      lpm_route_nexthop_c18[s] = route.nexthop;
    end
  end

  // vrf default of the family, both words of the row count for the error flag
  always_comb begin
    logic [NEXTHOP_W:0] picked;
    picked = vrf_default(tmem_lpm_vrf_lkp_row_s17[lpm_line_s17.ipv6], lpm_line_s17.parity);
    lpm_vrf_err_c18 = tmem_lpm_vrf_lkp_err_s17 != '0;
    lpm_vrf_def_c18.valid = !tmem_lpm_vrf_lkp_err_s17[lpm_line_s17.ipv6] && picked[NEXTHOP_W];
    lpm_vrf_def_c18.nexthop = picked[NEXTHOP_W-1:0];
  end

  kc_lpm_pick #(
      .IN_N  (L3_SLOTS),
      .GROUP (RouteGroup18),
      .LEN_W (LenW),
      .DATA_W(NEXTHOP_W)
  ) u_route_pick_c18 (
      .pick_in_valid (lpm_route_match_c18),
      .pick_in_len   (lpm_route_len_c18),
      .pick_in_data  (lpm_route_nexthop_c18),
      .pick_out_valid(lpm_pick_valid_c18),
      .pick_out_len  (lpm_pick_len_c18),
      .pick_out_data (lpm_pick_nexthop_c18)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_route_valid_s18 <= '0;
      lpm_err_s18         <= 1'b0;
    end else begin
      lpm_route_valid_s18 <= lpm_pick_valid_c18;
      lpm_err_s18         <= lpm_active_s17 && (lpm_err_s17 || lpm_l3_err_c18 || lpm_vrf_err_c18);
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_active_s17) begin
      lpm_route_len_s18     <= lpm_pick_len_c18;
      lpm_route_nexthop_s18 <= lpm_pick_nexthop_c18;
      lpm_vrf_def_s18       <= lpm_vrf_def_c18;
    end
  end

  // route select and fallback, stage 19
  kc_lpm_pick #(
      .IN_N  (RouteCand18),
      .GROUP (RouteCand18),
      .LEN_W (LenW),
      .DATA_W(NEXTHOP_W)
  ) u_route_pick_c19 (
      .pick_in_valid (lpm_route_valid_s18),
      .pick_in_len   (lpm_route_len_s18),
      .pick_in_data  (lpm_route_nexthop_s18),
      .pick_out_valid(lpm_route_hit_c19),
      .pick_out_len  (lpm_route_len_c19),
      .pick_out_data (lpm_route_nexthop_c19)
  );

  always_comb begin
    lpm_res_c19 = '0;
    if (lpm_active_s18) begin
      lpm_res_c19.err = lpm_err_s18;
      lpm_res_c19.hit = 1'b1;
      if (lpm_route_hit_c19) begin
        lpm_res_c19.source  = LPM_SRC_L3;
        lpm_res_c19.nexthop = lpm_route_nexthop_c19;
      end else if (lpm_l2_def_s18.valid) begin
        lpm_res_c19.source  = LPM_SRC_L2_DEFAULT;
        lpm_res_c19.nexthop = lpm_l2_def_s18.nexthop;
      end else if (lpm_l1_def_s18.valid) begin
        lpm_res_c19.source  = LPM_SRC_L1_DEFAULT;
        lpm_res_c19.nexthop = lpm_l1_def_s18.nexthop;
      end else if (lpm_vrf_def_s18.valid) begin
        lpm_res_c19.source  = LPM_SRC_VRF_DEFAULT;
        lpm_res_c19.nexthop = lpm_vrf_def_s18.nexthop;
      end else begin
        lpm_res_c19.hit = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpm_res_s19 <= '0;
    end else if (lpm_active_s18 || (lpm_res_s19 != '0)) begin
      lpm_res_s19 <= lpm_res_c19;
    end
  end

endmodule
