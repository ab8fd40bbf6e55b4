# GCM datapath synthesis

The GCM datapath is measured unit by unit with `scripts/run_synth.sh`, which
synthesizes a block through the flow and times it at the slow corner before
placement (see `syn/README.md`). The `Makefile` here gives a quicker
Yosys-only run of `orb_ghash` with its own timing script, for design work.

You time a unit with the GCM file lists and the shared modules only, for
example

    NUM_CORES=2 FILELISTS="rtl/common.f rtl/aes.f rtl/gcm.f" scripts/run_synth.sh orb_ghash small

A purely combinational block such as the S-box is timed between the input
and output delays of `syn/constraint.sdc`, so its own delay is 1,500 ps less
the reported slack.

## S-box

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

## Hold enable copies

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

`adv_next` itself drives 227 copies in the small build and 340 in the large
one.

## Measured results

The small-build core was synthesized whole with
`NUM_CORES=2 FILELISTS="rtl/aes.f rtl/gcm.f" scripts/run_synth.sh orb_gcm_core small`
and timed at the slow corner before placement, with an ideal clock. The
flow's synthesis step took 80 minutes on a shared machine.

| Block | Build | Cells | Flip-flops | Area (um^2) | Worst setup slack | Logic levels | Worst hold slack |
|---|---|---|---|---|---|---|---|
| `orb_gcm_core` | Small | 497,349 | 46,715 | 66,251 | +1,409.7 ps | 22 | +32.6 ps |

The worst setup path runs from the key-length bit of round 12 of the second
key pipe through the word select and the S-box of round 13 to its word
register, arriving at 1,071 ps. All 227 enable copies are present in the
netlist.

The flip-flops divide as follows, counted by instance name in the netlist.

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
