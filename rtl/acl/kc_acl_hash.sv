module kc_acl_hash
  import kc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      hash_key_valid,
    input logic                      hash_key_wide,
    input logic [ACL_KEY_WIDE_W-1:0] hash_key,

    input kc_acl_group_cfg_t hash_group_cfg[ACL_GROUPS],
    input kc_acl_bank_cfg_t  hash_bank_cfg [ ACL_BANKS],

    output logic                 hash_row_valid[ACL_BANKS],
    output logic [ACL_ROW_W-1:0] hash_row      [ACL_BANKS]
);

  logic [ACL_KEY_WIDE_W-1:0] hash_group_key_c5[ACL_GROUPS];
  logic [        HASH_W-1:0] hash_group_crc_c5[ACL_GROUPS];
  logic [        HASH_W-1:0] hash_group_crc_s5[ACL_GROUPS];
  logic                      hash_valid_s5;
  logic                      hash_wide_s5;
  logic                      hash_read_c6     [ ACL_BANKS];
  logic [     ACL_ROW_W-1:0] hash_row_c6      [ ACL_BANKS];

  // one crc per group, the banks of a group share it
  for (genvar g = 0; g < ACL_GROUPS; g++) begin : g_group
    assign hash_group_key_c5[g] = hash_key & hash_group_cfg[g].mask;

    kc_acl_crc u_crc (
        .key_wide(hash_key_wide),
        .key     (hash_group_key_c5[g]),
        .crc     (hash_group_crc_c5[g])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid_s5 <= 1'b0;
    end else begin
      hash_valid_s5 <= hash_key_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_key_valid) begin
      hash_group_crc_s5 <= hash_group_crc_c5;
      hash_wide_s5      <= hash_key_wide;
    end
  end

  // seed, mix and row per bank
  // a bank is read only when it and its group are valid and the group has the width of the key
  always_comb begin
    logic [ACL_GROUP_IDX_W-1:0] group;
    for (int b = 0; b < ACL_BANKS; b++) begin
      group = hash_bank_cfg[b].group;
      hash_read_c6[b] = hash_valid_s5 && hash_bank_cfg[b].valid && hash_group_cfg[group].valid
          && (hash_group_cfg[group].wide == hash_wide_s5);
      hash_row_c6[b] = ACL_ROW_W'(hash_mix(hash_group_crc_s5[group] ^ hash_bank_cfg[b].seed));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        hash_row_valid[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        hash_row_valid[b] <= hash_read_c6[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hash_valid_s5) begin
      for (int b = 0; b < ACL_BANKS; b++) begin
        hash_row[b] <= hash_row_c6[b];
      end
    end
  end

endmodule
