// Key-agile AES lane

module orb_aes_lane (
    input  wire         clk,
    input  wire         adv_next,
    input  wire [127:0] in_block,
    input  wire [255:0] in_key,
    input  wire         in_k256,
    output wire [127:0] out_block
);

  wire [1791:0] round_keys;

  orb_aes_key_pipe key_pipe (
      .clk       (clk),
      .adv_next  (adv_next),
      .in_key    (in_key),
      .in_k256   (in_k256),
      .round_keys(round_keys)
  );

  orb_aes_data_pipe #(
      .NUM_KEY (1),
      .SELECT_W(1)
  ) data_pipe (
      .clk         (clk),
      .adv_next    (adv_next),
      .in_block    (in_block),
      .in_first_key(in_key[255:128]),
      .in_select   (1'b0),
      .in_k256     (in_k256),
      .round_keys  (round_keys),
      .out_block   (out_block)
  );

endmodule
