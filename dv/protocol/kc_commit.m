const
  ROWS: 2;
  SLOTS: 2;
  STASH: 2;
  OVERFLOW_ENTRY: 0;
  MOVE_ENTRY: 1;
  KEYS: 2;
  DATA: 2;
  EPOCHS: 4;
  LOOKUPS: 2;
  TXN_COMMANDS: 2;
  OUTSTANDING: 1;
  RCPT_DEPTH: 1;

  -- locations: row slots first, then stash entries
  TABLE_LOCS: ROWS * SLOTS;
  LOC_NONE: ROWS * SLOTS + STASH;

  -- logical value of a key: its data, or one of these
  ABSENT: DATA;
  CONFLICT: DATA + 1;

type
  row_t: 0..ROWS - 1;
  pass_row_t: 0..ROWS;
  slot_t: 0..SLOTS - 1;
  stash_t: 0..STASH - 1;
  loc_t: 0..LOC_NONE;
  key_t: 0..KEYS - 1;
  data_t: 0..DATA - 1;
  value_t: 0..DATA + 1;
  epoch_t: 0..EPOCHS - 1;
  parity_t: 0..1;
  seq_t: 0..1;
  lookup_t: scalarset(LOOKUPS);
  rcpt_index_t: 0..RCPT_DEPTH - 1;
  rcpt_count_t: 0..RCPT_DEPTH;
  outstanding_t: 0..OUTSTANDING;
  txn_count_t: 0..TXN_COMMANDS;

  state_t: enum { ST_EMPTY, ST_VALID, ST_PEND_ADD, ST_PEND_DEL };

  entry_t: record
    state: state_t;
    tag: parity_t;
    key: key_t;
    data: data_t;
  end;

  row_data_t: array [slot_t] of entry_t;
  row_mask_t: array [slot_t] of boolean;

  op_t: enum { OP_BEGIN, OP_INSERT, OP_DELETE, OP_COMMIT, OP_ABORT };
  code_t: enum { RC_OK, RC_NOT_FOUND, RC_TABLE_FULL };

  cmd_t: record
    valid: boolean;
    op: op_t;
    key: key_t;
    data: data_t;
    seq: seq_t;
  end;

  rcpt_t: record
    op: op_t;
    code: code_t;
    epoch: epoch_t;
    seq: seq_t;
  end;

  mnt_kind_t: enum { MNT_READ, MNT_WRITE };

  mnt_req_t: record
    valid: boolean;
    kind: mnt_kind_t;
    row: row_t;
    mask: row_mask_t;
    data: row_data_t;
  end;

  rsp_kind_t: enum { RSP_RDATA, RSP_WDONE };

  mnt_rsp_t: record
    valid: boolean;
    kind: rsp_kind_t;
    row: row_t;
    data: row_data_t;
  end;

  lookup_rec_t: record
    busy: boolean;
    key: key_t;
    stamp: epoch_t;
    before_drain: boolean;
  end;

  phase_t: enum {
    E_IDLE,
    E_READ,
    E_READ_WAIT,
    E_DECIDE,
    E_MOVE_COPY,
    E_MOVE_NEW,
    E_MOVE_NEW_WAIT,
    E_PLACE,
    E_PLACE_WAIT,
    E_OLD,
    E_OLD_WAIT,
    E_CMD_END,
    E_COMMIT,
    E_DRAIN,
    E_PASS,
    E_PASS_READ_WAIT,
    E_PASS_WRITE_WAIT,
    E_RECEIPT
  };

  engine_t: record
    phase: phase_t;
    cmd: cmd_t;
    standalone: boolean;
    txn_open: boolean;
    changed: boolean;
    committing: boolean;
    aborting: boolean;
    log: array [row_t] of boolean;
    read_row: row_t;
    pass_row: pass_row_t;
    rd: array [row_t] of row_data_t;
    new_loc: loc_t;
    old_loc: loc_t;
    old_entry: entry_t;
    move_from: loc_t;
    move_to: loc_t;
    move_live: boolean;
    code: code_t;
  end;

  sent_t: record
    op: op_t;
    in_txn: boolean;
    seq: seq_t;
  end;

  host_t: record
    txn_open: boolean;
    txn_commands: txn_count_t;
    next_seq: seq_t;
    sent: array [0..OUTSTANDING - 1] of sent_t;
    sent_count: outstanding_t;
    epoch: epoch_t;
    changed: boolean;
  end;

