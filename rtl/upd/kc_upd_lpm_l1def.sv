module kc_upd_lpm_l1def
  import kc_pkg::*;
  import kc_upd_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kc_lpm_l1_entry_t l1_upd_entries[L1_N],

    input logic                                 lpm_l1def_start,
    input logic                                 lpm_l1def_insert,
    input logic                                 lpm_l1def_ipv6,
    input logic                                 lpm_l1def_parity,
    input kc_lpm_full_key_t                     lpm_l1def_key,
    input logic             [LPM_KEY_LEN_W-1:0] lpm_l1def_key_len,
    input logic             [    NEXTHOP_W-1:0] lpm_l1def_nexthop,
    input logic                                 lpm_l1def_next_valid,
    input logic             [LPM_KEY_LEN_W-1:0] lpm_l1def_next_len,
    input logic             [    NEXTHOP_W-1:0] lpm_l1def_next_nexthop,

    output logic l1def_lpm_busy,

    output logic                            l1def_lpm_l1_we,
    output logic             [L1_IDX_W-1:0] l1def_lpm_l1_idx,
    output kc_lpm_l1_entry_t                l1def_lpm_l1_entry
);

  logic [         L1_N-1:0] hit_c;
  logic [         L1_N-1:0] pending_q;
  logic                     pick_valid_q;
  logic [     L1_IDX_W-1:0] pick_idx_q;
  logic                     pick_found_c;
  logic [     L1_IDX_W-1:0] pick_idx_c;
  logic                     def_valid_q;
  logic [LPM_KEY_LEN_W-1:0] def_len_q;
  logic [    NEXTHOP_W-1:0] def_nexthop_q;
  logic                     parity_q;

  // entries the route covers and is shorter than, whose default it becomes or was
  always_comb begin
    for (int i = 0; i < L1_N; i++) begin
      // only the default is compared
      /* verilator lint_off UNUSEDSIGNAL */
      kc_lpm_l1_ver_t ver;
      /* verilator lint_on UNUSEDSIGNAL */
      logic covered;
      ver = l1_open_version(l1_upd_entries[i], lpm_l1def_parity);
      covered = entry_visible(l1_upd_entries[i].state, l1_upd_entries[i].tag, lpm_l1def_parity) &&
          (l1_upd_entries[i].ipv6 == lpm_l1def_ipv6) && (l1_upd_entries[i].len > lpm_l1def_key_len)
          && (((l1_upd_entries[i].key ^ lpm_l1def_key) & key_mask(lpm_l1def_key_len)) == '0);
      hit_c[i] = covered && (lpm_l1def_insert ? (!ver.def_valid || (ver.def_len <= lpm_l1def_key_len)) :
          (ver.def_valid && (ver.def_len == lpm_l1def_key_len)));
    end
  end

  // lowest pending entry
  always_comb begin
    pick_found_c = 1'b0;
    pick_idx_c   = '0;
    for (int i = L1_N - 1; i >= 0; i--) begin
      if (pending_q[i]) begin
        pick_found_c = 1'b1;
        pick_idx_c   = L1_IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
    end else if (lpm_l1def_start) begin
      pending_q    <= hit_c;
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick_found_c;
      pick_idx_q   <= pick_idx_c;
      if (pick_found_c) begin
        pending_q[pick_idx_c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lpm_l1def_start) begin
      parity_q <= lpm_l1def_parity;
      def_valid_q <= lpm_l1def_insert || lpm_l1def_next_valid;
      def_len_q     <= lpm_l1def_insert ? lpm_l1def_key_len :
          (lpm_l1def_next_valid ? lpm_l1def_next_len : '0);
      def_nexthop_q <= lpm_l1def_insert ? lpm_l1def_nexthop :
          (lpm_l1def_next_valid ? lpm_l1def_next_nexthop : '0);
    end
  end

  // the picked entry is rewritten with its new default, one entry per cycle
  always_comb begin
    kc_lpm_l1_entry_t entry;
    kc_lpm_l1_ver_t   ver;
    entry = l1_upd_entries[pick_idx_q];
    ver = l1_open_version(entry, parity_q);
    ver.def_valid = def_valid_q;
    ver.def_len = def_len_q;
    ver.def_nexthop = def_nexthop_q;
    if (entry.state == ST_PEND_ADD) begin
      entry.cur = ver;
    end else begin
      entry.next_valid = 1'b1;
      entry.next_tag   = parity_q;
      entry.nxt        = ver;
    end
    l1def_lpm_l1_entry = entry;
  end

  assign l1def_lpm_l1_we  = pick_valid_q;
  assign l1def_lpm_l1_idx = pick_idx_q;
  assign l1def_lpm_busy   = pick_valid_q || (|pending_q);

endmodule
