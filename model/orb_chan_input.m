-- Channelized input stage, beat pool and token queues
--
-- Four channels share one pool of beats. Each stored beat keeps its channel
-- and its rank among the stored beats of that channel, and the pool list is
-- in arrival order, which stands for the age matrix of the RTL. Each channel
-- has its own token queue, and every token counts the beats of its channel
-- stored ahead of it. The data is abstracted away. A beat waits for the next
-- beat of its channel when its flag is set: on ingress when it ends inside a
-- frame, on egress when a frame starts in it without its first 64 bytes.

const
  NCHAN: 4;
  POOL: 6;
  CHAN_LIMIT: 6;
  TQ: 2;
  TOKENS: 2;
  HIST: 8;

type
  chan_t: scalarset(NCHAN);
  rank_t: 0..POOL-1;
  count_t: 0..POOL;
  tcount_t: 0..TQ;
  kind_t: enum { I_BEAT, I_TOKEN };

  entry_t: record
    chan: chan_t;
    rank: rank_t;
  end;

  token_t: record
    wait: count_t;
  end;

var
  egress: boolean;
  pool: array [0..POOL-1] of entry_t;
  used: count_t;
  count: array [chan_t] of count_t;
  newest_wait: array [chan_t] of boolean;
  tq: array [chan_t] of array [0..TQ-1] of token_t;
  tn: array [chan_t] of tcount_t;
  -- Items of each channel in acceptance order, kept only for the checks
  hist: array [chan_t] of array [0..HIST-1] of kind_t;
  hn: array [chan_t] of 0..HIST;
  -- Set once a beat has waited only for a second token of its channel
  token_blocked: boolean;

-- Head beat of a channel may leave: it needs no later beat, or that beat is
-- here, and no second token of the channel is due ahead of it
function chan_ready(c: chan_t): boolean;
begin
  return count[c] > 0 & (count[c] >= 2 | !newest_wait[c]);
end;

function second_due(c: chan_t): boolean;
begin
  return tn[c] = 2 & tq[c][1].wait = 0;
end;

function chan_releasable(c: chan_t): boolean;
begin
  return chan_ready(c) & !second_due(c);
end;

function token_due(c: chan_t): boolean;
begin
  return tn[c] > 0 & tq[c][0].wait = 0;
end;

