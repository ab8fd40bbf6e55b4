// Ingress replay pre-check

`include "orb_macsec_defs.vh"

module orb_irx_precheck #(
    parameter NUM_SEG   = 8,
    parameter MAX_SOF   = 2,
    parameter TOK_DEPTH = 64,
    parameter NUM_CHAN  = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            adv,
    input  wire                            chan_en,
    input  wire                            p_valid,
    input  wire [         `ORB_CHAN_W-1:0] p_chan,
    input  wire [         128*NUM_SEG-1:0] p_data,
    input  wire [             NUM_SEG-1:0] p_sop,
    input  wire [             NUM_SEG-1:0] p_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_empty,
    input  wire [             NUM_SEG-1:0] p_err,
    input  wire [             NUM_SEG-1:0] p_dlast,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_dlast_pos,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] p_desc,
    input  wire [         MAX_SOF*128-1:0] p_icv,
    input  wire [                   127:0] p_next,
    input  wire                            p_next_valid,
    input  wire                            p_next_dlast,
    input  wire [        `ORB_EMPTY_W-1:0] p_next_dlast_pos,
    input  wire                            p_next_end,
    input  wire                            p_next_bad,
    input  wire                            p_next_err,
    input  wire [             NUM_SEG-1:0] p_skip,
    input  wire [             NUM_SEG-1:0] p_end_bad,
    /* verilator lint_off UNUSEDSIGNAL */
    // The acknowledgement fields of a token are for the selection stage
    input  wire [          `ORB_TOK_W-1:0] p_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [   MAX_SOF*`ORB_SA_W-1:0] low_rd_sa,
    input  wire [          MAX_SOF*64-1:0] low_rd_data,
    input  wire [            NUM_CHAN-1:0] park_valid,
    input  wire [  NUM_CHAN*`ORB_SA_W-1:0] park_sa,
    input  wire [            NUM_CHAN-1:0] park_low_set,
    input  wire [         NUM_CHAN*64-1:0] park_low,
    input  wire                            eval_tok_valid,
    input  wire [           `ORB_SA_W-1:0] eval_tok_sa,
    input  wire [                    63:0] eval_tok_pn,
    input  wire [             MAX_SOF-1:0] wb_lane_valid,
    input  wire [   MAX_SOF*`ORB_SA_W-1:0] wb_lane_sa,
    input  wire [          MAX_SOF*64-1:0] wb_lane_low,
    input  wire                            wb_tok_valid,
    input  wire [           `ORB_SA_W-1:0] wb_tok_sa,
    input  wire [                    63:0] wb_tok_low,
    input  wire                            tok_pop,
    output wire                            tok_head_valid,
    output wire                            tok_head_set_next,
    output wire                            tok_head_inval,
    output wire [           `ORB_SA_W-1:0] tok_head_sa,
    output wire [                    63:0] tok_head_pn,
    output wire [         `ORB_CHAN_W-1:0] tok_head_chan,
    output wire                            tok_overflow,
    output reg                             q_valid,
    output reg  [         `ORB_CHAN_W-1:0] q_chan,
    output reg  [         128*NUM_SEG-1:0] q_data,
    output reg  [             NUM_SEG-1:0] q_sop,
    output reg  [             NUM_SEG-1:0] q_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] q_empty,
    output reg  [             NUM_SEG-1:0] q_err,
    output reg  [             NUM_SEG-1:0] q_dlast,
    output reg  [             NUM_SEG-1:0] q_gcm_dlast,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] q_dlast_pos,
    output reg  [ MAX_SOF*`ORB_DESC_W-1:0] q_desc,
    output reg  [         MAX_SOF*128-1:0] q_icv,
    output reg  [             MAX_SOF-1:0] q_strip,
    output reg  [             MAX_SOF-1:0] q_replay,
    output reg                             q_tok,
    output reg  [                   127:0] q_next,
    output reg                             q_next_valid,
    output reg                             q_next_dlast,
    output reg                             q_gcm_next_dlast,
    output reg  [        `ORB_EMPTY_W-1:0] q_next_dlast_pos,
    output reg                             q_next_end,
    output reg                             q_gcm_next_end,
    output reg                             q_next_bad,
    output reg                             q_next_err,
    output reg  [             NUM_SEG-1:0] q_end_bad
);

  localparam CNT_W = $clog2(TOK_DEPTH + 1);
  localparam [CNT_W-1:0] DEPTH_COUNT = TOK_DEPTH;
  localparam CHAN_IDX_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Channels of the beat and its token, zero in the base mode
  wire [`ORB_CHAN_W-1:0] beat_chan = chan_en ? p_chan : {`ORB_CHAN_W{1'b0}};
  wire [`ORB_CHAN_W-1:0] tok_in_chan = chan_en ? p_tok[`ORB_T_CHAN] : {`ORB_CHAN_W{1'b0}};
  wire [ CHAN_IDX_W-1:0] beat_index;
  generate
    if (NUM_CHAN > 1) begin : gen_index
      assign beat_index = beat_chan[CHAN_IDX_W-1:0];
    end else begin : gen_index_one
      assign beat_index = 1'b0;
    end
  endgenerate

  // Replay tokens of the incoming beat. SA_INVAL is queued with the others
  // only to keep the in-use bits of the final stage in order, and carries no
  // lowestPN.
  wire [`ORB_TOK_OP_W-1:0] tok_op = p_tok[`ORB_T_OP];
  wire tok_in_inval = (tok_op == `ORB_TOK_SA_INVAL);
  wire tok_in = p_tok[`ORB_T_VALID] && ((tok_op == `ORB_TOK_LOWPN) ||
      (tok_op == `ORB_TOK_SA_VALID) || tok_in_inval);
  wire tok_in_low = tok_in && !tok_in_inval;
  wire [`ORB_SA_W-1:0] tok_in_sa = p_tok[`ORB_T_INDEX];
  // Token data is wider than a PN
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ORB_TOK_DATA_W-1:0] tok_in_data = p_tok[`ORB_T_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] tok_in_pn = tok_in_data[63:0];

  // Tokens between this stage and the final stage, oldest first
  reg [TOK_DEPTH-1:0] fifo_set_next;
  reg [TOK_DEPTH-1:0] fifo_inval;
  reg [`ORB_CHAN_W-1:0] fifo_chan[0:TOK_DEPTH-1];
  reg [`ORB_SA_W-1:0] fifo_sa[0:TOK_DEPTH-1];
  reg [63:0] fifo_pn[0:TOK_DEPTH-1];
  reg [CNT_W-1:0] fifo_count;

  wire push = adv && tok_in;
  wire pop = adv && tok_pop && (fifo_count != 0);
  assign tok_overflow = push && !pop && (fifo_count == DEPTH_COUNT);

  wire [CNT_W-1:0] push_index = pop ? fifo_count - 1'b1 : fifo_count;

  integer entry;
  always @(posedge clk) begin
    if (rst) begin
      fifo_count <= {CNT_W{1'b0}};
    end else begin
      fifo_count <= fifo_count + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      for (entry = 0; entry < TOK_DEPTH - 1; entry = entry + 1) begin
        fifo_set_next[entry] <= fifo_set_next[entry+1];
        fifo_inval[entry]    <= fifo_inval[entry+1];
        fifo_chan[entry]     <= fifo_chan[entry+1];
        fifo_sa[entry]       <= fifo_sa[entry+1];
        fifo_pn[entry]       <= fifo_pn[entry+1];
      end
    end
    if (push) begin
      for (entry = 0; entry < TOK_DEPTH; entry = entry + 1) begin
        if (push_index == entry[CNT_W-1:0]) begin
          fifo_set_next[entry] <= (tok_op == `ORB_TOK_SA_VALID);
          fifo_inval[entry]    <= tok_in_inval;
          fifo_chan[entry]     <= tok_in_chan;
          fifo_sa[entry]       <= tok_in_sa;
          fifo_pn[entry]       <= tok_in_pn;
        end
      end
    end
  end

  // The queue has no reset, so its head flag is cleared while it is empty
  assign tok_head_valid    = (fifo_count != 0);
  assign tok_head_set_next = fifo_set_next[0] && tok_head_valid;
  assign tok_head_inval    = fifo_inval[0] && tok_head_valid;
  assign tok_head_sa       = fifo_sa[0];
  assign tok_head_pn       = fifo_pn[0];
  assign tok_head_chan     = fifo_chan[0];

  // Parked token of the beat's own channel. An SA names its channel, so the
  // queue and the stages in flight are matched by SA alone.
  wire park_valid_own = park_valid[beat_index] && park_low_set[beat_index];
  wire [`ORB_SA_W-1:0] park_sa_own = park_sa[beat_index*`ORB_SA_W+:`ORB_SA_W];
  wire [63:0] park_low_own = park_low[beat_index*64+:64];

  // Look up lowestPN per start slot, newest source first. The youngest
  // queued token of the SA is picked one-hot so that the queue adds no
  // priority chain.
  reg [MAX_SOF*64-1:0] low_look;
  reg [TOK_DEPTH-1:0] fifo_match;
  reg [TOK_DEPTH-1:0] fifo_youngest;
  reg [63:0] fifo_low;
  integer slot;
  integer src;
  reg [`ORB_SA_W-1:0] look_sa;
  // Only the SA field is read here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`ORB_DESC_W-1:0] look_desc_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      look_desc_slot = p_desc[slot*`ORB_DESC_W+:`ORB_DESC_W];
      look_sa = look_desc_slot[`ORB_D_SA];

      // Find the youngest queued token that carries a lowestPN
      for (entry = 0; entry < TOK_DEPTH; entry = entry + 1)
      fifo_match[entry] = (entry < fifo_count) && !fifo_inval[entry] && (fifo_sa[entry] == look_sa);
      for (entry = 0; entry < TOK_DEPTH; entry = entry + 1)
      fifo_youngest[entry] = fifo_match[entry] && ((fifo_match >> entry) == {{(TOK_DEPTH - 1) {1'b0}}, 1'b1});
      fifo_low = 64'd0;
      for (entry = 0; entry < TOK_DEPTH; entry = entry + 1)
      fifo_low = fifo_low | ({64{fifo_youngest[entry]}} & fifo_pn[entry]);

      // Committed state, then the write-back, park and evaluate stages
      low_look[slot*64+:64] = low_rd_data[slot*64+:64];
      if (wb_tok_valid && (wb_tok_sa == look_sa)) low_look[slot*64+:64] = wb_tok_low;
      for (src = 0; src < MAX_SOF; src = src + 1)
      if (wb_lane_valid[src] && (wb_lane_sa[src*`ORB_SA_W+:`ORB_SA_W] == look_sa))
        low_look[slot*64+:64] = wb_lane_low[src*64+:64];
      if (park_valid_own && (park_sa_own == look_sa)) low_look[slot*64+:64] = park_low_own;
      if (eval_tok_valid && (eval_tok_sa == look_sa)) low_look[slot*64+:64] = eval_tok_pn;
      if (|fifo_match) low_look[slot*64+:64] = fifo_low;
      if (tok_in_low && (tok_in_sa == look_sa)) low_look[slot*64+:64] = tok_in_pn;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin : gen_rd
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the SA field is read here
      wire [`ORB_DESC_W-1:0] desc = p_desc[lane*`ORB_DESC_W+:`ORB_DESC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign low_rd_sa[lane*`ORB_SA_W+:`ORB_SA_W] = desc[`ORB_D_SA];
    end
  endgenerate

  // Look-up stage
  reg                            look_valid;
  reg [         `ORB_CHAN_W-1:0] look_chan;
  reg [         128*NUM_SEG-1:0] look_data;
  reg [             NUM_SEG-1:0] look_sop;
  reg [             NUM_SEG-1:0] look_eop;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] look_empty;
  reg [             NUM_SEG-1:0] look_err;
  reg [             NUM_SEG-1:0] look_dlast;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] look_dlast_pos;
  reg [ MAX_SOF*`ORB_DESC_W-1:0] look_desc;
  reg [         MAX_SOF*128-1:0] look_icv;
  reg [          MAX_SOF*64-1:0] look_low;
  reg                            look_tok;
  reg [                   127:0] look_next;
  reg                            look_next_valid;
  reg                            look_next_dlast;
  reg [        `ORB_EMPTY_W-1:0] look_next_dlast_pos;
  reg                            look_next_end;
  reg                            look_next_bad;
  reg                            look_next_err;
  reg [             NUM_SEG-1:0] look_skip;
  reg [             NUM_SEG-1:0] look_end_bad;

  // The validator holds adv low in reset, so the frame marks of this stage
  // are reset too, or they would reach the output at the first advance
  always @(posedge clk) begin
    if (rst) begin
      look_valid <= 1'b0;
      look_tok <= 1'b0;
      look_sop <= {NUM_SEG{1'b0}};
      look_eop <= {NUM_SEG{1'b0}};
      look_err <= {NUM_SEG{1'b0}};
      look_next_valid <= 1'b0;
      look_next_dlast <= 1'b0;
      look_next_end <= 1'b0;
      look_next_bad <= 1'b0;
      look_next_err <= 1'b0;
      look_skip <= {NUM_SEG{1'b0}};
      look_end_bad <= {NUM_SEG{1'b0}};
    end else if (adv) begin
      look_valid <= p_valid;
      look_tok <= tok_in;
      look_sop <= p_valid ? p_sop : {NUM_SEG{1'b0}};
      look_eop <= p_valid ? p_eop : {NUM_SEG{1'b0}};
      look_err <= p_err;
      look_next_valid <= p_valid && p_next_valid;
      look_next_dlast <= p_valid && p_next_dlast;
      look_next_end <= p_valid && p_next_end;
      look_next_bad <= p_next_bad;
      look_next_err <= p_next_err;
      look_skip <= p_valid ? p_skip : {NUM_SEG{1'b0}};
      look_end_bad <= p_valid ? p_end_bad : {NUM_SEG{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      look_chan           <= beat_chan;
      look_data           <= p_data;
      look_empty          <= p_empty;
      look_dlast          <= p_valid ? p_dlast : {NUM_SEG{1'b0}};
      look_dlast_pos      <= p_dlast_pos;
      look_desc           <= p_desc;
      look_icv            <= p_icv;
      look_low            <= low_look;
      look_next           <= p_next;
      look_next_dlast_pos <= p_next_dlast_pos;
    end
  end

  // Recover the upper PN half and check against lowestPN. A late frame keeps
  // GCM_EN, so it still passes the core and retires its key slot at the end.
  reg [MAX_SOF*`ORB_DESC_W-1:0] desc_next;
  reg [MAX_SOF-1:0] strip_next;
  reg [MAX_SOF-1:0] replay_next;
  reg [`ORB_DESC_W-1:0] desc;
  reg [63:0] low;
  // The parser leaves the upper PN half zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] pn;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] upper;
  reg lo_ge;
  reg below;
  reg xpn;
  reg [`ORB_OUTCOME_W-1:0] outcome;
  always @(*) begin
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      desc = look_desc[slot*`ORB_DESC_W+:`ORB_DESC_W];
      low = look_low[slot*64+:64];
      outcome = desc[`ORB_D_OUTCOME];
      xpn = desc[`ORB_D_SUITE] >= `ORB_SUITE_XPN128;
      pn = desc[`ORB_D_PN];
      lo_ge = pn[31:0] >= low[31:0];
      upper = lo_ge ? low[63:32] : low[63:32] + 32'd1;
      below = xpn ? (!lo_ge && (&low[63:32])) : (!lo_ge || (low[63:32] != 32'd0));
      replay_next[slot] = (outcome == `ORB_IRX_PENDING) || (outcome == `ORB_IRX_UNCHECKED);
      strip_next[slot] = replay_next[slot] || (outcome == `ORB_IRX_UNUSED_SA) || desc[`ORB_D_GCM_EN];
      if (replay_next[slot]) begin
        if (xpn) desc[`ORB_D_PN] = {upper, pn[31:0]};
        if (desc[`ORB_D_REPLAY] && below) desc[`ORB_D_OUTCOME] = `ORB_IRX_LATE;
      end
      desc_next[slot*`ORB_DESC_W+:`ORB_DESC_W] = desc;
    end
  end

  // Channel contexts: the open frame's GCM path and strip, the segments
  // still to consume and a declined frame found too long
  reg  [  NUM_CHAN-1:0] open_gcm_reg;
  reg  [  NUM_CHAN-1:0] open_strip_reg;
  reg  [  NUM_CHAN-1:0] skip_reg;
  reg  [  NUM_CHAN-1:0] decline_bad_reg;
  wire [CHAN_IDX_W-1:0] look_index;
  generate
    if (NUM_CHAN > 1) begin : gen_look_index
      assign look_index = look_chan[CHAN_IDX_W-1:0];
    end else begin : gen_look_index_one
      assign look_index = 1'b0;
    end
  endgenerate

  // Turn the segments of a frame finished with the channel's earlier beat
  // into idle segments, up to the first segment not marked
  reg [NUM_SEG-1:0] consumed;
  reg skip_on;
  integer seg;
  always @(*) begin
    skip_on = skip_reg[look_index];
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      if (!look_skip[seg]) skip_on = 1'b0;
      consumed[seg] = skip_on;
    end
  end

  wire [NUM_SEG-1:0] kept_sop = look_sop & ~consumed;
  wire [NUM_SEG-1:0] kept_eop = look_eop & ~consumed;
  wire [NUM_SEG-1:0] kept_err = look_err & ~consumed;
  wire [NUM_SEG-1:0] kept_dlast = look_dlast & ~consumed;

  // Follow the open frame through the beat. Keep dlast only for frames that
  // take the GCM path, and mark the end of a declined frame found too long.
  reg [NUM_SEG-1:0] gcm_dlast;
  reg [NUM_SEG-1:0] decline_mark;
  reg open_gcm;
  reg open_strip;
  reg decline_bad;
  integer starts;
  always @(*) begin
    open_gcm = open_gcm_reg[look_index];
    open_strip = open_strip_reg[look_index];
    decline_bad = decline_bad_reg[look_index];
    starts = 0;
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      if (kept_sop[seg]) begin
        open_gcm = look_desc[starts*`ORB_DESC_W+`ORB_D_GCM_EN];
        open_strip = strip_next[starts];
        starts = starts + 1;
      end
      gcm_dlast[seg] = kept_dlast[seg] && open_gcm;
      decline_mark[seg] = kept_eop[seg] && decline_bad;
      if (kept_eop[seg]) decline_bad = 1'b0;
    end
  end

  // Finish the frame open at the beat's end with this beat only when it is
  // stripped and its length agrees with its SL. A frame found too long can
  // still have err on its last segment, which decides its counter, so it
  // leaves unstripped and is judged at its own end.
  wire known_bad = look_next_end && look_next_bad;
  wire finish = look_next_end && open_strip && !look_next_bad;
  wire decline_bad_next = decline_bad || known_bad;

  always @(posedge clk) begin
    if (rst) begin
      open_gcm_reg <= {NUM_CHAN{1'b0}};
      open_strip_reg <= {NUM_CHAN{1'b0}};
      skip_reg <= {NUM_CHAN{1'b0}};
      decline_bad_reg <= {NUM_CHAN{1'b0}};
    end else if (adv && look_valid) begin
      open_gcm_reg[look_index] <= open_gcm;
      open_strip_reg[look_index] <= open_strip && !known_bad;
      skip_reg[look_index] <= skip_on || finish;
      decline_bad_reg[look_index] <= decline_bad_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      q_valid  <= 1'b0;
      q_tok    <= 1'b0;
      q_sop    <= {NUM_SEG{1'b0}};
      q_eop    <= {NUM_SEG{1'b0}};
      q_err    <= {NUM_SEG{1'b0}};
      q_strip  <= {MAX_SOF{1'b0}};
      q_replay <= {MAX_SOF{1'b0}};
      q_next_valid <= 1'b0;
      q_next_dlast <= 1'b0;
      q_gcm_next_dlast <= 1'b0;
      q_next_end <= 1'b0;
      q_gcm_next_end <= 1'b0;
      q_next_bad <= 1'b0;
      q_next_err <= 1'b0;
      q_end_bad <= {NUM_SEG{1'b0}};
    end else if (adv) begin
      q_valid  <= look_valid;
      q_tok    <= look_tok;
      q_sop    <= kept_sop;
      q_eop    <= kept_eop;
      q_err    <= kept_err;
      q_strip  <= look_valid ? strip_next : {MAX_SOF{1'b0}};
      q_replay <= look_valid ? replay_next : {MAX_SOF{1'b0}};
      q_next_valid <= look_next_valid;
      q_next_dlast <= look_next_dlast;
      q_gcm_next_dlast <= look_next_dlast && open_gcm;
      q_next_end <= finish;
      q_gcm_next_end <= finish && open_gcm;
      q_next_bad <= known_bad;
      q_next_err <= finish && look_next_err;
      q_end_bad <= (look_end_bad | decline_mark) & kept_eop;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      q_chan           <= look_chan;
      q_data           <= look_data;
      q_empty          <= look_empty;
      q_dlast          <= kept_dlast;
      q_gcm_dlast      <= gcm_dlast;
      q_dlast_pos      <= look_dlast_pos;
      q_desc           <= desc_next;
      q_icv            <= look_icv;
      q_next           <= look_next;
      q_next_dlast_pos <= look_next_dlast_pos;
    end
  end

endmodule
