// Channelized ingress input stage testbench

`include "orb_macsec_defs.vh"

module tb_irx_input;
  localparam int NUM_SEG = 8;
  localparam int MAX_SOF = 2;
  localparam int NUM_CHAN = 4;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int MAX_CYCLES = 2000000;
  localparam int STALL_LIMIT = 20000;

  bit clk;
  bit rst;
  bit adv_next;
  bit adv;
  bit init_busy;

  logic s_valid;
  wire s_ready;
  logic [1:0] s_chan;
  logic [128*NUM_SEG-1:0] s_data;
  logic [NUM_SEG-1:0] s_sop;
  logic [NUM_SEG-1:0] s_eop;
  logic [4*NUM_SEG-1:0] s_empty;
  logic [NUM_SEG-1:0] s_err;
  logic tok_valid;
  wire [NUM_CHAN-1:0] tok_ready;
  logic [TOK_W-1:0] tok;

  wire i_valid;
  wire [1:0] i_chan;
  wire [128*NUM_SEG-1:0] i_data;
  wire [127:0] i_next;
  wire i_next_valid;
  wire i_next_dlast;
  wire [3:0] i_next_dlast_pos;
  wire i_next_end;
  wire i_next_bad;
  wire i_next_err;
  wire [NUM_SEG-1:0] i_skip;
  wire [NUM_SEG-1:0] i_end_bad;
  wire [NUM_SEG-1:0] i_sop;
  wire [NUM_SEG-1:0] i_eop;
  wire [4*NUM_SEG-1:0] i_empty;
  wire [NUM_SEG-1:0] i_err;
  wire [NUM_SEG-1:0] i_dlast;
  wire [4*NUM_SEG-1:0] i_dlast_pos;
  wire [128*MAX_SOF-1:0] i_icv;
  wire [NUM_SEG-1:0] i_len_bad;
  wire [TOK_W-1:0] i_tok;

  orb_irx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) input_stage (
      .clk             (clk),
      .rst             (rst),
      .adv_next        (adv_next),
      .init_busy       (init_busy),
      .chan_en         (1'b1),
      .s_irx_valid     (s_valid),
      .s_irx_chan      (s_chan),
      .s_irx_ready     (s_ready),
      .s_irx_data      (s_data),
      .s_irx_sop       (s_sop),
      .s_irx_eop       (s_eop),
      .s_irx_empty     (s_empty),
      .s_irx_err       (s_err),
      .tok_valid       (tok_valid),
      .tok_ready       (tok_ready),
      .tok             (tok),
      .i_valid         (i_valid),
      .i_chan          (i_chan),
      .i_data          (i_data),
      .i_next          (i_next),
      .i_next_valid    (i_next_valid),
      .i_next_dlast    (i_next_dlast),
      .i_next_dlast_pos(i_next_dlast_pos),
      .i_next_end      (i_next_end),
      .i_next_bad      (i_next_bad),
      .i_next_err      (i_next_err),
      .i_sop           (i_sop),
      .i_eop           (i_eop),
      .i_empty         (i_empty),
      .i_err           (i_err),
      .i_dlast         (i_dlast),
      .i_dlast_pos     (i_dlast_pos),
      .i_skip          (i_skip),
      .i_end_bad       (i_end_bad),
      .i_icv           (i_icv),
      .i_len_bad       (i_len_bad),
      .i_tok           (i_tok)
  );

  always #5 clk = ~clk;

  // Scenario knobs
  string seed_name;
  int frames_wanted = 400;
  localparam int END_WAIT_LIMIT = 16;
  int size_kind = 4;  // 0: 64, 1: 65, 2: 1518, 3: 9216, 4: mix, 5: mix per channel
  int order_kind = 0;  // 0: round robin, 1: random, 2: runs of 1 to 8
  int pct_stall = 0;
  int pct_tok = 0;
  int pct_err = 2;
  bit check_ready = 1;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // Expected frame, with the input stage's view from the ingress rules
  class frame_t;
    int id;
    int chan;
    byte unsigned bytes[$];
    bit err;
    bit len_bad;
    bit cand;
    int cand_off;
    int tag;
    // Finished with an earlier beat, whose later segments are skipped
    bit finished;
  endclass

  class event_t;
    bit is_tok;
    logic [TOK_W-1:0] tok;
    frame_t frame;
    int segs_before;
  endclass

  function automatic byte unsigned at(frame_t f, int i);
    return (i < f.bytes.size()) ? f.bytes[i] : 8'h00;
  endfunction

  // Tag checks of the input stage, as the ingress rules give them
  function automatic void model_frame(frame_t f);
    int len = f.bytes.size();
    bit is_tagged = {at(f, 12), at(f, 13)} == `ORB_ETYPE_MACSEC;
    int tag = at(f, 14) & 8'h20 ? 16 : 8;
    int sl6 = int'(at(f, 15) & 8'h3f);
    bit too_short = len < 12 + tag + 16;
    bit len_ok;
    if (sl6 == 0) len_ok = len - 12 - tag - 16 >= 48;
    else len_ok = (len == 12 + tag + sl6 + 16) || (len == 60 && 12 + tag + sl6 + 16 < 60);
    f.len_bad = is_tagged && (too_short || !len_ok || sl6 >= 48);
    f.cand = is_tagged && !f.len_bad;
    f.cand_off = (sl6 != 0) ? 12 + tag + sl6 - 1 : len - 17;
    f.tag = tag;
  endfunction

  int next_id = 0;

  function automatic int pick_len(int chan);
    int kind = size_kind;
    if (kind == 5) kind = chan;
    case (kind)
      0: return 64;
      1: return 65;
      2: return 1518;
      3: return 9216;
      default: return chance(10) ? (chance(50) ? 1518 : 9216) : rnd(64, 400);
    endcase
  endfunction

  function automatic frame_t make_frame(int chan, int len);
    frame_t f = new;
    int tag;
    int sl;
    for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
    if (chance(85)) begin
      f.bytes[12] = 8'h88;
      f.bytes[13] = 8'hE5;
      f.bytes[14] = {2'b00, 1'($urandom), 5'($urandom)};
      tag = f.bytes[14][5] ? 16 : 8;
      sl = len - 12 - tag - 16;
      f.bytes[15] = (sl < 48) ? 8'(sl) : 8'd0;
      // Break SL now and then
      if (chance(5)) f.bytes[15] = 8'(rnd(1, 47));
    end else if (f.bytes[12] == 8'h88) f.bytes[12] = 8'h08;
    f.id   = next_id++;
    f.chan = chan;
    f.err  = chance(pct_err);
    model_frame(f);
    return f;
  endfunction

  // Segment stream of each channel
  typedef struct {
    logic [127:0] data;
    bit sop;
    bit eop;
    bit [3:0] empty;
    bit err;
    bit used;
    int frame;
    int owner;
    int index;
  } seg_t;

  seg_t seg_q[NUM_CHAN][$];
  frame_t frame_by_id[int];
  int frames_queued[NUM_CHAN];

  // A frame cut after cut_segs segments has no end of its own, so a start
  // of its channel must follow it at once
  function automatic void queue_frame(frame_t f, int cut_segs = 0);
    int segs = (f.bytes.size() + 15) / 16;
    if (cut_segs > 0) begin
      segs = cut_segs;
      f.bytes = f.bytes[0:16*segs-1];
      f.err = 1;
      model_frame(f);
    end
    frame_by_id[f.id] = f;
    for (int s = 0; s < segs; s++) begin
      seg_t g;
      g.data = '0;
      for (int b = 0; b < 16; b++)
      if (16 * s + b < f.bytes.size()) g.data[8*b+:8] = f.bytes[16*s+b];
      g.sop   = s == 0;
      g.eop   = cut_segs == 0 && s == segs - 1;
      g.empty = g.eop ? 4'(16 * segs - f.bytes.size()) : 4'd0;
      g.err   = g.eop && f.err;
      g.used  = 1;
      g.frame = (s == 0) ? f.id : -1;
      g.owner = f.id;
      g.index = s;
      seg_q[f.chan].push_back(g);
    end
    frames_queued[f.chan]++;
  endfunction

  function automatic void queue_idle(int chan, int count);
    for (int i = 0; i < count; i++) begin
      seg_t g;
      g.data  = {$urandom, $urandom, $urandom, $urandom};
      g.sop   = 0;
      g.eop   = 0;
      g.empty = 0;
      g.err   = 0;
      g.used  = 0;
      g.frame = -1;
      g.owner = -1;
      g.index = 0;
      seg_q[chan].push_back(g);
    end
  endfunction

  bit auto_refill = 1;

  function automatic void refill(int chan);
    while (auto_refill && seg_q[chan].size() < 2 * NUM_SEG && frames_queued[chan] < frames_wanted)
    queue_frame(make_frame(chan, pick_len(chan)));
  endfunction

  // Expected order of each channel
  event_t expect_q[NUM_CHAN][$];
  int segs_in[NUM_CHAN];
  int segs_out[NUM_CHAN];
  int frames_in = 0;
  int frames_out = 0;
  int tokens_in = 0;
  int tokens_out = 0;
  int errors = 0;
  int cycle = 0;
  int last_progress = 0;
  int ready_low = 0;
  int tok_ready_low = 0;
  int max_used = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL");
      $fatal(1, "too many errors");
    end
  endfunction

  // Build the next beat of a channel, with at most MAX_SOF starts
  logic [NUM_SEG-1:0] beat_frame_valid;
  int beat_frame[NUM_SEG];
  int beat_end[NUM_SEG];
  int beat_first_dlast;
  // Cycle in which a channel's next beat was taken, for the frames whose
  // output ends in the beat before it, so that they are finished with it
  int end_taken[int];
  int end_wait_max = 0;
  int end_wait_count = 0;
  int beat_used;

  task automatic load_beat(int chan);
    int starts = 0;
    s_valid <= 1'b1;
    s_chan  <= 2'(chan);
    beat_used = 0;
    for (int k = 0; k < NUM_SEG; k++) begin
      seg_t g;
      if (seg_q[chan].size() == 0) queue_idle(chan, 1);
      if (seg_q[chan][0].sop && starts == MAX_SOF) begin
        g = '{
            data: '0,
            sop: 0,
            eop: 0,
            empty: 0,
            err: 0,
            used: 0,
            frame: -1,
            owner: -1,
            index: 0
        };
      end else g = seg_q[chan].pop_front();
      if (g.sop) starts++;
      beat_used += int'(g.used);
      s_data[128*k+:128] <= g.data;
      s_sop[k] <= g.sop;
      s_eop[k] <= g.eop;
      s_empty[4*k+:4] <= g.empty;
      s_err[k] <= g.err;
      beat_frame[k] = g.frame;
      beat_end[k]   = g.eop ? g.owner : -1;
      // A frame open at the previous beat's end whose output ends there
      if (k == 0) begin
        beat_first_dlast = -1;
        if (g.owner >= 0 && !g.sop && frame_by_id[g.owner].cand
            && frame_by_id[g.owner].cand_off < 16 * g.index + frame_by_id[g.owner].tag)
          beat_first_dlast = g.owner;
      end
    end
  endtask

  // Channel order
  int run_chan = 0;
  int run_left = 0;
  int rr_chan = 0;
  int slow_last = 0;
  bit stopped[NUM_CHAN];
  bit stop_req[NUM_CHAN];
  bit driving = 0;
  int beats_per_chan[NUM_CHAN];
  int last_take[NUM_CHAN];
  int beat_limit[NUM_CHAN];

  function automatic bit has_work(int c);
    return !stopped[c] && (seg_q[c].size() != 0 || frames_queued[c] < frames_wanted)
        && beats_per_chan[c] != beat_limit[c];
  endfunction

  function automatic int next_chan();
    int c;
    for (int tries = 0; tries < 64; tries++) begin
      case (order_kind)
        0: begin
          c = rr_chan;
          rr_chan = (rr_chan + 1) % NUM_CHAN;
        end
        1: c = rnd(0, NUM_CHAN - 1);
        3: begin
          // Channel 0 sends a beat every 40 cycles, the others in turn between
          if (cycle - slow_last >= 40 && has_work(0)) begin
            slow_last = cycle;
            c = 0;
          end else begin
            c = 1 + rr_chan % (NUM_CHAN - 1);
            rr_chan = rr_chan + 1;
          end
        end
        default: begin
          if (run_left == 0 || !has_work(run_chan)) begin
            run_chan = rnd(0, NUM_CHAN - 1);
            run_left = rnd(1, 8);
          end
          c = run_chan;
          run_left--;
        end
      endcase
      if (has_work(c)) return c;
    end
    for (c = 0; c < NUM_CHAN; c++) if (has_work(c)) return c;
    return -1;
  endfunction

  // Tokens waiting per channel, with the cycle each was queued
  logic [TOK_W-1:0] tok_q[NUM_CHAN][$];
  int tok_since[NUM_CHAN][$];
  int tok_wait_max[NUM_CHAN];

  function automatic void push_token(logic [TOK_W-1:0] t);
    int c = int'(t[`ORB_T_CHAN]);
    tok_q[c].push_back(t);
    tok_since[c].push_back(cycle);
  endfunction

  function automatic int tokens_waiting();
    int n = 0;
    for (int c = 0; c < NUM_CHAN; c++) n += tok_q[c].size();
    return n;
  endfunction

  // Offer a token of a channel with credit, or else any waiting token
  function automatic int pick_token_chan();
    int start = rnd(0, NUM_CHAN - 1);
    for (int i = 0; i < NUM_CHAN; i++) begin
      int c = (start + i) % NUM_CHAN;
      if (tok_q[c].size() != 0 && tok_ready[c]) return c;
    end
    for (int i = 0; i < NUM_CHAN; i++) begin
      int c = (start + i) % NUM_CHAN;
      if (tok_q[c].size() != 0) return c;
    end
    return -1;
  endfunction

  function automatic logic [TOK_W-1:0] make_token(int chan);
    logic [TOK_W-1:0] t = '0;
    t[`ORB_T_VALID] = 1;
    t[`ORB_T_OP] = `ORB_TOK_SECY;
    t[`ORB_T_INDEX] = 9'($urandom);
    t[`ORB_T_DATA] = {$urandom, $urandom, $urandom};
    t[`ORB_T_CHAN] = 2'(chan);
    return t;
  endfunction

  // Driver
  always @(posedge clk) begin
    cycle <= cycle + 1;
    adv <= rst ? 1'b0 : adv_next;
    adv_next <= !chance(pct_stall);
    if (rst) begin
      s_valid   <= 1'b0;
      tok_valid <= 1'b0;
    end else begin
      // Record what was taken in this cycle, beats before the token
      if (s_valid && s_ready) begin
        for (int k = 0; k < NUM_SEG; k++) begin
          if (beat_frame[k] >= 0) begin
            event_t ev;
            ev = new;
            ev.frame = frame_by_id[beat_frame[k]];
            expect_q[s_chan].push_back(ev);
            frames_in++;
          end
        end
        segs_in[s_chan] += beat_used;
        if (beat_first_dlast >= 0) end_taken[beat_first_dlast] = cycle;
        // Stop a channel once a beat of it ends inside a frame
        if (stop_req[s_chan] && seg_q[s_chan].size() != 0 && seg_q[s_chan][0].used
            && !seg_q[s_chan][0].sop) begin
          stopped[s_chan]  = 1;
          stop_req[s_chan] = 0;
        end
        beats_per_chan[s_chan]++;
        last_take[s_chan] = cycle;
        s_valid <= 1'b0;
      end
      if (tok_valid && tok_ready[tok[`ORB_T_CHAN]]) begin
        event_t ev;
        int c;
        ev = new;
        c = int'(tok[`ORB_T_CHAN]);
        ev.is_tok = 1;
        ev.tok = tok;
        ev.segs_before = segs_in[c];
        expect_q[c].push_back(ev);
        tokens_in++;
        if (cycle - tok_since[c][0] > tok_wait_max[c]) tok_wait_max[c] = cycle - tok_since[c][0];
        void'(tok_q[c].pop_front());
        void'(tok_since[c].pop_front());
        tok_valid <= 1'b0;
      end

      // Count the cycles in which the credit is withheld
      if (driving && check_ready && adv && !init_busy && !s_ready) ready_low++;
      if (driving && !init_busy && tok_ready != '1) tok_ready_low++;
      if (int'(input_stage.used_reg) > max_used) max_used = int'(input_stage.used_reg);

      if (driving) begin
        int c;
        for (int ch = 0; ch < NUM_CHAN; ch++) refill(ch);
        if (!s_valid || s_ready) begin
          c = next_chan();
          if (c >= 0) load_beat(c);
        end
        if (chance(pct_tok)) push_token(make_token(rnd(0, NUM_CHAN - 1)));
        c = pick_token_chan();
        if (c >= 0) begin
          tok_valid <= 1'b1;
          tok <= tok_q[c][0];
        end else tok_valid <= 1'b0;
      end
    end
  end

  // Monitor, against each channel's own order
  frame_t cur[NUM_CHAN];
  byte unsigned got[NUM_CHAN][$];
  int got_dlast[NUM_CHAN];
  bit [127:0] got_icv[NUM_CHAN];

  function automatic void check_frame_end(int c, bit err);
    frame_t f = cur[c];
    if (got[c].size() != f.bytes.size())
      fail($sformatf(
           "channel %0d frame %0d length %0d, expected %0d", c, f.id, got[c].size(), f.bytes.size()
           ));
    else
      for (int i = 0; i < got[c].size(); i++)
      if (got[c][i] != f.bytes[i]) begin
        fail($sformatf("channel %0d frame %0d byte %0d differs", c, f.id, i));
        break;
      end
    if (err != f.err) fail($sformatf("channel %0d frame %0d err %0d", c, f.id, err));
    if (f.cand) begin
      if (got_dlast[c] != f.cand_off)
        fail($sformatf(
             "channel %0d frame %0d dlast at %0d, expected %0d", c, f.id, got_dlast[c], f.cand_off
             ));
      else
        for (int i = 0; i < 16; i++)
        if (got_icv[c][8*i+:8] != at(f, f.cand_off + 1 + i)) begin
          fail($sformatf("channel %0d frame %0d ICV byte %0d differs", c, f.id, i));
          break;
        end
    end else if (got_dlast[c] >= 0) fail($sformatf("frame %0d has a dlast", f.id));
    if (end_taken.exists(f.id)) fail($sformatf("frame %0d was not finished with its beat", f.id));
    frames_out++;
    last_progress = cycle;
    if (frames_out % 500 == 0)
      $display(
          "cycle %0d: %0d frames checked, %0d tokens, ready low %0d cycles",
          cycle,
          frames_out,
          tokens_out,
          ready_low
      );
    cur[c] = null;
  endfunction

  always @(posedge clk) begin
    if (!rst && adv) begin
      int c;
      int end_slot;
      // A token applies ahead of the beat it rides with
      if (i_tok[`ORB_T_VALID]) begin
        c = int'(i_tok[`ORB_T_CHAN]);
        if (expect_q[c].size() == 0 || !expect_q[c][0].is_tok)
          fail($sformatf("channel %0d token out of order", c));
        else begin
          if (expect_q[c][0].tok !== i_tok) fail("token changed on its way");
          if (segs_out[c] != expect_q[c][0].segs_before)
            fail($sformatf(
                 "channel %0d token left after %0d segments, %0d were accepted before it",
                 c,
                 segs_out[c],
                 expect_q[c][0].segs_before
                 ));
          void'(expect_q[c].pop_front());
        end
        tokens_out++;
        last_progress = cycle;
      end
      if (i_valid) begin
        c = int'(i_chan);
        end_slot = 0;
        // A frame finished with the beat counts as one of its ends
        if ($countones(
                i_eop
            ) + int'(i_next_end) > MAX_SOF || $countones(
                i_dlast
            ) + int'(i_next_end && i_next_dlast) > MAX_SOF)
          fail("beat over the end or dlast limit with its early end");
        for (int k = 0; k < NUM_SEG; k++) begin
          if (i_sop[k]) begin
            if (cur[c] != null) fail("start inside an open frame");
            if (expect_q[c].size() == 0 || expect_q[c][0].is_tok) begin
              fail($sformatf("channel %0d frame start out of order or ahead of a token", c));
              cur[c] = null;
            end else begin
              cur[c] = expect_q[c].pop_front().frame;
              cur[c].finished = 0;
              got[c] = {};
              got_dlast[c] = -1;
              if (i_len_bad[k] != cur[c].len_bad)
                fail($sformatf(
                     "frame %0d len_bad %0d, expected %0d", cur[c].id, i_len_bad[k], cur[c].len_bad
                     ));
            end
          end
          if (cur[c] != null) begin
            int take;
            take = i_eop[k] ? 16 - int'(i_empty[4*k+:4]) : 16;
            // Every length is known at the start here, so no end is bad
            if (i_skip[k] != cur[c].finished)
              fail($sformatf(
                   "channel %0d frame %0d skip mark %0d, expected %0d",
                   c,
                   cur[c].id,
                   i_skip[k],
                   cur[c].finished
                   ));
            if (i_end_bad[k]) fail($sformatf("channel %0d frame %0d end_bad set", c, cur[c].id));
            if (i_dlast[k]) begin
              if (got_dlast[c] >= 0) fail($sformatf("frame %0d has a second dlast", cur[c].id));
              got_dlast[c] = got[c].size() + int'(i_dlast_pos[4*k+:4]);
              got_icv[c]   = i_icv[128*end_slot+:128];
              end_slot++;
            end
            for (int b = 0; b < take; b++) got[c].push_back(i_data[128*k+8*b+:8]);
            segs_out[c]++;
            if (i_eop[k]) check_frame_end(c, i_err[k]);
          end else if (i_eop[k] || i_dlast[k] || i_skip[k] || i_end_bad[k])
            fail("end, dlast, skip or end_bad outside a frame");
        end
        check_next(c, end_slot);
      end
    end
  end

  // The segment that travels with a beat is the next one of the frame left
  // open at the beat's end, with that frame's dlast when it lies there
  int next_seen = 0;
  int next_dlast_seen = 0;
  int next_end_seen = 0;
  function automatic void check_next(int c, int end_slot);
    bit want_dlast;
    int from;
    if (i_next_valid != (cur[c] != null)) begin
      fail($sformatf(
           "channel %0d next segment valid %0d with a frame %0s at the beat's end",
           c,
           i_next_valid,
           cur[c] != null ? "open" : "closed"
           ));
      return;
    end
    if (cur[c] == null) return;
    next_seen++;
    from = got[c].size();
    for (int b = 0; b < 16; b++)
    if (from + b < cur[c].bytes.size() && i_next[8*b+:8] != cur[c].bytes[from+b]) begin
      fail($sformatf("channel %0d frame %0d next segment byte %0d differs", c, cur[c].id, b));
      break;
    end
    want_dlast = cur[c].cand && !cur[c].finished && cur[c].cand_off >= from
        && cur[c].cand_off < from + 16;
    if (i_next_dlast != want_dlast)
      fail($sformatf(
           "channel %0d frame %0d next dlast %0d, expected %0d",
           c,
           cur[c].id,
           i_next_dlast,
           want_dlast
           ));
    else if (want_dlast) begin
      next_dlast_seen++;
      if (int'(i_next_dlast_pos) != cur[c].cand_off - from)
        fail($sformatf(
             "channel %0d frame %0d next dlast at %0d, expected %0d",
             c,
             cur[c].id,
             i_next_dlast_pos,
             cur[c].cand_off - from
             ));
    end
    check_next_end(c, from, want_dlast, end_slot);
  endfunction

  // A frame whose output ends in this beat is finished with it: its SL check
  // and err come from its end in the next beat, its ICV follows the beat's
  // own end slots, and the wait from the next beat's arrival is measured
  function automatic void check_next_end(int c, int from, bit next_dlast, int end_slot);
    frame_t f = cur[c];
    int rem = f.bytes.size() - from;
    bit want_end = f.cand && !f.finished && f.cand_off < from + f.tag;
    if (i_next_end != want_end) begin
      fail($sformatf(
           "channel %0d frame %0d next_end %0d, expected %0d", c, f.id, i_next_end, want_end));
      return;
    end
    if (!want_end) return;
    next_end_seen++;
    if (i_next_bad != f.len_bad) fail($sformatf("frame %0d next_bad %0d", f.id, i_next_bad));
    if (i_next_err != (f.err && rem <= 16 * NUM_SEG))
      fail($sformatf("frame %0d next_err %0d", f.id, i_next_err));
    if (next_dlast) begin
      if (got_dlast[c] >= 0) fail($sformatf("frame %0d has a second dlast", f.id));
      got_dlast[c] = from + int'(i_next_dlast_pos);
      got_icv[c]   = i_icv[128*end_slot+:128];
    end
    f.finished = 1;
    if (end_taken.exists(f.id)) begin
      end_wait_count++;
      if (cycle - end_taken[f.id] > end_wait_max) end_wait_max = cycle - end_taken[f.id];
      end_taken.delete(f.id);
    end else fail($sformatf("frame %0d finished before its next beat was taken", f.id));
  endfunction

  // Wait until the channels that still run have drained
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_done();
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (seg_q[c].size() != 0 || expect_q[c].size() != 0 || frames_queued[c] < frames_wanted)
        return 0;
    end
    return !s_valid && !tok_valid && tokens_waiting() == 0;
  endfunction

  task automatic do_reset();
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    init_busy <= 1'b1;
    repeat (8) @(posedge clk);
    init_busy <= 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) beat_limit[c] = -1;
    driving = 1;
  endtask

  // Four beats that end inside a frame, four that end cleanly, then clean
  // beats of channel 0 while the older beats leave first
  task automatic queue_c5();
    auto_refill = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      queue_frame(make_frame(c, 160));
      queue_idle(c, 2 * NUM_SEG - 10);
    end
    for (int i = 0; i < 40; i++) queue_frame(make_frame(0, 64));
    order_kind = 0;
    for (int c = 0; c < NUM_CHAN; c++) beat_limit[c] = 2;
    // Send the first eight beats round robin
    while (beats_per_chan[NUM_CHAN-1] < 2) @(posedge clk);
    beat_limit[0] = -1;
  endtask

  // Stop a channel after a beat that ends inside a frame
  task automatic stop_mid_frame(int c, int hold);
    int held;
    stop_req[c] = 1;
    while (!stopped[c]) @(posedge clk);
    repeat (2) @(posedge clk);
    held = segs_in[c];
    $display("cycle %0d: channel %0d stopped in mid-frame for %0d cycles", cycle, c, hold);
    repeat (50) @(posedge clk);
    if (segs_out[c] >= held)
      fail($sformatf("channel %0d: held beat left without its next beat", c));
  endtask

  // Fill a stopped channel's token queue, then send tokens of the other
  // channels and check that they and their beats pass at full rate
  localparam int PASS_WAIT = 8;
  task automatic credit_case(int stop, int window);
    int frames_before;
    int tokens_before;
    int beats_before;
    int beats_other;
    int credit_low[NUM_CHAN];
    stop_mid_frame(stop, window);
    for (int i = 0; i < 6; i++) push_token(make_token(stop));
    repeat (20) @(posedge clk);
    if (tok_ready[stop]) fail($sformatf("channel %0d credit high with its queue full", stop));
    if (tok_q[stop].size() != 2)
      fail($sformatf("channel %0d: %0d tokens taken, expected 4", stop, 6 - tok_q[stop].size()));
    for (int c = 0; c < NUM_CHAN; c++) tok_wait_max[c] = 0;
    frames_before = frames_out;
    tokens_before = tokens_out;
    beats_before  = 0;
    for (int c = 0; c < NUM_CHAN; c++) if (c != stop) beats_before += beats_per_chan[c];
    for (int n = 0; n < window; n++) begin
      @(posedge clk);
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (c != stop && chance(8)) push_token(make_token(c));
        if (!tok_ready[c]) credit_low[c]++;
      end
    end
    beats_other = -beats_before;
    for (int c = 0; c < NUM_CHAN; c++) if (c != stop) beats_other += beats_per_chan[c];
    $display(
        "cycle %0d: in %0d cycles with channel %0d held, %0d beats, %0d frames and %0d tokens passed",
        cycle, window, stop, beats_other, frames_out - frames_before, tokens_out - tokens_before);
    for (int c = 0; c < NUM_CHAN; c++) begin
      // Count a token still waiting as well
      if (tok_q[c].size() != 0 && cycle - tok_since[c][0] > tok_wait_max[c])
        tok_wait_max[c] = cycle - tok_since[c][0];
      $display("channel %0d: credit low %0d cycles, longest token wait %0d cycles", c,
               credit_low[c], tok_wait_max[c]);
      if (c == stop) begin
        if (credit_low[c] != window) fail($sformatf("channel %0d credit rose while held", c));
      end else if (tok_wait_max[c] > PASS_WAIT)
        fail($sformatf("a token of channel %0d waited %0d cycles", c, tok_wait_max[c]));
    end
    if (beats_other < window * 9 / 10)
      fail($sformatf("only %0d beats of other channels in %0d cycles", beats_other, window));
    if (tokens_out - tokens_before < window / 20)
      fail($sformatf("only %0d tokens of other channels passed", tokens_out - tokens_before));
    if (tok_q[stop].size() != 2) fail("tokens of the held channel moved");
    stopped[stop] = 0;
  endtask

  // A frame without SL, with an SCI, cut at the end of its second beat of
  // its channel, and the start of an untagged 64-byte frame after it at once
  // or after idle cycles of that channel, while another channel sends
  int late_cases = 0;
  task automatic late_cut_case(int c, int start, int gap);
    frame_t f;
    frame_t g;
    int segs;
    int taken;
    int cut_take;
    segs = 2 * NUM_SEG - start;
    f = make_frame(c, 16 * segs + 100);
    f.bytes[12] = 8'h88;
    f.bytes[13] = 8'hE5;
    f.bytes[14] = {4'b0010, 4'($urandom)};
    f.bytes[15] = 8'd0;
    f.err = 0;
    model_frame(f);
    g = make_frame(c, 64);
    g.bytes[12] = 8'h08;
    g.err = 0;
    model_frame(g);
    taken = beats_per_chan[c];
    queue_idle(c, start);
    queue_frame(f, segs);
    if (gap == 0) queue_frame(g);
    while (beats_per_chan[c] < taken + 2) @(posedge clk);
    cut_take = last_take[c];
    if (gap != 0) begin
      queue_frame(make_frame((c + 1) % NUM_CHAN, rnd(64, 400)));
      repeat (gap - 1) @(posedge clk);
      queue_frame(g);
    end
    while (beats_per_chan[c] < taken + 3) @(posedge clk);
    $display("cycle %0d: channel %0d frame %0d of %0d bytes cut, next start after %0d idle cycles",
             cycle, c, f.id, f.bytes.size(), last_take[c] - cut_take - 1);
    if (last_take[c] - cut_take - 1 < gap)
      fail($sformatf(
           "cutting start after %0d idle cycles, wanted %0d", last_take[c] - cut_take - 1, gap));
    if (gap == 0 && last_take[c] != cut_take + 1) fail("cutting start did not follow at once");
    for (int ch = 0; ch < NUM_CHAN; ch++)
      while (expect_q[ch].size() != 0 || seg_q[ch].size() != 0) @(posedge clk);
    late_cases++;
  endtask

  int unsigned seed_value;

  initial begin
    int saved_frames;
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "chan_mix_rr";
    seed_value = 32'h811c9dc5;
    for (int i = 0; i < seed_name.len(); i++)
    seed_value = (seed_value ^ seed_name[i]) * 32'h01000193;
    void'($urandom(seed_value));
    case (seed_name)
      "chan_sat64_rr": begin
        size_kind  = 0;
        order_kind = 0;
      end
      "chan_sat65_random": begin
        size_kind  = 1;
        order_kind = 1;
      end
      "chan_sat1518_runs": begin
        size_kind = 2;
        order_kind = 2;
        frames_wanted = 60;
      end
      "chan_sat9216_rr": begin
        size_kind = 3;
        order_kind = 0;
        frames_wanted = 12;
      end
      "chan_mix_random": begin
        size_kind  = 4;
        order_kind = 1;
      end
      "chan_mix_runs": begin
        size_kind = 5;
        order_kind = 2;
        frames_wanted = 60;
      end
      "chan_c5": begin
        size_kind = 0;
        frames_wanted = 0;
      end
      "chan_stop": begin
        size_kind = 4;
        order_kind = 1;
        frames_wanted = 300;
        pct_tok = 1;
        // Two tokens of one channel falling due together may hold a beat for
        // a cycle, so ready is left to the checker's a_ready_pool here
        check_ready = 0;
      end
      "chan_tokens": begin
        size_kind = 4;
        order_kind = 2;
        frames_wanted = 200;
        pct_tok = 5;
        check_ready = 0;
      end
      "chan_credit": begin
        size_kind = 4;
        order_kind = 1;
        frames_wanted = 400;
        check_ready = 0;
      end
      "chan_late_next": begin
        size_kind = 1;
        order_kind = 3;
        frames_wanted = 300;
      end
      "chan_late_cut": begin
        size_kind = 4;
        order_kind = 1;
        frames_wanted = 0;
      end
      "chan_stalls": begin
        size_kind = 4;
        order_kind = 1;
        pct_stall = 20;
        pct_tok = 5;
        check_ready = 0;
      end
      default: $fatal(1, "unknown seed %s", seed_name);
    endcase
    void'($value$plusargs("FRAMES=%d", frames_wanted));
    $display("tb_irx_input: %0d channels, seed %s", NUM_CHAN, seed_name);
    s_valid   = 0;
    tok_valid = 0;
    do_reset();

    if (seed_name == "chan_c5") begin
      queue_c5();
    end else if (seed_name == "chan_stop") begin
      stop_mid_frame(2, 2000);
      saved_frames = frames_out;
      repeat (2000) @(posedge clk);
      if (frames_out - saved_frames < 100)
        fail($sformatf(
             "only %0d frames of other channels passed a stopped one", frames_out - saved_frames));
      $display("cycle %0d: %0d frames passed the stopped channel, channel resumes", cycle,
               frames_out - saved_frames);
      stopped[2] = 0;
    end else if (seed_name == "chan_credit") begin
      credit_case(1, 1000);
    end else if (seed_name == "chan_late_cut") begin
      int gaps[4] = '{0, 1, 5, 40};
      for (int i = 0; i < 8; i++) late_cut_case(i % NUM_CHAN, (i % 2) * (NUM_SEG - 1), gaps[i/2]);
      $display("cycle %0d: %0d late cuts done, random traffic follows", cycle, late_cases);
      frames_wanted = 150;
    end else if (seed_name == "chan_tokens") begin
      // Fill a stopped channel's token queue, with tokens of the others too
      stop_mid_frame(1, 500);
      for (int i = 0; i < 5; i++) push_token(make_token(1));
      push_token(make_token(3));
      repeat (200) @(posedge clk);
      if (tok_ready[1]) fail("tok_ready high with a stopped channel's token queue full");
      if (tokens_out > tokens_in) fail("token count off");
      if (tok_q[3].size() != 0) fail("a token of channel 3 waits behind the stopped channel");
      $display("cycle %0d: channel 1 token queue full, %0d tokens waiting, resuming", cycle,
               tokens_waiting());
      stopped[1] = 0;
      // Two tokens of one channel back to back behind held beats
      repeat (500) @(posedge clk);
      for (int r = 0; r < 20; r++) begin
        repeat (rnd(5, 40)) @(posedge clk);
        push_token(make_token(r % NUM_CHAN));
        push_token(make_token(r % NUM_CHAN));
      end
    end

    while (!all_done() && errors == 0) begin
      @(posedge clk);
      if (cycle > MAX_CYCLES) begin
        fail("cycle limit reached");
        break;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        fail("no progress, deadlock");
        break;
      end
    end
    repeat (50) @(posedge clk);
    for (int c = 0; c < NUM_CHAN; c++)
    if (cur[c] != null) fail($sformatf("channel %0d frame open", c));
    if (check_ready && ready_low != 0)
      fail($sformatf("s_irx_ready low in %0d cycles with adv high", ready_low));
    $display("%0d frames in, %0d checked, %0d tokens in, %0d out, ready low %0d cycles", frames_in,
             frames_out, tokens_in, tokens_out, ready_low);
    if (tokens_in != tokens_out) fail("tokens lost");
    $display("pool held at most %0d beats, tok_ready low %0d cycles", max_used, tok_ready_low);
    $display("%0d beats left a frame open, %0d with its dlast in the next segment", next_seen,
             next_dlast_seen);
    $display("%0d frames finished with the beat before their next one, out within %0d cycles",
             end_wait_count, end_wait_max);
    if (size_kind != 0 && size_kind != 3 && end_wait_count == 0)
      fail("no frame was finished with its beat");
    if (size_kind != 0 && size_kind != 3 && next_dlast_seen == 0)
      fail("no frame had its dlast in the segment after a beat");
    // With the channel's next beat 40 cycles away, a frame finished with its
    // beat must leave soon after the next beat arrives, not with it
    if (seed_name == "chan_late_next" && (end_wait_count == 0 || end_wait_max > END_WAIT_LIMIT))
      fail($sformatf("a frame end waited %0d cycles, limit %0d", end_wait_max, END_WAIT_LIMIT));
    // The sequence must fill the pool to five, one below its size
    if (seed_name == "chan_c5" && max_used != 5)
      fail($sformatf("the sequence held %0d beats, expected 5", max_used));
    if (errors == 0 && frames_out == frames_in && frames_out > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "tb_irx_input failed");
    end
  end

endmodule
