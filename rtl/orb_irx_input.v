// Ingress input stage

`include "orb_macsec_defs.vh"

module orb_irx_input #(
    parameter NUM_SEG = `ORB_L_NUM_SEG,
    parameter MAX_SOF = `ORB_L_MAX_SOF
) (
    input wire clk,
    input wire rst,
    input wire adv_next,
    input wire init_busy,

    input  wire                            s_irx_valid,
    output wire                            s_irx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_irx_data,
    input  wire [             NUM_SEG-1:0] s_irx_sop,
    input  wire [             NUM_SEG-1:0] s_irx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_irx_empty,
    input  wire [             NUM_SEG-1:0] s_irx_err,

    input  wire                  tok_valid,
    output wire                  tok_ready,
    input  wire [`ORB_TOK_W-1:0] tok,

    output wire                            i_valid,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] i_data,
    output wire [          `ORB_SEG_W-1:0] i_next,
    output wire [             NUM_SEG-1:0] i_sop,
    output wire [             NUM_SEG-1:0] i_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_empty,
    output wire [             NUM_SEG-1:0] i_err,
    output wire [             NUM_SEG-1:0] i_dlast,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_dlast_pos,
    output wire [  `ORB_SEG_W*MAX_SOF-1:0] i_icv,
    output wire [             NUM_SEG-1:0] i_len_bad,
    output wire [          `ORB_TOK_W-1:0] i_tok
);

  // Hold enough beats behind the head to see the sixth segment of any frame
  // that starts in it, which decides SL against the length.
  localparam LOOK = (5 + NUM_SEG - 1) / NUM_SEG;
  localparam DEPTH = LOOK + 1;
  // One spare slot lets ready come from the fill count alone
  localparam SLOTS = DEPTH + 1;
  localparam WSEG = DEPTH * NUM_SEG;
  localparam SLOT_W = $clog2(SLOTS);
  localparam SEG_W = `ORB_SEG_W;
  localparam BEAT_W = SEG_W * NUM_SEG;
  localparam CNT_W = $clog2(SLOTS) + 1;
  localparam PTR_W = $clog2(NUM_SEG + 1);
  localparam [PTR_W-1:0] MAX_CNT = MAX_SOF[PTR_W-1:0];
  localparam [PTR_W-1:0] LAST_CUT = NUM_SEG[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_CNT = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] LIMIT_CNT = SLOTS[CNT_W-1:0];
  localparam [SLOT_W:0] RING = SLOTS[SLOT_W:0];

  // Copy the hold enable for the ring and for the output registers
  wire [1:0] adv_copy;
  wire adv = adv_copy[0];
  wire adv_out = adv_copy[1];

  orb_copy_reg #(
      .COPIES(2),
      .RESET (1)
  ) adv_copies (
      .clk(clk),
      .rst(rst),
      .d  (adv_next),
      .q  (adv_copy)
  );

  // Held beats in a ring, read from the head slot onwards
  reg [SLOTS*BEAT_W-1:0] slot_data_reg;
  reg [SLOTS*NUM_SEG-1:0] slot_use_reg;
  reg [SLOTS*NUM_SEG-1:0] slot_sop_reg;
  reg [SLOTS*NUM_SEG-1:0] slot_eop_reg;
  reg [SLOTS*NUM_SEG-1:0] slot_err_reg;
  reg [SLOTS*NUM_SEG*4-1:0] slot_empty_reg;
  reg [SLOTS-1:0] slot_open_reg;
  reg [SLOT_W-1:0] head_slot_reg;
  reg [CNT_W-1:0] win_count_reg;
  reg arr_open_reg;
  reg [PTR_W-1:0] head_ptr_reg;

  // Frame open across the head boundary
  reg cont_good_reg;
  reg cont_sl_reg;
  reg [2:0] cont_dseg_reg;
  reg [3:0] cont_dpos_reg;
  reg [2:0] cont_index_reg;

  // Held token
  reg tok_hold_valid_reg;
  reg [`ORB_TOK_W-1:0] tok_hold_reg;
  reg [CNT_W-1:0] tok_wait_reg;

  // Output registers
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [SEG_W-1:0] out_next_reg;
  reg [NUM_SEG-1:0] out_sop_reg;
  reg [NUM_SEG-1:0] out_eop_reg;
  reg [NUM_SEG*4-1:0] out_empty_reg;
  reg [NUM_SEG-1:0] out_err_reg;
  reg [NUM_SEG-1:0] out_dlast_reg;
  reg [NUM_SEG*4-1:0] out_dlast_pos_reg;
  reg [SEG_W*MAX_SOF-1:0] out_icv_reg;
  reg [NUM_SEG-1:0] out_len_bad_reg;
  reg [`ORB_TOK_W-1:0] out_tok_reg;

  // Arrival normalisation
  reg [NUM_SEG-1:0] arr_use;
  reg [NUM_SEG-1:0] arr_eop;
  reg [NUM_SEG-1:0] arr_err;
  reg [NUM_SEG*4-1:0] arr_empty;
  reg [NUM_SEG:0] arr_open;
  reg arr_patch;

  // Head frame starts
  reg [NUM_SEG-1:0] start_good;
  reg [NUM_SEG-1:0] start_sl;
  reg [NUM_SEG-1:0] start_len_bad;
  reg [NUM_SEG*3-1:0] start_dseg;
  reg [NUM_SEG*4-1:0] start_dpos;

  // Head tail settling
  reg [NUM_SEG-1:0] head_dlast;
  reg [NUM_SEG*4-1:0] head_dlast_pos;
  reg last_good;
  reg last_sl;
  reg [2:0] last_dseg;
  reg [3:0] last_dpos;
  reg [2:0] last_index;

  // Window seen from the head
  reg [WSEG*SEG_W-1:0] win_data;
  reg [WSEG-1:0] win_use;
  reg [WSEG-1:0] win_sop;
  reg [WSEG-1:0] win_eop;
  reg [NUM_SEG-1:0] head_err;
  reg [WSEG*4-1:0] win_empty;

  // Splitter
  reg [PTR_W-1:0] cut;
  reg [NUM_SEG-1:0] part;
  reg [SEG_W*MAX_SOF-1:0] part_icv;

  wire full = (win_count_reg >= FULL_CNT);
  wire releasable;
  wire final_part = (cut == LAST_CUT);
  wire pop = adv && releasable && final_part;
  wire push = s_irx_valid && s_irx_ready;
  wire tok_accept = tok_valid && tok_ready;
  wire tok_emit = adv && tok_hold_valid_reg && (tok_wait_reg == {CNT_W{1'b0}});
  reg [SLOT_W-1:0] push_slot;
  reg [SLOT_W-1:0] newest_slot;
  wire [       CNT_W-1:0] count_next = win_count_reg + {{(CNT_W - 1) {1'b0}}, push}
                                       - {{(CNT_W - 1) {1'b0}}, pop};

  // Locate the newest beat and the free slot after it
  always @* begin
    if ({1'b0, head_slot_reg} + win_count_reg >= RING)
      push_slot = head_slot_reg + win_count_reg[SLOT_W-1:0] - SLOTS[SLOT_W-1:0];
    else push_slot = head_slot_reg + win_count_reg[SLOT_W-1:0];
    if (push_slot == {SLOT_W{1'b0}}) newest_slot = SLOTS[SLOT_W-1:0] - 1'b1;
    else newest_slot = push_slot - 1'b1;
  end

  // Release the head once the window is full or holds no open frame
  wire newest_open = slot_open_reg[newest_slot];

  assign releasable  = (win_count_reg != {CNT_W{1'b0}}) && (full || !newest_open);

  // Hold the input once the spare slot has filled during a split
  assign s_irx_ready = !rst && adv && !init_busy && (win_count_reg != LIMIT_CNT);
  assign tok_ready   = !rst && !init_busy && !tok_hold_valid_reg;

  // Normalise arriving segments
  integer k;
  always @* begin
    arr_open[0] = arr_open_reg;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      arr_use[k] = s_irx_sop[k] || arr_open[k];
      arr_open[k+1] = arr_use[k] && !s_irx_eop[k];
    end
    arr_patch = s_irx_sop[0] && arr_open[0];
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      arr_eop[k] = arr_use[k] && s_irx_eop[k];
      arr_err[k] = arr_eop[k] && s_irx_err[k];
      arr_empty[4*k+:4] = s_irx_empty[4*k+:4];
      // Close a frame that a new start cuts short, with err set
      if (k < NUM_SEG - 1) begin
        if (s_irx_sop[k+1] && arr_open[k+1]) begin
          arr_eop[k] = 1'b1;
          arr_err[k] = 1'b1;
          arr_empty[4*k+:4] = 4'd0;
        end
      end
    end
  end

  // Check each head start against its length
  integer       m;
  integer       j;
  reg           hdr_sc;
  reg     [5:0] hdr_sl;
  reg           hdr_tagged;
  reg           found;
  reg     [7:0] len;
  reg     [7:0] tag_len;
  reg     [7:0] expect_len;
  reg     [6:0] dlast_rel;
  always @* begin
    start_good = {NUM_SEG{1'b0}};
    start_sl = {NUM_SEG{1'b0}};
    start_len_bad = {NUM_SEG{1'b0}};
    start_dseg = {NUM_SEG * 3{1'b0}};
    start_dpos = {NUM_SEG * 4{1'b0}};
    for (m = 0; m < NUM_SEG; m = m + 1) begin
      hdr_tagged = {win_data[SEG_W*m+96+:8], win_data[SEG_W*m+104+:8]} == `ORB_ETYPE_MACSEC;
      hdr_sc = win_data[SEG_W*m+117];
      hdr_sl = win_data[SEG_W*m+120+:6];

      // Find the end within the first six segments
      found = 1'b0;
      len = 8'd0;
      for (j = 5; j >= 0; j = j - 1) begin
        if (win_eop[m+j]) begin
          found = 1'b1;
          len   = 8'd16 * j[7:0] + 8'd16 - {4'd0, win_empty[4*(m+j)+:4]};
        end
      end

      tag_len = hdr_sc ? 8'd16 : 8'd8;
      expect_len = 8'd28 + tag_len + {2'b00, hdr_sl};
      dlast_rel = 7'd11 + tag_len[6:0] + {1'b0, hdr_sl};
      start_sl[m] = hdr_sl != 6'd0;
      if (hdr_sl >= 6'd48 || (found && len < 8'd28 + tag_len)) start_len_bad[m] = 1'b1;
      else if (!start_sl[m]) start_len_bad[m] = found && len < 8'd76 + tag_len;
      else
        start_len_bad[m] = !(found && (len == expect_len || (len == 8'd60 && expect_len < 8'd60)));
      start_len_bad[m] = start_len_bad[m] && hdr_tagged && win_sop[m];
      start_good[m] = hdr_tagged && !start_len_bad[m];
      start_dseg[3*m+:3] = dlast_rel[6:4];
      start_dpos[4*m+:4] = dlast_rel[3:0];
    end
  end

  // Settle the tail of every frame in the head
  reg           own_good;
  reg           own_sl;
  reg     [2:0] own_dseg;
  reg     [3:0] own_dpos;
  reg     [3:0] own_index;
  integer       n;
  always @* begin
    head_dlast = {NUM_SEG{1'b0}};
    head_dlast_pos = {NUM_SEG * 4{1'b0}};
    last_good = 1'b0;
    last_sl = 1'b0;
    last_dseg = 3'd0;
    last_dpos = 4'd0;
    last_index = 3'd0;
    for (m = 0; m < NUM_SEG; m = m + 1) begin
      own_good = cont_good_reg;
      own_sl = cont_sl_reg;
      own_dseg = cont_dseg_reg;
      own_dpos = cont_dpos_reg;
      own_index = {1'b0, cont_index_reg} + m[3:0];
      for (n = 0; n <= m; n = n + 1) begin
        if (win_sop[n]) begin
          own_good = start_good[n];
          own_sl = start_sl[n];
          own_dseg = start_dseg[3*n+:3];
          own_dpos = start_dpos[4*n+:4];
          own_index = m[3:0] - n[3:0];
        end
      end
      if (own_sl) begin
        head_dlast[m] = own_index == {1'b0, own_dseg};
        head_dlast_pos[4*m+:4] = own_dpos;
      end else begin
        head_dlast[m] = !win_eop[m] && win_eop[m+1] && !win_sop[m+1];
        head_dlast_pos[4*m+:4] = 4'd15 - win_empty[4*(m+1)+:4];
      end
      head_dlast[m] = head_dlast[m] && own_good && win_use[m];
      if (m == NUM_SEG - 1) begin
        last_good = own_good && win_use[m] && !win_eop[m];
        last_sl = own_sl;
        last_dseg = own_dseg;
        last_dpos = own_dpos;
        last_index = (own_index >= 4'd6) ? 3'd7 : own_index[2:0] + 3'd1;
      end
    end
  end

  // Cut the head at the last frame boundary that keeps the limits
  reg [PTR_W-1:0] count_sop;
  reg [PTR_W-1:0] count_eop;
  reg [PTR_W-1:0] count_dlast;
  integer c;
  always @* begin
    cut = head_ptr_reg + 1'b1;
    count_sop = {PTR_W{1'b0}};
    count_eop = {PTR_W{1'b0}};
    count_dlast = {PTR_W{1'b0}};
    for (c = 1; c <= NUM_SEG; c = c + 1) begin
      if (c[PTR_W-1:0] > head_ptr_reg) begin
        count_sop   = count_sop + {{(PTR_W - 1) {1'b0}}, win_sop[c-1]};
        count_eop   = count_eop + {{(PTR_W - 1) {1'b0}}, win_eop[c-1]};
        count_dlast = count_dlast + {{(PTR_W - 1) {1'b0}}, head_dlast[c-1]};
        if ((c == NUM_SEG || !win_use[c] || win_sop[c])
            && count_sop <= MAX_CNT && count_eop <= MAX_CNT && count_dlast <= MAX_CNT)
          cut = c[PTR_W-1:0];
      end
    end
    for (k = 0; k < NUM_SEG; k = k + 1)
    part[k] = k[PTR_W-1:0] >= head_ptr_reg && k[PTR_W-1:0] < cut;
  end

  // Pick the ICV of each end slot, counting dlast from the split pointer so
  // that the select does not wait for the cut
  integer slot;
  reg [2*SEG_W-1:0] pair;
  reg [3:0] pair_pos;
  reg [PTR_W-1:0] rank;
  always @* begin
    part_icv = {SEG_W * MAX_SOF{1'b0}};
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      pair = {2 * SEG_W{1'b0}};
      pair_pos = 4'd0;
      rank = {PTR_W{1'b0}};
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        if (head_dlast[k] && k[PTR_W-1:0] >= head_ptr_reg) begin
          if (rank == slot[PTR_W-1:0]) begin
            pair = win_data[SEG_W*k+:2*SEG_W];
            pair_pos = head_dlast_pos[4*k+:4];
          end
          rank = rank + 1'b1;
        end
      end
      part_icv[SEG_W*slot+:SEG_W] = pair[8*pair_pos+8+:SEG_W];
    end
  end

  // Rotate the ring so that the head comes first
  integer w;
  integer p;
  reg [SLOT_W:0] phys;
  always @* begin
    win_data  = {WSEG * SEG_W{1'b0}};
    win_use   = {WSEG{1'b0}};
    win_sop   = {WSEG{1'b0}};
    win_eop   = {WSEG{1'b0}};
    head_err  = {NUM_SEG{1'b0}};
    win_empty = {WSEG * 4{1'b0}};
    for (w = 0; w < DEPTH; w = w + 1) begin
      phys = {1'b0, head_slot_reg} + w[SLOT_W:0];
      if (phys >= RING) phys = phys - RING;
      for (p = 0; p < SLOTS; p = p + 1) begin
        if (phys == p[SLOT_W:0]) begin
          win_data[BEAT_W*w+:BEAT_W]  = slot_data_reg[BEAT_W*p+:BEAT_W];
          win_use[NUM_SEG*w+:NUM_SEG] = slot_use_reg[NUM_SEG*p+:NUM_SEG];
          win_sop[NUM_SEG*w+:NUM_SEG] = slot_sop_reg[NUM_SEG*p+:NUM_SEG];
          win_eop[NUM_SEG*w+:NUM_SEG] = slot_eop_reg[NUM_SEG*p+:NUM_SEG];
          if (w == 0) head_err = slot_err_reg[NUM_SEG*p+:NUM_SEG];
          win_empty[4*NUM_SEG*w+:4*NUM_SEG] = slot_empty_reg[4*NUM_SEG*p+:4*NUM_SEG];
        end
      end
    end
  end

  // Write the arriving beat into its slot
  always @(posedge clk) begin
    for (p = 0; p < SLOTS; p = p + 1) begin
      if (push && push_slot == p[SLOT_W-1:0]) begin
        slot_data_reg[BEAT_W*p+:BEAT_W] <= s_irx_data;
        slot_err_reg[NUM_SEG*p+:NUM_SEG] <= arr_err;
        slot_empty_reg[4*NUM_SEG*p+:4*NUM_SEG] <= arr_empty;
      end

      // Close the newest held beat when a start cuts its frame short
      if (push && arr_patch && newest_slot == p[SLOT_W-1:0]) begin
        slot_err_reg[NUM_SEG*p+NUM_SEG-1] <= 1'b1;
        slot_empty_reg[4*(NUM_SEG*p+NUM_SEG-1)+:4] <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_use_reg  <= {SLOTS * NUM_SEG{1'b0}};
      slot_sop_reg  <= {SLOTS * NUM_SEG{1'b0}};
      slot_eop_reg  <= {SLOTS * NUM_SEG{1'b0}};
      slot_open_reg <= {SLOTS{1'b0}};
    end else begin
      for (p = 0; p < SLOTS; p = p + 1) begin
        if (push && push_slot == p[SLOT_W-1:0]) begin
          slot_use_reg[NUM_SEG*p+:NUM_SEG] <= arr_use;
          slot_sop_reg[NUM_SEG*p+:NUM_SEG] <= s_irx_sop;
          slot_eop_reg[NUM_SEG*p+:NUM_SEG] <= arr_eop;
          slot_open_reg[p] <= arr_open[NUM_SEG];
        end
        if (push && arr_patch && newest_slot == p[SLOT_W-1:0]) begin
          slot_eop_reg[NUM_SEG*p+NUM_SEG-1] <= 1'b1;
          slot_open_reg[p] <= 1'b0;
        end
      end
    end
  end

  // Track window fill, split pointer and the open frame
  always @(posedge clk) begin
    if (rst) begin
      win_count_reg <= {CNT_W{1'b0}};
      head_slot_reg <= {SLOT_W{1'b0}};
      arr_open_reg <= 1'b0;
      head_ptr_reg <= {PTR_W{1'b0}};
      cont_good_reg <= 1'b0;
      cont_sl_reg <= 1'b0;
      cont_dseg_reg <= 3'd0;
      cont_dpos_reg <= 4'd0;
      cont_index_reg <= 3'd0;
    end else begin
      win_count_reg <= count_next;
      if (pop) begin
        if (head_slot_reg == SLOTS[SLOT_W-1:0] - 1'b1) head_slot_reg <= {SLOT_W{1'b0}};
        else head_slot_reg <= head_slot_reg + 1'b1;
      end
      if (push) arr_open_reg <= arr_open[NUM_SEG];
      if (adv && releasable) head_ptr_reg <= final_part ? {PTR_W{1'b0}} : cut;
      if (pop) begin
        cont_good_reg <= last_good;
        cont_sl_reg <= last_sl;
        cont_dseg_reg <= last_dseg;
        cont_dpos_reg <= last_dpos;
        cont_index_reg <= last_index;
      end
    end
  end

  // Hold a token until every beat accepted with it has left
  always @(posedge clk) begin
    if (rst) begin
      tok_hold_valid_reg <= 1'b0;
      tok_wait_reg <= {CNT_W{1'b0}};
    end else if (tok_accept) begin
      tok_hold_valid_reg <= 1'b1;
      tok_wait_reg <= count_next;
    end else if (tok_emit) begin
      tok_hold_valid_reg <= 1'b0;
    end else if (pop && tok_hold_valid_reg) begin
      tok_wait_reg <= tok_wait_reg - 1'b1;
    end
    if (tok_accept) tok_hold_reg <= tok;
  end

  // Register the emitted part
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_sop_reg   <= {NUM_SEG{1'b0}};
      out_eop_reg   <= {NUM_SEG{1'b0}};
      out_dlast_reg <= {NUM_SEG{1'b0}};
      out_err_reg   <= {NUM_SEG{1'b0}};
      out_tok_reg   <= {`ORB_TOK_W{1'b0}};
    end else if (adv_out) begin
      out_valid_reg <= releasable && |(win_use[NUM_SEG-1:0] & part);
      out_sop_reg   <= releasable ? win_sop[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_eop_reg   <= releasable ? win_eop[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_dlast_reg <= releasable ? head_dlast & part : {NUM_SEG{1'b0}};
      out_err_reg   <= releasable ? head_err & part : {NUM_SEG{1'b0}};
      out_tok_reg   <= tok_emit ? tok_hold_reg : {`ORB_TOK_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (adv_out) begin
      out_data_reg <= win_data[BEAT_W-1:0];
      out_next_reg <= win_data[BEAT_W+:SEG_W];
      out_empty_reg <= win_empty[4*NUM_SEG-1:0];
      out_dlast_pos_reg <= head_dlast_pos;
      out_icv_reg <= part_icv;
      out_len_bad_reg <= start_len_bad & part;
    end
  end

  assign i_valid = out_valid_reg;
  assign i_data = out_data_reg;
  assign i_next = out_next_reg;
  assign i_sop = out_sop_reg;
  assign i_eop = out_eop_reg;
  assign i_empty = out_empty_reg;
  assign i_err = out_err_reg;
  assign i_dlast = out_dlast_reg;
  assign i_dlast_pos = out_dlast_pos_reg;
  assign i_icv = out_icv_reg;
  assign i_len_bad = out_len_bad_reg;
  assign i_tok = out_tok_reg;

endmodule
