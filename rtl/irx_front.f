rtl/orb_irx_input_tok.v
rtl/orb_irx_input_window.v
rtl/orb_irx_input.v
rtl/orb_irx_sc_cam.v
rtl/orb_irx_parser.v
rtl/orb_irx_front_buf.v
