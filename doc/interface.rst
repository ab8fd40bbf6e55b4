Oribi-MACsec interface specification
====================================

Design
------

Oribi-MACsec is an IEEE 802.1AE MACsec engine that you place between an
Ethernet MAC and its client. It secures frames from the client on the egress
path (``s_etx`` to ``m_etx``) and validates frames from the MAC on the
ingress path (``s_irx`` to ``m_irx``). It supports the cipher suites
GCM-AES-128, GCM-AES-256, GCM-AES-XPN-128 and GCM-AES-XPN-256. Key agreement
(MKA) stays in software, which programs the engine through an AXI4-Lite slave
and is told of finished installs and PN thresholds by one level interrupt.

Each direction is an in-order pipeline on one clock. A frame reads its
configuration once, at its first segment, and keeps it to its end. You change
the configuration by writing staging registers and then a commit, which
enters the pipelines between two frames, so a frame never sees a mix of old
and new values. Keys are installed into an idle association while the other
three associations of the channel carry traffic, with no loss of throughput.

Every SecY has one transmit SC, so a transmit SC is numbered like its SecY.
Every SC has four SAs, one per association number (AN). A transmit SA is
numbered ``4*SecY + AN`` and a receive SA ``4*SC + AN``.

Two builds are provided. Both run at 400 MHz and differ only in parameters.

=================================== ===================== =====================
Parameter                           ``orb_macsec_400g``   ``orb_macsec_100g``
=================================== ===================== =====================
Segments per beat (``NUM_SEG``)     8 (1,024 bits)        2 (256 bits)
Starts and ends per beat            2                     1
(``MAX_SOF``)
SecYs and transmit SCs              64                    16
(``NUM_SECY``)
Receive SCs (``NUM_RXSC``)          128                   32
Transmit SAs                        256                   64
Receive SAs                         512                   128
Classifier rules (``NUM_RULE``)     64                    16
=================================== ===================== =====================

Ports
-----

``orb_macsec`` has the parameters ``NUM_SEG``, ``MAX_SOF``, ``NUM_SECY``,
``NUM_RXSC``, ``NUM_RULE`` and ``NUM_CHAN``. The wrappers ``orb_macsec_400g`` (large build)
and ``orb_macsec_100g`` (small build) fix them and add no logic. Their ports
are listed below with the width of each build. ``orb_macsec`` has the same
ports, with ``128*NUM_SEG`` bits of stream data, ``4*NUM_SEG`` bits of
``empty`` and ``NUM_SEG`` bits of ``sop``, ``eop`` and ``err``. The small
build has no ``chan`` ports and no ``chan_mode`` (the rows marked -- below),
and ``orb_macsec_100g`` ties the inputs of ``orb_macsec`` to 0.

There is one clock, and every input is sampled at the rising edge of
``clk``. The outputs come from registers, with two exceptions. ``awready``,
``wready`` and ``arready`` depend on the AXI inputs of the same cycle (see
`Access`_), and every stream and AXI valid and ready output is forced low in
every cycle in which ``rst`` is high.

The Reset column gives the value of an output from the second cycle of a
reset to the end of the counter sweep that follows it (see `Reset`_).
"Ignored" marks an input that the engine does not look at in that time, so it
can take any value.

================== === ===== ===== ======= ========= ===================================
Port               Dir Large Small Clock   Reset     Meaning
================== === ===== ===== ======= ========= ===================================
``clk``            in  1     1             Running   Clock, 400 MHz.
``rst``            in  1     1     ``clk`` 1         Synchronous reset, active high.
``chan_mode``      in  1     --    ``clk`` Sampled   Channelized mode (`Channelized mode`_).
``s_etx_valid``    in  1     1     ``clk`` Ignored   Beat valid.
``s_etx_ready``    out 1     1     ``clk`` 0         Beat accepted when valid.
``s_etx_data``     in  1024  256   ``clk`` Ignored   Segment data.
``s_etx_sop``      in  8     2     ``clk`` Ignored   Frame starts in the segment.
``s_etx_eop``      in  8     2     ``clk`` Ignored   Frame ends in the segment.
``s_etx_empty``    in  32    8     ``clk`` Ignored   Unused bytes of an ``eop`` segment.
``s_etx_err``      in  8     2     ``clk`` Ignored   Frame error, with ``eop``.
``s_etx_chan``     in  2     --    ``clk`` Ignored   Channel of the beat.
``m_etx_valid``    out 1     1     ``clk`` 0         Beat valid.
``m_etx_ready``    in  1     1     ``clk`` Ignored   Beat accepted when valid.
``m_etx_data``     out 1024  256   ``clk`` Undefined Segment data.
``m_etx_sop``      out 8     2     ``clk`` 0         Frame starts in the segment.
``m_etx_eop``      out 8     2     ``clk`` 0         Frame ends in the segment.
``m_etx_empty``    out 32    8     ``clk`` Undefined Unused bytes of an ``eop`` segment.
``m_etx_err``      out 8     2     ``clk`` 0         Frame error, with ``eop``.
``m_etx_chan``     out 2     --    ``clk`` Undefined Channel of the beat.
``s_irx_valid``    in  1     1     ``clk`` Ignored   Beat valid.
``s_irx_ready``    out 1     1     ``clk`` 0         Beat accepted when valid.
``s_irx_data``     in  1024  256   ``clk`` Ignored   Segment data.
``s_irx_sop``      in  8     2     ``clk`` Ignored   Frame starts in the segment.
``s_irx_eop``      in  8     2     ``clk`` Ignored   Frame ends in the segment.
``s_irx_empty``    in  32    8     ``clk`` Ignored   Unused bytes of an ``eop`` segment.
``s_irx_err``      in  8     2     ``clk`` Ignored   Frame error, with ``eop``.
``s_irx_chan``     in  2     --    ``clk`` Ignored   Channel of the beat.
``m_irx_valid``    out 1     1     ``clk`` 0         Beat valid.
``m_irx_ready``    in  1     1     ``clk`` Ignored   Beat accepted when valid.
``m_irx_data``     out 1024  256   ``clk`` Undefined Segment data.
``m_irx_sop``      out 8     2     ``clk`` 0         Frame starts in the segment.
``m_irx_eop``      out 8     2     ``clk`` 0         Frame ends in the segment.
``m_irx_empty``    out 32    8     ``clk`` 0         Unused bytes of an ``eop`` segment.
``m_irx_err``      out 8     2     ``clk`` 0         Frame error, with ``eop``.
``m_irx_chan``     out 2     --    ``clk`` Undefined Channel of the beat.
``s_axil_awvalid`` in  1     1     ``clk`` Ignored   Write address valid.
``s_axil_awready`` out 1     1     ``clk`` 0         Write address accepted.
``s_axil_awaddr``  in  16    16    ``clk`` Ignored   Write byte address.
``s_axil_awprot``  in  3     3     ``clk`` Ignored   Ignored.
``s_axil_wvalid``  in  1     1     ``clk`` Ignored   Write data valid.
``s_axil_wready``  out 1     1     ``clk`` 0         Write data accepted.
``s_axil_wdata``   in  32    32    ``clk`` Ignored   Write data.
``s_axil_wstrb``   in  4     4     ``clk`` Ignored   Write byte strobes.
``s_axil_bvalid``  out 1     1     ``clk`` 0         Write response valid.
``s_axil_bready``  in  1     1     ``clk`` Ignored   Write response accepted.
``s_axil_bresp``   out 2     2     ``clk`` 0         OKAY (0) or SLVERR (2).
``s_axil_arvalid`` in  1     1     ``clk`` Ignored   Read address valid.
``s_axil_arready`` out 1     1     ``clk`` 0         Read address accepted.
``s_axil_araddr``  in  16    16    ``clk`` Ignored   Read byte address.
``s_axil_arprot``  in  3     3     ``clk`` Ignored   Ignored.
``s_axil_rvalid``  out 1     1     ``clk`` 0         Read data valid.
``s_axil_rready``  in  1     1     ``clk`` Ignored   Read data accepted.
``s_axil_rdata``   out 32    32    ``clk`` 0         Read data.
``s_axil_rresp``   out 2     2     ``clk`` 0         OKAY (0) or SLVERR (2).
``irq``            out 1     1     ``clk`` 0         Interrupt, level, active high.
================== === ===== ===== ======= ========= ===================================

The four streams connect to these peers.

======== ========================== ==========
Stream   Content                    Peer
======== ========================== ==========
s_etx    Egress plain frames        MAC client
m_etx    Egress secured frames      MAC
s_irx    Ingress secured frames     MAC
m_irx    Ingress plain frames       MAC client
======== ========================== ==========

Segmented bus
-------------

A beat is transferred in every cycle in which ``valid`` and ``ready`` are both
high. Once ``valid`` is high it stays high, and every data and sideband bit
stays unchanged, until the beat is transferred. ``ready`` can rise and fall
whether or not ``valid`` is high, and the sender must not wait for ``ready``
before it raises ``valid``. The engine follows the same rules on ``m_etx`` and
``m_irx``.

A beat holds ``NUM_SEG`` segments of 16 bytes. Byte ``b`` of segment ``k`` is
``data[128*k + 8*b +: 8]``, and segment 0 comes first on the wire, with its
byte 0 first. The per-segment signals are packed in the same way, with segment
``k`` at ``sop[k]``, ``eop[k]``, ``err[k]`` and ``empty[4*k +: 4]``.

A frame starts at byte 0 of the segment with ``sop`` set and fills consecutive
segments, across beats when needed, up to the segment with ``eop`` set. A
frame of one segment has ``sop`` and ``eop`` in the same segment. In the
``eop`` segment the top ``empty`` bytes are unused, so the frame ends at byte
``15 - empty``. ``empty`` and ``err`` are meaningful only with ``eop``. The
inputs ignore them elsewhere, and the outputs drive them to zero there. A
segment outside a frame is idle: it has ``sop``, ``eop`` and ``err`` clear,
and its data is ignored. Idle segments can appear anywhere between frames, and
a beat can hold only idle segments. Frames carry no preamble and no FCS.

