  // Frames open at the end of their first beat, part of class orb_tests

  string release_kind_names[4] = '{"B inside F", "F ends in B", "F's secure data ends in B's first segment",
                                   "F padded by the MAC to 60 bytes"};
  int release_worst[4];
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
    env.irx_source.log_beats = 1;
    $display("%s: 6 SecYs and receive SCs on each of %0d channels", env.test_name, channels);
  endtask

  // Wire lengths of one case. P ends in A in front of F, F starts in segment start of A, and G
  // starts behind F's end, in B where it can. A length of 0 leaves the frame out, and the result
  // is 0 when F cannot end in B with a segment left for G.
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
      2: first = in_a + overhead;
      default: first = 60;
    endcase
    if (kind == 0) return 1;

    // Place G in the segment behind F's end, if B has one
    next_seg = (first - in_a + 15) / 16;
    if (next_seg >= num_seg) return kind >= 2;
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

  // Secured frame with 4 bytes of secure data, padded by the MAC to 60 bytes
  function orb_frame release_padded(int sc, int form);
    orb_frame frame = env.make_secured(sc, env.tx_an[env.sc_secy(sc)], 16, IRX_GOOD, form);
    while (frame.data.size() < 60) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  // Send one case on a channel and check the latency of its frames. In the channelized mode 24
  // beats of the other channels come between B and C, followed by idle_c cycles. In the base mode
  // s_irx is idle for idle_b cycles between A and B, or else for idle_c cycles between B and C.
  task run_release_case(int chan, int k, int form, int start, int kind, int idle_b, int idle_c, string label);
    int overhead = form == 0 ? 32 : 24;
    int sc = env.sc_of_secy(release_secy(chan, k));
    int lead_len;
    int first_len;
    int behind_len;
    int leading_beats;
    int over_before;
    orb_frame lead;
    orb_frame first;
    orb_frame behind;
    longint a_cycle;
    longint b_cycle;
    longint c_cycle;
    longint base;
    int from_base;
    int from_a;
    int from_b;
    int from_c;
    string text;

    if (!release_lengths(start, kind, overhead, lead_len, first_len, behind_len)) begin
      $display("%s: %s: left out, F cannot end in B with a segment left for G in a beat of %0d segments",
               env.test_name, label, num_seg);
      return;
    end
    if (kind > 0) label = {label, behind_len > 0 ? ", G behind F" : ", nothing behind F"};
    leading_beats = lead_len > 16 * start ? (lead_len - 16 * start) / (16 * num_seg) : 0;

    // Queue the frames of the case while the source holds
    env.irx_source.hold = 1;
    @(sys.cb);
    if (lead_len > 0) begin
      lead = release_frame(sc, form, lead_len);
      env.irx_source.push(lead);
    end
    first = kind == 3 ? release_padded(sc, form) : release_frame(sc, form, first_len);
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
      env.irx_source.pause_after = idle_c > 0 ? order.size() - 1 : 0;
      env.irx_source.pause_cycles = idle_c;
    end else begin
      env.irx_source.pause_after = idle_b > 0 ? leading_beats + 1 : idle_c > 0 ? leading_beats + 2 : 0;
      env.irx_source.pause_cycles = idle_b > 0 ? idle_b : idle_c;
    end
    env.irx_source.beat_log_cycle.delete();
    env.irx_source.beat_log_chan.delete();
    over_before = env.latency_limit_hits[1];
    env.irx_source.hold = 0;
    env.drain();

    // Check that the case was sent as meant
    a_cycle = first.start_cycle;
    b_cycle = env.irx_source.beat_after(chan, a_cycle, 1);
    c_cycle = env.irx_source.beat_after(chan, a_cycle, 2);
    check(first.start_seg == start, $sformatf("%s: F started in segment %0d", label, first.start_seg));
    if (behind != null && behind.start_cycle == b_cycle)
      check(behind.start_seg > 0, $sformatf("%s: G started in segment %0d of B", label, behind.start_seg));
    else if (behind != null)
      check(kind == 3, $sformatf("%s: G started in cycle %0d, B came in cycle %0d", label, behind.start_cycle, b_cycle));
    if (idle_b > 0) check(b_cycle - a_cycle > idle_b, $sformatf("%s: B came %0d cycles after A", label, b_cycle - a_cycle));
    if (c_cycle >= 0)
      check(c_cycle - b_cycle > (env.chan_mode ? 24 : 0) + idle_c, $sformatf("%s: C came %0d cycles after B", label,
                                                                              c_cycle - b_cycle));

    // Report F's latency from A, B and C, and check it from the cycle the specification counts it from
    if (first.out_cycle < 0) begin
      check(0, $sformatf("%s: F never left m_irx", label));
      return;
    end
    base = env.latency_base(first, 1);
    from_base = int'(first.out_cycle - base);
    from_a = int'(first.out_cycle - a_cycle);
    from_b = int'(first.out_cycle - b_cycle);
    from_c = c_cycle >= 0 ? int'(first.out_cycle - c_cycle) : 0;
    text = $sformatf("%s: %s: F latency %0d cycles from A, %0d from B", env.test_name, label, from_a, from_b);
    if (c_cycle >= 0) text = {text, $sformatf(", %0d from C", from_c)};
    text = {text, $sformatf(", counted from %s", base == a_cycle ? "A" : base == b_cycle ? "B" :
                                                    base == c_cycle ? "C" : "another beat")};
    if (lead != null && lead.out_cycle >= 0)
      text = {text, $sformatf(", P %0d from its base", lead.out_cycle - env.latency_base(lead, 1))};
    if (behind != null && behind.out_cycle >= 0)
      text = {text, $sformatf(", G %0d from its base", behind.out_cycle - env.latency_base(behind, 1))};
    if (c_cycle >= 0) text = {text, $sformatf(", C %0d cycles after B", c_cycle - b_cycle)};
    $display("%s", text);
    release_run++;
    if (base == a_cycle && from_base > release_worst[0]) release_worst[0] = from_base;
    if (base == b_cycle && from_base > release_worst[1]) release_worst[1] = from_base;
    if (base == c_cycle && from_base > release_worst[2]) release_worst[2] = from_base;
    if (from_a > release_worst[3]) release_worst[3] = from_a;
    if (from_base > 96) release_over++;

    // The channelized mode counts from B. The base mode counts from A when B follows at once and
    // from B after an idle input, except for a padded F in the last segment of the small build,
    // whose first beat waits for C.
    if (num_seg == 2 && kind == 3 && start == 1)
      check(base == c_cycle, $sformatf("%s: F counted from cycle %0d, C came in %0d", label, base, c_cycle));
    else if (env.chan_mode || idle_b > 0)
      check(base == b_cycle, $sformatf("%s: F counted from cycle %0d, B came in %0d", label, base, b_cycle));
    else check(base == a_cycle, $sformatf("%s: F counted from cycle %0d, A came in %0d", label, base, a_cycle));
    check(from_base <= 96, $sformatf("%s: F left %0d cycles after the beat its latency counts from (limit 96)",
                                     label, from_base));
    check(env.latency_limit_hits[1] == over_before,
          $sformatf("%s: %0d frames of the case over their latency limit", label,
                    env.latency_limit_hits[1] - over_before));
  endtask

  // Every case in each start segment, SecTAG form, offset and suite
  task release_cases(int idle_b, int idle_c);
    int starts[2] = '{num_seg - 1, num_seg > 2 ? 5 : 0};
    string suite_names[2] = '{"GCM-AES-128", "GCM-AES-XPN-256"};
    int offsets[3] = '{0, 30, 50};
    int index = 0;
    int channels = env.chan_mode ? chans : 1;
    int kinds = env.chan_mode ? 3 : 4;
    release_worst = '{0, 0, 0, 0};
    release_over = 0;
    release_run = 0;
    for (int kind = 0; kind < kinds; kind++)
      foreach (starts[s])
        for (int form = 0; form < 2; form++)
          for (int k = 0; k < 6; k++) begin
            int chan = index % channels;
            string label = $sformatf("case %0d, channel %0d, %s, offset %0d, %s, %0d idle cycles before B and %0d before C, F in segment %0d, %s",
                                     index, chan, form == 0 ? "SCI" : "no SCI", offsets[k%3], suite_names[k/3],
                                     idle_b, idle_c, starts[s], release_kind_names[kind]);
            run_release_case(chan, k, form, starts[s], kind, idle_b, idle_c, label);
            index++;
          end
    $display("%s: %0d idle cycles before B and %0d before C: %0d cases run, %0d over 96 cycles, F latency up to %0d cycles from A where counted from A, %0d from B where counted from B, %0d from C where counted from C, and %0d from A in all",
             env.test_name, idle_b, idle_c, release_run, release_over, release_worst[0], release_worst[1],
             release_worst[2], release_worst[3]);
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
    release_setup();
    release_cases(0, 0);
    release_cases(0, 40);
    release_counters();
  endtask

  // The same cases in the base mode, with s_irx idle for 40 cycles between B and C, and then
  // between A and B
  task test_release_gap();
    int figures[2][4];
    release_setup();
    release_cases(0, 40);
    figures[0] = release_worst;
    release_cases(40, 0);
    figures[1] = release_worst;
    release_counters();
    $display("%s: F latency with B at once: up to %0d cycles from its first segment (limit 96)", env.test_name,
             figures[0][0]);
    $display("%s: F latency with the MAC idle before B: up to %0d cycles from B's arrival (limit 96), %0d from its first segment",
             env.test_name, figures[1][1], figures[1][3]);
    if (num_seg == 2)
      $display("%s: padded F in the last segment, waiting for C: up to %0d and %0d cycles from C's arrival (limit 96)",
               env.test_name, figures[0][2], figures[1][2]);
  endtask
