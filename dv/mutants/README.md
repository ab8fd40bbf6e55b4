# Mutants

`table.tsv` lists one-line faults planted deliberately in copies of the RTL
to check that the tests can fail. They are test bugs, never part of the
product. `scripts/mutants.py draw` drew the lines with `shuf` across the
units of `units.tsv` (half of each unit's share in control logic) and chose
each fault from the script's fixed operator list. The table was committed
before any mutant was run. A row leaves the table only if its mutant does not
build or its line is gone, and a later draw only adds rows.

## Running the mutants

`scripts/mutants.py run` (`make mutants`) applies each mutant of a unit listed
in `enabled.tsv` to a copy of the tree under `build/mutants/` and runs the
test named in its row. A unit is listed there once its own tests pass. Unit
names after `run` select units, and `MUTANT_JOBS` sets how many mutants run at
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

M23 resets the pre-check's open-frame GCM flag to 1, which changes
`q_gcm_dlast` only on beats that are not valid. It is equivalent by two
proofs:

1. The pre-check miter `orb_irx_precheck_m23_miter.sv` (`M23.sby`) drives
   both copies from the same inputs. Task `strict` finds the difference at
   the ports: after a reset that leaves a beat with `dlast` before its start
   in the look-up stage, `q_gcm_dlast` differs on the next beat, which is not
   valid. Tasks `valid` (large build) and `valid_small` (small build) compare
   `q_gcm_dlast` only on valid beats, assume that no `dlast` comes before the
   first `sop` after reset (each input discards segments until then,
   `doc/interface.rst`, Reset), and prove every output equal by k-induction.
2. The GCM core miter `orb_gcm_core_dlast_miter.sv` (`M23_core.sby`, task `small` at the
   small-build parameters and task `large` at the large build's) feeds
   two copies of `orb_gcm_core` the same inputs, except that `in_dlast` may
   differ on beats without `in_valid`, and proves every output equal in
   every cycle by k-induction.

Together they make the mutant equivalent, because in `orb_irx_validator`
`q_gcm_dlast` drives only `in_dlast` of the GCM core and `q_valid` drives its
`in_valid`. The equivalence holds for inputs that keep the reset rule above.

The core miter runs with `USER_W` 1, because the user bits only pass through
a delay line. It leaves out the datapath that never sees `in_dlast`, by
reading cuts in place of three modules:

| Module | Cut | Constraint in the miter |
|---|---|---|
| `orb_aes_key_pipe` | `orb_aes_key_pipe_cut.v` | Round keys assumed equal in both copies, key inputs asserted equal |
| `orb_aes_data_pipe` | `orb_aes_data_pipe_cut.v` | Output block assumed equal in both copies, every input asserted equal |
| `orb_gf128_clmul64` | `orb_gf128_clmul64_cut.v` | Products assumed equal in both copies in each cycle in which their operands are equal |

Each cut leaves its outputs undriven, which the proof turns into free values.
A pipeline's output follows from its input history, and both copies start
in the same state, so sharing the output between the copies is sound only
while its inputs are equal in every cycle from the first, which the miter
asserts for every AES pipeline. The carry-less products are combinational,
so equal operands give equal products in the same cycle. The operands are
not asserted equal, because the final multipliers of `orb_ghash` may take
other operands on beats that are not valid. Every multiplier of `orb_ghash`
(the lanes, the accumulator and the final units) keeps its registers and its
reduction, and the farm's control, the delay lines and the GHASH alignment
are read unchanged.

The large-build run replaces every undefined constant of the model with 0
(`setundef -zero`) in both copies. Such constants come from selects past the
end of a vector and from defaults of the RTL, and a beat with more starts
than `MAX_SOF` reaches them. Left undefined, they become free values that
may differ between the two copies, and the induction failed on the farm's
sideband stage in a state with a third frame in one beat. Both copies are
the same logic, so a synthesized core resolves such a value the same way in
both. The small-build run leaves them free and passes without this.

The induction needs every remaining register of the core:
`orb_gcm_core_state.svh` (small build) and `orb_gcm_core_state_large.svh`
(large build), generated by `equiv/gen_gcm_state.py` from the registers that
Yosys finds in the core with the cuts in place, assume them equal in both
copies at the start and assert them equal later. The registers that may
hold the `dlast` of a beat that is not valid (the farm's first stage, the
sideband delay, the end blocks of the GHASH alignment and the final
multipliers) are compared by the miter itself, only while the valid bit of
the same stage is set. Every copy register of the hold enable is asserted
to hold the same value as the others after the first cycle. With that, the
invariants are inductive in one step at both builds' parameters. Rerun the
generator when the core's registers change. Read whole, without the cuts,
the small-build miter did not finish: on a machine with a load of 30 to 40
on 8 cores, Yosys took 52 minutes to build the model and the solver gave no
answer before the 3,600 s time-out. With the cuts, the small-build run takes
about two minutes. The large-build run takes about 21 minutes, and its
solver for the induction step holds about 2.6 GB, so it needs that much
free memory. A run of it through `equiv` on a machine whose memory was
taken by other jobs was ended by the kernel out of memory after 173 s. The
run on a machine with memory free passed in about 20 minutes and peaked at
4.2 GB.

To check that the core proof can fail, plant a fault in a copy of the RTL
only. With the valid mask of the end flags in stage A of `orb_ghash_align.v`
removed (`a_end_valid_reg <= end_valid;`), a `dlast` on a beat that is not
valid closes a frame. Copy `rtl/` to `gold/` beside the files of `equiv/`,
make that change in `gold/orb_ghash_align.v` and run `sby -f M23_core.sby small`.
The run ends UNKNOWN instead of PASS, so `equiv` would fail: the base case
passes, and the induction step finds the two copies' `a_end_valid_reg`
apart. The base case covers three cycles from reset, too few for a `dlast`
to reach the alignment stage, so this run gives no trace from reset. A
bounded run to 48 cycles, which would reach `out_tag`, ran out of memory
at cycle 41 with bitwuzla and has not been completed.

The pre-check miter drives the evaluate and write-back inputs (`eval_tok_*`,
`wb_lane_*` and `wb_tok_*`) from the same free inputs in both copies. Left
open, they were free in each copy apart, and task valid failed on the
`lowestPN` of the look-up stage. It runs at the token depth of the validator
(64), with `memory_map` turning the token queue into flops, because with the
queue as an array the solver did not finish the first steps within minutes.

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
