# Mutants

`table.tsv` lists one-line faults planted deliberately in copies of the RTL
to check that the tests can fail. They are test bugs, never part of the
product. `scripts/mutants.py draw` drew the lines with `shuf` across the
units of `units.tsv` (half of each unit's share in control logic) and chose
each fault from the script's fixed operator list. The table was committed
before any mutant was run. A row leaves the table only if its mutant does not
build or its line is gone, and a later draw only adds rows.

`scripts/mutants.py run` applies each mutant of a unit listed in
`enabled.tsv` to a copy of the tree under `build/mutants/` and runs the test
named in its row. A unit is listed there once its own tests pass. A mutant
that the test does not catch fails the run unless `waivers.tsv` gives a
reason (two at the most). A waived mutant is not run. A survivor that is not yet answered by a test or a proof is listed in `known.tsv` and reported as skipped.

When the RTL is rewritten, `run` finds a row's line at its number or, if that
line has changed, as the single line of the file that reads as the row's old
text. A row whose text is gone or appears on several lines is reported GONE.
`scripts/mutants.py check` lists every row as SAME, MOVED or GONE without
running anything.

`scripts/mutants.py equiv` runs the equivalence checks of `equiv/equiv.tsv`.
Each one copies `rtl/` twice under `build/mutants/`, plants the mutant in the
second copy (and in a copy of the file whose module is renamed with the
mutant's id, for a miter), and runs `eqy` or an sby miter from `equiv/`. It
passes when the tool ends as recorded in the table. A survivor shown
equivalent this way stays in `known.tsv` with its check named there, because
`waivers.tsv` already holds two waivers.

The M23 miter drives the pre-check's evaluate and write-back inputs
(`eval_tok_*`, `wb_lane_*` and `wb_tok_*`) from the same free inputs in both
copies. Left open, they were free in each copy apart, and task valid failed
on the `lowestPN` of the look-up stage. It runs at the token depth of the
validator (64), with `memory_map` turning the token queue into flops, because
with the queue as an array the solver did not finish the first steps within
minutes.


The rows M05, M13, M14 and M16 left the table when the GCM alignment, the
egress expander and the egress input stage were rewritten, because their
lines were gone, and a later draw added M31 to M34 for the same units.
`enabled.tsv` is unchanged. The GCM rows (M04, M06, M07 and M31) first ran
`gcm_core_8x2_enc`, and now run the GHASH unit test `ghash_8x2_mix`, which
builds the same alignment and reduction files without the AES farm and so
fits the CI time.

The row M11 left the table when the policy, AN and SA state tables of
`orb_tx_sa` moved into `orb_regfile` instances, because the default line of
the policy read that it mutated is gone. Its entry in `known.tsv` and its
equivalence run went with it.