var
  tbl: array [row_t] of row_data_t;
  stash: array [stash_t] of entry_t;
  epoch: epoch_t;
  ghost_cur: array [key_t] of value_t;
  ghost_prev: array [key_t] of value_t;
  ghost_txn: array [key_t] of value_t;
  lk: array [lookup_t] of lookup_rec_t;
  cmd_q: cmd_t;
  rcpt_q: array [rcpt_index_t] of rcpt_t;
  rcpt_count: rcpt_count_t;
  mnt_req: mnt_req_t;
  mnt_rsp: mnt_rsp_t;
  eng: engine_t;
  host: host_t;

-- helpers

function parity(e: epoch_t): parity_t;
begin
  return e % 2;
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCHS;
end;

function prev_epoch(e: epoch_t): epoch_t;
begin
  return (e + EPOCHS - 1) % EPOCHS;
end;

-- key 0 hashes to row 0 only, key 1 to both rows
function candidate(k: key_t; r: row_t): boolean;
begin
  return k = 1 | r = 0;
end;

function visible(e: entry_t; p: parity_t): boolean;
begin
  switch e.state
  case ST_VALID:
    return true;
  case ST_PEND_ADD:
    return e.tag = p;
  case ST_PEND_DEL:
    return e.tag != p;
  else
    return false;
  end;
end;

function merge_value(v: value_t; d: data_t): value_t;
begin
  if v = ABSENT then
    return d;
  elsif v = d then
    return v;
  else
    return CONFLICT;
  end;
end;

function matches(e: entry_t; k: key_t; p: parity_t): boolean;
begin
  if e.state = ST_EMPTY then
    return false;
  end;
  return e.key = k & visible(e, p);
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.state := ST_EMPTY;
end;

function make_entry(s: state_t; p: parity_t; k: key_t; d: data_t): entry_t;
var e: entry_t;
begin
  undefine e;
  e.state := s;
  if s = ST_PEND_ADD | s = ST_PEND_DEL then
    e.tag := p;
  end;
  e.key := k;
  e.data := d;
  return e;
end;

function loc_row(l: loc_t): row_t;
begin
  return l / SLOTS;
end;

function loc_slot(l: loc_t): slot_t;
begin
  return l % SLOTS;
end;

function slot_loc(r: row_t; s: slot_t): loc_t;
begin
  return r * SLOTS + s;
end;

function stash_loc(i: stash_t): loc_t;
begin
  return TABLE_LOCS + i;
end;

-- what a lookup of key k with parity p finds in its candidate rows and the stash
function probe(k: key_t; p: parity_t): value_t;
var v: value_t;
begin
  v := ABSENT;
  for r: row_t do
    if candidate(k, r) then
      for s: slot_t do
        if matches(tbl[r][s], k, p) then
          v := merge_value(v, tbl[r][s].data);
        end;
      end;
    end;
  end;
  for i: stash_t do
    if matches(stash[i], k, p) then
      v := merge_value(v, stash[i].data);
    end;
  end;
  return v;
end;

-- the same over every location, for the invariants
function table_view(k: key_t; p: parity_t): value_t;
var v: value_t;
begin
  v := ABSENT;
  for r: row_t do
    for s: slot_t do
      if matches(tbl[r][s], k, p) then
        v := merge_value(v, tbl[r][s].data);
      end;
    end;
  end;
  for i: stash_t do
    if matches(stash[i], k, p) then
      v := merge_value(v, stash[i].data);
    end;
  end;
  return v;
end;

function copies(k: key_t; p: parity_t): 0..LOC_NONE;
var n: 0..LOC_NONE;
begin
  n := 0;
  for r: row_t do
    for s: slot_t do
      if matches(tbl[r][s], k, p) then
        n := n + 1;
      end;
    end;
  end;
  for i: stash_t do
    if matches(stash[i], k, p) then
      n := n + 1;
    end;
  end;
  return n;
end;

function engine_entry(l: loc_t): entry_t;
begin
  if l < TABLE_LOCS then
    return eng.rd[loc_row(l)][loc_slot(l)];
  else
    return stash[l - TABLE_LOCS];
  end;
end;

-- the copy of a key the open transaction sees, from the engine's own reads
function engine_find(k: key_t): loc_t;
var found: loc_t;
begin
  found := LOC_NONE;
  for l: loc_t do
    if l != LOC_NONE then
      if matches(engine_entry(l), k, parity(next_epoch(epoch))) then
        if found != LOC_NONE then
          error "engine finds two copies of one key";
        end;
        found := l;
      end;
    end;
  end;
  return found;