The inputs ignore a segment outside a frame even when its ``eop`` or ``err``
is set, which breaks the bus rules, and count it nowhere. On the outputs, the
data of an idle segment and the unused bytes of an ``eop`` segment have no
meaning and can hold any value.

Plain frames (``s_etx`` and ``m_irx``) are 14 to 9,216 bytes long. Secured
frames are 24 bytes longer without an SCI and 32 bytes longer with one, so
``s_irx`` takes frames of 14 to 9,248 bytes. The engine does not pad a short
secured frame, and the MAC pads it to 60 bytes when needed. A frame outside
these lengths breaks the bus rules, and what the engine does with it is not
specified.

The inputs take any number of frame starts and ends per beat. Internally at
most ``MAX_SOF`` starts and ``MAX_SOF`` ends are handled per beat, so the input
stage spreads a beat with more than ``MAX_SOF`` of either over extra cycles,
with ``ready`` low. A stripped frame whose output ends in a beat counts as an
end in that beat, also when its input ends in the next beat. Only a beat that
holds a frame of less than 49 bytes on ``s_irx``, or of at most 48 bytes
(large build) or 16 bytes (small build) on ``m_irx``, can cause the extra
cycle. An ``m_irx`` beat therefore never holds more than ``MAX_SOF``
frame ends.

``m_etx`` never has more than ``MAX_SOF`` starts or ``MAX_SOF`` ends in one
beat, and packs frames into consecutive segments where it can. On ``m_irx``
each frame starts at the same segment index at which it arrived on
``s_irx``. The segments freed by removing the SecTAG and ICV are idle.

Every ``m_irx`` beat holds the segments of one ``s_irx`` beat, and the
beats of a channel leave in the order in which they arrived. When a stripped
frame's output ends in one beat and its input continues into the next beat
of its channel (its ICV or the MAC's padding, or the bytes that the SecTAG
removal moves into the earlier beat), those segments are idle on ``m_irx``.
An ``s_irx`` beat in which every segment is idle or such a segment gives no
``m_irx`` beat.

While ``m_irx_valid`` is low, ``m_irx_sop``, ``m_irx_eop``, ``m_irx_err`` and
``m_irx_empty`` are 0, and while ``m_etx_valid`` is low, ``m_etx_sop``,
``m_etx_eop`` and ``m_etx_err`` are 0, except in the first cycle of a reset
(see `Reset`_). ``m_etx_empty`` has no meaning while ``m_etx_valid`` is low
and can hold any value, and so has the data of both outputs while their
``valid`` is low.

MACsec frame format
-------------------

A secured frame is DA, SA, the SecTAG, the secure data and the ICV (IEEE
802.1AE-2018, clause 9). The secure data is the plain frame from byte 12 to
its end, so a VLAN tag of the plain frame is protected. The SecTAG is 8 bytes
without an SCI and 16 bytes with one, so the secure data starts 20 or 28
bytes into the frame and the frame grows by 24 or 32 bytes with the 16-byte
ICV.

=========== ============ ====================================================
Bytes       Field        Content
=========== ============ ====================================================
0 to 5      DA           Copied from the plain frame.
6 to 11     SA           Copied from the plain frame.
12 to 13    EtherType    0x88E5, byte 12 is 0x88 (clause 9.4).
14          TCI and AN   See below (clauses 9.5 and 9.6).
15          SL           Short length in bits 5:0, bits 7:6 zero (clause 9.7).
16 to 19    PN           ``PN[31:0]``, most significant byte first
                         (clause 9.8).
20 to 27    SCI          Present when SC is 1, most significant byte first
                         (clause 9.9).
=========== ============ ====================================================

============ ======== ===========================================================
TCI bit      Name     Value sent
============ ======== ===========================================================
7            V        0.
6            ES       ``useES`` and not ``includeSCI``.
5            SC       ``includeSCI``.
4            SCB      ``useSCB`` and not ``includeSCI``.
3            E        Confidentiality.
2            C        Confidentiality.
1:0          AN       Encoding AN of the transmit SC.
============ ======== ===========================================================

The SCI is a 64-bit number made of a 48-bit MAC address followed by a 16-bit
port identifier. With ES set and SC clear, the SCI is the frame's source
address followed by port 0x0001. The SSCI is a 32-bit value that stands for
the SCI under one key, and the salt is a 96-bit value. Both are used by the
XPN suites only, and software gives them with the key.

The ICV is the GCM tag (16 bytes) over the additional data A and the
ciphertext C (clause 14). A is the DA, the SA, the SecTAG and, with
confidentiality, the first ``confidentialityOffset`` bytes (0, 30 or 50) of the
secure data. C is the rest of the secure data. With integrity only, A holds
the whole secure data and C is empty, and the same holds with confidentiality
when the offset reaches past the end of the secure data.

================= ===== ===== ================================================
Suite             Code  Key   IV (96 bits)
================= ===== ===== ================================================
GCM-AES-128       0     128   ``SCI || PN[31:0]`` (clause 14.5)
GCM-AES-256       1     256   ``SCI || PN[31:0]`` (clause 14.6)
GCM-AES-XPN-128   2     128   ``(SSCI || PN[63:0]) XOR salt`` (clause 14.7)
GCM-AES-XPN-256   3     256   ``(SSCI || PN[63:0]) XOR salt`` (clause 14.8)
================= ===== ===== ================================================

The code is the ``SUITE`` field of ``SECY_CTRL``. With XPN only ``PN[31:0]``
is sent and the receiver recovers the upper half. Note that some secondary
sources give the SecTAG as 16 or 24 bytes and place the secure data 28 or 36
bytes in. The engine follows IEEE 802.1AE-2018.

Processing rules
----------------

Egress
~~~~~~

Each frame on ``s_etx`` is classified once, at its first segment, against
the configuration committed before it (see `Commit rule`_).

1. A frame whose bytes 12 to 13 are 0x888E is EAPOL. It passes unchanged,
   with no counter. An EAPOL frame behind a VLAN tag is not recognised and is
   classified as in step 2.
2. Otherwise the rule table is searched, and the lowest-numbered valid rule
   whose masked fields all match gives the action and SecY. A rule compares
   DA, SA, the EtherType, and for a frame whose bytes 12 to 13 are 0x8100 or
   0x88A8 the outer VLAN ID and PCP (bytes 14 to 15, without the DEI bit).
   The ``TAGGED`` field matches whether the frame has such an outer tag, and
   the EtherType field compares bytes 12 to 13 whatever they are. With no
   match the port's default action and SecY apply.
3. ``BYPASS`` passes the frame unchanged and counts ``OutPktsUntagged`` on the
   rule's SecY. ``DROP`` removes it and counts ``OutPktsDropRule`` there.
4. ``PROTECT`` with a SecY whose ``protectFrames`` is clear passes the frame
   unchanged and counts ``OutPktsUntagged``.
5. Otherwise the SA is the SecY's transmit SC at its encoding AN. An SA that
   is not in use drops the frame (``OutPktsSANotInUse`` on the SecY). An SA
   whose PN is exhausted drops it (``OutPktsPNExhausted`` on the SecY).
6. Otherwise the frame takes ``PN = nextPN`` and ``nextPN`` is incremented. It
   leaves secured and counts ``OutPktsEncrypted`` and ``OutOctetsEncrypted``
   (confidentiality on) or ``OutPktsProtected`` and ``OutOctetsProtected``
   (integrity only) on the SC, and the packet count on the SA.

A mask bit of 1 makes the matching bit of a rule field compared, and a mask
bit of 0 makes it a don't-care. The VLAN ID and PCP fields are not compared
for a frame without an outer tag, so a rule that must see a tag sets
``TAGGED`` and ``TAGGED_MASK``.

The secured frame has the layout and the TCI given in `MACsec frame format`_.
SL is the secure-data length when it is under 48 and 0 otherwise. An input
``err`` on the last segment is carried to the last segment of the output
frame unless the frame is dropped. Such a frame is otherwise processed and
counted as any other, and it uses a PN when it is secured. Frames leave
``m_etx`` in the order in which they were accepted, less the dropped ones.

The SCI sent in the SecTAG, and used in the IV of the 32-bit suites, is the
SecY's ``SECY_SCI``, also when the SecTAG carries no SCI. A receiver that
derives the SCI must arrive at the same value, so with ``useES`` you must set
``SECY_SCI`` to the source address of the SecY's frames followed by port
0x0001.

A PN is never used twice. After an SA has used PN 2^32-1 (2^64-1 with XPN) it
is exhausted. The allocation of that last PN sets the SA's exhaustion status
bit, and so does every later frame that the SA drops as exhausted, so the bit
is set again after a clear while frames still arrive for the SA. Every
allocation of a PN at or above the threshold for the suite sets the SA's
threshold status bit. A 32-bit suite compares ``PN[31:0]`` with
``TX_PN_THR32`` and an XPN suite compares the 64-bit PN with
``TX_PN_THR64``.

A ``sop`` on ``s_etx`` while a frame is still open breaks the bus rules. The
engine then ends the open frame with an extra segment of its own, which
holds the ``eop``, ``err`` and one byte of undefined value, and takes the new
frame as usual. The cut frame keeps the outcome of its classification and
leaves ``m_etx`` with ``err`` on its last segment, so ``m_etx`` always
carries every ``sop`` with its own ``eop``. It counts the counters of its
outcome as a frame of its length with the extra byte, and it counts in
``ETX_CUT_FRAMES``. A dropped cut frame leaves nothing and is counted there
all the same.

Ingress
~~~~~~~

