// Ingress validator checker

module orb_irx_validator_checker #(
    parameter int NUM_SEG  = 8,
    parameter int MAX_SOF  = 2,
    parameter int NUM_CHAN = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   adv,
    input logic                   chan_en,
    input logic                   p_valid,
    input logic [            1:0] p_chan,
    input logic [    NUM_SEG-1:0] p_sop,
    input logic                   g_in_valid,
    input logic [    NUM_SEG-1:0] q_eop,
    input logic                   q_next_end,
    input logic                   m_irx_valid,
    input logic                   m_irx_ready,
    input logic [            1:0] m_irx_chan,
    input logic [128*NUM_SEG-1:0] m_irx_data,
    input logic [    NUM_SEG-1:0] m_irx_sop,
    input logic [    NUM_SEG-1:0] m_irx_eop,
    input logic [  4*NUM_SEG-1:0] m_irx_empty,
    input logic [    NUM_SEG-1:0] m_irx_err,
    input logic [    MAX_SOF-1:0] rec_valid,
    input logic [    MAX_SOF-1:0] ret_valid,
    input logic [    MAX_SOF-1:0] b_lane_valid,
    input logic                   b_tok,
    input logic                   tok_head_valid,
    input logic                   tok_overflow,
    input logic                   c_valid,
    input logic                   c_open_strip,
    input logic                   c_next_valid,
    input logic                   outbuf_overflow
);

  // Output beat held until taken
  property p_hold;
    @(posedge clk) disable iff (rst) m_irx_valid && !m_irx_ready |=> m_irx_valid && $stable(
        {m_irx_data, m_irx_sop, m_irx_eop, m_irx_empty, m_irx_err}
    );
  endproperty
  a_hold :
  assert property (p_hold);

  // Buffers never overflow
  a_tok_fifo :
  assert property (@(posedge clk) disable iff (rst) !tok_overflow);
  a_outbuf :
  assert property (@(posedge clk) disable iff (rst) !outbuf_overflow);

  // A strip frame left open at a beat's end brings the next segment with it
  a_strip_next :
  assert property (@(posedge clk) disable iff (rst) adv && c_valid && c_open_strip |-> c_next_valid)
  else $error("%m: strip frame open at a beat's end without its next segment");

  // A frame finished with the beat takes a lane after the beat's ends
  a_lanes :
  assert property (@(posedge clk) disable iff (rst)
      adv && g_in_valid |-> $countones(q_eop) + int'(q_next_end) <= MAX_SOF)
  else $error("%m: more frame ends in a beat than lanes");

  // Channel 0 only in the base mode
  a_base_chan :
  assert property (@(posedge clk) disable iff (rst) !chan_en && m_irx_valid |-> m_irx_chan == 2'd0);

  // Every token mark at the final stage finds its token
  a_tok_head :
  assert property (@(posedge clk) disable iff (rst) adv && b_tok |-> tok_head_valid);

  // Lanes fill from the first
  a_rec_lanes :
  assert property (@(posedge clk) disable iff (rst)
      MAX_SOF < 2 || !rec_valid[MAX_SOF-1] || rec_valid[0]);
  a_ret_subset :
  assert property (@(posedge clk) disable iff (rst) (ret_valid & ~rec_valid) == '0);
  a_lane_order :
  assert property (@(posedge clk) disable iff (rst)
      MAX_SOF < 2 || b_lane_valid[MAX_SOF-1] == 1'b0 || b_lane_valid[0]);

  // Frame structure on m_irx and start positions against the input, per
  // channel
  int starts_in[4][$];
  logic [3:0] open_out;
  logic bad_sop;
  logic bad_eop;
  logic bad_position;
  logic bad_extra;
  always_ff @(posedge clk) begin
    logic open;
    int   in_chan;
    int   out_chan;
    bad_sop <= 1'b0;
    bad_eop <= 1'b0;
    bad_position <= 1'b0;
    bad_extra <= 1'b0;
    in_chan  = chan_en ? int'(p_chan) : 0;
    out_chan = int'(m_irx_chan);
    if (rst) begin
      open_out <= '0;
      for (int c = 0; c < 4; c++) starts_in[c].delete();
    end else begin
      if (adv && p_valid)
        for (int k = 0; k < NUM_SEG; k++) if (p_sop[k]) starts_in[in_chan].push_back(k);
      if (m_irx_valid && m_irx_ready) begin
        open = open_out[out_chan];
        for (int k = 0; k < NUM_SEG; k++) begin
          if (m_irx_sop[k]) begin
            if (open) bad_sop <= 1'b1;
            if (starts_in[out_chan].size() == 0) bad_extra <= 1'b1;
            else if (starts_in[out_chan].pop_front() != k) bad_position <= 1'b1;
            open = 1'b1;
          end
          if (m_irx_eop[k]) begin
            if (!open) bad_eop <= 1'b1;
            open = 1'b0;
          end
        end
        open_out[out_chan] <= open;
      end
    end
  end

  a_no_sop_in_frame :
  assert property (@(posedge clk) disable iff (rst) !bad_sop);
  a_no_stray_eop :
  assert property (@(posedge clk) disable iff (rst) !bad_eop);
  a_same_start :
  assert property (@(posedge clk) disable iff (rst) !bad_position);
  a_no_extra_frame :
  assert property (@(posedge clk) disable iff (rst) !bad_extra);

endmodule

bind orb_irx_validator orb_irx_validator_checker #(
    .NUM_SEG (NUM_SEG),
    .MAX_SOF (MAX_SOF),
    .NUM_CHAN(NUM_CHAN)
) u_checker (
    .clk            (clk),
    .rst            (rst),
    .adv            (adv),
    .chan_en        (chan_en),
    .p_valid        (p_valid),
    .p_chan         (p_chan),
    .p_sop          (p_sop),
    .g_in_valid     (g_in_valid),
    .q_eop          (q_eop),
    .q_next_end     (q_next_end),
    .m_irx_valid    (m_irx_valid),
    .m_irx_ready    (m_irx_ready),
    .m_irx_chan     (m_irx_chan),
    .m_irx_data     (m_irx_data),
    .m_irx_sop      (m_irx_sop),
    .m_irx_eop      (m_irx_eop),
    .m_irx_empty    (m_irx_empty),
    .m_irx_err      (m_irx_err),
    .rec_valid      (rec_valid),
    .ret_valid      (ret_valid),
    .b_lane_valid   (b_lane_valid),
    .b_tok          (b_tok),
    .tok_head_valid (tok_head_valid),
    .tok_overflow   (tok_overflow),
    .c_valid        (c_valid),
    .c_open_strip   (c_open_strip),
    .c_next_valid   (c_next_valid),
    .outbuf_overflow(outbuf_overflow)
);
