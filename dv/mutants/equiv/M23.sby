[tasks]
strict
valid
valid_small

[options]
strict: mode bmc
valid: mode prove
valid_small: mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
strict: read_slang -I . -G IDLE_SIDEBAND=1 orb_irx_precheck.v orb_irx_precheck_m23.v orb_irx_precheck_m23_miter.sv --top orb_irx_precheck_m23_miter
valid: read_slang -I . -G IDLE_SIDEBAND=0 orb_irx_precheck.v orb_irx_precheck_m23.v orb_irx_precheck_m23_miter.sv --top orb_irx_precheck_m23_miter
valid_small: read_slang -I . -G IDLE_SIDEBAND=0 -G NUM_SEG=2 -G MAX_SOF=1 orb_irx_precheck.v orb_irx_precheck_m23.v orb_irx_precheck_m23_miter.sv --top orb_irx_precheck_m23_miter
prep -top orb_irx_precheck_m23_miter
memory_map
opt -fast

[files]
orb_irx_precheck.v gold/orb_irx_precheck.v
orb_macsec_defs.vh gold/orb_macsec_defs.vh
orb_irx_precheck_m23.v gate/orb_irx_precheck_m23.v
orb_irx_precheck_m23_miter.sv orb_irx_precheck_m23_miter.sv
