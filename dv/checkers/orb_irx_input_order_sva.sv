// Ingress input stage beat order and token release

module orb_irx_input_order_sva #(
    parameter int NUM_SEG  = 8,
    parameter int NUM_CHAN = 1
) (
    input logic clk,
    input logic rst,
    input logic adv,
    input logic push,
    input logic pop,
    input logic releasable,
    input logic [1:0] arr_chan,
    input logic [128*NUM_SEG-1:0] s_irx_data,
    input logic [NUM_SEG-1:0] s_irx_sop,
    input logic [NUM_SEG-1:0] s_irx_eop,
    input logic [1:0] i_chan,
    input logic [128*NUM_SEG-1:0] i_data,
    input logic [NUM_SEG-1:0] i_sop,
    input logic [NUM_SEG-1:0] i_eop,
    input logic tok_accept,
    input logic [1:0] tok_chan,
    input logic [287:0] tok,
    input logic tok_emit,
    input logic [287:0] i_tok,
    input logic [1:0] sel_chan,
    input logic [1:0] emit_chan
);

  typedef struct {
    logic [287:0] word;
    longint need;
  } tok_entry_t;

  logic [128*NUM_SEG-1:0] beat_q[NUM_CHAN][$];
  logic [NUM_SEG-1:0] sop_q[NUM_CHAN][$];
  tok_entry_t tok_q[NUM_CHAN][$];
  longint beats_in[NUM_CHAN];
  longint beats_out[NUM_CHAN];
  logic [NUM_SEG-1:0] seen[NUM_CHAN];
  logic [NUM_SEG-1:0] seen_end[NUM_CHAN];

  // Parts on i_* in this cycle, marked from the release of the cycle before
  logic part_reg;
  logic last_reg;
  logic tok_reg;
  always_ff @(posedge clk) begin
    part_reg <= !rst && adv && releasable;
    last_reg <= !rst && pop;
    tok_reg  <= !rst && tok_emit;
  end

  int out_chan;
  int tok_out_chan;
  logic beat_held;
  logic order_ok;
  logic starts_ok;
  logic tok_held;
  logic tok_ok;
  logic tok_after;
  longint beats_after;
  always_comb begin
    out_chan = int'(i_chan) % NUM_CHAN;
    beat_held = beat_q[out_chan].size() != 0;
    order_ok = beat_held && i_data == beat_q[out_chan][0];
    starts_ok = beat_held && (i_sop & seen[out_chan]) == '0 && (i_eop & seen_end[out_chan]) == '0 && (i_sop & ~sop_q[out_chan][0]) == '0
        && (!last_reg || (seen[out_chan] | i_sop) == sop_q[out_chan][0]);
    tok_out_chan = int'(i_tok[287:286]) % NUM_CHAN;
    tok_held = tok_q[tok_out_chan].size() != 0;
    tok_ok = tok_held && i_tok == tok_q[tok_out_chan][0].word;
    beats_after = beats_out[tok_out_chan] + longint'(last_reg && out_chan == tok_out_chan);
    tok_after = tok_held && beats_after >= tok_q[tok_out_chan][0].need
        && beats_after <= tok_q[tok_out_chan][0].need + 1;
  end

  // Record every accepted beat and token, and retire what has been shown
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        beat_q[c].delete();
        sop_q[c].delete();
        tok_q[c].delete();
        beats_in[c] = 0;
        beats_out[c] = 0;
        seen[c] = '0;
        seen_end[c] = '0;
      end
    end else begin
      if (part_reg && beat_held) begin
        if (last_reg) begin
          void'(beat_q[out_chan].pop_front());
          void'(sop_q[out_chan].pop_front());
          seen[out_chan] = '0;
          seen_end[out_chan] = '0;
          beats_out[out_chan]++;
        end else begin
          seen[out_chan] = seen[out_chan] | i_sop;
          seen_end[out_chan] = seen_end[out_chan] | i_eop;
        end
      end
      if (tok_reg && tok_held) void'(tok_q[tok_out_chan].pop_front());
      if (tok_accept) begin
        tok_entry_t entry;
        entry.word = tok;
        entry.need = beats_in[int'(tok_chan)%NUM_CHAN] + longint'(push && arr_chan == tok_chan);
        tok_q[int'(tok_chan)%NUM_CHAN].push_back(entry);
      end
      if (push) begin
        beat_q[int'(arr_chan)%NUM_CHAN].push_back(s_irx_data);
        sop_q[int'(arr_chan)%NUM_CHAN].push_back(s_irx_sop);
        beats_in[int'(arr_chan)%NUM_CHAN]++;
      end
    end
  end

  // Own view of each channel's due token: a token is due once every beat of
  // its channel accepted with or before it has been popped. Count the
  // advancing cycles in which it stays due and is not sent.
  longint need_q[NUM_CHAN][$];
  longint popped[NUM_CHAN];
  longint accepted[NUM_CHAN];
  int due_wait[NUM_CHAN];
  logic [NUM_CHAN-1:0] due_now;
  logic due_bound_ok;
  int due_late_chan;
  always_comb begin
    due_bound_ok  = 1'b1;
    due_late_chan = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      due_now[c] = need_q[c].size() != 0 && popped[c] >= need_q[c][0];
      if (due_wait[c] > NUM_CHAN) begin
        due_bound_ok  = 1'b0;
        due_late_chan = c;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        need_q[c].delete();
        popped[c] = 0;
        accepted[c] = 0;
        due_wait[c] = 0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (!due_now[c] || (tok_emit && int'(emit_chan) % NUM_CHAN == c)) due_wait[c] = 0;
        else if (adv) due_wait[c]++;
      end
      if (tok_emit && need_q[int'(emit_chan)%NUM_CHAN].size() != 0)
        void'(need_q[int'(emit_chan)%NUM_CHAN].pop_front());
      if (tok_accept)
        need_q[int'(tok_chan)%NUM_CHAN].push_back(
            accepted[int'(tok_chan)%NUM_CHAN] + longint'(push && arr_chan == tok_chan));
      if (push) accepted[int'(arr_chan)%NUM_CHAN]++;
      if (pop) popped[int'(sel_chan)%NUM_CHAN]++;
    end
  end

  // Release bound of the large build, where a beat waits for one beat of its
  // channel at most. A channel's oldest beat may leave once its next beat is
  // held or no frame is open at its newest beat. Count the advancing cycles
  // until it has left, and the parts of split beats that left meanwhile,
  // because the unit tests send beats with more than MAX_SOF starts, which
  // the proof's environment leaves out.
  localparam int RELEASE_DEPTH = (5 + NUM_SEG - 1) / NUM_SEG + 1;
  localparam int RELEASE_LIMIT = 16;
  logic [NUM_CHAN-1:0] newest_open;
  logic [NUM_CHAN-1:0] may_leave;
  int release_wait[NUM_CHAN];
  int release_parts[NUM_CHAN];
  logic release_ok;
  int release_late_chan;
  logic arr_open;
  always_comb begin
    arr_open = newest_open[int'(arr_chan)%NUM_CHAN];
    for (int k = 0; k < NUM_SEG; k++) arr_open = (s_irx_sop[k] || arr_open) && !s_irx_eop[k];
    release_ok = 1'b1;
    release_late_chan = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      may_leave[c] = beats_in[c] != beats_out[c]
          && (beats_in[c] - beats_out[c] >= RELEASE_DEPTH || !newest_open[c]);
      if (NUM_SEG >= 5 && release_wait[c] > RELEASE_LIMIT + release_parts[c]) begin
        release_ok = 1'b0;
        release_late_chan = c;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      newest_open <= '0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        release_wait[c]  <= 0;
        release_parts[c] <= 0;
      end
    end else begin
      if (push) newest_open[int'(arr_chan)%NUM_CHAN] <= arr_open;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (!may_leave[c] || (last_reg && out_chan == c)) begin
          release_wait[c]  <= 0;
          release_parts[c] <= 0;
        end else begin
          if (adv) release_wait[c] <= release_wait[c] + 1;
          if (part_reg && !last_reg) release_parts[c] <= release_parts[c] + 1;
        end
      end
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (rst) part_reg |-> order_ok)
  else $error("%m: a part of channel %0d is not its oldest held beat", out_chan);

  a_beat_once :
  assert property (@(posedge clk) disable iff (rst) part_reg |-> starts_ok)
  else $error("%m: a start or end of channel %0d is sent twice, or a start never or from no held beat", out_chan);

  a_tok_order :
  assert property (@(posedge clk) disable iff (rst) tok_reg |-> tok_ok)
  else $error("%m: token of channel %0d out of order or never taken", tok_out_chan);

  a_tok_release :
  assert property (@(posedge clk) disable iff (rst) tok_reg |-> tok_after)
  else $error("%m: token of channel %0d left before a beat taken ahead of it", tok_out_chan);

  a_tok_due_bound :
  assert property (@(posedge clk) disable iff (rst) due_bound_ok)
  else
    $error(
        "%m: due token of channel %0d waited %0d advancing cycles, more than %0d", due_late_chan, due_wait[due_late_chan], NUM_CHAN
    );

  a_release_bound :
  assert property (@(posedge clk) disable iff (rst) release_ok)
  else
    $error(
        "%m: channel %0d's oldest beat waited %0d advancing cycles after it could leave, more than %0d plus %0d split parts",
        release_late_chan,
        release_wait[release_late_chan],
        RELEASE_LIMIT,
        release_parts[release_late_chan]
    );

endmodule

bind orb_irx_input orb_irx_input_order_sva #(
    .NUM_SEG (NUM_SEG),
    .NUM_CHAN(NUM_CHAN)
) order_sva (.*);
