-- Ingress replay pipeline, cycle by cycle

const
  NUM_CHAN: 1;
  -- Keep each configuration within five minutes. One channel has two SAs
  -- and PNs up to 2, two channels have one SA each and PNs up to 1.
  SA_PER_CHAN: NUM_CHAN = 1 ? 2 : 1;
  PN_SENT_MAX: NUM_CHAN = 1 ? 2 : 1;
  DEPTH: 1;
  LOW: 2;
  TOKEN_MAX: 1;
  VALUE_MAX: 7;
  WINDOW: 1;

type
  chan_t: scalarset(NUM_CHAN);
  sa_t: scalarset(SA_PER_CHAN);
  value_t: 0..VALUE_MAX;
  kind_t: enum { K_BUBBLE, K_TOKEN, K_WHOLE, K_START, K_END };
  outcome_t: enum { O_OK, O_DELAYED, O_LATE, O_BAD };

  item_t: record
    kind: kind_t;
    chan: chan_t;
    sa: sa_t;
    token_value: value_t;
    wire_pn: value_t;
    -- Authentic and decrypted with the PN it was sent with
    pre_good: boolean;
    pre_pn: value_t;
    pre_late: boolean;
    expect: outcome_t;
    read_low: value_t;
    read_next: value_t;
    forward: boolean;
  end;

  -- One write of the write-back stage. A token writes lowestPN only.
  write_t: record
    valid: boolean;
    token: boolean;
    chan: chan_t;
    sa: sa_t;
    low: value_t;
    next: value_t;
  end;

  park_t: record
    valid: boolean;
    sa: sa_t;
    value: value_t;
  end;

  sa_value_t: array [chan_t] of array [sa_t] of value_t;

var
  xpn: boolean;
  replay_protect: boolean;

  pipe: array [0..DEPTH-1] of item_t;
  eval: item_t;
  wb: write_t;

  lowest: sa_value_t;
  next_pn: sa_value_t;
  open_valid: array [chan_t] of boolean;
  open_sa: array [chan_t] of sa_t;
  park: array [chan_t] of park_t;

  ref_lowest: sa_value_t;
  ref_next: sa_value_t;

  in_open: array [chan_t] of boolean;
  in_frame: array [chan_t] of item_t;

function recover(wire: value_t; low_pn: value_t): value_t;
var base: 0..VALUE_MAX + LOW;
begin
  if !xpn then
    return wire;
  end;
  base := (low_pn / LOW) * LOW;
  if wire >= low_pn % LOW then
    base := base + wire;
  else
    base := base + LOW + wire;
  end;
  if base > VALUE_MAX then
    return VALUE_MAX;
  end;
  return base;
end;

function max_value(a: value_t; b: value_t): value_t;
begin
  if a > b then return a; else return b; end;
end;

procedure clear_item(var it: item_t);
begin
  undefine it;
  it.kind := K_BUBBLE;
end;

procedure clear_write(var w: write_t);
begin
  undefine w;
  w.valid := false;
end;

procedure clear_park(var p: park_t);
begin
  undefine p;
  p.valid := false;
end;

function same_sa(it: item_t; c: chan_t; s: sa_t): boolean;
begin
  return it.chan = c & it.sa = s;
end;

-- Lowest PN seen by the pre-check: the youngest pending token, the token
-- at the evaluate stage, the parked token of the channel, the write-back
-- stage or the table
function pre_view(c: chan_t; s: sa_t): value_t;
begin
  for i: 0..DEPTH-1 do
    if pipe[i].kind = K_TOKEN & same_sa(pipe[i], c, s) then
      return pipe[i].token_value;
    end;
  end;
  if eval.kind = K_TOKEN & same_sa(eval, c, s) then
    return eval.token_value;
  end;
  if park[c].valid & park[c].sa = s then
    return park[c].value;
  end;
  if wb.valid & wb.chan = c & wb.sa = s then
    return wb.low;
  end;
  return lowest[c][s];
end;

