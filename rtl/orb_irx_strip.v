// Ingress SecTAG and ICV strip

`include "orb_macsec_defs.vh"

module orb_irx_strip #(
    parameter NUM_SEG = 8
) (
    input  wire                            adv,
    input  wire                            in_valid,
    input  wire                            in_live,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [         128*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_dlast,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_dlast_pos,
    input  wire [             NUM_SEG-1:0] in_strip,
    input  wire [             NUM_SEG-1:0] in_long,
    input  wire [             NUM_SEG-1:0] in_frame_err,
    input  wire                            in_open_strip,
    input  wire [                 128-1:0] in_next,
    input  wire                            in_next_dlast,
    input  wire [        `ORB_EMPTY_W-1:0] in_next_dlast_pos,
    output wire                            out_valid,
    output wire [         `ORB_CHAN_W-1:0] out_chan,
    output reg  [         128*NUM_SEG-1:0] out_data,
    output wire [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err
);

  localparam SEG_W = 128;
  localparam EW = `ORB_EMPTY_W;

  // Strip the beat in place. The segment after the last one is the decrypted
  // first segment of the channel's next beat, so every frame whose output ends
  // in this beat ends here, with its verdict.
  reg [SEG_W-1:0] cur;
  reg [SEG_W-1:0] nxt;
  reg nxt_dlast;
  reg [EW-1:0] nxt_pos;
  reg [EW-1:0] pos;
  reg nxt_same;
  reg nxt_long;
  reg end_here;
  reg end_before;
  integer seg;
  always @(*) begin
    out_data  = in_data;
    out_eop   = {NUM_SEG{1'b0}};
    out_empty = {EW * NUM_SEG{1'b0}};
    out_err   = {NUM_SEG{1'b0}};
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      end_here = 1'b0;
      end_before = 1'b0;
      cur = in_data[seg*SEG_W+:SEG_W];
      pos = in_dlast_pos[seg*EW+:EW];
      if (seg < NUM_SEG - 1) begin
        nxt       = in_data[(seg+1)*SEG_W+:SEG_W];
        nxt_dlast = in_dlast[seg+1];
        nxt_pos   = in_dlast_pos[(seg+1)*EW+:EW];
        nxt_same  = !in_sop[seg+1] && in_strip[seg+1];
        nxt_long  = in_long[seg+1];
      end else begin
        nxt       = in_next;
        nxt_dlast = in_next_dlast;
        nxt_pos   = in_next_dlast_pos;
        nxt_same  = in_open_strip;
        nxt_long  = in_long[NUM_SEG-1];
      end

      if (in_strip[seg]) begin
        if (in_sop[seg]) begin
          if (in_long[seg]) out_data[seg*SEG_W+:SEG_W] = {nxt[127:96], cur[95:0]};
          else out_data[seg*SEG_W+:SEG_W] = {nxt[63:32], cur[95:0]};
        end else begin
          if (in_long[seg]) out_data[seg*SEG_W+:SEG_W] = nxt;
          else out_data[seg*SEG_W+:SEG_W] = {nxt[63:0], cur[127:64]};
        end

        // Place the last output byte 8 or 16 bytes before the last
        // secure-data byte
        end_here   = in_dlast[seg] && !in_long[seg] && pos[3];
        end_before = nxt_dlast && nxt_same && (nxt_long || !nxt_pos[3]);
        if (end_here) begin
          out_eop[seg] = 1'b1;
          out_empty[seg*EW+:EW] = 4'd15 - {1'b0, pos[2:0]};
        end else if (end_before) begin
          out_eop[seg] = 1'b1;
          out_empty[seg*EW+:EW] = nxt_long ? 4'd15 - nxt_pos : 4'd7 - nxt_pos;
        end
        if (end_here || end_before) out_err[seg] = in_frame_err[seg];
      end else begin
        out_eop[seg] = in_eop[seg];
        out_empty[seg*EW+:EW] = in_empty[seg*EW+:EW];
        out_err[seg] = in_eop[seg] && in_frame_err[seg];
      end
    end
  end

  // Push every beat that still holds a segment of a frame
  assign out_valid = adv && in_valid && in_live;
  assign out_chan  = in_chan;
  assign out_sop   = in_sop;

endmodule
