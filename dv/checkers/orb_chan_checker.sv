// Channel rules at the ports of the large build

module orb_chan_checker #(
    parameter int NUM_SEG = 8,
    parameter int FIFO_DEPTH = 512
) (
    input logic clk,
    input logic rst,
    input logic chan_mode,
    input logic s_etx_valid,
    input logic s_etx_ready,
    input logic [1:0] s_etx_chan,
    input logic m_etx_valid,
    input logic m_etx_ready,
    input logic [1:0] m_etx_chan,
    input logic s_irx_valid,
    input logic s_irx_ready,
    input logic [NUM_SEG-1:0] s_irx_sop,
    input logic [NUM_SEG-1:0] s_irx_eop,
    input logic [1:0] s_irx_chan,
    input logic m_irx_valid,
    input logic m_irx_ready,
    input logic [NUM_SEG-1:0] m_irx_sop,
    input logic [1:0] m_irx_chan
);

  localparam int REPORT_LIMIT = 5;
  localparam int MAX_SOF = (NUM_SEG > 2) ? 2 : 1;
  int failures = 0;

  // Mode in effect, from the last cycle of reset
  logic mode;
  always_ff @(posedge clk) if (rst) mode <= chan_mode;

  // Beats per channel on each output, for the test's report
  longint etx_beats[4];
  longint irx_beats[4];

  // Ingress beats that start frames, in arrival order per channel (channel 0
  // with the mode off). Their starts leave in place and in order, in one
  // m_irx beat, or in several when the input stage spreads a beat with more
  // than MAX_SOF starts or completions over extra cycles.
  logic [NUM_SEG-1:0] start_sop[4][FIFO_DEPTH];
  int head[4];
  int tail[4];
  int count[4];

  // Ingress beats per channel, so that no channel has more m_irx beats than
  // s_irx beats and the extra parts that the limits allow
  longint irx_in_beats[4];
  longint irx_out_beats[4];

  // Parts a beat may take: its starts, and its ends with one frame finished
  // from the next beat, each MAX_SOF to a part
  function automatic int parts_of(logic [NUM_SEG-1:0] sop, logic [NUM_SEG-1:0] eop);
    int by_starts;
    int by_ends;
    by_starts = ($countones(sop) + MAX_SOF - 1) / MAX_SOF;
    by_ends = ($countones(eop) + 1 + MAX_SOF - 1) / MAX_SOF;
    return (by_starts > by_ends) ? ((by_starts > 1) ? by_starts : 1) : ((by_ends > 1) ? by_ends : 1);
  endfunction

  // Starts of an output beat: a nonempty set of the lowest starts still due
  function automatic bit starts_in_order(logic [NUM_SEG-1:0] out_sop, logic [NUM_SEG-1:0] due);
    logic seen_gap;
    if ((out_sop & ~due) != '0) return 0;
    seen_gap = 0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (due[k] && !out_sop[k]) seen_gap = 1;
      else if (out_sop[k] && seen_gap) return 0;
    end
    return 1;
  endfunction

  function automatic void fail(string text);
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: %s", text);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < 4; c++) begin
        head[c] <= 0;
        tail[c] <= 0;
        count[c] <= 0;
        irx_in_beats[c] <= 0;
        irx_out_beats[c] <= 0;
      end
    end else begin
      int next_count[4];
      int in_chan;
      int out_chan;
      for (int c = 0; c < 4; c++) next_count[c] = count[c];
      in_chan = mode ? int'(s_irx_chan) : 0;
      out_chan = mode ? int'(m_irx_chan) : 0;

      // Outputs carry channel 0 with the mode off
      if (m_etx_valid && !mode && m_etx_chan !== 2'd0)
        fail($sformatf("m_etx_chan %0d with the channelized mode off", m_etx_chan));
      if (m_irx_valid && !mode && m_irx_chan !== 2'd0)
        fail($sformatf("m_irx_chan %0d with the channelized mode off", m_irx_chan));
      if (m_etx_valid && $isunknown(m_etx_chan)) fail("m_etx_chan unknown on a valid beat");
      if (m_irx_valid && $isunknown(m_irx_chan)) fail("m_irx_chan unknown on a valid beat");

      // Count the beats of each channel
      if (m_etx_valid && m_etx_ready && !$isunknown(m_etx_chan)) etx_beats[m_etx_chan] <= etx_beats[m_etx_chan] + 1;
      if (m_irx_valid && m_irx_ready && !$isunknown(m_irx_chan)) irx_beats[m_irx_chan] <= irx_beats[m_irx_chan] + 1;

      // Compare the ingress beats of each channel in and out
      if (s_irx_valid && s_irx_ready && !(mode && $isunknown(s_irx_chan)))
        irx_in_beats[in_chan] <= irx_in_beats[in_chan] + longint'(parts_of(s_irx_sop, s_irx_eop));
      if (m_irx_valid && m_irx_ready && !$isunknown(m_irx_chan)) begin
        irx_out_beats[out_chan] <= irx_out_beats[out_chan] + 1;
        if (irx_out_beats[out_chan] >= irx_in_beats[out_chan])
          fail($sformatf("m_irx beat %0d of channel %0d with only %0d s_irx beats and parts of that channel accepted",
                         irx_out_beats[out_chan] + 1, out_chan, irx_in_beats[out_chan]));
      end

      // Keep each ingress beat with a start, then match its starts with the output beat of its channel
      if (s_irx_valid && s_irx_ready && s_irx_sop != '0 && !(mode && $isunknown(s_irx_chan))) begin
        if (count[in_chan] >= FIFO_DEPTH) fail("more ingress beats with starts in flight than the checker holds");
        else begin
          start_sop[in_chan][tail[in_chan]] <= s_irx_sop;
          tail[in_chan] <= (tail[in_chan] + 1) % FIFO_DEPTH;
          next_count[in_chan]++;
        end
      end
      if (m_irx_valid && m_irx_ready && m_irx_sop != '0 && !$isunknown(m_irx_chan)) begin
        if (count[out_chan] == 0) fail($sformatf("m_irx beat of channel %0d with a start that no s_irx beat of that channel had", out_chan));
        else begin
          if (!starts_in_order(m_irx_sop, start_sop[out_chan][head[out_chan]]))
            fail($sformatf("m_irx beat of channel %0d with starts %b, its input beat has starts %b still due",
                           out_chan, m_irx_sop, start_sop[out_chan][head[out_chan]]));
          if ((start_sop[out_chan][head[out_chan]] & ~m_irx_sop) != '0) begin
            start_sop[out_chan][head[out_chan]] <= start_sop[out_chan][head[out_chan]] & ~m_irx_sop;
          end else begin
            head[out_chan] <= (head[out_chan] + 1) % FIFO_DEPTH;
            next_count[out_chan]--;
          end
        end
      end
      for (int c = 0; c < 4; c++) count[c] <= next_count[c];
    end
  end

  // Inputs hold their channel while they wait
  a_etx_chan_hold :
  assert property (@(posedge clk) disable iff (rst) s_etx_valid && !s_etx_ready |=> $stable(s_etx_chan))
  else fail("s_etx_chan changed while the beat waited");

  a_irx_chan_hold :
  assert property (@(posedge clk) disable iff (rst) s_irx_valid && !s_irx_ready |=> $stable(s_irx_chan))
  else fail("s_irx_chan changed while the beat waited");

  a_m_etx_chan_hold :
  assert property (@(posedge clk) disable iff (rst) m_etx_valid && !m_etx_ready |=> $stable(m_etx_chan))
  else fail("m_etx_chan changed while the beat waited");

  a_m_irx_chan_hold :
  assert property (@(posedge clk) disable iff (rst) m_irx_valid && !m_irx_ready |=> $stable(m_irx_chan))
  else fail("m_irx_chan changed while the beat waited");

endmodule
