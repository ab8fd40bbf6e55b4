// Egress output packer

`include "orb_macsec_defs.vh"

module orb_etx_pack #(
    parameter integer NUM_SEG = 8,
    parameter integer MAX_SOF = 2,
    parameter integer SUB_N   = 3 * NUM_SEG,
    parameter integer OFF_W   = 6,
    parameter integer SLOT_W  = 1,
    parameter integer SUB_W   = 128 + 12 + 2 * SLOT_W,
    parameter integer RING    = 32,
    parameter integer LEVEL_W = 6
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            xa_push,
    input  wire [               OFF_W-1:0] xa_total,
    input  wire [               SUB_N-1:0] xa_sub_on,
    input  wire [         SUB_N*OFF_W-1:0] xa_sub_off,
    input  wire [         SUB_N*SUB_W-1:0] xa_sub,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] xa_desc,
    input  wire [  MAX_SOF*`ORB_REC_W-1:0] xa_rec,
    input  wire [             MAX_SOF-1:0] xa_ret,
    output wire [             LEVEL_W-1:0] ring_level_next,
    input  wire                            adv,
    output reg                             out_valid,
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
  localparam [CNT_W-1:0] LIMIT = MAX_SOF[CNT_W-1:0];

  // Ring of output segments, with the frame context at starts and ends
  reg  [          RING*SUB_W-1:0] ring_seg_reg;
  reg  [         RING*DESC_W-1:0] ring_desc_reg;
  reg  [          RING*REC_W-1:0] ring_rec_reg;
  reg  [                RING-1:0] ring_ret_reg;
  reg  [              RING_W-1:0] head_reg;
  reg  [              RING_W-1:0] tail_reg;
  reg  [             LEVEL_W-1:0] level_reg;

  reg  [               SUB_W-1:0] peek                                 [0:NUM_SEG-1];
  reg  [              DESC_W-1:0] peek_desc                            [0:NUM_SEG-1];
  reg  [               REC_W-1:0] peek_rec                             [0:NUM_SEG-1];
  reg                             peek_ret                             [0:NUM_SEG-1];
  reg  [               CNT_W-1:0] take;
  reg  [               CNT_W-1:0] starts;
  reg  [               CNT_W-1:0] ends;
  reg  [               CNT_W-1:0] lasts;
  reg  [              RING_W-1:0] widx;
  reg  [               SUB_N-1:0] wr_hit                               [   0:RING-1];
  reg  [                RING-1:0] ring_we;
  reg  [          RING*SUB_W-1:0] ring_wseg;
  reg  [         RING*DESC_W-1:0] ring_wdesc;
  reg  [          RING*REC_W-1:0] ring_wrec;
  reg  [                RING-1:0] ring_wret;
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

  assign ring_level_next = level_reg +
      (xa_push ? {{(LEVEL_W - OFF_W) {1'b0}}, xa_total} : {LEVEL_W{1'b0}}) -
      (pop ? {{(LEVEL_W - CNT_W) {1'b0}}, take} : {LEVEL_W{1'b0}});

  // Decode where each expanded segment lands
  // Offsets within one expanded beat are distinct and the ring holds the whole beat, so at most
  // one segment hits each entry and the write data is an AND-OR of the hits.
  always @(*) begin : ring_write_decode
    integer n;
    integer e;
    reg [RING_W-1:0] index;
    reg [SLOT_W-1:0] slot;
    for (e = 0; e < RING; e = e + 1) begin
      wr_hit[e] = {SUB_N{1'b0}};
    end
    for (n = 0; n < SUB_N; n = n + 1) begin
      index = tail_reg + xa_sub_off[n*OFF_W+:RING_W];
      for (e = 0; e < RING; e = e + 1) begin
        wr_hit[e][n] = xa_sub_on[n] && index == e[RING_W-1:0];
      end
    end
    ring_wseg  = {RING * SUB_W{1'b0}};
    ring_wdesc = {RING * DESC_W{1'b0}};
    ring_wrec  = {RING * REC_W{1'b0}};
    ring_wret  = {RING{1'b0}};
    for (e = 0; e < RING; e = e + 1) begin
      ring_we[e] = xa_push && (wr_hit[e] != {SUB_N{1'b0}});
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
  end

  // Append the expanded beat at the tail
  // The write side ignores the back advance, so the expander keeps filling the ring while the
  // output holds, and only the read side follows the advance.
  always @(posedge clk) begin : ring_write
    integer e;
    for (e = 0; e < RING; e = e + 1) begin
      if (ring_we[e]) begin
        ring_seg_reg[e*SUB_W+:SUB_W] <= ring_wseg[e*SUB_W+:SUB_W];
        ring_desc_reg[e*DESC_W+:DESC_W] <= ring_wdesc[e*DESC_W+:DESC_W];
        ring_rec_reg[e*REC_W+:REC_W] <= ring_wrec[e*REC_W+:REC_W];
        ring_ret_reg[e] <= ring_wret[e];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {RING_W{1'b0}};
      tail_reg  <= {RING_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      if (xa_push) tail_reg <= tail_reg + xa_total[RING_W-1:0];
      if (pop) head_reg <= head_reg + take[RING_W-1:0];
      level_reg <= ring_level_next;
    end
  end

  // Take the longest prefix that ends a beat or a frame within the limits
  always @(*) begin : prefix_take
    integer j;
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      widx = head_reg + j[RING_W-1:0];
      peek[j] = ring_seg_reg[widx*SUB_W+:SUB_W];
      peek_desc[j] = ring_desc_reg[widx*DESC_W+:DESC_W];
      peek_rec[j] = ring_rec_reg[widx*REC_W+:REC_W];
      peek_ret[j] = ring_ret_reg[widx];
    end
    take   = {CNT_W{1'b0}};
    starts = {CNT_W{1'b0}};
    ends   = {CNT_W{1'b0}};
    lasts  = {CNT_W{1'b0}};
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      starts = starts + {{(CNT_W - 1) {1'b0}}, peek[j][128]};
      ends   = ends + {{(CNT_W - 1) {1'b0}}, peek[j][129]};
      lasts  = lasts + {{(CNT_W - 1) {1'b0}}, peek[j][135]};
      if (j < level_reg && starts <= LIMIT && ends <= LIMIT && lasts <= LIMIT &&
          (j == NUM_SEG - 1 || peek[j][129])) begin
        take = j[CNT_W-1:0] + 1'b1;
      end
    end
  end

  // Build the output beat and its slot arrays
  always @(*) begin : beat_build
    integer j;
    integer k;
    integer n;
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
    k = 0;
    n = 0;
    for (j = 0; j < NUM_SEG; j = j + 1) begin
      pack_data[128*j+:128] = peek[j][127:0];
      if (j < take) begin
        pack_sop[j] = peek[j][128];
        pack_eop[j] = peek[j][129];
        pack_empty[4*j+:4] = peek[j][133:130];
        pack_err[j] = peek[j][134];
        pack_dlast[j] = peek[j][135];
        pack_dlast_pos[4*j+:4] = peek[j][139:136];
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
      out_sop   <= {NUM_SEG{1'b0}};
      out_eop   <= {NUM_SEG{1'b0}};
      out_err   <= {NUM_SEG{1'b0}};
      out_dlast <= {NUM_SEG{1'b0}};
      out_ret   <= {MAX_SOF{1'b0}};
    end else if (adv) begin
      out_valid <= take != {CNT_W{1'b0}};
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
