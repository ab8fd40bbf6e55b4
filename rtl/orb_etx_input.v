// Egress input stage

`include "orb_macsec_defs.vh"

module orb_etx_input #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            init_busy,
    input  wire                            chan_en,
    input  wire                            adv,
    input  wire                            s_etx_valid,
    output wire                            s_etx_ready,
    input  wire [         `ORB_CHAN_W-1:0] s_etx_chan,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_etx_data,
    input  wire [             NUM_SEG-1:0] s_etx_sop,
    input  wire [             NUM_SEG-1:0] s_etx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_etx_empty,
    input  wire [             NUM_SEG-1:0] s_etx_err,
    input  wire                            tok_valid,
    output wire [            NUM_CHAN-1:0] tok_ready,
    input  wire [          `ORB_TOK_W-1:0] tok,
    output reg                             out_valid,
    output reg  [         `ORB_CHAN_W-1:0] out_chan,
    output reg  [  `ORB_SEG_W*NUM_SEG-1:0] out_data,
    output reg  [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err,
    output reg  [             NUM_SEG-1:0] out_live,
    output reg  [          `ORB_TOK_W-1:0] out_tok,
    output reg  [           MAX_SOF*7-1:0] out_sof_len,
    output reg                             cut_evt
);

  localparam integer DATA_W = `ORB_SEG_W * NUM_SEG;
  localparam integer EMPTY_W = `ORB_EMPTY_W * NUM_SEG;
  localparam integer CHAN_W = `ORB_CHAN_W;
  localparam integer CNT_W = $clog2(NUM_SEG + 1) + 1;
  localparam integer SUB_W = $clog2(NUM_SEG + 1);
  localparam [CNT_W-1:0] LIMIT = MAX_SOF[CNT_W-1:0];
  localparam integer LEN_W = 7;
  localparam [LEN_W-1:0] LEN_SAT = 7'd64;
  localparam integer DEPTH = 9;
  localparam integer OCC_W = 5;
  // Base mode keeps room for an entry this cycle and a token held over
  localparam [OCC_W-1:0] OCC_OPEN = 5'd6;
  localparam [OCC_W-1:0] OCC_OPEN_CHAN = DEPTH[OCC_W-1:0] - 1'b1;
  localparam integer TOK_DEPTH = 4;
  localparam integer MARK_W = 5;
  localparam [`ORB_EMPTY_W-1:0] CUT_EMPTY = {`ORB_EMPTY_W{1'b1}};
  localparam integer BEAT_W = DATA_W + EMPTY_W + 3 * NUM_SEG;
  localparam integer ENTRY_W = `ORB_TOK_W + BEAT_W + 2 * NUM_SEG + (NUM_SEG + 1) * SUB_W;
  localparam integer LENS_W = NUM_SEG * LEN_W;

  // Channels only in a build that has them
  wire chan_on = chan_en && (NUM_CHAN > 1);

  // Capture stage, free running
  reg cap_valid_reg;
  reg cap_beat_reg;
  reg [`ORB_TOK_W-1:0] cap_tok_reg;
  reg [BEAT_W-1:0] cap_bus_reg;
  reg [CHAN_W-1:0] cap_chan_reg;
  reg cap_open_reg;

  // Token taken in the cycle of a beat, waiting for the next entry
  reg [`ORB_TOK_W-1:0] pend_tok_reg;

  // Frame marking stage
  reg mark_valid_reg;
  reg [`ORB_TOK_W-1:0] mark_tok_reg;
  reg [BEAT_W-1:0] mark_bus_reg;
  reg [NUM_SEG-1:0] mark_live_reg;
  reg [NUM_SEG-1:0] mark_cut_reg;
  reg [CHAN_W-1:0] mark_chan_reg;
  reg [NUM_CHAN-1:0] open_reg;

  // Split stage
  reg split_valid_reg;
  reg [ENTRY_W-1:0] split_entry_reg;
  reg [CHAN_W-1:0] split_chan_reg;
  reg [LENS_W-1:0] split_len_reg;
  reg [NUM_SEG-1:0] split_need_reg;
  reg [LEN_W-1:0] split_head_len_reg;

  // Beat pool and credit
  reg [DEPTH*ENTRY_W-1:0] pool_reg;
  reg [DEPTH*CHAN_W-1:0] pool_chan_reg;
  reg [DEPTH*LENS_W-1:0] pool_len_reg;
  reg [DEPTH*NUM_SEG-1:0] pool_need_reg;
  reg [DEPTH-1:0] pool_valid_reg;
  reg [DEPTH-1:0] pool_done_reg;
  reg [DEPTH*DEPTH-1:0] older_reg;
  reg [DEPTH-1:0] cur_reg;
  reg [OCC_W-1:0] occ_reg;
  reg credit_reg;
  reg [SUB_W-1:0] sub_reg;
  reg [SUB_W-1:0] sub_next_reg;

  reg [CHAN_W-1:0] in_chan;
  reg in_open;
  reg [NUM_SEG-1:0] cap_sop;
  reg [NUM_SEG-1:0] cap_eop;
  reg [NUM_SEG-1:0] mark_live;
  reg [NUM_SEG-1:0] mark_cut;
  reg mark_open;
  reg [NUM_SEG-1:0] ends_from;
  reg [NUM_SEG*SUB_W-1:0] sub_index;
  reg [SUB_W-1:0] sub_last;
  reg [SUB_W-1:0] sub_count;
  reg [CNT_W-1:0] starts;
  reg [CNT_W-1:0] lead;
  reg seen;
  reg end_seen;
  reg [LENS_W-1:0] seg_len;
  reg [NUM_SEG-1:0] seg_need;
  reg [LEN_W-1:0] head_len_in;

  reg [DEPTH-1:0] free_ok;
  reg [DEPTH-1:0] pick;
  reg [DEPTH-1:0] sel;
  reg [DEPTH-1:0] slot;
  reg [ENTRY_W-1:0] head;
  reg [CHAN_W-1:0] head_chan;
  reg [LENS_W-1:0] head_lens;
  reg [`ORB_TOK_W-1:0] head_tok;
  reg [DATA_W-1:0] head_data;
  reg [NUM_SEG-1:0] head_sop;
  reg [NUM_SEG-1:0] head_eop;
  reg [EMPTY_W-1:0] head_empty;
  reg [NUM_SEG-1:0] head_err;
  reg [NUM_SEG-1:0] head_live;
  reg [NUM_SEG-1:0] head_cut;
  reg [NUM_SEG*SUB_W-1:0] head_sub;
  reg [SUB_W-1:0] head_last;
  reg [NUM_SEG-1:0] emit_main;
  reg [NUM_SEG-1:0] emit_cut;
  reg [EMPTY_W-1:0] emit_empty;
  reg [MAX_SOF*LEN_W-1:0] emit_len;

  wire [NUM_CHAN-1:0] tok_credit;
  wire [NUM_CHAN-1:0] tok_hold;
  wire tok_out_valid;
  wire [`ORB_TOK_W-1:0] tok_out;
  wire [CHAN_W-1:0] tok_out_chan;

  wire accept = s_etx_valid && s_etx_ready;
  wire [CHAN_W-1:0] tok_chan = chan_on ? tok[`ORB_T_CHAN] : {CHAN_W{1'b0}};
  reg tok_chan_ready;
  wire tok_take = tok_valid && tok_chan_ready;
  wire base_tok_take = tok_take && !chan_on;
  wire pend_on = pend_tok_reg[`ORB_T_VALID];
  wire create = accept || pend_on || base_tok_take;
  wire head_on = sel != {DEPTH{1'b0}};
  wire head_done = sub_reg == head_last;
  wire pop = adv && head_on && head_done;
  wire lead_valid = head_on && sub_reg == {SUB_W{1'b0}};
  wire tok_send = chan_on && tok_out_valid;
  wire [OCC_W-1:0] occ_next = occ_reg + {{(OCC_W - 1) {1'b0}}, create} -
      {{(OCC_W - 1) {1'b0}}, pop};

  // Beats and base-mode tokens share one credit, and each channel has a token
  // credit of its own in the channelized mode
  assign s_etx_ready = credit_reg && !rst && !init_busy;
  assign tok_ready = {NUM_CHAN{!rst && !init_busy}} &
      (chan_on ? tok_credit : {NUM_CHAN{credit_reg}});

  always @(*) begin : token_credit
    integer c;
    tok_chan_ready = 1'b0;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (tok_chan == c[CHAN_W-1:0]) tok_chan_ready = tok_ready[c];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      occ_reg    <= {OCC_W{1'b0}};
      credit_reg <= 1'b0;
    end else begin
      occ_reg    <= occ_next;
      credit_reg <= occ_next <= (chan_on ? OCC_OPEN_CHAN : OCC_OPEN);
    end
  end

  // Select the open state of the arriving channel
  always @(*) begin : open_select
    integer c;
    in_chan = chan_on ? s_etx_chan : {CHAN_W{1'b0}};
    in_open = 1'b0;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (in_chan == c[CHAN_W-1:0]) in_open = open_reg[c];
    end
    // Forward the state of a beat of the same channel one cycle ahead
    if (cap_beat_reg && cap_chan_reg == in_chan) in_open = mark_open;
  end

  // Capture a beat with the token accepted ahead of it, or a token alone
  always @(posedge clk) begin
    if (rst) begin
      cap_valid_reg <= 1'b0;
      cap_beat_reg  <= 1'b0;
      pend_tok_reg  <= {`ORB_TOK_W{1'b0}};
    end else begin
      cap_valid_reg <= create;
      cap_beat_reg  <= accept;
      if (accept || pend_on) pend_tok_reg <= base_tok_take ? tok : {`ORB_TOK_W{1'b0}};
      else pend_tok_reg <= {`ORB_TOK_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (accept || pend_on) cap_tok_reg <= pend_tok_reg;
    else cap_tok_reg <= base_tok_take ? tok : {`ORB_TOK_W{1'b0}};
    cap_bus_reg  <= {s_etx_data, s_etx_sop, s_etx_eop, s_etx_empty, s_etx_err};
    cap_chan_reg <= in_chan;
    cap_open_reg <= in_open;
  end

  // Mark live segments and starts that cut an open frame
  always @(*) begin : frame_mark
    integer i;
    cap_sop   = cap_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+:NUM_SEG];
    cap_eop   = cap_bus_reg[NUM_SEG*(1+`ORB_EMPTY_W)+:NUM_SEG];
    mark_open = cap_open_reg;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      mark_live[i] = cap_beat_reg && (cap_sop[i] || mark_open);
      mark_cut[i] = cap_beat_reg && cap_sop[i] && mark_open;
      mark_open = mark_live[i] ? !cap_eop[i] : mark_open;
    end
  end

  always @(posedge clk) begin : open_update
    integer c;
    if (rst) begin
      mark_valid_reg <= 1'b0;
      open_reg <= {NUM_CHAN{1'b0}};
    end else begin
      mark_valid_reg <= cap_valid_reg;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (cap_beat_reg && cap_chan_reg == c[CHAN_W-1:0]) open_reg[c] <= mark_open;
      end
    end
  end

  always @(posedge clk) begin
    mark_tok_reg  <= cap_tok_reg;
    mark_bus_reg  <= cap_bus_reg;
    mark_live_reg <= mark_live;
    mark_cut_reg  <= mark_cut;
    mark_chan_reg <= cap_chan_reg;
  end

  // Number the sub-beats of each segment within the start and end limits
  always @(*) begin : split_scan
    integer i;
    end_seen = 1'b0;
    for (i = NUM_SEG - 1; i >= 0; i = i - 1) begin
      end_seen = end_seen || (mark_live_reg[i] && mark_bus_reg[NUM_SEG*(1+`ORB_EMPTY_W)+i]);
      ends_from[i] = end_seen;
      // A later start ends any frame open before it
      end_seen = end_seen || (mark_live_reg[i] && mark_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+i]);
    end
    sub_count = {SUB_W{1'b0}};
    starts = {CNT_W{1'b0}};
    lead = {CNT_W{1'b0}};
    seen = 1'b0;
    sub_index = {NUM_SEG * SUB_W{1'b0}};
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (mark_live_reg[i]) begin
        if (mark_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+i]) begin
          // The cut end takes this segment in the sub-beat before the new start
          if (mark_cut_reg[i]) begin
            sub_count = sub_count + 1'b1;
            starts = {CNT_W{1'b0}};
            lead = {CNT_W{1'b0}};
            seen = 1'b0;
          end
          if (seen && (starts + 1'b1 > LIMIT ||
                       starts + lead + {{(CNT_W - 1) {1'b0}}, ends_from[i]} > LIMIT)) begin
            sub_count = sub_count + 1'b1;
            starts = {CNT_W{1'b0}};
            lead = {CNT_W{1'b0}};
          end
          starts = starts + 1'b1;
        end else if (!seen) begin
          lead = {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
        seen = 1'b1;
      end
      sub_index[i*SUB_W+:SUB_W] = sub_count;
    end
    sub_last = sub_count;
  end

  // Measure each start up to its end, a cut or the end of the beat
  always @(*) begin : length_scan
    integer i;
    integer j;
    integer bytes;
    reg found;
    reg [NUM_SEG-1:0] sop;
    reg [NUM_SEG-1:0] eop;
    sop = mark_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+:NUM_SEG] & mark_live_reg;
    eop = mark_bus_reg[NUM_SEG*(1+`ORB_EMPTY_W)+:NUM_SEG] & mark_live_reg;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      found = 1'b0;
      bytes = `ORB_SEG_W / 8 * (NUM_SEG - i);
      for (j = NUM_SEG - 1; j >= i; j = j - 1) begin
        if (eop[j]) begin
          found = 1'b1;
          bytes = `ORB_SEG_W / 8 * (j - i + 1) -
              {28'd0, mark_bus_reg[NUM_SEG+j*`ORB_EMPTY_W+:`ORB_EMPTY_W]};
        end
        // A later start cuts the frame, which keeps one byte of that segment
        if (j > i && sop[j]) begin
          found = 1'b1;
          bytes = `ORB_SEG_W / 8 * (j - i) + 1;
        end
      end
      seg_need[i] = sop[i] && !found && bytes < 64;
      seg_len[i*LEN_W+:LEN_W] = !sop[i] ? {LEN_W{1'b0}} :
          (bytes >= 64) ? LEN_SAT : bytes[LEN_W-1:0];
    end

    // The part of a frame carried in from the channel's previous beat
    found = 1'b0;
    bytes = `ORB_SEG_W / 8 * NUM_SEG;
    for (j = NUM_SEG - 1; j >= 0; j = j - 1) begin
      if (eop[j]) begin
        found = 1'b1;
        bytes = `ORB_SEG_W / 8 * (j + 1) -
            {28'd0, mark_bus_reg[NUM_SEG+j*`ORB_EMPTY_W+:`ORB_EMPTY_W]};
      end
      if (sop[j]) begin
        found = 1'b1;
        bytes = `ORB_SEG_W / 8 * j + 1;
      end
    end
    head_len_in = (bytes >= 64) ? LEN_SAT : bytes[LEN_W-1:0];
  end

  always @(posedge clk) begin
    if (rst) split_valid_reg <= 1'b0;
    else split_valid_reg <= mark_valid_reg;
  end

  always @(posedge clk) begin
    split_entry_reg <= {
      mark_tok_reg, mark_bus_reg, mark_live_reg, mark_cut_reg, sub_index, sub_last
    };
    split_chan_reg <= mark_chan_reg;
    split_len_reg <= seg_len;
    split_need_reg <= seg_need;
    split_head_len_reg <= head_len_in;
  end

  // Find the oldest releasable beat and a free slot
  //
  // Only the newest beat of a channel can wait for a next beat, so the oldest
  // releasable beat is always the oldest of its own channel and no separate
  // channel order is kept.
  always @(*) begin : pool_pick
    integer e;
    integer i;
    for (e = 0; e < DEPTH; e = e + 1) begin
      // A start short of 64 bytes waits for the channel's next beat
      free_ok[e] = pool_valid_reg[e] &&
          (!chan_on || pool_need_reg[e*NUM_SEG+:NUM_SEG] == {NUM_SEG{1'b0}} || pool_done_reg[e]);
      for (i = 0; i < NUM_CHAN; i = i + 1) begin
        if (chan_on && tok_hold[i] && pool_chan_reg[e*CHAN_W+:CHAN_W] == i[CHAN_W-1:0]) begin
          free_ok[e] = 1'b0;
        end
      end
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      pick[e] = free_ok[e];
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (free_ok[i] && older_reg[i*DEPTH+e]) pick[e] = 1'b0;
      end
    end
    slot = {DEPTH{1'b0}};
    for (e = DEPTH - 1; e >= 0; e = e - 1) begin
      if (!pool_valid_reg[e]) slot = {{(DEPTH - 1) {1'b0}}, 1'b1} << e;
    end
    sel = (sub_reg == {SUB_W{1'b0}}) ? pick : cur_reg;
  end

  // Beat pool
  always @(posedge clk) begin : pool_state
    integer e;
    integer i;
    if (rst) begin
      pool_valid_reg <= {DEPTH{1'b0}};
      pool_done_reg  <= {DEPTH{1'b0}};
      older_reg      <= {DEPTH * DEPTH{1'b0}};
      cur_reg        <= {DEPTH{1'b0}};
    end else begin
      if (adv && head_on) cur_reg <= sel;
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (pop && sel[e]) pool_valid_reg[e] <= 1'b0;
        // Close the channel's newest beat when its next one comes in
        if (split_valid_reg && pool_valid_reg[e] && !pool_done_reg[e] &&
            pool_chan_reg[e*CHAN_W+:CHAN_W] == split_chan_reg) begin
          pool_done_reg[e] <= 1'b1;
        end
        if (split_valid_reg && slot[e]) begin
          pool_valid_reg[e] <= 1'b1;
          pool_done_reg[e]  <= 1'b0;
          for (i = 0; i < DEPTH; i = i + 1) begin
            older_reg[i*DEPTH+e] <= pool_valid_reg[i] && i != e;
            older_reg[e*DEPTH+i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : pool_write
    integer e;
    integer i;
    reg [LEN_W:0] total;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (split_valid_reg && slot[e]) begin
        pool_reg[e*ENTRY_W+:ENTRY_W] <= split_entry_reg;
        pool_chan_reg[e*CHAN_W+:CHAN_W] <= split_chan_reg;
        pool_len_reg[e*LENS_W+:LENS_W] <= split_len_reg;
        pool_need_reg[e*NUM_SEG+:NUM_SEG] <= split_need_reg;
      end
      // Add the carried-in part to the start that waited for it
      if (split_valid_reg && pool_valid_reg[e] && !pool_done_reg[e] &&
          pool_chan_reg[e*CHAN_W+:CHAN_W] == split_chan_reg) begin
        for (i = 0; i < NUM_SEG; i = i + 1) begin
          total = pool_len_reg[(e*NUM_SEG+i)*LEN_W+:LEN_W] + split_head_len_reg;
          if (pool_need_reg[e*NUM_SEG+i]) begin
            pool_len_reg[(e*NUM_SEG+i)*LEN_W+:LEN_W] <= (total >= 64) ? LEN_SAT : total[LEN_W-1:0];
          end
        end
      end
    end
  end

  // Present the segments of the current sub-beat
  always @(*) begin : head_emit
    integer e;
    integer i;
    integer s;
    integer n;
    head = {ENTRY_W{1'b0}};
    head_chan = {CHAN_W{1'b0}};
    head_lens = {LENS_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (sel[e]) begin
        head = head | pool_reg[e*ENTRY_W+:ENTRY_W];
        head_chan = head_chan | pool_chan_reg[e*CHAN_W+:CHAN_W];
        head_lens = head_lens | pool_len_reg[e*LENS_W+:LENS_W];
      end
    end
    {head_tok, head_data, head_sop, head_eop, head_empty, head_err, head_live, head_cut, head_sub,
     head_last} = head;
    emit_empty = head_empty;
    emit_len = {MAX_SOF * LEN_W{1'b0}};
    n = 0;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      emit_main[i] = head_live[i] && head_sub[i*SUB_W+:SUB_W] == sub_reg;
      emit_cut[i]  = head_cut[i] && head_sub[i*SUB_W+:SUB_W] == sub_next_reg;
      if (emit_cut[i]) emit_empty[i*`ORB_EMPTY_W+:`ORB_EMPTY_W] = CUT_EMPTY;
      if (head_sop[i] && emit_main[i]) begin
        for (s = 0; s < MAX_SOF; s = s + 1) begin
          if (n == s) emit_len[s*LEN_W+:LEN_W] = head_lens[i*LEN_W+:LEN_W];
        end
        n = n + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sub_reg      <= {SUB_W{1'b0}};
      sub_next_reg <= {{(SUB_W - 1) {1'b0}}, 1'b1};
      out_valid    <= 1'b0;
      out_chan     <= {CHAN_W{1'b0}};
      out_live     <= {NUM_SEG{1'b0}};
      out_sop      <= {NUM_SEG{1'b0}};
      out_eop      <= {NUM_SEG{1'b0}};
      out_err      <= {NUM_SEG{1'b0}};
      out_tok      <= {`ORB_TOK_W{1'b0}};
      out_sof_len  <= {MAX_SOF * LEN_W{1'b0}};
      cut_evt      <= 1'b0;
    end else begin
      cut_evt <= adv && head_on && (emit_cut != {NUM_SEG{1'b0}});
      if (adv) begin
        if (pop) begin
          sub_reg      <= {SUB_W{1'b0}};
          sub_next_reg <= {{(SUB_W - 1) {1'b0}}, 1'b1};
        end else if (head_on) begin
          sub_reg      <= sub_next_reg;
          sub_next_reg <= sub_next_reg + 1'b1;
        end
        out_valid <= head_on || tok_send;
        out_chan <= head_on ? head_chan : (tok_send ? tok_out_chan : {CHAN_W{1'b0}});
        out_live <= head_on ? (emit_main | emit_cut) : {NUM_SEG{1'b0}};
        out_sop <= head_on ? (head_sop & emit_main) : {NUM_SEG{1'b0}};
        out_eop <= head_on ? ((head_eop & emit_main) | emit_cut) : {NUM_SEG{1'b0}};
        out_err <= head_on ? ((head_err & emit_main) | emit_cut) : {NUM_SEG{1'b0}};
        out_sof_len <= (chan_on && head_on) ? emit_len : {MAX_SOF * LEN_W{1'b0}};
        if (chan_on) out_tok <= tok_send ? tok_out : {`ORB_TOK_W{1'b0}};
        else out_tok <= lead_valid ? head_tok : {`ORB_TOK_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data  <= head_data;
      out_empty <= emit_empty;
    end
  end

  // Tokens of the channelized mode, absent from a build without channels
  generate
    if (NUM_CHAN > 1) begin : g_tokens
      orb_etx_tok_queue #(
          .NUM_CHAN(NUM_CHAN),
          .DEPTH   (TOK_DEPTH),
          .MARK_W  (MARK_W)
      ) u_tok_queue (
          .clk            (clk),
          .rst            (rst),
          .tok_take       (tok_take && chan_on),
          .tok            (tok),
          .beat_take      (accept && chan_on),
          .beat_take_chan (s_etx_chan),
          .beat_leave     (pop && chan_on),
          .beat_leave_chan(head_chan),
          .lead_valid     (lead_valid),
          .lead_chan      (head_chan),
          .adv            (adv && chan_on),
          .credit         (tok_credit),
          .hold           (tok_hold),
          .out_valid      (tok_out_valid),
          .out_tok        (tok_out),
          .out_chan       (tok_out_chan)
      );
    end else begin : g_no_tokens
      assign tok_credit    = {NUM_CHAN{1'b0}};
      assign tok_hold      = {NUM_CHAN{1'b0}};
      assign tok_out_valid = 1'b0;
      assign tok_out       = {`ORB_TOK_W{1'b0}};
      assign tok_out_chan  = {CHAN_W{1'b0}};
    end
  endgenerate

endmodule
