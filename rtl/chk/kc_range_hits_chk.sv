module kc_range_hits_chk
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        keybld_range_valid_s2,
    input logic                        keybld_range_valid_s3,
    input logic          [   PV_W-1:0] keybld_range_pv_data_s2,
    input logic          [RANGE_N-1:0] keybld_range_mask_s2,
    input kc_range_cfg_t               host_keybld_range_cfg  [RANGE_N],
    input logic          [RANGE_N-1:0] range_keybld_hits_s4
);

  logic [RANGE_N-1:0] chk_expect_c3;
  logic [RANGE_N-1:0] chk_expect_s3;
  logic [RANGE_N-1:0] chk_expect_s4;
  logic               chk_loaded;

  // only a reset seen by the checker arms it. the power-up values count, because a reset synchronizer
  // that powers up low gives these flops no reset edge in simulation
  /* verilator lint_off PROCASSINIT */
  logic               chk_reset_seen = 1'b0;
  logic               chk_live = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reset_seen <= 1'b1;
    end
  end

  // hits of a lookup before the reset are not compared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live   <= 1'b0;
      chk_loaded <= 1'b0;
    end else begin
      chk_live <= chk_reset_seen;
      if (keybld_range_valid_s3) begin
        chk_loaded <= 1'b1;
      end
    end
  end

  // reference: the 16-bit field starts at the configured byte of the vector rotated left, so it wraps
  always_comb begin
    // only the top 16 bits of the rotated vector are the field
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PV_W-1:0] rotated;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [    15:0] field;
    for (int i = 0; i < RANGE_N; i++) begin
      rotated = (keybld_range_pv_data_s2 << (8 * int'(host_keybld_range_cfg[i].pv_byte)))
          | (keybld_range_pv_data_s2 >> (PV_W - 8 * int'(host_keybld_range_cfg[i].pv_byte)));
      field = rotated[PV_W-1-:16];
      chk_expect_c3[i] = keybld_range_mask_s2[i] && host_keybld_range_cfg[i].enable
          && field >= host_keybld_range_cfg[i].low && field <= host_keybld_range_cfg[i].high;
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_range_valid_s2) begin
      chk_expect_s3 <= chk_expect_c3;
    end
    if (keybld_range_valid_s3) begin
      chk_expect_s4 <= chk_expect_s3;
    end
  end

  a_range_hits :
  assert property (@(posedge clk) disable iff (!chk_live)
    chk_loaded |-> range_keybld_hits_s4 == chk_expect_s4);

endmodule
