// Egress expander input and SL scan

`include "orb_macsec_defs.vh"

module orb_etx_scan #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_CHAN = 1,
    parameter integer OFF_W    = 6,
    parameter integer SLOT_W  = 1,
    parameter integer RUN_W   = 4
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            chan_en,
    output wire                            front_adv,
    output wire                            front_adv_next,
    input  wire                            in_valid,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    input  wire [             NUM_SEG-1:0] in_live,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [           MAX_SOF*7-1:0] in_sof_len,
    input  wire                            mid_adv_next,
    output reg  [         `ORB_CHAN_W-1:0] head_chan,
    output reg                             a_valid,
    output reg  [         `ORB_CHAN_W-1:0] a_chan,
    output reg  [  `ORB_SEG_W*NUM_SEG-1:0] a_data,
    output reg  [             NUM_SEG-1:0] a_sop,
    output reg  [             NUM_SEG-1:0] a_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] a_empty,
    output reg  [             NUM_SEG-1:0] a_err,
    output reg  [             NUM_SEG-1:0] a_live,
    output reg  [ MAX_SOF*`ORB_DESC_W-1:0] a_desc,
    output reg  [         MAX_SOF*128-1:0] a_tag,
    output reg  [             NUM_SEG-1:0] a_start,
    output reg  [             NUM_SEG-1:0] a_new,
    output reg  [      NUM_SEG*SLOT_W-1:0] a_slot,
    output reg  [      NUM_SEG*SLOT_W-1:0] a_end,
    output reg  [             NUM_SEG-1:0] a_sec,
    output reg  [             NUM_SEG-1:0] a_long,
    output reg  [             NUM_SEG-1:0] a_drop,
    output reg  [       NUM_SEG*RUN_W-1:0] a_run,
    output reg  [           2*NUM_SEG-1:0] a_cnt,
    output reg  [       NUM_SEG*OFF_W-1:0] a_pre,
    output reg  [               OFF_W-1:0] a_total
);

  localparam integer BUF_DEPTH = (NUM_SEG > 2) ? 4 : 5;
  localparam integer PTR_W = $clog2(BUF_DEPTH);
  localparam integer COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] DEPTH = BUF_DEPTH[COUNT_W-1:0];
  localparam integer LOOK = (NUM_SEG + 2) / NUM_SEG;
  localparam integer FLAT = (LOOK + 1) * NUM_SEG;
  localparam integer LANE_W = `ORB_SEG_W + 4 + `ORB_EMPTY_W;
  localparam integer DESC_ALL_W = MAX_SOF * `ORB_DESC_W;
  localparam integer LEN_ALL_W = MAX_SOF * 7;
  localparam integer SIDE_W = DESC_ALL_W + LEN_ALL_W + `ORB_CHAN_W;
  localparam integer ENTRY_W = NUM_SEG * LANE_W + SIDE_W;
  localparam integer COPIES = NUM_SEG + 1;

  // Channelized mode, never in a build of one channel
  wire chan_on = (NUM_CHAN > 1) && chan_en;

  // Input buffer, one load enable per entry and lane
  reg [BUF_DEPTH*ENTRY_W-1:0] buf_reg;
  wire [BUF_DEPTH*COPIES-1:0] load_copy;
  reg [PTR_W-1:0] buf_wr_reg;
  reg [PTR_W-1:0] buf_rd_reg;
  reg [COUNT_W-1:0] buf_count_reg;
  reg front_adv_reg;

  // Middle advance, one copy per lane
  wire [COPIES-1:0] mid_adv_copy;

  // Frame kind of the open frame of each channel, and of the head beat's
  // channel one cycle ahead
  reg [NUM_CHAN-1:0] scan_sec_reg;
  reg [NUM_CHAN-1:0] scan_long_reg;
  reg [NUM_CHAN-1:0] scan_drop_reg;
  reg head_sec_reg;
  reg head_long_reg;
  reg head_drop_reg;

  reg [ENTRY_W-1:0] in_entry;
  reg [ENTRY_W-1:0] look_entry[0:LOOK];
  reg [FLAT-1:0] flat_eop;
  reg [FLAT-1:0] flat_present;
  reg [FLAT*`ORB_EMPTY_W-1:0] flat_empty;
  reg [`ORB_SEG_W*NUM_SEG-1:0] head_data;
  reg [NUM_SEG-1:0] head_sop;
  reg [NUM_SEG-1:0] head_eop;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] head_empty;
  reg [NUM_SEG-1:0] head_err;
  reg [NUM_SEG-1:0] head_live;
  reg [DESC_ALL_W-1:0] head_desc;
  reg [LEN_ALL_W-1:0] head_len;
  reg [`ORB_CHAN_W-1:0] in_chan_own;
  reg [`ORB_CHAN_W-1:0] next_head_chan;

  reg [DESC_ALL_W-1:0] desc_sl;
  reg [MAX_SOF*128-1:0] slot_tag;
  reg sl_stall;
  reg [NUM_SEG-1:0] seg_start;
  reg [NUM_SEG-1:0] seg_new;
  reg [NUM_SEG*SLOT_W-1:0] seg_slot;
  reg [NUM_SEG*SLOT_W-1:0] seg_end;
  reg [NUM_SEG-1:0] seg_sec;
  reg [NUM_SEG-1:0] seg_long;
  reg [NUM_SEG-1:0] seg_drop;
  reg [NUM_SEG*RUN_W-1:0] seg_run;
  reg [2*NUM_SEG-1:0] seg_cnt;
  reg [NUM_SEG*OFF_W-1:0] seg_pre;
  reg [OFF_W-1:0] total;
  reg next_sec;
  reg next_long;
  reg next_drop;

  // Only the SecTAG fields of the descriptor copy are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`ORB_DESC_W-1:0] sd;
  reg [`ORB_DESC_W-1:0] kd;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [127:0] stag;
  reg [7:0] tci;
  reg [5:0] sl;
  reg [6:0] seclen;
  reg found;
  reg known;
  reg [1:0] cnt;

  wire head_ok = buf_count_reg != {COUNT_W{1'b0}};
  wire fire = mid_adv_copy[NUM_SEG] && head_ok && !sl_stall;
  wire buf_write = front_adv_reg && in_valid && (in_live != {NUM_SEG{1'b0}});
  wire [COUNT_W-1:0] buf_room_used = buf_count_reg + {{PTR_W{1'b0}}, buf_write};
  wire [COUNT_W-1:0] buf_count_next = buf_room_used - {{PTR_W{1'b0}}, fire};
  wire [PTR_W-1:0] buf_wr_next;

  function automatic [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [PTR_W-1:0] step;
    reg [COUNT_W-1:0] sum;
    begin
      sum = {1'b0, ptr} + {1'b0, step};
      if (sum >= DEPTH) sum = sum - DEPTH;
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  // Front advance from the room left before this cycle's read
  // The read of this cycle is left out so that the next-cycle value comes from registers through
  // one adder, at the cost of one buffer entry.
  assign front_adv_next = buf_room_used < DEPTH;
  assign front_adv = front_adv_reg;
  assign buf_wr_next = buf_write ? ptr_add(buf_wr_reg, 1) : buf_wr_reg;

  always @(posedge clk) begin
    if (rst) begin
      buf_wr_reg    <= {PTR_W{1'b0}};
      buf_rd_reg    <= {PTR_W{1'b0}};
      buf_count_reg <= {COUNT_W{1'b0}};
      front_adv_reg <= 1'b0;
    end else begin
      buf_wr_reg    <= buf_wr_next;
      buf_count_reg <= buf_count_next;
      front_adv_reg <= front_adv_next;
      if (fire) buf_rd_reg <= ptr_add(buf_rd_reg, 1);
    end
  end

  // Copy the middle advance for each lane
  orb_copy_reg #(
      .COPIES(COPIES),
      .RESET (1)
  ) mid_adv_copies (
      .clk(clk),
      .rst(rst),
      .d  (mid_adv_next),
      .q  (mid_adv_copy)
  );

  // Load the free entry on every front advance
  // The entry at the write pointer is free whenever the front advances, so a beat that is not
  // valid may be written there and is simply not counted. Each lane has its own copy of the
  // load enable of every entry.
  genvar entry;
  generate
    for (entry = 0; entry < BUF_DEPTH; entry = entry + 1) begin : gen_load
      localparam [PTR_W-1:0] INDEX = entry;

      wire load_next = front_adv_next && buf_wr_next == INDEX;

      orb_copy_reg #(
          .COPIES(COPIES),
          .RESET (1)
      ) load_copies (
          .clk(clk),
          .rst(rst),
          .d  (load_next),
          .q  (load_copy[entry*COPIES+:COPIES])
      );
    end
  endgenerate

  always @(*) begin : entry_pack
    integer i;
    in_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      in_entry[i*LANE_W+:LANE_W] = {
        in_data[`ORB_SEG_W*i+:`ORB_SEG_W],
        in_sop[i],
        in_eop[i],
        in_err[i],
        in_live[i],
        in_empty[`ORB_EMPTY_W*i+:`ORB_EMPTY_W]
      };
    end
    in_chan_own = chan_on ? in_chan : {`ORB_CHAN_W{1'b0}};
    in_entry[NUM_SEG*LANE_W+:SIDE_W] = {in_chan_own, in_sof_len, in_desc};
  end

  always @(posedge clk) begin : buffer_write
    integer e;
    integer i;
    for (e = 0; e < BUF_DEPTH; e = e + 1) begin
      for (i = 0; i < NUM_SEG; i = i + 1) begin
        if (load_copy[e*COPIES+i]) begin
          buf_reg[e*ENTRY_W+i*LANE_W+:LANE_W] <= in_entry[i*LANE_W+:LANE_W];
        end
      end
      if (load_copy[e*COPIES+NUM_SEG]) begin
        buf_reg[e*ENTRY_W+NUM_SEG*LANE_W+:SIDE_W] <= in_entry[NUM_SEG*LANE_W+:SIDE_W];
      end
    end
  end

  // Head beat and lookahead window
  always @(*) begin : look_window
    integer i;
    integer k;
    reg [PTR_W-1:0] index;
    for (k = 0; k <= LOOK; k = k + 1) begin
      index = ptr_add(buf_rd_reg, k[PTR_W-1:0]);
      look_entry[k] = buf_reg[index*ENTRY_W+:ENTRY_W];
    end
    {head_chan, head_len, head_desc} = look_entry[0][NUM_SEG*LANE_W+:SIDE_W];
    if (!chan_on) head_chan = {`ORB_CHAN_W{1'b0}};
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      {head_data[`ORB_SEG_W*i+:`ORB_SEG_W], head_sop[i], head_eop[i], head_err[i], head_live[i],
       head_empty[`ORB_EMPTY_W*i+:`ORB_EMPTY_W]} = look_entry[0][i*LANE_W+:LANE_W];
    end
    for (k = 0; k <= LOOK; k = k + 1) begin
      for (i = 0; i < NUM_SEG; i = i + 1) begin
        flat_present[k*NUM_SEG+i] = buf_count_reg > k[COUNT_W-1:0];
        flat_eop[k*NUM_SEG+i] = look_entry[k][i*LANE_W+`ORB_EMPTY_W+2] &&
            look_entry[k][i*LANE_W+`ORB_EMPTY_W];
        flat_empty[(k*NUM_SEG+i)*4+:4] = look_entry[k][i*LANE_W+:`ORB_EMPTY_W];
      end
    end
  end

  // Find each start, its SL and its SecTAG
  always @(*) begin : start_scan
    integer sslot;
    integer i;
    integer b;
    integer k;
    desc_sl = head_desc;
    slot_tag = {MAX_SOF * 128{1'b0}};
    sl_stall = 1'b0;
    sslot = 0;
    sd = {`ORB_DESC_W{1'b0}};
    stag = 128'd0;
    tci = 8'd0;
    sl = 6'd0;
    found = 1'b0;
    known = 1'b0;
    seclen = 7'd0;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (head_sop[i] && head_live[i] && sslot < MAX_SOF) begin
        sd = head_desc[sslot*`ORB_DESC_W+:`ORB_DESC_W];
        found = 1'b0;
        known = 1'b0;
        seclen = 7'd0;
        for (k = 0; k < 4; k = k + 1) begin
          if (!found && flat_present[i+k]) begin
            if (flat_eop[i+k]) begin
              found  = 1'b1;
              known  = 1'b1;
              seclen = 7'd16 * k[6:0] + 7'd4 - {3'd0, flat_empty[(i+k)*4+:4]};
            end else if (k == 3) begin
              known = 1'b1;
            end
          end
        end
        // Take the length from the input stage in the channelized mode
        if (chan_on) begin
          found  = head_len[sslot*7+:7] < 7'd64;
          known  = 1'b1;
          seclen = head_len[sslot*7+:7] - 7'd12;
        end
        sl = (found && seclen < 7'd48) ? seclen[5:0] : 6'd0;
        if (sd[`ORB_D_GCM_EN] && !known) sl_stall = 1'b1;
        if (!sd[`ORB_D_GCM_EN]) sl = 6'd0;
        sd[`ORB_D_SL] = sl;
        desc_sl[sslot*`ORB_DESC_W+:`ORB_DESC_W] = sd;
        tci = {
          1'b0,
          sd[`ORB_D_ES],
          sd[`ORB_D_TAG_LONG],
          sd[`ORB_D_SCB],
          sd[`ORB_D_CONF],
          sd[`ORB_D_CONF],
          sd[`ORB_D_AN]
        };
        stag = {8'h88, 8'hE5, tci, 2'b00, sl, sd[101+:32], sd[`ORB_D_SCI]};
        for (b = 0; b < 16; b = b + 1) begin
          slot_tag[sslot*128+8*b+:8] = stag[127-8*b-:8];
        end
        sslot = sslot + 1;
      end
    end
  end

  // Give every segment its frame kind, slots and output count
  always @(*) begin : segment_plan
    integer slot;
    integer ends;
    integer i;
    reg [SLOT_W-1:0] slot_index;
    reg [RUN_W-1:0] run;
    reg [OFF_W-1:0] pre;
    reg started;
    reg f_sec;
    reg f_long;
    reg f_drop;
    slot = 0;
    ends = 0;
    slot_index = {SLOT_W{1'b0}};
    run = {RUN_W{1'b0}};
    pre = {OFF_W{1'b0}};
    started = 1'b0;
    f_sec = head_sec_reg;
    f_long = head_long_reg;
    f_drop = head_drop_reg;
    kd = {`ORB_DESC_W{1'b0}};
    cnt = 2'd0;
    seg_start = {NUM_SEG{1'b0}};
    seg_new = {NUM_SEG{1'b0}};
    seg_slot = {NUM_SEG * SLOT_W{1'b0}};
    seg_end = {NUM_SEG * SLOT_W{1'b0}};
    seg_sec = {NUM_SEG{1'b0}};
    seg_long = {NUM_SEG{1'b0}};
    seg_drop = {NUM_SEG{1'b0}};
    seg_run = {NUM_SEG * RUN_W{1'b0}};
    seg_cnt = {2 * NUM_SEG{1'b0}};
    seg_pre = {NUM_SEG * OFF_W{1'b0}};
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (head_sop[i] && head_live[i] && slot < MAX_SOF) begin
        kd = head_desc[slot*`ORB_DESC_W+:`ORB_DESC_W];
        f_sec = kd[`ORB_D_GCM_EN];
        f_long = kd[`ORB_D_TAG_LONG];
        f_drop = kd[`ORB_D_OUTCOME] == `ORB_ETX_DROP_RULE ||
            kd[`ORB_D_OUTCOME] == `ORB_ETX_DROP_NOSA ||
            kd[`ORB_D_OUTCOME] == `ORB_ETX_DROP_EXHAUSTED;
        slot_index = slot[SLOT_W-1:0];
        seg_start[i] = 1'b1;
        started = 1'b1;
        run = {RUN_W{1'b0}};
        slot = slot + 1;
      end
      if (head_live[i]) run = run + 1'b1;

      // Count the output segments of this one
      cnt = 2'd0;
      if (head_live[i] && !f_drop) begin
        if (!f_sec) begin
          cnt = 2'd1;
        end else if (f_long) begin
          cnt = 2'd1 + {1'b0, head_sop[i]} + {1'b0, head_eop[i]};
        end else if (head_eop[i]) begin
          cnt = (head_empty[4*i+:4] < 4'd8) ? 2'd3 : 2'd2;
        end else begin
          cnt = 2'd1;
        end
      end

      seg_new[i] = started;
      seg_slot[i*SLOT_W+:SLOT_W] = slot_index;
      seg_end[i*SLOT_W+:SLOT_W] = ends[SLOT_W-1:0];
      seg_sec[i] = f_sec;
      seg_long[i] = f_long;
      seg_drop[i] = f_drop;
      seg_run[i*RUN_W+:RUN_W] = run;
      seg_cnt[2*i+:2] = cnt;
      seg_pre[i*OFF_W+:OFF_W] = pre;
      pre = pre + {{(OFF_W - 2) {1'b0}}, cnt};
      if (head_live[i] && head_eop[i]) ends = ends + 1;
    end
    total = pre;
    next_sec = f_sec;
    next_long = f_long;
    next_drop = f_drop;
  end

  // Find the channel of the next cycle's head beat
  // The context of that channel is selected here, a cycle early, so that the plan of a beat
  // starts from a register. A head beat of the channel just scanned takes the new context.
  always @(*) begin : next_head
    reg [PTR_W-1:0] index;
    index = fire ? ptr_add(buf_rd_reg, 1) : buf_rd_reg;
    next_head_chan = buf_reg[index*ENTRY_W+ENTRY_W-`ORB_CHAN_W+:`ORB_CHAN_W];
    if (front_adv_reg && buf_wr_reg == index) next_head_chan = in_chan_own;
    if (!chan_on) next_head_chan = {`ORB_CHAN_W{1'b0}};
  end

  always @(posedge clk) begin : scan_context
    integer c;
    if (rst) begin
      scan_sec_reg  <= {NUM_CHAN{1'b0}};
      scan_long_reg <= {NUM_CHAN{1'b0}};
      scan_drop_reg <= {NUM_CHAN{1'b0}};
      head_sec_reg  <= 1'b0;
      head_long_reg <= 1'b0;
      head_drop_reg <= 1'b0;
    end else begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (fire && head_chan == c[`ORB_CHAN_W-1:0]) begin
          scan_sec_reg[c]  <= next_sec;
          scan_long_reg[c] <= next_long;
          scan_drop_reg[c] <= next_drop;
        end
        if (next_head_chan == c[`ORB_CHAN_W-1:0]) begin
          if (fire && head_chan == c[`ORB_CHAN_W-1:0]) begin
            head_sec_reg  <= next_sec;
            head_long_reg <= next_long;
            head_drop_reg <= next_drop;
          end else begin
            head_sec_reg  <= scan_sec_reg[c];
            head_long_reg <= scan_long_reg[c];
            head_drop_reg <= scan_drop_reg[c];
          end
        end
      end
    end
  end

  // Scanned beat register
  always @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
    end else if (mid_adv_copy[NUM_SEG]) begin
      a_valid <= head_ok && !sl_stall;
    end
  end

  // Frame marks of each lane, cleared while the buffer entry at the head has
  // never been written
  always @(posedge clk) begin : scanned_marks
    integer i;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (rst) begin
        a_sop[i] <= 1'b0;
        a_eop[i] <= 1'b0;
        a_err[i] <= 1'b0;
      end else if (mid_adv_copy[i]) begin
        a_sop[i] <= head_ok && head_sop[i];
        a_eop[i] <= head_ok && head_eop[i];
        a_err[i] <= head_ok && head_err[i];
      end
    end
  end

  always @(posedge clk) begin : scanned_lanes
    integer i;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (mid_adv_copy[i]) begin
        a_data[`ORB_SEG_W*i+:`ORB_SEG_W] <= head_data[`ORB_SEG_W*i+:`ORB_SEG_W];
        a_empty[`ORB_EMPTY_W*i+:`ORB_EMPTY_W] <= head_empty[`ORB_EMPTY_W*i+:`ORB_EMPTY_W];
        a_live[i] <= head_live[i];
        a_start[i] <= seg_start[i];
        a_new[i] <= seg_new[i];
        a_slot[i*SLOT_W+:SLOT_W] <= seg_slot[i*SLOT_W+:SLOT_W];
        a_end[i*SLOT_W+:SLOT_W] <= seg_end[i*SLOT_W+:SLOT_W];
        a_sec[i] <= seg_sec[i];
        a_long[i] <= seg_long[i];
        a_drop[i] <= seg_drop[i];
        a_run[i*RUN_W+:RUN_W] <= seg_run[i*RUN_W+:RUN_W];
        a_cnt[2*i+:2] <= seg_cnt[2*i+:2];
        a_pre[i*OFF_W+:OFF_W] <= seg_pre[i*OFF_W+:OFF_W];
      end
    end
  end

  always @(posedge clk) begin
    if (mid_adv_copy[NUM_SEG]) begin
      a_chan  <= head_chan;
      a_desc  <= desc_sl;
      a_tag   <= slot_tag;
      a_total <= total;
    end
  end

endmodule
