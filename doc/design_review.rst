Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and reviewed a second time later from the
same documents. Each finding below was shown with a failing case, and the
design carries its fix. The last column names the test or run that covers
it. Where that column says a test or run is open, none exists yet, and the
gap is also in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Large build, saturated 64-byte egress frames: each input beat becomes
       12 output segments, a two-beat expander buffer fills while the
       stages before it, held only by the output skid, keep delivering, and
       frames are lost after their PNs are spent.
     - Serious
     - A front hold domain (input stage to expander buffer) driven by the
       buffer's registered room, with four beats (large) or five (small).
     - ``tb_perf_*`` (segment use at 64, 65, 1,518, 9,216 and a mix, both
       builds, with ``tb_perf_1518_100g`` and ``tb_perf_64_400g`` in
       ``make test`` and the others in ``long.list``),
       ``etx_framer_*_sat*``, and the framer checker that the buffer never
       overflows
   * - R2
     - Small build, back-to-back 65-byte frames: the fourth segment of a
       frame that starts at segment 1 lies two beats later, SL is never
       decided and egress hangs.
     - Serious
     - The expander owns SL and its buffer covers the four-segment lookahead.
     - ``etx_framer_s_fixed65``, ``etx_framer_s_fixed1518``,
       ``etx_framer_*_sl``
   * - R3
     - A 1,518-byte frame whose last C block lies in the segment where the
       ICV starts has its tag computed a cycle after the ICV stage needs it.
     - Serious
     - A frame's last data block never uses a lane. A final unit computes
       ``((Y XOR X_last)*H XOR L)*H``.
     - ``gcm_core_*_enc`` and ``gcm_core_*_dec`` (360 directed frames per
       run, every suite, offset, SecTAG size and last-byte position),
       ``tb_suites_*``
   * - R4
     - GCM-AES-128 with includeSCI off: the SCI for J0 is neither in the
       descriptor nor in the key memory.
     - Serious
     - The descriptor carries the 64-bit SCI.
     - ``gcm_core_*``, ``etx_top_*_smoke`` and ``tb_suites_*`` (32-bit
       suites with and without an SCI in both directions)
   * - R5
     - Ingress with two starts per beat during a key install: both key-store
       copies are read every cycle and the install forces a bubble.
     - Serious
     - ``MAX_SOF``\ +1 single-port copies with reads steered away from the copy
       being written.
     - ``install_*`` (reads in the cycles of install writes),
       ``tb_rollover_*`` (``s_irx_ready`` high while rollovers repeat
       under saturated ingress)
   * - R6
     - Egress runts of 20 and 24 bytes pack three frame ends into one beat
       against two final units.
     - Serious
     - The packer and both input splitters cap ends per beat at ``MAX_SOF``.
     - ``etx_framer_*_runt``, ``etx_top_*_runts``, ``irx_input_*_runts``,
       ``irx_parser_*_runts``, and the per-beat checkers
   * - R7
     - A key copy is read, advance falls, and an install writes that copy
       during the stall, so the held read data changes.
     - Minor
     - Read data is captured in a register that ignores advance. The
       single-port memory model corrupts its output in a write cycle.
     - ``orb_ram_sp`` model corrupting its output in a write cycle,
       ``install_*`` and ``tb_rollover_*``
   * - R8
     - A ``lowestPN`` commit reaches the final stage inside a long frame of
       the same SA and marks that good frame late.
     - Serious
     - The token is parked in ``orb_irx_replay`` until the frame's update,
       and the pre-check (``orb_irx_precheck``) sees parked tokens.
     - ``make model`` (``orb_replay``), ``irx_validator_lowpn_long_*``
       (fails unless a token was parked and applied), ``tb_lowpn_*``
   * - R9
     - A frame accepted in the cycle of an AN switch waits in the classifier
       under backpressure while an install reads an in-flight count of zero
       and rewrites its key.
     - Serious
     - The engine samples the count only after the selection stage
       acknowledges the not-valid token.
     - ``make model`` (``orb_interlock``), ``key_store_write``
       (``make formal``), ``install_*`` (acknowledgement delayed with frames
       in flight), ``tb_corners_*`` (install into an AN whose frames are
       held)
   * - R10
     - A transmit SA exhausts with two starts in one beat. Frames dropped
       after selection never decrement the in-flight count, and a later
       install waits forever.
     - Serious
     - One retirement point per direction that every counted frame passes
       (``orb_etx_tail`` and ``orb_irx_verdict``). Frames dropped at
       selection are never counted.
     - ``make model`` (``orb_interlock``), ``key_store_response``
       (``make formal``), ``tb_corners_*`` (exhaustion with frames in
       flight, then an install into the same AN), key-store checker on the
       counts
   * - R11
     - An ICV that starts in segment 7 of beat N, with ``s_irx`` paused after
       N+1, reaches the compare after its frame was marked. SL 47 on a
       60-byte frame maps the last C block onto the next frame's lane.
     - Serious
     - The input stage settles each frame's tail with one beat of lookahead.
     - ``irx_input_*_icv_gaps``, ``irx_input_*_sl_pairs`` and the same
       parser runs
   * - R12
     - 64-byte ingress frames end two per beat and each must update three
       counter memories, which two banks cannot serve.
     - Serious
     - Three memories with three banks each, two update lanes and a FIFO
       for egress drop records.
     - ``stats_*`` (hot words from both lanes with concurrent
       read-and-clear, drop bursts), ``tb_perf_*`` (counters read under
       traffic)
   * - R13
     - A shared install engine with 1-bit digits needs over 900 cycles for
       H^2 to H^8.
     - Minor
     - One engine per direction and 8-bit digits.
     - ``install_*`` (151 to 162 cycles back to back), ``tb_rollover_*``
       (161 cycles)
   * - R14
     - XPN at 64-byte frames of one SA chains two frames' recovery and check
       in one cycle.
     - Minor
     - Replay state in flops (two ``orb_regfile`` tables in
       ``orb_irx_replay``) and both candidate states evaluated in parallel.
     - ``irx_validator_pairs_l``, ``irx_validator_pairs_wrap_l``,
       ``irx_validator_xpn_wrap_*``, ``irx_replay_lanes2``
       (``dv/formal/run_formal.py long``). Timing: the replay check runs in
       the read, evaluate and write-back stages of ``orb_irx_replay``. The
       small ``orb_irx_validator`` with ``orb_irx_replay`` meets 2,500 ps with
       +748.0 ps (``scripts/run_synth.sh orb_irx_validator small``). The large
       one meets it with +543.4 ps, and the large ``orb_irx_replay`` alone
       with +275.5 ps, both timed from the module netlists that ``make synth``
       maps, and the large build top meets it whole with +406.6 ps (``make
       synth``, see ``syn/README.md``). A block run of the large validator
       with ``scripts/run_synth.sh`` still stops in ABC on its lowestPN
       register file (README, known issues).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Large build, 8-byte SecTAGs: frames ending in segments 1 and 5 and a
       padded frame with SL 12 whose secure data ends in segment 7 give a
       beat with two starts and two ``eop`` but three frames finishing.
     - Serious
     - The ingress splitter also caps last-data segments at ``MAX_SOF`` per
       beat, and so does the egress packer.
     - ``irx_input_*`` and ``irx_parser_*`` (the three-frame beat is sent
       in every run)
   * - S2
     - Software stages the next key while an install drains, and the first
       slot receives the second key with the first key's H powers.
     - Serious
     - The engine copies key, salt, SSCI, initial PN and slot when it
       accepts the command.
     - ``install_*`` (every command input restaged in every cycle while an
       install of a slot with frames in flight drains, then key, salt, SSCI,
       H powers and the PN of ``SA_VALID`` checked), ``tb_review_*`` (key
       restaged after the command response while the slot drains)
   * - S3
     - A receive SC whose SCI or SecY is changed under continuous traffic
       never drains, so the write never completes.
     - Serious
     - The commit (``orb_regs_commit``) first stops the SC from matching,
       waits for its frames to drain, then applies the change.
     - ``regs_large_busy`` (drain against a stub), ``tb_review_*``
       (receive SC commit under saturated traffic of that SC, with the write
       response within 100 cycles of the SC's last earlier frame leaving
       ``m_irx``)
   * - S4
     - An untagged frame or an unknown SCI has no SecY to give its policy.
     - Serious
     - A port default SecY and an implicit SCI for tags with SC and ES
       clear, both committed by token.
     - ``tb_ingress_errors_*``, ``irx_parser_*_tag_checks``
   * - S5
     - An input ``err`` is lost when the expander moves ``eop``, and a peer
       accepts a damaged frame as authentic.
     - Serious
     - Input ``err`` is carried to the output frame's last segment in both
       directions, and an ingress frame with ``err`` never updates replay
       state.
     - ``tb_random_*``, ``tb_ingress_errors_*``,
       ``irx_validator_policies_*``
   * - S6
     - After a reset of the engine alone, the remaining segments of a frame
       arrive without ``sop`` and retire a frame that was never counted.
     - Serious
     - Each input discards segments until the first ``sop`` after reset.
     - ``tb_reset_*`` (frames open on both inputs when reset rises),
       ``irx_input_*_reset``

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Two ``lowestPN`` commits of one SA during one long frame of that SA
       ask one park register to hold two tokens.
     - Serious
     - The later token replaces the parked one.
     - ``make model`` (``orb_replay``), ``irx_validator_lowpn_long_*``
       (random commits during long frames), ``irx_validator_lowpn_twice_*``
       (fails unless a second commit is parked during one open frame),
       ``tb_review_*`` (two commits inside one 9,000-byte frame)
