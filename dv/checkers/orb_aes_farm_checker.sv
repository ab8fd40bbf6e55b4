// Keystream farm checker

`include "orb_macsec_defs.vh"

module orb_aes_farm_checker #(
    parameter int NUM_SEG = 8,
    parameter int MAX_SOF = 2,
    parameter int SA_W = 9
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    adv_next_early,
    input logic [     MAX_SOF-1:0] key_rd_en,
    input logic [MAX_SOF*SA_W-1:0] key_rd_addr,
    input logic                    out_valid,
    input logic                    s0_valid,
    input logic [     NUM_SEG-1:0] s0_sop,
    input logic [     NUM_SEG-1:0] s0_dlast,
    input logic [     NUM_SEG-1:0] s0_live,
    input logic                    open_live,
    input logic [ `ORB_CHAN_W-1:0] s0_chan,
    input logic [     MAX_SOF-1:0] key_fresh
);

  // Rebuild the farm's enable from the decision two cycles before
  logic adv_next;
  logic adv;

  always_ff @(posedge clk) begin
    adv_next <= adv_next_early;
    adv <= adv_next;
  end

  // Read the key memory only on an advancing cycle
  assert property (@(posedge clk) disable iff (rst) key_rd_en != 0 |-> adv)
  else $error("key read while adv is low");

  // Read only for a start that exists in the beat
  generate
    for (genvar s = 0; s < MAX_SOF; s++) begin : gen_slot
      assert property (@(posedge clk) disable iff (rst) key_rd_en[s] |-> s0_valid && $countones(
          s0_sop
      ) > s)
      else $error("key read for missing start slot %0d", s);

      assert property (@(posedge clk) disable iff (rst) key_rd_en[s] |-> !$isunknown(
          key_rd_addr[s*SA_W+:SA_W]
      ))
      else $error("unknown key address in slot %0d", s);
    end
  endgenerate

  // Capture read data in the next cycle whatever adv does
  assert property (@(posedge clk) disable iff (rst) ##1 key_fresh == $past(key_rd_en))
  else $error("key capture not armed by the read of the previous cycle");

  // Keep the beat within its start and dlast budget
  assert property (@(posedge clk) disable iff (rst) s0_valid |-> $countones(s0_sop) <= MAX_SOF)
  else $error("more than MAX_SOF starts in a beat");

  assert property (@(posedge clk) disable iff (rst) s0_valid |-> $countones(s0_dlast) <= MAX_SOF)
  else $error("more than MAX_SOF dlast segments in a beat");

  // Start a frame only once the GCM frame before it has seen its dlast
  assert property (@(posedge clk) disable iff (rst) s0_valid && s0_sop[0] |-> !open_live)
  else $error("frame starts in segment 0 while a GCM frame is open");

  generate
    for (genvar k = 1; k < NUM_SEG; k++) begin : gen_segment
      assert property (@(posedge clk) disable iff (rst)
          s0_valid && s0_sop[k] |-> !(s0_live[k-1] && !s0_dlast[k-1]))
      else $error("frame starts in segment %0d while a GCM frame is open", k);
    end
  endgenerate

  // Give every beat the open flag that the last beat of its own channel left
  logic [3:0] chan_open;

  always_ff @(posedge clk) begin
    if (rst) chan_open <= '0;
    else if (adv && s0_valid) chan_open[s0_chan] <= s0_live[NUM_SEG-1] && !s0_dlast[NUM_SEG-1];
  end

  assert property (@(posedge clk) disable iff (rst) s0_valid |-> open_live == chan_open[s0_chan])
  else $error("open flag %b for channel %0d, which left %b", open_live, s0_chan, chan_open[s0_chan]);

  assert property (@(posedge clk) disable iff (rst) !$isunknown(out_valid))
  else $error("out_valid unknown");

endmodule

bind orb_aes_farm orb_aes_farm_checker #(
    .NUM_SEG(NUM_SEG),
    .MAX_SOF(MAX_SOF),
    .SA_W   (`ORB_SA_W)
) farm_checker (
    .clk        (clk),
    .rst        (rst),
    .adv_next_early(adv_next_early),
    .key_rd_en  (key_rd_en),
    .key_rd_addr(key_rd_addr),
    .out_valid  (out_valid),
    .s0_valid   (s0_valid_reg),
    .s0_sop     (s0_sop),
    .s0_dlast   (s0_dlast),
    .s0_live    (s0_live),
    .open_live  (open_live_reg),
    .s0_chan    (`ORB_CHAN_W'(s0_chan_reg)),
    .key_fresh  (key_fresh_reg)
);
