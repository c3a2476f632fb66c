module kc_upd_rehash_fit
  import kc_pkg::*;
#(
    localparam int BANKS  = EM_BANKS_PER_WAY,
    localparam int BANK_W = $clog2(BANKS),
    localparam int DST_N  = 2
) (
    input kc_em_row_t                     rehash_fit_rows   [BANKS],
    input logic       [     EM_SLOTS-1:0] rehash_fit_err    [BANKS],
    input logic       [       BANK_W-1:0] rehash_fit_banks  [DST_N],
    input logic                           rehash_fit_wide,
    input logic                           rehash_fit_static,
    input logic       [  EM_RESULT_W-1:0] rehash_fit_result,
    input logic       [EM_KEY_WIDE_W-1:0] rehash_fit_key,
    input logic                           rehash_fit_gen_old,

    output logic                      fit_rehash_valid,
    output logic       [  BANK_W-1:0] fit_rehash_bank,
    output logic       [EM_SLOTS-1:0] fit_rehash_mask,
    output kc_em_row_t                fit_rehash_data
);

  localparam int SLOT_CNT_W = $clog2(EM_SLOTS + 1);

  // placement in the two buckets of the way at the new row, without compaction
  always_comb begin
    logic [SLOT_CNT_W-1:0] best_free;
    fit_rehash_valid = 1'b0;
    fit_rehash_bank = '0;
    fit_rehash_mask = '0;
    best_free = '0;
    for (int l = 0; l < DST_N; l++) begin
      logic [  EM_SLOTS-1:0] free;
      logic [SLOT_CNT_W-1:0] count;
      logic [  EM_SLOTS-1:0] first;
      logic [  EM_SLOTS-1:0] pairs;
      count = '0;
      for (int s = 0; s < EM_SLOTS; s++) begin
        free[s] = !rehash_fit_err[rehash_fit_banks[l]][s] &&
            (rehash_fit_rows[rehash_fit_banks[l]][s].state == ST_EMPTY);
        count = count + SLOT_CNT_W'(free[s]);
      end
      for (int s = 0; s < EM_SLOTS; s += 2) begin
        pairs[s]   = free[s] && free[s+1];
        pairs[s+1] = free[s] && free[s+1];
      end
      first = '0;
      for (int s = EM_SLOTS - 1; s >= 0; s--) begin
        if (rehash_fit_wide ? pairs[s] : free[s]) begin
          first = '0;
          if (rehash_fit_wide) begin
            first[s&~1] = 1'b1;
            first[s|1]  = 1'b1;
          end else begin
            first[s] = 1'b1;
          end
        end
      end
      if ((|first) && (!fit_rehash_valid || (count > best_free))) begin
        fit_rehash_valid = 1'b1;
        fit_rehash_bank = rehash_fit_banks[l];
        fit_rehash_mask = first;
        best_free = count;
      end
    end
  end

  // new-generation copy
  always_comb begin
    for (int s = 0; s < EM_SLOTS; s++) begin
      fit_rehash_data[s] = '0;
      fit_rehash_data[s].state = ST_VALID;
      fit_rehash_data[s].gen = !rehash_fit_gen_old;
      fit_rehash_data[s].wide = rehash_fit_wide;
      fit_rehash_data[s].upper = rehash_fit_wide && s[0];
      fit_rehash_data[s].is_static = rehash_fit_static;
      fit_rehash_data[s].result = rehash_fit_result;
      fit_rehash_data[s].key = (rehash_fit_wide && !s[0]) ?
          rehash_fit_key[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] : rehash_fit_key[EM_KEY_NARROW_W-1:0];
    end
  end

endmodule
