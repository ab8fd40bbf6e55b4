[gold]
read_slang -I gold -G NUM_SEG=8 -G MAX_SOF=2 gold/orb_etx_input.v --top orb_etx_input
prep -top orb_etx_input

[gate]
read_slang -I gate -G NUM_SEG=8 -G MAX_SOF=2 gate/orb_etx_input.v --top orb_etx_input
prep -top orb_etx_input

[strategy sat]
use sat
depth 5
