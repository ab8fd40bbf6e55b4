Protocol models
===============

Three protocols of the block are model-checked with Rumur before their RTL:
the ingress replay pipeline, also with channels, the key slot interlock and
the channelized input stage. The models are cycle by cycle and small enough to
finish within five minutes. Run them with
``make model`` (it needs the ``rumur`` package and a C compiler, and fails
when a model reports an error or runs past five minutes). The model files
are in ``model/``. Rumur's deadlock check is left at its default
(stuttering) for every model, so a state from which no rule changes the
state is an error too.

Replay pipeline
---------------

``model/orb_replay.m`` has two receive SAs, the pre-check, one stage in
flight and the three replay stages of the validator (read, evaluate and
write-back, see ``internals.rst``). Each cycle one item enters: a bubble, a
``lowestPN`` commit, a frame that fits in one beat, or the start or end of a
frame that spans beats. The pre-check recovers the XPN upper half from the
newest view of the SA's ``lowestPN`` (a pending token, the token in the
evaluate stage, a parked token, the write-back stage or the table) and marks
the frame late against that value. The read stage reads the table with the
write-back stage bypassed. The evaluate stage takes the state from the
write-back stage when that holds a write of the same SA, applies tokens,
parks a token whose SA has a frame open there, and at each frame end
recovers the PN again from the exact state, re-checks it, treats a recovery
that differs from the one used to decrypt as an ICV failure, and updates
``nextPN`` and ``lowestPN`` only for a valid frame. The write-back stage
writes the table one cycle later. A sequential reference processes every
item in arrival order at the moment it is accepted. The model asserts that
every frame's outcome (OK, delayed, late, failed) equals the reference's,
and that the replay state equals the reference's whenever the pipeline is
empty. Both suites (32-bit PN and XPN) and replayProtect on and off are
start states, and the two SAs are a symmetric set.

=========================== ================================================
Parameter                   Value
=========================== ================================================
SAs                         2
Stages between the checks   1, then read, evaluate and write-back
PN space                    0 to 7, with a 1-bit lower half for XPN
PNs sent                    0 to 2, authentic or forged
Commits                     0 to 1
replayWindow                1
States                      2.4 million (84 s on eight threads)
=========================== ================================================

The model settled these points, which the validator follows:

* A second ``lowestPN`` commit of an SA whose earlier commit is parked
  replaces the parked value. Applying both in order leaves only the later
  one, so one park register is enough. The first run of the model found the
  case where a single park register was asked to hold two tokens (two
  commits of one SA during one long frame), and it is a directed test
  (``irx_validator_lowpn_twice_*``).
* The pre-check must use the youngest pending or parked token of the SA,
  and it must see the token in the evaluate stage and the write-back stage,
  which have left the token queue but are not yet in the table. The final
  check must recover the PN again from the exact ``lowestPN``. With the
  re-recovery removed, the model finds a frame that the pipeline accepts and
  the sequential order rejects.
* A sender is assumed never to send a PN a whole lower-half period (2^32)
  or more above the receiver's view at the pre-check. Without this
  assumption a frame from such a sender is accepted in the sequential order
  and failed by the pipeline. A real sender cannot skip 2^32 PNs.

Three faults planted in copies of the model were found, each within 20 s:
an evaluate stage that ignores the write-back stage, a read stage without
the write-back bypass, and a pre-check that does not see the token in the
evaluate stage.

The model leaves out two frames ending in one beat (the evaluate stage
handles items one at a time, which is the order that the second lane's
candidate selection must reproduce, and the unit tests cover it), the
``SA_VALID`` token that also sets ``nextPN``, the strip and marking of
frames, and stalls (the ingress pipeline holds as a whole, which does not
change the order of items). To stay within five minutes it sends PNs up to
2 and commits up to 1, where the first model sent PNs up to 3 and commits up
to 2, and it has one stage in flight before the read stage in place of two.

Replay pipeline with channels
-----------------------------

