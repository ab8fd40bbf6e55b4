rtl/orb_etx_tok_queue.v
rtl/orb_etx_input.v
rtl/orb_etx_classifier.v
rtl/orb_tx_sa.v
rtl/orb_etx_scan.v
rtl/orb_etx_expand.v
rtl/orb_etx_pack.v
rtl/orb_etx_framer.v
rtl/orb_etx_tail.v
rtl/orb_etx.v
