[tasks]
issue32 short
issue64 short
read32 long
read64 long
issue32_bmc bmc
issue64_bmc bmc
read32_bmc bmc
read64_bmc bmc

[options]
~bmc: mode prove
bmc: mode bmc
short: depth 6
long: depth 6
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
issue32: read_slang -I . -G XPN=0 -G READ=0 -G INVARIANTS=1 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
issue32_bmc: read_slang -I . -G XPN=0 -G READ=0 -G INVARIANTS=0 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
issue64: read_slang -I . -G XPN=1 -G READ=0 -G INVARIANTS=1 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
issue64_bmc: read_slang -I . -G XPN=1 -G READ=0 -G INVARIANTS=0 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read32: read_slang -I . -G XPN=0 -G READ=1 -G INVARIANTS=1 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read32_bmc: read_slang -I . -G XPN=0 -G READ=1 -G INVARIANTS=0 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read64: read_slang -I . -G XPN=1 -G READ=1 -G INVARIANTS=1 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read64_bmc: read_slang -I . -G XPN=1 -G READ=1 -G INVARIANTS=0 orb_regfile.v orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
prep -top orb_tx_sa_pn_formal

[files]
../../rtl/orb_regfile.v
../../rtl/orb_tx_sa.v
../../rtl/orb_macsec_defs.vh
orb_tx_sa_pn_formal.sv
