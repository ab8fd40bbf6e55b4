-- Ingress replay pipeline with interleaved channels, cycle by cycle

const
  DEPTH: 1;
  LOW: 2;
  PN_SENT_MAX: 1;
  TOKEN_MAX: 1;
  VALUE_MAX: 7;
  WINDOW: 1;
  -- One park register per channel; false gives the single register of the
  -- base design, shared by every channel
  PARK_PER_CHAN: true;
  -- Pre-check reads the park register of its own channel
  PRE_OWN_PARK: true;

type
  -- One receive SA per channel, so an SA names its channel
  chan_t: scalarset(2);
  value_t: 0..VALUE_MAX;
  kind_t: enum { K_BUBBLE, K_TOKEN, K_WHOLE, K_START, K_END };
  outcome_t: enum { O_OK, O_DELAYED, O_LATE, O_BAD };

  item_t: record
    kind: kind_t;
    chan: chan_t;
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

  write_t: record
    valid: boolean;
    token: boolean;
    chan: chan_t;
    low: value_t;
    next: value_t;
  end;

  park_t: record
    valid: boolean;
    chan: chan_t;
    value: value_t;
  end;

var
  xpn: boolean;
  replay_protect: boolean;

  pipe: array [0..DEPTH-1] of item_t;
  eval: item_t;
  wb: write_t;

  lowest: array [chan_t] of value_t;
  next_pn: array [chan_t] of value_t;
  open_valid: array [chan_t] of boolean;
  park: array [chan_t] of park_t;
  shared_park: park_t;

  ref_lowest: array [chan_t] of value_t;
  ref_next: array [chan_t] of value_t;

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

-- Park register that serves channel c
function park_of(c: chan_t): park_t;
begin
  if PARK_PER_CHAN then
    return park[c];
  end;
  return shared_park;
end;

procedure set_park(c: chan_t; p: park_t);
begin
  if PARK_PER_CHAN then
    park[c] := p;
  else
    shared_park := p;
  end;
end;

-- Parked token that the pre-check of a frame of channel c sees
function pre_park(c: chan_t; var value: value_t): boolean;
var p: park_t;
begin
  if PRE_OWN_PARK then
    p := park_of(c);
    if p.valid & p.chan = c then
      value := p.value;
      return true;
    end;
    return false;
  end;
  -- Faulty variant: only the park register of the other channel
  for o: chan_t do
    if o != c then
      p := park_of(o);
      if p.valid & p.chan = c then
        value := p.value;
        return true;
      end;
    end;
  end;
  return false;
end;

-- Lowest PN seen by the pre-check of channel c
function pre_view(c: chan_t): value_t;
var value: value_t;
begin
  for i: 0..DEPTH-1 do
    if pipe[i].kind = K_TOKEN & pipe[i].chan = c then
      return pipe[i].token_value;
    end;
  end;
  if eval.kind = K_TOKEN & eval.chan = c then
    return eval.token_value;
  end;
  undefine value;
  if pre_park(c, value) then
    return value;
  end;
  if wb.valid & wb.chan = c then
    return wb.low;
  end;
  return lowest[c];
end;

procedure reference_frame(var it: item_t; true_pn: value_t; authentic: boolean);
var pn: value_t;
var c: chan_t;
begin
  c := it.chan;
  pn := recover(it.wire_pn, ref_lowest[c]);
  if replay_protect & pn < ref_lowest[c] then
    it.expect := O_LATE;
  elsif !(authentic & pn = true_pn) then
    it.expect := O_BAD;
  else
    if pn < ref_lowest[c] then
      it.expect := O_DELAYED;
    else
      it.expect := O_OK;
    end;
    if pn + 1 <= VALUE_MAX then
      ref_next[c] := max_value(ref_next[c], pn + 1);
    else
      ref_next[c] := VALUE_MAX;
    end;
    if ref_next[c] >= WINDOW then
      ref_lowest[c] := max_value(ref_lowest[c], ref_next[c] - WINDOW);
    end;
  end;
end;

procedure pre_check(var it: item_t);
var view: value_t;
begin
  view := pre_view(it.chan);
  it.pre_pn := recover(it.wire_pn, view);
  it.pre_late := replay_protect & it.pre_pn < view;
