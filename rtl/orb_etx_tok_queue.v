// Egress token queues per channel

`include "orb_macsec_defs.vh"

module orb_etx_tok_queue #(
    parameter integer NUM_CHAN = 1,
    parameter integer DEPTH    = 4,
    parameter integer MARK_W   = 5
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   tok_take,
    input  wire [ `ORB_TOK_W-1:0] tok,
    input  wire                   beat_take,
    input  wire [`ORB_CHAN_W-1:0] beat_take_chan,
    input  wire                   beat_leave,
    input  wire [`ORB_CHAN_W-1:0] beat_leave_chan,
    input  wire                   lead_valid,
    input  wire [`ORB_CHAN_W-1:0] lead_chan,
    input  wire                   adv,
    output reg  [   NUM_CHAN-1:0] credit,
    output reg  [   NUM_CHAN-1:0] hold,
    output wire                   out_valid,
    output reg  [ `ORB_TOK_W-1:0] out_tok,
    output reg  [`ORB_CHAN_W-1:0] out_chan
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer OCC_W = $clog2(DEPTH + 1) + 1;
  localparam integer ENTRY_W = MARK_W + `ORB_TOK_W;
  localparam [OCC_W-1:0] OCC_OPEN = DEPTH[OCC_W-1:0] - 1'b1;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [`ORB_CHAN_W-1:0] CHAN_LAST = NUM_CHAN[`ORB_CHAN_W-1:0] - 1'b1;

  // Token capture
  reg                               cap_valid_reg;
  reg  [            `ORB_TOK_W-1:0] cap_tok_reg;
  reg  [           `ORB_CHAN_W-1:0] cap_chan_reg;

  // Beats of each channel taken and released
  reg  [       NUM_CHAN*MARK_W-1:0] taken_reg;
  reg  [       NUM_CHAN*MARK_W-1:0] left_reg;

  // Queues
  reg  [NUM_CHAN*DEPTH*ENTRY_W-1:0] queue_reg;
  reg  [        NUM_CHAN*PTR_W-1:0] wr_ptr_reg;
  reg  [        NUM_CHAN*PTR_W-1:0] rd_ptr_reg;
  reg  [        NUM_CHAN*OCC_W-1:0] count_reg;
  reg  [        NUM_CHAN*OCC_W-1:0] occ_reg;
  reg  [           `ORB_CHAN_W-1:0] turn_reg;

  reg  [              NUM_CHAN-1:0] due;
  reg  [      NUM_CHAN*ENTRY_W-1:0] head;
  reg  [       NUM_CHAN*MARK_W-1:0] second_mark;
  reg  [           `ORB_CHAN_W-1:0] pick;
  reg  [        NUM_CHAN*OCC_W-1:0] occ_next;
  reg  [              NUM_CHAN-1:0] room;
  reg  [                MARK_W-1:0] cap_mark;

  wire [           `ORB_CHAN_W-1:0] tok_chan = tok[`ORB_T_CHAN];
  wire                              leave = adv && out_valid;

  assign out_valid = due != {NUM_CHAN{1'b0}};

  // Find the heads whose earlier beats have all left
  always @(*) begin : head_find
    integer c;
    integer k;
    cap_mark = {MARK_W{1'b0}};
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      head[c*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      second_mark[c*MARK_W+:MARK_W] = {MARK_W{1'b0}};
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (rd_ptr_reg[c*PTR_W+:PTR_W] == k[PTR_W-1:0]) begin
          head[c*ENTRY_W+:ENTRY_W] = queue_reg[(c*DEPTH+k)*ENTRY_W+:ENTRY_W];
          second_mark[c*MARK_W+:MARK_W] =
              queue_reg[(c*DEPTH+(k+1)%DEPTH)*ENTRY_W+`ORB_TOK_W+:MARK_W];
        end
      end
      due[c] = count_reg[c*OCC_W+:OCC_W] != {OCC_W{1'b0}} &&
          head[c*ENTRY_W+`ORB_TOK_W+:MARK_W] == left_reg[c*MARK_W+:MARK_W];
      // Two tokens due hold the channel's next beat, which takes only one
      hold[c] = count_reg[c*OCC_W+:OCC_W] > 1 &&
          second_mark[c*MARK_W+:MARK_W] == left_reg[c*MARK_W+:MARK_W];
      if (cap_chan_reg == c[`ORB_CHAN_W-1:0]) cap_mark = taken_reg[c*MARK_W+:MARK_W];
    end
  end

  // Pick the lead beat's channel first, then in turn from turn_reg
  always @(*) begin : token_pick
    integer c;
    integer n;
    pick = {`ORB_CHAN_W{1'b0}};
    for (n = NUM_CHAN - 1; n >= 0; n = n - 1) begin
      c = ({30'd0, turn_reg} + n) % NUM_CHAN;
      if (due[c]) pick = c[`ORB_CHAN_W-1:0];
    end
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (lead_valid && lead_chan == c[`ORB_CHAN_W-1:0] && due[c]) pick = c[`ORB_CHAN_W-1:0];
    end
    out_tok  = {`ORB_TOK_W{1'b0}};
    out_chan = pick;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (pick == c[`ORB_CHAN_W-1:0] && due[c]) out_tok = head[c*ENTRY_W+:`ORB_TOK_W];
    end
  end

  // Count tokens taken and not yet left, and give each channel a credit
  // while its queue has room
  always @(*) begin : occ_count
    integer c;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      occ_next[c*OCC_W+:OCC_W] = occ_reg[c*OCC_W+:OCC_W] +
          {{(OCC_W - 1) {1'b0}}, tok_take && tok_chan == c[`ORB_CHAN_W-1:0]} -
          {{(OCC_W - 1) {1'b0}}, leave && pick == c[`ORB_CHAN_W-1:0]};
      room[c] = occ_next[c*OCC_W+:OCC_W] <= OCC_OPEN;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      occ_reg <= {NUM_CHAN * OCC_W{1'b0}};
      credit  <= {NUM_CHAN{1'b0}};
    end else begin
      occ_reg <= occ_next;
      credit  <= room;
    end
  end

  // Capture the token
  always @(posedge clk) begin
    if (rst) cap_valid_reg <= 1'b0;
    else cap_valid_reg <= tok_take;
  end

  always @(posedge clk) begin
    cap_tok_reg  <= tok;
    cap_chan_reg <= tok_chan;
  end

  // Count beats per channel
  always @(posedge clk) begin : beat_count
    integer c;
    if (rst) begin
      taken_reg <= {NUM_CHAN * MARK_W{1'b0}};
      left_reg  <= {NUM_CHAN * MARK_W{1'b0}};
    end else begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (beat_take && beat_take_chan == c[`ORB_CHAN_W-1:0]) begin
          taken_reg[c*MARK_W+:MARK_W] <= taken_reg[c*MARK_W+:MARK_W] + 1'b1;
        end
        if (beat_leave && beat_leave_chan == c[`ORB_CHAN_W-1:0]) begin
          left_reg[c*MARK_W+:MARK_W] <= left_reg[c*MARK_W+:MARK_W] + 1'b1;
        end
      end
    end
  end

  // Queue pointers
  always @(posedge clk) begin : queue_move
    integer c;
    reg push;
    reg pop;
    if (rst) begin
      wr_ptr_reg <= {NUM_CHAN * PTR_W{1'b0}};
      rd_ptr_reg <= {NUM_CHAN * PTR_W{1'b0}};
      count_reg  <= {NUM_CHAN * OCC_W{1'b0}};
      turn_reg   <= {`ORB_CHAN_W{1'b0}};
    end else begin
      if (leave) turn_reg <= (pick == CHAN_LAST) ? {`ORB_CHAN_W{1'b0}} : pick + 1'b1;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        push = cap_valid_reg && cap_chan_reg == c[`ORB_CHAN_W-1:0];
        pop  = leave && pick == c[`ORB_CHAN_W-1:0];
        if (push) begin
          wr_ptr_reg[c*PTR_W+:PTR_W] <= (wr_ptr_reg[c*PTR_W+:PTR_W] == PTR_LAST) ?
              {PTR_W{1'b0}} : wr_ptr_reg[c*PTR_W+:PTR_W] + 1'b1;
        end
        if (pop) begin
          rd_ptr_reg[c*PTR_W+:PTR_W] <= (rd_ptr_reg[c*PTR_W+:PTR_W] == PTR_LAST) ?
              {PTR_W{1'b0}} : rd_ptr_reg[c*PTR_W+:PTR_W] + 1'b1;
        end
        count_reg[c*OCC_W+:OCC_W] <= count_reg[c*OCC_W+:OCC_W] +
            {{(OCC_W - 1) {1'b0}}, push} - {{(OCC_W - 1) {1'b0}}, pop};
      end
    end
  end

  // Write the token with its mark
  always @(posedge clk) begin : queue_write
    integer c;
    integer k;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (cap_valid_reg && cap_chan_reg == c[`ORB_CHAN_W-1:0] &&
            wr_ptr_reg[c*PTR_W+:PTR_W] == k[PTR_W-1:0]) begin
          queue_reg[(c*DEPTH+k)*ENTRY_W+:ENTRY_W] <= {cap_mark, cap_tok_reg};
        end
      end
    end
  end

endmodule
