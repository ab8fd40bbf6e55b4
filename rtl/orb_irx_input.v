// Ingress input stage

`include "orb_macsec_defs.vh"

module orb_irx_input #(
    parameter NUM_SEG  = `ORB_L_NUM_SEG,
    parameter MAX_SOF  = `ORB_L_MAX_SOF,
    parameter NUM_CHAN = 1
) (
    input wire clk,
    input wire rst,
    input wire adv_next,
    input wire init_busy,
    input wire chan_en,

    input  wire                            s_irx_valid,
    input  wire [         `ORB_CHAN_W-1:0] s_irx_chan,
    output wire                            s_irx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_irx_data,
    input  wire [             NUM_SEG-1:0] s_irx_sop,
    input  wire [             NUM_SEG-1:0] s_irx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_irx_empty,
    input  wire [             NUM_SEG-1:0] s_irx_err,

    input  wire                  tok_valid,
    output wire [  NUM_CHAN-1:0] tok_ready,
    input  wire [`ORB_TOK_W-1:0] tok,

    output wire                            i_valid,
    output wire [         `ORB_CHAN_W-1:0] i_chan,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] i_data,
    output wire [          `ORB_SEG_W-1:0] i_next,
    output wire                            i_next_valid,
    output wire                            i_next_dlast,
    output wire [        `ORB_EMPTY_W-1:0] i_next_dlast_pos,
    output wire [             NUM_SEG-1:0] i_sop,
    output wire [             NUM_SEG-1:0] i_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_empty,
    output wire [             NUM_SEG-1:0] i_err,
    output wire [             NUM_SEG-1:0] i_dlast,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_dlast_pos,
    output wire [  `ORB_SEG_W*MAX_SOF-1:0] i_icv,
    output wire [             NUM_SEG-1:0] i_len_bad,
    output wire [          `ORB_TOK_W-1:0] i_tok
);

  // Hold enough beats behind the head to see the sixth segment of any frame
  // that starts in it, which decides SL against the length.
  localparam LOOK = (5 + NUM_SEG - 1) / NUM_SEG;
  localparam DEPTH = LOOK + 1;
  // One spare slot lets ready come from the fill count alone
  localparam SLOTS = DEPTH + 1;
  // The channels share one pool. At most one beat per channel waits for its
  // next beat, so one more beat can always leave, and the credit needs one
  // spare entry on top.
  localparam POOL = (NUM_CHAN > 1 && NUM_CHAN + 2 > SLOTS) ? NUM_CHAN + 2 : SLOTS;
  // Keep four tokens per channel, because a stopped channel can hold the
  // not-valid token of an install and the two tokens of a receive SC commit,
  // and tok_ready must stay high for the other channels meanwhile.
  localparam TOK_SLOTS = (NUM_CHAN > 1) ? 4 : 1;
  localparam WSEG = DEPTH * NUM_SEG;
  localparam SEG_W = `ORB_SEG_W;
  localparam BEAT_W = SEG_W * NUM_SEG;
  localparam CHAN_W = `ORB_CHAN_W;
  localparam CNT_W = $clog2(POOL) + 1;
  localparam RANK_W = $clog2(POOL);
  localparam TCNT_W = $clog2(TOK_SLOTS + 1);
  // A held beat's head waits this long for a free cycle before it takes its
  // turn among the whole beats
  localparam AGE_W = 3;
  // A due token that has waited two cycles goes ahead of the others
  localparam TAGE_W = 2;
  localparam [TAGE_W-1:0] TOK_LATE = 2;
  localparam LAST = NUM_CHAN - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST[CHAN_W-1:0];
  localparam PTR_W = $clog2(NUM_SEG + 1);
  localparam [PTR_W-1:0] MAX_CNT = MAX_SOF[PTR_W-1:0];
  localparam [PTR_W-1:0] LAST_CUT = NUM_SEG[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_CNT = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] BASE_LIMIT = SLOTS[CNT_W-1:0];
  localparam [CNT_W-1:0] POOL_LIMIT = POOL[CNT_W-1:0];
  localparam [TCNT_W-1:0] TOK_LIMIT = TOK_SLOTS[TCNT_W-1:0];
  localparam [TCNT_W-1:0] TOK_ONE = 1;

  // Copy the hold enable for the pool and for the output registers
  wire [1:0] adv_copy;
  wire adv = adv_copy[0];
  wire adv_out = adv_copy[1];

  orb_copy_reg #(
      .COPIES(2),
      .RESET (1)
  ) adv_copies (
      .clk(clk),
      .rst(rst),
      .d  (adv_next),
      .q  (adv_copy)
  );

  // Channel of the arriving beat and token, 0 in the base mode
  wire chan_on = (NUM_CHAN > 1) && chan_en;
  wire [CHAN_W-1:0] arr_chan = chan_on ? s_irx_chan : {CHAN_W{1'b0}};
  wire [CHAN_W-1:0] tok_chan = chan_on ? tok[`ORB_T_CHAN] : {CHAN_W{1'b0}};

  // Pool of held beats, each with its channel, its rank among the held beats
  // of that channel and its age against every other slot
  reg [POOL*BEAT_W-1:0] slot_data_reg;
  reg [POOL*NUM_SEG-1:0] slot_use_reg;
  reg [POOL*NUM_SEG-1:0] slot_sop_reg;
  reg [POOL*NUM_SEG-1:0] slot_eop_reg;
  reg [POOL*NUM_SEG-1:0] slot_err_reg;
  reg [POOL*NUM_SEG*4-1:0] slot_empty_reg;
  reg [POOL-1:0] slot_valid_reg;
  reg [POOL*CHAN_W-1:0] slot_chan_reg;
  reg [POOL*RANK_W-1:0] slot_rank_reg;
  // Bit POOL*s + t is set when slot s holds an older beat than slot t
  reg [POOL*POOL-1:0] slot_older_reg;
  reg [CNT_W-1:0] used_reg;
  reg [PTR_W-1:0] head_ptr_reg;
  reg [POOL-1:0] split_slot_reg;
  // Start of the frame open at each slot's end (NUM_SEG when none is open),
  // whether the segments before it may leave ahead of the beat, and whether
  // they have left
  reg [POOL*PTR_W-1:0] slot_last_reg;
  reg [POOL-1:0] slot_split_reg;
  reg [POOL-1:0] slot_sent_reg;

  // Per-channel fill, open frame at arrival, and frame open across the head
  reg [NUM_CHAN*CNT_W-1:0] count_reg;
  reg [NUM_CHAN-1:0] arr_open_reg;
  reg [NUM_CHAN-1:0] cont_good_reg;
  reg [NUM_CHAN-1:0] cont_sl_reg;
  reg [NUM_CHAN*3-1:0] cont_dseg_reg;
  reg [NUM_CHAN*4-1:0] cont_dpos_reg;
  reg [NUM_CHAN*3-1:0] cont_index_reg;
  // The channel's last released beat ended inside a frame whose dlast lies in
  // that beat or in the first segment of the channel's next beat, so the
  // frame's output ends in the released beat and its verdict comes later
  reg [NUM_CHAN-1:0] due_reg;
  reg [NUM_CHAN*AGE_W-1:0] due_age_reg;

  // Per-channel token queues, each token with the count of its channel's
  // beats still held ahead of it
  reg [NUM_CHAN*TOK_SLOTS*`ORB_TOK_W-1:0] tok_slot_reg;
  reg [NUM_CHAN*TOK_SLOTS*CNT_W-1:0] tok_wait_reg;
  reg [NUM_CHAN*TCNT_W-1:0] tok_count_reg;
  reg [NUM_CHAN-1:0] tok_credit_reg;

  // Token turn, and the cycles each channel's due token has waited
  reg [CHAN_W-1:0] tok_turn_reg;
  reg tok_keep_reg;
  reg [NUM_CHAN*TAGE_W-1:0] tok_age_reg;

  // Output registers
  reg out_valid_reg;
  reg [CHAN_W-1:0] out_chan_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [SEG_W-1:0] out_next_reg;
  reg out_next_valid_reg;
  reg out_next_dlast_reg;
  reg [3:0] out_next_dlast_pos_reg;
  reg [NUM_SEG-1:0] out_sop_reg;
  reg [NUM_SEG-1:0] out_eop_reg;
  reg [NUM_SEG*4-1:0] out_empty_reg;
  reg [NUM_SEG-1:0] out_err_reg;
  reg [NUM_SEG-1:0] out_dlast_reg;
  reg [NUM_SEG*4-1:0] out_dlast_pos_reg;
  reg [SEG_W*MAX_SOF-1:0] out_icv_reg;
  reg [NUM_SEG-1:0] out_len_bad_reg;
  reg [`ORB_TOK_W-1:0] out_tok_reg;

  // Arrival normalisation
  reg [NUM_SEG-1:0] arr_use;
  reg [NUM_SEG-1:0] arr_eop;
  reg [NUM_SEG-1:0] arr_err;
  reg [NUM_SEG*4-1:0] arr_empty;
  reg [NUM_SEG:0] arr_open;
  reg arr_patch;
  reg [PTR_W-1:0] arr_last;
  reg arr_split;

  // Head frame starts
  reg [NUM_SEG-1:0] start_good;
  reg [NUM_SEG-1:0] start_sl;
  reg [NUM_SEG-1:0] start_len_bad;
  reg [NUM_SEG*3-1:0] start_dseg;
  reg [NUM_SEG*4-1:0] start_dpos;

  // Head tail settling
  reg [NUM_SEG-1:0] head_dlast;
  reg [NUM_SEG*4-1:0] head_dlast_pos;
  reg last_good;
  reg last_done;
  reg last_sl;
  reg [2:0] last_dseg;
  reg [3:0] last_dpos;
  reg [2:0] last_index;
  reg next_open;
  reg next_dlast;
  reg [3:0] next_dlast_pos;

  // Window seen from the head
  reg [WSEG*SEG_W-1:0] win_data;
  reg [WSEG-1:0] win_use;
  reg [WSEG-1:0] win_sop;
  reg [WSEG-1:0] win_eop;
  reg [NUM_SEG-1:0] head_err;
  reg [WSEG*4-1:0] win_empty;

  // Splitter
  reg [PTR_W-1:0] base_ptr;
  reg [PTR_W-1:0] end_ptr;
  reg [PTR_W-1:0] cut;
  reg [NUM_SEG-1:0] part;
  reg [SEG_W*MAX_SOF-1:0] part_icv;

  // Release choice
  reg [NUM_CHAN-1:0] chan_ready;
  reg [NUM_CHAN-1:0] tok_due;
  reg [NUM_CHAN-1:0] tok_block;
  reg [POOL-1:0] slot_ready;
  reg [NUM_CHAN-1:0] chan_early;
  reg [NUM_CHAN-1:0] chan_urgent;
  reg [POOL-1:0] slot_early;
  reg [POOL-1:0] slot_urgent;
  reg [POOL-1:0] slot_turn;
  reg [POOL-1:0] oldest;
  reg [POOL-1:0] oldest_early;
  reg early;
  reg pick_sent;
  reg [PTR_W-1:0] pick_last;
  reg [POOL-1:0] pick;
  reg [CHAN_W-1:0] sel_chan;
  reg cont_good;
  reg cont_sl;
  reg [2:0] cont_dseg;
  reg [3:0] cont_dpos;
  reg [2:0] cont_index;

  wire releasable = |pick;
  wire final_part = (cut == end_ptr);
  wire whole = !early || pick_last == LAST_CUT;
  wire pop = adv && releasable && final_part && whole;
  wire push = s_irx_valid && s_irx_ready;
  reg tok_chan_ready;
  wire tok_accept = tok_valid && tok_chan_ready;
  wire tok_emit = adv && |tok_due;

  // Arrival side of the arriving beat's channel
  reg arr_chan_open;
  reg [CNT_W-1:0] arr_count;
  reg [POOL-1:0] push_slot;
  reg [POOL-1:0] patch_slot;
  reg push_found;
  integer ch;
  integer s;
  integer t;
  always @* begin
    arr_chan_open = 1'b0;
    arr_count = {CNT_W{1'b0}};
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      if (arr_chan == ch[CHAN_W-1:0]) begin
        arr_chan_open = arr_open_reg[ch];
        arr_count = count_reg[CNT_W*ch+:CNT_W];
      end
    end

    // Take the lowest free slot, and find the channel's newest held beat
    push_slot  = {POOL{1'b0}};
    patch_slot = {POOL{1'b0}};
    push_found = 1'b0;
    for (s = 0; s < POOL; s = s + 1) begin
      if (!slot_valid_reg[s] && !push_found) begin
        push_slot[s] = 1'b1;
        push_found   = 1'b1;
      end
      patch_slot[s] = slot_valid_reg[s] && slot_chan_reg[CHAN_W*s+:CHAN_W] == arr_chan
          && {1'b0, slot_rank_reg[RANK_W*s+:RANK_W]} + 1'b1 == arr_count;
    end
  end

  // Send a head in a cycle that a whole beat could take only while the pool
  // holds at least two beats fewer than its limit. The pool then stays below
  // its limit, a whole beat can always leave from it, and ready stays high.
  wire [CNT_W-1:0] limit;
  wire room_for_head = used_reg < limit - 1'b1;

  // Find the due tokens
  always @* begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      tok_due[ch] = tok_count_reg[TCNT_W*ch+:TCNT_W] != {TCNT_W{1'b0}}
          && tok_wait_reg[CNT_W*TOK_SLOTS*ch+:CNT_W] == {CNT_W{1'b0}};
      tok_block[ch] = TOK_SLOTS > 1 && tok_count_reg[TCNT_W*ch+:TCNT_W] > TOK_ONE
          && tok_wait_reg[CNT_W*(TOK_SLOTS*ch+1)+:CNT_W] == {CNT_W{1'b0}};
    end
  end

  // Grant the one token of the cycle from registered state alone. A late
  // token goes first, then a channel with two tokens due, then any due token,
  // each class in turn from tok_turn_reg. A channel granted for two due tokens
  // keeps the turn for one more cycle, ahead of the blocked class. The late
  // class bounds the wait, because a stream of tokens can keep the blocked
  // class busy.
  reg [NUM_CHAN-1:0] tok_late;
  reg [NUM_CHAN-1:0] tok_class;
  reg [NUM_CHAN-1:0] grant_upper;
  reg [NUM_CHAN-1:0] grant_lower;
  reg [NUM_CHAN-1:0] tok_grant;
  reg upper_found;
  reg lower_found;
  reg tok_keep;
  reg [CHAN_W-1:0] emit_chan;
  always @* begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    tok_late[ch] = tok_due[ch] && tok_age_reg[TAGE_W*ch+:TAGE_W] == TOK_LATE;
    if (|tok_late) tok_class = tok_late;
    else if (!tok_keep_reg && |tok_block) tok_class = tok_block;
    else tok_class = tok_due;
    tok_keep = !(|tok_late) && !tok_keep_reg && (|tok_block);

    upper_found = 1'b0;
    lower_found = 1'b0;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      grant_upper[ch] = tok_class[ch] && ch[CHAN_W-1:0] >= tok_turn_reg && !upper_found;
      grant_lower[ch] = tok_class[ch] && !lower_found;
      upper_found = upper_found || grant_upper[ch];
      lower_found = lower_found || tok_class[ch];
    end
    tok_grant = upper_found ? grant_upper : grant_lower;

    emit_chan = {CHAN_W{1'b0}};
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    if (tok_grant[ch]) emit_chan = emit_chan | ch[CHAN_W-1:0];
  end

  // Release a channel's oldest beat once the window behind it is full or no
  // frame is open at the channel's newest beat. A beat never passes a due
  // token of its channel, so a channel with two tokens due is held, and one
  // with a due token releases only while it holds the token grant.
  reg [CNT_W-1:0] chan_count;
  always @* begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      chan_count = count_reg[CNT_W*ch+:CNT_W];
      chan_ready[ch] = chan_count != {CNT_W{1'b0}} && (chan_count >= FULL_CNT || !arr_open_reg[ch])
          && !tok_block[ch] && (!tok_due[ch] || tok_grant[ch]);
      chan_early[ch] = chan_count != {CNT_W{1'b0}} && !(chan_count >= FULL_CNT || !arr_open_reg[ch])
          && !tok_block[ch] && (!tok_due[ch] || tok_grant[ch]) && due_reg[ch];
      chan_urgent[ch] = chan_early[ch] && (&due_age_reg[AGE_W*ch+:AGE_W]) && room_for_head;
    end
  end

  // Pick the oldest slot that may leave, or keep the beat being split. The
  // head of a held beat goes in a cycle that no whole beat takes, or once it
  // has waited seven cycles and the pool has room, in age order.
  always @* begin
    for (s = 0; s < POOL; s = s + 1) begin
      slot_ready[s]  = 1'b0;
      slot_early[s]  = 1'b0;
      slot_urgent[s] = 1'b0;
      for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
        if (slot_chan_reg[CHAN_W*s+:CHAN_W] == ch[CHAN_W-1:0]) begin
          slot_ready[s] = slot_valid_reg[s] && slot_rank_reg[RANK_W*s+:RANK_W] == {RANK_W{1'b0}}
              && chan_ready[ch];
          slot_early[s] = slot_valid_reg[s] && slot_rank_reg[RANK_W*s+:RANK_W] == {RANK_W{1'b0}}
              && chan_early[ch] && slot_split_reg[s] && !slot_sent_reg[s];
          slot_urgent[s] = slot_early[s] && chan_urgent[ch];
        end
      end
    end
    slot_turn = slot_ready | slot_urgent;
    for (s = 0; s < POOL; s = s + 1) begin
      oldest[s] = slot_turn[s];
      oldest_early[s] = slot_early[s];
      for (t = 0; t < POOL; t = t + 1) begin
        if (t != s && slot_turn[t] && slot_older_reg[POOL*t+s]) oldest[s] = 1'b0;
        if (t != s && slot_early[t] && slot_older_reg[POOL*t+s]) oldest_early[s] = 1'b0;
      end
    end
    if (head_ptr_reg != {PTR_W{1'b0}}) pick = split_slot_reg & (slot_ready | slot_early);
    else if (|slot_turn) pick = oldest;
    else pick = oldest_early;
    early = |(pick & slot_early);

    sel_chan = {CHAN_W{1'b0}};
    pick_sent = 1'b0;
    pick_last = {PTR_W{1'b0}};
    for (s = 0; s < POOL; s = s + 1) begin
      if (pick[s]) begin
        sel_chan  = sel_chan | slot_chan_reg[CHAN_W*s+:CHAN_W];
        pick_sent = pick_sent | slot_sent_reg[s];
        pick_last = pick_last | slot_last_reg[PTR_W*s+:PTR_W];
      end
    end

    // Start after the parts already sent, and end a head at the open frame
    if (head_ptr_reg != {PTR_W{1'b0}}) base_ptr = head_ptr_reg;
    else if (pick_sent) base_ptr = pick_last;
    else base_ptr = {PTR_W{1'b0}};
    end_ptr = early ? pick_last : LAST_CUT;
  end

  // Select the context of the picked channel
  always @* begin
    cont_good  = 1'b0;
    cont_sl    = 1'b0;
    cont_dseg  = 3'd0;
    cont_dpos  = 4'd0;
    cont_index = 3'd0;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      if (sel_chan == ch[CHAN_W-1:0]) begin
        cont_good  = cont_good_reg[ch];
        cont_sl    = cont_sl_reg[ch];
        cont_dseg  = cont_dseg_reg[3*ch+:3];
        cont_dpos  = cont_dpos_reg[4*ch+:4];
        cont_index = cont_index_reg[3*ch+:3];
      end
    end
  end

  // Hold the input once the spare entry has filled during a split. The base
  // mode keeps the fill limit of one channel.
  assign limit = chan_on ? POOL_LIMIT : BASE_LIMIT;
  assign s_irx_ready = !rst && adv && !init_busy && (used_reg != limit);

  // Take a token of a channel while that channel's queue has room
  wire [TCNT_W-1:0] tok_limit = chan_on ? TOK_LIMIT : TOK_ONE;
  assign tok_ready = {NUM_CHAN{!rst && !init_busy}} & tok_credit_reg;

  always @* begin
    tok_chan_ready = 1'b0;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    if (tok_chan == ch[CHAN_W-1:0]) tok_chan_ready = tok_ready[ch];
  end

  // Normalise arriving segments
  integer k;
  always @* begin
    arr_open[0] = arr_chan_open;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      arr_use[k] = s_irx_sop[k] || arr_open[k];
      arr_open[k+1] = arr_use[k] && !s_irx_eop[k];
    end
    arr_patch = s_irx_sop[0] && arr_open[0];
    arr_last  = {PTR_W{1'b0}};
    for (k = 1; k < NUM_SEG; k = k + 1) if (s_irx_sop[k]) arr_last = k[PTR_W-1:0];
    if (!arr_open[NUM_SEG]) arr_last = LAST_CUT;
    arr_split = arr_last != {PTR_W{1'b0}};
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      arr_eop[k] = arr_use[k] && s_irx_eop[k];
      arr_err[k] = arr_eop[k] && s_irx_err[k];
      arr_empty[4*k+:4] = s_irx_empty[4*k+:4];
      // Close a frame that a new start cuts short, with err set
      if (k < NUM_SEG - 1) begin
        if (s_irx_sop[k+1] && arr_open[k+1]) begin
          arr_eop[k] = 1'b1;
          arr_err[k] = 1'b1;
          arr_empty[4*k+:4] = 4'd0;
        end
      end
    end
  end

  // Check each head start against its length
  integer       m;
  integer       j;
  reg           hdr_sc;
  reg     [5:0] hdr_sl;
  reg           hdr_tagged;
  reg           found;
  reg     [7:0] len;
  reg     [7:0] tag_len;
  reg     [7:0] expect_len;
  reg     [6:0] dlast_rel;
  always @* begin
    start_good = {NUM_SEG{1'b0}};
    start_sl = {NUM_SEG{1'b0}};
    start_len_bad = {NUM_SEG{1'b0}};
    start_dseg = {NUM_SEG * 3{1'b0}};
    start_dpos = {NUM_SEG * 4{1'b0}};
    for (m = 0; m < NUM_SEG; m = m + 1) begin
      hdr_tagged = {win_data[SEG_W*m+96+:8], win_data[SEG_W*m+104+:8]} == `ORB_ETYPE_MACSEC;
      hdr_sc = win_data[SEG_W*m+117];
      hdr_sl = win_data[SEG_W*m+120+:6];

      // Find the end within the first six segments
      found = 1'b0;
      len = 8'd0;
      for (j = 5; j >= 0; j = j - 1) begin
        if (win_eop[m+j]) begin
          found = 1'b1;
          len   = 8'd16 * j[7:0] + 8'd16 - {4'd0, win_empty[4*(m+j)+:4]};
        end
      end

      tag_len = hdr_sc ? 8'd16 : 8'd8;
      expect_len = 8'd28 + tag_len + {2'b00, hdr_sl};
      dlast_rel = 7'd11 + tag_len[6:0] + {1'b0, hdr_sl};
      start_sl[m] = hdr_sl != 6'd0;
      if (hdr_sl >= 6'd48 || (found && len < 8'd28 + tag_len)) start_len_bad[m] = 1'b1;
      else if (!start_sl[m]) start_len_bad[m] = found && len < 8'd76 + tag_len;
      else
        start_len_bad[m] = !(found && (len == expect_len || (len == 8'd60 && expect_len < 8'd60)));
      start_len_bad[m] = start_len_bad[m] && hdr_tagged && win_sop[m];
      start_good[m] = hdr_tagged && !start_len_bad[m];
      start_dseg[3*m+:3] = dlast_rel[6:4];
      start_dpos[4*m+:4] = dlast_rel[3:0];
    end
  end

  // Settle the tail of every frame in the head
  reg           own_good;
  reg           own_sl;
  reg     [2:0] own_dseg;
  reg     [3:0] own_dpos;
  reg     [3:0] own_index;
  integer       n;
  always @* begin
    head_dlast = {NUM_SEG{1'b0}};
    head_dlast_pos = {NUM_SEG * 4{1'b0}};
    last_good = 1'b0;
    last_done = 1'b0;
    last_sl = 1'b0;
    last_dseg = 3'd0;
    last_dpos = 4'd0;
    last_index = 3'd0;
    for (m = 0; m < NUM_SEG; m = m + 1) begin
      own_good = cont_good;
      own_sl = cont_sl;
      own_dseg = cont_dseg;
      own_dpos = cont_dpos;
      own_index = {1'b0, cont_index} + m[3:0];
      for (n = 0; n <= m; n = n + 1) begin
        if (win_sop[n]) begin
          own_good = start_good[n];
          own_sl = start_sl[n];
          own_dseg = start_dseg[3*n+:3];
          own_dpos = start_dpos[4*n+:4];
          own_index = m[3:0] - n[3:0];
        end
      end
      if (own_sl) begin
        head_dlast[m] = own_index == {1'b0, own_dseg};
        head_dlast_pos[4*m+:4] = own_dpos;
      end else begin
        head_dlast[m] = !win_eop[m] && win_eop[m+1] && !win_sop[m+1];
        head_dlast_pos[4*m+:4] = 4'd15 - win_empty[4*(m+1)+:4];
      end
      head_dlast[m] = head_dlast[m] && own_good && win_use[m];
      if (m == NUM_SEG - 1) begin
        last_good = own_good && win_use[m] && !win_eop[m];
        last_done = last_good && (own_sl ? own_index >= {1'b0, own_dseg} : head_dlast[m]);
        last_sl = own_sl;
        last_dseg = own_dseg;
        last_dpos = own_dpos;
        last_index = (own_index >= 4'd6) ? 3'd7 : own_index[2:0] + 3'd1;
      end
    end
  end

  // Find the last secure-data byte of the frame open at the head's end in the
  // first segment of the channel's next beat, which travels with the head
  always @* begin
    next_open = win_use[NUM_SEG-1] && !win_eop[NUM_SEG-1];
    if (last_sl) begin
      next_dlast = last_index == last_dseg;
      next_dlast_pos = last_dpos;
    end else begin
      next_dlast = !win_eop[NUM_SEG] && win_eop[NUM_SEG+1] && !win_sop[NUM_SEG+1];
      next_dlast_pos = 4'd15 - win_empty[4*(NUM_SEG+1)+:4];
    end
    next_dlast = next_dlast && last_good;
  end

  // Cut the head at the last frame boundary that keeps the limits
  reg [PTR_W-1:0] count_sop;
  reg [PTR_W-1:0] count_eop;
  reg [PTR_W-1:0] count_dlast;
  integer c;
  always @* begin
    cut = base_ptr + 1'b1;
    count_sop = {PTR_W{1'b0}};
    count_eop = {PTR_W{1'b0}};
    count_dlast = {PTR_W{1'b0}};
    for (c = 1; c <= NUM_SEG; c = c + 1) begin
      if (c[PTR_W-1:0] > base_ptr && c[PTR_W-1:0] <= end_ptr) begin
        count_sop   = count_sop + {{(PTR_W - 1) {1'b0}}, win_sop[c-1]};
        count_eop   = count_eop + {{(PTR_W - 1) {1'b0}}, win_eop[c-1]};
        count_dlast = count_dlast + {{(PTR_W - 1) {1'b0}}, head_dlast[c-1]};
        if ((c[PTR_W-1:0] == end_ptr || !win_use[c] || win_sop[c])
            && count_sop <= MAX_CNT && count_eop <= MAX_CNT && count_dlast <= MAX_CNT)
          cut = c[PTR_W-1:0];
      end
    end
    for (k = 0; k < NUM_SEG; k = k + 1) part[k] = k[PTR_W-1:0] >= base_ptr && k[PTR_W-1:0] < cut;
  end

  // Pick the ICV of each end slot, counting dlast from the split pointer so
  // that the select does not wait for the cut
  integer slot;
  reg [2*SEG_W-1:0] pair;
  reg [3:0] pair_pos;
  reg [PTR_W-1:0] rank;
  always @* begin
    part_icv = {SEG_W * MAX_SOF{1'b0}};
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      pair = {2 * SEG_W{1'b0}};
      pair_pos = 4'd0;
      rank = {PTR_W{1'b0}};
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        if (head_dlast[k] && k[PTR_W-1:0] >= base_ptr) begin
          if (rank == slot[PTR_W-1:0]) begin
            pair = win_data[SEG_W*k+:2*SEG_W];
            pair_pos = head_dlast_pos[4*k+:4];
          end
          rank = rank + 1'b1;
        end
      end
      part_icv[SEG_W*slot+:SEG_W] = pair[8*pair_pos+8+:SEG_W];
    end
  end

  // Gather the picked beat and the later beats of its channel
  integer w;
  reg take;
  always @* begin
    win_data  = {WSEG * SEG_W{1'b0}};
    win_use   = {WSEG{1'b0}};
    win_sop   = {WSEG{1'b0}};
    win_eop   = {WSEG{1'b0}};
    head_err  = {NUM_SEG{1'b0}};
    win_empty = {WSEG * 4{1'b0}};
    for (w = 0; w < DEPTH; w = w + 1) begin
      for (s = 0; s < POOL; s = s + 1) begin
        if (w == 0) take = pick[s];
        else
          take = slot_valid_reg[s] && slot_chan_reg[CHAN_W*s+:CHAN_W] == sel_chan
              && {{(32 - RANK_W) {1'b0}}, slot_rank_reg[RANK_W*s+:RANK_W]} == w;
        if (take) begin
          win_data[BEAT_W*w+:BEAT_W] = win_data[BEAT_W*w+:BEAT_W] | slot_data_reg[BEAT_W*s+:BEAT_W];
          win_use[NUM_SEG*w+:NUM_SEG] = win_use[NUM_SEG*w+:NUM_SEG] | slot_use_reg[NUM_SEG*s+:NUM_SEG];
          win_sop[NUM_SEG*w+:NUM_SEG] = win_sop[NUM_SEG*w+:NUM_SEG] | slot_sop_reg[NUM_SEG*s+:NUM_SEG];
          win_eop[NUM_SEG*w+:NUM_SEG] = win_eop[NUM_SEG*w+:NUM_SEG] | slot_eop_reg[NUM_SEG*s+:NUM_SEG];
          if (w == 0) head_err = head_err | slot_err_reg[NUM_SEG*s+:NUM_SEG];
          win_empty[4*NUM_SEG*w+:4*NUM_SEG] = win_empty[4*NUM_SEG*w+:4*NUM_SEG]
              | slot_empty_reg[4*NUM_SEG*s+:4*NUM_SEG];
        end
      end
    end
  end

  // Write the arriving beat into its slot
  always @(posedge clk) begin
    for (s = 0; s < POOL; s = s + 1) begin
      if (push && push_slot[s]) begin
        slot_data_reg[BEAT_W*s+:BEAT_W] <= s_irx_data;
        slot_err_reg[NUM_SEG*s+:NUM_SEG] <= arr_err;
        slot_empty_reg[4*NUM_SEG*s+:4*NUM_SEG] <= arr_empty;
        slot_chan_reg[CHAN_W*s+:CHAN_W] <= arr_chan;
        slot_last_reg[PTR_W*s+:PTR_W] <= arr_last;
        slot_split_reg[s] <= arr_split;
      end

      // Close the channel's newest held beat when a start cuts its frame short
      if (push && arr_patch && patch_slot[s]) begin
        slot_err_reg[NUM_SEG*s+NUM_SEG-1] <= 1'b1;
        slot_empty_reg[4*(NUM_SEG*s+NUM_SEG-1)+:4] <= 4'd0;
      end
    end
  end

  // Keep each slot's rank and age
  // A beat is taken only while the pool has a free entry, so the count
  // ahead of it fits in a rank
  wire [RANK_W-1:0] new_rank = arr_count[RANK_W-1:0]
      - {{(RANK_W - 1) {1'b0}}, pop && sel_chan == arr_chan};
  always @(posedge clk) begin
    for (s = 0; s < POOL; s = s + 1) begin
      if (pop && slot_chan_reg[CHAN_W*s+:CHAN_W] == sel_chan && !pick[s])
        slot_rank_reg[RANK_W*s+:RANK_W] <= slot_rank_reg[RANK_W*s+:RANK_W] - 1'b1;
      if (push && push_slot[s]) begin
        slot_rank_reg[RANK_W*s+:RANK_W] <= new_rank;
        for (t = 0; t < POOL; t = t + 1) begin
          slot_older_reg[POOL*s+t] <= 1'b0;
          if (t != s) slot_older_reg[POOL*t+s] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {POOL{1'b0}};
      slot_use_reg   <= {POOL * NUM_SEG{1'b0}};
      slot_sop_reg   <= {POOL * NUM_SEG{1'b0}};
      slot_eop_reg   <= {POOL * NUM_SEG{1'b0}};
      slot_sent_reg  <= {POOL{1'b0}};
    end else begin
      for (s = 0; s < POOL; s = s + 1) begin
        if (pop && pick[s]) slot_valid_reg[s] <= 1'b0;
        if (adv && early && final_part && !whole && pick[s]) slot_sent_reg[s] <= 1'b1;
        if (push && push_slot[s]) begin
          slot_valid_reg[s] <= 1'b1;
          slot_sent_reg[s] <= 1'b0;
          slot_use_reg[NUM_SEG*s+:NUM_SEG] <= arr_use;
          slot_sop_reg[NUM_SEG*s+:NUM_SEG] <= s_irx_sop;
          slot_eop_reg[NUM_SEG*s+:NUM_SEG] <= arr_eop;
        end
        if (push && arr_patch && patch_slot[s]) slot_eop_reg[NUM_SEG*s+NUM_SEG-1] <= 1'b1;
      end
    end
  end

  // Track the fill, the split pointer and each channel's open frame
  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {CNT_W{1'b0}};
      count_reg <= {NUM_CHAN * CNT_W{1'b0}};
      arr_open_reg <= {NUM_CHAN{1'b0}};
      head_ptr_reg <= {PTR_W{1'b0}};
      split_slot_reg <= {POOL{1'b0}};
      cont_good_reg <= {NUM_CHAN{1'b0}};
      cont_sl_reg <= {NUM_CHAN{1'b0}};
      cont_dseg_reg <= {NUM_CHAN * 3{1'b0}};
      cont_dpos_reg <= {NUM_CHAN * 4{1'b0}};
      cont_index_reg <= {NUM_CHAN * 3{1'b0}};
      due_reg <= {NUM_CHAN{1'b0}};
      due_age_reg <= {NUM_CHAN * AGE_W{1'b0}};
    end else begin
      used_reg <= used_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
      for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
        count_reg[CNT_W*ch+:CNT_W] <= count_reg[CNT_W*ch+:CNT_W]
            + {{(CNT_W - 1) {1'b0}}, push && arr_chan == ch[CHAN_W-1:0]}
            - {{(CNT_W - 1) {1'b0}}, pop && sel_chan == ch[CHAN_W-1:0]};
        if (push && arr_chan == ch[CHAN_W-1:0]) arr_open_reg[ch] <= arr_open[NUM_SEG];
        if (!due_reg[ch]) due_age_reg[AGE_W*ch+:AGE_W] <= {AGE_W{1'b0}};
        else if (!(&due_age_reg[AGE_W*ch+:AGE_W]))
          due_age_reg[AGE_W*ch+:AGE_W] <= due_age_reg[AGE_W*ch+:AGE_W] + 1'b1;
        if (pop && sel_chan == ch[CHAN_W-1:0]) begin
          cont_good_reg[ch] <= last_good;
          cont_sl_reg[ch] <= last_sl;
          cont_dseg_reg[3*ch+:3] <= last_dseg;
          cont_dpos_reg[4*ch+:4] <= last_dpos;
          cont_index_reg[3*ch+:3] <= last_index;
          due_reg[ch] <= next_dlast || last_done;
          due_age_reg[AGE_W*ch+:AGE_W] <= {AGE_W{1'b0}};
        end
      end
      if (adv && releasable) begin
        head_ptr_reg   <= final_part ? {PTR_W{1'b0}} : cut;
        split_slot_reg <= pick;
      end
    end
  end

  // Send the granted channel's token, which rides that channel's beat when
  // the beat leaves in the same cycle
  reg [`ORB_TOK_W-1:0] emit_tok;
  always @* begin
    emit_tok = {`ORB_TOK_W{1'b0}};
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    if (emit_chan == ch[CHAN_W-1:0]) emit_tok = tok_slot_reg[`ORB_TOK_W*TOK_SLOTS*ch+:`ORB_TOK_W];
  end

  // Queue each token behind the beats of its channel held after this cycle
  integer q;
  reg [NUM_CHAN*TOK_SLOTS*`ORB_TOK_W-1:0] tok_slot_next;
  reg [NUM_CHAN*TOK_SLOTS*CNT_W-1:0] tok_wait_next;
  reg [NUM_CHAN*TCNT_W-1:0] tok_count_next;
  reg [TCNT_W-1:0] tok_fill;
  reg [CNT_W-1:0] tok_base;
  reg chan_pop;
  reg tok_out;
  reg tok_in;
  always @* begin
    tok_slot_next = tok_slot_reg;
    tok_wait_next = tok_wait_reg;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      tok_fill = tok_count_reg[TCNT_W*ch+:TCNT_W];
      chan_pop = pop && sel_chan == ch[CHAN_W-1:0];
      tok_out = tok_emit && emit_chan == ch[CHAN_W-1:0];
      tok_in = tok_accept && tok_chan == ch[CHAN_W-1:0];
      tok_base = count_reg[CNT_W*ch+:CNT_W]
          + {{(CNT_W - 1) {1'b0}}, push && arr_chan == ch[CHAN_W-1:0]}
          - {{(CNT_W - 1) {1'b0}}, chan_pop};

      // Shift out the sent token and count down the released beat
      for (q = 0; q < TOK_SLOTS; q = q + 1) begin
        if (tok_out && q + 1 < TOK_SLOTS) begin
          tok_slot_next[`ORB_TOK_W*(TOK_SLOTS*ch+q)+:`ORB_TOK_W] =
              tok_slot_reg[`ORB_TOK_W*(TOK_SLOTS*ch+q+1)+:`ORB_TOK_W];
          tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] =
              tok_wait_reg[CNT_W*(TOK_SLOTS*ch+q+1)+:CNT_W];
        end
        if (chan_pop && tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] != {CNT_W{1'b0}})
          tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] =
              tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] - 1'b1;
      end

      // Append the arriving token
      for (q = 0; q < TOK_SLOTS; q = q + 1) begin
        if (tok_in && q[TCNT_W-1:0] == tok_fill - {{(TCNT_W - 1) {1'b0}}, tok_out}) begin
          tok_slot_next[`ORB_TOK_W*(TOK_SLOTS*ch+q)+:`ORB_TOK_W] = tok;
          tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] = tok_base;
        end
      end
      tok_count_next[TCNT_W*ch+:TCNT_W] = tok_fill + {{(TCNT_W - 1) {1'b0}}, tok_in}
          - {{(TCNT_W - 1) {1'b0}}, tok_out};
    end
  end

  always @(posedge clk) begin
    tok_slot_reg <= tok_slot_next;
    tok_wait_reg <= tok_wait_next;
    if (rst) tok_count_reg <= {NUM_CHAN * TCNT_W{1'b0}};
    else tok_count_reg <= tok_count_next;
  end

  // Pass the turn on after each token, except that a channel with two tokens
  // due keeps it, so its second token and its held beat follow at once
  always @(posedge clk) begin
    if (rst) begin
      tok_turn_reg <= {CHAN_W{1'b0}};
      tok_keep_reg <= 1'b0;
      tok_age_reg  <= {NUM_CHAN * TAGE_W{1'b0}};
    end else if (adv) begin
      tok_keep_reg <= tok_keep;
      if (tok_emit) begin
        if (tok_keep) tok_turn_reg <= emit_chan;
        else if (emit_chan == LAST_CHAN) tok_turn_reg <= {CHAN_W{1'b0}};
        else tok_turn_reg <= emit_chan + 1'b1;
      end
      for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
        if (!tok_due[ch] || tok_grant[ch]) tok_age_reg[TAGE_W*ch+:TAGE_W] <= {TAGE_W{1'b0}};
        else if (tok_age_reg[TAGE_W*ch+:TAGE_W] != TOK_LATE)
          tok_age_reg[TAGE_W*ch+:TAGE_W] <= tok_age_reg[TAGE_W*ch+:TAGE_W] + 1'b1;
      end
    end
  end

  // Register each channel's credit from its queue fill of the next cycle
  always @(posedge clk) begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      if (rst) tok_credit_reg[ch] <= 1'b1;
      else tok_credit_reg[ch] <= tok_count_next[TCNT_W*ch+:TCNT_W] < tok_limit;
    end
  end

  // Register the emitted part
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_chan_reg <= {CHAN_W{1'b0}};
      out_sop_reg <= {NUM_SEG{1'b0}};
      out_eop_reg <= {NUM_SEG{1'b0}};
      out_dlast_reg <= {NUM_SEG{1'b0}};
      out_err_reg <= {NUM_SEG{1'b0}};
      out_tok_reg <= {`ORB_TOK_W{1'b0}};
      out_next_valid_reg <= 1'b0;
      out_next_dlast_reg <= 1'b0;
    end else if (adv_out) begin
      out_valid_reg <= releasable && |(win_use[NUM_SEG-1:0] & part);
      out_chan_reg <= releasable ? sel_chan : {CHAN_W{1'b0}};
      out_sop_reg <= releasable ? win_sop[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_eop_reg <= releasable ? win_eop[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_dlast_reg <= releasable ? head_dlast & part : {NUM_SEG{1'b0}};
      out_err_reg <= releasable ? head_err & part : {NUM_SEG{1'b0}};
      out_tok_reg <= tok_emit ? emit_tok : {`ORB_TOK_W{1'b0}};
      out_next_valid_reg <= releasable && final_part && !early && next_open;
      out_next_dlast_reg <= releasable && final_part && !early && next_dlast;
    end
  end

  always @(posedge clk) begin
    if (adv_out) begin
      out_data_reg <= win_data[BEAT_W-1:0];
      out_next_reg <= win_data[BEAT_W+:SEG_W];
      out_next_dlast_pos_reg <= next_dlast_pos;
      out_empty_reg <= win_empty[4*NUM_SEG-1:0];
      out_dlast_pos_reg <= head_dlast_pos;
      out_icv_reg <= part_icv;
      out_len_bad_reg <= start_len_bad & part;
    end
  end

  assign i_valid = out_valid_reg;
  assign i_chan = out_chan_reg;
  assign i_data = out_data_reg;
  assign i_next = out_next_reg;
  assign i_next_valid = out_next_valid_reg;
  assign i_next_dlast = out_next_dlast_reg;
  assign i_next_dlast_pos = out_next_dlast_pos_reg;
  assign i_sop = out_sop_reg;
  assign i_eop = out_eop_reg;
  assign i_empty = out_empty_reg;
  assign i_err = out_err_reg;
  assign i_dlast = out_dlast_reg;
  assign i_dlast_pos = out_dlast_pos_reg;
  assign i_icv = out_icv_reg;
  assign i_len_bad = out_len_bad_reg;
  assign i_tok = out_tok_reg;

endmodule

