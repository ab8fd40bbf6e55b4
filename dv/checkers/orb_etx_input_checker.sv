// Egress input stage rules

module orb_etx_input_checker #(
    parameter int NUM_SEG = 8,
    parameter int NUM_CHAN = 1,
    parameter int DEPTH = 9,
    parameter int TOK_DEPTH = 4,
    parameter int RELEASE_MAX = 14
) (
    input logic clk,
    input logic rst,
    input logic init_busy,
    input logic chan_on,
    input logic adv,
    input logic accept,
    input logic [1:0] s_etx_chan,
    input logic [128*NUM_SEG-1:0] s_etx_data,
    input logic [NUM_SEG-1:0] s_etx_sop,
    input logic [NUM_SEG-1:0] s_etx_eop,
    input logic tok_valid,
    input logic [NUM_CHAN-1:0] tok_ready,
    input logic tok_take,
    input logic [287:0] tok,
    input logic split_valid,
    input logic [DEPTH-1:0] pool_valid,
    input logic [4:0] occ,
    input logic pop,
    input logic lead_valid,
    input logic head_on,
    input logic [1:0] head_chan,
    input logic [128*NUM_SEG-1:0] head_data,
    input logic [NUM_SEG-1:0] head_sop,
    input logic [NUM_SEG-1:0] head_eop,
    input logic tok_send,
    input logic [1:0] tok_out_chan,
    input logic [NUM_CHAN-1:0] tok_hold
);

  typedef logic [63:0] sign_t;

  sign_t beats[NUM_CHAN][$];
  int release_at[NUM_CHAN][$];
  int marks[NUM_CHAN][$];
  int taken[NUM_CHAN];
  int left[NUM_CHAN];

  logic order_ok;
  logic sub_ok;
  logic tok_after_ok;
  logic beat_after_ok;
  logic tok_room_ok;
  logic release_ok;
  logic need_in;
  int cycle;
  int extra_subs;
  int extra_subs_past;
  int adv_low;
  int holds[NUM_CHAN];
  int extra_at[NUM_CHAN][$];
  int adv_low_at[NUM_CHAN][$];
  int hold_at[NUM_CHAN][$];
  int wait_cycles;
  int allow;

  function automatic sign_t sign(input logic [128*NUM_SEG-1:0] data, input logic [NUM_SEG-1:0] sop,
                                 input logic [NUM_SEG-1:0] eop);
    sign_t s;
    s = {sop, eop, {(64 - 2 * NUM_SEG) {1'b0}}};
    for (int k = 0; k < 2 * NUM_SEG; k++) s ^= data[64*k+:64] ^ (64'(k) << 56);
    return s;
  endfunction

  // Releasable at acceptance when every start ends, is cut or has 64 bytes
  // in the beat, and otherwise when the channel's next beat is accepted
  always_comb begin
    need_in = 1'b0;
    for (int i = 0; i < NUM_SEG; i++) begin
      logic closed;
      closed = 16 * (NUM_SEG - i) >= 64;
      for (int j = i; j < NUM_SEG; j++) if (s_etx_eop[j] || (j > i && s_etx_sop[j])) closed = 1'b1;
      if (s_etx_sop[i] && !closed) need_in = 1'b1;
    end
  end

  // First sub-beat of a beat on the output within RELEASE_MAX cycles of its
  // release while adv stays high, plus one cycle for every later sub-beat of
  // another beat sent in between and for every cycle after the first that
  // its channel is held for a second due token
  always_comb begin
    release_ok = 1'b1;
    wait_cycles = 0;
    allow = 0;
    if (chan_on && adv && lead_valid && release_at[head_chan].size() != 0) begin
      if (release_at[head_chan][0] >= 0 && adv_low_at[head_chan][0] == adv_low) begin
        wait_cycles = cycle + 1 - release_at[head_chan][0];
        allow = extra_subs - extra_at[head_chan][0];
        if (holds[head_chan] != hold_at[head_chan][0])
          allow = allow + holds[head_chan] - hold_at[head_chan][0] - 1;
        if (wait_cycles > RELEASE_MAX + allow) release_ok = 1'b0;
      end
    end
  end

  // Compare a leaving beat and token with the channel's history
  always_comb begin
    order_ok = 1'b1;
    sub_ok = 1'b1;
    tok_after_ok = 1'b1;
    beat_after_ok = 1'b1;
    tok_room_ok = 1'b1;
    if (chan_on && pop) begin
      if (beats[head_chan].size() == 0) order_ok = 1'b0;
      else if (beats[head_chan][0] != sign(head_data, head_sop, head_eop)) order_ok = 1'b0;
    end
    // Every sub-beat is of the channel's oldest beat still in the stage
    if (chan_on && adv && head_on) begin
      if (beats[head_chan].size() == 0) sub_ok = 1'b0;
      else if (beats[head_chan][0] != sign(head_data, head_sop, head_eop)) sub_ok = 1'b0;
    end
    if (chan_on && adv && tok_send) begin
      if (marks[tok_out_chan].size() == 0) tok_after_ok = 1'b0;
      else if (left[tok_out_chan] < marks[tok_out_chan][0]) tok_after_ok = 1'b0;
    end
    // A beat may start beside one due token of its channel, never behind a second
    if (chan_on && adv && lead_valid) begin
      for (int t = 0; t < marks[head_chan].size(); t++) begin
        if (marks[head_chan][t] <= left[head_chan] &&
            !(t == 0 && tok_send && tok_out_chan == head_chan)) begin
          beat_after_ok = 1'b0;
        end
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (marks[c].size() > TOK_DEPTH) tok_room_ok = 1'b0;
    end
  end

  // Keep each channel's beats and token marks
  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      extra_subs <= 0;
      extra_subs_past <= 0;
      adv_low <= 0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        holds[c] <= 0;
        hold_at[c].delete();
        beats[c].delete();
        release_at[c].delete();
        extra_at[c].delete();
        adv_low_at[c].delete();
        marks[c].delete();
        taken[c] <= 0;
        left[c]  <= 0;
      end
    end else if (chan_on) begin
      cycle <= cycle + 1;
      extra_subs_past <= extra_subs;
      if (adv && head_on && !lead_valid) extra_subs <= extra_subs + 1;
      if (!adv) adv_low <= adv_low + 1;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (tok_hold[c]) holds[c] <= holds[c] + 1;
        if (accept && s_etx_chan == 2'(c)) begin
          // Release the channel's beat that waited for this one
          if (release_at[c].size() != 0 && release_at[c][$] < 0) begin
            release_at[c][$] = cycle;
            extra_at[c][$]   = extra_subs_past;
            adv_low_at[c][$] = adv_low;
            hold_at[c][$]    = holds[c];
          end
          beats[c].push_back(sign(s_etx_data, s_etx_sop, s_etx_eop));
          release_at[c].push_back(need_in ? -1 : cycle);
          extra_at[c].push_back(extra_subs_past);
          adv_low_at[c].push_back(adv_low);
          hold_at[c].push_back(holds[c]);
          taken[c] <= taken[c] + 1;
        end
        if (pop && head_chan == 2'(c)) begin
          void'(beats[c].pop_front());
          void'(release_at[c].pop_front());
          void'(extra_at[c].pop_front());
          void'(adv_low_at[c].pop_front());
          void'(hold_at[c].pop_front());
          left[c] <= left[c] + 1;
        end
        if (adv && tok_send && tok_out_chan == 2'(c)) void'(marks[c].pop_front());
        if (tok_take && tok[287:286] == 2'(c)) begin
          marks[c].push_back(taken[c] + int'(accept && s_etx_chan == 2'(c)));
        end
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (rst) chan_on && pop |-> order_ok)
  else $error("%m: beat leaves out of its channel's order");

  a_sub_order :
  assert property (@(posedge clk) disable iff (rst) chan_on && adv && head_on |-> sub_ok)
  else $error("%m: sub-beat of a beat other than its channel's oldest");

  a_token_after :
  assert property (@(posedge clk) disable iff (rst) chan_on && adv && tok_send |-> tok_after_ok)
  else $error("%m: token passes an earlier beat of its channel");

  a_beat_after :
  assert property (@(posedge clk) disable iff (rst) chan_on && adv && lead_valid |-> beat_after_ok)
  else $error("%m: beat passes an earlier token of its channel");

  a_release_bound :
  assert property (@(posedge clk) disable iff (rst) chan_on && adv && lead_valid |-> release_ok)
  else
    $error(
        "%m: beat of channel %0d on the output %0d cycles after its release, %0d allowed",
        head_chan,
        wait_cycles,
        RELEASE_MAX + allow
    );

  a_pool_room :
  assert property (@(posedge clk) disable iff (rst) split_valid |-> !(&pool_valid))
  else $error("%m: beat pool overflow");

  a_occ :
  assert property (@(posedge clk) disable iff (rst) occ <= 5'(DEPTH))
  else $error("%m: beat count past the pool");

  a_token_room :
  assert property (@(posedge clk) disable iff (rst) tok_room_ok)
  else $error("%m: token queue overflow");

  // Take a token only with the credit of its own channel
  int tok_chan_of;
  assign tok_chan_of = chan_on ? int'(tok[287:286]) % NUM_CHAN : 0;

  a_token_credit :
  assert property (@(posedge clk) disable iff (rst) tok_take |-> tok_valid && tok_ready[tok_chan_of])
  else $error("%m: token taken without its channel's credit");

  // Each channel's credit follows that channel's queued tokens of earlier
  // cycles only, never the arriving token
  logic rst_past;
  logic credit_ok;
  always_ff @(posedge clk) rst_past <= rst;
  always_comb begin
    credit_ok = 1'b1;
    for (int c = 0; c < NUM_CHAN; c++)
    if (tok_ready[c] != (!init_busy && !rst_past && marks[c].size() < TOK_DEPTH)) credit_ok = 1'b0;
  end

  a_token_credit_reg :
  assert property (@(posedge clk) disable iff (rst) chan_on |-> credit_ok)
  else $error("%m: a token credit differs from its channel's queue fill");

endmodule

bind orb_etx_input orb_etx_input_checker #(
    .NUM_SEG (NUM_SEG),
    .NUM_CHAN(NUM_CHAN),
    .DEPTH   (DEPTH),
    .TOK_DEPTH(TOK_DEPTH)
) u_etx_input_checker (
    .clk         (clk),
    .rst         (rst),
    .init_busy   (init_busy),
    .chan_on     (chan_on),
    .adv         (adv),
    .accept      (accept),
    .s_etx_chan  (s_etx_chan),
    .s_etx_data  (s_etx_data),
    .s_etx_sop   (s_etx_sop),
    .s_etx_eop   (s_etx_eop),
    .tok_valid   (tok_valid),
    .tok_ready   (tok_ready),
    .tok_take    (tok_take),
    .tok         (tok),
    .split_valid (split_valid_reg),
    .pool_valid  (pool_valid_reg),
    .occ         (occ_reg),
    .pop         (pop),
    .lead_valid  (lead_valid),
    .head_on     (head_on),
    .head_chan   (head_chan),
    .head_data   (head_data),
    .head_sop    (head_sop),
    .head_eop    (head_eop),
    .tok_send    (tok_send),
    .tok_out_chan(tok_out_chan),
    .tok_hold    (tok_hold)
);
