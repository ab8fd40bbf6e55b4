# Formal proofs

The proofs check rules of the specification on the RTL units
themselves, at reduced sizes, with SymbiYosys. Each harness drives the unit's
ports freely, restricts them only by the interface rules of
`doc/internals.rst`, and states the rule as immediate assertions on helper
state kept beside the unit. You run them all with

    make formal

which runs every proof of `proofs.tsv` and every planted fault of
`faults.tsv` (one run per core under `make formal`, two when the script is called alone, `FORMAL_JOBS` to change it) on copies of
`rtl/` under `build/formal/`, and ends with `N passed, N failed`. A proof
passes only when sby ends with PASS. A time-out (`FORMAL_TIMEOUT`, 300 s a
run), an error or an undecided proof is a failure.
`dv/formal/run_formal.py proofs` or `faults` runs one half, and proof names
after it select rows.

A bounded row (an sby task in `bmc` mode) gives its depth in its property
as `bounded to N steps`, and the script fails the row when N is not the
depth of its task in the `.sby` file.

A proof whose last column in `proofs.tsv` reads `long` is left out of
`make formal` and CI, because one run takes longer than the 300 s that CI
gives it or leaves CI no room for its time. You run it with `dv/formal/run_formal.py long` (time-out
`FORMAL_LONG_TIMEOUT`, 1,800 s). Its planted fault stays in `make formal`.
Four proofs are long: `irx_replay_lanes2`, `irx_replay_chan_lanes2`,
`etx_input_order` and `etx_input_once`. The two egress input-stage proofs
take 125 s to 194 s each (below), inside the 300 s of a run, but they were
the two longest runs of `make formal` and put CI past its 40 minutes, so they
run with the long proofs since the CI run of commit `ce59d74`. For
`irx_replay_lanes2`: since
the replay tables moved into `orb_regfile` the first took 592 s and 602 s in
two runs on a machine with a load of about 25 on 8 cores, and 53 s on the RTL
of this version beside two layouts. Run side by side at a load of about 9, the
first took 63 s and the second 128 s. The second proof is the first with a
second channel added and takes twice as long, so it is kept long, although it
has not been timed at a load of 25.

## Proofs

| Proof | Unit and size | Method | Rule |
|---|---|---|---|
| `tx_sa_issue_pn32` | `orb_tx_sa`, `NUM_SEG` 1, `MAX_SOF` 2, `NUM_SECY` 1 | k-induction, depth 6 | Every PN issued to an SA rises strictly, also between the two starts of one beat, and stays at or below 2^32-1 for a 32-bit suite |
| `tx_sa_issue_pn64` | as above, XPN SecY | k-induction, depth 6 | As above for XPN, so the PN never wraps past 2^64-1 |
| `tx_sa_read_pn32` | as above | k-induction, depth 6 | `nextPN` as read never falls and never passes 2^32-1 |
| `tx_sa_read_pn64` | as above, XPN SecY | k-induction, depth 6 | `nextPN` as read never falls, so it never wraps |
| `key_store_write` | `orb_key_store` with its install engines, `MAX_SOF` 2, 4 transmit and 8 receive slots, `INFLIGHT_W` 3 | k-induction, depth 8 | No key, salt, SSCI or H power of a slot is written while a frame counted on that slot is in flight, both directions |
| `key_store_response` | as above | k-induction, depth 14 | A held install offers its `SA_VALID` token at most 12 cycles after its slot has drained and its H powers are ready, in a cycle in which its channel has token credit, and completes in the cycle the token is taken |
| `irx_replay_lanes2` | `orb_irx_replay`, 4 receive SAs, `MAX_SOF` 2 | k-induction, depth 6 | `nextPN` and `lowestPN` of an SA change only in a beat with a frame of that SA whose ICV checked and which had no input error and was not late, or with a commit token for it (applied or released from the park), and never fall except by a commit |
| `irx_replay_lanes1` | as above, `MAX_SOF` 1 | k-induction, depth 6 | As above with one lane |
| `irx_replay_chan_lanes1` | `orb_irx_replay`, 4 receive SAs, `NUM_CHAN` 2, `MAX_SOF` 1 | k-induction, depth 6 | A commit token parks exactly when the open frame of its own channel has replay on and the token's SA, whatever the beat's channel, and only a frame end of that channel releases it. The parked SA is that open frame's, and the parked `lowestPN` is the last token parked in that channel. A release leaves `nextPN` and `lowestPN` at or above the parked values. The rule of `irx_replay_lanes2` holds with a parked token counted as a commit only at its release |
| `irx_replay_chan_lanes2` | as above, `MAX_SOF` 2 | k-induction, depth 6 | As above with two lanes |

### Ingress input stage

The input stage proofs run `orb_irx_input` at the size of the large build
(`NUM_SEG` 8, `MAX_SOF` 2, `NUM_CHAN` 4, a pool of six beats and four tokens
per channel) with `chan_en` high. A smaller `NUM_SEG` would not cover the
channelized mode, because below four segments the stage can hold a beat for
two beats of its channel, and four channels can then fill the pool with
beats that wait. The harness is `orb_irx_input_formal.sv` and the tasks are
in `irx_input.sby`. They read `orb_irx_input.v` with its token queues
(`orb_irx_input_tok.v`) and window (`orb_irx_input_window.v`).

