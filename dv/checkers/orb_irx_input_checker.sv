// Ingress input stage rules

module orb_irx_input_checker #(
    parameter int NUM_SEG = 8,
    parameter int MAX_SOF = 2,
    parameter int NUM_CHAN = 1,
    parameter int POOL = 3,
    parameter int TOK_SLOTS = 1
) (
    input logic clk,
    input logic rst,
    input logic adv,
    input logic init_busy,
    input logic chan_on,
    input logic [1:0] s_irx_chan,
    input logic [1:0] i_chan,
    input logic [1:0] arr_chan,
    input logic [1:0] sel_chan,
    input logic push,
    input logic pop,
    input logic [NUM_CHAN-1:0] tok_block,
    input logic [POOL-1:0] pick,
    input logic [POOL-1:0] slot_valid_reg,
    input logic [POOL*2-1:0] slot_chan_reg,
    input logic [POOL*POOL-1:0] slot_older_reg,
    input logic [$clog2(POOL)*POOL-1:0] slot_rank_reg,
    input logic [$clog2(POOL):0] used_reg,
    input logic [$clog2(POOL):0] limit,
    input logic [NUM_CHAN*($clog2(POOL)+1)-1:0] count_reg,
    input logic [NUM_CHAN*$clog2(TOK_SLOTS+1)-1:0] tok_count_reg,
    input logic s_irx_valid,
    input logic s_irx_ready,
    input logic [128*NUM_SEG-1:0] s_irx_data,
    input logic [NUM_SEG-1:0] s_irx_sop,
    input logic [NUM_SEG-1:0] s_irx_eop,
    input logic [4*NUM_SEG-1:0] s_irx_empty,
    input logic [NUM_SEG-1:0] s_irx_err,
    input logic tok_valid,
    input logic [NUM_CHAN-1:0] tok_ready,
    input logic [287:0] tok,
    input logic [1:0] tok_chan,
    input logic tok_emit,
    input logic [1:0] emit_chan,
    input logic releasable,
    input logic final_part,
    input logic i_valid,
    input logic [NUM_SEG-1:0] i_sop,
    input logic [NUM_SEG-1:0] i_eop,
    input logic [NUM_SEG-1:0] i_dlast,
    input logic [287:0] i_tok
);

  localparam int CNT_W = $clog2(POOL) + 1;
  localparam int RANK_W = $clog2(POOL);
  localparam int TCNT_W = $clog2(TOK_SLOTS + 1);

  logic [NUM_CHAN-1:0] open_reg;
  logic open_after;
  logic order_ok;
  logic dlast_ok;
  int out_chan;

  // Walk the emitted segments of the beat's channel in wire order
  always_comb begin
    logic open;
    out_chan = int'(i_chan) % NUM_CHAN;
    open = open_reg[out_chan];
    order_ok = 1'b1;
    dlast_ok = 1'b1;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (i_sop[k] && open) order_ok = 1'b0;
      if (i_sop[k]) open = 1'b1;
      if (i_dlast[k] && !open) dlast_ok = 1'b0;
      if (i_eop[k] && !open) order_ok = 1'b0;
      if (i_eop[k]) open = 1'b0;
    end
    open_after = open;
  end

  always_ff @(posedge clk) begin
    if (rst) open_reg <= '0;
    else if (adv && i_valid) open_reg[out_chan] <= open_after;
  end

  // Beat held while it waits for ready
  a_hold :
  assert property (@(posedge clk) disable iff (rst) s_irx_valid && !s_irx_ready |=> s_irx_valid
      && $stable(
      s_irx_data
  ) && $stable(
      s_irx_sop
  ) && $stable(
      s_irx_eop
  ) && $stable(
      s_irx_empty
  ) && $stable(
      s_irx_err
  ))
  else $error("%m: s_irx beat changed while waiting");

  // A source may offer another channel's token in place of one whose
  // channel has no credit, but keeps offering a token
  a_tok_hold :
  assert property (@(posedge clk) disable iff (rst) !chan_on && tok_valid && !tok_ready[0]
      |=> tok_valid && $stable(
      tok
  ))
  else $error("%m: token changed while waiting");

  a_tok_hold_chan :
  assert property (@(posedge clk) disable iff (rst) chan_on && tok_valid
      && !tok_ready[int'(tok_chan)%NUM_CHAN] |=> tok_valid)
  else $error("%m: token withdrawn while waiting");

  // Count each channel's queued tokens apart from the stage, from the tokens
  // offered with that channel's credit. Every credit bit must follow that
  // count of earlier cycles, so no bit can follow the arriving token, and the
  // stage's queues must hold exactly the tokens taken with credit.
  int   tok_held  [NUM_CHAN];
  int   tok_limit;
  logic credit_ok;
  logic taken_ok;
  assign tok_limit = chan_on ? TOK_SLOTS : 1;
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CHAN; c++) tok_held[c] <= 0;
    end else begin
      for (int c = 0; c < NUM_CHAN; c++)
      tok_held[c] <= tok_held[c] + int'(tok_valid && tok_ready[c] && int'(tok_chan) == c)
          - int'(tok_emit && int'(emit_chan) == c);
    end
  end

  always_comb begin
    credit_ok = 1'b1;
    for (int c = 0; c < NUM_CHAN; c++)
    if (tok_ready[c] != (!rst && !init_busy && tok_held[c] < tok_limit)) credit_ok = 1'b0;
    taken_ok = 1'b1;
    for (int c = 0; c < NUM_CHAN; c++)
    if (int'(tok_count_reg[TCNT_W*c+:TCNT_W]) != tok_held[c]) taken_ok = 1'b0;
  end

  a_tok_credit :
  assert property (@(posedge clk) credit_ok)
  else $error("%m: a token credit differs from its channel's queue fill");

  a_tok_taken :
  assert property (@(posedge clk) disable iff (rst) taken_ok)
  else $error("%m: a token queue took a token without its channel's credit");

  a_tok_base_chan :
  assert property (@(posedge clk) disable iff (rst) !chan_on |-> tok_chan == '0)
  else $error("%m: token of a channel other than 0 in the base mode");

  // Ready falls only for advance, initialisation, reset and the splitter
  logic split_reg;
  always_ff @(posedge clk) begin
    if (rst) split_reg <= 1'b0;
    else if (adv && releasable) split_reg <= !final_part;
  end

  a_ready_cause :
  assert property (@(posedge clk) disable iff (rst) !chan_on && !s_irx_ready && adv && !init_busy
      |-> split_reg)
  else $error("%m: s_irx_ready low without a split in progress");

  // With channels, the pool fills only after a split or a beat held for a
  // second token, and only until the pool has drained
  logic wait_seen_reg;
  always_ff @(posedge clk) begin
    if (rst || used_reg == '0) wait_seen_reg <= 1'b0;
    else if ((adv && releasable && !final_part) || |tok_block) wait_seen_reg <= 1'b1;
  end

  a_ready_pool :
  assert property (@(posedge clk) disable iff (rst) chan_on && !s_irx_ready && adv && !init_busy
      |-> wait_seen_reg)
  else $error("%m: s_irx_ready low with the pool full and no split or token wait");

  // Fill never passes the pool or the mode's limit, and agrees with the
  // channel counts and the valid slots
  logic [CNT_W+2:0] count_sum;
  logic [CNT_W+2:0] slot_sum;
  logic counts_ok;
  always_comb begin
    count_sum = '0;
    slot_sum  = '0;
    counts_ok = 1'b1;
    for (int c = 0; c < NUM_CHAN; c++) begin
      int n;
      n = 0;
      count_sum = count_sum + count_reg[CNT_W*c+:CNT_W];
      for (int s = 0; s < POOL; s++) if (slot_valid_reg[s] && int'(slot_chan_reg[2*s+:2]) == c) n++;
      if (n != int'(count_reg[CNT_W*c+:CNT_W])) counts_ok = 1'b0;
      if (int'(tok_count_reg[TCNT_W*c+:TCNT_W]) > TOK_SLOTS) counts_ok = 1'b0;
    end
    for (int s = 0; s < POOL; s++) slot_sum = slot_sum + slot_valid_reg[s];
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) used_reg <= limit && limit <= POOL
      && count_sum == used_reg && slot_sum == used_reg && counts_ok)
  else $error("%m: pool fill, channel counts or token queues out of range");

  // The released slot is its channel's oldest, with rank 0
  logic pick_ok;
  always_comb begin
    pick_ok = $countones(pick) <= 1;
    for (int s = 0; s < POOL; s++) begin
      if (pick[s]) begin
        if (!slot_valid_reg[s] || slot_rank_reg[RANK_W*s+:RANK_W] != '0) pick_ok = 1'b0;
        for (int t = 0; t < POOL; t++)
        if (t != s && slot_valid_reg[t] && slot_chan_reg[2*t+:2] == slot_chan_reg[2*s+:2]
            && slot_older_reg[POOL*t+s])
          pick_ok = 1'b0;
      end
    end
  end

  a_chan_order :
  assert property (@(posedge clk) disable iff (rst) pick_ok)
  else $error("%m: a beat leaves ahead of an older beat of its channel");

  // Beats of a channel leave only after they came in, and channels stay 0 in
  // the base mode
  int beats_in [NUM_CHAN];
  int beats_out[NUM_CHAN];
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        beats_in[c]  <= 0;
        beats_out[c] <= 0;
      end
    end else begin
      if (push) beats_in[int'(arr_chan)%NUM_CHAN] <= beats_in[int'(arr_chan)%NUM_CHAN] + 1;
      if (pop) beats_out[int'(sel_chan)%NUM_CHAN] <= beats_out[int'(sel_chan)%NUM_CHAN] + 1;
    end
  end

  a_beat_count :
  assert property (@(posedge clk) disable iff (rst) beats_out[int'(sel_chan)%NUM_CHAN]
      <= beats_in[int'(sel_chan)%NUM_CHAN])
  else $error("%m: more beats left a channel than entered it");

  a_base_chan :
  assert property (@(posedge clk) disable iff (rst) !chan_on |-> arr_chan == '0 && i_chan == '0)
  else $error("%m: a channel other than 0 in the base mode");

  a_ready_init :
  assert property (@(posedge clk) init_busy |-> !s_irx_ready && tok_ready == '0)
  else $error("%m: input accepted during initialisation");

  a_ready_reset :
  assert property (@(posedge clk) rst |-> !s_irx_ready && tok_ready == '0)
  else $error("%m: input accepted during reset");

  // Limits after the splitter
  a_limits :
  assert property (@(posedge clk) disable iff (rst) i_valid |-> $countones(
      i_sop
  ) <= MAX_SOF && $countones(
      i_eop
  ) <= MAX_SOF && $countones(
      i_dlast
  ) <= MAX_SOF)
  else $error("%m: beat over the start, end or dlast limit");

  a_order :
  assert property (@(posedge clk) disable iff (rst) adv && i_valid |-> order_ok && dlast_ok)
  else $error("%m: frame order broken after the input stage");

  a_idle :
  assert property (@(posedge clk) disable iff (rst) !i_valid |-> i_sop == '0 && i_eop == '0
      && i_dlast == '0)
  else $error("%m: sideband set on a bubble");

  c_split :
  cover property (@(posedge clk) disable iff (rst) adv && releasable && !final_part);

  c_tok_pass :
  cover property (@(posedge clk) disable iff (rst) chan_on && tok_valid
      && tok_ready[int'(tok_chan)%NUM_CHAN] && tok_ready != '1);

endmodule

bind orb_irx_input orb_irx_input_checker #(
    .NUM_SEG  (NUM_SEG),
    .MAX_SOF  (MAX_SOF),
    .NUM_CHAN (NUM_CHAN),
    .POOL     (POOL),
    .TOK_SLOTS(TOK_SLOTS)
) input_checker (.*);
