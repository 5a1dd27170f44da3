-- SIZES

const
  LINES: 1;
  READ_TAGS: 2;
  WRITE_TAGS: 2;
  TAGS: READ_TAGS + WRITE_TAGS;  -- read tag t is t, write tag t is READ_TAGS + t
  ENTRIES: 2;
  VALUES: 4;                     -- line contents, renamed when a line goes idle
  KIDS: 2;                       -- served key IDs
  FORWARDING: true;              -- read-after-write forwarding

type
  line_t: 0..LINES-1;
  tag_t: 0..TAGS-1;
  entry_t: 0..ENTRIES-1;
  entry_find_t: 0..ENTRIES;      -- ENTRIES means no entry
  value_t: 0..VALUES-1;
  count_t: 0..READ_TAGS;
  kid_t: 0..KIDS-1;

  op_state_t: enum {
    FREE,
    WAITING,   -- on its line's wait list
    GRANTED,   -- counted in its entry, request not yet sent
    SENT,      -- AR or AW with the controller
    RESPOND,   -- CAM done, read tag waits for its upstream R beat
    LOOKUP,    -- read between its compare and its update stage
    FORWARD,   -- forwarded read, WDB-F read still to come
    RETURNING  -- write tag after its B, held back from the pool
  };

  admit_t: enum { NO_OP, GOOD_OP, BAD_OP };

  -- HOST_SHADOW is a full-line host write that uses the retiring-key shadow,
  -- OTHER an RMW or a job line
  write_type_t: enum { HOST, HOST_SHADOW, OTHER };

  ds_state_t: enum { DS_IDLE, DS_AR, DS_AW, DS_R, DS_B };

  op_t: record
    state: op_state_t;
    line: line_t;
    entry: entry_t;
    next: tag_t;          -- wait-list link
    failed: boolean;      -- failed after admission
    responded: boolean;   -- read whose upstream response has left
    value: value_t;       -- data a write stores or a read must return
    prev: value_t;        -- line contents before this write
    kid: kid_t;           -- served key ID of a forwarded read
    good: boolean;        -- write whose last key reads came back correctable
    source: tag_t;        -- write a forwarded read takes its line from
  end;

  entry_rec_t: record
    valid: boolean;
    line: line_t;
    reads: count_t;
    writing: boolean;
    head: tag_t;
    tail: tag_t;
    young: tag_t;         -- youngest write-type op, undefined when none
    young_host: boolean;  -- a full-line host write
    young_kid: kid_t;
    young_flag: boolean;
    young_good: boolean;
  end;

  wdbf_t: record
    line: line_t;
    value: value_t;
    kid: kid_t;
  end;

  ds_rec_t: record
    state: ds_state_t;
    line: line_t;
    data: value_t;
  end;

var
  op: array [tag_t] of op_t;
  older: array [tag_t] of array [tag_t] of boolean;  -- [a][b]: a admitted before b, same line
  cam: array [entry_t] of entry_rec_t;
  ds: array [tag_t] of ds_rec_t;
  mem: array [line_t] of value_t;
  latest: array [line_t] of value_t;                  -- what a read admitted now must return
  wdbf: array [tag_t] of wdbf_t;                      -- WDB-F, kept only while a read may take it

-- HELPERS

function is_read(t: tag_t): boolean;
begin
  return t < READ_TAGS;
end;

function on_line(t: tag_t; l: line_t): boolean;
begin
  return op[t].state != FREE & !isundefined(op[t].line) & op[t].line = l;
end;

function in_cam(t: tag_t): boolean;
begin
  return op[t].state = WAITING | op[t].state = GRANTED | op[t].state = SENT;
end;

function forward_pending(w: tag_t): boolean;
begin
  return exists t: tag_t do
    (op[t].state = LOOKUP | op[t].state = FORWARD) &
    !isundefined(op[t].source) & op[t].source = w
  end;
end;

