-- SIZES

const
  KIDS: 2;
  OPS: 2;
  MAX_LINES: 2;
  KEYS: 4;          -- key values 1..KEYS, 0 is the zero key

type
  kid_t: scalarset(KIDS);
  op_id_t: scalarset(OPS);
  line_idx_t: 0..MAX_LINES-1;
  line_count_t: 1..MAX_LINES;
  key_t: 0..KEYS;
  epoch_t: 0..1;
  count_t: 0..OPS*MAX_LINES;

  -- Each line reads k2 at admission and k1 later (lane entry or controller R beat).
  -- A write line past W-K1 is held for forwarding until its B. A forwarded read
  -- line waits for its forward outcome and its R-K2 result.
  line_phase_t: enum {
    NEEDS_K2,
    NEEDS_K1,
    HELD,
    FWD_BOTH,      -- outcome and R-K2 result still to come
    FWD_OUTCOME,   -- R-K2 result in
    FWD_K2,        -- outcome in
    LINE_DONE
  };

  cmd_state_t: enum {
    CMD_IDLE,
    CMD_ENTROPY,   -- random key waits for entropy words
    CMD_READY,     -- words prepared
    CMD_S,         -- shadow copied, bank write next
    CMD_DRAIN      -- waits for the retiring count and the old marks
  };

  op_t: record
    live: boolean;
    write: boolean;
    kid: kid_t;
    key: key_t;                                -- the one key all its reads must see
    phase: array [line_idx_t] of line_phase_t; -- undefined past the last line
    epoch: array [line_idx_t] of epoch_t;      -- from admission until the count closes
    flag: array [line_idx_t] of boolean;       -- forward flag of an admitted write line
    old: boolean;                              -- while a line waits in the intake
    stalled: boolean;                          -- while a line waits in the intake
    crossed: boolean;                          -- stalled across a switch of another key ID
  end;

var
  op: array [op_id_t] of op_t;
  bank: array [kid_t] of key_t;
  valid: array [kid_t] of boolean;
  epoch: epoch_t;
  in_flight: array [epoch_t] of count_t;
  shadow_live: boolean;
  shadow_kid: kid_t;
  shadow_key: key_t;
  cmd_state: cmd_state_t;
  cmd_kid: kid_t;
  cmd_key: key_t;
  entropy_dead: boolean;

-- HELPERS

-- S and S+1 are single steps here, so the stall covers the state between them.
function switching(): boolean;
begin
  return cmd_state = CMD_S;
end;

function retiring(): epoch_t;
begin
  return 1 - epoch;
end;

function key_in_use(v: key_t): boolean;
begin
  if exists k: kid_t do bank[k] = v end then
    return true;
  end;
  if shadow_live & shadow_key = v then
    return true;
  end;
  if !isundefined(cmd_key) & cmd_key = v then
    return true;
  end;
  return exists o: op_id_t do op[o].live & !isundefined(op[o].key) & op[o].key = v end;
end;

function fresh_key(): key_t;
begin
  for v: key_t do
    if v != 0 & !key_in_use(v) then
      return v;
    end;
  end;
  error "key space exhausted";
end;

function free_op(): op_id_t;
begin
  for o: op_id_t do
    if !op[o].live then
      return o;
    end;
  end;
  error "no free op slot";
end;

-- The retiring-key shadow serves a line of the switched key ID from an older epoch.
function uses_shadow(o: op_id_t; e: epoch_t): boolean;
begin
  return shadow_live & op[o].kid = shadow_kid & e != epoch;
end;

-- The intake fields are defined exactly while a line waits.
function waiting(o: op_id_t): boolean;
begin
  return !isundefined(op[o].old);
end;

function marked(o: op_id_t): boolean;
begin
  return waiting(o) & op[o].old;
end;

function stalls(o: op_id_t): boolean;
begin
  return waiting(o) & op[o].stalled;
end;

function admission_epoch(o: op_id_t): epoch_t;
begin
  if op[o].old then
    return retiring();
  end;
  return epoch;
end;

-- Line i leaves the intake. Lines go in order, and never while the master stalls.
function can_admit(o: op_id_t; i: line_idx_t): boolean;
begin
  return op[o].live & !isundefined(op[o].phase[i]) & op[o].phase[i] = NEEDS_K2 &
         !op[o].stalled &
         (i > 0 -> op[o].phase[i-1] != NEEDS_K2);
end;

