Protocol models
===============

Three protocols of the block are model-checked with Rumur before their RTL:
the ingress replay pipeline, the key slot interlock and the channelized input
stage. The models are cycle by cycle and small enough to finish within five
minutes. Run them with ``make model`` (it needs the ``rumur`` package and a C
compiler, and fails when a model reports an error or runs past five minutes).
The model files are in ``model/``. ``MODEL_THREADS`` sets the number of
verifier threads, one per core by default. Rumur's deadlock check is left at
its default (stuttering) for every model, so a state from which no rule
changes the state is an error too.

Replay pipeline
---------------

``model/orb_replay.m`` has the pre-check, one stage in flight and the three
replay stages of the validator (read, evaluate and write-back, see
``internals.rst``), shared by ``NUM_CHAN`` channels. Each cycle one item of
any channel enters: a bubble, a ``lowestPN`` commit, a frame that fits in one
beat, or the start or end of a frame that spans beats. Every channel has its
own receive SAs, its own open frame at the input and at the evaluate stage,
and its own park register. A commit belongs to the channel of its SA.

The pre-check recovers the XPN upper half from the newest view of the SA's
``lowestPN`` (a pending token, the token in the evaluate stage, the parked
token of the frame's channel, the write-back stage or the table) and marks
the frame late against that value. The read stage reads the table with the
write-back stage bypassed. The evaluate stage takes the state from the
write-back stage when that holds a write of the same SA and applies tokens.
A token whose SA has a frame open there is parked in the register of its
channel and is applied when that frame's end passes. At each frame end the
evaluate stage recovers the PN again from the exact state, re-checks it,
treats a recovery that differs from the one used to decrypt as an ICV
failure, and updates ``nextPN`` and ``lowestPN`` only for a valid frame. The
write-back stage writes the table one cycle later.

A sequential reference processes every item in arrival order at the moment
it is accepted. The model asserts that every frame's outcome (OK, delayed,
late, failed) equals the reference's, and that the replay state of every SA
equals the reference's whenever the pipeline is empty. It also asserts that
no channel opens a second frame at the evaluate stage and that every frame
end meets the start of its own SA there. Both suites (32-bit PN and XPN) and
replayProtect on and off are start states. The channels are a symmetric
set, and so are the SAs of a channel.

``make model`` checks two configurations, each from a copy of the model in
``build/model/`` with ``NUM_CHAN`` set. With one channel
(``orb_replay_num_chan_1``) the model is the base design, two SAs taking
turns on one pipeline with one park register. With two channels
(``orb_replay_num_chan_2``) it is the channelized mode, in which a
``lowestPN`` commit of one channel's SA can reach the evaluate stage while
frames of both channels are open. The model derives the other bounds from
``NUM_CHAN``.

=========================== ==================== ====================
Parameter                   ``NUM_CHAN`` = 1     ``NUM_CHAN`` = 2
=========================== ==================== ====================
Channels                    1                    2
SAs per channel             2                    1
Stages between the checks   1                    1
PN space                    0 to 7               0 to 7
PNs sent                    0 to 2               0 to 1
Commits                     0 to 1               0 to 1
replayWindow                1                    1
States                      2,102,114            3,177,373
Rules fired                 33,967,308           40,319,825
Run time                    136 s                176 s
=========================== ==================== ====================

XPN has a 1-bit lower half in both. The run times are from ``make model``
with ``MODEL_THREADS=2`` while other builds kept the machine busy (a load
average of 22 to 25 on eight cores), and they are shorter on a quiet machine
or with more threads.

The model settled these points, which the validator follows:

* A second ``lowestPN`` commit of an SA whose earlier commit is parked
  replaces the parked value. Applying both in order leaves only the later
  one, so one park register per channel is enough. The first run of the
  model found the case where a single park register was asked to hold two
  tokens (two commits of one SA during one long frame), and it is a directed
  test (``irx_validator_lowpn_twice_*``).
* The pre-check must use the youngest pending or parked token of the SA,
  and it must see the token in the evaluate stage and the write-back stage,
  which have left the token queue but are not yet in the table. The final
  check must recover the PN again from the exact ``lowestPN``. With the
  re-recovery removed, both configurations find a frame whose outcome
  differs from the sequential order's.
