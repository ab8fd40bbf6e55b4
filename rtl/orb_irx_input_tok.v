// Ingress input token queues

`include "orb_macsec_defs.vh"

module orb_irx_input_tok #(
    parameter NUM_CHAN  = 1,
    parameter TOK_SLOTS = 1,
    parameter CNT_W     = 2,
    parameter TCNT_W    = 1
) (
    input wire clk,
    input wire rst,
    input wire adv,
    input wire init_busy,
    input wire chan_on,

    input  wire                   tok_valid,
    input  wire [ `ORB_TOK_W-1:0] tok,
    input  wire [`ORB_CHAN_W-1:0] tok_chan,
    output wire [   NUM_CHAN-1:0] tok_ready,
    output reg                    tok_accept,

    input wire                      push,
    input wire [   `ORB_CHAN_W-1:0] arr_chan,
    input wire                      pop,
    input wire [   `ORB_CHAN_W-1:0] sel_chan,
    input wire [NUM_CHAN*CNT_W-1:0] count_reg,

    output reg  [       NUM_CHAN-1:0] tok_due,
    output reg  [       NUM_CHAN-1:0] tok_block,
    output reg  [       NUM_CHAN-1:0] tok_grant,
    output reg  [    `ORB_CHAN_W-1:0] emit_chan,
    output wire                       tok_emit,
    output reg  [     `ORB_TOK_W-1:0] emit_tok,
    output wire [NUM_CHAN*TCNT_W-1:0] tok_count
);

  localparam CHAN_W = `ORB_CHAN_W;
  localparam TOK_W = `ORB_TOK_W;
  localparam LAST = NUM_CHAN - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST[CHAN_W-1:0];
  localparam [TCNT_W-1:0] TOK_LIMIT = TOK_SLOTS[TCNT_W-1:0];
  localparam [TCNT_W-1:0] TOK_ONE = 1;
  // A due token that has waited two cycles goes ahead of the others
  localparam TAGE_W = 2;
  localparam [TAGE_W-1:0] TOK_LATE = 2;

  // Per-channel queues, each token with the count of its channel's beats
  // still held ahead of it
  reg [NUM_CHAN*TOK_SLOTS*TOK_W-1:0] tok_slot_reg;
  reg [NUM_CHAN*TOK_SLOTS*CNT_W-1:0] tok_wait_reg;
  reg [NUM_CHAN*TCNT_W-1:0] tok_count_reg;
  reg [NUM_CHAN-1:0] tok_credit_reg;

  // Token turn, and the cycles each channel's due token has waited
  reg [CHAN_W-1:0] tok_turn_reg;
  reg tok_keep_reg;
  reg [NUM_CHAN*TAGE_W-1:0] tok_age_reg;

  assign tok_count = tok_count_reg;
  assign tok_emit  = adv && |tok_due;

  // Take a token of a channel while that channel's queue has room
  wire [TCNT_W-1:0] tok_limit = chan_on ? TOK_LIMIT : TOK_ONE;
  assign tok_ready = {NUM_CHAN{!rst && !init_busy}} & tok_credit_reg;

  integer ch;
  always @* begin
    tok_accept = 1'b0;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    if (tok_chan == ch[CHAN_W-1:0]) tok_accept = tok_valid && tok_ready[ch];
  end

  // Find the due tokens
  always @* begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      tok_due[ch] = tok_count_reg[TCNT_W*ch+:TCNT_W] != {TCNT_W{1'b0}}
          && tok_wait_reg[CNT_W*TOK_SLOTS*ch+:CNT_W] == {CNT_W{1'b0}};
      tok_block[ch] = TOK_SLOTS > 1 && tok_count_reg[TCNT_W*ch+:TCNT_W] > TOK_ONE
          && tok_wait_reg[CNT_W*(TOK_SLOTS*ch+1)+:CNT_W] == {CNT_W{1'b0}};
    end
  end

  // Grant the one token of the cycle from registered state alone. A late
  // token goes first, then a channel with two tokens due, then any due token,
  // each class in turn from tok_turn_reg. A channel granted for two due tokens
  // keeps the turn for one more cycle, ahead of the blocked class. The late
  // class bounds the wait, because a stream of tokens can keep the blocked
  // class busy.
  reg [NUM_CHAN-1:0] tok_late;
  reg [NUM_CHAN-1:0] tok_class;
  reg [NUM_CHAN-1:0] grant_upper;
  reg [NUM_CHAN-1:0] grant_lower;
  reg upper_found;
  reg lower_found;
  reg tok_keep;
  always @* begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    tok_late[ch] = tok_due[ch] && tok_age_reg[TAGE_W*ch+:TAGE_W] == TOK_LATE;
    if (|tok_late) tok_class = tok_late;
    else if (!tok_keep_reg && |tok_block) tok_class = tok_block;
    else tok_class = tok_due;
    tok_keep = !(|tok_late) && !tok_keep_reg && (|tok_block);

    upper_found = 1'b0;
    lower_found = 1'b0;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      grant_upper[ch] = tok_class[ch] && ch[CHAN_W-1:0] >= tok_turn_reg && !upper_found;
      grant_lower[ch] = tok_class[ch] && !lower_found;
      upper_found = upper_found || grant_upper[ch];
      lower_found = lower_found || tok_class[ch];
    end
    tok_grant = upper_found ? grant_upper : grant_lower;

    emit_chan = {CHAN_W{1'b0}};
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    if (tok_grant[ch]) emit_chan = emit_chan | ch[CHAN_W-1:0];
  end

  // Send the granted channel's token
  always @* begin
    emit_tok = {TOK_W{1'b0}};
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1)
    if (emit_chan == ch[CHAN_W-1:0]) emit_tok = tok_slot_reg[TOK_W*TOK_SLOTS*ch+:TOK_W];
  end

  // Queue each token behind the beats of its channel held after this cycle
  integer q;
  reg [NUM_CHAN*TOK_SLOTS*TOK_W-1:0] tok_slot_next;
  reg [NUM_CHAN*TOK_SLOTS*CNT_W-1:0] tok_wait_next;
  reg [NUM_CHAN*TCNT_W-1:0] tok_count_next;
  reg [TCNT_W-1:0] tok_fill;
  reg [CNT_W-1:0] tok_base;
  reg chan_pop;
  reg tok_out;
  reg tok_in;
  always @* begin
    tok_slot_next = tok_slot_reg;
    tok_wait_next = tok_wait_reg;
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      tok_fill = tok_count_reg[TCNT_W*ch+:TCNT_W];
      chan_pop = pop && sel_chan == ch[CHAN_W-1:0];
      tok_out = tok_emit && emit_chan == ch[CHAN_W-1:0];
      tok_in = tok_accept && tok_chan == ch[CHAN_W-1:0];
      tok_base = count_reg[CNT_W*ch+:CNT_W]
          + {{(CNT_W - 1) {1'b0}}, push && arr_chan == ch[CHAN_W-1:0]}
          - {{(CNT_W - 1) {1'b0}}, chan_pop};

      // Shift out the sent token and count down the released beat
      for (q = 0; q < TOK_SLOTS; q = q + 1) begin
        if (tok_out && q + 1 < TOK_SLOTS) begin
          tok_slot_next[TOK_W*(TOK_SLOTS*ch+q)+:TOK_W] =
              tok_slot_reg[TOK_W*(TOK_SLOTS*ch+q+1)+:TOK_W];
          tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] =
              tok_wait_reg[CNT_W*(TOK_SLOTS*ch+q+1)+:CNT_W];
        end
        if (chan_pop && tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] != {CNT_W{1'b0}})
          tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] =
              tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] - 1'b1;
      end

      // Append the arriving token
      for (q = 0; q < TOK_SLOTS; q = q + 1) begin
        if (tok_in && q[TCNT_W-1:0] == tok_fill - {{(TCNT_W - 1) {1'b0}}, tok_out}) begin
          tok_slot_next[TOK_W*(TOK_SLOTS*ch+q)+:TOK_W] = tok;
          tok_wait_next[CNT_W*(TOK_SLOTS*ch+q)+:CNT_W] = tok_base;
        end
      end
      tok_count_next[TCNT_W*ch+:TCNT_W] = tok_fill + {{(TCNT_W - 1) {1'b0}}, tok_in}
          - {{(TCNT_W - 1) {1'b0}}, tok_out};
    end
  end

  always @(posedge clk) begin
    tok_slot_reg <= tok_slot_next;
    tok_wait_reg <= tok_wait_next;
    if (rst) tok_count_reg <= {NUM_CHAN * TCNT_W{1'b0}};
    else tok_count_reg <= tok_count_next;
  end

  // Pass the turn on after each token, except that a channel with two tokens
  // due keeps it, so its second token and its held beat follow at once
  always @(posedge clk) begin
    if (rst) begin
      tok_turn_reg <= {CHAN_W{1'b0}};
      tok_keep_reg <= 1'b0;
      tok_age_reg  <= {NUM_CHAN * TAGE_W{1'b0}};
    end else if (adv) begin
      tok_keep_reg <= tok_keep;
      if (tok_emit) begin
        if (tok_keep) tok_turn_reg <= emit_chan;
        else if (emit_chan == LAST_CHAN) tok_turn_reg <= {CHAN_W{1'b0}};
        else tok_turn_reg <= emit_chan + 1'b1;
      end
      for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
        if (!tok_due[ch] || tok_grant[ch]) tok_age_reg[TAGE_W*ch+:TAGE_W] <= {TAGE_W{1'b0}};
        else if (tok_age_reg[TAGE_W*ch+:TAGE_W] != TOK_LATE)
          tok_age_reg[TAGE_W*ch+:TAGE_W] <= tok_age_reg[TAGE_W*ch+:TAGE_W] + 1'b1;
      end
    end
  end

  // Register each channel's credit from its queue fill of the next cycle
  always @(posedge clk) begin
    for (ch = 0; ch < NUM_CHAN; ch = ch + 1) begin
      if (rst) tok_credit_reg[ch] <= 1'b1;
      else tok_credit_reg[ch] <= tok_count_next[TCNT_W*ch+:TCNT_W] < tok_limit;
    end
  end

endmodule
