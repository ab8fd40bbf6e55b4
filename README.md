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
`long.list`) and the mutants of the units listed in `dv/mutants/enabled.tsv`,
and ends with a line `N passed, N failed, N skipped` (the skipped ones are
the surviving mutants of the known-issues list). `.ci/run` installs what it needs
and calls it. `make model` checks the Rumur models (outside CI).

## Measured results

Each figure names the test (an entry of `dv/lists/`, run by `make test`, or
of `dv/lists/long.list`, run with `scripts/run_tests.sh dv/lists/long.list`)
or the make target that measured it.

| Figure | Target | Large build | Small build | Measured by |
|---|---|---|---|---|
| First-segment latency, egress | 96 cycles | 63 | 67 | `tb_smoke_400g`, `tb_smoke_100g` |
| First-segment latency, ingress | 96 cycles | 60 | 61 | `tb_smoke_400g`, `tb_smoke_100g` |
| Egress output segment use, framer alone, 64, 65, 1,518, 9,216 bytes and mix | at least 98% | 100% | 100% | `etx_framer_l_sat*`, `etx_framer_s_sat*` |
| `s_irx_ready` low under saturated XPN-256, SA changing every frame, 64, 65, 1,518, 9,216 bytes and mix | never | 0 beats | 0 beats | `irx_top_sat*_l`, `irx_top_mix_l`, `irx_top_sat*_s`, `irx_top_mix_s` |
| Key install, transmit and receive back to back | 600 cycles | 151 to 162 | 151 to 162 | `install_large`, `install_small` |
| Key install at the ports | 600 cycles | 161 | 161 | `tb_rollover_100g` |
| Timing of the small-build GCM core after synthesis, slow corner, ideal clock | 0 ps slack or more | not run | +903 ps | `scripts/run_synth.sh orb_gcm_core small` (see `syn/README.md`) |

Through the whole top with GCM-AES-XPN-256, confidentiality, an SCI in every
SecTAG and the SA changing every frame, under saturated load (`tb_perf_*`;
the 1,518-byte small-build and 64-byte large-build runs are in `make test`,
the others in `long.list`, all passing):

| Size (bytes) | Frames | Egress segment use, large / small | `s_irx_ready` low, large / small | Latency egress / ingress, large | Latency egress / ingress, small |
|---|---|---|---|---|---|
| 64 | 400 | 100.00% / 100.00% | 0 / 0 | 67 / 59 | 68 / 61 |
| 65 | 400 | 100.00% / 99.93% | 0 / 0 | 66 / 59 | 67 / 61 |
| 1,518 | 60 | 99.79% / 99.97% | 0 / 0 | 62 / 59 | 62 / 61 |
| 9,216 | 12 | 100.00% / 100.00% | 0 / 0 | 59 / 59 | 62 / 61 |
| Random mix | 60 | 99.94% / 99.98% | 0 / 0 | 62 / 59 | 63 / 61 |

These runs are short (12 to 400 frames each), so they show the steady state
of one load and not long-term behaviour.

## Known issues

| Issue | Reason |
|---|---|
| Some units of the large build have no timing figure | `orb_etx_input`, `orb_tx_sa`, `orb_irx_precheck`, `orb_irx_validator` with `orb_irx_replay`, `orb_aes_lane`, `orb_aes_farm`, `orb_ghash`, the large `orb_gcm_core` and the large `orb_etx_framer` whole were not synthesized. The runs of the large `orb_tx_sa` and `orb_irx_replay` were stopped after about an hour in ABC. Every unit that was timed meets 2,500 ps (`syn/README.md`). |
| The small-build top has no timing figure | SMALLTOPREASON |
| `make pnr` has not been run on the design | Only `orb_sync_fifo` went through the flow. Every block that holds a GCM core is far past 40,000 cells, so the reduced sizes or unit split for layout are still to be chosen, and no top-level test runs on a netlist yet. |
| The framer's hold enable copies are merged by synthesis | The framer, expander, packer and tail register `adv_next` into several copies, but they lack the `keep` attribute on their processes, so Yosys merges them into one flop with a buffer tree. The framer still meets 2,500 ps that way before placement. |
| Code coverage has not been measured on the final design | `make coverage` (`scripts/run_coverage.sh`) builds every test list with `--coverage-line` and prints lines and branches per unit and build against the 90% target, reading waivers from `dv/coverage/waivers.tsv`. It was checked on `regs_small` only (`orb_regs` 97.9% of lines and 98.8% of branches, `orb_regs_stage` 100%). A full run builds every testbench again with coverage and did not fit the session. |
| Functional cover points left unhit | 297 of 316 bins over the large-build runs and 279 of 316 over the small-build runs (`make -C dv/tests/cases/tb_smoke coverage` after the runs). Bins that the specification rules out stay unhit (Late or Delayed with an XPN suite, nine outcome and validateFrames pairs such as NoTag under Check, three or more frame ends in one `m_etx` beat, segments 2 to 7 in the small build). The feasible bins never hit are an AN switch inside one `m_etx` beat, disable commits with frames in flight, and rule and `TXSC_AN` commits with one to three frames in flight. |
| FORMALROW |
| Two mutants survive (M11, M23) | M11 is most likely equivalent, but its eqy run did not finish. M23 is equivalent on valid beats only (`scripts/mutants.py equiv M23`), and no test resets the validator with a beat held in the pre-check's look-up stage. Both are in `dv/mutants/known.tsv`, and `make ci` reports them as skipped, not passed. |
| The replay model was cut down | `make model` checks the replay pipeline with one stage in flight, PNs up to 2 and one commit (`doc/models.rst`), so that it finishes within five minutes. |
| The reconfiguration runs predate the final design | The 20,000 events per build (`tb_random_long_*`, `tb_random_second_*` in `long.list`, results in `dv/tb/README.rst`) and the small-build pair run of 500 rollovers passed on the design before the timing changes. They were not repeated on the final design, and the large-build pair run was not made. |
| Egress drop-record FIFO depth | 128 entries in the large build, which assumes at most 64 cycles from the expander to the tail. A checker asserts it. |
| XPN sender far ahead of the receiver | A frame whose PN is 2^32 or more above the pre-check's view of `lowestPN` is failed as an ICV error, where the sequential order would accept it (see `doc/models.rst`). A real sender cannot skip 2^32 PNs. |
| Reserved codes | Offset code 3 is treated as offset 0 and action code 3 as drop. |
