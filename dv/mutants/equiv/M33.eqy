[gold]
read_slang -I gold -G NUM_SEG=8 -G MAX_SOF=2 gold/orb_etx_scan.v --top orb_etx_scan
prep -top orb_etx_scan

[gate]
read_slang -I gate -G NUM_SEG=8 -G MAX_SOF=2 gate/orb_etx_scan.v --top orb_etx_scan
prep -top orb_etx_scan

[strategy sat]
use sat
depth 5
