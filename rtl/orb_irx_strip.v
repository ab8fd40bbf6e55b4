// Ingress SecTAG and ICV strip

`include "orb_macsec_defs.vh"

module orb_irx_strip #(
    parameter NUM_SEG = 8
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            adv,
    input  wire                            in_valid,
    input  wire [         128*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_dlast,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_dlast_pos,
    input  wire [             NUM_SEG-1:0] in_strip,
    input  wire [             NUM_SEG-1:0] in_long,
    input  wire [             NUM_SEG-1:0] in_ends,
    input  wire [             NUM_SEG-1:0] in_frame_err,
    input  wire                            in_open_strip,
    input  wire                            in_res_valid,
    input  wire                            in_res_err,
    output wire                            out_valid,
    output reg  [         128*NUM_SEG-1:0] out_data,
    output reg  [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err,
    output wire                            overflow
);

  // A beat waits here for the next beat (for its last segment) and for the
  // verdict of a frame whose output ends before its input does. Padded runts
  // in the small build can need two beats of lookahead.
  localparam DEPTH = 3;
  localparam SEG_W = 128;

  reg     [         128*NUM_SEG-1:0] q_data       [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_sop        [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_eop        [0:DEPTH-1];
  reg     [`ORB_EMPTY_W*NUM_SEG-1:0] q_empty      [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_dlast      [0:DEPTH-1];
  reg     [`ORB_EMPTY_W*NUM_SEG-1:0] q_dlast_pos  [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_strip      [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_long       [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_ends       [0:DEPTH-1];
  reg     [             NUM_SEG-1:0] q_frame_err  [0:DEPTH-1];
  reg     [               DEPTH-1:0] q_open_strip;
  reg     [               DEPTH-1:0] q_res;
  reg     [               DEPTH-1:0] q_res_err;
  reg     [                     1:0] count;

  // Build the head beat from itself and the first segment of the next one
  reg     [               SEG_W-1:0] cur;
  reg     [               SEG_W-1:0] nxt;
  reg                                nxt_dlast;
  reg     [        `ORB_EMPTY_W-1:0] nxt_pos;
  reg     [        `ORB_EMPTY_W-1:0] pos;
  reg                                nxt_same;
  reg                                nxt_long;
  reg                                end_here;
  reg                                end_before;
  reg                                pending;
  integer                            seg;
  always @(*) begin
    pending   = 1'b0;
    out_sop   = q_sop[0];
    out_data  = q_data[0];
    out_eop   = {NUM_SEG{1'b0}};
    out_empty = {`ORB_EMPTY_W * NUM_SEG{1'b0}};
    out_err   = {NUM_SEG{1'b0}};
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      end_here = 1'b0;
      end_before = 1'b0;
      cur = q_data[0][seg*SEG_W+:SEG_W];
      pos = q_dlast_pos[0][seg*`ORB_EMPTY_W+:`ORB_EMPTY_W];
      if (seg < NUM_SEG - 1) begin
        nxt       = q_data[0][(seg+1)*SEG_W+:SEG_W];
        nxt_dlast = q_dlast[0][seg+1];
        nxt_pos   = q_dlast_pos[0][(seg+1)*`ORB_EMPTY_W+:`ORB_EMPTY_W];
        nxt_same  = !q_sop[0][seg+1] && q_strip[0][seg+1];
        nxt_long  = q_long[0][seg+1];
      end else begin
        nxt       = q_data[1][0+:SEG_W];
        nxt_dlast = q_dlast[1][0];
        nxt_pos   = q_dlast_pos[1][0+:`ORB_EMPTY_W];
        nxt_same  = !q_sop[1][0] && q_strip[1][0] && (count > 2'd1);
        nxt_long  = q_long[1][0];
      end

      if (q_strip[0][seg]) begin
        if (q_sop[0][seg]) begin
          if (q_long[0][seg]) out_data[seg*SEG_W+:SEG_W] = {nxt[127:96], cur[95:0]};
          else out_data[seg*SEG_W+:SEG_W] = {nxt[63:32], cur[95:0]};
        end else begin
          if (q_long[0][seg]) out_data[seg*SEG_W+:SEG_W] = nxt;
          else out_data[seg*SEG_W+:SEG_W] = {nxt[63:0], cur[127:64]};
        end

        // Last output byte is 8 or 16 bytes before the last secure-data byte
        end_here   = q_dlast[0][seg] && !q_long[0][seg] && pos[3];
        end_before = nxt_dlast && nxt_same && (nxt_long || !nxt_pos[3]);
        if (end_here) begin
          out_eop[seg] = 1'b1;
          out_empty[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W] = 4'd15 - {1'b0, pos[2:0]};
        end else if (end_before) begin
          out_eop[seg] = 1'b1;
          out_empty[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W] = nxt_long ? 4'd15 - nxt_pos : 4'd7 - nxt_pos;
        end
        if (end_here || end_before) begin
          if (q_ends[0][seg]) out_err[seg] = q_frame_err[0][seg];
          else begin
            out_err[seg] = q_res_err[0];
            pending = 1'b1;
          end
        end
      end else begin
        out_eop[seg] = q_eop[0][seg];
        out_empty[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W] = q_empty[0][seg*`ORB_EMPTY_W+:`ORB_EMPTY_W];
        out_err[seg] = q_eop[0][seg] && q_frame_err[0][seg];
      end
    end

    // The queue has no reset, so the frame marks are cleared while it is
    // empty, and leave reset known
    if (count == 2'd0) begin
      out_sop = {NUM_SEG{1'b0}};
      out_eop = {NUM_SEG{1'b0}};
      out_err = {NUM_SEG{1'b0}};
    end
  end

  // Release the head once its last segment and verdicts are known
  wire head_ready = (count != 2'd0) &&
      (!q_open_strip[0] || ((count > 2'd1) && (!pending || q_res[0])));
  wire pop = adv && head_ready;
  wire push = adv && in_valid;
  assign out_valid = pop;
  assign overflow  = push && !pop && (count == DEPTH);

  // Shift the queue and append the incoming beat
  integer entry;
  wire [1:0] tail = pop ? count - 2'd1 : count;
  always @(posedge clk) begin
    if (rst) begin
      count <= 2'd0;
    end else begin
      count <= count + {1'b0, push} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      for (entry = 0; entry < DEPTH - 1; entry = entry + 1) begin
        q_data[entry]       <= q_data[entry+1];
        q_sop[entry]        <= q_sop[entry+1];
        q_eop[entry]        <= q_eop[entry+1];
        q_empty[entry]      <= q_empty[entry+1];
        q_dlast[entry]      <= q_dlast[entry+1];
        q_dlast_pos[entry]  <= q_dlast_pos[entry+1];
        q_strip[entry]      <= q_strip[entry+1];
        q_long[entry]       <= q_long[entry+1];
        q_ends[entry]       <= q_ends[entry+1];
        q_frame_err[entry]  <= q_frame_err[entry+1];
        q_open_strip[entry] <= q_open_strip[entry+1];
        q_res[entry]        <= q_res[entry+1] || (push && in_res_valid);
        q_res_err[entry]    <= q_res[entry+1] ? q_res_err[entry+1] : in_res_err;
      end
    end else if (push && in_res_valid) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (!q_res[entry]) begin
          q_res[entry]     <= 1'b1;
          q_res_err[entry] <= in_res_err;
        end
      end
    end
    if (push) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        if (tail == entry[1:0]) begin
          q_data[entry]       <= in_data;
          q_sop[entry]        <= in_sop;
          q_eop[entry]        <= in_eop;
          q_empty[entry]      <= in_empty;
          q_dlast[entry]      <= in_dlast;
          q_dlast_pos[entry]  <= in_dlast_pos;
          q_strip[entry]      <= in_strip;
          q_long[entry]       <= in_long;
          q_ends[entry]       <= in_ends;
          q_frame_err[entry]  <= in_frame_err;
          q_open_strip[entry] <= in_open_strip;
          q_res[entry]        <= 1'b0;
          q_res_err[entry]    <= 1'b0;
        end
      end
    end
  end

endmodule