| Proof | Unit and size | Method | Rule |
|---|---|---|---|
| `irx_input_order` | `orb_irx_input`, `NUM_SEG` 8, `MAX_SOF` 2, `NUM_CHAN` 4 | k-induction, depth 8 | Every part that leaves (a split part or a last part) belongs to its channel's oldest beat not yet left, so the beats of one channel leave in the order they were accepted, none skipped and none twice |
| `irx_input_once` | as above | k-induction, depth 8 | The parts of a beat carry each of its starts exactly once, a last part leaves only for a beat that is held, and one freely chosen beat leaves once, after it was accepted |
| `irx_input_tokens` | as above | k-induction, depth 8 | Each token leaves once and in order within its channel, and only once every beat of its channel accepted with or before it has left, at the latest with the next beat of that channel |
| `irx_input_token_wait` | as above | bounded from reset, 40 steps | The due token at the head of a channel's queue leaves within `NUM_CHAN + 1` (5) advancing cycles after it becomes due, whatever the other channels send |
| `irx_input_release_wait` | as above, at most `MAX_SOF` starts a beat | bounded from reset, 24 steps | A channel's oldest beat leaves within 16 advancing cycles once the channel holds its next beat or no frame is open at its newest beat, whatever the other channels send |

The harness numbers the beats and tokens of each channel. It writes the
beat's number, its `sop` bits and a watch mark into the low bits of its
first segment, and the token's number and the count of its channel's beats
accepted with or before it into `ORB_T_DATA`. The stage never reads those
bits, so the rules hold for any data. The parts on `i_*` are recognised from
the unit's own hold enable, copied in the harness, and the last part of a
beat is marked from the unit's `pop`, because the ports do not show where a
split part ends. That is the only internal signal the rules use.

Before the stage finished frames with the beat, the three proofs closed by
induction in 40 s, 38 s and 24 s with `run_formal.py proofs`, two runs at a
time, and each planted fault was caught from reset within 11 s. Run again with the
release wait row added, two at a time at a load of 20 to 26, they took
121 s, 122 s and 94 s, `irx_input_token_wait` took 275 s, close to the
300 s of a run, and the planted faults were caught within 36 s. The token
grant needs one invariant more than the older token choice did: a channel
whose oldest beat has begun to leave (a split under way) has no due token.

On the first two commits of the split stage (`ac33531` and its reformatting
in `b20c030`), Yosys (`read_slang`) stopped on `orb_irx_input_window.v` with
a signal driven twice, because its functions `end_len` and `len_mismatch`
were not declared `automatic` and were called from three `always` blocks.
Those runs used a copy of the RTL with the two functions made `automatic`,
which commit `7f07c46` then made in the RTL. The times below are from
`run_formal.py`, three runs at a time unless marked. The first two columns
ran at loads of about 20 to 30 on 8 cores, beside other work, and the third
on the merged RTL of commit `eaa945d` at a load of about 5. The last column
is the harness without the token gap (below) on the RTL of commit `5334b9b`,
two runs at a time at a load of 9 to 14. The release wait times of the
first three columns are of the earlier form with the token gap.

| Proof | `ac33531` | `b20c030` | `eaa945d` | `5334b9b`, tokens free |
|---|---|---|---|---|
| `irx_input_order` | 178 s | 264 s | 52 s | 37 s |
| `irx_input_once` | 189 s | 173 s, two at a time (over 300 s beside unit tests) | 50 s | 42 s |
| `irx_input_tokens` | 188 s | 167 s, two at a time (over 300 s beside unit tests) | 58 s | 50 s |
| `irx_input_token_wait` | 358 s alone (over 300 s at three at a time) | 334 s alone | 252 s | 121 s |
| `irx_input_release_wait` | 200 s | 278 s | 56 s | 54 s |

Every planted fault was caught from reset, within 169 s on `ac33531`, 245 s
on `b20c030`, 47 s on `eaa945d` and 38 s on `5334b9b`. `irx_input_token_wait` is the row
closest to the 300 s of a run. It took 122 s at a load of about 7, two runs
at a time, before the split. On the split stage it ran past 300 s in a CI run beside other
work, so it now runs in the `long` class with `dv/formal/run_formal.py
long`, while its planted fault still runs in `make formal`.

Assumptions: channels below `NUM_CHAN`, `ORB_T_VALID` set in every offered
token, and the tags above. `adv_next`, `init_busy`, `s_irx_valid`, the
segments and `tok_valid` are free, so a token can be offered in every
cycle. The release wait rule adds one assumption, given with it below.

Invariants (`INVARIANTS=1`) tie the harness counts to the pool and the token
queues. They use `count_reg`, `arr_open_reg`, `used_reg`, `slot_valid_reg`,
`slot_chan_reg`, `slot_rank_reg`, `slot_older_reg`, `slot_data_reg`,
`slot_sop_reg`, `head_ptr_reg`, `split_slot_reg`, `slot_ready`, `adv`,
`tok_count_reg`, and in the token queues (`tok_queue`) `tok_credit_reg`,
`tok_slot_reg`, `tok_wait_reg` and, for the token wait, `tok_age_reg`. The
invariants include the rules of all three proofs, so each induction proves
them together, while each bounded task of `faults.tsv` checks its own rule.

The token wait rule counts, for each channel, the advancing cycles in which
the unit's due token (`tok_due`) stays unsent (`tok_emit` with `emit_chan`),
and asserts that the count never passes `NUM_CHAN`, so the token leaves in
the fifth advancing cycle at the latest. Any token traffic is allowed. It is
the task `token_wait_bmc` (`CHECK=4`) and is not proved. The induction task
`token_wait`, with the invariants and one more that ties `tok_age_reg` to
the count, failed its induction step at depth 8 in 47 s while its base case
passed. The bounded run from reset passed 20 steps in 26 s and 40 steps in
122 s, beside one other run at a load of about 7 on 8 cores, so the row
runs 40 steps in `make formal`. Its planted fault, which drops the class of
tokens that have waited two cycles, failed at step 10 in 16 s.

