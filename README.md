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

Both builds target one 400 MHz clock on ASAP7.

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
multiply driven net), `make test` (every list in `dv/lists/` except
`long.list`), the mutants of the units listed in `dv/mutants/enabled.tsv`
and `make formal` (the SymbiYosys proofs and their planted faults,
`dv/formal/README.md`). It ends with a line `N passed, N failed, N skipped`
(a mutant is never skipped: each is killed by its test, equivalent by a
recorded eqy or sby run, or waived in `dv/mutants/waivers.tsv`).
`.ci/run` installs what it needs and calls it.

The tests of one list share build folders and run in order. Lists run in
parallel, at most one per core and one per 3 GB of memory, longest first by
the `# minutes` line of each list. CI runs lint and elaboration beside the
tests, and the proofs alone after the mutants. Runs too long for CI (the
20,000-event reconfiguration runs, the back-to-back pairs, most performance
runs and the GCM length sweeps to 9,248 bytes) are in `dv/lists/long.list`,
and the two-lane replay proof runs with `dv/formal/run_formal.py long`.

A full `.ci/run` of this design (commit `b339301`), from a fresh clone with
an empty HOME, ended with 262 passed, 0 failed and 0 skipped. It took 1,683 s
of wall time and 142 minutes of processor time on a machine with 8 cores and
24 GB that also ran two layouts (load 11 to 14). It was started with
`TEST_JOBS=3`, which `scripts/run_tests.sh` takes in place of its own bound,
to leave memory to the layouts: the tests and static checks took 1,124 s,
then the mutants and the proofs. A 2-core run was not measured.

Outside CI, `make model` checks the Rumur models, `make coverage` measures
line and branch coverage per unit and build, `make synth` synthesizes both
build tops bottom-up and times them whole, `scripts/run_synth.sh` synthesizes
and times one block, `make pnr` lays out the blocks of `syn/blocks.tsv`
(`syn/README.md`), and `scripts/run_tests.sh dv/lists/long.list` runs the
long runs.

## Measured results

Each figure names the test (an entry of `dv/lists/`, run by `make test`, or
of `dv/lists/long.list`) or the make target that measured it.

| Figure | Target | Large build | Small build | Measured by |
|---|---|---|---|---|
| First-segment latency, egress | 96 cycles | 69 | 74 | `tb_smoke_400g`, `tb_smoke_100g` |
| First-segment latency, ingress | 96 cycles | 61 | 62 | `tb_smoke_400g`, `tb_smoke_100g` |
| Egress output segment use at the egress top, 64, 65, 1,518, 9,216 bytes and mix | at least 98% | 100, 100, 99.79, 100, 99.82% | 100, 99.93, 99.97, 100, 99.96% | `etx_top_l_sat*`, `etx_top_s_sat*` |
| Egress output segment use, framer alone, same sizes | at least 98% | 100% | 100% | `etx_framer_l_sat*`, `etx_framer_s_sat*` |
| `s_irx_ready` low at the ingress top under saturated XPN-256, SA changing every frame, same sizes | never | 0 beats | 0 beats | `irx_top_sat*_l`, `irx_top_mix_l`, `irx_top_sat*_s`, `irx_top_mix_s` |
| Key install on an idle link, at the ports | 600 cycles | 161 to 162 | 161 to 162 | `tb_tokens_400g`, `tb_tokens_100g` |
| Commit or install seen in the `SA_STATE` snapshot, idle link | 100 cycles | 14 to 71 | 14 to 71 | `tb_tokens_400g`, `tb_tokens_100g` |
| Reconfiguration events under saturated traffic, no frame lost, duplicated or different from the model | 20,000 per build | 20,000 (two seeds, commit `dfe002c`) | 20,000 (two seeds, commit `dfe002c`) | `tb_random_long_*`, `tb_random_second_*` (`long.list`, results in `dv/tb/README.rst`) |
| Worst setup slack of every unit timed, slow corner, before placement | 0 ps or more | +275.5 ps or more | +748.0 ps or more | `scripts/run_synth.sh` (`syn/README.md`) |
| Worst setup slack of the build top, stitched bottom-up netlist, slow corner | 0 ps or more | +406.6 ps, 5,999,583 cells | +766.3 ps, 1,873,730 cells | `make synth` (`syn/README.md`) |
| Mutants (one-line faults planted in copies of the RTL) | each killed, equivalent or waived with a reason, at most two waived | 26 killed, 3 equivalent by proof (M01, M23, M33), 1 waived (M24, hangs the simulator) | | `make mutants` in the CI run above (`dv/mutants/README.md`) |
| Proofs and planted faults | all pass | 15 passed, 0 failed in CI (`irx_replay_lanes2` runs outside CI) | | `make formal` |
| Line and branch coverage of every RTL unit, waived points left out | 90% of lines and 90% of branches | 100% in all 43 units with points, on an earlier design | 100% in all 43 units with points, on an earlier design | `make coverage` (every list but `long.list`, not finished on the current design, see below) |

