package kc_acl_pkg;
  import kc_pkg::*;

  localparam int ACL_SLOT_CW_W = ACL_SLOT_W + secded_check_w(ACL_SLOT_W);
  localparam int ACL_RANK_W = 1 + ACL_PRIO_W + RULE_ID_W;

  localparam int ACL_KEY_NARROW_HASH_BYTES = ACL_KEY_NARROW_W / 8;
  localparam int ACL_KEY_WIDE_HASH_BYTES = ACL_KEY_WIDE_W / 8;

  // stored codewords of one row, as the maintenance port returns them
  typedef logic [ACL_SLOTS-1:0][ACL_SLOT_CW_W-1:0] kc_acl_row_cw_t;

  // a hit outranks a miss, then higher priority, then lower rule id
  function automatic logic [ACL_RANK_W-1:0] acl_rank(input logic hit,
                                                     input logic [ACL_PRIO_W-1:0] priority_value,
                                                     input logic [RULE_ID_W-1:0] rule_id);
    return {hit, priority_value, ~rule_id};
  endfunction

  // crc-32c of the masked key bytes, byte 0 the most significant, as crc32c_key does for em keys
  function automatic logic [HASH_W-1:0] crc32c_acl_key(input logic [ACL_KEY_WIDE_W-1:0] key,
                                                       input logic wide);
    logic [HASH_W-1:0] crc;
    logic [       7:0] data_byte;
    int                nbytes;
    crc = 32'hffff_ffff;
    nbytes = wide ? ACL_KEY_WIDE_HASH_BYTES : ACL_KEY_NARROW_HASH_BYTES;
    for (int b = 0; b < ACL_KEY_WIDE_HASH_BYTES; b++) begin
      if (b < nbytes) begin
        data_byte = key[8*(nbytes-1-b)+:8];
        crc = crc ^ {24'd0, data_byte};
        for (int i = 0; i < 8; i++) begin
          crc = crc[0] ? ((crc >> 1) ^ CRC32C_POLY_REFLECTED) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

endpackage