* Every channel needs its own park register. With one register shared by
  the channels, two channels fail on this sequence: a frame of channel 0
  opens and a commit of its SA parks, a good frame of channel 1 with PN 0
  opens, and a commit of 1 for channel 1's SA finds the register taken and
  is applied at once. Channel 1's frame is then judged against the new value
  (delayed, or late with replayProtect on), although it was accepted before
  the commit. Holding the token instead would stop the single pipeline in
  front of channel 0's frame end, which is a deadlock. The directed tests
  ``irx_validator_chan_lowpn_*`` commit ``lowestPN`` of two channels' SAs
  while long frames of both are open.
* The pre-check must read the park register of the frame's own channel.
  With a pre-check that does not see parked tokens, both configurations
  fail: a commit parks behind the open frame of its SA, that frame ends at
  the input, and the next frame of the SA is checked against the old
  ``lowestPN`` before the parked value reaches the table. The directed test
  ``irx_validator_chan_park_next_l`` starts a frame of a channel right after
  the end of a frame behind which a commit is parked.
* A token of one channel is placed by the open frame of its own channel,
  not by the channel of the beat that carries it, and a frame end applies
  only its own channel's parked token. Tokens ride bubbles in the model,
  so that every channel's state is changed only by its own items.
* A sender is assumed never to send a PN a whole lower-half period (2^32)
  or more above the receiver's view at the pre-check. Without this
  assumption a frame from such a sender is accepted in the sequential order
  and failed by the pipeline. A real sender cannot skip 2^32 PNs.

Faults planted in copies of the model were found in both configurations,
and every property of the model fails under one of them. Rumur stops at the
first error, and the table gives the states explored up to it on two
threads.

==================================================== ======================== ===================== =====================
Fault                                                Property that fails      ``NUM_CHAN`` = 1      ``NUM_CHAN`` = 2
==================================================== ======================== ===================== =====================
Evaluate stage ignores the write-back stage          Frame outcome            20,481 (under 1 s)    16,841 (under 1 s)
Read stage without the write-back bypass             Frame outcome            33,044 (under 1 s)    18,054 (under 1 s)
Pre-check misses the token in the evaluate stage     Frame outcome            294,937 (3 s)         631,017 (11 s)
Pre-check misses parked tokens                       Frame outcome            1,438,903 (54 s)      1,768,830 (62 s)
Final check without the re-recovery                  Frame outcome            85,453 (1 s)          82,833 (1 s)
One park register shared by the channels             Frame outcome            (one register)        380,823 (5 s)
Write-back stage drops token writes                  Quiet state              2,417 (under 1 s)     2,464 (1 s)
Frame end leaves its channel open                    Second frame open        334,963 (6 s)         81,014 (1 s)
Frame start does not open its channel                Frame end without start  67,759 (1 s)          11,015 (under 1 s)
==================================================== ======================== ===================== =====================

To stay within five minutes one channel sends PNs up to 2 and commits up to
1, where the first model sent PNs up to 3 and commits up to 2, and it has one
stage in flight before the read stage in place of two. A first run of two
channels with PNs up to 2 passed 17 million states in five minutes without
finishing, so two channels send PNs up to 1. The cases that need larger PNs
(windows, XPN recovery across the lower half) belong to one SA and are
checked with one channel.

The model leaves out two frames ending in one beat (the evaluate stage
handles items one at a time, which is the order that the second lane's
candidate selection must reproduce, and the unit tests cover it), the
``SA_VALID`` token that also sets ``nextPN``, the strip and marking of
frames, and stalls (the ingress pipeline holds as a whole, which does not
change the order of items).

Until this version the two configurations were two files,
``orb_replay.m`` for the base design and ``orb_replay_chan.m`` for two
channels. With two channels the model explores the same 3,177,373 states
and fires the same 40,319,825 rules as ``orb_replay_chan.m`` did. With one
channel it has the rules, assertions and invariant of the old
``orb_replay.m``, but a frame now keeps one flag (authentic and decrypted
with the PN it was sent with) in place of its sent PN and authenticity, as
the channel model did. The check reads only that flag, so the outcome is
unchanged and the state count falls from 2,404,556 to 2,102,114. A copy
with the two fields put back explores exactly 2,404,556 states and fires
38,685,010 rules, the figures of the old model. The two constants of
``orb_replay_chan.m`` that selected a shared park register and a pre-check
of another channel's register are gone, and those faults are planted in
copies like the others.

The merged model needs more CPU time than the old ones, 9 % more with one
channel (although it explores fewer states) and 10 % more with two. Run side
by side on one thread each, one channel took 282 s (182 s of CPU time) against 271 s
(167 s) for the old ``orb_replay.m``, and two channels took 283 s (206 s)
against 269 s (188 s) for ``orb_replay_chan.m``.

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
