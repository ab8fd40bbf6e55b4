rtl/orb_copy_reg.v
rtl/orb_regfile.v
rtl/orb_delay.v