-- Stored beats of a channel
function entries_of(c: chan_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: 0..POOL-1 do
    if i < used then
      if pool[i].chan = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Older stored beats of the channel of entry i
function older_of(i: 0..POOL-1): count_t;
var n: count_t;
begin
  n := 0;
  for j: 0..POOL-1 do
    if j < i then
      if pool[j].chan = pool[i].chan then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Oldest pool entry that may leave, or POOL for none
function pick(): 0..POOL;
var found: 0..POOL;
begin
  found := POOL;
  for i: 0..POOL-1 do
    if found = POOL & i < used then
      if pool[i].rank = 0 & chan_releasable(pool[i].chan) then
        found := i;
      end;
    end;
  end;
  return found;
end;

procedure hist_push(c: chan_t; k: kind_t);
begin
  assert hn[c] < HIST "history overflow";
  hist[c][hn[c]] := k;
  hn[c] := hn[c] + 1;
end;

procedure hist_pop(c: chan_t; k: kind_t);
begin
  assert hn[c] > 0 & hist[c][0] = k "item leaves out of its channel's order";
  for i: 0..HIST-2 do
    if i + 1 < hn[c] then
      hist[c][i] := hist[c][i+1];
    else
      undefine hist[c][i];
    end;
  end;
  undefine hist[c][HIST-1];
  hn[c] := hn[c] - 1;
end;

-- Send the head token of a channel
procedure emit_token(c: chan_t);
begin
  assert tq[c][0].wait = 0 "token passes an earlier beat of its channel";
  hist_pop(c, I_TOKEN);
  for i: 0..TQ-2 do
    if i + 1 < tn[c] then
      tq[c][i] := tq[c][i+1];
    else
      undefine tq[c][i];
    end;
  end;
  undefine tq[c][TQ-1];
  tn[c] := tn[c] - 1;
end;

-- Send pool entry i
procedure release(i: 0..POOL-1);
var c: chan_t;
begin
  c := pool[i].chan;
  for j: 0..POOL-1 do
    if j < i then
      assert pool[j].chan != c "beat passes an older beat of its channel";
    end;
  end;
  hist_pop(c, I_BEAT);
  for j: 0..POOL-1 do
    if j < used & j != i & pool[j].chan = c then
      pool[j].rank := pool[j].rank - 1;
    end;
  end;
  for j: 0..POOL-2 do
    if j >= i then
      if j + 1 < used then
        pool[j] := pool[j+1];
      else
        undefine pool[j];
      end;
    end;
  end;
  undefine pool[POOL-1];
  used := used - 1;
  count[c] := count[c] - 1;
  for t: 0..TQ-1 do
    if t < tn[c] then
      assert tq[c][t].wait > 0 "beat passes a token of its channel";
      tq[c][t].wait := tq[c][t].wait - 1;
    end;
  end;
  assert count[c] > 0 | !newest_wait[c] "waiting beat released alone";
end;

-- One clock. Ready and the token ready come from the state at the start of
-- the cycle, before anything of this cycle is known.
procedure cycle(adv: boolean; beat: boolean; bc: chan_t; wait: boolean;
                token: boolean; tc: chan_t; ec: chan_t);
var ready: boolean;
var tok_ready: boolean;
var i: 0..POOL;
var any_due: boolean;
var queued: 0..NCHAN*TQ;
var x: chan_t;
begin
  ready := adv & used < POOL;
  for c: chan_t do
    if count[c] = CHAN_LIMIT then
      ready := false;
    end;
  end;
  tok_ready := true;
  queued := 0;
  for c: chan_t do
    if tn[c] = TQ then
      tok_ready := false;
    end;
    queued := queued + tn[c];
  end;

  if adv then
    -- Release the oldest releasable beat, and a token with it. The token of
    -- the released beat's channel goes first when it is due.
    i := pick();
    for c: chan_t do
      if chan_ready(c) & second_due(c) then
        token_blocked := true;
      end;
    end;
    if i = POOL then
      for j: 0..POOL-1 do
        if j < used then
          assert !(pool[j].rank = 0 & chan_releasable(pool[j].chan))
            "releasable beat left waiting";
        end;
      end;
    end;
    any_due := false;
    for c: chan_t do
      if token_due(c) then
        any_due := true;
      end;
    end;
    if i < POOL & token_due(pool[i].chan) then
      emit_token(pool[i].chan);
    elsif any_due then
      if token_due(ec) then
        emit_token(ec);
      else
        for c: chan_t do
          if token_due(c) & tn[c] > 0 then
            x := c;
          end;
        end;
        emit_token(x);
      end;
    end;
    if i < POOL then
      release(i);
    end;
  end;

  -- Accept the arriving beat
  if beat & ready then
    assert count[bc] < POOL "channel count overflow";
    pool[used].chan := bc;
    pool[used].rank := count[bc];
    used := used + 1;
    count[bc] := count[bc] + 1;
    newest_wait[bc] := wait;
    hist_push(bc, I_BEAT);
  end;

  -- Accept the arriving token, behind every beat of its channel taken so far
  if token & tok_ready & queued < TOKENS then
    tq[tc][tn[tc]].wait := count[tc];
    tn[tc] := tn[tc] + 1;
    hist_push(tc, I_TOKEN);
  end;
end;

procedure reset();
begin
  for i: 0..POOL-1 do
    undefine pool[i];
  end;
  used := 0;
  token_blocked := false;
  for c: chan_t do
    count[c] := 0;
    newest_wait[c] := false;
    for t: 0..TQ-1 do
      undefine tq[c][t];
    end;
    tn[c] := 0;
    for h: 0..HIST-1 do
      undefine hist[c][h];
    end;
    hn[c] := 0;
  end;
end;

startstate "ingress"
  egress := false;
  reset();
end;

startstate "egress"
  egress := true;
  reset();
end;

-- Beats and tokens in every combination. The choice ec names the token
-- sent when tokens of two channels are due and neither rides the beat.
function due_count(): 0..NCHAN;
var n: 0..NCHAN;
begin
  n := 0;
  for c: chan_t do
    if token_due(c) then
      n := n + 1;
    end;
  end;
  return n;
end;

function flags_ok(open: boolean; late: boolean): boolean;
begin
  return (egress | !late) & (open | !late);
end;

function pick_ok(ec: chan_t): boolean;
begin
  return due_count() >= 2 & token_due(ec);
end;

ruleset bc: chan_t; open: boolean; late: boolean; tc: chan_t do
  rule "beat and token"
    flags_ok(open, late) & due_count() <= 1
  ==>
  begin
    cycle(true, true, bc, egress ? open & late : open, true, tc, tc);
  end;
end;

ruleset bc: chan_t; open: boolean; late: boolean do
  rule "beat"
    flags_ok(open, late) & due_count() <= 1
  ==>
  begin
    cycle(true, true, bc, egress ? open & late : open, false, bc, bc);
  end;
end;

ruleset tc: chan_t do
  rule "token"
    due_count() <= 1
  ==>
  begin
    cycle(true, false, tc, false, true, tc, tc);
  end;
end;

-- Without input the channel argument means nothing
ruleset x: chan_t do
  rule "idle"
    due_count() <= 1
  ==>
  begin
    cycle(true, false, x, false, false, x, x);
  end;
end;

ruleset bc: chan_t; open: boolean; late: boolean; tc: chan_t; ec: chan_t do
  rule "beat and token, two tokens due"
    flags_ok(open, late) & pick_ok(ec)
  ==>
  begin
    cycle(true, true, bc, egress ? open & late : open, true, tc, ec);
  end;
end;

ruleset bc: chan_t; open: boolean; late: boolean; ec: chan_t do
  rule "beat, two tokens due"
    flags_ok(open, late) & pick_ok(ec)
  ==>
  begin
    cycle(true, true, bc, egress ? open & late : open, false, bc, ec);
  end;
end;

ruleset tc: chan_t; ec: chan_t do
  rule "token, two tokens due"
    pick_ok(ec)
  ==>
  begin
    cycle(true, false, tc, false, true, tc, ec);
  end;
end;

ruleset ec: chan_t do
  rule "idle, two tokens due"
    pick_ok(ec)
  ==>
  begin
    cycle(true, false, ec, false, false, ec, ec);
  end;
end;

-- The front holds: no beat moves, a token may still be taken
ruleset tc: chan_t do
  rule "hold with a token"
    true
  ==>
  begin
    cycle(false, false, tc, false, true, tc, tc);
  end;
end;

-- Beat room never runs out, whichever channel stops and for how long,
-- until a beat has had to wait for a second token of its channel
invariant "ready never falls"
  token_blocked | (used < POOL & forall c: chan_t do count[c] < CHAN_LIMIT endforall);

invariant "no beat or token lost or duplicated"
  forall c: chan_t do
    count[c] = entries_of(c) & hn[c] = count[c] + tn[c]
  endforall;

invariant "ranks follow arrival order"
  forall i: 0..POOL-1 do
    i < used -> pool[i].rank = older_of(i)
  endforall;
