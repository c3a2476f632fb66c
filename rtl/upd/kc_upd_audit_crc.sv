module kc_upd_audit_crc
  import kc_upd_audit_pkg::*;
(
    input  logic [AUDIT_LANE_W-1:0] data,
    output logic [            31:0] crc
);

  typedef logic [31:0][AUDIT_LANE_W-1:0] crc_matrix_t;

  // the linear crc is a parity of a constant data mask per output bit, which keeps each bit a balanced xor tree
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t        matrix;
    logic        [31:0] column;
    for (int i = 0; i < AUDIT_LANE_W; i++) begin
      column = audit_crc_linear(AUDIT_LANE_W'(1) << i);
      for (int j = 0; j < 32; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CrcMatrix = crc_matrix();

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      crc[j] = ^(data & CrcMatrix[j]);
    end
  end

endmodule
