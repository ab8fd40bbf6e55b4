// Egress framer unit testbench

`include "orb_macsec_defs.vh"

module tb_etx_framer;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_CHAN = (NUM_SEG > 2) ? 4 : 1;

  localparam int DW = 128 * NUM_SEG;
  localparam int DESC_W = `ORB_DESC_W;
  localparam int REC_W = `ORB_REC_W;

  // Bounds of the channelized mode, in cycles from the framer input
  localparam int FIRST_BOUND = 32;
  localparam int REST_BOUND = 48;

  // Frame as the model sees it
  class frame_t;
    int id;
    int chan;
    int start_at;
    int len;
    byte unsigned data[];
    bit [DESC_W-1:0] desc;
    bit err;
    bit gap_before;
    int gap_segs;
    int start_beat;
    int end_beat;
    longint in_cycle;
    longint first_out;
    longint last_out;
  endclass

  class beat_t;
    bit valid;
    bit [DW-1:0] data;
    bit [NUM_SEG-1:0] sop;
    bit [NUM_SEG-1:0] eop;
    bit [4*NUM_SEG-1:0] empty;
    bit [NUM_SEG-1:0] err;
    bit [NUM_SEG-1:0] live;
    bit [MAX_SOF*DESC_W-1:0] desc;
    bit [1:0] chan;
    bit [MAX_SOF*7-1:0] sof_len;
  endclass

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic chan_en = 1'b0;
  logic [1:0] in_chan;
  logic [MAX_SOF*7-1:0] in_sof_len;
  logic [1:0] out_chan;
  logic front_adv;
  logic front_adv_next;
  logic in_valid;
  logic [DW-1:0] in_data;
  logic [NUM_SEG-1:0] in_sop;
  logic [NUM_SEG-1:0] in_eop;
  logic [4*NUM_SEG-1:0] in_empty;
  logic [NUM_SEG-1:0] in_err;
  logic [NUM_SEG-1:0] in_live;
  logic [MAX_SOF*DESC_W-1:0] in_desc;
  logic back_adv;
  logic stall_adv;
  logic tail_on = 1'b0;
  logic tail_adv;
  logic [MAX_SOF*128-1:0] tail_tag;
  logic m_valid;
  logic m_ready;
  logic [1:0] m_chan;
  logic [DW-1:0] m_data;
  logic [NUM_SEG-1:0] m_sop;
  logic [NUM_SEG-1:0] m_eop;
  logic [4*NUM_SEG-1:0] m_empty;
  logic [NUM_SEG-1:0] m_err;
  logic [MAX_SOF-1:0] m_rec_valid;
  logic [MAX_SOF*REC_W-1:0] m_rec;
  logic [MAX_SOF-1:0] m_ret_valid;
  logic [MAX_SOF*`ORB_SA_W-1:0] m_ret_sa;
  logic out_valid;
  logic [DW-1:0] out_data;
  logic [NUM_SEG-1:0] out_sop;
  logic [NUM_SEG-1:0] out_eop;
  logic [4*NUM_SEG-1:0] out_empty;
  logic [NUM_SEG-1:0] out_err;
  logic [NUM_SEG-1:0] out_dlast;
  logic [4*NUM_SEG-1:0] out_dlast_pos;
  logic [MAX_SOF*DESC_W-1:0] out_desc;
  logic [MAX_SOF*REC_W-1:0] out_rec;
  logic [MAX_SOF-1:0] out_ret;
  logic [MAX_SOF-1:0] drop_valid;
  logic [MAX_SOF*REC_W-1:0] drop_rec;

  orb_etx_framer #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .chan_en       (chan_en),
      .front_adv     (front_adv),
      .front_adv_next(front_adv_next),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .in_sop        (in_sop),
      .in_eop        (in_eop),
      .in_empty      (in_empty),
      .in_err        (in_err),
      .in_live       (in_live),
      .in_desc       (in_desc),
      .in_chan       (in_chan),
      .in_sof_len    (in_sof_len),
      .back_adv      (back_adv),
      .out_valid     (out_valid),
      .out_chan      (out_chan),
      .out_data      (out_data),
      .out_sop       (out_sop),
      .out_eop       (out_eop),
      .out_empty     (out_empty),
      .out_err       (out_err),
      .out_dlast     (out_dlast),
      .out_dlast_pos (out_dlast_pos),
      .out_desc      (out_desc),
      .out_rec       (out_rec),
      .out_ret       (out_ret),
      .drop_valid    (drop_valid),
      .drop_rec      (drop_rec)
  );

  // ICV tail behind the framer, with model tags in place of the GCM core
  orb_etx_tail #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) tail (
      .clk           (clk),
      .rst           (rst),
      .chan_en       (chan_en),
      .adv           (tail_adv),
      /* verilator lint_off PINCONNECTEMPTY */
      .adv_next_early(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_valid      (out_valid),
      .in_chan       (out_chan),
      .in_data       (out_data),
      .in_sop        (out_sop),
      .in_eop        (out_eop),
      .in_empty      (out_empty),
      .in_err        (out_err),
      .in_dlast      (out_dlast),
      .in_dlast_pos  (out_dlast_pos),
      .in_rec        (out_rec),
      .in_ret        (out_ret),
      .in_tag        (tail_tag),
      .m_etx_valid   (m_valid),
      .m_etx_chan    (m_chan),
      .m_etx_ready   (m_ready),
      .m_etx_data    (m_data),
      .m_etx_sop     (m_sop),
      .m_etx_eop     (m_eop),
      .m_etx_empty   (m_empty),
      .m_etx_err     (m_err),
      .rec_valid     (m_rec_valid),
      .rec           (m_rec),
      .ret_valid     (m_ret_valid),
      .ret_sa        (m_ret_sa)
  );

  assign back_adv = tail_on ? tail_adv : stall_adv;

  always #5 clk = ~clk;

  // Test settings
  string test_name;
  string seed_name;
  int num_frames;
  int bubble_pct;
  int stall_pct;
  bit measure;
  int errors = 0;
  string order;
  int stop_chan;
  int stop_after;
  int stop_slots;
  bit stop_rest;
  int lat_bound;

  frame_t frames[$];
  frame_t expect_out[NUM_CHAN][$];
  frame_t expect_drop[$];
  beat_t beats[$];
  int chan_frames[NUM_CHAN][$];
  beat_t chan_beats[NUM_CHAN][$];

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) begin
      h = (h ^ name[i]) * 32'h01000193;
    end
    return h;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit is_drop(bit [DESC_W-1:0] d);
    return d[`ORB_D_OUTCOME] inside {`ORB_ETX_DROP_RULE, `ORB_ETX_DROP_NOSA, `ORB_ETX_DROP_EXHAUSTED};
  endfunction

  // Random descriptor of a given kind: 0 secured, 1 passed, 2 dropped
  function automatic bit [DESC_W-1:0] make_desc(int kind, int force_long);
    bit [DESC_W-1:0] d = '0;
    bit [5:0] secy = 6'($urandom);
    bit [1:0] an = 2'($urandom);
    d[`ORB_D_SECY] = secy;
    d[`ORB_D_SC] = {1'b0, secy};
    d[`ORB_D_AN] = an;
    d[`ORB_D_SA] = {1'b0, secy, an};
    d[`ORB_D_SCI] = {$urandom, $urandom};
    d[`ORB_D_PN] = {$urandom, $urandom};
    d[`ORB_D_SUITE] = 2'($urandom);
    d[`ORB_D_OFFSET] = 2'($urandom % 3);
    if (kind == 0) begin
      d[`ORB_D_GCM_EN] = 1'b1;
      d[`ORB_D_CONF] = 1'($urandom);
      d[`ORB_D_TAG_LONG] = force_long >= 0 ? 1'(force_long) : 1'($urandom);
      if (!d[`ORB_D_TAG_LONG]) begin
        d[`ORB_D_ES]  = 1'($urandom);
        d[`ORB_D_SCB] = 1'($urandom);
      end
      d[`ORB_D_OUTCOME] = d[`ORB_D_CONF] ? `ORB_ETX_ENCRYPTED : `ORB_ETX_PROTECTED;
    end else if (kind == 1) begin
      d[`ORB_D_OUTCOME] = ($urandom % 4 == 0) ? `ORB_ETX_EAPOL : `ORB_ETX_UNTAGGED;
      d[`ORB_D_EAPOL]   = d[`ORB_D_OUTCOME] == `ORB_ETX_EAPOL;
    end else begin
      d[`ORB_D_OUTCOME] = 4'(`ORB_ETX_DROP_RULE + int'($urandom % 3));
    end
    return d;
  endfunction

  function automatic frame_t make_frame(int len, int kind, int force_long, int gap);
    frame_t f = new;
    f.id   = frames.size();
    f.len  = len;
    f.data = new[len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    f.desc = make_desc(kind, force_long);
    f.err = ($urandom % 16) == 0;
    f.gap_segs = gap;
    f.chan = 0;
    f.start_at = -1;
    return f;
  endfunction


  // Pack one channel's frames into input beats with at most MAX_SOF starts and ends each
  task automatic build_beats(int c);
    beat_t b = null;
    int seg = NUM_SEG;
    int starts = 0;
    int ends = 0;
    foreach (chan_frames[c][n]) begin
      frame_t f = frames[chan_frames[c][n]];
      int nseg = (f.len + 15) / 16;
      bit ends_here;
      // Leave idle segments before the frame when asked
      seg = seg + f.gap_segs;
      // Move the start to a given segment when asked
      if (f.start_at >= 0) seg = (seg <= f.start_at) ? f.start_at : NUM_SEG;
      ends_here = (seg < NUM_SEG) && (seg + nseg <= NUM_SEG);
      if (seg >= NUM_SEG || starts + 1 > MAX_SOF || (ends_here && ends + 1 > MAX_SOF)) begin
        if (f.start_at >= 0) seg = f.start_at;
        else if (seg >= NUM_SEG && f.gap_segs > 0) seg = (seg - NUM_SEG) % NUM_SEG;
        else seg = 0;
        b = new;
        b.valid = 1'b1;
        b.chan = 2'(c);
        chan_beats[c].push_back(b);
        starts = 0;
        ends   = 0;
      end
      for (int k = 0; k < nseg; k++) begin
        if (seg >= NUM_SEG) begin
          b = new;
          b.valid = 1'b1;
          b.chan = 2'(c);
          chan_beats[c].push_back(b);
          seg = 0;
          starts = 0;
          ends = 0;
        end
        for (int i = 0; i < 16; i++) begin
          if (16 * k + i < f.len) b.data[128*seg+8*i+:8] = f.data[16*k+i];
          else b.data[128*seg+8*i+:8] = 8'($urandom);
        end
        b.live[seg] = 1'b1;
        if (k == 0) begin
          b.sop[seg] = 1'b1;
          b.desc[starts*DESC_W+:DESC_W] = f.desc;
          b.sof_len[starts*7+:7] = 7'(f.len > 64 ? 64 : f.len);
          f.start_beat = chan_beats[c].size() - 1;
          starts++;
        end
        if (k == nseg - 1) begin
          b.eop[seg] = 1'b1;
          b.empty[4*seg+:4] = 4'(16 * nseg - f.len);
          b.err[seg] = f.err;
          f.end_beat = chan_beats[c].size() - 1;
          ends++;
        end
        seg++;
      end
    end
  endtask

  // Interleave the channels' beats in round robin, random order or runs
  // One channel can be held back for a number of other channels' beats after one of its own.
  task automatic interleave();
    int next[NUM_CHAN];
    int last = NUM_CHAN - 1;
    int run_left = 0;
    int held = 0;
    int c;
    int pick;
    int ready[$];
    foreach (next[i]) next[i] = 0;
    forever begin
      ready.delete();
      for (int i = 0; i < NUM_CHAN; i++) begin
        bit stopped;
        stopped = i == stop_chan && next[i] == stop_after && held < stop_slots;
        if (next[i] < chan_beats[i].size() && !stopped) ready.push_back(i);
      end
      if (ready.size() == 0) begin
        if (stop_chan >= 0 && held < stop_slots && next[stop_chan] < chan_beats[stop_chan].size()) begin
          held = stop_slots;
          continue;
        end
        break;
      end
      pick = ready[0];
      case (order)
        "rr": begin
          for (int k = 1; k <= NUM_CHAN; k++) begin
            c = (last + k) % NUM_CHAN;
            if (c inside {ready}) begin
              pick = c;
              break;
            end
          end
        end
        "runs": begin
          if (run_left > 0 && last inside {ready}) begin
            pick = last;
          end else begin
            pick = ready[$urandom%ready.size()];
            run_left = urange(1, 8);
          end
          run_left--;
        end
        default: pick = ready[$urandom%ready.size()];
      endcase
      if (stop_chan >= 0 && pick != stop_chan && next[stop_chan] == stop_after) held++;
      beats.push_back(chan_beats[pick][next[pick]]);
      next[pick]++;
      last = pick;
    end
  endtask

  // Expected secured frame, from the SecTAG rules
  function automatic frame_t secure(frame_t f);
    frame_t o = new;
    bit [DESC_W-1:0] d = f.desc;
    int tlen = d[`ORB_D_TAG_LONG] ? 16 : 8;
    int sl = (f.len - 12 < 48) ? f.len - 12 : 0;
    byte unsigned tag[16];
    o.id   = f.id;
    o.err  = f.err;
    o.desc = d;
    if (is_drop(d)) return o;
    if (!d[`ORB_D_GCM_EN]) begin
      o.len  = f.len;
      o.data = f.data;
      return o;
    end
    o.desc[`ORB_D_SL] = 6'(sl);
    tag[0] = 8'h88;
    tag[1] = 8'hE5;
    tag[2] = {
      1'b0,
      d[`ORB_D_ES],
      d[`ORB_D_TAG_LONG],
      d[`ORB_D_SCB],
      d[`ORB_D_CONF],
      d[`ORB_D_CONF],
      d[`ORB_D_AN]
    };
    tag[3] = 8'(sl);
    for (int i = 0; i < 4; i++) tag[4+i] = d[`ORB_D_PN] >> (24 - 8 * i);
    for (int i = 0; i < 8; i++) tag[8+i] = d[`ORB_D_SCI] >> (56 - 8 * i);
    o.len  = f.len + tlen + 16;
    o.data = new[o.len];
    for (int i = 0; i < 12; i++) o.data[i] = f.data[i];
    for (int i = 0; i < tlen; i++) o.data[12+i] = tag[i];
    for (int i = 12; i < f.len; i++) o.data[tlen+i] = f.data[i];
    for (int i = 0; i < 16; i++) o.data[f.len+tlen+i] = 8'h00;
    return o;
  endfunction


  // Drive the input beats, holding each until the buffer takes it
  int beat_index = 0;
  int in_count = 0;
  int start_ptr[NUM_CHAN];
  int end_ptr[NUM_CHAN];
  int accept_ids[NUM_CHAN][$];
  longint beat_cycle[$];
  bit drive_on = 1'b0;
  longint cycle = 0;

  task automatic present_next();
    beat_t b;
    if (beat_index < beats.size() && ($urandom % 100) >= bubble_pct) begin
      b = beats[beat_index];
      beat_index++;
      in_valid   <= 1'b1;
      in_data    <= b.data;
      in_sop     <= b.sop;
      in_eop     <= b.eop;
      in_empty   <= b.empty;
      in_err     <= b.err;
      in_live    <= b.live;
      in_desc    <= b.desc;
      in_chan    <= chan_en ? b.chan : 2'd0;
      in_sof_len <= chan_en ? b.sof_len : '0;
    end else begin
      in_valid <= 1'b0;
      in_live  <= '0;
      in_sop   <= '0;
      in_eop   <= '0;
      in_chan  <= 2'($urandom) & {2{chan_en}};
    end
  endtask

  always @(posedge clk) begin
    if (rst || !drive_on) begin
      in_valid   <= 1'b0;
      in_live    <= '0;
      in_sop     <= '0;
      in_eop     <= '0;
      in_chan    <= '0;
      in_sof_len <= '0;
    end else if (front_adv || !in_valid) begin
      if (in_valid && front_adv) begin
        int c;
        c = int'(in_chan);
        in_count++;
        beat_cycle.push_back(cycle);
        // Note when every start that leaves the framer was accepted
        for (int k = 0; k < NUM_SEG; k++) begin
          if (in_sop[k] && in_live[k]) begin
            frame_t f;
            f = frames[chan_frames[c][start_ptr[c]]];
            f.in_cycle = cycle;
            if (!is_drop(f.desc)) accept_ids[c].push_back(f.id);
            start_ptr[c]++;
          end
        end
      end
      present_next();
    end
  end

  always @(posedge clk) begin
    stall_adv <= rst ? 1'b0 : (($urandom % 100) >= stall_pct);
    m_ready   <= ($urandom % 100) >= stall_pct;
  end

  // Model tag of a frame, from its descriptor
  function automatic bit [127:0] model_tag(bit [DESC_W-1:0] d);
    bit [63:0] pn;
    bit [63:0] sci;
    pn  = 64'(d[`ORB_D_PN]);
    sci = 64'(d[`ORB_D_SCI]);
    return {pn ^ 64'hA5C3_0F96_5A3C_F069, sci ^ 64'h3C5A_96F0_C3A5_690F};
  endfunction

  // Tags of the framer's output beat by end slot, for the tail
  logic [DESC_W-1:0] open_desc[NUM_CHAN];

  always @(*) begin : model_tags
    int c;
    int s;
    int t;
    logic [DESC_W-1:0] d;
    c = int'(out_chan) % NUM_CHAN;
    d = open_desc[c];
    s = 0;
    t = 0;
    tail_tag = '0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (out_sop[k]) begin
        d = (s < MAX_SOF) ? out_desc[s*DESC_W+:DESC_W] : '0;
        s++;
      end
      if (out_dlast[k] && t < MAX_SOF) begin
        tail_tag[128*t+:128] = model_tag(d);
        t++;
      end
    end
  end

  // Tail output monitor, one open frame per channel, checking the inserted ICV
  frame_t mcur[NUM_CHAN];
  frame_t expect_tail[NUM_CHAN][$];
  int tail_frames = 0;
  int tail_recs = 0;
  int tail_rets = 0;
  int expect_rets = 0;

  always @(posedge clk) begin
    if (!rst && tail_on) begin
      tail_recs += $countones(m_rec_valid);
      tail_rets += $countones(m_ret_valid);
      if (m_valid && m_ready) begin
        int c;
        c = int'(m_chan);
        if (!chan_en && c != 0) fail("m_etx channel set in the base mode");
        if (c >= NUM_CHAN) begin
          fail($sformatf("m_etx channel %0d", c));
          c = 0;
        end
        for (int k = 0; k < NUM_SEG; k++) begin
          if (m_sop[k]) begin
            if (mcur[c] != null)
              fail($sformatf("m_etx start inside an open frame of channel %0d", c));
            mcur[c] = new;
            mcur[c].len = 0;
            mcur[c].data = new[0];
          end
          if (mcur[c] != null) begin
            int base;
            base = mcur[c].len;
            mcur[c].data = new[base + 16] (mcur[c].data);
            for (int i = 0; i < 16; i++) mcur[c].data[base+i] = m_data[128*k+8*i+:8];
            mcur[c].len = base + 16;
            if (m_eop[k]) begin
              frame_t e;
              mcur[c].len = base + 16 - int'(m_empty[4*k+:4]);
              if (expect_tail[c].size() == 0) begin
                fail($sformatf("m_etx frame on channel %0d with none expected", c));
              end else begin
                e = expect_tail[c].pop_front();
                if (mcur[c].len != e.len) begin
                  fail($sformatf(
                       "m_etx channel %0d frame %0d length %0d, expected %0d",
                       c,
                       e.id,
                       mcur[c].len,
                       e.len
                       ));
                end else begin
                  for (int i = 0; i < e.len; i++) begin
                    if (mcur[c].data[i] !== e.data[i]) begin
                      fail($sformatf(
                           "m_etx channel %0d frame %0d byte %0d is %02x, expected %02x",
                           c,
                           e.id,
                           i,
                           mcur[c].data[i],
                           e.data[i]
                           ));
                      break;
                    end
                  end
                end
                if (m_err[k] !== e.err) fail($sformatf("m_etx frame %0d err %0d", e.id, m_err[k]));
              end
              tail_frames++;
              mcur[c] = null;
            end
          end else if (m_eop[k] || m_err[k]) begin
            fail("m_etx flags on an idle segment");
          end
        end
      end
    end
  end

  // Output monitor and scoreboard, one open frame per channel
  frame_t cur[NUM_CHAN];
  int cur_dlast[NUM_CHAN];
  int got_frames = 0;
  int got_drops = 0;
  int lat_min = 1 << 30;
  int lat_max = 0;
  longint meas_cycles = 0;
  longint meas_segs = 0;
  longint meas_beats_partial = 0;
  int first_meas_frame;
  int last_meas_frame;
  int total_out;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic finish_frame(int c, bit [REC_W-1:0] rec, bit ret);
    frame_t e;
    frame_t o;
    int icv_lo;
    o = cur[c];
    if (expect_out[c].size() == 0) begin
      fail($sformatf("output frame on channel %0d with none expected", c));
      return;
    end
    e = expect_out[c].pop_front();
    frames[e.id].last_out = cycle;
    if (o.len != e.len) begin
      fail($sformatf("channel %0d frame %0d length %0d, expected %0d", c, e.id, o.len, e.len));
    end else begin
      icv_lo = e.desc[`ORB_D_GCM_EN] ? e.len - 16 : e.len;
      for (int i = 0; i < icv_lo; i++) begin
        if (o.data[i] !== e.data[i]) begin
          fail($sformatf(
               "channel %0d frame %0d byte %0d is %02x, expected %02x",
               c,
               e.id,
               i,
               o.data[i],
               e.data[i]
               ));
          break;
        end
      end
    end
    if (o.desc !== e.desc)
      fail($sformatf("frame %0d descriptor %h, expected %h", e.id, o.desc, e.desc));
    if (o.err !== e.err) fail($sformatf("frame %0d err %0d, expected %0d", e.id, o.err, e.err));
    if (e.desc[`ORB_D_GCM_EN]) begin
      if (cur_dlast[c] != e.len - 17)
        fail($sformatf("frame %0d dlast at %0d, expected %0d", e.id, cur_dlast[c], e.len - 17));
    end else if (cur_dlast[c] != -1) begin
      fail($sformatf("frame %0d has dlast without GCM", e.id));
    end
    if (rec[`ORB_REC_OUTCOME] !== e.desc[`ORB_D_OUTCOME] || rec[`ORB_REC_SECY] !== e.desc[`ORB_D_SECY] ||
        rec[`ORB_REC_SA] !== e.desc[`ORB_D_SA] || rec[`ORB_REC_SC] !== e.desc[`ORB_D_SC] ||
        rec[`ORB_REC_OCTETS] !== 14'(frames[e.id].len - 12)) begin
      fail($sformatf("frame %0d record %h", e.id, rec));
    end
    if (ret !== e.desc[`ORB_D_GCM_EN]) fail($sformatf("frame %0d retire flag %0d", e.id, ret));
    got_frames++;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst && drop_valid != '0) begin
      for (int s = 0; s < MAX_SOF; s++) begin
        if (drop_valid[s]) begin
          bit [REC_W-1:0] r;
          r = drop_rec[s*REC_W+:REC_W];
          if (expect_drop.size() == 0) fail("drop record with none expected");
          else begin
            frame_t e;
            e = expect_drop.pop_front();
            if (r[`ORB_REC_OUTCOME] !== e.desc[`ORB_D_OUTCOME] || r[`ORB_REC_SA] !== e.desc[`ORB_D_SA] ||
                r[`ORB_REC_SECY] !== e.desc[`ORB_D_SECY] || r[`ORB_REC_OCTETS] !== 14'(e.len - 12)) begin
              fail($sformatf("drop record of frame %0d is %h", e.id, r));
            end
            got_drops++;
          end
        end
      end
    end
    if (!rst && back_adv) begin
      int starts;
      int ends;
      int lasts;
      int used;
      int c;
      starts = 0;
      ends   = 0;
      lasts  = 0;
      used   = 0;
      c      = int'(out_chan);
      if (measure && got_frames >= first_meas_frame && got_frames < last_meas_frame) begin
        meas_cycles++;
      end
      if (out_valid && !chan_en && out_chan != 0) fail("channel set in the base mode");
      if (out_valid && c >= NUM_CHAN) begin
        fail($sformatf("output channel %0d", c));
        c = 0;
      end
      if (out_valid) begin
        for (int k = 0; k < NUM_SEG; k++) begin
          if (out_sop[k]) begin
            if (cur[c] != null) fail($sformatf("start inside an open frame of channel %0d", c));
            if (accept_ids[c].size() != 0) begin
              int lat;
              frame_t f;
              f = frames[accept_ids[c].pop_front()];
              f.first_out = cycle;
              lat = int'(cycle - f.in_cycle);
              if (lat < lat_min) lat_min = lat;
              if (lat > lat_max) lat_max = lat;
              if (lat_bound > 0 && lat > lat_bound) begin
                fail($sformatf("channel %0d frame %0d first segment after %0d cycles", c, f.id, lat
                     ));
              end
            end
            cur[c] = new;
            cur[c].len = 0;
            cur[c].data = new[0];
            cur[c].desc = starts < MAX_SOF ? out_desc[starts*DESC_W+:DESC_W] : '0;
            open_desc[c] <= cur[c].desc;
            cur[c].err   = 1'b0;
            cur_dlast[c] = -1;
            starts++;
          end
          if (cur[c] != null) begin
            int base;
            base = cur[c].len;
            used++;
            cur[c].data = new[base + 16] (cur[c].data);
            for (int i = 0; i < 16; i++) cur[c].data[base+i] = out_data[128*k+8*i+:8];
            cur[c].len = base + 16;
            if (out_dlast[k]) begin
              if (cur_dlast[c] != -1) fail("second dlast in a frame");
              cur_dlast[c] = base + int'(out_dlast_pos[4*k+:4]);
              lasts++;
            end
            if (out_eop[k]) begin
              cur[c].len = base + 16 - int'(out_empty[4*k+:4]);
              cur[c].err = out_err[k];
              finish_frame(c, ends < MAX_SOF ? out_rec[ends*REC_W+:REC_W] : '0,
                           ends < MAX_SOF ? out_ret[ends] : 1'b0);
              ends++;
              cur[c] = null;
            end
          end else if (out_eop[k] || out_dlast[k] || out_err[k]) begin
            fail("flags on an idle segment");
          end
        end
        if (starts > MAX_SOF || ends > MAX_SOF || lasts > MAX_SOF) begin
          fail($sformatf("beat with %0d starts, %0d ends, %0d dlast", starts, ends, lasts));
        end
      end
      if (measure && got_frames >= first_meas_frame && got_frames < last_meas_frame) begin
        meas_segs += used;
        if (used < NUM_SEG) meas_beats_partial++;
      end
    end
  end

  // Frame mixes per test
  task automatic generate_frames();
    int kind;
    int len;
    int gap;
    int start_at;
    string base;
    base = chan_en ? test_name.substr(5, test_name.len() - 1) : test_name;
    for (int n = 0; n < num_frames; n++) begin
      frame_t f;
      gap = 0;
      start_at = -1;
      kind = urange(0, 9) < 6 ? 0 : (urange(0, 1) == 0 ? 1 : 2);
      case (base)
        "sl_every_start": begin
          len  = urange(14, 66);
          gap  = urange(0, NUM_SEG - 1);
          kind = urange(0, 9) < 8 ? 0 : 1;
        end
        "sl_next": begin
          len = urange(14, 66);
          start_at = urange(NUM_SEG - 3, NUM_SEG - 1);
          kind = urange(0, 9) < 8 ? 0 : 1;
        end
        "last_seg": begin
          len = urange(0, 1) == 0 ? urange(14, 100) : urange(100, 400);
          start_at = NUM_SEG - 1;
        end
        "runt_burst": len = urange(14, 48);
        "fixed_65": begin
          len  = 65;
          kind = 0;
        end
        "fixed_1518": begin
          len  = 1518;
          kind = 0;
        end
        "sat_64": begin
          len  = 64;
          kind = 0;
        end
        "sat_65": begin
          len  = 65;
          kind = 0;
        end
        "sat_1518": begin
          len  = 1518;
          kind = 0;
        end
        "sat_9216": begin
          len  = 9216;
          kind = 0;
        end
        "sat_mix": begin
          len  = urange(0, 3) == 0 ? urange(1000, 9216) : urange(64, 600);
          kind = 0;
        end
        "stop", "stop_rest": begin
          len  = urange(0, 3) == 0 ? urange(300, 1600) : urange(60, 200);
          kind = urange(0, 9) < 8 ? 0 : 1;
        end
        default: begin
          len = urange(0, 9) == 0 ? urange(600, 2000) : urange(14, 300);
          gap = urange(0, 7) == 0 ? urange(1, NUM_SEG) : 0;
        end
      endcase
      f = make_frame(len, kind, -1, gap);
      f.start_at = start_at;
      f.chan = chan_en ? n % NUM_CHAN : 0;
      frames.push_back(f);
      chan_frames[f.chan].push_back(f.id);
    end
  endtask

  // Choose the beat after which the stopped channel holds
  // By default the beat ends inside a frame that starts in it, so that the carry holds a frame's
  // first segment. With rest set the beat holds only the end of a frame and no start, so that
  // the carry holds only the rest of a frame.
  function automatic int stop_point(int c, bit rest);
    for (int i = 8; i < chan_beats[c].size(); i++) begin
      beat_t b;
      b = chan_beats[c][i];
      if (!rest && b.live[NUM_SEG-1] && !b.eop[NUM_SEG-1] && b.sop != '0) return i + 1;
      if (rest && b.sop == '0 && b.eop != '0) return i + 1;
    end
    return chan_beats[c].size() / 2;
  endfunction

  // Check that the stopped channel's carry left within its waits
  task automatic check_stop();
    longint stop_cycle;
    int stop_beat;
    int checked;
    checked   = 0;
    stop_beat = -1;
    for (int i = 0, seen = 0; i < beats.size(); i++) begin
      if (beats[i].chan == stop_chan) begin
        seen++;
        if (seen == stop_after) stop_beat = i;
      end
    end
    if (stop_beat < 0 || stop_beat >= beat_cycle.size()) begin
      fail("stop beat never accepted");
      return;
    end
    stop_cycle = beat_cycle[stop_beat];
    foreach (chan_frames[stop_chan][n]) begin
      frame_t f;
      f = frames[chan_frames[stop_chan][n]];
      if (is_drop(f.desc)) continue;
      if (f.end_beat < stop_after && f.last_out > stop_cycle + REST_BOUND) begin
        fail($sformatf(
             "stopped channel's frame %0d ended %0d cycles after the stop",
             f.id,
             f.last_out - stop_cycle
             ));
      end
      if (f.start_beat < stop_after && f.end_beat >= stop_after) begin
        checked++;
        $display("etx framer: open frame %0d of the stopped channel out %0d cycles after the stop",
                 f.id, f.first_out - stop_cycle);
        if (f.first_out > stop_cycle + FIRST_BOUND) begin
          fail($sformatf(
               "stopped channel's open frame %0d started %0d cycles after the stop",
               f.id,
               f.first_out - stop_cycle
               ));
        end
      end
      if (f.end_beat == stop_after - 1) begin
        checked++;
        $display(
            "etx framer: last ended frame %0d of the stopped channel out %0d cycles after the stop",
            f.id, f.last_out - stop_cycle);
      end
    end
    if (checked < (stop_rest ? 1 : 2)) fail("stop point without the frames it was chosen for");
  endtask

  initial begin
    frame_t e;
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_mix";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "framer_default";
    if (!$value$plusargs("order=%s", order)) order = "rr";
    tail_on = $test$plusargs("tail");
    void'($urandom(hash_name(seed_name)));
    chan_en = NUM_CHAN > 1 && test_name.substr(0, 4) == "chan_";
    $display("etx framer: build NUM_SEG=%0d MAX_SOF=%0d test %s seed %s", NUM_SEG, MAX_SOF,
             test_name, seed_name);
    if (chan_en) $display("etx framer: channelized, %0d channels in %s order", NUM_CHAN, order);
    if (tail_on) $display("etx framer: ICV tail behind the framer, model tags");
    measure = test_name.substr(chan_en ? 5 : 0, chan_en ? 8 : 3) == "sat_";
    num_frames = 3000;
    bubble_pct = 10;
    stall_pct = 20;
    stop_chan = -1;
    stop_after = 0;
    stop_slots = 0;
    lat_bound = 0;
    if (measure || test_name.substr(0, 5) == "fixed_") begin
      bubble_pct = 0;
      stall_pct  = 0;
    end
    if (chan_en && (measure || test_name inside {"chan_last_seg", "chan_sl_next", "chan_stop",
                                                 "chan_stop_rest"})) begin
      bubble_pct = 0;
      stall_pct  = 0;
      lat_bound  = FIRST_BOUND;
    end
    if (test_name == "sat_9216" || test_name == "chan_sat_9216") num_frames = 120;
    else if (test_name == "chan_sat_1518") num_frames = 1200;
    else if (test_name == "sat_1518" || test_name == "fixed_1518") num_frames = 600;
    else if (test_name == "sat_mix" || test_name == "chan_sat_mix") num_frames = 600;
    generate_frames();
    for (int c = 0; c < NUM_CHAN; c++) build_beats(c);
    if (test_name inside {"chan_stop", "chan_stop_rest"}) begin
      stop_rest  = test_name == "chan_stop_rest";
      stop_chan  = 0;
      stop_after = stop_point(0, stop_rest);
      stop_slots = 2000;
    end
    interleave();

    // Expected outputs per channel, and drops in the order their ends arrive
    foreach (frames[n]) begin
      e = secure(frames[n]);
      if (!is_drop(frames[n].desc)) begin
        expect_out[frames[n].chan].push_back(e);
        e = secure(frames[n]);
        if (e.desc[`ORB_D_GCM_EN]) begin
          bit [127:0] tag;
          tag = model_tag(e.desc);
          for (int i = 0; i < 16; i++) e.data[e.len-16+i] = tag[127-8*i-:8];
          expect_rets++;
        end
        expect_tail[frames[n].chan].push_back(e);
      end
    end
    foreach (beats[i]) begin
      int c;
      c = beats[i].chan;
      for (int k = 0; k < NUM_SEG; k++) begin
        if (beats[i].live[k] && beats[i].eop[k]) begin
          frame_t f;
          f = frames[chan_frames[c][end_ptr[c]]];
          end_ptr[c]++;
          if (is_drop(f.desc)) begin
            e = secure(f);
            e.len = f.len;
            expect_drop.push_back(e);
          end
        end
      end
    end
    total_out = 0;
    foreach (expect_out[c]) total_out += expect_out[c].size();
    first_meas_frame = total_out / 10;
    last_meas_frame  = total_out - total_out / 10;
    $display("etx framer: %0d frames in %0d input beats, %0d to leave, %0d to drop", frames.size(),
             beats.size(), total_out, expect_drop.size());
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    drive_on <= 1'b1;
    limit = 64 * beats.size() + 20000;
    while (cycle < limit && (got_frames < total_out || expect_drop.size() != 0 ||
                             (tail_on && tail_frames < total_out)) && errors < 10) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("etx framer: cycle %0d, %0d frames out, %0d dropped", cycle, got_frames,
                 got_drops);
      end
    end
    repeat (20) @(posedge clk);
    if (got_frames < total_out || expect_drop.size() != 0) begin
      fail($sformatf(
           "watchdog: %0d frames and %0d drops still expected after %0d cycles",
           total_out - got_frames,
           expect_drop.size(),
           cycle
           ));
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (cur[c] != null) fail($sformatf("channel %0d has a frame open at the end", c));
    end
    if (stop_chan >= 0) check_stop();
    if (tail_on) begin
      $display("etx framer: tail passed %0d frames, %0d records, %0d retirements", tail_frames,
               tail_recs, tail_rets);
      if (tail_frames != total_out || tail_recs != total_out || tail_rets != expect_rets) begin
        fail($sformatf(
             "tail gave %0d frames, %0d records and %0d retirements, expected %0d, %0d, %0d",
             tail_frames,
             tail_recs,
             tail_rets,
             total_out,
             total_out,
             expect_rets
             ));
      end
    end
    $display("etx framer: %0d frames out, %0d dropped, %0d input beats taken", got_frames,
             got_drops, in_count);
    $display("etx framer: first-segment latency %0d to %0d cycles", lat_min, lat_max);
    if (measure) begin
      real use_ratio;
      use_ratio = real'(meas_segs) / (real'(meas_cycles) * NUM_SEG);
      $display(
          "etx framer: output segment use %0.2f%% over %0d cycles, %0d beats not full, loss %0.2f%%",
          100.0 * use_ratio, meas_cycles, meas_beats_partial, 100.0 * (1.0 - use_ratio));
      if (1.0 - use_ratio > 0.02) fail("output loss above 2%");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