function insert_pending(e: entry_t): boolean;
begin
  return exists t: tag_t do
    op[t].state = LOOKUP & isundefined(op[t].source) & op[t].entry = e
  end;
end;

function young_anywhere(w: tag_t): boolean;
begin
  return exists e: entry_t do
    cam[e].valid & !isundefined(cam[e].young) & cam[e].young = w &
    cam[e].young_host & cam[e].young_flag
  end;
end;

-- WDB-F is a RAM. Its word is dropped from the state once no read can take it.
procedure tidy_wdbf(w: tag_t);
begin
  if !young_anywhere(w) & !forward_pending(w) then
    undefine wdbf[w];
  end;
end;

function lookup_pending(): boolean;
begin
  return exists t: tag_t do op[t].state = LOOKUP end;
end;

function find_entry(l: line_t): entry_find_t;
begin
  for e: entry_t do
    if cam[e].valid & cam[e].line = l then
      return e;
    end;
  end;
  return ENTRIES;
end;

function free_read_tag(): tag_t;
begin
  for t: tag_t do
    if is_read(t) & op[t].state = FREE then
      return t;
    end;
  end;
  error "no free read tag";
end;

function free_write_tag(): tag_t;
begin
  for t: tag_t do
    if !is_read(t) & op[t].state = FREE then
      return t;
    end;
  end;
  error "no free write tag";
end;

function has_free_read_tag(): boolean;
begin
  return exists t: tag_t do is_read(t) & op[t].state = FREE end;
end;

function has_free_write_tag(): boolean;
begin
  return exists t: tag_t do !is_read(t) & op[t].state = FREE end;
end;

function value_in_use(l: line_t; v: value_t): boolean;
begin
  if mem[l] = v | latest[l] = v then
    return true;
  end;
  for u: tag_t do
    if on_line(u, l) then
      if !isundefined(op[u].value) & op[u].value = v then
        return true;
      end;
      if !isundefined(op[u].prev) & op[u].prev = v then
        return true;
      end;
    end;
  end;
  return false;
end;

function fresh_value(l: line_t): value_t;
begin
  for v: value_t do
    if !value_in_use(l, v) then
      return v;
    end;
  end;
  error "value space exhausted";
end;

-- ORDER CHECK

-- Checked at grant and again at send
procedure check_order(t: tag_t);
begin
  for u: tag_t do
    if u != t & on_line(u, op[t].line) & in_cam(u) then
      if !is_read(t) | !is_read(u) then
        assert older[t][u] & op[u].state = WAITING "write passes or overlaps another op on its line";
      end;
    end;
  end;
end;

-- CAM ENTRY

procedure release_if_empty(e: entry_t);
begin
  if cam[e].reads = 0 & !cam[e].writing & isundefined(cam[e].head) & !insert_pending(e) then
    undefine cam[e];
    cam[e].valid := false;
  end;
end;

procedure append(e: entry_t; t: tag_t);
begin
  if isundefined(cam[e].head) then
    cam[e].head := t;
  else
    op[cam[e].tail].next := t;
  end;
  cam[e].tail := t;
  op[t].state := WAITING;
end;

procedure grant(t: tag_t);
var e: entry_t;
begin
  e := op[t].entry;
  check_order(t);
  if is_read(t) then
    assert !cam[e].writing "read granted with a write in flight";
    cam[e].reads := cam[e].reads + 1;
  else
    assert cam[e].reads = 0 & !cam[e].writing "write granted with an op in flight";
    cam[e].writing := true;
  end;
  op[t].state := GRANTED;
end;

procedure clear_young(e: entry_t);
begin
  undefine cam[e].young;
  undefine cam[e].young_host;
  undefine cam[e].young_kid;
  undefine cam[e].young_flag;
  undefine cam[e].young_good;
end;

