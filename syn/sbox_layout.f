+incdir+rtl
rtl/orb_aes_sbox.v
syn/orb_aes_sbox_layout.v
