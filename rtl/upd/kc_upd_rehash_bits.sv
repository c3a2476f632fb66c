module kc_upd_rehash_bits
  import kc_pkg::*;
#(
    localparam int BANK_W = $clog2(EM_BANKS_PER_WAY),
    localparam int ENTRY_N = EM_BANKS_PER_WAY * EM_SLOTS,
    localparam int ENTRY_IDX_W = $clog2(ENTRY_N),
    localparam int ENTRY_CNT_W = $clog2(ENTRY_N + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   rehash_bits_row_start,
    input logic                   rehash_bits_fit,
    input logic                   rehash_bits_clear,
    input logic                   rehash_bits_way,
    input logic [     BANK_W-1:0] rehash_bits_fit_bank,
    input logic [   EM_ROW_W-1:0] rehash_bits_fit_row,
    input logic [   EM_SLOTS-1:0] rehash_bits_fit_mask,
    input logic                   rehash_bits_wide,
    input logic [ENTRY_IDX_W-1:0] rehash_bits_idx,
    input logic [   EM_ROW_W-1:0] rehash_bits_src_row,
    input logic [ENTRY_CNT_W-1:0] rehash_bits_copy_count,

    output logic [ENTRY_IDX_W-1:0] bits_rehash_merge_idx,
    input  logic [     BANK_W-1:0] rehash_bits_merge_bank,
    input  logic [   EM_ROW_W-1:0] rehash_bits_merge_row,
    input  logic [   EM_SLOTS-1:0] rehash_bits_merge_mask,
    output logic                   bits_rehash_merges_done,
    output logic                   bits_rehash_move_busy,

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

  logic                             clr_valid_q;
  kc_em_hit_loc_t                   clr_loc_q;
  logic                             clr_wide_q;
  logic           [ENTRY_IDX_W-1:0] copy_src_q   [ENTRY_N];
  logic           [    ENTRY_N-1:0] copy_wide_q;
  logic                             move_valid_q;
  logic                             move_merge_q;
  kc_em_hit_loc_t                   move_src_q;
  kc_em_hit_loc_t                   move_dst_q;
  logic                             move_wide_q;
  logic           [ENTRY_CNT_W-1:0] merge_idx_q;
  logic                             merge_issue;
  logic                             merges_done;

  // hit and age bits of a new copy start cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_valid_q <= 1'b0;
      clr_loc_q   <= '0;
      clr_wide_q  <= 1'b0;
    end else if (rehash_bits_fit || clr_valid_q) begin
      clr_valid_q <= rehash_bits_fit;
      clr_loc_q <= '{
          valid: 1'b1,
          stash: 1'b0,
          bank: {rehash_bits_way, rehash_bits_fit_bank},
          row: rehash_bits_fit_row,
          slot:
          rehash_bits_fit_mask[0]
          ?
          2'd0
          :
          rehash_bits_fit_mask[1]
          ?
          2'd1
          :
          rehash_bits_fit_mask[2]
          ?
          2'd2
          : 2'd3,
          stash_idx: '0
      };
      clr_wide_q <= rehash_bits_wide;
    end
  end

  function automatic kc_em_hit_loc_t first_slot_loc(input logic [EM_BANK_IDX_W-1:0] bank,
                                                    input logic [EM_ROW_W-1:0] row,
                                                    input logic [EM_SLOTS-1:0] mask);
    kc_em_hit_loc_t loc;
    loc       = '0;
    loc.valid = 1'b1;
    loc.bank  = bank;
    loc.row   = row;
    for (int s = EM_SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        loc.slot = EM_SLOT_IDX_W'(s);
      end
    end
    return loc;
  endfunction

  always_ff @(posedge clk) begin
    if (rehash_bits_fit) begin
      copy_src_q[ENTRY_IDX_W'(rehash_bits_copy_count)]  <= rehash_bits_idx;
      copy_wide_q[ENTRY_IDX_W'(rehash_bits_copy_count)] <= rehash_bits_wide;
    end
  end

  // one move at a time: the copy's bits when it is written, then a merge per copy after the drain
  assign merges_done = (merge_idx_q == rehash_bits_copy_count);
  assign merge_issue = rehash_bits_clear && !merges_done && !move_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_q <= 1'b0;
      merge_idx_q  <= '0;
    end else begin
      if (rehash_bits_fit || merge_issue) begin
        move_valid_q <= 1'b1;
      end else if (hitmem_rehash_move_ready) begin
        move_valid_q <= 1'b0;
      end
      if (rehash_bits_row_start) begin
        merge_idx_q <= '0;
      end else if (merge_issue) begin
        merge_idx_q <= merge_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rehash_bits_fit) begin
      move_merge_q <= 1'b0;
      move_src_q <= first_slot_loc(
          {
            rehash_bits_way, rehash_bits_idx[ENTRY_IDX_W-1:EM_SLOT_IDX_W]
          },
          rehash_bits_src_row,
          EM_SLOTS'(1) << rehash_bits_idx[EM_SLOT_IDX_W-1:0]
      );
      move_dst_q <= first_slot_loc(
          {rehash_bits_way, rehash_bits_fit_bank}, rehash_bits_fit_row, rehash_bits_fit_mask
      );
      move_wide_q <= rehash_bits_wide;
    end else if (merge_issue) begin
      move_merge_q <= 1'b1;
      move_src_q <= first_slot_loc(
          {
            rehash_bits_way, copy_src_q[ENTRY_IDX_W'(merge_idx_q)][ENTRY_IDX_W-1:EM_SLOT_IDX_W]
          },
          rehash_bits_src_row,
          EM_SLOTS'(1) << copy_src_q[ENTRY_IDX_W'(merge_idx_q)][EM_SLOT_IDX_W-1:0]
      );
      move_dst_q <= first_slot_loc(
          {rehash_bits_way, rehash_bits_merge_bank}, rehash_bits_merge_row, rehash_bits_merge_mask
      );
      move_wide_q <= copy_wide_q[ENTRY_IDX_W'(merge_idx_q)];
    end
  end

  assign rehash_hitmem_move_valid = move_valid_q;
  assign rehash_hitmem_move_merge = move_merge_q;
  assign rehash_hitmem_move_src = move_src_q;
  assign rehash_hitmem_move_dst = move_dst_q;
  assign rehash_hitmem_move_wide = move_wide_q;

  assign rehash_hitmem_clr_valid = clr_valid_q;
  assign rehash_hitmem_clr_loc = clr_loc_q;
  assign rehash_hitmem_clr_wide = clr_wide_q;
  assign bits_rehash_merge_idx = ENTRY_IDX_W'(merge_idx_q);
  assign bits_rehash_merges_done = merges_done;
  assign bits_rehash_move_busy = move_valid_q;

endmodule
