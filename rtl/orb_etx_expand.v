// Egress expander

`include "orb_macsec_defs.vh"

module orb_etx_expand #(
    parameter integer NUM_SEG = 8,
    parameter integer MAX_SOF = 2,
    parameter integer NUM_CHAN = 1,
    parameter integer SUB_N   = 3 * NUM_SEG,
    parameter integer OFF_W   = 6,
    parameter integer SLOT_W  = 1,
    parameter integer SUB_W   = 128 + 12 + 2 * SLOT_W,
    parameter integer RUN_W   = 4,
    parameter integer RING    = 32,
    parameter integer LEVEL_W = 6,
    parameter integer TOTAL   = 32
) (
    input  wire                            clk,
    input  wire                            rst,
    output wire                            mid_adv_next,
    input  wire [    NUM_CHAN*LEVEL_W-1:0] ring_level_next,
    input  wire [             LEVEL_W+1:0] ring_sum_next,
    input  wire [         `ORB_CHAN_W-1:0] head_chan,
    input  wire                            a_valid,
    input  wire [         `ORB_CHAN_W-1:0] a_chan,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] a_data,
    input  wire [             NUM_SEG-1:0] a_sop,
    input  wire [             NUM_SEG-1:0] a_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] a_empty,
    input  wire [             NUM_SEG-1:0] a_err,
    input  wire [             NUM_SEG-1:0] a_live,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] a_desc,
    input  wire [         MAX_SOF*128-1:0] a_tag,
    input  wire [             NUM_SEG-1:0] a_start,
    input  wire [             NUM_SEG-1:0] a_new,
    input  wire [      NUM_SEG*SLOT_W-1:0] a_slot,
    input  wire [      NUM_SEG*SLOT_W-1:0] a_end,
    input  wire [             NUM_SEG-1:0] a_sec,
    input  wire [             NUM_SEG-1:0] a_long,
    input  wire [             NUM_SEG-1:0] a_drop,
    input  wire [       NUM_SEG*RUN_W-1:0] a_run,
    input  wire [           2*NUM_SEG-1:0] a_cnt,
    input  wire [       NUM_SEG*OFF_W-1:0] a_pre,
    input  wire [               OFF_W-1:0] a_total,
    output reg                             xa_push,
    output reg  [         `ORB_CHAN_W-1:0] xa_chan,
    output reg  [               OFF_W-1:0] xa_total,
    output reg  [               SUB_N-1:0] xa_sub_on,
    output reg  [         SUB_N*OFF_W-1:0] xa_sub_off,
    output reg  [         SUB_N*SUB_W-1:0] xa_sub,
    output reg  [ MAX_SOF*`ORB_DESC_W-1:0] xa_desc,
    output reg  [  MAX_SOF*`ORB_REC_W-1:0] xa_rec,
    output reg  [             MAX_SOF-1:0] xa_ret,
    output reg  [             MAX_SOF-1:0] drop_valid,
    output reg  [  MAX_SOF*`ORB_REC_W-1:0] drop_rec
);

  localparam integer NSEG_W = 10;
  localparam integer COPIES = NUM_SEG + 1;
  localparam integer SUM_W = LEVEL_W + 2;
  localparam [SUM_W-1:0] RING_SIZE = RING[SUM_W-1:0];
  localparam [LEVEL_W+1:0] TOTAL_SIZE = TOTAL[LEVEL_W+1:0];

  // Middle advance, one copy per lane
  wire [COPIES-1:0] mid_adv_copy;
  reg xa_valid_reg;

  // Open frame context of each channel
  reg [NUM_CHAN*`ORB_REC_W-1:0] chan_rec_reg;
  reg [NUM_CHAN-1:0] chan_ret_reg;
  reg [NUM_CHAN*NSEG_W-1:0] chan_nseg_reg;
  reg [NUM_CHAN*64-1:0] chan_carry_reg;

  // Context of the scanned beat's channel, selected as the beat was scanned
  reg [`ORB_REC_W-1:0] ctx_rec_reg;
  reg ctx_ret_reg;
  reg [NSEG_W-1:0] ctx_nseg_reg;
  reg [63:0] ctx_carry_reg;

  reg [SUB_N-1:0] sub_on;
  reg [SUB_N*OFF_W-1:0] sub_off;
  reg [SUB_N*SUB_W-1:0] sub;
  reg [MAX_SOF*`ORB_REC_W-1:0] end_rec;
  reg [MAX_SOF-1:0] end_ret;
  reg [MAX_SOF-1:0] end_drop;
  reg [`ORB_REC_W-1:0] next_rec;
  reg next_ret;
  reg [NSEG_W-1:0] next_nseg;
  reg [63:0] next_carry;

  // Only the record fields of the descriptor copy are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`ORB_DESC_W-1:0] d;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [127:0] tag;
  reg [127:0] seg_in;
  reg [63:0] carry;
  reg [63:0] carry_after;
  reg [3:0] empty;
  reg [`ORB_REC_W-1:0] f_rec;
  reg f_ret;
  reg [NSEG_W-1:0] f_nseg;
  reg [NSEG_W+3:0] f_len;
  reg [1:0] cnt;
  reg [OFF_W-1:0] pre;
  reg [127:0] sub_data[0:2];
  reg [2:0] sub_sop;
  reg [2:0] sub_eop;
  reg [2:0] sub_dlast;
  reg [3:0] dlast_pos;
  reg [3:0] out_empty;
  reg [SLOT_W-1:0] slot_index;
  reg [SLOT_W-1:0] end_index;

  wire mid_adv = mid_adv_copy[NUM_SEG];
  wire [SUM_W-1:0] held_total = xa_valid_reg ? {{(SUM_W - OFF_W) {1'b0}}, xa_total} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] scanned_total = a_valid ? {{(SUM_W - OFF_W) {1'b0}}, a_total} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] coming = mid_adv ? scanned_total : held_total;
  wire [`ORB_CHAN_W-1:0] coming_chan = mid_adv ? a_chan : xa_chan;
  wire xa_valid_next = mid_adv ? a_valid : xa_valid_reg;
  reg [NUM_CHAN-1:0] ring_fit;
  reg coming_fit;
  wire [LEVEL_W+1:0] sum_need = ring_sum_next + coming[LEVEL_W+1:0];

  // Advance when the ring of its channel has room for the beat that the next cycle writes
  // Each channel's room is compared first and the coming beat's channel picks one bit, to keep
  // the channel select off the adders.
  always @(*) begin : room
    integer c;
    reg [SUM_W-1:0] need;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      need = {{(SUM_W - LEVEL_W) {1'b0}}, ring_level_next[c*LEVEL_W+:LEVEL_W]} + coming;
      ring_fit[c] = need <= RING_SIZE;
    end
    coming_fit = ring_fit[0];
    for (c = 1; c < NUM_CHAN; c = c + 1) begin
      if (coming_chan == c[`ORB_CHAN_W-1:0]) coming_fit = ring_fit[c];
    end
  end

  // Bound the segments held in all rings together, which bounds the wait of a full beat while
  // the rings take turns. Above 3*NUM_SEG+4 segments one ring always holds a full beat.
  assign mid_adv_next = coming_fit && (NUM_CHAN == 1 || sum_need <= TOTAL_SIZE);

  always @(posedge clk) begin
    if (rst) begin
      xa_valid_reg <= 1'b0;
      xa_push      <= 1'b0;
    end else begin
      xa_valid_reg <= xa_valid_next;
      xa_push      <= mid_adv_next && xa_valid_next;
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

  // Expand every segment into up to three output segments
  always @(*) begin : expansion
    integer ends;
    integer i;
    integer k;
    integer u;
    d = {`ORB_DESC_W{1'b0}};
    tag = 128'd0;
    seg_in = 128'd0;
    carry_after = 64'd0;
    empty = 4'd0;
    f_len = {(NSEG_W + 4) {1'b0}};
    f_rec = ctx_rec_reg;
    f_ret = ctx_ret_reg;
    f_nseg = ctx_nseg_reg;
    cnt = 2'd0;
    pre = {OFF_W{1'b0}};
    dlast_pos = 4'd0;
    out_empty = 4'd0;
    sub_sop = 3'd0;
    sub_eop = 3'd0;
    sub_dlast = 3'd0;
    sub_data[0] = 128'd0;
    sub_data[1] = 128'd0;
    sub_data[2] = 128'd0;
    slot_index = {SLOT_W{1'b0}};
    end_index = {SLOT_W{1'b0}};
    k = 0;
    sub_on = {SUB_N{1'b0}};
    sub_off = {SUB_N * OFF_W{1'b0}};
    sub = {SUB_N * SUB_W{1'b0}};
    end_rec = {MAX_SOF * `ORB_REC_W{1'b0}};
    end_ret = {MAX_SOF{1'b0}};
    end_drop = {MAX_SOF{1'b0}};
    carry = ctx_carry_reg;
    ends = 0;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      seg_in = a_data[128*i+:128];
      empty = a_empty[4*i+:4];
      slot_index = a_slot[i*SLOT_W+:SLOT_W];
      end_index = a_end[i*SLOT_W+:SLOT_W];
      cnt = a_cnt[2*i+:2];
      pre = a_pre[i*OFF_W+:OFF_W];
      tag = a_start[i] ? a_tag[slot_index*128+:128] : 128'd0;

      // Take the record of the frame open in this segment
      d = a_desc[slot_index*`ORB_DESC_W+:`ORB_DESC_W];
      if (a_new[i]) begin
        f_rec = {`ORB_REC_W{1'b0}};
        f_rec[`ORB_REC_OUTCOME] = d[`ORB_D_OUTCOME];
        f_rec[`ORB_REC_SECY] = d[`ORB_D_SECY];
        f_rec[`ORB_REC_SC] = d[`ORB_D_SC];
        f_rec[`ORB_REC_SA] = d[`ORB_D_SA];
        f_ret = d[`ORB_D_GCM_EN];
        f_nseg = {{(NSEG_W - RUN_W) {1'b0}}, a_run[i*RUN_W+:RUN_W]};
      end else begin
        f_rec  = ctx_rec_reg;
        f_ret  = ctx_ret_reg;
        f_nseg = ctx_nseg_reg + {{(NSEG_W - RUN_W) {1'b0}}, a_run[i*RUN_W+:RUN_W]};
      end

      // Shift by half a segment for the short SecTAG
      if (a_sop[i]) carry_after = {seg_in[127:96], tag[63:32]};
      else carry_after = seg_in[127:64];

      sub_data[0] = seg_in;
      sub_data[1] = 128'd0;
      sub_data[2] = 128'd0;
      sub_sop = 3'd0;
      sub_eop = 3'd0;
      sub_dlast = 3'd0;
      dlast_pos = 4'd0;
      out_empty = empty;
      if (a_live[i] && !a_drop[i]) begin
        if (!a_sec[i]) begin
          sub_sop[0] = a_sop[i];
          sub_eop[0] = a_eop[i];
        end else if (a_long[i]) begin
          if (a_sop[i]) begin
            sub_data[0] = {tag[31:0], seg_in[95:0]};
            sub_data[1] = {seg_in[127:96], tag[127:32]};
            sub_sop[0]  = 1'b1;
          end
          if (a_eop[i]) begin
            sub_dlast[{1'b0, a_sop[i]}] = 1'b1;
            dlast_pos = 4'd15 - empty;
            sub_eop[{1'b0, a_sop[i]}+2'd1] = 1'b1;
          end
        end else begin
          if (a_sop[i]) sub_data[0] = {tag[31:0], seg_in[95:0]};
          else sub_data[0] = {seg_in[63:0], carry};
          sub_sop[0] = a_sop[i];
          if (a_eop[i]) begin
            sub_data[1] = {64'd0, carry_after};
            out_empty   = empty ^ 4'd8;
            dlast_pos   = 4'd7 - empty;
            if (empty < 4'd8) begin
              sub_dlast[1] = 1'b1;
              sub_eop[2]   = 1'b1;
            end else begin
              sub_dlast[0] = 1'b1;
              sub_eop[1]   = 1'b1;
            end
          end
        end
      end

      // Place the outputs and the end record
      for (u = 0; u < 3; u = u + 1) begin
        k = 3 * i + u;
        sub_on[k] = u[1:0] < cnt;
        sub_off[k*OFF_W+:OFF_W] = pre + u[OFF_W-1:0];
        sub[k*SUB_W+:SUB_W] = {
          end_index,
          slot_index,
          dlast_pos,
          sub_dlast[u],
          a_err[i] && sub_eop[u],
          out_empty,
          sub_eop[u],
          sub_sop[u],
          sub_data[u]
        };
      end

      if (a_live[i] && a_eop[i]) begin
        f_len = {f_nseg, 4'd0} - {{NSEG_W{1'b0}}, empty};
        f_rec[`ORB_REC_OCTETS] = f_len[`ORB_OCTETS_W-1:0] - 12;
        if (ends < MAX_SOF) begin
          end_rec[ends*`ORB_REC_W+:`ORB_REC_W] = f_rec;
          end_ret[ends] = f_ret && !a_drop[i];
          end_drop[ends] = a_drop[i];
        end
        ends = ends + 1;
      end
      carry = carry_after;
    end
    next_rec   = f_rec;
    next_ret   = f_ret;
    next_nseg  = f_nseg;
    next_carry = carry;
  end

  // Carry the open frame into the next beat of its channel
  // The context of the beat that is scanned now is selected here, and taken from this beat's
  // result when both beats belong to one channel.
  always @(posedge clk) begin : chan_context
    integer c;
    if (rst) begin
      chan_ret_reg  <= {NUM_CHAN{1'b0}};
      chan_nseg_reg <= {NUM_CHAN * NSEG_W{1'b0}};
      ctx_ret_reg   <= 1'b0;
      ctx_nseg_reg  <= {NSEG_W{1'b0}};
    end else if (mid_adv) begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (a_valid && a_chan == c[`ORB_CHAN_W-1:0]) begin
          chan_ret_reg[c] <= next_ret;
          chan_nseg_reg[c*NSEG_W+:NSEG_W] <= next_nseg;
        end
        if (head_chan == c[`ORB_CHAN_W-1:0]) begin
          if (a_valid && a_chan == head_chan) begin
            ctx_ret_reg  <= next_ret;
            ctx_nseg_reg <= next_nseg;
          end else begin
            ctx_ret_reg  <= chan_ret_reg[c];
            ctx_nseg_reg <= chan_nseg_reg[c*NSEG_W+:NSEG_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin : chan_context_data
    integer c;
    if (mid_adv) begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (a_valid && a_chan == c[`ORB_CHAN_W-1:0]) begin
          chan_rec_reg[c*`ORB_REC_W+:`ORB_REC_W] <= next_rec;
          chan_carry_reg[c*64+:64] <= next_carry;
        end
        if (head_chan == c[`ORB_CHAN_W-1:0]) begin
          if (a_valid && a_chan == head_chan) begin
            ctx_rec_reg   <= next_rec;
            ctx_carry_reg <= next_carry;
          end else begin
            ctx_rec_reg   <= chan_rec_reg[c*`ORB_REC_W+:`ORB_REC_W];
            ctx_carry_reg <= chan_carry_reg[c*64+:64];
          end
        end
      end
    end
  end

  // Expanded beat register
  always @(posedge clk) begin : expanded_lanes
    integer i;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (mid_adv_copy[i]) begin
        xa_sub_on[3*i+:3] <= sub_on[3*i+:3];
        xa_sub_off[3*i*OFF_W+:3*OFF_W] <= sub_off[3*i*OFF_W+:3*OFF_W];
        xa_sub[3*i*SUB_W+:3*SUB_W] <= sub[3*i*SUB_W+:3*SUB_W];
      end
    end
  end

  always @(posedge clk) begin
    if (mid_adv) begin
      xa_chan  <= a_chan;
      xa_total <= a_total;
      xa_desc  <= a_desc;
      xa_rec   <= end_rec;
    end
  end

  // Return flags are control, so they leave reset known and are taken only
  // with a valid beat
  always @(posedge clk) begin
    if (rst) begin
      xa_ret <= {MAX_SOF{1'b0}};
    end else if (mid_adv) begin
      xa_ret <= a_valid ? end_ret : {MAX_SOF{1'b0}};
    end
  end

  // Drop records leave as the dropped frame ends
  always @(posedge clk) begin
    if (rst) begin
      drop_valid <= {MAX_SOF{1'b0}};
    end else begin
      drop_valid <= (mid_adv && a_valid) ? end_drop : {MAX_SOF{1'b0}};
    end
  end

  always @(posedge clk) begin
    drop_rec <= end_rec;
  end

endmodule
