Unit interfaces
===============

This page fixes what passes between the units of ``orb_macsec``. The port
behaviour seen by a user is in ``interface.rst``. Field positions, codes and
register offsets are in ``rtl/orb_macsec_defs.vh`` and are not repeated here.

Conventions
-----------

Every module with control state has ``clk`` and an active-high synchronous
``rst``. Modules that hold only datapath registers (the AES lane and its
pipes, delay lines) have no reset. Parameters
``NUM_SEG`` and ``MAX_SOF`` are passed down from the top. Index widths
(``ORB_SECY_W``, ``ORB_SC_W``, ``ORB_SA_W``) are sized for the large build
and used by both builds, so the small build leaves the upper bits zero.

Per-segment signals are packed with segment ``k`` at ``[k*W +: W]``. Byte
``b`` of segment ``k`` is ``data[128*k + 8*b +: 8]``, and byte 0 is the first
on the wire. Per-frame arrays are packed by slot:

* start slot ``s`` is the ``s``-th segment with ``sop`` set in the beat,
  counted from segment 0, and holds the descriptor of that frame;
* end slot ``t`` is the ``t``-th segment with ``dlast`` set (or ``tag_valid``
  on the GCM output), and holds that frame's ICV or tag.

A beat never has more than ``MAX_SOF`` starts, ``MAX_SOF`` ends and
``MAX_SOF`` ``dlast`` segments after the input splitter, so every slot array
has ``MAX_SOF`` entries.

Block values (key, salt, H powers, tag as computed, SCI, PN) are numbers with
the first byte on the wire in the most significant position, as in the GCM
and IEEE 802.1AE texts. A 128-bit key sits in ``key[255:128]``. A received ICV
on a bus-order sideband keeps bus order (byte 0 in bits ``[7:0]``).

Channels
--------

In the channelized mode of the large build every beat carries its channel
(``ORB_CHAN_W`` bits) from the input stage to the output, beside its valid
bit. Each bundle ``X_valid`` between units has ``X_chan`` with the same
timing, and the GCM core carries the channel with the same latency as its
user bits. ``orb_macsec`` registers ``chan_en`` from ``chan_mode`` while
``rst`` is high and gives it to every unit that keeps state per channel or
forms an index from the channel. With ``chan_en`` low every channel is 0 and
each unit works as in the base design. The small build has ``NUM_CHAN`` 1, so
its per-channel arrays have one entry.

A stage that keeps state for a frame open across a beat boundary keeps one
such context per channel and selects it with the beat's channel. Where the
context sits in a one-cycle loop, the stage selects the context of the next
beat a cycle early from the channel of the beat in the stage before it, and
forwards the updated context when two beats of one channel follow each
other.

Every token carries the channel of the entry it names in ``ORB_T_CHAN``,
which its source sets (0 with ``chan_en`` low). The input stage of each
direction keeps a token queue per channel and releases a token once every
beat of its channel that was accepted before it has left. From then on the
token rides a beat of any channel or a bubble, and every stage applies it by
its index as before.

Segment sideband
----------------

=============== ============== ==============================================
Signal          Width          Meaning
=============== ============== ==============================================
``sop``         ``NUM_SEG``    Frame starts in this segment.
``eop``         ``NUM_SEG``    Frame ends in this segment.
``empty``       ``4*NUM_SEG``  Unused bytes at the top of an ``eop`` segment.
``err``         ``NUM_SEG``    Error, meaningful with ``eop``.
``dlast``       ``NUM_SEG``    Last byte of secure data is in this segment.
``dlast_pos``   ``4*NUM_SEG``  Byte index of that byte within the segment.
=============== ============== ==============================================

``dlast`` is set once for every frame whose descriptor has ``GCM_EN`` set. On
ingress it is also set for frames that are stripped without a check (SA not
in use under Check or Disabled, and unchecked frames), so that the strip
stage knows where the ICV starts. Secure data starts after the SecTAG (byte
20, or 28 with an SCI) and ends at the ``dlast`` byte. The ICV follows it
directly.

Descriptor
----------

The selection stage (``orb_tx_sa``, ``orb_irx_parser``) builds one
``ORB_DESC_W``-bit descriptor per start (``ORB_D_*`` fields). ``OUTCOME`` is
``PENDING`` while the outcome is open and a final code once it is known.
``GCM_EN`` sends the frame through the GCM datapath. The GCM datapath uses
``GCM_EN``, ``CONF``, ``OFFSET``, ``TAG_LONG``, ``SUITE``, ``SA``, ``SCI`` and
``PN`` only. A equals 12 bytes of addresses plus the SecTAG (8 bytes, or 16
with ``TAG_LONG``) plus the offset (0, 30 or 50) when ``CONF`` is set, and A
is the whole secure data otherwise or when the offset reaches past its end.
The key length is taken from ``SUITE`` bit 0.

Tokens
------

A token is an ``ORB_TOK_W``-bit word (``ORB_T_*`` fields). It rides with a
beat (or a bubble) through each pipeline and is applied by every stage that
owns the table it names before that stage handles the frames of the beat it
rides with. A direction accepts at most one token per cycle on
``tok_valid``/``tok_ready``. ``tok_ready`` has one bit per channel, the
channel's token credit, and a token is taken when ``tok_valid`` and the bit of
its ``CHAN`` are high. Each bit is a register that is high while the input
stage can queue one more token of that channel, so no bit depends on the token
offered in the same cycle. In the base mode every token uses bit 0. The key
store and the register block offer a token only while its channel's bit is
high, so every offered token is taken, and a token whose channel has no
credit waits at its source without holding the tokens of other channels. A
token accepted in cycle ``t`` applies to every
frame whose first segment is accepted at the direction's input port after
``t``, and to no frame accepted in or before ``t``. ``orb_regs`` raises BVALID
of a commit in the cycle in which its token is accepted, which gives the
commit rule of ``interface.rst``.

================ ======================= ====================================
Operation        Index                   Owners
================ ======================= ====================================
``RULE``         rule                    ``orb_etx_classifier``
``SECY``         SecY                    ``orb_tx_sa``, ``orb_irx_parser``
``TXSC_AN``      SecY, data[1:0] = AN    ``orb_tx_sa``
``SA_INVAL``     SA slot                 ``orb_tx_sa`` or ``orb_irx_parser``
``SA_VALID``     SA slot, data = PN      ``orb_tx_sa`` (nextPN), parser and
                                         validator (lowestPN = nextPN = PN)
``LOWPN``        receive SA,             ``orb_irx_validator``
                 data[63:0] = PN
``RXSC``         receive SC              ``orb_irx_parser``
``RXSC_OFF``     receive SC              ``orb_irx_parser`` (SC stops matching)
``PORT``         none                    classifier (default action),
                                         parser (default SecY, implicit SCI)
================ ======================= ====================================

Egress receives ``RULE``, ``SECY``, ``TXSC_AN``, ``PORT`` and the transmit
``SA_*`` tokens. Ingress receives ``SECY``, ``PORT``, ``LOWPN``, ``RXSC``,
``RXSC_OFF`` and the receive ``SA_*`` tokens. A token with ``ACK`` set makes
the selection stage pulse ``tok_ack_valid`` with ``tok_ack_src`` equal to the
token's ``SRC`` and ``tok_ack_chan`` equal to its ``CHAN`` in the cycle it
applies the token. The selection stage acknowledges the tokens of one channel
in the order it took them. Each source has at most one acknowledged token in
flight per direction and channel.

In the channelized mode the source sets ``CHAN`` to the channel of the entry
that the token names, and in the base mode it leaves ``CHAN`` at 0. The
channel is these bits of the index:

===================================== ==================================
Operation                             Channel
===================================== ==================================
``RULE``, ``SECY``, ``TXSC_AN``       index[5:4]
transmit ``SA_INVAL``, ``SA_VALID``   index[7:6]
receive ``SA_INVAL``, ``SA_VALID``,   index[8:7]
``LOWPN``
``RXSC``, ``RXSC_OFF``                index[6:5]
``PORT``                              index[1:0], the channel that the
                                      commit names
===================================== ==================================

In the base mode a ``PORT`` token's index means nothing.
The other fields of a token word mean nothing while ``ORB_T_VALID`` is clear,
and no stage may act on them.

The validator applies ``LOWPN`` at its pre-check and parks it at the
evaluate stage while a frame of the same SA is open there (design review R8).
See `Ingress replay stages`_.

Key store ports
---------------

Each direction has one set of these ports on ``orb_key_store``. The prefix is
``etx_`` or ``irx_``. ``NUM_CHAN`` is 4 in the large build and 1 in the small
build, and ``chan_en`` selects the channelized mode.

=================== ======================== ==================================
Signal              Width                    Meaning
=================== ======================== ==================================
``sel_valid``       ``MAX_SOF``              A frame selected this slot (count
                                             up). Only frames with ``GCM_EN``.
``sel_sa``          ``MAX_SOF*ORB_SA_W``     Slot per lane.
``ret_valid``       ``MAX_SOF``              A frame that selected a slot has
                                             retired (count down).
``ret_sa``          ``MAX_SOF*ORB_SA_W``     Slot per lane.
``key_rd_en``       ``MAX_SOF``              Key memory read.
``key_rd_addr``     ``MAX_SOF*ORB_SA_W``     Slot.
``key_rd_data``     ``MAX_SOF*ORB_KEY_W``    Valid exactly one cycle after
                                             ``key_rd_en``, for that cycle only.
