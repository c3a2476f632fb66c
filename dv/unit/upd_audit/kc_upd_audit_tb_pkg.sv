package kc_upd_audit_tb_pkg;
  import kc_pkg::*;

  localparam int TABLES = 5;
  localparam int ROW_BITS = L2_PIVOTS * L2_PIVOT_W;
  localparam int CW_BITS = ACL_SLOT_W + secded_check_w(ACL_SLOT_W);
  localparam int SLOTS_MAX = 16;

  typedef logic [ROW_BITS-1:0] row_bits_t;
  typedef logic [CW_BITS-1:0] cw_bits_t;

  typedef struct {
    string name;
    int    banks;
    int    rows;
    int    slots;
    int    slot_w;
    int    cw_w;
    int    digest_bytes;
    bit    clearable;
  } table_geom_t;

  function automatic table_geom_t geom(input int t);
    table_geom_t g;
    unique case (t)
      0: g = '{"em", EM_BANKS, EM_ROWS, EM_SLOTS, EM_SLOT_W, 0, 13, 1'b1};
      1: g = '{"l2", L2_BANKS, L2_ROWS, L2_PIVOTS, L2_PIVOT_W, 0, 15, 1'b0};
      2: g = '{"l3", L3_HALVES, L3_ROWS, L3_SLOTS, L3_SLOT_W, 0, 7, 1'b0};
      3: g = '{"vrf", 1, VRF_N, VRF_FAMILIES, VRF_DEF_W, 0, 2, 1'b1};
      default: g = '{"acl", ACL_BANKS, ACL_ROWS, ACL_SLOTS, ACL_SLOT_W, 0, 48, 1'b1};
    endcase
    g.cw_w = g.slot_w + secded_check_w(g.slot_w);
    return g;
  endfunction

  // table-driven crc-32 (zlib), written apart from the design's bit-serial form
  class crc32_ref;
    bit [31:0] table_value[256];

    function new();
      bit [31:0] c;
      for (int n = 0; n < 256; n++) begin
        c = n;
        for (int k = 0; k < 8; k++) begin
          c = c[0] ? (32'hedb88320 ^ (c >> 1)) : (c >> 1);
        end
        table_value[n] = c;
      end
    endfunction

    function bit [31:0] bytes(input byte unsigned data[$]);
      bit [31:0] c;
      c = 32'hffffffff;
      foreach (data[i]) begin
        c = table_value[(c^data[i])&8'hff] ^ (c >> 8);
      end
      return ~c;
    endfunction
  endclass

  // the integer value of the digest fields, most significant byte first
  function automatic void to_bytes(input logic [383:0] value, input int count,
                                   ref byte unsigned data[$]);
    data.delete();
    for (int i = count - 1; i >= 0; i--) begin
      data.push_back(value[8*i+:8]);
    end
  endfunction

  function automatic logic [383:0] fields_of(input int t, input logic [ROW_BITS-1:0] row,
                                             input int slot);
    kc_em_slot_t             em;
    kc_lpm_pivot_t           pivot;
    kc_lpm_route_t           route;
    kc_lpm_vrf_def_t         word;
    kc_acl_slot_t            rule;
    logic            [383:0] value;
    value = '0;
    unique case (t)
      0: begin
        em = row[slot*EM_SLOT_W+:EM_SLOT_W];
        value = {em.wide, em.upper, em.is_static, em.result, em.key};
      end
      1: begin
        pivot = row[slot*L2_PIVOT_W+:L2_PIVOT_W];
        value = {
          pivot.len, pivot.key, pivot.bkt_valid, pivot.bkt, pivot.def_valid, pivot.def_nexthop
        };
      end
      2: begin
        route = row[slot*L3_SLOT_W+:L3_SLOT_W];
        value = {route.len, route.addr, route.nexthop};
      end
      3: begin
        word  = row[slot*VRF_DEF_W+:VRF_DEF_W];
        value = word.cur_nexthop;
      end
      default: begin
        rule  = row[slot*ACL_SLOT_W+:ACL_SLOT_W];
        value = {rule.wide, rule.priority_value, rule.rule_id, rule.action, rule.value};
      end
    endcase
    return value;
  endfunction

  // valid entry, before the error rules
  function automatic bit slot_valid(input int t, input logic [ROW_BITS-1:0] row, input int slot);
    kc_em_slot_t     em;
    kc_lpm_pivot_t   pivot;
    kc_lpm_route_t   route;
    kc_lpm_vrf_def_t word;
    kc_acl_slot_t    rule;
    unique case (t)
      0: begin
        em = row[slot*EM_SLOT_W+:EM_SLOT_W];
        return em.state == ST_VALID;
      end
      1: begin
        pivot = row[slot*L2_PIVOT_W+:L2_PIVOT_W];
        return pivot.valid;
      end
      2: begin
        route = row[slot*L3_SLOT_W+:L3_SLOT_W];
        return route.state == ST_VALID;
      end
      3: begin
        word = row[slot*VRF_DEF_W+:VRF_DEF_W];
        return word.cur_valid;
      end
      default: begin
        rule = row[slot*ACL_SLOT_W+:ACL_SLOT_W];
        return rule.state == ST_VALID;
      end
    endcase
  endfunction

  function automatic bit em_pair_half(input logic [ROW_BITS-1:0] row, input int slot);
    kc_em_slot_t em;
    em = row[slot*EM_SLOT_W+:EM_SLOT_W];
    return em.wide && (em.state != ST_EMPTY);
  endfunction

endpackage
