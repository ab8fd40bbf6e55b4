// Egress output packer

`include "orb_macsec_defs.vh"

module orb_etx_pack #(
    parameter integer NUM_SEG    = 8,
    parameter integer MAX_SOF    = 2,
    parameter integer NUM_CHAN   = 1,
    parameter integer SUB_N      = 3 * NUM_SEG,
    parameter integer OFF_W      = 6,
    parameter integer SLOT_W     = 1,
    parameter integer SUB_W      = 128 + 12 + 2 * SLOT_W,
    parameter integer RING       = 32,
    parameter integer LEVEL_W    = 6,
    parameter integer FIRST_WAIT = 12,
    parameter integer REST_WAIT  = 32
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            chan_en,
    input  wire                            xa_push,
    input  wire [         `ORB_CHAN_W-1:0] xa_chan,
    input  wire [               OFF_W-1:0] xa_total,
    input  wire [               SUB_N-1:0] xa_sub_on,
    input  wire [         SUB_N*OFF_W-1:0] xa_sub_off,
    input  wire [         SUB_N*SUB_W-1:0] xa_sub,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] xa_desc,
    input  wire [  MAX_SOF*`ORB_REC_W-1:0] xa_rec,
    input  wire [             MAX_SOF-1:0] xa_ret,
    output wire [    NUM_CHAN*LEVEL_W-1:0] ring_level_next,
    output wire [             LEVEL_W+1:0] ring_sum_next,
    input  wire                            adv,
    output reg                             out_valid,
    output reg  [         `ORB_CHAN_W-1:0] out_chan,
    output reg  [  `ORB_SEG_W*NUM_SEG-1:0] out_data,
    output reg  [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err,
    output reg  [             NUM_SEG-1:0] out_dlast,
    output reg  [           4*NUM_SEG-1:0] out_dlast_pos,
    output reg  [ MAX_SOF*`ORB_DESC_W-1:0] out_desc,
    output reg  [  MAX_SOF*`ORB_REC_W-1:0] out_rec,
    output reg  [             MAX_SOF-1:0] out_ret
);

  localparam integer RING_W = $clog2(RING);
  localparam integer CNT_W = $clog2(NUM_SEG + 1) + 1;
  localparam integer DESC_W = `ORB_DESC_W;
  localparam integer REC_W = `ORB_REC_W;
  localparam integer END_W = REC_W + 1;
  localparam integer ENTRIES = NUM_CHAN * RING;
  localparam integer AGE_W = 6;
  localparam integer PUSH_W = $clog2(SUB_N + 1);
  localparam [CNT_W-1:0] LIMIT = MAX_SOF[CNT_W-1:0];
  localparam [CNT_W-1:0] FULL = NUM_SEG[CNT_W-1:0];
  localparam [AGE_W-1:0] AGE_FIRST = FIRST_WAIT[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_REST = REST_WAIT[AGE_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_FULL = NUM_SEG[LEVEL_W-1:0];
  localparam integer LAST_CHAN = NUM_CHAN - 1;
  localparam [`ORB_CHAN_W-1:0] CHAN_LAST = LAST_CHAN[`ORB_CHAN_W-1:0];

  // Channelized mode, never in a build of one channel
  wire                            chan_on = (NUM_CHAN > 1) && chan_en;

  // One ring of output segments per channel, with the frame context at starts and ends
  reg  [       ENTRIES*SUB_W-1:0] ring_seg_reg;
  reg  [      ENTRIES*DESC_W-1:0] ring_desc_reg;
  reg  [       ENTRIES*END_W-1:0] ring_end_reg;

  // Ring state of each channel
  reg  [     NUM_CHAN*RING_W-1:0] head_reg;
  reg  [     NUM_CHAN*RING_W-1:0] tail_reg;
  reg  [    NUM_CHAN*LEVEL_W-1:0] level_reg;
  reg  [    NUM_CHAN*LEVEL_W-1:0] starts_reg;
  reg  [    NUM_CHAN*LEVEL_W-1:0] ends_reg;
  reg  [      NUM_CHAN*AGE_W-1:0] age_reg;
  reg  [             LEVEL_W+1:0] sum_reg;

  // Channel read in this cycle, chosen in the cycle before
  reg  [         `ORB_CHAN_W-1:0] sel_reg;
  reg                             go_reg;
  reg                             part_reg;
  reg  [         `ORB_CHAN_W-1:0] last_reg;

  reg  [               SUB_W-1:0] peek                                 [0:NUM_SEG-1];
  reg  [              DESC_W-1:0] peek_desc                            [0:NUM_SEG-1];
  reg  [               REC_W-1:0] peek_rec                             [0:NUM_SEG-1];
  reg                             peek_ret                             [0:NUM_SEG-1];
  reg  [              RING_W-1:0] sel_head;
  reg  [             LEVEL_W-1:0] sel_level;
  reg  [               CNT_W-1:0] take;
  reg  [               CNT_W-1:0] take_starts;
  reg  [               CNT_W-1:0] take_ends;
  reg  [               CNT_W-1:0] split;
  reg  [               CNT_W-1:0] gap;
  reg                             gap_on;
  reg  [               CNT_W-1:0] starts;
  reg  [               CNT_W-1:0] ends;
  reg  [               CNT_W-1:0] lasts;
  reg  [              RING_W-1:0] wtail;
  reg  [               SUB_N-1:0] wr_hit                               [   0:RING-1];
  reg  [             ENTRIES-1:0] ring_we;
  reg  [          RING*SUB_W-1:0] ring_wseg;
  reg  [         RING*DESC_W-1:0] ring_wdesc;
  reg  [          RING*REC_W-1:0] ring_wrec;
  reg  [                RING-1:0] ring_wret;
  reg  [              PUSH_W-1:0] push_starts;
  reg  [              PUSH_W-1:0] push_ends;
  reg  [    NUM_CHAN*LEVEL_W-1:0] level_next;
  reg  [    NUM_CHAN*LEVEL_W-1:0] starts_next;
  reg  [    NUM_CHAN*LEVEL_W-1:0] ends_next;
  reg  [      NUM_CHAN*AGE_W-1:0] age_next;
  reg  [            NUM_CHAN-1:0] full_next;
  reg  [            NUM_CHAN-1:0] ready_next;
  reg  [         `ORB_CHAN_W-1:0] sel_next;
  reg                             go_next;
  reg                             part_next;
  reg  [  `ORB_SEG_W*NUM_SEG-1:0] pack_data;
  reg  [             NUM_SEG-1:0] pack_sop;
  reg  [             NUM_SEG-1:0] pack_eop;
  reg  [`ORB_EMPTY_W*NUM_SEG-1:0] pack_empty;
  reg  [             NUM_SEG-1:0] pack_err;
  reg  [             NUM_SEG-1:0] pack_dlast;
  reg  [           4*NUM_SEG-1:0] pack_dlast_pos;
  reg  [      MAX_SOF*DESC_W-1:0] pack_desc;
  reg  [       MAX_SOF*REC_W-1:0] pack_rec;
  reg  [             MAX_SOF-1:0] pack_ret;

  wire                            pop = adv && (take != {CNT_W{1'b0}});

  assign ring_level_next = level_next;
  assign ring_sum_next = sum_reg +
      (xa_push ? {{(LEVEL_W + 2 - OFF_W) {1'b0}}, xa_total} : {(LEVEL_W + 2) {1'b0}}) -
      (pop ? {{(LEVEL_W + 2 - CNT_W) {1'b0}}, take} : {(LEVEL_W + 2) {1'b0}});

  // Decode where each expanded segment lands in its channel's ring
  // Offsets within one expanded beat are distinct and the ring holds the whole beat, so at most
  // one segment hits each entry and the write data is an AND-OR of the hits.
  always @(*) begin : ring_write_decode
    integer n;
    integer e;
    integer c;
    reg [RING_W-1:0] index;
    reg [SLOT_W-1:0] slot;
    wtail = tail_reg[0+:RING_W];
    for (c = 1; c < NUM_CHAN; c = c + 1) begin
      if (xa_chan == c[`ORB_CHAN_W-1:0]) wtail = tail_reg[c*RING_W+:RING_W];
    end
    for (e = 0; e < RING; e = e + 1) begin
      wr_hit[e] = {SUB_N{1'b0}};
    end
    for (n = 0; n < SUB_N; n = n + 1) begin
      index = wtail + xa_sub_off[n*OFF_W+:RING_W];
      for (e = 0; e < RING; e = e + 1) begin
        wr_hit[e][n] = xa_sub_on[n] && index == e[RING_W-1:0];
      end
    end
    ring_wseg  = {RING * SUB_W{1'b0}};
    ring_wdesc = {RING * DESC_W{1'b0}};
    ring_wrec  = {RING * REC_W{1'b0}};
    ring_wret  = {RING{1'b0}};
    for (e = 0; e < RING; e = e + 1) begin
      for (n = 0; n < SUB_N; n = n + 1) begin
        if (wr_hit[e][n]) begin
          ring_wseg[e*SUB_W+:SUB_W] = ring_wseg[e*SUB_W+:SUB_W] | xa_sub[n*SUB_W+:SUB_W];
        end
      end
      slot = ring_wseg[e*SUB_W+128+12+:SLOT_W];
      ring_wdesc[e*DESC_W+:DESC_W] = xa_desc[slot*DESC_W+:DESC_W];
      slot = ring_wseg[e*SUB_W+128+12+SLOT_W+:SLOT_W];
      ring_wrec[e*REC_W+:REC_W] = xa_rec[slot*REC_W+:REC_W];
      ring_wret[e] = xa_ret[slot];
    end
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      for (e = 0; e < RING; e = e + 1) begin
        ring_we[c*RING+e] = xa_push && (NUM_CHAN == 1 || xa_chan == c[`ORB_CHAN_W-1:0]) &&
            (wr_hit[e] != {SUB_N{1'b0}});
      end
    end
  end

  // Count the starts and ends that the expanded beat brings
  always @(*) begin : push_count
    integer n;
    push_starts = {PUSH_W{1'b0}};
    push_ends   = {PUSH_W{1'b0}};
    for (n = 0; n < SUB_N; n = n + 1) begin
      push_starts = push_starts + {{(PUSH_W - 1) {1'b0}}, xa_sub_on[n] && xa_sub[n*SUB_W+128]};
      push_ends   = push_ends + {{(PUSH_W - 1) {1'b0}}, xa_sub_on[n] && xa_sub[n*SUB_W+129]};
    end
  end

  // Append the expanded beat at the tail
  // The write side ignores the back advance, so the expander keeps filling the ring while the
  // output holds, and only the read side follows the advance.
  always @(posedge clk) begin : ring_write
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (ring_we[e]) begin
        ring_seg_reg[e*SUB_W+:SUB_W] <= ring_wseg[(e%RING)*SUB_W+:SUB_W];
        ring_desc_reg[e*DESC_W+:DESC_W] <= ring_wdesc[(e%RING)*DESC_W+:DESC_W];
        ring_end_reg[e*END_W+:END_W] <= {ring_wret[e%RING], ring_wrec[(e%RING)*REC_W+:REC_W]};
      end
    end
  end

  // Take the longest prefix that ends a beat or a frame within the limits
  // In the channelized mode a carry that is not a full beat leaves only once its wait is over.
  // It then also takes the start of an open frame, placed at the top of the beat with idle
  // segments before it, so that the frame runs on into the channel's next beat.
  always @(*) begin : prefix_take
    integer j;
    reg [`ORB_CHAN_W+RING_W-1:0] widx;
    reg open_start;
    reg prev_end;
    reg last_end;
    sel_head  = head_reg[0+:RING_W];
    sel_level = level_reg[0+:LEVEL_W];
    for (j = 1; j < NUM_CHAN; j = j + 1) begin
      if (sel_reg == j[`ORB_CHAN_W-1:0]) begin
        sel_head  = head_reg[j*RING_W+:RING_W];
        sel_level = level_reg[j*LEVEL_W+:LEVEL_W];
      end
    end
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      widx = {sel_reg, sel_head + j[RING_W-1:0]};
      peek[j] = ring_seg_reg[widx*SUB_W+:SUB_W];
      peek_desc[j] = ring_desc_reg[widx*DESC_W+:DESC_W];
      {peek_ret[j], peek_rec[j]} = ring_end_reg[widx*END_W+:END_W];
    end
    take        = {CNT_W{1'b0}};
    take_starts = {CNT_W{1'b0}};
    take_ends   = {CNT_W{1'b0}};
    starts      = {CNT_W{1'b0}};
    ends        = {CNT_W{1'b0}};
    lasts       = {CNT_W{1'b0}};
    open_start  = 1'b0;
    prev_end    = 1'b1;
    last_end    = 1'b0;
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      starts = starts + {{(CNT_W - 1) {1'b0}}, peek[j][128]};
      ends   = ends + {{(CNT_W - 1) {1'b0}}, peek[j][129]};
      lasts  = lasts + {{(CNT_W - 1) {1'b0}}, peek[j][135]};
      if (j < sel_level && starts <= LIMIT && ends <= LIMIT && lasts <= LIMIT &&
          (j == NUM_SEG - 1 || peek[j][129])) begin
        take = j[CNT_W-1:0] + 1'b1;
        take_starts = starts;
        take_ends = ends;
      end
      if (j < sel_level) begin
        if (prev_end) open_start = peek[j][128];
        prev_end = peek[j][129];
        last_end = peek[j][129];
      end
    end
    if (!go_reg) begin
      take        = {CNT_W{1'b0}};
      take_starts = {CNT_W{1'b0}};
      take_ends   = {CNT_W{1'b0}};
    end

    // Take the whole carry when only an open frame's start would stay
    split  = take;
    gap    = {CNT_W{1'b0}};
    gap_on = 1'b0;
    if (chan_on && go_reg && part_reg && sel_level < LEVEL_FULL && sel_level != 0 && open_start &&
        !last_end) begin
      starts = {CNT_W{1'b0}};
      ends   = {CNT_W{1'b0}};
      lasts  = {CNT_W{1'b0}};
      for (j = 0; j < NUM_SEG; j = j + 1) begin
        if (j < sel_level) begin
          starts = starts + {{(CNT_W - 1) {1'b0}}, peek[j][128]};
          ends   = ends + {{(CNT_W - 1) {1'b0}}, peek[j][129]};
          lasts  = lasts + {{(CNT_W - 1) {1'b0}}, peek[j][135]};
        end
      end
      if (starts <= LIMIT && ends <= LIMIT && lasts <= LIMIT) begin
        gap_on      = 1'b1;
        take        = sel_level[CNT_W-1:0];
        take_starts = starts;
        take_ends   = ends;
        gap         = FULL - sel_level[CNT_W-1:0];
      end
    end
  end

  // Ring state, waits and the choice of the next channel
  // The next cycle's channel is chosen here from the state after this cycle, so the read never
  // waits for a choice. A carry that is not a full beat becomes ready when its wait is over and
  // it holds a frame start or end.
  always @(*) begin : next_state
    integer c;
    integer k;
    reg [LEVEL_W-1:0] add;
    reg [LEVEL_W-1:0] sub;
    reg [LEVEL_W-1:0] add_starts;
    reg [LEVEL_W-1:0] sub_starts;
    reg [LEVEL_W-1:0] add_ends;
    reg [LEVEL_W-1:0] sub_ends;
    reg [AGE_W-1:0] age;
    reg pushed;
    reg popped;
    reg found;
    reg [`ORB_CHAN_W-1:0] turn;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      pushed = xa_push && (NUM_CHAN == 1 || xa_chan == c[`ORB_CHAN_W-1:0]);
      popped = pop && (NUM_CHAN == 1 || sel_reg == c[`ORB_CHAN_W-1:0]);
      add = pushed ? {{(LEVEL_W - OFF_W) {1'b0}}, xa_total} : {LEVEL_W{1'b0}};
      sub = popped ? {{(LEVEL_W - CNT_W) {1'b0}}, take} : {LEVEL_W{1'b0}};
      add_starts = pushed ? {{(LEVEL_W - PUSH_W) {1'b0}}, push_starts} : {LEVEL_W{1'b0}};
      sub_starts = popped ? {{(LEVEL_W - CNT_W) {1'b0}}, take_starts} : {LEVEL_W{1'b0}};
      add_ends = pushed ? {{(LEVEL_W - PUSH_W) {1'b0}}, push_ends} : {LEVEL_W{1'b0}};
      sub_ends = popped ? {{(LEVEL_W - CNT_W) {1'b0}}, take_ends} : {LEVEL_W{1'b0}};
      level_next[c*LEVEL_W+:LEVEL_W] = level_reg[c*LEVEL_W+:LEVEL_W] + add - sub;
      starts_next[c*LEVEL_W+:LEVEL_W] = starts_reg[c*LEVEL_W+:LEVEL_W] + add_starts - sub_starts;
      ends_next[c*LEVEL_W+:LEVEL_W] = ends_reg[c*LEVEL_W+:LEVEL_W] + add_ends - sub_ends;

      // Restart the wait for a new carry
      age = age_reg[c*AGE_W+:AGE_W];
      if (level_next[c*LEVEL_W+:LEVEL_W] == {LEVEL_W{1'b0}} || (popped && !part_reg)) begin
        age = {AGE_W{1'b0}};
      end else if (age != {AGE_W{1'b1}}) begin
        age = age + 1'b1;
      end
      age_next[c*AGE_W+:AGE_W] = age;

      full_next[c] = level_next[c*LEVEL_W+:LEVEL_W] >= LEVEL_FULL;
      if (starts_next[c*LEVEL_W+:LEVEL_W] != {LEVEL_W{1'b0}}) begin
        ready_next[c] = full_next[c] || age >= AGE_FIRST;
      end else begin
        ready_next[c] = full_next[c] ||
            (age >= AGE_REST && ends_next[c*LEVEL_W+:LEVEL_W] != {LEVEL_W{1'b0}});
      end
    end

    // Pick the next ready channel after the last one picked
    sel_next = {`ORB_CHAN_W{1'b0}};
    found = 1'b0;
    turn = last_reg;
    for (k = 0; k < NUM_CHAN; k = k + 1) begin
      turn = (turn == CHAN_LAST) ? {`ORB_CHAN_W{1'b0}} : turn + 1'b1;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (!found && ready_next[c] && turn == c[`ORB_CHAN_W-1:0]) begin
          sel_next = turn;
          found = 1'b1;
        end
      end
    end
    go_next   = found;
    part_next = 1'b0;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (sel_next == c[`ORB_CHAN_W-1:0]) part_next = !full_next[c];
    end

    // Read channel 0 at every cycle in the base mode
    if (!chan_on) begin
      sel_next  = {`ORB_CHAN_W{1'b0}};
      go_next   = 1'b1;
      part_next = 1'b1;
    end
  end

  always @(posedge clk) begin : ring_state
    integer c;
    if (rst) begin
      head_reg   <= {NUM_CHAN * RING_W{1'b0}};
      tail_reg   <= {NUM_CHAN * RING_W{1'b0}};
      level_reg  <= {NUM_CHAN * LEVEL_W{1'b0}};
      starts_reg <= {NUM_CHAN * LEVEL_W{1'b0}};
      ends_reg   <= {NUM_CHAN * LEVEL_W{1'b0}};
      age_reg    <= {NUM_CHAN * AGE_W{1'b0}};
      sum_reg    <= {(LEVEL_W + 2) {1'b0}};
      sel_reg    <= {`ORB_CHAN_W{1'b0}};
      go_reg     <= 1'b0;
      part_reg   <= 1'b0;
      last_reg   <= {`ORB_CHAN_W{1'b0}};
    end else begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (xa_push && (NUM_CHAN == 1 || xa_chan == c[`ORB_CHAN_W-1:0])) begin
          tail_reg[c*RING_W+:RING_W] <= tail_reg[c*RING_W+:RING_W] + xa_total[RING_W-1:0];
        end
        if (pop && (NUM_CHAN == 1 || sel_reg == c[`ORB_CHAN_W-1:0])) begin
          head_reg[c*RING_W+:RING_W] <= head_reg[c*RING_W+:RING_W] + take[RING_W-1:0];
        end
      end
      level_reg  <= level_next;
      starts_reg <= starts_next;
      ends_reg   <= ends_next;
      age_reg    <= age_next;
      sum_reg    <= ring_sum_next;
      sel_reg    <= sel_next;
      go_reg     <= go_next;
      part_reg   <= part_next;
      if (go_next) last_reg <= sel_next;
    end
  end

  // Build the output beat and its slot arrays
  always @(*) begin : beat_build
    integer j;
    integer k;
    integer n;
    integer g;
    // Only the segment fields of the picked entry are placed, its slots are not
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUB_W-1:0] src;
    /* verilator lint_on UNUSEDSIGNAL */
    reg on;
    pack_data = {`ORB_SEG_W * NUM_SEG{1'b0}};
    pack_sop = {NUM_SEG{1'b0}};
    pack_eop = {NUM_SEG{1'b0}};
    pack_empty = {`ORB_EMPTY_W * NUM_SEG{1'b0}};
    pack_err = {NUM_SEG{1'b0}};
    pack_dlast = {NUM_SEG{1'b0}};
    pack_dlast_pos = {4 * NUM_SEG{1'b0}};
    pack_desc = {MAX_SOF * DESC_W{1'b0}};
    pack_rec = {MAX_SOF * REC_W{1'b0}};
    pack_ret = {MAX_SOF{1'b0}};
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      src = peek[j];
      on  = j < take;
      if (gap_on && j >= split) begin
        on = j >= {{(32 - CNT_W) {1'b0}}, split} + {{(32 - CNT_W) {1'b0}}, gap};
        for (g = 1; g < NUM_SEG; g = g + 1) begin
          if (gap == g[CNT_W-1:0] && j >= g) src = peek[j-g];
        end
      end
      pack_data[128*j+:128] = src[127:0];
      if (on) begin
        pack_sop[j] = src[128];
        pack_eop[j] = src[129];
        pack_empty[4*j+:4] = src[133:130];
        pack_err[j] = src[134];
        pack_dlast[j] = src[135];
        pack_dlast_pos[4*j+:4] = src[139:136];
      end
    end
    k = 0;
    n = 0;
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      if (j < take) begin
        if (peek[j][128] && k < MAX_SOF) begin
          pack_desc[k*DESC_W+:DESC_W] = peek_desc[j];
          k = k + 1;
        end
        if (peek[j][129] && n < MAX_SOF) begin
          pack_rec[n*REC_W+:REC_W] = peek_rec[j];
          pack_ret[n] = peek_ret[j];
          n = n + 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_chan  <= {`ORB_CHAN_W{1'b0}};
      out_sop   <= {NUM_SEG{1'b0}};
      out_eop   <= {NUM_SEG{1'b0}};
      out_err   <= {NUM_SEG{1'b0}};
      out_dlast <= {NUM_SEG{1'b0}};
      out_ret   <= {MAX_SOF{1'b0}};
    end else if (adv) begin
      out_valid <= take != {CNT_W{1'b0}};
      out_chan  <= sel_reg;
      out_sop   <= pack_sop;
      out_eop   <= pack_eop;
      out_err   <= pack_err;
      out_dlast <= pack_dlast;
      out_ret   <= pack_ret;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data      <= pack_data;
      out_empty     <= pack_empty;
      out_dlast_pos <= pack_dlast_pos;
      out_desc      <= pack_desc;
      out_rec       <= pack_rec;
    end
  end

endmodule
