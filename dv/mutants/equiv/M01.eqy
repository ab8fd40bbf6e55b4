[gold]
read_slang -I gold -G NUM_SEG=2 -G MAX_SOF=1 --blackboxed-module orb_aes_key_pipe --blackboxed-module orb_aes_data_pipe --blackboxed-module orb_delay --blackboxed-module orb_copy_reg gold/orb_copy_reg.v gold/orb_delay.v gold/orb_aes_sbox.v gold/orb_aes_key_round.v gold/orb_aes_key_pipe.v gold/orb_aes_round_sub.v gold/orb_aes_round_mix.v gold/orb_aes_data_pipe.v gold/orb_aes_farm.v --top orb_aes_farm
prep -top orb_aes_farm

[gate]
read_slang -I gate -G NUM_SEG=2 -G MAX_SOF=1 --blackboxed-module orb_aes_key_pipe --blackboxed-module orb_aes_data_pipe --blackboxed-module orb_delay --blackboxed-module orb_copy_reg gate/orb_copy_reg.v gate/orb_delay.v gate/orb_aes_sbox.v gate/orb_aes_key_round.v gate/orb_aes_key_pipe.v gate/orb_aes_round_sub.v gate/orb_aes_round_mix.v gate/orb_aes_data_pipe.v gate/orb_aes_farm.v --top orb_aes_farm
prep -top orb_aes_farm

[strategy sat]
use sat
depth 5