The release wait rule is the task `release_wait_bmc` (`CHECK=3`). For each
channel the harness counts the advancing cycles in which the channel's
oldest beat may leave and has not left. A beat may leave once its channel
holds its next beat, or once no frame is open at the channel's newest beat,
which the harness reads from the `sop` and `eop` bits of the accepted beats.
The count ends when the beat's last part is on `i_*`, and it may not pass 16
(`WAIT_LIMIT`). The other channels may send beats and tokens in any order,
stop inside a frame or send nothing. One assumption is added to those
above: a beat holds at most `MAX_SOF` starts, as with frames of 64 bytes or
more.

Tokens may come in every cycle. An earlier form of the row also assumed that
no token was offered in the cycle after one was taken, on the reading that
the register block writes at most one commit in every other cycle. That
holds for the writes but not for the stage's token input, which
`orb_regs_commit` merges from its own tokens and the key store's
(`irx_tok_valid = ks_irx_tok_valid || regs_irx_valid`). The merged stream
carries at most one token a cycle, and it can carry one in every cycle:

| Case | Tokens | Where in the RTL |
|---|---|---|
| Receive SC commit, channelized mode | The stop token (`RXSC_OFF`) leaves in the cycle the write is accepted, and the receive SC token in the next, while the write channel gives its response. The next write can be accepted in the cycle after that, so commits written back to back give a token in every cycle | `orb_regs_commit.v`: `wr_fire`, `regs_irx_valid`, `W_IDLE` to `W_RESP`, `R_IDLE` to `R_TOKEN`, `rxsc_offer` |
| Commit behind a key store token | A key store token clears `irx_free` of every channel. A `LOWPN`, `SECY` or `PORT` commit, a receive SC token or a receive SC write waiting for the slot goes in the next cycle | `orb_regs_commit.v`: `irx_free`, `commit_irx_valid`, `rxsc_any`, `wr_fire` |
| Installs of several channels | The install engine offers the `SA_INVAL` or `SA_VALID` token of one channel a cycle, the lowest with credit first, so installs of two channels waiting for their tokens give them in consecutive cycles | `orb_install_engine.v`: `tok_want`, `tok_any`, `tok_fire` |

The directed test `irx_input_chan_token_wait` (below) drives the first case
through `orb_regs_commit`, a token in every cycle for as long as its
commits last. The unit testbench of the stage also offers tokens back to
back, and so do the channelized top-level tests, because a receive SC they
commit gives its two tokens in consecutive cycles whenever its channel has
credit.

The 16 cycles are a sum read from the RTL and not a proved bound: five for
the beat's own due token, two parts for each of the at most four older beats
of other channels in the pool of six, and three spare. One of the spare
cycles was the head of a held beat of another channel, which left alone
before the stage finished frames with the beat.

The row is bounded and not proved. Its run from reset checks steps 0 to 23.
A counterexample needs 17 advancing cycles after the beat may leave, and the
first beat can be accepted in step 1, so 24 steps cover a beat that may
leave by step 6 with up to four beats of other channels ahead of it, not a
pool filled from any state. With tokens free, on the RTL of commit
`5334b9b`, `run_formal.py proofs irx_input_release_wait` passed in 54 s at
a load of about 9 on 8 cores. A run of the same task to 32 steps with
`smtbmc bitwuzla`, beside one other run at a load of 9 to 13, passed step 23
after 35 s and step 24 after 3 minutes 14 s, and step 25 had not finished
after 30 minutes. With `smtbmc yices` step 24 had not finished after
7 minutes, and with `smtbmc boolector` not after 5. With tokens in any
cycle, the release wait is therefore unproved beyond step 24, and CI checks
it to step 23. The row runs 24 steps and stays in `ci`. Its planted fault
makes a beat that ends inside a frame wait for two beats of its channel
instead of one, and the run caught it at step 22 in 32 s. With the token
gap, on the stage before its split, the row had passed in 201 s at a load of
20 to 26, and steps 0 to 24 in about 100 s at a load of about 6. The task
writes no VCD, because writing the trace of that counterexample took more
than two minutes under load. Its Yosys witness
(`trace.yw`) is kept.

An earlier form of the rule, asserted only while another channel was stopped
inside a frame, ran with a bound of 8 cycles and found a fault that is now
fixed. The stage sent the due token of the released beat's channel and
otherwise that of the lowest channel, so a channel held for two due tokens
waited for as long as a lower channel had a token due in every cycle.
Receive SC commits of one channel written back to back give such a stream.
The directed test `irx_input_chan_token_wait` connects `orb_regs_commit` to
the stage, queues two lowestPN commits of channel 3 behind a beat and writes
100 receive SC commits of channel 0. Channel 3's next beat left 204 cycles
after it was accepted with the old token choice and leaves after 4 with the
present one, which `doc/internals.rst` (Channelized input) describes.

| Proof | Planted fault (deliberate test bug) | File |
|---|---|---|
| `irx_input_order` | A released beat lowers the rank of the held beats of every channel | `rtl/orb_irx_input.v` |
| `irx_input_once` | Every part of a split beat starts again from its first segment | `rtl/orb_irx_input.v` |
| `irx_input_tokens` | A token leaves without waiting for the beats ahead of it | `rtl/orb_irx_input_tok.v` |
| `irx_input_token_wait` | A due token that has waited two cycles no longer goes ahead of the blocked class | `rtl/orb_irx_input_tok.v` |
| `irx_input_release_wait` | A beat that ends inside a frame waits for two beats of its channel behind it instead of one | `rtl/orb_irx_input.v` |

