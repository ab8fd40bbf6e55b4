-- Ingress replay pipeline, cycle by cycle

const
  NSA: 2;
  DEPTH: 1;
  LOW: 2;
  PN_SENT_MAX: 2;
  TOKEN_MAX: 1;
  VALUE_MAX: 7;
  WINDOW: 1;

type
  sa_t: scalarset(NSA);
  value_t: 0..VALUE_MAX;
  kind_t: enum { K_BUBBLE, K_TOKEN, K_WHOLE, K_START, K_END };
  outcome_t: enum { O_OK, O_DELAYED, O_LATE, O_BAD };

  item_t: record
    kind: kind_t;
    sa: sa_t;
    token_value: value_t;
    true_pn: value_t;
    wire_pn: value_t;
    authentic: boolean;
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
    sa: sa_t;
    low: value_t;
    next: value_t;
  end;

var
  xpn: boolean;
  replay_protect: boolean;

  pipe: array [0..DEPTH-1] of item_t;
  eval: item_t;
  wb: write_t;

  lowest: array [sa_t] of value_t;
  next_pn: array [sa_t] of value_t;
  open_valid: boolean;
  open_sa: sa_t;
  parked_valid: boolean;
  parked_sa: sa_t;
  parked_value: value_t;

  ref_lowest: array [sa_t] of value_t;
  ref_next: array [sa_t] of value_t;

  in_open: boolean;
  in_frame: item_t;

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

-- Lowest PN seen by the pre-check: the youngest pending token, the token
-- at the evaluate stage, a parked token, the write-back stage or the table
function pre_view(sa: sa_t): value_t;
begin
  for i: 0..DEPTH-1 do
    if pipe[i].kind = K_TOKEN & pipe[i].sa = sa then
      return pipe[i].token_value;
    end;
  end;
  if eval.kind = K_TOKEN & eval.sa = sa then
    return eval.token_value;
  end;
  if parked_valid & parked_sa = sa then
    return parked_value;
  end;
  if wb.valid & wb.sa = sa then
    return wb.low;
  end;
  return lowest[sa];
end;

-- Sequential reference for one frame
procedure reference_frame(var it: item_t);
var pn: value_t;
begin
  pn := recover(it.wire_pn, ref_lowest[it.sa]);
  if replay_protect & pn < ref_lowest[it.sa] then
    it.expect := O_LATE;
  elsif !(it.authentic & pn = it.true_pn) then
    it.expect := O_BAD;
  else
    if pn < ref_lowest[it.sa] then
      it.expect := O_DELAYED;
    else
      it.expect := O_OK;
    end;
    if pn + 1 <= VALUE_MAX then
      ref_next[it.sa] := max_value(ref_next[it.sa], pn + 1);
    else
      ref_next[it.sa] := VALUE_MAX;
    end;
    if ref_next[it.sa] >= WINDOW then
      ref_lowest[it.sa] := max_value(ref_lowest[it.sa], ref_next[it.sa] - WINDOW);
    end;
  end;
end;

-- Pre-check at the tag
procedure pre_check(var it: item_t);
var view: value_t;
begin
  view := pre_view(it.sa);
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
  elsif !(it.authentic & it.pre_pn = it.true_pn & pn = it.pre_pn) then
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
begin
  clear_write(w);
  if it.kind = K_BUBBLE | it.kind = K_START then
    if it.kind = K_START then
      assert !open_valid "two frames open at the evaluate stage";
      open_valid := true;
      open_sa := it.sa;
    end;
    return;
  end;

  -- State from the write-back stage or from the read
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
    -- A later commit of the parked SA replaces the parked value, because
    -- applying both in order leaves only the later one
    if open_valid & open_sa = it.sa then
      parked_valid := true;
      parked_sa := it.sa;
      parked_value := it.token_value;
    else
      w.valid := true;
      w.token := true;
      w.sa := it.sa;
      w.low := it.token_value;
    end;
  case K_WHOLE:
    check_frame(it, low, next);
    w.valid := true;
    w.token := false;
    w.sa := it.sa;
    w.low := low;
    w.next := next;
  case K_END:
    assert open_valid & open_sa = it.sa "frame end without its start";
    check_frame(it, low, next);
    open_valid := false;
    undefine open_sa;
    if parked_valid then
      low := parked_value;
      parked_valid := false;
      undefine parked_sa;
      undefine parked_value;
    end;
    w.valid := true;
    w.token := false;
    w.sa := it.sa;
    w.low := low;
    w.next := next;
  endswitch;
end;

-- Read stage: the table with the write-back stage bypassed, and whether the
-- item at the evaluate stage names the same SA
procedure read_stage(var it: item_t);
begin
  if it.kind = K_BUBBLE | it.kind = K_START | it.kind = K_TOKEN then
    return;
  end;
  it.read_low := lowest[it.sa];
  it.read_next := next_pn[it.sa];
  if wb.valid & wb.sa = it.sa then
    it.read_low := wb.low;
    if !wb.token then
      it.read_next := wb.next;
    end;
  end;
  it.forward := eval.kind != K_BUBBLE & eval.kind != K_START & eval.sa = it.sa;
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
    lowest[wb.sa] := wb.low;
    if !wb.token then
      next_pn[wb.sa] := wb.next;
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

procedure new_frame(var it: item_t; kind: kind_t; sa: sa_t; pn: value_t; authentic: boolean);
begin
  clear_item(it);
  it.kind := kind;
  it.sa := sa;
  it.true_pn := pn;
  if xpn then
    it.wire_pn := pn % LOW;
  else
    it.wire_pn := pn;
  end;
  it.authentic := authentic;
  pre_check(it);
  reference_frame(it);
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
    for s: sa_t do
      lowest[s] := 0;
      next_pn[s] := 0;
      ref_lowest[s] := 0;
      ref_next[s] := 0;
    end;
    open_valid := false;
    undefine open_sa;
    parked_valid := false;
    undefine parked_sa;
    undefine parked_value;
    in_open := false;
    clear_item(in_frame);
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

ruleset s: sa_t; v: 0..TOKEN_MAX do
  rule "lowestPN commit"
    true
  ==>
  var it: item_t;
  begin
    clear_item(it);
    it.kind := K_TOKEN;
    it.sa := s;
    it.token_value := v;
    ref_lowest[s] := v;
    cycle(it);
  end;
end;

-- A sender never runs 2^32 PNs ahead of the receiver's view, so frames
-- whose PN is a whole lower-half period above it are not generated
ruleset s: sa_t; p: 0..PN_SENT_MAX; a: boolean do
  rule "whole frame"
    !in_open & (!xpn | p < pre_view(s) + LOW)
  ==>
  var it: item_t;
  begin
    new_frame(it, K_WHOLE, s, p, a);
    cycle(it);
  end;

  rule "frame start"
    !in_open & (!xpn | p < pre_view(s) + LOW)
  ==>
  var it: item_t;
  begin
    new_frame(it, K_END, s, p, a);
    in_frame := it;
    in_open := true;
    clear_item(it);
    it.kind := K_START;
    it.sa := s;
    cycle(it);
  end;
end;

rule "frame end"
  in_open
==>
begin
  in_open := false;
  cycle(in_frame);
  clear_item(in_frame);
end;

invariant "quiet state matches the reference"
  (in_open | parked_valid | eval.kind != K_BUBBLE | wb.valid
   | exists i: 0..DEPTH-1 do pipe[i].kind != K_BUBBLE endexists)
  | forall s: sa_t do lowest[s] = ref_lowest[s] & next_pn[s] = ref_next[s] endforall;