end;

function need_slot(): boolean;
var found: loc_t; e: entry_t;
begin
  if eng.cmd.op != OP_INSERT then
    return false;
  end;
  found := engine_find(eng.cmd.key);
  if found = LOC_NONE then
    return true;
  end;
  e := engine_entry(found);
  return e.state = ST_VALID;
end;

function free_slot(r: row_t): 0..SLOTS;
begin
  for s: slot_t do
    if eng.rd[r][s].state = ST_EMPTY then
      return s;
    end;
  end;
  return SLOTS;
end;

function free_candidate(k: key_t): boolean;
begin
  return exists r: row_t do
    candidate(k, r) & exists s: slot_t do eng.rd[r][s].state = ST_EMPTY endexists
  endexists;
end;

function move_legal(k: key_t; r1: row_t; s1: slot_t; r2: row_t): boolean;
begin
  if !candidate(k, r1) | r1 = r2 | eng.rd[r1][s1].state != ST_VALID then
    return false;
  end;
  if eng.rd[r1][s1].key = k then
    return false;
  end;
  return candidate(eng.rd[r1][s1].key, r2) & free_slot(r2) != SLOTS
    & stash[MOVE_ENTRY].state = ST_EMPTY;
end;

function any_move(k: key_t): boolean;
begin
  return exists r1: row_t do exists s1: slot_t do exists r2: row_t do
    move_legal(k, r1, s1, r2)
  endexists endexists endexists;
end;

-- maintenance port, one request in flight

procedure send_read(r: row_t);
begin
  assert !mnt_req.valid & !mnt_rsp.valid "maintenance request while one is in flight";
  undefine mnt_req;
  mnt_req.valid := true;
  mnt_req.kind := MNT_READ;
  mnt_req.row := r;
end;

procedure send_write(r: row_t; mask: row_mask_t; data: row_data_t);
begin
  assert !mnt_req.valid & !mnt_rsp.valid "maintenance request while one is in flight";
  mnt_req.valid := true;
  mnt_req.kind := MNT_WRITE;
  mnt_req.row := r;
  mnt_req.mask := mask;
  mnt_req.data := data;
end;

procedure send_slot_write(l: loc_t; e: entry_t);
var mask: row_mask_t; data: row_data_t;
begin
  undefine data;
  for s: slot_t do
    mask[s] := s = loc_slot(l);
  end;
  data[loc_slot(l)] := e;
  send_write(loc_row(l), mask, data);
end;

procedure consume_rsp();
begin
  undefine mnt_rsp;
  mnt_rsp.valid := false;
end;

-- engine sequencing

procedure mark_drain();
begin
  for i: lookup_t do
    if lk[i].busy then
      lk[i].before_drain := true;
    end;
  end;
end;

procedure clear_plan();
begin
  undefine eng.rd;
  undefine eng.old_entry;
  eng.new_loc := LOC_NONE;
  eng.old_loc := LOC_NONE;
  eng.move_from := LOC_NONE;
  eng.move_to := LOC_NONE;
end;

procedure start_receipt(c: code_t);
begin
  eng.code := c;
  clear_plan();
  eng.phase := E_RECEIPT;
end;

procedure start_pass(aborting: boolean);
begin
  eng.aborting := aborting;
  eng.pass_row := 0;
  eng.phase := E_PASS;
end;

procedure after_place();
begin
  if eng.old_loc != LOC_NONE then
    eng.phase := E_OLD;
  else
    eng.phase := E_CMD_END;
  end;
end;

procedure start_writes();
begin
  if eng.move_from != LOC_NONE then
    eng.phase := E_MOVE_COPY;
  elsif eng.new_loc != LOC_NONE then
    eng.phase := E_PLACE;
  else
    after_place();
  end;
end;

-- settle and abort rewrite of one entry
function pass_entry(e: entry_t; aborting: boolean): entry_t;
var n: entry_t;
begin
  n := e;
  if e.state = ST_PEND_ADD then
    if aborting then
      clear_entry(n);
    else
      n := make_entry(ST_VALID, 0, e.key, e.data);
    end;
  elsif e.state = ST_PEND_DEL then
    if aborting then
      n := make_entry(ST_VALID, 0, e.key, e.data);
    else
      clear_entry(n);
    end;
  end;
  return n;
end;

function pending(e: entry_t): boolean;
begin
  return e.state = ST_PEND_ADD | e.state = ST_PEND_DEL;
