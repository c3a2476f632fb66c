module kc_em_stash_fv
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              upd_stash_we,
    input logic            [STASH_IDX_W-1:0] upd_stash_idx,
    input kc_stash_entry_t                   upd_stash_entry,
    input logic                              upd_stash_settle,
    input logic                              upd_stash_abort,

    input logic                     em_stash_lkp_valid_s8,
    input logic                     em_stash_lkp_wide_s8,
    input logic                     em_stash_lkp_parity_s8,
    input logic [EM_KEY_WIDE_W-1:0] em_stash_lkp_key_s8
);

  kc_stash_entry_t                   stash_upd_entries       [STASH_N];
  logic                              stash_em_lkp_hit_s10;
  logic            [STASH_IDX_W-1:0] stash_em_lkp_idx_s10;
  logic            [EM_RESULT_W-1:0] stash_em_lkp_result_s10;

  logic                              fv_first = 1'b1;
  logic                              fv_live;
  logic                              fv_full;
  logic            [STASH_IDX_W-1:0] fv_idx;
  kc_stash_entry_t                   fv_entry;
  kc_stash_entry_t                   fv_entry_prev;
  kc_stash_entry_t                   fv_write_prev;
  logic                              fv_write_here_prev;
  logic                              fv_settle_prev;
  logic                              fv_abort_prev;
  logic                              fv_match;
  logic            [            2:1] fv_lookup;
  logic            [            2:1] fv_match_d;
  logic            [EM_RESULT_W-1:0] fv_result_d1;
  logic            [EM_RESULT_W-1:0] fv_result_d2;

  kc_em_stash u_stash (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .upd_stash_we           (upd_stash_we),
      .upd_stash_idx          (upd_stash_idx),
      .upd_stash_entry        (upd_stash_entry),
      .upd_stash_settle       (upd_stash_settle),
      .upd_stash_abort        (upd_stash_abort),
      .stash_upd_entries      (stash_upd_entries),
      .em_stash_lkp_valid_s8  (em_stash_lkp_valid_s8),
      .em_stash_lkp_wide_s8   (em_stash_lkp_wide_s8),
      .em_stash_lkp_parity_s8 (em_stash_lkp_parity_s8),
      .em_stash_lkp_key_s8    (em_stash_lkp_key_s8),
      .stash_em_lkp_hit_s10   (stash_em_lkp_hit_s10),
      .stash_em_lkp_idx_s10   (stash_em_lkp_idx_s10),
      .stash_em_lkp_result_s10(stash_em_lkp_result_s10)
  );

  function automatic kc_state_e settled(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_VALID;
      ST_PEND_DEL: return ST_EMPTY;
      default:     return state;
    endcase
  endfunction

  function automatic kc_state_e aborted(input kc_state_e state);
    case (state)
      ST_PEND_ADD: return ST_EMPTY;
      ST_PEND_DEL: return ST_VALID;
      default:     return state;
    endcase
  endfunction

  function automatic kc_stash_entry_t restated(input kc_stash_entry_t entry,
                                               input kc_state_e state);
    kc_stash_entry_t next;
    next = entry;
    next.state = state;
    return next;
  endfunction

  // an entry answers a lookup of its key, width and epoch parity
  function automatic logic answers(input kc_stash_entry_t entry, input logic wide,
                                   input logic parity, input logic [EM_KEY_WIDE_W-1:0] key);
    logic seen;
    case (entry.state)
      ST_VALID:    seen = 1'b1;
      ST_PEND_ADD: seen = (entry.tag == parity);
      ST_PEND_DEL: seen = (entry.tag != parity);
      default:     seen = 1'b0;
    endcase
    if (wide) begin
      return seen && entry.wide && (entry.key == key);
    end
    return seen && !entry.wide && (entry.key[EM_KEY_NARROW_W-1:0] == key[EM_KEY_NARROW_W-1:0]);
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
      fv_full <= 1'b0;
    end else begin
      fv_live <= 1'b1;
      fv_full <= fv_live;
    end
  end

  // watched entry, any index and then constant
  always_ff @(posedge clk) begin
    fv_idx <= fv_idx;
  end

  assign fv_entry = stash_upd_entries[fv_idx];

  // previous cycle of the watched entry
  always_ff @(posedge clk) begin
    fv_entry_prev      <= fv_entry;
    fv_write_prev      <= upd_stash_entry;
    fv_write_here_prev <= upd_stash_we && (upd_stash_idx == fv_idx);
    fv_settle_prev     <= upd_stash_settle;
    fv_abort_prev      <= upd_stash_abort;
  end

  // lookup of the watched entry, compared in the s8 cycle
  assign fv_match = em_stash_lkp_valid_s8 && answers(
      fv_entry, em_stash_lkp_wide_s8, em_stash_lkp_parity_s8, em_stash_lkp_key_s8
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_lookup  <= '0;
      fv_match_d <= '0;
    end else begin
      fv_lookup  <= {fv_lookup[1], em_stash_lkp_valid_s8};
      fv_match_d <= {fv_match_d[1], fv_match};
    end
  end

  always_ff @(posedge clk) begin
    fv_result_d1 <= fv_entry.result;
    fv_result_d2 <= fv_result_d1;
  end

  // induction lemmas, the compare stage of the watched entry
  l_match :
  assert property (@(posedge clk) u_stash.stash_match_s9[fv_idx] == fv_match_d[1]);

  l_match_lookup :
  assert property (@(posedge clk) u_stash.stash_match_s9 == '0 || fv_lookup[1]);

  l_result :
  assert property (@(posedge clk) !fv_lookup[1] || u_stash.stash_result_s9[fv_idx] == fv_result_d1);

  // every entry changes only through the write port, settle or abort
  a_write :
  assert property (@(posedge clk) !fv_full || !fv_write_here_prev || fv_entry == fv_write_prev);

  a_hold :
  assert property (@(posedge clk)
    !fv_full || fv_write_here_prev || fv_settle_prev || fv_abort_prev || fv_entry == fv_entry_prev);

  a_settle_pending_only :
  assert property (@(posedge clk)
    !fv_full || fv_write_here_prev || !fv_settle_prev
      || fv_entry == restated(
      fv_entry_prev, settled(fv_entry_prev.state)
  ));

  a_abort_pending_only :
  assert property (@(posedge clk)
    !fv_full || fv_write_here_prev || fv_settle_prev || !fv_abort_prev
      || fv_entry == restated(
      fv_entry_prev, aborted(fv_entry_prev.state)
  ));

  // the lowest answering entry of the compare cycle wins, with its result of that cycle
  a_hit_needs_lookup :
  assert property (@(posedge clk) !fv_full || !stash_em_lkp_hit_s10 || fv_lookup[2]);

  a_hit_found :
  assert property (@(posedge clk)
    !fv_full || !fv_match_d[2] || (stash_em_lkp_hit_s10 && stash_em_lkp_idx_s10 <= fv_idx));

  a_hit_entry :
  assert property (@(posedge clk)
    !fv_full || !stash_em_lkp_hit_s10 || stash_em_lkp_idx_s10 != fv_idx
      || (fv_match_d[2] && stash_em_lkp_result_s10 == fv_result_d2));

  // reachability
  c_settle_add :
  cover property (@(posedge clk)
    fv_full && fv_settle_prev && fv_entry_prev.state == ST_PEND_ADD && fv_entry.state == ST_VALID);

  c_abort_delete :
  cover property (@(posedge clk)
    fv_full && fv_abort_prev && fv_entry_prev.state == ST_PEND_DEL && fv_entry.state == ST_VALID);

  c_hit_rewritten :
  cover property (@(posedge clk)
    fv_full && stash_em_lkp_hit_s10 && stash_em_lkp_idx_s10 == fv_idx && fv_idx != '0
      && fv_entry.result != stash_em_lkp_result_s10);

endmodule