Each frame on ``s_irx`` leaves ``m_irx`` exactly once, in order and starting
at the same segment position. A discarded frame leaves with ``err`` set on
its last segment, and its length and content are undefined. The checks are
made in this order, and the first that decides the frame gives its outcome.

1. A frame whose bytes 12 to 13 are not 0x88E5 is untagged. EAPOL (0x888E)
   passes unchanged with no counter. Any other untagged frame is discarded
   with ``InPktsNoTag`` when the default SecY's ``validateFrames`` is Strict,
   and passes unchanged with ``InPktsUntagged`` otherwise.
2. The SecTAG is invalid, and the frame is discarded with ``InPktsBadTag`` on
   the default SecY, when V is 1, ES and SC are both 1, SC and SCB are both 1,
   the top two bits of SL are not zero, SL is 48 or more, the PN is zero for
   a 32-bit suite, or the length disagrees with SL. With T the SecTAG size and
   L the frame length, SL = 0 requires ``L - 12 - T - 16 >= 48``, and SL > 0
   requires ``L = 12 + T + SL + 16``, or ``L = 60`` with
   ``12 + T + SL + 16 < 60`` for a frame padded by the MAC. A frame too short
   to hold its SecTAG and ICV also has an invalid SecTAG. The cipher suite
   used for the PN rule is the default SecY's for a frame whose SCI is
   unknown, and the SC's SecY's otherwise.
   The engine can find a length that disagrees with SL only at the frame's
   last segment (in the small build, for a frame whose end lies beyond the
   beat after its first beat). The frame is then discarded there with
   ``InPktsBadTag`` on the default SecY in force at its first segment, exactly
   as above: it changes no ``nextPN`` or ``lowestPN`` and counts no SC or SA
   counter, whatever the later steps would have given.
3. The SCI is taken from the tag when SC is 1. Otherwise it is the source
   address followed by port 0x0001 when ES is 1, and ``PORT_IMPLICIT_SCI``
   when ES is 0. It is looked up among the valid receive SCs. With no match
   the frame is discarded with ``InPktsNoSCI`` when the default SecY is Strict
   or C is 1, and passes unchanged with ``InPktsUnknownSCI`` otherwise, both on
   the default SecY.
4. From here the SC's SecY gives the policy. The AN selects the SA. An SA not
   in use discards the frame with ``InPktsNotUsingSA`` (Strict or C set), or
   passes it stripped with ``InPktsUnusedSA``.
5. For XPN the upper 32 bits of the PN are recovered from ``lowestPN`` (L):
   they are ``L[63:32]`` when ``PN[31:0] >= L[31:0]``, and ``L[63:32] + 1``
   otherwise. The engine may recover from a ``lowestPN`` that does not yet
   include the updates of the SA's frames still in flight. This can differ
   from recovery in strict frame order only for a frame whose PN is 2^32 or
   more above that value, which then fails its ICV check (step 8). A sender
   cannot skip that many PNs within the frames in flight. If such a frame
   passes (E set, C clear, Check), its secure data is undefined.
6. With ``replayProtect`` set, a PN below ``lowestPN`` discards the frame
   with ``InPktsLate``.
7. With ``validateFrames`` Disabled and C clear the frame is not checked. It
   passes stripped and counts ``InPktsUnchecked``.
8. Otherwise the ICV is checked (and the data decrypted when E is 1). A
   failure discards the frame with ``InPktsNotValid`` under Strict or with C
   set, and otherwise passes it stripped with ``InPktsInvalid``.
9. A frame whose ICV checked passes stripped. It counts ``InPktsDelayed``
   when its PN is below ``lowestPN`` and ``InPktsOK`` otherwise, and
   ``InOctetsDecrypted`` (E set) or ``InOctetsValidated`` on its SecY. Then
   ``nextPN`` becomes ``max(nextPN, PN + 1)`` and ``lowestPN`` becomes
   ``max(lowestPN, nextPN - replayWindow)``, where a difference below 0
   counts as 0.

The E and C bits of a received SecTAG are used separately, as in IEEE
802.1AE-2018 clause 10.6. E alone decides whether the secure data is decrypted
after the confidentiality offset of the SC's SecY (E = 1) or only integrity
checked (E = 0), and which octet counter step 9 uses. C alone decides the
discards that the steps above make with "C set" and whether validateFrames
Disabled skips the check in step 7. A transmitter of this engine always sends
E = C, and the other two combinations are processed by the same rules.

======= ======= ====================================================================
E       C       Received frame
======= ======= ====================================================================
0       0       Integrity only. Disabled passes it unchecked, Check passes a failure.
1       1       Confidentiality. Every failure is discarded, Disabled checks it.
1       0       Confidentiality. Disabled passes it unchecked with the secure data
                left as received, and Check passes a failure with
                ``InPktsInvalid``.
0       1       Integrity only. Every failure is discarded, Disabled checks it.
======= ======= ====================================================================

``nextPN`` and ``lowestPN`` change only in step 9, by a ``lowestPN`` commit
and by an install. A frame that arrives with ``err`` set on its last segment
is processed as above except that it never changes ``nextPN`` or
``lowestPN``. It leaves with ``err`` set and counts ``InPktsInErr`` on the
SecY on which its outcome would count (the default SecY for the outcomes
marked (default) in `Outcomes and counters`_) in place of every counter of
its outcome, octets included. The exception is an EAPOL frame with ``err``, which
passes with ``err`` and counts nothing.

A ``sop`` on ``s_irx`` while a frame is still open breaks the bus rules. The
engine then ends the open frame at the end of the segment before the new
start, with ``err`` set and ``empty`` 0, and takes the new frame as usual.
The cut frame is then processed as a frame of that length that arrived with
``err``, so it leaves ``m_irx`` with ``err`` on its last segment and counts as
such a frame. Its length and content on ``m_irx`` are undefined, as for a
discarded frame. No counter records the cut itself.

The default SecY is the one in ``PORT_IRX_SECY``. A frame that passes
stripped has the SecTAG, the ICV and any padding after the ICV removed, so it is
``L - T - 16`` bytes long with SL = 0 and ``12 + SL`` bytes long with SL > 0.
Its secure-data length is that length less 12.

Commit rule
~~~~~~~~~~~

A frame whose first segment is accepted in or before the cycle in which
``bvalid`` of a commit is first asserted uses the old values everywhere, and a
frame accepted after that cycle uses the new ones. Two frames whose first
segments are accepted in one beat therefore always see the same values. This
holds for rules, SecY policy, the encoding AN, ``lowestPN``, the port
settings, and the slot that an ``INSTALL`` or ``DISABLE`` takes out of use at
its write response. A receive SC commit and the end of an install follow
their own rules, which `Ordering`_ gives with the other requests that meet
on one resource.

A status bit is set by the clock edge that ends the cycle of its event, so
``INSTALL_DONE`` first reads 1, and ``irq`` first rises for it, in the first
cycle whose frames use the new key.

Reset
~~~~~

``rst`` resets the whole engine, and one cycle of it is enough. The engine has
one clock domain and no other reset, so no part of it can be reset alone.
Below, cycle 0 is the first cycle with ``rst`` low after a reset.

The Reset column of the port table gives every output from the second cycle
of a reset to the end of the sweep. The valid and ready outputs already read 0
in the first cycle, because ``rst`` gates them directly. The other outputs are
set by the first clock edge of the reset, so in its first cycle ``irq``, the
AXI response signals and the frame marks of both outputs still show the
values they had before it, which are unknown after power-up. ``irq`` stays low
after the sweep until you set a bit of ``IRQ_ENABLE``.

While ``rst`` is high and until the end of the sweep, the engine ignores
every input except ``clk`` and ``rst``. ``clk`` must run during the reset,
because the reset is synchronous, and ``rst`` must be 0 or 1 in every cycle.
The handshake rules of the streams and of AXI bind the senders again from the
first cycle after the sweep, so a sender can drop or change a beat or an AXI
request that it was offering when the reset came.

The counter sweep runs from cycle 0 and lasts ``4*max(NUM_SECY, NUM_RXSC)``
cycles, 512 in the large build and 128 in the small one. Cycle 512 (large) or
128 (small) is therefore the first cycle in which a transfer is accepted. In
that cycle ``s_etx_ready`` and ``s_irx_ready`` are high, and the slave accepts
a read whose ``arvalid`` is high and a write whose ``awvalid`` and ``wvalid``
are both high. ``STATUS`` bit 0 reads 1 in every read that the slave accepts,
so you can simply issue an access and wait for its response. A reset during
the sweep starts it again.

Frames in the pipelines when ``rst`` rises are lost. A frame that was leaving
an output never gets its ``eop``, so a receiver that sees ``sop`` while it
still has a frame open must discard that frame. An AXI transaction in progress
gets no response, and the master must give it up. An install in progress is
abandoned. After the sweep each input discards segments until the first
``sop``, which removes the rest of a frame that was open on the input when
``rst`` rose. The discarded segments are accepted and counted nowhere.

After reset every register holds its reset value from the register map. No SA
is in use, no rule or receive SC is valid, every SecY policy is zero
(validateFrames Disabled, protectFrames clear, GCM-AES-128), the default
egress action is ``PROTECT`` to SecY 0 and the default ingress SecY is 0. An
egress frame after reset therefore passes unchanged and counts
``OutPktsUntagged`` on SecY 0. On ingress an untagged frame passes with
``InPktsUntagged``, and a tagged frame has an unknown SCI (step 3). Every
counter is zero.

Channelized mode
----------------

In the channelized mode the large build carries four independent 100GbE
ports, called channels, on its 1,024-bit buses. The buses are shared in time.
Every beat belongs to exactly one channel, which ``s_etx_chan``,
``m_etx_chan``, ``s_irx_chan`` and ``m_irx_chan`` give with the beat, and the
beats of the four channels can interleave in any order. The small build has
no channelized mode.