The concurrent twins are in `dv/checkers/orb_irx_input_order_sva.sv`, bound
to `orb_irx_input`. The checker keeps its own queue of every accepted beat
and token per channel and checks `a_beat_order`, `a_beat_once` (which also
checks that no end is sent twice), `a_tok_order`, `a_tok_release` and
`a_tok_due_bound`. The last one is the twin of `irx_input_token_wait`. It
marks a token due from its own count of the beats popped per channel
(`pop` with `sel_chan`), not from the unit's `tok_due`, and counts the
advancing cycles until `tok_emit` sends it. It is
compiled into the `irx_input` and `irx_parser` unit testbenches and into the
top-level testbench (`dv/tb/tb.mk`). Each twin stopped a unit test with the
fault of its proof planted in a copy of the unit: `a_beat_order` in
`irx_input_chan_mix_random` at 205 ns, `a_tok_release` in
`irx_input_chan_tokens` at 805 ns, and `a_beat_once` in
`irx_input_small_mixed` at 6,365 ns, before the testbench's own check. With the old
token choice (the lowest channel with a due token first, no classes) in a
copy of the unit, `a_tok_due_bound` stopped `irx_input_chan_token_wait` at
205 ns, when channel 3's due token had waited 5 advancing cycles against 4
allowed. With `a_tok_due_bound` added, the list `irx_input` passes again
(24 passed, `irx_input_chan_late_next` skipped as a known failure), and so
does `irx_parser` (24 passed). The top-level tests were not run again with it. On the product RTL the lists
`irx_input` (23 passed, `irx_input_chan_late_next` skipped as a known
failure) and `irx_parser` (24 passed) and the top-level tests `tb_chan_smoke`
and `tb_ingress_errors_100g` pass with the checker compiled in.

