module kc_lpm_l1
  import kc_pkg::*;
  import kc_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            upd_l1_we,
    input logic             [L1_IDX_W-1:0] upd_l1_idx,
    input kc_lpm_l1_entry_t                upd_l1_entry,
    input logic                            ctrl_all_txn_settle,
    input logic                            ctrl_all_txn_abort,

    output kc_lpm_l1_entry_t l1_upd_entries[L1_N],

    input logic             lpm_l1_lkp_valid_s5,
    input logic             lpm_l1_lkp_parity_s5,
    input logic             lpm_l1_lkp_ipv6_s5,
    input kc_lpm_full_key_t lpm_l1_lkp_key_s5,

    output logic                               l1_lpm_hit_s9,
    output logic           [     L1_IDX_W-1:0] l1_lpm_idx_s9,
    output logic           [LPM_KEY_LEN_W-1:0] l1_lpm_len_s9,
    output kc_lpm_l1_ver_t                     l1_lpm_ver_s9
);

  localparam int VerW = $bits(kc_lpm_l1_ver_t);
  localparam int CandW = L1_IDX_W + VerW;
  localparam int LenW = LPM_KEY_LEN_W;
  localparam int Group6 = 4;
  localparam int Group7 = 8;
  localparam int Group8 = 8;
  localparam int Cand6 = L1_N / Group6;
  localparam int Cand7 = Cand6 / Group7;
  localparam int Cand8 = Cand7 / Group8;

  typedef struct packed {
    logic [L1_IDX_W-1:0] idx;
    kc_lpm_l1_ver_t      ver;
  } l1_cand_t;

  kc_state_e                              l1_state_q       [L1_N];
  logic                                   l1_tag_q         [L1_N];
  logic                                   l1_next_valid_q  [L1_N];
  logic                                   l1_next_tag_q    [L1_N];
  logic                                   l1_ipv6_q        [L1_N];
  logic             [ LenW-1:0]           l1_len_q         [L1_N];
  kc_lpm_full_key_t                       l1_key_q         [L1_N];
  kc_lpm_l1_ver_t                         l1_cur_q         [L1_N];
  kc_lpm_l1_ver_t                         l1_nxt_q         [L1_N];

  logic             [ L1_N-1:0]           l1_match_c6;
  logic             [ L1_N-1:0][LenW-1:0] l1_len_c6;
  l1_cand_t         [ L1_N-1:0]           l1_cand_c6;
  logic             [Cand6-1:0]           l1_pick_valid_c6;
  logic             [Cand6-1:0][LenW-1:0] l1_pick_len_c6;
  l1_cand_t         [Cand6-1:0]           l1_pick_cand_c6;
  logic             [Cand6-1:0]           l1_valid_s6;
  logic             [Cand6-1:0][LenW-1:0] l1_len_s6;
  l1_cand_t         [Cand6-1:0]           l1_cand_s6;
  logic                                   l1_lookup_s6;

  logic             [Cand7-1:0]           l1_pick_valid_c7;
  logic             [Cand7-1:0][LenW-1:0] l1_pick_len_c7;
  l1_cand_t         [Cand7-1:0]           l1_pick_cand_c7;
  logic             [Cand7-1:0]           l1_valid_s7;
  logic             [Cand7-1:0][LenW-1:0] l1_len_s7;
  l1_cand_t         [Cand7-1:0]           l1_cand_s7;
  logic                                   l1_lookup_s7;

  logic             [Cand8-1:0]           l1_pick_valid_c8;
  logic             [Cand8-1:0][LenW-1:0] l1_pick_len_c8;
  l1_cand_t         [Cand8-1:0]           l1_pick_cand_c8;
  logic             [Cand8-1:0]           l1_valid_s8;
  logic             [Cand8-1:0][LenW-1:0] l1_len_s8;
  l1_cand_t         [Cand8-1:0]           l1_cand_s8;
  logic                                   l1_lookup_s8;

  logic                                   l1_pick_valid_c9;
  logic             [ LenW-1:0]           l1_pick_len_c9;
  l1_cand_t                               l1_pick_cand_c9;

  function automatic kc_state_e settle_state(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_VALID;
      ST_PEND_DEL: return ST_EMPTY;
      default:     return state;
    endcase
  endfunction

  function automatic kc_state_e abort_state(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_EMPTY;
      ST_PEND_DEL: return ST_VALID;
      default:     return state;
    endcase
  endfunction

  // entry state
  // a write of the update engine wins over settle and abort, which the controller never overlaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < L1_N; i++) begin
        l1_state_q[i]      <= ST_EMPTY;
        l1_tag_q[i]        <= 1'b0;
        l1_next_valid_q[i] <= 1'b0;
        l1_next_tag_q[i]   <= 1'b0;
      end
    end else begin
      for (int i = 0; i < L1_N; i++) begin
        if (upd_l1_we && (upd_l1_idx == L1_IDX_W'(i))) begin
          l1_state_q[i]      <= upd_l1_entry.state;
          l1_tag_q[i]        <= upd_l1_entry.tag;
          l1_next_valid_q[i] <= upd_l1_entry.next_valid;
          l1_next_tag_q[i]   <= upd_l1_entry.next_tag;
        end else if (ctrl_all_txn_settle) begin
          l1_state_q[i]      <= settle_state(l1_state_q[i]);
          l1_next_valid_q[i] <= 1'b0;
        end else if (ctrl_all_txn_abort) begin
          l1_state_q[i]      <= abort_state(l1_state_q[i]);
          l1_next_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // entry payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < L1_N; i++) begin
      if (upd_l1_we && (upd_l1_idx == L1_IDX_W'(i))) begin
        l1_ipv6_q[i] <= upd_l1_entry.ipv6;
        l1_len_q[i]  <= upd_l1_entry.len;
        l1_key_q[i]  <= upd_l1_entry.key;
        l1_nxt_q[i]  <= upd_l1_entry.nxt;
      end
    end
  end

  // settle makes the next version current
  always_ff @(posedge clk) begin
    for (int i = 0; i < L1_N; i++) begin
      if (upd_l1_we && (upd_l1_idx == L1_IDX_W'(i))) begin
        l1_cur_q[i] <= upd_l1_entry.cur;
      end else if (ctrl_all_txn_settle && l1_next_valid_q[i]) begin
        l1_cur_q[i] <= l1_nxt_q[i];
      end
    end
  end

  for (genvar i = 0; i < L1_N; i++) begin : g_entry_out
    assign l1_upd_entries[i].state      = l1_state_q[i];
    assign l1_upd_entries[i].tag        = l1_tag_q[i];
    assign l1_upd_entries[i].ipv6       = l1_ipv6_q[i];
    assign l1_upd_entries[i].len        = l1_len_q[i];
    assign l1_upd_entries[i].key        = l1_key_q[i];
    assign l1_upd_entries[i].next_valid = l1_next_valid_q[i];
    assign l1_upd_entries[i].next_tag   = l1_next_tag_q[i];
    assign l1_upd_entries[i].cur        = l1_cur_q[i];
    assign l1_upd_entries[i].nxt        = l1_nxt_q[i];
  end

  // compare, stage 6
  // every field of an entry, the picked version included, is taken in this one cycle, so a settle, an abort or a
  // rewrite one cycle later cannot reach the lookup
  always_comb begin
    for (int i = 0; i < L1_N; i++) begin
      l1_match_c6[i] = lpm_l1_lkp_valid_s5 &&
          entry_visible(l1_state_q[i], l1_tag_q[i], lpm_l1_lkp_parity_s5) &&
          (l1_ipv6_q[i] == lpm_l1_lkp_ipv6_s5) &&
          lpm_key_covers(l1_key_q[i], l1_len_q[i], lpm_l1_lkp_key_s5);
      l1_len_c6[i] = l1_len_q[i];
      l1_cand_c6[i].idx = L1_IDX_W'(i);
      l1_cand_c6[i].ver = (l1_next_valid_q[i] && (l1_next_tag_q[i] == lpm_l1_lkp_parity_s5))
          ? l1_nxt_q[i] : l1_cur_q[i];
    end
  end

  kc_lpm_pick #(
      .IN_N  (L1_N),
      .GROUP (Group6),
      .LEN_W (LenW),
      .DATA_W(CandW)
  ) u_pick_c6 (
      .pick_in_valid (l1_match_c6),
      .pick_in_len   (l1_len_c6),
      .pick_in_data  (l1_cand_c6),
      .pick_out_valid(l1_pick_valid_c6),
      .pick_out_len  (l1_pick_len_c6),
      .pick_out_data (l1_pick_cand_c6)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_lookup_s6 <= 1'b0;
      l1_valid_s6  <= '0;
    end else begin
      l1_lookup_s6 <= lpm_l1_lkp_valid_s5;
      l1_valid_s6  <= l1_pick_valid_c6;
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_l1_lkp_valid_s5) begin
      l1_len_s6  <= l1_pick_len_c6;
      l1_cand_s6 <= l1_pick_cand_c6;
    end
  end

  // longest select, stage 7
  kc_lpm_pick #(
      .IN_N  (Cand6),
      .GROUP (Group7),
      .LEN_W (LenW),
      .DATA_W(CandW)
  ) u_pick_c7 (
      .pick_in_valid (l1_valid_s6),
      .pick_in_len   (l1_len_s6),
      .pick_in_data  (l1_cand_s6),
      .pick_out_valid(l1_pick_valid_c7),
      .pick_out_len  (l1_pick_len_c7),
      .pick_out_data (l1_pick_cand_c7)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_lookup_s7 <= 1'b0;
      l1_valid_s7  <= '0;
    end else begin
      l1_lookup_s7 <= l1_lookup_s6;
      l1_valid_s7  <= l1_pick_valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_lookup_s6) begin
      l1_len_s7  <= l1_pick_len_c7;
      l1_cand_s7 <= l1_pick_cand_c7;
    end
  end

  // longest select, stage 8
  kc_lpm_pick #(
      .IN_N  (Cand7),
      .GROUP (Group8),
      .LEN_W (LenW),
      .DATA_W(CandW)
  ) u_pick_c8 (
      .pick_in_valid (l1_valid_s7),
      .pick_in_len   (l1_len_s7),
      .pick_in_data  (l1_cand_s7),
      .pick_out_valid(l1_pick_valid_c8),
      .pick_out_len  (l1_pick_len_c8),
      .pick_out_data (l1_pick_cand_c8)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_lookup_s8 <= 1'b0;
      l1_valid_s8  <= '0;
    end else begin
      l1_lookup_s8 <= l1_lookup_s7;
      l1_valid_s8  <= l1_pick_valid_c8;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_lookup_s7) begin
      l1_len_s8  <= l1_pick_len_c8;
      l1_cand_s8 <= l1_pick_cand_c8;
    end
  end

  // last select, stage 9
  kc_lpm_pick #(
      .IN_N  (Cand8),
      .GROUP (Cand8),
      .LEN_W (LenW),
      .DATA_W(CandW)
  ) u_pick_c9 (
      .pick_in_valid (l1_valid_s8),
      .pick_in_len   (l1_len_s8),
      .pick_in_data  (l1_cand_s8),
      .pick_out_valid(l1_pick_valid_c9),
      .pick_out_len  (l1_pick_len_c9),
      .pick_out_data (l1_pick_cand_c9)
  );

  // the row valid bits of the result drive the l2 read directly, so a miss clears the whole result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_lpm_hit_s9 <= 1'b0;
      l1_lpm_idx_s9 <= '0;
      l1_lpm_len_s9 <= '0;
      l1_lpm_ver_s9 <= '0;
    end else if (l1_lookup_s8 || l1_lpm_hit_s9) begin
      l1_lpm_hit_s9 <= l1_pick_valid_c9;
      l1_lpm_idx_s9 <= l1_pick_valid_c9 ? l1_pick_cand_c9.idx : '0;
      l1_lpm_len_s9 <= l1_pick_valid_c9 ? l1_pick_len_c9 : '0;
      l1_lpm_ver_s9 <= l1_pick_valid_c9 ? l1_pick_cand_c9.ver : '0;
    end
  end

endmodule