Through the whole top with GCM-AES-XPN-256, confidentiality, an SCI in every
SecTAG and the SA changing every frame, under saturated load (`tb_perf_*`;
the 1,518-byte small-build and 64-byte large-build runs are in `make test`,
the others in `long.list`). Every row was run on commit `dfe002c`, and all
ten runs passed with the same figures as on commits `2115dd6` and `c12f922`.

| Size (bytes) | Frames | Egress segment use, large / small | `s_irx_ready` low, large / small | Latency egress / ingress, large | Latency egress / ingress, small |
|---|---|---|---|---|---|
| 64 | 400 | 100.00% / 100.00% | 0 / 0 | 77 / 60 | 78 / 62 |
| 65 | 400 | 100.00% / 99.93% | 0 / 0 | 75 / 60 | 76 / 62 |
| 1,518 | 60 | 99.79% / 99.97% | 0 / 0 | 68 / 60 | 68 / 62 |
| 9,216 | 12 | 100.00% / 100.00% | 0 / 0 | 64 / 60 | 68 / 62 |
| Random mix | 60 | 99.94% / 99.98% | 0 / 0 | 68 / 60 | 69 / 62 |

These runs are short (12 to 400 frames each), so they show the steady state
of one load and not long-term behaviour.

### Code coverage

`make coverage` (`scripts/run_coverage.sh`) measures line and branch
coverage of every RTL unit in each build against the target of 90% of lines
and 90% of branches in every unit. It runs each list of `dv/lists/` but
`long.list` in its own copy of the tree, with Verilator given
`--coverage-line`, and merges the coverage files of every test. `COV_JOBS`
sets how many lists run at once, one per core and at most one per 5 GB by
default. If you give list files as arguments, the script runs only those
lists again and keeps the data of the others. A test that fails or leaves no
coverage file gives a `FAIL` line and a nonzero exit. The tables below, the
missed lines and branches of every unit and the waivers used are written to
`build/cov/report.txt`.

A test counts for the build that its arguments name (`BUILD=400`,
`BUILD_NAME=small`, `NUM_SEG=8` and the like), and a test that names none
counts for both. Branches are the arms of every `if`, `case` and `?:`.
Verilator places points on procedural code only, so the eight units that hold
nothing but continuous assignments and instances show as "no points"
(`orb_aes_lane`, `orb_aes_sbox`, `orb_etx`, `orb_etx_framer`,
`orb_gf128_mul`, `orb_gf128_reduce`, `orb_macsec` and the build's wrapper).
Tests that simulate no RTL are skipped (`dv/coverage/no_rtl.tsv`).

Lines and branches that cannot be reached are listed in
`dv/coverage/waivers.tsv` with the reason for each. They are counted apart
and never as hit, so every percentage below is taken over the lines or
branches that are not waived. The report fails if a waived point is hit or a
waiver matches no point. The waivers cover the two fakeram wrappers, which
only synthesis instantiates, the defaults of two full cases, the arms that
the small build's single start and end per beat rule out, and five arms that
a neighbouring unit or a limit of the specification rules out:

- a statistics read answered in its request cycle (`orb_regs`)
- a collect cycle without a bank answer (`orb_stats_dir`)
- more than `MAX_SOF` frame ends in an expander beat (`orb_etx_expand`)
- an install token parked behind an open frame of its own SA
  (`orb_irx_replay`)
- a frame of more than 1,023 segments (`orb_ghash_align`)

On commit `2115dd6`, `make coverage` was started from a clean tree with
`COV_JOBS=2` under `nice -n 15` on a machine that layout and synthesis runs
were sharing at a load of about 10 to 44. It was stopped after 2 h 54 min of
wall time, because at that pace it could not finish while the machine was
available. By then it had finished 4 of its 28 lists (`aes_farm_small`,
`aes_farm_large`, `aes_lane` and `common`) and the first test of
`ctrl_install`, 23 tests in all, every one passing, and it had used 1,953 s
(33 minutes) of processor time. It printed no tables, so the tables below
still describe an earlier design, and no unit of the current design has a
complete coverage figure. It was not started again on the current commit,
because the layouts used the machine.

`make coverage` stays outside CI. The last full CI run, without coverage,
used 142 processor-minutes of the about 180 that a 2-core machine can spend
within CI's 120 minutes, and its tests alone (`scripts/run_tests.sh` over
every list but `long.list`) used 85 of them. The coverage run had used 33
processor-minutes for 23 of its tests when it was stopped. A whole coverage
run was not measured on this design, so the coverage build of the tests
cannot be shown to fit in the 38 minutes left.

