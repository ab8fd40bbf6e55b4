// Ingress input stage

`include "orb_macsec_defs.vh"

module orb_irx_input #(
    parameter NUM_SEG  = `ORB_L_NUM_SEG,
    parameter MAX_SOF  = `ORB_L_MAX_SOF,
    parameter NUM_CHAN = 1
) (
    input wire clk,
    input wire rst,
    input wire adv_next,
    input wire init_busy,
    input wire chan_en,

    input  wire                            s_irx_valid,
    input  wire [         `ORB_CHAN_W-1:0] s_irx_chan,
    output wire                            s_irx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_irx_data,
    input  wire [             NUM_SEG-1:0] s_irx_sop,
    input  wire [             NUM_SEG-1:0] s_irx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_irx_empty,
    input  wire [             NUM_SEG-1:0] s_irx_err,

    input  wire                  tok_valid,
    output wire [  NUM_CHAN-1:0] tok_ready,
    input  wire [`ORB_TOK_W-1:0] tok,

    output wire                            i_valid,
    output wire [         `ORB_CHAN_W-1:0] i_chan,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] i_data,
    output wire [          `ORB_SEG_W-1:0] i_next,
    output wire                            i_next_valid,
    output wire                            i_next_dlast,
    output wire [        `ORB_EMPTY_W-1:0] i_next_dlast_pos,
    output wire                            i_next_end,
    output wire                            i_next_bad,
    output wire                            i_next_err,
    output wire [             NUM_SEG-1:0] i_sop,
    output wire [             NUM_SEG-1:0] i_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_empty,
    output wire [             NUM_SEG-1:0] i_err,
    output wire [             NUM_SEG-1:0] i_dlast,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_dlast_pos,
    output wire [             NUM_SEG-1:0] i_skip,
    output wire [             NUM_SEG-1:0] i_end_bad,
    output wire [  `ORB_SEG_W*MAX_SOF-1:0] i_icv,
    output wire [             NUM_SEG-1:0] i_len_bad,
    output wire [          `ORB_TOK_W-1:0] i_tok
);

  // Hold one beat behind the head. Below four segments a beat, a short frame
  // open at the head's end can have its padded end beyond the next beat, and
  // the head then waits for one more beat.
  localparam WAIT_MORE = (NUM_SEG < 4) ? 1 : 0;
  localparam DEPTH = 2 + WAIT_MORE;
  // One spare slot lets ready come from the fill count alone
  localparam SLOTS = DEPTH + 1;
  // The channels share one pool. At most one beat per channel waits for its
  // next beat, so one more beat can always leave, and the credit needs one
  // spare entry on top.
  localparam POOL = (NUM_CHAN > 1 && NUM_CHAN + 2 > SLOTS) ? NUM_CHAN + 2 : SLOTS;
  // Keep four tokens per channel, because a stopped channel can hold the
  // not-valid token of an install and the two tokens of a receive SC commit,
  // and tok_ready must stay high for the other channels meanwhile.
  localparam TOK_SLOTS = (NUM_CHAN > 1) ? 4 : 1;
  localparam WSEG = DEPTH * NUM_SEG;
  localparam SEG_W = `ORB_SEG_W;
  localparam BEAT_W = SEG_W * NUM_SEG;
  localparam CHAN_W = `ORB_CHAN_W;
  localparam CNT_W = $clog2(POOL) + 1;
  localparam RANK_W = $clog2(POOL);
  localparam TCNT_W = $clog2(TOK_SLOTS + 1);
  localparam PTR_W = $clog2(NUM_SEG + 1);
  localparam [PTR_W-1:0] LAST_CUT = NUM_SEG[PTR_W-1:0];
  localparam [CNT_W-1:0] TWO_CNT = 2;
  localparam [CNT_W-1:0] THREE_CNT = 3;
  localparam [CNT_W-1:0] BASE_LIMIT = SLOTS[CNT_W-1:0];
  localparam [CNT_W-1:0] POOL_LIMIT = POOL[CNT_W-1:0];

  // Copy the hold enable for the pool and for the output registers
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

  // Channel of the arriving beat and token, 0 in the base mode
  wire chan_on = (NUM_CHAN > 1) && chan_en;
  wire [CHAN_W-1:0] arr_chan = chan_on ? s_irx_chan : {CHAN_W{1'b0}};
  wire [CHAN_W-1:0] tok_chan = chan_on ? tok[`ORB_T_CHAN] : {CHAN_W{1'b0}};

  // Pool of held beats, each with its channel, its rank among the held beats
  // of that channel and its age against every other slot
  reg [POOL*BEAT_W-1:0] slot_data_reg;
  reg [POOL*NUM_SEG-1:0] slot_use_reg;
  reg [POOL*NUM_SEG-1:0] slot_sop_reg;
  reg [POOL*NUM_SEG-1:0] slot_eop_reg;
  reg [POOL*NUM_SEG-1:0] slot_err_reg;
  reg [POOL*NUM_SEG*4-1:0] slot_empty_reg;
  reg [POOL-1:0] slot_valid_reg;
  reg [POOL*CHAN_W-1:0] slot_chan_reg;
  reg [POOL*RANK_W-1:0] slot_rank_reg;
  // Bit POOL*s + t is set when slot s holds an older beat than slot t
  reg [POOL*POOL-1:0] slot_older_reg;
  // The frame open at the slot's end starts in it and may need the beat
  // after next, and that frame runs through the channel's next beat
  reg [POOL-1:0] slot_short_reg;
  reg [POOL-1:0] slot_more_reg;
  reg [CNT_W-1:0] used_reg;
  reg [PTR_W-1:0] head_ptr_reg;
  reg [POOL-1:0] split_slot_reg;

  // Per-channel fill, open frame at arrival, and frame open across the head
  reg [NUM_CHAN*CNT_W-1:0] count_reg;
  reg [NUM_CHAN-1:0] arr_open_reg;
  reg [NUM_CHAN-1:0] cont_good_reg;
  reg [NUM_CHAN-1:0] cont_sl_reg;
  reg [NUM_CHAN-1:0] cont_sc_reg;
  reg [NUM_CHAN*7-1:0] cont_rel_reg;
  reg [NUM_CHAN*3-1:0] cont_index_reg;
  reg [NUM_CHAN-1:0] cont_check_reg;
  reg [NUM_CHAN-1:0] cont_skip_reg;

  // Output registers
  reg out_valid_reg;
  reg [CHAN_W-1:0] out_chan_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [SEG_W-1:0] out_next_reg;
  reg out_next_valid_reg;
  reg out_next_dlast_reg;
  reg [3:0] out_next_dlast_pos_reg;
  reg out_next_end_reg;
  reg out_next_bad_reg;
  reg out_next_err_reg;
  reg [NUM_SEG-1:0] out_sop_reg;
  reg [NUM_SEG-1:0] out_eop_reg;
  reg [NUM_SEG*4-1:0] out_empty_reg;
  reg [NUM_SEG-1:0] out_err_reg;
  reg [NUM_SEG-1:0] out_dlast_reg;
  reg [NUM_SEG*4-1:0] out_dlast_pos_reg;
  reg [NUM_SEG-1:0] out_skip_reg;
  reg [NUM_SEG-1:0] out_end_bad_reg;
  reg [SEG_W*MAX_SOF-1:0] out_icv_reg;
  reg [NUM_SEG-1:0] out_len_bad_reg;
  reg [`ORB_TOK_W-1:0] out_tok_reg;

  // Window of the picked beat and the later beats of its channel
  reg [WSEG*SEG_W-1:0] win_data;
  reg [WSEG-1:0] win_use;
  reg [WSEG-1:0] win_sop;
  reg [WSEG-1:0] win_eop;
  reg [WSEG-1:0] win_err;
  reg [WSEG*4-1:0] win_empty;
  reg [DEPTH-1:0] win_have;

  // Window results
  wire [NUM_SEG-1:0] start_len_bad;
  wire [NUM_SEG-1:0] head_dlast;
  wire [NUM_SEG*4-1:0] head_dlast_pos;
  wire [NUM_SEG-1:0] head_skip;
  wire [NUM_SEG-1:0] head_end_bad;
  wire last_good;
  wire last_sl;
  wire last_sc;
  wire [6:0] last_rel;
  wire [2:0] last_index;
  wire last_check;
  wire last_skip;
  wire next_open;
  wire next_dlast;
  wire [3:0] next_dlast_pos;
  wire next_end;
  wire next_bad;
  wire next_err;
  wire [PTR_W-1:0] cut;
  wire [SEG_W*MAX_SOF-1:0] part_icv;
  reg [NUM_SEG-1:0] part;

  // Release choice
  reg [NUM_CHAN-1:0] chan_ready;
  reg [POOL-1:0] slot_ready;
  reg [POOL-1:0] oldest;
  reg [POOL-1:0] pick;
  reg [CHAN_W-1:0] sel_chan;
  reg [PTR_W-1:0] base_ptr;
  reg cont_good;
  reg cont_sl;
  reg cont_sc;
  reg [6:0] cont_rel;
  reg [2:0] cont_index;
  reg cont_check;
  reg cont_skip;

  // Token queues. The checkers read the accept, the emitted channel and the
  // queue fills.
  wire [NUM_CHAN-1:0] tok_due;
  wire [NUM_CHAN-1:0] tok_block;
  wire [NUM_CHAN-1:0] tok_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHAN_W-1:0] emit_chan;
  wire tok_accept;
  wire [NUM_CHAN*TCNT_W-1:0] tok_count_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tok_emit;
  wire [`ORB_TOK_W-1:0] emit_tok;

  wire releasable = |pick;
  wire final_part = (cut == LAST_CUT);
  wire pop = adv && releasable && final_part;
  wire push = s_irx_valid && s_irx_ready;

  // Arrival side of the arriving beat's channel
  reg arr_chan_open;
  reg [CNT_W-1:0] arr_count;
  reg [POOL-1:0] push_slot;
  reg [POOL-1:0] patch_slot;
  reg push_found;
  integer ch;
  integer s;
  integer t;
  always @* begin
    arr_chan_open = 1'b0;
    arr_count = {CNT_W{1'b0}};
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      if (arr_chan == ch[CHAN_W-1:0]) begin
        arr_chan_open = arr_open_reg[ch];
        arr_count = count_reg[CNT_W*ch+:CNT_W];
      end
    end

    // Take the lowest free slot, and find the channel's newest held beat
    push_slot  = {POOL{1'b0}};
    patch_slot = {POOL{1'b0}};
    push_found = 1'b0;
    for (s = 0; s < POOL; s = s + 1) begin
      if (!slot_valid_reg[s] && !push_found) begin
        push_slot[s] = 1'b1;
        push_found   = 1'b1;
      end
      patch_slot[s] = slot_valid_reg[s] && slot_chan_reg[CHAN_W*s+:CHAN_W] == arr_chan
          && {1'b0, slot_rank_reg[RANK_W*s+:RANK_W]} + 1'b1 == arr_count;
    end
  end

  // Release a channel's oldest beat once the channel holds its next beat or
  // no frame is open at its newest beat. A beat never passes a due token of
  // its channel, so a channel with two tokens due is held, and one with a due
  // token releases only while it holds the token grant.
  reg [CNT_W-1:0] chan_count;
  reg [NUM_CHAN-1:0] chan_more;
  always @* begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      chan_count = count_reg[CNT_W*ch+:CNT_W];
      chan_ready[ch] = chan_count != {CNT_W{1'b0}} && (chan_count >= TWO_CNT || !arr_open_reg[ch])
          && !tok_block[ch] && (!tok_due[ch] || tok_grant[ch]);
      chan_more[ch] = chan_count >= THREE_CNT;
    end
  end

  // Pick the oldest slot that may leave, or keep the beat being split. A
  // slot marked for more lookahead waits for the third beat of its channel.
  always @* begin
    for (s = 0; s < POOL; s = s + 1) begin
      slot_ready[s] = 1'b0;
      for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
        if (slot_chan_reg[CHAN_W*s+:CHAN_W] == ch[CHAN_W-1:0])
          slot_ready[s] = slot_valid_reg[s] && slot_rank_reg[RANK_W*s+:RANK_W] == {RANK_W{1'b0}}
              && chan_ready[ch] && (!slot_more_reg[s] || chan_more[ch]);
      end
    end
    for (s = 0; s < POOL; s = s + 1) begin
      oldest[s] = slot_ready[s];
      for (t = 0; t < POOL; t = t + 1)
      if (t != s && slot_ready[t] && slot_older_reg[POOL*t+s]) oldest[s] = 1'b0;
    end
    if (head_ptr_reg != {PTR_W{1'b0}}) pick = split_slot_reg & slot_ready;
    else pick = oldest;

    sel_chan = {CHAN_W{1'b0}};
    for (s = 0; s < POOL; s = s + 1)
    if (pick[s]) sel_chan = sel_chan | slot_chan_reg[CHAN_W*s+:CHAN_W];
    base_ptr = head_ptr_reg;
  end

  // Select the context of the picked channel
  always @* begin
    cont_good  = 1'b0;
    cont_sl    = 1'b0;
    cont_sc    = 1'b0;
    cont_rel   = 7'd0;
    cont_index = 3'd0;
    cont_check = 1'b0;
    cont_skip  = 1'b0;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      if (sel_chan == ch[CHAN_W-1:0]) begin
        cont_good  = cont_good_reg[ch];
        cont_sl    = cont_sl_reg[ch];
        cont_sc    = cont_sc_reg[ch];
        cont_rel   = cont_rel_reg[7*ch+:7];
        cont_index = cont_index_reg[3*ch+:3];
        cont_check = cont_check_reg[ch];
        cont_skip  = cont_skip_reg[ch];
      end
    end
  end

  // Hold the input once the spare entry has filled during a split. The base
  // mode keeps the fill limit of one channel.
  wire [CNT_W-1:0] limit = chan_on ? POOL_LIMIT : BASE_LIMIT;
  assign s_irx_ready = !rst && adv && !init_busy && (used_reg != limit);

  orb_irx_input_tok #(
      .NUM_CHAN (NUM_CHAN),
      .TOK_SLOTS(TOK_SLOTS),
      .CNT_W    (CNT_W),
      .TCNT_W   (TCNT_W)
  ) tok_queue (
      .clk       (clk),
      .rst       (rst),
      .adv       (adv),
      .init_busy (init_busy),
      .chan_on   (chan_on),
      .tok_valid (tok_valid),
      .tok       (tok),
      .tok_chan  (tok_chan),
      .tok_ready (tok_ready),
      .tok_accept(tok_accept),
      .push      (push),
      .arr_chan  (arr_chan),
      .pop       (pop),
      .sel_chan  (sel_chan),
      .count_reg (count_reg),
      .tok_due   (tok_due),
      .tok_block (tok_block),
      .tok_grant (tok_grant),
      .emit_chan (emit_chan),
      .tok_emit  (tok_emit),
      .emit_tok  (emit_tok),
      .tok_count (tok_count_reg)
  );

  // Normalise arriving segments
  reg [NUM_SEG-1:0] arr_use;
  reg [NUM_SEG-1:0] arr_eop;
  reg [NUM_SEG-1:0] arr_err;
  reg [NUM_SEG*4-1:0] arr_empty;
  reg [NUM_SEG:0] arr_open;
  reg arr_patch;
  reg arr_through;
  integer k;
  always @* begin
    arr_open[0] = arr_chan_open;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      arr_use[k] = s_irx_sop[k] || arr_open[k];
      arr_open[k+1] = arr_use[k] && !s_irx_eop[k];
    end
    arr_patch   = s_irx_sop[0] && arr_open[0];
    arr_through = arr_open[0] && !(|s_irx_sop) && arr_open[NUM_SEG];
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

  // Mark a beat whose last frame starts in it with a nonzero SL, has its
  // output end in the beat and its end, padded to 60 bytes, beyond the next
  // beat. Only beats of fewer than four segments can hold such a frame.
  reg arr_short;
  reg [PTR_W-1:0] arr_start;
  reg arr_started;
  reg [15:0] arr_type;
  reg arr_sc;
  reg [5:0] arr_sl;
  reg [7:0] arr_rel;
  reg [3:0] arr_pad_seg;
  reg [4:0] arr_left;
  always @* begin
    arr_start = {PTR_W{1'b0}};
    arr_started = 1'b0;
    arr_type = 16'd0;
    arr_sc = 1'b0;
    arr_sl = 6'd0;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (s_irx_sop[k]) begin
        arr_start = k[PTR_W-1:0];
        arr_started = 1'b1;
        arr_type = {s_irx_data[SEG_W*k+96+:8], s_irx_data[SEG_W*k+104+:8]};
        arr_sc = s_irx_data[SEG_W*k+117];
        arr_sl = s_irx_data[SEG_W*k+120+:6];
      end
    end
    arr_rel = 8'd11 + (arr_sc ? 8'd16 : 8'd8) + {2'b00, arr_sl};
    arr_pad_seg = (arr_rel + 8'd17 > 8'd60) ? arr_rel[7:4] + 4'd1 : 4'd3;
    arr_left = NUM_SEG[4:0] - {{(5 - PTR_W) {1'b0}}, arr_start};
    arr_short = WAIT_MORE != 0 && arr_started && arr_open[NUM_SEG]
        && arr_type == `ORB_ETYPE_MACSEC && arr_sl != 6'd0 && arr_sl < 6'd48
        && ({1'b0, arr_rel[7:4]} < arr_left
            || ({1'b0, arr_rel[7:4]} == arr_left && (arr_sc || arr_rel[3:0] < 4'd8)))
        && {1'b0, arr_pad_seg} >= arr_left + NUM_SEG[4:0];
  end

  // Gather the picked beat and the later beats of its channel
  integer w;
  reg take;
  always @* begin
    win_data  = {WSEG * SEG_W{1'b0}};
    win_use   = {WSEG{1'b0}};
    win_sop   = {WSEG{1'b0}};
    win_eop   = {WSEG{1'b0}};
    win_err   = {WSEG{1'b0}};
    win_empty = {WSEG * 4{1'b0}};
    win_have  = {DEPTH{1'b0}};
    for (w = 0; w < DEPTH; w = w + 1) begin
      for (s = 0; s < POOL; s = s + 1) begin
        if (w == 0) take = pick[s];
        else
          take = slot_valid_reg[s] && slot_chan_reg[CHAN_W*s+:CHAN_W] == sel_chan
              && {{(32 - RANK_W) {1'b0}}, slot_rank_reg[RANK_W*s+:RANK_W]} == w;
        if (take) begin
          win_have[w] = 1'b1;
          win_data[BEAT_W*w+:BEAT_W] = win_data[BEAT_W*w+:BEAT_W] | slot_data_reg[BEAT_W*s+:BEAT_W];
          win_use[NUM_SEG*w+:NUM_SEG] = win_use[NUM_SEG*w+:NUM_SEG] | slot_use_reg[NUM_SEG*s+:NUM_SEG];
          win_sop[NUM_SEG*w+:NUM_SEG] = win_sop[NUM_SEG*w+:NUM_SEG] | slot_sop_reg[NUM_SEG*s+:NUM_SEG];
          win_eop[NUM_SEG*w+:NUM_SEG] = win_eop[NUM_SEG*w+:NUM_SEG] | slot_eop_reg[NUM_SEG*s+:NUM_SEG];
          win_err[NUM_SEG*w+:NUM_SEG] = win_err[NUM_SEG*w+:NUM_SEG] | slot_err_reg[NUM_SEG*s+:NUM_SEG];
          win_empty[4*NUM_SEG*w+:4*NUM_SEG] = win_empty[4*NUM_SEG*w+:4*NUM_SEG]
              | slot_empty_reg[4*NUM_SEG*s+:4*NUM_SEG];
        end
      end
    end
  end

  orb_irx_input_window #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF),
      .DEPTH  (DEPTH),
      .WSEG   (WSEG),
      .PTR_W  (PTR_W)
  ) window (
      .win_data      (win_data),
      .win_use       (win_use),
      .win_sop       (win_sop),
      .win_eop       (win_eop),
      .win_err       (win_err),
      .win_empty     (win_empty),
      .win_have      (win_have),
      .base_ptr      (base_ptr),
      .cont_good     (cont_good),
      .cont_sl       (cont_sl),
      .cont_sc       (cont_sc),
      .cont_rel      (cont_rel),
      .cont_index    (cont_index),
      .cont_check    (cont_check),
      .cont_skip     (cont_skip),
      .start_len_bad (start_len_bad),
      .head_dlast    (head_dlast),
      .head_dlast_pos(head_dlast_pos),
      .head_skip     (head_skip),
      .head_end_bad  (head_end_bad),
      .last_good     (last_good),
      .last_sl       (last_sl),
      .last_sc       (last_sc),
      .last_rel      (last_rel),
      .last_index    (last_index),
      .last_check    (last_check),
      .last_skip     (last_skip),
      .next_open     (next_open),
      .next_dlast    (next_dlast),
      .next_dlast_pos(next_dlast_pos),
      .next_end      (next_end),
      .next_bad      (next_bad),
      .next_err      (next_err),
      .cut           (cut),
      .part_icv      (part_icv)
  );

  // Mark the segments of the part
  always @* begin
    for (k = 0; k < NUM_SEG; k = k + 1) part[k] = k[PTR_W-1:0] >= base_ptr && k[PTR_W-1:0] < cut;
  end

  // Write the arriving beat into its slot
  always @(posedge clk) begin
    for (s = 0; s < POOL; s = s + 1) begin
      if (push && push_slot[s]) begin
        slot_data_reg[BEAT_W*s+:BEAT_W] <= s_irx_data;
        slot_err_reg[NUM_SEG*s+:NUM_SEG] <= arr_err;
        slot_empty_reg[4*NUM_SEG*s+:4*NUM_SEG] <= arr_empty;
        slot_chan_reg[CHAN_W*s+:CHAN_W] <= arr_chan;
        slot_short_reg[s] <= arr_short;
      end

      // Close the channel's newest held beat when a start cuts its frame short
      if (push && arr_patch && patch_slot[s]) begin
        slot_err_reg[NUM_SEG*s+NUM_SEG-1] <= 1'b1;
        slot_empty_reg[4*(NUM_SEG*s+NUM_SEG-1)+:4] <= 4'd0;
      end
    end
  end

  // Keep each slot's rank and age
  // A beat is taken only while the pool has a free entry, so the count
  // ahead of it fits in a rank
  wire [RANK_W-1:0] new_rank = arr_count[RANK_W-1:0]
      - {{(RANK_W - 1) {1'b0}}, pop && sel_chan == arr_chan};
  always @(posedge clk) begin
    for (s = 0; s < POOL; s = s + 1) begin
      if (pop && slot_chan_reg[CHAN_W*s+:CHAN_W] == sel_chan && !pick[s])
        slot_rank_reg[RANK_W*s+:RANK_W] <= slot_rank_reg[RANK_W*s+:RANK_W] - 1'b1;
      if (push && push_slot[s]) begin
        slot_rank_reg[RANK_W*s+:RANK_W] <= new_rank;
        for (t = 0; t < POOL; t = t + 1) begin
          slot_older_reg[POOL*s+t] <= 1'b0;
          if (t != s) slot_older_reg[POOL*t+s] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {POOL{1'b0}};
      slot_use_reg   <= {POOL * NUM_SEG{1'b0}};
      slot_sop_reg   <= {POOL * NUM_SEG{1'b0}};
      slot_eop_reg   <= {POOL * NUM_SEG{1'b0}};
      slot_more_reg  <= {POOL{1'b0}};
    end else begin
      for (s = 0; s < POOL; s = s + 1) begin
        if (pop && pick[s]) slot_valid_reg[s] <= 1'b0;
        if (push && push_slot[s]) begin
          slot_valid_reg[s] <= 1'b1;
          slot_more_reg[s] <= 1'b0;
          slot_use_reg[NUM_SEG*s+:NUM_SEG] <= arr_use;
          slot_sop_reg[NUM_SEG*s+:NUM_SEG] <= s_irx_sop;
          slot_eop_reg[NUM_SEG*s+:NUM_SEG] <= arr_eop;
        end
        if (push && arr_patch && patch_slot[s]) slot_eop_reg[NUM_SEG*s+NUM_SEG-1] <= 1'b1;
        if (push && arr_through && patch_slot[s]) slot_more_reg[s] <= slot_short_reg[s];
      end
    end
  end

  // Track the fill, the split pointer and each channel's open frame
  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {CNT_W{1'b0}};
      count_reg <= {NUM_CHAN * CNT_W{1'b0}};
      arr_open_reg <= {NUM_CHAN{1'b0}};
      head_ptr_reg <= {PTR_W{1'b0}};
      split_slot_reg <= {POOL{1'b0}};
      cont_good_reg <= {NUM_CHAN{1'b0}};
      cont_sl_reg <= {NUM_CHAN{1'b0}};
      cont_sc_reg <= {NUM_CHAN{1'b0}};
      cont_rel_reg <= {NUM_CHAN * 7{1'b0}};
      cont_index_reg <= {NUM_CHAN * 3{1'b0}};
      cont_check_reg <= {NUM_CHAN{1'b0}};
      cont_skip_reg <= {NUM_CHAN{1'b0}};
    end else begin
      used_reg <= used_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
      for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
        count_reg[CNT_W*ch+:CNT_W] <= count_reg[CNT_W*ch+:CNT_W]
            + {{(CNT_W - 1) {1'b0}}, push && arr_chan == ch[CHAN_W-1:0]}
            - {{(CNT_W - 1) {1'b0}}, pop && sel_chan == ch[CHAN_W-1:0]};
        if (push && arr_chan == ch[CHAN_W-1:0]) arr_open_reg[ch] <= arr_open[NUM_SEG];
        // A frame finished with this beat has its later segments skipped
        if (pop && sel_chan == ch[CHAN_W-1:0]) begin
          cont_good_reg[ch] <= last_good && !next_end;
          cont_sl_reg[ch] <= last_sl;
          cont_sc_reg[ch] <= last_sc;
          cont_rel_reg[7*ch+:7] <= last_rel;
          cont_index_reg[3*ch+:3] <= last_index;
          cont_check_reg[ch] <= last_check;
          cont_skip_reg[ch] <= last_skip || next_end;
        end
      end
      if (adv && releasable) begin
        head_ptr_reg   <= final_part ? {PTR_W{1'b0}} : cut;
        split_slot_reg <= pick;
      end
    end
  end

  // Register the emitted part, with the token of the cycle
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_chan_reg <= {CHAN_W{1'b0}};
      out_sop_reg <= {NUM_SEG{1'b0}};
      out_eop_reg <= {NUM_SEG{1'b0}};
      out_dlast_reg <= {NUM_SEG{1'b0}};
      out_err_reg <= {NUM_SEG{1'b0}};
      out_skip_reg <= {NUM_SEG{1'b0}};
      out_end_bad_reg <= {NUM_SEG{1'b0}};
      out_tok_reg <= {`ORB_TOK_W{1'b0}};
      out_next_valid_reg <= 1'b0;
      out_next_dlast_reg <= 1'b0;
      out_next_end_reg <= 1'b0;
      out_next_bad_reg <= 1'b0;
      out_next_err_reg <= 1'b0;
    end else if (adv_out) begin
      out_valid_reg <= releasable && |(win_use[NUM_SEG-1:0] & part);
      out_chan_reg <= releasable ? sel_chan : {CHAN_W{1'b0}};
      out_sop_reg <= releasable ? win_sop[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_eop_reg <= releasable ? win_eop[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_dlast_reg <= releasable ? head_dlast & part : {NUM_SEG{1'b0}};
      out_err_reg <= releasable ? win_err[NUM_SEG-1:0] & part : {NUM_SEG{1'b0}};
      out_skip_reg <= releasable ? head_skip & part : {NUM_SEG{1'b0}};
      out_end_bad_reg <= releasable ? head_end_bad & part : {NUM_SEG{1'b0}};
      out_tok_reg <= tok_emit ? emit_tok : {`ORB_TOK_W{1'b0}};
      out_next_valid_reg <= releasable && final_part && next_open;
      out_next_dlast_reg <= releasable && final_part && next_dlast;
      out_next_end_reg <= releasable && final_part && next_end;
      out_next_bad_reg <= releasable && final_part && next_bad;
      out_next_err_reg <= releasable && final_part && next_err;
    end
  end

  always @(posedge clk) begin
    if (adv_out) begin
      out_data_reg <= win_data[BEAT_W-1:0];
      out_next_reg <= win_data[BEAT_W+:SEG_W];
      out_next_dlast_pos_reg <= next_dlast_pos;
      out_empty_reg <= win_empty[4*NUM_SEG-1:0];
      out_dlast_pos_reg <= head_dlast_pos;
      out_icv_reg <= part_icv;
      out_len_bad_reg <= start_len_bad & part;
    end
  end

  assign i_valid = out_valid_reg;
  assign i_chan = out_chan_reg;
  assign i_data = out_data_reg;
  assign i_next = out_next_reg;
  assign i_next_valid = out_next_valid_reg;
  assign i_next_dlast = out_next_dlast_reg;
  assign i_next_dlast_pos = out_next_dlast_pos_reg;
  assign i_next_end = out_next_end_reg;
  assign i_next_bad = out_next_bad_reg;
  assign i_next_err = out_next_err_reg;
  assign i_sop = out_sop_reg;
  assign i_eop = out_eop_reg;
  assign i_empty = out_empty_reg;
  assign i_err = out_err_reg;
  assign i_dlast = out_dlast_reg;
  assign i_dlast_pos = out_dlast_pos_reg;
  assign i_skip = out_skip_reg;
  assign i_end_bad = out_end_bad_reg;
  assign i_icv = out_icv_reg;
  assign i_len_bad = out_len_bad_reg;
  assign i_tok = out_tok_reg;

endmodule