procedure cam_complete(t: tag_t);
var e: entry_t;
begin
  e := op[t].entry;
  assert cam[e].valid & cam[e].line = op[t].line "completion hits a stale entry";
  if is_read(t) then
    assert cam[e].reads > 0 "read completion with no read in flight";
    cam[e].reads := cam[e].reads - 1;
  else
    assert cam[e].writing "write completion with no write in flight";
    cam[e].writing := false;
    if !isundefined(cam[e].young) & cam[e].young = t then
      clear_young(e);
      tidy_wdbf(t);
    end;
  end;
  undefine op[t].entry;
  release_if_empty(e);
end;

-- TAGS

-- Drop an op from the ordering and data ghosts once the CAM is done with it.
procedure leave_line(t: tag_t);
var l: line_t;
begin
  for u: tag_t do
    older[t][u] := false;
    older[u][t] := false;
  end;
  if !isundefined(op[t].line) then
    l := op[t].line;
    undefine op[t].line;
    undefine op[t].value;
    undefine op[t].prev;

    -- Rename the contents of an idle line to 0 so equal histories give one state
    if forall u: tag_t do !on_line(u, l) end then
      assert latest[l] = mem[l] "idle line does not hold its last write";
      mem[l] := 0;
      latest[l] := 0;
    end;
  end;
end;

procedure free_tag(t: tag_t);
begin
  assert isundefined(op[t].entry) "tag freed while it holds a CAM place";
  assert !is_read(t) | op[t].responded "read tag freed before its upstream R beat";
  leave_line(t);
  undefine op[t];
  op[t].state := FREE;
  if !is_read(t) then
    tidy_wdbf(t);
  end;
end;

procedure respond_later(t: tag_t);
begin
  leave_line(t);
  op[t].state := RESPOND;
end;

-- A failed write never reaches memory, so everything that expected its data
-- falls back to what the line held before it.
procedure forget_write(t: tag_t);
var l: line_t;
var v: value_t;
var p: value_t;
begin
  l := op[t].line;
  v := op[t].value;
  p := op[t].prev;
  for u: tag_t do
    if u != t & on_line(u, l) then
      if is_read(u) & !isundefined(op[u].value) & op[u].value = v then
        op[u].value := p;
      end;
      if !is_read(u) & !isundefined(op[u].prev) & op[u].prev = v then
        op[u].prev := p;
      end;
    end;
  end;
  if latest[l] = v then
    latest[l] := p;
  end;
  undefine op[t].value;
  undefine op[t].prev;
end;

-- ADMISSION

procedure insert(e: entry_t; t: tag_t);
begin
  op[t].entry := e;
  if is_read(t) then
    if !cam[e].writing & isundefined(cam[e].head) then
      grant(t);
    else
      append(e, t);
    end;
  else
    if cam[e].reads = 0 & !cam[e].writing & isundefined(cam[e].head) then
      grant(t);
    else
      append(e, t);
    end;
  end;
end;

procedure admit(t: tag_t; l: line_t; bad: boolean; kid: kid_t; kind: write_type_t);
var e: entry_find_t;
var y: tag_t;
begin
  assert op[t].state = FREE "admission to a busy tag";
  op[t].failed := false;
  op[t].responded := false;

  -- Failed at admission: tag only, no CAM entry
  if bad then
    op[t].state := RESPOND;
    return;
  end;

  op[t].line := l;
  for u: tag_t do
    if u != t & on_line(u, l) then
      older[u][t] := true;
    end;
  end;

  -- Data ghost
  if is_read(t) then
    op[t].value := latest[l];
  else
    op[t].prev := latest[l];
    op[t].value := fresh_value(l);
    latest[l] := op[t].value;
    if FORWARDING then
      op[t].good := false;
    end;
    if FORWARDING & kind != OTHER then
      wdbf[t].line := l;
      wdbf[t].value := op[t].value;
      wdbf[t].kid := kid;
    end;
  end;

  e := find_entry(l);

  -- Read hit: the compare stage decides, the update stage inserts later
  if FORWARDING & is_read(t) & e != ENTRIES then
    op[t].entry := e;
    if !isundefined(cam[e].young) & cam[e].young_host & cam[e].young_flag &
       cam[e].young_good & cam[e].young_kid = kid then
      op[t].source := cam[e].young;
      op[t].kid := kid;
    end;
    op[t].state := LOOKUP;
    return;
  end;

  -- CAM insert
  if e = ENTRIES then
    for f: entry_t do
      if e = ENTRIES & !cam[f].valid then
        e := f;
      end;
    end;
    assert e != ENTRIES "CAM full";
    cam[e].valid := true;
    cam[e].line := l;
    cam[e].reads := 0;
    cam[e].writing := false;
  end;

  -- A write-type op becomes its line's youngest
  if FORWARDING & !is_read(t) then
    if !isundefined(cam[e].young) then
      y := cam[e].young;
      cam[e].young := t;
      tidy_wdbf(y);
    end;
    cam[e].young := t;
    if kind = OTHER then
      cam[e].young_host := false;
      undefine cam[e].young_kid;
      undefine cam[e].young_flag;
      undefine cam[e].young_good;
    else
      cam[e].young_host := true;
      cam[e].young_kid := kid;
      cam[e].young_flag := kind = HOST;
      cam[e].young_good := false;
    end;
    if kind != HOST then
      undefine wdbf[t];
    end;
  end;

  insert(e, t);