Mode
~~~~

``chan_mode`` selects the mode. The engine samples it in every cycle in which
``rst`` is high, and the value of the last such cycle is in effect until the
next reset. A change of ``chan_mode`` outside reset therefore has no effect
until the next reset. With the mode off, the engine ignores ``s_etx_chan``
and ``s_irx_chan``, drives ``m_etx_chan`` and ``m_irx_chan`` to 0, and behaves
exactly as described in the rest of this document. The register ``CHAN``
(`Identification`_) gives the number of channels of the build and the mode in
effect.

Bus rules
~~~~~~~~~

Taken alone, the beats of one channel must form a valid stream of the base
design. Every rule of `Segmented bus`_ applies to each channel on its own: a
frame of channel ``c`` starts and ends in beats of channel ``c``, and its
segments are consecutive within those beats, with beats of other channels
anywhere between them. A beat holds segments of one channel only, with at
most two frame starts and three frames, as in the base design. ``ready`` is
shared by all channels, and the engine never asks you to stop one channel
alone.

Each output keeps the order of every channel's frames. Frames of different
channels can leave in an order other than the one they arrived in. Every
output beat carries segments of one channel only, and ``m_etx_chan`` or
``m_irx_chan`` names it. On ingress an output beat has the channel and the
segment layout of its input beat, because frames are stripped in place. On
egress the beats are packed again, and a beat that holds the end of one frame
and the start of the next of the same channel is normal.

A channel can stop in the middle of a frame for as long as it needs. The
other channels keep their throughput and latency meanwhile.

``s_irx_ready`` and ``s_etx_ready`` never depend on the channel of the beat
offered. Both fall only for the reasons of the base mode, and in the
channelized mode also for one cycle after two commits of one channel fall due
in one cycle. A stopped channel never holds the beats of another channel, and
its commits wait as `Writes of a stopped channel`_ describes.

Partition
~~~~~~~~~

In the channelized mode each table of the large build is split into four
equal parts, one per channel. Each part has the size of the small build.

================================ ==================================
Table                            Part of channel ``c``
================================ ==================================
SecYs and transmit SCs (64)      SecYs ``16c`` to ``16c+15``
Transmit SAs (256)               The SAs of those SecYs
Receive SCs (128)                SCs ``32c`` to ``32c+31``
Receive SAs (512)                The SAs of those SCs
Classifier rules (64)            Rules ``16c`` to ``16c+15``
Port settings                    One set per channel
================================ ==================================

You address every entry by its full index, as in the base mode. The engine
forms every index that a frame uses from the frame's channel, so a frame of
one channel never reads or changes the state of another, whatever you
program:

* an egress frame of channel ``c`` is compared only with rules ``16c`` to
  ``16c+15``, and the rule with the lowest index among them that matches
  wins;
* a SecY named by a rule, by ``PORT_ETX_DEFAULT``, by ``PORT_IRX_SECY`` or by
  a receive SC is taken within the part, so SecY ``s`` named for a frame of
  channel ``c`` is SecY ``16c + (s mod 16)``;
* an ingress frame of channel ``c`` looks its SCI up only among receive SCs
  ``32c`` to ``32c+31``, and its SA is ``4*SC + AN`` of the SC found;
* the port settings (default egress action and SecY, default ingress SecY and
  implicit SCI) that a frame of channel ``c`` uses are those of channel ``c``.

Counters stay per SecY, SC and SA, so the counters of a channel are those of
its part.

Commits per channel
~~~~~~~~~~~~~~~~~~~

Every commit belongs to one channel: the channel of the part that holds the
entry it names. A ``PORT`` commit names its channel in bits 1:0 of its
``INDEX`` and copies the one set of ``PORT_*`` staging registers into that
channel's port settings. With the mode on, a ``PORT`` commit whose ``INDEX``
is 4 or more is answered SLVERR. With the mode off, ``INDEX`` of a ``PORT``
commit is ignored.

The commit rule holds per channel. A frame of channel ``c`` whose first
segment is accepted in or before the cycle in which ``bvalid`` of a commit of
channel ``c`` is first asserted uses the old values, and a frame of channel
``c`` accepted after that cycle uses the new ones. Frames of other channels
never read what the commit changes. Because a commit waits in the engine only
behind earlier beats of its own channel, a channel that is stopped in the
middle of a frame holds back its own commits inside the engine and no
others.

Installs and receive SC commits per channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An install belongs to the channel of its slot (slot bits 7:6 on egress and
8:7 on ingress), and a receive SC commit to the channel of its SC. Each
direction keeps one pending install per channel. A ``CMD`` write is answered
in the cycle the engine takes the command, which is at once unless its own
channel already has an install of that direction pending. In that case the
write waits until that install has set its ``INSTALL_DONE`` bit. The engine
expands the keys of the pending installs in turn, and each install then waits
only for the frames of its own slot, so a stopped channel never delays the
install of another channel. An install of a channel that is stopped in the
middle of a frame completes only after the channel moves, also when its slot
has no frame in flight. ``STATUS`` of the install block gains one bit per
channel.

======= =============== ==========================================================
Bits    Field of STATUS Meaning
======= =============== ==========================================================
0       ``BUSY``        1 while any channel has an install pending.
7:4     ``PENDING``     Bit ``4+c`` is 1 while an install of channel ``c`` has
                        been written and its ``INSTALL_DONE`` bit does not yet
                        read 1. It reads 0 with the mode off.
======= =============== ==========================================================

A ``RXSC`` commit in the channelized mode does not wait for the frames of its
SC to leave. Its write response comes in the cycle after the write is
accepted, and its new values enter in that cycle when ingress can take a
second token, as it normally can. As in `Ordering`_, the frames of its
channel accepted after the write and up to the response find no SC, and
later frames use the new SC. When ingress is busy in the response cycle, the
new values enter in the first cycle in which it can take the token, and
frames of the channel accepted before then also find no SC. When the SC's
channel is stopped in the middle of a frame, the new values enter after the
channel's beat that ends that frame, and frames that start in that beat also
find no SC.

Writes of a stopped channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each direction keeps four places per channel for the commits that wait
behind earlier beats of their channel. On ingress a channel stopped in the
middle of a frame holds every commit of its own that is written after it
stopped, and on egress it holds them while a frame that starts in its last
beat lacks its first 64 bytes. A commit of the stopped channel that finds a
place is answered as usual, and the commits, installs and receive SC commits
of the other channels are answered as if no channel were stopped. Each write
takes these places of its channel:

=============================== ===============================================
Write                           Places
=============================== ===============================================
``RULE`` or ``TXSC_AN`` commit  One egress.
``SECY`` or ``PORT`` commit     One egress and one ingress.
``LOWPN`` commit                One ingress.
``RXSC`` commit                 Two ingress. The write needs one free place,
                                and the second is taken when one is free.
Install ``CMD``                 One in its direction, and one more after the
                                channel has moved on.
=============================== ===============================================

A channel stopped with its places empty therefore has up to four commits of
each direction answered, for example four ``RULE`` and four ``LOWPN``
commits, or a ``RXSC`` commit, an ingress install and a ``LOWPN`` commit on
ingress. At most two ``RXSC`` commits and one install per direction are
answered, because the second install of a direction waits for the first to
complete. The first write of the stopped channel that finds no place, or a
second install of one direction, is held until the channel moves. Because
AXI writes are answered in order, that write also holds every later write of
every channel, while reads continue. Five ``RULE`` commits of a stopped
channel, for example, get four responses, and the fifth response and every
write behind it wait until the channel moves. You avoid this by writing at
most four commits and one install per direction to a channel that may be
stopped before you see it move again, and a second install for a channel only
after the first has completed.

Latency of the mode
~~~~~~~~~~~~~~~~~~~

A stage that must see more of a frame than one beat holds waits for the next
beat of the frame's channel. On ingress a beat whose end falls inside a frame
waits for the next beat of its channel, because the frame's ICV can lie in
it. On egress a beat waits until every frame that starts in it has its first
64 bytes, which SL needs. An egress output beat that is not full waits a
short time for the next beat of its channel before it leaves as it is.

An egress output beat that holds a frame's first segment waits at most 12
cycles for the next beat of its channel, and one that holds only the ends of
frames at most 32 cycles. A beat may have idle segments before a frame
start, so that a frame that continues into the channel's next beat ends the
beat.

An ingress beat that ends inside a frame waits only for the channel's next
beat, whose first two segments complete its last segment and hold the ICV of
a frame whose output ends in the beat. That frame's verdict therefore comes
with the beat, and no beat waits for a later beat of its channel.

The first-segment latency of the mode is counted from the cycle in which the
beat that makes the frame's first beat ready to proceed is accepted. That is
the frame's first beat itself, or on ingress the next beat of its channel
when the first beat ends inside a frame, or on egress the beat of its channel
that completes the first 64 bytes of every frame starting in the first beat.
With the channels in round-robin order that beat follows within three beats
of other channels.

Reset of the channels
~~~~~~~~~~~~~~~~~~~~~

A reset clears every channel, as in `Reset`_. A frame that a channel had
open on an input when ``rst`` rose is discarded up to that channel's next
``sop``, so you must start every channel again with a ``sop`` after a reset.

Targets of the mode
~~~~~~~~~~~~~~~~~~~

The targets of `Performance`_ apply unchanged with the mode off. With the mode
on, with GCM-AES-XPN-256, the SA changing every frame and all four channels
saturated, they are as follows.

============================ =====================================================
Figure                       Target
============================ =====================================================
Ingress throughput           ``s_irx_ready`` stays high while ``m_irx_ready`` is
                             high, with the channels in round-robin order, in
                             random order and in runs of 1 to 8 beats, at 64,
                             65, 1,518 and 9,216 bytes and random mixes, with
                             channels of different sizes included.