function counted(p: line_phase_t): boolean;
begin
  return p != NEEDS_K2 & p != HELD & p != LINE_DONE;
end;

-- A held write reads no key again. Once its key is retired and held by
-- nothing else, the key is dropped so the key values can be reused.
procedure drop_stale_keys();
var v: key_t;
begin
  for o: op_id_t do
    if op[o].live & op[o].write & op[o].phase[0] = HELD & !isundefined(op[o].key) then
      v := op[o].key;
      if v != bank[op[o].kid] & !(shadow_live & shadow_key = v) &
         !exists p: op_id_t do
           p != o & op[p].live & !isundefined(op[p].key) & op[p].key = v
         end then
        undefine op[o].key;
      end;
    end;
  end;
end;

procedure end_line(o: op_id_t; i: line_idx_t);
begin
  op[o].phase[i] := LINE_DONE;
  undefine op[o].flag[i];
  if forall j: line_idx_t do isundefined(op[o].phase[j]) | op[o].phase[j] = LINE_DONE end then
    undefine op[o];
    op[o].live := false;
  end;
  drop_stale_keys();
end;

-- Close the line's epoch count, then hold it or end it
procedure close_line(o: op_id_t; i: line_idx_t; hold: boolean);
begin
  assert in_flight[op[o].epoch[i]] > 0 "in-flight count underflow";
  in_flight[op[o].epoch[i]] := in_flight[op[o].epoch[i]] - 1;
  undefine op[o].epoch[i];
  if hold then
    op[o].phase[i] := HELD;
    drop_stale_keys();
  else
    end_line(o, i);
  end;
end;

-- Admission takes the epoch and opens the count
procedure admit(o: op_id_t; i: line_idx_t; next: line_phase_t);
var e: epoch_t;
begin
  e := admission_epoch(o);
  op[o].epoch[i] := e;
  in_flight[e] := in_flight[e] + 1;
  op[o].phase[i] := next;
  if !exists j: line_idx_t do !isundefined(op[o].phase[j]) & op[o].phase[j] = NEEDS_K2 end then
    undefine op[o].old;
    undefine op[o].stalled;
  end;
end;

-- Check a key read against the key latched at the handshake
procedure read_key(o: op_id_t; i: line_idx_t);
var word: key_t;
begin
  if op[o].epoch[i] != epoch then
    assert shadow_live "old op reads after the shadow was cleared";
  end;
  if uses_shadow(o, op[o].epoch[i]) then
    word := shadow_key;
  else
    word := bank[op[o].kid];
  end;
  assert word = op[o].key "op sees two keys";
end;

-- A held write line of the read's key ID that a lookup may forward from
function can_forward(o: op_id_t): boolean;
begin
  return !uses_shadow(o, admission_epoch(o)) &
         exists w: op_id_t do exists j: line_idx_t do
           op[w].live & op[w].write & op[w].kid = op[o].kid &
           !isundefined(op[w].phase[j]) & op[w].phase[j] = HELD & op[w].flag[j]
         end end;
end;

-- RULES

startstate
begin
  for o: op_id_t do
    undefine op[o];
    op[o].live := false;
  end;
  for k: kid_t do
    bank[k] := 0;
    valid[k] := false;
  end;
  epoch := 0;
  in_flight[0] := 0;
  in_flight[1] := 0;
  shadow_live := false;
  undefine shadow_kid;
  undefine shadow_key;
  cmd_state := CMD_IDLE;
  undefine cmd_kid;
  undefine cmd_key;
  entropy_dead := false;
end;

-- AR or AW handshake. The valid flag and the key are latched once for every line,
-- and no count opens before admission.
ruleset k: kid_t; lines: line_count_t; write: boolean do
  rule "handshake"
    !switching() & valid[k] & exists o: op_id_t do !op[o].live end &
    (write -> lines = 1)
  ==>
  var o: op_id_t;
  begin
    o := free_op();
    op[o].live := true;
    op[o].write := write;
    op[o].kid := k;
    op[o].key := bank[k];
    for i: line_idx_t do
      if i < lines then
        op[o].phase[i] := NEEDS_K2;
      end;
    end;
    op[o].old := false;
    op[o].stalled := false;
  end;
end;

