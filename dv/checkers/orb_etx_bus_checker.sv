// Egress port checker

module orb_etx_bus_checker #(
    parameter int NUM_SEG  = 8,
    parameter int MAX_SOF  = 2,
    parameter int NUM_CHAN = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   chan_en,
    input logic                   init_busy,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [            1:0] m_chan,
    input logic [128*NUM_SEG-1:0] m_data,
    input logic [    NUM_SEG-1:0] m_sop,
    input logic [    NUM_SEG-1:0] m_eop,
    input logic [  4*NUM_SEG-1:0] m_empty,
    input logic [    NUM_SEG-1:0] m_err,
    input logic                   tok_valid,
    input logic [   NUM_CHAN-1:0] tok_ready,
    input logic [    MAX_SOF-1:0] sel_valid,
    input logic [    MAX_SOF-1:0] ret_valid
);

  // Frame state of each channel along the output beat
  logic [NUM_CHAN-1:0] open_reg;
  logic open_end;
  logic bad_start;
  logic bad_end;
  logic [31:0] in_flight_reg;

  always_comb begin
    open_end  = open_reg[m_chan%NUM_CHAN];
    bad_start = 1'b0;
    bad_end   = 1'b0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (m_sop[k] && open_end) bad_start = 1'b1;
      if (m_sop[k]) open_end = 1'b1;
      if (m_eop[k] && !open_end) bad_end = 1'b1;
      if (m_eop[k]) open_end = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) open_reg <= '0;
    else if (m_valid && m_ready) open_reg[m_chan%NUM_CHAN] <= open_end;
  end

  // Frames holding a key store slot
  always_ff @(posedge clk) begin
    if (rst) in_flight_reg <= '0;
    else in_flight_reg <= in_flight_reg + $countones(sel_valid) - $countones(ret_valid);
  end

  a_m_hold :
  assert property (@(posedge clk) disable iff (rst) (m_valid && !m_ready) |=> (m_valid && $stable(
      m_data
  ) && $stable(
      m_sop
  ) && $stable(
      m_eop
  ) && $stable(
      m_empty
  ) && $stable(
      m_err
  ) && $stable(
      m_chan
  )))
  else $error("m_etx changed while stalled");

  a_m_base_chan :
  assert property (@(posedge clk) disable iff (rst) (m_valid && !chan_en) |-> m_chan == 0)
  else $error("m_etx channel %0d in the base mode", m_chan);

  a_m_chan_range :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_chan < NUM_CHAN)
  else $error("m_etx channel %0d out of range", m_chan);

  a_m_start :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> !bad_start)
  else $error("m_etx start inside an open frame of its channel");

  a_m_end :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> !bad_end)
  else $error("m_etx end outside a frame of its channel");

  a_m_limits :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> ($countones(
      m_sop
  ) <= MAX_SOF && $countones(
      m_eop
  ) <= MAX_SOF))
  else $error("m_etx beat over the start or end limit");

  a_s_hold :
  assert property (@(posedge clk) disable iff (rst) (s_valid && !s_ready) |=> s_valid)
  else $error("s_etx valid dropped before it was taken");

  a_s_closed :
  assert property (@(posedge clk) (rst || init_busy) |-> (!s_ready && tok_ready == '0))
  else $error("input accepted during reset or initialisation");

  a_m_reset :
  assert property (@(posedge clk) rst |=> !m_valid)
  else $error("m_etx valid after reset");

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst) !in_flight_reg[31])
  else $error("more retirements than selections");

endmodule

bind orb_etx orb_etx_bus_checker #(
    .NUM_SEG (NUM_SEG),
    .MAX_SOF (MAX_SOF),
    .NUM_CHAN((NUM_SEG > 2) ? 4 : 1)
) u_bus_checker (
    .clk      (clk),
    .rst      (rst),
    .chan_en  (chan_en),
    .init_busy(init_busy),
    .s_valid  (s_etx_valid),
    .s_ready  (s_etx_ready),
    .m_valid  (m_etx_valid),
    .m_ready  (m_etx_ready),
    .m_chan   (m_etx_chan),
    .m_data   (m_etx_data),
    .m_sop    (m_etx_sop),
    .m_eop    (m_etx_eop),
    .m_empty  (m_etx_empty),
    .m_err    (m_etx_err),
    .tok_valid(tok_valid),
    .tok_ready(tok_ready),
    .sel_valid(sel_valid),
    .ret_valid(ret_valid)
);
