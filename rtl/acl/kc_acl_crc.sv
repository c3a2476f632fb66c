module kc_acl_crc
  import kc_pkg::*;
  import kc_acl_pkg::*;
(
    input  logic                      key_wide,
    input  logic [ACL_KEY_WIDE_W-1:0] key,
    output logic [        HASH_W-1:0] crc
);

  typedef logic [HASH_W-1:0][ACL_KEY_WIDE_W-1:0] crc_matrix_t;

  // the crc is affine in the key bits, so each output bit is the parity of a constant key mask plus a constant.
  // a narrow key is the low half of a wide key whose upper bytes are zero: both widths share the wide matrix and
  // differ only in the constant, so the key must arrive with its upper half cleared.
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t              matrix;
    logic        [HASH_W-1:0] offset;
    logic        [HASH_W-1:0] column;
    offset = crc32c_acl_key('0, 1'b1);
    for (int i = 0; i < ACL_KEY_WIDE_W; i++) begin
      column = crc32c_acl_key(ACL_KEY_WIDE_W'(1) << i, 1'b1) ^ offset;
      for (int j = 0; j < HASH_W; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CrcMatrix = crc_matrix();
  localparam logic [HASH_W-1:0] CrcOffsetNarrow = crc32c_acl_key('0, 1'b0);
  localparam logic [HASH_W-1:0] CrcOffsetWide = crc32c_acl_key('0, 1'b1);

  always_comb begin
    for (int j = 0; j < HASH_W; j++) begin
      crc[j] = ^(key & CrcMatrix[j]) ^ (key_wide ? CrcOffsetWide[j] : CrcOffsetNarrow[j]);
    end
  end

endmodule
