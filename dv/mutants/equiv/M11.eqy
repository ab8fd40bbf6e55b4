[gold]
read_slang -I gold -G NUM_SEG=1 -G MAX_SOF=2 -G NUM_SECY=64 gold/orb_tx_sa.v --top orb_tx_sa
prep -top orb_tx_sa

[gate]
read_slang -I gate -G NUM_SEG=1 -G MAX_SOF=2 -G NUM_SECY=64 gate/orb_tx_sa.v --top orb_tx_sa
prep -top orb_tx_sa

[strategy sat]
use sat
depth 5