``hpw_rd_en``       ``MAX_SOF``              H-power memory read.
``hpw_rd_addr``     ``MAX_SOF*ORB_SA_W``     Slot.
``hpw_rd_data``     ``MAX_SOF*ORB_HPW_W``    As ``key_rd_data``.
``tok_valid``       1                        Token to ``orb_regs``, offered
                                             only with its channel's credit.
``tok_ready``       ``NUM_CHAN``             Token credit per channel.
``tok``             ``ORB_TOK_W``            ``SA_INVAL`` or ``SA_VALID``.
``tok_ack_valid``   1                        From the selection stage.
``tok_ack_src``     1                        Source of the acknowledged token.
``tok_ack_chan``    ``ORB_CHAN_W``           Channel of the acknowledged token.
``inst_valid``      1                        Command from ``orb_regs``.
``inst_ready``      1                        Command accepted and copied.
``inst_op``         1                        ``ORB_INST_INSTALL`` or ``DISABLE``.
``inst_slot``       ``ORB_SA_W``             Slot.
``inst_k256``       1                        256-bit key.
``inst_key``        256                      Key, 128-bit key in ``[255:128]``.
``inst_salt``       96                       Salt.
``inst_ssci``       32                       SSCI.
``inst_pn``         64                       Initial PN of the slot.
``inst_pending``    ``NUM_CHAN``             One bit per channel that holds a
                                             command.
``inst_done``       ``NUM_CHAN``             One-cycle pulse per channel when
                                             its valid token is accepted, or
                                             for ``DISABLE`` the cycle after
                                             its not-valid token is accepted.
                                             The key store ORs the channels
                                             for its ``*_inst_done`` output.
=================== ======================== ==================================

Read data is not held by the memory. The reader captures it in a register
that ignores advance (review R7). ``orb_key_store`` also answers one receive
SC query per channel for the receive SC commits: ``q_sc``
(``NUM_CHAN*ORB_SC_W``, channel ``c`` at ``[c*ORB_SC_W +: ORB_SC_W]``) with
``q_sc_idle`` (``NUM_CHAN``), whose bit ``c`` is set when the four receive
slots of channel ``c``'s SC have no frame in flight.

Install engine
--------------

Each direction's ``orb_install_engine`` holds one command per channel. The
command's channel comes from its slot (``inst_slot[7:6]`` on egress and
``[8:7]`` on ingress in the channelized mode, always 0 in the base mode). The
engine takes a presented command only while its channel holds none, so a
command of a busy channel stays presented and holds the write channel of
``orb_regs`` until the earlier command of that channel completes. It copies
``inst_slot``, ``inst_k256``, ``inst_key``, ``inst_salt``, ``inst_ssci`` and
``inst_pn`` when it takes the command, so the staging registers can change
while the install waits for its drain.

For each command the engine sends ``SA_INVAL`` with ``ACK`` set, waits for the
acknowledgement of its own channel, then for an in-flight count of zero on
its slot, writes every memory copy and sends ``SA_VALID`` with ``inst_pn`` as
data. ``inst_ready`` is given in the cycle the ``SA_INVAL`` token is accepted,
so that the command's write response follows the commit rule. One token
leaves per cycle, that of the lowest channel that has a token to send and
credit. A channel without credit keeps its token, and its ``CMD`` write stays
unanswered while that token is ``SA_INVAL``. The
channels share one key expansion and H-power unit, which serves the waiting
commands lowest channel first, and one write port, which writes the
``MAX_SOF+1`` copies of one slot in consecutive cycles. A channel that waits
for its acknowledgement or drain holds neither. In the base mode the powers
are made by one multiplier in seven steps, exactly as before, and in the
channelized mode by two multipliers in four steps, so four installs of four
channels presented together all complete within about 410 cycles. The key
store itself never waits for a frame. The acknowledgement arrives when the
selection stage applies the token, and the in-flight counts fall as frames
retire.

Register block
--------------

``orb_regs`` takes ``NUM_CHAN`` and ``chan_en``, and reports both in
``REG_CHAN``. Its write channel takes one write at a time and answers a
commit in the cycle its token is accepted, as in `Tokens`_, and an install
command in the cycle the engine takes it. It takes ``etx_tok_ready`` and
``irx_tok_ready`` with one bit per channel and passes them to the key store
as ``ks_etx_tok_ready`` and ``ks_irx_tok_ready``. A channel's slot in a
direction is free in a cycle in which its credit bit is high and the key
store offers no token. A commit token is offered when the slots of its
channel are free in every direction it goes to, so a commit waits only for
its own channel, but the write channel waits with it.

A receive SC commit has a machine of its own per channel. The write is taken
only in a cycle where the ingress slot of its channel is free, the commit's
channel holds no receive SC commit and no machine sends a token, and its
``RXSC_OFF`` token leaves in that cycle. The
machine copies the SC index and the staged record. In the base mode it waits
for the acknowledgement of its channel, two settling cycles and
``q_sc_idle`` of its channel, then sends the ``RXSC`` token, and the write
response waits for that token, so the write channel is held meanwhile. In
the channelized mode the write response follows the acceptance like a plain
register write, so a commit of a stalled channel holds no write of another
channel, and the machine sends the ``RXSC`` token in the next free ingress
slot of its channel without waiting. The token then queues behind the
earlier beats of its channel. ``RXSC`` tokens of the machines go into free
ingress slots of their channels, lowest channel first, after the key store's
tokens and a commit token that goes in the same cycle. A machine whose
channel has no credit keeps its token and holds no other channel.

A stopped channel's writes are therefore answered while its token queues in
the input stages have room, and the first write that finds none holds the
write channel until the channel moves. ``interface.rst`` (Writes of a
stopped channel) gives the count for each kind of write.

Statistics records
------------------

A record (``ORB_REC_*`` fields) is produced once per frame when its outcome
is final. Egress gives ``rec_valid``/``rec`` at the tail (``MAX_SOF`` lanes)
and ``drop_valid``/``drop_rec`` at the expander (``MAX_SOF`` lanes). Ingress
gives ``rec_valid``/``rec`` at the validator tail (``MAX_SOF`` lanes).
Octets are the secure-data length (the plain frame less its 12 address
bytes). Ingress records come with ``rec_conf`` (one bit per lane, the
frame's E bit), which selects ``InOctetsDecrypted`` or
``InOctetsValidated``. Records are never back-pressured.

``orb_stats`` reads for ``orb_regs`` on ``st_rd_valid``/``st_rd_ready`` with
``st_rd_dir``, ``st_rd_kind``, ``st_rd_index`` and ``st_rd_counter``, and
answers on ``st_rsp_valid`` with the 64-bit ``st_rsp_data``. A read returns
the saturating sum and clears the counter. ``st_init_busy`` is high from
reset until the clear sweep ends.

Direction units
---------------

``orb_etx`` and ``orb_irx`` each contain a direction's pipeline and its own
``orb_gcm_core``. Their ports are the direction's two streams (``s_*`` and
``m_*`` with ``valid``, ``ready``, ``data``, ``sop``, ``eop``, ``empty`` and
``err``), ``init_busy`` (hold the input while high), the token input
(``tok_valid``, ``tok_ready`` with one bit per channel, ``tok``),
``tok_ack_valid`` and
``tok_ack_src``, the key store ports above (``sel_*``, ``ret_*``,
``key_rd_*``, ``hpw_rd_*``), the record ports, and a state read port
(``sa_rd_addr`` in, and one cycle later ``sa_rd_in_use``, ``sa_rd_next_pn``,
and on ingress ``sa_rd_lowest_pn``). Egress adds ``sa_rd_exhausted`` to the
state read port (same cycle as ``sa_rd_next_pn``), ``cfg_pn_thr32``,
``cfg_pn_thr64``, the event lanes ``pn_evt_thr``, ``pn_evt_exh`` and
``pn_evt_sa`` (``MAX_SOF`` each), and ``cut_evt``, a one-cycle pulse for each
frame that the input stage ends because a ``sop`` arrived inside it (at most
one a cycle). ``orb_regs`` takes these as ``etx_sa_rd_exhausted`` and
``etx_cut_evt``.

Egress front
------------

The front of egress is ``orb_etx_input``, ``orb_etx_classifier`` and
``orb_tx_sa``. All three hold under ``front_adv``, the framer's front enable,
and pass the beat with its sideband, ``live`` (the segments of the beat that
belong to this cycle) and the token it carries.

``orb_etx_input`` takes every beat and token into a register that has no
enable, marks the live segments and the starts that cut an open frame, numbers
the sub-beats of each beat and writes the result into a pool of nine entries,
which in the base mode acts as a queue. In the base mode ``s_etx_ready`` and
``tok_ready`` come from one registered credit, which is high while at most six
entries (beats and tokens) are in the stage, so with ``front_adv`` low from the
start the stage takes seven beats. A beat accepted in cycle ``t`` is on the
stage output in cycle ``t + 5`` when ``front_adv`` stays high.

A pool entry leaves as one or more sub-beats, each with at most ``MAX_SOF``
starts and ``MAX_SOF`` ends. A sub-beat ends before a start only, so no frame
is split inside a beat, and a beat leaves as the fewest sub-beats that these
limits and its cuts allow. A token rides on the first sub-beat of the first
entry after it, or alone on a bubble (``out_valid`` with no live segment), so
it never waits for a frame.

When a ``sop`` arrives inside an open frame, its segment is sent twice. It
first closes the open frame at the end of one sub-beat, with ``eop``, ``err``
and ``empty`` 15 set and ``sop`` clear, so the one byte left is the new
frame's first byte. It then starts the new frame in the next sub-beat. The
cut frame therefore ends in the segment position right after its last
segment, as the framer's SL window expects. ``cut_evt`` pulses once for each
cut, in the first cycle in which the closing sub-beat is on the stage output.

