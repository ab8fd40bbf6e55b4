[tasks]
small
large

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
small: read_slang -I . orb_copy_reg.v orb_delay.v orb_aes_key_pipe_cut.v orb_aes_data_pipe_cut.v orb_aes_farm.v orb_gf128_clmul64_cut.v orb_gf128_reduce.v orb_gf128_mul.v orb_gf128_mul_pipe.v orb_ghash_align.v orb_ghash.v orb_gcm_core.v orb_gcm_core_dlast_miter.sv --top orb_gcm_core_dlast_miter
large: read_slang -I . -G NUM_SEG=8 -G MAX_SOF=2 orb_copy_reg.v orb_delay.v orb_aes_key_pipe_cut.v orb_aes_data_pipe_cut.v orb_aes_farm.v orb_gf128_clmul64_cut.v orb_gf128_reduce.v orb_gf128_mul.v orb_gf128_mul_pipe.v orb_ghash_align.v orb_ghash.v orb_gcm_core.v orb_gcm_core_dlast_miter.sv --top orb_gcm_core_dlast_miter
prep -top orb_gcm_core_dlast_miter
large: setundef -zero

[files]
orb_copy_reg.v gold/orb_copy_reg.v
orb_delay.v gold/orb_delay.v
orb_aes_key_pipe_cut.v orb_aes_key_pipe_cut.v
orb_aes_data_pipe_cut.v orb_aes_data_pipe_cut.v
orb_aes_farm.v gold/orb_aes_farm.v
orb_gf128_clmul64_cut.v orb_gf128_clmul64_cut.v
orb_gf128_reduce.v gold/orb_gf128_reduce.v
orb_gf128_mul.v gold/orb_gf128_mul.v
orb_gf128_mul_pipe.v gold/orb_gf128_mul_pipe.v
orb_ghash_align.v gold/orb_ghash_align.v
orb_ghash.v gold/orb_ghash.v
orb_gcm_core.v gold/orb_gcm_core.v
orb_macsec_defs.vh gold/orb_macsec_defs.vh
orb_gcm_core.vh gold/orb_gcm_core.vh
orb_aes_farm.vh gold/orb_aes_farm.vh
orb_gcm_core_dlast_miter.sv orb_gcm_core_dlast_miter.sv
small: orb_gcm_core_state.svh orb_gcm_core_state.svh
large: orb_gcm_core_state.svh orb_gcm_core_state_large.svh
