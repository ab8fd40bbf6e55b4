// Egress framer checker

module orb_etx_framer_checker #(
    parameter int NUM_SEG  = 8,
    parameter int MAX_SOF  = 2,
    parameter int NUM_CHAN = 1,
    parameter int LEVEL_W  = 6
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        chan_en,
    input logic                        front_adv,
    input logic                        front_adv_next,
    input logic                        in_valid,
    input logic [         NUM_SEG-1:0] in_live,
    input logic [         NUM_SEG-1:0] in_sop,
    input logic [         NUM_SEG-1:0] in_eop,
    input logic [                 2:0] buf_count,
    input logic                        buf_fire,
    input logic [NUM_CHAN*LEVEL_W-1:0] ring_level,
    input logic                        ring_push,
    input logic [                 1:0] ring_chan,
    input logic [                 5:0] ring_total,
    input logic                        back_adv,
    input logic                        out_valid,
    input logic [                 1:0] out_chan,
    input logic [         NUM_SEG-1:0] out_sop,
    input logic [         NUM_SEG-1:0] out_eop,
    input logic [         NUM_SEG-1:0] out_dlast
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

  // Ring bounds of each channel
  for (genvar c = 0; c < NUM_CHAN; c++) begin : gen_ring
    wire [6:0] level = 7'(ring_level[LEVEL_W*c+:LEVEL_W]);

    a_ring_level :
    assert property (@(posedge clk) disable iff (rst) level <= RING)
    else $error("packer ring %0d level %0d", c, level);

    a_ring_room :
    assert property (@(posedge clk) disable iff (rst) (ring_push && ring_chan == c) |->
        level + ring_total <= RING)
    else $error("packer ring %0d written with %0d of %0d used", c, level, RING);
  end

  // Channel fields stay zero in the base mode
  a_base_out_chan :
  assert property (@(posedge clk) disable iff (rst) (!chan_en && out_valid) |-> out_chan == 0)
  else $error("channel %0d on the output in the base mode", out_chan);

  a_chan_range :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> out_chan < NUM_CHAN)
  else $error("output channel %0d out of range", out_chan);

  // Frames of each channel open and close on that channel's beats only
  logic [NUM_CHAN-1:0] open_reg;
  logic open_end;
  logic bad_start;
  logic bad_end;

  always_comb begin
    open_end  = open_reg[out_chan%NUM_CHAN];
    bad_start = 1'b0;
    bad_end   = 1'b0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (out_sop[k] && open_end) bad_start = 1'b1;
      if (out_sop[k]) open_end = 1'b1;
      if (out_eop[k] && !open_end) bad_end = 1'b1;
      if (out_eop[k]) open_end = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) open_reg <= '0;
    else if (back_adv && out_valid) open_reg[out_chan%NUM_CHAN] <= open_end;
  end

  a_out_start :
  assert property (@(posedge clk) disable iff (rst) (back_adv && out_valid) |-> !bad_start)
  else $error("framer start inside an open frame of channel %0d", out_chan);

  a_out_end :
  assert property (@(posedge clk) disable iff (rst) (back_adv && out_valid) |-> !bad_end)
  else $error("framer end outside a frame of channel %0d", out_chan);

  // Registered advance follows its announced value
  a_front_adv_next :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> front_adv == $past(
      front_adv_next
  ))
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
    .NUM_SEG (NUM_SEG),
    .MAX_SOF (MAX_SOF),
    .NUM_CHAN(NUM_CHAN),
    .LEVEL_W (LEVEL_W)
) u_framer_checker (
    .clk           (clk),
    .rst           (rst),
    .chan_en       (chan_en),
    .front_adv     (front_adv),
    .front_adv_next(front_adv_next),
    .in_valid      (in_valid),
    .in_live       (in_live),
    .in_sop        (in_sop),
    .in_eop        (in_eop),
    .buf_count     (u_scan.buf_count_reg),
    .buf_fire      (u_scan.fire),
    .ring_level    (u_pack.level_reg),
    .ring_push     (u_pack.xa_push),
    .ring_chan     (u_pack.xa_chan),
    .ring_total    ({{(6 - $bits(u_pack.xa_total)) {1'b0}}, u_pack.xa_total}),
    .back_adv      (back_adv),
    .out_valid     (out_valid),
    .out_chan      (out_chan),
    .out_sop       (out_sop),
    .out_eop       (out_eop),
    .out_dlast     (out_dlast)
);