Egress throughput            Output segment use of at least 98%, as defined in
                             `Performance`_, under the same loads.
Latency                      At most 96 cycles in each direction, counted as in
                             `Latency of the mode`_.
Key install                  ``INSTALL_DONE`` within 600 cycles of the ``CMD``
                             write, also when the four channels install one
                             after another and while another channel is stopped.
Isolation                    A channel stopped in the middle of a frame for 2,000
                             cycles, with an install and a receive SC commit of
                             its own pending, changes no frame and no latency of
                             another channel, whose installs and commits complete
                             meanwhile.
============================ =====================================================

Registers
---------

Access
~~~~~~

The slave is AXI4-Lite with 32-bit data. Registers are selected by address
bits 15:2, and bits 1:0 are ignored. ``awprot`` and ``arprot`` are ignored.

The slave accepts a write address and its data together, in a cycle in which
``awvalid`` and ``wvalid`` are both high, and raises ``awready`` and
``wready`` in that cycle only, so the two are always equal. It raises
``arready`` only in the cycle in which it accepts a read. It has one
outstanding transaction per channel. After a write is accepted the next write
is accepted no earlier than the cycle after the B handshake, and after a read
is accepted the next read is accepted no earlier than the cycle after the R
handshake. Outside reset and the sweep, and with no transaction of its
channel outstanding, the slave accepts a read in the first cycle in which
``arvalid`` is high, and a write in the first cycle in which both valids are
high. The one exception is a ``RXSC`` commit, which also waits for ingress to
take a token (see `Commits`_). The two channels are independent, so reads
continue while a write is held.

The response comes at these times, counted from the cycle in which the
transfer is accepted. ``bvalid`` and ``rvalid`` then stay high, with
``bresp``, ``rresp`` and ``rdata`` unchanged, until the handshake.

=============================================== ==========================================
Transfer                                        Response valid
=============================================== ==========================================
Write answered SLVERR, or a write other than    Next cycle
``COMMIT`` or an install ``CMD``
``COMMIT`` answered OKAY                        The cycle its token enters (see
                                                `Commits`_), the next cycle at the
                                                earliest
Install ``CMD`` answered OKAY                   The cycle the engine takes the command
                                                (see `Key install`_), two cycles later at
                                                the earliest
Read of ``SA_STATE``                            Two cycles later
Read of ``STAT_LO`` with a valid selection      When the counter has been read, within
                                                64 cycles
Any other read                                  Next cycle
=============================================== ==========================================

A write to an RW or WO register updates only the bytes whose ``wstrb`` bit is
set. A W1C register clears the bits written as 1 in the bytes whose ``wstrb``
bit is set. An RC register is read-only, and a read of it that is answered
OKAY also clears it (see `Ordering`_ for a read that meets an update). A
write to ``COMMIT`` or to an install ``CMD`` register must have all four
strobes set. Bits outside the fields listed are reserved. They read
as 0 and writes to them are ignored.

=============================================== ==================================
Case                                            Response
=============================================== ==================================
Write to an unmapped address                    SLVERR, no effect
Read of an unmapped address                     SLVERR, data 0
Write to an RO or RC register                   OKAY, no effect
Read of a WO register                           OKAY, data 0
``COMMIT`` or ``CMD`` without all strobes       SLVERR, no effect
``COMMIT`` with an op that `Commits`_ omits     SLVERR, no effect
``COMMIT`` or ``CMD`` index out of range        SLVERR, no effect
``STAT_LO`` read of an invalid selection        SLVERR, data 0
=============================================== ==================================

Ordering
~~~~~~~~

When two requests meet on one register or resource, the outcome is as
follows. Where a row says the order is free, a test must accept either order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A read and a write of one register accepted in one cycle
     - The read returns the value from before the write.
   * - A write of ``SA_SEL`` or ``STAT_SEL`` and a read of ``SA_STATE`` or
       ``STAT_LO``
     - The read uses the selection held in the cycle in which the read is
       accepted. A write accepted in that cycle, or while the read waits for
       its response, counts for later reads only.
   * - A write of 1 to a W1C bit and a hardware event that sets it, in one
       cycle
     - The bit ends up set.
   * - A ``STAT_LO`` read, which clears the counter, and events of the same
       counter in any cycle from its acceptance to its response
     - Each event is reported either by this read or by the next one, never
       by both and never by neither.
   * - Two events of one counter in one cycle (two frames of one beat)
     - Both are counted, and the counter moves by two, up to saturation.
   * - An ``ETX_CUT_FRAMES`` read and a cut frame, in one cycle
     - The read does not include the cut, and the next read reports it.
   * - Writes of staging registers followed by a ``COMMIT``
     - The commit carries the staged values as every write accepted before
       it left them. No write is accepted between a commit and its response,
       so no later write can change what it carries. Writes are accepted and
       take effect in the order of their address and data pairs.
   * - Two commits
     - They are never accepted in one cycle, because a write is accepted
       only when no other write is outstanding. They take effect in the order
       in which they are accepted, each in the cycle of its own response.
   * - Two frames of one transmit SA
     - They take consecutive PNs in the order in which they are accepted,
       also when both start in one beat. A dropped frame takes no PN.
   * - Two frames of one receive SA
     - Each is judged, and updates ``nextPN`` and ``lowestPN``, in the order
       in which they are accepted, against the state that the frames before
       it left (with the exception of ingress step 5).
   * - A ``RXSC`` commit and frames of its SC
     - Frames accepted in or before the cycle in which the commit is accepted
       use the old SC. Frames accepted after that cycle, up to and including
       the response cycle, find no SC (unknown SCI, ingress step 3). Later
       frames use the new SC.
   * - A ``LOWPN`` commit and frames of the same SA in flight
     - Frames accepted in or before the response cycle are checked against
       the old ``lowestPN`` and make their own updates first. The commit then
       sets ``lowestPN``, and later frames are checked against the new value.
   * - An ``INSTALL`` and frames of the same SA
     - Frames accepted in or before the response cycle keep the old key and
       PN state to their end. Frames accepted after it find the SA not in use
       (egress step 5, ingress step 4) until ``INSTALL_DONE`` is set. The
       install waits until the earlier frames have left, and frames accepted
       after the cycle in which ``INSTALL_DONE`` is set use the new key and
       PN.
   * - A ``DISABLE`` and frames of the same SA
     - Frames accepted in or before the response cycle finish with the old
       key, and later frames find the SA not in use. ``INSTALL_DONE`` is set
       at the end of the cycle after the response, without waiting for the
       earlier frames.
   * - A ``LOWPN`` commit and an install of the same slot
     - The install wins if the commit's response comes before
       ``INSTALL_DONE`` is set, and the commit wins otherwise.
   * - A commit and an install step of one direction ready in the same cycle
     - The order is free. Each takes effect in the cycle it enters.
   * - A write of ``TX_PN_THR32`` or ``TX_PN_THR64_*`` and frames in flight
     - Frames accepted after the write is accepted are compared with the new
       threshold. Earlier frames still in flight can be compared with either
       value.
   * - A write of ``IRQ_ENABLE``
     - ``irq`` follows the new enables from the cycle after the write is
       accepted.
   * - A write while an earlier write is held
     - It waits, and writes complete in order. A commit or a command that is
       held (a ``RXSC`` commit draining, an output held low, a busy engine)
       therefore holds every later write, of both directions.
   * - A read while a write is held
     - It proceeds independently.
   * - A command while the engine of its direction is busy
     - It is held until the engine takes it. The engines of the two
       directions are independent.
   * - A read of an install ``STATUS`` and a ``CMD`` write of the same block
       accepted in one cycle
     - The read returns ``BUSY`` from before the command. Reads accepted
       later return 1 until the command's ``INSTALL_DONE`` bit is set.

Map
~~~

All offsets are bytes. A value field that holds a 48-bit MAC address or a
64-bit SCI is a number with the first byte on the wire most significant. The
``_LO`` register holds bits 31:0 and the ``_HI`` register the rest, starting
at its bit 0. For example, SCI 00:11:22:33:44:55 with port 0x0001 is written
as ``_HI`` 0x00112233 and ``_LO`` 0x44550001, and DA 01:80:C2:00:00:03 as
``_HI`` 0x00000180 and ``_LO`` 0xC2000003. PN values are 64 bits, ``_LO``
holding bits 31:0.

The Bits column gives the bits that a register of one field uses. "Fields"
marks a register of several fields, which the section named in its row lists
in a table.