The tables below merge 190 tests from every list of `dv/lists/` but `long.list`
(`aes_farm_large`, `aes_farm_small`, `aes_lane`, `ctrl`, `etx_framer`,
`etx_top_large`, `etx_top_small`, `etx_units`, `gaps`, `gcm_large_dec`,
`gcm_large_enc`, `gcm_small_dec`, `gcm_small_enc`, `ghash`, `irx_front`,
`irx_top_large`, `irx_top_small`, `irx_validator`, `tb_100g`, `tb_400g`,
`tb_pair` and `top`, where `ctrl`, `irx_front` and `top` have since been
split into `ctrl_install`, `ctrl_stats`, `irx_input`, `irx_parser`,
`regs_small`, `regs_top` and `top` with the same tests). They were measured with `scripts/run_coverage.sh`,
the script behind `make coverage`, given the lists in groups. All 190 passed in the coverage
build. The six tests that simulate no RTL, among them all of `tb.list`, were
skipped. The runs took about 1 h 40 min of wall time with two lists at once
and then three. `dv/lists/gaps.list` holds the directed tests added for
coverage, which run the validator with XPN frames up to the last PN
(`irx_validator_pn_top_l`, `irx_validator_pn_top_s`).

The RTL measured is the design before the AES round functions were kept out
of line in simulation, a change of pragmas that moves lines in
`orb_aes_round_mix.v` and `orb_aes_sbox_fn.vh` and no logic. It is also the
design before the hold-enable copies moved into `orb_copy_reg`, which takes
the copy processes out of the units that copy an enable, so their line counts
below include those processes and `orb_copy_reg.v` has no row. The transmit
SA and replay tables had not yet moved into `orb_regfile`, the validator and
register block had not been split (`orb_irx_walk`, `orb_irx_verdict`,
`orb_regs_commit`, `orb_regs_decode`), and the AES and GHASH delay lines were
still the two units `orb_aes_delay` and `orb_ghash_delay` that `orb_delay`
has since replaced.

#### Large build

