  // Frames open at the end of their first beat, part of class orb_tests

  string release_kind_names[3] = '{"B inside F", "F ends in B", "F's secure data ends in B's first segment"};
  int release_worst_from_b;
  int release_worst_from_a;
  int release_over;
  int release_run;

  // SecY k of the cases on a channel: GCM-AES-128 for k 0 to 2, GCM-AES-XPN-256 for 3 to 5, and
  // confidentiality offset 0, 30 and 50 in turn
  function int release_secy(int chan, int k);
    return env.chan_mode ? chan_secy(chan, k) : k;
  endfunction

  task release_setup();
    int channels = env.chan_mode ? chans : 1;
    for (int c = 0; c < channels; c++) begin
      for (int k = 0; k < 6; k++) begin
        policy_t p = env.random_policy();
        p.suite = k < 3 ? `ORB_SUITE_AES128 : `ORB_SUITE_XPN256;
        p.conf = 1;
        p.offset = 2'(k % 3);
        p.include_sci = 1;
        p.use_es = 0;
        env.setup_secy(release_secy(c, k), p, 0);
      end
      env.setup_port(release_secy(c, 0), release_secy(c, 0), `ORB_ACT_PROTECT, c);
    end
    $display("%s: 6 SecYs and receive SCs on each of %0d channels", env.test_name, channels);
  endtask

  // Wire lengths of one case. P ends in A in front of F, F starts in segment start of A, and G
  // starts in B behind F's end and ends in C. A length of 0 leaves the frame out, and the
  // result is 0 when F cannot end in B with a segment left for G.
  function bit release_lengths(int start, int kind, int overhead, output int lead, output int first,
                               output int behind);
    int in_a = 16 * (num_seg - start);
    int beat = 16 * num_seg;
    int shortest = 14 + overhead;
    int next_seg;
    lead = 16 * start;
    while (lead > 0 && lead < shortest) lead += beat;
    behind = 0;
    case (kind)
      0: first = in_a + beat + 24;
      1: begin
        first = in_a + 16 * (num_seg > 2 ? 3 : 0) + 9;
        if (first < shortest) first = shortest;
      end
      default: first = in_a + overhead;
    endcase
    if (kind == 0) return 1;

    // Place G in the segment behind F's end, if B has one
    next_seg = (first - in_a + 15) / 16;
    if (next_seg >= num_seg) return kind == 2;
    behind = 16 * (num_seg - next_seg) + 24;
    while (behind < shortest) behind += beat;
    return 1;
  endfunction

  // Secured frame of a receive SC with a given length on the wire, SCI in the SecTAG for form 0
  // and ES for form 1
  function orb_frame release_frame(int sc, int form, int wire_len);
    int overhead = form == 0 ? 32 : 24;
    orb_frame frame = env.make_secured(sc, env.tx_an[env.sc_secy(sc)], wire_len - overhead, IRX_GOOD, form);
    check(frame.data.size() == wire_len, $sformatf("secured frame of %0d bytes, %0d asked", frame.data.size(),
                                                   wire_len));
    return frame;
  endfunction

  // Send one case on a channel and check F's first-segment latency from the arrival of B. In the
  // channelized mode 24 beats of the other channels come between B and C, followed by idle
  // cycles when asked, and in the base mode s_irx is idle for that many cycles.
  task run_release_case(int chan, int k, int form, int start, int kind, int idle, string label);
    int overhead = form == 0 ? 32 : 24;
    int sc = env.sc_of_secy(release_secy(chan, k));
    int lead_len;
    int first_len;
    int behind_len;
    int leading_beats;
    orb_frame lead;
    orb_frame first;
    orb_frame behind;
    longint b_cycle;
    longint c_cycle;
    int from_b;
    int from_a;
    string text;

    if (!release_lengths(start, kind, overhead, lead_len, first_len, behind_len)) begin
      $display("%s: %s: left out, F cannot end in B with a segment left for G in a beat of %0d segments",
               env.test_name, label, num_seg);
      return;
    end
    if (kind > 0) label = {label, behind_len > 0 ? ", G open at B's end" : ", B ends with F's ICV"};
    leading_beats = lead_len > 16 * start ? (lead_len - 16 * start) / (16 * num_seg) : 0;

    // Queue the frames of the case while the source holds
    env.irx_source.hold = 1;
    @(sys.cb);
    if (lead_len > 0) begin
      lead = release_frame(sc, form, lead_len);
      env.irx_source.push(lead);
    end
    first = release_frame(sc, form, first_len);
    env.irx_source.push(first);
    if (behind_len > 0) begin
      behind = release_frame(sc, form, behind_len);
      env.irx_source.push(behind);
    end

    // Order the beats: A and B, then the other channels or a pause, then C
    if (env.chan_mode) begin
      int others[$];
      int order[$];
      for (int c = 0; c < chans; c++)
        if (c != chan) begin
          others.push_back(c);
          env.irx_source.push(chan_secured(c, $urandom_range(5), 1518));
        end
      repeat (leading_beats + 2) order.push_back(chan);
      if (others.size() > 0) for (int i = 0; i < 24; i++) order.push_back(others[i%others.size()]);
      order.push_back(chan);
      env.irx_source.script = order;
      env.irx_source.pause_after = idle > 0 ? order.size() - 1 : 0;
    end else env.irx_source.pause_after = leading_beats + 2;
    env.irx_source.pause_cycles = idle;
    env.irx_source.hold = 0;
    env.drain();

    // Check that the case was sent as meant
    b_cycle = first.release_cycle;
    c_cycle = kind == 0 ? first.end_cycle : behind != null ? behind.release_cycle : -1;
    check(first.start_seg == start, $sformatf("%s: F started in segment %0d", label, first.start_seg));
    if (behind != null)
      check(behind.start_cycle == b_cycle && behind.start_seg > 0,
            $sformatf("%s: G started in segment %0d of the beat of cycle %0d, B came in cycle %0d", label,
                      behind.start_seg, behind.start_cycle, b_cycle));
    if (c_cycle >= 0)
      check(c_cycle - b_cycle > (env.chan_mode ? 24 : 0) + idle, $sformatf("%s: C came %0d cycles after B", label,
                                                                            c_cycle - b_cycle));

    // Report and check the latency of F, counted from B and from its own first segment
    if (first.out_cycle < 0) begin
      check(0, $sformatf("%s: F never left m_irx", label));
      return;
    end
    from_b = int'(first.out_cycle - b_cycle);
    from_a = int'(first.out_cycle - first.start_cycle);
    text = $sformatf("%s: %s: F latency %0d cycles from B, %0d from A", env.test_name, label, from_b, from_a);
    if (lead != null && lead.out_cycle >= 0)
      text = {text, $sformatf(", P %0d from B", lead.out_cycle - lead.release_cycle)};
    if (behind != null && behind.out_cycle >= 0)
      text = {text, $sformatf(", G %0d from C", behind.out_cycle - behind.release_cycle)};
    if (c_cycle >= 0) text = {text, $sformatf(", C %0d cycles after B", c_cycle - b_cycle)};
    $display("%s", text);
    release_run++;
    if (from_b > release_worst_from_b) release_worst_from_b = from_b;
    if (from_a > release_worst_from_a) release_worst_from_a = from_a;
    if (from_b > 96 || (!env.chan_mode && from_a > 96)) release_over++;
    check(from_b <= 96, $sformatf("%s: F left %0d cycles after B (limit 96)", label, from_b));

    // The base mode counts latency from the frame's own first segment
    if (!env.chan_mode)
      check(from_a <= 96, $sformatf("%s: F left %0d cycles after its first segment (limit 96)", label, from_a));
  endtask

  // Every case in each start segment, SecTAG form, offset and suite
  task release_cases(int idle);
    int starts[2] = '{num_seg - 1, num_seg > 2 ? 5 : 0};
    string suite_names[2] = '{"GCM-AES-128", "GCM-AES-XPN-256"};
    int offsets[3] = '{0, 30, 50};
    int index = 0;
    int channels = env.chan_mode ? chans : 1;
    release_worst_from_b = 0;
    release_worst_from_a = 0;
    release_over = 0;
    release_run = 0;
    for (int kind = 0; kind < 3; kind++)
      foreach (starts[s])
        for (int form = 0; form < 2; form++)
          for (int k = 0; k < 6; k++) begin
            int chan = index % channels;
            string label = $sformatf("case %0d, channel %0d, %s, offset %0d, %s, %0d idle cycles, F in segment %0d, %s",
                                     index, chan, form == 0 ? "SCI" : "no SCI", offsets[k%3], suite_names[k/3], idle,
                                     starts[s], release_kind_names[kind]);
            run_release_case(chan, k, form, starts[s], kind, idle, label);
            index++;
          end
    $display("%s: %0d idle cycles before C: %0d cases run, %0d over 96 cycles, F latency up to %0d cycles from B and %0d from A",
             env.test_name, idle, release_run, release_over, release_worst_from_b, release_worst_from_a);
  endtask

  // Compare the ingress counters of every SecY, SC and SA in use
  task release_counters();
    int channels = env.chan_mode ? chans : 1;
    for (int c = 0; c < channels; c++)
      for (int k = 0; k < 6; k++) begin
        int secy = release_secy(c, k);
        int sc = env.sc_of_secy(secy);
        env.host.check_entity(1, `ORB_KIND_SECY, secy);
        env.host.check_entity(1, `ORB_KIND_SC, sc);
        env.host.check_entity(1, `ORB_KIND_SA, 4 * sc);
      end
  endtask

  // C6: frames open at the end of their first beat, with 24 beats of the other channels before C,
  // then again with s_irx idle for 40 cycles behind those beats
  task test_chan_release_latency();
    set_order(ORDER_ROUND_ROBIN);
    env.latency_from_release = 1;
    release_setup();
    release_cases(0);
    release_cases(40);
    release_counters();
  endtask

  // The same cases in the base mode, with s_irx idle for 40 cycles between B and C
  task test_release_gap();
    release_setup();
    release_cases(40);
    release_counters();
  endtask