end;

startstate "empty table"
begin
  for r: row_t do
    for s: slot_t do
      clear_entry(tbl[r][s]);
    end;
  end;
  for i: stash_t do
    clear_entry(stash[i]);
  end;
  epoch := 0;
  for k: key_t do
    ghost_cur[k] := ABSENT;
    ghost_txn[k] := ABSENT;
  end;
  undefine ghost_prev;
  for i: lookup_t do
    undefine lk[i];
    lk[i].busy := false;
  end;
  undefine cmd_q;
  cmd_q.valid := false;
  undefine rcpt_q;
  rcpt_count := 0;
  undefine mnt_req;
  mnt_req.valid := false;
  undefine mnt_rsp;
  mnt_rsp.valid := false;

  undefine eng;
  eng.phase := E_IDLE;
  eng.txn_open := false;
  eng.changed := false;
  eng.committing := false;
  eng.move_live := false;
  for r: row_t do
    eng.log[r] := false;
  end;
  clear_plan();

  undefine host;
  host.txn_open := false;
  host.txn_commands := 0;
  host.next_seq := 0;
  host.sent_count := 0;
  host.epoch := 0;
  host.changed := false;
end;

-- host sends commands

procedure host_send(op: op_t; k: key_t; d: data_t);
begin
  cmd_q.valid := true;
  cmd_q.op := op;
  if op = OP_INSERT | op = OP_DELETE then
    cmd_q.key := k;
  end;
  if op = OP_INSERT then
    cmd_q.data := d;
  end;
  cmd_q.seq := host.next_seq;
  host.sent[host.sent_count].op := op;
  host.sent[host.sent_count].in_txn := host.txn_open;
  host.sent[host.sent_count].seq := host.next_seq;
  host.sent_count := host.sent_count + 1;
  host.next_seq := 1 - host.next_seq;
end;

function host_may_send(): boolean;
begin
  return !cmd_q.valid & host.sent_count < OUTSTANDING;
end;

rule "host sends begin"
  host_may_send() & !host.txn_open
==>
begin
  host_send(OP_BEGIN, 0, 0);
  host.txn_open := true;
  host.txn_commands := 0;
end;

ruleset k: key_t; d: data_t do
  rule "host sends insert"
    host_may_send() & (!host.txn_open | host.txn_commands < TXN_COMMANDS)
  ==>
  begin
    host_send(OP_INSERT, k, d);
    if host.txn_open then
      host.txn_commands := host.txn_commands + 1;
    end;
  end;
end;

ruleset k: key_t do
  rule "host sends delete"
    host_may_send() & (!host.txn_open | host.txn_commands < TXN_COMMANDS)
  ==>
  begin
    host_send(OP_DELETE, k, 0);
    if host.txn_open then
      host.txn_commands := host.txn_commands + 1;
    end;
  end;
end;

rule "host sends commit"
  host_may_send() & host.txn_open
==>
begin
  host_send(OP_COMMIT, 0, 0);
  host.txn_open := false;
  host.txn_commands := 0;
end;

rule "host sends abort"
  host_may_send() & host.txn_open
==>
begin
  host_send(OP_ABORT, 0, 0);
  host.txn_open := false;
  host.txn_commands := 0;
end;

-- host checks receipts against its own record of what it sent
rule "host takes a receipt"
  rcpt_count > 0
==>
var r: rcpt_t; s: sent_t; expect: epoch_t;
begin
  r := rcpt_q[0];
  if host.sent_count = 0 then
    error "receipt with no command outstanding";
  end;
  s := host.sent[0];
  assert r.seq = s.seq & r.op = s.op "receipt out of order";

  expect := host.epoch;
  switch r.op
  case OP_BEGIN:
    assert r.code = RC_OK "begin refused";
    host.changed := false;
  case OP_INSERT, OP_DELETE:
    assert r.code = RC_OK | (r.op = OP_INSERT & r.code = RC_TABLE_FULL)
      | (r.op = OP_DELETE & r.code = RC_NOT_FOUND) "bad receipt code";
    if r.code = RC_OK then
      if s.in_txn then
        host.changed := true;
      else
        expect := next_epoch(host.epoch);
      end;
    end;
  case OP_COMMIT:
    assert r.code = RC_OK "commit refused";
    if host.changed then
      expect := next_epoch(host.epoch);
    end;
    host.changed := false;
  case OP_ABORT:
    assert r.code = RC_OK "abort refused";
    host.changed := false;
  end;
  assert r.epoch = expect "receipt epoch differs from the commits seen";
  host.epoch := expect;

  for i: 0..OUTSTANDING - 1 do
    if i < OUTSTANDING - 1 then
      host.sent[i] := host.sent[i + 1];
    end;
  end;
  undefine host.sent[OUTSTANDING - 1];
  host.sent_count := host.sent_count - 1;
  for i: rcpt_index_t do
    if i < RCPT_DEPTH - 1 then
      rcpt_q[i] := rcpt_q[i + 1];
    end;
  end;
  undefine rcpt_q[RCPT_DEPTH - 1];
  rcpt_count := rcpt_count - 1;