The channelized mode adds these ports to the stage. ``chan_en`` low keeps
every one of them at 0 and the stage cycle for cycle as in the base mode.

================ ====== ===============================================
Port             Width  Meaning
================ ====== ===============================================
``chan_en``      1      Channelized mode, static after reset.
``s_etx_chan``   2      Channel of the arriving beat.
``out_chan``     2      Channel of the beat on the output.
``out_sof_len``  14     Per start slot, 7 bits each, the frame's
                        length in bytes, saturated at 64.
================ ====== ===============================================

Start slot ``s`` is the ``s``-th segment of the output sub-beat with ``sop``
set. Its length counts the bytes the frame has on the output, so a cut frame
counts its one closing byte. ``orb_etx`` connects the ports to ``in_chan``
and ``in_sof_len``.

In the channelized mode the open and cut state is kept per channel. The
state of the arriving channel is picked in the capture cycle, and a beat of
the same channel directly ahead forwards its own result. Each pool entry
keeps its channel and its age against the other entries. A beat is
releasable once every frame that starts in it has its first 64 bytes in the
beat or ends in it. Otherwise it waits for the next beat of its channel,
whose bytes up to that frame's end complete the length. Among the releasable
beats the oldest leaves first, one per cycle. Only the newest beat of a
channel can wait, so the oldest releasable beat is always the oldest of its
channel, and each channel keeps its order. The lookahead covers 64 bytes
only if a beat has at least four segments, which the large build has.

Tokens do not enter the pool in this mode. Each channel (``tok[ORB_T_CHAN]``)
has a queue of four tokens, and each token is marked with the number of
beats of its channel accepted up to and including its own cycle. A token is
due once that many beats of its channel have left the pool. One due token
leaves per cycle, on the beat that starts in that cycle or on a bubble. The
token of the starting beat's own channel goes first, because it must be
applied ahead of that beat. The other due tokens go in turn. While two
tokens of a channel are due, that channel's next beat waits, so that it
leaves behind both.

``s_etx_ready`` comes from the beat count alone and each bit of
``tok_ready`` from the token count of its channel alone, each from the
previous cycle, never from the arriving channel. The beat credit is high
while at most eight beats are in the stage, and a channel's token credit
while its token queue has a free place. A stopped channel therefore holds
only its own beats and tokens. Once its token queue is full, its bit of
``tok_ready`` stays low until it moves again, while tokens and beats of every
other channel are still taken. ``orb_etx_tok_queue`` gives the credits as
``credit``, one bit per channel. In the base mode every bit of ``tok_ready``
is the shared credit of beats and tokens.

Because only one beat per channel can wait, at most five beats sit in the
pool while ``front_adv`` stays high, and the three stages ahead of it and the
credit bring that to nine. ``s_etx_ready`` therefore falls only while
``front_adv`` is low, while an entry leaves as several sub-beats, and in the
cycles after a beat has waited behind a second due token of its channel.
While ``front_adv`` stays high, the first sub-beat of a beat is on the
output 5 to 14 cycles after the cycle in which the beat becomes releasable,
plus one cycle for every later sub-beat that another entry sends in that time
and one for every cycle after the first in which the beat's channel is held
for a second due token. The 14 cycles are five cycles through the stage, one
cycle for each of the at most eight entries ahead of the beat, and one cycle
of hold. Later sub-beats come only from frames under 49 bytes and from cuts.
A hold ends once all but one of the channel's due tokens have left, one token
per cycle, and the due token of the channel of a starting beat goes first. A channel with
three or four tokens due together can therefore stay held for several cycles
while beats of other channels start with due tokens of their own, and this
time depends on the token traffic of the other channels. The unit testbench
checks the 14 cycles on traffic without later sub-beats, and
``orb_etx_input_checker`` (``a_release_bound``) checks the whole rule.

``orb_etx_classifier`` has a header, a match and a pick stage. A ``RULE`` or
``PORT`` token is written into the table as it enters the header stage, so
the frames of its own beat see it. The match stage keeps the action and SecY
of every rule and the port default with the hit vector, so a later write
cannot reach a frame that has already been compared. The lowest hit is found
with a prefix OR and read through a one-hot select.

``orb_tx_sa`` reads the policy, then the SA state, then allocates. The state
read takes the table only. The allocation stage forwards the writes of the
beat directly ahead (the only writes that the read missed) and its own token,
and adds 0, 1 and 2 to that base in parallel, so two starts of one SA never
wait for a chain of adders. Transmit SA tokens are applied and acknowledged in
the allocation stage, ahead of the frames of their beat.

Each transmit SA holds ``nextPN`` (64 bits), an in-use bit and an exhausted
bit. An allocation of the last PN (2^32-1, or 2^64-1 with XPN) sets the
exhausted bit and leaves ``nextPN`` at that PN. ``SA_VALID`` clears the bit
and loads ``nextPN``. ``sa_rd_exhausted`` and ``sa_rd_next_pn`` read these two
fields.

Channels at the egress front
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the channelized mode each beat carries its channel and the egress length
lookahead from the input stage. The classifier and ``orb_tx_sa`` pass both on
unchanged, with the latency of the beat's ``valid``.

==================== ============== ==========================================
Port                 Width          Meaning
==================== ============== ==========================================
``in_chan``          2              Channel of the input beat.
``in_sof_len``       ``MAX_SOF*7``  Length of each start in bytes, saturated
                                    at 64.
``out_chan``         2              Channel of the output beat.
``out_sof_len``      ``MAX_SOF*7``  ``in_sof_len`` of that beat.
``chan_en``          1              Channelized mode (classifier only).
==================== ============== ==========================================

The classifier compares a start of channel ``c`` only with rules ``16c`` to
``16c+15``, so the lowest matching rule of that part wins. It keeps a default
action and SecY per channel, and a ``PORT`` token writes the set named by its
``ORB_T_CHAN`` field. Every SecY it gives, from a rule, a default or EAPOL, has
bits ``[5:4]`` replaced by ``c``, so a rule or default that names a SecY of
another part is taken modulo the part. ``NUM_CHAN`` (1 by default) sizes the
default sets, and ``orb_etx`` sets it to ``NUM_SECY/16``.

Neither unit keeps state of a frame across beats, because the header of a
start is in its first segment and transmit SA state is per SA. ``orb_tx_sa``
takes the SecY as the classifier formed it, so every SA index it reads or
writes lies in the channel's part. Its allocation stage compares the whole
SA index when it forwards the writes of the beat ahead, so a beat of another
channel never takes them. With ``chan_en`` low every rule is compared, one
default set is used, and the SecY passes as the rule or default names it.

GCM core
--------

``orb_gcm_core`` has parameters ``NUM_SEG``, ``MAX_SOF``, ``ENCRYPT``,
``USER_W``, ``NUM_CHAN`` and ``NEXT_SEG`` (see `Next segment`_), and runs
under one hold enable (every stage holds while it is low). The unit that owns
the hold domain (the output buffer on ingress, the tail on egress) decides
the enable two cycles ahead and gives the decision to the core as
``adv_next_early``, from registers through a few gates. The enable of cycle
``t`` is therefore the ``adv_next_early`` of cycle ``t - 2``.

The enable reaches the stages through two levels of copies, each an
``orb_copy_reg`` instance whose bits are kept apart in synthesis. The core,
the keystream farm and GHASH each register a first level from
``adv_next_early``. A first-level copy holds the value that the enable has in
the next cycle (``adv_next``), and drives the ``adv_next`` input of a group of
delay lines, AES pipelines and multipliers, which register the second level,
one copy for each stage. No net of the enable drives more than 64 copies
before placement. Beside the owner's own register, ``adv_next_early`` drives
the 11 first-level copies of the large ingress core and the 9 of the large
egress core.

========== ==================================================== ====== ======
Unit       Group of a first-level copy                          Copies Copies
                                                                small  large
========== ==================================================== ====== ======
Core       Data delays to the keystream and to the tags         43     43
Core       Sideband, channel and user delays                    44     44
Core       Next-channel delay                                   32     32
Core       Next-segment delays (``NEXT_SEG`` 1 only)            43     43
Farm       Stage registers and key pipelines                    34     49
Farm       Sideband and channel delays                          58     58
Farm       Four data pipelines (one group per four segments)    30     60
Farm       Extra lane and its sideband (``NEXT_SEG`` 1 only)    44     44
GHASH      Alignment, lane multipliers, sums and accumulator    23     29
GHASH      Delays and multipliers of the final units            28     30
========== ==================================================== ====== ======

The large ingress core holds 492 second-level copies, as before. Every copy of
both levels has no reset and loads in every cycle, reset included, so the
relation of the enable to ``adv_next_early`` holds across a reset. An owner
that resets its own ``adv`` register must hold ``adv_next_early`` at that
register's reset value while ``rst`` is high.

Reset clears every control bit in flight in the core: the valid bits, the
``sop``, ``dlast`` and tag marks, the descriptor fields and ``in_user``. No
beat, tag or user bit that entered before a reset leaves after it, and a beat
can enter in the first cycle after reset ends. Data, keys, H powers, tags as
computed and the AES lanes are not reset, because the reset control bits mask
them.

