// Parked lowestPN tokens of the replay final stage, per channel

module orb_irx_validator_cover #(
    parameter int NUM_CHAN = 1
) (
    input logic clk,
    input logic rst,
    input logic chan_en,
    input logic [NUM_CHAN-1:0] park_valid
);

  // Widen to four channels, so that the small build has the same points
  logic [3:0] parked;
  always_comb begin
    parked = '0;
    parked[NUM_CHAN-1:0] = park_valid;
  end

  c_park_chan_0 :
  cover property (@(posedge clk) disable iff (rst) chan_en && parked[0]);

  c_park_chan_1 :
  cover property (@(posedge clk) disable iff (rst) chan_en && parked[1]);

  c_park_chan_2 :
  cover property (@(posedge clk) disable iff (rst) chan_en && parked[2]);

  c_park_chan_3 :
  cover property (@(posedge clk) disable iff (rst) chan_en && parked[3]);

endmodule

bind orb_irx_validator orb_irx_validator_cover #(.NUM_CHAN(NUM_CHAN)) u_validator_cover (.*);
