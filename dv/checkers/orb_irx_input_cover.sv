// Heads of held beats at the ingress input stage

module orb_irx_input_cover #(
    parameter int NUM_SEG = 8,
    parameter int POOL = 3
) (
    input logic clk,
    input logic rst,
    input logic chan_on,
    input logic adv,
    input logic releasable,
    input logic early,
    input logic [$clog2(NUM_SEG+1)-1:0] head_ptr_reg,
    input logic [POOL-1:0] pick,
    input logic [POOL-1:0] slot_turn,
    input logic [POOL-1:0] slot_urgent
);

  // Name a head that leaves as the first part of its beat
  logic head_leaves;
  assign head_leaves = chan_on && adv && releasable && early && head_ptr_reg == '0;

  c_head_free_cycle :
  cover property (@(posedge clk) disable iff (rst) head_leaves && slot_turn == '0);

  c_head_seven_cycle_wait :
  cover property (@(posedge clk) disable iff (rst) head_leaves && (pick & slot_urgent) != '0);

endmodule

bind orb_irx_input orb_irx_input_cover #(
    .NUM_SEG(NUM_SEG),
    .POOL   (POOL)
) u_input_cover (.*);
