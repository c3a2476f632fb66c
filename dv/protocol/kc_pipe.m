const
  -- stash compare cycle relative to the bucket read cycle (1 is the cycle after the read)
  STASH_OFFSET: 1;

  -- bank holds new maintenance requests while a row write is in flight
  RAW_HOLD: true;

  -- grant of a row write to its write phase, and of a read to its data
  MERGE_CYCLES: 3;

  READ_STAGE: (STASH_OFFSET < -1 ? -STASH_OFFSET : 2);
  STASH_STAGE: READ_STAGE + STASH_OFFSET;
  LAST_STAGE: (STASH_OFFSET > 0 ? STASH_STAGE : READ_STAGE);
  DRAIN_CYCLES: LAST_STAGE + 1;

  SLOTS: 2;
  STASH: 2;
  BANKS: 2;
  OPS: 2;
  EPOCHS: 4;
  DATA: 2;
  ABSENT: DATA;
  CONFLICT: DATA + 1;

  -- engine program: cuckoo chain K -> V's slot, V -> U's slot, U to the stash
  PC_CHAIN_V: 0;
  PC_CHAIN_K: 1;
  PC_CHAIN_WAIT: 2;
  PC_MOVE_DRAIN: 3;
  PC_MOVE_FREE: 4;
  PC_COMMIT_1: 5;
  PC_DRAIN_1: 6;
  PC_SETTLE_READ_1: 7;
  PC_SETTLE_WRITE_1: 8;
  PC_SETTLE_WAIT_1: 9;
  -- engine program: modify V inside row A, two pending slots written back to back
  PC_MODIFY_DEL: 10;
  PC_MODIFY_ADD: 11;
  PC_MODIFY_WAIT: 12;
  PC_COMMIT_2: 13;
  PC_DRAIN_2: 14;
  PC_SETTLE_READ_2: 15;
  PC_SETTLE_WRITE_2: 16;
  PC_SETTLE_WAIT_2: 17;
  PC_DONE: 18;

  -- stash entries of the chain, and the bank whose write replaces each entry's slot
  U_ENTRY: 0;
  V_ENTRY: 1;
  NO_COPY: 2;

type
  stage_t: 0..LAST_STAGE;
  slot_t: 0..SLOTS - 1;
  stash_t: 0..STASH - 1;
  bank_t: 0..BANKS - 1;
  op_index_t: 0..OPS - 1;
  epoch_t: 0..EPOCHS - 1;
  parity_t: 0..1;
  data_t: 0..DATA - 1;
  value_t: 0..DATA + 1;
  count_t: 0..MERGE_CYCLES;
  drain_t: 0..DRAIN_CYCLES;
  pc_t: 0..PC_DONE;
  copy_t: 0..NO_COPY;
  writes_t: 0..BANKS * OPS;

  key_t: enum { KEY_U, KEY_V, KEY_K };
  state_t: enum { ST_EMPTY, ST_VALID, ST_PEND_ADD, ST_PEND_DEL };

  -- bank 0 holds row A and bank 1 row B, the other row of each sub-bank is read by traffic only
  port_t: enum { PORT_IDLE, PORT_ENGINE_ROW, PORT_OTHER_ROW };
  traffic_t: enum { TRAFFIC_NONE, TRAFFIC_BANK_0, TRAFFIC_BANK_1, TRAFFIC_BOTH };

  entry_t: record
    state: state_t;
    tag: parity_t;
    key: key_t;
    data: data_t;
  end;

  row_data_t: array [slot_t] of entry_t;
  row_mask_t: array [slot_t] of boolean;

  lookup_t: record
    valid: boolean;
    key: key_t;
    stamp: epoch_t;
    found: value_t;
  end;

  op_kind_t: enum { OP_READ, OP_WRITE };

  bank_op_t: record
    valid: boolean;
    kind: op_kind_t;
    count: count_t;
    merged: row_data_t;
  end;

  request_t: record
    valid: boolean;
    bank: bank_t;
    kind: op_kind_t;
    mask: row_mask_t;
    data: row_data_t;
  end;