======================== ================ ====== ========== ====== =============================================================
Name                     Offset           Access Reset      Bits   Meaning
======================== ================ ====== ========== ====== =============================================================
``ID``                   0x0000           RO     0x4F524231 31:0   Block identifier.
``BUILD``                0x0004           RO     See below  Fields Build parameters (see `Identification`_).
``STATUS``               0x0008           RO     0x00000001 0      ``INIT_DONE`` (see `Reset`_).
``CHAN``                 0x000C           RO     See below  Fields Channels and mode in effect (see `Identification`_).
``IRQ_STATUS``           0x0010           W1C/RO 0          3:0    Interrupt status (see `Interrupts`_).
``IRQ_ENABLE``           0x0014           RW     0          3:0    One enable per bit of ``IRQ_STATUS``.
``IRQ_CAUSE``            0x0018           RO     0          3:0    ``IRQ_STATUS`` AND ``IRQ_ENABLE``.
``TX_PN_THR32``          0x0020           RW     0          31:0   PN threshold for the 32-bit suites.
``TX_PN_THR64_LO``       0x0024           RW     0          31:0   PN threshold for XPN, bits 31:0.
``TX_PN_THR64_HI``       0x0028           RW     0          31:0   PN threshold for XPN, bits 63:32.
``ETX_CUT_FRAMES``       0x0030           RC     0          31:0   Egress frames cut by a ``sop``, saturating at 2^32-1.
``TX_PN_THR_MAP``        0x0100 to 0x011C W1C    0          31:0   Threshold bit per transmit SA, 8 words.
``TX_PN_EXH_MAP``        0x0120 to 0x013C W1C    0          31:0   Exhaustion bit per transmit SA, 8 words.
``COMMIT``               0x0200           WO     0          Fields Sends staged values (see `Commits`_).
``PORT_ETX_DEFAULT``     0x0210           RW     0          Fields Egress action without a rule (see `Rules and port`_).
``PORT_IRX_SECY``        0x0214           RW     0          5:0    Default ingress SecY.
``PORT_IMPLICIT_SCI_LO`` 0x0218           RW     0          31:0   Implicit SCI bits 31:0.
``PORT_IMPLICIT_SCI_HI`` 0x021C           RW     0          31:0   Implicit SCI bits 63:32.
``SECY_CTRL``            0x0220           RW     0          Fields SecY policy (see `SecY policy`_).
``SECY_WINDOW``          0x0224           RW     0          31:0   ``replayWindow``.
``SECY_SCI_LO``          0x0228           RW     0          31:0   Transmit SCI of the SecY, bits 31:0.
``SECY_SCI_HI``          0x022C           RW     0          31:0   Transmit SCI of the SecY, bits 63:32.
``TXSC_AN``              0x0230           RW     0          1:0    Encoding AN (field ``VALUE``).
``RXSA_LOWPN_LO``        0x0234           RW     0          31:0   ``lowestPN`` bits 31:0.
``RXSA_LOWPN_HI``        0x0238           RW     0          31:0   ``lowestPN`` bits 63:32.
``RXSC_CTRL``            0x0240           RW     0          Fields Receive SC valid bit and SecY (see `Commits`_).
``RXSC_SCI_LO``          0x0244           RW     0          31:0   Receive SCI bits 31:0.
``RXSC_SCI_HI``          0x0248           RW     0          31:0   Receive SCI bits 63:32.
``RULE_CTRL``            0x0260           RW     0          Fields Rule control (see `Rules and port`_).
``RULE_DA_LO``           0x0264           RW     0          31:0   DA bits 31:0.
``RULE_DA_HI``           0x0268           RW     0          15:0   DA bits 47:32.
``RULE_DA_MASK_LO``      0x026C           RW     0          31:0   DA mask bits 31:0.
``RULE_DA_MASK_HI``      0x0270           RW     0          15:0   DA mask bits 47:32.
``RULE_SA_LO``           0x0274           RW     0          31:0   SA bits 31:0.
``RULE_SA_HI``           0x0278           RW     0          15:0   SA bits 47:32.
``RULE_SA_MASK_LO``      0x027C           RW     0          31:0   SA mask bits 31:0.
``RULE_SA_MASK_HI``      0x0280           RW     0          15:0   SA mask bits 47:32.
``RULE_ETYPE``           0x0284           RW     0          Fields EtherType and its mask (see `Rules and port`_).
``RULE_VLAN``            0x0288           RW     0          Fields VLAN ID and PCP with masks (see `Rules and port`_).
Egress install           0x0300 to 0x033C Block  See below  Block  Install block for transmit SAs (see `Key install`_).
Ingress install          0x0340 to 0x037C Block  See below  Block  Install block for receive SAs (see `Key install`_).
``SA_SEL``               0x0400           RW     0          Fields SA selection (see `SA state`_).
``SA_STATE``             0x0404           RO     0          Fields State of the selected SA, takes a snapshot (see `SA state`_).
``SA_NEXTPN_LO``         0x0408           RO     0          31:0   Snapshot ``nextPN`` bits 31:0.
``SA_NEXTPN_HI``         0x040C           RO     0          31:0   Snapshot ``nextPN`` bits 63:32.
``SA_LOWPN_LO``          0x0410           RO     0          31:0   Snapshot ``lowestPN`` bits 31:0.
``SA_LOWPN_HI``          0x0414           RO     0          31:0   Snapshot ``lowestPN`` bits 63:32.
``STAT_SEL``             0x0500           RW     0          Fields Counter selection (see `Counters`_).
``STAT_LO``              0x0504           RC     0          31:0   Bits 31:0 of the selected counter (see `Counters`_).
``STAT_HI``              0x0508           RO     0          31:0   Bits 63:32 latched by the last ``STAT_LO`` read.
======================== ================ ====== ========== ====== =============================================================

Every offset not listed is unmapped. The two PN maps are mapped in full
(words 0 to 7) in both builds, and the bits of SAs that the build does not
have read as 0.

The C header ``sw/orb_macsec_regs.h`` gives the offset of every register of
this page as ``ORB_REG_<name>``. For a group of words it gives the first
(``ORB_REG_TX_PN_THR_MAP``, ``ORB_REG_TX_PN_EXH_MAP``, and the install bases
``ORB_REG_ETX_INSTALL_BASE`` and ``ORB_REG_IRX_INSTALL_BASE``). The install
registers are ``ORB_INST_<name>`` from the base of the block, with
``ORB_INST_KEY0`` and ``ORB_INST_SALT0`` for the first key and salt words.
The commit operations are ``ORB_TOK_<name>``, the counter kinds
``ORB_KIND_<name>``, the counter numbers ``ORB_CNT_<name>`` (``ORB_CNT_SA_``
for the ingress SA counters), the number of counters of each kind
``ORB_ETX_SECY_CNT``, ``ORB_ETX_SC_CNT``, ``ORB_ETX_SA_CNT``,
``ORB_IRX_SECY_CNT``, ``ORB_IRX_SC_CNT`` and ``ORB_IRX_SA_CNT``, the install
operations ``ORB_INST_INSTALL``
and ``ORB_INST_DISABLE``, the other codes ``ORB_SUITE_<name>``,
``ORB_OFS_<name>``, ``ORB_VAL_<name>`` and ``ORB_ACT_<name>``, and the table
sizes of the two builds ``ORB_L_<parameter>`` and ``ORB_S_<parameter>``.

A field is ``ORB_<register>_<field>_Pos`` (the position of its lowest bit) and
``ORB_<register>_<field>_Msk`` (its mask in place). Some registers take a
shorter prefix. The fields of ``SECY_CTRL`` are ``ORB_P_<field>``, the bits of
``IRQ_STATUS``, ``IRQ_ENABLE`` and ``IRQ_CAUSE`` are ``ORB_IRQ_<name>``, the
fields of ``PORT_ETX_DEFAULT`` are ``ORB_PORT_ETX_ACTION`` and
``ORB_PORT_ETX_SECY``, the field of ``PORT_IRX_SECY`` is
``ORB_PORT_IRX_SECY``, and the fields of an install ``CMD`` and ``STATUS`` are
``ORB_INST_CMD_<field>`` and ``ORB_INST_STATUS_BUSY``. A register of one
unnamed field, such as a threshold, an SCI or PN word or a rule address word,
has no field macros. The header is generated from ``rtl/orb_macsec_defs.vh``
by ``make regs-header``, and CI fails when the two differ. The suffixes
contain lower-case letters, which no Verilog define uses, so a name of the
header never means something else in ``rtl/orb_macsec_defs.vh``. For example,
``ORB_RULE_CTRL_TAGGED_MASK`` is the bit of the ``TAGGED_MASK`` field in the
Verilog defines and is not defined in the header, which gives the mask of that
field as ``ORB_RULE_CTRL_TAGGED_MASK_Msk`` and the mask of ``TAGGED`` as
``ORB_RULE_CTRL_TAGGED_Msk``.

The staging registers from ``PORT_ETX_DEFAULT`` to ``RULE_VLAN`` only hold
values until a commit copies them. They keep their values after a commit, so
you need to write only the fields that change before the next one. An index
or code field must hold a value that the build supports (below ``NUM_SECY``
for a SecY, and not a reserved code), and the result of committing any other
value is undefined.

Identification
~~~~~~~~~~~~~~

``ID`` reads 0x4F524231. ``BUILD`` describes the build.

======== ============ ======== ========
Bits     Field        400g     100g
======== ============ ======== ========
3:0      ``NUM_SEG``  8        2
7:4      ``MAX_SOF``  2        1
15:8     ``NUM_SECY`` 64       16
23:16    ``NUM_RXSC`` 128      32
31:24    ``NUM_RULE`` 64       16
======== ============ ======== ========

``BUILD`` therefore reads 0x40804028 in the large build and 0x10201012 in
the small one.

``CHAN`` gives the channels of the build and the mode in effect.

======== ============ ======== ========
Bits     Field        400g     100g
======== ============ ======== ========
3:0      ``NUM``      4        1
8        ``MODE``     Mode     0
======== ============ ======== ========

``MODE`` reads 1 while the channelized mode is in effect, which is the value
``chan_mode`` had in the last cycle of the last reset. ``CHAN`` therefore
reads 0x00000104 or 0x00000004 in the large build and 0x00000001 in the
small one.

Interrupts
~~~~~~~~~~

==== ======================== ======== =========================================
Bit  Name                     Access   Set when
==== ======================== ======== =========================================
0    ``ETX_INSTALL_DONE``     W1C      An egress install or disable completes.
1    ``IRX_INSTALL_DONE``     W1C      An ingress install or disable completes.
2    ``TX_PN_THRESHOLD``      RO       Any bit of ``TX_PN_THR_MAP`` is set.
3    ``TX_PN_EXHAUSTED``      RO       Any bit of ``TX_PN_EXH_MAP`` is set.
==== ======================== ======== =========================================

Bits 2 and 3 of ``IRQ_STATUS`` are the OR of their maps, and you clear them
by clearing the map bits. ``irq`` is high exactly while ``IRQ_CAUSE`` is
nonzero. ``IRQ_ENABLE`` and ``IRQ_CAUSE`` use the bit numbers of this table.

