// Installs pending on several channels at once

module orb_key_store_cover #(
    parameter int NUM_CHAN = 1
) (
    input logic clk,
    input logic rst,
    input logic chan_en,
    input logic [NUM_CHAN-1:0] etx_inst_pending,
    input logic [NUM_CHAN-1:0] irx_inst_pending
);

  c_etx_pending_2 :
  cover property (@(posedge clk) disable iff (rst) chan_en && $countones(etx_inst_pending) == 2);

  c_etx_pending_3 :
  cover property (@(posedge clk) disable iff (rst) chan_en && $countones(etx_inst_pending) == 3);

  c_etx_pending_4 :
  cover property (@(posedge clk) disable iff (rst) chan_en && $countones(etx_inst_pending) == 4);

  c_irx_pending_2 :
  cover property (@(posedge clk) disable iff (rst) chan_en && $countones(irx_inst_pending) == 2);

  c_irx_pending_3 :
  cover property (@(posedge clk) disable iff (rst) chan_en && $countones(irx_inst_pending) == 3);

  c_irx_pending_4 :
  cover property (@(posedge clk) disable iff (rst) chan_en && $countones(irx_inst_pending) == 4);

endmodule

bind orb_key_store orb_key_store_cover #(.NUM_CHAN(NUM_CHAN)) u_key_store_cover (.*);
