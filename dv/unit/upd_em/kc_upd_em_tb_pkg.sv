package kc_upd_em_tb_pkg;

  import kc_pkg::*;

  localparam int STASH_OVERFLOW_N = STASH_N - STASH_MOVE_RESERVE;
  localparam logic [7:0] FILLER_TOP = 8'hff;

  // {wide, key}
  typedef logic [EM_KEY_WIDE_W:0] tb_key_t;

  typedef struct packed {
    logic [EM_RESULT_W-1:0] result;
    logic                   is_static;
  } tb_value_t;

  typedef logic [AXIS_DATA_W:0] tb_beat_t;

  // xorshift64*, so a run depends on its seed only
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'h1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned below(int unsigned n);
      return int'(next() % longint'(n));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [EM_KEY_WIDE_W-1:0] key(bit wide);
      logic [EM_KEY_WIDE_W-1:0] k;
      k = {next(), next(), next()};
      if (!wide) k[EM_KEY_WIDE_W-1:EM_KEY_NARROW_W] = '0;
      return k;
    endfunction
  endclass

  // table-driven crc-32c over the key bytes, most significant byte first
  function automatic logic [31:0] tb_crc_table(int unsigned index);
    logic [31:0] c;
    c = 32'(index);
    for (int i = 0; i < 8; i++) c = c[0] ? ((c >> 1) ^ 32'h82f6_3b78) : (c >> 1);
    return c;
  endfunction

  function automatic logic [31:0] tb_crc32c(logic [EM_KEY_WIDE_W-1:0] key, bit wide);
    logic [31:0] crc;
    int          bytes;
    bytes = wide ? 18 : 9;
    crc   = 32'hffff_ffff;
    for (int i = bytes - 1; i >= 0; i--) begin
      crc = (crc >> 8) ^ tb_crc_table(int'((crc[7:0] ^ key[8*i+:8])));
    end
    return ~crc;
  endfunction

  localparam logic [3:0] TB_SBOX[16] = '{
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

  function automatic logic [31:0] tb_mix(logic [31:0] x);
    logic [31:0] s;
    for (int n = 0; n < 8; n++) s[4*n+:4] = TB_SBOX[x[4*n+:4]];
    return s ^ ((s << 7) | (s >> 25)) ^ ((s << 19) | (s >> 13));
  endfunction

  function automatic bit tb_visible(kc_state_e state, logic tag, logic parity);
    case (state)
      ST_VALID: return 1'b1;
      ST_PEND_ADD: return tag == parity;
      ST_PEND_DEL: return tag != parity;
      default: return 1'b0;
    endcase
  endfunction

  // an empty entry is compared by state only, and the tag of a settled entry is free
  function automatic bit tb_stash_same(kc_stash_entry_t a, kc_stash_entry_t b);
    if (a.state != b.state) return 1'b0;
    if (a.state == ST_EMPTY) return 1'b1;
    return ((a.state != ST_VALID) ? (a.tag == b.tag) : 1'b1) && (a.wide == b.wide) &&
        (a.is_static == b.is_static) && (a.move_copy == b.move_copy) && (a.result == b.result) &&
        (a.key == b.key);
  endfunction

  class tb_cmd;
    logic     [              7:0] opcode;
    logic     [              7:0] flags;
    logic     [             15:0] cookie;
    logic     [             31:0] arg;
    logic     [EM_KEY_WIDE_W-1:0] key;
    bit                           wide;
    bit                           is_static;
    logic     [  EM_RESULT_W-1:0] result;
    bit                           malformed;
    string                        label;
    tb_beat_t                     beats     [$];

    function void build_em(kc_opcode_e op, bit w, bit st, logic [EM_RESULT_W-1:0] res,
                           logic [EM_KEY_WIDE_W-1:0] k, logic [15:0] ck);
      opcode    = op;
      wide      = w;
      is_static = st;
      result    = res;
      key       = k;
      cookie    = ck;
      flags     = {6'b0, st, w};
      arg       = {8'b0, res};
      malformed = 1'b0;
      label     = (op == OP_EM_DELETE) ? "delete" : "insert";
      beats.delete();
      beats.push_back({1'b0, opcode, flags, cookie, arg});
      beats.push_back({1'b0, k[63:0]});
      if (w) begin
        beats.push_back({1'b0, k[127:64]});
        beats.push_back({1'b1, 48'b0, k[143:128]});
      end else begin
        beats.push_back({1'b1, 56'b0, k[71:64]});
      end
    endfunction

    function void build_txn(kc_opcode_e op, bit aon, logic [15:0] ck);
      opcode    = op;
      flags     = {7'b0, aon};
      cookie    = ck;
      arg       = '0;
      key       = '0;
      wide      = 1'b0;
      malformed = 1'b0;
      label     = (op == OP_BEGIN) ? "begin" : (op == OP_COMMIT) ? "commit" : "abort";
      beats.delete();
      beats.push_back({1'b1, opcode, flags, cookie, arg});
    endfunction

    // lpm or acl command for the scripted engine; arg holds the script
    function void build_engine(kc_opcode_e op, bit w, logic [31:0] script, int body,
                               logic [63:0] base, logic [15:0] ck);
      opcode    = op;
      flags     = {7'b0, w};
      cookie    = ck;
      arg       = script;
      key       = '0;
      wide      = 1'b0;
      malformed = 1'b0;
      label     = "engine";
      beats.delete();
      beats.push_back({(body == 0), opcode, flags, cookie, arg});
      for (int i = 1; i <= body; i++) begin
        beats.push_back({(i == body), (i == 1) ? base : {base[31:0], 16'(i), 16'(ck)}});
      end
    endfunction

    // audit for the scripted stand-in: arg[11:8] is the code it answers
    function void build_audit(kc_rcode_e answer, logic [63:0] range, logic [15:0] ck);
      opcode    = OP_AUDIT;
      flags     = '0;
      cookie    = ck;
      arg       = {20'b0, 4'(answer), 8'b0};
      key       = '0;
      key[63:0] = range;
      wide      = 1'b0;
      malformed = 1'b0;
      label     = "audit";
      beats.delete();
      beats.push_back({1'b0, opcode, flags, cookie, arg});
      beats.push_back({1'b1, range});
    endfunction

    function void build_rehash(bit way, logic [31:0] seed, logic [15:0] ck);
      opcode    = OP_REHASH;
      flags     = {7'b0, way};
      cookie    = ck;
      arg       = seed;
      key       = '0;
      wide      = 1'b0;
      malformed = 1'b0;
      label     = "rehash";
      beats.delete();
      beats.push_back({1'b1, opcode, flags, cookie, arg});
    endfunction
  endclass

  class tb_expect;
    tb_cmd                               cmd;
    kc_rcode_e                           code;
    logic            [      EPOCH_W-1:0] epoch_before;
    logic            [      EPOCH_W-1:0] epoch_after;
    bit                                  commit;
    int                                  em_count;
    int                                  rows;
    int                                  stash_writes;
    bit                                  observe;
    bit                                  observe_failed;
    bit                                  skip_phys;
    bit                                  has_cands;
    logic            [EM_BANK_IDX_W-1:0] cand_bank      [EM_CAND];
    logic            [     EM_ROW_W-1:0] cand_row       [EM_CAND];
    bit                                  cand_gen       [EM_CAND];
    bit                                  rh_moved;
    bit                                  old_present;
    tb_value_t                           old_value;
    bit                                  new_present;
    tb_value_t                           new_value;
    bit                                  old_in_stash;
    int                                  old_lane;
    int                                  old_slot;
    int                                  old_stash_idx;
    bit                                  placed;
    bit                                  new_in_stash;
    int                                  new_lane;
    int                                  new_slot;
    int                                  new_stash_idx;
    kc_em_slot_t                         rows_after     [EM_CAND] [EM_SLOTS];
    kc_stash_entry_t                     stash_after    [STASH_N];
    // cuckoo chain
    bit                                  chain;
    bit                                  compact;
    bit                                  rolled_back;
    int                                  displaced;
    int                                  row_writes;
    // row and mover slots of each move in order, and every mover from the new key on
    int                                  chain_bank     [      $];
    int                                  chain_row      [      $];
    logic            [     EM_SLOTS-1:0] chain_mask     [      $];
    tb_key_t                             chain_mover    [      $];
    // transactions
    bit                                  in_txn;
    bit                                  engine;
    int                                  space_before;
    kc_txn_row_t                         eng_rows       [      $];
    bit                                  eng_abort;
    bit                                  open_after;
    bit                                  aborted;
    bit                                  rewrite;
    bit                                  clear_pending;
    // receipt beats after the header
    logic            [  AXIS_DATA_W-1:0] tail           [      $];
    bit                                  readd;
    tb_key_t                             moved_key      [      $];
    tb_value_t                           moved_value    [      $];
    // an aged delete answers with a notice instead of a receipt
    bit                                  aged;
    bit              [             15:0] info;
  endclass

  // a row handed to a scripted engine by the settle or abort walk
  typedef struct {
    kc_txn_row_t row;
    bit          abort;
  } tb_settled_t;

  // committed value of a key that the open transaction has touched
  typedef struct {
    bit        present;
    tb_value_t value;
  } tb_undo_value_t;

  // one slot write of a chain, for the rollback
  typedef struct {
    int          bank;
    int          row;
    int          slot;
    kc_em_slot_t old;
  } tb_undo_t;

  class tb_model;
    kc_em_slot_t                   slot          [EM_BANKS] [EM_ROWS][EM_SLOTS];
    bit                            poison        [EM_BANKS] [EM_ROWS][EM_SLOTS];
    kc_stash_entry_t               stash         [ STASH_N];
    tb_value_t                     live          [tb_key_t];
    tb_value_t                     filler        [tb_key_t];
    int                            log_depth;
    logic            [EPOCH_W-1:0] epoch;
    int                            em_count;
    logic            [       31:0] seed_a;
    logic            [       31:0] seed_b;
    int                            errors;
    logic            [       15:0] lfsr;
    int                            bound;
    // rehash state, as the engine holds it between commands
    bit                            gen_a;
    bit                            gen_b;
    bit                            rh_active;
    bit                            rh_paused;
    bit                            rh_way;
    logic            [       31:0] rh_seed;
    int                            rh_cursor;
    logic            [       15:0] rh_cookie;
    int                            rh_copies;
    int                            rh_undone;
    int                            rh_fail_bank  [       2];
    int                            rh_fail_row;
    // open transaction: live is its view, live_undo keeps the committed values it replaced
    bit                            txn_open;
    bit                            txn_aon;
    bit                            txn_failed;
    bit                            txn_changed;
    bit                            txn_em_delete;
    int                            txn_delta;
    int                            log_used;
    int                            log_bank      [       $];
    int                            log_row       [       $];
    kc_txn_row_t                   eng_log       [       $];
    bit                            lpm_present;
    bit                            acl_present;
    bit                            audit_present;
    tb_undo_value_t                live_undo     [tb_key_t];

    function new(int depth);
      log_depth     = depth;
      epoch         = '0;
      em_count      = 0;
      seed_a        = EM_SEED_A_RESET;
      seed_b        = EM_SEED_B_RESET;
      errors        = 0;
      lfsr          = 16'hace1;
      bound         = CUCKOO_BOUND_MAX;
      gen_a         = 1'b0;
      gen_b         = 1'b0;
      rh_active     = 1'b0;
      rh_paused     = 1'b0;
      rh_way        = 1'b0;
      rh_seed       = '0;
      rh_cursor     = 0;
      rh_cookie     = '0;
      rh_copies     = 0;
      rh_undone     = 0;
      txn_open      = 1'b0;
      txn_aon       = 1'b0;
      txn_failed    = 1'b0;
      txn_changed   = 1'b0;
      txn_em_delete = 1'b0;
      txn_delta     = 0;
      log_used      = 0;
      lpm_present   = 1'b0;
      acl_present   = 1'b0;
      audit_present = 1'b0;
      foreach (slot[b, r, s]) begin
        slot[b][r][s]   = '0;
        poison[b][r][s] = 1'b0;
      end
      foreach (stash[i]) stash[i] = '0;
    endfunction

    function void cands(logic [EM_KEY_WIDE_W-1:0] key, bit wide,
                        output logic [EM_BANK_IDX_W-1:0] bank[EM_CAND],
                        output logic [EM_ROW_W-1:0] row[EM_CAND]);
      logic [31:0] crc;
      logic [31:0] mixed;
      crc = tb_crc32c(key, wide);
      for (int way = 0; way < 2; way++) begin
        mixed = tb_mix(crc ^ ((way == 0) ? seed_a : seed_b));
        // cursor rule of the rehash
        if (rh_active && (int'(rh_way) == way) && (int'(mixed[9:0]) < rh_cursor)) begin
          mixed = tb_mix(crc ^ rh_seed);
        end
        row[2*way] = mixed[9:0];
        row[2*way+1] = mixed[9:0];
        bank[2*way] = {way[0], mixed[11:10]};
        bank[2*way+1] = {way[0], mixed[11:10] ^ {mixed[12], 1'b1}};
      end
    endfunction

    // generation a key's entry carries in the given way
    function bit key_gen(logic [EM_KEY_WIDE_W-1:0] key, bit wide, int way);
      logic [31:0] mixed;
      bit          gen;
      gen = (way == 0) ? gen_a : gen_b;
      if (!rh_active || (int'(rh_way) != way)) return gen;
      mixed = tb_mix(tb_crc32c(key, wide) ^ ((way == 0) ? seed_a : seed_b));
      return (int'(mixed[9:0]) < rh_cursor) ? !gen : gen;
    endfunction

    function kc_em_slot_t make_slot(logic [EM_KEY_WIDE_W-1:0] key, bit wide, bit upper,
                                    tb_value_t value);
      kc_em_slot_t s;
      s           = '0;
      s.state     = ST_VALID;
      s.wide      = wide;
      s.upper     = upper;
      s.is_static = value.is_static;
      s.result    = value.result;
      s.key       = (wide && !upper) ? key[143:72] : key[71:0];
      return s;
    endfunction

    function kc_stash_entry_t make_stash(logic [EM_KEY_WIDE_W-1:0] key, bit wide, tb_value_t value);
      kc_stash_entry_t e;
      e           = '0;
      e.state     = ST_VALID;
      e.wide      = wide;
      e.is_static = value.is_static;
      e.result    = value.result;
      e.key       = key;
      return e;
    endfunction

    // as the open transaction sees it: its own pending-adds are there, its pending-deletes are not
    function bit slot_match(kc_em_slot_t s, logic [EM_KEY_WIDE_W-1:0] key, bit wide, bit upper,
                            bit gen);
      return tb_visible(s.state, s.tag, !epoch[0]) && (s.gen == gen) && (s.wide == wide) &&
          (s.upper == upper) && (s.key == ((wide && !upper) ? key[143:72] : key[71:0]));
    endfunction

    function bit is_free(int b, int r, int s);
      return (slot[b][r][s].state == ST_EMPTY) && !poison[b][r][s];
    endfunction

    function bit is_valid(int b, int r, int s);
      return (slot[b][r][s].state == ST_VALID) && !poison[b][r][s];
    endfunction

    // placement rule with compaction; pos is the slot or pair start, compact moves 2/3 into 0/1
    function int fit(logic [EM_BANK_IDX_W-1:0] bank[EM_CAND], logic [EM_ROW_W-1:0] row[EM_CAND],
                     bit wide, output int pos, output bit compact);
      int best;
      int best_free;
      best = -1;
      best_free = -1;
      pos = 0;
      compact = 1'b0;
      for (int c = 0; c < EM_CAND; c++) begin
        int free;
        bit f    [EM_SLOTS];
        bit pair;
        bit comp;
        bit room;
        int from;
        free = 0;
        for (int s = 0; s < EM_SLOTS; s++) begin
          f[s] = is_free(bank[c], row[c], s);
          free += int'(f[s]);
        end
        pair = (f[0] && f[1]) || (f[2] && f[3]);
        from = f[2] ? 3 : 2;
        comp = (free >= 2) && !pair && is_valid(bank[c], row[c], from) &&
            !slot[bank[c]][row[c]][from].wide;
        room = wide ? (pair || comp) : (free > 0);
        if (room && (free > best_free)) begin
          best = c;
          best_free = free;
          compact = wide && !pair;
          if (wide) pos = (f[0] && f[1]) ? 0 : 2;
          else pos = f[0] ? 0 : f[1] ? 1 : f[2] ? 2 : 3;
        end
      end
      return best;
    endfunction

    function void put(int b, int r, int pos, bit compact, logic [EM_KEY_WIDE_W-1:0] key, bit wide,
                      tb_value_t value, kc_state_e state, logic tag, ref tb_undo_t undo[$]);
      bit gen;
      gen = key_gen(key, wide, b / EM_BANKS_PER_WAY);
      if (compact) begin
        int from;
        int to;
        from = is_free(b, r, 2) ? 3 : 2;
        to   = is_free(b, r, 0) ? 0 : 1;
        set(b, r, to, slot[b][r][from], undo);
      end
      if (wide) begin
        set(b, r, pos, make_slot(key, 1'b1, 1'b0, value), undo);
        set(b, r, pos + 1, make_slot(key, 1'b1, 1'b1, value), undo);
        slot[b][r][pos].state = state;
        slot[b][r][pos+1].state = state;
        slot[b][r][pos].tag = tag;
        slot[b][r][pos+1].tag = tag;
        slot[b][r][pos].gen = gen;
        slot[b][r][pos+1].gen = gen;
      end else begin
        set(b, r, pos, make_slot(key, 1'b0, 1'b0, value), undo);
        slot[b][r][pos].state = state;
        slot[b][r][pos].tag   = tag;
        slot[b][r][pos].gen   = gen;
      end
    endfunction

    function void set(int b, int r, int s, kc_em_slot_t value, ref tb_undo_t undo[$]);
      undo.push_back('{bank: b, row: r, slot: s, old: slot[b][r][s]});
      slot[b][r][s] = value;
    endfunction

    function void step_lfsr();
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    endfunction

    function bit eligible(int b, int r, int s, bit mover_wide);
      if (!is_valid(b, r, s)) return 1'b0;
      if (!mover_wide) return !slot[b][r][s].wide || is_valid(b, r, s ^ 1);
      return slot[b][r][s].wide ? is_valid(b, r, s ^ 1) : is_free(b, r, s ^ 1);
    endfunction

    // random-walk cuckoo chain for a new key; returns 1 when the key sits in a bucket
    function bit chain(tb_expect e, logic [EM_KEY_WIDE_W-1:0] key, bit wide, tb_value_t value);
      logic      [EM_KEY_WIDE_W-1:0] m_key;
      bit                            m_wide;
      tb_value_t                     m_value;
      bit                            m_new;
      int                            origin;
      int                            depth;
      logic      [EM_BANK_IDX_W-1:0] mb      [EM_CAND];
      logic      [     EM_ROW_W-1:0] mr      [EM_CAND];
      tb_undo_t                      undo    [      $];
      m_key   = key;
      m_wide  = wide;
      m_value = value;
      m_new   = 1'b1;
      origin  = -1;
      depth   = 0;
      e.chain = 1'b1;
      e.chain_mover.push_back({wide, key});
      forever begin
        int pos;
        bit compact;
        int c;
        int start;
        int vl;
        int vs;
        cands(m_key, m_wide, mb, mr);
        if (!m_new) begin
          c = fit(mb, mr, m_wide, pos, compact);
          if (c >= 0) begin
            put(mb[c], mr[c], pos, compact, m_key, m_wide, m_value, ST_VALID, 1'b0, undo);
            e.row_writes++;
            return 1'b1;
          end
          if (depth == bound) break;
        end

        // victim search
        start = int'(lfsr[1:0]);
        if (start == origin) start = start ^ {lfsr[2], 1'b1};
        vl = -1;
        vs = -1;
        for (int k = 0; (k < EM_CAND) && (vl < 0); k++) begin
          int l;
          l = (start + k) % EM_CAND;
          if (l == origin) continue;
          for (int j = 0; (j < EM_SLOTS) && (vl < 0); j++) begin
            int s;
            s = m_wide ? (2 * (int'(lfsr[4]) ^ (j / 2)) + (j % 2)) : ((int'(lfsr[5:4]) + j) % 4);
            if (eligible(mb[l], mr[l], s, m_wide)) begin
              vl = l;
              vs = s;
            end
          end
        end
        if (vl < 0) begin
          if (m_new) return 1'b0;
          break;
        end
        step_lfsr();

        // displacement
        begin
          int b;
          int r;
          kc_em_slot_t v;
          logic [EM_KEY_WIDE_W-1:0] v_key;
          tb_value_t v_value;
          int even;
          int place;
          b = mb[vl];
          r = mr[vl];
          v = slot[b][r][vs];
          even = vs & 2;
          v_key = v.wide ? {slot[b][r][even].key, slot[b][r][even+1].key} : {72'(0), v.key};
          v_value = '{result: v.result, is_static: v.is_static};
          if (v.wide) begin
            set(b, r, even, '0, undo);
            set(b, r, even + 1, '0, undo);
          end else begin
            set(b, r, vs, '0, undo);
          end
          place = m_wide ? even : (v.wide ? even : vs);
          put(b, r, place, 1'b0, m_key, m_wide, m_value, m_new ? ST_PEND_ADD : ST_VALID,
              m_new ? !epoch[0] : 1'b0, undo);
          e.row_writes++;
          e.stash_writes += 2;
          e.displaced++;
          e.chain_bank.push_back(b);
          e.chain_row.push_back(r);
          e.chain_mask.push_back(m_wide ? (EM_SLOTS'(3) << place) : (EM_SLOTS'(1) << place));
          e.chain_mover.push_back({v.wide, v_key});
          if (m_new) begin
            e.new_lane = vl;
            e.new_slot = place;
          end
          depth++;
          m_key   = v_key;
          m_wide  = v.wide;
          m_value = v_value;
          m_new   = 1'b0;
          cands(m_key, m_wide, mb, mr);
          origin = -1;
          for (int l = 0; l < EM_CAND; l++) begin
            if ((mb[l] == b[EM_BANK_IDX_W-1:0]) && (mr[l] == r[EM_ROW_W-1:0])) origin = l;
          end
          // backdoor fillers may sit outside their own buckets, where no lookup finds them
          if (origin >= 0) begin
            e.moved_key.push_back({v.wide, v_key});
            e.moved_value.push_back(v_value);
          end
        end
      end

      // rollback, one write per displacement, and a copy of every entry but the new key
      while (undo.size() > 0) begin
        tb_undo_t u;
        u = undo.pop_back();
        slot[u.bank][u.row][u.slot] = u.old;
      end
      e.row_writes += depth;
      e.stash_writes += 2 * (depth - 1);
      e.rolled_back = 1'b1;
      e.new_lane = -1;
      return 1'b0;
    endfunction

    function bit row_poisoned(logic [EM_BANK_IDX_W-1:0] b, logic [EM_ROW_W-1:0] r);
      return poison[b][r][0] || poison[b][r][1] || poison[b][r][2] || poison[b][r][3];
    endfunction

    // committed view of a key, for lookups while a transaction is open
    function void committed(tb_key_t k, output bit present, output tb_value_t value);
      value = '0;
      if (live_undo.exists(k)) begin
        present = live_undo[k].present;
        value   = live_undo[k].value;
      end else begin
        present = live.exists(k);
        if (present) value = live[k];
      end
    endfunction

    // every change of the transaction goes through here, so an abort can restore it
    function void touch(tb_key_t k);
      if (live_undo.exists(k)) return;
      live_undo[k].present = live.exists(k);
      live_undo[k].value   = live.exists(k) ? live[k] : '0;
    endfunction

    function void log_append(int b, int r);
      log_bank.push_back(b);
      log_row.push_back(r);
      log_used++;
    endfunction

    // settle or abort walk over the logged rows; returns the rows written
    function int walk_rows(bit abort);
      int writes;
      writes = 0;
      foreach (log_bank[i]) begin
        bit changed;
        changed = 1'b0;
        for (int s = 0; s < EM_SLOTS; s++) begin
          kc_em_slot_t x;
          x = slot[log_bank[i]][log_row[i]][s];
          if (poison[log_bank[i]][log_row[i]][s]) continue;
          if ((x.state == ST_PEND_ADD) || (x.state == ST_PEND_DEL)) begin
            changed = 1'b1;
            if ((x.state == ST_PEND_ADD) != abort) begin
              x.state = ST_VALID;
              x.tag   = 1'b0;
            end else begin
              x = '0;
            end
            slot[log_bank[i]][log_row[i]][s] = x;
          end
        end
        writes += int'(changed);
      end
      foreach (stash[i]) begin
        if ((stash[i].state == ST_PEND_ADD) != abort) begin
          if (stash[i].state inside {ST_PEND_ADD, ST_PEND_DEL}) stash[i].state = ST_VALID;
        end else if (stash[i].state inside {ST_PEND_ADD, ST_PEND_DEL}) begin
          stash[i].state = ST_EMPTY;
        end
      end
      return writes;
    endfunction

    function void txn_clear();
      txn_open      = 1'b0;
      txn_aon       = 1'b0;
      txn_failed    = 1'b0;
      txn_changed   = 1'b0;
      txn_em_delete = 1'b0;
      txn_delta     = 0;
      log_used      = 0;
      log_bank.delete();
      log_row.delete();
      eng_log.delete();
      live_undo.delete();
    endfunction

    // commit: epoch step, drain, settle
    function void commit(tb_expect e);
      e.eng_rows  = eng_log;
      e.eng_abort = 1'b0;
      e.row_writes += walk_rows(1'b0);
      epoch++;
      em_count += txn_delta;
      if (txn_em_delete) rh_paused = 1'b0;
      e.commit = 1'b1;
      txn_clear();
    endfunction

    function void abort(tb_expect e);
      e.eng_rows  = eng_log;
      e.eng_abort = 1'b1;
      e.row_writes += walk_rows(1'b1);
      foreach (live_undo[k]) begin
        if (live_undo[k].present) live[k] = live_undo[k].value;
        else live.delete(k);
      end
      e.aborted = 1'b1;
      txn_clear();
    endfunction

    function void run_txn(tb_cmd cmd, tb_expect e);
      e.observe = 1'b0;
      if (cmd.opcode == OP_BEGIN) begin
        if (txn_open) begin
          e.code = RC_BAD_COMMAND;
        end else begin
          txn_clear();
          txn_open = 1'b1;
          txn_aon  = cmd.flags[FLAG_ALL_OR_NOTHING];
        end
      end else if (!txn_open) begin
        e.code = RC_BAD_COMMAND;
      end else if (cmd.opcode == OP_ABORT) begin
        abort(e);
      end else if (txn_aon && txn_failed) begin
        e.code = RC_ABORTED;
        abort(e);
      end else if (txn_changed) begin
        commit(e);
      end else begin
        txn_clear();
      end
    endfunction

    function tb_expect run(tb_cmd cmd);
      tb_expect e;
      e              = new();
      e.cmd          = cmd;
      e.epoch_before = epoch;
      e.code         = RC_OK;
      e.observe      = 1'b1;
      e.old_lane     = -1;
      e.new_lane     = -1;
      e.in_txn       = txn_open;
      if (cmd.malformed) begin
        e.code    = RC_BAD_COMMAND;
        e.observe = 1'b0;
      end else if ((cmd.opcode == OP_BEGIN) || (cmd.opcode == OP_COMMIT) ||
                   (cmd.opcode == OP_ABORT)) begin
        run_txn(cmd, e);
      end else if (cmd.opcode inside {OP_LPM_INSERT, OP_LPM_DELETE, OP_SET_SPLIT, OP_ACL_INSERT,
                                      OP_ACL_DELETE, OP_ACL_GROUP}) begin
        run_engine(cmd, e);
      end else if (cmd.opcode == OP_AUDIT) begin
        // refused inside a transaction without starting the engine
        e.observe = 1'b0;
        if (!audit_present || txn_open) begin
          e.code = RC_BAD_COMMAND;
        end else begin
          e.code = kc_rcode_e'(cmd.arg[11:8]);
          if (e.code == RC_OK) e.tail.push_back(cmd.key[63:0] ^ {48'b0, cmd.cookie});
        end
      end else if (cmd.opcode == OP_REHASH) begin
        e.observe = 1'b0;
        if (rh_active) begin
          e.code = RC_BAD_COMMAND;
        end else begin
          rh_active = 1'b1;
          rh_paused = 1'b0;
          rh_way    = cmd.flags[0];
          rh_seed   = cmd.arg;
          rh_cursor = 0;
          rh_cookie = cmd.cookie;
        end
      end else begin
        run_em(cmd, e);
      end
      // any other answer than ok fails an all-or-nothing transaction
      if (e.in_txn && txn_open && (e.code != RC_OK)) txn_failed = 1'b1;
      finish(e);
      return e;
    endfunction

    // the scripted engine logs arg[3:0] rows when it changes something and they fit
    function void run_engine(tb_cmd cmd, tb_expect e);
      int rows;
      bit present;
      bit change;
      e.observe = 1'b0;
      e.engine = 1'b1;
      present = (cmd.opcode inside {OP_ACL_INSERT, OP_ACL_DELETE, OP_ACL_GROUP}) ? acl_present :
          lpm_present;
      e.space_before = log_depth - log_used;
      rows = int'(cmd.arg[3:0]);
      if (!present) begin
        e.code   = RC_BAD_COMMAND;
        e.engine = 1'b0;
        return;
      end
      if (rows > e.space_before) begin
        e.code = RC_TXN_TOO_LARGE;
        change = 1'b0;
      end else begin
        e.code = kc_rcode_e'(cmd.arg[11:8]);
        change = cmd.arg[12] && (e.code == RC_OK);
      end
      if (change) begin
        for (int i = 0; i < rows; i++) begin
          kc_txn_row_t r;
          r.table_id = kc_table_e'(cmd.arg[18:16]);
          r.bank     = 5'(cmd.arg[23:19] + 5'(i));
          r.row      = 13'(cmd.cookie[12:0] + 13'(i));
          eng_log.push_back(r);
        end
        log_used += rows;
        txn_changed = 1'b1;
      end
      if (!txn_open && change) commit(e);
      if (!txn_open) txn_clear();
    endfunction

    function void run_em(tb_cmd cmd, tb_expect e);
      tb_key_t   k;
      tb_value_t value;
      bit        poisoned;
      bit        found;
      bit        view_present;
      tb_value_t view_value;
      bit        hit_pending;
      bit        changed;
      int        space;
      int        best_lane;
      int        best_slot;
      int        stash_free;
      k = {cmd.wide, cmd.key};
      value = '{result: cmd.result, is_static: cmd.is_static};
      cands(cmd.key, cmd.wide, e.cand_bank, e.cand_row);
      for (int c = 0; c < EM_CAND; c++) e.cand_gen[c] = key_gen(cmd.key, cmd.wide, c / 2);
      e.rh_moved = rh_active &&
          (key_gen(cmd.key, cmd.wide, int'(rh_way)) != (rh_way ? gen_b : gen_a));
      e.has_cands = 1'b1;
      committed(k, e.old_present, e.old_value);
      view_present = live.exists(k);
      view_value = view_present ? live[k] : '0;
      space = log_depth - log_used;
      changed = 1'b0;

      // where the key sits now, in the view of the open transaction
      found    = 1'b0;
      poisoned = 1'b0;
      for (int c = 0; c < EM_CAND; c++) begin
        poisoned = poisoned || row_poisoned(e.cand_bank[c], e.cand_row[c]);
        for (int s = 0; s < EM_SLOTS; s += (cmd.wide ? 2 : 1)) begin
          if (!found && (cmd.wide ? (slot_match(
                  slot[e.cand_bank[c]][e.cand_row[c]][s], cmd.key, 1'b1, 1'b0, e.cand_gen[c]
              ) && slot_match(
                  slot[e.cand_bank[c]][e.cand_row[c]][s+1], cmd.key, 1'b1, 1'b1, e.cand_gen[c]
              )) : slot_match(
                  slot[e.cand_bank[c]][e.cand_row[c]][s], cmd.key, 1'b0, 1'b0, e.cand_gen[c]
              ))) begin
            found      = 1'b1;
            e.old_lane = c;
            e.old_slot = s;
          end
        end
      end
      for (int i = 0; i < STASH_N; i++) begin
        if (!found && tb_visible(
                stash[i].state, stash[i].tag, !epoch[0]
            ) && (stash[i].wide == cmd.wide) && (stash[i].key == cmd.key)) begin
          found           = 1'b1;
          e.old_in_stash  = 1'b1;
          e.old_stash_idx = i;
        end
      end
      if (found != view_present) begin
        $display("MODEL: key %h placement and logical table disagree", k);
        errors++;
      end
      hit_pending = found && (e.old_in_stash ? (stash[e.old_stash_idx].state == ST_PEND_ADD) :
          (slot[e.cand_bank[e.old_lane]][e.cand_row[e.old_lane]][e.old_slot].state == ST_PEND_ADD));

      if (poisoned) begin
        e.code = RC_UNCORRECTABLE;
      end else if (cmd.opcode == OP_EM_DELETE) begin
        if (!found) begin
          e.code = RC_NOT_FOUND;
        end else begin
          e.rows = (e.old_in_stash || hit_pending) ? 0 : 1;
          if (e.rows > space) begin
            e.code = RC_TXN_TOO_LARGE;
          end else begin
            if (!e.old_in_stash) e.row_writes++;
            if (!e.old_in_stash && !hit_pending)
              log_append(e.cand_bank[e.old_lane], e.cand_row[e.old_lane]);
            e.clear_pending = hit_pending;
            remove_old(e, cmd.wide, hit_pending);
            touch(k);
            live.delete(k);
            txn_delta--;
            txn_em_delete = 1'b1;
            changed = 1'b1;
          end
        end
      end else if (found && hit_pending && (value != view_value)) begin
        // a pending-add of this transaction is rewritten in place
        e.rewrite = 1'b1;
        e.rows = 0;
        if (e.old_in_stash) begin
          stash[e.old_stash_idx].result    = value.result;
          stash[e.old_stash_idx].is_static = value.is_static;
          e.stash_writes++;
        end else begin
          for (int s = 0; s < (cmd.wide ? 2 : 1); s++) begin
            slot[e.cand_bank[e.old_lane]][e.cand_row[e.old_lane]][e.old_slot+s].result = value.result;
            slot[e.cand_bank[e.old_lane]][e.cand_row[e.old_lane]][e.old_slot+s].is_static =
                value.is_static;
          end
          e.row_writes++;
        end
        touch(k);
        live[k] = value;
        changed = 1'b1;
      end else if (!(found && (value == view_value))) begin
        begin
          bit compact;
          best_lane = fit(e.cand_bank, e.cand_row, cmd.wide, best_slot, compact);
          e.compact = compact;
        end
        stash_free = -1;
        for (int i = STASH_OVERFLOW_N - 1; i >= 0; i--) begin
          if (stash[i].state == ST_EMPTY) stash_free = i;
        end
        e.readd = !found && live_undo.exists(k) && live_undo[k].present;

        if ((best_lane < 0) && !found && (bound > 0) && (space == 0)) begin
          // a chain keeps a log row for the home row of the new key
          e.code = RC_TXN_TOO_LARGE;
        end else if ((best_lane < 0) && !found && (bound > 0)) begin
          bit in_bucket;
          in_bucket = chain(e, cmd.key, cmd.wide, value);
          if (in_bucket) begin
            e.rows   = 1;
            e.placed = 1'b1;
            log_append(e.cand_bank[e.new_lane], e.cand_row[e.new_lane]);
          end else if (stash_free >= 0) begin
            e.rows = 0;
            e.placed = 1'b1;
            e.new_in_stash = 1'b1;
            e.new_stash_idx = stash_free;
            stash[stash_free] = make_stash(cmd.key, cmd.wide, value);
            stash[stash_free].state = ST_PEND_ADD;
            stash[stash_free].tag = !epoch[0];
            e.stash_writes++;
          end else begin
            e.code = RC_CHAIN_TOO_LONG;
          end
          if (e.placed) begin
            touch(k);
            live[k] = value;
            txn_delta++;
            changed = 1'b1;
          end
        end else if ((best_lane < 0) && (stash_free < 0)) begin
          e.code = RC_TABLE_FULL;
        end else begin
          e.rows = ((found && !e.old_in_stash) ? 1 : 0) + ((best_lane >= 0) ? 1 : 0);
          if (found && !e.old_in_stash && (best_lane == e.old_lane)) e.rows = 1;
          if (e.rows > space) begin
            e.code = RC_TXN_TOO_LARGE;
          end else begin
            e.row_writes += e.rows;
            if (best_lane >= 0) log_append(e.cand_bank[best_lane], e.cand_row[best_lane]);
            if (found && !e.old_in_stash && (best_lane != e.old_lane)) begin
              log_append(e.cand_bank[e.old_lane], e.cand_row[e.old_lane]);
            end
            if (found) remove_old(e, cmd.wide, 1'b0);
            e.placed = 1'b1;
            if (best_lane >= 0) begin
              tb_undo_t undo[$];
              e.new_lane = best_lane;
              e.new_slot = best_slot;
              put(e.cand_bank[best_lane], e.cand_row[best_lane], best_slot, e.compact, cmd.key,
                  cmd.wide, value, ST_PEND_ADD, !epoch[0], undo);
            end else begin
              e.new_in_stash = 1'b1;
              e.new_stash_idx = stash_free;
              stash[stash_free] = make_stash(cmd.key, cmd.wide, value);
              stash[stash_free].state = ST_PEND_ADD;
              stash[stash_free].tag = !epoch[0];
              e.stash_writes++;
            end
            touch(k);
            live[k] = value;
            if (!found) txn_delta++;
            changed = 1'b1;
          end
        end
      end

      if (changed) txn_changed = 1'b1;
      // a command outside a transaction is a transaction of its own
      if (!txn_open && changed) commit(e);
      if (!txn_open) txn_clear();
      committed(k, e.new_present, e.new_value);
    endfunction

    // one row step of the rehash; returns 0 when an entry finds no room, with the copies erased
    function bit rehash_row();
      int          way;
      int          base;
      bit          gen;
      kc_em_slot_t src    [EM_BANKS_PER_WAY] [EM_SLOTS];
      bit          src_bad[EM_BANKS_PER_WAY] [EM_SLOTS];
      tb_undo_t    undo   [               $];
      int          copies;
      way    = int'(rh_way);
      base   = way * EM_BANKS_PER_WAY;
      gen    = rh_way ? gen_b : gen_a;
      copies = 0;
      for (int i = 0; i < EM_BANKS_PER_WAY; i++) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          src[i][s]     = slot[base+i][rh_cursor][s];
          src_bad[i][s] = poison[base+i][rh_cursor][s];
        end
      end
      for (int i = 0; i < EM_BANKS_PER_WAY; i++) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          kc_em_slot_t x;
          kc_em_slot_t y;
          bit ok_x;
          bit ok_y;
          logic [EM_KEY_WIDE_W-1:0] key;
          logic [31:0] mixed;
          int best;
          int best_free;
          int best_pos;
          x = src[i][s];
          y = src[i][s^1];
          ok_x = !src_bad[i][s] && (x.state == ST_VALID) && (x.gen == gen);
          ok_y = !src_bad[i][s^1] && (y.state == ST_VALID) && (y.gen == gen) && y.wide;
          if (!(ok_x && (!x.wide || (((s % 2) == 0) && !x.upper && ok_y && y.upper)))) continue;
          key = x.wide ? {x.key, y.key} : {72'(0), x.key};
          mixed = tb_mix(tb_crc32c(key, x.wide) ^ rh_seed);
          best = -1;
          best_free = -1;
          best_pos = 0;
          for (int l = 0; l < 2; l++) begin
            int b;
            int free;
            bit f[EM_SLOTS];
            int pos;
            b = base + ((l == 0) ? int'(mixed[11:10]) : int'(mixed[11:10] ^ {mixed[12], 1'b1}));
            free = 0;
            for (int t = 0; t < EM_SLOTS; t++) begin
              f[t] = is_free(b, int'(mixed[9:0]), t);
              free += int'(f[t]);
            end
            pos = -1;
            if (x.wide) pos = (f[0] && f[1]) ? 0 : (f[2] && f[3]) ? 2 : -1;
            else pos = f[0] ? 0 : f[1] ? 1 : f[2] ? 2 : f[3] ? 3 : -1;
            if ((pos >= 0) && (free > best_free)) begin
              best = b;
              best_free = free;
              best_pos = pos;
            end
          end
          if (best < 0) begin
            for (int l = 0; l < 2; l++) begin
              rh_fail_bank[l] = base + ((l == 0) ? int'(mixed[11:10]) :
                                                   int'(mixed[11:10] ^ {mixed[12], 1'b1}));
            end
            rh_fail_row = int'(mixed[9:0]);
            while (undo.size() > 0) begin
              tb_undo_t u;
              u = undo.pop_back();
              slot[u.bank][u.row][u.slot] = u.old;
            end
            rh_copies += copies;
            rh_undone += copies;
            return 1'b0;
          end
          copies++;
          for (int t = 0; t < (x.wide ? 2 : 1); t++) begin
            kc_em_slot_t c;
            c = x.wide ? ((t == 0) ? x : y) : x;
            c.gen = !gen;
            set(best, int'(mixed[9:0]), best_pos + t, c, undo);
          end
        end
      end

      // old copies cleared after the drain
      for (int i = 0; i < EM_BANKS_PER_WAY; i++) begin
        for (int s = 0; s < EM_SLOTS; s++) begin
          kc_em_slot_t x;
          kc_em_slot_t y;
          bit ok_x;
          bit ok_y;
          x = src[i][s];
          y = src[i][s^1];
          ok_x = !src_bad[i][s] && (x.state == ST_VALID) && (x.gen == gen);
          ok_y = !src_bad[i][s^1] && (y.state == ST_VALID) && (y.gen == gen) && y.wide;
          if (ok_x && (!x.wide || (ok_y && (x.upper != y.upper)))) slot[base+i][rh_cursor][s] = '0;
        end
      end
      rh_copies += copies;
      if (rh_cursor == EM_ROWS - 1) begin
        rh_active = 1'b0;
        rh_cursor = 0;
        if (rh_way) begin
          gen_b  = !gen_b;
          seed_b = rh_seed;
        end else begin
          gen_a  = !gen_a;
          seed_a = rh_seed;
        end
      end else begin
        rh_cursor++;
      end
      return 1'b1;
    endfunction

    // a committed entry becomes pending-delete, a pending-add of the transaction is emptied
    function void remove_old(tb_expect e, bit wide, bit pending);
      if (e.old_in_stash) begin
        if (pending) begin
          stash[e.old_stash_idx].state = ST_EMPTY;
        end else begin
          stash[e.old_stash_idx].state = ST_PEND_DEL;
          stash[e.old_stash_idx].tag   = !epoch[0];
        end
        e.stash_writes++;
      end else begin
        for (int s = 0; s < (wide ? 2 : 1); s++) begin
          if (pending) begin
            slot[e.cand_bank[e.old_lane]][e.cand_row[e.old_lane]][e.old_slot+s] = '0;
          end else begin
            slot[e.cand_bank[e.old_lane]][e.cand_row[e.old_lane]][e.old_slot+s].state = ST_PEND_DEL;
            slot[e.cand_bank[e.old_lane]][e.cand_row[e.old_lane]][e.old_slot+s].tag = !epoch[0];
          end
        end
      end
    endfunction

    function void finish(tb_expect e);
      e.open_after  = txn_open;
      e.epoch_after = epoch;
      e.em_count    = em_count;
      if (e.has_cands) begin
        for (int c = 0; c < EM_CAND; c++) begin
          for (int s = 0; s < EM_SLOTS; s++) begin
            e.rows_after[c][s] = slot[e.cand_bank[c]][e.cand_row[c]][s];
          end
        end
      end
      foreach (stash[i]) e.stash_after[i] = stash[i];
    endfunction
  endclass

endpackage
