[tasks]
issue32
issue64
read32
read64

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
issue32: read_slang -I . -G XPN=0 -G READ=0 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
issue64: read_slang -I . -G XPN=1 -G READ=0 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read32: read_slang -I . -G XPN=0 -G READ=1 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
read64: read_slang -I . -G XPN=1 -G READ=1 orb_tx_sa.v orb_tx_sa_pn_formal.sv --top orb_tx_sa_pn_formal
prep -top orb_tx_sa_pn_formal

[files]
../../rtl/orb_tx_sa.v
../../rtl/orb_macsec_defs.vh
orb_tx_sa_pn_formal.sv