In channelized mode one frame per channel can be open at the evaluate
stage, and a ``lowestPN`` commit of one channel's SA can reach that stage
while frames of several channels are open. ``model/orb_replay_chan.m`` is
the replay model with two channels interleaved per cycle in any order. Each
channel has one receive SA, its own open frame at the input and at the
evaluate stage, and its own park register. A token belongs to the channel of
its SA. It parks behind the open frame of its own channel and is applied
when that frame's end passes the evaluate stage. The pre-check of a frame
reads the pending tokens of its SA and the park register of its own channel.
The sequential reference, the outcome check at every frame end and the
quiet-state invariant are those of the replay model above, per SA.

=========================== ================================================
Parameter                   Value
=========================== ================================================
Channels                    2, one SA each, a symmetric set
Stages between the checks   1, then read, evaluate and write-back
PN space                    0 to 7, with a 1-bit lower half for XPN
PNs sent                    0 to 1, authentic or forged
Commits                     0 to 1
replayWindow                1
States                      3.2 million (36 s on eight threads)
=========================== ================================================

Two constants select the variants below. The model decides these points:

* Every channel needs its own park register. With the single register of
  the base design, shared by the channels, the model fails within 40 s on
  this sequence: a frame of channel 1 opens and a commit of its SA parks, a
  frame of channel 0 with PN 0 opens, and a commit of 1 for channel 0's SA
  finds the register taken and is applied at once. The good frame of
  channel 0 is then judged late against the new value, although it was
  accepted before the commit. Holding the token instead would stop the
  single pipeline in front of channel 1's frame end, which is a deadlock.
  The directed tests ``irx_validator_chan_lowpn_*`` commit ``lowestPN`` of
  two channels' SAs while long frames of both are open.
* The pre-check must read the park register of the frame's own channel.
  With the pre-check reading only the other channel's register, the model
  fails within 70 s: a commit of channel 0 parks behind its open frame, the
  frame ends, and the next frame of channel 0 is checked against the old
  ``lowestPN`` before the parked value reaches the table. The directed test
  ``irx_validator_chan_park_next_l`` starts a frame of a channel right
  after the end of a frame behind which a commit is parked.
* A token of one channel is placed by the open frame of its own channel,
  not by the channel of the beat that carries it, and a frame end applies
  only its own channel's parked token. Tokens ride bubbles in the model,
  so that every channel's state is changed only by its own items.

A first run with PNs up to 2 passed 17 million states in five minutes
without finishing, so the channel model sends PNs up to 1. The cases that
need larger PNs (windows, XPN recovery across the lower half) belong to one
SA and are checked by the replay model above. The model leaves out the same
points as that model.

Slot interlock
--------------

``model/orb_interlock.m`` has one direction with two SA slots and its install
engine. Frames and the engine's tokens enter at the input stage and move
through three front stages (input, classifier, selection) into a one-beat
buffer and then through three back stages (key read, H-power read,
retirement). The front and back domains each hold or advance as a whole in
every cycle, so a frame can wait before selection under backpressure. The
selection stage applies the not-valid and valid tokens to the slot valid
bits, counts selecting frames up and acknowledges the not-valid token. The
engine takes a held command, sends the not-valid token, waits for the
acknowledgement, waits for the slot's count to reach zero, writes the key
(a version number per slot) and sends the valid token. Every frame records
the key version at its first segment.

The model asserts that every frame that selects a slot reads, at both
memory reads, the key version it entered with, that counts never underflow
or overflow, and that the engine receives no acknowledgement it does not
expect. Two liveness properties require that a held install command is
always eventually taken and that every count can return to zero. Deadlock
detection is on. It explores 0.4 million states in about 11 s.

Two faults planted in copies of the model were found: an engine that
samples the count without waiting for the acknowledgement (design review
R9), and a retirement point that misses frames of one slot (R10).

The model leaves out the memory copies and read steering (a write is atomic
in the model), frames dropped before selection, and receive SC changes.

Channelized input stage
-----------------------

