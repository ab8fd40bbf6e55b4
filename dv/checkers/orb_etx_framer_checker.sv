// Egress framer checker

module orb_etx_framer_checker #(
    parameter int NUM_SEG = 8,
    parameter int MAX_SOF = 2
) (
    input logic               clk,
    input logic               rst,
    input logic               front_adv,
    input logic               front_adv_next,
    input logic               in_valid,
    input logic [NUM_SEG-1:0] in_live,
    input logic [NUM_SEG-1:0] in_sop,
    input logic [NUM_SEG-1:0] in_eop,
    input logic [        2:0] buf_count,
    input logic               buf_fire,
    input logic [        6:0] ring_level,
    input logic               ring_push,
    input logic [        5:0] ring_total,
    input logic               back_adv,
    input logic               out_valid,
    input logic [NUM_SEG-1:0] out_sop,
    input logic [NUM_SEG-1:0] out_eop,
    input logic [NUM_SEG-1:0] out_dlast
);

  localparam int BUF_DEPTH = (NUM_SEG > 2) ? 4 : 5;
  localparam int RING = (NUM_SEG > 2) ? 32 : 8;

  wire buf_write = front_adv && in_valid && (in_live != '0);

  // Input buffer bounds
  a_buf_no_overflow :
  assert property (@(posedge clk) disable iff (rst) buf_write |-> buf_count < BUF_DEPTH)
  else $error("expander buffer written while full");

  a_buf_no_underflow :
  assert property (@(posedge clk) disable iff (rst) buf_fire |-> buf_count != 0)
  else $error("expander buffer read while empty");

  a_buf_count :
  assert property (@(posedge clk) disable iff (rst) buf_count <= BUF_DEPTH)
  else $error("expander buffer count %0d", buf_count);

  a_ring_level :
  assert property (@(posedge clk) disable iff (rst) ring_level <= RING)
  else $error("packer ring level %0d", ring_level);

  a_ring_room :
  assert property (@(posedge clk) disable iff (rst) ring_push |-> ring_level + ring_total <= RING)
  else $error("packer ring written with %0d of %0d used", ring_level, RING);

  // Registered advance follows its announced value
  a_front_adv_next :
  assert property (@(posedge clk) disable iff (rst) $past(!rst) |-> front_adv == $past(front_adv_next))
  else $error("front advance differs from its next-cycle value");

  // Limits per input and output beat
  a_in_limits :
  assert property (@(posedge clk) disable iff (rst) buf_write |-> ($countones(
      in_sop & in_live
  ) <= MAX_SOF && $countones(
      in_eop & in_live
  ) <= MAX_SOF))
  else $error("input beat over the start or end limit");

  a_out_limits :
  assert property (@(posedge clk) disable iff (rst) (back_adv && out_valid) |-> ($countones(
      out_sop
  ) <= MAX_SOF && $countones(
      out_eop
  ) <= MAX_SOF && $countones(
      out_dlast
  ) <= MAX_SOF))
  else $error("output beat over the start, end or dlast limit");

endmodule

bind orb_etx_framer orb_etx_framer_checker #(
    .NUM_SEG(NUM_SEG),
    .MAX_SOF(MAX_SOF)
) u_framer_checker (
    .clk       (clk),
    .rst       (rst),
    .front_adv (front_adv),
    .front_adv_next(front_adv_next),
    .in_valid  (in_valid),
    .in_live   (in_live),
    .in_sop    (in_sop),
    .in_eop    (in_eop),
    .buf_count (u_scan.buf_count_reg),
    .buf_fire  (u_scan.fire),
    .ring_level({{(7 - $bits(u_pack.level_reg)) {1'b0}}, u_pack.level_reg}),
    .ring_push (u_pack.xa_push),
    .ring_total({{(6 - $bits(u_pack.xa_total)) {1'b0}}, u_pack.xa_total}),
    .back_adv  (back_adv),
    .out_valid (out_valid),
    .out_sop   (out_sop),
    .out_eop   (out_eop),
    .out_dlast (out_dlast)
);