var
  rows: array [bank_t] of row_data_t;
  stash: array [stash_t] of entry_t;
  epoch: epoch_t;
  ghost_cur: array [key_t] of value_t;
  ghost_prev: array [key_t] of value_t;
  pipe: array [stage_t] of lookup_t;
  ops: array [bank_t] of array [op_index_t] of bank_op_t;
  req: request_t;
  pc: pc_t;
  copied: array [stash_t] of boolean;
  drain: drain_t;
  writes_in_flight: writes_t;
  read_valid: boolean;
  read_data: row_data_t;
  clear_first: boolean;

function parity(e: epoch_t): parity_t;
begin
  return e % 2;
end;

function prev_epoch(e: epoch_t): epoch_t;
begin
  return (e + EPOCHS - 1) % EPOCHS;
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

function merge_value(a: value_t; b: value_t): value_t;
begin
  if a = ABSENT then
    return b;
  elsif b = ABSENT | a = b then
    return a;
  else
    return CONFLICT;
  end;
end;

function entry_value(e: entry_t; k: key_t; p: parity_t): value_t;
begin
  if e.state = ST_EMPTY then
    return ABSENT;
  end;
  if e.key = k & visible(e, p) then
    return e.data;
  end;
  return ABSENT;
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

function empty_entry(): entry_t;
var e: entry_t;
begin
  undefine e;
  e.state := ST_EMPTY;
  return e;
end;

function holds(e: entry_t; s: state_t; k: key_t; d: data_t): boolean;
begin
  if e.state != s then
    return false;
  end;
  return e.key = k & e.data = d;
end;

function pending(e: entry_t): boolean;
begin
  return e.state = ST_PEND_ADD | e.state = ST_PEND_DEL;
end;

function settled(e: entry_t): entry_t;
begin
  if e.state = ST_PEND_ADD then
    return make_entry(ST_VALID, 0, e.key, e.data);
  end;
  return empty_entry();
end;

function bank_busy(b: bank_t): boolean;
begin
  return exists i: op_index_t do ops[b][i].valid endexists;
end;

function bank_has_write(b: bank_t): boolean;
begin
  return exists i: op_index_t do ops[b][i].valid & ops[b][i].kind = OP_WRITE endexists;
end;

procedure issue(b: bank_t; kind: op_kind_t; mask: row_mask_t; data: row_data_t);
begin
  assert !req.valid "maintenance request while the previous one waits for its grant";
  req.valid := true;
  req.bank := b;
  req.kind := kind;
  req.mask := mask;
  req.data := data;
end;

procedure issue_slot_write(b: bank_t; s: slot_t; e: entry_t);
var mask: row_mask_t; data: row_data_t;
begin
  undefine data;
  for i: slot_t do
    mask[i] := i = s;
  end;
  data[s] := e;
  issue(b, OP_WRITE, mask, data);
end;

procedure issue_read(b: bank_t);
var mask: row_mask_t; data: row_data_t;
begin
  undefine data;
  for i: slot_t do
    mask[i] := false;
  end;
  issue(b, OP_READ, mask, data);
end;

-- settle write built from the engine's own read of the row
procedure issue_settle(b: bank_t);
var mask: row_mask_t; data: row_data_t;
begin
  assert read_valid "settle without read data";
  undefine data;
  for s: slot_t do
    mask[s] := pending(read_data[s]);
    if mask[s] then
      data[s] := settled(read_data[s]);
    end;
  end;
  cover mask[0] & mask[1] "settle rewrites two pending slots of one row";
  issue(b, OP_WRITE, mask, data);
  undefine read_data;
  read_valid := false;
end;

-- a chain write whose write phase may come this cycle needs its copy by now
function copy_due(i: stash_t): boolean;
begin
  if copied[i] | pc > PC_CHAIN_WAIT then
    return false;
  end;
  return ops[i][0].valid & ops[i][0].kind = OP_WRITE & ops[i][0].count = 0;
end;

