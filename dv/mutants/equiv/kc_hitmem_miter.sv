module kc_hitmem_miter
  import kc_pkg::*;
#(
    localparam int HitBitsW = 3,
    localparam int HitRowW  = EM_SLOTS * HitBitsW,
    localparam int HitAddrW = EM_BANK_IDX_W + EM_ROW_W
) (
    input logic clk,
    input logic rst_n,

    input kc_em_res_t em_res_s13,
    input logic       em_hitmem_wide_s13,

    input logic           upd_hitmem_clr_valid,
    input kc_em_hit_loc_t upd_hitmem_clr_loc,
    input logic           upd_hitmem_clr_wide,

    input logic                          upd_hitmem_move_valid,
    input logic                          upd_hitmem_move_merge,
    input kc_em_hit_loc_t                upd_hitmem_move_src,
    input kc_em_hit_loc_t                upd_hitmem_move_dst,
    input logic                          upd_hitmem_move_wide,
    input logic           [EM_SLOTS-1:0] upd_hitmem_move_guard,

    input logic                scan_hitmem_req,
    input logic                scan_hitmem_stash,
    input logic                scan_hitmem_age,
    input logic [HitAddrW-1:0] scan_hitmem_addr
);

  typedef struct packed {
    logic               move_ready;
    logic               hit_drop;
    logic               gnt;
    logic [HitRowW-1:0] rdata;
  } hitmem_out_t;

  hitmem_out_t gold_out;
  hitmem_out_t gate_out;
  logic        gold_rvalid;
  logic        gate_rvalid;
  logic        settled;

  kc_hitmem_gold gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .em_res_s13           (em_res_s13),
      .em_hitmem_wide_s13   (em_hitmem_wide_s13),
      .upd_hitmem_clr_valid (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc   (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide  (upd_hitmem_clr_wide),
      .upd_hitmem_move_valid(upd_hitmem_move_valid),
      .hitmem_upd_move_ready(gold_out.move_ready),
      .upd_hitmem_move_merge(upd_hitmem_move_merge),
      .upd_hitmem_move_src  (upd_hitmem_move_src),
      .upd_hitmem_move_dst  (upd_hitmem_move_dst),
      .upd_hitmem_move_wide (upd_hitmem_move_wide),
      .upd_hitmem_move_guard(upd_hitmem_move_guard),
      .hitmem_host_hit_drop (gold_out.hit_drop),
      .scan_hitmem_req      (scan_hitmem_req),
      .scan_hitmem_stash    (scan_hitmem_stash),
      .scan_hitmem_age      (scan_hitmem_age),
      .scan_hitmem_addr     (scan_hitmem_addr),
      .hitmem_scan_gnt      (gold_out.gnt),
      .hitmem_scan_rvalid   (gold_rvalid),
      .hitmem_scan_rdata    (gold_out.rdata)
  );

  kc_hitmem gate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .em_res_s13           (em_res_s13),
      .em_hitmem_wide_s13   (em_hitmem_wide_s13),
      .upd_hitmem_clr_valid (upd_hitmem_clr_valid),
      .upd_hitmem_clr_loc   (upd_hitmem_clr_loc),
      .upd_hitmem_clr_wide  (upd_hitmem_clr_wide),
      .upd_hitmem_move_valid(upd_hitmem_move_valid),
      .hitmem_upd_move_ready(gate_out.move_ready),
      .upd_hitmem_move_merge(upd_hitmem_move_merge),
      .upd_hitmem_move_src  (upd_hitmem_move_src),
      .upd_hitmem_move_dst  (upd_hitmem_move_dst),
      .upd_hitmem_move_wide (upd_hitmem_move_wide),
      .upd_hitmem_move_guard(upd_hitmem_move_guard),
      .hitmem_host_hit_drop (gate_out.hit_drop),
      .scan_hitmem_req      (scan_hitmem_req),
      .scan_hitmem_stash    (scan_hitmem_stash),
      .scan_hitmem_age      (scan_hitmem_age),
      .scan_hitmem_addr     (scan_hitmem_addr),
      .hitmem_scan_gnt      (gate_out.gnt),
      .hitmem_scan_rvalid   (gate_rvalid),
      .hitmem_scan_rdata    (gate_out.rdata)
  );

  // low in reset and in the first cycle after it, high from the second cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // the bit array is cut out of both copies (M41.ys). Its read data is a register of its past inputs and of its
  // content, which starts the same in both copies, so equal inputs in every cycle before give equal read data.
  always_comb begin
    assume (gold.sram_rdata == gate.sram_rdata);
  end

  // every output and register agrees, the array inputs too; hit_wr_scan and the scan read valid that it drives
  // agree from the second cycle after reset on
  always_comb begin
    assert (gold_out == gate_out);
    assert (gold.sram_re == gate.sram_re);
    assert (gold.sram_raddr == gate.sram_raddr);
    assert (gold.sram_we == gate.sram_we);
    assert (gold.sram_waddr == gate.sram_waddr);
    assert (gold.sram_wdata == gate.sram_wdata);
    assert (gold.move_valid_q == gate.move_valid_q);
    assert (gold.move_fetched_q == gate.move_fetched_q);
    assert (gold.move_q == gate.move_q);
    assert (gold.fwd_q == gate.fwd_q);
    assert (gold.guard_q == gate.guard_q);
    assert (gold.hit_stash_bits_q == gate.hit_stash_bits_q);
    assert (gold.hit_mod_valid == gate.hit_mod_valid);
    assert (gold.hit_mod_q == gate.hit_mod_q);
    assert (gold.hit_carry_q == gate.hit_carry_q);
    assert (gold.hit_wr_write == gate.hit_wr_write);
    assert (gold.hit_wr_addr == gate.hit_wr_addr);
    assert (gold.hit_wr_data == gate.hit_wr_data);
    if (settled) begin
      assert (gold.hit_wr_scan == gate.hit_wr_scan);
      assert (gold_rvalid == gate_rvalid);
    end
  end

endmodule