`a_release_bound` in the same checker is the twin of
`irx_input_release_wait`. It keeps its own count of each channel's beats
accepted and left and whether a frame is open at the newest beat, counts the
advancing cycles in which the oldest beat may leave and has not left, and
checks the count against 16 plus one for every part of a split beat that
left meanwhile. The allowance is there because the unit tests send beats with
more than `MAX_SOF` starts, which the proof's environment leaves out. Like
the proof it puts no condition on the token stream, and the unit tests and
`irx_input_chan_token_wait` offer tokens back to back. It checks the large
build only (`NUM_SEG` 5 or more), where a beat waits for
at most one beat of its channel. With the fault of its row planted in a copy
of the unit, `irx_input_chan_mix_random` and `irx_input_chan_stop` first
stop on `a_ready_pool` of `orb_irx_input_checker`, because the beats held
longer fill the pool. With that assertion also left out of the copy,
`a_release_bound` stopped `irx_input_chan_mix_random` at 345 ns and
`irx_input_chan_stop` at 365 ns, each with a beat that had waited 17
advancing cycles. Before the stage finished frames with the beat, the lists
`irx_input` (24 passed, `irx_input_chan_late_next` skipped as a known
failure, which still failed on its testbench's own check only) and
`irx_parser` (24 passed) passed with it, and so did the top-level tests
`tb_chan_smoke`, `tb_chan_perf_64`, `tb_chan_corners`, `tb_chan_stall_tokens`
and `tb_chan_isolation`. On the split stage (`b20c030`) the list
`irx_input` passes with it (25 passed), and so it does on the merged RTL
of commit `eaa945d`.

### Results

The table gives the RTL of this version. The proofs of `make formal` ran in
the CI run of commit `f738b3e`, which ended `15 passed, 0 failed` with every
planted fault caught, in 31 s of wall clock. `irx_replay_lanes2` ran with
`dv/formal/run_formal.py long` on commit `c86eae5`. The four replay proofs
ran again on the RTL of commit `31c856b`, the `ci` rows with
`run_formal.py proofs` and the long rows with `run_formal.py long`, two runs
at a time at a load of about 9 on 8 cores, and their times below are from
those runs. On commit `174bfe3`, `make formal` ended `18 passed, 0 failed` in
39 s of wall clock. Every proof closed by induction.

| Proof | Result | Time |
|---|---|---|
| `tx_sa_issue_pn32` | PASS | 3 s |
| `tx_sa_issue_pn64` | PASS | 3 s |
| `tx_sa_read_pn32` | PASS | 3 s |
| `tx_sa_read_pn64` | PASS | 4 s |
| `key_store_write` | PASS | 4 s |
| `key_store_response` | PASS | 11 s |
| `irx_replay_lanes2` | PASS | 63 s |
| `irx_replay_lanes1` | PASS | 7 s |
| `irx_replay_chan_lanes1` | PASS | 13 s |
| `irx_replay_chan_lanes2` | PASS | 128 s |

The two `tx_sa_read` proofs failed on the unit before its redesign, where
`nextPN` read 2^32 after PN 2^32-1 was used (2^64 wrapped to 0 for XPN). The
new unit keeps `nextPN` at the last PN and sets its own exhausted flag.
`irx_replay_lanes2` took most of the time, up to 602 s on a loaded machine,
past the 300 s limit of a run, so it runs with `long`. At depth 4 the induction had not closed
after three minutes, so the depth stays at 6.

The PN is 64 bits wide in every proof because `orb_tx_sa` has no parameter
for it. Each proof watches one SA or slot chosen freely by the solver and
held constant, so it covers every SA of the reduced table.

The SA state is read through the unit's own state read port
(`sa_rd_addr` held on the watched SA), so the `tx_sa_read` and `irx_replay`
proofs see what a register read would return, one cycle after the state.

The replay harness carries the events of each beat through copies of the
unit's evaluate and write-back stages, which advance with `adv`. A token
parks at the evaluate stage and is released against the frame that closes
there, so a release counts as a commit of the beat in the evaluate stage. A
change of the table is then matched with the events of the beat that the
write-back stage wrote.

### Channels at the final stage

The first replay harness builds the unit with one channel and ties its
channel inputs to 0. `orb_irx_replay_chan_formal.sv` instantiates it with `NUM_CHAN` 2 and drives
the beat's channel (`chan`) and the token's channel (`tok_chan`) freely in
every beat, so that beats and tokens of both channels interleave in any order
and each channel can have a frame open at the final stage. The harness keeps
its own park per channel, written from `internals.rst` (Channels in the
validator) and `models.rst` (Replay pipeline). A token parks when the open
frame of its own channel has replay on and the token's SA. A frame end clears
only its own channel's park. A later token for the same frame replaces the
parked `lowestPN`, and the parked `nextPN` when it sets one. A token merged
into the park in the beat in which its frame ends is released in that beat.

The unit's park must match this one in every cycle, and the table may move
for a parked token only at its release, which must leave the SA at or above
the parked values.
This covers the case in which channel 0's commit is parked behind its open
frame F0 when channel 1's commit for the SA of F1 arrives. The second token
parks in channel 1's register, so it does not reach the table or the state
that F1 is judged against before F1 ends, and it is neither released nor
dropped by the end of F0. F1's end releases it into the table, so it waits
for no frame of the other channel.

The cover task `chan_cover` (bounded, depth 12) shows that these cases are
reached: both parks held with different SAs, a frame end of channel 1 while
both are held, and a release that moves the watched SA while channel 0 still
holds its token. It is not a row of `proofs.tsv`, and you run it with

    cd dv/formal && sby -f irx_replay.sby chan_cover -d ../../build/formal/chan_cover

It ended PASS, every cover reached within 6 steps.

### Environment

The harnesses assume only the rules that the units rely on.

| Proof | Assumptions |
|---|---|
| `tx_sa_*` | One install (`SA_VALID` token) of the watched SA per run, with an initial PN of 1 or more and, for a 32-bit suite, `PN_HI` zero. `SECY` tokens of the watched SA's SecY keep one PN width. |
| `key_store_*` | Slot indices within the build. A frame retires only from a slot with a frame in flight, and no count passes `2^INFLIGHT_W-1`. The selection stage acknowledges an install's `SA_INVAL` token once, in a later cycle than the token was taken, and selects that slot no more after the acknowledgement until the `SA_VALID` token is taken. |
| `irx_replay_lanes*` | SA indices within the table. Only the first lane closes the frame open at the stage, with that frame's SA and replay flag, and the open frame stays the same from beat to beat until it is closed. |
| `irx_replay_chan_*` | SA indices within the table and channels below `NUM_CHAN`. Only the first lane closes a frame, which is the open frame of the beat's channel, with its SA and replay flag. The open frame of a channel stays the same from beat to beat until a beat of that channel closes it. SAs are not tied to channels, so a token of one channel can name the SA of the other channel's open frame, which the key store never sends. |

The response proof measures from the cycle in which the slot has no frame in
flight, the acknowledgement has come, and the engine's H powers are ready
(`calc_done_reg`). Key expansion and the H powers take a fixed time from the
command (the installs of `install_large` complete 151 to 162 cycles after
the command). That time is not part of the proof, because a proof from the
command needs more than 150 steps, which no engine reached in the time
allowed.

### Induction invariants

k-induction needs a few invariants that tie the harness to the unit's state.
They are asserted like the rules, so a wrong one fails the proof. Both units
read their table a stage ahead and bring the read up to date from the stage
behind, so the main invariant of each says that a lane of the watched SA
starts from the table row with the pending write applied. Without it, a
stall of any length holds a stale read and no depth of induction closes.

| Proof | Internal signals used |
|---|---|
| `tx_sa_*` | `entry_reg` of the register files `u_state` (nextPN and the exhausted flag), `u_in_use`, `u_protect` and `u_policy`, `pol_tok_reg`, `rd_valid_reg`, `rd_tok_reg`, `rd_secy_reg`, `rd_pol_reg`, `al_valid_reg`, `al_tok_reg`, `al_secy_reg`, `al_pol_reg`, `al_sa`, `al_pn_reg`, `al_in_use_reg`, `al_exhausted_reg`, and the forwarding registers `fw_alloc_reg`, `fw_sa_reg`, `fw_pn_reg`, `fw_exhausted_reg`, `fw_tok_reg`, `fw_tok_setpn_reg`, `fw_tok_sa_reg`, `fw_tok_pn_reg` |
| `key_store_*` | `gen_dir[*].count_reg`, `sel_valid_reg`, `sel_sa_reg`, `ret_valid_reg`, `ret_sa_reg`, `wr_en_dir`, `wr_addr_dir`, and the engine's `state_reg`, `slot_reg`, `op_reg`, `calc_done_reg` |
| `irx_replay_lanes*` | `u_low_table.entry_reg`, `u_next_table.entry_reg`, `eval_valid`, `eval_open`, `eval_replay`, `eval_check`, `eval_icv_ok`, `eval_in_err`, `eval_late`, `eval_sa`, `eval_open_sa`, `eval_open_replay`, `eval_tok_reg`, `eval_tok_sa_reg`, `base_state`, `wb_write_reg`, `wb_sa_reg`, `wb_state_reg`, `wb_tok_reg`, `wb_tok_sa_reg`, `wb_tok_set_next_reg`, `wb_tok_pn_reg` |
| `irx_replay_chan_*` | As `irx_replay_lanes*`, and `eval_tok_pn_reg`, `eval_tok_set_next_reg`, `eval_tok_chan`, `eval_chan`, `park_next_set_reg`, `park_next_reg` |
| `etx_input_order`, `etx_input_once` | `pool_reg` (tag, start, live, cut and sub-beat fields), `pool_chan_reg`, `pool_valid_reg`, `pool_done_reg`, `older_reg`, `cur_reg`, `sub_reg`, `sub_next_reg`, `occ_reg`, `credit_reg`, `pend_tok_reg`, `cap_valid_reg`, `cap_beat_reg`, `cap_bus_reg`, `cap_chan_reg`, `mark_valid_reg`, `mark_bus_reg`, `mark_chan_reg`, `mark_live_reg`, `mark_cut_reg`, `split_valid_reg`, `split_entry_reg`, `split_chan_reg` |
| `etx_input_token` | In `g_tokens.u_tok_queue`: `taken_reg`, `left_reg`, `queue_reg`, `wr_ptr_reg`, `rd_ptr_reg`, `count_reg`, `occ_reg`, `credit`, `cap_valid_reg`, `cap_tok_reg`, `cap_chan_reg` |

When a unit is rewritten, these names are the part of a harness that you
update. The rules themselves use only ports.

### Egress input stage

The four `etx_input_*` proofs run `orb_etx_input` with its token queue in the
channelized mode (`chan_en` high) at `NUM_SEG` 2, `MAX_SOF` 1 and
`NUM_CHAN` 2. The pool keeps its nine entries and each token queue its four
places, so the pool still fills. Two channels are enough because the pool
and the queues compare channel numbers only for equality and every rule
concerns one channel, or one channel against any other. Four channels were
tried first, and bounded runs of them reached only 15 steps in five minutes.

The harness tags each beat with a 5-bit count of its channel's accepted beats
(`s_etx_data[4:0]`) and each token with a count of its channel's tokens
(`tok[20:16]`), and it reads the output register in the cycle after `adv`.

| Proof | Method | Rule | Assertions |
|---|---|---|---|
| `etx_input_order` | k-induction, depth 1 | Every sub-beat on the output comes from the oldest beat of its channel that has not left, and the sub-beats of one beat go from its first segment to its last | `out_tag` equals the channel's next tag, the lowest live segment is not below the previous sub-beat's highest |
| `etx_input_once` | k-induction, depth 1 | Every beat leaves once, with its last sub-beat, none skipped or repeated | A leaving beat carries the next tag of its channel, and its channel has a beat outstanding |
| `etx_input_token` | k-induction, depth 1 | Every token leaves once, in order, after exactly the beats of its channel accepted up to and including its own cycle | The token's tag is the channel's next, and the channel's beats left equal the token's mark |
| `etx_input_live` | bounded from reset, 25 steps | The first sub-beat of a beat is on the output at most 14 cycles after the beat becomes releasable while `adv` stays high, plus one cycle for every later sub-beat of another beat and every cycle after the first in which its channel is held for a second due token (`doc/internals.rst`, Egress front) | The watched beat's wait count stays at or below 14 plus its allowance |
| `etx_input_live_large` | bounded from reset, 26 steps | As `etx_input_live`, at `NUM_SEG` 8 and `MAX_SOF` 2 | As `etx_input_live` |

A beat is releasable, as the harness computes it from the bus, in the cycle it
is accepted when every start in it ends or is cut inside the beat or has 64
bytes to the end of the beat, and otherwise in the cycle the next beat of its
channel is accepted. The liveness proof watches one beat chosen freely by the
solver (`watch_pick`) and marks it with `s_etx_data[5]`. It counts the
cycles from the release to the first sub-beat of the watched beat on the
output, as the document and the unit testbench do. Meanwhile it counts the
later sub-beats of other beats on the output and the cycles in which
`tok_hold` of the watched channel is set, which give the allowance. Its cover
reaches the watched beat leaving while the other channel's newest beat waits
for a next beat that does not come, which is the case of a channel stopped in
mid-frame.

The harness assumes only the following. Channels are below `NUM_CHAN`, every
offered token has `ORB_T_VALID` set, data bits above the tag and the mark are
zero, and token bits other than the valid bit, the tag and the channel are
zero. The liveness proof also holds `adv` high in every cycle. `init_busy`,
`s_etx_valid`, the segment flags, `empty`, `err` and `tok_valid` are free.

The rules read the ports and three internal signals, `head_on` (a sub-beat
is presented), `pop` (its last sub-beat) and, through them, the output
register that they load. A repeated sub-beat and the next sub-beat of one beat look
alike at the ports, so `pop` marks the last sub-beat. The liveness proofs also
read `tok_hold`.

#### Induction

The order, once and token proofs close by k-induction at depth 1 with
`smtbmc bitwuzla`. The harness states invariants (`INVARIANTS=1`) that tie
its counts to the unit's state. They are asserted on the present state, while
the rules are asserted on the cycle before, and they count a beat or token on
the output register as gone already. The order and once proofs assert the pool
invariants and the token proof the token invariants, because the token rule
depends on the pool only through `pop` and its channel.

| Group | Invariant |
|---|---|
| Pool | The beats of a channel accepted and not gone equal its valid pool entries plus its beats in the capture, marking and split stages, whose tags are the channel's newest in order |
| Pool | The rank of a valid entry (its tag less the channel's beats gone) equals the number of valid entries of its channel marked older in `older_reg` |
| Pool | Of two valid entries exactly one is older, and within a channel the older has the lower rank. An entry whose start still waits for the channel's next beat (`pool_done_reg` low) is the newest of its channel |
| Pool | `occ_reg` counts the pool entries and the stages ahead, at most nine, and at most eight while `credit_reg` is set |
| Pool | While a beat is part way out (`sub_reg` not 0), `cur_reg` selects exactly one valid entry, of rank 0 and of the channel on the output register, and `sub_reg` is at most its last sub-beat |
| Pool | The sub-beat numbers of every entry rise with the segment, a cut start opens a new sub-beat, and no sub-beat before the last is empty. The segments of the current beat still to leave lie at or above the last segment shown |
| Token | `taken_reg` equals the harness count of accepted beats and `left_reg` its count of beats gone |
| Token | The queue's `occ_reg` is `count_reg` plus the token in its capture register, at most four and at most three with credit, and the write pointer is the read pointer plus `count_reg` |
| Token | The queued tokens of a channel carry its next tags in order, its channel and the valid bit, and the mark the harness recorded when the token was taken |

The rank is stated as a count of older entries, and not as a value below the
channel's entry count, so that the solver finds the oldest entry of a channel
without a counting argument over the nine entries. For induction the flip-flops
are split to the bits that are read, instead of the full techmap of the other
tasks, because Yosys took over a minute to map the token invariants.

#### Results

The order, once and token proofs closed by induction on the RTL of this
version, run one at a time with `run_formal.py proofs` on commit `d1805d5`
at a load of 12 to 15 on 8 cores. Their planted faults were each caught from
reset within 11 s. The times include Yosys, which takes about 10 s. The
two bounded rows were timed in the runs given at the end of this section.

| Proof | Method | Result | Time |
|---|---|---|---|
| `etx_input_order` | k-induction, depth 1, `smtbmc bitwuzla` | PASS | 145 s |
| `etx_input_once` | k-induction, depth 1, `smtbmc bitwuzla` | PASS | 144 s |
| `etx_input_token` | k-induction, depth 1, `smtbmc bitwuzla` | PASS | 20 s |
| `etx_input_live` | bounded from reset, 25 steps, `abc bmc3` | PASS | 94 s |
| `etx_input_live_large` | bounded from reset, 26 steps, `abc bmc3` | PASS | 130 s |

In every run of the order and once proofs at loads of 12 to 18, with these
invariants or a form that left the sub-beat invariants out of the once proof,
each took 125 s to 194 s. They stayed inside the 300 s of a CI run with a margin
of about a factor of 1.5 only, and are now in the long class (above). On an earlier form of the invariants, Yices
took longer than Bitwuzla and Boolector gave no answer within ten minutes.

The first liveness rule gave 14 cycles from the release to the last sub-beat
of the beat, with no allowance. Its bounded run from reset (`live_bmc`) found
a beat of channel 0 that is releasable at its acceptance in step 5 and whose
last sub-beat is on the output only in step 20, 15 cycles later. Read against
the RTL, the trace shows three causes:

| Cause | Steps | Verdict |
|---|---|---|
| The harness counted to the last sub-beat, while `doc/internals.rst` and the unit testbench count to the first. The watched beat leaves in three sub-beats (two one-segment frames, the first of which cuts the open frame), and its first is on the output in step 18, 13 cycles after the release | 17 to 19 | Harness fault, fixed |
| An older beat of its own channel and a beat of channel 1 leave in two sub-beats each | 9 to 10, 15 to 16 | Legitimate. At two segments and `MAX_SOF` 1 every beat with two starts or two ends splits, which the large build does only for frames under 49 bytes and for cuts, but there it does the same |
| Three tokens of channel 0 fall due together in step 11, so the channel is held until two have left (steps 11 and 15). The turn is channel 1's in step 12, and beats of channel 1 start with due tokens of their own in steps 13 and 14, whose tokens go first | 11 to 15 | Legitimate, and the same at eight segments |

With the count to the first sub-beat and no allowance, the bounded runs fail
at both sizes, which settles the 14 cycles of the large build: two older
entries of 16-byte frames that leave in six and five sub-beats give a wait
of 15 at step 20 at eight segments. With an allowance for later sub-beats
only, both sizes fail at step 23 in the same way. At eight segments channel 1
has four tokens due and is held from step 12 to step 20 while beats of
channel 0 start with tokens of their own, so its beat is on the output 15
cycles after its release, although the stage had sent no later sub-beat. The rule of `doc/internals.rst` is
therefore 14 cycles plus one for every later sub-beat of another entry and
one for every hold cycle after the first. The 14 cycles are five through the
stage, one for each of the at most eight entries ahead and one of hold.

This rule holds in the bounded runs of `etx_input_live` (two segments, 25
steps) and `etx_input_live_large` (eight segments, 26 steps), which are `ci`
rows because they finish within 300 s. A counterexample needs at least 15
cycles after the release, so 25 steps cover a watched beat accepted up to
step 9 with up to seven beats ahead of it, not a pool filled from any state.
Longer bounded runs of the same rule at eight segments, stopped after 40
minutes, had no counterexample to 27 steps at two channels and to 25 steps at
four channels, the channel count of the large build. The rule is not proved by
induction, and neither the length of a hold nor the release bound without the
allowance has a figure. A hold ends only when the
other channels leave a token slot free, so its length depends on their token
traffic, and at the unit's ports it has no limit. In a directed simulation of
the large build, channels 0 and 1 send beats in turn and a token in every
cycle, each for the channel whose beat comes next, so that every starting beat
has a due token of its own channel. Channel 3, held with two tokens due, then
stays held for as long as the stream lasts, and its beat left 186 cycles after
its release when the stream stopped after 200 cycles. One channel alone
cannot do this, because its four token places break the stream every few
cycles. In the engine the register block offers an egress commit token at
most in every other cycle (one write per two cycles in `orb_regs_commit`), and
the key store's tokens come only with installs, so the engine cannot keep
such a stream up. That is read from the RTL and not shown by a test.

With `run_formal.py proofs`, two runs at a time at a load of about 9 on 8
cores, `etx_input_live` passed in 94 s and `etx_input_live_large` in 130 s.
The planted fault of both rows makes every beat wait for its channel's next
beat, and `run_formal.py faults` caught it from reset in 9 s and 16 s.

## Planted faults

Every row of `faults.tsv` is a deliberate test bug. It is planted in a copy of
the unit under `build/formal/`, never in `rtl/`, to show that its proof can
fail. The copy runs the bounded (`_bmc`) task of the proof, which has to end
with a counterexample from reset. The transmit SA, replay and egress input
bounded tasks leave the induction invariants out, so their counterexample is
on a rule. The
response fault only shows once key expansion has ended, more than 150 cycles
after reset, so that row runs the induction task and counts a failed induction
step on the fault's assertion.

| Proof | Planted fault (deliberate test bug) | File |
|---|---|---|
| `tx_sa_issue_pn32` | Two starts of one SA in a beat take the same PN | `rtl/orb_tx_sa.v` |
| `tx_sa_issue_pn64` | An XPN SA goes on past PN 2^64-1 | `rtl/orb_tx_sa.v` |
| `tx_sa_read_pn32` | `nextPN` steps back after an allocation | `rtl/orb_tx_sa.v` |
| `tx_sa_read_pn64` | `nextPN` steps back after an allocation | `rtl/orb_tx_sa.v` |
| `key_store_write` | The engine writes once the settle time ends, without waiting for the drain | `rtl/orb_install_engine.v` |
| `key_store_response` | A 256-bit install never leaves the write state | `rtl/orb_install_engine.v` |
| `irx_replay_lanes2` | A frame with an input error still updates the replay state | `rtl/orb_irx_replay.v` |
| `irx_replay_lanes1` | `lowestPN` follows `nextPN` minus the window even when that is lower | `rtl/orb_irx_replay.v` |
| `irx_replay_chan_lanes1` | A frame end of one channel also clears the parked token of the other | `rtl/orb_irx_replay.v` |
| `irx_replay_chan_lanes2` | A token is placed by the open frame of the beat's channel instead of its own | `rtl/orb_irx_replay.v` |
| `etx_input_order` | The youngest releasable beat leaves first | `rtl/orb_etx_input.v` |
| `etx_input_once` | A beat stays in the pool after its last sub-beat | `rtl/orb_etx_input.v` |
| `etx_input_token` | A token is due one beat of its channel early | `rtl/orb_etx_tok_queue.v` |
| `etx_input_live` | A beat waits for its channel's next beat even when every start in it has 64 bytes | `rtl/orb_etx_input.v` |
| `etx_input_live_large` | As `etx_input_live` | `rtl/orb_etx_input.v` |

A fault row names its line by its full text. If the line is gone or appears
more than once after a redesign, the row fails and has to be redrawn.

## Concurrent assertions

Each rule is also written as concurrent SVA in a checker bound to its unit,
for simulation. The checkers are kept with the other bound checkers in
`dv/checkers/`:

| Checker | Unit | Tests it runs in |
|---|---|---|
| `orb_tx_sa_pn_sva.sv` | `orb_tx_sa` | `etx_tx_sa_l`, `etx_tx_sa_s` |
| `orb_key_store_interlock_sva.sv` | `orb_key_store` | `install_*` |
| `orb_irx_replay_update_sva.sv` | `orb_irx_replay` | `irx_validator_*` |
| `orb_etx_input_checker.sv` | `orb_etx_input` | `etx_input_*` |

The unit testbenches compile the checkers with their sources, so every run
of those tests in `make test` checks the rules, in both builds.
`run_sva.sh` builds the three large-build tests on their own, in their own
directories under `build/formal/sva/`, and runs them.

The input stage checker states the order, once and token rules with the
channel's history of beats and token marks. `a_sub_order` checks every
sub-beat, `a_order` every leaving beat and `a_token_after` and `a_beat_after`
the tokens. With the youngest-first fault of `faults.tsv` planted in a copy
of `orb_etx_input.v`, `etx_input_l_cuts` stops on `a_sub_order`.
`a_release_bound` is the twin of `etx_input_live`. It keeps the release cycle
of every beat from the bus, as the harness does, and checks the first
sub-beat of each beat whose wait saw `adv` high throughout against 14 cycles
plus the later sub-beats of other beats and the hold cycles of its channel
after the first. It runs in every large-build test of `etx_input.list`, which
all pass with it. With the fault of the `etx_input_live` row planted in a
copy of the unit, it stopped `etx_input_l_stop_mid_frame` (16 cycles against
14 allowed) and `etx_input_l_saturated` (19 against 14), after the
testbench's own order check had already reported the fault.

On the merged design, `run_sva.sh` ends `3 passed, 0 failed`. The replay
checker follows the evaluate and write-back stages in the same way as the
proof, and it stops `irx_validator_mixed_l` when the input-error fault of
`faults.tsv` is planted in a copy of the unit.

The replay checker also keeps the reference park per channel of
`irx_replay_chan_*`, so the channel tests of `irx_validator_*` check the
per-channel rules on the validator's own traffic. Each property of the proof
has a twin there.

| Property of `irx_replay_chan_*` | Assertion |
|---|---|
| The park of each channel is set and cleared as the reference | `a_park_own_channel` |
| A parked token is for the open frame of its own channel | `a_park_open_frame` |
| The parked `lowestPN` is the channel's last parked token | `a_park_own_value` |
| A release leaves the SA at or above the parked values | `a_park_release` |
| The table moves for a parked token only at its release | `a_move_cause_park` |
| The table falls only for an applied or released token | `a_no_fall_park` |

Every `irx_validator_*` test passes with these assertions in both builds.
Each of them fired in `irx_validator_chan_lowpn_pn32_l` (four channels) with
one of these faults planted in a copy of the unit, each run past its first
failure to count every assertion that fired.

| Planted fault | Assertions that fired |
|---|---|
| A frame end of one channel also clears the park of the other (fault row of `irx_replay_chan_lanes1`) | `a_park_own_channel`, `a_park_release` |
| A token is placed by the open frame of the beat's channel (fault row of `irx_replay_chan_lanes2`) | `a_park_own_channel`, `a_park_own_value`, `a_park_release`, `a_move_cause_park`, `a_no_fall_park` |
| A parked token writes the park registers of every channel | `a_park_open_frame`, `a_park_own_value`, `a_park_release`, and the older `a_move_cause` and `a_no_fall` |
| The park takes the token's `nextPN` as its `lowestPN` | `a_park_own_value` |
| A frame end releases the park of the token's channel instead of its own | `a_park_release` |
| A token that parks is also applied at once | `a_move_cause_park`, `a_no_fall_park` |

The last four faults also fail the bounded task of `irx_replay_chan_lanes1`
when planted by hand, on the release rule, the park rules or the table rule.
