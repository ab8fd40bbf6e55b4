rtl/orb_gf128_clmul64.v
rtl/orb_gf128_reduce.v
rtl/orb_gf128_mul.v
rtl/orb_gf128_mul_pipe.v
rtl/orb_ghash_align.v
rtl/orb_ghash.v
rtl/orb_gcm_core.v
