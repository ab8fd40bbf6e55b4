// AES round, SubBytes stage

module orb_aes_round_sub #(
    parameter ROUND = 1,
    parameter SELECT_W = 1
) (
    input  wire                clk,
    input  wire                adv,
    input  wire [       127:0] in_state,
    input  wire [SELECT_W-1:0] in_select,
    input  wire                in_k256,
    output wire [       127:0] out_state,
    output wire [SELECT_W-1:0] out_select,
    output wire                out_k256
);

  `include "orb_aes_sbox_fn.vh"

  reg     [       127:0] sub_state;
  wire                   bypass;

  reg     [       127:0] state_reg;
  reg     [SELECT_W-1:0] select_reg;
  reg                    k256_reg;

  // Substitute state bytes
  integer                i;

  always @* begin
    /*verilator unroll_disable*/
    for (i = 0; i < 16; i = i + 1) begin
      sub_state[8*i+:8] = aes_sub_byte(in_state[8*i+:8]);
    end
  end

  // AES-128 has finished after round 10 and rides through unchanged
  assign bypass = (ROUND > 10) && !in_k256;

  always @(posedge clk) begin
    if (adv) begin
      state_reg  <= bypass ? in_state : sub_state;
      select_reg <= in_select;
      k256_reg   <= in_k256;
    end
  end

  assign out_state  = state_reg;
  assign out_select = select_reg;
  assign out_k256   = k256_reg;

endmodule
