// Ingress input window, tails and cut

`include "orb_macsec_defs.vh"

module orb_irx_input_window #(
    parameter NUM_SEG = 8,
    parameter MAX_SOF = 2,
    parameter DEPTH   = 2,
    parameter WSEG    = 16,
    parameter PTR_W   = 4
) (
    input wire [`ORB_SEG_W*WSEG-1:0] win_data,
    input wire [           WSEG-1:0] win_use,
    input wire [           WSEG-1:0] win_sop,
    input wire [           WSEG-1:0] win_eop,
    input wire [           WSEG-1:0] win_err,
    input wire [         4*WSEG-1:0] win_empty,
    input wire [          DEPTH-1:0] win_have,
    input wire [          PTR_W-1:0] base_ptr,

    input wire       cont_good,
    input wire       cont_sl,
    input wire       cont_sc,
    input wire [6:0] cont_rel,
    input wire [2:0] cont_index,
    input wire       cont_check,
    input wire       cont_skip,

    output reg [  NUM_SEG-1:0] start_len_bad,
    output reg [  NUM_SEG-1:0] head_dlast,
    output reg [4*NUM_SEG-1:0] head_dlast_pos,
    output reg [  NUM_SEG-1:0] head_skip,
    output reg [  NUM_SEG-1:0] head_end_bad,

    output reg       last_good,
    output reg       last_sl,
    output reg       last_sc,
    output reg [6:0] last_rel,
    output reg [2:0] last_index,
    output reg       last_check,
    output reg       last_skip,

    output reg       next_open,
    output reg       next_dlast,
    output reg [3:0] next_dlast_pos,
    output reg       next_end,
    output reg       next_bad,
    output reg       next_err,

    output reg [             PTR_W-1:0] cut,
    output reg [`ORB_SEG_W*MAX_SOF-1:0] part_icv
);

  localparam SEG_W = `ORB_SEG_W;
  localparam [PTR_W-1:0] MAX_CNT = MAX_SOF[PTR_W-1:0];
  localparam [PTR_W-1:0] LAST_CUT = NUM_SEG[PTR_W-1:0];
  // Segments of the frame's first beat and the next one, which decide
  // whether its length is known when it leaves
  localparam KNOWN_SEG = 2 * NUM_SEG;
  // Only below four segments a beat can a frame cut at a beat's end have its
  // output end in the beat before
  localparam LATE_CUT = (NUM_SEG < 4) ? 1 : 0;

  // Length of a frame ending in a segment, saturated past 112 bytes
  function automatic [7:0] end_len;
    input [4:0] index;
    input [3:0] empty;
    reg [2:0] sat;
    begin
      sat = (index > 5'd7) ? 3'd7 : index[2:0];
      end_len = {1'b0, sat, 4'd0} + 8'd16 - {4'd0, empty};
    end
  endfunction

  // Length against SL, for a frame whose SL is below 48
  function automatic len_mismatch;
    input [7:0] len;
    input sc;
    input sl;
    input [6:0] rel;
    reg [7:0] tag_len;
    reg [7:0] expect_len;
    begin
      tag_len = sc ? 8'd16 : 8'd8;
      expect_len = {1'b0, rel} + 8'd17;
      if (len < 8'd28 + tag_len) len_mismatch = 1'b1;
      else if (!sl) len_mismatch = len < 8'd76 + tag_len;
      else len_mismatch = !(len == expect_len || (len == 8'd60 && expect_len < 8'd60));
    end
  endfunction

  // Check each start against the length seen in its beat and the next
  integer m;
  integer j;
  reg hdr_sc;
  reg [5:0] hdr_sl;
  reg hdr_tagged;
  reg found;
  reg known;
  reg len_wrong;
  reg [7:0] len;
  reg [NUM_SEG-1:0] start_good;
  reg [NUM_SEG-1:0] start_check;
  reg [NUM_SEG-1:0] start_sl;
  reg [NUM_SEG-1:0] start_sc;
  reg [7*NUM_SEG-1:0] start_rel;
  always @* begin
    start_good = {NUM_SEG{1'b0}};
    start_check = {NUM_SEG{1'b0}};
    start_sl = {NUM_SEG{1'b0}};
    start_sc = {NUM_SEG{1'b0}};
    start_len_bad = {NUM_SEG{1'b0}};
    start_rel = {7 * NUM_SEG{1'b0}};
    for (m = 0; m < NUM_SEG; m = m + 1) begin
      hdr_tagged = {win_data[SEG_W*m+96+:8], win_data[SEG_W*m+104+:8]} == `ORB_ETYPE_MACSEC;
      hdr_sc = win_data[SEG_W*m+117];
      hdr_sl = win_data[SEG_W*m+120+:6];

      // Find the end within the first six segments
      found = 1'b0;
      len = 8'd0;
      for (j = 5; j >= 0; j = j - 1) begin
        if (m + j < KNOWN_SEG && win_eop[m+j]) begin
          found = 1'b1;
          len   = 8'd16 * j[7:0] + 8'd16 - {4'd0, win_empty[4*(m+j)+:4]};
        end
      end
      known = found || m + 5 < KNOWN_SEG;

      start_sl[m] = hdr_sl != 6'd0;
      start_sc[m] = hdr_sc;
      start_rel[7*m+:7] = 7'd11 + (hdr_sc ? 7'd16 : 7'd8) + {1'b0, hdr_sl};
      // Call the check in every pass, so that its arguments form no latch
      len_wrong = len_mismatch(len, hdr_sc, start_sl[m], start_rel[7*m+:7]);
      if (hdr_sl >= 6'd48) start_len_bad[m] = 1'b1;
      else if (!found) start_len_bad[m] = known && start_sl[m];
      else start_len_bad[m] = len_wrong;
      start_len_bad[m] = start_len_bad[m] && hdr_tagged && win_sop[m];
      start_good[m] = hdr_tagged && !start_len_bad[m];
      start_check[m] = !known && hdr_sl < 6'd48;
    end
  end

  // Settle the tail of every frame in the beat
  integer n;
  reg own_good;
  reg own_sl;
  reg own_sc;
  reg [6:0] own_rel;
  reg [3:0] own_index;
  reg own_check;
  reg own_skip;
  reg at_dlast;
  reg cut_short;
  reg end_wrong;
  reg [3:0] eop_pos;
  reg [3:0] last_own_index;
  reg late_end;
  always @* begin
    head_dlast = {NUM_SEG{1'b0}};
    head_dlast_pos = {NUM_SEG * 4{1'b0}};
    head_skip = {NUM_SEG{1'b0}};
    head_end_bad = {NUM_SEG{1'b0}};

    // Find a frame without SL from the channel's earlier beat whose output
    // end lies in that beat, although the beat left without its end. Only
    // a start that arrived after that beat's release ends a frame so.
    late_end = LATE_CUT != 0 && cont_good && !cont_skip && !cont_sl && !win_sop[0]
        && !win_eop[0] && !win_sop[1] && win_eop[1] && (cont_sc || win_empty[7]);

    for (m = 0; m < NUM_SEG; m = m + 1) begin
      own_good = cont_good;
      own_sl = cont_sl;
      own_sc = cont_sc;
      own_rel = cont_rel;
      own_index = {1'b0, cont_index} + m[3:0];
      own_check = cont_check;
      own_skip = cont_skip;
      for (n = 0; n <= m; n = n + 1) begin
        if (win_sop[n]) begin
          own_good = start_good[n];
          own_sl = start_sl[n];
          own_sc = start_sc[n];
          own_rel = start_rel[7*n+:7];
          own_index = m[3:0] - n[3:0];
          own_check = start_check[n];
          own_skip = 1'b0;
        end
      end

      // Take dlast from SL, or from the end, and move it to a short frame's end
      eop_pos   = 4'd15 - win_empty[4*m+:4];
      at_dlast  = 1'b0;
      cut_short = 1'b0;
      if (own_sl) begin
        at_dlast = own_index == {1'b0, own_rel[6:4]};
        cut_short = win_eop[m] && (own_index < {1'b0, own_rel[6:4]}
            || (at_dlast && eop_pos < own_rel[3:0]));
        head_dlast[m] = at_dlast || cut_short;
        head_dlast_pos[4*m+:4] = cut_short ? eop_pos : own_rel[3:0];
      end else begin
        head_dlast[m] = !win_eop[m] && win_eop[m+1] && !win_sop[m+1];
        head_dlast_pos[4*m+:4] = 4'd15 - win_empty[4*(m+1)+:4];

        // Move a late cut frame's dlast to its last byte, so that its output
        // ends in this beat
        if (late_end && m == 0) head_dlast[m] = 1'b0;
        if (late_end && m == 1) begin
          head_dlast[m] = 1'b1;
          head_dlast_pos[4*m+:4] = eop_pos;
        end
      end
      head_dlast[m] = head_dlast[m] && own_good && !own_skip && win_use[m];
      head_skip[m] = own_skip && win_use[m];
      end_wrong =
          len_mismatch(end_len({1'b0, own_index}, win_empty[4*m+:4]), own_sc, own_sl, own_rel);
      head_end_bad[m] = win_eop[m] && win_use[m] && own_good && own_check && !own_skip && end_wrong;

      // Keep the state of the frame open at the beat's end
      next_open = win_use[m] && !win_eop[m];
      last_good = own_good && next_open && !own_skip;
      last_skip = own_skip && next_open;
      last_check = own_check && next_open;
      last_sl = own_sl;
      last_sc = own_sc;
      last_rel = own_rel;
      last_index = (own_index >= 4'd6) ? 3'd7 : own_index[2:0] + 3'd1;
      last_own_index = own_index;
    end
  end

  // Find the end of the frame open at the beat's end in the beats held after
  // it, and decide whether its output ends in this beat
  integer d;
  reg end_found;
  reg [4:0] end_step;
  reg [4:0] end_index;
  reg [3:0] end_pos;
  reg end_err;
  reg [4:0] dlast_index;
  reg [3:0] dlast_pos;
  reg [4:0] have_index;
  reg [3:0] pad_seg;
  reg pad_in;
  reg out_here;
  reg [4:0] next_index;
  reg next_wrong;
  always @* begin
    end_found = 1'b0;
    end_step  = 5'd0;
    end_pos   = 4'd0;
    end_err   = 1'b0;
    for (d = NUM_SEG; d < WSEG; d = d + 1) begin
      if (win_eop[d] && !end_found) begin
        end_found = 1'b1;
        end_step  = d[4:0] - NUM_SEG[4:0] + 5'd1;
        end_pos   = 4'd15 - win_empty[4*d+:4];
        end_err   = win_err[d];
      end
    end
    end_index = {1'b0, last_own_index} + end_step;

    if (last_sl) begin
      dlast_index = {2'b00, last_rel[6:4]};
      dlast_pos   = last_rel[3:0];
      if (end_found && (end_index < dlast_index || (end_index == dlast_index
          && end_pos < dlast_pos))) begin
        dlast_index = end_index;
        dlast_pos   = end_pos;
      end
    end else if (end_found) begin
      dlast_index = end_index - 5'd1;
      dlast_pos   = end_pos;
    end else begin
      dlast_index = 5'd31;
      dlast_pos   = 4'd0;
    end

    // The MAC pads the frame to 60 bytes where its SL gives less
    pad_seg = ({1'b0, last_rel} + 8'd17 > 8'd60) ? {1'b0, last_rel[6:4]} + 4'd1 : 4'd3;
    have_index = {1'b0, last_own_index};
    for (d = 1; d < DEPTH; d = d + 1) if (win_have[d]) have_index = have_index + NUM_SEG[4:0];
    pad_in = {1'b0, pad_seg} <= have_index;

    next_index = {1'b0, last_own_index} + 5'd1;
    out_here = dlast_index <= {1'b0, last_own_index}
        || (dlast_index == next_index && (last_sc || dlast_pos < 4'd8));
    next_dlast = last_good && dlast_index == next_index;
    next_dlast_pos = dlast_pos;
    next_end = last_good && out_here && (end_found || (last_sl && pad_in));
    next_wrong = len_mismatch(end_len(end_index, 4'd15 - end_pos), last_sc, last_sl, last_rel);
    next_bad = next_end && (!end_found || next_wrong);
    next_err = next_end && end_found && end_err;
  end

  // Cut the beat at the last frame boundary that keeps the limits, counting
  // a frame finished with the beat as an end of its last part. The early end
  // decides only the last boundary, in a select after the count, because it
  // settles late.
  reg [PTR_W-1:0] count_sop;
  reg [PTR_W-1:0] count_eop;
  reg [PTR_W-1:0] count_dlast;
  reg [PTR_W-1:0] inner_cut;
  reg whole_ok;
  integer c;
  always @* begin
    inner_cut   = base_ptr + 1'b1;
    count_sop   = {PTR_W{1'b0}};
    count_eop   = {PTR_W{1'b0}};
    count_dlast = {PTR_W{1'b0}};
    for (c = 1; c <= NUM_SEG; c = c + 1) begin
      if (c[PTR_W-1:0] > base_ptr) begin
        count_sop   = count_sop + {{(PTR_W - 1) {1'b0}}, win_sop[c-1]};
        count_eop   = count_eop + {{(PTR_W - 1) {1'b0}}, win_eop[c-1]};
        count_dlast = count_dlast + {{(PTR_W - 1) {1'b0}}, head_dlast[c-1]};
        if (c < NUM_SEG && (!win_use[c] || win_sop[c])
            && count_sop <= MAX_CNT && count_eop <= MAX_CNT && count_dlast <= MAX_CNT)
          inner_cut = c[PTR_W-1:0];
      end
    end
    whole_ok = count_sop <= MAX_CNT && (next_end ? count_eop < MAX_CNT : count_eop <= MAX_CNT)
        && ((next_end && next_dlast) ? count_dlast < MAX_CNT : count_dlast <= MAX_CNT);
    cut = whole_ok ? LAST_CUT : inner_cut;
  end

  // Pick the ICV of each end slot, counting dlast from the split pointer so
  // that the select does not wait for the cut, and the segment after the
  // beat last
  integer slot;
  integer k;
  reg [2*SEG_W-1:0] pair;
  reg [3:0] pair_pos;
  reg [PTR_W-1:0] rank;
  reg mark;
  always @* begin
    part_icv = {SEG_W * MAX_SOF{1'b0}};
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      pair = {2 * SEG_W{1'b0}};
      pair_pos = 4'd0;
      rank = {PTR_W{1'b0}};
      for (k = 0; k <= NUM_SEG; k = k + 1) begin
        mark = (k == NUM_SEG) ? next_end && next_dlast : head_dlast[k%NUM_SEG];
        if (mark && k[PTR_W-1:0] >= base_ptr) begin
          if (rank == slot[PTR_W-1:0]) begin
            pair = win_data[SEG_W*k+:2*SEG_W];
            pair_pos = (k == NUM_SEG) ? next_dlast_pos : head_dlast_pos[4*(k%NUM_SEG)+:4];
          end
          rank = rank + 1'b1;
        end
      end
      part_icv[SEG_W*slot+:SEG_W] = pair[8*pair_pos+8+:SEG_W];
    end
  end

endmodule
