// Egress input stage testbench

`include "orb_macsec_defs.vh"

module tb_etx_input;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_CHAN = 4;

  localparam int DW = 128 * NUM_SEG;
  localparam int EW = 4 * NUM_SEG;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int MAX_CYCLES = 400000;
  // First output five cycles after acceptance, then the backlog of one beat per channel
  localparam int LAT_MIN = 5;
  localparam int LAT_MAX = 14;
  localparam logic [7:0] TAG = 8'hA5;

  typedef struct {
    int beat;
    int seg;
    logic [127:0] data;
    bit sop;
    bit eop;
    logic [3:0] empty;
    bit err;
    bit cut;
  } seg_t;

  typedef struct {
    logic [DW-1:0] data;
    logic [NUM_SEG-1:0] sop;
    logic [NUM_SEG-1:0] eop;
    logic [EW-1:0] empty;
    logic [NUM_SEG-1:0] err;
    bit need;
  } beat_t;

  typedef struct {
    int id;
    int chan;
    int mark;
  } tok_t;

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
  wire [NUM_CHAN-1:0] tok_credit;
  logic [TOK_W-1:0] tok;
  // Credit of the offered token's channel
  wire tok_ready = tok_credit[chan_mode?int'(tok[`ORB_T_CHAN])%NUM_CHAN : 0];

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

  wire ref_s_ready;
  wire ref_tok_ready;
  wire ref_valid;
  wire [DW-1:0] ref_data;
  wire [NUM_SEG-1:0] ref_sop;
  wire [NUM_SEG-1:0] ref_eop;
  wire [EW-1:0] ref_empty;
  wire [NUM_SEG-1:0] ref_err;
  wire [NUM_SEG-1:0] ref_live;
  wire [TOK_W-1:0] ref_tok;
  wire ref_cut_evt;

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
      .tok_ready  (tok_credit),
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

  // Stage of release 1.0 in lockstep for the base mode
  orb_etx_input_base #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF)
  ) u_ref (
      .clk        (clk),
      .rst        (rst),
      .init_busy  (init_busy),
      .adv        (adv),
      .s_etx_valid(s_valid),
      .s_etx_ready(ref_s_ready),
      .s_etx_data (s_data),
      .s_etx_sop  (s_sop),
      .s_etx_eop  (s_eop),
      .s_etx_empty(s_empty),
      .s_etx_err  (s_err),
      .tok_valid  (tok_valid),
      .tok_ready  (ref_tok_ready),
      .tok        (tok),
      .out_valid  (ref_valid),
      .out_data   (ref_data),
      .out_sop    (ref_sop),
      .out_eop    (ref_eop),
      .out_empty  (ref_empty),
      .out_err    (ref_err),
      .out_live   (ref_live),
      .out_tok    (ref_tok),
      .cut_evt    (ref_cut_evt)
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
  bit nosplit;
  bit check_lat;
  bit lockstep;
  int stop_chan;
  int stop_beat;
  int stop_cycles;
  int tok_burst;

  // Model state
  beat_t stream[NUM_CHAN][$];
  seg_t want_seg[NUM_CHAN][$];
  int want_len[NUM_CHAN][$];
  tok_t want_tok[NUM_CHAN][$];
  int want_cuts;
  int sent[NUM_CHAN];
  int taken_cycle[NUM_CHAN][$];
  int last_out[NUM_CHAN];
  int tok_mark_out[NUM_CHAN];
  int tok_seen;
  int tok_sent;
  int cycle;
  int errors;
  int ready_low;
  int ready_low_own;
  int pair_cycle;
  int ready_low_stop;
  int tok_ready_low_stop;
  int ready_cycles;
  int subbeats;
  int beats_out;
  int lat_max_seen;
  int cuts_seen;
  int stop_left;
  int stop_armed;
  int cur_chan;
  int run_left;
  int rr_next;
  int next_tok_id;
  int pending_tok_chan;
  bit busy;

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
    return h;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int pick_len();
    return rand_range(len_min, len_max);
  endfunction

  // Build one channel's beats and the segments, lengths and cuts it must give
  task automatic build_stream(int c, int count);
    bit fsop[$];
    bit feop[$];
    logic [3:0] fempty[$];
    bit ferr[$];
    int fstart[$];
    int fend[$];
    int p;
    int n_starts[int];
    int n_ends[int];
    bit cut_open;
    int cut_from;
    int cut_segs;
    p = 0;
    cut_open = 1'b0;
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
      // Close a cut frame on this start
      if (cut_open) begin
        want_seg[c].push_back('{p / NUM_SEG, p % NUM_SEG, 128'(0), 1'b0, 1'b1, 4'hF, 1'b1, 1'b1});
        want_len[c].push_back(16 * cut_segs + 1);
        fend.push_back(p);
        want_cuts++;
      end
      while (fsop.size() < p + used) begin
        fsop.push_back(1'b0);
        feop.push_back(1'b0);
        fempty.push_back(4'($urandom));
        ferr.push_back(1'b0);
      end
      fsop[p] = 1'b1;
      fstart.push_back(p);
      n_starts[p/NUM_SEG] = n_starts[p/NUM_SEG] + 1;
      for (int k = 0; k < used; k++) begin
        bit last;
        last = !cut && k == nseg - 1;
        if (last) begin
          feop[p+k] = 1'b1;
          fempty[p+k] = 4'(16 * nseg - len);
          ferr[p+k] = ($urandom % 8) == 0;
          n_ends[(p+k)/NUM_SEG] = n_ends[(p+k)/NUM_SEG] + 1;
        end
        want_seg[c].push_back('{(p + k) / NUM_SEG, (p + k) % NUM_SEG, 128'(0), k == 0, last,
                              last ? fempty[p+k] : 4'h0, last ? ferr[p+k] : 1'b0, 1'b0});
      end
      if (!cut) begin
        want_len[c].push_back(len);
        fend.push_back(p + nseg - 1);
      end
      cut_open = cut;
      cut_segs = used;
      p += used;
    end
    while (fsop.size() % NUM_SEG != 0 || fsop.size() == 0) begin
      fsop.push_back(1'b0);
      feop.push_back(1'b0);
      fempty.push_back(4'($urandom));
      ferr.push_back(1'b0);
    end

    // Cut to beats and tag every segment with its channel, beat and position
    for (int b = 0; b < fsop.size() / NUM_SEG; b++) begin
      beat_t bt;
      bt.need = 1'b0;
      for (int s = 0; s < NUM_SEG; s++) begin
        int q = b * NUM_SEG + s;
        logic [127:0] d;
        d = {$urandom, $urandom, $urandom, TAG, 4'(s), 2'b00, 2'(c), 16'(b)};
        bt.data[128*s+:128] = d;
        bt.sop[s] = fsop[q];
        bt.eop[s] = feop[q];
        bt.empty[4*s+:4] = fempty[q];
        bt.err[s] = ferr[q];
      end
      stream[c].push_back(bt);
    end

    // A start short of 64 bytes at the end of its beat waits for the next beat
    for (int f = 0; f < fstart.size(); f++) begin
      int b = fstart[f] / NUM_SEG;
      if (fend[f] / NUM_SEG > b && 16 * (NUM_SEG - fstart[f] % NUM_SEG) < 64) stream[c][b].need = 1;
    end

    // Fill in the data of every expected segment
    for (int k = 0; k < want_seg[c].size(); k++) begin
      want_seg[c][k].data = stream[c][want_seg[c][k].beat].data[128*want_seg[c][k].seg+:128];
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

  bit trace;

  // Check one output beat against the model
  task automatic check_output();
    int n;
    int tc;
    int tb;
    bit has_tag;
    n = 0;
    has_tag = out_data[31:24] == TAG;
    if (trace && out_valid) begin
      $display("trace %0d out chan %0d beat %0d live %b sop %b eop %b sof %h tok %0d", cycle,
               out_chan, out_data[15:0], out_live, out_sop, out_eop, out_sof_len, out_tok[0]);
    end
    if (trace && s_valid && s_ready) begin
      $display("trace %0d in chan %0d beat %0d sop %b eop %b", cycle, s_chan, s_data[15:0], s_sop,
               s_eop);
    end
    tc = has_tag ? int'(out_data[17:16]) : 0;
    tb = has_tag ? int'(out_data[15:0]) : -1;

    // Token first, it applies ahead of the beat it rides
    if (out_tok[`ORB_T_VALID]) begin
      int c;
      int id;
      c  = chan_mode ? int'(out_tok[`ORB_T_CHAN]) : 0;
      id = int'(out_tok[47:16]);
      tok_seen++;
      if (want_tok[c].size() == 0) fail($sformatf("token %0d of channel %0d not expected", id, c));
      else begin
        tok_t t = want_tok[c].pop_front();
        if (t.id != id)
          fail($sformatf("token %0d of channel %0d out of order, %0d expected", id, c, t.id));
        if (last_out[c] >= t.mark) begin
          fail($sformatf(
               "token %0d of channel %0d after beat %0d, mark %0d", id, c, last_out[c], t.mark));
        end
        if (t.mark > tok_mark_out[c]) tok_mark_out[c] = t.mark;
      end
    end

    if (!(has_tag && chan_mode) && out_live == '0) return;
    if (chan_mode && has_tag && int'(out_chan) != tc) begin
      fail($sformatf("beat of channel %0d out with chan %0d", tc, out_chan));
    end
    if (!chan_mode && out_chan != 2'd0) fail("chan set in the base mode");

    // Beat order and release time in the channelized mode
    if (chan_mode && has_tag) begin
      if (tb < tok_mark_out[tc])
        fail($sformatf("channel %0d beat %0d after a later token", tc, tb));
      if (tb == last_out[tc]) subbeats++;
      else if (tb != last_out[tc] + 1) begin
        fail($sformatf("channel %0d beat %0d out after beat %0d", tc, tb, last_out[tc]));
      end else begin
        int rel;
        beats_out++;
        if (stream[tc][tb].need && taken_cycle[tc].size() <= tb + 1) begin
          fail($sformatf("channel %0d beat %0d out before its next beat", tc, tb));
        end else begin
          rel = stream[tc][tb].need ? taken_cycle[tc][tb+1] : taken_cycle[tc][tb];
          if (cycle - rel < LAT_MIN) fail($sformatf("channel %0d beat %0d out early", tc, tb));
          if (cycle - rel > lat_max_seen) lat_max_seen = cycle - rel;
          if (check_lat && cycle - rel > LAT_MAX) begin
            fail($sformatf("channel %0d beat %0d held %0d cycles", tc, tb, cycle - rel));
          end
        end
        last_out[tc] = tb;
      end
    end

    // Segments, starts and their lengths
    begin
      int starts;
      int ends;
      starts = 0;
      ends   = 0;
      for (int s = 0; s < NUM_SEG; s++) begin
        seg_t w;
        int   c;
        if (!out_live[s]) continue;
        c = out_data[128*s+16+:2];
        if (!chan_mode) c = 0;
        if (out_eop[s]) ends++;
        if (want_seg[c].size() == 0) begin
          fail($sformatf("channel %0d segment %0d not expected", c, s));
          continue;
        end
        w = want_seg[c].pop_front();
        if (w.seg != s || w.data != out_data[128*s+:128] || w.sop != out_sop[s] ||
            w.eop != out_eop[s] || (w.eop && (w.empty != out_empty[4*s+:4] ||
                                               w.err != out_err[s]))) begin
          fail($sformatf(
               "channel %0d segment %0d: beat %0d seg %0d sop %0d eop %0d expected, sop %0d eop %0d empty %0d err %0d seen",
               c,
               s,
               w.beat,
               w.seg,
               w.sop,
               w.eop,
               out_sop[s],
               out_eop[s],
               out_empty[4*s+:4],
               out_err[s]
               ));
        end
        if (w.cut && out_eop[s]) cuts_seen++;
        if (out_sop[s]) begin
          int want;
          int seen;
          if (starts >= MAX_SOF) fail("more starts than MAX_SOF in one beat");
          else begin
            want = want_len[c].size() ? want_len[c].pop_front() : -1;
            if (want > 64) want = 64;
            if (!chan_mode) want = 0;
            seen = int'(out_sof_len[7*starts+:7]);
            if (seen != want)
              fail($sformatf("channel %0d start at %0d length %0d, %0d expected", c, s, seen, want
                   ));
          end
          starts++;
        end
      end
      if (ends > MAX_SOF) fail("more ends than MAX_SOF in one beat");
      for (int k = starts; k < MAX_SOF; k++) begin
        if (out_sof_len[7*k+:7] != 0) fail("length on an unused start slot");
      end
    end
  endtask

  // Compare with the stage of release 1.0
  task automatic check_lockstep();
    if (s_ready != ref_s_ready) fail("s_etx_ready differs from release 1.0");
    if (tok_ready != ref_tok_ready) fail("tok_ready differs from release 1.0");
    if (cut_evt != ref_cut_evt) fail("cut_evt differs from release 1.0");
    if (out_valid != ref_valid) fail("out_valid differs from release 1.0");
    if (out_valid && ref_valid) begin
      if (out_live != ref_live || out_sop != ref_sop || out_eop != ref_eop || out_err != ref_err) begin
        fail("segment flags differ from release 1.0");
      end
      if (out_tok != ref_tok) fail("token differs from release 1.0");
      for (int s = 0; s < NUM_SEG; s++) begin
        if (out_live[s] && (out_data[128*s+:128] != ref_data[128*s+:128] ||
                            out_empty[4*s+:4] != ref_empty[4*s+:4])) begin
          fail($sformatf("segment %0d differs from release 1.0", s));
        end
      end
    end
  endtask

  // Drive beats, tokens and the front enable
  task automatic drive();
    // Beat handshake
    if (s_valid && s_ready) begin
      int c = chan_mode ? int'(s_chan) : 0;
      taken_cycle[c].push_back(cycle);
      sent[c]++;
      if (c == stop_chan && stop_armed && sent[c] == stop_beat + 1) begin
        stop_left  = stop_cycles;
        stop_armed = 0;
        $display("tb_etx_input: channel %0d stopped after beat %0d for %0d cycles", c, stop_beat,
                 stop_cycles);
      end
      s_valid <= 1'b0;
    end
    if (tok_valid && tok_ready) begin
      int c = chan_mode ? int'(tok[`ORB_T_CHAN]) : 0;
      int mark = sent[c];
      // Two tokens of a channel with no beat between them can hold its next beat a cycle
      if (want_tok[c].size() != 0 && want_tok[c][$].mark == mark && pair_cycle < 0 &&
          !(c == stop_chan && stop_left > 0)) begin
        pair_cycle = cycle;
      end
      want_tok[c].push_back('{int'(tok[47:16]), c, mark});
      tok_sent++;
      tok_valid <= 1'b0;
    end
    if (stop_left > 0) stop_left--;

    // Next beat
    if (!(s_valid && !s_ready)) begin
      int c = -1;
      if (int'($urandom % 100) < valid_pct) c = next_chan();
      if (c >= 0) begin
        beat_t bt = stream[c][sent[c]];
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

    // Next token, in bursts of one channel in the stall test
    if (!(tok_valid && !tok_ready) && busy) begin
      if (int'($urandom % 1000) < tok_pct || tok_burst > 0 ||
          (tok_pct > 0 && tok_sent == 0 && cycle > 60)) begin
        int c;
        logic [TOK_W-1:0] t;
        c = tok_burst > 0 ? stop_chan : rand_range(0, chans - 1);
        if (tok_burst > 0) tok_burst--;
        t = '0;
        t[`ORB_T_VALID] = 1'b1;
        t[47:16] = 32'(next_tok_id++);
        t[`ORB_T_CHAN] = chan_mode ? 2'(c) : 2'd0;
        tok_valid <= 1'b1;
        tok <= t;
      end else tok_valid <= 1'b0;
    end else if (!(tok_valid && !tok_ready)) tok_valid <= 1'b0;

    adv <= int'($urandom % 100) < adv_pct;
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
    nosplit = 1'b0;
    check_lat = 1'b0;
    lockstep = 1'b0;
    stop_chan = -1;
    stop_beat = 0;
    stop_cycles = 0;
    tok_burst = 0;
    case (test_name)
      "base_mixed": begin
        chan_en  = 1'b0;
        lockstep = 1'b1;
        cut_pct  = 5;
      end
      "base_runts": begin
        chan_en  = 1'b0;
        lockstep = 1'b1;
        len_max  = 40;
        gap_pct  = 5;
        tok_pct  = 150;
      end
      "base_saturated": begin
        chan_en   = 1'b0;
        lockstep  = 1'b1;
        adv_pct   = 100;
        valid_pct = 100;
        len_min   = 64;
        len_max   = 1518;
        gap_pct   = 0;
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
        tok_pct = 0;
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

    // Build the streams
    want_cuts = 0;
    for (int c = 0; c < chans; c++) begin
      build_stream(c, frames / chans + 1);
      sent[c] = 0;
      last_out[c] = -1;
      tok_mark_out[c] = 0;
    end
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
      $display("tb_etx_input: channel %0d has %0d beats, %0d segments", c, stream[c].size(),
               want_seg[c].size());
    end

    // Reset
    rst = 1'b1;
    init_busy = 1'b1;
    s_valid = 1'b0;
    tok_valid = 1'b0;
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
    if (!rst && !init_busy) begin
      bit all_sent;
      bit all_out;
      if (adv) check_output();
      if (lockstep) check_lockstep();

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
      if (stop_left > 0 && tok_valid && !tok_ready) tok_ready_low_stop++;

      // The stalled channel sends tokens while it is stopped
      if (test_name == "token_stall" && stop_left == stop_cycles - 20) tok_burst = 7;

      // At the end of a stop only the held beat and what follows it may be inside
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
          int due = 0;
          if (c == stop_chan) continue;
          foreach (taken_cycle[c][b]) begin
            if (taken_cycle[c][b] < cycle - 2 * LAT_MAX && !stream[c][b].need) due = b;
          end
          if (last_out[c] < due) begin
            fail($sformatf(
                 "channel %0d at beat %0d while channel %0d stopped, %0d due",
                 c,
                 last_out[c],
                 stop_chan,
                 due
                 ));
          end
        end
        $display("tb_etx_input: stop ends at cycle %0d, channel %0d holds beat %0d", cycle,
                 stop_chan, stop_beat);
      end

      drive();

      all_out = all_sent && !s_valid && !tok_valid;
      for (int c = 0; c < chans; c++) begin
        if (want_seg[c].size() != 0 || want_tok[c].size() != 0) all_out = 1'b0;
        if (chan_mode && last_out[c] != stream[c].size() - 1) all_out = 1'b0;
      end
      if (all_sent) busy = 1'b0;
      if (all_out || cycle > MAX_CYCLES || errors > 20) begin
        if (!all_out) fail("timeout or errors, segments left in the model");
        for (int c = 0; c < chans; c++) begin
          if (want_seg[c].size() != 0) begin
            fail($sformatf("channel %0d: %0d segments missing", c, want_seg[c].size()));
          end
          if (want_tok[c].size() != 0) begin
            fail($sformatf("channel %0d: %0d tokens missing", c, want_tok[c].size()));
          end
        end
        if (tok_sent == 0 && tok_pct > 0) fail("no token was sent");
        if (want_cuts != cuts_seen)
          fail($sformatf("%0d cuts expected, %0d seen", want_cuts, cuts_seen));
        $display(
            "tb_etx_input: %0d cycles, %0d beats out (%0d extra sub-beats), %0d tokens, %0d cuts",
            cycle, beats_out, subbeats, tok_seen, cuts_seen);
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
  end

endmodule
