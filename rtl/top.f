rtl/orb_regs_stage.v
rtl/orb_regs_decode.v
rtl/orb_regs_commit.v
rtl/orb_regs.v
rtl/orb_macsec.v
