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

  typedef logic [HASH_W-1:0][EM_KEY_WIDE_W-1:0] crc_matrix_t;

  // the CRC of a fixed-length key is affine in the key bits, so each output bit is the parity of a constant key mask.
  // the masks come from the package function at elaboration and keep every output a balanced xor tree.
  function automatic crc_matrix_t crc_matrix(input logic wide);
    crc_matrix_t              matrix;
    logic        [HASH_W-1:0] offset;
    logic        [HASH_W-1:0] column;
    offset = crc32c_key('0, wide);
    for (int i = 0; i < EM_KEY_WIDE_W; i++) begin
      column = crc32c_key(EM_KEY_WIDE_W'(1) << i, wide) ^ offset;
      for (int j = 0; j < HASH_W; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CrcMatrixNarrow = crc_matrix(1'b0);
  localparam crc_matrix_t CrcMatrixWide = crc_matrix(1'b1);
  localparam logic [HASH_W-1:0] CrcOffsetNarrow = crc32c_key('0, 1'b0);
  localparam logic [HASH_W-1:0] CrcOffsetWide = crc32c_key('0, 1'b1);

  logic [HASH_W-1:0] hash_crc_narrow_c1;
  logic [HASH_W-1:0] hash_crc_wide_c1;
  logic [HASH_W-1:0] hash_mixed_c2      [SEED_N];

  // crc
  always_comb begin
    for (int j = 0; j < HASH_W; j++) begin
      hash_crc_narrow_c1[j] = ^(hash_key & CrcMatrixNarrow[j]) ^ CrcOffsetNarrow[j];
      hash_crc_wide_c1[j]   = ^(hash_key & CrcMatrixWide[j]) ^ CrcOffsetWide[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_crc_valid <= 1'b0;
    end else begin
      hash_crc_valid <= hash_key_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_key_valid) begin
      hash_crc <= hash_key_wide ? hash_crc_wide_c1 : hash_crc_narrow_c1;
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
