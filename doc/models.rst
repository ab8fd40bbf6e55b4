Protocol models
===============

Two protocols of the block are model-checked with Rumur before their RTL:
the ingress replay pipeline, also with channels, and the key slot interlock. Both models are
cycle by cycle and small enough to finish within five minutes. Run them with
``make model`` (it needs the ``rumur`` package and a C compiler, and fails
when a model reports an error or runs past five minutes). The model files
are in ``model/``. Rumur's deadlock check is left at its default
(stuttering) for both models, so a state from which no rule changes the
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
