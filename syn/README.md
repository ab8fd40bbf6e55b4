# Synthesis and layout

Every block of Oribi-MACsec is implemented on ASAP7 with OpenROAD-flow-scripts
from one configuration (`syn/config.mk`) and one constraint file
(`syn/constraint.sdc`). The scripts set the design name, sources and build
parameters, so you never edit the configuration to change blocks. All flow
output goes to `build/syn/<block>_<build>/`.

Two make targets run the scripts of this folder.

| Target | Script | Scripts and files it uses |
|---|---|---|
| `make synth` | `scripts/synth_top.sh` | `syn/split.tcl` and `syn/split.py` to cut the design into modules, `syn/timing.tcl` |
| `make pnr` | `scripts/run_pnr.sh` | `syn/blocks.tsv`, `scripts/run_synth.sh` (with `syn/cut_block.sh` and `syn/timing.tcl`), `syn/repair_hold.tcl` and, for a row that sets `ORB_M6_ADJUSTMENT`, `syn/fastroute.tcl` inside the flow, then `syn/signoff.tcl`, `syn/check_block.py`, `syn/gate_reset_tb.py`, and `syn/netlist_test.sh` with `syn/netlist_model.py` |

Both read `syn/config.mk` and `syn/constraint.sdc`. The layout-only S-box
block of the list is `syn/orb_aes_sbox_layout.v` (`syn/sbox_layout.f`).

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
uses slang.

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
3. Stitching and counting. The module netlists are concatenated into
   `build/syn/top_<build>/netlist.v`. `syn/count_cells.py` then reads each
   module netlist once, counts the instances in each module by type, and sums
   the counts down the hierarchy, each kept module as often as it is
   instantiated. A cell is a leaf instance, so a kept-module instance is not
   counted itself. Flip-flops are the `DFF*` cells and macros the `fakeram*`
   and `fakeregfile*` cells, and the area is the sum of the `area` of each
   cell in the slow-corner liberty files. The script keeps only counts, so
   it needs a few MB whatever the size of the netlist (11.6 s on the 680 MB
   large netlist). On the small build it gave exactly the cell, flip-flop,
   macro and area figures of the Yosys `stat -top` command that it replaces,
   and the same count of each cell type.
4. Timing. OpenSTA links the stitched netlist and runs `syn/timing.tcl`
   with `syn/constraint.sdc` at WC, with an ideal clock and reset left out of
   timing, as for a block. The AES farm and the GCM core of the egress and
   the ingress path are timed as their own tops from the same netlist, their
   ports taking the input and output delays of the SDC. The top is then timed
   whole, and paths between units are timed like any other.

When OpenSTA on the whole top would need more memory than the machine can
give (`ORB_STA_MAX_GB`), the top is timed through its units instead. Each
instance directly under `u_macsec` (`u_etx`, `u_irx`, `u_key_store`,
`u_regs` and `u_stats`) is timed as its own top from the same netlist, with
the port delays of the SDC, one OpenSTA run at a time. Note that the paths
between these units through `orb_macsec`, and the few cells of
`orb_macsec` outside them, are then not timed. The run says so in its log,
in each unit's result line and in the summary. The large build (6.9 million
cells, about 20 GB) is timed this way on a 24 GB machine, and the small build
is timed whole.

The kept modules are listed at the top of `scripts/synth_top.sh`. Every other
module is flattened into the kept module above it. Note that constants and
unused outputs do not cross a kept module's boundary, so a bottom-up netlist
can hold slightly more cells than a flat run of the same unit.

A mapped module is stored in `build/syn/parts/` under a hash of its
checkpoint and of the flow setup (`syn/config.mk`, the flow's `synth.tcl` and
the platform configuration). The hash leaves out source locations and
the counters in Yosys's automatic names, and sorts the lines, because the
counters and the line order depend on the rest of the design. A module whose
elaborated RTL has not changed is therefore not mapped again, and modules
that both builds share are mapped once. The run prints the stored wall time
and memory of such a module.

| Variable | Meaning | Default |
|---|---|---|
| `ORB_SYNTH_JOBS` | Modules mapped at a time | 2 |
| `ORB_PART_TIME_LIMIT` | Wall-clock limit of one module, in seconds | 3,600 |
| `ORB_STA_TIME_LIMIT` | Wall-clock limit of one OpenSTA run, in seconds | 3,600 |
| `ORB_STA_MEMORY_WAIT` | Longest wait for free memory before an OpenSTA run, in seconds | 1,800 |
| `ORB_STA_MAX_GB` | Largest OpenSTA run, in GB. A larger top is timed through its units, and a larger unit fails | total memory less 4 GB |
| `ORB_MIN_FREE_GB` | Free memory needed before each Yosys start, in GB | 5 |
| `ORB_KEEP_MODULES` | Modules mapped on their own | the list in the script |
| `ORB_SKIP_MODULES` | Kept modules left unmapped, for a trial run (the top is then not timed) | none |
| `ORB_SYNTH_FRESH` | 1 maps every module again | 0 |

