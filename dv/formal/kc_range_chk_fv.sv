module kc_range_chk_fv
  import kc_pkg::*;
(
    input logic clk,

    input logic                        keybld_range_valid_s2,
    input logic                        keybld_range_valid_s3,
    input logic          [   PV_W-1:0] keybld_range_pv_data_s2,
    input logic          [RANGE_N-1:0] keybld_range_mask_s2,
    input kc_range_cfg_t [RANGE_N-1:0] host_keybld_range_cfg
);

  kc_range_cfg_t               range_cfg            [RANGE_N];
  logic          [RANGE_N-1:0] range_keybld_hits_s4;

  logic                        fv_first = 1'b1;
  logic                        fv_valid_s3;
  logic                        fv_loaded = 1'b0;
  logic          [RANGE_N-1:0] fv_expect_c3;
  logic          [RANGE_N-1:0] fv_expect_s3;
  logic          [RANGE_N-1:0] fv_expect_s4;

  for (genvar i = 0; i < RANGE_N; i++) begin : g_cfg
    assign range_cfg[i] = host_keybld_range_cfg[i];
  end

  kc_range_chk u_range_chk (
      .clk                    (clk),
      .keybld_range_valid_s2  (keybld_range_valid_s2),
      .keybld_range_valid_s3  (keybld_range_valid_s3),
      .keybld_range_pv_data_s2(keybld_range_pv_data_s2),
      .keybld_range_mask_s2   (keybld_range_mask_s2),
      .host_keybld_range_cfg  (range_cfg),
      .range_keybld_hits_s4   (range_keybld_hits_s4)
  );

  // the key builder registers its stage 2 valid bit into stage 3
  always_ff @(posedge clk) begin
    fv_first    <= 1'b0;
    fv_valid_s3 <= keybld_range_valid_s2;
  end

  always_comb begin
    assume (keybld_range_valid_s3 == (!fv_first && fv_valid_s3));
  end

  // reference: the 16-bit field starts at the configured byte of the vector rotated left, so it wraps
  always_comb begin
    logic [PV_W-1:0] rotated;
    logic [    15:0] field;
    for (int i = 0; i < RANGE_N; i++) begin
      rotated = (keybld_range_pv_data_s2 << (8 * int'(host_keybld_range_cfg[i].pv_byte)))
          | (keybld_range_pv_data_s2 >> (PV_W - 8 * int'(host_keybld_range_cfg[i].pv_byte)));
      field = rotated[PV_W-1-:16];
      fv_expect_c3[i] = keybld_range_mask_s2[i] && host_keybld_range_cfg[i].enable
          && field >= host_keybld_range_cfg[i].low && field <= host_keybld_range_cfg[i].high;
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_range_valid_s3) begin
      fv_loaded <= 1'b1;
    end
    if (keybld_range_valid_s2) begin
      fv_expect_s3 <= fv_expect_c3;
    end
    if (keybld_range_valid_s3) begin
      fv_expect_s4 <= fv_expect_s3;
    end
  end

  // every lookup gets the hits of its own vector and configuration, held until the next lookup
  a_range_hits :
  assert property (@(posedge clk) !fv_loaded || range_keybld_hits_s4 == fv_expect_s4);

  c_wrapped_hit :
  cover property (@(posedge clk) fv_loaded && range_keybld_hits_s4[0] && $past(
      host_keybld_range_cfg[0].pv_byte, 2
  ) == PV_BYTE_IDX_W'(PV_BYTES - 1));

endmodule
