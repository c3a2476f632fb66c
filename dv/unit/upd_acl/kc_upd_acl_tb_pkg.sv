package kc_upd_acl_tb_pkg;
  import kc_pkg::*;

  localparam logic [31:0] TB_CRC_POLY = 32'h82f6_3b78;
  localparam logic [31:0] TB_SEED_STEP = 32'h9e37_79b9;
  localparam int TB_NARROW_BYTES = ACL_KEY_NARROW_W / 8;
  localparam int TB_WIDE_BYTES = ACL_KEY_WIDE_W / 8;

  typedef struct {
    bit                        wide;
    logic [ACL_PRIO_W-1:0]     priority_value;
    logic [RULE_ID_W-1:0]      rule_id;
    logic [ACL_ACTION_W-1:0]   action;
    logic [ACL_KEY_WIDE_W-1:0] value;
    logic [ACL_KEY_WIDE_W-1:0] mask;
  } tb_rule_t;

  // where the model puts or finds a copy
  typedef struct {
    bit overflow;
    int bank;
    int row;
    int slot;
    int index;
  } tb_loc_t;

  // outcome of one command as the specification decides it
  typedef struct {
    kc_rcode_e code;
    bit        change;
    bit        add_valid;
    bit        add_new;
    tb_loc_t   add_loc;
    bit        old_valid;
    bit        old_empty;
    tb_loc_t   old_loc;
    int        log_rows;
    int        log_first;
    int        log_second;
  } tb_plan_t;

  // bit-serial crc-32c of the 20 or 40 bytes of a value, byte 0 first
  function automatic logic [31:0] tb_crc(input logic [ACL_KEY_WIDE_W-1:0] value, input bit wide);
    logic [31:0] crc;
    logic [ 7:0] data_byte;
    int          bytes;
    crc   = 32'hffff_ffff;
    bytes = wide ? TB_WIDE_BYTES : TB_NARROW_BYTES;
    for (int i = 0; i < bytes; i++) begin
      data_byte = value[8*(bytes-1-i)+:8];
      for (int k = 0; k < 8; k++) begin
        if (crc[0] ^ data_byte[k]) begin
          crc = (crc >> 1) ^ TB_CRC_POLY;
        end else begin
          crc = crc >> 1;
        end
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] tb_mix(input logic [31:0] x);
    logic [3:0] table_value[16] = '{
        4'hc,
        4'h5,
        4'h6,
        4'hb,
        4'h9,
        4'h0,
        4'ha,
        4'hd,
        4'h3,
        4'he,
        4'hf,
        4'h8,
        4'h4,
        4'h7,
        4'h1,
        4'h2
    };
    logic [31:0] y;
    for (int n = 0; n < 8; n++) begin
      y[4*n+:4] = table_value[x[4*n+:4]];
    end
    return y ^ {y[24:0], y[31:25]} ^ {y[12:0], y[31:13]};
  endfunction

  function automatic logic [31:0] tb_bank_seed(input logic [31:0] base, input int bank);
    return tb_mix(base ^ (32'(bank) * TB_SEED_STEP));
  endfunction

  function automatic int tb_row(input logic [ACL_KEY_WIDE_W-1:0] value, input bit wide,
                                input logic [31:0] seed);
    logic [31:0] mixed;
    mixed = tb_mix(tb_crc(value, wide) ^ seed);
    return int'(mixed[ACL_ROW_W-1:0]);
  endfunction

  // banks in proportion to planned rules, one each first
  function automatic void tb_bank_counts(input int rules[], output int banks[]);
    int best;
    banks = new[rules.size()];
    foreach (banks[g]) banks[g] = 1;
    for (int left = ACL_BANKS - rules.size(); left > 0; left--) begin
      best = 0;
      for (int g = 1; g < rules.size(); g++) begin
        if (longint'(rules[g]) * banks[best] > longint'(rules[best]) * banks[g]) best = g;
      end
      banks[best]++;
    end
  endfunction

  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function int below(int n);
      return int'(next() % 64'(n));
    endfunction

    function logic [ACL_KEY_WIDE_W-1:0] bits320();
      logic [ACL_KEY_WIDE_W-1:0] v;
      for (int k = 0; k < ACL_KEY_WIDE_W / 64; k++) v[64*k+:64] = next();
      return v;
    endfunction

    // field-like mask: whole bytes, prefixes and wildcards
    function logic [ACL_KEY_WIDE_W-1:0] mask(bit wide);
      logic [ACL_KEY_WIDE_W-1:0] m;
      logic [7:0] prefixes[7] = '{8'h80, 8'hc0, 8'he0, 8'hf0, 8'hf8, 8'hfc, 8'hfe};
      int bytes;
      int pick;
      int set_bits;
      bytes = wide ? TB_WIDE_BYTES : TB_NARROW_BYTES;
      do begin
        m = '0;
        set_bits = 0;
        for (int i = 0; i < bytes; i++) begin
          pick = below(100);
          m[8*i+:8] = (pick < 45) ?
              8'hff : (pick < 80) ? 8'h00 : (pick < 92) ? prefixes[below(7)] : 8'(next());
          set_bits += $countones(m[8*i+:8]);
        end
      end while (set_bits < 24);
      return m;
    endfunction
  endclass

endpackage
