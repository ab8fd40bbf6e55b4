// Egress input stage order and release proof

`include "orb_macsec_defs.vh"

module orb_etx_input_formal #(
    parameter integer NUM_SEG  = 2,
    parameter integer MAX_SOF  = 1,
    parameter integer NUM_CHAN = 4,
    parameter integer CHECK    = 0,
    parameter integer BOUND    = 14
) (
    input wire                            clk,
    input wire                            init_busy,
    input wire                            adv_in,
    input wire                            s_etx_valid,
    input wire [         `ORB_CHAN_W-1:0] s_etx_chan,
    input wire [  `ORB_SEG_W*NUM_SEG-1:0] s_etx_data,
    input wire [             NUM_SEG-1:0] s_etx_sop,
    input wire [             NUM_SEG-1:0] s_etx_eop,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_etx_empty,
    input wire [             NUM_SEG-1:0] s_etx_err,
    input wire                            tok_valid,
    input wire [          `ORB_TOK_W-1:0] tok,
    input wire                            watch_pick
);

  localparam integer CHAN_W = `ORB_CHAN_W;
  localparam integer TAG_W = 5;
  localparam integer MARK_BIT = TAG_W;
  localparam integer TOK_TAG = 16;
  localparam integer SLOT_W = 3;
  localparam integer LIVE_W = 6;

  // Proof selected by CHECK
  localparam integer CHECK_ORDER = 0;
  localparam integer CHECK_ONCE = 1;
  localparam integer CHECK_TOKEN = 2;
  localparam integer CHECK_LIVE = 3;

  // Reset in the first cycle
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  // The liveness proof keeps the output moving in every cycle
  wire adv = (CHECK == CHECK_LIVE) ? 1'b1 : adv_in;

  wire                            s_etx_ready;
  wire [            NUM_CHAN-1:0] tok_ready;
  wire                            out_valid;
  wire [              CHAN_W-1:0] out_chan;
  wire [  `ORB_SEG_W*NUM_SEG-1:0] out_data;
  wire [             NUM_SEG-1:0] out_sop;
  wire [             NUM_SEG-1:0] out_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty;
  wire [             NUM_SEG-1:0] out_err;
  wire [             NUM_SEG-1:0] out_live;
  wire [          `ORB_TOK_W-1:0] out_tok;
  wire [           MAX_SOF*7-1:0] out_sof_len;
  wire                            cut_evt;

  orb_etx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .init_busy  (init_busy),
      .chan_en    (1'b1),
      .adv        (adv),
      .s_etx_valid(s_etx_valid),
      .s_etx_ready(s_etx_ready),
      .s_etx_chan (s_etx_chan),
      .s_etx_data (s_etx_data),
      .s_etx_sop  (s_etx_sop),
      .s_etx_eop  (s_etx_eop),
      .s_etx_empty(s_etx_empty),
      .s_etx_err  (s_etx_err),
      .tok_valid  (tok_valid),
      .tok_ready  (tok_ready),
      .tok        (tok),
      .out_valid  (out_valid),
      .out_chan   (out_chan),
      .out_data   (out_data),
      .out_sop    (out_sop),
      .out_eop    (out_eop),
      .out_empty  (out_empty),
      .out_err    (out_err),
      .out_live   (out_live),
      .out_tok    (out_tok),
      .out_sof_len(out_sof_len),
      .cut_evt    (cut_evt)
  );

  // Handshakes seen at the ports
  // Keep channel indices within the harness vectors
  localparam [CHAN_W-1:0] CHAN_MASK = NUM_CHAN - 1;
  wire [CHAN_W-1:0] tok_chan = tok[`ORB_T_CHAN] & CHAN_MASK;
  wire [CHAN_W-1:0] in_chan = s_etx_chan & CHAN_MASK;
  wire accept = s_etx_valid && s_etx_ready;
  wire tok_take = tok_valid && tok_ready[tok_chan];

  // Per-channel counts of the harness
  reg [NUM_CHAN*TAG_W-1:0] beat_in_reg;
  reg [NUM_CHAN*TAG_W-1:0] beat_out_reg;
  reg [NUM_CHAN*TAG_W-1:0] tok_in_reg;
  reg [NUM_CHAN*TAG_W-1:0] tok_out_reg;
  reg [NUM_CHAN*(1<<SLOT_W)*TAG_W-1:0] tok_mark_reg;

  // Watched beat, chosen freely at its acceptance
  reg watch_taken_reg;
  reg watch_left_reg;
  reg watch_rel_reg;
  reg [CHAN_W-1:0] watch_chan_reg;
  reg [LIVE_W-1:0] watch_wait_reg;
  reg [LIVE_W-1:0] watch_subs_reg;
  reg [LIVE_W-1:0] watch_hold_reg;
  wire watch_now = accept && watch_pick && !watch_taken_reg;

  // Tag every beat and token with its channel's count
  always @(*) begin
    if (s_etx_valid) begin
      assume (s_etx_chan < NUM_CHAN);
      assume (s_etx_data[TAG_W-1:0] == beat_in_reg[in_chan*TAG_W+:TAG_W]);
      assume (s_etx_data[MARK_BIT] == watch_now);
      assume (s_etx_data[`ORB_SEG_W*NUM_SEG-1:MARK_BIT+1] == 0);
    end
    if (tok_valid) begin
      assume (tok[`ORB_T_CHAN] < NUM_CHAN);
      assume (tok[`ORB_T_VALID]);
      assume (tok[TOK_TAG+:TAG_W] == tok_in_reg[tok_chan*TAG_W+:TAG_W]);
      assume (tok[`ORB_TOK_W-`ORB_CHAN_W-1:TOK_TAG+TAG_W] == 0);
      assume (tok[TOK_TAG-1:1] == 0);
    end
  end

  // Output register contents loaded in the last cycle
  reg fresh_reg;
  reg sub_on_reg;
  reg last_reg;
  always @(posedge clk) begin
    fresh_reg  <= !rst && adv;
    sub_on_reg <= !rst && adv && dut.head_on;
    last_reg   <= !rst && dut.pop;
  end

  wire out_sub = fresh_reg && sub_on_reg;
  wire out_leave = out_sub && last_reg;
  wire [TAG_W-1:0] out_tag = out_data[TAG_W-1:0];
  wire [CHAN_W-1:0] out_index = out_chan & CHAN_MASK;
  wire [TAG_W-1:0] out_expect = beat_out_reg[out_index*TAG_W+:TAG_W];
  wire out_pending = beat_in_reg[out_index*TAG_W+:TAG_W] != out_expect;
  wire tok_leave = fresh_reg && out_valid && out_tok[`ORB_T_VALID];
  wire [CHAN_W-1:0] tok_out_chan = out_tok[`ORB_T_CHAN] & CHAN_MASK;
  wire [TAG_W-1:0] tok_out_tag = out_tok[TOK_TAG+:TAG_W];
  wire [TAG_W-1:0] tok_expect = tok_out_reg[tok_out_chan*TAG_W+:TAG_W];
  wire tok_pending = tok_in_reg[tok_out_chan*TAG_W+:TAG_W] != tok_expect;
  wire [TAG_W-1:0] tok_mark = tok_mark_reg[(tok_out_chan*(1<<SLOT_W)+tok_expect[SLOT_W-1:0])*TAG_W+:TAG_W];

  // Count beats and tokens in and out, and mark each token with its beats
  always @(posedge clk) begin : counts
    integer c;
    if (rst) begin
      beat_in_reg  <= {NUM_CHAN * TAG_W{1'b0}};
      beat_out_reg <= {NUM_CHAN * TAG_W{1'b0}};
      tok_in_reg   <= {NUM_CHAN * TAG_W{1'b0}};
      tok_out_reg  <= {NUM_CHAN * TAG_W{1'b0}};
    end else begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (accept && s_etx_chan == c) beat_in_reg[c*TAG_W+:TAG_W] <= beat_in_reg[c*TAG_W+:TAG_W] + 1'b1;
        if (out_leave && out_chan == c) beat_out_reg[c*TAG_W+:TAG_W] <= beat_out_reg[c*TAG_W+:TAG_W] + 1'b1;
        if (tok_take && tok_chan == c) tok_in_reg[c*TAG_W+:TAG_W] <= tok_in_reg[c*TAG_W+:TAG_W] + 1'b1;
        if (tok_leave && tok_out_chan == c) tok_out_reg[c*TAG_W+:TAG_W] <= tok_out_reg[c*TAG_W+:TAG_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : token_marks
    integer c;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (tok_take && tok_chan == c) begin
        tok_mark_reg[(c*(1<<SLOT_W)+tok_in_reg[c*TAG_W+:SLOT_W])*TAG_W+:TAG_W] <=
            beat_in_reg[c*TAG_W+:TAG_W] + (accept && s_etx_chan == c);
      end
    end
  end

  // Sub-beats of one beat cover its segments from first to last
  reg [NUM_SEG:0] prev_top_reg;
  reg in_beat_reg;
  reg [NUM_SEG:0] sub_low;
  reg [NUM_SEG:0] sub_top;
  always @(*) begin : sub_span
    integer i;
    sub_low = NUM_SEG;
    sub_top = 0;
    for (i = NUM_SEG - 1; i >= 0; i = i - 1) if (out_live[i]) sub_low = i;
    for (i = 0; i < NUM_SEG; i = i + 1) if (out_live[i]) sub_top = i;
  end

  always @(posedge clk) begin
    if (rst) begin
      in_beat_reg  <= 1'b0;
      prev_top_reg <= 0;
    end else if (out_sub) begin
      in_beat_reg <= !last_reg;
      if (out_live != {NUM_SEG{1'b0}}) prev_top_reg <= sub_top;
      else if (last_reg) prev_top_reg <= 0;
    end
  end

  // Releasable at acceptance when every start ends or has 64 bytes in the beat
  reg need_in;
  always @(*) begin : need_scan
    integer i;
    integer j;
    reg closed;
    need_in = 1'b0;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      closed = (`ORB_SEG_W / 8 * (NUM_SEG - i) >= 64);
      for (j = i; j < NUM_SEG; j = j + 1) begin
        if (s_etx_eop[j] || (j > i && s_etx_sop[j])) closed = 1'b1;
      end
      if (s_etx_sop[i] && !closed) need_in = 1'b1;
    end
  end

  // Follow the watched beat from acceptance to its first sub-beat, and count
  // the later sub-beats of other beats and the cycles its channel is held
  // for a second due token meanwhile
  wire watch_out = out_sub && out_data[MARK_BIT];
  wire watch_rel = watch_rel_reg || (watch_now && !need_in) ||
      (watch_taken_reg && accept && s_etx_chan == watch_chan_reg);
  wire watch_waits = watch_rel && !watch_left_reg && !watch_out;
  wire [LIVE_W-1:0] watch_allow = watch_subs_reg +
      (watch_hold_reg != 0 ? watch_hold_reg - 1'b1 : {LIVE_W{1'b0}});
  always @(posedge clk) begin
    if (rst) begin
      watch_taken_reg <= 1'b0;
      watch_left_reg  <= 1'b0;
      watch_rel_reg   <= 1'b0;
      watch_wait_reg  <= {LIVE_W{1'b0}};
      watch_subs_reg  <= {LIVE_W{1'b0}};
      watch_hold_reg  <= {LIVE_W{1'b0}};
    end else begin
      if (watch_now) begin
        watch_taken_reg <= 1'b1;
        watch_chan_reg  <= s_etx_chan;
        watch_rel_reg   <= !need_in;
      end
      if (watch_taken_reg && accept && s_etx_chan == watch_chan_reg) watch_rel_reg <= 1'b1;
      if (watch_out) watch_left_reg <= 1'b1;
      if (watch_waits) watch_wait_reg <= watch_wait_reg + 1'b1;
      if (watch_waits && out_sub && in_beat_reg) watch_subs_reg <= watch_subs_reg + 1'b1;
      if (watch_waits && dut.tok_hold[watch_chan_reg]) watch_hold_reg <= watch_hold_reg + 1'b1;
    end
  end

  // Channels whose newest beat waits for a next beat that has not come
  reg [NUM_CHAN-1:0] waiting_reg;
  always @(posedge clk) begin : wait_state
    integer c;
    if (rst) waiting_reg <= {NUM_CHAN{1'b0}};
    else
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (accept && s_etx_chan == c) waiting_reg[c] <= need_in;
      end
  end

  // Rules
  always @(posedge clk) begin
    if (!rst) begin
      if (CHECK == CHECK_ORDER && out_sub) begin
        assert (out_pending && out_tag == out_expect);
        if (in_beat_reg && out_live != {NUM_SEG{1'b0}}) assert (sub_low >= prev_top_reg);
      end
      if (CHECK == CHECK_ONCE && out_leave) begin
        assert (out_pending);
        assert (out_tag == out_expect);
      end
      if (CHECK == CHECK_TOKEN && tok_leave) begin
        assert (tok_pending);
        assert (tok_out_tag == tok_expect);
        assert (tok_mark == beat_out_reg[tok_out_chan*TAG_W+:TAG_W]);
      end
      if (CHECK == CHECK_LIVE) assert (watch_wait_reg <= BOUND + watch_allow);
    end
  end

  // Reach a watched beat leaving past a stalled channel
  always @(posedge clk) begin
    if (!rst && CHECK == CHECK_LIVE) begin
      cover (watch_out && (waiting_reg & ~({{(NUM_CHAN - 1) {1'b0}}, 1'b1} << watch_chan_reg)) != 0);
    end
  end

endmodule
