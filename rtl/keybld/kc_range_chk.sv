module kc_range_chk
  import kc_pkg::*;
(
    input logic clk,

    input logic                        keybld_range_valid_s2,
    input logic                        keybld_range_valid_s3,
    input logic          [   PV_W-1:0] keybld_range_pv_data_s2,
    input logic          [RANGE_N-1:0] keybld_range_mask_s2,
    input kc_range_cfg_t               host_keybld_range_cfg  [RANGE_N],

    output logic [RANGE_N-1:0] range_keybld_hits_s4
);

  logic [        7:0]                    range_pv_byte_s2   [PV_BYTES];
  logic [RANGE_N-1:0][PV_BYTE_IDX_W-1:0] range_next_byte_c3;
  logic [RANGE_N-1:0][RANGE_FIELD_W-1:0] range_field_c3;

  logic [RANGE_N-1:0]                    range_enable_s3;
  logic [RANGE_N-1:0][RANGE_FIELD_W-1:0] range_low_s3;
  logic [RANGE_N-1:0][RANGE_FIELD_W-1:0] range_high_s3;
  logic [RANGE_N-1:0][RANGE_FIELD_W-1:0] range_field_s3;
  logic [RANGE_N-1:0]                    range_mask_s3;
  logic [RANGE_N-1:0]                    range_hit_c4;

  for (genvar n = 0; n < PV_BYTES; n++) begin : g_pv_byte
    assign range_pv_byte_s2[n] = keybld_range_pv_data_s2[PV_W-1-8*n-:8];
  end

  // field select, wrapping past the last byte
  always_comb begin
    for (int i = 0; i < RANGE_N; i++) begin
      range_next_byte_c3[i] = host_keybld_range_cfg[i].pv_byte + PV_BYTE_IDX_W'(1'b1);
      range_field_c3[i] = {
        range_pv_byte_s2[host_keybld_range_cfg[i].pv_byte], range_pv_byte_s2[range_next_byte_c3[i]]
      };
    end
  end

  // whole config sampled with the field
  always_ff @(posedge clk) begin
    if (keybld_range_valid_s2) begin
      for (int i = 0; i < RANGE_N; i++) begin
        range_enable_s3[i] <= host_keybld_range_cfg[i].enable;
        range_low_s3[i]    <= host_keybld_range_cfg[i].low;
        range_high_s3[i]   <= host_keybld_range_cfg[i].high;
      end
      range_field_s3 <= range_field_c3;
      range_mask_s3  <= keybld_range_mask_s2;
    end
  end

  // compare
  always_comb begin
    for (int i = 0; i < RANGE_N; i++) begin
      range_hit_c4[i] = range_enable_s3[i]
          && (range_field_s3[i] >= range_low_s3[i])
          && (range_field_s3[i] <= range_high_s3[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_range_valid_s3) begin
      range_keybld_hits_s4 <= range_hit_c4 & range_mask_s3;
    end
  end

endmodule