end;

-- lookups

ruleset i: lookup_t; k: key_t do
  rule "lookup enters"
    !lk[i].busy
  ==>
  begin
    lk[i].busy := true;
    lk[i].key := k;
    lk[i].stamp := epoch;
    lk[i].before_drain := false;
  end;
end;

-- the read point of a lookup is any state between its stamp and its drain
ruleset i: lookup_t do
  rule "lookup reads the table"
    lk[i].busy
  ==>
  var k: key_t; answer: value_t; expect: value_t;
  begin
    k := lk[i].key;
    answer := probe(k, parity(lk[i].stamp));
    if lk[i].stamp = epoch then
      expect := ghost_cur[k];
    elsif lk[i].stamp = prev_epoch(epoch) & !isundefined(ghost_prev[k]) then
      expect := ghost_prev[k];
    else
      error "lookup outlived the drain of its epoch";
    end;
    assert answer = expect "lookup answer differs from the committed table of its epoch";

    -- collisions the model must reach
    cover lk[i].stamp != epoch "lookup of the previous epoch reads after the commit";
    if eng.phase = E_PASS_WRITE_WAIT then
      cover !eng.aborting "lookup reads while a settle write is in flight";
      cover eng.aborting "lookup reads while an abort write is in flight";
    end;
    if eng.move_live then
      cover stash[MOVE_ENTRY].key = k & eng.phase = E_PLACE_WAIT
        "lookup of a moved key reads while its old slot is being cleared";
      cover stash[MOVE_ENTRY].key = k & eng.phase = E_DRAIN
        "lookup of a moved key reads while the move copy waits for its drain";
    end;
    undefine lk[i];
    lk[i].busy := false;
  end;
end;

-- table memory answers one maintenance request at a time

rule "table memory serves a request"
  mnt_req.valid & !mnt_rsp.valid
==>
begin
  undefine mnt_rsp;
  mnt_rsp.valid := true;
  mnt_rsp.row := mnt_req.row;
  switch mnt_req.kind
  case MNT_READ:
    mnt_rsp.kind := RSP_RDATA;
    mnt_rsp.data := tbl[mnt_req.row];
  case MNT_WRITE:
    for s: slot_t do
      if mnt_req.mask[s] then
        tbl[mnt_req.row][s] := mnt_req.data[s];
      end;
    end;
    mnt_rsp.kind := RSP_WDONE;
  end;
  undefine mnt_req;
  mnt_req.valid := false;
end;

-- engine: command fetch

rule "engine takes a command"
  eng.phase = E_IDLE & cmd_q.valid
==>
begin
  assert !eng.move_live "move copy live at a command boundary";
  eng.cmd := cmd_q;
  undefine cmd_q;
  cmd_q.valid := false;

  switch eng.cmd.op
  case OP_BEGIN:
    if eng.txn_open then
      error "begin inside a transaction";
    end;
    eng.txn_open := true;
    eng.changed := false;
    start_receipt(RC_OK);
  case OP_COMMIT:
    if !eng.txn_open then
      error "commit outside a transaction";
    end;
    if eng.changed then
      eng.phase := E_COMMIT;
    else
      cover true "empty commit";
      eng.txn_open := false;
      start_receipt(RC_OK);
    end;
  case OP_ABORT:
    if !eng.txn_open then
      error "abort outside a transaction";
    end;
    start_pass(true);
  case OP_INSERT, OP_DELETE:
    eng.standalone := !eng.txn_open;
    eng.read_row := 0;
    eng.phase := E_READ;
  end;
end;

rule "engine reads a candidate row"
  eng.phase = E_READ & !mnt_req.valid & !mnt_rsp.valid
==>
begin
  send_read(eng.read_row);
  eng.phase := E_READ_WAIT;
end;