=================== ======================== ====================================
Signal              Width                    Meaning
=================== ======================== ====================================
``adv_next_early``  1                        Hold enable of two cycles later.
``chan_en``         1                        Channelized mode, static after reset.
``in_valid``        1                        Beat present.
``in_chan``         ``ORB_CHAN_W``           Channel of the beat.
``in_data``         ``128*NUM_SEG``          Secured layout, bus byte order.
``in_sop``          ``NUM_SEG``              Frame start.
``in_dlast``        ``NUM_SEG``              Last secure-data byte.
``in_dlast_pos``    ``4*NUM_SEG``            Its byte index.
``in_desc``         ``MAX_SOF*ORB_DESC_W``   Descriptor per start slot.
``in_user``         ``USER_W``               Carried unchanged to ``out_user``.
``key_rd_*``        see above                Key memory read at the farm.
``hpw_rd_*``        see above                H-power read at GHASH.
``out_valid``       1                        Beat present.
``out_data``        ``128*NUM_SEG``          C bytes XORed with keystream.
``out_user``        ``USER_W``               As given.
``out_chan``        ``ORB_CHAN_W``           ``in_chan`` of the beat, 0 with
                                             ``chan_en`` low.
``out_tag_valid``   ``NUM_SEG``              Tag of the frame whose ``dlast`` is
                                             in this segment.
``out_tag``         ``MAX_SOF*128``          Tags by end slot, block order.
=================== ======================== ====================================

With ``NEXT_SEG`` 1 the core has the ports of `Next segment`_ as well, among
them ``in_next_end`` with the ``in_*`` bundle and ``out_next_tag_valid`` with
the ``out_*`` bundle.

``in_user`` is carried on every advancing cycle, bubbles included, because
tokens ride bubbles. The latency from ``in_*`` to ``out_*`` is
``ORB_GCM_CORE_LATENCY`` in
advancing cycles (``rtl/orb_gcm_core.vh``). The keystream farm inside it has
its own ``ORB_AES_FARM_LATENCY`` (``rtl/orb_aes_farm.vh``). The farm reads
the key memory only for starts with ``GCM_EN``, and its E(J0) is zero for
other frames. GHASH runs on ciphertext, which is ``out_data`` when
``ENCRYPT`` is 1 and ``in_data`` otherwise. Frames without ``GCM_EN`` pass
unchanged and get no tag. The IV is ``SCI || PN[31:0]`` for the 32-bit suites
and ``(SSCI || PN) XOR salt`` for XPN. ``in_data`` bytes outside C are never
changed.

With ``chan_en`` high, each beat belongs to the channel ``in_chan``, and the
beats of up to ``NUM_CHAN`` channels can interleave in any order, each
channel with a frame open across its beats. The core then keeps everything
that a frame carries across a beat boundary once per channel and picks the
set of the beat's channel. ``out_chan`` has the latency of ``out_user``, and
the latency is the same in both modes. With ``chan_en`` low, ``in_chan`` is
ignored and the core behaves as with one channel.

========================= ================ ==================================
Per-channel state         Unit             Contents
========================= ================ ==================================
Open GCM frame            farm, stage 0    Live flag of the frame left open.
Counter placement         farm, stage 1    Next block index, C flag and
                                           C offset of the open frame.
Key and IV                farm, stage 2    Expanded from the key read at the
                                           frame's start, held per channel
                                           and never read again.
Keystream carry           farm, output     Last lane block of the channel's
                                           previous beat.
Open frame layout         GHASH align      A length, C offset, segment index
                                           and E(J0) of the open frame.
Alignment carry           GHASH align      Last segment of the channel's
                                           previous beat.
H powers                  GHASH align      Powers of the open frame.
Accumulator               GHASH            Partial hash of the open frame.
========================= ================ ==================================

Where a one-cycle loop runs through a context (the accumulator, the open
frame layout, the counter placement, the live flag), a working register holds
the context of the beat in that stage, and the context of the next beat is
loaded into it when the stage advances. The next beat's channel is known a
stage ahead, so the load selects among the stored sets off the loop, and the
loop itself sees one 2:1 select, to forward its own result when the next beat
is of the same channel. The farm takes the next beat's channel from its own
previous stage, and ``orb_ghash`` takes it as ``in_next_chan`` from a tap of
the core's sideband delay one stage before its input, so a unit test of
``orb_ghash`` must drive it too. Because the core is one pipeline under one enable,
bubbles between two beats of a channel change nothing. The final units take
the open frame's powers, E(J0) and lengths from these contexts, and keep no
state across beats.

Next segment
~~~~~~~~~~~~

With ``NEXT_SEG`` 1 the core also decrypts the first segment of the
channel's next beat beside each beat, so that a later stage can finish a
beat's last output segment without waiting for the next beat. The ingress
core has ``NEXT_SEG`` 1 and the egress core 0. With 0 the four inputs are
not read, ``out_next`` and ``out_next_tag_valid`` are 0, and the core's logic
and behaviour are those without the option. The ports have the timing of the ``in_*`` and ``out_*``
bundles, and the latency stays ``ORB_GCM_CORE_LATENCY``.

====================== ====== ================================================
Signal                 Width  Meaning
====================== ====== ================================================
``in_next``            128    First segment of the channel's next beat, bus
                              byte order. Meaningful when the beat's channel
                              has a frame open at the beat's end.
``in_next_dlast``      1      That frame's last secure-data byte is in
                              ``in_next``.
``in_next_dlast_pos``  4      Its byte index in ``in_next``.
``in_next_end``        1      That frame is finished with this beat (see
                              `Frames finished with the beat`_).
``out_next``           128    ``in_next`` with the C bytes of that frame XORed
                              with its keystream.
``out_next_tag_valid`` 1      The tag of that frame is in ``out_tag``, in the
                              slot after the beat's other tags.
====================== ====== ================================================

The C bytes of ``out_next`` start at the frame's C start (none before it) and
end at ``in_next_dlast_pos`` when ``in_next_dlast`` is set, or run to the end
of the segment otherwise. ``out_next`` equals ``in_next`` when the beat ends
with no GCM frame with ``CONF`` open, including an integrity-only frame, a
frame whose ``dlast`` is in the beat's last segment and a beat that ends
between frames. Unless ``in_next_end`` is set, GHASH does not read
``in_next``, because the segment is hashed with its own beat, and the tags do
not change.