| Unit | Lines hit/total | Lines % | Lines waived | Branches hit/total | Branches % | Branches waived |
|---|---|---|---|---|---|---|
| `orb_aes_data_pipe.v` | 9/9 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_delay.v` | 7/7 | 100.0% | 0 | 3/3 | 100.0% | 0 |
| `orb_aes_farm.v` | 235/235 | 100.0% | 0 | 68/68 | 100.0% | 0 |
| `orb_aes_iter.v` | 337/337 | 100.0% | 1 | 282/282 | 100.0% | 1 |
| `orb_aes_key_pipe.v` | 8/8 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_key_round.v` | 16/16 | 100.0% | 0 | 12/12 | 100.0% | 0 |
| `orb_aes_lane.v` | no points | | | | | |
| `orb_aes_round_mix.v` | 29/29 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_aes_round_sub.v` | 8/8 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_aes_sbox.v` | no points | | | | | |
| `orb_aes_sbox_fn.vh` | 55/55 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_etx.v` | no points | | | | | |
| `orb_etx_classifier.v` | 123/123 | 100.0% | 0 | 34/34 | 100.0% | 0 |
| `orb_etx_expand.v` | 164/164 | 100.0% | 0 | 47/47 | 100.0% | 1 |
| `orb_etx_framer.v` | no points | | | | | |
| `orb_etx_input.v` | 135/135 | 100.0% | 0 | 58/58 | 100.0% | 0 |
| `orb_etx_pack.v` | 114/114 | 100.0% | 0 | 23/23 | 100.0% | 0 |
| `orb_etx_scan.v` | 220/220 | 100.0% | 0 | 51/51 | 100.0% | 0 |
| `orb_etx_tail.v` | 90/90 | 100.0% | 0 | 29/29 | 100.0% | 0 |
| `orb_gcm_core.v` | 5/5 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_gf128_clmul64.v` | 4/4 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_gf128_mul.v` | no points | | | | | |
| `orb_gf128_mul_pipe.v` | 10/10 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_gf128_mul_serial.v` | 41/41 | 100.0% | 0 | 14/14 | 100.0% | 0 |
| `orb_gf128_reduce.v` | no points | | | | | |
| `orb_ghash.v` | 26/26 | 100.0% | 0 | 10/10 | 100.0% | 0 |
| `orb_ghash_align.v` | 285/285 | 100.0% | 0 | 84/84 | 100.0% | 1 |
| `orb_ghash_delay.v` | 10/10 | 100.0% | 0 | 5/5 | 100.0% | 0 |
| `orb_install_engine.v` | 78/78 | 100.0% | 2 | 39/39 | 100.0% | 1 |
| `orb_irx.v` | 8/8 | 100.0% | 0 | 7/7 | 100.0% | 0 |
| `orb_irx_front_buf.v` | 23/23 | 100.0% | 0 | 24/24 | 100.0% | 0 |
| `orb_irx_input.v` | 216/216 | 100.0% | 0 | 85/85 | 100.0% | 0 |
| `orb_irx_outbuf.v` | 17/17 | 100.0% | 0 | 8/8 | 100.0% | 0 |
| `orb_irx_parser.v` | 231/231 | 100.0% | 0 | 82/82 | 100.0% | 0 |
| `orb_irx_precheck.v` | 107/107 | 100.0% | 0 | 53/53 | 100.0% | 0 |
| `orb_irx_replay.v` | 181/181 | 100.0% | 0 | 84/84 | 100.0% | 1 |
| `orb_irx_sc_cam.v` | 56/56 | 100.0% | 0 | 28/28 | 100.0% | 0 |
| `orb_irx_strip.v` | 91/91 | 100.0% | 0 | 34/34 | 100.0% | 0 |
| `orb_irx_validator.v` | 249/249 | 100.0% | 0 | 63/63 | 100.0% | 0 |
| `orb_key_store.v` | 52/52 | 100.0% | 0 | 16/16 | 100.0% | 0 |
| `orb_macsec.v` | no points | | | | | |
| `orb_macsec_400g.v` | no points | | | | | |
| `orb_ram_1r1w.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_1r1w_macro.v` | not in the build | | | | | |
| `orb_ram_sp.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_sp_macro.v` | not in the build | | | | | |
| `orb_regs.v` | 312/312 | 100.0% | 4 | 156/156 | 100.0% | 1 |
| `orb_regs_stage.v` | 103/103 | 100.0% | 0 | 31/31 | 100.0% | 0 |
| `orb_stats.v` | 36/36 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_bank.v` | 38/38 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_dir.v` | 140/140 | 100.0% | 0 | 71/71 | 100.0% | 1 |
| `orb_sync_fifo.v` | 18/18 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_tx_sa.v` | 274/274 | 100.0% | 0 | 94/94 | 100.0% | 0 |

#### Small build

| Unit | Lines hit/total | Lines % | Lines waived | Branches hit/total | Branches % | Branches waived |
|---|---|---|---|---|---|---|
| `orb_aes_data_pipe.v` | 9/9 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_delay.v` | 7/7 | 100.0% | 0 | 3/3 | 100.0% | 0 |
| `orb_aes_farm.v` | 235/235 | 100.0% | 0 | 65/65 | 100.0% | 3 |
| `orb_aes_iter.v` | 337/337 | 100.0% | 1 | 282/282 | 100.0% | 1 |
| `orb_aes_key_pipe.v` | 8/8 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_aes_key_round.v` | 16/16 | 100.0% | 0 | 12/12 | 100.0% | 0 |
| `orb_aes_lane.v` | no points | | | | | |
| `orb_aes_round_mix.v` | 29/29 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_aes_round_sub.v` | 8/8 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_aes_sbox.v` | no points | | | | | |
| `orb_aes_sbox_fn.vh` | 55/55 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_etx.v` | no points | | | | | |
| `orb_etx_classifier.v` | 123/123 | 100.0% | 0 | 34/34 | 100.0% | 0 |
| `orb_etx_expand.v` | 164/164 | 100.0% | 0 | 47/47 | 100.0% | 1 |
| `orb_etx_framer.v` | no points | | | | | |
| `orb_etx_input.v` | 135/135 | 100.0% | 0 | 58/58 | 100.0% | 0 |
| `orb_etx_pack.v` | 114/114 | 100.0% | 0 | 23/23 | 100.0% | 0 |
| `orb_etx_scan.v` | 220/220 | 100.0% | 0 | 51/51 | 100.0% | 0 |
| `orb_etx_tail.v` | 90/90 | 100.0% | 0 | 29/29 | 100.0% | 0 |
| `orb_gcm_core.v` | 5/5 | 100.0% | 0 | 2/2 | 100.0% | 0 |
| `orb_gf128_clmul64.v` | 4/4 | 100.0% | 0 | 0/0 | 100.0% | 0 |
| `orb_gf128_mul.v` | no points | | | | | |
| `orb_gf128_mul_pipe.v` | 10/10 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_gf128_mul_serial.v` | 41/41 | 100.0% | 0 | 14/14 | 100.0% | 0 |
| `orb_gf128_reduce.v` | no points | | | | | |
| `orb_ghash.v` | 26/26 | 100.0% | 0 | 10/10 | 100.0% | 0 |
| `orb_ghash_align.v` | 285/285 | 100.0% | 0 | 84/84 | 100.0% | 1 |
| `orb_ghash_delay.v` | 10/10 | 100.0% | 0 | 5/5 | 100.0% | 0 |
| `orb_install_engine.v` | 78/78 | 100.0% | 2 | 39/39 | 100.0% | 1 |
| `orb_irx.v` | 8/8 | 100.0% | 0 | 7/7 | 100.0% | 0 |
| `orb_irx_front_buf.v` | 23/23 | 100.0% | 0 | 24/24 | 100.0% | 0 |
| `orb_irx_input.v` | 216/216 | 100.0% | 0 | 84/84 | 100.0% | 1 |
| `orb_irx_outbuf.v` | 17/17 | 100.0% | 0 | 8/8 | 100.0% | 0 |
| `orb_irx_parser.v` | 231/231 | 100.0% | 0 | 79/79 | 100.0% | 3 |
| `orb_irx_precheck.v` | 107/107 | 100.0% | 0 | 53/53 | 100.0% | 0 |
| `orb_irx_replay.v` | 133/133 | 100.0% | 0 | 72/72 | 100.0% | 1 |
| `orb_irx_sc_cam.v` | 56/56 | 100.0% | 0 | 28/28 | 100.0% | 0 |
| `orb_irx_strip.v` | 91/91 | 100.0% | 0 | 34/34 | 100.0% | 0 |
| `orb_irx_validator.v` | 249/249 | 100.0% | 0 | 63/63 | 100.0% | 0 |
| `orb_key_store.v` | 52/52 | 100.0% | 0 | 16/16 | 100.0% | 0 |
| `orb_macsec.v` | no points | | | | | |
| `orb_macsec_100g.v` | no points | | | | | |
| `orb_ram_1r1w.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_1r1w_macro.v` | not in the build | | | | | |
| `orb_ram_sp.v` | 9/9 | 100.0% | 0 | 6/6 | 100.0% | 0 |
| `orb_ram_sp_macro.v` | not in the build | | | | | |
| `orb_regs.v` | 312/312 | 100.0% | 4 | 156/156 | 100.0% | 1 |
| `orb_regs_stage.v` | 103/103 | 100.0% | 0 | 31/31 | 100.0% | 0 |
| `orb_stats.v` | 36/36 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_bank.v` | 38/38 | 100.0% | 0 | 11/11 | 100.0% | 0 |
| `orb_stats_dir.v` | 140/140 | 100.0% | 0 | 71/71 | 100.0% | 1 |
| `orb_sync_fifo.v` | 18/18 | 100.0% | 0 | 4/4 | 100.0% | 0 |
| `orb_tx_sa.v` | 271/271 | 100.0% | 3 | 90/90 | 100.0% | 4 |

