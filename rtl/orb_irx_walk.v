// Ingress segment walk

`include "orb_macsec_defs.vh"

module orb_irx_walk #(
    parameter NUM_SEG  = 8,
    parameter MAX_SOF  = 2,
    parameter SLOT_W   = (MAX_SOF > 1) ? 2 : 1,
    parameter NUM_CHAN = 1
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             adv,
    input  wire                             in_valid,
    input  wire [          `ORB_CHAN_W-1:0] in_chan,
    input  wire [          128*NUM_SEG-1:0] in_data,
    input  wire [              NUM_SEG-1:0] in_sop,
    input  wire [              NUM_SEG-1:0] in_eop,
    input  wire [ `ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [              NUM_SEG-1:0] in_err,
    input  wire [              NUM_SEG-1:0] in_dlast,
    input  wire [ `ORB_EMPTY_W*NUM_SEG-1:0] in_pos,
    input  wire [  MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input  wire [          MAX_SOF*128-1:0] in_icv,
    input  wire [              MAX_SOF-1:0] in_strip,
    input  wire [              MAX_SOF-1:0] in_replay,
    input  wire                             in_tok,
    input  wire [                    127:0] in_next,
    input  wire                             in_next_valid,
    input  wire                             in_next_dlast,
    input  wire [         `ORB_EMPTY_W-1:0] in_next_pos,
    input  wire                             in_next_end,
    input  wire                             in_next_bad,
    input  wire                             in_next_err,
    input  wire [              NUM_SEG-1:0] in_end_bad,
    input  wire [              NUM_SEG-1:0] in_tag_valid,
    input  wire                             in_next_tag_valid,
    input  wire [          MAX_SOF*128-1:0] in_tag,
    output reg                              b_valid,
    output reg  [          `ORB_CHAN_W-1:0] b_chan,
    output reg                              b_tok,
    output wire [             NUM_CHAN-1:0] b_open_replay,
    output wire [   NUM_CHAN*`ORB_SA_W-1:0] b_open_sa,
    output reg  [              MAX_SOF-1:0] b_lane_valid,
    output reg  [              MAX_SOF-1:0] b_lane_open,
    output reg  [              MAX_SOF-1:0] b_lane_replay,
    output reg  [              MAX_SOF-1:0] b_lane_icv_ok,
    output reg  [              MAX_SOF-1:0] b_lane_in_err,
    output reg  [              MAX_SOF-1:0] b_lane_bad,
    output reg                              b_live,
    output reg  [       MAX_SOF*SLOT_W-1:0] b_lane_slot,
    output reg  [  MAX_SOF*`ORB_DESC_W-1:0] b_lane_desc,
    output reg  [MAX_SOF*`ORB_OCTETS_W-1:0] b_lane_octets,
    output reg  [          128*NUM_SEG-1:0] b_data,
    output reg  [              NUM_SEG-1:0] b_sop,
    output reg  [              NUM_SEG-1:0] b_eop,
    output reg  [ `ORB_EMPTY_W*NUM_SEG-1:0] b_empty,
    output reg  [              NUM_SEG-1:0] b_dlast,
    output reg  [ `ORB_EMPTY_W*NUM_SEG-1:0] b_pos,
    output reg  [       NUM_SEG*SLOT_W-1:0] b_seg_slot,
    output reg  [                MAX_SOF:0] b_slot_strip,
    output reg  [                MAX_SOF:0] b_slot_long,
    output reg                              b_open_strip,
    output reg  [                    127:0] b_next,
    output reg                              b_next_valid,
    output reg                              b_next_dlast,
    output reg  [         `ORB_EMPTY_W-1:0] b_next_pos
);

  localparam SLOTS = MAX_SOF + 1;
  localparam DW = `ORB_DESC_W;
  localparam OW = `ORB_OCTETS_W;
  localparam CHAN_IDX_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Swap an ICV from bus order to block order
  function [127:0] block_order;
    input [127:0] bus;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
      block_order[127-8*byte_index-:8] = bus[8*byte_index+:8];
    end
  endfunction

  // Compare every tag of the beat with every ICV before the walk, which then
  // only picks a result by rank
  reg [MAX_SOF*MAX_SOF-1:0] tag_match;
  integer tag_slot;
  integer icv_slot;
  always @(*) begin
    for (tag_slot = 0; tag_slot < MAX_SOF; tag_slot = tag_slot + 1)
    for (icv_slot = 0; icv_slot < MAX_SOF; icv_slot = icv_slot + 1)
    tag_match[tag_slot*MAX_SOF+icv_slot] = in_tag[tag_slot*128+:128] ==
        block_order(in_icv[icv_slot*128+:128]);
  end

  // Register the GCM output
  reg                            a_valid;
  reg [         `ORB_CHAN_W-1:0] a_chan;
  reg                            a_tok;
  reg [         128*NUM_SEG-1:0] a_data;
  reg [             NUM_SEG-1:0] a_sop_in;
  reg [             NUM_SEG-1:0] a_eop_in;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] a_empty;
  reg [             NUM_SEG-1:0] a_err;
  reg [             NUM_SEG-1:0] a_dlast_in;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] a_pos;
  reg [          MAX_SOF*DW-1:0] a_desc;
  reg [             MAX_SOF-1:0] a_strip;
  reg [             MAX_SOF-1:0] a_replay;
  reg [             NUM_SEG-1:0] a_tag_valid;
  reg [     MAX_SOF*MAX_SOF-1:0] a_tag_match;
  reg [                   127:0] a_next;
  reg                            a_next_valid;
  reg                            a_next_dlast;
  reg [        `ORB_EMPTY_W-1:0] a_next_pos;
  reg                            a_next_end;
  reg                            a_next_bad;
  reg                            a_next_err;
  reg                            a_next_tag_valid;
  reg [             NUM_SEG-1:0] a_end_bad;

  always @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
      a_tok <= 1'b0;
      a_next_valid <= 1'b0;
      a_next_dlast <= 1'b0;
      a_next_end <= 1'b0;
    end else if (adv) begin
      a_valid <= in_valid;
      a_tok <= in_tok;
      a_next_valid <= in_valid && in_next_valid;
      a_next_dlast <= in_valid && in_next_dlast;
      a_next_end <= in_valid && in_next_end;
    end
  end

  // A bubble keeps the channel of the beat before it
  always @(posedge clk) begin
    if (adv && in_valid) a_chan <= in_chan;
  end

  always @(posedge clk) begin
    if (adv) begin
      a_data           <= in_data;
      a_sop_in         <= in_sop;
      a_eop_in         <= in_eop;
      a_empty          <= in_empty;
      a_err            <= in_err;
      a_dlast_in       <= in_dlast;
      a_pos            <= in_pos;
      a_desc           <= in_desc;
      a_strip          <= in_strip;
      a_replay         <= in_replay;
      a_tag_valid      <= in_valid ? in_tag_valid : {NUM_SEG{1'b0}};
      a_tag_match      <= tag_match;
      a_next           <= in_next;
      a_next_pos       <= in_next_pos;
      a_next_bad       <= in_next_bad;
      a_next_err       <= in_next_err;
      a_next_tag_valid <= in_next_tag_valid;
      a_end_bad        <= in_end_bad;
    end
  end

  wire [NUM_SEG-1:0] a_sop = a_valid ? a_sop_in : {NUM_SEG{1'b0}};
  wire [NUM_SEG-1:0] a_eop = a_valid ? a_eop_in : {NUM_SEG{1'b0}};
  wire [NUM_SEG-1:0] a_dlast = a_valid ? a_dlast_in : {NUM_SEG{1'b0}};

  // Frame open at this stage, in the context of the beat's channel
  localparam CTX_W = 4 + DW + 2 * OW;
  localparam CTX_VALID = CTX_W - 1;
  localparam CTX_ICV_OK = CTX_W - 2;
  reg [CTX_W-1:0] open_ctx_reg;
  wire open_valid_reg = open_ctx_reg[CTX_VALID];
  wire open_icv_ok_reg = open_ctx_reg[CTX_ICV_OK];
  wire open_strip_reg = open_ctx_reg[CTX_W-3];
  wire open_replay_reg = open_ctx_reg[CTX_W-4];
  wire [DW-1:0] open_desc_reg = open_ctx_reg[2*OW+:DW];
  wire [OW-1:0] open_octets_reg = open_ctx_reg[OW+:OW];
  wire [OW-1:0] open_count_reg = open_ctx_reg[0+:OW];

  // Position of each segment in its frame, counted from the frame's start
  reg [NUM_SEG*OW-1:0] seg_rel;
  reg [OW-1:0] end_rel;
  integer rel_seg;
  integer start_seg;
  always @(*) begin
    for (rel_seg = 0; rel_seg < NUM_SEG; rel_seg = rel_seg + 1) begin
      seg_rel[rel_seg*OW+:OW] = open_count_reg + rel_seg[OW-1:0];
      for (start_seg = 0; start_seg <= rel_seg; start_seg = start_seg + 1)
      if (a_sop[start_seg]) seg_rel[rel_seg*OW+:OW] = rel_seg[OW-1:0] - start_seg[OW-1:0];
    end
    end_rel = seg_rel[(NUM_SEG-1)*OW+:OW] + 1'b1;
  end

  // Walk the segments, attach tags, ICVs and ends to their frames. A frame is
  // checked at its last input segment rather than at dlast, so that an input
  // error on the tail can still stop its replay update.
  reg [SLOTS*DW-1:0] slot_desc;
  reg [SLOTS-1:0] slot_strip;
  reg [SLOTS-1:0] slot_replay;
  reg [SLOTS-1:0] slot_icv_ok;
  reg [SLOTS*OW-1:0] slot_octets;
  reg [NUM_SEG*SLOT_W-1:0] seg_slot;
  reg [MAX_SOF-1:0] lane_valid;
  reg [MAX_SOF*SLOT_W-1:0] lane_slot;
  reg [MAX_SOF-1:0] lane_in_err;
  reg [MAX_SOF-1:0] lane_bad;
  reg open_end;
  reg open_at_end;
  reg [SLOT_W-1:0] open_end_slot;
  reg [OW-5:0] rel;
  // Only some descriptor fields are read in each block
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DW-1:0] walk_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ORB_EMPTY_W-1:0] pos;
  integer seg;
  integer slot;
  integer frame;
  integer dlast_rank;
  integer tag_rank;
  integer end_rank;
  always @(*) begin
    slot_desc = {SLOTS * DW{1'b0}};
    slot_strip = {SLOTS{1'b0}};
    slot_replay = {SLOTS{1'b0}};
    slot_icv_ok = {SLOTS{1'b0}};
    slot_octets = {SLOTS * OW{1'b0}};
    slot_desc[0+:DW] = open_desc_reg;
    slot_strip[0] = open_valid_reg && open_strip_reg;
    slot_replay[0] = open_valid_reg && open_replay_reg;
    slot_icv_ok[0] = open_icv_ok_reg;
    slot_octets[0+:OW] = open_octets_reg;
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      slot_desc[slot*DW+:DW] = a_desc[(slot-1)*DW+:DW];
      slot_strip[slot]       = a_strip[slot-1];
      slot_replay[slot]      = a_replay[slot-1];
    end

    seg_slot    = {NUM_SEG * SLOT_W{1'b0}};
    lane_valid  = {MAX_SOF{1'b0}};
    lane_slot   = {MAX_SOF * SLOT_W{1'b0}};
    lane_in_err = {MAX_SOF{1'b0}};
    lane_bad    = {MAX_SOF{1'b0}};
    open_end    = open_valid_reg;
    frame       = 0;
    dlast_rank  = 0;
    tag_rank    = 0;
    end_rank    = 0;
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      if (a_sop[seg]) begin
        frame    = (frame < MAX_SOF) ? frame + 1 : frame;
        open_end = 1'b1;
      end
      seg_slot[seg*SLOT_W+:SLOT_W] = frame[SLOT_W-1:0];
      walk_desc = slot_desc[frame*DW+:DW];
      pos = a_pos[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W];
      rel = seg_rel[seg*OW+:OW-4];

      if (a_dlast[seg]) begin
        slot_icv_ok[frame] = a_tag_valid[seg] &&
            a_tag_match[((tag_rank<MAX_SOF)?tag_rank : 0)*MAX_SOF+((dlast_rank<MAX_SOF)?dlast_rank : 0)];
        slot_octets[frame*OW+:OW] =
            {rel[OW-5:0], 4'd0} + {{(OW - 4) {1'b0}}, pos} -
            (walk_desc[`ORB_D_TAG_LONG] ? 14'd27 : 14'd19);
        dlast_rank = dlast_rank + 1;
      end
      if (a_tag_valid[seg]) tag_rank = tag_rank + 1;

      if (a_eop[seg]) begin
        if (!slot_strip[frame])
          slot_octets[frame*OW+:OW] =
              {rel[OW-5:0], 4'd0} + 14'd4 -
              {{(OW - 4) {1'b0}}, a_empty[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W]};
        if (end_rank < MAX_SOF) begin
          lane_valid[end_rank] = 1'b1;
          lane_slot[end_rank*SLOT_W+:SLOT_W] = frame[SLOT_W-1:0];
          lane_in_err[end_rank] = a_err[seg] || walk_desc[`ORB_D_IN_ERR];
          lane_bad[end_rank] = a_end_bad[seg];
        end
        end_rank = end_rank + 1;
        open_end = 1'b0;
      end
    end
    open_end_slot = frame[SLOT_W-1:0];
    open_at_end = open_end;

    // Give a frame finished with this beat its lane after the beat's ends,
    // with its tag from the next segment when its dlast lies there
    walk_desc = slot_desc[frame*DW+:DW];
    if (a_next_end && open_end) begin
      if (a_next_dlast) begin
        slot_icv_ok[frame] = a_next_tag_valid &&
            a_tag_match[((tag_rank<MAX_SOF)?tag_rank : 0)*MAX_SOF+((dlast_rank<MAX_SOF)?dlast_rank : 0)];
        slot_octets[frame*OW+:OW] =
            {end_rel[OW-5:0], 4'd0} + {{(OW - 4) {1'b0}}, a_next_pos} -
            (walk_desc[`ORB_D_TAG_LONG] ? 14'd27 : 14'd19);
      end
      if (end_rank < MAX_SOF) begin
        lane_valid[end_rank] = 1'b1;
        lane_slot[end_rank*SLOT_W+:SLOT_W] = frame[SLOT_W-1:0];
        lane_in_err[end_rank] = a_next_err || walk_desc[`ORB_D_IN_ERR];
      end
      open_end = 1'b0;
    end

    // Leave a frame found too long unstripped from this beat on. It is judged
    // at its own end, where end_bad marks it.
    if (a_valid && a_next_bad && open_end) slot_strip[frame] = 1'b0;
  end

  wire [CTX_W-1:0] ctx_next = {
    open_end,
    slot_icv_ok[open_end_slot],
    slot_strip[open_end_slot],
    slot_replay[open_end_slot],
    slot_desc[open_end_slot*DW+:DW],
    slot_octets[open_end_slot*OW+:OW],
    end_rel
  };

  // The ICV flag of the open slot feeds the lane flags even while no frame
  // is open, so it is reset with the valid
  genvar chan;
  generate
    if (NUM_CHAN > 1) begin : gen_ctx
      // Keep one context per channel, and load the context of the next beat's
      // channel a cycle early, forwarded when it follows a beat of its own
      // channel
      reg [CTX_W-1:0] store_reg[0:NUM_CHAN-1];
      wire [CHAN_IDX_W-1:0] a_index = a_chan[CHAN_IDX_W-1:0];
      wire [CHAN_IDX_W-1:0] in_index = in_chan[CHAN_IDX_W-1:0];
      wire forward = a_valid && (in_index == a_index);
      integer entry;
      always @(posedge clk) begin
        if (rst) begin
          open_ctx_reg[CTX_VALID]  <= 1'b0;
          open_ctx_reg[CTX_ICV_OK] <= 1'b0;
          for (entry = 0; entry < NUM_CHAN; entry = entry + 1) begin
            store_reg[entry][CTX_VALID]  <= 1'b0;
            store_reg[entry][CTX_ICV_OK] <= 1'b0;
          end
        end else if (adv) begin
          if (in_valid) open_ctx_reg <= forward ? ctx_next : store_reg[in_index];
          else if (a_valid) open_ctx_reg <= ctx_next;
          if (a_valid) store_reg[a_index] <= ctx_next;
        end
      end

      // Open frames of every channel for token placement
      for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : gen_open
        reg open_replay_b;
        reg [`ORB_SA_W-1:0] open_sa_b;
        // Only the SA field is read here
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CTX_W-1:0] store_ctx = store_reg[chan];
        wire [DW-1:0] store_desc = store_ctx[2*OW+:DW];
        /* verilator lint_on UNUSEDSIGNAL */
        always @(posedge clk) begin
          if (rst) begin
            open_replay_b <= 1'b0;
          end else if (adv) begin
            open_replay_b <= store_ctx[CTX_VALID] && store_ctx[CTX_W-4];
          end
        end
        always @(posedge clk) begin
          if (adv) open_sa_b <= store_desc[`ORB_D_SA];
        end
        assign b_open_replay[chan] = open_replay_b;
        assign b_open_sa[chan*`ORB_SA_W+:`ORB_SA_W] = open_sa_b;
      end
    end else begin : gen_ctx_one
      always @(posedge clk) begin
        if (rst) begin
          open_ctx_reg[CTX_VALID]  <= 1'b0;
          open_ctx_reg[CTX_ICV_OK] <= 1'b0;
        end else if (adv && a_valid) begin
          open_ctx_reg <= ctx_next;
        end
      end

      reg open_replay_b;
      reg [`ORB_SA_W-1:0] open_sa_b;
      always @(posedge clk) begin
        if (rst) begin
          open_replay_b <= 1'b0;
        end else if (adv) begin
          open_replay_b <= open_valid_reg && open_replay_reg;
        end
      end
      always @(posedge clk) begin
        if (adv) open_sa_b <= open_desc_reg[`ORB_D_SA];
      end
      assign b_open_replay = open_replay_b;
      assign b_open_sa = open_sa_b;
    end
  endgenerate

  // Per-lane fields for the final stage
  reg [MAX_SOF*DW-1:0] lane_desc;
  reg [MAX_SOF-1:0] lane_open;
  reg [MAX_SOF-1:0] lane_replay;
  reg [MAX_SOF-1:0] lane_icv_ok;
  reg [MAX_SOF*OW-1:0] lane_octets;
  reg [SLOT_W-1:0] lane_frame;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin
      lane_frame = lane_slot[lane*SLOT_W+:SLOT_W];
      lane_desc[lane*DW+:DW] = slot_desc[lane_frame*DW+:DW];
      lane_open[lane] = (lane_frame == {SLOT_W{1'b0}});
      lane_replay[lane] = slot_replay[lane_frame];
      lane_icv_ok[lane] = slot_icv_ok[lane_frame];
      lane_octets[lane*OW+:OW] = slot_octets[lane_frame*OW+:OW];
    end
  end

  // Tag length and SA of the slots
  reg     [SLOTS-1:0] slot_long;
  integer             long_slot;
  always @(*) begin
    for (long_slot = 0; long_slot < SLOTS; long_slot = long_slot + 1)
    slot_long[long_slot] = slot_desc[long_slot*DW+`ORB_D_TAG_LONG];
  end

  wire open_strip_next = a_valid ? (open_at_end && slot_strip[open_end_slot]) :
      (open_valid_reg && open_strip_reg);

  // Final stage registers
  always @(posedge clk) begin
    if (rst) begin
      b_valid       <= 1'b0;
      b_tok         <= 1'b0;
      b_lane_valid  <= {MAX_SOF{1'b0}};
      b_lane_open   <= {MAX_SOF{1'b0}};
      b_lane_replay <= {MAX_SOF{1'b0}};
      b_lane_icv_ok <= {MAX_SOF{1'b0}};
      b_lane_in_err <= {MAX_SOF{1'b0}};
      b_lane_bad    <= {MAX_SOF{1'b0}};
      b_live        <= 1'b0;
      b_lane_slot   <= {MAX_SOF * SLOT_W{1'b0}};
      b_sop         <= {NUM_SEG{1'b0}};
      b_eop         <= {NUM_SEG{1'b0}};
      b_open_strip  <= 1'b0;
      b_next_valid  <= 1'b0;
      b_next_dlast  <= 1'b0;
    end else if (adv) begin
      b_valid <= a_valid;
      b_tok <= a_tok;
      b_lane_valid <= lane_valid;
      b_lane_open <= lane_open;
      b_lane_replay <= lane_replay;
      b_lane_icv_ok <= lane_icv_ok;
      b_lane_in_err <= lane_in_err;
      b_lane_bad <= lane_bad;
      b_live <= a_valid && (open_valid_reg || (a_sop != {NUM_SEG{1'b0}}));
      b_lane_slot <= lane_slot;
      b_sop <= a_sop;
      b_eop <= a_eop;
      b_open_strip <= open_strip_next;
      b_next_valid <= a_next_valid;
      b_next_dlast <= a_next_dlast;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      b_chan <= a_chan;
      b_lane_desc <= lane_desc;
      b_lane_octets <= lane_octets;
      b_data <= a_data;
      b_empty <= a_empty;
      b_dlast <= a_dlast;
      b_pos <= a_pos;
      b_seg_slot <= seg_slot;
      b_slot_strip <= slot_strip;
      b_slot_long <= slot_long;
      b_next <= a_next;
      b_next_pos <= a_next_pos;
    end
  end

endmodule
