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
``tok_valid``/``tok_ready``. A token accepted in cycle ``t`` applies to every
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
token's ``SRC`` in the cycle it applies the token. Each source has at most one
acknowledged token in flight per direction.
The other fields of a token word mean nothing while ``ORB_T_VALID`` is clear,
and no stage may act on them.

The validator applies ``LOWPN`` at its pre-check and parks it at the
evaluate stage while a frame of the same SA is open there (design review R8).
See `Ingress replay stages`_.

Key store ports
---------------

Each direction has one set of these ports on ``orb_key_store``. The prefix is
``etx_`` or ``irx_``.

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
``tok_valid``       1                        Token to ``orb_regs``.
``tok_ready``       1                        Token taken.
``tok``             ``ORB_TOK_W``            ``SA_INVAL`` or ``SA_VALID``.
``tok_ack_valid``   1                        From the selection stage.
``tok_ack_src``     1                        Source of the acknowledged token.
``inst_valid``      1                        Command from ``orb_regs``.
``inst_ready``      1                        Command accepted and copied.
``inst_op``         1                        ``ORB_INST_INSTALL`` or ``DISABLE``.
``inst_slot``       ``ORB_SA_W``             Slot.
``inst_k256``       1                        256-bit key.
``inst_key``        256                      Key, 128-bit key in ``[255:128]``.
``inst_salt``       96                       Salt.
``inst_ssci``       32                       SSCI.
``inst_pn``         64                       Initial PN of the slot.
``inst_busy``       1                        Engine busy.
``inst_done``       1                        One-cycle pulse when the valid
                                             token is accepted, or for
                                             ``DISABLE`` the cycle after its
                                             not-valid token is accepted.
=================== ======================== ==================================

Read data is not held by the memory. The reader captures it in a register
that ignores advance (review R7). ``orb_key_store`` also answers
``q_sc`` (``ORB_SC_W``) with ``q_sc_idle``, set when the four receive slots of
that SC have no frame in flight, for the receive SC commit.

The install engine sends ``SA_INVAL`` with ``ACK`` set, waits for the
acknowledgement, then for an in-flight count of zero, writes every memory
copy and sends ``SA_VALID`` with ``inst_pn`` as data. ``inst_ready`` is given
in the cycle the ``SA_INVAL`` token is accepted, so that the install
command's write response follows the commit rule. The engine copies
``inst_slot``, ``inst_k256``, ``inst_key``, ``inst_salt``, ``inst_ssci`` and
``inst_pn`` when it takes the command, so the staging registers can change
while the install waits for its drain. The key store itself never waits for
a frame. The acknowledgement arrives when the selection stage applies the
token, and the in-flight counts fall as frames retire.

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
(``tok_valid``, ``tok_ready``, ``tok``), ``tok_ack_valid`` and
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
the sub-beats of each beat and writes the result into an 8-entry queue.
``s_etx_ready`` and ``tok_ready`` come from one registered credit, which is
high while the queue and the stages ahead of it can still take two entries. A
beat accepted in cycle ``t`` is on the stage output in cycle ``t + 5`` when
``front_adv`` stays high.

A queue entry leaves as one or more sub-beats, each with at most ``MAX_SOF``
starts and ``MAX_SOF`` ends. A sub-beat ends before a start only, so no frame
is split inside a beat. A token rides on the first sub-beat of the first
entry after it, or alone on a bubble (``out_valid`` with no live segment), so
it never waits for a frame.

When a ``sop`` arrives inside an open frame, its segment is sent twice. It
first closes the open frame at the end of one sub-beat, with ``eop``, ``err``
and ``empty`` 15 set and ``sop`` clear, so the one byte left is the new
frame's first byte. It then starts the new frame in the next sub-beat. The
cut frame therefore ends in the segment position right after its last
segment, as the framer's SL window expects. ``cut_evt`` pulses in the cycle
after that sub-beat advances.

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

GCM core
--------

``orb_gcm_core`` has parameters ``NUM_SEG``, ``MAX_SOF``, ``ENCRYPT``,
``USER_W`` and ``NUM_CHAN``, and runs under one hold enable (every stage holds while it is
low). The core takes ``adv_next``, the value that the enable has in the next
cycle, and registers its own copies of it, one for each group of stages, so
that no enable drives more than a few thousand flops. The unit that owns a
hold domain (the validator on ingress, the framer and the tail on egress)
drives ``adv_next`` from registers through a few gates and keeps its own
``adv`` register, and every other unit of the domain that needs a large
fanout takes ``adv_next`` in the same way.

The copies have no reset and load ``adv_next`` in every cycle, reset
included, so the enable of a cycle is always the ``adv_next`` of the cycle
before. An owner that resets its own ``adv`` register must hold ``adv_next``
at that register's reset value while ``rst`` is high. Inside the core, the
keystream farm, GHASH, the multipliers, every delay stage and every AES round
register their own copies in the same way.

Reset clears every control bit in flight in the core: the valid bits, the
``sop``, ``dlast`` and tag marks, the descriptor fields and ``in_user``. No
beat, tag or user bit that entered before a reset leaves after it, and a beat
can enter in the first cycle after reset ends. Data, keys, H powers, tags as
computed and the AES lanes are not reset, because the reset control bits mask
them.