-- engine: maintenance responses, checked against the phase that expects them
rule "engine takes a maintenance response"
  mnt_rsp.valid
==>
var mask: row_mask_t; data: row_data_t; any: boolean;
begin
  switch eng.phase
  case E_READ_WAIT:
    if mnt_rsp.kind != RSP_RDATA | mnt_rsp.row != eng.read_row then
      error "unexpected response to a command read";
    end;
    eng.rd[eng.read_row] := mnt_rsp.data;
    if eng.read_row = ROWS - 1 then
      eng.phase := E_DECIDE;
    else
      eng.read_row := eng.read_row + 1;
      eng.phase := E_READ;
    end;
  case E_MOVE_NEW_WAIT:
    if mnt_rsp.kind != RSP_WDONE | mnt_rsp.row != loc_row(eng.move_to) then
      error "unexpected response to a move write";
    end;
    eng.phase := E_PLACE;
  case E_PLACE_WAIT:
    if mnt_rsp.kind != RSP_WDONE | mnt_rsp.row != loc_row(eng.new_loc) then
      error "unexpected response to a place write";
    end;
    after_place();
  case E_OLD_WAIT:
    if mnt_rsp.kind != RSP_WDONE | mnt_rsp.row != loc_row(eng.old_loc) then
      error "unexpected response to an old-copy write";
    end;
    eng.phase := E_CMD_END;
  case E_PASS_READ_WAIT:
    if mnt_rsp.kind != RSP_RDATA | mnt_rsp.row != eng.pass_row then
      error "unexpected response to a settle read";
    end;
    undefine data;
    any := false;
    for s: slot_t do
      mask[s] := pending(mnt_rsp.data[s]);
      if mask[s] then
        any := true;
        data[s] := pass_entry(mnt_rsp.data[s], eng.aborting);
      end;
    end;
    consume_rsp();
    cover mask[0] & mask[1] "one read-modify-write rewrites two pending slots of a row";
    if any then
      send_write(eng.pass_row, mask, data);
      eng.phase := E_PASS_WRITE_WAIT;
    else
      eng.pass_row := eng.pass_row + 1;
      eng.phase := E_PASS;
    end;
  case E_PASS_WRITE_WAIT:
    if mnt_rsp.kind != RSP_WDONE | mnt_rsp.row != eng.pass_row then
      error "unexpected response to a settle write";
    end;
    eng.pass_row := eng.pass_row + 1;
    eng.phase := E_PASS;
  else
    error "maintenance response in a phase that expects none";
  end;
  if mnt_rsp.valid then
    consume_rsp();
  end;
end;

-- engine: decisions of a data command

rule "engine decides without a new slot"
  eng.phase = E_DECIDE & !need_slot()
==>
var k: key_t; found: loc_t; e: entry_t; p: parity_t;
begin
  k := eng.cmd.key;
  p := parity(next_epoch(epoch));
  found := engine_find(k);
  if found = LOC_NONE then
    assert ghost_txn[k] = ABSENT "engine misses a key the transaction holds";
    assert eng.cmd.op = OP_DELETE "insert of a new key without a slot";
    cover true "delete of an absent key";
    start_receipt(RC_NOT_FOUND);
  else
    e := engine_entry(found);
    assert ghost_txn[k] = e.data "engine finds other data than the transaction holds";
    eng.old_loc := found;
    if eng.cmd.op = OP_DELETE then
      if e.state = ST_PEND_ADD then
        cover true "pending add deleted in its own transaction";
        clear_entry(eng.old_entry);
      else
        eng.old_entry := make_entry(ST_PEND_DEL, p, k, e.data);
      end;
      ghost_txn[k] := ABSENT;
    else
      -- a pending add of the open transaction is rewritten in place
      cover true "pending add rewritten in place";
      eng.old_entry := make_entry(ST_PEND_ADD, p, k, eng.cmd.data);
      ghost_txn[k] := eng.cmd.data;
    end;
    eng.changed := true;
    eng.code := RC_OK;
    start_writes();
  end;
end;

procedure decide_place(l: loc_t);
var k: key_t; found: loc_t; e: entry_t; p: parity_t;
begin
  k := eng.cmd.key;
  p := parity(next_epoch(epoch));
  found := engine_find(k);
  if found = LOC_NONE then
    assert ghost_txn[k] = ABSENT "engine misses a key the transaction holds";
  else
    e := engine_entry(found);
    assert ghost_txn[k] = e.data "engine finds other data than the transaction holds";
    eng.old_loc := found;
    eng.old_entry := make_entry(ST_PEND_DEL, p, k, e.data);
  end;
  eng.new_loc := l;
  ghost_txn[k] := eng.cmd.data;
  eng.changed := true;
  eng.code := RC_OK;