end;

-- RULES

startstate
begin
  for t: tag_t do
    undefine op[t];
    op[t].state := FREE;
    undefine ds[t];
    ds[t].state := DS_IDLE;
    undefine wdbf[t];
    for u: tag_t do
      older[t][u] := false;
    end;
  end;
  for e: entry_t do
    undefine cam[e];
    cam[e].valid := false;
  end;
  for l: line_t do
    mem[l] := 0;
    latest[l] := 0;
  end;
end;

-- One admission cycle: at most one write line and one read line, write first.
-- No admission while a read sits between its compare and update stages.
-- Writes are served with key ID 0 and reads with either, which gives both
-- outcomes of the key ID compare.
ruleset write_line: line_t; write_kind: admit_t; write_type: write_type_t;
        read_line: line_t; read_kind: admit_t; read_kid: kid_t do
  rule "admit"
    (write_kind != NO_OP | read_kind != NO_OP) &
    write_kind != BAD_OP &
    (write_kind = NO_OP -> (write_line = 0 & write_type = HOST)) &
    (read_kind != GOOD_OP -> read_kid = 0) &
    (!FORWARDING -> (write_type = HOST & read_kid = 0)) &
    (read_kind = NO_OP -> read_line = 0) &
    (write_kind = NO_OP | has_free_write_tag()) &
    (read_kind = NO_OP | has_free_read_tag()) &
    !lookup_pending()
  ==>
  begin
    if write_kind = GOOD_OP then
      admit(free_write_tag(), write_line, false, 0, write_type);
    end;
    if read_kind != NO_OP then
      admit(free_read_tag(), read_line, read_kind = BAD_OP, read_kid, HOST);
    end;
  end;
end;

ruleset t: tag_t do
  rule "lookup update"
    op[t].state = LOOKUP
  ==>
  var e: entry_t;
  begin
    e := op[t].entry;
    if !isundefined(op[t].source) then
      undefine op[t].entry;
      op[t].state := FORWARD;
    else
      assert cam[e].valid & cam[e].line = op[t].line "entry freed under an inserting lookup";
      insert(e, t);
    end;
  end;

  -- W-K1 (and W-MAC) came back correctable
  rule "keys good"
    FORWARDING & !is_read(t) & op[t].state = GRANTED & !op[t].failed & !op[t].good
  ==>
  var e: entry_t;
  begin
    op[t].good := true;
    e := op[t].entry;
    if !isundefined(cam[e].young) & cam[e].young = t & cam[e].young_host then
      cam[e].young_good := true;
    end;
  end;

  rule "WDB-F read"
    op[t].state = FORWARD
  ==>
  var w: tag_t;
  begin
    w := op[t].source;
    if !op[t].failed then
      assert wdbf[w].line = op[t].line & wdbf[w].value = op[t].value
        "forwarded read returns data other than its youngest write's";
      assert wdbf[w].kid = op[t].kid "forwarded read returns data of another key ID";
    end;
    undefine op[t].source;
    undefine op[t].kid;
    respond_later(t);
    tidy_wdbf(w);
  end;

  -- Uncorrectable R-K2 word of a forwarded read: SLVERR, no CAM event
  rule "forwarded read fails"
    op[t].state = FORWARD & !op[t].failed
  ==>
  begin
    op[t].failed := true;
  end;

  rule "write tag returns"
    op[t].state = RETURNING & !forward_pending(t)
  ==>
  begin
    undefine wdbf[t];
    op[t].state := FREE;
  end;
