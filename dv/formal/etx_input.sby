[tasks]
order ind
once ind
token ind
live prove
order_bmc bmc
once_bmc bmc
token_bmc bmc
live_bmc live_bounded
live_large live_bounded_large

[options]
ind: mode prove
ind: depth 1
prove: mode prove
bmc: mode bmc
bmc: depth 24
live_bounded: mode bmc
live_bounded: depth 25
live_bounded_large: mode bmc
live_bounded_large: depth 26

[engines]
ind: smtbmc bitwuzla
prove: abc pdr
bmc: abc bmc3
live_bounded: abc bmc3
live_bounded_large: abc bmc3

[script]
order: read_slang -I . -G CHECK=0 -G NUM_CHAN=2 -G INVARIANTS=1 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
order_bmc: read_slang -I . -G CHECK=0 -G NUM_CHAN=2 -G INVARIANTS=0 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
once: read_slang -I . -G CHECK=1 -G NUM_CHAN=2 -G INVARIANTS=1 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
once_bmc: read_slang -I . -G CHECK=1 -G NUM_CHAN=2 -G INVARIANTS=0 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
token: read_slang -I . -G CHECK=2 -G NUM_CHAN=2 -G INVARIANTS=1 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
token_bmc: read_slang -I . -G CHECK=2 -G NUM_CHAN=2 -G INVARIANTS=0 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
live: read_slang -I . -G CHECK=3 -G NUM_CHAN=2 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
live_bmc: read_slang -I . -G CHECK=3 -G NUM_CHAN=2 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
live_large: read_slang -I . -G CHECK=3 -G NUM_SEG=8 -G MAX_SOF=2 -G NUM_CHAN=2 orb_etx_tok_queue.v orb_etx_input.v orb_etx_input_formal.sv --top orb_etx_input_formal
prep -top orb_etx_input_formal
flatten
opt -full
~ind: techmap
~ind: opt -fast
# Split only the flip-flops for induction, because a full techmap of the token
# invariants takes Yosys over a minute
ind: techmap t:$*dff* t:$*ff*
ind: opt_clean
ind: splitcells
ind: opt_clean
ind: splitcells
ind: opt_clean
ind: opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/orb_etx_tok_queue.v
../../rtl/orb_etx_input.v
../../rtl/orb_macsec_defs.vh
orb_etx_input_formal.sv
