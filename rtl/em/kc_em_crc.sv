module kc_em_crc
  import kc_pkg::*;
(
    input  logic                     key_wide,
    input  logic [EM_KEY_WIDE_W-1:0] key,
    output logic [       HASH_W-1:0] crc
);

  typedef logic [HASH_W-1:0][EM_KEY_WIDE_W-1:0] crc_matrix_t;

  // the crc of a fixed-length key is affine in the key bits, so each output bit is the parity of a constant key
  // mask. the masks come from the package function at elaboration and keep every output a balanced xor tree.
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

  logic [HASH_W-1:0] crc_narrow;
  logic [HASH_W-1:0] crc_wide;

  always_comb begin
    for (int j = 0; j < HASH_W; j++) begin
      crc_narrow[j] = ^(key & CrcMatrixNarrow[j]) ^ CrcOffsetNarrow[j];
      crc_wide[j]   = ^(key & CrcMatrixWide[j]) ^ CrcOffsetWide[j];
    end
  end

  assign crc = key_wide ? crc_wide : crc_narrow;

endmodule