## Known issues

| Issue | Reason |
|---|---|
| The large validator and replay have no block run of their own | `make synth` maps and times both build tops whole (the large top at +406.6 ps, 5,999,583 cells), and the large `orb_irx_validator` with `orb_irx_replay` meets 2,500 ps from its module netlists of the last `make synth` run (+543.4 ps, 1,012,166 cells, of which 867,586 in the two replay register files, and +275.5 ps for the replay unit alone). Block runs of the large validator and replay with `scripts/run_synth.sh` stop in ABC on the lowestPN register file (512 entries, five read ports): twice at the time limit (flow speed script, then area script) and once on the out-of-memory killer. Splitting those tables into banks, or moving them to RAM macros, would shrink them. |
| The large `orb_tx_sa` is timed hierarchically only | The flat run of the large `orb_tx_sa` stopped at the 4,500 s limit in ABC again after its tables moved into `orb_regfile` (146,000 gates into ABC). The hierarchical run, with each register file mapped on its own, gives 268,002 cells and +1,031.4 ps. The small `orb_tx_sa` grew from 43,559 to 56,450 cells with the register files, so it is now past the 40,000 cells of a block that is laid out whole. |
| `make pnr` covers 32 of 42 blocks | Of the 42 blocks of `syn/blocks.tsv`, 32 pass every check of the layout (`syn/README.md`): no router violation, no unrouted net, setup and hold met at WC and BC, and reset from X. The egress classifier, the small install engine, the ingress front buffer, the large register block and five register files also pass their unit test on the routed netlist. Two blocks have failed twice and are misses with their best figures: the small register block (4,440 violations left in detailed routing) and the egress input stage (about 10 GB, never free beside the other runs). Of the other 8, three have failed once: the key store control in clock tree synthesis (hold buffers on the RAM macro inputs that its cut ports drive could not all be placed), the large expander in pin placement (6,095 ports on too small a die) and the large strip, whose attempt ended in global placement. Their rows have been changed for the next attempt where the cause is known. The transmit SA state table, the replay lowestPN table, the parser, the pre-check and the large install engine have had no attempt. A block of 15,000 to 20,000 cells takes about two hours with `NUM_CORES=3` beside two other layouts, most of it in detailed routing, and peaks at 5 to 6.6 GB, and one of 25,000 to 33,000 cells peaks at 8.7 to 10.9 GB, so the machine runs two or three at a time. The small GCM, validator and transmit SA are laid out through their parts, the replay tables at 32 entries instead of 128 and the transmit SA state table at 32 entries instead of 64 (43,252 cells at full size). `tb_smoke_100g` has not run on the stitched small netlist of `make synth` (1,873,730 cells): two starts at 4 GB stopped for memory in Yosys and in Verilator, and a start at 9 GB was ended to free memory for the large top's timing run. |
| Netlist test limits | `syn/netlist_test.sh` refuses a block whose RTL gives a parameter default as an expression (such as `SLOT_W` of the walk and verdict), which is why those blocks have no netlist test. Its `ORB_MODEL_CELLS=1` mode, meant for netlists too large to flatten, has passed a Verilator lint on one block but no test run. No planted fault has shown that the `tb_smoke` netlist case fails on a broken netlist. The reset check of a block with RAM macros treats their read data as unknown and has run on the statistics bank only, which has one control output. |
| Reset from X checked on part of the design | `make pnr` checks that every block it lays out leaves reset from X with its control outputs known (`syn/README.md`, Layouts), but no make target checks the module netlists of a `make synth` run. The results of an earlier check of every module netlist came from a script that has been removed, and are left out. Inside `orb_etx`, the classifier's and transmit SA's `out_sop` and `out_eop` load from beat registers without reset at the first advance after reset, so they may be unknown for one or two advances, which no check could show. |
| Code coverage leaves out the long runs and eight units, and predates the latest RTL | `make coverage` merges every list but `long.list`, whose runs take hours, so the long runs add nothing to the coverage figures. Verilator line coverage places no points on continuous assignments, so the eight units that hold only those and instances (`orb_aes_lane`, `orb_aes_sbox`, `orb_etx`, `orb_etx_framer`, `orb_gf128_mul`, `orb_gf128_reduce`, `orb_macsec` and the build wrappers) have no coverage figure. The tables come from an earlier design, before the transmit SA and replay tables moved into `orb_regfile`, the validator and register block were split, the enable copies moved into `orb_copy_reg` and the delay lines were merged into `orb_delay`, and from lists run in groups with `scripts/run_coverage.sh`. On that design no unit was under 90% in either build and all 190 tests passed in the coverage build. `make coverage` from a clean tree on commit `2115dd6` was stopped unfinished after 2 h 54 min on a shared machine, with 23 tests passed, none failed and 1,953 s of processor time, so the current design has no coverage figure and the tables have no rows for the new files. Whether the coverage build of the tests fits in CI's processor time is not known, so `make coverage` stays outside CI. The waivers of `dv/coverage/waivers.tsv` name lines by number, and some of those lines have moved since (for example `orb_etx_expand.v:250` and `orb_aes_farm.v:172` now hold other statements), so a full run may report waivers that match no point. |
| Functional cover bins ruled out | 323 of 333 bins over the large-build runs and 303 of 333 over the small-build runs (`make -C dv/tests/cases/tb_smoke coverage` after the runs of `tb_400g.list` and `tb_100g.list`). Every bin not hit is ruled out by the specification, and `dv/tb/README.rst` gives the rule for each. In the small build two frame ends in one `m_irx` beat are hit only by `tb_short_ends`, and only with a secured frame stripped to at most 16 bytes behind an untagged or EAPOL frame. |
| The proofs leave some limits | The PN proofs use the RTL's 64-bit PNs, because `orb_tx_sa` has no PN-width parameter. The install liveness is proved from the point where the slot has drained and its H powers are ready (the `SA_VALID` token within 12 cycles), not from the command, because a proof from the command needs more than 150 steps and did not finish. `irx_replay_lanes2` took 592 s and 602 s on a loaded machine after the replay tables moved into `orb_regfile`, past the 300 s that CI gives a proof, so it runs outside CI with `dv/formal/run_formal.py long`. Its planted fault is still caught in CI. |
| Mutant M23 is equivalent under the reset rule only | M23 changes `q_gcm_dlast` of the pre-check only on beats that are not valid. `scripts/mutants.py equiv M23` proves every other output of the pre-check equal (`M23.sby`) and the GCM core, which reads `q_gcm_dlast` only as `in_dlast`, indifferent to `in_dlast` on beats without `in_valid` (`M23_core.sby`, tasks `small` and `large`), at the parameters of both builds. The pre-check proofs assume that no `dlast` comes before the first `sop` after reset, as `doc/interface.rst` (Reset) requires of every input. The core proofs read cuts in place of the AES pipelines and the carry-less products, and `dv/mutants/README.md` gives the reason each cut is sound. M24, which hangs the simulator, is the only waiver in `dv/mutants/waivers.tsv`. M01 and M33 are equivalent by eqy (`scripts/mutants.py equiv M01 M33`, M33 at the small-build parameters only), and `make mutants` counts M01, M23 and M33 as passed. `scripts/mutants.py run` trusts the results recorded in `dv/mutants/equiv/equiv.tsv` and does not check that the RTL is unchanged since. |
| CI time on 2 cores not measured | The last full `.ci/run` here took 1,683 s of wall time and 142 processor-minutes with three test lists at a time beside two layouts, within the 40 minutes of an 8-core machine. The 142 processor-minutes are within the about 180 that a 2-core machine can spend in CI's 120 minutes, but a 2-core run has not been made. |
| The replay model was cut down | `make model` checks the replay pipeline with one stage in flight, PNs up to 2 and one commit (`doc/models.rst`), so that it finishes within five minutes. |
| Egress drop-record FIFO depth | 128 entries in the large build, which assumes at most 64 cycles from the expander to the tail. A checker asserts it. |
| XPN sender far ahead of the receiver | A frame whose PN is 2^32 or more above the pre-check's view of `lowestPN` is failed as an ICV error, where the sequential order would accept it (see `doc/models.rst`). A real sender cannot skip 2^32 PNs. |
| Reserved codes | Offset code 3 is treated as offset 0 and action code 3 as drop. |
| EAPOL behind a VLAN tag | The engine recognises EAPOL by the EtherType in bytes 12 to 13 (0x888E), where an untagged frame carries it (`doc/interface.rst`, Egress step 1 and Ingress step 1). An EAPOL frame behind a VLAN tag is classified by the rules on egress and handled as an untagged frame on ingress, so it bypasses only where a rule or the validateFrames mode lets it. |
| Top-level testbench gaps | The top-level model does not take a `sop` inside an open `s_irx` frame (a cut ingress frame), so that case is checked only by the front unit test (`dv/unit/irx_parser`). The pair link of `tb_pair` drops an ingress frame with `err` without taking its plain frame, so it would fall out of step if an egress frame with `err` crossed it, and `tb_pair` sends none. No cover point crosses the ingress outcome with an input `err`; the runs print those counts, and `tb_outcomes` fails unless all eight passing outcomes were compared with `err`. |