function copy_allowed(c: copy_t): boolean;
begin
  if c = NO_COPY then
    return !copy_due(U_ENTRY) & !copy_due(V_ENTRY);
  end;
  return !copied[c] & forall i: stash_t do i = c | !copy_due(i) endforall;
end;

-- the engine asks for a go only where it could wait
function engine_wants_go(): boolean;
begin
  switch pc
  case PC_CHAIN_V, PC_CHAIN_K, PC_MODIFY_DEL, PC_MODIFY_ADD, PC_SETTLE_READ_1, PC_SETTLE_READ_2:
    return !req.valid;
  case PC_MOVE_FREE, PC_COMMIT_1, PC_COMMIT_2:
    return true;
  else
    return false;
  end;
end;

-- the chain may issue its two row writes in either order
ruleset order: boolean do
startstate "row A holds U, row B holds V"
begin
  clear_first := order;
  undefine rows;
  rows[0][0] := make_entry(ST_VALID, 0, KEY_U, 0);
  rows[0][1] := empty_entry();
  rows[1][0] := make_entry(ST_VALID, 0, KEY_V, 0);
  rows[1][1] := empty_entry();
  for i: stash_t do
    stash[i] := empty_entry();
  end;
  epoch := 0;
  ghost_cur[KEY_U] := 0;
  ghost_cur[KEY_V] := 0;
  ghost_cur[KEY_K] := ABSENT;
  undefine ghost_prev;
  for i: stage_t do
    undefine pipe[i];
    pipe[i].valid := false;
  end;
  for b: bank_t do
    for i: op_index_t do
      undefine ops[b][i];
      ops[b][i].valid := false;
    end;
  end;
  undefine req;
  req.valid := false;
  pc := PC_CHAIN_V;
  for i: stash_t do
    copied[i] := false;
  end;
  drain := 0;
  writes_in_flight := 0;
  read_valid := false;
  undefine read_data;
end;
end;

