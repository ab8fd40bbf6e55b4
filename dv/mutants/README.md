# Mutants

`table.tsv` lists one-line faults planted deliberately in copies of the RTL
to check that the tests can fail. They are test bugs, never part of the
product. `scripts/mutants.py draw` drew the lines with `shuf` across the
units of `units.tsv` (half of each unit's share in control logic) and chose
each fault from the script's fixed operator list. The table was committed
before any mutant was run. A row leaves the table only if its mutant does not
build or its line is gone, and a later draw only adds rows.

## Draws on changed lines

`scripts/mutants.py draw --since COMMIT --rows N --seed NAME` draws N rows on
the code lines of `rtl/*.v` that were added or changed since COMMIT (the `+`
lines of `git diff COMMIT -- rtl/`, without comments and blank lines). The
rows are shared among the units of `units.tsv` in proportion to each unit's
changed lines, by largest remainder, and half of the draw is control logic.
A unit with an odd share gives its odd row to control or to data so that the
halves come out even. Every `shuf` call reads a random stream made from the
seed name, so the same command on the same tree draws the same rows. The
draw writes a comment line with its command above its rows.

The channelized mode was added after release 1.0 (commit `e955009`). The
rows M36 to M45 were drawn with `--since e955009 --rows 10 --seed
channelized_lines` and committed before any of them was run. Their units had
these changed lines:

| Unit | Changed lines | Rows | Control | Data |
|---|---|---|---|---|
| aes | 276 | M36 | 1 | 0 |
| gcm | 260 | M37 | 1 | 0 |
| etx_classifier | 57 | none | 0 | 0 |
| etx_tx_sa | 44 | none | 0 | 0 |
| etx_framer | 452 | M38 | 1 | 0 |
| etx_top | 584 | M39, M40 | 1 | 1 |
| irx_front | 584 | M41 | 0 | 1 |
| irx | 819 | M42, M43 | 1 | 1 |
| ctrl_install | 408 | M44 | 0 | 1 |
| ctrl_stats | 0 | none | 0 | 0 |
| top | 396 | M45 | 0 | 1 |

Before the draw, the file patterns of `units.tsv` were extended to the files
split out of their units since the first draw (`orb_irx_walk.v` and
`orb_irx_verdict.v` in irx, `orb_irx_front_buf.v` in irx_front and
`orb_etx_tok_queue.v` in etx_top). The top-level wrappers (`orb_irx.v`,
`orb_macsec*.v`) belong to no unit and were not drawn from.

Each new row runs the fastest unit test that reaches its line, in the
channelized mode where only that mode uses the line. M43 removes the reset of
the per-channel walk contexts, which only shows when the validator is reset
with frames open on several channels, so it runs
`irx_validator_chan_reset_mid_l`, the mid-traffic reset case with four
channels.

## Running the mutants

`scripts/mutants.py run` (`make mutants`) applies each mutant of a unit listed
in `enabled.tsv` to a copy of the tree under `build/mutants/` and runs the
test named in its row. A unit is listed there once its own tests pass. Unit
names or mutant ids after `run` select rows, and `MUTANT_JOBS` sets how many mutants run at
once (by default one per core and per 2 GB of memory).

Every row must end with one of three answers, each counted as passed:

| Answer | Condition | Reported as |
|---|---|---|
| Killed | The test fails on its own checks (an assertion, a cycle watchdog or a compare against the model) | `PASS mutant M.. killed` |
| Equivalent | The test passes, `equivalent.tsv` gives the reason, and `equiv/equiv.tsv` records at least one run of the mutant that is expected to pass | `PASS mutant M.. survived and is equivalent (runs): reason` |
| Waived | `waivers.tsv` gives the reason. The mutant is not run | `PASS mutant M.. waived, not run: reason` |

Anything else fails the run: a survivor without an answer, an equivalent row
that its test kills, a mutant that does not build, a line that is gone, a
wall-clock time-out (`MUTANT_TIMEOUT_S`, 900 s, or the `timeout` in the
test's own run rule, which make reports as `Error 124`), a test ended by
SIGKILL from outside (`Error 137`, most often the kernel out of memory), more
than two waivers, or a row that is both waived and equivalent. The run ends with a line
`N passed, N failed, 0 skipped` followed by the count of each answer.

When the RTL is rewritten, `run` finds a row's line at its number or, if that
line has changed, as the single line of the file that reads as the row's old
text. A row whose text is gone or appears on several lines is reported GONE.
`scripts/mutants.py check` lists every row as SAME, MOVED or GONE without
running anything.

## Results

The last full run (`MUTANT_JOBS=2 scripts/mutants.py run` on the tree of the
commit that added this table, 36 rows) ended `36 passed, 0 failed, 0 skipped`
with 33 killed, 2 equivalent and 1 waived, in 462 s of wall time on 8 cores.
`scripts/mutants.py check` found every row, 16 at their line and 20 moved,
none gone. Each row ended as follows:

| Row | Test | Answer | First failure the test reported |
|---|---|---|---|
| M01 | `aes_farm_large_mixed` | equivalent | none, `M01.eqy` and `M01_large.eqy` |
| M02 | `aes_farm_large_mixed` | killed | keystream compare against the model |
| M03 | `aes_farm_large_mixed` | killed | keystream compare against the model |
| M04 | `ghash_8x2_mix` | killed | tag position compare |
| M06 | `ghash_8x2_mix` | killed | tag compare against the model |
| M07 | `ghash_8x2_mix` | killed | tag compare against the model |
| M08 | `etx_classifier_l` | killed | classifier result compare |
| M10 | `etx_tx_sa_l` | killed | output beat with none expected |
| M12 | `etx_framer_l_mix` | killed | frame record compare |
| M15 | `etx_top_s_smoke` | killed | bus checker `a_m_base_chan` |
| M18 | `irx_parser_large_mixed` | killed | descriptor compare |
| M19 | `irx_parser_large_mixed` | killed | token order |
| M20 | `irx_parser_large_mixed` | killed | parser checker `a_dlast` |
| M21 | `irx_validator_mixed_l` | killed | outcome compare |
| M22 | `tb_reset_held_100g` | killed | `m_irx` valid after reset before any input beat |
| M24 | `irx_validator_mixed_l` | waived | not run |
| M25 | `install_large` | killed | key lane read data |
| M26 | `install_large` | killed | H-power lane read data |
| M27 | `stats_large_random` | killed | cycle watchdog |
| M28 | `stats_large_random` | killed | counter sum outside its range |
| M29 | `regs_large` | killed | unexpected register token |
| M30 | `regs_large` | killed | register read against the model |
| M31 | `ghash_8x2_mix` | killed | tag compare against the model |
| M33 | `etx_framer_l_mix` | equivalent | none, `M33.eqy` |
| M34 | `etx_top_s_smoke` | killed | cycle watchdog |
| M35 | `etx_tx_sa_l` | killed | acknowledgement with none expected |
| M36 | `aes_farm_large_chan_mixed` | killed | farm checker, frame start while a GCM frame is open |
| M37 | `gcm_core_2x1_next_dec` | killed | next-segment compare against the model |
| M38 | `etx_framer_l_chan_mix_rr` | killed | frame record compare |
| M39 | `etx_input_s_base_tokens` | killed | input checker `a_token_credit` |
| M40 | `etx_input_l_tokens` | killed | input checker `a_beat_after` |
| M41 | `irx_input_chan_tokens` | killed, then left the table (below) | input checker `a_tok_credit` |
| M42 | `irx_validator_chan_rr_l` | killed, then left the table (below) | frame start and length compare |
| M43 | `irx_validator_chan_reset_mid_l` | killed | replay checker `a_no_fall` |
| M44 | `install_large_chan` | killed | cycle watchdog |
| M45 | `regs_large_chan` | killed | cycle watchdog |

The ten new rows alone took 136 s on two jobs.

## Equivalence runs

`scripts/mutants.py equiv` runs the checks of `equiv/equiv.tsv`, all of them
or those of the mutant ids or run files named after it. Each one copies
`rtl/` twice under `build/mutants/`, plants the mutant in the second copy
(and in a copy of the file whose module is renamed with the mutant's id, for a
miter), and runs `eqy` or `sby` on the run file of `equiv/`. It passes when
the tool ends as recorded in the table. `EQUIV_TIMEOUT_S` (3,600 s) limits
each run. `make ci` does not run these checks, because together they take
longer than CI allows, so `run` relies on the result recorded in the table.
Rerun `equiv` whenever the RTL of a unit with an equivalent row changes, and
record the new result and wall time in the table.

The eqy runs prove the unit with the mutant equivalent to the original
unit, M01 at the parameters of both builds and M33 at those of the small
build. M33 reads `orb_etx_scan` whole. M01 reads `orb_aes_farm` with the key
pipelines, data pipelines, delay lines and copy registers as black boxes,
which eqy matches by instance name and treats as cut points, because the
mutant changes only `orb_aes_farm.v`. With the farm read whole, the
small-build run was still partitioning at the 3,600 s time-out.

## Changes to the table

The rows M05, M13, M14 and M16 left the table when the GCM alignment, the
egress expander and the egress input stage were rewritten, because their
lines were gone, and a later draw added M31 to M34 for the same units.
`enabled.tsv` is unchanged. The GCM rows (M04, M06, M07 and M31) first ran
`gcm_core_8x2_enc`, and now run the GHASH unit test `ghash_8x2_mix`, which
builds the same alignment and reduction files without the AES farm and so
fits the CI time.

The row M11 left the table when the policy, AN and SA state tables of
`orb_tx_sa` moved into `orb_regfile` instances, because the default line of
the policy read that it mutated is gone. Its equivalence run went with it.

The rows M09, M17, M23 and M32 left the table when the classifier's port
defaults, the ingress input stage, the pre-check's open-frame flag and the
expander's context were kept per channel, because their lines were gone.
M23 had been equivalent by two SymbiYosys proofs, whose run files left
with it.

The row M41 left the table when the ingress input stage's token choice was
rewritten as a grant by class and turn, because its line (`emit_found`) is
gone. It had been killed. Nine rows of the draw on the channelized lines
remain.

The row M42 left the table when the ingress strip stopped holding a beat for
the verdict of a later beat, because the line of its output select is gone.
`units.tsv` now also names the files split out of the ingress input stage
(`orb_irx_input_window.v` and `orb_irx_input_tok.v`) for later draws.

M22 is waived since the ingress strip gives no `m_irx` beat for a beat that
holds no segment of a frame. The mutant sets the pre-check's valid in reset,
and the one phantom beat it lets through after reset holds no segment, token
or start, so it reaches no port, where it was killed before by the empty
`m_irx` beat it produced. `dv/mutants/waivers.tsv` gives the reason, which is
read from the RTL and not proved by eqy or sby.
