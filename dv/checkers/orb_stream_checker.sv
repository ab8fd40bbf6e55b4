// Segmented stream bus rules

module orb_stream_checker #(
    parameter int NUM_SEG = 8,
    parameter bit OUTPUT_PORT = 0,
    parameter bit ALLOW_CUT = 0
) (
    input logic clk,
    input logic rst,
    input logic chan_mode,
    input logic valid,
    input logic ready,
    input logic [128*NUM_SEG-1:0] data,
    input logic [NUM_SEG-1:0] sop,
    input logic [NUM_SEG-1:0] eop,
    input logic [4*NUM_SEG-1:0] empty,
    input logic [NUM_SEG-1:0] err,
    input logic [1:0] chan
);

  // Each channel is a stream of its own, and channel 0 is the only one with the mode off
  logic [3:0] open_reg;
  logic [3:0] seen_sop_reg;
  logic [1:0] lane;
  logic mode;
  logic open_after;
  logic order_ok;
  logic empty_ok;
  // Inputs may carry anything in empty and err off eop, so only outputs use this
  /* verilator lint_off UNUSEDSIGNAL */
  logic side_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic started;
  int cut_starts;

  // Failures are counted for the testbench, and only the first few reported
  localparam int REPORT_LIMIT = 5;
  int failures = 0;

  // An input that allows it counts each sop inside an open frame as a cut instead
  int cuts = 0;

  // Walk the segments of the beat in wire order
  // The mode in effect is the one of the last reset cycle
  always_ff @(posedge clk) if (rst) mode <= chan_mode;
  assign lane = mode === 1'b1 && !$isunknown(chan) ? chan : 2'd0;

  always_comb begin
    logic open;
    logic seen;
    open = open_reg[lane];
    seen = seen_sop_reg[lane];
    order_ok = 1'b1;
    empty_ok = 1'b1;
    side_ok = 1'b1;
    cut_starts = 0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (sop[k] && open) begin
        if (ALLOW_CUT) cut_starts++;
        else order_ok = 1'b0;
      end
      if (sop[k]) begin
        open = 1'b1;
        seen = 1'b1;
      end
      if (eop[k] && !open && (OUTPUT_PORT || seen)) order_ok = 1'b0;
      if (!eop[k] && empty[4*k+:4] != 4'd0 && open) empty_ok = 1'b0;
      if (!eop[k] && (empty[4*k+:4] != 4'd0 || err[k])) side_ok = 1'b0;
      if (eop[k]) open = 1'b0;
    end
    open_after = open;
  end

  // Track an open frame across beats. The sender of an input is not reset
  // with the engine and can finish a frame after reset, so an input is only
  // checked for eop outside a frame once it has sent a sop.
  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg <= '0;
      seen_sop_reg <= '0;
      started <= 1'b0;
    end else begin
      started <= 1'b1;
      if (valid && ready) begin
        open_reg[lane] <= open_after;
        if (sop != '0) seen_sop_reg[lane] <= 1'b1;
        cuts <= cuts + cut_starts;
      end
    end
  end

  // Hold the beat while it waits
  property p_hold;
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        {data, sop, eop, empty, err, chan}
    );
  endproperty
  a_hold :
  assert property (p_hold)
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: beat changed or withdrawn while waiting for ready");
  end

  // Start only outside a frame and end only inside one
  a_order :
  assert property (@(posedge clk) disable iff (rst) valid |-> order_ok)
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: sop inside a frame or eop outside one");
  end

  // Empty only on the last segment of a frame
  a_empty :
  assert property (@(posedge clk) disable iff (rst) valid |-> empty_ok)
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: empty set on a segment without eop");
  end

  // Known handshake signals out of reset
  a_known :
  assert property (@(posedge clk) disable iff (rst) started |-> !$isunknown({valid, ready}))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: valid or ready unknown");
  end

  // No transfer while in reset, and no output offered
  a_reset_idle :
  assert property (@(posedge clk) rst |-> !(valid && ready))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%m: transfer accepted during reset");
  end

  if (OUTPUT_PORT) begin : g_output
    a_reset_quiet :
    assert property (@(posedge clk) rst |-> !valid)
    else begin
      failures++;
      if (failures <= REPORT_LIMIT) $error("%m: output valid during reset");
    end

    a_side_zero :
    assert property (@(posedge clk) disable iff (rst) valid |-> side_ok)
    else begin
      failures++;
      if (failures <= REPORT_LIMIT) $error("%m: empty or err driven on a segment without eop");
    end
  end

endmodule
