module kc_em_hash
  import kc_pkg::*;
#(
    parameter int SEED_N = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                     hash_key_valid,
    input logic                     hash_key_wide,
    input logic [EM_KEY_WIDE_W-1:0] hash_key,
    input logic [       SEED_W-1:0] hash_seed     [SEED_N],

    output logic                       hash_crc_valid,
    output logic          [HASH_W-1:0] hash_crc,
    output logic                       hash_valid,
    output logic          [HASH_W-1:0] hash_mixed    [SEED_N],
    output kc_em_bucket_t              hash_bucket   [SEED_N]
);

  logic [HASH_W-1:0] hash_crc_c1;
  logic [HASH_W-1:0] hash_mixed_c2[SEED_N];

  // crc
  kc_em_crc u_crc (
      .key_wide(hash_key_wide),
      .key     (hash_key),
      .crc     (hash_crc_c1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_crc_valid <= 1'b0;
    end else begin
      hash_crc_valid <= hash_key_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_key_valid) begin
      hash_crc <= hash_crc_c1;
    end
  end

  // seed and mix, with the seeds of the cycle after the key
  always_comb begin
    for (int n = 0; n < SEED_N; n++) begin
      hash_mixed_c2[n] = hash_mix(hash_crc ^ hash_seed[n]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid <= 1'b0;
    end else begin
      hash_valid <= hash_crc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_crc_valid) begin
      hash_mixed <= hash_mixed_c2;
    end
  end

  // bucket
  for (genvar n = 0; n < SEED_N; n++) begin : g_bucket
    assign hash_bucket[n] = em_bucket(hash_mixed[n]);
  end

endmodule
