# Synthesis and layout

Every block of Oribi-MACsec is implemented on ASAP7 with OpenROAD-flow-scripts
from one configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`). The scripts set the design name, sources and build
parameters, so you never edit the configuration to change blocks. All flow
output goes to `build/syn/<block>_<build>/`.

## Constraints

Both builds run at one 400 MHz clock on port `clk`. Every other port has
separate minimum and maximum delays against that clock.

| Constraint | Value |
|---|---|
| Clock period (`clk`) | 2,500 ps |
| Input and output delay, maximum | 500 ps |
| Input and output delay, minimum | 50 ps |
| Timing corners | WC (slow, SS), BC (fast, FF) |

## Synthesis

You synthesize a block with

    scripts/run_synth.sh [BLOCK] [large|small]

The default is `orb_gcm_core` of the large build. `make synth` runs the
default. The script passes each build parameter that the block declares
(`NUM_SEG`, `MAX_SOF`, `NUM_SECY`, `NUM_RXSC`, `NUM_RULE` and `ENCRYPT=1`) as a
top-level parameter, so no wrapper is needed.

| Variable | Meaning | Default |
|---|---|---|
| `FILELISTS` | File lists to read, relative to the repository | `rtl/orb_macsec_400g.f` or `rtl/orb_macsec_100g.f` |
| `ORB_RAMS` | fakeram or fakeregfile macros that the block maps to | none |
| `NUM_CORES` | Threads for OpenROAD | `nproc` |
| `SYNTH_MEMORY_MAX_BITS` | Largest array kept in flops | 65,536 (`syn/config.mk`) |

Arrays of more than 4,096 bits are mapped to ASAP7 macros when you list the
macros in `ORB_RAMS`, which also defines `ORB_FAKERAM` for the RAM wrappers.
`orb_ram_sp` is tiled from `fakeram7_64x256` (64 words or fewer) or
`fakeram7_256x256`, and `orb_ram_1r1w` from `fakeregfile_64x64` (64 words or
fewer) or `fakeregfile_128x64`. Smaller arrays stay in flip-flops. The key
store needs `ORB_RAMS="fakeram7_256x256"` in the large build and
`ORB_RAMS="fakeram7_64x256 fakeram7_256x256"` in the small build, and the
statistics block needs `ORB_RAMS="fakeregfile_64x64 fakeregfile_128x64"`.
The replay tables of the ingress validator are flops by design (up to 32,768
bits each), which is why the configuration raises the array limit.

The script runs the flow's `synth` step and then times the netlist with
OpenSTA at the slow corner. It prints the cell count, the worst setup path
with its logic levels, and the worst setup and hold slack, and writes the
full report to `timing_wc.rpt` in the work area. It fails when the flow fails,
when synthesis infers a latch or a logic loop, when a report section is
missing, and when the setup slack is negative (exit status 2).

Note that `rst` is left out of this timing only. The reset net has no buffer
tree before placement, so its delay there means nothing. The layout run times
it after repair.

## Layout

You lay out a block with

    scripts/run_pnr.sh [BLOCK] [large|small]

With no arguments (`make pnr`), the small build top `orb_macsec_100g` is laid
out whole, and the large build unit by unit (`orb_etx`, `orb_irx`,
`orb_key_store`, `orb_stats`, `orb_regs`). Each block is synthesized first
and then taken through the flow to `finish`. The block passes when all of the
following hold:

- the detailed router reports no violation,
- every signal net with two or more pins has wires,
- the setup and hold slack is not negative at WC and BC, using the extracted
  parasitics,
- the routed netlist, simulated in Icarus with the PDK's RVT cell models from
  X, leaves 16 cycles of reset with every control output known for the next
  8 cycles.

Control outputs are the 1-bit outputs and the outputs whose names end in
`valid`, `ready`, `sop`, `eop`, `err`, `irq`, `resp` or `_en`. You can
replace the name pattern with `ORB_CONTROL_PATTERN`. The testbench is written
by `syn/gate_reset_tb.py` from the netlist ports into the work area.

## Measured results

Each unit was synthesized alone with `scripts/run_synth.sh` and timed at the
slow corner before placement, with an ideal clock and data pins only. The
command column gives what was set beyond `NUM_CORES=2` (the block name and
build are the row's). "Fanout" is the number of flip-flops that one copy of
the unit's hold enable loads, taken from the RTL or from a Yosys count of the
netlist. A unit without a hold enable shows a dash.

| Unit | Build | Cells | Flip-flops | Worst setup slack (ps) | Levels | Fanout of each enable | Set |
|---|---|---|---|---|---|---|---|
| `orb_etx_input` | small | 25,771 | 7,080 | +1,400.5 | 4 | 561 | |
| `orb_etx_classifier` | small | 24,998 | 6,223 | +1,573.1 | 10 | 1,976 | |
| `orb_etx_classifier` | large | 106,536 | 22,027 | +1,534.8 | 10 | 5,061 | |
| `orb_tx_sa` | small | 43,559 | 7,377 | +1,099.5 | 17 | 1,958 | |
| `orb_etx_scan` | small | 14,210 | 3,039 | +1,255.6 | 7 | 136 to 345 | `FILELISTS=rtl/etx.f` |
| `orb_etx_scan` | large | 36,105 | 7,901 | +1,209.6 | 7 | 136 to 685 | `FILELISTS=rtl/etx.f` |
| `orb_etx_expand` | small | 4,619 | 991 | +1,062.2 | 9 | 370, 438 per lane | `FILELISTS=rtl/etx.f` |
| `orb_etx_expand` | large | 19,642 | 3,052 | +1,156.6 | 9 | 622, 450 per lane | `FILELISTS=rtl/etx.f` |
| `orb_etx_pack` | small | 6,515 | 1,322 | +1,084.7 | 10 | 534 | `FILELISTS=rtl/etx.f` |
| `orb_etx_pack` | large | 254,401 | 14,117 | +868.8 | 23 | 1,626 | `FILELISTS=rtl/etx.f` |
| `orb_etx_tail` | small | 12,756 | 1,534 | +1,324.2 | 6 | 140, 135 per lane | `FILELISTS=rtl/etx.f` |
| `orb_etx_tail` | large | 46,784 | 5,626 | +1,314.1 | 14 | 140, 135 per lane | `FILELISTS=rtl/etx.f` |
| `orb_etx_framer` | small | 44,983 | 7,652 | +1,313.4 | 6 | as its parts | `FILELISTS=rtl/etx.f` |
| `orb_irx_input` | small | 14,903 | 2,509 | +1,308.2 | 5 | 1,680, 827 | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_input` | large | 34,689 | 5,384 | +981.7 | 29 | 3,581, 1,801 | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_parser` with its SC CAM | small | 32,435 | 7,322 | +1,513.6 | 11 | 822 to 2,352 (5 copies) | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_parser` with its SC CAM | large | 126,356 | 22,267 | +1,312.5 | 15 | 2,026 to 9,562 (5 copies) | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_precheck` | small | 36,592 | 6,050 | +1,212.6 | 17 | 1,309 gate loads | |
| `orb_irx_validator` with `orb_irx_replay` | small | 220,190 | 26,987 | +706.3 | 25 | 3,640 gate loads | `SYNTH_MEMORY_MAX_BITS=65536` |
| `orb_irx_strip` | small | 4,934 | 869 | +1,264.0 | 6 | 869 | `FILELISTS=rtl/irx.f` |
| `orb_irx_strip` | large | 16,704 | 3,443 | +1,142.1 | 9 | 3,443 | `FILELISTS=rtl/irx.f` |
| `orb_aes_sbox`, composite field | either | 361 | 0 | +780.5 | 16 | - | `FILELISTS=rtl/aes.f` |
| `orb_gcm_core` | small | 497,349 | 46,715 | +1,409.7 | 22 | 227 copies of 43 to 1,024 | `FILELISTS="rtl/aes.f rtl/gcm.f"` |
| `orb_key_store` | small | 71,318 | 7,164 | +1,133.8 | 9 | - | `ORB_RAMS="fakeram7_64x256 fakeram7_256x256"` |
| `orb_key_store` | large | 141,051 | 12,406 | +1,084.1 | 9 | - | `ORB_RAMS=fakeram7_256x256` |
| `orb_install_engine` | small | 26,356 | 2,702 | +1,251.2 | 7 | - | |
| `orb_install_engine` | large | 26,178 | 2,702 | +1,225.9 | 7 | - | |
| `orb_stats` | small | 154,739 | 28,193 | +1,001.7 | 22 | - | `ORB_RAMS="fakeregfile_64x64 fakeregfile_128x64"` |
| `orb_stats` | large | 126,505 | 19,362 | +911.4 | 21 | - | `ORB_RAMS="fakeregfile_64x64 fakeregfile_128x64"` |
| `orb_regs` | small | 14,389 | 2,419 | +950.5 | 11 | - | |
| `orb_regs` | large | 16,610 | 2,419 | +998.1 | 11 | - | |

Every unit that was timed meets 2,500 ps. The small statistics block is
larger than the large one because its arrays of 4,096 bits or less (the
egress SC banks, for example) stay in flip-flops. The `orb_etx_classifier`
rows were taken before its default egress action was reset to `PROTECT`,
which changes one reset value.

The following were not timed, and the README's known-issues list carries
them: `orb_etx_input`, `orb_tx_sa`, `orb_irx_precheck`, `orb_irx_validator`
(with `orb_irx_replay`), `orb_aes_lane`, `orb_aes_farm` and `orb_ghash` of the
large build, `orb_aes_lane`, `orb_aes_farm` and `orb_ghash` alone in the small
build (they are timed inside the small `orb_gcm_core`), and the large
`orb_gcm_core` and `orb_etx_framer` whole. The large `orb_tx_sa` and
`orb_irx_replay` runs were stopped after about an hour in ABC on a shared
machine.

The hold enables are registers everywhere. Each unit that takes a large
fanout registers `adv_next` into copies of its own, one for each group of
stages. In the GCM core and the ingress input stage and parser, a `keep`
attribute on the process of each copy stops Yosys from merging them (the
small core's netlist holds all 227). The framer's copies have no such
attribute, so Yosys merged them into one flop with a buffer tree, and the
framer rows above come from those netlists. `syn/gcm/README.md` lists the copies of the GCM core and the
S-box comparison (the table S-box took 547 cells and 311.9 ps, the composite
one 361 cells and 719.5 ps).

The small GCM core shrank from 656,460 cells to 497,349 with the composite
S-box. About 202,000 of its cells are the 560 S-boxes. Its worst setup path
runs from the key-length bit of round 12 of a key pipe through the round-13
word select and S-box to its word register (22 cells). The flow's synthesis
step took 80 minutes on a shared machine.

The small build top `orb_macsec_100g` has no figure yet. The first run
stopped on the flow's array limit (before `SYNTH_MEMORY_MAX_BITS` was raised
for the replay tables), and the second, with
`SYNTH_MEMORY_MAX_BITS=8192 ORB_RAMS="fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64"`,
was ended by the out-of-memory killer after 54 minutes in Yosys (4.8 GB)
while other builds shared the machine. Run it alone.

`scripts/run_pnr.sh` has not laid out the build tops or the large build
units. It was run on one small unit, with
`NUM_CORES=4 ORB_CONTROL_PATTERN=count scripts/run_pnr.sh orb_sync_fifo small`
(default parameters, 4,857 cells), and passed every check.

| Block | Router violations | Unrouted nets | Setup slack WC / BC | Hold slack WC / BC | Reset from X |
|---|---|---|---|---|---|
| `orb_sync_fifo` | 0 | 0 | +985.6 / +1,507.3 ps | +12.3 / +26.3 ps | pass |

## Known limitations

The AES farm dominates the size of every block that contains a GCM core. The
small core is 497,349 cells, and the large core holds 3.5 times as many
S-boxes. A layout of 60,000 ASAP7 cells takes about 18 GB, so a whole layout
of `orb_etx`, `orb_irx` or a build top is not expected to fit in 24 GB, and
they must be laid out at reduced sizes or split further.
