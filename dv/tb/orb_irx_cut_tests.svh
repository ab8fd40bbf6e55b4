  // Secured frames cut by a sop on s_irx, part of class orb_tests

  int irx_cut_cases[3];
  int irx_cut_clean[3];
  string irx_cut_kind_names[3] = '{"at the end of the second beat", "at the end of a later beat",
                                   "inside a beat"};

  // SecYs 0 to 3 have suites 0 to 3 and their own receive SCs, and SecY 4 is the default SecY
  task irx_cut_setup(bit [1:0] mode, bit [1:0] default_mode, bit [1:0] an);
    policy_t p;
    for (int k = 0; k < 4; k++) begin
      p = env.random_policy();
      p.validate = mode;
      p.suite = 2'(k);
      p.conf = k % 2 == 0;
      p.offset = 2'(k % 3);
      p.include_sci = 1;
      p.use_es = 0;
      p.replay = 1;
      env.setup_secy(k, p, an);
    end
    p = env.random_policy();
    p.validate = default_mode;
    p.include_sci = 1;
    p.use_es = 0;
    env.secy_cfg[4] = p;
    env.host.set_secy(4, p);
    env.setup_port(0, 4);
    $display("%s: receive SCs under validateFrames %0d, default SecY under %0d, AN %0d", env.test_name, mode,
             default_mode, an);
  endtask

  // Secured frame with an SCI and SL 0, of SC k or of an unknown SCI, longer than the cut
  function orb_frame irx_cut_secured(int k, bit unknown, int wire_min);
    int plain_len = wire_min + $urandom_range(16, 150) - 32;
    orb_frame frame;
    if (plain_len < 60) plain_len = 60;
    frame = env.make_secured(k, env.tx_an[k], plain_len, unknown ? IRX_UNKNOWN_SCI : IRX_GOOD, 0);
    check(frame.data[15] == 0 && frame.data.size() > wire_min,
          $sformatf("secured frame of %0d bytes with SL %0d, more than %0d bytes with SL 0 asked", frame.data.size(),
                    frame.data[15], wire_min));
    return frame;
  endfunction

  // One case. P fills the segments of the first beat ahead of F, F is cut after cut_segs
  // segments, G starts in the next segment or, when F's cut ends a beat, after idle cycles
  // without a beat, and H follows G.
  task run_irx_cut_case(int kind, int k, bit unknown, int start, int cut_segs, int idle, bit g_untagged);
    int cut_len = 16 * cut_segs;
    int ends_at = start + cut_segs;
    bit beat_end = ends_at % num_seg == 0;
    int beats = (ends_at + num_seg - 1) / num_seg;
    orb_frame lead;
    orb_frame first;
    orb_frame behind;
    orb_frame last;
    longint cut_beat;
    string label;
    int errors_before = failures + env.total_errors() + sys.bus_failures;

    label = $sformatf("cut %s, SecY %0d (suite %0d, %s), %s SCI, F in segment %0d cut after %0d bytes, %0d idle cycles, G %s",
                      irx_cut_kind_names[kind], k, env.secy_cfg[k].suite,
                      choose(env.secy_cfg[k].conf, "confidentiality", "integrity only"),
                      choose(unknown, "unknown", "known"), start, cut_len, idle,
                      choose(g_untagged, "untagged 64 bytes", "secured"));

    // Queue the frames of the case while the source holds
    env.irx_source.hold = 1;
    @(sys.cb);
    if (start > 0) begin
      lead = env.make_plain(16 * start - $urandom_range(0, start == 1 ? 2 : 15), 8 + k, 0, $urandom_range(3) == 0);
      env.irx_source.push(lead);
    end
    first = irx_cut_secured(k, unknown, cut_len);
    while (first.data.size() > cut_len) void'(first.data.pop_back());
    first.cut = 1;
    env.irx_source.push(first);
    if (g_untagged) behind = env.make_plain(64, 9 + k);
    else behind = env.make_secured(k, env.tx_an[k], $urandom_range(20, 200), IRX_GOOD, 0);
    env.irx_source.push(behind);
    last = env.make_secured((k + 1) % 4, env.tx_an[(k+1)%4], $urandom_range(20, 300), IRX_GOOD, 0);
    env.irx_source.push(last);
    env.irx_source.pause_after = beat_end && idle > 0 ? beats : 0;
    env.irx_source.pause_cycles = idle;
    env.irx_source.beat_log_cycle.delete();
    env.irx_source.beat_log_chan.delete();
    env.irx_source.hold = 0;
    env.drain(1000);
    irx_cut_cases[kind]++;

    // Check that the case was sent as meant
    check(first.start_seg == start, $sformatf("%s: F started in segment %0d", label, first.start_seg));
    check(behind.start_seg == ends_at % num_seg, $sformatf("%s: G started in segment %0d", label, behind.start_seg));
    cut_beat = beats > 1 ? env.irx_source.beat_after(0, first.start_cycle, beats - 1) : first.start_cycle;
    // The bus rules are broken by the cut, so s_irx_ready may fall for G's beat
    if (beat_end) begin
      check(env.irx_source.beat_after(0, cut_beat, 1) == behind.start_cycle,
            $sformatf("%s: another beat came between the beat that ends F and G's beat", label));
      check(behind.start_cycle > cut_beat + idle,
            $sformatf("%s: G came %0d cycles after the beat that ends F", label, behind.start_cycle - cut_beat));
    end
    else check(behind.start_cycle == cut_beat, $sformatf("%s: G came in cycle %0d, F's cut in %0d", label,
                                                           behind.start_cycle, cut_beat));

    // Each frame left once, in order; the scoreboard has compared its err bit, and the content of
    // every frame but a cut one
    check(first.out_cycle >= 0, $sformatf("%s: F never left m_irx", label));
    check(behind.out_cycle >= 0, $sformatf("%s: G never left m_irx", label));
    check(last.out_cycle >= 0, $sformatf("%s: H never left m_irx", label));
    if (failures + env.total_errors() + sys.bus_failures == errors_before) irx_cut_clean[kind]++;
    else $display("%s: case failed: %s", env.test_name, label);
  endtask

  // Cuts at the end of the second beat in every start segment, suite, SCI and gap, then the controls
  task irx_cut_cases_of_mode();
    int gaps[4] = '{0, 1, 5, 40};
    int starts[$];
    int index = 0;
    if (num_seg == 8) starts = '{0, 3, 5, 7};
    else starts = '{0, 1};
    for (int k = 0; k < 4; k++)
      for (int unknown = 0; unknown < 2; unknown++)
        foreach (gaps[g]) begin
          int start = starts[(g + k + unknown) % starts.size()];
          run_irx_cut_case(0, k, unknown[0], start, 2 * num_seg - start, gaps[g], index % 2 == 0);
          index++;
        end

    // A later beat, so that F's SecTAG and a full ICV fit in the cut frame of the small build
    for (int k = 0; k < 4; k++)
      for (int unknown = 0; unknown < 2; unknown++) begin
        int start = starts[$urandom_range(starts.size() - 1)];
        int beats = num_seg == 8 ? 3 : $urandom_range(4, 6);
        run_irx_cut_case(1, k, unknown[0], start, beats * num_seg - start, gaps[$urandom_range(3)], $urandom_range(1));
      end

    // Cuts inside a beat, where G starts in the beat of the cut
    for (int k = 0; k < 4; k++)
      for (int unknown = 0; unknown < 2; unknown++) begin
        int start = starts[$urandom_range(starts.size() - 1)];
        int segs;
        do segs = $urandom_range(3, 4 * num_seg); while ((start + segs) % num_seg == 0);
        run_irx_cut_case(2, k, unknown[0], start, segs, 0, $urandom_range(1));
      end
  endtask

  // Secured frames with SL 0 cut by a sop under each validateFrames mode
  task test_irx_cut();
    bit [1:0] modes[3] = '{`ORB_VAL_STRICT, `ORB_VAL_CHECK, `ORB_VAL_DISABLED};
    env.irx_source.log_beats = 1;
    for (int m = 0; m < 3; m++) begin
      irx_cut_setup(modes[m], modes[(m+1)%3], 2'(m));
      irx_cut_cases_of_mode();
      $display("%s: InPktsInErr the model expects on SecYs 0 to 4: %0d %0d %0d %0d %0d", env.test_name,
               env.model.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_IN_ERR], env.model.irx_secy_cnt[1][`ORB_CNT_IN_PKTS_IN_ERR],
               env.model.irx_secy_cnt[2][`ORB_CNT_IN_PKTS_IN_ERR], env.model.irx_secy_cnt[3][`ORB_CNT_IN_PKTS_IN_ERR],
               env.model.irx_secy_cnt[4][`ORB_CNT_IN_PKTS_IN_ERR]);
      env.check_counters(5, 4);
    end
    foreach (irx_cut_cases[kind])
      $display("%s: frames cut %s: %0d cases, %0d without a failing check", env.test_name, irx_cut_kind_names[kind],
               irx_cut_cases[kind], irx_cut_clean[kind]);
    $display("%s: %0d counter reads compared with the model", env.test_name, env.host.counter_reads);
  endtask
