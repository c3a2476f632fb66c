package kc_lpm_pkg;

  import kc_pkg::*;

  // codeword widths of the alpm tables, for the maintenance ports
  /* verilator lint_off UNUSEDPARAM */
  localparam int L2_PIVOT_CW_W = L2_PIVOT_W + secded_check_w(L2_PIVOT_W);
  localparam int L3_SLOT_CW_W = L3_SLOT_W + secded_check_w(L3_SLOT_W);
  localparam int VRF_DEF_CW_W = VRF_DEF_W + secded_check_w(VRF_DEF_W);

  // l1 entries and pivots shorter than the vrf field span vrfs and carry no default
  localparam logic [LPM_KEY_LEN_W-1:0] LPM_DEF_LEN_MIN = LPM_KEY_LEN_W'(VRF_W);
  /* verilator lint_on UNUSEDPARAM */

  // a prefix of len bits covers the key when the bits above the cut agree
  function automatic logic lpm_key_covers(input kc_lpm_full_key_t prefix,
                                          input logic [LPM_KEY_LEN_W-1:0] len,
                                          input kc_lpm_full_key_t key);
    kc_lpm_full_key_t cut;
    cut = ~({LPM_KEY_W{1'b1}} >> len);
    return ((prefix ^ key) & cut) == '0;
  endfunction

  function automatic logic lpm_addr_covers(input logic [LPM_ADDR_W-1:0] prefix,
                                           input logic [LPM_KEY_LEN_W-1:0] len,
                                           input logic [LPM_ADDR_W-1:0] addr);
    logic [LPM_ADDR_W-1:0] cut;
    cut = ~({LPM_ADDR_W{1'b1}} >> len);
    return ((prefix ^ addr) & cut) == '0;
  endfunction

  // l1 version used by a lookup of this parity
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kc_lpm_l1_ver_t l1_version(input kc_lpm_l1_entry_t entry, input logic parity);
    return (entry.next_valid && (entry.next_tag == parity)) ? entry.nxt : entry.cur;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // vrf default used by a lookup of this parity
  function automatic logic [NEXTHOP_W:0] vrf_default(input kc_lpm_vrf_def_t word,
                                                     input logic parity);
    if (word.next_pending && (word.next_tag == parity)) begin
      return {word.next_valid, word.next_nexthop};
    end
    return {word.cur_valid, word.cur_nexthop};
  endfunction

endpackage
