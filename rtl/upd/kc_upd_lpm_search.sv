module kc_upd_lpm_search
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lpm_l1_entry_t l1_upd_entries[L1_N],

    input logic                                 lpm_search_start,
    input kc_lpm_full_key_t                     lpm_search_key,
    input logic             [LPM_KEY_LEN_W-1:0] lpm_search_key_len,
    input logic                                 lpm_search_ipv6,
    input logic                                 lpm_search_parity,

    output logic                            search_lpm_valid,
    output logic                            search_lpm_found,
    output logic             [L1_IDX_W-1:0] search_lpm_idx,
    output kc_lpm_l1_entry_t                search_lpm_entry,
    output logic                            search_lpm_free_found,
    output logic             [L1_IDX_W-1:0] search_lpm_free_idx
);

  localparam int FAN = 8;
  localparam int N2 = L1_N / FAN;
  localparam int N3 = N2 / FAN;

  typedef struct packed {
    logic                     found;
    logic [LPM_KEY_LEN_W-1:0] len;
    logic [L1_IDX_W-1:0]      idx;
    logic                     free_found;
    logic [L1_IDX_W-1:0]      free_idx;
  } pick_t;

  logic  [L1_N-1:0] cover_c0;
  logic  [L1_N-1:0] free_c0;
  logic  [L1_N-1:0] cover_s1;
  logic  [L1_N-1:0] free_s1;
  pick_t            pick_s2  [N2];
  pick_t            pick_s3  [N3];
  // the winning length has done its job in the tree
  /* verilator lint_off UNUSEDSIGNAL */
  pick_t            pick_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [     4:0] valid_q;

  // longest covering candidate of a group, and its lowest free one
  function automatic pick_t pick_best(input pick_t cand[FAN]);
    pick_t best;
    best = '0;
    for (int k = 0; k < FAN; k++) begin
      if (cand[k].found && (!best.found || (cand[k].len > best.len))) begin
        best.found = 1'b1;
        best.len   = cand[k].len;
        best.idx   = cand[k].idx;
      end
    end
    for (int k = FAN - 1; k >= 0; k--) begin
      if (cand[k].free_found) begin
        best.free_found = 1'b1;
        best.free_idx   = cand[k].free_idx;
      end
    end
    return best;
  endfunction

  // entry compare
  always_comb begin
    for (int i = 0; i < L1_N; i++) begin
      cover_c0[i] = entry_visible(l1_upd_entries[i].state, l1_upd_entries[i].tag, lpm_search_parity)
          && (l1_upd_entries[i].ipv6 == lpm_search_ipv6) &&
          (l1_upd_entries[i].len <= lpm_search_key_len) &&
          (((l1_upd_entries[i].key ^ lpm_search_key) & key_mask(l1_upd_entries[i].len)) == '0);
      free_c0[i] = (l1_upd_entries[i].state == ST_EMPTY);
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_search_start) begin
      cover_s1 <= cover_c0;
      free_s1  <= free_c0;
    end
  end

  // select tree
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int g = 0; g < N2; g++) begin
        pick_t cand[FAN];
        for (int k = 0; k < FAN; k++) begin
          cand[k].found      = cover_s1[g*FAN+k];
          cand[k].len        = l1_upd_entries[g*FAN+k].len;
          cand[k].idx        = L1_IDX_W'(g * FAN + k);
          cand[k].free_found = free_s1[g*FAN+k];
          cand[k].free_idx   = L1_IDX_W'(g * FAN + k);
        end
        pick_s2[g] <= pick_best(cand);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int g = 0; g < N3; g++) begin
        pick_t cand[FAN];
        for (int k = 0; k < FAN; k++) begin
          cand[k] = pick_s2[g*FAN+k];
        end
        pick_s3[g] <= pick_best(cand);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      pick_t cand[FAN];
      for (int k = 0; k < FAN; k++) begin
        cand[k] = pick_s3[k];
      end
      pick_s4 <= pick_best(cand);
    end
  end

  // picked entry
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      search_lpm_found      <= pick_s4.found;
      search_lpm_idx        <= pick_s4.idx;
      search_lpm_entry      <= l1_upd_entries[pick_s4.idx];
      search_lpm_free_found <= pick_s4.free_found;
      search_lpm_free_idx   <= pick_s4.free_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], lpm_search_start};
    end
  end

  assign search_lpm_valid = valid_q[4];

endmodule
