// Early ends and skips at the ingress input stage

module orb_irx_input_cover #(
    parameter int NUM_SEG = 8,
    parameter int POOL = 3
) (
    input logic clk,
    input logic rst,
    input logic adv,
    input logic pop,
    input logic releasable,
    input logic final_part,
    input logic next_end,
    input logic next_bad,
    input logic next_err,
    input logic cont_skip,
    input logic last_skip,
    input logic [NUM_SEG-1:0] part,
    input logic [NUM_SEG-1:0] head_skip,
    input logic [NUM_SEG-1:0] head_end_bad,
    input logic [POOL-1:0] pick,
    input logic [POOL-1:0] slot_more_reg
);

  c_next_end :
  cover property (@(posedge clk) disable iff (rst) pop && next_end);

  c_next_bad :
  cover property (@(posedge clk) disable iff (rst) pop && next_bad);

  c_next_err :
  cover property (@(posedge clk) disable iff (rst) pop && next_err);

  // The early end alone pushes the beat over the end limit
  c_next_end_split :
  cover property (@(posedge clk) disable iff (rst) adv && releasable && !final_part && next_end);

  c_skip :
  cover property (@(posedge clk) disable iff (rst) adv && releasable && (head_skip & part) != '0);

  // A frame known too long is skipped through a whole beat
  c_skip_through :
  cover property (@(posedge clk) disable iff (rst) pop && cont_skip && last_skip);

  c_end_bad :
  cover property (@(posedge clk) disable iff (rst) adv && releasable
      && (head_end_bad & part) != '0);

  c_wait_more :
  cover property (@(posedge clk) disable iff (rst) pop && (pick & slot_more_reg) != '0);

endmodule

bind orb_irx_input orb_irx_input_cover #(
    .NUM_SEG(NUM_SEG),
    .POOL   (POOL)
) u_input_cover (.*);
