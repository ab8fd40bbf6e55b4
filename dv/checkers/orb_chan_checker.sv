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
    input logic [1:0] s_irx_chan,
    input logic m_irx_valid,
    input logic m_irx_ready,
    input logic [NUM_SEG-1:0] m_irx_sop,
    input logic [1:0] m_irx_chan
);

  localparam int REPORT_LIMIT = 5;
  int failures = 0;

  // Mode in effect, from the last cycle of reset
  logic mode;
  always_ff @(posedge clk) if (rst) mode <= chan_mode;

  // Beats per channel on each output, for the test's report
  longint etx_beats[4];
  longint irx_beats[4];

  // Ingress beats that start frames, in arrival order. Every one leaves with
  // its channel and its starts in place.
  logic [1:0] start_chan[FIFO_DEPTH];
  logic [NUM_SEG-1:0] start_sop[FIFO_DEPTH];
  int head;
  int tail;
  int count;

  function automatic void fail(string text);
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: %s", text);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      head <= 0;
      tail <= 0;
      count <= 0;
    end else begin
      int next_count = count;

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

      // Keep each ingress beat with a start, then match it with the output beat of that start
      if (mode && s_irx_valid && s_irx_ready && s_irx_sop != '0) begin
        if (count >= FIFO_DEPTH) fail("more ingress beats with starts in flight than the checker holds");
        else begin
          start_chan[tail] <= s_irx_chan;
          start_sop[tail] <= s_irx_sop;
          tail <= (tail + 1) % FIFO_DEPTH;
          next_count++;
        end
      end
      if (mode && m_irx_valid && m_irx_ready && m_irx_sop != '0) begin
        if (count == 0) fail("m_irx beat with a start that no s_irx beat had");
        else begin
          if (m_irx_chan !== start_chan[head] || m_irx_sop !== start_sop[head])
            fail($sformatf("m_irx beat of channel %0d with starts %b, its input beat had channel %0d and starts %b",
                           m_irx_chan, m_irx_sop, start_chan[head], start_sop[head]));
          head <= (head + 1) % FIFO_DEPTH;
          next_count--;
        end
      end
      count <= next_count;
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
