// GCM core checker

`include "orb_macsec_defs.vh"
`include "orb_gcm_core.vh"

module orb_gcm_core_checker #(
    parameter NUM_SEG  = 8,
    parameter MAX_SOF  = 2,
    parameter NUM_CHAN = 1
) (
    input                           clk,
    input                           rst,
    input                           adv_next_early,
    input                           chan_en,
    input                           in_valid,
    input [        `ORB_CHAN_W-1:0] in_chan,
    input [            NUM_SEG-1:0] in_sop,
    input [            NUM_SEG-1:0] in_dlast,
    input [MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input [            MAX_SOF-1:0] hpw_rd_en,
    input                           out_valid,
    input [        `ORB_CHAN_W-1:0] out_chan,
    input [            NUM_SEG-1:0] out_tag_valid
);

  localparam LATENCY = `ORB_GCM_CORE_LATENCY;

  // Rebuild the core's enable from the decision two cycles before
  logic adv_next;
  logic adv;

  always_ff @(posedge clk) begin
    adv_next <= adv_next_early;
    adv <= adv_next;
  end

  // Mark the dlast segments of GCM frames at the input, tracking the open
  // frame of each channel
  logic [`ORB_CHAN_W-1:0] chan;
  logic [3:0] gcm_open;
  logic gcm_next;
  logic [NUM_SEG-1:0] gcm_end;
  int starts;
  int ends;

  always_comb begin
    chan = chan_en ? in_chan : '0;
    gcm_next = gcm_open[chan];
    gcm_end = '0;
    starts = 0;
    ends = 0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (in_sop[k]) begin
        if (starts < MAX_SOF) gcm_next = in_desc[starts*`ORB_DESC_W+`ORB_D_GCM_EN];
        starts++;
      end
      if (in_dlast[k]) begin
        ends++;
        gcm_end[k] = gcm_next;
        gcm_next   = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) gcm_open <= '0;
    else if (adv && in_valid) gcm_open[chan] <= gcm_next;
  end

  // Carry the marks to the output
  logic [NUM_SEG:0] mark_pipe[LATENCY];
  logic [`ORB_CHAN_W-1:0] chan_pipe[LATENCY];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < LATENCY; i++) mark_pipe[i] <= '0;
      for (int i = 0; i < LATENCY; i++) chan_pipe[i] <= '0;
    end else if (adv) begin
      mark_pipe[0] <= {in_valid, in_valid ? gcm_end : {NUM_SEG{1'b0}}};
      chan_pipe[0] <= chan;
      for (int i = 1; i < LATENCY; i++) mark_pipe[i] <= mark_pipe[i-1];
      for (int i = 1; i < LATENCY; i++) chan_pipe[i] <= chan_pipe[i-1];
    end
  end

  // Beat limits at the input
  a_starts :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> starts <= MAX_SOF)
  else $error("more than MAX_SOF starts in a beat");

  a_ends :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> ends <= MAX_SOF)
  else $error("more than MAX_SOF dlast segments in a beat");

  // Beats leave after the latency
  a_valid :
  assert property (@(posedge clk) disable iff (rst) out_valid == mark_pipe[LATENCY-1][NUM_SEG])
  else $error("out_valid does not follow in_valid");

  // Every GCM frame gets exactly one tag, on its dlast segment
  a_tag_place :
  assert property (@(posedge clk) disable iff (rst)
      out_valid |-> out_tag_valid == mark_pipe[LATENCY-1][NUM_SEG-1:0])
  else $error("tag segments %b, expected %b", out_tag_valid, mark_pipe[LATENCY-1][NUM_SEG-1:0]);

  // Every beat keeps its channel, and the base mode has channel 0 only
  a_chan :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> out_chan == chan_pipe[LATENCY-1])
  else $error("out_chan %0d, expected %0d", out_chan, chan_pipe[LATENCY-1]);

  a_chan_base :
  assert property (@(posedge clk) disable iff (rst) !chan_en |-> out_chan == '0)
  else $error("out_chan %0d in the base mode", out_chan);

  a_chan_range :
  assert property (@(posedge clk) disable iff (rst) in_valid && chan_en |-> in_chan < NUM_CHAN)
  else $error("in_chan %0d of a core with %0d channels", in_chan, NUM_CHAN);

  a_tag_count :
  assert property (@(posedge clk) disable iff (rst) $countones(out_tag_valid) <= MAX_SOF)
  else $error("more than MAX_SOF tags in a beat");

  a_tag_idle :
  assert property (@(posedge clk) disable iff (rst) !out_valid |-> out_tag_valid == '0)
  else $error("tag on an idle beat");

  // H powers are read only when the start moves on
  a_hpw_adv :
  assert property (@(posedge clk) disable iff (rst) hpw_rd_en != '0 |-> adv)
  else $error("H-power read while held");

endmodule

bind orb_gcm_core orb_gcm_core_checker #(
    .NUM_SEG (NUM_SEG),
    .MAX_SOF (MAX_SOF),
    .NUM_CHAN(NUM_CHAN)
) u_gcm_core_checker (
    .clk           (clk),
    .rst           (rst),
    .adv_next_early(adv_next_early),
    .chan_en       (chan_en),
    .in_valid      (in_valid),
    .in_chan       (in_chan),
    .in_sop        (in_sop),
    .in_dlast      (in_dlast),
    .in_desc       (in_desc),
    .hpw_rd_en     (hpw_rd_en),
    .out_valid     (out_valid),
    .out_chan      (out_chan),
    .out_tag_valid (out_tag_valid)
);