Bit ``b`` of map word ``w`` (offset ``0x0100 + 4*w`` or ``0x0120 + 4*w``)
belongs to transmit SA ``32*w + b``. A bit is set by the event described in
`Egress`_ and cleared only by a write of 1. An install does not clear it, so
you should clear the bits of a slot when you install it. Both thresholds reset
to 0, so every transmitted frame sets its SA's threshold bit until you program
them.

SecY policy
~~~~~~~~~~~

``SECY_CTRL`` holds the policy fields committed by a ``SECY`` commit,
together with ``SECY_WINDOW`` and ``SECY_SCI``.

======= ===================== ==================================================
Bits    Field                 Meaning
======= ===================== ==================================================
1:0     ``VALIDATE``          validateFrames: 0 Disabled, 1 Check, 2 Strict.
2       ``REPLAY``            replayProtect.
3       ``PROTECT``           protectFrames.
4       ``INCLUDE_SCI``       includeSCI.
5       ``USE_ES``            useES.
6       ``USE_SCB``           useSCB.
7       ``CONF``              Confidentiality.
9:8     ``OFFSET``            confidentialityOffset: 0 for 0, 1 for 30,
                              2 for 50.
11:10   ``SUITE``             Bit 10 a 256-bit key, bit 11 XPN.
======= ===================== ==================================================

Code 3 of ``VALIDATE`` and ``OFFSET`` is reserved, and so is code 3 of the
egress action in ``RULE_CTRL`` and ``PORT_ETX_DEFAULT``.

Rules and port
~~~~~~~~~~~~~~

======= ===================== ==================================================
Bits    Field of RULE_CTRL    Meaning
======= ===================== ==================================================
0       ``VALID``             Rule takes part in the search.
2:1     ``ACTION``            0 ``PROTECT``, 1 ``BYPASS``, 2 ``DROP``.
13:8    ``SECY``              SecY for the action.
16      ``TAGGED``            Frame has an outer tag (0x8100 or 0x88A8).
17      ``TAGGED_MASK``       Compare ``TAGGED``.
======= ===================== ==================================================

======= ===================== ==================================================
Bits    Field of RULE_VLAN    Meaning
======= ===================== ==================================================
11:0    ``VID``               Outer VLAN ID.
14:12   ``PCP``               Outer PCP.
27:16   ``VID_MASK``          Mask of ``VID``.
30:28   ``PCP_MASK``          Mask of ``PCP``.
======= ===================== ==================================================

======= ========================= ==============================================
Bits    Field of RULE_ETYPE       Meaning
======= ========================= ==============================================
15:0    ``VALUE``                 EtherType, bytes 12 to 13 of the frame.
31:16   ``MASK``                  Mask of ``VALUE``.
======= ========================= ==============================================

``PORT_ETX_DEFAULT`` gives the action for a frame that matches no rule.

======= ========================= ==============================================
Bits    Field of PORT_ETX_DEFAULT Meaning
======= ========================= ==============================================
1:0     ``ACTION``                Coded as in ``RULE_CTRL``.
13:8    ``SECY``                  SecY for the action.
======= ========================= ==============================================

Commits
~~~~~~~

A write to ``COMMIT`` sends the staged values of one kind to the pipelines.

======= ===================== ==================================================
Bits    Field of COMMIT       Meaning
======= ===================== ==================================================
3:0     ``OP``                Operation, from the table below.
24:16   ``INDEX``             Entry that the operation writes.
======= ===================== ==================================================

==== ============= ============================= ================================
Op   Name          Index                         Staged values committed
==== ============= ============================= ================================
1    ``RULE``      Rule, below ``NUM_RULE``      ``RULE_*``
2    ``SECY``      SecY, below ``NUM_SECY``      ``SECY_CTRL``, ``SECY_WINDOW``,
                                                 ``SECY_SCI_*``
3    ``TXSC_AN``   SecY, below ``NUM_SECY``      ``TXSC_AN``
6    ``LOWPN``     Receive SA, below             ``RXSA_LOWPN_*``
                   ``4*NUM_RXSC``
7    ``RXSC``      Receive SC, below             ``RXSC_CTRL``, ``RXSC_SCI_*``
                   ``NUM_RXSC``
9    ``PORT``      Ignored; the channel, below   ``PORT_*``
                   4, in the channelized mode
==== ============= ============================= ================================

Every other op answers SLVERR. A ``LOWPN`` commit sets the SA's
``lowestPN`` to the staged value and leaves ``nextPN`` unchanged. A ``RXSC``
commit writes the receive SC from these fields and ``RXSC_SCI_*``.

======= ===================== ==================================================
Bits    Field of RXSC_CTRL    Meaning
======= ===================== ==================================================
0       ``VALID``             The SC takes part in the SCI lookup.
13:8    ``SECY``              SecY whose policy the SC's frames use.
======= ===================== ==================================================

A commit is accepted as soon as no other write is outstanding, and its write
response is held until its token enters the pipelines. The write response is
given in the cycle the token enters, which fixes the frames that see it by
the commit rule. ``SECY`` and ``PORT`` commits enter both directions in the
same cycle. ``RULE`` and ``TXSC_AN`` enter egress, and ``LOWPN`` and
``RXSC`` enter ingress. A direction takes one token per cycle and can be
briefly busy with tokens of its install engine, and a commit waits for it
and is never dropped.

A ``RXSC`` commit runs in three steps. The write is accepted only in a cycle
where ingress can take a token, and in that cycle the SC stops matching. The
commit then waits until no frame of the SC's four SAs is in flight, which
takes as long as ``m_irx`` needs to deliver them. The new SCI, SecY and valid
bit then enter with the write response, which comes at most 100 cycles after
the last frame of the SC accepted before the commit has left ``m_irx``,
while ``m_irx_ready`` stays high. While it is held low, the response waits as
the other tokens of `SA state`_ do. A ``RXSC`` commit with valid clear leaves
the SC not matching.

You can write the staging registers again as soon as a commit has its
response.

Key install
~~~~~~~~~~~

Each direction has an install block, at 0x0300 for transmit SAs and 0x0340
for receive SAs. Offsets are from the base of the block.

=============== ====================== ====== ====== ====== ==============================
Offset          Name                   Access Reset  Bits   Meaning
=============== ====================== ====== ====== ====== ==============================
0x00 to 0x1C    ``KEY0`` to ``KEY7``   WO     0      31:0   Key words 0 to 7.
0x20 to 0x28    ``SALT0`` to ``SALT2`` RW     0      31:0   Salt words 0 to 2.
0x2C            ``SSCI``               RW     0      31:0   SSCI.
0x30            ``PN_LO``              RW     0      31:0   Initial PN bits 31:0.
0x34            ``PN_HI``              RW     0      31:0   Initial PN bits 63:32.
0x38            ``CMD``                WO     0      Fields Install command.
0x3C            ``STATUS``             RO     0      Fields ``BUSY`` and ``PENDING``.
=============== ====================== ====== ====== ====== ==============================

Key word ``n`` (offset ``4*n``) holds key bytes ``4n`` to ``4n+3``, with byte
``4n`` in bits 31:24. A 128-bit key uses words 0 to 3 and words 4 to 7 are
ignored. Salt word ``n`` holds salt bytes ``4n`` to ``4n+3`` in the same way.
For example, key bytes 00 01 02 03 are written as ``KEY0`` 0x00010203. The
SSCI is a number with its first byte on the wire most significant. The key
words read as 0.

======= =============== ==========================================================
Bits    Field of CMD    Meaning
======= =============== ==========================================================
8:0     ``SLOT``        SA, below ``4*NUM_SECY`` (egress) or ``4*NUM_RXSC``
                        (ingress).
16      ``K256``        256-bit key. Must agree with the suite of the SecY
                        that uses the slot, or the frames of the slot are
                        processed with an undefined result.
24      ``OP``          0 ``INSTALL``, 1 ``DISABLE``.
======= =============== ==========================================================

``INSTALL`` copies the staged key, salt, SSCI and PN and takes the slot out of
use. The engine then expands the key, computes the hash key powers, puts the
slot in use with ``nextPN`` (and on ingress ``lowestPN``) equal to the staged
PN, and sets its ``INSTALL_DONE`` bit in ``IRQ_STATUS``. ``DISABLE`` takes the
slot out of use and sets ``INSTALL_DONE`` without a key. `Ordering`_ gives
when each step happens relative to the frames of the slot. A transmit SA must
be installed with PN 1 or more, and with ``PN_HI`` zero for a 32-bit suite,
and the result of any other initial PN is undefined.

A command is accepted as soon as no other write is outstanding. Its write
response is held while the engine of its direction is still busy with an
earlier command and is given when the engine takes the command. ``BUSY``
reads 1 while a command waits for the engine or the engine works on one, and
``BUSY`` of the other direction is independent. In the channelized mode
``PENDING`` (bits 7:4) shows which channels have a command waiting or in
work (`Installs and receive SC commits per channel`_), and with the mode off
it reads 0. ``BUSY`` reads 0 again from
the first cycle in which the command's ``INSTALL_DONE`` bit reads 1, unless a
later command of the same direction waits. You can write the staging
registers of the block again as soon as the command has its response.

SA state
~~~~~~~~

``SA_SEL`` selects an SA, and a read of ``SA_STATE`` takes a snapshot of it.

======= ========================= ==============================================
Bits    Field of SA_SEL           Meaning
======= ========================= ==============================================
8:0     ``INDEX``                 SA number.
31      ``DIR``                   0 transmit SA, 1 receive SA.
======= ========================= ==============================================

======= ========================= ==============================================
Bits    Field of SA_STATE         Meaning
======= ========================= ==============================================
0       ``IN_USE``                The SA is in use.
1       ``EXHAUSTED``             The transmit SA has used its last PN.
======= ========================= ==============================================

