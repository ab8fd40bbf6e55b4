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
