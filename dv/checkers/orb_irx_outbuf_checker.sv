// Ingress output buffer checker

module orb_irx_outbuf_checker #(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic adv,
    input logic adv_next_early,
    input logic in_valid,
    input logic m_valid,
    input logic m_ready,
    input logic overflow
);

  // Count the entries from the handshakes, apart from the buffer's count
  int held = 0;
  int pushes;
  int most_held = 0;
  longint stopped = 0;
  always_comb pushes = int'(in_valid);
  always @(posedge clk) begin
    if (rst) begin
      held <= 0;
    end else begin
      held <= held + pushes - int'(m_valid && m_ready);
      if (held > most_held) most_held <= held;
      if (!adv) stopped <= stopped + 1;
    end
  end

  // The enable follows the decision two cycles later, and the decision is
  // low while rst is high
  a_adv_early :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      rst, 2
  ) |-> adv == $past(
      adv_next_early, 2
  ))
  else $error("%m: adv differs from the decision two cycles before");
  a_early_reset :
  assert property (@(posedge clk) rst |-> !adv_next_early)
  else $error("%m: decision high in reset");

  // Pushes only while the pipeline advances
  a_push_adv :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> adv)
  else $error("%m: beat pushed with adv low");

  // Entries never above the depth
  a_fits :
  assert property (@(posedge clk) disable iff (rst) held + pushes - int'(m_valid && m_ready) <= DEPTH)
  else $error("%m: %0d entries held and %0d pushed into %0d", held, pushes, DEPTH);
  a_overflow_flag :
  assert property (@(posedge clk) disable iff (rst) !overflow)
  else $error("%m: overflow raised");
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) m_valid == (held != 0))
  else $error("%m: m_valid %0b with %0d entries held", m_valid, held);

  // Report the stop cycles for comparison between advance rules
  final
    $display(
        "%m: %0d cycles with adv low outside reset, at most %0d of %0d entries held",
        stopped,
        most_held,
        DEPTH
    );

endmodule

bind orb_irx_outbuf orb_irx_outbuf_checker #(
    .DEPTH(DEPTH)
) u_outbuf_checker (
    .clk           (clk),
    .rst           (rst),
    .adv           (adv),
    .adv_next_early(adv_next_early),
    .in_valid      (in_valid),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .overflow      (overflow)
);