ruleset input: 0..3; traffic: traffic_t; go: boolean; copy: copy_t do
  rule "clock"
    (traffic = TRAFFIC_NONE | !pipe[READ_STAGE - 1].valid)
    & (!go | engine_wants_go()) & copy_allowed(copy)
  ==>
  var
    port: array [bank_t] of port_t;
    landed: array [bank_t] of boolean;
    granted: boolean;
    stamp_epoch: epoch_t;
    value: value_t;
    expect: value_t;
    k: key_t;
    p: parity_t;
  begin
    stamp_epoch := epoch;

    -- advance the pipe, stamp the new lookup
    for i := LAST_STAGE to 1 by -1 do
      pipe[i] := pipe[i - 1];
    end;
    undefine pipe[0];
    pipe[0].valid := false;
    if input != 3 then
      pipe[0].valid := true;
      switch input
      case 0:
        pipe[0].key := KEY_U;
      case 1:
        pipe[0].key := KEY_V;
      else
        pipe[0].key := KEY_K;
      end;
      pipe[0].stamp := stamp_epoch;
    end;

    -- lookup ports of this cycle
    for b: bank_t do
      port[b] := PORT_IDLE;
      landed[b] := false;
    end;
    if pipe[READ_STAGE].valid then
      port[0] := PORT_ENGINE_ROW;
      port[1] := PORT_ENGINE_ROW;
    else
      if traffic = TRAFFIC_BANK_0 | traffic = TRAFFIC_BOTH then
        port[0] := PORT_OTHER_ROW;
      end;
      if traffic = TRAFFIC_BANK_1 | traffic = TRAFFIC_BOTH then
        port[1] := PORT_OTHER_ROW;
      end;
    end;

    -- stash compare samples the flops as they stand in this cycle
    if pipe[STASH_STAGE].valid then
      k := pipe[STASH_STAGE].key;
      p := parity(pipe[STASH_STAGE].stamp);
      value := ABSENT;
      for i: stash_t do
        value := merge_value(value, entry_value(stash[i], k, p));
      end;
      if isundefined(pipe[STASH_STAGE].found) then
        pipe[STASH_STAGE].found := value;
      else
        pipe[STASH_STAGE].found := merge_value(pipe[STASH_STAGE].found, value);
      end;
    end;

    -- maintenance: write phase first, else a new grant
    granted := false;
    for b: bank_t do
      if ops[b][0].valid & ops[b][0].kind = OP_WRITE & ops[b][0].count = 0
         & port[b] != PORT_OTHER_ROW then
        rows[b] := ops[b][0].merged;
        landed[b] := true;
        if writes_in_flight = 0 then
          error "write done with no write in flight";
        end;
        writes_in_flight := writes_in_flight - 1;
        ops[b][0] := ops[b][1];
        undefine ops[b][1];
        ops[b][1].valid := false;
      elsif ops[b][0].valid & ops[b][0].kind = OP_READ & ops[b][0].count = 0 then
        if read_valid | (pc != PC_SETTLE_WRITE_1 & pc != PC_SETTLE_WRITE_2) then
          error "read data that the engine does not wait for";
        end;
        read_valid := true;
        read_data := ops[b][0].merged;
        ops[b][0] := ops[b][1];
        undefine ops[b][1];
        ops[b][1].valid := false;
      end;
      if !landed[b] & req.valid & req.bank = b & port[b] != PORT_OTHER_ROW
         & !ops[b][OPS - 1].valid & (!RAW_HOLD | !bank_has_write(b)) then
        -- read phase: shares the lookup read of the same row
        for i: op_index_t do
          if !granted & !ops[b][i].valid then
            ops[b][i].valid := true;
            ops[b][i].kind := req.kind;
            ops[b][i].count := MERGE_CYCLES;
            ops[b][i].merged := rows[b];
            for s: slot_t do
              if req.mask[s] then
                ops[b][i].merged[s] := req.data[s];
              end;
            end;
            granted := true;
          end;
        end;
        if req.kind = OP_WRITE then
          writes_in_flight := writes_in_flight + 1;
        end;
        undefine req;
        req.valid := false;
      end;
    end;

    -- bucket read sees this cycle's write, which is forwarded for the same row
    if pipe[READ_STAGE].valid then
      k := pipe[READ_STAGE].key;
      p := parity(pipe[READ_STAGE].stamp);
      value := ABSENT;
      for b: bank_t do
        for s: slot_t do
          value := merge_value(value, entry_value(rows[b][s], k, p));
        end;
      end;
      if pc <= PC_CHAIN_WAIT then
        cover k = KEY_U & rows[0][0].key = KEY_V "bucket read of U after its slot went to V";
        cover k = KEY_V & rows[0][0].key = KEY_U & rows[1][0].key = KEY_K
          "bucket read of V after K took its slot and before V reached row A";
      end;
      if isundefined(pipe[READ_STAGE].found) then
        pipe[READ_STAGE].found := value;
      else
        pipe[READ_STAGE].found := merge_value(pipe[READ_STAGE].found, value);
      end;
    end;

    -- answer against the committed table of the stamped epoch
    if pipe[LAST_STAGE].valid then
      k := pipe[LAST_STAGE].key;
      if pipe[LAST_STAGE].stamp = epoch then
        expect := ghost_cur[k];
      elsif pipe[LAST_STAGE].stamp = prev_epoch(epoch) & !isundefined(ghost_prev[k]) then
        expect := ghost_prev[k];
      else
        error "lookup outlived the drain of its epoch";
      end;
      assert pipe[LAST_STAGE].found = expect
        "lookup answer differs from the committed table of its epoch";
      cover pipe[LAST_STAGE].stamp != epoch "lookup of the previous epoch ends after the commit";
    end;
    undefine pipe[LAST_STAGE];
    pipe[LAST_STAGE].valid := false;

    -- stash copies of the chain, one write port
    switch copy
    case U_ENTRY:
      stash[U_ENTRY] := make_entry(ST_VALID, 0, KEY_U, 0);
      copied[U_ENTRY] := true;
    case V_ENTRY:
      stash[V_ENTRY] := make_entry(ST_VALID, 0, KEY_V, 0);
      copied[V_ENTRY] := true;
    end;
    if pc <= PC_CHAIN_WAIT then
      for b: bank_t do
        assert !landed[b] | copied[b] "chain write lands before the copy of the entry it replaces";
      end;
    end;

    -- engine program
    switch pc
    case PC_CHAIN_V, PC_CHAIN_K:
      if go then
        if (pc = PC_CHAIN_V) = clear_first then
          issue_slot_write(1, 0, make_entry(ST_PEND_ADD, parity(epoch + 1), KEY_K, 0));
        else
          issue_slot_write(0, 0, make_entry(ST_VALID, 0, KEY_V, 0));
        end;
        pc := pc + 1;
      end;
    case PC_CHAIN_WAIT, PC_SETTLE_WAIT_1, PC_MODIFY_WAIT, PC_SETTLE_WAIT_2:
      if !req.valid & writes_in_flight = 0 & copied[U_ENTRY] & copied[V_ENTRY] then
        if pc = PC_CHAIN_WAIT then
          drain := DRAIN_CYCLES;
        end;
        pc := pc + 1;
      end;
    case PC_MOVE_DRAIN, PC_DRAIN_1, PC_DRAIN_2:
      if drain = 0 then
        if pc != PC_MOVE_DRAIN then
          undefine ghost_prev;
        end;
        pc := pc + 1;
      else
        drain := drain - 1;
      end;
    case PC_MOVE_FREE:
      if go then
        stash[V_ENTRY] := empty_entry();
        pc := pc + 1;
      end;
    case PC_COMMIT_1, PC_COMMIT_2:
      if go then
        epoch := epoch + 1;
        ghost_prev := ghost_cur;
        if pc = PC_COMMIT_1 then
          ghost_cur[KEY_K] := 0;
        else
          ghost_cur[KEY_V] := 1;
        end;
        drain := DRAIN_CYCLES;
        pc := pc + 1;
      end;
    case PC_SETTLE_READ_1:
      if go then
        issue_read(1);
        pc := pc + 1;
      end;
    case PC_SETTLE_READ_2:
      if go then
        issue_read(0);
        pc := pc + 1;
      end;
    case PC_SETTLE_WRITE_1, PC_SETTLE_WRITE_2:
      if read_valid then
        issue_settle(pc = PC_SETTLE_WRITE_1 ? 1 : 0);
        -- stash settles in parallel, one cycle
        for i: stash_t do
          if pending(stash[i]) then
            stash[i] := settled(stash[i]);
          end;
        end;
        pc := pc + 1;
      end;
    case PC_MODIFY_DEL:
      if go then
        issue_slot_write(0, 0, make_entry(ST_PEND_DEL, parity(epoch + 1), KEY_V, 0));
        pc := pc + 1;
      end;
    case PC_MODIFY_ADD:
      if go then
        issue_slot_write(0, 1, make_entry(ST_PEND_ADD, parity(epoch + 1), KEY_V, 1));
        pc := pc + 1;
      end;
    case PC_DONE:
    end;

    -- merge pipeline of the banks
    for b: bank_t do
      for i: op_index_t do
        if ops[b][i].valid & ops[b][i].count > 0 then
          ops[b][i].count := ops[b][i].count - 1;
        end;
      end;
    end;
  end;
end;

invariant "at most two epochs in the pipe"
  forall i: stage_t do
    !pipe[i].valid | pipe[i].stamp = epoch
    | (pipe[i].stamp = prev_epoch(epoch) & !isundefined(ghost_prev[pipe[i].key]))
  endforall;

invariant "table after both programs"
  pc != PC_DONE
  | (rows[0][0].state = ST_EMPTY
     & holds(rows[0][1], ST_VALID, KEY_V, 1)
     & holds(rows[1][0], ST_VALID, KEY_K, 0)
     & rows[1][1].state = ST_EMPTY
     & holds(stash[U_ENTRY], ST_VALID, KEY_U, 0)
     & stash[V_ENTRY].state = ST_EMPTY
     & epoch = 2);

liveness "both programs finish" pc = PC_DONE;