end;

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

procedure eval_stage(it: item_t; var w: write_t);
var low: value_t;
var next: value_t;
var p: park_t;
var c: chan_t;
begin
  clear_write(w);
  if it.kind = K_BUBBLE then
    return;
  end;
  c := it.chan;
  if it.kind = K_START then
    assert !open_valid[c] "two frames of one channel open at the evaluate stage";
    open_valid[c] := true;
    return;
  end;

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
    -- Park behind the open frame of the token's own channel. With one
    -- shared register, a token that finds it taken by another channel is
    -- applied at once.
    p := park_of(c);
    if open_valid[c] & (!p.valid | p.chan = c) then
      p.valid := true;
      p.chan := c;
      p.value := it.token_value;
      set_park(c, p);
    else
      w.valid := true;
      w.token := true;
      w.chan := c;
      w.low := it.token_value;
    end;
  case K_WHOLE:
    check_frame(it, low, next);
    w.valid := true;
    w.token := false;
    w.chan := c;
    w.low := low;
    w.next := next;
  case K_END:
    assert open_valid[c] "frame end without its start";
    check_frame(it, low, next);
    open_valid[c] := false;
    p := park_of(c);
    if p.valid & p.chan = c then
      low := p.value;
      clear_park(p);
      set_park(c, p);
    end;
    w.valid := true;
    w.token := false;
    w.chan := c;
    w.low := low;
    w.next := next;
  endswitch;
end;

procedure read_stage(var it: item_t);
var c: chan_t;
begin
  if it.kind = K_BUBBLE | it.kind = K_START | it.kind = K_TOKEN then
    return;
  end;
  c := it.chan;
  it.read_low := lowest[c];
  it.read_next := next_pn[c];
  if wb.valid & wb.chan = c then
    it.read_low := wb.low;
    if !wb.token then
      it.read_next := wb.next;
    end;
  end;
  it.forward := eval.kind != K_BUBBLE & eval.kind != K_START & eval.chan = c;
end;

procedure cycle(it: item_t);
var w: write_t;
var next_item: item_t;
begin
  eval_stage(eval, w);
  next_item := pipe[DEPTH-1];
  read_stage(next_item);
  if wb.valid then
    lowest[wb.chan] := wb.low;
    if !wb.token then
      next_pn[wb.chan] := wb.next;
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

procedure new_frame(var it: item_t; kind: kind_t; c: chan_t; pn: value_t; authentic: boolean);
begin
  clear_item(it);
  it.kind := kind;
  it.chan := c;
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
      lowest[c] := 0;
      next_pn[c] := 0;
      ref_lowest[c] := 0;
      ref_next[c] := 0;
      open_valid[c] := false;
      clear_park(park[c]);
      in_open[c] := false;
      clear_item(in_frame[c]);
    end;
    clear_park(shared_park);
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

ruleset c: chan_t; v: 0..TOKEN_MAX do
  rule "lowestPN commit"
    true
  ==>
  var it: item_t;
  begin
    clear_item(it);
    it.kind := K_TOKEN;
    it.chan := c;
    it.token_value := v;
    ref_lowest[c] := v;
    cycle(it);
  end;
end;

-- A sender never runs a whole lower-half period ahead of the receiver
ruleset c: chan_t; p: 0..PN_SENT_MAX; a: boolean do
  rule "whole frame"
    !in_open[c] & (!xpn | p < pre_view(c) + LOW)
  ==>
  var it: item_t;
  begin
    new_frame(it, K_WHOLE, c, p, a);
    cycle(it);
  end;

  rule "frame start"
    !in_open[c] & (!xpn | p < pre_view(c) + LOW)
  ==>
  var it: item_t;
  begin
    new_frame(it, K_END, c, p, a);
    in_frame[c] := it;
    in_open[c] := true;
    clear_item(it);
    it.kind := K_START;
    it.chan := c;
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
   | shared_park.valid | eval.kind != K_BUBBLE | wb.valid
   | exists i: 0..DEPTH-1 do pipe[i].kind != K_BUBBLE endexists)
  | forall c: chan_t do lowest[c] = ref_lowest[c] & next_pn[c] = ref_next[c] endforall;