-- Sequential reference for one frame
procedure reference_frame(var it: item_t; true_pn: value_t; authentic: boolean);
var pn: value_t;
var c: chan_t;
var s: sa_t;
begin
  c := it.chan;
  s := it.sa;
  pn := recover(it.wire_pn, ref_lowest[c][s]);
  if replay_protect & pn < ref_lowest[c][s] then
    it.expect := O_LATE;
  elsif !(authentic & pn = true_pn) then
    it.expect := O_BAD;
  else
    if pn < ref_lowest[c][s] then
      it.expect := O_DELAYED;
    else
      it.expect := O_OK;
    end;
    if pn + 1 <= VALUE_MAX then
      ref_next[c][s] := max_value(ref_next[c][s], pn + 1);
    else
      ref_next[c][s] := VALUE_MAX;
    end;
    if ref_next[c][s] >= WINDOW then
      ref_lowest[c][s] := max_value(ref_lowest[c][s], ref_next[c][s] - WINDOW);
    end;
  end;
end;

-- Pre-check at the tag
procedure pre_check(var it: item_t);
var view: value_t;
begin
  view := pre_view(it.chan, it.sa);
  it.pre_pn := recover(it.wire_pn, view);
  it.pre_late := replay_protect & it.pre_pn < view;
end;

-- Evaluate stage: exact check at a frame's end against the state it was
-- given, which it updates in place
procedure check_frame(it: item_t; var low: value_t; var next: value_t);
var pn: value_t;
var got: outcome_t;
begin
  pn := recover(it.wire_pn, low);
  if it.pre_late | (replay_protect & pn < low) then
    got := O_LATE;
  elsif !(it.pre_good & pn = it.pre_pn) then
    got := O_BAD;
  else
    if pn < low then
      got := O_DELAYED;
    else
      got := O_OK;
    end;
    if pn + 1 <= VALUE_MAX then
      next := max_value(next, pn + 1);
    else
      next := VALUE_MAX;
    end;
    if next >= WINDOW then
      low := max_value(low, next - WINDOW);
    end;
  end;
  assert got = it.expect "evaluate stage disagrees with the sequential order";
end;

-- Evaluate stage, giving the write of the next cycle
procedure eval_stage(it: item_t; var w: write_t);
var low: value_t;
var next: value_t;
var c: chan_t;
var s: sa_t;
begin
  clear_write(w);
  if it.kind = K_BUBBLE then
    return;
  end;
  c := it.chan;
  s := it.sa;
  if it.kind = K_START then
    assert !open_valid[c] "two frames of one channel open at the evaluate stage";
    open_valid[c] := true;
    open_sa[c] := s;
    return;
  end;

  -- Take the state from the write-back stage or from the read
  undefine low;
  undefine next;
  if it.kind != K_TOKEN then
    low := it.read_low;
    next := it.read_next;
  end;
  if it.kind != K_TOKEN & it.forward & wb.valid then
    low := wb.low;
    if !wb.token then
      next := wb.next;
    end;
  end;

  switch it.kind
  case K_TOKEN:
    -- Park behind the open frame of the token's own SA. A later commit of
    -- the parked SA replaces the parked value, because applying both in
    -- order leaves only the later one.
    if open_valid[c] & open_sa[c] = s then
      park[c].valid := true;
      park[c].sa := s;
      park[c].value := it.token_value;
    else
      w.valid := true;
      w.token := true;
      w.chan := c;
      w.sa := s;
      w.low := it.token_value;
    end;
  case K_WHOLE:
    check_frame(it, low, next);
    w.valid := true;
    w.token := false;
    w.chan := c;
    w.sa := s;
    w.low := low;
    w.next := next;
  case K_END:
    assert open_valid[c] & open_sa[c] = s "frame end without its start";
    check_frame(it, low, next);
    open_valid[c] := false;
    undefine open_sa[c];
    if park[c].valid then
      low := park[c].value;
      clear_park(park[c]);
    end;
    w.valid := true;
    w.token := false;
    w.chan := c;
    w.sa := s;
    w.low := low;
    w.next := next;
  endswitch;
end;

-- Read stage: the table with the write-back stage bypassed, and whether the
-- item at the evaluate stage names the same SA
procedure read_stage(var it: item_t);
var c: chan_t;
var s: sa_t;
begin
  if it.kind = K_BUBBLE | it.kind = K_START | it.kind = K_TOKEN then
    return;
  end;
  c := it.chan;
  s := it.sa;
  it.read_low := lowest[c][s];
  it.read_next := next_pn[c][s];
  if wb.valid & wb.chan = c & wb.sa = s then
    it.read_low := wb.low;
    if !wb.token then
      it.read_next := wb.next;
    end;
  end;
  it.forward := eval.kind != K_BUBBLE & eval.kind != K_START & same_sa(eval, c, s);