``model/orb_chan_input.m`` has the beat storage, the token queues and the
release rule of the input stage in channelized mode, with four channels and
the data left out. The beats of all channels share one pool of six entries.
Each entry keeps its channel and its rank among the stored beats of that
channel, and the order of the pool list stands for the age matrix of the RTL.
A beat carries one flag, set when it cannot leave before the next beat of its
channel has arrived. On ingress the flag means that the beat ends inside a
frame. On egress it means that a frame starts in the beat without its first
64 bytes, which the model draws as a frame open at the end of the beat with a
start in its last three segments. Both rules are start states of the same
model, because the egress input stage uses the same queues.

Each cycle the model may take one beat of any channel with any flag, one
token of any channel, or neither, or hold the front. ``ready`` comes from the
pool fill at the start of the cycle and ``tok_ready`` from the token queues
alone, so neither depends on the channel that arrives. A channel's oldest beat
may leave when the channel has a second beat or its newest beat does not
wait. Among those, the oldest beat leaves, one per cycle. Every token waits
in a queue of two for its own channel and counts the beats of its channel
stored ahead of it. A token is due when that count is zero. The due token of
the leaving beat's channel goes with the beat, ahead of its frames, and
otherwise any due token may go on its own.

The model asserts that every beat and token leaves in its channel's order of
acceptance, that no token passes an earlier beat of its channel and no beat a
token, that nothing is lost or duplicated, that the ranks agree with the
arrival order, and that a releasable beat is never left waiting while nothing
leaves, so a channel that stops with a waiting beat holds back only its own
beats. No bound is needed on when a channel's next beat follows: every
channel can stop at any point for as long as it likes, and ``ready`` never
falls.

=========================== ================================================
Parameter                   Value
=========================== ================================================
Channels                    4, a symmetric set
Beat pool                   6 entries
Token queue                 2 per channel, at most 2 tokens stored in all
States                      0.1 million (about 50 s on eight threads)
=========================== ================================================

The model settled these points, which the input stage follows:

* Six entries are the least that keep ``ready`` high. At most one beat per
  channel waits for a later beat, so once five beats are stored one of them
  can leave, and the registered credit needs one more entry. With five
  entries the model drives four channels to a waiting beat each, adds a beat,
  and ``ready`` falls. This is also why queues of three beats per channel
  fail (design review C5), and the testbench drives that sequence
  (``irx_input_chan_c5``). With a limit of five beats per channel in place
  of the shared pool, the model fails in the same way after 14 cycles: four
  channels hold a waiting beat, each gets its next beat, and one channel then
  sends clean beats while the older beats leave first, until its queue holds
  five. Separate queues therefore need six beats each, 24 in all, against six
  entries for the pool.
* A beat must not pass a second token of its channel that is due with the
  first. Two tokens of one channel accepted with no beat of the channel
  between them become due together, and only one token leaves per cycle, so
  the channel's next beat waits one cycle. When every other stored beat is
  waiting for its channel's next beat, that cycle releases nothing, and the
  model found ``ready`` falling with six entries after four such steps. No
  pool size removes this under tokens in every cycle, so the ``ready``
  property holds until such a wait has happened, and the testbench drives the
  case (``irx_input_chan_tokens``), checking that every frame and token
  leaves in its channel's order.
* The token that the leaving beat's channel has due must leave with that
  beat. With the choice left free, the model finds a beat that leaves ahead
  of its channel's due token.

Three faults planted in copies of the model were found, each within a
second: a release that ignores a second due token, a token count that leaves
out the beat accepted in the same cycle, and a token choice that does not
prefer the leaving beat's channel. A pool of five entries fails within a
second as described above.

The model leaves out the splitting of a beat with more than ``MAX_SOF``
starts, ends or ``dlast`` segments (a split holds the release for a cycle,
which lets ``ready`` fall as in the base design, and well-formed frames of 64
bytes or more never split on the large bus), the patch of a held beat whose
frame a new start cuts short (the patch clears the flag of a beat that has a
next beat anyway), reset, and more than two tokens at once, which keeps the
run within five minutes.
