# Oribi-MACsec

Oribi-MACsec is an IEEE 802.1AE MACsec engine for one Ethernet port, placed
between the MAC and the MAC client. It encrypts egress frames and validates
ingress frames at line rate and cut-through, with GCM-AES-128, GCM-AES-256,
GCM-AES-XPN-128 and GCM-AES-XPN-256, and rolls keys over without a hit
under traffic. A software MKA agent programs it through AXI4-Lite.

| Build | Wrapper | Bus | Frame starts per beat | SecYs (transmit SCs) | Receive SCs | Rules |
|---|---|---|---|---|---|---|
| Large (400GbE) | `orb_macsec_400g` | 8 x 128 bits | 2 | 64 | 128 | 64 |
| Small (100GbE) | `orb_macsec_100g` | 2 x 128 bits | 1 | 16 | 32 | 16 |

Both builds target one 400 MHz clock on ASAP7. This is release 1.1: release
1.0 with the channelized mode of the large build added. Measured results
give the commit of every figure, and Known issues lists what it misses and
what has not been run on the RTL of this version.

## Features

- Egress: a ternary classifier (64 rules in the large build, 16 in the
  small) on DA, SA, EtherType, outer VLAN ID and priority selects a SecY,
  bypass or drop for up to two frame starts per beat. EAPOL (EtherType
  0x888E) bypasses. Each SecY sends with or without an SCI, with
  confidentiality offset 0, 30 or 50 or integrity only, and stops at PN
  exhaustion, with a per-SA PN threshold interrupt.
- Ingress: the SCI of the SecTAG (or the one that ES or `PORT_IMPLICIT_SCI`
  gives a frame without one) selects one of 128 or 32 receive SCs, and
  untagged frames follow the default SecY's policy. validateFrames
  Disabled, Check and Strict, replay protection with a window, and XPN PN
  recovery from `lowestPN`, as in IEEE 802.1AE-2018 clause 10.6. A frame
  that fails is discarded or passed as its mode says, and the outcome is
  counted.
- Keys: an install engine per direction expands each key and computes its
  hash subkey powers, and a slot is written only after the frames that use
  it have left. A commit of an AN, `lowestPN`, rule, SecY policy or port
  setting takes effect between frames, so a rollover loses no frame.
- Statistics: the SecY, transmit SC and SA, and receive SC and SA counters
  of IEEE 802.1AE-2018 clause 10.7, 64 bits each, saturating and cleared on
  read, through a latched `STAT_LO`/`STAT_HI` pair.
- Host: AXI4-Lite registers with staged writes and commit tokens, and a
  level interrupt (`doc/interface.rst`, Registers).
- Channelized mode (large build, `chan_mode` high in reset): four 100GbE
  channels share the 1,024-bit buses per beat, named by `s_etx_chan`,
  `s_irx_chan`, `m_etx_chan` and `m_irx_chan`. Each channel has its own
  part of the SecYs, SAs, receive SCs and rules, its own port settings and
  commit rule, and its own pending install and receive SC commit, and a
  channel stopped in mid-frame holds only its own beats and commits
  (`doc/interface.rst`, Channelized mode). Frames, counters, rollovers and
  `lowestPN` commits of four interleaved channels match the model in the
  tests of `tb_chan.list`.
- Ingress frames finished with their beat: a frame whose output ends in a
  beat takes its verdict, counters and replay update with that beat, from
  the first two segments of the channel's next beat, so no beat waits for a
  later beat of its channel and every `m_irx` beat holds the segments of
  one `s_irx` beat (`doc/internals.rst`, Frames finished with the beat).

A frame enters and leaves on a segmented bus of 128-bit segments, cut
through, with at most 96 cycles from its first segment in to its first
segment out.

## Block diagram

```
             +-------------------------------- orb_macsec --------------------------------+
  s_etx ---> | etx input -> classifier -> tx_sa -> framer -> gcm_core -> tail/ICV -> skid | ---> m_etx
             |                               |           (AES farm, GHASH)             |
             |          key_store (keys, H powers, in-flight counts, install engines)    |
             |                               |                                           |
  s_irx ---> | irx input -> parser/SC CAM -> pre-check -> gcm_core -> validator -> skid   | ---> m_irx
             |                                                                           |
  AXI4-Lite->| regs (staging, commit tokens, interrupts)      stats (banked counters)    | ---> irq
             +---------------------------------------------------------------------------+
```

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, bus rules, frame formats, processing rules, register map |
| `doc/internals.rst` | Interfaces between the units |
| `doc/models.rst` | The Rumur models of the replay pipeline and the slot interlock |
| `doc/design_review.rst` | Review findings, fixes and covering tests |
| `sw/orb_macsec_regs.h` | C register header, generated from `rtl/orb_macsec_defs.vh` |

## Running

CI runs one command:

    make ci

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(Yosys `read_slang` of both builds, failing on any latch, loop, undriven or
multiply driven net), the tests of every list in `dv/lists/` except
`long.list` in their coverage build with the coverage checks
(`make coverage`, see Code coverage), the mutants of the units listed in
`dv/mutants/enabled.tsv` and `make formal` (the SymbiYosys proofs and their
planted faults, `dv/formal/README.md`). It ends with a line `N passed, N failed, N skipped`
(a mutant is never skipped: each is killed by its test, equivalent by a
recorded eqy or sby run, or waived in `dv/mutants/waivers.tsv`). A test named
in `dv/lists/known_failures.tsv` still runs, and its failure prints a `SKIP`
line with the reason and counts as skipped, while its pass fails the run,
so the list is kept to the tests that fail today. Each entry is a line of
Known issues.
`.ci/run` installs what it needs and calls it.

Every Verilator test starts from a random initial state that its seed name
sets (`--x-initial unique` and `+verilator+rand+reset+2`), so a pass does
not rest on flip-flops that power up at zero. The tests of one list share build folders and run in order. Lists run in
parallel, longest first by the `# minutes` line of each list, which gives its
run time in the coverage build. `make test` runs the same lists without
coverage, at most one per core and one per 3 GB of memory. CI runs lint and
elaboration beside the tests, and the proofs alone after the mutants. Runs
too long for CI (the 20,000-event reconfiguration runs, the back-to-back
pairs, most performance runs and the GCM length sweeps to 9,248 bytes) are
in `dv/lists/long.list`, and the two-lane replay proof runs with
`dv/formal/run_formal.py long`.

A full `.ci/run` of commit `bb3cf82`, with the RTL and tests of this
version, from a fresh clone with an empty HOME on a machine with 8 cores and
24 GB, took 2,754 s (45 min 54 s) of wall time and 210 minutes of processor
time (12,033 s user and 582 s system), as measured by
`/usr/bin/time -v .ci/run`, with a peak of 6.5 GB in one process. It ended
with 476 passed and 0 failed. The tests in their coverage build and the
static checks took 2,313 s. For its first 21 minutes one block layout ran
beside it on two threads, and nothing else ran on the machine. The
coverage trees drop each list's objects when the list ends, and the disk in
use rose by at most 5 GB during the run. CI prints the machine's cores, free
memory and free disk at its start and stops when under 10 GB are free.

