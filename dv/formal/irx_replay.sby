[tasks]
lanes2 prove
lanes1 prove
lanes2_bmc bmc
lanes1_bmc bmc

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 10

[engines]
smtbmc bitwuzla

[script]
lanes2: read_slang -I . -G MAX_SOF=2 -G INVARIANTS=1 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes1: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=1 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes2_bmc: read_slang -I . -G MAX_SOF=2 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes1_bmc: read_slang -I . -G MAX_SOF=1 -G INVARIANTS=0 orb_regfile.v orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
prep -top orb_irx_replay_formal

[files]
../../rtl/orb_regfile.v
../../rtl/orb_irx_replay.v
../../rtl/orb_macsec_defs.vh
orb_irx_replay_formal.sv