-- A master can hold a one-line request in its intake for good, with no
-- fairness. It lets go only once a switch of the request's own key ID has
-- marked it old, because that command must wait for it. One held request at
-- a time keeps the run inside five minutes.
ruleset o: op_id_t do
  rule "master stalls"
    waiting(o) & !op[o].stalled & isundefined(op[o].phase[1]) &
    !exists p: op_id_t do stalls(p) end
  ==>
  begin
    op[o].stalled := true;
    op[o].crossed := false;
  end;

  rule "master lets go"
    stalls(o) & op[o].old
  ==>
  begin
    op[o].stalled := false;
    undefine op[o].crossed;
  end;
end;

-- The k2 read comes with admission, so k2 reads follow line order. k1 reads do not.
ruleset o: op_id_t; i: line_idx_t do
  rule "key read"
    !switching() &
    (can_admit(o, i) |
     op[o].live & !isundefined(op[o].phase[i]) & op[o].phase[i] = NEEDS_K1)
  ==>
  begin
    if op[o].phase[i] = NEEDS_K2 then
      admit(o, i, NEEDS_K1);
      read_key(o, i);

      -- Forward flag of a write, set unless it uses the shadow
      if op[o].write then
        op[o].flag[i] := !uses_shadow(o, op[o].epoch[i]);
      end;
    else
      read_key(o, i);
      close_line(o, i, op[o].write);
    end;
  end;

  -- Uncorrectable k2 word, or k1 word: the line fails
  rule "key read fails"
    !switching() &
    (can_admit(o, i) |
     op[o].live & !isundefined(op[o].phase[i]) & op[o].phase[i] = NEEDS_K1)
  ==>
  begin
    if op[o].phase[i] = NEEDS_K2 then
      admit(o, i, NEEDS_K1);
    end;
    close_line(o, i, false);
  end;

  rule "B"
    op[o].live & !isundefined(op[o].phase[i]) & op[o].phase[i] = HELD
  ==>
  begin
    end_line(o, i);
  end;

  -- Read lookup that hits a forwardable write: the line takes that write's data
  rule "forward lookup"
    !switching() & can_admit(o, i) & !op[o].write & can_forward(o)
  ==>
  begin
    for w: op_id_t do for j: line_idx_t do
      if op[w].live & op[w].write & op[w].kid = op[o].kid &
         !isundefined(op[w].phase[j]) & op[w].phase[j] = HELD & op[w].flag[j] then
        assert !isundefined(op[w].key) & op[w].key = op[o].key "forwarded read served with another key than its write";
      end;
    end end;
    admit(o, i, FWD_BOTH);
  end;

  rule "forwarded R-K2 read"
    !switching() & op[o].live & !isundefined(op[o].phase[i]) &
    (op[o].phase[i] = FWD_BOTH | op[o].phase[i] = FWD_K2)
  ==>
  begin
    read_key(o, i);
    if op[o].phase[i] = FWD_BOTH then
      op[o].phase[i] := FWD_OUTCOME;
    else
      close_line(o, i, false);
    end;
  end;

  -- SLVERR with zero data, and the count still waits for the outcome
  rule "forwarded R-K2 read fails"
    !switching() & op[o].live & !isundefined(op[o].phase[i]) &
    (op[o].phase[i] = FWD_BOTH | op[o].phase[i] = FWD_K2)
  ==>
  begin
    if op[o].phase[i] = FWD_BOTH then
      op[o].phase[i] := FWD_OUTCOME;
    else
      close_line(o, i, false);
    end;
  end;

  rule "forward outcome"
    op[o].live & !isundefined(op[o].phase[i]) &
    (op[o].phase[i] = FWD_BOTH | op[o].phase[i] = FWD_OUTCOME)
  ==>
  begin
    if op[o].phase[i] = FWD_BOTH then
      op[o].phase[i] := FWD_K2;
    else
      close_line(o, i, false);
    end;
  end;
end;

-- KEY COMMANDS

ruleset k: kid_t do
  rule "KEY_CMD program"
    cmd_state = CMD_IDLE
  ==>
  begin
    cmd_kid := k;
    cmd_key := fresh_key();
    cmd_state := CMD_READY;
  end;

  rule "KEY_CMD random"
    cmd_state = CMD_IDLE
  ==>
  begin
    cmd_kid := k;
    cmd_state := CMD_ENTROPY;
  end;

  -- A zeroize also cancels a random key still waiting for entropy.
  rule "KEY_CMD zeroize"
    cmd_state = CMD_IDLE | cmd_state = CMD_ENTROPY
  ==>
  begin
    cmd_kid := k;
    cmd_key := 0;
    cmd_state := CMD_READY;
  end;
end;

rule "entropy words"
  cmd_state = CMD_ENTROPY & !entropy_dead
