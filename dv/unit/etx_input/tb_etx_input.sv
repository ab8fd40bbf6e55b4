// Egress input stage testbench

`include "orb_macsec_defs.vh"

module tb_etx_input;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_CHAN = 4;

  localparam int DW = 128 * NUM_SEG;
  localparam int EW = 4 * NUM_SEG;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int MAX_SUB = NUM_SEG + 1;
  localparam int MAX_CYCLES = 400000;
  // Output 5 cycles after release, and at most 14 with the front never held
  localparam int LAT_MIN = 5;
  localparam int LAT_MAX = 14;
  // Fill of the stage at or below which each credit must be high
  localparam int BASE_ENTRIES = 6;
  localparam int CHAN_BEATS = 8;
  localparam int TOK_DEPTH = 4;
  localparam logic [7:0] TAG = 8'hA5;

  typedef struct {
    logic [DW-1:0] data;
    logic [NUM_SEG-1:0] sop;
    logic [NUM_SEG-1:0] eop;
    logic [EW-1:0] empty;
    logic [NUM_SEG-1:0] err;
    bit need;
  } stim_t;

  // Accepted beat as it must leave, one row per sub-beat
  typedef struct {
    int chan;
    int index;
    int accepted;
    int releasable;
    logic [DW-1:0] data;
    int subs;
    int next_sub;
    logic [MAX_SUB-1:0][NUM_SEG-1:0] live;
    logic [MAX_SUB-1:0][NUM_SEG-1:0] sop;
    logic [MAX_SUB-1:0][NUM_SEG-1:0] eop;
    logic [MAX_SUB-1:0][NUM_SEG-1:0] err;
    logic [MAX_SUB-1:0][EW-1:0] empty;
    logic [MAX_SUB-1:0] close;
    logic [MAX_SUB-1:0][MAX_SOF-1:0][31:0] frame;
  } model_beat_t;

  typedef struct {
    logic [TOK_W-1:0] word;
    int mark;
  } model_tok_t;

  bit clk;
  bit rst;
  bit init_busy;
  bit chan_en;
  bit chan_mode;
  bit adv;

  logic s_valid;
  wire s_ready;
  logic [1:0] s_chan;
  logic [DW-1:0] s_data;
  logic [NUM_SEG-1:0] s_sop;
  logic [NUM_SEG-1:0] s_eop;
  logic [EW-1:0] s_empty;
  logic [NUM_SEG-1:0] s_err;
  logic tok_valid;
  logic [TOK_W-1:0] tok;
  wire [NUM_CHAN-1:0] tok_ready;

  wire out_valid;
  wire [1:0] out_chan;
  wire [DW-1:0] out_data;
  wire [NUM_SEG-1:0] out_sop;
  wire [NUM_SEG-1:0] out_eop;
  wire [EW-1:0] out_empty;
  wire [NUM_SEG-1:0] out_err;
  wire [NUM_SEG-1:0] out_live;
  wire [TOK_W-1:0] out_tok;
  wire [MAX_SOF*7-1:0] out_sof_len;
  wire cut_evt;

  orb_etx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) u_dut (
      .clk        (clk),
      .rst        (rst),
      .init_busy  (init_busy),
      .chan_en    (chan_en),
      .adv        (adv),
      .s_etx_valid(s_valid),
      .s_etx_ready(s_ready),
      .s_etx_chan (s_chan),
      .s_etx_data (s_data),
      .s_etx_sop  (s_sop),
      .s_etx_eop  (s_eop),
      .s_etx_empty(s_empty),
      .s_etx_err  (s_err),
      .tok_valid  (tok_valid),
      .tok_ready  (tok_ready),
      .tok        (tok),
      .out_valid  (out_valid),
      .out_chan   (out_chan),
      .out_data   (out_data),
      .out_sop    (out_sop),
      .out_eop    (out_eop),
      .out_empty  (out_empty),
      .out_err    (out_err),
      .out_live   (out_live),
      .out_tok    (out_tok),
      .out_sof_len(out_sof_len),
      .cut_evt    (cut_evt)
  );

  // Test settings
  string test_name;
  string seed_name;
  int frames;
  int chans;
  int order;  // 0 round robin, 1 random, 2 runs
  int adv_pct;
  int valid_pct;
  int tok_pct;
  int cut_pct;
  int len_min;
  int len_max;
  int gap_pct;
  int late_pct;
  int late_min;
  int lead_pct;
  int stray_pct;
  bit nosplit;
  bit check_lat;
  int stop_chan;
  int stop_beat;
  int stop_cycles;
  int tok_burst;
  int hold_until;

  // Stimulus
  stim_t stream[NUM_CHAN][$];
  int sent[NUM_CHAN];
  int gen_frames;
  int gen_cuts;
  int stop_left;
  int stop_armed;
  int cur_chan;
  int run_left;
  int rr_next;
  int next_tok_id;
  int tok_chan;
  bit busy;

  // Model of the stage
  model_beat_t beats[$];
  int pending[NUM_CHAN][$];
  int accepted[NUM_CHAN];
  int done[NUM_CHAN];
  int last_out[NUM_CHAN];
  int waiting[NUM_CHAN];
  bit open[NUM_CHAN];
  int open_frame[NUM_CHAN];
  int frame_bytes[$];
  bit frame_open[$];
  model_tok_t tokens[NUM_CHAN][$];
  int current;
  int idle_rider;
  int model_frames;
  int model_cuts;
  int entries_before;
  int beats_before;
  int tokens_before[NUM_CHAN];
  int busy_cycles;
  bit adv_low_at[int];
  int last_adv;
  bit cut_pulse_at[int];
  int cut_pulses;
  int splits_before;
  int split_done;
  int cut_claim;
  int prev_done_cycle;
  bit token_bubble_at[int];

  // Results
  int cycle;
  int errors;
  int ready_low;
  int ready_low_own;
  int pair_cycle;
  int ready_low_stop;
  int tok_ready_low_stop;
  int ready_cycles;
  int ready_rule;
  int tok_rule;
  int subbeats;
  int beats_out;
  int bubbles;
  int idle_late;
  int token_bubbles;
  int base_exact;
  int passes;
  int passes_held;
  int lat_max_seen;
  int cuts_seen;
  int tok_seen;
  int tok_sent;
  bit trace;

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
    return h;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int pick_len();
    return rand_range(len_min, len_max);
  endfunction

  // Build one channel's beats
  task automatic build_stream(int c, int count);
    bit fsop[$];
    bit feop[$];
    logic [3:0] fempty[$];
    bit ferr[$];
    bit in_frame[$];
    int fstart[$];
    int fend[$];
    int p;
    int n_starts[int];
    int n_ends[int];
    bit cut_open;
    p = 0;
    cut_open = 1'b0;

    // Open with the tail of a frame that was open before the reset
    if (int'($urandom % 100) < lead_pct) begin
      int lead = rand_range(1, 2 * NUM_SEG);
      for (int k = 0; k < lead; k++) begin
        fsop.push_back(1'b0);
        feop.push_back(k == lead - 1);
        fempty.push_back(4'($urandom));
        ferr.push_back(k == lead - 1 && $urandom % 2 == 0);
        in_frame.push_back(1'b0);
      end
      p = lead;
    end

    for (int f = 0; f < count; f++) begin
      int len;
      int nseg;
      int used;
      bit cut;
      len  = pick_len();
      nseg = (len + 15) / 16;
      cut  = (f < count - 1) && (int'($urandom % 100) < cut_pct);
      used = cut ? rand_range(1, nseg) : nseg;
      if (!cut_open) begin
        // Idle gap, a start at the end of a beat, or room for the start and end limits
        if (int'($urandom % 100) < gap_pct) p += rand_range(1, NUM_SEG);
        if (int'($urandom % 100) < late_pct) begin
          int late;
          late = (p / NUM_SEG) * NUM_SEG + rand_range(late_min, NUM_SEG - 1);
          p = late < p ? late + NUM_SEG : late;
        end
        if (nosplit) begin
          while (n_starts[p/NUM_SEG] >= MAX_SOF || n_ends[(p+used-1)/NUM_SEG] >= MAX_SOF) p++;
        end
      end
      if (cut_open) begin
        fend.push_back(p);
        gen_cuts++;
      end
      while (fsop.size() < p + used) begin
        fsop.push_back(1'b0);
        feop.push_back(1'b0);
        fempty.push_back(4'($urandom));
        ferr.push_back(1'b0);
        in_frame.push_back(1'b0);
      end
      fsop[p] = 1'b1;
      fstart.push_back(p);
      gen_frames++;
      n_starts[p/NUM_SEG] = n_starts[p/NUM_SEG] + 1;
      for (int k = 0; k < used; k++) begin
        in_frame[p+k] = 1'b1;
        if (!cut && k == nseg - 1) begin
          feop[p+k] = 1'b1;
          fempty[p+k] = 4'(16 * nseg - len);
          ferr[p+k] = ($urandom % 8) == 0;
          n_ends[(p+k)/NUM_SEG] = n_ends[(p+k)/NUM_SEG] + 1;
        end
      end
      if (!cut) fend.push_back(p + nseg - 1);
      cut_open = cut;
      p += used;
    end
    while (fsop.size() % NUM_SEG != 0 || fsop.size() == 0) begin
      fsop.push_back(1'b0);
      feop.push_back(1'b0);
      fempty.push_back(4'($urandom));
      ferr.push_back(1'b0);
      in_frame.push_back(1'b0);
    end

    // Set eop and err on idle segments, which the stage must ignore
    for (int q = 0; q < fsop.size(); q++) begin
      if (!in_frame[q] && int'($urandom % 100) < stray_pct) begin
        feop[q] = $urandom % 2;
        ferr[q] = $urandom % 2;
      end
    end

    // Cut to beats and tag every segment with its channel, beat and position
    for (int b = 0; b < fsop.size() / NUM_SEG; b++) begin
      stim_t bt;
      bt.need = 1'b0;
      for (int s = 0; s < NUM_SEG; s++) begin
        int q = b * NUM_SEG + s;
        bt.data[128*s+:128] = {$urandom, $urandom, $urandom, TAG, 4'(s), 2'b00, 2'(c), 16'(b)};
        bt.sop[s] = fsop[q];
        bt.eop[s] = feop[q];
        bt.empty[4*s+:4] = fempty[q];
        bt.err[s] = ferr[q];
      end
      stream[c].push_back(bt);
    end

    // Mark the beats that wait for their next one, for the stop tests
    for (int f = 0; f < fstart.size(); f++) begin
      int b = fstart[f] / NUM_SEG;
      if (fend[f] / NUM_SEG > b && 16 * (NUM_SEG - fstart[f] % NUM_SEG) < 64) stream[c][b].need = 1;
    end
  endtask

  // Choose the channel of the next beat
  function automatic int next_chan();
    int live[$];
    for (int c = 0; c < chans; c++) begin
      if (sent[c] < stream[c].size() && !(c == stop_chan && stop_left > 0)) live.push_back(c);
    end
    if (live.size() == 0) return -1;
    if (order == 0) begin
      for (int n = 0; n < chans; n++) begin
        int c = (rr_next + n) % chans;
        foreach (live[i]) begin
          if (live[i] == c) begin
            rr_next = (c + 1) % chans;
            return c;
          end
        end
      end
    end
    if (order == 2) begin
      bit ok = 1'b0;
      foreach (live[i]) if (live[i] == cur_chan) ok = 1'b1;
      if (ok && run_left > 0) begin
        run_left--;
        return cur_chan;
      end
      cur_chan = live[$urandom%live.size()];
      run_left = rand_range(0, 7);
      return cur_chan;
    end
    return live[$urandom%live.size()];
  endfunction

  function automatic bit frame_known(int f);
    return !frame_open[f] || frame_bytes[f] >= 64;
  endfunction

  function automatic int frame_len(int f);
    return frame_bytes[f] > 64 ? 64 : frame_bytes[f];
  endfunction

  // Tokens of a channel that must leave ahead of its beat with this index
  function automatic int tokens_ahead(int c, int index);
    int n = 0;
    foreach (tokens[c][i]) if (tokens[c][i].mark <= index) n++;
    return n;
  endfunction

  // Take an accepted beat into the model
  task automatic model_accept(int c);
    model_beat_t b;
    int item_seg[$];
    bit item_sop[$];
    bit item_eop[$];
    bit item_err[$];
    logic [3:0] item_empty[$];
    bit item_close[$];
    int item_frame[$];
    bit ends_here[int];
    int sub;
    int starts;
    int ends;
    bit split_next;

    // Release the channel's beat that waited for this one
    if (waiting[c] >= 0) begin
      beats[waiting[c]].releasable = cycle;
      waiting[c] = -1;
    end

    // Walk the segments, closing a frame that a start cuts short
    for (int s = 0; s < NUM_SEG; s++) begin
      int f;
      if (s_sop[s]) begin
        if (open[c]) begin
          f = open_frame[c];
          frame_bytes[f] += 1;
          frame_open[f] = 1'b0;
          ends_here[f]  = 1'b1;
          item_seg.push_back(s);
          item_sop.push_back(1'b0);
          item_eop.push_back(1'b1);
          item_err.push_back(1'b1);
          item_empty.push_back(4'hF);
          item_close.push_back(1'b1);
          item_frame.push_back(f);
          model_cuts++;
        end
        open_frame[c] = frame_bytes.size();
        frame_bytes.push_back(0);
        frame_open.push_back(1'b1);
        open[c] = 1'b1;
        model_frames++;
      end else if (!open[c]) continue;
      f = open_frame[c];
      item_seg.push_back(s);
      item_sop.push_back(s_sop[s]);
      item_eop.push_back(s_eop[s]);
      item_err.push_back(s_eop[s] && s_err[s]);
      item_empty.push_back(s_eop[s] ? s_empty[4*s+:4] : 4'h0);
      item_close.push_back(1'b0);
      item_frame.push_back(f);
      if (s_eop[s]) begin
        frame_bytes[f] += 16 - int'(s_empty[4*s+:4]);
        frame_open[f] = 1'b0;
        ends_here[f] = 1'b1;
        open[c] = 1'b0;
      end else frame_bytes[f] += 16;
    end

    // Split before a start that would pass MAX_SOF starts or ends, and after a cut
    b.chan = c;
    b.index = accepted[c];
    b.accepted = cycle;
    b.releasable = cycle;
    b.data = s_data;
    b.next_sub = 0;
    b.live = '0;
    b.sop = '0;
    b.eop = '0;
    b.err = '0;
    b.empty = '0;
    b.close = '0;
    b.frame = '0;
    sub = 0;
    starts = 0;
    ends = 0;
    split_next = 1'b0;
    foreach (item_seg[i]) begin
      int s = item_seg[i];
      bit full = 1'b0;
      if (item_sop[i]) begin
        full = starts == MAX_SOF || ends + int'(ends_here.exists(item_frame[i])) > MAX_SOF;
      end
      if (split_next || full) begin
        sub++;
        starts = 0;
        ends   = 0;
      end
      split_next = item_close[i];
      b.live[sub][s] = 1'b1;
      b.sop[sub][s] = item_sop[i];
      b.eop[sub][s] = item_eop[i];
      b.err[sub][s] = item_err[i];
      b.empty[sub][4*s+:4] = item_empty[i];
      if (item_close[i]) b.close[sub] = 1'b1;
      if (item_sop[i]) begin
        b.frame[sub][starts] = 32'(item_frame[i]);
        starts++;
      end
      if (item_eop[i]) ends++;
    end
    b.subs = sub + 1;

    // Hold a beat with a start short of 64 bytes until the channel's next beat
    if (chan_mode) begin
      foreach (item_seg[i]) begin
        if (item_sop[i] && !ends_here.exists(item_frame[i]) && 16 * (NUM_SEG - item_seg[i]) < 64)
          b.releasable = -1;
      end
    end
    if (b.releasable < 0) waiting[c] = beats.size();
    pending[c].push_back(beats.size());
    beats.push_back(b);
    accepted[c]++;
  endtask

  // Check the credits against the fill left by the previous cycle
  task automatic check_credits();
    bit settled;
    bit split;
    settled = busy_cycles >= 3;
    split   = splits_before != 0 || split_done >= cycle - 1;
    if (init_busy && s_ready) fail("s_etx_ready high while init_busy is high");
    if (!chan_mode) begin
      if (tok_ready[0] != s_ready) fail("tok_ready and s_etx_ready differ in the base mode");
      if (settled && !split && entries_before <= BASE_ENTRIES) begin
        ready_rule++;
        if (!s_ready)
          fail($sformatf("s_etx_ready low with %0d entries in the stage", entries_before));
      end
    end else begin
      if (settled && !split && beats_before <= CHAN_BEATS) begin
        ready_rule++;
        if (!s_ready) fail($sformatf("s_etx_ready low with %0d beats in the stage", beats_before));
      end
      for (int c = 0; c < NUM_CHAN; c++) begin
        bit room = tokens_before[c] < TOK_DEPTH;
        if (settled && room) tok_rule++;
        if (settled && room && !tok_ready[c]) begin
          fail($sformatf(
               "tok_ready of channel %0d low with %0d of its tokens in the stage",
               c,
               tokens_before[c]
               ));
        end
      end
    end
  endtask

  // Record the fill that the next cycle's credit is checked against
  task automatic note_fill();
    int total_tokens = 0;
    beats_before  = 0;
    splits_before = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      beats_before += accepted[c] - done[c];
      foreach (pending[c][i]) if (beats[pending[c][i]].subs > 1) splits_before++;
      tokens_before[c] = tokens[c].size();
      total_tokens += tokens[c].size();
    end
    if (idle_rider >= 0) beats_before++;
    entries_before = beats_before + total_tokens;
    busy_cycles = init_busy ? 0 : busy_cycles + 1;
  endtask

  // Check a token that leaves against its channel's beats
  task automatic check_token();
    int c;
    int left;
    model_tok_t t;
    c = chan_mode ? int'(out_tok[`ORB_T_CHAN]) : 0;
    tok_seen++;
    if (c >= chans || tokens[c].size() == 0) begin
      fail($sformatf("token %0d of channel %0d not expected", out_tok[47:16], c));
      return;
    end
    t = tokens[c].pop_front();
    if (t.word != out_tok) begin
      fail($sformatf(
           "token %0d of channel %0d out, token %0d expected", out_tok[47:16], c, t.word[47:16]));
    end
    // The idle beat taken for the last output can still be behind this bubble
    left = done[c];
    if (idle_rider >= 0 && beats[idle_rider].chan == c && left == t.mark + 1) left = t.mark;
    if (left < t.mark) begin
      fail($sformatf(
           "token %0d of channel %0d out before beat %0d of its channel", t.word[47:16], c, left));
    end else if (left > t.mark || (current >= 0 && beats[current].chan == c)) begin
      fail($sformatf(
           "token %0d of channel %0d out after beat %0d, which came after it",
           t.word[47:16],
           c,
           t.mark
           ));
    end
  endtask

  // Checks of a beat that starts to leave
  task automatic check_release(int id, int tokens_left[NUM_CHAN]);
    int c;
    int rel;
    c   = beats[id].chan;
    rel = beats[id].releasable;
    beats_out++;
    last_out[c] = beats[id].index;

    // Tokens accepted before the beat have left, at the latest with it
    if (tokens_ahead(c, beats[id].index) != 0) begin
      fail($sformatf("channel %0d beat %0d out ahead of an earlier token", c, beats[id].index));
    end

    if (!chan_mode) begin
      // Release 1.0 timing, five cycles when the front runs and nothing is ahead
      bit clear;
      if (cycle - beats[id].accepted < LAT_MIN) begin
        fail($sformatf(
             "beat %0d out %0d cycles after it was accepted",
             beats[id].index,
             cycle - beats[id].accepted
             ));
      end
      clear = prev_done_cycle < beats[id].accepted + LAT_MIN &&
          !token_bubble_at.exists(beats[id].accepted + LAT_MIN);
      for (int k = 0; k <= LAT_MIN; k++) if (adv_low_at.exists(beats[id].accepted + k)) clear = 0;
      if (clear) begin
        base_exact++;
        if (cycle != beats[id].accepted + LAT_MIN) begin
          fail($sformatf(
               "beat %0d out %0d cycles after it was accepted, %0d expected",
               beats[id].index,
               cycle - beats[id].accepted,
               LAT_MIN
               ));
        end
      end
      return;
    end

    // Release rule and time
    if (rel < 0) begin
      fail($sformatf("channel %0d beat %0d out before its channel's next beat", c, beats[id].index
           ));
      return;
    end
    if (cycle - rel < LAT_MIN) begin
      fail($sformatf(
           "channel %0d beat %0d out %0d cycles after its release", c, beats[id].index, cycle - rel
           ));
    end
    if (cycle - rel > lat_max_seen) lat_max_seen = cycle - rel;
    if (check_lat && cycle - rel > LAT_MAX) begin
      fail($sformatf("channel %0d beat %0d held %0d cycles", c, beats[id].index, cycle - rel));
    end

    // No older beat of another channel that could leave is passed
    for (int o = 0; o < NUM_CHAN; o++) begin
      int y;
      if (o == c || pending[o].size() == 0) continue;
      y = pending[o][0];
      if (beats[y].accepted > beats[id].accepted) continue;
      passes++;
      if (beats[y].releasable < 0 || beats[y].releasable > rel) continue;
      passes_held++;
      if (tokens_left[o] < 2) begin
        fail($sformatf(
             "channel %0d beat %0d (releasable at %0d) out ahead of channel %0d beat %0d (releasable at %0d)",
             c,
             beats[id].index,
             rel,
             o,
             beats[y].index,
             beats[y].releasable
             ));
      end
    end
  endtask

  // Check one output transfer against the model
  task automatic check_output();
    int cand;
    int id;
    int sub;
    int tokens_left[NUM_CHAN];
    bit tok_on;

    if (trace && out_valid) begin
      $display("trace %0d out chan %0d beat %0d live %b sop %b eop %b sof %h tok %0d", cycle,
               out_chan, out_data[15:0], out_live, out_sop, out_eop, out_sof_len,
               out_tok[`ORB_T_VALID] ? int'(out_tok[47:16]) : 0);
    end
    if (!chan_mode && out_valid && (out_chan != 2'd0 || out_sof_len != '0)) begin
      fail("out_chan or out_sof_len set in the base mode");
    end
    if (!out_valid) return;

    // Settle an idle beat seen with a token, which may have been a bubble ahead of it
    if (idle_rider >= 0 && out_live == '0 && out_data == beats[idle_rider].data) begin
      if (!out_tok[`ORB_T_VALID]) begin
        prev_done_cycle = cycle;
        idle_rider = -1;
        idle_late++;
        return;
      end
    end else idle_rider = -1;

    // Find the beat: the one between its sub-beats, else the head of its channel
    cand = current;
    if (cand < 0) begin
      int c = chan_mode ? int'(out_chan) : 0;
      if (c < chans && pending[c].size() != 0) cand = pending[c][0];
    end
    id = -1;
    if (cand >= 0 && out_data == beats[cand].data &&
        out_live == beats[cand].live[beats[cand].next_sub] &&
        (!chan_mode || int'(out_chan) == beats[cand].chan))
      id = cand;

    // Token first, it applies ahead of the beat it rides
    for (int c = 0; c < NUM_CHAN; c++) begin
      tokens_left[c] = pending[c].size() != 0 ? tokens_ahead(c, beats[pending[c][0]].index) : 0;
    end
    tok_on = out_tok[`ORB_T_VALID];
    if (tok_on) check_token();

    if (id < 0) begin
      if (out_live != '0) begin
        string want;
        want = cand < 0 ? "no beat" : $sformatf(
            "channel %0d beat %0d sub-beat %0d live %b",
            beats[cand].chan,
            beats[cand].index,
            beats[cand].next_sub,
            beats[cand].live[beats[cand].next_sub]
        );
        fail($sformatf(
             "channel %0d beat %0d live %b out, %s expected",
             out_data[17:16],
             out_data[15:0],
             out_live,
             want
             ));
        return;
      end
      bubbles++;
      if (tok_on) begin
        token_bubbles++;
        token_bubble_at[cycle] = 1'b1;
      end
      return;
    end

    // Beat release
    sub = beats[id].next_sub;
    if (sub == 0) check_release(id, tokens_left);
    else subbeats++;

    // Segment flags, lengths and the cut pulse
    begin
      int starts = 0;
      for (int s = 0; s < NUM_SEG; s++) begin
        if (!out_live[s]) continue;
        if (out_sop[s] != beats[id].sop[sub][s] || out_eop[s] != beats[id].eop[sub][s] ||
            (out_eop[s] && (out_empty[4*s+:4] != beats[id].empty[sub][4*s+:4] ||
                            out_err[s] != beats[id].err[sub][s]))) begin
          fail($sformatf(
               "channel %0d beat %0d segment %0d: sop %0d eop %0d empty %0d err %0d expected, sop %0d eop %0d empty %0d err %0d seen",
               beats[id].chan,
               beats[id].index,
               s,
               beats[id].sop[sub][s],
               beats[id].eop[sub][s],
               beats[id].empty[sub][4*s+:4],
               beats[id].err[sub][s],
               out_sop[s],
               out_eop[s],
               out_empty[4*s+:4],
               out_err[s]
               ));
        end
        if (out_sop[s] && out_sop[s] == beats[id].sop[sub][s] && starts < MAX_SOF) begin
          int f = int'(beats[id].frame[sub][starts]);
          int seen = int'(out_sof_len[7*starts+:7]);
          int want = 0;
          if (chan_mode) begin
            if (!frame_known(f)) begin
              fail($sformatf(
                   "channel %0d beat %0d start at %0d leaves before its length is known",
                   beats[id].chan,
                   beats[id].index,
                   s
                   ));
            end
            want = frame_len(f);
          end
          if (seen != want) begin
            fail($sformatf(
                 "channel %0d beat %0d start at %0d length %0d, %0d expected",
                 beats[id].chan,
                 beats[id].index,
                 s,
                 seen,
                 want
                 ));
          end
          starts++;
        end
      end
      for (int k = starts; k < MAX_SOF; k++) begin
        if (out_sof_len[7*k+:7] != 0) fail("length on an unused start slot");
      end
      if (beats[id].close[sub]) begin
        // The pulse comes when the sub-beat reaches the output or after it leaves
        cuts_seen++;
        if (cut_pulse_at.exists(last_adv + 1)) cut_pulse_at.delete(last_adv + 1);
        else cut_claim = cycle + 1;
      end
    end

    // Advance the beat
    beats[id].next_sub++;
    if (beats[id].next_sub == beats[id].subs) begin
      void'(pending[beats[id].chan].pop_front());
      done[beats[id].chan]++;
      current = -1;
      prev_done_cycle = cycle;
      if (beats[id].subs == 1 && beats[id].live[0] == '0 && tok_on) idle_rider = id;
      if (beats[id].subs > 1) split_done = cycle;
    end else current = id;
  endtask

  // Drive beats, tokens and the front enable
  task automatic drive();
    // Beat handshake
    if (s_valid && s_ready) begin
      int c = chan_mode ? int'(s_chan) : 0;
      model_accept(c);
      sent[c]++;
      if (trace)
        $display(
            "trace %0d in chan %0d beat %0d sop %b eop %b", cycle, c, sent[c] - 1, s_sop, s_eop
        );
      if (c == stop_chan && stop_armed && sent[c] == stop_beat + 1) begin
        stop_left  = stop_cycles;
        stop_armed = 0;
        $display("tb_etx_input: channel %0d stopped after beat %0d for %0d cycles", c, stop_beat,
                 stop_cycles);
      end
      s_valid <= 1'b0;
    end
    if (tok_valid && tok_ready[tok_chan]) begin
      int mark = accepted[tok_chan];
      // Two tokens of a channel with no beat between them can hold its next beat a cycle
      if (tokens[tok_chan].size() != 0 && tokens[tok_chan][$].mark == mark && pair_cycle < 0 &&
          !(tok_chan == stop_chan && stop_left > 0)) begin
        pair_cycle = cycle;
      end
      tokens[tok_chan].push_back('{tok, mark});
      tok_sent++;
      tok_valid <= 1'b0;
    end
    if (stop_left > 0) stop_left--;

    // Next beat
    if (!(s_valid && !s_ready)) begin
      int c = -1;
      if (int'($urandom % 100) < valid_pct) c = next_chan();
      if (c >= 0) begin
        stim_t bt = stream[c][sent[c]];
        s_valid <= 1'b1;
        s_chan  <= chan_mode ? 2'(c) : 2'(rand_range(0, 3));
        s_data  <= bt.data;
        s_sop   <= bt.sop;
        s_eop   <= bt.eop;
        s_empty <= bt.empty;
        s_err   <= bt.err;
      end else begin
        s_valid <= 1'b0;
        s_data  <= {DW / 32{$urandom}};
      end
    end

    // Next token, held until its channel's credit takes it
    if (!(tok_valid && !tok_ready[tok_chan]) && busy) begin
      if (int'($urandom % 1000) < tok_pct || tok_burst > 0 ||
          (tok_pct > 0 && tok_sent == 0 && cycle > 60)) begin
        int c;
        logic [TOK_W-1:0] t;
        c = tok_burst > 0 ? stop_chan : rand_range(0, chans - 1);
        if (tok_burst > 0) tok_burst--;
        t = {TOK_W / 32{$urandom}};
        t[`ORB_T_VALID] = 1'b1;
        t[47:16] = 32'(next_tok_id++);
        t[`ORB_T_CHAN] = chan_mode ? 2'(c) : 2'd0;
        tok_valid <= 1'b1;
        tok <= t;
        tok_chan = chan_mode ? c : 0;
      end else tok_valid <= 1'b0;
    end else if (!(tok_valid && !tok_ready[tok_chan])) tok_valid <= 1'b0;

    adv <= cycle >= hold_until && int'($urandom % 100) < adv_pct;
  endtask

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "base_mixed";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = test_name;
    if (!$value$plusargs("frames=%d", frames)) frames = 300;
    trace = $test$plusargs("trace");
    void'($urandom(hash_name(seed_name)));

    // Defaults, then the test's own settings
    chan_en = 1'b1;
    chans = NUM_CHAN;
    order = 1;
    adv_pct = 85;
    valid_pct = 90;
    tok_pct = 40;
    cut_pct = 0;
    len_min = 1;
    len_max = 200;
    gap_pct = 20;
    late_pct = 10;
    late_min = NUM_SEG > 4 ? NUM_SEG - 3 : 0;
    lead_pct = 0;
    stray_pct = 0;
    nosplit = 1'b0;
    check_lat = 1'b0;
    stop_chan = -1;
    stop_beat = 0;
    stop_cycles = 0;
    tok_burst = 0;
    hold_until = 0;
    case (test_name)
      "base_mixed": begin
        chan_en = 1'b0;
        cut_pct = 5;
      end
      "base_runts": begin
        chan_en = 1'b0;
        len_max = 40;
        gap_pct = 5;
        tok_pct = 150;
      end
      "base_saturated": begin
        chan_en   = 1'b0;
        adv_pct   = 100;
        valid_pct = 100;
        len_min   = 64;
        len_max   = 1518;
        gap_pct   = 0;
      end
      "base_tokens": begin
        chan_en = 1'b0;
        tok_pct = 500;
        cut_pct = 5;
        len_max = 100;
      end
      "base_holds": begin
        chan_en   = 1'b0;
        adv_pct   = 50;
        valid_pct = 100;
        cut_pct   = 5;
      end
      "holds": begin
        order     = 1;
        adv_pct   = 50;
        valid_pct = 100;
        cut_pct   = 5;
      end
      "base_start_hold": begin
        chan_en = 1'b0;
        valid_pct = 100;
        adv_pct = 100;
        tok_pct = 0;
        nosplit = 1'b1;
        hold_until = 24;
        frames = 40;
      end
      "start_hold": begin
        order = 0;
        valid_pct = 100;
        adv_pct = 100;
        tok_pct = 0;
        nosplit = 1'b1;
        hold_until = 24;
        frames = 80;
      end
      "base_idle_marks": begin
        chan_en   = 1'b0;
        lead_pct  = 100;
        stray_pct = 60;
        gap_pct   = 50;
        cut_pct   = 5;
      end
      "round_robin": begin
        order   = 0;
        cut_pct = 3;
      end
      "random_order": begin
        order   = 1;
        cut_pct = 3;
      end
      "runs": begin
        order   = 2;
        cut_pct = 3;
      end
      "stop_mid_frame": begin
        order = 1;
        adv_pct = 100;
        valid_pct = 100;
        tok_pct = 0;
        nosplit = 1'b1;
        check_lat = 1'b1;
        late_pct = 40;
        len_min = 17;
        len_max = 63;
        stop_chan = 1;
        stop_cycles = 400;
      end
      "short_frames": begin
        order = 1;
        len_min = 1;
        len_max = 70;
        late_pct = 60;
        gap_pct = 10;
      end
      "last_segment": begin
        order = 0;
        adv_pct = 100;
        valid_pct = 100;
        nosplit = 1'b1;
        check_lat = 1'b1;
        tok_pct = 0;
        late_pct = 100;
        late_min = NUM_SEG - 1;
        gap_pct = 0;
        len_min = 1;
        len_max = 48;
      end
      "token_stall": begin
        order = 1;
        adv_pct = 100;
        valid_pct = 100;
        nosplit = 1'b1;
        late_pct = 40;
        len_min = 17;
        len_max = 63;
        stop_chan = 0;
        stop_cycles = 300;
        tok_pct = 20;
      end
      "pool_fill": begin
        order = 0;
        adv_pct = 100;
        valid_pct = 100;
        nosplit = 1'b1;
        check_lat = 1'b1;
        tok_pct = 20;
        late_pct = 100;
        late_min = NUM_SEG - 1;
        gap_pct = 0;
        len_min = 17;
        len_max = 63;
      end
      "pool_fill_random": begin
        order = 1;
        adv_pct = 100;
        valid_pct = 100;
        nosplit = 1'b1;
        check_lat = 1'b1;
        tok_pct = 20;
        late_pct = 90;
        late_min = NUM_SEG - 2;
        gap_pct = 0;
        len_min = 17;
        len_max = 100;
      end
      "tokens": begin
        order = 1;
        tok_pct = 500;
        late_pct = 30;
      end
      "cuts": begin
        order   = 1;
        cut_pct = 25;
        len_max = 300;
      end
      "cut_held": begin
        order = 2;
        cut_pct = 60;
        late_pct = 100;
        late_min = NUM_SEG - 3;
        gap_pct = 0;
        len_min = 17;
        len_max = 140;
      end
      "idle_marks": begin
        order = 1;
        lead_pct = 100;
        stray_pct = 60;
        gap_pct = 50;
        cut_pct = 5;
        late_pct = 30;
      end
      "saturated": begin
        order = 1;
        adv_pct = 100;
        valid_pct = 100;
        nosplit = 1'b1;
        check_lat = 1'b1;
        tok_pct = 20;
        gap_pct = 0;
        late_pct = 25;
        len_min = 1;
        len_max = 1518;
      end
      "saturated_runs": begin
        order = 2;
        adv_pct = 100;
        valid_pct = 100;
        nosplit = 1'b1;
        check_lat = 1'b1;
        tok_pct = 20;
        gap_pct = 0;
        late_pct = 25;
        len_min = 64;
        len_max = 9216;
      end
      "saturated_split": begin
        order = 1;
        adv_pct = 90;
        valid_pct = 100;
        tok_pct = 20;
        gap_pct = 0;
        cut_pct = 5;
        len_min = 1;
        len_max = 100;
      end
      default: begin
        $display("tb_etx_input: unknown test %s", test_name);
        $display("FAIL");
        $finish;
      end
    endcase
    // The small build has one channel and ignores chan_en
    if (NUM_CHAN == 1) chan_en = $urandom % 2;
    chan_mode = chan_en && NUM_CHAN > 1;
    if (!chan_mode) chans = 1;
    if (!chan_mode) check_lat = 1'b0;
    if (NUM_CHAN == 1 && stop_chan > 0) stop_chan = 0;
    stop_armed = stop_chan >= 0;
    $display("tb_etx_input: NUM_SEG=%0d MAX_SOF=%0d NUM_CHAN=%0d test %s seed %s chan_en %0d",
             NUM_SEG, MAX_SOF, NUM_CHAN, test_name, seed_name, chan_en);

    // Build the streams and clear the model
    gen_frames = 0;
    gen_cuts   = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (c < chans) build_stream(c, frames / chans + 1);
      sent[c] = 0;
      accepted[c] = 0;
      done[c] = 0;
      last_out[c] = -1;
      waiting[c] = -1;
      open[c] = 1'b0;
      tokens_before[c] = 0;
    end
    current = -1;
    idle_rider = -1;
    last_adv = 0;
    cut_pulses = 0;
    split_done = -10;
    cut_claim = -1;
    prev_done_cycle = -1;
    if (stop_chan >= 0) begin
      stop_beat = -1;
      for (int b = 4; b < stream[stop_chan].size() - 1 && stop_beat < 0; b++) begin
        if (stream[stop_chan][b].need) stop_beat = b;
      end
      if (stop_beat < 0) begin
        $display("tb_etx_input: no beat of channel %0d waits for its next one", stop_chan);
        $display("FAIL");
        $finish;
      end
    end
    for (int c = 0; c < chans; c++) begin
      $display("tb_etx_input: channel %0d has %0d beats", c, stream[c].size());
    end

    // Reset
    rst = 1'b1;
    init_busy = 1'b1;
    s_valid = 1'b0;
    tok_valid = 1'b0;
    tok_chan = 0;
    adv = 1'b0;
    s_chan = 2'd0;
    s_data = '0;
    s_sop = '0;
    s_eop = '0;
    s_empty = '0;
    s_err = '0;
    tok = '0;
    next_tok_id = 1;
    pair_cycle = -1;
    busy = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);
    init_busy <= 1'b0;
  end

  // Run the test
  always @(posedge clk) begin
    cycle++;
    if (!rst) begin
      check_credits();
      if (cut_evt) begin
        cut_pulses++;
        if (cut_claim == cycle) cut_claim = -1;
        else cut_pulse_at[cycle] = 1'b1;
      end
      if (cut_claim >= 0 && cut_claim < cycle) begin
        fail("no cut_evt for a cut frame");
        cut_claim = -1;
      end
    end
    if (!rst && !init_busy) begin
      bit all_sent;
      bit all_out;
      if (adv) check_output();
      if (!adv) adv_low_at[cycle] = 1'b1;
      else last_adv = cycle;

      // Count ready low while beats wait, apart from held-back fronts and splits
      all_sent = 1'b1;
      for (int c = 0; c < chans; c++) if (sent[c] < stream[c].size()) all_sent = 1'b0;
      if (!all_sent && cycle > 20) begin
        ready_cycles++;
        if (!s_ready) ready_low++;
        if (!s_ready && pair_cycle < 0) ready_low_own++;
        if (!s_ready && trace) $display("trace %0d ready low", cycle);
      end
      if (stop_left > 0 && !s_ready && pair_cycle < 0) ready_low_stop++;
      if (stop_left > 0 && tok_valid && !tok_ready[tok_chan]) tok_ready_low_stop++;

      // The stalled channel sends tokens while it is stopped
      if (test_name == "token_stall" && stop_left == stop_cycles - 20) tok_burst = 7;

      // At the end of a stop only the held beat and what follows it may be in_frame
      if (stop_chan >= 0 && stop_left == 1 && chan_mode) begin
        if (last_out[stop_chan] != stop_beat - 1) begin
          fail($sformatf(
               "stopped channel %0d at beat %0d out, %0d expected",
               stop_chan,
               last_out[stop_chan],
               stop_beat - 1
               ));
        end
        for (int c = 0; c < chans; c++) begin
          if (c == stop_chan) continue;
          foreach (pending[c][i]) begin
            automatic int y = pending[c][i];
            if (beats[y].releasable >= 0 && beats[y].releasable < cycle - 2 * LAT_MAX &&
                beats[y].next_sub == 0) begin
              fail($sformatf(
                   "channel %0d beat %0d still in while channel %0d stopped",
                   c,
                   beats[y].index,
                   stop_chan
                   ));
            end
          end
        end
        $display("tb_etx_input: stop ends at cycle %0d, channel %0d holds beat %0d", cycle,
                 stop_chan, stop_beat);
      end

      drive();

      all_out = all_sent && !s_valid && !tok_valid && current < 0;
      for (int c = 0; c < chans; c++) begin
        if (pending[c].size() != 0 || tokens[c].size() != 0) all_out = 1'b0;
      end
      if (all_sent) busy = 1'b0;
      if (all_out || cycle > MAX_CYCLES || errors > 20) begin
        if (!all_out) fail("timeout or errors, beats or tokens left in the model");
        for (int c = 0; c < chans; c++) begin
          if (sent[c] != stream[c].size()) begin
            fail($sformatf("channel %0d: %0d of %0d beats sent", c, sent[c], stream[c].size()));
          end
          if (pending[c].size() != 0) begin
            fail($sformatf("channel %0d: %0d beats missing", c, pending[c].size()));
          end
          if (tokens[c].size() != 0) begin
            fail($sformatf("channel %0d: %0d tokens missing", c, tokens[c].size()));
          end
        end
        if (tok_sent == 0 && tok_pct > 0) fail("no token was sent");
        if (model_frames != gen_frames || model_cuts != gen_cuts) begin
          fail($sformatf(
               "model saw %0d frames and %0d cuts, %0d and %0d sent",
               model_frames,
               model_cuts,
               gen_frames,
               gen_cuts
               ));
        end
        if (cuts_seen != model_cuts || cut_pulses != model_cuts) begin
          fail($sformatf(
               "%0d cuts expected, %0d out and %0d cut_evt pulses seen",
               model_cuts,
               cuts_seen,
               cut_pulses
               ));
        end
        foreach (cut_pulse_at[k]) fail($sformatf("cut_evt at cycle %0d without a cut", k));
        $display(
            "tb_etx_input: %0d cycles, %0d beats out (%0d extra sub-beats), %0d frames, %0d tokens, %0d cuts",
            cycle, beats_out, subbeats, model_frames, tok_seen, cuts_seen);
        $display(
            "tb_etx_input: %0d bubbles, %0d of them with a token, %0d idle beats after a token bubble",
            bubbles, token_bubbles, idle_late);
        $display("tb_etx_input: credit rules applied in %0d cycles (ready) and %0d (tokens)",
                 ready_rule, tok_rule);
        $display(
            "tb_etx_input: %0d base-mode exact latencies, %0d beats passed an older one, %0d of them behind two tokens",
            base_exact, passes, passes_held);
        $display(
            "tb_etx_input: s_etx_ready low in %0d of %0d cycles with beats waiting, longest release wait %0d",
            ready_low, ready_cycles, lat_max_seen);
        if (stop_chan >= 0) begin
          $display(
              "tb_etx_input: while stopped, s_etx_ready low %0d cycles, tok_ready low %0d cycles",
              ready_low_stop, tok_ready_low_stop);
          if (ready_low_stop != 0) fail("s_etx_ready fell while a channel was stopped");
          if (test_name == "token_stall" && tok_ready_low_stop == 0)
            fail("token queue never filled");
        end
        if (pair_cycle >= 0) begin
          $display(
              "tb_etx_input: first pair of tokens due together at cycle %0d, ready low %0d cycles before it",
              pair_cycle, ready_low_own);
        end
        if (check_lat && ready_low_own != 0 && test_name != "token_stall") begin
          fail("s_etx_ready fell without front backpressure or a split");
        end
        if (errors == 0) $display("PASS");
        else $display("FAIL (%0d errors)", errors);
        $finish;
      end
    end
    note_fill();
  end

endmodule
