# Keystream farm testbench

The testbench drives `orb_aes_farm` with random frames in the secured layout and compares every output beat with a prediction. The prediction is built per frame from OpenSSL through the DPI wrapper in `dv/common`. Each C block is `orb_dpi_aes_block` of `IV || (j + 2)` and E(J0) is `orb_dpi_aes_block` of `IV || 1`. The block model is also compared with `orb_dpi_gcm` encrypting zeros, so a wrong counter convention in the model fails the run.

You run one configuration from the repository root with:

```
make -C dv/unit/aes_farm run NUM_SEG=8 MAX_SOF=2 SEED=mixed_traffic
```

The seed name is hashed to the generator state, so a run is repeated exactly by giving the same name and knobs. Builds go to `build/aes/farm_<NUM_SEG>_<MAX_SOF>_c<NUM_CHAN>_n<NEXT_SEG>`.

## Knobs

| Variable | Default | Meaning |
|---|---|---|
| `NUM_SEG` | 8 | Segments per beat |
| `MAX_SOF` | 2 | Starts per beat |
| `NUM_CHAN` | 4 with `NUM_SEG` 8, else 1 | Channel contexts of the farm |
| `CHANNELS` | 1 | Interleaved channels, more than 1 for the channelized mode |
| `NEXT_SEG` | 0 | Build the farm with the lane for the next beat's first segment |
| `SEED` | `farm_mixed` | Seed name |
| `FRAMES` | 400 | Frames in the run |
| `STALL` | 25 | Percentage of cycles with `adv` low |
| `BUBBLE` | 10 | Percentage of advancing cycles with `in_valid` low |
| `GAP` | 30 | Percentage of frames preceded by idle segments |
| `LONG` | 5 | Percentage of frames with 1,500 or more bytes of secure data |

## What is checked

On every advancing cycle the output must show the beat that entered `ORB_AES_FARM_LATENCY` advancing cycles earlier. For a beat, `out_valid` must match, every byte of `out_ks` must equal the predicted keystream (zero outside C) and every slot of `out_ej0` must equal E(J0) of its start, or zero for a frame without `GCM_EN`. The number of key reads must equal the number of GCM frames, and a read while `adv` is low is an error.

With `NEXT_SEG` 1, `out_next_ks` must equal the keystream of the first segment of the channel's next beat for the frame that runs past the beat's end, zero outside its C bytes, and zero when no frame runs on. The testbench drives `in_next_dlast` and `in_next_dlast_pos` from that frame's `dlast`, and random values when no frame runs on. The run fails if no next segment had keystream, or none had the frame's `dlast`. With `NEXT_SEG` 0, `out_next_ks` must be zero.

The key memory model answers a read exactly one cycle later and drives random data in every other cycle. Random data is also driven on `in_*` during stalls and bubbles. The bound checker `dv/checkers/orb_aes_farm_checker.sv` adds assertions on the read rules and on the start and `dlast` limits of each beat.

With `CHANNELS` above 1, each frame is given to a random channel, each channel is packed and predicted on its own, and the beats of the channels are interleaved in runs of 1 to 8 beats with `in_chan` set. Bubbles carry a random `in_chan`. The checker then also requires the open-frame flag of every beat to be the one that the last beat of its own channel left.

Frames have 38 to 9,248 bytes in all four suites, both SecTAG sizes, offsets 0, 30 and 50 and integrity only. About 15 % of the lengths are placed within two bytes of the offset, so secure data shorter than the offset is common. Frames without `GCM_EN` appear with and without a `dlast` mark.
