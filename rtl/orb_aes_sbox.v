// AES S-box in GF((2^4)^2)

module orb_aes_sbox (
    input  wire [7:0] in_byte,
    output wire [7:0] out_byte
);

  `include "orb_aes_sbox_fn.vh"

  assign out_byte = aes_sub_byte(in_byte);

endmodule
