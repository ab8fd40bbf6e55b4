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
build tops instead (see [Build tops](#build-tops)). The script passes each build parameter that the block declares
(`NUM_SEG`, `MAX_SOF`, `NUM_SECY`, `NUM_RXSC`, `NUM_RULE` and `ENCRYPT=1`) as a
top-level parameter, so no wrapper is needed.

| Variable | Meaning | Default |
|---|---|---|
| `FILELISTS` | File lists to read, relative to the repository | `rtl/orb_macsec_400g.f` or `rtl/orb_macsec_100g.f` |
| `ORB_RAMS` | fakeram or fakeregfile macros that the block maps to | none |
| `NUM_CORES` | Threads for OpenROAD | `nproc` |
| `SYNTH_MEMORY_MAX_BITS` | Largest array kept in flops | 65,536 (`syn/config.mk`) |
| `SYNTH_HIERARCHICAL` | 1 keeps the hierarchy through mapping | 0 (flat) |
| `SYNTH_MINIMUM_KEEP_SIZE` | Smallest module kept, in NAND2 equivalents, when hierarchical | 1,000 (platform) |
| `ORB_SYNTH_TIME_LIMIT` | Wall-clock limit of the run in seconds | 4,500 |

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
OpenSTA at the slow corner. It prints the cell and flip-flop counts, the
worst setup path with its logic levels, and the worst setup and hold slack,
and writes the full report to `timing_wc.rpt` in the work area. It fails when
the flow fails, when synthesis infers a latch or a logic loop, when a report
section is missing, and when the setup slack is negative (exit status 2). A
run that reaches the time limit is stopped with exit status 3 and gives no
figure.

Hierarchical synthesis maps each kept module on its own, which bounds the
size of each ABC run and the memory of Yosys. Note that the slang front end
elaborates every instance as a module of its own
(`orb_etx_scan$orb_etx_framer.u_scan`), so identical instances are still
mapped once each. The netlist holds one module per kept instance, and the
statistics file lists each module followed by a hierarchy total. The script
takes the cell, flip-flop and macro counts from that total and fails when it
is missing. OpenSTA links the hierarchical netlist as it is, and the logic
levels count leaf cells only. On the small `orb_etx_framer`, before the
enable copies moved into `orb_copy_reg`, the flat and the hierarchical runs
gave 44,587 and 43,493 cells (2.5 % apart) and 7,670 and 7,686 flip-flops.

You get the loads of a hold enable from a flat netlist with

    syn/fanout.py NETLIST --lib LIBERTY ... [--port NAME] [--reg PATTERN]

It prints, for the named input port or for each flip-flop whose instance
name matches the pattern, the pin loads of its net and the flip-flops
reached from it through logic within one cycle.

Note that `rst` is left out of this timing only. The reset net has no buffer
tree before placement, so its delay there means nothing. The layout run times
it after repair.

## Build tops

`make synth` synthesizes both build tops, `orb_macsec_100g` and
`orb_macsec_400g`, bottom-up, and times each stitched netlist whole at the
slow corner. You run one build or both with

    scripts/synth_top.sh [small] [large]

A flat run of a build top does not finish, so each kept module is mapped on
its own, once per parameter set, and the netlists are stitched under the top.

The sources are read by the Yosys native Verilog reader. It derives one module
per distinct parameter set, so the eight data pipes of the large AES farm are
one module, and so are the lanes of both GCM cores and the farm that the two
GCM cores share. The slang front end elaborates every instance as a module of
its own, which would map the same logic up to eight times. `make elab` still
uses slang, and `syn/reader_check.py` checks that both readers give the same
design (see below).

The run has four steps:

1. Elaboration. The flow's canonicalize step reads the RTL with the native
   reader, with `ORB_FAKERAM` defined and all four RAM macros listed, so the
   key store maps to `fakeram7_64x256` and `fakeram7_256x256` and the
   statistics block to `fakeregfile_64x64` and `fakeregfile_128x64`.
   `syn/split.tcl` runs inside that step and renames each derived kept module
   after its base name and a hash of its parameters (`orb_aes_data_pipe_e2bbc7a5`).
   `syn/split.py` then writes one checkpoint per kept module, holding the
   module, every module below it that is not kept, and the kept modules
   directly below it as black boxes.
2. Mapping. Each checkpoint goes through the flow's own synthesis script
   (`make do-yosys`, `$FLOW_HOME/scripts/synth.tcl`) with `syn/config.mk`,
   so the ABC script, liberty files, dont-use list and the 2,500 ps ABC clock
   are those of a block run. Two modules are mapped at a time, largest first,
   each with its own time limit. A run that infers a latch or a logic loop
   fails.
3. Stitching. The module netlists are concatenated into
   `build/syn/top_<build>/netlist.v`. Cells, flip-flops and macros are added
   up from each module's statistics, once per instance (`syn/hier_stat.py`).
4. Timing. OpenSTA links the stitched netlist and runs `syn/timing.tcl`
   with `syn/constraint.sdc` at WC, with an ideal clock and reset left out of
   timing, as for a block. Paths between units are timed like any other. The
   large AES farm and both GCM cores of each build are then timed as their own
   tops from the same netlist, their ports taking the input and output delays
   of the SDC.

The kept modules are listed at the top of `scripts/synth_top.sh`. Every other
module is flattened into the kept module above it. Note that constants and
unused outputs do not cross a kept module's boundary, so a bottom-up netlist
can hold slightly more cells than a flat run of the same unit.

A mapped module is stored in `build/syn/parts/` under a hash of its
checkpoint and of the flow setup (`syn/config.mk`, the flow's `synth.tcl` and
the platform configuration). The hash leaves out source locations and
the counters in Yosys's automatic names, and sorts the lines, because the
counters and the line order depend on the rest of the design
(`syn/checkpoint_key.py`). A module whose elaborated RTL has not
changed is therefore not mapped again, and modules that both builds share
are mapped once. The run prints the stored wall time and memory of such a
module.

| Variable | Meaning | Default |
|---|---|---|
| `ORB_SYNTH_JOBS` | Modules mapped at a time | 2 |
| `ORB_PART_TIME_LIMIT` | Wall-clock limit of one module, in seconds | 3,600 |
| `ORB_STA_TIME_LIMIT` | Wall-clock limit of one OpenSTA run, in seconds | 3,600 |
| `ORB_STA_MEMORY_WAIT` | Longest wait for free memory before an OpenSTA run, in seconds | 1,800 |
| `ORB_MIN_FREE_GB` | Free memory needed before each Yosys start, in GB | 5 |
| `ORB_KEEP_MODULES` | Modules mapped on their own | the list in the script |
| `ORB_SKIP_MODULES` | Kept modules left unmapped, for a trial run (the top is then not timed) | none |
| `ORB_SYNTH_FRESH` | 1 maps every module again | 0 |

Before each OpenSTA run the script waits until the memory it expects is free
(3.2 kB per cell, measured on the small AES farm). The run fails when a
module does not map, when a report section or figure is missing, and when a
top misses 2,500 ps. It ends with one line per top and unit timed and a
summary.

### Results

Each row was timed at WC from a stitched netlist with `syn/timing.tcl`. The
levels count every cell between launch and capture, a macro included. The
OpenSTA column gives the wall time and peak memory of the timing run on a
shared machine.

| Top or unit | Build | Cells | Flip-flops | Macros | Worst setup slack (ps) | Levels | Worst hold slack (ps) | OpenSTA |
|---|---|---|---|---|---|---|---|---|
| `orb_macsec_100g` | small | 1,873,345 | 219,605 | 111 | +766.6 | 23 | +32.6 | 3:49, 5.0 GB |
| `orb_aes_farm` | small | 306,497 | 26,157 | 0 | +1,446.8 | 20 | +32.6 | 0:57, 0.9 GB |
| `orb_gcm_core`, egress | small | 559,707 | 49,981 | 0 | +1,446.8 | 20 | +32.6 | 1:33, 1.5 GB |
| `orb_gcm_core`, ingress | small | 629,042 | 62,924 | 0 | +1,446.8 | 20 | +32.6 | 1:43, 1.7 GB |
| `orb_aes_farm` | large | 1,034,250 | 62,612 | 0 | +1,403.9 | 12 | +32.6 | 1:59, 2.8 GB |
| `orb_gcm_core`, egress | large | 1,793,570 | 139,274 | 0 | +1,007.6 | 19 | +32.6 | 4:09, 4.8 GB |
| `orb_gcm_core`, ingress | large | 1,932,903 | 165,289 | 0 | not timed | | | stopped by the out-of-memory killer at 4.1 GB |
| `orb_macsec_400g` | large | not timed | | | | | | |

The worst path of the small top runs inside the statistics block, from the
read data of a `fakeregfile_128x64` macro of an ingress bank
(`u_macsec/u_stats/u_irx.gen_mem[2].gen_bank[0].u_bank`) through the counter
update to `update_word_reg[250]` of the same bank. No path between units is
worse. The worst path of the small AES farm and of both small GCM cores runs
from the round-12 mix register of a data pipe through the round-13 S-boxes
to the round-13 state register (`gen_lane[0].data_pipe`).

The large farm and GCM cores were timed from a netlist of their own modules,
stitched by hand from the stored module netlists of the large build. The
worst path of the large farm runs from `s0_sop_reg[1]` to the output
`key_rd_en[1]` (596.1 ps before the 500 ps output delay). The worst path of
the large egress GCM core crosses units. It starts at
`u_ks_side_delay.g_stage[32].pipe_reg[238]` of the core, runs through the
H-power address logic of `u_ghash/u_align` (17 of its 19 cells) and ends at
the output `hpw_rd_addr[0]`.

The large ingress GCM core was ended by the out-of-memory killer when other
layout runs took the machine's memory, and the large build top has not been
timed. All its modules are mapped except those of the split validator, and
its timing run is expected to need about 13 GB (2.8 kB per cell measured on
the small top).

### Reader check

You compare the two readers on one unit with

    syn/reader_check.py UNIT FILE... [--param NAME=VALUE ...] [--cycles N]

The script reads the unit with slang and with the native reader, builds a
miter of the two in Yosys, and simulates it in Icarus with every input at
random and reset held for the first 8 cycles. It fails on any cycle where
the outputs differ. A copy of `orb_irx_strip` with one comparison changed
(`count > 1` to `count > 0`) gave 1,917 mismatches in 3,000 cycles, so the
check does see a difference in the read design. The following units passed
at small-build parameters with no mismatch:

| Unit | Parameters | Cycles |
|---|---|---|
| `orb_irx_strip` | `NUM_SEG=2` | 3,000 |
| `orb_etx_expand` | `NUM_SEG=2 MAX_SOF=1` | 2,000 |
| `orb_etx_scan` | `NUM_SEG=2 MAX_SOF=1` | 2,000 |
| `orb_irx_input` | `NUM_SEG=2 MAX_SOF=1` | 2,000 |
| `orb_irx_parser` with its SC CAM | `NUM_SEG=2 MAX_SOF=1 NUM_SECY=16 NUM_RXSC=32` | 2,000 |
| `orb_tx_sa` with its register files | `NUM_SEG=2 MAX_SOF=1 NUM_SECY=16` | 2,000 |
| `orb_ghash_align` | `NUM_SEG=2 MAX_SOF=1` | 2,000 |

The check of `orb_aes_data_pipe` (`NUM_KEY=2 SELECT_W=1`) did not finish in
1,800 s on a shared machine.

The bottom-up netlists also agree with the slang block runs above. The small
`orb_irx_strip` maps to 4,932 cells and 869 flip-flops (4,934 and 869 in the
unit table), and the small `orb_etx_classifier`, `orb_irx_precheck` and
`orb_key_store` with its two install engines keep exactly the flip-flop
counts of their rows (6,223, 6,050 and 7,164) with cell counts within 2 %.
The large `orb_irx_strip` keeps its 3,443 flip-flops but maps to 21,918
cells against 16,704 in its row, so cell counts of the two readers can
differ by more than the boundary effect.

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
netlist. Figures marked (n) come from `syn/fanout.py` on the row's flat
netlist, and count the flip-flops reached from the copy through logic within
one cycle. Where the enable is an input port, the port is counted. A unit
without a hold enable shows a dash. Rows with `SYNTH_HIERARCHICAL=1` were
synthesized hierarchically. Every row was taken before the enable copies
moved into `orb_copy_reg`, except the small `orb_ghash` row and the rows
whose `FILELISTS` names `rtl/common.f`. A unit that copies an enable needs `rtl/common.f` in
`FILELISTS` now.

| Unit | Build | Cells | Flip-flops | Worst setup slack (ps) | Levels | Fanout of each enable | Set |
|---|---|---|---|---|---|---|---|
| `orb_etx_input` | small | 25,771 | 7,080 | +1,400.5 | 4 | 561 | |
| `orb_etx_input` | large | 63,124 | 17,155 | +1,403.2 | 4 | 1,399 (n, port `adv`) | |
| `orb_etx_classifier` | small | 24,998 | 6,223 | +1,573.1 | 10 | 1,976 | |
| `orb_etx_classifier` | large | 106,536 | 22,027 | +1,534.8 | 10 | 5,061 | |
| `orb_tx_sa` | small | 43,559 | 7,377 | +1,099.5 | 17 | 1,958 | |
| `orb_tx_sa` | large | not timed | | | | | |
| `orb_etx_scan` | small | 13,938 | 3,053 | +1,311.7 | 5 | middle 142 and 149 per lane, 335, load 136 per lane, 209 (n) | `FILELISTS=rtl/etx.f` |
| `orb_etx_scan` | large | 36,234 | 7,943 | +1,207.3 | 7 | middle 142 to 155 per lane, 657, load 136 per lane, 418 (n) | `FILELISTS=rtl/etx.f` |
| `orb_etx_expand` | small | 4,425 | 993 | +1,043.8 | 10 | 295 per lane, 363 (n) | `FILELISTS=rtl/etx.f` |
| `orb_etx_expand` | large | 19,747 | 3,060 | +1,080.0 | 10 | 295 per lane, 620 (n) | `FILELISTS=rtl/etx.f` |
| `orb_etx_pack` | small | 6,515 | 1,322 | +1,084.7 | 10 | 534 | `FILELISTS=rtl/etx.f` |
| `orb_etx_pack` | large | 254,401 | 14,117 | +868.8 | 23 | 1,626 | `FILELISTS=rtl/etx.f` |
| `orb_etx_tail` | small | 12,825 | 1,537 | +1,331.8 | 6 | 135 per lane, 1,225 (n) | `FILELISTS="rtl/common.f rtl/etx.f"` |
| `orb_etx_tail` | large | 46,685 | 5,635 | +1,318.1 | 6 | 135 per lane, 4,473 (n) | `FILELISTS=rtl/etx.f` |
| `orb_etx_framer` | small | 44,772 | 7,670 | +1,323.3 | 6 | scan 142, 147, 335, expand 276, 282, 363, pack 545 (n) | `FILELISTS="rtl/common.f rtl/etx.f"` |
| `orb_etx_framer` | small | 43,493 | 7,686 | +1,299.8 | 6 | as the flat run | `FILELISTS=rtl/etx.f SYNTH_HIERARCHICAL=1` |
| `orb_etx_framer` | large | 311,311 | 25,091 | +1,090.2 | 28 | as its parts | `FILELISTS=rtl/etx.f SYNTH_HIERARCHICAL=1` |
| `orb_irx_input` | small | 14,876 | 2,509 | +1,353.6 | 4 | 1,680, 827 (n) | `FILELISTS="rtl/common.f rtl/irx_front.f"` |
| `orb_irx_input` | large | 34,689 | 5,384 | +981.7 | 29 | 3,581, 1,801 | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_parser` with its SC CAM | small | 32,555 | 7,322 | +1,566.7 | 9 | 822 to 2,352 (n, 5 copies) | `FILELISTS="rtl/common.f rtl/irx_front.f"` |
| `orb_irx_parser` with its SC CAM | large | 126,356 | 22,267 | +1,312.5 | 15 | 2,026 to 9,562 (5 copies) | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_precheck` | small | 36,592 | 6,050 | +1,212.6 | 17 | 1,309 gate loads | |
| `orb_irx_precheck` | large | 50,671 | 8,476 | +1,152.6 | 7 | 8,476 (n, port `adv`) | |
| `orb_irx_validator` with `orb_irx_replay` | small | 220,190 | 26,987 | +706.3 | 25 | 3,640 gate loads | `SYNTH_MEMORY_MAX_BITS=65536` |
| `orb_irx_validator` with `orb_irx_replay` | large | not timed | | | | | `SYNTH_HIERARCHICAL=1` |
| `orb_irx_strip` | small | 4,934 | 869 | +1,264.0 | 6 | 869 | `FILELISTS=rtl/irx.f` |
| `orb_irx_strip` | large | 16,704 | 3,443 | +1,142.1 | 9 | 3,443 | `FILELISTS=rtl/irx.f` |
| `orb_aes_sbox`, composite field | either | 361 | 0 | +780.5 | 16 | - | `FILELISTS=rtl/aes.f` |
| `orb_aes_lane` | either | 133,303 | 11,414 | +1,399.9 | 20 | one copy for the first stage and one per round (RTL) | `FILELISTS=rtl/aes.f` |
| `orb_aes_farm` | small | 334,436 | 26,671 | +1,443.8 | 22 | not counted (hierarchical netlist) | `FILELISTS=rtl/aes.f SYNTH_HIERARCHICAL=1` |
| `orb_aes_farm` | large | not timed | | | | | `FILELISTS=rtl/aes.f SYNTH_HIERARCHICAL=1` |
| `orb_ghash` | small | 178,826 | 8,563 | +1,246.6 | 6 | 48 copies of 1 to 636 (n) | |
| `orb_ghash` | large | 515,215 | 22,726 | +515.4 | 21 | not counted (hierarchical netlist) | `SYNTH_HIERARCHICAL=1` |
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

The large `orb_ghash` has the smallest margin of the table. Its worst path
runs from the input `in_sop[0]` through the H-power address logic of
`orb_ghash_align` to the output `hpw_rd_addr[14]` (21 cells, 984.6 ps between
the port delays). The worst path of the large `orb_etx_framer` runs from the
ring head of the pack stage through its ring level (25 cells) and the
expander's room check to a middle-advance copy of the scan stage (28 cells
in all). The worst path of `orb_aes_lane` runs from the round-4 mix
register through the round-5 S-boxes to the round-5 state register (20
cells), flat in 560 s. The worst path of the small `orb_aes_farm` runs from the key-length
bit of round 10 of the key pipe through the round-11 key word logic to its
word register (22 cells).

The following have no figure yet, and the README's known-issues list carries
them.

| Unit | Build | Run | Reason |
|---|---|---|---|
| `orb_tx_sa` | large | flat, 4,500 s | Stopped at the time limit after about 71 minutes in ABC. The unit is one module, so hierarchical synthesis cannot split it. |
| `orb_irx_validator` with `orb_irx_replay` | large | hierarchical, 4,500 s | Stopped at the time limit after more than 50 minutes in ABC on the `orb_irx_replay` module. `orb_irx_precheck` and `orb_irx_strip` are timed alone, but the large `orb_irx_replay` and `orb_irx_outbuf` are not. |
| `orb_aes_farm` | large | hierarchical, 1,361 s, then 20 minutes | Stopped in ABC at a limit cut to the machine time that was left, after 125 modules. A second run was stopped after 21 modules for lack of session time. |
| `orb_gcm_core` | large | not run | No machine time was left. It contains the large `orb_aes_farm` and `orb_ghash`. |
| `orb_macsec_100g` (small build top) | small | not run | It must run alone on the machine, and no such window was left. |

The two earlier runs of the small build top stopped on the flow's array
limit (before `SYNTH_MEMORY_MAX_BITS` was raised for the replay tables) and
on the out-of-memory killer after 54 minutes in Yosys (4.8 GB, with
`SYNTH_MEMORY_MAX_BITS=8192 ORB_RAMS="fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64"`)
while other builds shared the machine.

The hold enables are registers everywhere. Each unit that takes a large
fanout registers `adv_next` into copies of its own, one for each group of
stages. The copies are the bits of an `orb_copy_reg` instance, one instance
for each next-cycle value (the scan stage has one for the middle advance and
one for the load enable of each buffer entry). `orb_copy_reg` registers each
copy in a process of its own with a `keep` attribute, which stops Yosys from
merging them. Note that Yosys still merges the bits of one vector register
whose process carries the attribute, so every copy needs a process of its
own. The pack stage has no copy of its own, because its enable is the tail's
`adv` register.

The flat netlists of the small units hold every copy that the RTL asks for.
The flip-flops were counted by instance name (`copies.q[`) and their loads
taken with `syn/fanout.py`. The loads and the flip-flop counts of the framer,
tail, input stage and parser are the same as before the copies moved into
`orb_copy_reg`.

| Block | Copy register | Copies in the RTL | Copies in the netlist | Flip-flops of each copy (n) |
|---|---|---|---|---|
| `orb_etx_framer` | `u_scan.mid_adv_copies` | 3 | 3 | 142, 147, 335 |
| `orb_etx_framer` | `u_scan.gen_load[0..4].load_copies` | 3 for each of 5 entries | 15 | 136, 136, 209 for each entry |
| `orb_etx_framer` | `u_expand.mid_adv_copies` | 3 | 3 | 276, 282, 363 |
| `orb_etx_tail` | `adv_copies` | 4 | 4 | 135, 135, 1,225, and the `adv` port |
| `orb_irx_input` | `adv_copies` | 2 | 2 | 1,680, 827 |
| `orb_irx_parser` | `adv_copies` | 5 | 5 | 1,634, 1,634, 2,352, 822, 875 |
| `orb_ghash` | `adv_copies` and `adv_copy` of the unit, its alignment, multipliers and delay lines | 48 | 48 | 1 to 636 |

Before the move, the small core's netlist held all 227 copies of the GCM
core, and the large framer held nine middle-advance copies each in the scan
and expander and 36 load-enable copies in the scan. Neither has been
synthesized since. `syn/gcm/README.md` lists the copies of the GCM core and the
S-box comparison (the table S-box took 547 cells and 311.9 ps, the composite
one 361 cells and 719.5 ps). The `orb_aes_sbox` and small `orb_gcm_core`
rows were taken while each round still instantiated `orb_aes_sbox`, before
the S-box logic moved into a shared function.

The small GCM core shrank from 656,460 cells to 497,349 with the composite
S-box. About 202,000 of its cells are the 560 S-boxes. Its worst setup path
runs from the key-length bit of round 12 of a key pipe through the round-13
word select and S-box to its word register (22 cells). The flow's synthesis
step took 80 minutes on a shared machine.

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