Before each OpenSTA run the script waits until the memory it expects is free
(3.2 kB per cell, measured on the small AES farm, and 2.9 kB per cell above
three million cells, from the large top's 16.1 GB). The run fails when a
module does not map, when a top or unit is not timed, when a report section
or figure is missing, and when a top or unit misses 2,500 ps. It ends with
one line per top and unit timed and a summary.

### Results

The large build was synthesized from an empty store by `make synth`'s script
(`scripts/synth_top.sh large`, with `ORB_SYNTH_JOBS=3`) on the RTL of this
version, with one layout and three simulations beside it for its first half
hour and the machine to itself after. It took 1 h 03 min from the start of
elaboration to the end of its last OpenSTA run, 101 processor-minutes, and
peaked at 17.5 GB in the Yosys cell count of the stitched netlist (17.1 GB)
and 16.1 GB in the OpenSTA run of the top. The small top was synthesized
again on the RTL of this version from the store of an earlier run, which
mapped again only the units whose RTL had changed (`ORB_SYNTH_JOBS=4`, an
otherwise idle machine). Its AES farm and GCM core rows come from that
earlier run, on commit `2115dd6`: the RTL of the AES, GHASH and GCM units
has not changed since, and the large farm and cores of this version gave
the same counts and slacks as on that commit. Each row was timed at WC from
the stitched netlist with `syn/timing.tcl`. The levels count every cell
between launch and capture, a macro included.

| Top or unit | Build | Cells | Flip-flops | Macros | Worst setup slack (ps) | Levels | Worst hold slack (ps) | OpenSTA |
|---|---|---|---|---|---|---|---|---|
| `orb_macsec_100g` | small | 1,876,953 | 219,606 | 111 | +766.3 | 23 | +32.6 | 1:28, 5.0 GB |
| `orb_aes_farm` | small | 306,460 | 26,157 | 0 | +1,373.2 | 22 | +32.6 | 1:14, 0.9 GB |
| `orb_gcm_core`, egress | small | 559,669 | 49,981 | 0 | +1,373.2 | 22 | +32.6 | 1:16, 1.6 GB |
| `orb_gcm_core`, ingress | small | 629,004 | 62,924 | 0 | +1,373.2 | 22 | +32.6 | 1:39, 1.7 GB |
| `orb_aes_farm` | large | 1,034,060 | 62,612 | 0 | +1,322.6 | 12 | +32.6 | 1:06, 2.8 GB |
| `orb_gcm_core`, egress | large | 1,793,372 | 139,274 | 0 | +780.1 | 18 | +32.6 | 1:53, 4.7 GB |
| `orb_gcm_core`, ingress | large | 1,932,705 | 165,289 | 0 | +780.1 | 18 | +32.6 | 1:52, 5.0 GB |
| `orb_macsec_400g` | large | 5,998,191 | 557,461 | 204 | +406.6 | 7 | +32.6 | 5:16, 16.1 GB |

Every path of every unit is timed in the stitched top, so the two top rows
also bound every unit of each build at the slow corner before placement.
This no longer holds for the large build with the channelized mode, which is
timed through its units (see below).
The run on commit `2115dd6`, before the frame-mark fixes, had given the
small top 1,873,730 cells and +766.3 ps and the large top 5,999,583 cells
and +406.6 ps, on the same worst paths.

The worst path of the small top runs inside the statistics block, from the
read data of a `fakeregfile_128x64` macro of an ingress bank
(`u_macsec/u_stats/u_irx.gen_mem[2].gen_bank[0].u_bank`) through the counter
update to `update_word_reg[250]` of the same bank. No path between units is
worse. The worst path of the small AES farm and of both small GCM cores runs
from the 256-bit key register of round 12 of the first key pipe
(`gen_key[0].key_pipe.gen_round[12].key_round.out_k256_reg`) through the
round-13 word logic to `word_reg[29]` of round 13.

The worst path of the large farm runs from `s0_sop_reg[1]` to the output
`key_rd_en[1]`. The worst path of each large GCM core starts at
`u_ks_side_delay.gen_stage[32].stage_reg[238]` of the egress core (`[843]` in
the ingress core), runs through the H-power address logic of
`u_ghash/u_align` and ends at the output `hpw_rd_addr[6]`.

The worst path of the large top runs from the input `m_etx_ready` through the
egress tail's advance logic to the enable copies of the egress AES farm
(`u_macsec/u_etx/u_gcm/u_farm/adv_copies.copy_reg[0]`), 1,850.3 ps of
arrival. The last gate of that path drives 340 pins with no buffer tree before
placement, so the layout's repair decides its real margin.

The log of the large run gives the mapping time and memory of each module.
The longest were the two largest register files (492,310 and 375,276 cells,
11:53 and 9:03), the packer (9:18) and a register file of 206,072 cells
(5:01). The scan and the tail
needed the most memory to map (3.9 and 3.4 GB), and every other module 1.6 GB
or less. On the loaded machine of the run on commit `2115dd6`, the large build
had taken 3 h 12 min and the small build 2 h 48 min from an empty store.

No make target takes the module netlists of a `make synth` run out of
reset. `make pnr` checks the reset of every block that it lays out (see
[Checks](#checks)). The results of an earlier check of every module netlist
came from a script that has been removed, and are left out.

No make target compares the native reader with slang. The results of an
earlier comparison by random simulation of seven small-build units came from
a script that has been removed, and are left out.

The bottom-up netlists also agree with the slang block runs above. The small
`orb_irx_strip` maps to 4,932 cells and 869 flip-flops (4,934 and 869 in the
unit table), and the small `orb_etx_classifier`, `orb_irx_precheck` and
`orb_key_store` with its two install engines keep exactly the flip-flop
counts of their rows (6,223, 6,050 and 7,164) with cell counts within 2 %.
The large `orb_irx_strip` keeps its 3,443 flip-flops but maps to 21,918
cells against 16,704 in its row, so cell counts of the two readers can
differ by more than the boundary effect.

### Results of the channelized RTL

Both build tops were synthesized on the RTL of the channelized mode (commit
`31c856b`) by `scripts/synth_top.sh large
small` from an empty store, `ORB_SYNTH_JOBS=3`, beside long simulations. The
large build holds 6,887,563 cells in a 680 MB stitched netlist. The Yosys
count would have needed about 29 GB and OpenSTA on the whole top about 20 GB,
so the large top was timed through its units with the streaming count on the
same store (`ORB_STA_MAX_GB=12`), and the paths between those units through
`orb_macsec`, and its 13 cells of glue, were not timed. The small top was
timed whole. Each row was timed at WC from the stitched netlist. The hold
slack of every row is +32.6 ps or more. The rows of the small top and the
large `u_irx` are of commit `a259831`, after the output buffer's rule changed
(rule 3 below) and the ingress input stage's token grant changed, and every
other row gave the same figures on that commit. The large build then holds
6,903,499 cells.

| Top or unit | Build | Cells | Flip-flops | Macros | Worst setup slack (ps) | Levels | Worst setup path | OpenSTA |
|---|---|---|---|---|---|---|---|---|
| `orb_macsec_100g` | small | 2,004,447 | 233,275 | 111 | +193.9 | 3 | `u_irx/u_validator/u_outbuf/count[2]` to `u_irx/u_gcm/gen_next.u_ks_next_delay.adv_copies.copy_reg[0]` | 1:38, 5.4 GB |
| `orb_aes_farm`, egress | small | 306,458 | 26,157 | 0 | +1,379.0 | 23 | key pipe round 9 to round 10 | 0:19, 1.0 GB |
| `orb_aes_farm`, ingress | small | 405,036 | 30,715 | 0 | +1,358.6 | 23 | key pipe round 6 to round 7 | 0:22, 1.2 GB |
| `orb_gcm_core`, egress | small | 560,211 | 50,104 | 0 | +1,379.0 | 23 | as the farm | 0:29, 1.6 GB |
| `orb_gcm_core`, ingress | small | 747,432 | 73,410 | 0 | +1,358.6 | 23 | as the farm | 0:35, 2.0 GB |
| `orb_macsec_400g` | large | 6,887,563 | not read | 204 | not timed whole | | | |
| `orb_aes_farm`, egress | large | 1,047,515 | 64,669 | 0 | +1,360.5 | 21 | key pipe round 11 to round 12 | 1:01, 2.8 GB |
| `orb_aes_farm`, ingress | large | 1,156,524 | 69,255 | 0 | +1,338.5 | 25 | key pipe round 4 to round 5 | 1:03, 3.1 GB |
| `orb_gcm_core`, egress | large | 1,835,038 | 146,943 | 0 | +641.8 | 18 | `u_ks_side_delay` to `hpw_rd_addr[5]` | 1:32, 4.8 GB |
| `orb_gcm_core`, ingress | large | 2,102,687 | 183,349 | 0 | +641.8 | 18 | `u_ks_side_delay` to `hpw_rd_addr[5]` | 1:37, 5.5 GB |
| `u_etx` | large | 3,087,211 | 290,117 | 0 | +183.8 | 6 | `m_etx_ready` to `u_gcm/u_farm/adv_copies.copy_reg[0]` | 2:29, 8.4 GB |
| `u_irx` | large | 3,442,683 | 328,434 | 0 | -743.5 | 4 | `u_validator/u_outbuf/count[2]` to `u_gcm/gen_next.u_ks_next_delay.adv_copies.copy_reg[0]` | 2:55, 9.3 GB |
| `u_key_store` | large | 230,962 | 21,640 | 54 | +972.1 | 6 | `gen_dir[1].u_engine/copy_reg[0]` to an H-power RAM macro | 0:30, 2.1 GB |
| `u_regs` | large | 17,657 | 2,754 | 0 | +956.8 | 12 | `s_axil_awaddr[3]` to `s_axil_wready` | 0:23, 1.8 GB |
| `u_stats` | large | 124,973 | 19,390 | 150 | +767.7 | 25 | egress bank RAM macro to `update_word_reg[53]` | 0:26, 2.0 GB |

On the RTL of commit `31c856b`, `make synth` failed in both builds on the
same net. The ingress output buffer computed `adv_next` from `m_irx_ready`,
`chan_en` and the strip's valid, and that net drives the enable copies of
the ingress GCM core with no buffer tree before placement. In the large
`u_irx` the path from `chan_en` arrived 793.7 ps late with the SDC's 500 ps
input delay and would still have missed by 293.7 ps without it.

Four rules of the buffer were tried. The last is in this version:

| Attempt | Rule | Synthesis | Simulation |
|---|---|---|---|
| 1a | Count plus this cycle's pushes, without its pop, against the limit chosen by `chan_en` | small top +716.1 ps (large build not run) | not run long |
| 1b | As 1a with the limit registered | small top -329.4 ps, large `u_irx` -769.8 ps (the strip's valid is still in the path) | `tb_chan_random_long` failed on 13 checks, from a fault of the testbench's model (below) |
| 2 | Registered count against a registered threshold (the count plus the most pushes of a cycle) | small top +716.1 ps, large `u_irx` +96.3 ps (40 levels in the input stage from `chan_en`), every unit positive | `s_irx_ready` fell under saturated channelized ingress in `tb_chan_perf_65` and `tb_chan_perf_1518`, because the pipeline stopped a cycle early while double beats from the strip raised the count |
| 3 | Registered count against a registered limit one above that of the exact rule (7 and 3), with room for two cycles of the most pushes (11 and 5 entries) | small top +193.9 ps, large `u_irx` -743.5 ps | every figure of the performance rows as before, `tb_chan_random_long` passes |

The 13 failed checks of rule 1b came from the testbench. The model put a
newly installed receive SA in use only when the host's first `INST_STATUS`
read showed the install done, which can come cycles after the first cycle in
which `INSTALL_DONE` reads 1. A frame of that SA accepted in between was
judged by the model against the old state, while the RTL used the new key, as
`doc/interface.rst` (Commit rule) requires. The stall rule only moved such a
frame into that gap. The host now takes the end of an install that is the
only command open from the rise of `irq`, the same seed passes on rule 1b
with that fix, and `tb_chan_install_end` drives frames of the SA in every
cycle around the end of 16 installs.

With rule 3, the small top (2,004,581 cells, 233,275 flip-flops on commit
`4bbe034`) meets
2,500 ps, from the buffer's `count` register to the same enable copy in 3
levels. The large `u_irx` (3,442,671 cells, 328,423 flip-flops) still misses
by 743.5 ps on the same net, now from a register: the logic takes 244 ps
and the last gate, a `HB1xp67` that drives all 492 enable copies of the
ingress GCM core's delay lines, takes 2,495 ps at a slew of 5.5 ns. Rule 2
met timing in the same place only because the mapper had buffered that net
in its run. This is a miss of fanout before placement, which the
layout's repair would buffer, but `make synth` counts it. The fix left is
a first level of kept copies in the GCM core, loaded from the buffer's
decision of one cycle earlier (its count after this cycle's pushes and pop),
each driving a share of the enable copies. That changes the port between
the buffer and the GCM core that both directions share. Every other unit of
both builds is as in the table above.

These figures are from `scripts/synth_top.sh small large` on commit
`4bbe034`, and again on commit `a259831` with the same slacks and paths,
each from the module store of the run before it, so only the changed
modules were mapped again. The run read `syn/config.mk` as it was before
the macro halo became a block setting (`ORB_MACRO_HALO`), a change that acts
on the floorplan only, because the store is keyed by that file's text.

The area that the mode added was measured by counting both versions of the
large build with the same scripts and flow settings: the RTL of release 1.0
(`rtl/` of commit `e955009`) and that of this version, each mapped by
`scripts/synth_top.sh large` with the cell count of `syn/count_cells.py` and
without the timing runs, and this version's figures from the count of
`make synth` on commit `a259831`. The release 1.0 count gave the same cells
and flip-flops as the run recorded for that release. Areas are at the slow
corner and include the 204 RAM macros, which both versions share.

| Unit | Cells, release 1.0 | Cells, this version | Flip-flops, release 1.0 | Flip-flops, this version | Area, release 1.0 (um^2) | Area, this version (um^2) | Area added (um^2) |
|---|---|---|---|---|---|---|---|
| `orb_macsec_400g` | 5,998,191 | 6,903,499 | 557,461 | 662,336 | 952,983.9 | 1,065,159.2 | 112,175.3 (11.8 %) |
| `u_etx` | 2,581,873 | 3,087,211 | 236,578 | 290,117 | 331,760.6 | 392,011.6 | 60,251.0 |
| `u_irx` | 3,132,428 | 3,442,683 | 286,668 | 328,434 | 397,582.7 | 438,765.4 | 41,182.7 |
| `u_key_store` | 142,537 | 230,962 | 12,406 | 21,640 | 165,965.4 | 176,454.0 | 10,488.6 |
| `u_regs` | 16,371 | 17,657 | 2,419 | 2,754 | 2,161.5 | 2,413.7 | 252.2 |
| `u_stats` | 124,973 | 124,973 | 19,390 | 19,390 | 55,512.9 | 55,512.9 | 0 |

The egress packer alone now maps to 683,908 cells (one segment ring per
channel), and the large ingress farm grew from 1,034,060 to 1,156,524 cells
with its extra lane. The large packer took 27:44 and 2.3 GB to map, and the
scan and the tail took the most memory to map (4.4 and 3.4 GB).

### Results of the release RTL

Both build tops were synthesized on the RTL of this version (commit
`9116ff8`, run from commit `7853d9e`) by `scripts/synth_top.sh small` and
`scripts/synth_top.sh large`, `ORB_SYNTH_JOBS=2` and `ORB_STA_MAX_GB=12`,
from the module store of a run of both tops on commit `5334b9b`, so only
the modules that the fixes of the receive snapshot and the late cut frame
changed were mapped again. The runs shared the machine with layouts, long
simulations and a CI run. The small top was timed whole, and the large top
(6,914,212 cells) through its units as above, so the paths between its units
and the 13 cells of `orb_macsec` outside them were not timed. Each row was
timed at WC from the stitched netlist. The hold slack of every row is +32.6
ps or more. The large run took 54:49 of wall time from its start, mostly
waiting for memory, with a peak of 9.4 GB.

| Top or unit | Build | Cells | Flip-flops | Macros | Worst setup slack (ps) | Levels | Worst setup path | OpenSTA |
|---|---|---|---|---|---|---|---|---|
| `orb_macsec_100g` | small | 2,058,992 | 236,183 | 111 | +766.3 | 23 | statistics bank RAM macro of `u_stats/u_irx` to `update_word_reg[250]` | 2:05, 5.5 GB |
| `orb_aes_farm`, egress | small | 306,637 | 26,160 | 0 | +1,369.9 | 23 | key pipe round 11 to round 12 | 0:30, 1.0 GB |
| `orb_aes_farm`, ingress | small | 405,430 | 30,720 | 0 | +1,380.9 | 23 | key pipe round 12 to round 13 | 0:34, 1.2 GB |
| `orb_gcm_core`, egress | small | 560,875 | 50,112 | 0 | +1,369.9 | 23 | as the farm | 0:46 |
| `orb_gcm_core`, ingress | small | 792,324 | 75,956 | 0 | +1,380.9 | 23 | as the farm | 1:04 |
| `orb_macsec_400g` | large | 6,914,212 | 658,421 | 204 | not timed whole | | | |
| `orb_aes_farm`, egress | large | 1,047,227 | 64,673 | 0 | +1,312.1 | 11 | `s0_sop_reg[1]` to `key_rd_en[1]` | 1:35, 2.9 GB |
| `orb_aes_farm`, ingress | large | 1,155,792 | 69,261 | 0 | +1,342.9 | 11 | `s0_sop_reg[1]` to `key_rd_en[1]` | 1:44, 3.1 GB |
| `orb_gcm_core`, egress | large | 1,837,688 | 146,952 | 0 | +511.8 | 23 | `u_ks_side_delay` to `hpw_rd_addr[4]` | 2:12, 4.9 GB |
| `orb_gcm_core`, ingress | large | 2,152,549 | 186,418 | 0 | +700.9 | 18 | `u_ks_side_delay` to `hpw_rd_addr[2]` | 2:47, 5.6 GB |
| `u_etx` | large | 3,135,041 | 295,310 | 0 | +511.8 | 23 | as the egress GCM core | 4:27, 8.6 GB |
| `u_irx` | large | 3,405,176 | 319,326 | 0 | +174.9 | 46 | `u_input/tok_queue.tok_count_reg[11]` to `u_input/out_icv_reg[182]` | 4:00, 9.2 GB |
| `u_key_store` | large | 231,352 | 21,640 | 54 | +974.9 | 6 | `gen_dir[1].u_engine/copy_reg[0]` to an H-power RAM macro | 0:47, 2.1 GB |
| `u_regs` | large | 17,657 | 2,754 | 0 | +956.8 | 12 | `s_axil_awaddr[3]` to `s_axil_wready` | 0:36, 1.9 GB |
| `u_stats` | large | 124,973 | 19,390 | 150 | +767.7 | 25 | egress bank RAM macro to `update_word_reg[53]` | 0:40, 2.0 GB |

Every top and unit meets 2,500 ps. The enable of the ingress GCM core, the
miss of the channelized RTL (-743.5 ps in the large `u_irx`), is now driven
through the registered first level of copies (Results of the early enable
decision) and is no longer the worst path of either build. The worst path
of the large `u_irx` is the ingress input stage's ICV gather from its token
count, 46 levels with +174.9 ps. The small top on commit `5334b9b`, before
the two fixes, gave the same slack and path with 2,056,747 cells.

### Results of the early enable decision

The GCM cores now take their enable as `adv_next_early`, the owner's decision
one cycle before `adv_next`. The core, the farm and GHASH register it into a
first level of copies, and each first-level copy drives at most 60
second-level copies (`doc/internals.rst`, GCM core). The decision net of the
large ingress path therefore drives 12 flip-flops (11 first-level copies and
the output buffer's own register) instead of the 492 enable copies of the
core, and that of the large egress path 10 instead of 340. `m_irx_ready`
and `m_etx_ready` reach no enable copy.

`make synth` was started on commit `a259e84` as `scripts/synth_top.sh large`
with `ORB_SYNTH_JOBS=4`, from an empty module store, on a machine shared with
other builds and simulations at a load of 20 to 26 on 8 cores. The mapping
ran at about a quarter of a core per module (28 min for the data pipe, 33 min
for each farm, 31 min for the key store), so the run was stopped after 5 of
its 43 modules, and it gives no figure for the large `u_irx`, the large
`u_etx` or the small top. The owners' decision logic was timed in block runs
of `scripts/run_synth.sh` on the same commit (flat, slow corner).

| Block | Build | Cells | Flip-flops | Worst setup slack (ps) | Worst setup path | Path to `adv_next_early` |
|---|---|---|---|---|---|---|
| `orb_irx_outbuf` | large | 105,325 | 15,169 | +1,178.2 | `m_ready` to `overflow` | from `count[0]`, 323.4 ps, 5 cells |
| `orb_etx_tail` | small | 20,843 | 2,637 | +1,500.2 | `skid_rd_reg[1]` to `m_etx_chan[0]` | from `skid_count_reg[1]`, 129.6 ps |

The decision leaves the output buffer 323.4 ps after the clock, where the
earlier rule arrived after 244 ps of logic and then took 2,495 ps in the gate
that drove all 492 copies. The net from the buffer to the first level and the
first-level copies themselves are timed only in the stitched `u_irx`, which
this run did not reach.

## Layout

Neither build top can be laid out whole on a 24 GB machine, because a layout
of 60,000 ASAP7 cells takes about 18 GB. The design is therefore laid out
block by block. A unit of 40,000 cells or fewer is laid out as it is, and a
larger unit through its parts. `syn/blocks.tsv` lists the blocks, and

    scripts/run_pnr.sh [NAME ...]

lays out the named blocks, or every block of the list in its order when you
give none (`make pnr`). Each block is synthesized with
`scripts/run_synth.sh`, taken through the flow to `finish` and checked. The
script ends with one line per block and a count such as `17 passed, 0
failed`, and its exit status is non-zero when a block fails. You can still
lay out a module that the list does not hold with
`scripts/run_pnr.sh MODULE large|small`, which uses its build parameters
and the reset check only.

| Column of `syn/blocks.tsv` | Meaning |
|---|---|
| name | Name of the block and of its work area `build/syn/<name>/` |
| module | Top module |
| build | `large` or `small` build parameters |
| lists | File lists to read (`FILELISTS`), or `-` for the build's top list |
| params | `NAME=VALUE` parameters beyond the build's own (`ORB_PARAMS`) |
| rams | RAM macros (`ORB_RAMS`) |
| cut | Submodules cut out of the block, then `-PATTERN` ports dropped (`ORB_CUT`) |
| flow | `NAME=VALUE` flow settings of the block, such as `CORE_UTILIZATION` |
| reset | `yes` for the reset check, `no` for a block without a reset input |
| test | Unit test run on the routed netlist, or `-` |

Columns are separated by tabs, and `-` marks an empty field.

| Variable | Meaning | Default |
|---|---|---|
| `ORB_PNR_TIME_LIMIT` | Wall-clock limit of one layout in seconds | 7,200 |
| `NUM_CORES` | Threads for OpenROAD | 4 |
| `ORB_PNR_MIN_FREE_GB` | Available memory that a layout waits for | 5 |
| `ORB_PNR_CHECK_ONLY` | Set to 1 to check an existing layout again without running the flow | unset |
| `ORB_PNR_SYNTH_ONLY` | Set to 1 to stop after synthesis and run the reset check on the synthesized netlist (`1_2_yosys.v`) | unset |
| `ORB_CONTROL_PATTERN` | Names of the wide outputs that the reset check watches | see below |
| `ORB_ADVANCE_PATTERN` | Names of the inputs that the reset check drives high after reset, empty for none | see below |
| `ORB_HOLD_BUFFER_PERCENT` | Hold buffers that timing repair may insert, in percent of the instances | 60 |

### Checks

A block passes when all of the following hold:

- the detailed router reports no violation,
- every signal net with two or more pins has wires,
- the setup and hold slack is not negative at WC and BC, using the
  parasitics extracted from the routed layout,
- the routed netlist, simulated in Icarus with the PDK's RVT cell models from
  X, leaves 16 cycles of reset with every control output known for the next
  8 cycles, while its advancing inputs are held high,
- the block's unit test, where the list names one, passes on the routed
  netlist.

The router's count is the last `Number of violations` of `5_2_route.log`.
`syn/signoff.tcl` runs in the flow on `6_final.odb` with `6_final.spef` and
prints the unrouted nets and the worst setup and hold slack of each corner.
`syn/check_block.py` reads these reports and the cell count, area and
utilization of `5_1_grt.json`, and fails when a report is missing or when a
line of the sign-off output does not parse.

Control outputs are the 1-bit outputs and the outputs whose names end in
`valid`, `ready`, `sop`, `eop`, `err`, `irq`, `resp` or `_en`. The testbench
is written by `syn/gate_reset_tb.py` from the netlist ports. Blocks without
a reset input (the AES round stages and the GF(2^128) multiplier) skip this
check, and the table below says so.

Every input is held at 0 during reset. When reset is released, the testbench
drives high the inputs that let the block advance, so that empty beats move
through every pipeline stage during the 8 checked cycles. These are the
inputs whose names end in `ready`, `_idle` or `_pop`, and the advance inputs
`adv`, `adv_next` and `adv_next_early` with their prefixed forms (`back_adv`,
`mid_adv_next`). Valid inputs and every other input stay at 0. A control
output that loads from a register without reset at the first advance is then
unknown, which a testbench without advances cannot show. The advancing
inputs stay low during reset on purpose, because 16 advances would fill the
registers without reset with known values and hide them. The testbench
prints the inputs that it drives high. `ORB_ADVANCE_PATTERN` replaces the
pattern (`--advance` of the script), and an empty value gives the earlier
check, which holds every input at 0 after reset.

`ORB_PNR_SYNTH_ONLY=1` stops each block after synthesis and runs the reset
check on the synthesized netlist instead of the routed one. The other checks
and the unit test are not run, and the result line names the mode.

### Unit tests on the routed netlist

`syn/netlist_test.sh` reads the ASAP7 libraries with `read_liberty`, which
turns every cell, flip-flops included, into logic, then reads `6_final.v`,
flattens it and writes a plain Verilog model. The model declares the
parameters that the block was built with and stops the simulation when the
testbench asks for other values. The unit testbench is then built with
Verilator on the model in place of the RTL. A register that a testbench reads
inside the block is rebuilt in the model from its flip-flops, and the run
fails when a bit of it was optimized away.

| Test | Block | How the netlist is used |
|---|---|---|
| `etx_classifier` | `orb_etx_classifier` | In place of the RTL |
| `install` | `orb_install_engine` | Both engines of the key store RTL are the netlist. The key store gives its two engines different `CHAN_LSB`, which a one-channel engine reads only in its branch for more than one channel, so with one channel the model declares `CHAN_LSB` without checking its value, and the script fails if the engine's RTL names `CHAN_LSB` in more places than its declaration and that branch. The interlock assertions read a register inside the engine and are left out, so the key store checker and the testbench's own model judge it. |
| `irx_parser` (`UNIT=buf`) | `orb_irx_front_buf` | In place of the RTL, `count_reg` rebuilt from its flip-flops |
| `regs` | `orb_regs` | In place of the RTL, with both bound checkers, which read ports only |

On the RTL of this version the `irx_parser` test passes on the routed
netlist of the whole small parser, and the front buffer, the classifier, the
small install engine and the large register block pass their tests on their
routed netlists (Layouts of the release RTL). The large install engine has
no passing netlist test: its four-channel row is past the size of a block,
and the one-channel row runs none, because the key store of the large build
has four channels. The `regs`
run at the small build was tried on the synthesized netlist of its block
(`1_2_yosys.v`) in place of `6_final.v` and passed there. The `regfile` test of `dv/unit/regfile` has passed on the routed
netlists of seven register file blocks.

The test `tb_smoke` builds `tb_smoke_100g` or `tb_smoke_400g` with a netlist
in place of the build top's RTL, for example the stitched netlist of
`make synth`:

    syn/netlist_test.sh build/smoke orb_macsec_100g small tb_smoke build/syn/top_small/netlist.v

The RAM macros have no cell function, so they stay instances and get
behavioural models written from the pins of their Liberty files. With
`ORB_MODEL_CELLS=1` the script keeps the netlist's hierarchy and turns each
cell into a module of logic instead of flattening, which needs far less
memory in Yosys. The script passed on the synthesized small `orb_ghash_align`
(18,908 cells) in place of its RTL inside `tb_smoke_100g`. On the stitched
small netlist (1,873,730 cells) it has not run to the end in four starts.
The last had the machine to itself and no memory limit, and its peak memory
was not recorded:

| Start | Memory limit | Stopped in | Wall time |
|---|---|---|---|
| Flat model | 4 GB (`ulimit -v`) | Yosys, out of memory while reading the netlist | 8:12 |
| `ORB_MODEL_CELLS=1` | 4 GB | Verilator, out of memory (Yosys took 83 MB) | 5:14 |
| `ORB_MODEL_CELLS=1` | 9 GB | Verilator at 1.5 GB, ended by hand after 4 minutes to free memory for a timing run | about 4 min |
| `ORB_MODEL_CELLS=1` | none, the machine to itself (24 GB) | Verilator, still compiling the model when the run's time limit of 4,200 s ended it | 70 min |

A flat model took about 12.5 kB in Yosys for each cell on the two block
netlists measured, which puts the flat top near 24 GB (an estimate).

### Cut blocks

A block whose module is too large is laid out without some of its
submodules, which are laid out as blocks of their own. `syn/cut_block.sh`
elaborates the module with its hierarchy, removes every instance of the
listed submodules with the Yosys `expose -evert` command and turns their
pins into ports named after the instance and pin
(`gen_lane_0_data_pipe_in_block`). Ports given as `-PATTERN` are dropped
again, which is how the copies of the clock and the wires that ran from one
cut instance straight to another are removed. The flattened, unmapped netlist
is written to `build/syn/<name>/cut/` and synthesized in place of the RTL, so
no netlist is kept in the repository.

### Modules and their blocks

Every RTL module is laid out in at least one block of the list, directly or
through all of its parts. A module laid out through its parts keeps its own
glue logic (wiring, selects and the enable copies between the parts) out of
every layout, except the AES farm, whose control is laid out with its lanes
cut out. The large build's units above 40,000 cells are laid out at the small
build's parameters only, a reduced size, and the large install engine,
strip, expander, scan, ingress input stage, output buffer and register block
at their own. The large ingress input stage and install engine have a second
row with one channel, because with four they synthesize to more than 40,000
cells. The strip has no register, so its rows have no reset check and its
slack is that of the paths from its inputs to its outputs, each with a fifth
of the period outside the block at either end.

| Module | Laid-out block | Unit test on the netlist |
|---|---|---|
| `orb_macsec_100g`, `orb_macsec_400g`, `orb_macsec` | Through `orb_etx`, `orb_irx`, `orb_key_store`, `orb_stats` and `orb_regs` | none |
| `orb_etx` | Through its units | none |
| `orb_etx_input` | `orb_etx_input_small` | none |
| `orb_etx_classifier` | `orb_etx_classifier_small` | `etx_classifier` |
| `orb_tx_sa` | `orb_tx_sa_ctrl_small` (register files cut out) and `orb_regfile_secy_protect_small`, `orb_regfile_secy_an_small`, `orb_regfile_secy_policy_small`, `orb_regfile_sa_in_use_small`, `orb_regfile_sa_state_small` (32 entries, reduced) | not set up (its checkers read signals inside the unit) |
| `orb_etx_framer` | Through `orb_etx_scan`, `orb_etx_expand` and `orb_etx_pack` | none |
| `orb_etx_scan` | `orb_etx_scan_small`, `orb_etx_scan_large` | none |
| `orb_etx_expand` | `orb_etx_expand_small`, `orb_etx_expand_large` | none |
| `orb_etx_tail` | `orb_etx_tail_small` | none |
| `orb_etx_pack` | `orb_etx_pack_small` | none |
| `orb_gcm_core` | Through `orb_aes_farm`, `orb_ghash` and `orb_delay` | none |
| `orb_aes_farm` | `orb_aes_farm_ctrl_small` (key and data pipes cut out) | none |
| `orb_aes_lane`, `orb_aes_key_pipe`, `orb_aes_data_pipe` | Through `orb_aes_key_round`, `orb_aes_round_sub` and `orb_aes_round_mix` | none |
| `orb_aes_key_round` | `orb_aes_key_round_small` | none |
| `orb_aes_round_sub` | `orb_aes_round_sub_small` | none |
| `orb_aes_round_mix` | `orb_aes_round_mix_small` | none |
| `orb_aes_sbox` | `orb_aes_sbox_layout_small` (`syn/orb_aes_sbox_layout.v`, for layout only) | none |
| `orb_ghash` | Through `orb_ghash_align`, `orb_gf128_mul_pipe`, `orb_gf128_mul`, `orb_gf128_reduce` and `orb_delay` | none |
| `orb_ghash_align` | `orb_ghash_align_small` | none |
| `orb_delay` | `orb_delay_small`, and inside `orb_aes_farm_ctrl_small` | none |
| `orb_gf128_mul_pipe` | `orb_gf128_mul_pipe_small` (`REDUCE=1`) | none |
| `orb_gf128_mul`, `orb_gf128_clmul64`, `orb_gf128_reduce` | Through `orb_gf128_mul_pipe` | none |
| `orb_irx` | Through its units | none |
| `orb_irx_input` | `orb_irx_input_small`, `orb_irx_input_large`, `orb_irx_input_large_chan1` (`NUM_CHAN=1`) | not set up |
| `orb_irx_parser`, `orb_irx_sc_cam` | `orb_irx_parser_small` | `irx_parser` (the input stage stays RTL) |
| `orb_irx_front_buf` | `orb_irx_front_buf_small` | `irx_parser` with `UNIT=buf` |
| `orb_irx_validator` | `orb_irx_validator_ctrl_small` (its units cut out) | none |
| `orb_irx_walk`, `orb_irx_verdict` | `orb_irx_walk_small`, `orb_irx_verdict_small` | none |
| `orb_irx_replay` | `orb_irx_replay_ctrl_small` (register files cut out) and `orb_regfile_low_small`, `orb_regfile_next_small` (32 entries, reduced) | `regfile` on the tables |
| `orb_irx_precheck` | `orb_irx_precheck_small` | none |
| `orb_irx_strip` | `orb_irx_strip_small`, `orb_irx_strip_large` (no register and no reset, so timed from port to port) | none |
| `orb_irx_outbuf` | `orb_irx_outbuf_small`, `orb_irx_outbuf_large` | none |
| `orb_key_store`, `orb_ram_sp`, `orb_ram_sp_macro` | `orb_key_store_ctrl_small` (install engines cut out, with its RAM macros) and the install engine | none |
| `orb_install_engine`, `orb_aes_iter`, `orb_gf128_mul_serial` | `orb_install_engine_small`, `orb_install_engine_large`, `orb_install_engine_large_chan1` (`NUM_CHAN=1`) | `install` (small and four-channel large rows) |
| `orb_stats` | Through `orb_sync_fifo` and `orb_stats_dir` | none |
| `orb_stats_dir` | `orb_stats_dir_ctrl_small` (banks cut out) and the bank | none |
| `orb_stats_bank`, `orb_ram_1r1w`, `orb_ram_1r1w_macro` | `orb_stats_bank_small` (with its RAM macros) | none |
| `orb_sync_fifo` | `orb_sync_fifo_small` | none |
| `orb_regs`, `orb_regs_stage`, `orb_regs_decode`, `orb_regs_commit` | `orb_regs_small`, `orb_regs_large` | `regs` |
| `orb_regfile` | the `orb_regfile_*` rows, one for each shape of the transmit SA and replay tables | `regfile` |
| `orb_copy_reg` | inside the blocks that instantiate them | none |

### Hold repair

Every input that a flip-flop captures directly needs hold buffers for the
whole clock insertion delay (about 300 ps on a block of 25,000 cells),
because the ports keep their 50 ps minimum delay against the ideal clock.
The configuration changes two things for this.

- The platform leaves out every `xp` cell, the hold buffers `HB1xp67` to
  `HB4xp67` included, so repair built each hold chain from `BUFx2` (13 ps at
  the fast corner). `syn/config.mk` lets timing repair use the hold buffers
  (34 ps for `HB4xp67`) and keeps every other `xp` cell out.
- Repair may insert hold buffers up to 20 % of the instances by default.
  `syn/repair_hold.tcl` runs before clock tree synthesis and before global
  routing and raises that to `ORB_HOLD_BUFFER_PERCENT`.

A block row may name, in `ORB_CUT_INPUTS`, a pattern of the input ports that
a cut-out sibling drives from its own flip-flops. `syn/constraint.sdc` then
times those inputs from the clock's arrival at a clock pin of the block (a
RAM macro's where there is one, with `-reference_pin`), because the sibling
sits on the same clock tree, and leaves every other port against the ideal
clock. Only `orb_key_store_ctrl_small` sets it. Its layouts pass clock tree
synthesis with it and have not yet been routed (Layouts of the release RTL).

A block row may also set `ORB_M6_ADJUSTMENT`, the share of M6 that global
routing keeps free. `syn/config.mk` then has the flow read
`syn/fastroute.tcl` in place of the platform's global-routing script; it
runs the platform's script and then sets M6 alone, so every other layer
keeps the platform's 0.25. The platform's script fixes
0.25 on every layer from M2 to M7, so `ROUTING_LAYER_ADJUSTMENT` alone does
not reach the router. Only `orb_key_store_ctrl_small` sets it (0): above its
RAM macros, which block M1 to M4, M6 is the only horizontal layer.

On the first layout of the small `orb_etx_input`, with neither change, repair
after clock tree synthesis inserted 5,394 `BUFx2` cells and stopped with
`RSZ-0060 Max buffer count reached` at -128.9 ps. With the allowance alone it
needed 8,097 buffers for its 1,154 endpoints.

## Measured results

Each unit was synthesized alone with `scripts/run_synth.sh` and timed at the
slow corner before placement, with an ideal clock and data pins only. The
command column gives what was set beyond `NUM_CORES=2` (the block name and
build are the row's). The loads of the hold enables were counted with a
netlist script that has been removed, so the table leaves them out. Rows
with `SYNTH_HIERARCHICAL=1` were synthesized hierarchically. Every row was
taken before the enable copies moved into `orb_copy_reg`, except the small
`orb_ghash` row and the rows whose `FILELISTS` names `rtl/common.f`. A unit
that copies an enable needs `rtl/common.f` in `FILELISTS` now.

| Unit | Build | Cells | Flip-flops | Worst setup slack (ps) | Levels | Set |
|---|---|---|---|---|---|---|
| `orb_etx_input` | small | 25,771 | 7,080 | +1,400.5 | 4 | |
| `orb_etx_input` | large | 63,124 | 17,155 | +1,403.2 | 4 | |
| `orb_etx_classifier` | small | 24,998 | 6,223 | +1,573.1 | 10 | |
| `orb_etx_classifier` | large | 106,536 | 22,027 | +1,534.8 | 10 | |
| `orb_tx_sa` | small | 56,450 | 7,377 | +1,228.1 | 14 | |
| `orb_tx_sa` | large | 268,002 | 27,392 | +1,031.4 | 16 | `SYNTH_HIERARCHICAL=1` |
| `orb_etx_scan` | small | 13,938 | 3,053 | +1,311.7 | 5 | `FILELISTS=rtl/etx.f` |
| `orb_etx_scan` | large | 36,234 | 7,943 | +1,207.3 | 7 | `FILELISTS=rtl/etx.f` |
| `orb_etx_expand` | small | 4,425 | 993 | +1,043.8 | 10 | `FILELISTS=rtl/etx.f` |
| `orb_etx_expand` | large | 19,747 | 3,060 | +1,080.0 | 10 | `FILELISTS=rtl/etx.f` |
| `orb_etx_pack` | small | 6,515 | 1,322 | +1,084.7 | 10 | `FILELISTS=rtl/etx.f` |
| `orb_etx_pack` | large | 254,401 | 14,117 | +868.8 | 23 | `FILELISTS=rtl/etx.f` |
| `orb_etx_tail` | small | 12,825 | 1,537 | +1,331.8 | 6 | `FILELISTS="rtl/common.f rtl/etx.f"` |
| `orb_etx_tail` | large | 46,685 | 5,635 | +1,318.1 | 6 | `FILELISTS=rtl/etx.f` |
| `orb_etx_framer` | small | 44,772 | 7,670 | +1,323.3 | 6 | `FILELISTS="rtl/common.f rtl/etx.f"` |
| `orb_etx_framer` | small | 43,493 | 7,686 | +1,299.8 | 6 | `FILELISTS=rtl/etx.f SYNTH_HIERARCHICAL=1` |
| `orb_etx_framer` | large | 311,311 | 25,091 | +1,090.2 | 28 | `FILELISTS=rtl/etx.f SYNTH_HIERARCHICAL=1` |
| `orb_irx_input` | small | 14,876 | 2,509 | +1,353.6 | 4 | `FILELISTS="rtl/common.f rtl/irx_front.f"` |
| `orb_irx_input` | large | 34,689 | 5,384 | +981.7 | 29 | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_parser` with its SC CAM | small | 32,555 | 7,322 | +1,566.7 | 9 | `FILELISTS="rtl/common.f rtl/irx_front.f"` |
| `orb_irx_parser` with its SC CAM | large | 126,356 | 22,267 | +1,312.5 | 15 | `FILELISTS=rtl/irx_front.f` |
| `orb_irx_precheck` | small | 36,592 | 6,050 | +1,212.6 | 17 | |
| `orb_irx_precheck` | large | 50,671 | 8,476 | +1,152.6 | 7 | |
| `orb_irx_validator` with `orb_irx_replay` | small | 223,358 | 26,980 | +748.0 | 26 | |
| `orb_irx_validator` with `orb_irx_replay` | large | 1,012,166 | 89,043 | +543.4 | 39 | `make synth` modules, timed alone (see below) |
| `orb_irx_replay` | large | 891,749 | 66,923 | +275.5 | 31 | `make synth` modules, timed alone (see below) |
| `orb_irx_outbuf` | large | 22,281 | 4,330 | +1,366.9 | 4 | |
| `orb_irx_strip` | small | 4,934 | 869 | +1,264.0 | 6 | `FILELISTS=rtl/irx.f` |
| `orb_irx_strip` | large | 16,704 | 3,443 | +1,142.1 | 9 | `FILELISTS=rtl/irx.f` |
| `orb_aes_sbox`, composite field | either | 361 | 0 | +780.5 | 16 | `FILELISTS=rtl/aes.f` |
| `orb_aes_lane` | either | 133,303 | 11,414 | +1,399.9 | 20 | `FILELISTS=rtl/aes.f` |
| `orb_aes_farm` | small | 334,436 | 26,671 | +1,443.8 | 22 | `FILELISTS=rtl/aes.f SYNTH_HIERARCHICAL=1` |
| `orb_aes_farm` | large | 1,034,250 | 62,612 | +1,403.9 | 12 | `make synth` (see Build tops) |
| `orb_ghash` | small | 178,826 | 8,563 | +1,246.6 | 6 | |
| `orb_ghash` | large | 515,215 | 22,726 | +515.4 | 21 | `SYNTH_HIERARCHICAL=1` |
| `orb_gcm_core` | small | 497,349 | 46,715 | +1,409.7 | 22 | `FILELISTS="rtl/aes.f rtl/gcm.f"` |
| `orb_key_store` | small | 71,318 | 7,164 | +1,133.8 | 9 | `ORB_RAMS="fakeram7_64x256 fakeram7_256x256"` |
| `orb_key_store` | large | 141,051 | 12,406 | +1,084.1 | 9 | `ORB_RAMS=fakeram7_256x256` |
| `orb_install_engine` | small | 26,356 | 2,702 | +1,251.2 | 7 | |
| `orb_install_engine` | large | 26,178 | 2,702 | +1,225.9 | 7 | |
| `orb_stats` | small | 154,739 | 28,193 | +1,001.7 | 22 | `ORB_RAMS="fakeregfile_64x64 fakeregfile_128x64"` |
| `orb_stats` | large | 126,505 | 19,362 | +911.4 | 21 | `ORB_RAMS="fakeregfile_64x64 fakeregfile_128x64"` |
| `orb_regs` | small | 13,900 | 2,419 | +943.6 | 10 | |
| `orb_regs` | large | 16,294 | 2,419 | +1,039.1 | 8 | |
| `orb_regs_decode` | small | 1,190 | 0 | +1,010.6 | 9 | |
| `orb_regs_decode` | large | 1,226 | 0 | +967.7 | 10 | |
| `orb_regs_commit` | either | 3,005 | 47 | +1,255.6 | 6 | |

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

The rows of the register block, the transmit SA state, the output buffer and
the validator were taken after the tables moved into `orb_regfile` and the
validator and register block were split, with `NUM_CORES=2` on a machine
shared with other runs. The small `orb_tx_sa` was 43,559 cells with its
tables inline. The large `orb_tx_sa` worst path runs from `al_secy_reg[6]` to
the output `sel_valid[1]`, and the small validator's from `p_desc[35]` to the
queued-token match of the pre-check. The large
`orb_irx_validator` was timed as a top with `syn/timing.tcl` and the block
SDC from the stitched netlist of the large build of the `make synth` run
above (see [Results](#results)), which holds its own modules (the validator,
pre-check, replay with its two register files, walk, verdict, strip and
output buffer), in 8 minutes and 3.1 GB of OpenSTA. Its worst path runs from
the replay's `wb_tok_reg` to `c_err[0]` of the verdict unit (39 cells), and
its worst hold slack is +60.7 ps. The two register files hold 867,586 of its
cells. The large `orb_irx_replay` was timed the same way (6 minutes, 2.8 GB).
Its worst path runs from `eval_tok_sa_reg[6]` to the output `lane_update[1]`
(31 cells) against the 500 ps output delay, and its worst hold slack is
+63.5 ps. Their cell counts were added up as for the build tops.
The following have no figure yet, and the README's known-issues list carries
them.

| Unit | Build | Run | Reason |
|---|---|---|---|
| `orb_tx_sa` | large | flat, 4,500 s, twice | Stopped at the time limit in ABC, before and after the tables moved into `orb_regfile`. The hierarchical run above gives its figure. |
| `orb_irx_replay` | large | flat, 4,500 s | Stopped at the time limit in ABC after the tables moved into `orb_regfile`. A flat run with `ABC_AREA=1` was ended by the out-of-memory killer in ABC while layouts shared the machine. |
| `orb_irx_validator` with `orb_irx_replay` | large | hierarchical, 4,500 s, then 3,600 s with `ABC_AREA=1` | Both stopped at the time limit in ABC on the lowestPN register file of the replay unit (`u_replay.u_low_table`). The figure above comes from the modules that `make synth` mapped one at a time, where the two register files took 43 and 37 minutes. |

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
The flip-flops were counted by instance name (`copies.q[`). Their loads were
taken with a netlist script that has been removed, so the table leaves them
out.

| Block | Copy register | Copies in the RTL | Copies in the netlist |
|---|---|---|---|
| `orb_etx_framer` | `u_scan.mid_adv_copies` | 3 | 3 |
| `orb_etx_framer` | `u_scan.gen_load[0..4].load_copies` | 3 for each of 5 entries | 15 |
| `orb_etx_framer` | `u_expand.mid_adv_copies` | 3 | 3 |
| `orb_etx_tail` | `adv_copies` | 4 | 4 |
| `orb_irx_input` | `adv_copies` | 2 | 2 |
| `orb_irx_parser` | `adv_copies` | 5 | 5 |
| `orb_ghash` | `adv_copies` and `adv_copy` of the unit, its alignment, multipliers and delay lines | 48 | 48 |

Before the move, the small core's netlist held all 227 copies of the GCM
core, and the large framer held nine middle-advance copies each in the scan
and expander and 36 load-enable copies in the scan. Neither has been
synthesized since. [GCM core](#gcm-core) lists the copies of the GCM core
and compares the two S-boxes. The `orb_aes_sbox` and small `orb_gcm_core`
rows were taken while each round still instantiated `orb_aes_sbox`, before
the S-box logic moved into a shared function.

The small GCM core shrank from 656,460 cells to 497,349 with the composite
S-box. About 202,000 of its cells are the 560 S-boxes. Its worst setup path
runs from the key-length bit of round 12 of a key pipe through the round-13
word select and S-box to its word register (22 cells). The flow's synthesis
step took 80 minutes on a shared machine.

### GCM core

A purely combinational block such as the S-box is timed between the input
and output delays of `syn/constraint.sdc`, so its own delay is 1,500 ps less
the reported slack.

#### S-box

Two S-boxes were compared. The table S-box is the 256-entry case statement
written by `scripts/gen_aes_sbox.py`. The composite-field S-box in
`rtl/orb_aes_sbox.v` computes the inverse in GF((2^4)^2) with the basis
changes and the affine transform folded into two linear maps.

| S-box | Cells | Area (um^2) | Delay (ps) | Logic levels |
|---|---|---|---|---|
| Table | 547 | 56.45 | 311.9 | 8 |
| Composite field | 361 | 41.45 | 719.5 | 16 |

Both were synthesized alone with
`NUM_CORES=2 FILELISTS=rtl/aes.f scripts/run_synth.sh orb_aes_sbox small`,
the table one before `rtl/orb_aes_sbox.v` was replaced. To measure the table
again, you write it under its own name and give the script a file list for it:

    mkdir -p build/sbox
    python3 scripts/gen_aes_sbox.py build/sbox/orb_aes_sbox_table.v
    echo build/sbox/orb_aes_sbox_table.v > build/sbox/table.f
    FILELISTS=build/sbox/table.f scripts/run_synth.sh orb_aes_sbox_table small

The composite S-box is kept. It is a third smaller, and a SubBytes stage
(S-box and the AES-128 bypass) still fits one of the two stages of a round
with more than 1,500 ps to spare. `aes_sbox_exhaustive` checks it on all 256
inputs against the generated table and against the FIPS 197 definition.

#### Hold enable copies

Every group of registers in the core loads its own copy of `adv_next`. Each
unit registers its copies in one `orb_copy_reg` instance, whose keep
attribute on the process of each copy stops Yosys from merging them. The table
gives the flip-flops that one copy holds. `U` is the core's `USER_W` (63 on
small-build egress, 364 on small-build ingress, 170 and 775 in the large
build).

| Unit | Copy | Copies, small / large | Flip-flops per copy, small | Flip-flops per copy, large |
|---|---|---|---|---|
| AES data pipe | First stage | 2 / 8 | 130 | 131 |
| AES data pipe | Round | 28 / 112 | 260 | 262 |
| AES key pipe | First stage | 2 / 3 | 257 | 257 |
| AES key pipe | Round | 28 / 42 | 546 | 546 |
| Farm | Input stage | 1 | 159 | 340 |
| Farm | Counter stage | 1 | 172 | 370 |
| Farm | Lane feed and open key | 1 | 778 | 1,344 |
| Farm | Output | 1 | 513 | 1,409 |
| Farm | Sideband stage | 29 | 43 | 169 |
| GHASH alignment | Open frame | 1 | 282 | 282 |
| GHASH alignment | Stage A | 1 | 567 | 1,567 |
| GHASH alignment | Powers of the open frame | 1 | 1,024 | 1,024 |
| GHASH alignment | Lane blocks | 1 | 512 | 2,048 |
| GHASH alignment | Last blocks and flags | 1 | 650 | 1,193 |
| GHASH | Frame sums | 1 | 256 | 384 |
| GHASH | Accumulator | 1 | 384 | 512 |
| GHASH | Multiplier | 4 / 12 | 636 | 636 |
| GHASH | Delay stages | 37 | 1 to 384 | 2 to 768 |
| Core | Data to the keystream | 33 | 256 | 1,024 |
| Core | Sideband to the keystream | 33 | 26 + U | 76 + U |
| Core | Data to the tags | 10 | 256 | 1,024 |
| Core | User bits to the tags | 10 | U | U |

These copies now form the second level. The core, the farm and GHASH each
register a first level of copies from `adv_next_early`, the owner's decision
one cycle before `adv_next`, and each first-level copy drives the `adv_next`
inputs of one group of at most 60 copies (`doc/internals.rst`, GCM core).
Before that change, `adv_next` itself drove 227 copies in the small build and
340 in the large one.

#### Flip-flops of the small core

The flip-flops of the small `orb_gcm_core` row above divide as follows,
counted by instance name in its netlist, which holds all 227 enable copies.

| Part | Flip-flops |
|---|---|
| AES key pipes (2) | 15,288 |
| AES data pipes (2) | 7,536 |
| Farm glue | 1,993 |
| Farm sideband delay | 1,247 |
| GHASH multipliers | 2,602 |
| GHASH delay lines | 2,594 |
| GHASH alignment and accumulator | 3,319 |
| Core delay lines | 11,909 |
| Enable copies | 227 |

The 560 S-boxes account for about 202,000 cells at 361 cells each, as
synthesized alone. The logic of the other parts was not measured
separately.

### Layouts

Each block below was laid out with `NUM_CORES=N scripts/run_pnr.sh NAME`
from `syn/blocks.tsv` (N from 1 to 4) on a machine shared with other
synthesis, layout and simulation runs (load up to 40 on 8 cores), so the wall
time (synthesis, layout and checks) mostly shows the load. Cells, area and utilization are taken
after global routing, hold buffers included. Rows of the packer, expander,
strip and output buffer are of the RTL that resets their frame marks.
The column Reset from X gives the check of the routed netlist as it was then,
with every input held at 0 after reset, so no pipeline advanced during it.
The check with the advancing inputs driven high has run on the synthesized
netlists only (see [Reset from X with advancing inputs](#reset-from-x-with-advancing-inputs)).

| Block | Cells | Area (um^2) | Utilization | Router violations | Unrouted nets | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Reset from X | Netlist test | Wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| `orb_aes_key_round_small` (`ROUND=9`) | 4,752 | 616.6 | 52.0 % | 0 | 0 | +940.9 / +1,531.9 | +11.5 / +24.1 | no reset input | none | 52 min |
| `orb_aes_round_mix_small` (`ROUND=11`) | 2,048 | 257.1 | 57.4 % | 0 | 0 | +1,467.9 / +1,754.5 | +13.0 / +31.6 | no reset input | none | 22 min |
| `orb_aes_round_sub_small` (`ROUND=11`) | 6,417 | 728.4 | 46.1 % | 0 | 0 | +913.1 / +1,504.0 | +18.6 / +33.0 | no reset input | none | 53 min |
| `orb_aes_sbox_layout_small` | 460 | 49.5 | 48.5 % | 0 | 0 | +1,415.7 / +1,888.9 | +25.6 / +37.4 | pass | none | 9 min |
| `orb_delay_small` (`WIDTH=1 DEPTH=3 RESET=1`) | 43 | 4.4 | 68.7 % | 0 | 0 | +1,785.4 / +1,898.6 | +66.3 / +54.3 | pass | none | 9 min |
| `orb_etx_pack_small` | 7,884 | 1,140.8 | 54.0 % | 0 | 0 | +852.5 / +1,204.5 | +17.9 / +21.2 | pass | none | 93 min |
| `orb_etx_expand_small` (`CORE_UTILIZATION=35`) | 6,335 | 852.6 | 44.4 % | 0 | 0 | +914.3 / +1,233.5 | +16.0 / +19.7 | pass | none | 13 min |
| `orb_irx_strip_small` | 5,723 | 781.6 | 50.6 % | 0 | 0 | +991.4 / +1,275.5 | +9.9 / +23.8 | pass | none | 67 min |
| `orb_irx_outbuf_small` | 6,487 | 854.4 | 49.7 % | 0 | 0 | +926.4 / +1,324.8 | +14.4 / +26.4 | pass | none | 37 min |
| `orb_irx_front_buf_small` | 12,454 | 1,629.0 | 53.0 % | 0 | 0 | +723.3 / +1,108.0 | +18.5 / +19.5 | pass | pass (`irx_parser`, `UNIT=buf`, seed `random`) | 78 min |
| `orb_sync_fifo_small` | 5,068 | 644.6 | 46.8 % | 0 | 0 | +975.6 / +1,524.4 | +49.7 / +44.3 | pass | none | 51 min |
| `orb_regfile_secy_protect_small` | 178 | 17.7 | 53.5 % | 0 | 0 | +1,122.1 / +1,326.0 | +120.8 / +72.6 | pass | pass (`regfile`) | 5 min |
| `orb_regfile_secy_an_small` | 299 | 31.5 | 52.9 % | 0 | 0 | +1,075.1 / +1,308.0 | +112.2 / +59.3 | pass | pass (`regfile`) | 7 min |
| `orb_regfile_sa_in_use_small` | 703 | 76.4 | 48.5 % | 0 | 0 | +975.8 / +1,272.4 | +61.1 / +52.1 | pass | pass (`regfile`) | 9 min |
| `orb_irx_validator_ctrl_small` (`CORE_UTILIZATION=5`) | 52 | 2.8 | 18.7 % | 0 | 0 | +1,303.6 / +1,407.8 | +100.0 / +100.0 | no flip-flop | none | 3 min |
| `orb_regfile_secy_policy_small` | 6,325 | 873.1 | 47.6 % | 0 | 0 | +723.0 / +1,147.0 | +75.3 / +48.8 | no reset input | pass (`regfile`) | 114 min |
| `orb_irx_verdict_small` | 3,005 | 443.3 | 54.7 % | 0 | 0 | +1,413.1 / +1,721.6 | +9.5 / +24.2 | pass | none | 32 min |
| `orb_irx_walk_small` | 6,485 | 955.3 | 55.8 % | 0 | 0 | +1,218.7 / +1,627.3 | +10.4 / +24.4 | pass | none | 44 min |
| `orb_stats_dir_ctrl_small` (`CORE_UTILIZATION=18`) | 4,212 | 436.2 | 21.7 % | 0 | 0 | +951.7 / +1,395.4 | +25.8 / +25.6 | pass | none | 26 min |
| `orb_stats_bank_small` (`CORE_UTILIZATION=35`) | 10,414 | 1,317.0 | 36.8 % | 0 | 0 | +1,093.3 / +1,611.8 | +60.7 / +24.9 | pass, macros as black boxes | none | 88 min |
| `orb_aes_farm_ctrl_small` | 20,245 | 2,759.4 | 51.7 % | 0 | 0 | +1,083.1 / +1,530.0 | +36.6 / +25.4 | pass | none | 178 min |
| `orb_irx_replay_ctrl_small` | 9,703 | 1,213.3 | 50.1 % | 0 | 0 | +268.4 / +1,185.0 | +15.1 / +19.3 | pass | none | 61 min |
| `orb_etx_tail_small` | 13,487 | 1,669.8 | 48.5 % | 0 | 0 | +933.6 / +1,335.2 | +20.3 / +21.6 | pass | none | 129 min |
| `orb_etx_scan_small` | 15,845 | 2,356.6 | 49.9 % | 0 | 0 | +915.2 / +1,236.8 | +45.2 / +31.5 | pass, advancing inputs | none | 25 min |
| `orb_irx_input_small` | 15,857 | 2,217.4 | 50.4 % | 0 | 0 | +364.0 / +1,323.1 | +41.5 / +28.3 | pass, advancing inputs | none | 23 min |
| `orb_tx_sa_ctrl_small` | 9,796 | 1,455.2 | 52.9 % | 0 | 0 | +593.2 / +1,256.7 | +25.9 / +23.2 | pass, advancing inputs | none | 17 min |
| `orb_ghash_align_small` (cell padding) | 20,881 | 2,719.6 | 50.2 % | 0 | 0 | +1,005.1 / +1,281.4 | +45.8 / +32.7 | pass | none | 107 min |
| `orb_regs_large` (`PLACE_DENSITY=0.40`, cell padding) | 18,864 | 2,474.9 | 51.3 % | 0 | 0 | +628.2 / +1,109.4 | +51.8 / +32.1 | pass | pass (`regs`, seed `regs_default`) | 114 min |
| `orb_regfile_next_small` (`PLACE_DENSITY=0.45`, cell padding) | 17,700 | 2,280.3 | 46.8 % | 0 | 0 | +622.5 / +1,005.1 | +45.4 / +25.7 | no reset input | pass (`regfile`) | 129 min |
| `orb_etx_classifier_small` (cell padding) | 28,593 | 4,557.6 | 49.8 % | 0 | 0 | +913.3 / +1,506.4 | +65.7 / +33.4 | pass, advancing inputs | pass (`etx_classifier`, seed `rule_priority_and_tokens`) | 30 min |
| `orb_install_engine_small` (`COPY_W=1`, cell padding) | 28,367 | 3,576.5 | 48.8 % | 0 | 0 | +984.2 / +1,271.2 | +88.2 / +41.5 | pass | pass (`install`, seed `small_back_to_back`) | 101 min |
| `orb_gf128_mul_pipe_small` (`REDUCE=1`, cell padding) | 33,030 | 4,351.1 | 45.1 % | 0 | 0 | +1,115.5 / +1,595.8 | +79.2 / +47.6 | no reset input | none | 96 min |
| `orb_regfile_sa_state_small` (32 entries, `PLACE_DENSITY=0.45`, cell padding) | 17,880 | 2,313.8 | 44.5 % | 0 | 0 | +501.0 / +1,004.2 | +50.1 / +30.2 | pass | pass (`regfile`) | 41 min |
| `orb_etx_expand_large` (`CORE_UTILIZATION=11`, `PLACE_DENSITY=0.30`) | 35,848 | 4,116.5 | 17.4 % | 0 | 0 | +537.5 / +1,086.9 | +101.3 / +49.7 | pass | none | 36 min |
| `orb_irx_strip_large` (cell padding) | 31,756 | 3,997.1 | 50.5 % | 0 | 0 | +907.1 / +1,230.9 | +75.4 / +37.2 | pass, advancing inputs | none | 43 min |
| `orb_irx_precheck_small` (cell padding) | 41,027 | 5,537.3 | 50.1 % | 0 | 0 | +606.6 / +1,144.1 | +102.8 / +50.6 | pass, advancing inputs | none | 40 min |
| `orb_regfile_low_small` (32 entries, `PLACE_DENSITY=0.45`, cell padding) | 20,767 | 2,588.6 | 46.4 % | 0 | 0 | +562.8 / +1,051.1 | +52.7 / +30.2 | no reset input | pass (`regfile`) | 56 min |
| `orb_irx_parser_small` (cell padding) | 36,697 | 5,531.6 | 50.4 % | 0 | 0 | +674.8 / +1,390.4 | +86.1 / +38.4 | pass, advancing inputs | pass (`irx_parser`, seed `mixed_traffic`) | 32 min |
| `orb_install_engine_large` (cell padding) | 28,174 | 3,564.3 | 48.9 % | 0 | 0 | +837.6 / +1,195.5 | +85.3 / +35.4 | pass, advancing inputs | pass (`install`, seed `large_back_to_back`) | 22 min |
| `orb_etx_scan_large` (cell padding) | 45,516 | 6,429.9 | 54.2 % | 0 | 0 | +587.5 / +1,083.5 | +99.3 / +48.9 | pass, advancing inputs | none | 35 min |
| `orb_irx_outbuf_large` (cell padding) | 26,125 | 3,505.2 | 51.3 % | 0 | 0 | +795.3 / +1,255.7 | +61.8 / +36.7 | pass, advancing inputs | none | 18 min |

Detailed routing peaked at 2.9 GB for the packer, 2.4 GB for the expander,
2.1 GB for the FIFO, 0.9 GB for the `in_use` register file, 4.5 GB for the
statistics bank and 5.9 GB for the farm control. The farm control ran for
10,441 s, past the 7,200 s limit of `run_pnr.sh`: its time limit was lifted
by hand in detailed routing, and its checks then ran with
`ORB_PNR_CHECK_ONLY=1`. The policy register file's row comes from
`ORB_PNR_CHECK_ONLY=1` on its layout, because the first check run stopped on
an edit of `syn/netlist_test.sh` made while it ran. The reset check of the
statistics bank compiles its nine `fakeregfile_64x64` macros as black boxes
written from the pins of their Liberty file, with read data always unknown. The register
file rows check `rd_data` after reset (`ORB_CONTROL_PATTERN=rd_data`), and
their netlist test runs `dv/unit/regfile` with the row's shape and its bound
checker. The validator's own logic, with its six units cut out, is a
descriptor decode and two AND gates.

The tail, scan and ingress input stage were laid out with `NUM_CORES=3`,
three at a time, at a load of 10 to 20. Detailed routing took 90 to 101
minutes each and peaked at 4.8 GB (tail), 5.5 GB (scan) and 5.6 GB (input
stage). Their violations fell from about 4,000 after the first pass to 0 in
the fifth to seventh pass (the tail went 4,489, 887, 700, 37, 1, 1, 0). The
tail's earlier attempt, with the same settings, had been ended in its fourth
pass at 700 violations. The transmit SA control (`orb_tx_sa_ctrl_small`, 7,792 cells
from synthesis) peaked at 3.6 GB in detailed routing and reached 0 violations
in its fourth pass. A first start of it was ended in detailed routing to free
memory for the other layouts.
The rows of the blocks that have no layout yet pad every cell in placement
(`CELL_PAD_IN_SITES_GLOBAL_PLACEMENT=2` and
`CELL_PAD_IN_SITES_DETAIL_PLACEMENT=1`), which is meant to ease the M2 pin
access behind most first-pass violations (end-of-line keep-outs on M2). The
padded layouts of `orb_regfile_next_small` (its third start, after a first
attempt stopped at 5,175 violations in its first pass and a second start
ended for memory), `orb_ghash_align_small` and `orb_regs_large` ended their first detailed-routing pass with 7,301, 5,684
and 6,562 violations, more than the 3,914 to 4,510 of the unpadded tail, scan
and input stage, so the padding has not been shown to help. All three reached
0 violations in their sixth or seventh pass (the alignment went 5,684, 928,
556, 17, 2, 2, 0), after 77 to 85 minutes of detailed routing that peaked at
6.0 to 6.6 GB.

The classifier, the small install engine and the GF(2^128) multiplier were
laid out with `NUM_CORES=3`, two or three at a time. Their detailed routing
peaked at 9.7, 8.7 and 10.9 GB, more than the blocks of 15,000 to 21,000
cells, and took 59, 80 and 80 minutes. Their violations went 5,575, 528,
217, 0 (classifier), 7,571, 1,198, 905, 49, 7, 7, 0 (install engine) and
7,028, 1,374, 1,099, 6, 0 (multiplier).

The verdict row is of a second layout, after the verdict was changed to keep
the outcome of an EAPOL frame that arrives with `err`. Its first layout had
passed with 3,007 cells and +1,521.6 ps setup slack at WC.

The transmit SA state table and the large expander were laid out with
`NUM_CORES=4` beside one other layout. The SA state table is laid out at 32
entries instead of 64, a reduced size, because its first start at the full
64 entries synthesized to 43,252 cells, past the 40,000 of a block laid out
as it is, and had 15,822 violations after its first detailed-routing pass
(11.9 GB) before it was ended to free memory. At 32 entries its detailed
routing peaked at 6.9 GB. The large expander row is its second attempt. The
first, with cell padding at the default utilization, failed in pin placement
because its 6,095 ports need a die perimeter of 585 um and the 19,639 cells
from synthesis gave 321 um (`PPL-0024`). `CORE_UTILIZATION=11` gives about
620 um, and `PLACE_DENSITY=0.30` spreads the cells toward the pins. It was
laid out again on the RTL of this version, after the expander's return flags
were taken only with a valid beat, with `NUM_CORES=4` beside one other
layout (36 minutes, 16.4 GB peak in detailed routing), and gave the same
cell count, area and slacks as before the change. The expander has no input
that the reset check drives high, so its check left every input at 0.

The large strip row is its second attempt, on the RTL of this version, with
`NUM_CORES=4` beside one other layout. Its first attempt had been ended in
global placement to keep within the memory of the layouts. Detailed routing
peaked at 9.9 GB. Its reset check drove the advancing inputs high (`adv`).

The pre-check synthesizes to 37,097 cells and grows to 41,027 with the hold
buffers of the layout. Its row is its second attempt, on the RTL of this
version, with `NUM_CORES=6` beside one smaller layout, and its detailed
routing peaked at 13.8 GB. Its first attempt, beside the large strip (9.9 GB)
and a netlist test build, was killed by the kernel for lack of memory in the
first detailed-routing pass at 12.1 GB.

The replay lowestPN table row is its second attempt, with `NUM_CORES=2`
beside the pre-check and the parser. Its first attempt gave the same layout
and passed every check of it, but failed its netlist test. The flat model of
this table compiled for more than 30 minutes at -O2, so the `regfile` test now
builds its model at -O0, and the test passed on the second layout's netlist.
Detailed routing peaked at 6.4 GB.

The parser was laid out in its first attempt, on the RTL of this version,
with `NUM_CORES=5` beside the replay lowestPN table. It synthesizes to 32,457
cells, and its detailed routing peaked at 12.3 GB.

The large install engine was laid out in its first attempt, on the RTL of
this version, with `NUM_CORES=8` and the machine to itself. It synthesizes to
26,174 cells, and its detailed routing peaked at 10.2 GB.

The small classifier, transmit SA control, scan, expander and ingress input
stage were laid out again on the RTL of this version, after the frame-mark
fixes, and their rows replace those of the earlier layouts. They ran with
`NUM_CORES=2` to 4, two or three at a time, on a machine that was otherwise
lightly loaded, and took 13 to 30 minutes each. Their runs peaked at 9.6 GB
(classifier), 3.5 GB (transmit SA control), 5.8 GB (scan), 4.6 GB (expander)
and 5.9 GB (input stage). Each but the expander, which has no such input, ran the
reset check with its advancing inputs driven high on its routed netlist, and the classifier passed its unit test
on the routed netlist again.

The large scan and output buffer were laid out for the first time, with cell
padding and `NUM_CORES=4`, beside one other layout. The scan synthesizes to
about 36,000 cells and grew to 45,516 with the hold buffers, and its run
peaked at 13.2 GB in 35 minutes. The output buffer peaked at 7.8 GB in 18
minutes. The large ingress input stage (34,945 cells from synthesis) is a miss
after two attempts (see the table below).

Before the block list, `ORB_CONTROL_PATTERN=count scripts/run_pnr.sh
orb_sync_fifo small` (default parameters, 4,857 cells) passed every check,
with 0 router violations, 0 unrouted nets, +985.6 / +1,507.3 ps setup and
+12.3 / +26.3 ps hold slack.

The other blocks of the list have no layout yet.

| Block | Status |
|---|---|
| `orb_etx_input_small` | Two attempts. The first stopped in hold repair (`RSZ-0060`) before the configuration allowed the hold buffers. The second inserted 2,231 hold buffers and reached detailed routing with about 28,000 instances, where it was stopped to keep the memory of the layouts under 9 GB and then lost. It is expected to need 10 GB or more, which was never free beside the other runs. |
| `orb_regs_small` | Two attempts, both ended in detailed routing. The first, at the default utilization, had 2,543 violations at 60 % of the first pass (4.7 GB). The second, with `CORE_UTILIZATION=30` (16,668 cells, 34.7 % after global routing, 265 hold buffers), ended its first pass with 5,928 violations and was at 4,440 in the second pass (5.9 GB) when machine time ran out. Lower utilization did not help, so the congestion has another cause. The block has 2,624 ports in the small build, which crowd the die edge at low utilization, while the default `PLACE_DENSITY` of 0.60 keeps the cells in the middle. A lower `PLACE_DENSITY` (about 0.40) is the next setting to try. |
| `orb_key_store_ctrl_small` | Two attempts, a miss. The first, with cell padding, failed in clock tree synthesis. The install engines' write data and read addresses are ports of the cut block that drive the RAM macros directly, so hold repair worked on 7,580 endpoints (worst -956.9 ps before repair) and grew the block from 31,938 to 68,613 instances. Detailed placement then could not place 1,994 of them (`DPL-0036`). The second, without padding, with `CORE_UTILIZATION=35` and the cut inputs timed from the clock at a RAM macro (`ORB_CUT_INPUTS`, see Hold repair), failed earlier, in detailed placement before clock tree synthesis (19 min, 1.5 GB). Its 24 macros (12 of each size) fill most of the die, and the buffers that design repair put along the nets that cross them landed on top of the macros, so 169 of 45,247 instances found no free site within reach (`DPL-0036`). A floorplan with channels between the macros (a larger `MACRO_PLACE_HALO`, which `syn/config.mk` sets for every block) or a larger detailed-placement displacement is the next thing to try. |
| `orb_irx_input_large` | Two attempts, a miss. The first was killed for lack of memory in its first detailed-routing pass (12.8 GB, 10,395 violations at 30 % of the pass) beside another layout. The second, with `NUM_CORES=6` beside the end of a CI run (43 min, 13.8 GB), routed with 0 violations and 0 unrouted nets, hold +101.0 / +49.7 ps and reset from X passing with `adv_next` high, but missed setup at WC by 13.0 ps (+1,161.6 ps at BC), with 42,512 cells, 5,592.6 um^2 and 53.3 % utilization. The worst path runs from `head_slot_reg[0]` through the slot select of the ICV capture to `i_icv[184]`, where the last buffer of a select net placed by repair (`BUFx2`) takes 242 ps. A larger buffer on that net, or the select registered one stage earlier, is the next thing to try. |

The transmit SA state (56,450 cells) is laid out through its parts:
`orb_tx_sa_ctrl_small` with its register files cut out, and one row for each
of the five register file shapes that it uses. Its SA state table is laid
out at 32 entries instead of 64, a reduced size, because the full table
synthesizes to 43,252 cells. The replay unit is laid out the same way, with
its two tables at 32 entries instead of 128.

### Layouts of the channelized RTL

The blocks below were laid out on the RTL of the channelized mode with
`scripts/run_pnr.sh NAME`, `NUM_CORES` 2 or 3, two to four layouts at a time
beside a synthesis run and simulations and proofs (a load of 7 to 15 on 8
cores), so the wall times mostly show the load. The output buffer row is of
its registered advance rule, and the small ingress input stage row is of the
RTL before its token grant changed (commit `8d33dc8`). The RTL of every other
block is that of this version. Since commit `7e37425` the large build's
parameters include `NUM_CHAN` 4, which the block rows had left at one. The
large install engine was synthesized before that change, so its row has one
channel. Peak memory is that of the whole run.

The rows after the first thirteen were laid out on commit `01f8c12` or
later, whose RTL differs from that of the rows above only in the install
engine's per-channel done port, with `NUM_CORES` 2 to 4, three or four
layouts at a time beside the long simulations (a load of about 11 on 8
cores). Their peak memory is that of the largest process of the run
(`/usr/bin/time -v`). Layouts were paused while free memory was under 3 GB
and resumed later, and wall times include the pauses (about 20 minutes for
the parser).

| Block | Cells | Area (um^2) | Utilization | Router violations | Unrouted nets | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Reset from X | Netlist test | Wall time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `orb_regs_small` | 17,642 | 2,384.9 | 50.2 % | 0 | 0 | +602.5 / +1,084.4 | +44.6 / +27.9 | pass | pass | 52 min, 6.1 GB | pass |
| `orb_irx_validator_ctrl_small` | 445 | 18.2 | 4.4 % | 0 | 0 | +1,303.5 / +1,408.4 | +100.0 / +100.0 | none | none | 1 min, 1.0 GB | pass |
| `orb_irx_replay_ctrl_small` | 9,315 | 1,177.5 | 50.3 % | 0 | 0 | +229.3 / +1,166.4 | +18.6 / +21.7 | pass | none | 25 min, 3.6 GB | pass |
| `orb_irx_verdict_small` | 4,624 | 667.0 | 58.3 % | 0 | 0 | +1,292.5 / +1,635.7 | +10.6 / +23.1 | pass | none | 9 min, 1.9 GB | pass |
| `orb_irx_walk_small` | 7,837 | 1,148.8 | 56.1 % | 0 | 0 | +1,355.2 / +1,698.6 | +18.3 / +22.2 | pass | none | 29 min, 4.9 GB | pass |
| `orb_irx_front_buf_small` | 14,346 | 1,873.7 | 52.9 % | 0 | 0 | +648.0 / +1,076.2 | +24.8 / +19.0 | pass | pass | 42 min, 4.5 GB | pass |
| `orb_etx_expand_small` | 6,933 | 937.2 | 43.8 % | 0 | 0 | +967.9 / +1,258.5 | +25.0 / +23.9 | pass | none | 15 min, 3.3 GB | pass |
| `orb_tx_sa_ctrl_small` | 9,878 | 1,475.6 | 53.0 % | 0 | 0 | +644.4 / +1,261.1 | +12.0 / +15.3 | pass | none | 17 min, 3.4 GB | pass |
| `orb_install_engine_large` | 29,256 | 3,588.2 | 48.3 % | 0 | 0 | +960.9 / +1,260.6 | +95.5 / +45.2 | pass | fail | 64 min, 8.5 GB | fail (netlist test) |
| `orb_ghash_align_small` | 20,840 | 2,727.7 | 50.0 % | 0 | 0 | +887.8 / +1,227.8 | +54.6 / +31.9 | pass | none | 42 min, 6.2 GB | pass |
| `orb_irx_outbuf_small` | 6,920 | 1,104.6 | 49.4 % | 0 | 0 | +950.8 / +1,307.9 | +25.7 / +24.0 | pass | none | 20 min, 2.8 GB | pass |
| `orb_irx_input_small` | 14,690 | 2,171.8 | 51.1 % | 0 | 0 | +504.0 / +1,349.5 | +39.8 / +25.8 | pass | none | 37 min, 4.8 GB | pass |
| `orb_etx_scan_small` | 15,815 | 2,353.1 | 49.8 % | 0 | 0 | +948.3 / +1,251.6 | +63.5 / +38.2 | pass | none | 54 min, 5.2 GB | pass |
| `orb_etx_input_small` | 29,002 | 4,972.2 | 50.8 % | 0 | 0 | +839.9 / +1,206.6 | +54.5 / +24.1 | pass | none | 41 min, 9.9 GB | pass |
| `orb_etx_pack_small` | 7,619 | 1,112.1 | 54.4 % | 0 | 0 | +806.8 / +1,179.5 | +19.3 / +21.8 | pass | none | 21 min, 2.9 GB | pass |
| `orb_irx_strip_small` | 8,284 | 1,072.1 | 48.9 % | 0 | 0 | +1,027.2 / +1,306.2 | +28.2 / +24.8 | pass | none | 20 min, 2.9 GB | pass |
| `orb_aes_farm_ctrl_small` | 20,290 | 2,757.6 | 51.4 % | 0 | 0 | +1,093.7 / +1,508.3 | +37.2 / +25.4 | pass | none | 41 min, 5.8 GB | pass |
| `orb_etx_tail_small` | 13,434 | 1,664.4 | 48.4 % | 0 | 0 | +1,012.0 / +1,327.5 | +21.7 / +19.8 | pass | none | 38 min, 4.3 GB | pass |
| `orb_irx_input_large_chan1` | 35,714 | 5,075.8 | 54.5 % | 0 | 0 | +200.7 / +1,221.4 | +102.0 / +48.4 | pass | none | 53 min, 11.2 GB | pass |
| `orb_irx_parser_small` | 39,381 | 5,989.1 | 50.5 % | 0 | 0 | +814.8 / +1,425.2 | +91.9 / +42.1 | pass | pass | 82 min, 11.6 GB | pass |

Misses and notes:

| Block | Status |
|---|---|
| `orb_regs_small` | Passes in its third attempt, with `PLACE_DENSITY=0.40` and cell padding, the setting named after the two attempts of release 1.0. |
| `orb_etx_input_small` | Passes in its third attempt, the first on this RTL, with the machine's memory planned for it as named after the two attempts of release 1.0: it ran on 4 cores beside two layouts of at most 6 GB, and for its last 20 minutes beside simulations that were paused while free memory was under 3 GB, and its detailed routing peaked at 9.9 GB. |
| `orb_irx_input_large_chan1` | The large ingress input stage, a miss of release 1.0, at a reduced size: with its four channels it synthesizes to 67,712 cells, past the 40,000 of a block, so the row lays it out with `NUM_CHAN` 1 and the large build's eight segments and two frame starts. It passes every check in its first attempt on this RTL, +200.7 ps at WC. The ICV select of release 1.0's miss is no longer the worst path: the pool's window gather replaced that select when the input stage was rewritten for the mode, and the worst path now runs from `chan_count[2]` to `used_reg[2]`. The select was not registered earlier. The four-channel size has not been laid out. |
| `orb_etx_classifier_small` | One attempt on this RTL, ended by the kernel's out-of-memory killer in its first detailed-routing pass (8.5 GB, 2,259 violations at 70 % of the pass) beside three other layouts and two simulations. It synthesized to 25,094 cells with +1,580.7 ps. Not tried again for lack of machine time. |
| `orb_key_store_ctrl_small` | Two attempts on this RTL, a miss. With its macro halo widened to 8 um (`ORB_MACRO_HALO`) and `CORE_UTILIZATION=30`, placement and clock tree synthesis now pass (1,438 hold buffers for 2,287 endpoints), where both attempts of release 1.0 stopped in detailed placement. Global routing then ends with congestion (`GRT-0116`): 32,119 overflow, of which 31,468 on M6, at 18 % use of the routing resources. The second attempt set `ROUTING_LAYER_ADJUSTMENT=0.10`, which did not reach the router, because the platform's `fastroute.tcl` fixes the adjustment at 0.25, and ended the same way (85 and 92 min, 2.9 GB). A global-routing script of the project with a lower M6 adjustment, or macros placed with channels for M6, is the next thing to try. |
| `orb_install_engine_large` | Two attempts, a miss. The first, synthesized with one channel (above), passes every check but the netlist test, which did not build: the key store checker that the `install` test binds read the engine's internal `done_chan`, which the routed netlist does not keep. The engine now gives that pulse per channel at its `inst_done` port (commit `f0b8877`) and the checkers read it there. The second attempt, on that RTL with the build's four channels, synthesized to 68,285 cells, past the 40,000 of a block, and the kernel's out-of-memory killer ended it at 40 % of its first detailed-routing pass (14.6 GB) beside three paused layouts. A one-channel row of the engine, as for the ingress input stage, is the next thing to try, so that its netlist test can run. |
| `orb_irx_strip_large` | One attempt, a miss. With four channels it synthesizes to 51,724 cells, past the 40,000 of a block laid out as it is, and the kernel killed its first detailed-routing pass at 16.8 GB (16,812 violations at 20 % of the pass) beside two other layouts and a synthesis run. |

Not laid out again on this RTL, for lack of machine time:
`orb_irx_precheck_small`, `orb_install_engine_small`,
`orb_irx_outbuf_large_chan1`, `orb_etx_expand_large`, `orb_regs_large`,
`orb_etx_scan_large`, and the four-channel `orb_irx_input_large` and
`orb_irx_outbuf_large`. The first three were started and synthesized
(38,282, 27,644 and 35,254 cells, +1,240.5, +1,384.0 and +1,287.3 ps), were
paused while memory was short, and reached the time limits of their runs
in global placement, detailed routing and detailed routing. With four
channels the large ingress input stage (67,712 cells) and output buffer
(62,012 cells) are past the 40,000 of a block, so they need reduced sizes or
parts, such as the one-channel row of the input stage above. The register
files, statistics, FIFO, AES round parts, S-box, GF(2^128) multiplier and
delay line have not changed since release 1.0, and their rows above stand.

### Layouts of the release RTL

The blocks below were laid out with `scripts/run_pnr.sh NAME` on the RTL of
this version (commit `9116ff8`), `NUM_CORES` 1 or 2, four or five layouts at
a time beside a synthesis run, long simulations and a CI run (a load of 8 to
24 on 8 cores). The output buffer, verdict and walk rows ran from commit
`5334b9b`, whose RTL of those blocks is the same. The rows from the small
tail on ran from commit `3ed62ed` or later (the same RTL, and only
`syn/` changed) with `NUM_CORES` 4, or 1 and 2 for the strips, transmit SA
control, pack, small scan and small expander, two to four layouts at a time
and nothing else beside them, except a CI run beside the last 21 minutes of
the small scan. Peak memory is the largest process of the
flow. The large scan synthesizes to 37,130 cells and
holds 46,508 after placement and repair.

| Block | Cells | Area (um^2) | Utilization | Router violations | Unrouted nets | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Reset from X | Netlist test | Wall time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `orb_irx_outbuf_small` | 10,229 | 1,482.5 | 48.6 % | 0 | 0 | +944.1 / +1,305.7 | +24.7 / +19.6 | pass | none | 38 min, 3.5 GB | pass |
| `orb_irx_verdict_small` | 4,618 | 665.6 | 58.1 % | 0 | 0 | +1,436.0 / +1,727.8 | +10.4 / +24.1 | pass | none | 11 min, 1.8 GB | pass |
| `orb_irx_walk_small` | 8,327 | 1,193.5 | 54.5 % | 0 | 0 | +1,268.2 / +1,679.9 | +11.9 / +18.9 | pass | none | 26 min, 3.2 GB | pass |
| `orb_irx_replay_ctrl_small` | 10,734 | 1,343.4 | 49.7 % | 0 | 0 | +224.9 / +1,185.5 | +26.9 / +26.5 | pass | none | 44 min, 3.5 GB | pass |
| `orb_irx_validator_ctrl_small` | 80 | 3.6 | 6.1 % | 0 | 0 | +1,304.5 / +1,408.6 | +100.0 / +100.0 | none | none | 3 min, 0.9 GB | pass |
| `orb_irx_input_small` | 15,483 | 2,152.9 | 50.6 % | 0 | 0 | +291.5 / +1,343.5 | +40.9 / +28.3 | pass | none | 58 min, 5.2 GB | pass |
| `orb_aes_farm_ctrl_small` | 20,335 | 2,759.5 | 51.4 % | 0 | 0 | +1,079.7 / +1,531.0 | +40.8 / +28.5 | pass | none | 48 min, 5.9 GB | pass |
| `orb_regs_large` | 20,011 | 2,714.5 | 50.1 % | 0 | 0 | +410.1 / +935.9 | +50.6 / +31.2 | pass | pass | 68 min, 6.5 GB | pass |
| `orb_irx_front_buf_small` | 14,450 | 1,912.3 | 52.0 % | 0 | 0 | +706.3 / +1,108.3 | +24.4 / +22.0 | pass | pass | 29 min, 4.4 GB | pass |
| `orb_ghash_align_small` | 21,449 | 2,754.9 | 44.4 % | 0 | 0 | +956.1 / +1,250.3 | +37.6 / +26.8 | pass | none | 44 min, 6.6 GB | pass |
| `orb_etx_scan_large` | 46,508 | 6,568.5 | 54.2 % | 0 | 0 | +801.3 / +1,201.3 | +100.8 / +49.7 | pass | none | 65 min, 12.3 GB | pass |
| `orb_etx_tail_small` | 21,826 | 2,745.1 | 48.0 % | 0 | 0 | +701.9 / +1,302.3 | +32.4 / +21.1 | pass | none | 34 min, 8.0 GB | pass |
| `orb_irx_parser_small` | 39,707 | 6,030.8 | 50.6 % | 0 | 0 | +895.7 / +1,469.8 | +92.8 / +44.3 | pass | pass | 38 min, 12.2 GB | pass |
| `orb_etx_classifier_small` | 28,668 | 4,610.6 | 49.8 % | 0 | 0 | +726.0 / +1,388.4 | +81.9 / +40.0 | pass | pass | 30 min, 9.6 GB | pass |
| `orb_irx_input_large_chan1` | 38,250 | 5,324.1 | 54.7 % | 0 | 0 | +150.9 / +1,187.8 | +100.1 / +44.2 | pass | none | 60 min, 11.7 GB | pass |
| `orb_install_engine_small` | 29,423 | 3,602.4 | 48.5 % | 0 | 0 | +1,094.1 / +1,319.9 | +85.2 / +38.6 | pass | pass | 39 min, 8.8 GB | pass |
| `orb_irx_strip_small` | 1,934 | 161.8 | 70.0 % | 0 | 0 | +920.8 / +1,217.1 | +100.0 / +100.0 | none | none | 5 min, 0.9 GB | pass |
| `orb_irx_strip_large` | 7,670 | 625.6 | 17.5 % | 0 | 0 | +784.4 / +1,123.3 | +100.0 / +100.0 | none | none | 8 min, 1.8 GB | pass |
| `orb_irx_precheck_small` | 43,591 | 5,924.0 | 50.5 % | 0 | 0 | +542.8 / +1,127.3 | +101.2 / +48.5 | pass | none | 57 min, 13.2 GB | pass |
| `orb_install_engine_large_chan1` | 29,256 | 3,588.2 | 48.3 % | 0 | 0 | +960.9 / +1,260.6 | +95.5 / +45.2 | pass | none | 35 min, 8.8 GB | pass |
| `orb_tx_sa_ctrl_small` | 9,933 | 1,478.8 | 53.1 % | 0 | 0 | +638.4 / +1,214.6 | +21.8 / +19.3 | pass | none | 15 min, 3.4 GB | pass |
| `orb_etx_expand_large` | 38,515 | 4,454.8 | 16.7 % | 0 | 0 | +367.0 / +988.4 | +100.7 / +49.7 | pass | none | 34 min, 17.4 GB | pass |
| `orb_etx_pack_small` | 7,649 | 1,121.7 | 54.3 % | 0 | 0 | +707.4 / +1,146.4 | +16.6 / +20.2 | pass | none | 15 min, 2.9 GB | pass |
| `orb_etx_expand_small` | 6,994 | 946.2 | 44.2 % | 0 | 0 | +885.9 / +1,222.3 | +21.9 / +22.5 | pass | none | 11 min, 2.6 GB | pass |
| `orb_etx_scan_small` | 15,956 | 2,373.4 | 49.9 % | 0 | 0 | +947.3 / +1,248.8 | +55.3 / +33.2 | pass | none | 36 min, 5.2 GB | pass |

The validator control block, which holds the validator with its units cut
out, gained pins with the snapshot port. Its first three attempts on this RTL
stopped in pin placement (375 pins for 312, 336 and 372 places at
`CORE_UTILIZATION` 5, 4 and 3), and it passes at 2 %. The small GHASH alignment, with the
next-segment ports, has 3,337 pins. Its first attempt stopped in pin
placement with 3,208 places at the default utilization of 45 %, and it
passes at 40 %.

Misses on this RTL:

| Block | Status |
|---|---|
| `orb_key_store_ctrl_small` | A miss after three attempts, two of them on the channelized RTL (Layouts of the channelized RTL). On this RTL the row sets `ORB_M6_ADJUSTMENT=0` (`syn/fastroute.tcl`), which leaves all of M6 to global routing, and global routing now ends with no overflow (12.25 % of M6 in use, 10.84 % of all layers), where both earlier attempts ended with 31,468 overflow on M6. Detailed routing then grew to 24.3 GB in its first pass (5,158 violations at 60 % of the pass, 16 minutes in) and was ended by the out-of-memory killer with no other layout running, so the block needs more memory than this machine has. It synthesized to 21,554 cells with +1,167.0 ps and passed placement and clock tree synthesis. Its 24 RAM macros take 52,189 um^2 (96,215 um^2 with their 8 um halos) beside 2,505 um^2 of cells, so the die is mostly macros; fewer router threads, or the macros split over two blocks, is the next thing to try. |

The first attempts of the pre-check and the large expander in that run were
ended by the out-of-memory killer in detailed routing, at 13.5 GB and
15.3 GB, beside the key store control (which grew to 24.3 GB) and the
one-channel large install engine, and their second attempts pass. The small
install engine's first run failed only its netlist test, whose model stopped
on the `CHAN_LSB` of the key store's second engine; it passed when checked
again with `ORB_PNR_CHECK_ONLY=1` after the model's change (Unit tests on the
routed netlist). The large strip stopped twice in pin placement (2,358 pins)
at `CORE_UTILIZATION` 45 and 15, and passes at 12.

The transmit SA control, pack, small scan and small expander were laid out
again because they carry the descriptor, which is six bits wider on this
RTL (the default SecY), although their own files have not changed since the
channelized RTL.

Not laid out on this RTL: the large output buffer (105,325 cells in a flat
run) has no reduced size, because its only parameter is `NUM_SEG`, and the
four-channel large ingress input stage (67,712 cells) and install engine
(68,285 cells) are past the 40,000 cells of a block, so their one-channel
rows above stand for them. The small key store control is the miss above.
The register files, statistics, FIFO, small register block, AES round parts,
S-box, GF(2^128) multiplier, delay line and egress input stage have not
changed since their last passing layouts (of the channelized RTL or of
release 1.0), and those rows stand.

### Reset from X with advancing inputs

The routed netlists of the layouts above are not kept, so the reset check
with the advancing inputs driven high (see [Checks](#checks)) was run on the
synthesized netlist (`1_2_yosys.v`) of every block whose reset column is
`yes`, with

    ORB_PNR_SYNTH_ONLY=1 NUM_CORES=2 scripts/run_pnr.sh NAME ...

in three runs side by side. A cycle is a negative clock edge after reset is
released, and cycle 0 comes before the first advance. All 34 blocks pass on
the RTL of this version. The first run, on the RTL that already took the
frame marks of the classifier, transmit SA, parser and expander only with a
valid beat, passed 29 blocks and failed 5. The RTL of those 29 blocks has not
changed since. The five failing blocks were fixed as the second table shows
and passed when checked again. The earlier check, with every input at 0,
passed on all five before the fix.

| Block | Inputs driven high | Control outputs | Result |
|---|---|---|---|
| `orb_etx_input_small` | `adv` | 7 | pass |
| `orb_etx_classifier_small` | `adv` | 6 | pass |
| `orb_tx_sa_ctrl_small` | `adv` | 18 | pass |
| `orb_etx_scan_small` | `mid_adv_next` | 6 | pass |
| `orb_etx_expand_small` | none | 4 | pass |
| `orb_etx_pack_small` | `adv` | 5 | pass |
| `orb_etx_tail_small` | `m_etx_ready` | 8 | pass |
| `orb_irx_input_small` | `adv_next` | 6 | pass |
| `orb_irx_parser_small` | `adv_next` | 7 | pass |
| `orb_irx_front_buf_small` | `adv` | 5 | pass |
| `orb_irx_precheck_small` | `adv`, `tok_pop` | 10 | pass |
| `orb_irx_walk_small` | `adv` | 13 | pass |
| `orb_irx_verdict_small` | `adv` | 10 | pass |
| `orb_irx_replay_ctrl_small` | `adv` | 8 | pass |
| `orb_irx_strip_small` | `adv` | 5 | pass |
| `orb_irx_outbuf_small` | `m_ready` | 7 | pass |
| `orb_install_engine_small` | `tok_ready`, `drain_idle` | 6 | pass |
| `orb_key_store_ctrl_small` | `etx_tok_ready`, `irx_tok_ready`, `gen_dir_1_u_engine_inst_ready`, `gen_dir_0_u_engine_inst_ready` | 25 | pass |
| `orb_regs_small` | `s_axil_bready`, `s_axil_rready`, `etx_tok_ready`, `irx_tok_ready`, `q_sc_idle`, `etx_inst_ready`, `irx_inst_ready`, `st_rd_ready` | 20 | pass |
| `orb_stats_bank_small` | none | 1 | pass |
| `orb_stats_dir_ctrl_small` | none | 29 | pass |
| `orb_sync_fifo_small` | none | 1 | pass |
| `orb_aes_sbox_layout_small` | none | 1 | pass |
| `orb_aes_farm_ctrl_small` | `adv_next` | 8 | pass |
| `orb_ghash_align_small` | `adv_next` | 7 | pass |
| `orb_delay_small` | `adv_next` | 1 | pass |
| `orb_install_engine_large` | `tok_ready`, `drain_idle` | 5 | pass |
| `orb_irx_strip_large` | `adv` | 5 | pass |
| `orb_etx_expand_large` | none | 3 | pass |
| `orb_regs_large` | `s_axil_bready`, `s_axil_rready`, `etx_tok_ready`, `irx_tok_ready`, `q_sc_idle`, `etx_inst_ready`, `irx_inst_ready`, `st_rd_ready` | 20 | pass |
| `orb_regfile_secy_protect_small` | none | 1 | pass |
| `orb_regfile_secy_an_small` | none | 1 | pass |
| `orb_regfile_sa_in_use_small` | none | 1 | pass |
| `orb_regfile_sa_state_small` | none | 1 | pass |

The five blocks failed because an output loaded, at an advance before any
valid beat, from a register without reset. Each consumer took the output
only with a valid of the same beat, but control state must leave reset known
without help from the consumer, so each output is now gated at its source.

| Block | Unknown outputs before the fix | Cycles | Loaded from, without reset | Fix |
|---|---|---|---|---|
| `orb_etx_input_small` | `out_err` | 1 to 7 | `queue_reg` at the read pointer while the queue is empty | taken only while `head_on` |
| `orb_etx_scan_small` | `a_sop`, `a_eop`, `a_err` | 2 | the entry of `buf_reg` at the read pointer, before it is first written | taken only while `head_ok` |
| `orb_irx_input_small` | `i_err` | 2 to 7 | `head_err & part` | taken only while `releasable` |
| `orb_irx_parser_small` | `tok_ack_src` | 2 to 5 | the token field of `beat4_reg` | set only with the token's valid and ack bits |
| `orb_irx_precheck_small` | `q_strip`, `q_replay` | 1 | `look_desc` | taken only while `look_valid` |

#### Deliberate test bug: classifier marks

The check was shown to catch a real fault on a copy of the small
`orb_etx_classifier` as it was before the marks fix (commit `cb8d02c`), in
which `out_sop`, `out_eop`, `out_err` and `out_live` load from
`match_beat_reg`, which has no reset, at every advance. This is a deliberate
test bug. The copy lives in the work area, which the repository does not
hold, and the product RTL was not changed for it. You reproduce it with

    mkdir -p build/fault
    git show cb8d02c:rtl/orb_etx_classifier.v >build/fault/orb_etx_classifier.v
    echo build/fault/orb_etx_classifier.v >build/fault/classifier.f
    ORB_LABEL=orb_etx_classifier_fault_small FILELISTS=build/fault/classifier.f \
      scripts/run_synth.sh orb_etx_classifier small
    netlist=build/syn/orb_etx_classifier_fault_small/results/asap7/orb_etx_classifier_fault_small/base/1_2_yosys.v
    python3 syn/gate_reset_tb.py $netlist orb_etx_classifier build/fault/tb.v
    cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
    iverilog -g2012 -o build/fault/tb.vvp build/fault/tb.v $netlist $cells/*RVT*.v $cells/empty.v
    vvp -n build/fault/tb.vvp

and `--advance ''` on the testbench script gives the earlier check. The fixed
classifier is the row `orb_etx_classifier_small` of the table above.

| Classifier netlist | Cells | Earlier check | Check with `adv` high |
|---|---|---|---|
| Copy from before the fix (deliberate test bug) | 24,975 | pass | fail, `out_sop`, `out_eop` and `out_err` unknown at cycles 1 and 2 (6 samples) |
| After the fix | 24,918 | pass | pass |

On the copy, the earlier check was run both with the testbench script as it
was before the advancing inputs and with `--advance ''`, with the same
result. On the fixed netlist it was run with the earlier script only.
`out_live` is 2 bits wide in the small build and its name has no control
suffix, so neither check watches it.

## Known limitations

The AES farm dominates the size of every block that contains a GCM core. The
small core is 497,349 cells, and the large core holds 3.5 times as many
S-boxes. A layout of 60,000 ASAP7 cells takes about 18 GB, so a whole layout
of `orb_etx`, `orb_irx` or a build top is not expected to fit in 24 GB, and
they must be laid out at reduced sizes or split further.
