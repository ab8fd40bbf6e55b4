[tasks]
order prove_task
once prove_task
tokens prove_task
release_wait prove_task
token_wait prove_task
order_bmc bmc_task
once_bmc bmc_task
tokens_bmc bmc_task
release_wait_bmc bmc_task
token_wait_bmc bmc_task

[options]
prove_task: mode prove
prove_task: depth 8
bmc_task: mode bmc
bmc_task: depth 12
token_wait_bmc: depth 40
release_wait_bmc: depth 24
# Skip the trace of a planted fault, which takes minutes to write at this depth
release_wait_bmc: vcd off

[engines]
smtbmc bitwuzla

[script]
order: read_slang -I . -G CHECK=0 -G INVARIANTS=1 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
once: read_slang -I . -G CHECK=1 -G INVARIANTS=1 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
tokens: read_slang -I . -G CHECK=2 -G INVARIANTS=1 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
release_wait: read_slang -I . -G CHECK=3 -G INVARIANTS=1 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
order_bmc: read_slang -I . -G CHECK=0 -G INVARIANTS=0 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
once_bmc: read_slang -I . -G CHECK=1 -G INVARIANTS=0 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
tokens_bmc: read_slang -I . -G CHECK=2 -G INVARIANTS=0 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
release_wait_bmc: read_slang -I . -G CHECK=3 -G INVARIANTS=0 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
token_wait: read_slang -I . -G CHECK=4 -G INVARIANTS=1 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
token_wait_bmc: read_slang -I . -G CHECK=4 -G INVARIANTS=0 orb_copy_reg.v orb_irx_input_tok.v orb_irx_input_window.v orb_irx_input.v orb_irx_input_formal.sv --top orb_irx_input_formal
prep -top orb_irx_input_formal

[files]
../../rtl/orb_copy_reg.v
../../rtl/orb_irx_input_tok.v
../../rtl/orb_irx_input_window.v
../../rtl/orb_irx_input.v
../../rtl/orb_macsec_defs.vh
orb_irx_input_formal.sv
