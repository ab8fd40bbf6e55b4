[tasks]
lanes2 prove model2
lanes1 prove model1
lanes2_bmc bmc model2
lanes1_bmc bmc model1

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 10

[engines]
smtbmc bitwuzla

[script]
model2: read_slang -I . -G MAX_SOF=2 orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
model1: read_slang -I . -G MAX_SOF=1 orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
prep -top orb_irx_replay_formal

[files]
../../rtl/orb_irx_replay.v
../../rtl/orb_macsec_defs.vh
orb_irx_replay_formal.sv
