rtl/orb_aes_sbox.v
rtl/orb_aes_key_round.v
rtl/orb_aes_key_pipe.v
rtl/orb_aes_round_sub.v
rtl/orb_aes_round_mix.v
rtl/orb_aes_data_pipe.v
rtl/orb_aes_lane.v
rtl/orb_aes_farm.v
