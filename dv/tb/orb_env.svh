// Engine environment and scoreboard

typedef enum {
  IRX_GOOD,
  IRX_BAD_ICV,
  IRX_LATE,
  IRX_UNKNOWN_SCI,
  IRX_UNTAGGED,
  IRX_EAPOL,
  IRX_V_BIT,
  IRX_ES_SC,
  IRX_SC_SCB,
  IRX_SL_WRONG,
  IRX_SL_HIGH,
  IRX_PN_ZERO,
  IRX_NO_SA,
  IRX_IN_ERR,
  IRX_SHORT,
  IRX_KIND_COUNT
} irx_kind_t;

class orb_env extends orb_stream_hook;
  string name;
  string test_name;
  int num_seg;
  int max_sof;
  int num_secy;
  int num_rxsc;
  int num_rule;

  virtual orb_sys_if sys;
  orb_stream_source etx_source;
  orb_stream_source irx_source;
  orb_stream_sink etx_sink;
  orb_stream_sink irx_sink;
  orb_axil_master axil;
  orb_host host;
  orb_secy_model model;
  orb_secy_model base_model;
  orb_chan_model chan_model;
  orb_stream_hook partner;

  // Channelized mode in effect, with its number of channels
  bit chan_mode;
  int num_chan;

  // Scoreboard queues per channel, with the input frame of each expected result
  orb_result etx_expected[NUM_CHAN][$];
  orb_frame etx_in_frames[NUM_CHAN][$];
  orb_result irx_expected[NUM_CHAN][$];
  orb_frame irx_in_frames[NUM_CHAN][$];
  int errors;
  int etx_in;
  int etx_out;
  int irx_in;
  int irx_out;
  int etx_drops;
  int irx_discards;
  int irx_err_compared;
  int irx_err_outcomes[16];
  int etx_err_compared;
  int cuts_sent;
  int irx_cuts_sent;
  bit irx_log;
  longint irx_log_in[$];
  longint irx_log_out[$];
  bit etx_log;
  int etx_log_sc[$];
  longint etx_log_in[$];
  longint etx_log_out[$];
  int an_switch_hits[3];
  int latency_max[2];
  int latency_limit_hits[2];
  int latency_chan_max[2][NUM_CHAN];
  longint last_progress;
  int dump_fd;

  // Configuration as programmed, seen from the peer
  policy_t secy_cfg[MAX_SECY];
  rxsc_t rxsc_cfg[MAX_RXSC];
  port_t port_cfg;
  port_t chan_port[NUM_CHAN];
  bit [1:0] tx_an[MAX_SECY];
  sa_t tx_keys[4*MAX_SECY];
  sa_t rx_keys[4*MAX_RXSC];
  bit rx_installed[4*MAX_RXSC];
  bit [63:0] peer_pn[4*MAX_RXSC];
  bit [47:0] da_pool[64];
  bit [47:0] sa_pool[64];

  orb_coverage cov;

  function new(string name, int num_seg, int max_sof, int num_secy, int num_rxsc, int num_rule,
               virtual orb_sys_if sys, virtual orb_stream_if s_etx, virtual orb_stream_if m_etx,
               virtual orb_stream_if s_irx, virtual orb_stream_if m_irx,
               virtual orb_axil_if axil_if);
    this.name = name;
    this.num_seg = num_seg;
    this.max_sof = max_sof;
    this.num_secy = num_secy;
    this.num_rxsc = num_rxsc;
    this.num_rule = num_rule;
    this.sys = sys;
    etx_source = new("s_etx", s_etx, num_seg);
    irx_source = new("s_irx", s_irx, num_seg);
    etx_sink = new("m_etx", m_etx, num_seg);
    irx_sink = new("m_irx", m_irx, num_seg);
    etx_source.hook = this;
    irx_source.hook = this;
    etx_sink.hook = this;
    irx_sink.hook = this;
    irx_sink.reject_idle_beats = 1;
    irx_source.sl_far_wait = num_seg == 2;
    axil = new(axil_if);
    base_model = new(name, num_secy, num_rxsc, num_rule);
    chan_model = new(name, num_secy, num_rxsc, num_rule);
    model = base_model;
    chan_mode = 0;
    num_chan = 1;
    host = new(name, axil, sys, model);
    host.outputs[0] = m_etx;
    host.outputs[1] = m_irx;
    cov = new();
    host.cov = cov;
    errors = 0;
    dump_fd = 0;
    feeding = 0;
    for (int i = 0; i < 64; i++) begin
      da_pool[i] = {8'h02, 8'(i), 32'($urandom)};
      sa_pool[i] = {8'h0A, 8'(i), 32'($urandom)};
    end
    forget_config();
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 30) $display("[%0d] %s: FAIL %s", sys.cb.cycle, name, text);
  endfunction

  // Take the model, agents and scoreboard of one mode; the engine takes it at its next reset
  function void set_mode(bit chan);
    chan_mode = chan;
    num_chan = chan ? NUM_CHAN : 1;
    model = chan ? chan_model : base_model;
    model.reset();
    host.model = model;
    axil.model = model;
    etx_source.num_chan = num_chan;
    irx_source.num_chan = num_chan;
    etx_sink.num_chan = num_chan;
    irx_sink.num_chan = num_chan;
    etx_source.release_on_64 = 1;

    // A beat of the channelized mode holds at most MAX_SOF starts
    etx_source.max_starts = chan ? max_sof : 0;
    irx_source.max_starts = chan ? max_sof : 0;
    etx_source.select(0);
    irx_source.select(0);
    host.chan_mode = chan;
  endfunction

  function int etx_outstanding();
    int total = 0;
    foreach (etx_expected[c]) total += etx_expected[c].size();
    return total;
  endfunction

  function int irx_outstanding();
    int total = 0;
    foreach (irx_expected[c]) total += irx_expected[c].size();
    return total;
  endfunction

  function void forget_frames();
    foreach (etx_expected[c]) begin
      etx_expected[c].delete();
      etx_in_frames[c].delete();
      irx_expected[c].delete();
      irx_in_frames[c].delete();
    end
  endfunction

  // Receive SC that mirrors a SecY: the same index, or the same place in the channel's part
  function int sc_of_secy(int secy_index);
    if (!chan_mode) return secy_index;
    return PART_RXSC * (secy_index / PART_SECY) + secy_index % PART_SECY;
  endfunction

  function int chan_of_secy(int secy_index);
    return chan_mode ? secy_index / PART_SECY : 0;
  endfunction

  function int chan_of_sc(int sc);
    return chan_mode ? sc / PART_RXSC : 0;
  endfunction

  // SecY whose policy the frames of a receive SC use, within the SC's part
  function int sc_secy(int sc);
    if (!chan_mode) return rxsc_cfg[sc].secy;
    return PART_SECY * chan_of_sc(sc) + rxsc_cfg[sc].secy % PART_SECY;
  endfunction

  // Port settings that a frame of a channel uses
  function port_t port_of(int chan);
    return chan_mode ? chan_port[chan] : port_cfg;
  endfunction

  function void forget_config();
    foreach (chan_port[c]) chan_port[c] = '{default: 0};
    foreach (secy_cfg[i]) secy_cfg[i] = '{default: 0};
    foreach (rxsc_cfg[i]) rxsc_cfg[i] = '{default: 0};
    foreach (tx_an[i]) tx_an[i] = 0;
    foreach (rx_installed[i]) rx_installed[i] = 0;
    foreach (peer_pn[i]) peer_pn[i] = 1;
    port_cfg = '{default: 0};
  endfunction

  // Start the agents
  task start(bit with_irx_source = 1);
    fork
      etx_source.run();
      etx_sink.run();
      irx_sink.run();
    join_none
    if (with_irx_source) fork
      irx_source.run();
    join_none
    fork
      track_in_flight();
      model_inputs();
    join_none
  endtask

  // Frames accepted and not yet out, seen by the commit cover point
  task track_in_flight();
    forever begin
      @(sys.cb);
      cov.in_flight = etx_outstanding() + irx_outstanding();
    end
  endtask

  virtual function void beat_event(string stream, int starts, int ends);
    case (stream)
      "s_etx": cov.beat(0, starts, ends);
      "m_etx": cov.beat(1, starts, ends);
      "s_irx": cov.beat(2, starts, ends);
      "m_irx": cov.beat(3, starts, ends);
      default: ;
    endcase
  endfunction

  virtual function void chan_beat_event(string stream, int chan, int order, bit [7:0] sop, bit [7:0] eop,
                                        longint cycle);
    if (chan_mode) cov.chan_beat(stream == "s_irx", chan, order, sop, eop, cycle);
  endfunction

  // Input frames wait one cycle for the model, so that a change the host schedules in the
  // cycle a frame is accepted is in place whichever process runs first
  orb_frame deferred_frames[$];
  string deferred_streams[$];

  task model_inputs();
    forever begin
      @(sys.cb);
      while (deferred_frames.size() > 0 && deferred_frames[0].start_cycle < sys.cb.cycle)
        take_frame(deferred_streams.pop_front(), deferred_frames.pop_front());
    end
  endtask

  // Scoreboard entry for every stream
  virtual function void frame_event(string stream, orb_frame frame);
    last_progress = sys.cb.cycle;
    if (stream == "s_etx" || stream == "s_irx") begin
      deferred_frames.push_back(frame);
      deferred_streams.push_back(stream);
    end else take_frame(stream, frame);
  endfunction

  function void take_frame(string stream, orb_frame frame);
    orb_result res;
    case (stream)
      "s_etx": begin
        res = model.egress(frame);
        etx_in++;
        cover_egress(res, frame);
        cover_egress_corners(res, frame);
        cover_input_an_switch(0, res, frame);
        if (res.drop) etx_drops++;
        else begin
          etx_expected[frame.chan].push_back(res);
          etx_in_frames[frame.chan].push_back(frame);
        end
        if (partner != null && (res.outcome == `ORB_ETX_PROTECTED || res.outcome == `ORB_ETX_ENCRYPTED))
          partner.frame_event("plain", frame);
      end
      "s_irx": begin
        res = model.ingress(frame);
        res.note = frame.hex(32);
        irx_in++;
        if (frame.cut) irx_cuts_sent++;
        cov.ingress(res.outcome, model.secy_policy(res.secy).suite, frame.start_seg, frame.err,
                    model.secy_policy(res.secy).validate);
        if (res.xpn_wrap && (res.outcome == `ORB_IRX_OK || res.outcome == `ORB_IRX_DELAYED)) cov.hit(0);
        if (res.outcome == `ORB_IRX_OK && frame.data.size() > 15 && frame.data[15] != 0) cov.hit(4);
        cover_input_an_switch(1, res, frame);
        irx_expected[frame.chan].push_back(res);
        irx_in_frames[frame.chan].push_back(frame);
      end
      "m_etx": begin
        orb_frame in_frame;
        longint in_cycle;
        etx_out++;
        if (etx_expected[frame.chan].size() == 0) begin
          fail($sformatf("m_etx: extra frame of %0d bytes on channel %0d: %s", frame.data.size(),
                         frame.chan, frame.hex()));
          return;
        end
        res = etx_expected[frame.chan].pop_front();
        in_frame = etx_in_frames[frame.chan].pop_front();
        in_cycle = in_frame.start_cycle;
        in_frame.out_cycle = frame.start_cycle;
        if (etx_log) begin
          etx_log_sc.push_back(res.sc);
          etx_log_in.push_back(in_cycle);
          etx_log_out.push_back(frame.end_cycle);
        end
        note_latency(0, frame.chan, frame.start_cycle - latency_base(in_frame, 0));
        if (frame.start_cycle - latency_base(in_frame, 0) > 96 && latency_limit_hits[0] <= 3)
          $display("[%0d] %s: m_etx frame of channel %0d over the latency limit: first segment in %0d, proceeds %0d, out %0d, %0d bytes",
                   frame.start_cycle, test_name, frame.chan, in_frame.start_cycle, in_frame.release_cycle,
                   frame.start_cycle, in_frame.data.size());
        if (res.err && res.undefined.size() == 0) etx_err_compared++;
        if (frame.err != res.err || !defined_bytes_match(res, frame.data))
          fail($sformatf("m_etx frame %0d accepted in cycle %0d (outcome %0d, SA %0d, PN %0h): expected %0d bytes err %0d %s, seen %0d bytes err %0d %s",
                         etx_out - 1, in_cycle, res.outcome, res.sa, res.pn, res.data.size(), res.err,
                         hex_diff(res.data, frame.data), frame.data.size(), frame.err,
                         hex_diff(frame.data, res.data)));
        cover_an_switch(res, frame);
        if (partner != null) partner.frame_event("link", frame);
        if (dump_fd != 0) dump_frame(res, frame);
      end
      "m_irx": begin
        orb_frame in_frame;
        int in_seg;
        longint in_cycle;
        irx_out++;
        if (irx_expected[frame.chan].size() == 0) begin
          fail($sformatf("m_irx: extra frame of %0d bytes on channel %0d: %s", frame.data.size(),
                         frame.chan, frame.hex()));
          return;
        end
        res = irx_expected[frame.chan].pop_front();
        in_frame = irx_in_frames[frame.chan].pop_front();
        in_seg = in_frame.start_seg;
        in_cycle = in_frame.start_cycle;
        in_frame.out_cycle = frame.start_cycle;
        if (irx_log) begin
          irx_log_in.push_back(in_cycle);
          irx_log_out.push_back(frame.end_cycle);
        end
        note_latency(1, frame.chan, frame.start_cycle - latency_base(in_frame, 1));
        if (frame.start_cycle - latency_base(in_frame, 1) > 96 && latency_limit_hits[1] <= 3)
          $display("[%0d] %s: m_irx frame of channel %0d over the latency limit: first segment in %0d, proceeds %0d, out %0d, %0d bytes",
                   frame.start_cycle, test_name, frame.chan, in_frame.start_cycle, in_frame.release_cycle,
                   frame.start_cycle, in_frame.data.size());
        if (res.discard) irx_discards++;
        if (frame.start_seg != in_seg)
          fail($sformatf("m_irx frame %0d starts in segment %0d, arrived in %0d", irx_out - 1,
                         frame.start_seg, in_seg));

        // Compare every passed frame in full, also one that carries an input err. A frame cut by a
        // sop has undefined length and content, like a discarded one.
        if (frame.err != res.err)
          fail($sformatf("m_irx frame %0d accepted in cycle %0d (outcome %0d, SC %0d, SA %0d, PN %0h): expected err %0d, seen err %0d (%0d bytes, input %s)",
                         irx_out - 1, in_cycle, res.outcome, res.sc, res.sa, res.pn, res.err, frame.err,
                         frame.data.size(), res.note));
        else if (!res.discard && !in_frame.cut) begin
          if (res.err) begin
            irx_err_compared++;
            irx_err_outcomes[res.outcome]++;
          end
          if (frame.data != res.data)
            fail($sformatf("m_irx frame %0d accepted in cycle %0d (outcome %0d, SC %0d, SA %0d, PN %0h): expected %0d bytes err %0d %s, seen %0d bytes err %0d %s",
                           irx_out - 1, in_cycle, res.outcome, res.sc, res.sa, res.pn, res.data.size(),
                           res.err, hex_diff(res.data, frame.data), frame.data.size(), frame.err,
                           hex_diff(frame.data, res.data)));
        end
        if (partner != null) partner.frame_event("peer_plain", frame);
      end
      default: ;
    endcase
  endfunction

  // Write an egress frame with the SecTAG fields the model expects
  function void dump_frame(orb_result res, orb_frame frame);
    policy_t policy;
    int secure_len;
    string line;
    if (res.outcome != `ORB_ETX_PROTECTED && res.outcome != `ORB_ETX_ENCRYPTED) return;
    policy = model.secy_policy(res.secy);
    secure_len = res.data.size() - (policy.include_sci ? 44 : 36);
    line = $sformatf("an=%0d pn=%0d sc=%0d es=%0d scb=%0d e=%0d c=%0d sl=%0d sci=%016x frame=",
                     res.sa % 4, res.pn[31:0], policy.include_sci,
                     policy.use_es && !policy.include_sci, policy.use_scb && !policy.include_sci,
                     policy.conf, policy.conf, secure_len < 48 ? secure_len : 0, policy.sci);
    foreach (frame.data[i]) line = {line, $sformatf("%02x", frame.data[i])};
    $fdisplay(dump_fd, "%s", line);
  endfunction

  // Compare lengths and every byte whose value the model defines
  function bit defined_bytes_match(orb_result res, const ref bytes_t seen);
    bytes_t expected;
    bytes_t compared;
    if (res.undefined.size() == 0) return seen == res.data;
    if (seen.size() != res.data.size()) return 0;
    expected = res.data;
    compared = seen;
    foreach (res.undefined[i]) begin
      expected[res.undefined[i]] = 0;
      compared[res.undefined[i]] = 0;
    end
    return compared == expected;
  endfunction

  // Show a frame from its first byte that differs
  function string hex_diff(const ref bytes_t shown, const ref bytes_t other);
    int first = 0;
    string text;
    while (first < shown.size() && first < other.size() && shown[first] == other[first]) first++;
    text = $sformatf("[from byte %0d] ", first);
    for (int i = first; i < shown.size() && i < first + 24; i++) text = {text, $sformatf("%02x", shown[i])};
    return text;
  endfunction

  // Cycle from which a frame's first-segment latency counts. The channelized mode counts from the
  // beat that lets the frame's first beat proceed. The base mode counts from the first segment,
  // except on ingress when the beat that the first beat waits for came after an idle input, or
  // when that beat is the one after the next.
  function longint latency_base(orb_frame frame, int direction);
    if (frame.release_cycle < 0) return frame.start_cycle;
    if (chan_mode) return frame.release_cycle;
    if (direction == 1 && frame.release_cycle > frame.start_cycle + 1) return frame.release_cycle;
    return frame.start_cycle;
  endfunction

  function void note_latency(int direction, int chan, longint cycles);
    if (cycles > latency_max[direction]) latency_max[direction] = int'(cycles);
    if (cycles > latency_chan_max[direction][chan]) latency_chan_max[direction][chan] = int'(cycles);
    if (cycles > 96) latency_limit_hits[direction]++;
  endfunction

  function void clear_latency();
    latency_max = '{0, 0};
    latency_limit_hits = '{0, 0};
    foreach (latency_chan_max[d, c]) latency_chan_max[d][c] = 0;
  endfunction

  // Egress outcomes, AN switches inside one beat, exhaustion in flight, cut frames
  orb_result last_etx_res;
  longint last_etx_cycle;

  function void cover_egress_corners(orb_result res, orb_frame frame);
    bit secured = res.outcome == `ORB_ETX_PROTECTED || res.outcome == `ORB_ETX_ENCRYPTED;
    cov.egress_outcome(res.outcome);
    if (frame.cut) begin
      cov.hit(5);
      cuts_sent++;
    end
    if (res.outcome == `ORB_ETX_DROP_EXHAUSTED)
      foreach (etx_expected[frame.chan][i]) if (etx_expected[frame.chan][i].sa == res.sa) cov.hit(2);
    if (secured) begin
      policy_t policy = model.secy_policy(res.secy);
      if (policy.conf && policy.offset == `ORB_OFS_50 && frame.data.size() - 12 < 50) cov.hit(3);
    end
  endfunction

  // Two frames of one SecY on different ANs in one m_etx beat, the earlier ending where the later starts
  function void cover_an_switch(orb_result res, orb_frame frame);
    bit secured = res.outcome == `ORB_ETX_PROTECTED || res.outcome == `ORB_ETX_ENCRYPTED;
    if (secured && last_etx_res != null && last_etx_cycle == frame.start_cycle &&
        last_etx_res.sc == res.sc && last_etx_res.sa != res.sa) begin
      cov.hit(9);
      an_switch_hits[1]++;
    end
    last_etx_res = secured ? res : null;
    last_etx_cycle = frame.end_cycle;
  endfunction

  // Two frames of one SC on different SAs in one s_etx or s_irx beat, the earlier ending where the later starts
  orb_frame last_in_frame[2];
  orb_result last_in_res[2];

  function void cover_input_an_switch(int direction, orb_result res, orb_frame frame);
    orb_frame last = last_in_frame[direction];
    orb_result last_res = last_in_res[direction];
    bit taken = direction == 0 ? res.outcome == `ORB_ETX_PROTECTED || res.outcome == `ORB_ETX_ENCRYPTED : res.sc >= 0;
    if (taken && last != null && last_res.sc == res.sc && last_res.sa != res.sa &&
        last.end_cycle == frame.start_cycle) begin
      cov.hit(direction == 0 ? 1 : 10);
      an_switch_hits[direction == 0 ? 0 : 2]++;
    end
    last_in_frame[direction] = taken ? frame : null;
    last_in_res[direction] = res;
  endfunction

  function void cover_egress(orb_result res, orb_frame frame);
    policy_t policy;
    if (res.outcome != `ORB_ETX_PROTECTED && res.outcome != `ORB_ETX_ENCRYPTED) return;
    policy = model.secy_policy(res.secy);
    cov.egress(policy.suite, policy.conf ? policy.offset + 1 : 0,
               policy.include_sci ? 0 : policy.use_es ? 1 : 2, frame.data.size() - 12 < 48,
               frame.start_seg);
  endfunction

  // Wait until every queued frame has left, or fail after a quiet period
  task drain(int quiet_limit = 3000);
    last_progress = sys.cb.cycle;
    while (!etx_source.idle() || !irx_source.idle() || etx_outstanding() > 0 ||
           irx_outstanding() > 0 || deferred_frames.size() > 0) begin
      @(sys.cb);
      if (sys.cb.cycle - last_progress > quiet_limit) begin
        fail($sformatf("no progress for %0d cycles: %0d egress and %0d ingress frames outstanding, sources idle %0d %0d",
                       quiet_limit, etx_outstanding(), irx_outstanding(),
                       etx_source.idle(), irx_source.idle()));
        if (chan_mode)
          foreach (etx_expected[c])
            $display("%s: channel %0d: %0d egress and %0d ingress frames outstanding", name, c,
                     etx_expected[c].size(), irx_expected[c].size());
        forget_frames();
        etx_source.clear();
        irx_source.clear();
        cov.chan_clear();
        break;
      end
    end
    repeat (20) @(sys.cb);
  endtask

  // Random key material for a suite
  function sa_t random_key(bit [1:0] suite);
    sa_t sa = '{default: 0};
    sa.k256 = suite[0];
    for (int i = 0; i < 8; i++) sa.key[32*i+:32] = $urandom;
    if (!sa.k256) sa.key[127:0] = 0;
    for (int i = 0; i < 3; i++) sa.salt[32*i+:32] = $urandom;
    sa.ssci = $urandom;
    return sa;
  endfunction

  function policy_t random_policy();
    policy_t p = '{default: 0};
    p.validate = `ORB_VAL_STRICT;
    p.replay = 1;
    p.protect = 1;
    p.include_sci = $urandom_range(1);
    p.use_es = !p.include_sci && $urandom_range(1);
    p.use_scb = 0;
    p.conf = $urandom_range(3) != 0;
    p.offset = 2'($urandom_range(2));
    p.suite = 2'($urandom_range(3));
    p.window = $urandom_range(1) ? 0 : $urandom_range(64);
    p.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
    return p;
  endfunction

  // Program a SecY with its transmit SA, and a mirrored receive SC and SA
  task setup_secy(int index, policy_t policy, bit [1:0] an, bit [63:0] pn = 1);
    sa_t key;
    longint response_cycle;
    int cycles;
    rxsc_t sc;
    if (policy.use_es && !policy.include_sci) policy.sci = {sa_pool[index%64], 16'h0001};
    secy_cfg[index] = policy;
    host.set_secy(index, policy);
    key = random_key(policy.suite);
    tx_keys[4*index+an] = key;
    host.install(0, 4 * index + an, key, pn, cycles);
    host.set_encoding_an(index, an, response_cycle);
    tx_an[index] = an;
    if (sc_of_secy(index) < num_rxsc) begin
      int sc_index = sc_of_secy(index);
      sc = '{valid: 1, off: 0, secy: 6'(index), sci: policy.sci};
      rxsc_cfg[sc_index] = sc;
      host.set_rxsc(sc_index, sc);
      rx_keys[4*sc_index+an] = key;
      host.install(1, 4 * sc_index + an, key, pn, cycles);
      rx_installed[4*sc_index+an] = 1;
      peer_pn[4*sc_index+an] = pn;
    end
  endtask

  // Route DA i to SecY i, and the last two DAs to bypass and drop
  task setup_rules(int count);
    for (int i = 0; i < count && i < num_secy; i++) set_da_rule(i, i, `ORB_ACT_PROTECT);
    set_da_rule(num_rule - 2, 0, `ORB_ACT_BYPASS);
    set_da_rule(num_rule - 1, 0, `ORB_ACT_DROP);
  endtask

  task set_da_rule(int index, int secy_index, bit [1:0] action);
    rule_t r = '{default: 0};
    r.valid = 1;
    r.da = da_pool[index];
    r.da_mask = 48'hFFFF_FFFF_FFFF;
    r.action = action;
    r.secy = 6'(secy_index);
    host.set_rule(index, r);
  endtask

  task setup_port(int etx_secy, int irx_secy, bit [1:0] action = `ORB_ACT_PROTECT, int chan = 0);
    port_t port = '{default: 0};
    port.etx_action = action;
    port.etx_secy = 6'(etx_secy);
    port.irx_secy = 6'(irx_secy);
    port.implicit_sci = secy_cfg[irx_secy].sci;
    if (chan_mode) chan_port[chan] = port;
    else port_cfg = port;
    host.set_port(port, chan);
  endtask

  // Plain frame with a DA from the pool
  function orb_frame make_plain(int len, int da_index, bit vlan = 0, bit eapol = 0);
    orb_frame frame = new();
    bit [47:0] da = da_pool[da_index%64];
    bit [47:0] sa = sa_pool[da_index%64];
    if (len < 14) len = 14;
    for (int i = 0; i < 6; i++) frame.data.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
    if (eapol) begin
      frame.data.push_back(8'h88);
      frame.data.push_back(8'h8E);
    end else if (vlan && len >= 18) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'($urandom));
      frame.data.push_back(8'h08);
      frame.data.push_back(8'h00);
    end else begin
      frame.data.push_back(8'h08);
      frame.data.push_back(8'h00);
    end
    while (frame.data.size() < len) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  // Frame length drawn from a mix weighted to short and common sizes
  function int random_length(int max_len = 9216);
    int pick = $urandom_range(99);
    int len;
    if (pick < 20) len = $urandom_range(14, 80);
    else if (pick < 40) len = $urandom_range(60, 130);
    else if (pick < 80) len = $urandom_range(60, 1518);
    else if (pick < 90) len = 64;
    else len = $urandom_range(1519, 9216);
    return len > max_len ? max_len : len;
  endfunction

  // The implicit SCI of the SC's channel selects the SC, so a SecTAG may leave the SCI out
  function bit implicit_form_ok(int sc);
    port_t port = port_of(chan_of_sc(sc));
    if (!chan_mode) return sc == port.irx_secy && rxsc_cfg[sc].sci == port.implicit_sci;
    return sc == sc_of_secy(PART_SECY * chan_of_sc(sc) + port.irx_secy % PART_SECY) &&
        rxsc_cfg[sc].sci == port.implicit_sci;
  endfunction

  // Secured frame as a peer sends it to receive SC sc
  function orb_frame make_secured(int sc, bit [1:0] an, int len, irx_kind_t kind, int form = -1);
    orb_frame plain;
    orb_frame frame;
    policy_t policy = secy_cfg[sc_secy(sc)];
    int slot = 4 * sc + an;
    bit [63:0] pn;
    sa_t key = rx_keys[slot];

    // Untagged and EAPOL frames carry no SecTAG
    plain = make_plain(len, sc, $urandom_range(4) == 0, kind == IRX_EAPOL);
    plain.chan = chan_of_sc(sc);
    if (kind == IRX_UNTAGGED || kind == IRX_EAPOL) begin
      cov.generated(kind, 0);
      return plain;
    end

    // Choose the SecTAG form the receive SC can recognise
    if (form < 0) begin
      if (implicit_form_ok(sc)) form = $urandom_range(2);
      else if (rxsc_cfg[sc].sci[15:0] == 16'h0001) form = $urandom_range(1) ? 0 : 1;
      else form = 0;
    end
    policy.include_sci = (form == 0);
    policy.use_es = (form == 1);
    policy.use_scb = (form == 2) && $urandom_range(1);
    policy.sci = rxsc_cfg[sc].sci;
    if (form == 1) for (int i = 0; i < 6; i++) plain.data[6+i] = policy.sci[63-8*i-:8];
    if (kind == IRX_UNKNOWN_SCI) begin
      policy.include_sci = 1;
      policy.use_es = 0;
      policy.sci = {8'h02, 8'hBB, 32'($urandom), 16'h0007};
    end
    cov.generated(kind, policy.include_sci ? 0 : policy.use_es ? 1 : 2);

    // Allocate the peer PN, or reuse an old one for a late frame
    pn = peer_pn[slot];
    if (kind == IRX_LATE && pn > 2) pn = pn - 64'($urandom_range(1, pn > 100 ? 100 : int'(pn - 1)));
    else peer_pn[slot] = pn + 1;
    if (kind == IRX_PN_ZERO) pn = 0;

    frame = new();
    frame.chan = chan_of_sc(sc);
    frame.data = protect_frame(plain.data, policy, an, key, pn);
    case (kind)
      IRX_BAD_ICV: begin
        int at = $urandom_range(20, frame.data.size() - 1);
        frame.data[at] ^= 8'(1 << $urandom_range(7));
      end
      IRX_V_BIT: frame.data[14][7] = 1;
      IRX_ES_SC: begin
        if (!frame.data[14][5]) frame = make_secured(sc, an, len, IRX_GOOD, 0);
        frame.data[14][6] = 1;
      end
      IRX_SC_SCB: begin
        if (!frame.data[14][5]) frame = make_secured(sc, an, len, IRX_GOOD, 0);
        frame.data[14][4] = 1;
      end
      IRX_SL_WRONG: frame.data[15] = 8'($urandom_range(1, 47));
      IRX_SL_HIGH: frame.data[15][7:6] = 2'($urandom_range(1, 3));
      IRX_IN_ERR: frame.err = 1;
      IRX_SHORT: while (frame.data.size() > 14 && frame.data.size() > $urandom_range(14, 40)) void'(frame.data.pop_back());
      default: ;
    endcase
    return frame;
  endfunction

  // Secured frame with an SCI and E and C chosen apart, optionally with a damaged ICV
  function orb_frame make_secured_ec(int sc, bit [1:0] an, int len, bit e_bit, bit c_bit,
                                     bit bad_icv);
    orb_frame plain = make_plain(len, sc);
    orb_frame frame = new();
    policy_t policy = secy_cfg[sc_secy(sc)];
    int slot = 4 * sc + an;
    bit [63:0] pn = peer_pn[slot];
    peer_pn[slot] = pn + 1;
    policy.include_sci = 1;
    policy.use_es = 0;
    policy.use_scb = 0;
    policy.sci = rxsc_cfg[sc].sci;
    frame.chan = chan_of_sc(sc);
    frame.data = protect_frame_ec(plain.data, policy, an, rx_keys[slot], pn, e_bit, c_bit);
    if (bad_icv) begin
      int at = frame.data.size() - 1 - $urandom_range(15);
      frame.data[at] ^= 8'h01;
    end
    cov.ec_frame(e_bit, c_bit, policy.validate, bad_icv);
    return frame;
  endfunction

  // Keep both sources full with frames of a range of SecYs and SCs until told to stop
  bit feeding;
  int feed_first;
  int feed_count;
  int feed_max_len;
  int feed_error_percent;

  task start_feeding(int first, int count, int max_len, int error_percent = 0);
    feed_first = first;
    feed_count = count;
    feed_max_len = max_len;
    feed_error_percent = error_percent;
    if (feeding) return;
    feeding = 1;
    fork
      while (feeding) begin
        while (etx_source.queue.size() < 6)
          etx_source.push(make_plain(random_length(feed_max_len),
                                     feed_first + $urandom_range(feed_count - 1),
                                     $urandom_range(5) == 0, $urandom_range(60) == 0));
        while (irx_source.queue.size() < 6) begin
          int sc = feed_first + $urandom_range(feed_count - 1);
          irx_kind_t kind = IRX_GOOD;
          bit [1:0] an = tx_an[sc];
          if ($urandom_range(99) < feed_error_percent) kind = irx_kind_t'($urandom_range(IRX_KIND_COUNT - 1));
          if (kind == IRX_NO_SA) an = unused_an(sc);
          irx_source.push(make_secured(sc, an, random_length(feed_max_len), kind));
        end
        @(sys.cb);
      end
    join_none
  endtask

  task stop_feeding();
    feeding = 0;
    @(sys.cb);
  endtask

  // Pick an AN with no SA installed for the not-in-use cases
  function bit [1:0] unused_an(int sc);
    for (int an = 0; an < 4; an++) if (!rx_installed[4*sc+an]) return 2'(an);
    return 2'(tx_an[sc] + 1);
  endfunction

  function orb_frame random_ingress(int sc_count, int error_percent = 20);
    int sc = $urandom_range(sc_count - 1);
    irx_kind_t kind = IRX_GOOD;
    bit [1:0] an = tx_an[sc];
    if ($urandom_range(99) < error_percent) kind = irx_kind_t'($urandom_range(IRX_KIND_COUNT - 1));
    if (kind == IRX_NO_SA) an = unused_an(sc);
    return make_secured(sc, an, random_length(4000), kind);
  endfunction

  // Compare the counters of every entity in use with the model
  task check_counters(int secy_count, int sc_count);
    for (int i = 0; i < secy_count; i++) begin
      host.check_entity(0, `ORB_KIND_SECY, i);
      host.check_entity(0, `ORB_KIND_SC, i);
      host.check_entity(1, `ORB_KIND_SECY, i);
      for (int an = 0; an < 4; an++) host.check_entity(0, `ORB_KIND_SA, 4 * i + an);
    end
    for (int i = 0; i < sc_count; i++) begin
      host.check_entity(1, `ORB_KIND_SC, i);
      for (int an = 0; an < 4; an++) host.check_entity(1, `ORB_KIND_SA, 4 * i + an);
    end
  endtask

  // Reset the engine alone, leaving the stream neighbours running
  task reset_engine(int cycles);
    sys.set_reset(1);
    repeat (cycles) @(sys.cb);
    forget_engine();
    sys.set_reset(0);
  endtask

  // Drop every frame and setting that a reset of the engine loses
  function void forget_engine();
    cov.chan_clear();
    deferred_frames.delete();
    deferred_streams.delete();
    forget_frames();
    etx_sink.drop_open();
    irx_sink.drop_open();
    last_in_frame[0] = null;
    last_in_frame[1] = null;
    last_etx_res = null;
    model.reset();
    forget_config();
  endfunction

  function int total_errors();
    return errors + host.errors + axil.errors + etx_sink.errors + irx_sink.errors;
  endfunction

  function void report_coverage();
    string text[2];
    for (int direction = 0; direction < 2; direction++) begin
      text[direction] = "";
      for (int code = 1; code < 16; code++)
        if (model.outcome_hits[direction][code] != 0)
          text[direction] = {text[direction], $sformatf(" %0d:%0d", code, model.outcome_hits[direction][code])};
    end
    $display("%s: egress outcomes (code:frames)%s", test_name, text[0]);
    $display("%s: ingress outcomes (code:frames)%s", test_name, text[1]);
    text[1] = "";
    foreach (irx_err_outcomes[code])
      if (irx_err_outcomes[code] != 0)
        text[1] = {text[1], $sformatf(" %0d:%0d", code, irx_err_outcomes[code])};
    $display("%s: ingress outcomes passed with input err (code:frames)%s", test_name, text[1]);
  endfunction

  function void summary();
    $display("%s: egress %0d in, %0d out, %0d dropped; ingress %0d in, %0d out, %0d discarded; %0d counter reads",
             test_name, etx_in, etx_out, etx_drops, irx_in, irx_out, irx_discards,
             host.counter_reads);
    $display("%s: first-segment latency max egress %0d, ingress %0d cycles", test_name,
             latency_max[0], latency_max[1]);
    $display("%s: frames with input err compared in full: egress %0d, ingress %0d", test_name,
             etx_err_compared, irx_err_compared);
    host.report_mismatches();
    if (host.install_count > 0)
      $display("%s: %0d installs, longest %0d cycles; %0d checked, longest %0d cycles (limit 600); %0d with the output held, longest %0d cycles; %0d behind a stopped channel",
               test_name, host.install_count, host.install_max_cycles, host.installs_checked,
               host.installs_checked_max, host.installs_held, host.installs_held_max, host.installs_stopped);
  endfunction
endclass
