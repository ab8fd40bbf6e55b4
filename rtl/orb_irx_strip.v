// Ingress SecTAG and ICV strip

`include "orb_macsec_defs.vh"

module orb_irx_strip #(
    parameter NUM_SEG  = 8,
    parameter NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            adv,
    input  wire                            chan_en,
    input  wire                            in_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Held beats are kept per channel only in the channelized build
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input  wire [                 128-1:0] in_next,
    /* verilator lint_off UNUSEDSIGNAL */
    // Observed by the bound checker
    input  wire                            in_next_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                            in_next_dlast,
    input  wire [        `ORB_EMPTY_W-1:0] in_next_dlast_pos,
    output wire                            out_valid,
    output wire [         `ORB_CHAN_W-1:0] out_chan,
    output wire [         128*NUM_SEG-1:0] out_data,
    output wire [             NUM_SEG-1:0] out_sop,
    output wire [             NUM_SEG-1:0] out_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output wire [             NUM_SEG-1:0] out_err,
    output wire                            out2_valid,
    output wire [         128*NUM_SEG-1:0] out2_data,
    output wire [             NUM_SEG-1:0] out2_sop,
    output wire [             NUM_SEG-1:0] out2_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] out2_empty,
    output wire [             NUM_SEG-1:0] out2_err,
    output wire                            overflow,
    output wire                            res_late
);

  // A beat waits here only for the verdict of a frame whose output ends in it
  // and whose input ends in a later beat. Padded runts in the small build can
  // need two beats of lookahead.
  localparam DEPTH = 3;
  localparam SEG_W = 128;
  localparam EW = `ORB_EMPTY_W;
  localparam BUILD_W = NUM_SEG * (3 + EW) + 128 * NUM_SEG;
  localparam B_EOP = SEG_W * NUM_SEG;
  localparam B_EMPTY = B_EOP + NUM_SEG;
  localparam B_ERR = B_EMPTY + EW * NUM_SEG;
  localparam B_PEND = B_ERR + NUM_SEG;

  // Strip one beat in place, given the decrypted first segment of the next
  // beat of its channel. Gives {pending, err, empty, eop, data}, where pending
  // marks the end of a frame whose verdict comes with a later beat.
  function [BUILD_W-1:0] build;
    input [128*NUM_SEG-1:0] b_data;
    input [NUM_SEG-1:0] b_sop;
    input [NUM_SEG-1:0] b_eop;
    input [EW*NUM_SEG-1:0] b_empty;
    input [NUM_SEG-1:0] b_dlast;
    input [EW*NUM_SEG-1:0] b_dlast_pos;
    input [NUM_SEG-1:0] b_strip;
    input [NUM_SEG-1:0] b_long;
    input [NUM_SEG-1:0] b_ends;
    input [NUM_SEG-1:0] b_frame_err;
    input b_res_err;
    input [SEG_W-1:0] n_data;
    input n_dlast;
    input [EW-1:0] n_pos;
    input n_same;
    input n_long;
    reg [128*NUM_SEG-1:0] f_data;
    reg [NUM_SEG-1:0] f_eop;
    reg [EW*NUM_SEG-1:0] f_empty;
    reg [NUM_SEG-1:0] f_err;
    reg [NUM_SEG-1:0] f_pending;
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
    begin
      f_pending = {NUM_SEG{1'b0}};
      f_data = b_data;
      f_eop = {NUM_SEG{1'b0}};
      f_empty = {EW * NUM_SEG{1'b0}};
      f_err = {NUM_SEG{1'b0}};
      for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
        end_here = 1'b0;
        end_before = 1'b0;
        cur = b_data[seg*SEG_W+:SEG_W];
        pos = b_dlast_pos[seg*EW+:EW];
        if (seg < NUM_SEG - 1) begin
          nxt       = b_data[(seg+1)*SEG_W+:SEG_W];
          nxt_dlast = b_dlast[seg+1];
          nxt_pos   = b_dlast_pos[(seg+1)*EW+:EW];
          nxt_same  = !b_sop[seg+1] && b_strip[seg+1];
          nxt_long  = b_long[seg+1];
        end else begin
          nxt       = n_data;
          nxt_dlast = n_dlast;
          nxt_pos   = n_pos;
          nxt_same  = n_same;
          nxt_long  = n_long;
        end

        if (b_strip[seg]) begin
          if (b_sop[seg]) begin
            if (b_long[seg]) f_data[seg*SEG_W+:SEG_W] = {nxt[127:96], cur[95:0]};
            else f_data[seg*SEG_W+:SEG_W] = {nxt[63:32], cur[95:0]};
          end else begin
            if (b_long[seg]) f_data[seg*SEG_W+:SEG_W] = nxt;
            else f_data[seg*SEG_W+:SEG_W] = {nxt[63:0], cur[127:64]};
          end

          // Last output byte is 8 or 16 bytes before the last secure-data byte
          end_here   = b_dlast[seg] && !b_long[seg] && pos[3];
          end_before = nxt_dlast && nxt_same && (nxt_long || !nxt_pos[3]);
          if (end_here) begin
            f_eop[seg] = 1'b1;
            f_empty[seg*EW+:EW] = 4'd15 - {1'b0, pos[2:0]};
          end else if (end_before) begin
            f_eop[seg] = 1'b1;
            f_empty[seg*EW+:EW] = nxt_long ? 4'd15 - nxt_pos : 4'd7 - nxt_pos;
          end
          if (end_here || end_before) begin
            if (b_ends[seg]) f_err[seg] = b_frame_err[seg];
            else begin
              f_err[seg] = b_res_err;
              f_pending[seg] = 1'b1;
            end
          end
        end else begin
          f_eop[seg] = b_eop[seg];
          f_empty[seg*EW+:EW] = b_empty[seg*EW+:EW];
          f_err[seg] = b_eop[seg] && b_frame_err[seg];
        end
      end
      build = {f_pending, f_err, f_empty, f_eop, f_data};
    end
  endfunction

  reg [         128*NUM_SEG-1:0] q_data       [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_sop        [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_eop        [0:DEPTH-1];
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] q_empty      [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_dlast      [0:DEPTH-1];
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] q_dlast_pos  [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_strip      [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_long       [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_ends       [0:DEPTH-1];
  reg [             NUM_SEG-1:0] q_frame_err  [0:DEPTH-1];
  reg [                 128-1:0] q_next       [0:DEPTH-1];
  reg [               DEPTH-1:0] q_next_dlast;
  reg [        `ORB_EMPTY_W-1:0] q_next_pos   [0:DEPTH-1];
  reg [               DEPTH-1:0] q_open_strip;
  reg [               DEPTH-1:0] q_res;
  reg [               DEPTH-1:0] q_res_err;
  reg [                     1:0] count;

  // Build the head beat from itself and its attached segment
  reg [         128*NUM_SEG-1:0] head_data;
  reg [             NUM_SEG-1:0] head_sop;
  reg [             NUM_SEG-1:0] head_eop;
  reg [          EW*NUM_SEG-1:0] head_empty;
  reg [             NUM_SEG-1:0] head_err;
  reg [             NUM_SEG-1:0] head_pending;
  always @(*) begin
    {head_pending, head_err, head_empty, head_eop, head_data} = build(
      q_data[0],
      q_sop[0],
      q_eop[0],
      q_empty[0],
      q_dlast[0],
      q_dlast_pos[0],
      q_strip[0],
      q_long[0],
      q_ends[0],
      q_frame_err[0],
      q_res_err[0],
      q_next[0],
      q_next_dlast[0],
      q_next_pos[0],
      q_open_strip[0],
      q_long[0][NUM_SEG-1]
    );
    head_sop = q_sop[0];

    // The queue has no reset, so the frame marks are cleared while it is
    // empty, and leave reset known
    if (count == 2'd0) begin
      head_sop = {NUM_SEG{1'b0}};
      head_eop = {NUM_SEG{1'b0}};
      head_err = {NUM_SEG{1'b0}};
      head_pending = {NUM_SEG{1'b0}};
    end
  end

  // Release the head once the verdicts of the frames that end in it are known
  wire head_ready = (count != 2'd0) && (head_pending == {NUM_SEG{1'b0}} || q_res[0]);
  wire pop = adv && head_ready;
  wire push = adv && in_valid && !chan_en;
  wire queue_overflow = push && !pop && (count == DEPTH);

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
        q_next[entry]       <= q_next[entry+1];
        q_next_dlast[entry] <= q_next_dlast[entry+1];
        q_next_pos[entry]   <= q_next_pos[entry+1];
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
          q_next[entry]       <= in_next;
          q_next_dlast[entry] <= in_next_dlast;
          q_next_pos[entry]   <= in_next_dlast_pos;
          q_open_strip[entry] <= in_open_strip;
          q_res[entry]        <= 1'b0;
          q_res_err[entry]    <= 1'b0;
        end
      end
    end
  end

  // Channelized mode: a beat leaves as it arrives, unless a frame ends in it
  // whose verdict comes with the channel's next beat. Then it waits, built,
  // until that beat arrives and both leave, the held one first.
  generate
    if (NUM_CHAN > 1) begin : gen_chan
      localparam CHAN_IDX_W = $clog2(NUM_CHAN);
      reg [NUM_CHAN-1:0] hold_valid;
      reg [128*NUM_SEG-1:0] hold_data[0:NUM_CHAN-1];
      reg [NUM_SEG-1:0] hold_sop[0:NUM_CHAN-1];
      reg [NUM_SEG-1:0] hold_eop[0:NUM_CHAN-1];
      reg [EW*NUM_SEG-1:0] hold_empty[0:NUM_CHAN-1];
      reg [NUM_SEG-1:0] hold_err[0:NUM_CHAN-1];
      reg [NUM_SEG-1:0] hold_pending[0:NUM_CHAN-1];

      wire [CHAN_IDX_W-1:0] index = in_chan[CHAN_IDX_W-1:0];
      wire take = adv && in_valid && chan_en;

      // Strip the arriving beat with its attached segment
      wire [BUILD_W-1:0] self_beat = build(
          in_data,
          in_sop,
          in_eop,
          in_empty,
          in_dlast,
          in_dlast_pos,
          in_strip,
          in_long,
          in_ends,
          in_frame_err,
          1'b0,
          in_next,
          in_next_dlast,
          in_next_dlast_pos,
          in_open_strip,
          in_long[NUM_SEG-1]
      );
      wire self_pending = |self_beat[B_PEND+:NUM_SEG];
      wire held_out = take && hold_valid[index];
      wire self_out = take && !self_pending;

      // Complete the held beat with the verdict of the arriving one
      wire [NUM_SEG-1:0] held_err = hold_err[index] | (hold_pending[index] & {NUM_SEG{in_res_err}});

      always @(posedge clk) begin
        if (rst) begin
          hold_valid <= {NUM_CHAN{1'b0}};
        end else if (take) begin
          hold_valid[index] <= self_pending;
        end
      end

      always @(posedge clk) begin
        if (take && self_pending) begin
          hold_data[index]    <= self_beat[0+:128*NUM_SEG];
          hold_sop[index]     <= in_sop;
          hold_eop[index]     <= self_beat[B_EOP+:NUM_SEG];
          hold_empty[index]   <= self_beat[B_EMPTY+:EW*NUM_SEG];
          hold_err[index]     <= self_beat[B_ERR+:NUM_SEG];
          hold_pending[index] <= self_beat[B_PEND+:NUM_SEG];
        end
      end

      assign out_valid = chan_en ? (held_out || self_out) : pop;
      assign out_chan = chan_en ? in_chan : {`ORB_CHAN_W{1'b0}};
      assign out_data = !chan_en ? head_data : held_out ? hold_data[index] : self_beat[0+:128*NUM_SEG];
      assign out_sop = !chan_en ? head_sop : held_out ? hold_sop[index] : in_sop;
      assign out_eop = !chan_en ? head_eop : held_out ? hold_eop[index] : self_beat[B_EOP+:NUM_SEG];
      assign out_empty = !chan_en ? head_empty :
          held_out ? hold_empty[index] : self_beat[B_EMPTY+:EW*NUM_SEG];
      assign out_err = !chan_en ? head_err : held_out ? held_err : self_beat[B_ERR+:NUM_SEG];
      assign out2_valid = held_out && self_out;
      assign out2_data = self_beat[0+:128*NUM_SEG];
      assign out2_sop = in_sop;
      assign out2_eop = self_beat[B_EOP+:NUM_SEG];
      assign out2_empty = self_beat[B_EMPTY+:EW*NUM_SEG];
      assign out2_err = self_beat[B_ERR+:NUM_SEG];
      assign overflow = queue_overflow;

      // The verdict of a frame whose output ends in the held beat comes with
      // the channel's next beat in the large build
      assign res_late = held_out && !in_res_valid;
    end else begin : gen_one
      assign out_valid = pop;
      assign out_chan = {`ORB_CHAN_W{1'b0}};
      assign out_data = head_data;
      assign out_sop = head_sop;
      assign out_eop = head_eop;
      assign out_empty = head_empty;
      assign out_err = head_err;
      assign out2_valid = 1'b0;
      assign out2_data = {128 * NUM_SEG{1'b0}};
      assign out2_sop = {NUM_SEG{1'b0}};
      assign out2_eop = {NUM_SEG{1'b0}};
      assign out2_empty = {EW * NUM_SEG{1'b0}};
      assign out2_err = {NUM_SEG{1'b0}};
      assign overflow = queue_overflow;
      assign res_late = 1'b0;
    end
  endgenerate

endmodule
