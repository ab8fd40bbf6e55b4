[tasks]
write
response

[options]
write: mode prove
write: depth 8
response: depth 14
response: mode prove

[engines]
write: smtbmc bitwuzla
response: smtbmc bitwuzla

[script]
write: read_slang -I . orb_ram_sp.v orb_aes_iter.v orb_gf128_mul_serial.v orb_install_engine.v orb_key_store.v orb_key_store_interlock_formal.sv --top orb_key_store_interlock_formal
response: read_slang -I . -G CHECK_RESPONSE=1 orb_ram_sp.v orb_aes_iter.v orb_gf128_mul_serial.v orb_install_engine.v orb_key_store.v orb_key_store_interlock_formal.sv --top orb_key_store_interlock_formal
prep -top orb_key_store_interlock_formal

[files]
../../rtl/orb_ram_sp.v
../../rtl/orb_aes_iter.v
../../rtl/orb_gf128_mul_serial.v
../../rtl/orb_install_engine.v
../../rtl/orb_key_store.v
../../rtl/orb_macsec_defs.vh
orb_key_store_interlock_formal.sv