end;

-- slots of a row are alike, so the first free one stands for all
ruleset r: row_t do
  rule "engine places in a free bucket slot"
    eng.phase = E_DECIDE & need_slot() & candidate(eng.cmd.key, r) & free_slot(r) != SLOTS
  ==>
  begin
    decide_place(slot_loc(r, free_slot(r)));
    start_writes();
  end;
end;

rule "engine places in the overflow stash entry"
  eng.phase = E_DECIDE & need_slot() & stash[OVERFLOW_ENTRY].state = ST_EMPTY
==>
begin
  cover true "entry placed in the overflow stash entry";
  decide_place(stash_loc(OVERFLOW_ENTRY));
  start_writes();
end;

ruleset r1: row_t; s1: slot_t; r2: row_t do
  rule "engine starts a cuckoo move"
    eng.phase = E_DECIDE & need_slot() & !free_candidate(eng.cmd.key)
    & move_legal(eng.cmd.key, r1, s1, r2)
  ==>
  begin
    cover eng.standalone "cuckoo move in a one-command transaction";
    cover !eng.standalone "cuckoo move inside a transaction";
    decide_place(slot_loc(r1, s1));
    eng.move_from := slot_loc(r1, s1);
    eng.move_to := slot_loc(r2, free_slot(r2));
    start_writes();
  end;
end;

rule "engine reports a full table"
  eng.phase = E_DECIDE & need_slot() & !free_candidate(eng.cmd.key)
  & stash[OVERFLOW_ENTRY].state != ST_EMPTY & !any_move(eng.cmd.key)
==>
begin
  cover true "table full";
  start_receipt(RC_TABLE_FULL);
end;

-- engine: writes of a data command

rule "engine copies the moved entry into the stash"
  eng.phase = E_MOVE_COPY
==>
begin
  assert stash[MOVE_ENTRY].state = ST_EMPTY "move entry of the stash in use";
  stash[MOVE_ENTRY] := eng.rd[loc_row(eng.move_from)][loc_slot(eng.move_from)];
  eng.move_live := true;
  eng.phase := E_MOVE_NEW;
end;

rule "engine writes the moved entry at its new slot"
  eng.phase = E_MOVE_NEW & !mnt_req.valid & !mnt_rsp.valid
==>
begin
  send_slot_write(eng.move_to, stash[MOVE_ENTRY]);
  eng.phase := E_MOVE_NEW_WAIT;
end;

-- for a move this write also clears the moved entry's old slot
rule "engine writes the new copy"
  eng.phase = E_PLACE & !mnt_req.valid & !mnt_rsp.valid
==>
var e: entry_t;
begin
  e := make_entry(ST_PEND_ADD, parity(next_epoch(epoch)), eng.cmd.key, eng.cmd.data);
  if eng.new_loc >= TABLE_LOCS then
    stash[eng.new_loc - TABLE_LOCS] := e;
    after_place();
  else
    send_slot_write(eng.new_loc, e);
    eng.log[loc_row(eng.new_loc)] := true;
    eng.phase := E_PLACE_WAIT;
  end;
end;

rule "engine writes the old copy"
  eng.phase = E_OLD & !mnt_req.valid & !mnt_rsp.valid
==>
begin
  if eng.old_loc >= TABLE_LOCS then
    stash[eng.old_loc - TABLE_LOCS] := eng.old_entry;
    eng.phase := E_CMD_END;
  else
    send_slot_write(eng.old_loc, eng.old_entry);
    eng.log[loc_row(eng.old_loc)] := true;
    eng.phase := E_OLD_WAIT;
  end;
end;

rule "engine ends a data command"
  eng.phase = E_CMD_END
==>
begin
  if eng.standalone & eng.code = RC_OK then
    eng.phase := E_COMMIT;
  elsif eng.move_live then
    mark_drain();
    eng.phase := E_DRAIN;
  else
    start_receipt(eng.code);
  end;
end;

-- engine: commit, drain, settle and abort

rule "engine commits"
  eng.phase = E_COMMIT
==>
begin
  epoch := next_epoch(epoch);
  ghost_prev := ghost_cur;
  ghost_cur := ghost_txn;
  eng.committing := true;
  eng.txn_open := false;
  eng.changed := false;
  if eng.cmd.op = OP_COMMIT then
    eng.code := RC_OK;
  end;
  mark_drain();
  eng.phase := E_DRAIN;