The farm computes the block that follows the beat's last segment in a lane of
its own, an extra ``orb_aes_data_pipe`` on the shared round keys. It takes
the key of the frame open at the beat's end from the key sets that it already
holds for the beat (the open frame's, or that of the start in the beat), and
counts the block one past the last segment's. The extra lane's block and the
block of the last segment lane are funnelled onto ``in_next`` with the
frame's C offset, in the way that the carry and lane 0 serve segment 0. Lane
0 of the next beat computes the same block again, so no state is kept across
beats for it, and the channelized mode needs no new context.

The extra lane is needed because one case does not fit in the segment lanes.
Each lane gives one block per advancing cycle. A beat needs E(J0) for each
GCM start, one block for each segment that holds C bytes, and with this
option one block for the next segment. A lane whose segment needs none of
these could serve the next segment. The table gives such a lane, for the
frame left open at the beat's end, in both builds, with and without an SCI.

=========================================== =================================
Frame open at the beat's end                Lane free for the next block
=========================================== =================================
Continues from the previous beat and fills  Segment 0, if its block had been
the beat                                    computed with the previous beat
                                            and kept per channel.
Starts in segment ``s`` above 0             Segment ``s - 1``, which holds the
                                            end of an ICV or nothing.
Starts in segment 0, offset 30 (A of 50 or  Segments 1 and 2 (1 in the
58 bytes)                                   small build), which hold A only.
Starts in segment 0, offset 50 (A of 70 or  Segments 1 to 3 (1 in the small
78 bytes)                                   build), which hold A only.
Starts in segment 0, integrity only         Every segment after 0, and the
                                            next block is not needed.
Starts in segment 0, offset 0 (A of 20 or   None. Segment 0 computes E(J0)
28 bytes)                                   and segments 1 to ``NUM_SEG - 1``
                                            the counters 2 to ``NUM_SEG``.
=========================================== =================================

A segment ``s - 1`` before a start never holds C, because the ICV of the
frame before it takes at least one byte of the segment after that frame's
``dlast`` segment. In the last row the next segment needs counter
``NUM_SEG + 1``, so the beat needs ``NUM_SEG + 1`` blocks (nine in the large
build, three in the small). This holds for every frame with ``CONF`` and
offset 0 that starts in segment 0 and whose C runs into the next beat, which
is common traffic, so the lane count cannot stay at ``NUM_SEG``. E(J0) of
such a frame could only move to the frame's last beat, because a frame that
fills its beats leaves no free lane before then, and GHASH takes E(J0) with
the start. Once the extra lane exists it serves every case, and the block
kept per channel for segment 0 in the first row is not needed. The count
holds for each beat on its own, so the channelized mode gives the same
result. Beats of other channels between two beats of a channel only change
the context that the open frame's key and placement come from.

The extra lane costs one AES data pipeline with its round-key selects (no key
pipeline) and a 20-bit sideband of ``ORB_AES_LANE_LATENCY`` stages. The core
adds 43 stages of 128 bits that carry ``in_next`` to the output (5,504
flip-flops). The small ingress farm grows from 2 to 3 data pipelines and the
large one from 8 to 9. You can repeat the figures of the small farm with
``ORB_PARAMS="NEXT_SEG=1" scripts/run_synth.sh orb_aes_farm small`` (flat
synthesis, slow corner).

============ ========= =========== ============ =================== ==================
``NEXT_SEG`` Cells     Flip-flops  Area (um^2)  Worst setup (ps)    Worst hold (ps)
============ ========= =========== ============ =================== ==================
0            291,718   26,157      38,120       +1,378.8            +32.6
1            381,924   30,715      49,387       +1,385.5            +32.6
============ ========= =========== ============ =================== ==================

The extra lane adds 90,206 cells (31 %) to the small farm. With ``NEXT_SEG``
1 the worst path runs from the mix stage of round 1 to the S-box stage of
round 2 in the extra lane, through 21 logic levels. The large farm was not
synthesized with the option. Its lanes are the same data pipeline, so it is
expected to grow by about 90,000 cells, under a tenth of its size.

Finishing from the next segment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``in_next_end`` tells the core that the frame open at the end of the beat is
finished with the beat. When ``in_next_dlast`` is set as well and that frame
is a GCM frame whose ``dlast`` has not been seen, GHASH completes its tag in
the beat's own pass. The tag is placed in ``out_tag`` in the slot after the
beat's other tags, since tags are ranked by their ``dlast`` with
``in_next_dlast`` last, and ``out_next_tag_valid`` is set with the beat.
``out_tag_valid`` has no bit for it. When ``in_next_end`` is set and
``in_next_dlast`` is clear, the frame's ``dlast`` is in the beat and its tag
comes on ``out_tag_valid`` as usual.

After a beat with ``in_next_end``, the channel has no frame open. The farm
clears its live flag and GHASH its open layout, so the first segments of the
channel's next beat, which you deliver as idle segments, pass unchanged and
count for no frame. The counter placement, the accumulator, the alignment
carry, the H powers and E(J0) of the channel keep their values, because
nothing reads them before the next start loads them again. ``in_next_end`` on
a bubble, or with no frame open, changes nothing. With ``in_next_end`` clear,
a frame whose ``dlast`` is in ``in_next`` is finished with the next beat, as
without the port.

The frame's lanes in the beat are folded as usual, so its sum Y after the
beat weights the block of the last segment with H. The bytes after the last
full block, in the last segment and in ``in_next``, give one or two blocks X1
and X2, zero padded. The C offset below is the frame's C start within a
segment (A length modulo 16), and P is ``in_next_dlast_pos``. A frame is A
only at ``in_next`` when it is integrity only or its A reaches P.

=============================== =============================== ==============================
Frame at ``in_next``            X1                              X2
=============================== =============================== ==============================
A only                          ``in_next`` bytes 0 to P        None
A ends in ``in_next`` before P  A tail of ``in_next``           C of ``in_next`` up to P
C, P below the C offset         Last segment from the C offset, None
                                then ``in_next`` bytes 0 to P
C, P at or above the C offset   Last segment from the C offset, C of ``in_next`` up to P
                                then ``in_next`` below it
=============================== =============================== ==============================

With the length block L and E(J0) of the frame, the tag is S xor E(J0), where
S = ((Y xor X1) H^2 xor X2 H xor L) H for two blocks and S = ((Y xor X1) H
xor L) H for one. This is the final units' form with X2 H added to L and with
H^2 for the first product. The chain uses the final unit of the slot that
the tag takes, which is free because the limits of a pass count
``in_next_dlast`` among the beat's ``dlast`` marks. A beat that already holds
``MAX_SOF`` ``dlast`` marks gets no tag for the frame. One
``orb_gf128_mul_pipe`` forms X2 H from the alignment stage's output while the
lanes are multiplied, and its product is added to the slot's length block
where the final unit takes it. The tag therefore leaves with the beat, and
``ORB_GHASH_LATENCY`` (10) and ``ORB_GCM_CORE_LATENCY`` (43) do not change.

The chain exists only with ``NEXT_SEG`` 1. It adds one pipelined multiplier
(three 64-bit carry-less products and a reduction) and these flip-flops.

=============================== ===================== ==============================
Stage                           Flip-flops            Contents
=============================== ===================== ==============================
Core, sideband delay            198                   ``in_next_end``,
                                                      ``in_next_dlast`` and its
                                                      position over the farm.
Farm, stage 0                   1                     ``in_next_end``.
GHASH alignment, stage A        139 + ``MAX_SOF``     ``in_next``, layout, slot.
GHASH alignment, stage B        385 + ``MAX_SOF``     X2, H, first power, slot.
Multiplier                      509                   Partial products and X2 H.
Delays to the final unit        776 + 4 ``MAX_SOF``   X2 H, first power, slot, tag
                                                      valid.
Total                           2,008 + 6 ``MAX_SOF``
=============================== ===================== ==============================

The small build adds 2,014 and the large build 2,020 flip-flops. ``in_next``
itself already rides the core for ``out_next``, and GHASH takes it from that
delay. Each new stage has the logic of an existing one (a last-block gather
with a 2:1 select, a Karatsuba stage, a reduction with an XOR), so the chain
is expected to meet 2,500 ps. It was not synthesized.

Egress framer
-------------

``orb_etx_framer`` turns the beats of ``orb_tx_sa`` into the secured layout
that ``orb_gcm_core`` takes. It inserts the SecTAG after the addresses, sets
SL, leaves 16 bytes for the ICV after the secure data, marks ``dlast``, and
packs the result into beats with at most ``MAX_SOF`` starts, ends and
``dlast`` segments. ``orb_etx_tail`` later writes each tag into its 16 bytes,
but only in a beat whose ``out_tag_valid`` is set for that frame (review R3).
Dropped frames leave no segment and give their record on ``drop_valid``.

The framer has three stages in a row:

* ``orb_etx_scan`` holds the input beats (four in the large build, five in
  the small one), decides SL from a window of four segments from each start
  (from ``in_sof_len`` in the channelized mode), and plans how many output
  segments every input segment gives.
* ``orb_etx_expand`` moves the data into up to three output segments per
  input segment, with the half-segment shift of the 8-byte SecTAG, and builds
  the records.
* ``orb_etx_pack`` writes those segments into a ring per channel (32 entries
  each in the large build, one ring of 8 in the small one) and reads the
  longest prefix that ends at a beat or frame end within the limits.

With the ring empty, the first segment of a frame is valid at the framer
output five cycles after the cycle in which it was accepted. A start whose
four-segment window reaches into the next beat also waits for that beat.

Channelized mode
~~~~~~~~~~~~~~~~

With ``chan_en`` high every input beat carries its channel on ``in_chan``, and
the framer keeps the state of an open frame once per channel: the frame kind
in the scan, the realignment carry, record and segment count in the expander,
and the ring in the packer. The scan and the expander select the context of a
beat one cycle ahead, from the channel of the beat at the head of the buffer,
and take the new context directly when two beats of one channel follow each
other. SL comes from ``in_sof_len``, so a start never waits for a later beat
of its channel. With ``chan_en`` low the channel inputs are ignored, only
channel 0 is used and the framer behaves cycle for cycle as in the base mode.

An output beat holds segments of one channel, which ``out_chan`` gives. The
packer picks the channel of the next cycle one cycle ahead, in round-robin
order among the channels whose ring is ready. A ring is ready when it holds a
full beat. What is left in a ring after a full beat is the channel's carry,
and it waits for the channel's next beat, but only as long as the table
below allows.

===================================== ========= =================================
Carry                                 Wait      Then sent as
===================================== ========= =================================
Holds a frame start                   12 cycles The whole carry. An open frame
                                                is placed at the top of the beat
                                                with idle segments before it.
Holds frame ends but no start         32 cycles The carry up to its last end.
Holds only the middle of a frame      none      Nothing until the channel's next
                                                beat arrives.
===================================== ========= =================================

A wait counts from the channel's last full output beat, or from the cycle its
ring became non-empty. The rings of all channels together hold at most 56
segments in the large build, to bound the time a full beat waits while the
rings take turns. A beat with more than ``MAX_SOF`` starts, ends or ``dlast``
segments is never built, as in the base mode.

``orb_etx_tail`` keeps the tag bytes that run into the next beat once per
channel, selected by ``in_chan`` (``gcm_chan``), and gives the channel of each
output beat on ``m_etx_chan``.

============== ============== ============== ======================================
Port           Unit           Width          Meaning
============== ============== ============== ======================================
``chan_en``    framer, tail   1              Channelized mode, static after reset.
``in_chan``    framer         2              Channel of the input beat.
``in_sof_len`` framer         ``7*MAX_SOF``  Length of each starting frame in bytes,
                                             saturated at 64, by start slot.
``out_chan``   framer         2              Channel of the output beat.
``in_chan``    tail           2              Channel of the GCM core's beat.
``m_etx_chan`` tail           2              Channel of the output beat, 0 while
                                             ``m_etx_valid`` is low.
============== ============== ============== ======================================

Both units take ``NUM_CHAN`` (4 in the large build, 1 in the small one). The
framer testbench measured these figures with four saturated channels, in
round-robin order, random order and runs of 1 to 8 beats. Latency is counted
at the framer, from the cycle the beat with the frame's start is accepted to
the cycle the frame's first segment leaves, with the output never held.

============ ============================= =======================================
Frame size   Output segment use (lowest)   First-segment latency (highest)
============ ============================= =======================================
64 bytes     99.45% (runs)                 20 cycles
65 bytes     98.19% (runs)                 27 cycles
1,518 bytes  99.89% (runs)                 24 cycles
9,216 bytes  99.98% (runs)                 13 cycles
Mix          99.84% (runs)                 22 cycles
============ ============================= =======================================

In the base mode the same runs give 100% and at most 12 cycles. The channel
testbench checks a limit of 32 cycles for a first segment, and of 48 cycles
for the last segment of a frame that was whole in a stopped channel's carry.

Hold domains
~~~~~~~~~~~~

Every stage holds under an enable that is a register. Each unit that needs the
enable with a large fanout registers its own copies from the next-cycle value.
The copies are the bits of an ``orb_copy_reg`` instance, one instance for
each next-cycle value, which keeps every copy apart through synthesis. The
back domain holds the GCM core, whose copies take two levels, so its owner
decides two cycles ahead.

=========== ================== ====================== ========================================
Domain      Enable             Decision               Rule
=========== ================== ====================== ========================================
Front       ``front_adv``      ``front_adv_next``     Buffer count plus this cycle's write is
                                                      below the depth. This cycle's read is
                                                      left out, so the value comes from
                                                      registers through one adder.
Middle      internal           ``mid_adv_next``       Ring level after this cycle's write and
                                                      read, plus the segments that the next
                                                      cycle writes, fits in the ring.
Back        ``back_adv``       ``adv_next_early`` of  Registered skid count is at most five,
                               the tail, two cycles   of eight entries.
                               ahead
=========== ================== ====================== ========================================

The front domain runs from ``orb_etx_input`` to the framer's buffer. The
buffer entry at the write pointer is loaded on every front advance, and the
pointer moves only for a beat with a live segment. The middle domain covers
the scan register, the expand register and the ring write, which all advance
together and carry bubbles as beats without ``valid``. The back domain runs
from the packer read through ``orb_gcm_core`` to the tail.

The tail gives its decision to the GCM core and registers it into its own
next-cycle value, from which its copies (one for each lane and one for
``back_adv``) load. A push into the skid needs ``back_adv``, so the decision
of cycle ``t`` governs the push of cycle ``t + 2``, and the pushes of cycles
``t`` and ``t + 1`` are not in the count of cycle ``t``. At most one beat
leaves in a cycle, so the limit is two above that of a rule on the next
cycle's count (three, the rule of a skid of four with the enable one cycle
ahead), and the skid holds the limit and three beats. The back domain
therefore never stops in a state in which that rule would let it advance,
and ``m_etx_ready`` reaches no enable copy.