end;

-- Uncorrectable k2 word found behind admission, before any request is sent.
ruleset t: tag_t do
  rule "fail after admission"
    (op[t].state = WAITING | op[t].state = GRANTED) & !op[t].failed &
    ((FORWARDING & !is_read(t)) -> !op[t].good)
  ==>
  begin
    op[t].failed := true;
    if is_read(t) then
      undefine op[t].value;
    else
      forget_write(t);
    end;

    -- Granted but never sent: its CAM completion is the failure itself
    if op[t].state = GRANTED then
      cam_complete(t);
      if is_read(t) then
        respond_later(t);
      else
        free_tag(t);
      end;
    end;
  end;
end;

-- A failed read may send its SLVERR while it still waits in the CAM.
ruleset t: tag_t do
  rule "early SLVERR"
    is_read(t) & op[t].state = WAITING & op[t].failed & !op[t].responded
  ==>
  begin
    op[t].responded := true;
  end;
end;

ruleset e: entry_t do
  rule "wake head"
    cam[e].valid & !isundefined(cam[e].head) &
    (is_read(cam[e].head) -> !cam[e].writing) &
    (!is_read(cam[e].head) -> cam[e].reads = 0 & !cam[e].writing)
  ==>
  var t: tag_t;
  begin
    t := cam[e].head;
    assert op[t].state = WAITING & op[t].entry = e "wait list names a tag that is not waiting here";

    -- Pop
    if t = cam[e].tail then
      undefine cam[e].head;
      undefine cam[e].tail;
    else
      cam[e].head := op[t].next;
    end;
    undefine op[t].next;

    -- Failed ops complete here without a request
    if op[t].failed then
      if !isundefined(cam[e].young) & cam[e].young = t then
        clear_young(e);
        tidy_wdbf(t);
      end;
      undefine op[t].entry;
      if !is_read(t) | op[t].responded then
        free_tag(t);
      else
        respond_later(t);
      end;
      release_if_empty(e);
    else
      grant(t);
    end;
  end;
end;

ruleset t: tag_t do
  rule "send request"
    op[t].state = GRANTED & ((FORWARDING & !is_read(t)) -> op[t].good)
  ==>
  begin
    assert ds[t].state = DS_IDLE "tag reused while the controller holds it";
    check_order(t);
    ds[t].line := op[t].line;
    if is_read(t) then
      ds[t].state := DS_AR;
    else
      ds[t].state := DS_AW;
      ds[t].data := op[t].value;
    end;
    op[t].state := SENT;
  end;
end;

-- CONTROLLER

-- Requests are served in any order, as a controller that reorders across IDs.
ruleset t: tag_t do
  rule "controller read"
    ds[t].state = DS_AR
  ==>
  begin
    ds[t].data := mem[ds[t].line];
    ds[t].state := DS_R;
  end;

  rule "controller write"
    ds[t].state = DS_AW
  ==>
  begin
    mem[ds[t].line] := ds[t].data;
    undefine ds[t].data;
    ds[t].state := DS_B;
  end;
end;

-- RESPONSES

