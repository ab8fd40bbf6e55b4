[tasks]
issue32 short issue32_model
issue64 short issue64_model
read32 long read32_model
read64 long read64_model
issue32_bmc bmc issue32_model
issue64_bmc bmc issue64_model
read32_bmc bmc read32_model
read64_bmc bmc read64_model

[options]
~bmc: mode prove
bmc: mode bmc
short: depth 6
long: depth 10
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
issue32_model: read_slang -I . -G XPN=0 -G READ=0 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
issue64_model: read_slang -I . -G XPN=1 -G READ=0 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read32_model: read_slang -I . -G XPN=0 -G READ=1 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read64_model: read_slang -I . -G XPN=1 -G READ=1 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
prep -top orb_tx_sa_pn_formal

[files]
../../rtl/orb_tx_sa.v
../../rtl/orb_macsec_defs.vh
orb_tx_sa_pn_formal.sv
