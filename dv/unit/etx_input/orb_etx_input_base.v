// Egress input stage of release 1.0, reference for the base mode

`include "orb_macsec_defs.vh"

module orb_etx_input_base #(
    parameter integer NUM_SEG = 8,
    parameter integer MAX_SOF = 2
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            init_busy,
    input  wire                            adv,
    input  wire                            s_etx_valid,
    output wire                            s_etx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_etx_data,
    input  wire [             NUM_SEG-1:0] s_etx_sop,
    input  wire [             NUM_SEG-1:0] s_etx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_etx_empty,
    input  wire [             NUM_SEG-1:0] s_etx_err,
    input  wire                            tok_valid,
    output wire                            tok_ready,
    input  wire [          `ORB_TOK_W-1:0] tok,
    output reg                             out_valid,
    output reg  [  `ORB_SEG_W*NUM_SEG-1:0] out_data,
    output reg  [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err,
    output reg  [             NUM_SEG-1:0] out_live,
    output reg  [          `ORB_TOK_W-1:0] out_tok,
    output reg                             cut_evt
);

  localparam integer DATA_W = `ORB_SEG_W * NUM_SEG;
  localparam integer EMPTY_W = `ORB_EMPTY_W * NUM_SEG;
  localparam integer CNT_W = $clog2(NUM_SEG + 1) + 1;
  localparam integer SUB_W = $clog2(NUM_SEG + 1);
  localparam [CNT_W-1:0] LIMIT = MAX_SOF[CNT_W-1:0];
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer OCC_W = PTR_W + 2;
  // Room for an entry this cycle and for a token held over to the next one
  localparam integer OPEN_LIMIT = DEPTH - 2;
  localparam [OCC_W-1:0] OCC_OPEN = OPEN_LIMIT[OCC_W-1:0];
  localparam [`ORB_EMPTY_W-1:0] CUT_EMPTY = {`ORB_EMPTY_W{1'b1}};
  localparam integer BEAT_W = DATA_W + EMPTY_W + 3 * NUM_SEG;
  localparam integer ENTRY_W = `ORB_TOK_W + BEAT_W + 2 * NUM_SEG + (NUM_SEG + 1) * SUB_W;

  // Capture stage, free running
  reg cap_valid_reg;
  reg cap_beat_reg;
  reg [`ORB_TOK_W-1:0] cap_tok_reg;
  reg [BEAT_W-1:0] cap_bus_reg;

  // Token taken in the cycle of a beat, waiting for the next entry
  reg [`ORB_TOK_W-1:0] pend_tok_reg;

  // Frame marking stage
  reg mark_valid_reg;
  reg [`ORB_TOK_W-1:0] mark_tok_reg;
  reg [BEAT_W-1:0] mark_bus_reg;
  reg [NUM_SEG-1:0] mark_live_reg;
  reg [NUM_SEG-1:0] mark_cut_reg;
  reg open_reg;

  // Split stage
  reg split_valid_reg;
  reg [ENTRY_W-1:0] split_entry_reg;

  // Entry queue and credit
  reg [DEPTH*ENTRY_W-1:0] queue_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] count_reg;
  reg [OCC_W-1:0] occ_reg;
  reg credit_reg;
  reg [SUB_W-1:0] sub_reg;
  reg [SUB_W-1:0] sub_next_reg;

  reg [NUM_SEG-1:0] cap_sop;
  reg [NUM_SEG-1:0] cap_eop;
  reg [NUM_SEG-1:0] mark_live;
  reg [NUM_SEG-1:0] mark_cut;
  reg mark_open;
  reg [NUM_SEG-1:0] ends_from;
  reg [NUM_SEG*SUB_W-1:0] sub_index;
  reg [SUB_W-1:0] sub_last;
  reg [SUB_W-1:0] sub_count;
  reg [CNT_W-1:0] starts;
  reg [CNT_W-1:0] lead;
  reg seen;
  reg end_seen;

  reg [ENTRY_W-1:0] head;
  reg [`ORB_TOK_W-1:0] head_tok;
  reg [DATA_W-1:0] head_data;
  reg [NUM_SEG-1:0] head_sop;
  reg [NUM_SEG-1:0] head_eop;
  reg [EMPTY_W-1:0] head_empty;
  reg [NUM_SEG-1:0] head_err;
  reg [NUM_SEG-1:0] head_live;
  reg [NUM_SEG-1:0] head_cut;
  reg [NUM_SEG*SUB_W-1:0] head_sub;
  reg [SUB_W-1:0] head_last;
  reg [NUM_SEG-1:0] emit_main;
  reg [NUM_SEG-1:0] emit_cut;
  reg [EMPTY_W-1:0] emit_empty;

  wire accept = s_etx_valid && s_etx_ready;
  wire tok_take = tok_valid && tok_ready;
  wire pend_on = pend_tok_reg[`ORB_T_VALID];
  wire create = accept || pend_on || tok_take;
  wire head_on = count_reg != {(PTR_W + 1) {1'b0}};
  wire head_done = sub_reg == head_last;
  wire pop = adv && head_on && head_done;
  wire [OCC_W-1:0] occ_next = occ_reg + {{(OCC_W - 1) {1'b0}}, create} -
      {{(OCC_W - 1) {1'b0}}, pop};

  // Both inputs share one credit
  assign s_etx_ready = credit_reg && !rst && !init_busy;
  assign tok_ready   = credit_reg && !rst && !init_busy;

  always @(posedge clk) begin
    if (rst) begin
      occ_reg    <= {OCC_W{1'b0}};
      credit_reg <= 1'b0;
    end else begin
      occ_reg    <= occ_next;
      credit_reg <= occ_next <= OCC_OPEN;
    end
  end

  // Capture a beat with the token accepted ahead of it, or a token alone
  always @(posedge clk) begin
    if (rst) begin
      cap_valid_reg <= 1'b0;
      cap_beat_reg  <= 1'b0;
      pend_tok_reg  <= {`ORB_TOK_W{1'b0}};
    end else begin
      cap_valid_reg <= create;
      cap_beat_reg  <= accept;
      if (accept || pend_on) pend_tok_reg <= tok_take ? tok : {`ORB_TOK_W{1'b0}};
      else pend_tok_reg <= {`ORB_TOK_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (accept || pend_on) cap_tok_reg <= pend_tok_reg;
    else cap_tok_reg <= tok_take ? tok : {`ORB_TOK_W{1'b0}};
    cap_bus_reg <= {s_etx_data, s_etx_sop, s_etx_eop, s_etx_empty, s_etx_err};
  end

  // Mark live segments and starts that cut an open frame
  always @(*) begin : frame_mark
    integer i;
    cap_sop   = cap_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+:NUM_SEG];
    cap_eop   = cap_bus_reg[NUM_SEG*(1+`ORB_EMPTY_W)+:NUM_SEG];
    mark_open = open_reg;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      mark_live[i] = cap_beat_reg && (cap_sop[i] || mark_open);
      mark_cut[i] = cap_beat_reg && cap_sop[i] && mark_open;
      mark_open = mark_live[i] ? !cap_eop[i] : mark_open;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mark_valid_reg <= 1'b0;
      open_reg <= 1'b0;
    end else begin
      mark_valid_reg <= cap_valid_reg;
      if (cap_valid_reg) open_reg <= mark_open;
    end
  end

  always @(posedge clk) begin
    mark_tok_reg  <= cap_tok_reg;
    mark_bus_reg  <= cap_bus_reg;
    mark_live_reg <= mark_live;
    mark_cut_reg  <= mark_cut;
  end

  // Number the sub-beats of each segment within the start and end limits
  always @(*) begin : split_scan
    integer i;
    end_seen = 1'b0;
    for (i = NUM_SEG - 1; i >= 0; i = i - 1) begin
      end_seen = end_seen || (mark_live_reg[i] && mark_bus_reg[NUM_SEG*(1+`ORB_EMPTY_W)+i]);
      ends_from[i] = end_seen;
      // A later start ends any frame open before it
      end_seen = end_seen || (mark_live_reg[i] && mark_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+i]);
    end
    sub_count = {SUB_W{1'b0}};
    starts = {CNT_W{1'b0}};
    lead = {CNT_W{1'b0}};
    seen = 1'b0;
    sub_index = {NUM_SEG * SUB_W{1'b0}};
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      if (mark_live_reg[i]) begin
        if (mark_bus_reg[NUM_SEG*(2+`ORB_EMPTY_W)+i]) begin
          // The cut end takes this segment in the sub-beat before the new start
          if (mark_cut_reg[i]) begin
            sub_count = sub_count + 1'b1;
            starts = {CNT_W{1'b0}};
            lead = {CNT_W{1'b0}};
            seen = 1'b0;
          end
          if (seen && (starts + 1'b1 > LIMIT ||
                       starts + lead + {{(CNT_W - 1) {1'b0}}, ends_from[i]} > LIMIT)) begin
            sub_count = sub_count + 1'b1;
            starts = {CNT_W{1'b0}};
            lead = {CNT_W{1'b0}};
          end
          starts = starts + 1'b1;
        end else if (!seen) begin
          lead = {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
        seen = 1'b1;
      end
      sub_index[i*SUB_W+:SUB_W] = sub_count;
    end
    sub_last = sub_count;
  end

  always @(posedge clk) begin
    if (rst) split_valid_reg <= 1'b0;
    else split_valid_reg <= mark_valid_reg;
  end

  always @(posedge clk) begin
    split_entry_reg <= {
      mark_tok_reg, mark_bus_reg, mark_live_reg, mark_cut_reg, sub_index, sub_last
    };
  end

  // Entry queue
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (split_valid_reg) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{PTR_W{1'b0}}, split_valid_reg} - {{PTR_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin : queue_write
    integer k;
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (split_valid_reg && wr_ptr_reg == k[PTR_W-1:0]) begin
        queue_reg[k*ENTRY_W+:ENTRY_W] <= split_entry_reg;
      end
    end
  end

  // Present the segments of the current sub-beat
  always @(*) begin : head_emit
    integer k;
    integer i;
    head = {ENTRY_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (rd_ptr_reg == k[PTR_W-1:0]) head = queue_reg[k*ENTRY_W+:ENTRY_W];
    end
    {head_tok, head_data, head_sop, head_eop, head_empty, head_err, head_live, head_cut, head_sub,
     head_last} = head;
    emit_empty = head_empty;
    for (i = 0; i < NUM_SEG; i = i + 1) begin
      emit_main[i] = head_live[i] && head_sub[i*SUB_W+:SUB_W] == sub_reg;
      emit_cut[i]  = head_cut[i] && head_sub[i*SUB_W+:SUB_W] == sub_next_reg;
      if (emit_cut[i]) emit_empty[i*`ORB_EMPTY_W+:`ORB_EMPTY_W] = CUT_EMPTY;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sub_reg      <= {SUB_W{1'b0}};
      sub_next_reg <= {{(SUB_W - 1) {1'b0}}, 1'b1};
      out_valid    <= 1'b0;
      out_live     <= {NUM_SEG{1'b0}};
      out_sop      <= {NUM_SEG{1'b0}};
      out_eop      <= {NUM_SEG{1'b0}};
      out_err      <= {NUM_SEG{1'b0}};
      out_tok      <= {`ORB_TOK_W{1'b0}};
      cut_evt      <= 1'b0;
    end else begin
      cut_evt <= adv && head_on && (emit_cut != {NUM_SEG{1'b0}});
      if (adv) begin
        if (pop) begin
          sub_reg      <= {SUB_W{1'b0}};
          sub_next_reg <= {{(SUB_W - 1) {1'b0}}, 1'b1};
        end else if (head_on) begin
          sub_reg      <= sub_next_reg;
          sub_next_reg <= sub_next_reg + 1'b1;
        end
        out_valid <= head_on;
        out_live  <= head_on ? (emit_main | emit_cut) : {NUM_SEG{1'b0}};
        out_sop   <= head_on ? (head_sop & emit_main) : {NUM_SEG{1'b0}};
        out_eop   <= head_on ? ((head_eop & emit_main) | emit_cut) : {NUM_SEG{1'b0}};
        out_err   <= head_on ? ((head_err & emit_main) | emit_cut) : {NUM_SEG{1'b0}};
        out_tok   <= (head_on && sub_reg == {SUB_W{1'b0}}) ? head_tok : {`ORB_TOK_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data  <= head_data;
      out_empty <= emit_empty;
    end
  end

endmodule