Egress and ingress parser outputs
---------------------------------

``orb_irx_parser`` drives ``p_valid``, ``p_data``, ``p_sop``, ``p_eop``,
``p_empty``, ``p_err``, ``p_dlast``, ``p_dlast_pos``, ``p_desc``
(``MAX_SOF*ORB_DESC_W``), ``p_icv`` (``MAX_SOF*128``, by end slot, bus byte
order) and ``p_tok`` (``ORB_TOK_W``, already applied by the parser, passed on
for the validator), and takes ``adv_next`` of the front (below). The input stage has
settled each frame's tail (review R11), so the ICV of a frame is on the beat
that holds its ``dlast`` segment. For an XPN frame ``PN[63:32]`` is zero and
the validator recovers it. ``sel_*`` and the acknowledgement come from the
parser.

The parser copies the SecTAG's E bit into ``CONF`` and its C bit into
``CHANGED``. Its own decisions use C alone: with C set, an unknown SCI gives
``NO_SCI`` and an SA not in use gives ``NOT_USING_SA`` under any
validateFrames, and ``GCM_EN`` is set under Disabled. E only selects
decryption in the GCM datapath and the octet counter.

Ingress input stage to parser
-----------------------------

``orb_irx_input`` holds one beat of a channel behind the head, so that the
end of a frame open at the head's end is seen when the head leaves (see
`Lookahead`_). The stage is split into ``orb_irx_input`` (the pool, the
release choice and the output registers), ``orb_irx_input_window`` (start
checks, tail settling, the early end, the cut and the ICV pick, all
combinational on the picked beat and the beats held after it) and
``orb_irx_input_tok`` (the token queues and the token grant).

It passes the ``i_*`` bundle to the parser: the beat with its sideband,
``i_next`` (the segment after the beat, for a start in the last segment),
``i_len_bad`` (per ``sop`` segment: too short for the tag and ICV, SL against
the length, or SL of 48 or more, for a frame whose length is known when its
first beat leaves), ``i_dlast``/``i_dlast_pos`` for every tagged frame not
found bad at its start, ``i_icv``, ``i_tok`` and the signals of `Frames
finished with the beat`_. A frame's length is known when its first beat
leaves if its ``eop`` lies in that beat or the channel's next one, or if
those two beats hold its first six segments (its length is then above 96
bytes). In the large build every length is known, so ``i_end_bad`` and
``i_next_bad`` stay low there, and only the small build takes frames of 49
to 92 bytes as good at their start. The parser
keeps ``dlast`` only for frames that are checked or stripped. It applies a
token one stage before it builds descriptors, pulses ``tok_ack_valid`` in the
first cycle the token is on ``p_tok``, and pulses ``sel_valid`` once per
``GCM_EN`` frame in the first cycle its descriptor is on ``p_*``. A token
waits in the input stage until every beat accepted with or before it has
left that stage. Only the beats of a frame that is still open are held back
for the lookahead, so with no frame open a token accepted in cycle ``t`` is
on ``i_tok`` in cycle ``t + 2`` and on ``p_tok`` in cycle ``t + 7`` while
``adv`` is high. A token that follows part of an open frame leaves after the
held beats of that frame. ``IN_ERR`` in the descriptor is zero because ``err``
travels on ``p_err``, and ``SC`` and ``SA`` are zero when no SC matched.

Attached segment
~~~~~~~~~~~~~~~~

A beat that ends inside a frame leaves the input stage only once the next
beat of its channel is held, so the stage sends the first segment of that
beat with it. The segment travels with the beat through the parser, the front
buffer and the pre-check, is decrypted by the GCM core beside the beat
(``in_next``, ``out_next``, see `Next segment`_ of the GCM core), and reaches
the strip stage with the walk and verdict stages' copy of the beat. The strip
stage forms the beat's last output segment from it, because removing the
SecTAG shifts the frame by 8 or 16 bytes.

===================== ====== ================================================
Signal                Width  Meaning
===================== ====== ================================================
``i_next``            128    First segment of the channel's next beat.
``i_next_valid``      1      A frame is open at the end of this beat (of its
                             last part, for a split beat).
``i_next_dlast``      1      That frame's last secure-data byte lies in
                             ``i_next``.
``i_next_dlast_pos``  4      Its byte index in ``i_next``.
===================== ====== ================================================

``i_next_dlast`` keeps this meaning whether or not the frame is finished with
the beat. When it is not, the same byte is also marked by ``i_dlast`` of
segment 0 of the channel's next beat, and that mark is the frame's own
``dlast``. When it is, segment 0 of the next beat is skipped and
``i_next_dlast`` is the frame's ``dlast``.

The parser clears ``p_next_dlast`` where it clears ``dlast`` (frames that are
neither checked nor stripped), and the pre-check gives the GCM core
``in_next_dlast`` only for a frame with ``GCM_EN``, as for ``dlast``. The
validator carries ``next_valid``, ``next_dlast``, ``next_dlast_pos``,
``next_end``, ``next_bad``, ``next_err`` and the segments' ``end_bad`` in the
core's user bits, so ``USER_W`` is ``13*NUM_SEG + MAX_SOF*(ORB_DESC_W + 130)
+ 10``. ``i_next_dlast`` is found from the frame's SL when it has one, and
otherwise from the end in the next beat's second segment. A frame that ends
before the byte its SL gives has its ``dlast`` on its last byte instead.

Frames finished with the beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame F that is open at the end of beat A, and whose output when stripped
ends in A's output, is finished with A. Its output ends in A when its last
secure-data byte lies in A, or in the first segment of the channel's next
beat B below byte 8 (no SCI) or anywhere in it (SCI), because removing the
SecTAG moves those bytes into A's last segment. A's pass then does all of
F's work: GHASH folds F's last bytes from ``in_next`` and the length block,
the walk compares the tag with the ICV, and the replay update, the record
and the retirement of F go with A. No beat waits at the strip stage for the
verdict of a later beat, and every ``m_irx`` beat holds segments of one
``s_irx`` beat.

The input stage has all of B when it releases A, so it decides from F's
actual end, never from SL alone. It takes F's ICV from B's first two
segments, which always hold it, checks F's SL against F's length and marks
the segments of F in B (and in later beats, see below) as consumed.

===================== ============ ============================================
Signal                Width        Meaning
===================== ============ ============================================
``i_next_end``        1            The frame open at the end of this beat (of
                                   its last part, for a split beat) may be
                                   finished with this beat. Implies
                                   ``i_next_valid``.
``i_next_bad``        1            With ``i_next_end``: that frame's length
                                   disagrees with its SL (interface
                                   specification, Ingress step 2).
``i_next_err``        1            With ``i_next_end``: ``err`` of that frame's
                                   last input segment, or 0 when that segment
                                   is not held yet (a frame known too long).
``i_skip``            ``NUM_SEG``  Segments of a frame for which the channel's
                                   earlier beat had ``i_next_end``. Their
                                   ``dlast`` is clear, and ``sop``, ``eop``,
                                   ``empty`` and ``err`` are as received.
``i_end_bad``         ``NUM_SEG``  On an ``eop`` segment: the frame was taken
                                   as good at its start, and its length
                                   disagrees with its SL.
===================== ============ ============================================

``i_next_end`` is set for a tagged frame that was not found bad at its start
(``i_len_bad``) when its output ends in this beat and one of these holds:

* its ``eop`` lies in B, so its length is known (``i_next_bad`` gives the
  check), or
* it has a nonzero SL and its end, padded by the MAC to 60 bytes where the
  SL gives less, lies in B without an ``eop`` there, so the frame is too long
  and ``i_next_bad`` is set. Its later segments, up to its ``eop`` in a later
  beat, are all marked in ``i_skip``.

