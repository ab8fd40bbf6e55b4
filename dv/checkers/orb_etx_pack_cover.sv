// Carry waits of the egress packer

module orb_etx_pack_cover #(
    parameter int NUM_CHAN = 1,
    parameter int LEVEL_W  = 6
) (
    input logic clk,
    input logic rst,
    input logic chan_on,
    input logic pop,
    input logic go_reg,
    input logic part_reg,
    input logic [1:0] sel_reg,
    input logic [NUM_CHAN*LEVEL_W-1:0] starts_reg
);

  // Starts held in the ring of the channel read this cycle
  logic carry_start;
  always_comb begin
    carry_start = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++)
    if (int'(sel_reg) == c && starts_reg[c*LEVEL_W+:LEVEL_W] != '0) carry_start = 1'b1;
  end

  // A read of less than a full beat is only chosen once the channel's wait is over
  c_carry_first_timeout :
  cover property (@(posedge clk) disable iff (rst) chan_on && pop && go_reg && part_reg && carry_start);

  c_carry_rest_timeout :
  cover property (@(posedge clk) disable iff (rst) chan_on && pop && go_reg && part_reg && !carry_start);

endmodule

bind orb_etx_pack orb_etx_pack_cover #(
    .NUM_CHAN(NUM_CHAN),
    .LEVEL_W (LEVEL_W)
) u_pack_cover (.*);