end;

-- One clock: the evaluate stage works on its item against the write-back
-- stage, the write-back stage writes the table, the oldest item is read
-- into the evaluate stage, the rest shift, and the new item enters behind
-- the pre-check
procedure cycle(it: item_t);
var w: write_t;
var next_item: item_t;
begin
  eval_stage(eval, w);
  next_item := pipe[DEPTH-1];
  read_stage(next_item);
  if wb.valid then
    lowest[wb.chan][wb.sa] := wb.low;
    if !wb.token then
      next_pn[wb.chan][wb.sa] := wb.next;
    end;
  end;
  wb := w;
  eval := next_item;
  for j: 0..DEPTH-1 do
    if DEPTH-1-j > 0 then
      pipe[DEPTH-1-j] := pipe[DEPTH-2-j];
    end;
  end;
  pipe[0] := it;
end;

procedure new_frame(var it: item_t; kind: kind_t; c: chan_t; s: sa_t; pn: value_t; authentic: boolean);
begin
  clear_item(it);
  it.kind := kind;
  it.chan := c;
  it.sa := s;
  if xpn then
    it.wire_pn := pn % LOW;
  else
    it.wire_pn := pn;
  end;
  pre_check(it);
  it.pre_good := authentic & it.pre_pn = pn;
  reference_frame(it, pn, authentic);
end;

ruleset x: boolean; r: boolean do
  startstate "reset"
    xpn := x;
    replay_protect := r;
    for i: 0..DEPTH-1 do
      clear_item(pipe[i]);
    end;
    clear_item(eval);
    clear_write(wb);
    for c: chan_t do
      for s: sa_t do
        lowest[c][s] := 0;
        next_pn[c][s] := 0;
        ref_lowest[c][s] := 0;
        ref_next[c][s] := 0;
      end;
      open_valid[c] := false;
      undefine open_sa[c];
      clear_park(park[c]);
      in_open[c] := false;
      clear_item(in_frame[c]);
    end;
  end;
end;

rule "bubble"
  true
==>
var it: item_t;
begin
  clear_item(it);
  cycle(it);
end;

ruleset c: chan_t; s: sa_t; v: 0..TOKEN_MAX do
  rule "lowestPN commit"
    true
  ==>
  var it: item_t;
  begin
    clear_item(it);
    it.kind := K_TOKEN;
    it.chan := c;
    it.sa := s;
    it.token_value := v;
    ref_lowest[c][s] := v;
    cycle(it);
  end;
end;

-- A sender never runs 2^32 PNs ahead of the receiver's view, so frames
-- whose PN is a whole lower-half period above it are not generated
ruleset c: chan_t; s: sa_t; p: 0..PN_SENT_MAX; a: boolean do
  rule "whole frame"
    !in_open[c] & (!xpn | p < pre_view(c, s) + LOW)
  ==>
  var it: item_t;
  begin
    new_frame(it, K_WHOLE, c, s, p, a);
    cycle(it);
  end;

  rule "frame start"
    !in_open[c] & (!xpn | p < pre_view(c, s) + LOW)
  ==>
  var it: item_t;
  begin
    new_frame(it, K_END, c, s, p, a);
    in_frame[c] := it;
    in_open[c] := true;
    clear_item(it);
    it.kind := K_START;
    it.chan := c;
    it.sa := s;
    cycle(it);
  end;
end;

ruleset c: chan_t do
  rule "frame end"
    in_open[c]
  ==>
  begin
    in_open[c] := false;
    cycle(in_frame[c]);
    clear_item(in_frame[c]);
  end;
end;

invariant "quiet state matches the reference"
  (exists c: chan_t do in_open[c] | park[c].valid endexists
   | eval.kind != K_BUBBLE | wb.valid
   | exists i: 0..DEPTH-1 do pipe[i].kind != K_BUBBLE endexists)
  | forall c: chan_t do forall s: sa_t do
      lowest[c][s] = ref_lowest[c][s] & next_pn[c][s] = ref_next[c][s]
    endforall endforall;
