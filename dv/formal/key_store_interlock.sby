[tasks]
write write_model
response response_model
write_bmc write_model
response_bmc response_model

[options]
write: mode prove
write: depth 8
response: mode prove
response: depth 14
write_bmc: mode bmc
write_bmc: depth 14
response_bmc: mode bmc
response_bmc: depth 180

[engines]
~response_bmc: smtbmc bitwuzla
response_bmc: smtbmc yices

[script]
write: read_slang -I . -G ENGINE_HELPERS=1 orb_ram_sp.v orb_aes_iter.v orb_gf128_mul_serial.v orb_install_engine.v orb_key_store.v orb_key_store_interlock_formal.sv --top orb_key_store_interlock_formal
write_bmc: read_slang -I . orb_ram_sp.v orb_aes_iter.v orb_gf128_mul_serial.v orb_install_engine.v orb_key_store.v orb_key_store_interlock_formal.sv --top orb_key_store_interlock_formal
response: read_slang -I . -G CHECK_RESPONSE=1 -G ENGINE_HELPERS=1 orb_ram_sp.v orb_aes_iter.v orb_gf128_mul_serial.v orb_install_engine.v orb_key_store.v orb_key_store_interlock_formal.sv --top orb_key_store_interlock_formal
response_bmc: read_slang -I . -G CHECK_RESPONSE=1 orb_ram_sp.v orb_aes_iter.v orb_gf128_mul_serial.v orb_install_engine.v orb_key_store.v orb_key_store_interlock_formal.sv --top orb_key_store_interlock_formal
prep -top orb_key_store_interlock_formal

[files]
../../rtl/orb_ram_sp.v
../../rtl/orb_aes_iter.v
../../rtl/orb_gf128_mul_serial.v
../../rtl/orb_install_engine.v
../../rtl/orb_key_store.v
../../rtl/orb_macsec_defs.vh
orb_key_store_interlock_formal.sv
