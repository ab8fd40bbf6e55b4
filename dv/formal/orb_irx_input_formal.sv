// Ingress input stage beat and token proof

`include "orb_macsec_defs.vh"

module orb_irx_input_formal #(
    parameter integer NUM_SEG    = 8,
    parameter integer MAX_SOF    = 2,
    parameter integer NUM_CHAN   = 4,
    // 0 order, 1 exactly once, 2 tokens, 3 release wait, 4 token wait
    parameter integer CHECK      = 0,
    parameter integer INVARIANTS = 1,
    parameter integer WAIT_LIMIT = 16
) (
    input wire                         clk,
    input wire                         adv_next,
    input wire                         init_busy,
    input wire                         s_irx_valid,
    input wire [      `ORB_CHAN_W-1:0] s_irx_chan,
    input wire [     128*NUM_SEG-1:0]  s_irx_data,
    input wire [         NUM_SEG-1:0]  s_irx_sop,
    input wire [         NUM_SEG-1:0]  s_irx_eop,
    input wire [       4*NUM_SEG-1:0]  s_irx_empty,
    input wire [         NUM_SEG-1:0]  s_irx_err,
    input wire                         tok_valid,
    input wire [       `ORB_TOK_W-1:0] tok,
    input wire                         watch_mark
);

  // Sizes of the unit, from its own rules
  localparam integer DEPTH = (NUM_SEG < 4) ? 3 : 2;
  localparam integer SLOTS = DEPTH + 1;
  localparam integer POOL = (NUM_CHAN > 1 && NUM_CHAN + 2 > SLOTS) ? NUM_CHAN + 2 : SLOTS;
  localparam integer TOK_SLOTS = (NUM_CHAN > 1) ? 4 : 1;
  localparam integer CNT_W = $clog2(POOL) + 1;
  localparam integer RANK_W = $clog2(POOL);
  localparam integer TCNT_W = $clog2(TOK_SLOTS + 1);
  localparam integer PTR_W = $clog2(NUM_SEG + 1);
  localparam integer CHAN_W = `ORB_CHAN_W;
  localparam integer BEAT_W = 128 * NUM_SEG;
  localparam integer TOK_W = `ORB_TOK_W;

  // Tag fields in the first segment of a beat and in a token's data
  localparam integer SEQ_W = 4;
  localparam integer TAG_SEQ = 0;
  localparam integer TAG_SOP = SEQ_W;
  localparam integer TAG_MARK = SEQ_W + NUM_SEG;
  localparam integer TOK_SEQ = 16;
  localparam integer TOK_NEED = 16 + SEQ_W;
  localparam integer WAIT_W = 6;

  // Reset in the first cycle
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  wire                      s_irx_ready;
  wire [      NUM_CHAN-1:0] tok_ready;
  wire                      i_valid;
  wire [        CHAN_W-1:0] i_chan;
  wire [        BEAT_W-1:0] i_data;
  wire [             127:0] i_next;
  wire                      i_next_valid;
  wire                      i_next_dlast;
  wire [               3:0] i_next_dlast_pos;
  wire [       NUM_SEG-1:0] i_sop;
  wire [       NUM_SEG-1:0] i_eop;
  wire [     4*NUM_SEG-1:0] i_empty;
  wire [       NUM_SEG-1:0] i_err;
  wire [       NUM_SEG-1:0] i_dlast;
  wire [     4*NUM_SEG-1:0] i_dlast_pos;
  wire                      i_next_end;
  wire                      i_next_bad;
  wire                      i_next_err;
  wire [       NUM_SEG-1:0] i_skip;
  wire [       NUM_SEG-1:0] i_end_bad;
  wire [   128*MAX_SOF-1:0] i_icv;
  wire [       NUM_SEG-1:0] i_len_bad;
  wire [         TOK_W-1:0] i_tok;

  orb_irx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .adv_next        (adv_next),
      .init_busy       (init_busy),
      .chan_en         (1'b1),
      .s_irx_valid     (s_irx_valid),
      .s_irx_chan      (s_irx_chan),
      .s_irx_ready     (s_irx_ready),
      .s_irx_data      (s_irx_data),
      .s_irx_sop       (s_irx_sop),
      .s_irx_eop       (s_irx_eop),
      .s_irx_empty     (s_irx_empty),
      .s_irx_err       (s_irx_err),
      .tok_valid       (tok_valid),
      .tok_ready       (tok_ready),
      .tok             (tok),
      .i_valid         (i_valid),
      .i_chan          (i_chan),
      .i_data          (i_data),
      .i_next          (i_next),
      .i_next_valid    (i_next_valid),
      .i_next_dlast    (i_next_dlast),
      .i_next_dlast_pos(i_next_dlast_pos),
      .i_next_end      (i_next_end),
      .i_next_bad      (i_next_bad),
      .i_next_err      (i_next_err),
      .i_sop           (i_sop),
      .i_eop           (i_eop),
      .i_empty         (i_empty),
      .i_err           (i_err),
      .i_dlast         (i_dlast),
      .i_dlast_pos     (i_dlast_pos),
      .i_skip          (i_skip),
      .i_end_bad       (i_end_bad),
      .i_icv           (i_icv),
      .i_len_bad       (i_len_bad),
      .i_tok           (i_tok)
  );

  // Per-channel counts of beats and tokens taken and shown
  reg [NUM_CHAN*SEQ_W-1:0] in_seq_reg;
  reg [NUM_CHAN*SEQ_W-1:0] out_seq_reg;
  reg [NUM_CHAN*SEQ_W-1:0] tok_in_seq_reg;
  reg [NUM_CHAN*SEQ_W-1:0] tok_out_seq_reg;
  reg [NUM_CHAN*NUM_SEG-1:0] seen_reg;
  reg [NUM_CHAN-1:0] open_reg;
  reg [NUM_CHAN*WAIT_W-1:0] wait_reg;
  reg watch_in_reg;
  reg watch_out_reg;
  reg [NUM_CHAN*WAIT_W-1:0] due_wait_reg;

  // Accepted beat and token
  wire push = s_irx_valid && s_irx_ready;
  wire [CHAN_W-1:0] tok_chan = tok[`ORB_T_CHAN];
  wire tok_take = tok_valid && tok_ready[tok_chan];
  wire [SEQ_W-1:0] arr_in_seq = in_seq_reg[SEQ_W*s_irx_chan+:SEQ_W];
  wire [SEQ_W-1:0] tok_in_seq = tok_in_seq_reg[SEQ_W*tok_chan+:SEQ_W];
  wire [SEQ_W-1:0] tok_in_need = in_seq_reg[SEQ_W*tok_chan+:SEQ_W]
      + {{(SEQ_W - 1) {1'b0}}, push && s_irx_chan == tok_chan};

  // Open frame after the arriving beat, as the unit reads the segments
  reg arr_open;
  integer k;
  always @(*) begin
    arr_open = open_reg[s_irx_chan];
    for (k = 0; k < NUM_SEG; k = k + 1) arr_open = (s_irx_sop[k] || arr_open) && !s_irx_eop[k];
  end

  // Environment: channels within the build, tags and tokens as the harness
  // numbers them, and for the release wait at most MAX_SOF starts a beat
  always @(*) begin
    if (s_irx_valid) begin
      assume (s_irx_chan < NUM_CHAN);
      assume (s_irx_data[TAG_SEQ+:SEQ_W] == arr_in_seq);
      assume (s_irx_data[TAG_SOP+:NUM_SEG] == s_irx_sop);
      assume (s_irx_data[TAG_MARK] == watch_mark);
      if (watch_in_reg) assume (!watch_mark);
    end
    // Allow a token in every cycle. A receive SC commit offers two in a row,
    // and a commit held by a key store token goes in the cycle after it.
    if (tok_valid) begin
      assume (tok_chan < NUM_CHAN);
      assume (tok[`ORB_T_VALID]);
      assume (tok[TOK_SEQ+:SEQ_W] == tok_in_seq);
      assume (tok[TOK_NEED+:SEQ_W] == tok_in_need);
    end
    if (CHECK == 3 && s_irx_valid) assume ($countones(s_irx_sop) <= MAX_SOF);
  end

  // Parts on i_* in this cycle: the unit took adv in the cycle before, and
  // released a part or the last part of a beat. The ports do not show where
  // a split part ends, so the last part is marked from the unit's pop.
  reg adv_reg;
  reg shown_reg;
  reg part_reg;
  reg last_reg;
  always @(posedge clk) begin
    if (rst) begin
      adv_reg   <= 1'b0;
      shown_reg <= 1'b0;
      part_reg  <= 1'b0;
      last_reg  <= 1'b0;
    end else begin
      adv_reg   <= adv_next;
      shown_reg <= adv_reg;
      part_reg  <= adv_reg && dut.releasable;
      last_reg  <= dut.pop;
    end
  end

  wire [SEQ_W-1:0] shown_seq = i_data[TAG_SEQ+:SEQ_W];
  wire [NUM_SEG-1:0] shown_sop = i_data[TAG_SOP+:NUM_SEG];
  wire shown_mark = i_data[TAG_MARK];
  wire [SEQ_W-1:0] out_seq = out_seq_reg[SEQ_W*i_chan+:SEQ_W];
  wire [SEQ_W-1:0] in_seq = in_seq_reg[SEQ_W*i_chan+:SEQ_W];
  wire [NUM_SEG-1:0] seen = seen_reg[NUM_SEG*i_chan+:NUM_SEG];
  wire tok_shown = shown_reg && i_tok[`ORB_T_VALID];
  wire [CHAN_W-1:0] tok_out_chan = i_tok[`ORB_T_CHAN];
  wire [SEQ_W-1:0] tok_out_seq = tok_out_seq_reg[SEQ_W*tok_out_chan+:SEQ_W];
  wire [SEQ_W-1:0] tok_out_in = tok_in_seq_reg[SEQ_W*tok_out_chan+:SEQ_W];
  wire [SEQ_W-1:0] tok_beats_left = out_seq_reg[SEQ_W*tok_out_chan+:SEQ_W]
      + {{(SEQ_W - 1) {1'b0}}, last_reg && i_chan == tok_out_chan};
  wire [SEQ_W-1:0] tok_margin = tok_beats_left - i_tok[TOK_NEED+:SEQ_W];

  // Count the beats, tokens and starts of each channel
  reg [NUM_CHAN*SEQ_W-1:0] out_seq_next;
  reg [NUM_CHAN*NUM_SEG-1:0] seen_next;
  reg [NUM_CHAN*SEQ_W-1:0] tok_out_seq_next;
  reg [NUM_CHAN-1:0] chan_last;
  reg [NUM_CHAN-1:0] releasable;
  reg [SEQ_W-1:0] pending;
  integer c;
  always @(*) begin
    out_seq_next = out_seq_reg;
    seen_next = seen_reg;
    tok_out_seq_next = tok_out_seq_reg;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      chan_last[c] = last_reg && i_chan == c;
      if (part_reg && i_chan == c) begin
        seen_next[NUM_SEG*c+:NUM_SEG] = last_reg ? {NUM_SEG{1'b0}} : seen | i_sop;
        if (last_reg) out_seq_next[SEQ_W*c+:SEQ_W] = out_seq + 1'b1;
      end
      if (tok_shown && tok_out_chan == c)
        tok_out_seq_next[SEQ_W*c+:SEQ_W] = tok_out_seq + 1'b1;

      // Oldest beat may leave by the release rule
      pending = in_seq_reg[SEQ_W*c+:SEQ_W] - out_seq_reg[SEQ_W*c+:SEQ_W];
      releasable[c] = pending != 0 && (pending >= DEPTH || !open_reg[c]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_seq_reg <= {NUM_CHAN * SEQ_W{1'b0}};
      out_seq_reg <= {NUM_CHAN * SEQ_W{1'b0}};
      tok_in_seq_reg <= {NUM_CHAN * SEQ_W{1'b0}};
      tok_out_seq_reg <= {NUM_CHAN * SEQ_W{1'b0}};
      seen_reg <= {NUM_CHAN * NUM_SEG{1'b0}};
      open_reg <= {NUM_CHAN{1'b0}};
      wait_reg <= {NUM_CHAN * WAIT_W{1'b0}};
      watch_in_reg <= 1'b0;
      watch_out_reg <= 1'b0;
      due_wait_reg <= {NUM_CHAN * WAIT_W{1'b0}};
    end else begin
      if (push) begin
        in_seq_reg[SEQ_W*s_irx_chan+:SEQ_W] <= arr_in_seq + 1'b1;
        open_reg[s_irx_chan] <= arr_open;
        if (watch_mark) watch_in_reg <= 1'b1;
      end
      if (tok_take) tok_in_seq_reg[SEQ_W*tok_chan+:SEQ_W] <= tok_in_seq + 1'b1;
      out_seq_reg <= out_seq_next;
      tok_out_seq_reg <= tok_out_seq_next;
      seen_reg <= seen_next;
      if (last_reg && shown_mark) watch_out_reg <= 1'b1;

      // Count the advancing cycles that each channel's releasable oldest
      // beat waits
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (!releasable[c] || chan_last[c]) wait_reg[WAIT_W*c+:WAIT_W] <= {WAIT_W{1'b0}};
        else if (adv_reg && !(&wait_reg[WAIT_W*c+:WAIT_W]))
          wait_reg[WAIT_W*c+:WAIT_W] <= wait_reg[WAIT_W*c+:WAIT_W] + 1'b1;
      end

      // Count the advancing cycles that each channel's due token waits
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (!dut.tok_due[c] || (dut.tok_emit && dut.emit_chan == c))
          due_wait_reg[WAIT_W*c+:WAIT_W] <= {WAIT_W{1'b0}};
        else if (adv_reg && !(&due_wait_reg[WAIT_W*c+:WAIT_W]))
          due_wait_reg[WAIT_W*c+:WAIT_W] <= due_wait_reg[WAIT_W*c+:WAIT_W] + 1'b1;
      end
    end
  end

  // Rules
  always @(posedge clk) begin
    if (!rst) begin
      if (CHECK == 0 && part_reg) assert (shown_seq == out_seq);
      if (CHECK == 1 && part_reg) begin
        assert (in_seq != out_seq);
        assert ((i_sop & seen) == {NUM_SEG{1'b0}});
        assert ((i_sop & ~shown_sop) == {NUM_SEG{1'b0}});
        if (last_reg) assert ((seen | i_sop) == shown_sop);
        if (last_reg && shown_mark) assert (watch_in_reg && !watch_out_reg);
      end
      if (CHECK == 2 && tok_shown) begin
        assert (tok_out_chan < NUM_CHAN);
        assert (tok_out_in != tok_out_seq);
        assert (i_tok[TOK_SEQ+:SEQ_W] == tok_out_seq);
        assert (tok_margin <= 1);
      end
      if (CHECK == 3) begin
        for (c = 0; c < NUM_CHAN; c = c + 1) assert (wait_reg[WAIT_W*c+:WAIT_W] <= WAIT_LIMIT);
      end
      if (CHECK == 4) begin
        for (c = 0; c < NUM_CHAN; c = c + 1) assert (due_wait_reg[WAIT_W*c+:WAIT_W] <= NUM_CHAN);
      end
    end
  end

  // Invariants that tie the harness counts to the unit's pool and queues,
  // counted after the part shown in this cycle
  reg [41:0] inv_bad;
  reg [CNT_W-1:0] marked;
  reg [SEQ_W-1:0] gone;
  reg [SEQ_W-1:0] tok_gone;
  reg [CNT_W-1:0] held;
  reg [CNT_W+2:0] used_sum;
  reg [NUM_SEG-1:0] sent_mask;
  reg [PTR_W-1:0] sent_ptr;
  reg [RANK_W-1:0] rank_s;
  reg [CHAN_W-1:0] chan_s;
  reg [CNT_W-1:0] wait_q;
  reg [TOK_W-1:0] tok_q;
  integer s;
  integer t;
  integer q;
  always @(*) begin
    inv_bad = '0;
    used_sum = {(CNT_W + 3) {1'b0}};
    marked = {CNT_W{1'b0}};
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      gone = out_seq_next[SEQ_W*c+:SEQ_W];
      tok_gone = tok_out_seq_next[SEQ_W*c+:SEQ_W];
      held = dut.count_reg[CNT_W*c+:CNT_W];
      used_sum = used_sum + held;
      if (in_seq_reg[SEQ_W*c+:SEQ_W] - gone != held) inv_bad[0] = 1'b1;
      if (dut.arr_open_reg[c] != open_reg[c]) inv_bad[1] = 1'b1;
      if (tok_in_seq_reg[SEQ_W*c+:SEQ_W] - tok_gone != dut.tok_count_reg[TCNT_W*c+:TCNT_W])
        inv_bad[2] = 1'b1;
      if (dut.tok_count_reg[TCNT_W*c+:TCNT_W] > TOK_SLOTS) inv_bad[3] = 1'b1;
      if (dut.tok_queue.tok_credit_reg[c] != (dut.tok_count_reg[TCNT_W*c+:TCNT_W] < TOK_SLOTS)) inv_bad[4] = 1'b1;
      if (held == 0 && seen_next[NUM_SEG*c+:NUM_SEG] != {NUM_SEG{1'b0}}) inv_bad[5] = 1'b1;

      // Each queued token: its tag, channel, and the beats still ahead of it
      for (q = 0; q < TOK_SLOTS; q = q + 1) begin
        if (q < dut.tok_count_reg[TCNT_W*c+:TCNT_W]) begin
          tok_q  = dut.tok_queue.tok_slot_reg[TOK_W*(TOK_SLOTS*c+q)+:TOK_W];
          wait_q = dut.tok_queue.tok_wait_reg[CNT_W*(TOK_SLOTS*c+q)+:CNT_W];
          if (!tok_q[`ORB_T_VALID] || tok_q[`ORB_T_CHAN] != c) inv_bad[6] = 1'b1;
          if (tok_q[TOK_SEQ+:SEQ_W] != SEQ_W'(tok_gone + q)) inv_bad[7] = 1'b1;
          if (wait_q > held) inv_bad[8] = 1'b1;
          if (tok_q[TOK_NEED+:SEQ_W] - gone != wait_q[SEQ_W-1:0]) inv_bad[9] = 1'b1;
          if (q > 0 && wait_q < dut.tok_queue.tok_wait_reg[CNT_W*(TOK_SLOTS*c+q-1)+:CNT_W]) inv_bad[10] = 1'b1;
        end
      end
    end
    if (used_sum != dut.used_reg || dut.used_reg > POOL) inv_bad[11] = 1'b1;

    // Age of each due token against the harness wait count
    for (c = 0; c < NUM_CHAN; c = c + 1) if (CHECK == 4) begin
      if (!dut.tok_due[c] && dut.tok_queue.tok_age_reg[2*c+:2] != 0) inv_bad[40] = 1'b1;
      if (dut.tok_due[c] && dut.tok_queue.tok_age_reg[2*c+:2] !=
          (due_wait_reg[WAIT_W*c+:WAIT_W] > 2 ? 2 : due_wait_reg[WAIT_W*c+:WAIT_W]))
        inv_bad[40] = 1'b1;
      if (due_wait_reg[WAIT_W*c+:WAIT_W] > NUM_CHAN) inv_bad[41] = 1'b1;
    end

    // Each held beat: its channel, tag and rank, its starts, and what of it
    // has been shown
    for (s = 0; s < POOL; s = s + 1) begin
      rank_s = dut.slot_rank_reg[RANK_W*s+:RANK_W];
      chan_s = dut.slot_chan_reg[CHAN_W*s+:CHAN_W];
      if (dut.slot_valid_reg[s]) begin
        marked = marked + dut.slot_data_reg[BEAT_W*s+TAG_MARK];
        if (chan_s >= NUM_CHAN) inv_bad[12] = 1'b1;
        if (rank_s >= dut.count_reg[CNT_W*chan_s+:CNT_W]) inv_bad[13] = 1'b1;
        if (dut.slot_data_reg[BEAT_W*s+TAG_SEQ+:SEQ_W] != out_seq_next[SEQ_W*chan_s+:SEQ_W] + rank_s)
          inv_bad[14] = 1'b1;
        if (dut.slot_data_reg[BEAT_W*s+TAG_SOP+:NUM_SEG] != dut.slot_sop_reg[NUM_SEG*s+:NUM_SEG])
          inv_bad[15] = 1'b1;
        if (dut.slot_data_reg[BEAT_W*s+TAG_MARK] && (!watch_in_reg || watch_out_reg)) inv_bad[16] = 1'b1;
        for (t = 0; t < POOL; t = t + 1) begin
          if (t != s && dut.slot_valid_reg[t] && dut.slot_chan_reg[CHAN_W*t+:CHAN_W] == chan_s &&
              dut.slot_rank_reg[RANK_W*t+:RANK_W] == rank_s)
            inv_bad[17] = 1'b1;
          if (t != s && dut.slot_valid_reg[t] && dut.slot_older_reg[POOL*s+t] == dut.slot_older_reg[POOL*t+s])
            inv_bad[18] = 1'b1;
          if (t != s && dut.slot_valid_reg[t] && dut.slot_chan_reg[CHAN_W*t+:CHAN_W] == chan_s &&
              dut.slot_rank_reg[RANK_W*t+:RANK_W] > rank_s && !dut.slot_older_reg[POOL*s+t])
            inv_bad[19] = 1'b1;
        end

        if (dut.head_ptr_reg != 0 && dut.split_slot_reg[s] && !dut.slot_ready[s]) inv_bad[37] = 1'b1;

        // No due token of a channel whose oldest beat has begun to leave
        if (dut.head_ptr_reg != 0 && dut.split_slot_reg[s] &&
            dut.tok_count_reg[TCNT_W*chan_s+:TCNT_W] != 0 &&
            dut.tok_queue.tok_wait_reg[CNT_W*TOK_SLOTS*chan_s+:CNT_W] == 0)
          inv_bad[39] = 1'b1;

        // Starts already shown of the channel's oldest beat
        sent_ptr = {PTR_W{1'b0}};
        if (dut.head_ptr_reg != {PTR_W{1'b0}} && dut.split_slot_reg[s]) sent_ptr = dut.head_ptr_reg;
        for (k = 0; k < NUM_SEG; k = k + 1) sent_mask[k] = k < sent_ptr;
        if (rank_s == 0 &&
            seen_next[NUM_SEG*chan_s+:NUM_SEG] != (dut.slot_sop_reg[NUM_SEG*s+:NUM_SEG] & sent_mask))
          inv_bad[20] = 1'b1;
        if (rank_s != 0 && dut.head_ptr_reg != 0 && dut.split_slot_reg[s])
          inv_bad[21] = 1'b1;
      end else begin
        if (dut.head_ptr_reg != 0 && dut.split_slot_reg[s]) inv_bad[22] = 1'b1;
      end
    end
    if (dut.head_ptr_reg != 0 && $countones(dut.split_slot_reg) != 1) inv_bad[23] = 1'b1;
    if ($countones(dut.slot_valid_reg) != dut.used_reg) inv_bad[24] = 1'b1;
    if (adv_reg != dut.adv) inv_bad[25] = 1'b1;
    if (watch_out_reg && !watch_in_reg) inv_bad[26] = 1'b1;
    if (part_reg && shown_seq != out_seq) inv_bad[29] = 1'b1;
    if (tok_shown && (tok_out_chan >= NUM_CHAN || tok_out_in == tok_out_seq ||
                      i_tok[TOK_SEQ+:SEQ_W] != tok_out_seq || tok_margin > 1))
      inv_bad[30] = 1'b1;
    if (marked + (last_reg && shown_mark) > 1) inv_bad[31] = 1'b1;
    if (last_reg && shown_mark && (!watch_in_reg || watch_out_reg)) inv_bad[32] = 1'b1;
    if (dut.head_ptr_reg >= NUM_SEG) inv_bad[36] = 1'b1;
    if ((last_reg && !part_reg) || (part_reg && !shown_reg)) inv_bad[27] = 1'b1;
    if (part_reg && !last_reg && dut.count_reg[CNT_W*i_chan+:CNT_W] == 0) inv_bad[28] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst && INVARIANTS) assert (inv_bad == '0);
  end

endmodule