end;

rule "engine ends a drain"
  eng.phase = E_DRAIN & forall i: lookup_t do !lk[i].busy | !lk[i].before_drain endforall
==>
begin
  if eng.move_live then
    clear_entry(stash[MOVE_ENTRY]);
    eng.move_live := false;
  end;
  if eng.committing then
    undefine ghost_prev;
    start_pass(false);
  else
    start_receipt(eng.code);
  end;
end;

rule "engine settles or aborts the next logged row"
  eng.phase = E_PASS & !mnt_req.valid & !mnt_rsp.valid
==>
begin
  if eng.pass_row = ROWS then
    -- flop array in parallel, without the log
    for i: stash_t do
      stash[i] := pass_entry(stash[i], eng.aborting);
    end;
    for r: row_t do
      eng.log[r] := false;
    end;
    if eng.aborting then
      ghost_txn := ghost_cur;
      eng.txn_open := false;
      eng.changed := false;
    end;
    eng.committing := false;
    undefine eng.aborting;
    undefine eng.pass_row;
    start_receipt(RC_OK);
  elsif eng.log[eng.pass_row] then
    send_read(eng.pass_row);
    eng.phase := E_PASS_READ_WAIT;
  else
    eng.pass_row := eng.pass_row + 1;
  end;
end;

rule "engine sends the receipt"
  eng.phase = E_RECEIPT & rcpt_count < RCPT_DEPTH
==>
begin
  rcpt_q[rcpt_count].op := eng.cmd.op;
  rcpt_q[rcpt_count].code := eng.code;
  rcpt_q[rcpt_count].epoch := epoch;
  rcpt_q[rcpt_count].seq := eng.cmd.seq;
  rcpt_count := rcpt_count + 1;
  undefine eng.cmd;
  undefine eng.code;
  undefine eng.standalone;
  undefine eng.read_row;
  eng.phase := E_IDLE;
end;

-- invariants

invariant "committed table is what lookups of the current epoch see"
  forall k: key_t do table_view(k, parity(epoch)) = ghost_cur[k] endforall;

invariant "previous table is what lookups of the previous epoch see until the drain ends"
  forall k: key_t do
    isundefined(ghost_prev[k]) | table_view(k, parity(prev_epoch(epoch))) = ghost_prev[k]
  endforall;

invariant "open transaction sees its own changes between commands"
  eng.phase != E_IDLE | !eng.txn_open
  | forall k: key_t do table_view(k, parity(next_epoch(epoch))) = ghost_txn[k] endforall;

invariant "no key is duplicated between commands"
  eng.phase != E_IDLE
  | forall k: key_t do forall p: parity_t do copies(k, p) <= 1 endforall endforall;

invariant "every copy of a key lies in a candidate row or the stash"
  forall r: row_t do forall s: slot_t do
    tbl[r][s].state = ST_EMPTY | candidate(tbl[r][s].key, r)
  endforall endforall;

invariant "pending tags carry the parity of the open transaction or of the commit being settled"
  forall r: row_t do forall s: slot_t do
    !pending(tbl[r][s])
    | (eng.committing & tbl[r][s].tag = parity(epoch))
    | (!eng.committing & eng.txn_open & tbl[r][s].tag = parity(next_epoch(epoch)))
    | (!eng.committing & !eng.txn_open & eng.phase != E_IDLE
       & tbl[r][s].tag = parity(next_epoch(epoch)))
  endforall endforall
  & forall i: stash_t do
    !pending(stash[i])
    | (eng.committing & stash[i].tag = parity(epoch))
    | (!eng.committing & stash[i].tag = parity(next_epoch(epoch)))
  endforall;

invariant "nothing is pending while no transaction is open"
  eng.phase != E_IDLE | eng.txn_open
  | (forall r: row_t do forall s: slot_t do !pending(tbl[r][s]) endforall endforall
     & forall i: stash_t do !pending(stash[i]) endforall);

invariant "at most two epochs in the pipe"
  forall i: lookup_t do
    !lk[i].busy | lk[i].stamp = epoch
    | (lk[i].stamp = prev_epoch(epoch) & !isundefined(ghost_prev[lk[i].key]))
  endforall;

liveness "every command gets its receipt"
  eng.phase = E_IDLE & !cmd_q.valid & rcpt_count = 0 & host.sent_count = 0;
