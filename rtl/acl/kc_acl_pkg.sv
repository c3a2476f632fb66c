package kc_acl_pkg;
  import kc_pkg::*;

  localparam int ACL_SLOT_CW_W = ACL_SLOT_W + secded_check_w(ACL_SLOT_W);
  localparam int ACL_RANK_W = 1 + ACL_PRIO_W + RULE_ID_W;

  // stored codewords of one row, as the maintenance port returns them
  typedef logic [ACL_SLOTS-1:0][ACL_SLOT_CW_W-1:0] kc_acl_row_cw_t;

  // a hit outranks a miss, then higher priority, then lower rule id
  function automatic logic [ACL_RANK_W-1:0] acl_rank(input logic hit,
                                                     input logic [ACL_PRIO_W-1:0] priority_value,
                                                     input logic [RULE_ID_W-1:0] rule_id);
    return {hit, priority_value, ~rule_id};
  endfunction

endpackage
