[tasks]
lanes2 prove
lanes1 prove
lanes2_bmc bmc
lanes1_bmc bmc
chan_lanes1 prove
chan_lanes2 prove
chan_lanes1_bmc bmc
chan_lanes2_bmc bmc
chan_cover cover

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
lanes2: read_slang -I . -G MAX_SOF=2 -G INVARIANTS=1 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes1: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=1 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes2_bmc: read_slang -I . -G MAX_SOF=2 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes1_bmc: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
chan_lanes1: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=1 orb_regfile.v orb_irx_replay.v orb_irx_replay_chan_formal.sv --top orb_irx_replay_chan_formal
chan_lanes2: read_slang -I . -G MAX_SOF=2 -G INVARIANTS=1 orb_regfile.v orb_irx_replay.v orb_irx_replay_chan_formal.sv --top orb_irx_replay_chan_formal
chan_lanes1_bmc: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_chan_formal.sv --top orb_irx_replay_chan_formal
chan_lanes2_bmc: read_slang -I . -G MAX_SOF=2 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_chan_formal.sv --top orb_irx_replay_chan_formal
chan_cover: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_chan_formal.sv --top orb_irx_replay_chan_formal
lanes2: prep -top orb_irx_replay_formal
lanes1: prep -top orb_irx_replay_formal
lanes2_bmc: prep -top orb_irx_replay_formal
lanes1_bmc: prep -top orb_irx_replay_formal
chan_lanes1: prep -top orb_irx_replay_chan_formal
chan_lanes2: prep -top orb_irx_replay_chan_formal
chan_lanes1_bmc: prep -top orb_irx_replay_chan_formal
chan_lanes2_bmc: prep -top orb_irx_replay_chan_formal
chan_cover: prep -top orb_irx_replay_chan_formal

[files]
../../rtl/orb_regfile.v
../../rtl/orb_irx_replay.v
../../rtl/orb_macsec_defs.vh
orb_irx_replay_formal.sv
orb_irx_replay_chan_formal.sv
