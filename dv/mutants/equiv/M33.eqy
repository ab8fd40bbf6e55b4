[gold]
read_slang -I gold -G NUM_SEG=2 -G MAX_SOF=1 gold/orb_copy_reg.v gold/orb_etx_scan.v --top orb_etx_scan
prep -top orb_etx_scan

[gate]
read_slang -I gate -G NUM_SEG=2 -G MAX_SOF=1 gate/orb_copy_reg.v gate/orb_etx_scan.v --top orb_etx_scan
prep -top orb_etx_scan

[strategy sat]
use sat
depth 5
