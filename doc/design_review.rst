Design review
=============

The architecture was reviewed against its requirements twice, once before
design work and once later. Each finding below was shown with a failing case, and the
design carries its fix. The last column names each test or run that
exercises the finding, with the test list or make target that runs it, what
it drives and what it checks. Where part of a finding has no test, the
column says so and why.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 33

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
     - * ``tb_perf_64_400g`` (``tb_400g.list``), ``tb_perf_1518_100g``
         (``tb_100g.list``) and, in ``long.list``, ``tb_perf_64_100g``,
         ``tb_perf_65_400g``, ``tb_perf_65_100g``, ``tb_perf_1518_400g``,
         ``tb_perf_9216_400g``, ``tb_perf_9216_100g``, ``tb_perf_mix_400g``
         and ``tb_perf_mix_100g``. Each sends back-to-back GCM-AES-XPN-256
         frames of one size (or a 64 to 9,216-byte mix) over four SecYs
         with ``m_etx`` always ready, and fails below 98% output segment
         use.
       * ``etx_framer_l_sat64``, ``etx_framer_l_sat65``,
         ``etx_framer_l_sat1518``, ``etx_framer_l_sat9216``,
         ``etx_framer_l_satmix`` and the five ``etx_framer_s_sat*`` rows
         (``etx_framer.list``). The framer alone takes back-to-back
         protected frames without stalls, checks every output frame, and
         fails on more than 2% output loss over the middle 80% of frames.
       * ``etx_top_l_sat64`` to ``etx_top_l_satmix`` and
         ``etx_top_s_sat64`` to ``etx_top_s_satmix`` (``etx_top_large.list``,
         ``etx_top_small.list``). The same sizes run through the whole
         egress path against OpenSSL and fail below 98% segment use.
       * ``orb_etx_framer_checker`` (``a_buf_no_overflow``) asserts that the
         expander buffer is never written while it holds four beats (large)
         or five (small). It is bound in the ``etx_framer`` and ``etx_top``
         runs above, not in ``tb_perf``.
   * - R2
     - Small build, back-to-back 65-byte frames: the fourth segment of a
       frame that starts at segment 1 lies two beats later, SL is never
       decided and egress hangs.
     - Serious
     - The expander owns SL and its buffer covers the four-segment lookahead.
     - * ``etx_framer_s_fixed65`` and ``etx_framer_s_fixed1518``
         (``etx_framer.list``). The small framer takes 3,000 back-to-back
         65-byte or 600 back-to-back 1,518-byte protected frames without
         stalls, compares each output frame with its expected SecTAG and
         data, and fails if frames are still expected when the watchdog
         ends the run.
       * ``etx_framer_l_sl`` and ``etx_framer_s_sl`` (``etx_framer.list``).
         3,000 frames of 14 to 66 bytes, 80% of them protected, each
         follow 0 to ``NUM_SEG``-1 idle segments, so short secure data
         starts at random segment positions. SL, the SecTAG and the
         ``dlast`` position are checked per frame. The run does not count
         which start positions it reached.
       * ``etx_top_s_sat65`` and ``etx_top_s_sat1518``
         (``etx_top_small.list``) run the same two sizes through the whole
         small egress path against OpenSSL.
   * - R3
     - A 1,518-byte frame whose last C block lies in the segment where the
       ICV starts has its tag computed a cycle after the ICV stage needs it.
     - Serious
     - A frame's last data block never uses a lane. A final unit computes
       ``((Y XOR X_last)*H XOR L)*H``.
     - * ``gcm_core_8x2_enc`` (``gcm_large_enc.list``), ``gcm_core_8x2_dec``
         (``gcm_large_dec.list``), ``gcm_core_2x1_enc``
         (``gcm_small_enc.list``) and ``gcm_core_2x1_dec``
         (``gcm_small_dec.list``), all with ``DIRECTED=1``. Each run adds
         360 frames, one per suite, offset, SecTAG size and last-byte
         position 0 to 14, placed so that the last data byte and the start
         of the ICV fall in the last segment of a beat and the ICV runs
         into the next beat. The tag must equal OpenSSL's and come out in
         that segment.
       * ``tb_suites_100g`` and ``tb_suites_400g`` (``tb_100g.list``,
         ``tb_400g.list``) send 42 lengths from 14 to 1,518 bytes in 48
         suite, offset and SecTAG combinations in both directions against
         the model. They do not place the ICV on purpose.
   * - R4
     - GCM-AES-128 with includeSCI off: the SCI for J0 is neither in the
       descriptor nor in the key memory.
     - Serious
     - The descriptor carries the 64-bit SCI.
     - * ``gcm_core_8x2_*`` and ``gcm_core_2x1_*`` (the four ``gcm_*.list``
         files). Every frame carries its SCI in its descriptor only,
         and for the 32-bit suites OpenSSL's expected result takes J0 from
         that SCI and the PN.
       * ``tb_suites_100g`` and ``tb_suites_400g`` (``tb_100g.list``,
         ``tb_400g.list``). Combinations 16 to 47 turn includeSCI off in
         all four suites (16 to 31 with ES set, 32 to 47 without), and
         every egress frame is compared with the model. Ingress frames of
         each SC use SC set or SC clear with ES set, at random.
       * ``tb_ingress_errors_100g`` and ``tb_ingress_errors_400g``
         (same lists). The port's default receive SC belongs to the
         GCM-AES-128 SecY, so its frames also arrive with SC and ES clear
         and need the implicit SCI. Outcomes, data and counters are
         compared with the model.
   * - R5
     - Ingress with two starts per beat during a key install: both key-store
       copies are read every cycle and the install forces a bubble.
     - Serious
     - ``MAX_SOF``\ +1 single-port copies with reads steered away from the copy
       being written.
     - * ``install_large`` and ``install_small`` (``ctrl_install.list``).
         The testbench fills every free read lane with reads of valid
         slots, also in the cycles in which the engine writes the copies,
         checks each read's data a cycle later, and fails if no read met a
         write. The key store has no stall output, so a correct read in a
         write cycle is what the fix must give.
       * ``tb_rollover_100g`` (``tb_100g.list``) and
         ``tb_rollover_long_100g`` (``long.list``). Each round sends 120
         secured 64-byte frames on four SCs and then installs the next AN
         in both directions. The run fails if ``s_irx_ready`` is low on
         any offered beat. In the small build the burst (360 beats) lasts
         past the receive install's key-store writes.
       * ``tb_rollover_400g`` (``long.list``) runs the same in the large
         build, but there the burst takes about 90 beats, while the receive
         install writes the key store only once its H powers are ready,
         about 150 cycles after its command, which itself follows 13
         staging writes. No test of the large build keeps saturated
         ingress with two starts per beat across the install writes, so
         this case rests on the unit runs above.
   * - R6
     - Egress runts of 20 and 24 bytes pack three frame ends into one beat
       against two final units.
     - Serious
     - The packer and both input splitters cap ends per beat at ``MAX_SOF``.
     - * ``etx_framer_l_runt`` and ``etx_framer_s_runt``
         (``etx_framer.list``). 3,000 frames of 14 to 48 bytes enter the
         framer with random stalls and bubbles. Every frame is checked,
         and both the testbench and ``orb_etx_framer_checker``
         (``a_out_limits``) fail on more than ``MAX_SOF`` starts, ends or
         ``dlast`` marks in an output beat.
       * ``etx_top_l_runts`` and ``etx_top_s_runts``
         (``etx_top_large.list``, ``etx_top_small.list``). 600 frames of 14
         to 48 bytes pass the egress input splitter and the whole egress
         path against OpenSSL, and the framer checker (``a_in_limits``)
         applies the same limits to the beats after the splitter.
       * ``irx_input_large_runts`` and ``irx_input_small_runts``
         (``irx_input.list``), ``irx_parser_large_runts`` and
         ``irx_parser_small_runts`` (``irx_parser.list``). 85% of the
         frames on ``s_irx`` are drawn at 14 to 48 bytes and sent back to
         back, each checked against the ingress rules model, and
         ``orb_irx_input_checker`` (``a_limits``) fails on
         more than ``MAX_SOF`` starts, ends or ``dlast`` marks in a beat
         after the splitter.
       * Every top-level test fails if ``m_etx`` carries more than
         ``MAX_SOF`` starts or ends in one beat.
   * - R7
     - A key copy is read, advance falls, and an install writes that copy
       during the stall, so the held read data changes.
     - Minor
     - Read data is captured in a register that ignores advance. The
       single-port memory model corrupts its output in a write cycle.
     - * ``aes_farm_large_stalls`` and ``aes_farm_small_stalls``
         (``aes_farm_large.list``, ``aes_farm_small.list``). The key memory
         model answers a read in the next cycle only and drives random
         data in every other cycle, while ``adv`` is low in 60% of cycles.
         Every keystream byte and E(J0) is checked, so the farm must take
         the key in the cycle after its read.
       * ``gcm_core_*`` (the four ``gcm_*.list`` files) treat the key and
         H-power reads of the GCM core the same way under random stalls.
       * ``install_large`` and ``install_small`` (``ctrl_install.list``)
         check the key store's read data in the cycles of install writes.
         The ``orb_ram_sp`` model in ``rtl/`` drives inverted write data in
         a write cycle.
       * ``tb_random_100g`` and ``tb_random_400g`` (``tb_100g.list``,
         ``tb_400g.list``) and the four ``tb_random_*`` rows of
         ``long.list`` install keys while both inputs are kept full and
         both outputs are ready 90% of the time, and compare every frame
         with the model. They do not count how often a held read met a
         write to its copy.
   * - R8
     - A ``lowestPN`` commit reaches the final stage inside a long frame of
       the same SA and marks that good frame late.
     - Serious
     - The token is parked in ``orb_irx_replay`` until the frame's update,
       and the pre-check (``orb_irx_precheck``) sees parked tokens.
     - * ``make model`` (``model/orb_replay.m``). Rumur explores two SAs,
         with and without XPN, and commits in any cycle, also while a
         frame is open at the evaluate stage. It asserts that every frame's
         outcome matches the sequential order and that the state matches
         the reference once the pipeline is quiet.
       * ``irx_validator_lowpn_long_l`` and ``irx_validator_lowpn_long_s``
         (``irx_validator.list``). 60% of the frames carry 1,500 to 9,100
         bytes of secure data on two SAs, and a commit precedes 35% of
         frames. Outcomes and the final replay state are compared with a
         sequential model, and the run fails unless a token was parked and
         applied. The suites of the two SAs are drawn from the seed.
       * ``tb_lowpn_100g`` and ``tb_lowpn_400g`` (``tb_100g.list``,
         ``tb_400g.list``). Eight passes of twelve 1,518-byte frames
         alternate between a GCM-AES-128 and a GCM-AES-XPN-128 SC, with a
         ``lowestPN`` commit 10 to 60 cycles into each burst. Frames and
         counters are compared with the model.
   * - R9
     - A frame accepted in the cycle of an AN switch waits in the classifier
       under backpressure while an install reads an in-flight count of zero
       and rewrites its key.
     - Serious
     - The engine samples the count only after the selection stage
       acknowledges the not-valid token.
     - * ``make model`` (``model/orb_interlock.m``). Rumur runs two slots
         and the install engine through three front stages (input,
         classifier, selection), a buffer and three back stages, each
         domain holding in any cycle, and asserts that every frame reads
         the key version it entered with.
       * ``key_store_write`` (``make formal``). A k-induction proof on
         ``orb_key_store`` at reduced size shows that no key, salt, SSCI or
         H power of a slot is written while a counted frame is in flight,
         with the acknowledgement free to come in any later cycle.
       * ``install_large`` and ``install_small`` (``ctrl_install.list``),
         step 4. Frames of one slot are held for up to about 800 cycles and the
         acknowledgement is delayed by 300 cycles, during which new frames
         still select the slot. Every read must return the old key, and the
         run fails unless frames were in flight at the acknowledgement.
       * ``tb_corners_100g`` and ``tb_corners_400g`` (``tb_100g.list``,
         ``tb_400g.list``). With ``m_etx_ready`` low and twelve frames
         queued, the encoding AN is switched and a new key is installed
         into the AN just left. Every frame is compared with the model
         after the output is released. The frames are held in the egress
         pipeline, but the test does not check that one of them sits in
         the classifier.
   * - R10
     - A transmit SA exhausts with two starts in one beat. Frames dropped
       after selection never decrement the in-flight count, and a later
       install waits forever.
     - Serious
     - One retirement point per direction that every counted frame passes
       (``orb_etx_tail`` and ``orb_irx_verdict``). Frames dropped at
       selection are never counted.
     - * ``etx_tx_sa_l`` and ``etx_tx_sa_s`` (``etx_units.list``). Random
         frames run SAs to exhaustion, and every selection is compared with
         the model, which selects only frames that were given a PN. The
         large run fails with fewer than five beats in which the first
         start takes the last PN and the second start of the same SA is
         dropped.
       * ``tb_corners_100g`` and ``tb_corners_400g`` (``tb_100g.list``,
         ``tb_400g.list``) send eight 64 to 71-byte frames to a
         GCM-AES-256 SA with four PNs left, so exhaustion is reached
         with frames in flight. An install into the same AN must then end
         within 20,000 cycles, and the frames after it are compared with
         the model.
       * ``tb_exhaust_100g`` and ``tb_exhaust_400g`` (same lists) do the
         same with a 32-bit and an XPN SA with three PNs left.
       * ``etx_top_*`` (``etx_top_large.list``, ``etx_top_small.list``) and
         ``irx_top_*`` (``irx_top_large.list``, ``irx_top_small.list``)
         count selections and retirements over each run and fail if they
         do not balance. The ``irx_top_check_*`` runs include frames with a bad
         ICV.
       * No checker reads the in-flight counts at the end of a top-level
         run. ``model/orb_interlock.m`` and the ``key_store_response``
         proof assume that every counted frame retires, so they do not
         cover this finding.
   * - R11
     - An ICV that starts in segment 7 of beat N, with ``s_irx`` paused after
       N+1, reaches the compare after its frame was marked. SL 47 on a
       60-byte frame maps the last C block onto the next frame's lane.
     - Serious
     - The input stage settles each frame's tail with one beat of lookahead.
     - * ``irx_input_large_icv_gaps`` and ``irx_input_small_icv_gaps``
         (``irx_input.list``), ``irx_parser_large_icv_gaps`` and
         ``irx_parser_small_icv_gaps`` (``irx_parser.list``). ``s_valid``
         stays low in 45% of the cycles in which a beat could be offered,
         and ``adv`` is low in 30% of cycles, with frames up to 260 bytes.
         Every run also sends, twice, a directed sequence whose last frame
         has its ICV in the beat after its last data byte. The ``dlast``
         position and the ICV bytes delivered with it are checked for every
         frame.
       * ``irx_input_large_sl_pairs`` and ``irx_input_small_sl_pairs``
         (``irx_input.list``), ``irx_parser_large_sl_pairs`` and
         ``irx_parser_small_sl_pairs`` (``irx_parser.list``). About 30% of the
         frames are pairs of a frame whose SL (1 to 47) disagrees with its
         length and a good short frame right behind it. The first must be
         flagged (``len_bad`` at the input stage, the outcome in the
         parser's descriptor), and the second must keep its own ``dlast``
         and ICV.
   * - R12
     - 64-byte ingress frames end two per beat and each must update three
       counter memories, which two banks cannot serve.
     - Serious
     - Three memories with three banks each, two update lanes and a FIFO
       for egress drop records.
     - * ``stats_large_random`` and ``stats_small_random``
         (``ctrl_stats.list``). Records arrive on every lane of both
         directions, 70% of them on a few hot SecYs, SCs and SAs, with
         egress tail and drop records in the same cycle and up to full
         rate, while hot counters are read and cleared. Every counter is
         then read and compared with the model.
       * ``stats_large_drop_burst`` and ``stats_small_drop_burst``
         (``ctrl_stats.list``) fill the drop FIFO behind a burst of tail
         records, and the large run fails if the FIFO did not come within
         eight entries of full.
       * ``tb_perf_64_400g`` (``tb_400g.list``) and ``tb_perf_64_100g``
         (``long.list``) saturate egress and then ingress with 64-byte
         frames, read 18 counters while the ingress frames flow, and
         compare every counter of the SecYs, SCs and SAs in use with the
         model. The two directions are not loaded at the same time.
   * - R13
     - A shared install engine with 1-bit digits needs over 900 cycles for
       H^2 to H^8.
     - Minor
     - One engine per direction and 8-bit digits.
     - * ``install_large`` and ``install_small`` (``ctrl_install.list``),
         step 2. A transmit and a receive install are issued in the same
         cycle for a 128-bit and a 256-bit key, and the run fails if
         either takes over 600 cycles. They took 151 to 162 cycles.
       * ``tb_rollover_100g`` (``tb_100g.list``), ``tb_rollover_400g`` and
         ``tb_rollover_long_100g`` (``long.list``) install one
         GCM-AES-XPN-256 key for transmit and then for receive on an idle
         engine and check each against 600 cycles. They took 161 and 162
         cycles.
   * - R14
     - XPN at 64-byte frames of one SA chains two frames' recovery and check
       in one cycle.
     - Minor
     - Replay state in flops (two ``orb_regfile`` tables in
       ``orb_irx_replay``) and both candidate states evaluated in parallel.
     - * ``irx_validator_pairs_l`` (``irx_validator.list``). 95% short
         frames on two SAs without gaps. Outcomes and the final replay
         state are compared with a sequential model, and the run fails
         unless a same-SA pair in one beat had its first frame update the
         state.
       * ``irx_validator_pairs_wrap_l`` (``irx_validator.list``) does the
         same on XPN SAs started just below a lower-half wrap, and fails
         unless a same-SA pair in one beat had PNs in two different upper
         halves.
       * ``irx_validator_xpn_wrap_l`` and ``irx_validator_xpn_wrap_s``
         (``irx_validator.list``) fail unless a frame crossed the
         lower-half wrap.
       * ``irx_replay_lanes2`` (``dv/formal/run_formal.py long``). A
         k-induction proof that ``nextPN`` and ``lowestPN`` change only for
         a good frame or a commit and never fall except by a commit, with
         two lanes that may carry the same SA.
       * Timing. The replay check runs in the read, evaluate and write-back
         stages of ``orb_irx_replay``. The small ``orb_irx_validator`` with
         ``orb_irx_replay`` meets 2,500 ps with +748.0 ps
         (``scripts/run_synth.sh orb_irx_validator small``). The large one
         meets it with +543.4 ps, and the large ``orb_irx_replay`` alone
         with +275.5 ps, both timed from the module netlists that ``make
         synth`` maps, and the large build top meets it whole with
         +406.6 ps (``make synth``, see ``syn/README.md``). These figures
         were taken before the last change to the pre-check, which gated
         two frame marks with their valid beat. ``orb_irx_replay`` has not
         changed since it was timed. A block run of the large validator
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

Review of the channelized mode
------------------------------

The channelized mode of the large build was reviewed before its design work
in the same way. Each finding below was shown with a failing case, and the
design carries its fix. C9 to C11 concern ingress frames finished with the
beat, which replaced part of the fix of C6. N1 records a case that was
examined and needs no change.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 33

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Ingress channel 0 stops after a beat that ends inside a frame, and
       commits of channel 0 fill its queue behind that beat. A credit that
       needs room in every queue drops ``s_irx_ready`` and ``tok_ready`` for
       all channels, the held beat's successor never enters, and ingress and
       every later AXI write stop.
     - Serious
     - Tokens wait in per-channel queues apart from the beats, each marked
       with the count of its channel's beats ahead of it. ``ready`` depends
       only on beat room and ``tok_ready`` only on token room.
     - * ``make model`` (``orb_chan_input``, four channels, pool and token
         queues, both release rules).
       * ``make formal`` (``irx_input_order``, ``irx_input_once`` and
         ``irx_input_tokens``): on ``orb_irx_input`` with eight segments and
         four channels, every beat leaves once and in its channel's order,
         and no token leaves before its channel's earlier beats, by
         k-induction. The same rules run as concurrent assertions
         (``orb_irx_input_order_sva``) in the unit and top-level tests.
       * ``irx_input_chan_tokens`` and ``irx_input_chan_stop``
         (``irx_input.list``): a stopped channel's token queue filled, then
         resumed, every token checked to leave after its channel's earlier
         beats. ``etx_input.list`` does the same on egress.
       * ``tb_chan_stall_tokens`` (``tb_chan.list``): at the ports, a channel
         stopped with a frame open receives more commits and installs of its
         own than its queue holds, then resumes, and every frame is compared
         with the model.
   * - C2
     - Channel 0 stops in mid-frame, and an install into channel 0 waits for
       its not-valid token behind the held beat. The one install engine stays
       busy, AXI writes complete in order, and an install of channel 1 waits
       about 1,900 cycles.
     - Serious
     - One pending command per channel in each install engine, computed in
       turn, each waiting only for its own channel's acknowledgement and
       drain. Receive SC commits are held per channel with the response at
       acceptance, and a write is held only while its own channel has such a
       command pending.
     - * ``install_large_chan`` and ``install_large_chan_stall``
         (``ctrl_install.list``): four installs of four channels one after
         another, and installs of other channels while one channel's
         acknowledgement is withheld for 2,000 cycles, each against 600
         cycles from the last word.
       * ``regs_top_large_chan``, ``regs_large_chan`` (``regs_top.list``,
         ``top.list``): held writes, ``PENDING`` and receive SC commits per
         channel.
       * ``tb_chan_isolation`` (``tb_chan.list``): a channel stopped in
         mid-frame for 2,000 cycles with an install and a receive SC commit of
         its own pending while the other channels install, commit and carry
         traffic, then four installs of four channels one after another.
         ``tb_chan_rollover`` rolls the keys of all four channels at once.
   * - C3
     - Channels 0 and 1 carry long frames whose ends are both open at the
       replay final stage, and ``lowestPN`` commits of both SAs arrive. One
       park slot either marks the good frame of channel 1 late or blocks the
       pipeline behind it.
     - Serious
     - The final stage keeps the open frame's SA and the parked token per
       channel, and the pre-check reads the token of its own channel.
     - * ``make model`` (``orb_replay`` with ``NUM_CHAN`` = 2, two
         interleaved channels).
       * ``make formal`` (``irx_replay_chan_lanes1``) and
         ``dv/formal/run_formal.py long`` (``irx_replay_chan_lanes2``): on
         ``orb_irx_replay`` with two channels, a token parks behind its own
         channel's open frame only, and only that frame's end releases it.
       * ``irx_validator_chan_lowpn_xpn_l``, ``irx_validator_chan_lowpn_pn32_l``
         and ``irx_validator_chan_park_next_l`` (``irx_validator.list``).
       * ``tb_chan_lowpn`` (``tb_chan.list``): ``lowestPN`` commits of two
         channels while long frames of both are open, with and without XPN.
   * - C4
     - An egress carry holding a whole 64-byte frame waits 32 cycles for its
       channel, and a frame open at the end of its first beat waits for the
       next beat, so the first segment leaves 97 to 110 cycles after it came.
     - Serious
     - A carry that holds a frame's first segment leaves within 12 cycles,
       one that holds only frame ends within 32, and egress releases a beat
       once every frame starting in it has its first 64 bytes. On ingress the
       latency is counted from the beat that lets the first beat proceed.
     - * The ``etx_framer_l_chan_*`` rows (``etx_framer.list``): four
         channels in round-robin, random and run order at every size, with
         the carry waits checked and the latency measured at the framer.
       * ``tb_chan_smoke``, ``tb_chan_latency``, ``tb_chan_perf_64`` and
         ``tb_chan_perf_by_chan`` (``tb_chan.list``) at the ports. The
         ingress part of these does not meet its target in run order (C6).
   * - C5
     - Four channels each send a beat ending inside a frame, then a clean
       beat each, then channel 0 sends clean beats, and queues of three
       beats drop ``s_irx_ready`` in cycle 10.
     - Serious
     - One pool of six beats on ingress (nine on egress, whose credit also
       counts the three stages ahead of it) shared by the channels in order.
     - * ``make model`` (``orb_chan_input`` finds that five entries fail).
       * ``irx_input_chan_c5`` (``irx_input.list``) drives the sequence and
         fails unless the pool peaks at five beats with ``ready`` high.
       * ``tb_chan_corners`` (``tb_chan.list``) drives it at the ports.
   * - C6
     - Found by ``tb_chan_smoke`` after integration. An ingress frame that
       starts in the last segment of beat A of its channel and continues
       through beat B into beat C: the strip stage holds A until B has passed
       the GCM core, because the last segment of A takes bytes of B's first
       segment, and the input stage holds B until C arrives. With the
       channels in runs of up to eight beats, the first segment leaves up to
       140 cycles after B arrived.
     - Serious
     - The input stage sends the first segment of the channel's next beat
       with every beat that ends inside a frame, and the ingress GCM core
       decrypts it with the beat in one more AES lane, so the strip forms
       the beat's last output segment without the next beat. A frame whose
       output ends in the beat but whose verdict came with the next beat B
       still held the beat, and the first design let B's head (the segments
       before the frame open at B's end) leave the input stage alone in a
       cycle that no whole beat took. Under four saturated channels in runs
       no such cycle was free (C9). That part of the fix is superseded: such
       a frame is now finished with the beat (C9), no beat waits for the
       verdict of a later beat, and the head of a held beat no longer leaves
       alone.
     - * ``tb_chan_release_latency`` (``tb_chan.list``): the sequence above
         with F starting in A's last and sixth segment, each layout of B,
         with and without an SCI, offsets 0, 30 and 50, GCM-AES-128 and
         GCM-AES-XPN-256, with 24 beats of other channels and then 40 idle
         cycles before C.
       * ``tb_release_gap_400g`` and ``tb_release_gap_100g`` (``tb_400g.list``,
         ``tb_100g.list``): the same in the base mode with ``s_irx`` idle for
         40 cycles between B and C (see N1 for the latency they report).
       * ``tb_chan_smoke``, ``tb_chan_latency`` and ``tb_chan_perf_by_chan``
         (``tb_chan.list``), and the cases of C9.
       * Unit cases of the attached segment: the ``*_next*`` rows of the GCM
         and farm lists, ``irx_input_chan_late_next``, and the next-segment
         checks of ``tb_irx_front`` and the validator testbench.
   * - C7
     - Channel 1 stops in mid-frame while software commits five rules of
       channel 1. Its ingress token queue fills at four, ``tok_ready`` falls
       for every channel, and a rollover install of channel 2 waits until
       channel 1 moves.
     - Serious
     - Each input stage gives a registered token credit per channel. The
       register block and the install engines send a token only while its
       own channel has credit, so commits and installs of other channels
       pass a stopped one. ``doc/interface.rst`` (Writes of a stopped
       channel) states how many writes of a stopped channel are answered
       before the in-order write channel waits.
     - * ``tb_chan_stall_tokens`` (``tb_chan.list``): channel 1 stopped with
         its places full while channels 0, 2 and 3 commit, commit a receive
         SC and install in each direction, with every frame compared with
         the model and every install within 600 cycles.
       * ``irx_input_chan_credit`` (``irx_input.list``) and the
         ``ctrl_chan`` entry of ``regs_top.list`` at unit level.
   * - C8
     - Ingress channel 3 has two tokens due behind its oldest beat, and
       software writes receive SC commits of channel 0 back to back, one
       ingress token per cycle. The input stage sends one token per cycle,
       the due token of the lowest channel first, so channel 3's beat waits
       for as long as the commits of channel 0 last.
     - Serious
     - The input stage grants its token by class and turn from registered
       state: a token that has waited two cycles first, then a channel with
       two tokens due, then any due token, each class in turn. A due token
       leaves within ``NUM_CHAN + 1`` advancing cycles.
     - * ``irx_input_chan_token_wait`` (``irx_input.list``): the commit
         block drives 100 receive SC commits of channel 0 while channel 3
         holds two due tokens, and channel 3's beat must leave within four
         cycles.
       * ``a_tok_due_bound`` in ``orb_irx_input_order_sva`` in the unit and
         top-level tests, and the bounded proof ``irx_input_token_wait``
         (40 steps from reset) in ``make formal``.
       * In the egress input stage a held channel can still wait while two
         other channels start every beat with a due token of their own. The
         engine's token sources cannot keep that up, which is read from the
         RTL and not shown by a test (README, Known issues).
   * - C9
     - Frames of 65 bytes with an SCI on four saturated channels in runs
       of eight beats. A frame F opens at the end of channel 0's beat A and
       its secure data ends in the first segment of the channel's next
       beat B, so all of F's output lies in A's output. A waits at the strip
       stage for F's verdict, which comes with B's pass, and B waits in the
       input stage for the channel's next beat C. Such frames leave 124 to
       146 cycles after their first segment, against the 96 of the target.
     - Serious
     - The input stage attaches B's first two segments to A, and A's pass
       finishes F's tag. GHASH folds the last secure-data bytes from the
       first attached segment and then the length block, in a finishing
       chain with H, H^2 and H^3, and the verdict takes the ICV from both
       segments. F's PN checks, replay update, counters and ``err`` go with
       A, and B's pass treats F's segments as consumed (idle). The head of a
       held beat no longer leaves alone. In the small build the SL check of
       a frame moves to its end, so no first beat waits for more than the
       next beat of its stream (C11 gives the one exception).
       ``doc/internals.rst`` (Frames finished with the beat) describes it.
     - * ``tb_chan_perf_by_chan`` and ``tb_chan_latency``
         (``tb_chan.list``), and ``tb_chan_perf_65`` (``long.list``): the
         saturated runs above, against 96 cycles.
       * ``tb_finish_beat_400g`` and ``tb_finish_beat_100g`` (``tb_400g.list``,
         ``tb_100g.list``) and the four ``tb_chan_finish_beat_*`` entries of
         ``tb_chan.list``: directed top-level cases of a frame whose secure
         data ends at every byte of the last segment of A and of the first
         segment of B, the channelized ones with F's latency counted from
         B against 96 cycles.
       * ``irx_input_chan_late_next`` (``irx_input.list``): frame ends of
         held beats against 16 cycles.
       * ``gcm_core_8x2_next_end``, ``gcm_core_2x1_next_end`` and their
         channelized, runt and reset variants (``gcm_large_dec.list``,
         ``gcm_small_dec.list``), with every tag from OpenSSL, and
         ``irx_validator_finish_l``, ``irx_validator_finish_s`` and
         ``irx_validator_chan_finish_l`` (``irx_validator.list``) for the
         consumed segments.
   * - C10
     - Large build, no SCI, one SA. A 64-byte frame E from the previous beat
       ends in A, a 64-byte frame X fills A2 to A5, and a 56-byte frame F
       starts in A6 with its secure data ending at byte 7 of B0. Finished
       with the beat (C9), F makes three frames complete in A's pass, where
       every unit after the input stage has room for two.
     - Serious
     - A pass completes at most ``MAX_SOF`` frames, counting a frame
       finished with the beat, and the input stage spreads the beat over two
       cycles when it would complete more (``doc/internals.rst``, Limits of
       a pass). This needs a frame shorter than the 64-byte plain minimum of
       the throughput targets, so it costs no throughput there.
     - * ``tb_three_ends_400g`` and ``tb_three_ends_100g``: a directed
         top-level case of the three frames above completing in one pass.
       * The directed beats that start every ``irx_input_large_*`` and
         ``irx_input_small_*`` entry of ``irx_input.list``, with the
         testbench's per-part limit check.
   * - C11
     - Small build, SCI, SL 4. A frame F starts in A1 and, by its SL, its
       output lies in A1. F is 96 bytes long and has a good ICV. Finishing F
       from the ICV position its SL gives would pass it as good and move
       ``lowestPN``, where its length disagrees with its SL.
     - Serious
     - Whether a frame is finished with the beat is decided from its actual
       end, and the input stage checks SL against that length. A frame of
       the small build with a nonzero SL whose padded end lies beyond the
       next beat holds its beat for at most one beat more, which the
       interface specification lists (Performance).
     - * ``tb_sl_length_400g`` and ``tb_sl_length_100g``: directed
         top-level SL cases in every start segment under each validateFrames
         mode.
       * The SL cases that start every ``irx_input_large_*`` and
         ``irx_input_small_*`` entry of ``irx_input.list``.
   * - N1
     - Base mode. A 1,518-byte frame starts in segment 0 of beat A, and the
       MAC leaves ``s_irx`` idle for 40 cycles before B. The frame leaves
       about 101 cycles after its first segment.
     - Minor
     - None. The last segments of a beat take bytes of the next beat, so no
       beat can leave before the next one arrives unless it is split. The
       latency of such a frame is counted from the arrival of the next beat,
       as the interface specification states (Performance).
     - * ``tb_release_gap_400g`` and ``tb_release_gap_100g``
         (``tb_400g.list``, ``tb_100g.list``), which report the latency from
         the first segment and from the next beat.
