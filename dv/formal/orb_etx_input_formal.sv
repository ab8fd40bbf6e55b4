// Egress input stage order and release proof

`include "orb_macsec_defs.vh"

module orb_etx_input_formal #(
    parameter integer NUM_SEG  = 2,
    parameter integer MAX_SOF  = 1,
    parameter integer NUM_CHAN = 4,
    parameter integer CHECK    = 0,
    parameter integer BOUND    = 14,
    parameter integer INVARIANTS = 1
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

  wire in_beat_next = out_sub ? !last_reg : in_beat_reg;
  wire [NUM_SEG:0] prev_top_next = !out_sub ? prev_top_reg :
      (out_live != {NUM_SEG{1'b0}}) ? sub_top : last_reg ? {(NUM_SEG + 1) {1'b0}} : prev_top_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_beat_reg  <= 1'b0;
      prev_top_reg <= 0;
    end else begin
      in_beat_reg  <= in_beat_next;
      prev_top_reg <= prev_top_next;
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

  // Induction invariants
  //
  // The pool group ties the tags of the pool entries and of the stages ahead
  // of the pool to the harness counts, and the token group ties the token
  // queues to the token counts and marks. Both count the beat or token on the
  // output register as gone, so that a rule reads the state one cycle back.
  localparam integer DEPTH = 9;
  localparam integer TOK_DEPTH = 4;
  localparam integer SUB_W = $clog2(NUM_SEG + 1);
  localparam integer DATA_W = `ORB_SEG_W * NUM_SEG;
  localparam integer EMPTY_W = `ORB_EMPTY_W * NUM_SEG;
  localparam integer AT_INDEX = SUB_W;
  localparam integer AT_CUT = SUB_W * (NUM_SEG + 1);
  localparam integer AT_LIVE = AT_CUT + NUM_SEG;
  localparam integer AT_SOP = AT_LIVE + 3 * NUM_SEG + EMPTY_W;
  localparam integer AT_TAG = AT_SOP + NUM_SEG;
  localparam integer ENTRY_W = `ORB_TOK_W + AT_TAG + DATA_W;
  localparam integer BUS_SOP = 2 * NUM_SEG + EMPTY_W;
  localparam integer BUS_TAG = BUS_SOP + NUM_SEG;
  localparam integer PTR_W = $clog2(TOK_DEPTH);
  localparam integer QOCC_W = $clog2(TOK_DEPTH + 1) + 1;
  localparam integer QENTRY_W = TAG_W + `ORB_TOK_W;
  localparam integer OCC_W = 5;
  localparam integer INV_POOL = INVARIANTS != 0 && (CHECK == CHECK_ORDER || CHECK == CHECK_ONCE);
  localparam integer INV_TOKEN = INVARIANTS != 0 && CHECK == CHECK_TOKEN;

  // Check the sub-beat numbers of a beat: they rise with the segment, a cut
  // start opens a new sub-beat, and no sub-beat before the last is empty
  function automatic plan_ok(input [NUM_SEG-1:0] live, input [NUM_SEG-1:0] cut, input [NUM_SEG-1:0] sop,
                             input [NUM_SEG*SUB_W-1:0] index, input [SUB_W-1:0] last);
    integer i;
    integer k;
    reg [SUB_W-1:0] below;
    reg found;
    begin
      plan_ok = last == index[(NUM_SEG-1)*SUB_W+:SUB_W] && last <= NUM_SEG;
      below = {SUB_W{1'b0}};
      for (i = 0; i < NUM_SEG; i = i + 1) begin
        if (index[i*SUB_W+:SUB_W] < below) plan_ok = 1'b0;
        if (cut[i] && (!live[i] || !sop[i] || index[i*SUB_W+:SUB_W] == below)) plan_ok = 1'b0;
        below = index[i*SUB_W+:SUB_W];
      end
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        found = 1'b0;
        for (i = 0; i < NUM_SEG; i = i + 1) begin
          if (live[i] && index[i*SUB_W+:SUB_W] == k) found = 1'b1;
          if (cut[i] && index[i*SUB_W+:SUB_W] == k + 1) found = 1'b1;
        end
        if (k < last && !found) plan_ok = 1'b0;
      end
    end
  endfunction

  reg [NUM_CHAN*TAG_W-1:0] beat_gone;
  reg [NUM_CHAN*TAG_W-1:0] tok_gone;
  reg [NUM_CHAN*OCC_W-1:0] pool_count;
  reg [NUM_CHAN*OCC_W-1:0] pipe_count;
  reg [DEPTH*TAG_W-1:0] pool_rank;
  reg [31:0] pool_bad;
  reg [31:0] tok_bad;

  wire [DEPTH-1:0] pool_valid = dut.pool_valid_reg;
  wire [DEPTH*ENTRY_W-1:0] pool = dut.pool_reg;
  wire [DEPTH*CHAN_W-1:0] pool_chan = dut.pool_chan_reg;
  wire [DEPTH*DEPTH-1:0] older = dut.older_reg;
  wire [DEPTH-1:0] cur = dut.cur_reg;
  wire [SUB_W-1:0] sub = dut.sub_reg;
  wire [ENTRY_W-1:0] split_entry = dut.split_entry_reg;
  wire [TAG_W-1:0] cap_tag = dut.cap_bus_reg[BUS_TAG+:TAG_W];
  wire [TAG_W-1:0] mark_tag = dut.mark_bus_reg[BUS_TAG+:TAG_W];
  wire [TAG_W-1:0] split_tag = split_entry[AT_TAG+:TAG_W];
  wire [CHAN_W-1:0] cap_chan = dut.cap_chan_reg;
  wire [CHAN_W-1:0] mark_chan = dut.mark_chan_reg;
  wire [CHAN_W-1:0] split_chan = dut.split_chan_reg;
  wire cap_on = dut.cap_beat_reg;
  wire mark_on = dut.mark_valid_reg;
  wire split_on = dut.split_valid_reg;

  always @(*) begin : pool_invariants
    integer c;
    integer e;
    integer i;
    reg [CHAN_W-1:0] chan_e;
    reg [ENTRY_W-1:0] entry;
    reg [TAG_W-1:0] rank_e;
    reg [OCC_W-1:0] used;
    reg [TAG_W-1:0] ahead;
    pool_bad = 32'd0;
    used = {OCC_W{1'b0}};

    // Count the beats of each channel in the pool and in the stages ahead
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      beat_gone[c*TAG_W+:TAG_W] = beat_out_reg[c*TAG_W+:TAG_W] + (out_leave && out_chan == c);
      tok_gone[c*TAG_W+:TAG_W] = tok_out_reg[c*TAG_W+:TAG_W] + (tok_leave && tok_out_chan == c);
      pool_count[c*OCC_W+:OCC_W] = {OCC_W{1'b0}};
      pipe_count[c*OCC_W+:OCC_W] = (cap_on && cap_chan == c) + (mark_on && mark_chan == c) +
          (split_on && split_chan == c);
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (pool_valid[e] && pool_chan[e*CHAN_W+:CHAN_W] == c)
          pool_count[c*OCC_W+:OCC_W] = pool_count[c*OCC_W+:OCC_W] + 1'b1;
      end
      if (beat_in_reg[c*TAG_W+:TAG_W] - beat_gone[c*TAG_W+:TAG_W] !=
          pool_count[c*OCC_W+:OCC_W] + pipe_count[c*OCC_W+:OCC_W])
        pool_bad[0] = 1'b1;
    end

    // Tag, age and sub-beat plan of every pool entry
    for (e = 0; e < DEPTH; e = e + 1) begin
      chan_e = pool_chan[e*CHAN_W+:CHAN_W] & CHAN_MASK;
      entry = pool[e*ENTRY_W+:ENTRY_W];
      rank_e = entry[AT_TAG+:TAG_W] - beat_gone[chan_e*TAG_W+:TAG_W];
      pool_rank[e*TAG_W+:TAG_W] = rank_e;
      if (pool_valid[e]) begin
        used = used + 1'b1;
        if (pool_chan[e*CHAN_W+:CHAN_W] >= NUM_CHAN) pool_bad[1] = 1'b1;
        if (!plan_ok(entry[AT_LIVE+:NUM_SEG], entry[AT_CUT+:NUM_SEG], entry[AT_SOP+:NUM_SEG],
                     entry[AT_INDEX+:NUM_SEG*SUB_W], entry[SUB_W-1:0]))
          pool_bad[4] = 1'b1;
      end
    end

    // A rank counts the older beats of the channel, so that the oldest beat is
    // found without a counting argument over the pool, and a beat still open
    // for its next beat is the newest of its channel
    for (e = 0; e < DEPTH; e = e + 1) begin
      ahead = {TAG_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (i != e && pool_valid[i] && pool_valid[e]) begin
          if (older[i*DEPTH+e] == older[e*DEPTH+i]) pool_bad[5] = 1'b1;
          if (pool_chan[i*CHAN_W+:CHAN_W] == pool_chan[e*CHAN_W+:CHAN_W]) begin
            if (older[i*DEPTH+e]) ahead = ahead + 1'b1;
            if (older[i*DEPTH+e] != (pool_rank[i*TAG_W+:TAG_W] < pool_rank[e*TAG_W+:TAG_W]))
              pool_bad[6] = 1'b1;
            if (!dut.pool_done_reg[e] && !older[i*DEPTH+e]) pool_bad[3] = 1'b1;
          end
        end
      end
      if (pool_valid[e] && ahead != pool_rank[e*TAG_W+:TAG_W]) pool_bad[2] = 1'b1;
    end

    // Stages ahead of the pool, each younger than the pool and the stage after it
    if (dut.cap_valid_reg != cap_on || dut.pend_tok_reg[`ORB_T_VALID]) pool_bad[7] = 1'b1;
    if (cap_on && (cap_chan >= NUM_CHAN ||
                   cap_tag != beat_in_reg[(cap_chan&CHAN_MASK)*TAG_W+:TAG_W] - 1'b1))
      pool_bad[8] = 1'b1;
    if (mark_on && (mark_chan >= NUM_CHAN ||
                    mark_tag != beat_in_reg[(mark_chan&CHAN_MASK)*TAG_W+:TAG_W] - 1'b1 -
                    (cap_on && cap_chan == mark_chan)))
      pool_bad[9] = 1'b1;
    if (mark_on && (dut.mark_cut_reg & ~(dut.mark_live_reg & dut.mark_bus_reg[BUS_SOP+:NUM_SEG])) !=
        {NUM_SEG{1'b0}})
      pool_bad[10] = 1'b1;
    if (split_on && (split_chan >= NUM_CHAN ||
                     split_tag != beat_in_reg[(split_chan&CHAN_MASK)*TAG_W+:TAG_W] - 1'b1 -
                     (cap_on && cap_chan == split_chan) - (mark_on && mark_chan == split_chan)))
      pool_bad[11] = 1'b1;
    if (split_on && !plan_ok(split_entry[AT_LIVE+:NUM_SEG], split_entry[AT_CUT+:NUM_SEG],
                             split_entry[AT_SOP+:NUM_SEG],
                             split_entry[AT_INDEX+:NUM_SEG*SUB_W], split_entry[SUB_W-1:0]))
      pool_bad[12] = 1'b1;

    // Pool occupancy and credit
    if (dut.occ_reg != used + dut.cap_valid_reg + mark_on + split_on) pool_bad[13] = 1'b1;
    if (dut.occ_reg > DEPTH || (dut.credit_reg && dut.occ_reg > DEPTH - 1)) pool_bad[14] = 1'b1;

    // The beat in progress is its channel's oldest, shown up to sub-beat sub
    if (dut.sub_next_reg != sub + 1'b1) pool_bad[15] = 1'b1;
    if (in_beat_next != (sub != {SUB_W{1'b0}})) pool_bad[16] = 1'b1;
    if (sub != {SUB_W{1'b0}}) begin
      if ($countones(cur) != 1 || (cur & pool_valid) == {DEPTH{1'b0}}) pool_bad[17] = 1'b1;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (cur[e]) begin
          entry = pool[e*ENTRY_W+:ENTRY_W];
          if (pool_rank[e*TAG_W+:TAG_W] != {TAG_W{1'b0}}) pool_bad[18] = 1'b1;
          if (sub > entry[SUB_W-1:0]) pool_bad[19] = 1'b1;
          for (i = 0; i < NUM_SEG; i = i + 1) begin
            if (entry[AT_LIVE+i] && entry[AT_INDEX+i*SUB_W+:SUB_W] >= sub && i < prev_top_next)
              pool_bad[20] = 1'b1;
          end
          if (out_sub && !last_reg && out_chan != pool_chan[e*CHAN_W+:CHAN_W]) pool_bad[21] = 1'b1;
        end
      end
    end

    // Output register
    if ((last_reg && !sub_on_reg) || (sub_on_reg && !fresh_reg)) pool_bad[22] = 1'b1;
    if (out_sub && (out_chan >= NUM_CHAN || out_tag != out_expect || !out_pending ||
                    last_reg != (sub == {SUB_W{1'b0}})))
      pool_bad[23] = 1'b1;
    if (out_sub && in_beat_reg && out_live != {NUM_SEG{1'b0}} && sub_low < prev_top_reg) pool_bad[24] = 1'b1;
  end

  // Token queues against the harness token counts and marks
  wire [NUM_CHAN*TAG_W-1:0] q_taken = dut.g_tokens.u_tok_queue.taken_reg;
  wire [NUM_CHAN*TAG_W-1:0] q_left = dut.g_tokens.u_tok_queue.left_reg;
  wire [NUM_CHAN*TOK_DEPTH*QENTRY_W-1:0] q_entry = dut.g_tokens.u_tok_queue.queue_reg;
  wire [NUM_CHAN*PTR_W-1:0] q_wr = dut.g_tokens.u_tok_queue.wr_ptr_reg;
  wire [NUM_CHAN*PTR_W-1:0] q_rd = dut.g_tokens.u_tok_queue.rd_ptr_reg;
  wire [NUM_CHAN*QOCC_W-1:0] q_count = dut.g_tokens.u_tok_queue.count_reg;
  wire [NUM_CHAN*QOCC_W-1:0] q_occ = dut.g_tokens.u_tok_queue.occ_reg;
  wire [NUM_CHAN-1:0] q_credit = dut.g_tokens.u_tok_queue.credit;
  wire q_cap_on = dut.g_tokens.u_tok_queue.cap_valid_reg;
  wire [`ORB_TOK_W-1:0] q_cap_tok = dut.g_tokens.u_tok_queue.cap_tok_reg;
  wire [CHAN_W-1:0] q_cap_chan = dut.g_tokens.u_tok_queue.cap_chan_reg;

  always @(*) begin : token_invariants
    integer c;
    integer q;
    reg [PTR_W-1:0] place;
    reg [QENTRY_W-1:0] held;
    reg [TAG_W-1:0] tag_q;
    reg [TAG_W-1:0] cap_tag_in;
    reg [CHAN_W-1:0] cap_index;
    tok_bad = 32'd0;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (q_taken[c*TAG_W+:TAG_W] != beat_in_reg[c*TAG_W+:TAG_W]) tok_bad[0] = 1'b1;
      if (q_left[c*TAG_W+:TAG_W] != beat_gone[c*TAG_W+:TAG_W]) tok_bad[1] = 1'b1;
      if (q_occ[c*QOCC_W+:QOCC_W] != q_count[c*QOCC_W+:QOCC_W] + (q_cap_on && q_cap_chan == c))
        tok_bad[2] = 1'b1;
      if (q_count[c*QOCC_W+:QOCC_W] > TOK_DEPTH || q_occ[c*QOCC_W+:QOCC_W] > TOK_DEPTH ||
          (q_credit[c] && q_occ[c*QOCC_W+:QOCC_W] > TOK_DEPTH - 1))
        tok_bad[3] = 1'b1;
      if (q_wr[c*PTR_W+:PTR_W] != q_rd[c*PTR_W+:PTR_W] + q_count[c*QOCC_W+:PTR_W]) tok_bad[4] = 1'b1;
      if (tok_in_reg[c*TAG_W+:TAG_W] - tok_gone[c*TAG_W+:TAG_W] != q_occ[c*QOCC_W+:QOCC_W])
        tok_bad[5] = 1'b1;

      // Every queued token in order, with the mark taken at its acceptance
      for (q = 0; q < TOK_DEPTH; q = q + 1) begin
        place = q_rd[c*PTR_W+:PTR_W] + q;
        held = q_entry[(c*TOK_DEPTH+place)*QENTRY_W+:QENTRY_W];
        tag_q = tok_gone[c*TAG_W+:TAG_W] + q;
        if (q < q_count[c*QOCC_W+:QOCC_W]) begin
          if (!held[`ORB_T_VALID] || held[`ORB_T_CHAN] != c) tok_bad[6] = 1'b1;
          if (held[TOK_TAG+:TAG_W] != tag_q) tok_bad[7] = 1'b1;
          if (held[`ORB_TOK_W+:TAG_W] !=
              tok_mark_reg[(c*(1<<SLOT_W)+held[TOK_TAG+:SLOT_W])*TAG_W+:TAG_W])
            tok_bad[8] = 1'b1;
        end
      end
    end

    // Token in the queue's capture register
    cap_index = q_cap_chan & CHAN_MASK;
    cap_tag_in = tok_in_reg[cap_index*TAG_W+:TAG_W] - 1'b1;
    if (q_cap_on) begin
      if (q_cap_chan >= NUM_CHAN || !q_cap_tok[`ORB_T_VALID] || q_cap_tok[`ORB_T_CHAN] != q_cap_chan)
        tok_bad[9] = 1'b1;
      if (q_cap_tok[TOK_TAG+:TAG_W] != cap_tag_in) tok_bad[10] = 1'b1;
      if (tok_mark_reg[(cap_index*(1<<SLOT_W)+cap_tag_in[SLOT_W-1:0])*TAG_W+:TAG_W] !=
          q_taken[cap_index*TAG_W+:TAG_W])
        tok_bad[11] = 1'b1;
    end

    // Token on the output register
    if (tok_leave && (!tok_pending || tok_out_tag != tok_expect ||
                      tok_mark != beat_out_reg[tok_out_chan*TAG_W+:TAG_W]))
      tok_bad[12] = 1'b1;
  end

  // Check the invariants on the present state, not on the last cycle's
  always @(*) begin
    if (!rst && INV_POOL) assert (pool_bad == 32'd0);
    if (!rst && INV_TOKEN) assert (tok_bad == 32'd0);
  end

endmodule