==>
begin
  cmd_key := fresh_key();
  cmd_state := CMD_READY;
end;

rule "entropy source stops"
  !entropy_dead
==>
begin
  entropy_dead := true;
end;

rule "switch S"
  cmd_state = CMD_READY
==>
begin
  assert !shadow_live & in_flight[retiring()] = 0 & !exists o: op_id_t do marked(o) end
    "switch while the last one drains";
  shadow_key := bank[cmd_kid];
  shadow_kid := cmd_kid;
  shadow_live := true;
  cmd_state := CMD_S;
end;

rule "switch S+1"
  cmd_state = CMD_S
==>
begin
  bank[cmd_kid] := cmd_key;
  valid[cmd_kid] := cmd_key != 0;

  -- Forward flags of the switched key ID only
  for o: op_id_t do for i: line_idx_t do
    if op[o].live & op[o].write & op[o].kid = cmd_kid & !isundefined(op[o].flag[i]) then
      op[o].flag[i] := false;
    end;
  end end;
  drop_stale_keys();

  -- Old marks of the switched key ID
  cover "stalled request across a command of another key ID meets a command of its own"
    exists o: op_id_t do stalls(o) & op[o].kid = cmd_kid & op[o].crossed end;
  for o: op_id_t do
    if waiting(o) then
      if op[o].kid = cmd_kid then
        op[o].old := true;
      elsif op[o].stalled then
        op[o].crossed := true;
      end;
    end;
  end;

  epoch := retiring();
  undefine cmd_key;
  cmd_state := CMD_DRAIN;
end;

rule "command done"
  cmd_state = CMD_DRAIN & in_flight[retiring()] = 0 & !exists o: op_id_t do marked(o) end
==>
begin
  cover "command ends while a request of another key ID stalls from before its switch"
    exists o: op_id_t do stalls(o) & op[o].crossed & op[o].kid != cmd_kid end;
  shadow_live := false;
  undefine shadow_kid;
  undefine shadow_key;
  undefine cmd_kid;
  cmd_state := CMD_IDLE;
  drop_stale_keys();
end;

-- INVARIANTS

function lines_left(e: epoch_t): count_t;
var n: count_t;
begin
  n := 0;
  for o: op_id_t do
    for i: line_idx_t do
      if op[o].live & !isundefined(op[o].phase[i]) then
        if counted(op[o].phase[i]) then
          assert !isundefined(op[o].epoch[i]) "counted line without an epoch";
          if op[o].epoch[i] = e then
            n := n + 1;
          end;
        else
          assert isundefined(op[o].epoch[i]) "epoch kept outside the count";
        end;
      end;
    end;
  end;
  return n;
end;

invariant "counts match the live lines"
  in_flight[0] = lines_left(0) & in_flight[1] = lines_left(1);

invariant "retiring ops only while a command drains"
  in_flight[retiring()] > 0 -> (shadow_live & cmd_state = CMD_DRAIN);

invariant "intake fields kept exactly while a line waits"
  forall o: op_id_t do
    waiting(o) = (op[o].live &
                  exists i: line_idx_t do !isundefined(op[o].phase[i]) & op[o].phase[i] = NEEDS_K2 end) &
    waiting(o) = !isundefined(op[o].stalled) &
    stalls(o) = !isundefined(op[o].crossed)
  end;

invariant "old marks only on the key ID of the draining command"
  forall o: op_id_t do
    marked(o) -> (shadow_live & cmd_state = CMD_DRAIN & op[o].kid = shadow_kid)
  end;

invariant "a waiting request will be admitted with its own key"
  forall o: op_id_t do
    waiting(o) -> (marked(o) -> op[o].key = shadow_key) &
                  (!marked(o) -> op[o].key = bank[op[o].kid])
  end;

invariant "forward flag lost only by a switch of its own key ID"
  forall o: op_id_t do forall i: line_idx_t do
    (op[o].live & op[o].write & !isundefined(op[o].flag[i])) ->
      (isundefined(op[o].key) -> !op[o].flag[i]) &
      (!isundefined(op[o].key) -> op[o].flag[i] = (op[o].key = bank[op[o].kid]))
  end end;

invariant "zero key never valid"
  forall k: kid_t do valid[k] = (bank[k] != 0) end;

liveness "command completes"
  cmd_state = CMD_IDLE;

liveness "every op completes"
  forall o: op_id_t do !op[o].live | stalls(o) end;