Outside CI, `make model` checks the Rumur models, `make synth` synthesizes
both build tops bottom-up and times them whole, `scripts/run_synth.sh`
synthesizes and times one block, `make pnr` lays out the blocks of
`syn/blocks.tsv` (`syn/README.md`), and
`scripts/run_tests.sh dv/lists/long.list` runs the long runs.

## Measured results

Each figure names the test (an entry of `dv/lists/`, run by `make test`, or
of `dv/lists/long.list`) or the make target that measured it, and the commit
it was measured on. The RTL of this version is that of commit `9116ff8`, and
`rtl/` has not changed since. The figures of `make test` entries, the mutants,
the proofs and the coverage come from a full `.ci/run` of commit `7853d9e`,
and those of `long.list` from `scripts/run_tests.sh` on commit `add341c`,
both with the RTL of this version and the testbench that checks every
install. All 27 entries of `long.list` passed on that commit. The later
`.ci/run` of commit `bb3cf82` (Running) passed every entry again with the
same counts of killed, equivalent and waived mutants, proofs, planted
faults, covered units and cover bins; the test figures of the table were
not read again from its logs. `make synth` and `make pnr` give the commit of
each figure in their rows. `make model` was last run on commit `b66c8fa`; the Rumur models
have not changed since, but they model the replay pipeline and the input
stage, not this RTL.

