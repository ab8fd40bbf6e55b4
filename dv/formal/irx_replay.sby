[tasks]
lanes2
lanes1

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
lanes2: read_slang -I . -G MAX_SOF=2 orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
lanes1: read_slang -I . -G MAX_SOF=1 orb_irx_replay.v orb_irx_replay_formal.sv --top orb_irx_replay_formal
prep -top orb_irx_replay_formal

[files]
../../rtl/orb_irx_replay.v
../../rtl/orb_macsec_defs.vh
orb_irx_replay_formal.sv