ruleset t: tag_t do
  rule "R beat"
    ds[t].state = DS_R
  ==>
  begin
    assert is_read(t) & op[t].state = SENT & op[t].line = ds[t].line "unexpected R beat";
    assert ds[t].data = op[t].value "read returns stale or future data";
    cam_complete(t);
    respond_later(t);
    undefine ds[t];
    ds[t].state := DS_IDLE;
  end;

  rule "B"
    ds[t].state = DS_B
  ==>
  begin
    assert !is_read(t) & op[t].state = SENT & op[t].line = ds[t].line "unexpected B";
    cam_complete(t);

    -- The tag goes back to the pool only after the WDB-F reads of its forwarded reads
    if forward_pending(t) then
      leave_line(t);
      undefine op[t];
      op[t].state := RETURNING;
    else
      free_tag(t);
    end;
    undefine ds[t];
    ds[t].state := DS_IDLE;
  end;

  rule "upstream R beat"
    op[t].state = RESPOND
  ==>
  begin
    assert is_read(t) "write tag held for an upstream response";
    op[t].responded := true;
    free_tag(t);
  end;
end;

-- INVARIANTS

function reads_in_flight(e: entry_t): count_t;
var n: count_t;
begin
  n := 0;
  for t: tag_t do
    if is_read(t) & (op[t].state = GRANTED | op[t].state = SENT) & op[t].entry = e then
      n := n + 1;
    end;
  end;
  return n;
end;

function writes_in_flight(e: entry_t): 0..WRITE_TAGS;
var n: 0..WRITE_TAGS;
begin
  n := 0;
  for t: tag_t do
    if !is_read(t) & (op[t].state = GRANTED | op[t].state = SENT) & op[t].entry = e then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Walk the list from its head and match it against the waiting ops.
function list_sound(e: entry_t): boolean;
var t: tag_t;
var steps: 0..TAGS;
var seen: array [tag_t] of boolean;
begin
  for u: tag_t do
    seen[u] := false;
  end;
  steps := 0;
  if !isundefined(cam[e].head) then
    t := cam[e].head;
    while true do
      if seen[t] | op[t].state != WAITING | op[t].entry != e then
        return false;
      end;
      seen[t] := true;
      steps := steps + 1;
      if t = cam[e].tail then
        if !isundefined(op[t].next) then
          return false;
        end;
        return forall u: tag_t do (op[u].state = WAITING & op[u].entry = e) -> seen[u] end;
      end;
      if isundefined(op[t].next) then
        return false;
      end;
      t := op[t].next;
    end;
  end;
  return forall u: tag_t do !(op[u].state = WAITING & op[u].entry = e) end;
end;

invariant "one entry per line"
  forall e: entry_t do forall f: entry_t do
    (e != f & cam[e].valid & cam[f].valid) -> cam[e].line != cam[f].line
  end end;

invariant "entry counts match the ops"
  forall e: entry_t do
    cam[e].valid ->
      (cam[e].reads = reads_in_flight(e) &
       (cam[e].writing -> writes_in_flight(e) = 1) &
       (!cam[e].writing -> writes_in_flight(e) = 0))
  end;

invariant "no op outside a valid entry"
  forall t: tag_t do
    in_cam(t) -> (cam[op[t].entry].valid & cam[op[t].entry].line = op[t].line)
  end;

invariant "wait lists sound"
  forall e: entry_t do
    cam[e].valid -> list_sound(e)
  end;

invariant "no valid entry holds no op"
  forall e: entry_t do
    cam[e].valid ->
      (cam[e].reads > 0 | cam[e].writing | !isundefined(cam[e].head) | insert_pending(e))
  end;

invariant "youngest write names a write-type op of its line"
  forall e: entry_t do
    (cam[e].valid & !isundefined(cam[e].young)) ->
      (!is_read(cam[e].young) & in_cam(cam[e].young) & op[cam[e].young].entry = e)
  end;

invariant "controller holds exactly the sent ops"
  forall t: tag_t do
    (ds[t].state != DS_IDLE) = (op[t].state = SENT)
  end;

liveness "every op completes"
  forall t: tag_t do op[t].state = FREE end;