================= ======================== ====================================
Signal            Width                    Meaning
================= ======================== ====================================
``adv_next``      1                        Hold enable of the next cycle.
``chan_en``       1                        Channelized mode, static after reset.
``in_valid``      1                        Beat present.
``in_chan``       ``ORB_CHAN_W``           Channel of the beat.
``in_data``       ``128*NUM_SEG``          Secured layout, bus byte order.
``in_sop``        ``NUM_SEG``              Frame start.
``in_dlast``      ``NUM_SEG``              Last secure-data byte.
``in_dlast_pos``  ``4*NUM_SEG``            Its byte index.
``in_desc``       ``MAX_SOF*ORB_DESC_W``   Descriptor per start slot.
``in_user``       ``USER_W``               Carried unchanged to ``out_user``.
``key_rd_*``      see above                Key memory read at the farm.
``hpw_rd_*``      see above                H-power read at GHASH.
``out_valid``     1                        Beat present.
``out_data``      ``128*NUM_SEG``          C bytes XORed with keystream.
``out_user``      ``USER_W``               As given.
``out_chan``      ``ORB_CHAN_W``           ``in_chan`` of the beat, 0 with
                                           ``chan_en`` low.
``out_tag_valid`` ``NUM_SEG``              Tag of the frame whose ``dlast`` is
                                           in this segment.
``out_tag``       ``MAX_SOF*128``          Tags by end slot, block order.
================= ======================== ====================================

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
  the small one), decides SL from a window of four segments from each start,
  and plans how many output segments every input segment gives.
* ``orb_etx_expand`` moves the data into up to three output segments per
  input segment, with the half-segment shift of the 8-byte SecTAG, and builds
  the records.
* ``orb_etx_pack`` writes those segments into a ring (32 entries in the large
  build, 8 in the small one) and reads the longest prefix that ends at a beat
  or frame end within the limits.

With the ring empty, the first segment of a frame is valid at the framer
output five cycles after the cycle in which it was accepted. A start whose
four-segment window reaches into the next beat also waits for that beat.

Hold domains
~~~~~~~~~~~~

Every stage holds under an enable that is a register. Each unit that needs the
enable with a large fanout registers its own copies from the next-cycle value.
The copies are the bits of an ``orb_copy_reg`` instance, one instance for
each next-cycle value, which keeps every copy apart through synthesis.

=========== ================== ====================== ========================================
Domain      Enable             Next-cycle value       Rule
=========== ================== ====================== ========================================
Front       ``front_adv``      ``front_adv_next``     Buffer count plus this cycle's write is
                                                      below the depth. This cycle's read is
                                                      left out, so the value comes from
                                                      registers through one adder.
Middle      internal           ``mid_adv_next``       Ring level after this cycle's write and
                                                      read, plus the segments that the next
                                                      cycle writes, fits in the ring.
Back        ``back_adv``       ``adv_next`` of the    Skid count after this cycle's push and
                               tail                   pop is below four.
=========== ================== ====================== ========================================

The front domain runs from ``orb_etx_input`` to the framer's buffer. The
buffer entry at the write pointer is loaded on every front advance, and the
pointer moves only for a beat with a live segment. The middle domain covers
the scan register, the expand register and the ring write, which all advance
together and carry bubbles as beats without ``valid``. The back domain runs
from the packer read through ``orb_gcm_core`` to the tail.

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

``orb_irx_input`` holds ``ceil(5/NUM_SEG)`` beats behind the head (one in
the large build, three in the small one), so that SL can be checked against
the length before a frame's descriptor is built and ``BAD_TAG`` is always
final there. It passes the ``i_*`` bundle to the parser: the beat with its
sideband, ``i_next`` (the segment after the beat, for a start in the last
segment), ``i_len_bad`` (per ``sop`` segment: too short for the tag and ICV,
SL against the length, or SL of 48 or more), ``i_dlast``/``i_dlast_pos`` for
every tagged frame of consistent length, ``i_icv`` and ``i_tok``. The parser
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
``orb_regfile`` instances and checks replay twice. The pre-check, before the GCM core, recovers the
XPN upper half and marks a frame late against its view of ``lowestPN``.
After the core, the frames that end in a beat (one per lane, at most
``MAX_SOF``) pass three stages.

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
Write-back    Writes the table at the next advance, the token first and
              then the lanes in order.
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

Ingress front hold domain
-------------------------

The input stage and the parser run under their own hold enable, so that the
validator's ``adv`` reaches neither of them. ``orb_irx_front_buf`` sits
between the parser and the validator with two entries. It shows the
validator its oldest entry, or the parser's new beat directly when it holds
none, and the validator takes what is shown in every cycle in which ``adv``
is high. A parser beat or token is new in the cycle after the front advanced.
Bubbles of the parser are not stored.

The buffer drives ``front_adv_next`` from its fill count, its own copy of the
front enable and ``adv``, all registers. The front advances in the next cycle
only when no entry would be held after this cycle, or one entry while the
front holds now, because an advance in this cycle still brings a beat in the
next. Under a steady output the buffer stays empty and adds no cycle. The
input stage registers two copies of ``front_adv_next`` (ring and output) and
the parser five (two stage groups, SC CAM, tables and output), each kept
apart in synthesis.