| Figure | Target | Large build | Small build | Measured by |
|---|---|---|---|---|
| First-segment latency, egress, output never held | 96 cycles | 69 idle, 64 to 77 saturated | 74 idle, 68 to 78 saturated | `tb_smoke_400g`, `tb_smoke_100g`, `tb_perf_*` |
| First-segment latency, ingress, output never held | 96 cycles | 59 idle, 58 saturated | 58 idle, 58 saturated | `tb_smoke_400g`, `tb_smoke_100g`, `tb_perf_*` |
| Egress output segment use at the egress top, 64, 65, 1,518, 9,216 bytes and mix | at least 98% | 100, 100, 99.79, 100, 99.82% | 100, 99.93, 99.97, 100, 99.96% | `etx_top_l_sat*`, `etx_top_s_sat*` |
| Egress output segment use, framer alone, same sizes | at least 98% | 100% | 100% | `etx_framer_l_sat*`, `etx_framer_s_sat*` |
| `s_irx_ready` low at the ingress top under saturated XPN-256, SA changing every frame, same sizes | never | 0 beats | 0 beats | `irx_top_sat*_l`, `irx_top_mix_l`, `irx_top_sat*_s`, `irx_top_mix_s` |
| `s_irx_ready` low during 12 rollovers under saturated 64-byte ingress | never | 0 beats | 0 beats | `tb_rollover_400g`, `tb_rollover_long_100g` |
| Key install, from the `CMD` write, output of its direction not held | 600 cycles | 162 alone, 278 for the second of two written back to back under saturated traffic | 161 alone, 275 for the second of two | `tb_tokens_*`, `tb_smoke_*`, `tb_perf_*`, `tb_rollover_*`, `tb_pair_long_*`; every top-level test checks each install against 600 cycles plus the held cycles of its output |
| Commit or install seen in the `SA_STATE` snapshot | 100 cycles | 14 to 71 | 14 to 71 | `tb_tokens_400g`, `tb_tokens_100g` |
| Reconfiguration events under saturated traffic, no frame lost, duplicated or different from the model | 20,000 per build | 20,000 (two seeds), 5,824 installs of at most 165 cycles with both outputs held one cycle in ten | 20,000 (two seeds), 5,846 installs of at most 166 cycles | `tb_random_long_*`, `tb_random_second_*` (`long.list`) |
| The same in the channelized mode, events spread over the four channels | 20,000 per seed | 20,000 on each of two seeds: 5,640 installs of at most 175 cycles for `chan_reconfig_long_run` and 5,768 installs of at most 307 cycles for `chan_reconfig_second_seed`, with both outputs held one cycle in ten | | `tb_chan_random_long`, `tb_chan_random_second` (`long.list`) |
| Frames through two engines back to back with mirrored keys, one install per 40 frames | every frame compared | 20,000 of 20,000, 506 installs of at most 162 cycles | 20,000 of 20,000, 506 installs of at most 165 cycles | `tb_pair_long_400g`, `tb_pair_long_100g` (`long.list`) |
| The same in the channelized mode, four channels in all three orders | every frame compared | 20,000 of 20,000, 512 installs of at most 108 cycles | | `tb_chan_pair_long` (`long.list`) |
| Frames of all four suites built by the model and opened by scapy's MACsec layer | every frame agrees | 912 of 912 | | `tb_scapy` |
| Egress frames of all four suites dissected by tshark | every frame as expected | 32 of 32 | 32 of 32 | `tb_tshark_400g`, `tb_tshark_100g` (the latter in `long.list`) |
| Worst setup slack of the build top, stitched bottom-up netlist, slow corner | 0 ps or more | +174.9 ps in `u_irx` (the input stage's ICV gather), every other unit +511.8 ps or more, 6,914,212 cells, timed unit by unit because the whole top needs about 20 GB | +766.3 ps, 2,058,992 cells, timed whole | `make synth` on commit `7853d9e` (`syn/README.md`, Results of the release RTL) |
| Area that the channelized mode added to the large build, slow-corner cells and RAM macros | given | 112,175.3 um^2 (11.8 %) more than release 1.0: 1,065,159.2 against 952,983.9 um^2, 905,308 more cells, 104,875 more flip-flops | | `scripts/synth_top.sh large` cell count of both versions (`syn/README.md`, Results of the channelized RTL) |
| Blocks laid out at 2,500 ps with every check passed | every block | On the RTL of this version 25 blocks pass, with the netlist tests of the small parser, classifier, install engine and front buffer and of the large register block. They are every block whose RTL changed since its last passing layout (the four-channel large ingress input stage and install engine through their one-channel rows) except the small key store control (out of memory in detailed routing) and the large output buffer (no reduced size). The blocks whose RTL has not changed keep their rows of the channelized RTL or of release 1.0 | | `make pnr` (`syn/README.md`, Layouts of the release RTL) |
| Mutants (one-line faults planted in copies of the RTL) | each killed, equivalent or waived with a reason, at most two waived | 30 killed, 2 equivalent by proof (M01, M33), 2 waived (M22, M24) of 34 rows, eight of them (M36 to M45 but M41 and M42) drawn on the lines of the channelized mode | | `make mutants` in the `.ci/run` of commit `7853d9e` (`dv/mutants/README.md`) |
| Proofs and planted faults | all pass | 15 proofs and 20 planted faults passed, 0 failed, in the `.ci/run` of commit `7853d9e`, among them the ingress release wait to 24 steps with a token offered in any cycle. Of the `long` rows, `irx_input_token_wait` (40 steps) passed on the formal harness of this version, `etx_input_order` and `etx_input_once` by induction on commit `ce59d74`, whose egress input-stage RTL is that of this version, and `irx_replay_lanes2` and `irx_replay_chan_lanes2` on earlier replay RTL, not on this version | | `make formal`, `dv/formal/run_formal.py long` |
| Protocol models | no error, within five minutes each | `orb_replay` with one channel 2,102,114 states (136 s) and with two channels 3,177,373 states (176 s), `orb_interlock` 407,994 states (10 s), `orb_chan_input` 105,308 states (132 s), no error, on two threads beside other builds | | `make model` on commit `b66c8fa` (`doc/models.rst`) |
| Line and branch coverage of every RTL unit, waived points left out | 90% of lines and 90% of branches | 51 of 51 units at or above 90%, all but four at 100% | 51 of 51 units at or above 90%, all but three at 100% | coverage data of the `.ci/run` of commit `7853d9e` (tables in Code coverage) |
| Cover bins of the test plan | each bin hit or ruled out by the specification | 399 of 414 hit, 15 ruled out | 310 of 414 hit, 104 ruled out (the bins of the channelized mode among them) | the `.ci/run` of commit `7853d9e` (`dv/tb/README.rst`, Functional coverage) |

The latency target applies to a link whose output is not held. The runs that
hold an output (`tb_random_*` one cycle in ten, `tb_rollover_*` with egress
ready 60% of the time) count the held cycles in their latency and are not
compared with it.

Through the whole top with GCM-AES-XPN-256, confidentiality, an SCI in every
SecTAG and the SA changing every frame, under saturated load (`tb_perf_*`;
the 1,518-byte small-build and 64-byte large-build runs are in `make test`,
the others in `long.list`), every frame and counter matched the model:

| Size (bytes) | Frames | Egress segment use, large / small | `s_irx_ready` low, large / small | Latency egress / ingress, large | Latency egress / ingress, small |
|---|---|---|---|---|---|
| 64 | 400 | 100.00% / 100.00% | 0 / 0 | 77 / 58 | 78 / 58 |
| 65 | 400 | 100.00% / 99.93% | 0 / 0 | 75 / 58 | 76 / 58 |
| 1,518 | 60 | 99.79% / 99.97% | 0 / 0 | 68 / 58 | 68 / 58 |
| 9,216 | 12 | 100.00% / 100.00% | 0 / 0 | 64 / 58 | 68 / 58 |
| Random mix | 60 | 99.94% / 99.98% | 0 / 0 | 68 / 58 | 69 / 58 |

These runs are short (12 to 400 frames each), so they show the steady state
of one load and not long-term behaviour.

In the channelized mode, with four channels each carrying GCM-AES-XPN-256
frames under four SecYs of its own, the SA changing every frame, and both
outputs never held, every frame and counter matched the model of its channel:

| Figure | Target | Round robin | Random order | Runs of 1 to 8 beats | Measured by |
|---|---|---|---|---|---|
| `s_irx_ready` low, 64 bytes on every channel | never | 0 beats | 0 beats | 0 beats | `tb_chan_perf_64` |
| `s_irx_ready` low, 64, 65, 1,518 and 9,216 bytes on channels 0 to 3 | never | 0 beats | 0 beats | 0 beats | `tb_chan_perf_by_chan` |
| Egress output segment use, 64 bytes | at least 98% | 100.00% | 99.96% | 99.42% | `tb_chan_perf_64` |
| Egress output segment use, sizes by channel | at least 98% | 100.00% | 100.00% | 99.82% | `tb_chan_perf_by_chan` |
| First-segment latency, egress, 64 bytes and sizes by channel | 96 cycles | 75 to 88 | 76 to 90 | 78 to 92 | `tb_chan_perf_64`, `tb_chan_perf_by_chan` |
| First-segment latency, ingress, 64 bytes and sizes by channel | 96 cycles | 57 to 60 | 57 to 60 | 57 to 60 | `tb_chan_perf_64`, `tb_chan_perf_by_chan` |
| `s_irx_ready` low, 65, 1,518, 9,216 bytes and mix on every channel | never | 0 beats | 0 beats | 0 beats | `tb_chan_perf_65`, `_1518`, `_9216`, `_mix` (`long.list`) |
| Egress output segment use, same runs | at least 98% | 99.84 to 100.00% | 99.92 to 100.00% | 99.96 to 100.00% | same |
| First-segment latency, egress and ingress, same runs | 96 cycles | 72 to 89 and 57 to 61 | 70 to 91 and 57 to 61 | 70 to 84 and 57 to 61 | same (`dv/tb/README.rst`, Long runs of the mode) |

The ingress latency is counted from the beat that lets a frame's first beat
proceed (`doc/interface.rst`, Latency of the mode), and every channelized performance run meets it. Beside these, `tb_chan_corners` drives the C5 sequence with
`s_irx_ready` high throughout, `tb_chan_rollover` rolls the keys of all four
channels at once with `s_irx_ready` never low and installs of at most 277
cycles, and `tb_chan_isolation` keeps a channel stopped in mid-frame for
2,000 cycles with an install and a receive SC commit of its own pending while
the installs of the other channels take at most 151 cycles and four installs
of four channels one after another at most 268 cycles. These runs are short
(about 1,200 to 5,300 beats per order).

### Layout

`make pnr` takes each block of `syn/blocks.tsv` through the OpenROAD flow at
2,500 ps and checks it (`syn/README.md`, Layout): router violations, unrouted
nets, setup and hold slack at WC and BC after extraction, reset from X with
the advancing inputs driven high, and the unit test on the routed netlist
where the block has one. Neither build top fits a layout on this machine, so
the 47 blocks are the units of 40,000 cells or less as they are and the
larger units through their parts. The large build's units above 40,000 cells,
the transmit SA state table and the replay tables are laid out at reduced
sizes (the small build's parameters, one channel instead of four, and 32
entries instead of 64 or 128).

41 of the 45 blocks of release 1.0 passed every check on its RTL, and 19
on the channelized RTL before its last changes. On the RTL of this version,
25 blocks have been laid out and pass every check: every block whose RTL
changed since its last passing layout except the small key store control and
the large output buffer (Known issues). Among them are the ingress strip,
which has no register now, in both builds, the egress blocks that carry the
descriptor, six bits wider on this RTL, and the one-channel large ingress
input stage and install engine, which stand for their four-channel sizes,
past the 40,000 cells of a block. The rows of the blocks whose RTL has not
changed stand.
`syn/README.md` gives each block's cells, area, utilization, slack, checks
and wall time.

### Code coverage

CI runs every test in its coverage build. The test step of `make ci` is
`scripts/run_coverage.sh`, which `make coverage` also runs. It runs each
list of `dv/lists/` but `long.list` in its own copy of the tree
(`build/cov/tree/<list>`) with Verilator given `--coverage-line`, and prints
a `PASS` or `FAIL` line for each test, as `make test` does. Two checks
follow, and each counts as one more test:

| Check | Passes when | Report |
|---|---|---|
| `coverage-report` (`scripts/coverage_report.py`) | Every unit of each build has at least 90% of its lines and 90% of its branches hit, over the points that are not waived, and every waiver is valid | `build/cov/report.txt`, tables in `build/cov/report.md` |
| `cover-bins` (`dv/tb/orb_cover_report.py`) | Every cover bin of the test plan is hit in each build by the runs of `tb_400g.list`, `tb_100g.list` and `tb_pair.list`, except the bins in `dv/tb/cover_ruled_out.tsv`, which must stay unhit | `build/cov/cover.txt` |

The lists start longest first by their `# minutes` line, one per core and at
most one per 5 GB of memory, because a top-level testbench build with
coverage takes about 4 GB. `TEST_RESERVE_GB` keeps memory for other work,
and CI keeps 6 GB for elaboration, so a machine with 24 GB runs three lists
at once. `COV_JOBS` sets the count directly. If you give list files as
arguments, the script runs only those lists again and keeps the data of the
others. Both checks always read the data of every list, so they fail until
each list has run. `scripts/coverage_report.py DATA WAIVERS [REPORT]` can
also be run alone on a data folder such as `build/cov/data`.

A test counts for the build that its arguments name (`BUILD=400`,
`BUILD_NAME=small`, `NUM_SEG=8` and the like), and a test that names none
counts for both. Branches are the arms of every `if`, `case` and `?:`.
Verilator places points on procedural code only, so the eight units that hold
nothing but continuous assignments and instances show as "no points"
(`orb_aes_lane`, `orb_aes_sbox`, `orb_etx`, `orb_etx_framer`,
`orb_gf128_mul`, `orb_gf128_reduce`, `orb_macsec` and the build's wrapper).
Tests that simulate no RTL run as usual but leave no coverage data
(`dv/coverage/no_rtl.tsv`).

Lines and branches that cannot be reached are listed in
`dv/coverage/waivers.tsv` with the reason for each. A waiver names the unit,
the text that the waived line begins with after its indentation, and the arm
(`else`, `elsif`, `case` or `cond_then`, as Verilator names its points) when
it waives one kind of point on that line only, or `-` for the whole line. A
line of `*` waives a unit that is not in the build. The report finds each
line by its text when it runs, so a waiver follows its statement when lines
move. The report fails if the text begins no line or more than one line of
the unit, if a waived point is hit, or if a waiver matches no point. Waived
points are counted apart and never as hit, so every percentage below is
taken over the lines or branches that are not waived. The waivers cover the
two fakeram wrappers, which only synthesis instantiates, the default of a
full case in the iterative AES, the constant select of the ingress GCM
core's next-segment hash, and three arms that a neighbouring unit or a
limit of the specification rules out:

- a statistics read answered in its request cycle (`orb_regs`)
- a collect cycle without a bank answer (`orb_stats_dir`)
- a frame of more than 1,023 segments (`orb_ghash_align`)

The tables below come from the coverage data of a full `.ci/run` of commit
`7853d9e`, whose RTL is that of this version, read again by
`scripts/coverage_report.py` with the waivers of this version (the run's own
report failed on the replay waiver, which was then dropped because the
validator's snapshot scenario reaches its arm). Units below 100% are the
install engine in both builds (its state default), in the large build the
input window's move of a late cut frame's `dlast` (lines 207 to 210, which
only the small build can reach), one arm of the input stage's token grant
and one of the GHASH alignment, and in the small build one branch of the
egress packer and one line and branch of the transmit SA. None of these is
waived. The cover bins of the same run are given in `dv/tb/README.rst`
(Functional coverage), and every bin not hit is in
`dv/tb/cover_ruled_out.tsv`.

#### Large build

| Unit | Lines hit/total | Lines % | Lines waived | Branches hit/total | Branches % | Branches waived |
|---|---|---|---|---|---|---|
| `orb_aes_data_pipe.v` | 5/5 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_farm.v` | 331/331 | 100.0% | 0 | 111/111 | 100.0% | 0 |
| `orb_aes_iter.v` | 337/337 | 100.0% | 1 | 282/282 | 100.0% | 1 |
| `orb_aes_key_pipe.v` | 4/4 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_key_round.v` | 16/16 | 100.0% | 0 | 12/12 | 100.0% | 0 |
| `orb_aes_lane.v` | no points | | | | | |
| `orb_aes_round_mix.v` | 31/31 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_aes_round_sub.v` | 8/8 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_aes_sbox.v` | no points | | | | | |
| `orb_aes_sbox_fn.vh` | 58/58 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_copy_reg.v` | 6/6 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_delay.v` | 8/8 | 100.0% | 0 | 5/5 | 100.0% | 0 |
| `orb_etx.v` | no points | | | | | |
| `orb_etx_classifier.v` | 148/148 | 100.0% | 0 | 42/42 | 100.0% | 0 |
| `orb_etx_expand.v` | 199/199 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_etx_framer.v` | no points | | | | | |
| `orb_etx_input.v` | 249/249 | 100.0% | 0 | 116/116 | 100.0% | 0 |
| `orb_etx_pack.v` | 257/257 | 100.0% | 0 | 72/72 | 100.0% | 0 |
| `orb_etx_scan.v` | 247/247 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_etx_tail.v` | 101/101 | 100.0% | 0 | 37/37 | 100.0% | 0 |
| `orb_etx_tok_queue.v` | 89/89 | 100.0% | 0 | 36/36 | 100.0% | 0 |
| `orb_gcm_core.v` | 6/6 | 100.0% | 0 | 3/3 | 100.0% | 1 |
| `orb_gf128_clmul64.v` | 4/4 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_gf128_mul.v` | no points | | | | | |
| `orb_gf128_mul_pipe.v` | 8/8 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_gf128_mul_serial.v` | 41/41 | 100.0% | 0 | 14/14 | 100.0% | 0 |
| `orb_gf128_reduce.v` | no points | | | | | |
| `orb_ghash.v` | 31/31 | 100.0% | 0 | 18/18 | 100.0% | 0 |
| `orb_ghash_align.v` | 382/382 | 100.0% | 0 | 131/132 | 99.2% | 1 |
| `orb_install_engine.v` | 163/165 | 98.8% | 0 | 85/86 | 98.8% | 0 |
| `orb_irx.v` | no points | | | | | |
| `orb_irx_front_buf.v` | 25/25 | 100.0% | 0 | 28/28 | 100.0% | 0 |
| `orb_irx_input.v` | 227/227 | 100.0% | 0 | 83/83 | 100.0% | 0 |
| `orb_irx_input_tok.v` | 83/83 | 100.0% | 0 | 33/34 | 97.1% | 0 |
| `orb_irx_input_window.v` | 158/162 | 97.5% | 0 | 47/49 | 95.9% | 0 |
| `orb_irx_outbuf.v` | 22/22 | 100.0% | 0 | 12/12 | 100.0% | 0 |
| `orb_irx_parser.v` | 267/267 | 100.0% | 0 | 88/88 | 100.0% | 0 |
| `orb_irx_precheck.v` | 173/173 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_irx_replay.v` | 199/199 | 100.0% | 0 | 91/91 | 100.0% | 0 |
| `orb_irx_sc_cam.v` | 59/59 | 100.0% | 0 | 28/28 | 100.0% | 0 |
| `orb_irx_strip.v` | 42/42 | 100.0% | 0 | 17/17 | 100.0% | 0 |
| `orb_irx_validator.v` | 11/11 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_irx_verdict.v` | 111/111 | 100.0% | 0 | 26/26 | 100.0% | 0 |
| `orb_irx_walk.v` | 199/199 | 100.0% | 0 | 61/61 | 100.0% | 0 |
| `orb_key_store.v` | 53/53 | 100.0% | 0 | 16/16 | 100.0% | 0 |
| `orb_macsec.v` | 2/2 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_macsec_400g.v` | no points | | | | | |
| `orb_ram_1r1w.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_1r1w_macro.v` | not in the build | | | | | |
| `orb_ram_sp.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_sp_macro.v` | not in the build | | | | | |
| `orb_regfile.v` | 12/12 | 100.0% | 0 | 7/7 | 100.0% | 0 |
| `orb_regs.v` | 153/153 | 100.0% | 4 | 60/60 | 100.0% | 1 |
| `orb_regs_commit.v` | 123/123 | 100.0% | 0 | 77/77 | 100.0% | 0 |
| `orb_regs_decode.v` | 96/96 | 100.0% | 0 | 55/55 | 100.0% | 0 |
| `orb_regs_stage.v` | 103/103 | 100.0% | 0 | 31/31 | 100.0% | 0 |
| `orb_stats.v` | 36/36 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_bank.v` | 38/38 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_dir.v` | 140/140 | 100.0% | 0 | 71/71 | 100.0% | 1 |
| `orb_sync_fifo.v` | 18/18 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_tx_sa.v` | 265/265 | 100.0% | 0 | 72/72 | 100.0% | 0 |

#### Small build

| Unit | Lines hit/total | Lines % | Lines waived | Branches hit/total | Branches % | Branches waived |
|---|---|---|---|---|---|---|
| `orb_aes_data_pipe.v` | 5/5 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_farm.v` | 331/331 | 100.0% | 0 | 111/111 | 100.0% | 0 |
| `orb_aes_iter.v` | 337/337 | 100.0% | 1 | 282/282 | 100.0% | 1 |
| `orb_aes_key_pipe.v` | 4/4 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_key_round.v` | 16/16 | 100.0% | 0 | 12/12 | 100.0% | 0 |
| `orb_aes_lane.v` | no points | | | | | |
| `orb_aes_round_mix.v` | 31/31 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_aes_round_sub.v` | 8/8 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_aes_sbox.v` | no points | | | | | |
| `orb_aes_sbox_fn.vh` | 58/58 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_copy_reg.v` | 6/6 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_delay.v` | 8/8 | 100.0% | 0 | 5/5 | 100.0% | 0 |
| `orb_etx.v` | no points | | | | | |
| `orb_etx_classifier.v` | 148/148 | 100.0% | 0 | 42/42 | 100.0% | 0 |
| `orb_etx_expand.v` | 199/199 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_etx_framer.v` | no points | | | | | |
| `orb_etx_input.v` | 249/249 | 100.0% | 0 | 116/116 | 100.0% | 0 |
| `orb_etx_pack.v` | 257/257 | 100.0% | 0 | 71/72 | 98.6% | 0 |
| `orb_etx_scan.v` | 247/247 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_etx_tail.v` | 101/101 | 100.0% | 0 | 37/37 | 100.0% | 0 |
| `orb_etx_tok_queue.v` | 89/89 | 100.0% | 0 | 36/36 | 100.0% | 0 |
| `orb_gcm_core.v` | 6/6 | 100.0% | 0 | 3/3 | 100.0% | 1 |
| `orb_gf128_clmul64.v` | 4/4 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_gf128_mul.v` | no points | | | | | |
| `orb_gf128_mul_pipe.v` | 8/8 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_gf128_mul_serial.v` | 41/41 | 100.0% | 0 | 14/14 | 100.0% | 0 |
| `orb_gf128_reduce.v` | no points | | | | | |
| `orb_ghash.v` | 31/31 | 100.0% | 0 | 18/18 | 100.0% | 0 |
| `orb_ghash_align.v` | 382/382 | 100.0% | 0 | 131/132 | 99.2% | 1 |
| `orb_install_engine.v` | 163/165 | 98.8% | 0 | 85/86 | 98.8% | 0 |
| `orb_irx.v` | no points | | | | | |
| `orb_irx_front_buf.v` | 25/25 | 100.0% | 0 | 28/28 | 100.0% | 0 |
| `orb_irx_input.v` | 227/227 | 100.0% | 0 | 83/83 | 100.0% | 0 |
| `orb_irx_input_tok.v` | 83/83 | 100.0% | 0 | 33/34 | 97.1% | 0 |
| `orb_irx_input_window.v` | 162/162 | 100.0% | 0 | 49/49 | 100.0% | 0 |
| `orb_irx_outbuf.v` | 22/22 | 100.0% | 0 | 12/12 | 100.0% | 0 |
| `orb_irx_parser.v` | 267/267 | 100.0% | 0 | 88/88 | 100.0% | 0 |
| `orb_irx_precheck.v` | 173/173 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_irx_replay.v` | 199/199 | 100.0% | 0 | 91/91 | 100.0% | 0 |
| `orb_irx_sc_cam.v` | 59/59 | 100.0% | 0 | 28/28 | 100.0% | 0 |
| `orb_irx_strip.v` | 42/42 | 100.0% | 0 | 17/17 | 100.0% | 0 |
| `orb_irx_validator.v` | 11/11 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_irx_verdict.v` | 111/111 | 100.0% | 0 | 26/26 | 100.0% | 0 |
| `orb_irx_walk.v` | 212/212 | 100.0% | 0 | 69/69 | 100.0% | 0 |
| `orb_key_store.v` | 53/53 | 100.0% | 0 | 16/16 | 100.0% | 0 |
| `orb_macsec.v` | 2/2 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_macsec_100g.v` | no points | | | | | |
| `orb_ram_1r1w.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_1r1w_macro.v` | not in the build | | | | | |
| `orb_ram_sp.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_sp_macro.v` | not in the build | | | | | |
| `orb_regfile.v` | 12/12 | 100.0% | 0 | 7/7 | 100.0% | 0 |
| `orb_regs.v` | 153/153 | 100.0% | 4 | 60/60 | 100.0% | 1 |
| `orb_regs_commit.v` | 123/123 | 100.0% | 0 | 77/77 | 100.0% | 0 |
| `orb_regs_decode.v` | 96/96 | 100.0% | 0 | 55/55 | 100.0% | 0 |
| `orb_regs_stage.v` | 103/103 | 100.0% | 0 | 31/31 | 100.0% | 0 |
| `orb_stats.v` | 36/36 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_bank.v` | 38/38 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_dir.v` | 140/140 | 100.0% | 0 | 71/71 | 100.0% | 1 |
| `orb_sync_fifo.v` | 18/18 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_tx_sa.v` | 264/265 | 99.6% | 0 | 71/72 | 98.6% | 0 |

## Known issues

| Issue | Reason |
|---|---|
| The large validator and replay have no block run of their own | `make synth` times the large build through its units, and in release 1.0 the large `orb_irx_validator` with `orb_irx_replay` met 2,500 ps from its module netlists of that `make synth` run (+543.4 ps, 1,012,166 cells, of which 867,586 in the two replay register files, and +275.5 ps for the replay unit alone). Block runs of the large validator and replay with `scripts/run_synth.sh` stop in ABC on the lowestPN register file (512 entries, five read ports): twice at the time limit (flow speed script, then area script) and once on the out-of-memory killer. Splitting those tables into banks, or moving them to RAM macros, would shrink them. |
| The large `orb_tx_sa` is timed hierarchically only | The flat run of the large `orb_tx_sa` stopped at the 4,500 s limit in ABC again after its tables moved into `orb_regfile` (146,000 gates into ABC). The hierarchical run, with each register file mapped on its own, gives 268,002 cells and +1,031.4 ps. The small `orb_tx_sa` grew from 43,559 to 56,450 cells with the register files, so it is now past the 40,000 cells of a block that is laid out whole. |
| The small build is not laid out whole | The specification asks `make pnr` to run the small build whole. `make synth` maps the small top to 1,876,953 cells (`syn/README.md`, Build tops), and a layout of 41,027 cells peaked at 13.8 GB here (the pre-check), so a whole layout would need far more than the 24 GB of this machine. `make pnr` lays out the small build unit by unit instead, like the large build, with the blocks of `syn/blocks.tsv`. |
| `make pnr` is not closed on the RTL of this version | 25 blocks pass every check on this RTL (`syn/README.md`, Layouts of the release RTL). Two blocks whose RTL changed have no passing layout. The small key store control, after three attempts: with `ORB_M6_ADJUSTMENT=0` (`syn/fastroute.tcl`) its global routing now ends with no overflow, where the two attempts on the channelized RTL ended with 31,468 overflow on M6, but its detailed routing grew to 24.3 GB in its first pass (5,158 violations at 60 %) and was ended by the out-of-memory killer with no other layout beside it; its die is mostly its 24 RAM macros. The large output buffer (105,325 cells in a flat run) is past the 40,000 cells of a block and has no reduced size. The four-channel large ingress input stage (67,712 cells) and install engine (68,285 cells) are also past that size and are laid out with one channel only, and the one-channel engine has no netlist test, because the large key store has four channels. No layout script of an ECO or metal change exists in the tree, so none is left over. |
| `tb_smoke_100g` not run on the stitched small netlist | The top-level smoke test has not run on the stitched small netlist of `make synth` (1,873,730 cells, before the frame-mark fixes) after two real attempts. Two starts at 4 GB stopped for memory in Yosys and in Verilator, a start at 9 GB was ended to free memory for another run, and a start with the machine to itself and no memory limit (`ORB_MODEL_CELLS=1`) was still compiling the model in Verilator when its 70-minute limit ended it (`syn/README.md`, Unit tests on the routed netlist). A netlist of this size needs a gate-level simulator built for it, or a test of each unit's netlist instead. |
| Netlist test limits | `syn/netlist_test.sh` refuses a block whose RTL gives a parameter default as an expression (such as `SLOT_W` of the walk and verdict), which is why those blocks have no netlist test. Its `ORB_MODEL_CELLS=1` mode, meant for netlists too large to flatten, has passed a Verilator lint on one block but no test run. No planted fault has shown that the `tb_smoke` netlist case fails on a broken netlist. The reset check of a block with RAM macros treats their read data as unknown. Its synthesized-netlist runs include the statistics bank and the key store control, but the key store control has no routed netlist. |
| Reset from X checked on part of the design | `make pnr` checks that every block it lays out leaves reset from X with its control outputs known, and drives the inputs that let a block advance high after reset (`syn/README.md`, Checks). The routed netlists of the layouts made before that check were checked with every input at 0 only, and the new check has run on the synthesized netlists of the 34 blocks with a reset, all of which pass it. The layouts of this version ran it on their routed netlists. No make target checks the module netlists of a `make synth` run. An output whose name has no control suffix, such as `out_live` of the classifier, is not watched. |
| Code coverage leaves out the long runs and eight units | `make coverage` and CI merge every list but `long.list`, whose runs take hours, so the long runs add nothing to the coverage figures. Verilator line coverage places no points on continuous assignments, so the eight units that hold only those and instances (`orb_aes_lane`, `orb_aes_sbox`, `orb_etx`, `orb_etx_framer`, `orb_gf128_mul`, `orb_gf128_reduce`, `orb_macsec` and the build wrappers) have no coverage figure. Because the tests start from random state, five arms that no valid beat takes (in the small parser and AES farm, and the expander's end-count limit) are hit on register contents that no valid beat has written yet, and they count as hit. |
| Functional cover bins ruled out | 10 of the 408 bins in the large build and 105 in the small build (the 75 bins of the channelized mode among them) are ruled out by the specification and never hit, and `dv/tb/cover_ruled_out.tsv` gives the rule for each. The check in `make coverage` fails if any other bin goes unhit. In the small build two frame ends in one `m_irx` beat are hit only by `tb_short_ends`, and only with a secured frame stripped to at most 16 bytes behind an untagged or EAPOL frame. |
| The proofs leave some limits | The PN proofs use the RTL's 64-bit PNs, because `orb_tx_sa` has no PN-width parameter. The install liveness is proved from the point where the slot has drained and its H powers are ready (the `SA_VALID` token within 12 cycles), not from the command, because a proof from the command needs more than 150 steps and did not finish. `irx_replay_lanes2` took 592 s and 602 s on a loaded machine after the replay tables moved into `orb_regfile`, past the 300 s that CI gives a proof, so it runs outside CI with `dv/formal/run_formal.py long`. Its planted fault is still caught in CI. |
| Mutants of the replaced lines | The rows M09, M17, M23 and M32 left `dv/mutants/table.tsv`, because the channelized mode replaced their lines (`dv/mutants/README.md`). A draw on the lines changed since release 1.0 added M36 to M45, all killed. M41 left the table when the ingress token grant was rewritten, because its line is gone, and M42 left it when the ingress strip stopped holding a beat, so the table holds 34 rows and eight of the draw. No draw has been made on the lines that finishing a frame with the beat, the two-level enable, the receive snapshot's in-use bits and the late cut frame changed. The run of `.ci/run` on commit `ce59d74` reported M41 as gone, which failed it before this change. M24, which hangs the simulator, and M22 are the two waivers in `dv/mutants/waivers.tsv`. M22 sets the pre-check's valid in reset, and its one phantom beat after reset no longer reaches a port now that a beat with no segment of a frame gives no `m_irx` beat. That is read from the RTL and not proved. M01 and M33 are equivalent by eqy (`scripts/mutants.py equiv M01 M33`, M33 at the small-build parameters only), M01 again on the farm with its extra lane. `scripts/mutants.py run` trusts the results recorded in `dv/mutants/equiv/equiv.tsv` and does not check that the RTL is unchanged since. |
| Input-stage proofs incomplete | The ingress input stage's order, exactly-once and token rules are proved by k-induction at the large build's size with four channels (`irx_input_order`, `irx_input_once`, `irx_input_tokens` in `make formal`), with concurrent twins in `orb_irx_input_order_sva` in the simulations. The bound of its token grant (a due token leaves within `NUM_CHAN + 1` advancing cycles) holds in a bounded run of 40 steps from reset (`irx_input_token_wait`) and in the simulations (`a_tok_due_bound`), and its induction did not close at depth 8. Its release wait rule (a channel's oldest beat leaves within 16 advancing cycles once the channel holds its next beat, whatever the other channels send) is not proved. It holds in a bounded run of 24 steps from reset (`irx_input_release_wait` in `make formal`, for beats of at most `MAX_SOF` starts, with a token offered in any cycle, because the key store's tokens and the register block's commits merge into one stream that can carry a token in every cycle), and in the large-build simulations (`a_release_bound`). Step 24 took 3 min 14 s alone, and step 25 had not finished after 30 minutes, so the rule is unproved beyond 24 steps. `irx_input_token_wait` (40 steps) runs in the `long` class (`dv/formal/README.md`, Ingress input stage). The egress input stage's order, once and token rules (at two segments and two channels) are proved by k-induction with invariants on its pool and token queues (`etx_input_token` in `make formal`, `etx_input_order` and `etx_input_once` with `dv/formal/run_formal.py long`, because they took 125 s to 194 s under load and were the two runs that put CI past its 40 minutes). The egress release bound of `doc/internals.rst` (Egress front) failed at that size because the harness counted to a beat's last sub-beat. Counted to the first, as the document means, 14 cycles fail at both two and eight segments: sub-beats of short frames ahead and holds of a channel with three or four tokens due add cycles. The rule is now 14 cycles plus one for every later sub-beat of another entry and one for every hold cycle after the first, and it holds in bounded runs only (`etx_input_live` to 25 steps, `etx_input_live_large` to 26), with the twin `a_release_bound` in `orb_etx_input_checker`. How long a hold can last has no figure, because it depends on the token traffic of the other channels. At the unit's ports it has no limit, the same starvation that the ingress token grant now prevents: with two other channels starting every beat with a due token of their own, which takes a token in every cycle, a held channel waited 186 cycles in a directed simulation, until the stream stopped. The register block offers egress commit tokens at most in every other cycle, and the key store's install tokens merge with them a few per install, so the engine can give two egress tokens in consecutive cycles but cannot keep a token in every cycle up. This was read from the RTL, and the longest hold that the engine's own token stream allows has not been measured (`dv/formal/README.md`, Egress input stage). |
| An ingress channel held for a second due token could wait without limit (fixed) | `orb_irx_input` sent the due token of the released beat's channel and otherwise that of the lowest channel, so a channel held for two due tokens waited while a lower channel had a token due in every cycle, which receive SC commits written back to back give. The formal progress rule found the wait, and `irx_input_chan_token_wait` saw 204 cycles. The stage now grants its token from registered state, a token late by two cycles first and a channel with two tokens due next, so a due token leaves within five cycles and the test passes with 4 (`doc/internals.rst`, Channelized input). |
| The replay model was cut down | `make model` checks the replay pipeline with one stage in flight, PNs up to 2 and one commit (`doc/models.rst`), so that it finishes within five minutes. |
| Egress drop-record FIFO depth | 128 entries in the large build, which assumes at most 64 cycles from the expander to the tail. A checker asserts it. |
| XPN sender far ahead of the receiver | A frame whose PN is 2^32 or more above the pre-check's view of `lowestPN` is failed as an ICV error, where the sequential order would accept it (see `doc/models.rst`). A real sender cannot skip 2^32 PNs. |
| Key install while an output is held | An install waits for the frames of its slot to leave and ends with a token that travels behind the frames of its direction (`doc/interface.rst`, SA state), so it waits while the MAC or the client holds the output of that direction. Every top-level test checks each install against 600 cycles from its `CMD` write, grown by the cycles in which that output was held meanwhile, as `doc/interface.rst` (Performance) states. `tb_tokens_*` holds each output low for about 1,800 cycles and sees the install take about 1,990 cycles. An install into a slot of a channel stopped in the middle of a frame waits for the channel and is not checked against a bound. |
| Receive SC commit under traffic | A receive SC commit stops the SC from matching once the commit is accepted, so a frame of that SC that arrives before the write response finds no SC and is handled as an unknown SCI (discarded as `InPktsNoSCI` under Strict or with C set, passed unchanged as `InPktsUnknownSCI` otherwise). The rollover of keys does not need an SC commit. The reconfiguration runs change receive SCs under traffic and every frame matched the model. In the channelized mode the response comes one cycle after acceptance and the new SC enters with it when ingress can take the token in that cycle, and otherwise a cycle or more later, in which case frames of that channel accepted meanwhile also find no SC (`doc/interface.rst`, Installs and receive SC commits per channel). |
| SecTAG offsets of the reference article | The secure data begins after DA, SA and the SecTAG, 20 bytes in without an SCI and 28 with one, and a secured frame grows by 24 or 32 bytes, as IEEE 802.1AE-2018 defines the frame. The specification's unit descriptions give 28 or 36 bytes and 32 to 40 bytes, taken from the reference article, and the standard wins where the two differ. |
| Review findings with part untested | `doc/design_review.rst` names the test of each finding. No top-level test of the large build keeps saturated ingress with two starts per beat across the key store writes of an install (R5, covered at unit level by `install_*`). No checker reads the in-flight counts at the end of a top-level run (R10, covered through `etx_tx_sa_*`, `tb_corners_*`, `tb_exhaust_*` and the selection and retirement balance of the top tests). The `sl` runs do not count the segment positions that short frames reach (R2), and `tb_corners` does not check that a held frame sits in the classifier (R9). |
| Fanout before placement | `make synth` does not place, so a net with hundreds of loads has no buffer tree. The GCM cores' enables now fan out through a first level of kept copies (above), but other wide nets are still unbuffered before placement, and only a layout's repair decides their real margin. Neither build top is laid out. |
| Two front ends | `make synth` reads the RTL with the Yosys native reader and `make elab` and the block layouts with slang. No make target compares the two, and the large `orb_irx_strip` maps to 21,918 cells in `make synth` against 16,704 in a slang block run of older RTL (`syn/README.md`). |
| CI time on 2 cores | A full `.ci/run` on two cores (`taskset -c 0,1`) has not been measured. Two runs were started beside other work on this machine and stopped before their end, because at that pace they would have run past the time left, so they give no figure. From the processor time of the 8-core runs it would take at least 85 minutes, inside CI's 120 minutes. The ingress token-wait proof moved to the `long` class, because it ran past its 300 s beside other work. |
| CI time past its aims | The `.ci/run` of commit `bb3cf82` took 2,754 s (45 min 54 s) and 210 processor-minutes on 8 cores, with one two-thread layout beside it for its first 21 minutes (Running), past the aims of 40 minutes and about 180 processor-minutes by about 6 minutes and 30 processor-minutes. The channelized directed cases (`tb_chan.list`, about 17 minutes in its coverage build) are the first candidates for `long.list`. |
| Channelized mode closed with misses | Release 1.1 was marked with these misses of the mode's closure. The ingress latency in channelized runs of several beats is now met, because a frame whose output ends in a beat is finished with that beat (`doc/internals.rst`, Frames finished with the beat), and the ingress input stage's release wait is a bounded proof (Input-stage proofs incomplete). Still open: the layouts not passed or not made (`make pnr` row above) and the egress release bound with bounded runs only, each in its own row. |
| `make synth` timed unit by unit in the large build | `make synth` on the RTL of this version meets 2,500 ps in both builds (`syn/README.md`, Results of the release RTL). The large top is timed unit by unit, because OpenSTA on the whole top would need about 20 GB, so the paths between its units through `orb_macsec` are not timed. The enable net of the ingress GCM core, the miss of the channelized RTL, now leaves a register and drives a first level of 11 copies. |
| Writes of a stopped channel | A channel stopped in mid-frame holds only its own commits. Each direction keeps four token places per channel (a receive SC commit takes two ingress places, an install one), so at most four commits per direction, two receive SC commits and one install per direction of the stopped channel are answered. The next such write, and every AXI write behind it, waits until the channel moves, because AXI4-Lite answers writes in order (`doc/interface.rst`, Writes of a stopped channel). |
| Ingress latency with `s_irx` idle inside a frame | A beat that ends inside a frame waits for the next beat of its stream (of its channel in the channelized mode), because that beat completes its last segment, so a MAC that leaves `s_irx` idle inside a frame adds that time to the latency of the frames whose first segment is in the waiting beat. `doc/interface.rst` (Performance) counts their latency from the next beat's arrival. In the small build a frame with a nonzero SL, open at the end of its first beat, whose output ends there and whose end padded to 60 bytes lies beyond the next beat, waits for the beat after that, at most one beat more, and is counted from that beat (such a frame is under 64 bytes on `m_irx`). `tb_release_gap_100g` gives 58 cycles from the next beat's arrival and 100 from the first segment with 40 idle cycles before the next beat, and 59 from the first segment with the next beat at once. |
| Frames finished with the beat: gaps | The GHASH and farm unit testbenches tie `in_next_end` to 0, so the finishing of a tag from the next segment is tested in the GCM core testbench (`gcm_core_*_next_end*`) and at the top, not in those units alone. `i_next_err` of a frame found too long whose last segment lies beyond the input stage's window is 0 or that segment's `err`, as arrival timing gives, and the input-stage testbench accepts both. Only a frame finished early uses it, and its end always lies inside the window. The input stage's window logic is timed in `make synth` within the large `u_irx` (+174.9 ps) and the small top (+766.3 ps). |
| Egress input `cut_evt` checked within one cycle | `doc/internals.rst` (Egress front) states that `cut_evt` pulses in the first cycle in which the closing sub-beat is on the output of `orb_etx_input`. Its unit testbench accepts exactly one pulse either in that cycle or in the cycle after the sub-beat leaves, so a pulse one cycle late would pass it. |
| Figures of older RTL | The `make test`, `long.list`, mutant, proof, coverage, `make synth` and `make pnr` figures were measured on the RTL of this version (Measured results), except the layouts of the blocks whose RTL has not changed since the channelized RTL (commits `8d33dc8` to `01f8c12`) or release 1.0 (commit `e955009`), and the two layout misses of the `make pnr` row. `make model` was last run on commit `b66c8fa`, and its models are unchanged. The netlist and reset checks of `make pnr` on routed netlists ran only on the blocks laid out on this RTL. |
| Window of the base-mode egress segment use | `doc/interface.rst` (Performance) counts egress segment use up to the cycle in which `s_etx` takes its last beat. The base-mode `tb_perf_*` and `etx_top_*_sat*` runs count it up to the last output beat instead, which adds the cycles in which the pipeline drains at the end of a run. The channelized `tb_chan_perf_*` runs count while every channel is still saturated. No run measures the window exactly as the specification gives it. |
| Reserved codes | Offset code 3 is treated as offset 0 and action code 3 as drop. |
| EAPOL behind a VLAN tag | The engine recognises EAPOL by the EtherType in bytes 12 to 13 (0x888E), where an untagged frame carries it (`doc/interface.rst`, Egress step 1 and Ingress step 1). An EAPOL frame behind a VLAN tag is classified by the rules on egress and handled as an untagged frame on ingress, so it bypasses only where a rule or the validateFrames mode lets it. |
| Top-level testbench gaps | The scoreboard does not compare the bytes of an ingress frame cut by a `sop` (`tb_irx_cut_*`), which the specification leaves undefined. The pair link of `tb_pair` drops an ingress frame with `err` without taking its plain frame, so it would fall out of step if an egress frame with `err` crossed it, and `tb_pair` sends none. No cover point crosses the ingress outcome with an input `err`; the runs print those counts, and `tb_outcomes` fails unless all eight passing outcomes were compared with `err`. |
