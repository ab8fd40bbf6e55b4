rtl/orb_irx_replay.v
rtl/orb_irx_precheck.v
rtl/orb_irx_strip.v
rtl/orb_irx_outbuf.v
rtl/orb_irx_walk.v
rtl/orb_irx_verdict.v
rtl/orb_irx_validator.v
rtl/orb_irx.v