``SA_NEXTPN_*`` and ``SA_LOWPN_*`` return the last snapshot. The transmit
snapshot has ``nextPN`` and a ``lowestPN`` of 0. Until a transmit SA has used
its last PN (2^32-1, or 2^64-1 with XPN), the exhausted bit is 0 and
``nextPN`` is the PN its next frame will take. From then on until the next
install of the slot, the exhausted bit is 1 and ``nextPN`` reads that last PN,
so it never wraps. The exhausted bit of a receive SA reads 0. A selection
outside the build gives a snapshot of zeros. Every field of a snapshot is
taken in one cycle between the acceptance of the read and its response, so
under traffic the snapshot is consistent but the frames it includes are not
defined. A commit or install shows in the snapshot at most 100 cycles after
its write response or its ``INSTALL_DONE``, also when no traffic flows. A
frame's update of ``nextPN`` or ``lowestPN`` shows in every snapshot taken 100
cycles or more after the frame has left the output. The ``nextPN`` and
``lowestPN`` of an SA that is not in use are undefined.

Commit and install tokens travel with the frames of their direction and need
no traffic to move. On an idle link a commit takes effect, and an install
completes within the install target, with no frame sent. While ``m_etx_ready``
or ``m_irx_ready`` is held low, the tokens of that direction wait behind the
frames ahead of them, so a commit response or an ``INSTALL_DONE`` of that
direction can be delayed for as long as the output is held. Neither is lost,
and both complete once the output moves again.

Counters
~~~~~~~~

``STAT_SEL`` selects a counter.

======= ============= ============================================================
Bits    Field         Meaning
======= ============= ============================================================
3:0     ``COUNTER``   Counter number within the kind, from the tables below.
24:16   ``INDEX``     SecY, SC or SA number. An egress SC is numbered as its
                      SecY.
29:28   ``KIND``      0 SecY, 1 SC, 2 SA.
31      ``DIR``       0 egress, 1 ingress.
======= ============= ============================================================

A read of ``STAT_LO`` returns bits 31:0 of the selected 64-bit counter, clears
the counter and latches bits 63:32 for ``STAT_HI``. Every event is reported by
exactly one ``STAT_LO`` read, and a read never holds up traffic. Counters
saturate at 2^64-1. A selection with kind 3, an index outside the build or a
counter number at or above the count of its kind is invalid. Its read is
answered as `Access`_ gives, clears no counter and leaves ``STAT_HI`` reading
0.

====== ========================== ========================== ==========================
Number Egress SecY                Egress SC                  Egress SA
====== ========================== ========================== ==========================
0      ``OutPktsUntagged``        ``OutPktsProtected``       ``OutPktsProtected``
1      ``OutPktsTooLong``         ``OutPktsEncrypted``       ``OutPktsEncrypted``
2      ``OutPktsDropRule``        ``OutOctetsProtected``
3      ``OutPktsSANotInUse``      ``OutOctetsEncrypted``
4      ``OutPktsPNExhausted``
====== ========================== ========================== ==========================

====== ========================== ========================== ==========================
Number Ingress SecY               Ingress SC                 Ingress SA
====== ========================== ========================== ==========================
0      ``InPktsUntagged``         ``InPktsOK``               ``InPktsOK``
1      ``InPktsNoTag``            ``InPktsUnchecked``        ``InPktsInvalid``
2      ``InPktsBadTag``           ``InPktsDelayed``          ``InPktsNotValid``
3      ``InPktsUnknownSCI``       ``InPktsLate``             ``InPktsNotUsingSA``
4      ``InPktsNoSCI``            ``InPktsInvalid``          ``InPktsUnusedSA``
5      ``InPktsOverrun``          ``InPktsNotValid``
6      ``InOctetsValidated``      ``InPktsNotUsingSA``
7      ``InOctetsDecrypted``      ``InPktsUnusedSA``
8      ``InPktsInErr``
====== ========================== ========================== ==========================

The names are the management objects of IEEE 802.1AE-2018, clause 10.7,
except ``OutPktsDropRule``, ``OutPktsSANotInUse``, ``OutPktsPNExhausted`` and
``InPktsInErr``, which the engine adds. ``OutPktsTooLong`` and
``InPktsOverrun`` are never counted, because every plain frame fits secured
and ingress never overruns.

Outcomes and counters
~~~~~~~~~~~~~~~~~~~~~

Each frame gives exactly one outcome. The tables show which counters it
increments by one and what leaves the engine. The octet counters add the
frame's secure-data length, and "Octets" in the ingress table is the octet
counter that step 9 of `Ingress`_ picks. "Unchanged" is the input frame as it
arrived, "Secured" is the frame built as `Egress`_ gives, and "Stripped" and
"Discarded" are the ingress outputs that `Ingress`_ defines.

======================= ======================= ========================== ==================== ======================
Egress outcome          SecY                    SC                         SA                   Output
======================= ======================= ========================== ==================== ======================
EAPOL                   none                    none                       none                 Unchanged
Bypass or not protected ``OutPktsUntagged``     none                       none                 Unchanged
Drop rule               ``OutPktsDropRule``     none                       none                 Nothing
SA not in use           ``OutPktsSANotInUse``   none                       none                 Nothing
PN exhausted            ``OutPktsPNExhausted``  none                       none                 Nothing
Integrity only          none                    ``OutPktsProtected``,      ``OutPktsProtected`` Secured
                                                ``OutOctetsProtected``
Confidentiality         none                    ``OutPktsEncrypted``,      ``OutPktsEncrypted`` Secured, encrypted
                                                ``OutOctetsEncrypted``
Input ``err``           As its outcome          As its outcome             As its outcome       As its outcome, with
                                                                                                ``err``
Cut by a ``sop``        As its outcome          As its outcome             As its outcome       As its outcome, with
                                                                                                ``err``
======================= ======================= ========================== ==================== ======================

========================= ============================== ======================== ======================== ======================
Ingress outcome           SecY                           SC                       SA                       Output
========================= ============================== ======================== ======================== ======================
EAPOL                     none                           none                     none                     Unchanged
Untagged, not Strict      ``InPktsUntagged`` (default)   none                     none                     Unchanged
Untagged, Strict          ``InPktsNoTag`` (default)      none                     none                     Discarded
Invalid SecTAG            ``InPktsBadTag`` (default)     none                     none                     Discarded
Unknown SCI, passed       ``InPktsUnknownSCI`` (default) none                     none                     Unchanged
Unknown SCI, discarded    ``InPktsNoSCI`` (default)      none                     none                     Discarded
SA not in use, discarded  none                           ``InPktsNotUsingSA``     ``InPktsNotUsingSA``     Discarded
SA not in use, passed     none                           ``InPktsUnusedSA``       ``InPktsUnusedSA``       Stripped
Late                      none                           ``InPktsLate``           none                     Discarded
Unchecked                 none                           ``InPktsUnchecked``      none                     Stripped
ICV failed, discarded     none                           ``InPktsNotValid``       ``InPktsNotValid``       Discarded
ICV failed, passed        none                           ``InPktsInvalid``        ``InPktsInvalid``        Stripped
Valid, PN below lowestPN  Octets                         ``InPktsDelayed``        none                     Stripped
Valid                     Octets                         ``InPktsOK``             ``InPktsOK``             Stripped
Input ``err``             ``InPktsInErr``                none                     none                     As its outcome, with
                                                                                                           ``err``
========================= ============================== ======================== ======================== ======================

"(default)" marks a counter of the default SecY. The other SecY counters are
those of the SC's SecY.

A frame's counters are updated a few cycles after its outcome is final, so a
read under traffic can come before the update of a frame that has already
left. Once no frame has been in flight in either direction for 20 cycles,
the counters include every frame accepted so far. A dropped egress frame
counts as in flight until a later egress frame leaves ``m_etx``, or for 200
cycles after its last segment is accepted.

Performance
-----------

These figures are targets for both builds, and the tests measure them.

============================ =====================================================
Figure                       Target
============================ =====================================================
Latency                      At most 96 cycles from the cycle a frame's first
                             segment is accepted to the first cycle that segment
                             is valid at the output, in each direction, for any
                             length and suite, with the output ``ready`` high
                             and the input's beats back to back. See below for
                             an input idle inside a frame.
Ingress throughput           ``s_irx_ready`` stays high while ``m_irx_ready`` is
                             high, after initialisation, for beats with at most
                             ``MAX_SOF`` starts and ends, with the SA changing
                             every frame.
Egress throughput            With ``s_etx`` always valid and ``m_etx_ready``
                             high, the segments occupied by output frames are at
                             least 98% of ``NUM_SEG`` times the cycles from the
                             first output beat to the cycle in which ``s_etx``
                             takes its last beat, at fixed sizes of 64,
                             65, 1,518 and 9,216 bytes and for random mixes.
Key install                  ``INSTALL_DONE`` is set within 600 cycles of the
                             key's last word, also while the engine works on an
                             earlier command. The last word is the ``CMD``
                             write, which follows the staging writes, and the
                             time counts from the cycle it is accepted. While
                             the output of its direction is held, the bound
                             grows by the held cycles (`SA state`_).
============================ =====================================================

A frame occupies every segment from its ``sop`` segment to its ``eop``
segment, including a partly used last segment.

An ingress beat that ends inside a frame waits for the next beat of its
stream (of its channel in the channelized mode), because that beat completes
its last segment. When the MAC leaves ``s_irx`` idle before that next beat,
the latency of every frame whose first segment is in the waiting beat is
counted from the cycle the next beat is accepted, and it is at most 96 cycles
from there. The one further wait is in the small build: a frame with a
nonzero SL, open at the end of its first beat, whose output ends in that beat
and whose end, padded by the MAC to 60 bytes, lies beyond the next beat. Its
first beat waits for the beat after the next one, and its latency is counted
from that beat. Such a frame is shorter than 64 bytes on ``m_irx``.