With ``i_next_end`` set, the frame's ICV is on ``i_icv`` at the rank of its
``dlast`` among the part's ``dlast`` marks, counting ``i_next_dlast`` last.
Every tagged frame not found bad at its start has exactly one ``dlast``,
either in a beat (``i_dlast``) or in the segment after it (``i_next_dlast``),
and that mark is in the beat that gives its verdict. A frame that ends before
the byte its SL gives has its ``dlast`` moved to its ``eop`` segment, on its
last byte. Such a frame is always bad, so its ICV is never compared.

A start that cuts F at the end of B closes F in B's slot when the start
arrives, which can be after A has left without F's end. In the small build
F's output can then end in A (a frame with an SCI and no SL that fills B to
its end), and no beat would finish it. The input stage finds such a frame
when it releases B, from the channel's open-frame state and F's end in B,
and moves its ``dlast`` to its last byte, so that its output ends in B with
``err``. A cut frame is discarded, so its length, content and ICV are
undefined. In the large build, with or without channels, such a cut ends F
in B's last segment, and F's output then ends in B anyway.

The input stage keeps, per channel, whether the frame open at the last
released beat was finished early. Segments of that frame in the channel's
later beats are marked in ``i_skip`` up to its ``eop``, and the mark ends
with the ``eop`` segment, which still counts as an end for the limits below
because the pre-check may not finish the frame early.

The parser passes the five signals on with the beat (``p_*``), and the front
buffer stores them. The pre-check decides: it finishes F with A only when F
is stripped (``q_strip`` of its slot) and ``i_next_bad`` is clear. It then
gives the GCM core
``in_next_end`` and the walk the same flag, and in the channel's following
beats it turns every segment marked in ``i_skip`` into an idle segment (no
``sop``, ``eop``, ``err``, ``dlast`` or frame), until the first segment that
is not marked. A frame that is not stripped (an unknown SCI passed
unchanged, or a frame found bad at its start) is not finished early. Its
skip marks are ignored and it ends at its ``eop`` as any other frame, which
needs no early verdict because its output continues into B.

A frame with ``i_next_bad`` is discarded, but its counter depends on the
``err`` of its last segment, which may arrive several beats later. The
pre-check therefore declines it as well and the walk leaves it unstripped
from A on, so its output runs to its own ``eop`` with ``err`` set there, and
its lane comes at that ``eop`` with ``i_end_bad``. A discarded frame's
length and content are undefined, so its output may keep the SecTAG removal
of the beats before A.

A segment's ``i_end_bad`` decides the frame at its ``eop`` in the same way
as ``i_next_bad`` does for a frame finished early. Such a frame is discarded
with ``InPktsBadTag`` on the default SecY (``ORB_D_DEF_SECY`` of its
descriptor), makes no replay update and counts no SC or SA counter, and its
SA is retired as usual.

The units behind the input stage share the work as follows.

* The parser passes the five marks on unchanged, with ``p_end_bad`` kept
  only on ``eop`` segments. It does not decline a frame itself. When it keeps
  the tail of a frame finished with the beat whose ``dlast`` is in the next
  segment, it ranks that frame's ICV on ``p_icv`` after those of the beat's
  kept ``dlast`` marks. ``i_next_dlast`` without ``i_next_end`` only
  describes the attached segment, and that frame's ``dlast`` comes again
  with the next beat.
* The pre-check takes the strip flag of the frame open at the beat's end
  from the last start of the beat, or from the channel's open frame. It
  sends ``in_next_end`` to the GCM core only for a frame with ``GCM_EN``, as
  it does ``in_next_dlast``, and closes the channel's open frame. A declined
  frame with ``i_next_bad`` is marked too long at its own ``eop``, because
  the input stage need not repeat the mark there.
* The walk gives the frame its lane after the lanes of the beat's ``eop``
  segments. Its ICV check uses the core's ``out_next_tag_valid`` and the tag
  after the beat's other tags when its ``dlast`` is in the next segment, and
  its secure-data length counts to that ``dlast``.
* The verdict stage gives a lane marked too long the outcome ``BAD_TAG``
  ahead of every replay and ICV outcome (``IN_ERR`` still replaces it for a
  frame with ``err``), and records it on ``ORB_D_DEF_SECY`` with the SC and
  SA fields as the descriptor holds them. The replay stages see such a lane
  as one with an input error, so it changes no state but still releases a
  parked token.
* The strip stage ends the frame's output in the beat, at its ``dlast`` or
  at the position that the next segment's ``dlast`` gives, and gives no
  ``m_irx`` beat for a beat that holds no segment of a frame after the
  pre-check. A token that rides such a beat still passes, because tokens
  leave the validator through the replay stages and not through the strip.

Limits of a pass
~~~~~~~~~~~~~~~~

A released part holds at most ``MAX_SOF`` starts, at most ``MAX_SOF``
completions (``eop`` segments, plus one for ``i_next_end``) and at most
``MAX_SOF`` ``dlast`` marks (``i_next_dlast`` counted when ``i_next_end`` is
set). The input stage counts a frame finished early whether or not the
pre-check later finishes it, and spreads a beat over more cycles when a limit
would be passed, as it does for starts and ends. A part ends only before a
start or an idle segment, so a frame is never split inside a beat.

An early end adds a cycle only to a beat that already holds ``MAX_SOF`` ends
of its own. In the large build these are a frame's tail and a whole frame H,
and the early frame F starts after H, in segment ``m``. F's output then fits
in the ``16*(8-m)`` bytes from segment ``m``. With H of 49 bytes or more on
``s_irx`` (four segments), ``m`` is at least 5, so F is at most 48 bytes on
``m_irx``. In the small build F must start in segment 1 behind an end in
segment 0, so F is at most 16 bytes on ``m_irx``. These are the bounds of the
interface specification (Segmented bus). Note that a 64-byte frame with an
SCI (32 bytes on ``m_irx``) is within the large build's bound.

Lookahead
~~~~~~~~~

Both builds hold one beat behind the head, and a beat that ends inside a
frame waits for the next beat of its channel and for nothing else, with one
exception. In the small build a frame with a nonzero SL that is open at the
end of its beat A, whose output ends in A and whose padded end lies beyond B
without an ``eop`` in B, holds A until the beat after B arrives, so that its
end is seen. A frame whose length is not known when its first beat leaves is
taken as good, and its SL check rides ``i_end_bad`` on its ``eop`` segment
(or ``i_next_bad`` when it is finished early).

The exception is found on arrival, from registered state only at release.
An arriving beat is marked when the frame open at its end starts in it and
has the tag, SL and start position above. When the channel's next beat
arrives with that frame open through all of it, the mark is kept, and the
marked beat then leaves only while its channel holds three beats. Only beats
of fewer than four segments can be marked, so the large build has no such
wait. The pool therefore holds three beats of a channel in the small build
(four slots) and two in the large one (three slots, six with channels).

Channels at the ingress front
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the channelized mode the parser takes ``i_chan`` with the ``i_*`` bundle
and gives ``p_chan`` with ``p_valid``, with the latency of the rest of the
beat. It takes ``chan_en`` and passes it, with the channel of the start being
looked up, to the SC CAM (``chan_en`` and ``look_chan``).

The SC CAM matches a key of channel ``c`` only against SCs ``32c`` to
``32c+31``, so the SC and the SA formed from it lie in the channel's part.
The parser takes the SecY of a matched SC and the default ingress SecY as
``{c, secy[3:0]}``. It keeps the default ingress SecY and the implicit SCI per
channel. A ``PORT`` token writes the set named by its ``ORB_T_CHAN`` field and
applies to the frames of that channel from the beat it rides with, while
frames of other channels on that beat keep their own settings.

The parser keeps, per channel, whether the open frame's tail is kept, because
that frame's ``dlast`` may arrive in a later beat of its channel. The output
stage selects the state of the next beat's channel one cycle early, from the
beat in the stage before it, and forwards the state it has just computed when
both beats are of one channel. ``NUM_CHAN`` (1 by default) sizes the port
settings and this state, and ``orb_irx`` sets it to ``NUM_RXSC/32``.

Channelized input
~~~~~~~~~~~~~~~~~

In the large build the input stage has ``NUM_CHAN`` 4, a ``chan_en`` input,
``s_irx_chan`` with the beat and ``i_chan`` with ``i_valid``. The beats of
all channels share one pool of six entries. Each entry keeps its channel, its
rank among the held beats of that channel and its age against every other
entry, so a channel's beats stay in order while channels pass each other. A
channel's oldest beat may leave once the channel holds its next beat or no
frame is open at its newest beat, and among those the oldest leaves, one per
cycle. The window of the base design (``i_next``, the ICV copy, ``dlast``
clipping, ``i_len_bad`` and the early end) is taken from that channel's next
beat, and the open frame, the tail state, the skip state and the cut of an
arriving start are kept per channel. A beat over the limits of a pass is
split as before and holds the release until its last part. Every released
part is a whole beat or a split part of one, and the next part of a split
beat goes in the following advancing cycle.

At most one beat per channel waits for its next beat, so with five beats held
one can always leave. ``s_irx_ready`` comes from the pool fill alone and
falls only when all six entries are in use, which needs a split or a beat held
for a token, so it never falls for frames of 64 bytes or more (within the
limits of a pass) while every
token of a channel follows a beat of that channel. Each channel has its own
token queue of four, taken from ``tok[ORB_T_CHAN]``. A token counts the beats
of its channel held ahead of it and is due once that count is zero. One token
leaves per cycle, on the beat or bubble of the cycle. A beat never passes a
due token of its channel, so a channel with two tokens due releases no beat,
and a channel with one releases its beat only in the cycle in which that token
leaves, riding the beat.

The token that leaves is chosen from registered state alone, in three
classes:

1. a channel whose due token has waited two advancing cycles,
2. a channel with two tokens due,
3. any channel with a token due.

Within the first class present, the channels take turns from a pointer that
passes to the channel after the one served. A channel served for two due
tokens keeps the pointer, and the second class is skipped in the next cycle,
so the channel's second token and its next beat leave one cycle later unless
a token of the first class is waiting. The first class bounds the wait,
because a stream of tokens of other channels can keep the second class
filled. A token at the head of its channel's queue therefore leaves at most
``NUM_CHAN + 1`` advancing cycles after it becomes due (five in the large
build), whatever the other channels send.

Bit ``c`` of ``tok_ready`` is a register that is
high while channel ``c``'s queue has room after the cycle before. A channel
that stops in the middle of a frame releases no token until it resumes, and
once four are queued its bit stays low, while the tokens and beats of the
other channels pass.

With ``chan_en`` low every channel is 0, the fill limit is that of the base
design and the token queue one token, and the stage behaves as the base design
cycle for cycle. Only the values of ``i_next`` and ``i_dlast_pos`` that no
frame uses can differ.

Ingress replay stages
---------------------

The validator is split into the following units, in pipeline order. The GCM
core sits between the pre-check and the segment walk.

==================== ==========================================================
Unit                 Work
==================== ==========================================================
``orb_irx_precheck`` Token queue, replay pre-check and XPN recovery
``orb_irx_walk``     Tag compare, segment walk and the per-lane fields of the
                     final stage
``orb_irx_replay``   Replay read, evaluate and write-back stages
``orb_irx_verdict``  Outcome of each frame, records, slot retirement and the
                     marking of segments for the strip stage
``orb_irx_strip``    SecTAG and ICV strip
``orb_irx_outbuf``   Output skid buffer and ``adv``
==================== ==========================================================

The validator keeps ``lowestPN`` and ``nextPN`` of every receive SA in two
``orb_regfile`` instances, with an in-use bit per SA beside them, and checks
replay twice. The pre-check, before the GCM core, recovers the
XPN upper half and marks a frame late against its view of ``lowestPN``.
After the core, the frames that end in a beat (one per lane, at most
``MAX_SOF``, a frame finished with the beat included) pass three stages.

============= ===============================================================
Stage         Work
============= ===============================================================
Read          Reads the state of each lane's SA, with the write of the
              write-back stage bypassed. Notes whether the SA is the one of a
              lane or token in the evaluate stage. Computes ``PN + 1``
              (saturating) and the upper PN half less one.
Evaluate      Takes the state from the write-back stage when that holds a
              write of the same SA, and the read otherwise. Applies the token
              of the beat, or parks it. Confirms the recovery of the PN,
              gives each frame its outcome and computes the new state.
Write-back    Writes the tables at the next advance, the token first and
              then the lanes in order, and sets or clears the SA's in-use
              bit in the same edge.
============= ===============================================================

A frame's outcome is known one cycle after the read stage, so the beat
waits one extra cycle before the records and the strip stage. The second
lane is judged against every state it can start from (its own read, or
what lane zero keeps, updates or parks) in parallel with lane zero, and
lane zero's result only selects among them. The new ``lowestPN`` is taken
as the largest of the old value, ``nextPN`` less the window and ``PN + 1``
less the window, by compares that all start in the same cycle.

The pre-check takes the newest of these views of an SA's ``lowestPN``:

#. the token riding the incoming beat,
#. the youngest token queued between the pre-check and the read stage,
#. the token in the evaluate stage,
#. the parked token,
#. the write-back stage,
#. the table.

The token mark that rides the GCM core's sideband is reset in the core and
in the register that takes the core's output, so a token can enter in the
first cycle after reset.

The pre-check queues every ``LOWPN``, ``SA_VALID`` and ``SA_INVAL`` token in
the order of the beats that carry them, and each takes one of the
``TOK_DEPTH`` places (64). A beat carries at most one token, so the queue
holds no more tokens than there are beats between the pre-check and the
final stage. An ``SA_INVAL`` entry is marked as such and carries no PN. It
is left out of the pre-check's ``lowestPN`` view and of every PN bypass of
the replay stages, and it writes no PN table.

The in-use bit of an SA is set by the write-back of its ``SA_VALID`` and
cleared by that of its ``SA_INVAL``. A ``SA_VALID`` parked behind an open
frame sets the bit when the frame closes, in the edge that writes the parked
PNs. An ``SA_INVAL`` is never parked, so that a disable shows one pipeline
latency after the token, even while a long frame of the SA is open. When it
meets the open frame of its SA it withdraws the in-use mark of a
``SA_VALID`` parked there, which would otherwise be applied after it. The
PNs of that park are still written, with the SA out of use.

The state read port (``sa_rd_addr``) reads the in-use bits and both PN tables
in the same cycle and registers all three (``sa_rd_in_use``,
``sa_rd_next_pn`` and ``sa_rd_lowest_pn``), so a snapshot shows the SA either
before or after a token's write-back. Between an ``INSTALL`` and its
``INSTALL_DONE`` the SA reads out of use with its earlier PNs, and it reads
in use only with ``nextPN`` and ``lowestPN`` equal to the staged PN, or with
what frames and commits made of them since.

Channels in the validator
~~~~~~~~~~~~~~~~~~~~~~~~~

Every beat keeps its channel from ``p_chan`` to ``m_irx_chan``. The
validator sends it to the GCM core as ``g_in_chan`` and takes it back as
``g_out_chan`` with the beat. With ``chan_en`` low the validator forces the
beat's and the token's channel to 0, so every unit uses its channel 0
context, and the output buffer gives ``m_irx_chan`` 0. A token's channel is
``tok[`ORB_T_CHAN]``. It is queued with the token and read with it at the
final stage.

=================== =========================================================
Unit                State kept per channel
=================== =========================================================
Pre-check           Whether the open frame takes the GCM path (for ``dlast``)
                    and is stripped, whether the next beat starts with
                    consumed segments, and whether the open frame was
                    declined with ``next_bad``
Walk                The open frame's descriptor, strip, replay and ICV
                    flags, octet count and segment position. The context of
                    the next beat's channel is loaded a cycle early, and is
                    forwarded when it follows a beat of its own channel.
Replay              The parked token (``lowestPN`` and ``nextPN`` with their
                    set flags, whether it puts the SA in use, and its SA)
=================== =========================================================

The walk gives the final stage the open frame of every channel, and the read
stage selects the one of the token's channel. A token parks behind the open
frame of its own channel, whichever channel the beat that carries it has,
and a frame end releases only its own channel's parked token. The pre-check
reads the parked token of the beat's channel. The token queue and the
stages in flight are matched by SA alone, because a receive SA index holds
its channel in bits 8:7.

The strip stage forms every beat's last output segment from the beat's
decrypted next segment, and every frame whose output ends in a beat has its
verdict in that beat (see `Frames finished with the beat`_). The strip
therefore keeps no state, holds no beat and gives at most one beat a cycle,
in the order in which the beats reach it. The output buffer's second push
port is tied off.

Output buffer and advance
~~~~~~~~~~~~~~~~~~~~~~~~~

``orb_irx_outbuf`` owns the validator's hold domain. In every cycle it
decides the enable of two cycles later and gives it to the GCM core as
``adv_next_early``. The decision comes from one register, its count of held
beats, compared with a fixed limit of 4, so neither ``m_irx_ready`` nor the
strip's valid reaches the enable copies of the core. ``adv_next_early`` is
high while the count is at most the limit, and low while ``rst`` is high. The
buffer registers it twice, into its own next-cycle value and then into
``adv``, which the other units of the validator take.

The strip pushes at most one beat, and only in a cycle in which ``adv`` is
high. The decision of cycle ``t`` governs the push of cycle ``t + 2``, and
the pushes of cycles ``t`` and ``t + 1`` are not in the count of cycle ``t``,
so the buffer holds the limit plus three beats, 7 entries in both builds and
modes. At most one beat leaves in a cycle, so the count of a cycle is at most
two above that of two cycles later. The limit is therefore two above that of
a rule on the next cycle's count (2), and the pipeline never stops in a state
in which such a rule would let it advance. With ``m_irx_ready`` high the
count never rises, so the pipeline does not stop.

``overflow`` is high when a cycle's pushes would take the buffer beyond its
entries, which the limit rules out. The bound checker
``orb_irx_outbuf_checker`` counts the held beats from the handshakes, and
checks that they never exceed the entries, that no beat is pushed while
``adv`` is low and that ``adv`` follows ``adv_next_early`` two cycles later.

Ingress front hold domain
-------------------------

The input stage and the parser run under their own hold enable, so that the
validator's ``adv`` reaches neither of them. ``orb_irx_front_buf`` sits
between the parser and the validator with two entries. It shows the
validator its oldest entry, or the parser's new beat directly when it holds
none, and the validator takes what is shown in every cycle in which ``adv``
is high. A parser beat or token is new in the cycle after the front advanced.
Bubbles of the parser are not stored. Each entry holds the beat's channel,
which leaves on ``p_chan`` with the beat, its attached segment and the marks
of `Frames finished with the beat`_.

The buffer drives ``front_adv_next`` from its fill count, its own copy of the
front enable and ``adv``, all registers. The front advances in the next cycle
only when no entry would be held after this cycle, or one entry while the
front holds now, because an advance in this cycle still brings a beat in the
next. Under a steady output the buffer stays empty and adds no cycle. The
input stage registers two copies of ``front_adv_next`` (ring and output) and
the parser five (two stage groups, SC CAM, tables and output), each kept
apart in synthesis.

