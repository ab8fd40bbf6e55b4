  // Frames finished with the beat and SL against the length, part of class orb_tests

  // Segments queued on s_irx since the source was last idle, which places the next frame
  int queued_segs;

  function void queue_frame(orb_frame frame);
    env.irx_source.push(frame);
    queued_segs += (frame.data.size() + 15) / 16;
  endfunction

  // Queue a frame P that fills the segments up to a segment index of the beat, secured on a
  // receive SC without an SCI when it has room for a SecTAG and untagged otherwise
  function orb_frame queue_lead(int chan, int seg, int sc);
    int count = (seg - queued_segs % num_seg + num_seg) % num_seg;
    orb_frame lead;
    if (count == 0) return null;
    if (16 * count >= 48) lead = env.make_secured(sc, env.tx_an[env.sc_secy(sc)], 16 * count - 24, IRX_GOOD, 1);
    else begin
      lead = env.make_plain(16 * count, sc);
      lead.chan = chan;
    end
    queue_frame(lead);
    return lead;
  endfunction

  // Program a SecY with a receive SC of its own and receive SAs at the given ANs, all from one PN
  task receive_secy(int secy, policy_t p, bit [63:0] pn, int ans);
    int sc = env.sc_of_secy(secy);
    int cycles;
    rxsc_t rx = '{valid: 1, off: 0, secy: 6'(secy), sci: p.sci};
    env.secy_cfg[secy] = p;
    env.host.set_secy(secy, p);
    env.rxsc_cfg[sc] = rx;
    env.host.set_rxsc(sc, rx);
    for (int an = 0; an < ans; an++) begin
      sa_t key = env.random_key(p.suite);
      env.rx_keys[4*sc+an] = key;
      env.host.install(1, 4 * sc + an, key, pn, cycles);
      env.rx_installed[4*sc+an] = 1;
      env.peer_pn[4*sc+an] = pn;
    end
    env.tx_an[secy] = 0;
  endtask

  // Compare the ingress counters of a SecY, its receive SC and the SAs of its first ANs
  task receive_counters(int secy, int ans);
    int sc = env.sc_of_secy(secy);
    env.host.check_entity(1, `ORB_KIND_SECY, secy);
    env.host.check_entity(1, `ORB_KIND_SC, sc);
    for (int an = 0; an < ans; an++) env.host.check_entity(1, `ORB_KIND_SA, 4 * sc + an);
  endtask

  // An XPN SA starting with the upper half of lowestPN all ones, so that a PN below lowestPN is
  // recovered below it (ingress step 5)
  function bit [63:0] first_pn(bit [1:0] suite);
    return suite[1] ? 64'hFFFF_FFFF_0000_1000 : 64'd1000;
  endfunction

  // Frames whose secure data ends at every byte of A's last segment and of B's first segment

  string finish_conf_names[4] = '{"integrity only", "offset 0", "offset 30", "offset 50"};
  string finish_variant_names[6] = '{"good ICV, Strict", "ICV failed in B, Strict", "ICV failed in the secure data, Check",
                                     "PN below lowestPN, Strict", "PN below lowestPN, Check", "good ICV, Check"};
  orb_frame finish_firsts[$];
  int finish_cases;
  int finish_latency_worst;

  // SecY of a suite (GCM-AES-128 or GCM-AES-XPN-256), confidentiality and validateFrames
  // (Strict with replay protection, or Check without) on a channel
  function int finish_secy(int chan, int suite_index, int conf_index, int check_index);
    return chan_secy(chan, 8 * suite_index + 2 * conf_index + check_index);
  endfunction

  task finish_setup(int channels);
    for (int c = 0; c < channels; c++) begin
      for (int k = 0; k < 16; k++) begin
        policy_t p = '{default: 0};
        p.validate = k % 2 ? `ORB_VAL_CHECK : `ORB_VAL_STRICT;
        p.replay = k % 2 == 0;
        p.protect = 1;
        p.include_sci = 1;
        p.conf = (k / 2) % 4 != 0;
        p.offset = p.conf ? 2'((k / 2) % 4 - 1) : 2'd0;
        p.suite = k < 8 ? `ORB_SUITE_AES128 : `ORB_SUITE_XPN256;
        p.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
        receive_secy(chan_secy(c, k), p, first_pn(p.suite), 2);
      end

      // Untagged leads pass on the default SecY, GCM-AES-128 integrity only under Check
      env.setup_port(chan_secy(c, 1), chan_secy(c, 1), `ORB_ACT_PROTECT, c);
    end
    $display("%s: 16 SecYs, receive SCs and two receive SAs each on %0d channels", env.test_name, channels);
  endtask

  // One case: F's last secure-data byte at byte j of A's last segment (zone 0) or of B's first
  // segment (zone 1), then G in the segment behind F's end
  task finish_case(int chan, int suite_index, int conf_index, int form, int zone, int j, int variant, int step);
    int secy = finish_secy(chan, suite_index, conf_index, variant == 2 || variant == 4 || variant == 5);
    int sc = env.sc_of_secy(secy);
    int tag = form == 0 ? 16 : 8;
    int beat = 16 * num_seg;
    int target = zone == 0 ? 16 * (num_seg - 1) + j : j;
    int secure_len = ((j - 11 - tag) % 16 + 32) % 16;
    int start;
    int end_byte;
    int b_beats;
    orb_frame first;
    orb_frame behind;

    // Length of the secure data in the class that puts its end at the byte, and F's segment
    if (secure_len < 2) secure_len += 16;
    secure_len += 16 * step;
    start = (((target - (11 + tag + secure_len)) % beat + beat) % beat) / 16;

    if (env.chan_mode) begin
      queued_segs = 0;
      env.irx_source.hold = 1;
    end
    void'(queue_lead(chan, start, sc));
    first = env.make_secured(sc, 0, 12 + secure_len, variant == 3 || variant == 4 ? IRX_LATE : IRX_GOOD, form);
    check(first.data.size() == 12 + tag + secure_len + 16, $sformatf("F of %0d bytes", first.data.size()));
    if (variant == 1) begin
      int last = first.data.size() - 1;
      first.data[last] ^= 8'h80;
    end
    if (variant == 2) first.data[12+tag+secure_len-1] ^= 8'h01;
    end_byte = 16 * (queued_segs % num_seg) + first.data.size() - 1;
    queue_frame(first);

    // G under the other SecY's SC, or under AN 1 of F's own SC
    if (variant % 2 == 0)
      behind = env.make_secured(env.sc_of_secy(secy ^ 1), 0, $urandom_range(40, 90), IRX_GOOD, $urandom_range(1));
    else behind = env.make_secured(sc, 1, $urandom_range(40, 90), IRX_GOOD, $urandom_range(1));
    queue_frame(behind);

    // A frame behind G, so that the channel has a beat after B
    if (env.chan_mode) queue_frame(env.make_secured(sc, 0, $urandom_range(40, 90), IRX_GOOD, $urandom_range(1)));
    finish_firsts.push_back(first);
    finish_cases++;
    if (!env.chan_mode) return;

    // Channelized: A and B, then 24 beats of the other channels and 40 idle cycles before C
    b_beats = end_byte / beat + 1;
    begin
      int others[$];
      int order[$];
      longint c_cycle;
      for (int c = 0; c < chans; c++)
        if (c != chan) begin
          others.push_back(c);
          env.irx_source.push(chan_secured(c, $urandom_range(15), 1024 - 32));
        end
      repeat (b_beats) order.push_back(chan);
      for (int i = 0; i < 24 && others.size() > 0; i++) order.push_back(others[i%others.size()]);
      order.push_back(chan);
      env.irx_source.script = order;
      env.irx_source.pause_after = order.size() - 1;
      env.irx_source.pause_cycles = 40;
      env.irx_source.beat_log_cycle.delete();
      env.irx_source.beat_log_chan.delete();
      env.irx_source.hold = 0;
      while (!env.irx_source.idle() || env.irx_source.script.size() > 0 || env.irx_source.pause_left > 0)
        @(sys.cb);
      c_cycle = env.irx_source.beat_after(chan, first.end_cycle, 1);
      check(c_cycle >= 0, "no beat of the channel after B");
      check(behind.start_cycle == first.end_cycle,
            $sformatf("G started in cycle %0d, B came in %0d", behind.start_cycle, first.end_cycle));
      check(c_cycle - first.end_cycle > 64, $sformatf("C came %0d cycles after B", c_cycle - first.end_cycle));
    end
  endtask

  // Check where each F started and ended and when it left, once the frames have drained
  function void finish_check_firsts();
    foreach (finish_firsts[i]) begin
      orb_frame first = finish_firsts[i];
      int from_b = int'(first.out_cycle - first.end_cycle);
      int from_base = int'(first.out_cycle - env.latency_base(first, 1));
      if (first.out_cycle < 0) begin
        check(0, $sformatf("F of %0d bytes accepted in cycle %0d never left m_irx", first.data.size(), first.start_cycle));
        continue;
      end
      if (from_base > finish_latency_worst) finish_latency_worst = from_base;
      check(from_base <= 96, $sformatf("F of %0d bytes accepted in cycle %0d left %0d cycles after its latency base (limit 96)",
                                       first.data.size(), first.start_cycle, from_base));
      if (env.chan_mode)
        check(from_b <= 96, $sformatf("F of %0d bytes left %0d cycles after B (limit 96)", first.data.size(), from_b));
    end
    finish_firsts.delete();
  endfunction

  // Every end position, SecTAG form, confidentiality and suite, each with the six variants.
  // SIZE 1 to 4 runs one suite and form (GCM-AES-128 with an SCI, without, then GCM-AES-XPN-256),
  // and 0 runs all four.
  task test_finish_beat();
    int channels = env.chan_mode ? chans : 1;
    int index = 0;
    env.irx_source.log_beats = env.chan_mode;
    finish_setup(channels);
    if (env.chan_mode) set_order(ORDER_ROUND_ROBIN);
    queued_segs = 0;
    finish_cases = 0;
    finish_latency_worst = 0;
    for (int part = 0; part < 4; part++) begin
      int suite_index = part / 2;
      int form = part % 2;
      if (size > 0 && part != size - 1) continue;
      for (int conf_index = 0; conf_index < 4; conf_index++) begin
        queued_segs = 0;
        $display("%s: %s, %s, %s, at cycle %0d", env.test_name, suite_index ? "GCM-AES-XPN-256" : "GCM-AES-128",
                 form == 0 ? "SCI" : "no SCI", finish_conf_names[conf_index], sys.cb.cycle);
        for (int zone = 0; zone < 2; zone++)
          for (int j = 0; j < 16; j++)
            for (int variant = 0; variant < 6; variant++) begin
              int step = (variant + j + zone) % 4;
              finish_case(index % channels, suite_index, conf_index, form, zone, j, variant, step == 3 ? 4 : step);
              index++;
            end
        env.drain();
        finish_check_firsts();
      end
    end
    for (int c = 0; c < channels; c++)
      for (int k = 0; k < 16; k++) receive_counters(chan_secy(c, k), 2);
    $display("%s: %0d cases, F latency up to %0d cycles from the beat it counts from, every frame latency up to %0d, %0d over 96",
             env.test_name, finish_cases, finish_latency_worst, env.latency_max[1], env.latency_limit_hits[1]);
    check(env.latency_limit_hits[1] == 0, "ingress frames over the latency limit");
  endtask

  // C10: an end from the previous beat, a whole frame and a frame finished with the beat, all
  // completing with one beat (in the small build the end and the finished frame)

  string three_kind_names[4] = '{"good", "ICV failed", "PN below lowestPN", "padded to 60 bytes"};

  function orb_frame three_frame(int sc, int form, int wire_len, int kind);
    orb_frame frame = env.make_secured(sc, 0, wire_len - 24, kind == 2 ? IRX_LATE : IRX_GOOD, form);
    check(frame.data.size() == wire_len, $sformatf("secured frame of %0d bytes, %0d asked", frame.data.size(), wire_len));
    if (kind == 1) begin
      int last = frame.data.size() - 1;
      frame.data[last] ^= 8'h10;
    end
    while (kind == 3 && frame.data.size() < 60) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  task test_three_ends();
    int cases = 0;
    for (int k = 0; k < 4; k++) begin
      policy_t p = '{default: 0};
      p.validate = k % 2 ? `ORB_VAL_CHECK : `ORB_VAL_STRICT;
      p.replay = 1;
      p.protect = 1;
      p.use_es = 1;
      p.conf = k < 2;
      p.offset = 2'(k % 3);
      p.suite = k < 2 ? `ORB_SUITE_XPN256 : `ORB_SUITE_XPN128;
      p.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
      receive_secy(k, p, first_pn(p.suite), 1);
    end
    queued_segs = 0;
    for (int k = 0; k < 4; k++) begin
      int f_kinds = num_seg == 2 ? 4 : 3;
      env.setup_port(k, k);
      $display("%s: SecY %0d, %s, validateFrames %s", env.test_name, k, k < 2 ? "GCM-AES-XPN-256" : "GCM-AES-XPN-128",
               k % 2 ? "Check" : "Strict");
      for (int form = 1; form < 3; form++)
        for (int e_kind = 0; e_kind < 3; e_kind++)
          for (int f_kind = 0; f_kind < f_kinds; f_kind++) begin
            orb_frame last;
            orb_frame whole;
            orb_frame first;
            int lead_segs = num_seg == 8 ? $urandom_range(7) : 0;
            int last_len = num_seg == 8 ? 16 * (8 - lead_segs) + 64 : 32 * $urandom_range(1, 3) + 16;

            // E from segment lead_segs of the beat before A, X in segments 4 and 5, F from segment 6
            // (E from segment 0 and F in segment 1 in the small build)
            queued_segs = 0;
            env.irx_source.hold = 1;
            void'(queue_lead(0, lead_segs, k));
            last = three_frame(k, form, last_len, e_kind);
            queue_frame(last);
            if (num_seg == 8) begin
              whole = env.make_plain(32, k, 0, e_kind == 1);
              queue_frame(whole);
            end
            first = three_frame(k, form, num_seg == 8 ? 56 : 40, f_kind);
            queue_frame(first);
            queue_frame(env.make_secured(k, 0, $urandom_range(40, 100), IRX_GOOD, form));
            env.irx_source.hold = 0;
            while (!env.irx_source.idle()) @(sys.cb);

            // Check the layout: E, X and F in A, F's secure data ending at byte 7 of B's first segment
            check(first.start_seg == (num_seg == 8 ? 6 : 1) && last.end_cycle == first.start_cycle &&
                  (whole == null || whole.start_cycle == first.start_cycle && whole.start_seg == 4),
                  $sformatf("E ended in cycle %0d, F started in segment %0d in cycle %0d", last.end_cycle,
                            first.start_seg, first.start_cycle));
            cases++;
          end
      env.drain();
      receive_counters(k, 1);
    end
    $display("%s: %0d cases, latency up to %0d cycles", env.test_name, cases, env.latency_max[1]);
    check(env.latency_limit_hits[1] == 0, "ingress frames over the latency limit");
  endtask

  // C11: SL against the length

  string sl_kind_names[11] = '{"SL one above", "SL one below", "padded runt", "long frame with a small SL",
                               "padded runt with the SL of 60 bytes", "SL 0 under 48 bytes", "SL 47",
                               "SL 0 at 48 bytes", "60 bytes unpadded", "59 bytes padded to 60",
                               "padded runt with SL one above"};
  int sl_kind_count[11];

  // Secured frame on AN 0 of a receive SC with its SL byte overwritten (unless sl is negative)
  // and padded. A frame whose tag is bad takes a PN far ahead, which an SA must not keep.
  function orb_frame sl_frame(int sc, int form, int secure_len, int sl, int pad_to, bit far_pn);
    orb_frame plain = env.make_plain(12 + secure_len, sc);
    orb_frame frame = new();
    policy_t policy = env.secy_cfg[env.sc_secy(sc)];
    int slot = 4 * sc;
    bit [63:0] pn = env.peer_pn[slot];
    if (far_pn) pn += 5000;
    else env.peer_pn[slot] = pn + 1;
    policy.include_sci = form == 0;
    policy.use_es = form == 1;
    policy.use_scb = 0;
    policy.sci = env.rxsc_cfg[sc].sci;
    if (form == 1) for (int i = 0; i < 6; i++) plain.data[6+i] = policy.sci[63-8*i-:8];
    frame.chan = env.chan_of_sc(sc);
    frame.data = protect_frame(plain.data, policy, 0, env.rx_keys[slot], pn);
    if (sl >= 0) frame.data[15] = 8'(sl);
    while (frame.data.size() < pad_to) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  function orb_frame sl_case(int sc, int form, int kind);
    int tag = form == 0 ? 16 : 8;
    int secure_len;
    case (kind)
      0: begin
        secure_len = $urandom_range(2, 46);
        return sl_frame(sc, form, secure_len, secure_len + 1, 0, 1);
      end
      1: begin
        secure_len = $urandom_range(3, 47);
        return sl_frame(sc, form, secure_len, secure_len - 1, 0, 1);
      end
      2: return sl_frame(sc, form, $urandom_range(2, 31 - tag), -1, 60, 0);
      3: return sl_frame(sc, form, $urandom_range(48, 400), $urandom_range(1, 47), 0, 1);
      4: return sl_frame(sc, form, $urandom_range(2, 31 - tag), 32 - tag, 60, 0);
      5: return sl_frame(sc, form, $urandom_range(2, 47), 0, 0, 1);
      6: return sl_frame(sc, form, 47, -1, 0, 0);
      7: return sl_frame(sc, form, 48, -1, 0, 0);
      8: return sl_frame(sc, form, 32 - tag, -1, 0, 0);
      9: return sl_frame(sc, form, 31 - tag, -1, 60, 0);
      default: begin
        secure_len = $urandom_range(2, 30 - tag);
        return sl_frame(sc, form, secure_len, secure_len + 1, 60, 0);
      end
    endcase
  endfunction

  // A long frame with a small SL, opened in the last segment, whose default SecY is changed by a
  // port commit while the frame waits. It counts InPktsBadTag on the default SecY of its start.
  task sl_port_case();
    orb_frame long_frame;
    env.irx_source.hold = 1;
    @(sys.cb);
    queued_segs = 0;
    void'(queue_lead(0, num_seg - 1, 0));
    long_frame = sl_frame(0, 1, 2000, 3, 0, 1);
    queue_frame(long_frame);
    env.irx_source.pause_after = 3;
    env.irx_source.pause_cycles = 300;
    env.irx_source.hold = 0;
    while (long_frame.start_cycle == 0) @(sys.cb);
    env.setup_port(1, 1);
    $display("%s: port commit answered in cycle %0d, %0d cycles after the long frame started", env.test_name,
             env.axil.last_response, env.axil.last_response - long_frame.start_cycle);
    queue_frame(sl_frame(0, 1, 300, 3, 0, 1));
    queue_frame(sl_frame(0, 0, 64, -1, 0, 0));
    env.drain();
    env.setup_port(0, 0);
  endtask

  task test_sl_length();
    bit [1:0] modes[3] = '{`ORB_VAL_STRICT, `ORB_VAL_CHECK, `ORB_VAL_DISABLED};
    string mode_names[3] = '{"Strict", "Check", "Disabled"};
    int rounds = size > 0 ? size : 1;
    for (int k = 0; k < 2; k++) begin
      policy_t p = '{default: 0};
      p.validate = `ORB_VAL_STRICT;
      p.replay = 1;
      p.protect = 1;
      p.include_sci = 1;
      p.conf = 1;
      p.offset = 2'(k);
      p.suite = k == 0 ? `ORB_SUITE_AES128 : `ORB_SUITE_XPN256;
      p.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
      receive_secy(k, p, first_pn(p.suite), 1);
    end
    env.setup_port(0, 0);
    foreach (sl_kind_count[i]) sl_kind_count[i] = 0;
    foreach (modes[m]) begin
      policy_t p = env.secy_cfg[0];
      p.validate = modes[m];
      p.conf = m == 0;
      env.secy_cfg[0] = p;
      env.host.set_secy(0, p);
      $display("%s: validateFrames %s on the default SecY, C bit %0d", env.test_name, mode_names[m], p.conf);
      queued_segs = 0;
      for (int r = 0; r < rounds; r++)
        for (int form = 0; form < 3; form++)
          for (int start = 0; start < num_seg; start++)
            for (int kind = 0; kind < 11; kind++) begin
              void'(queue_lead(0, start, 1));
              queue_frame(sl_case(0, form, kind));
              queue_frame(sl_frame(0, $urandom_range(2), $urandom_range(48, 100), -1, 0, 0));
              sl_kind_count[kind]++;
            end
      env.drain();
      receive_counters(0, 1);
      receive_counters(1, 1);
      sl_port_case();
      receive_counters(0, 1);
      receive_counters(1, 1);
    end
    foreach (sl_kind_count[i])
      $display("%s: %s: %0d frames", env.test_name, sl_kind_names[i], sl_kind_count[i]);
    $display("%s: %0d first beats waited for the beat after the next, latency up to %0d cycles", env.test_name,
             env.irx_source.far_frames, env.latency_max[1]);
    check(env.latency_limit_hits[1] == 0, "ingress frames over the latency limit");
  endtask
