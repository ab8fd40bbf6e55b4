// Top-level tests

// Links the egress of one engine to the ingress of the other
class orb_pair_link extends orb_stream_hook;
  orb_env near;
  orb_env far;
  bytes_t plain[4][$];
  int compared;
  int errors;

  virtual function void frame_event(string stream, orb_frame frame);
    case (stream)
      "plain": plain[frame.chan].push_back(frame.data);
      "link": far.frame_event("s_irx", frame.copy());
      "peer_plain": begin
        bytes_t expected;
        if (frame.err) return;
        if (plain[frame.chan].size() == 0) begin
          errors++;
          $display("FAIL pair: plain frame out on channel %0d with none sent", frame.chan);
          return;
        end
        expected = plain[frame.chan].pop_front();
        compared++;
        if (expected != frame.data) begin
          errors++;
          if (errors < 10)
            $display("FAIL pair: frame %0d differs end to end (%0d bytes in, %0d out)", compared,
                     expected.size(), frame.data.size());
        end
      end
      default: ;
    endcase
  endfunction
endclass

class orb_tests;
  string test_name;
  int size;
  orb_env env;
  orb_env peer;
  orb_pair_link link;
  virtual orb_sys_if sys;
  virtual orb_sys_if peer_sys;
  int failures;
  int num_secy;
  int num_rxsc;
  int num_rule;
  int num_seg;
  int max_sof;

  function new(string test_name, int num_seg, int max_sof, int num_secy, int num_rxsc, int num_rule,
               virtual orb_sys_if sys, virtual orb_stream_if s_etx, virtual orb_stream_if m_etx,
               virtual orb_stream_if s_irx, virtual orb_stream_if m_irx, virtual orb_axil_if axil);
    this.test_name = test_name;
    this.num_seg = num_seg;
    this.max_sof = max_sof;
    this.num_secy = num_secy;
    this.num_rxsc = num_rxsc;
    this.num_rule = num_rule;
    this.sys = sys;
    env = new("engine", num_seg, max_sof, num_secy, num_rxsc, num_rule, sys, s_etx, m_etx, s_irx,
              m_irx, axil);
    env.test_name = {"tb_", test_name};
    failures = 0;
  endfunction

  function void add_peer(virtual orb_sys_if peer_sys, virtual orb_stream_if s_etx,
                         virtual orb_stream_if m_etx, virtual orb_stream_if s_irx,
                         virtual orb_stream_if m_irx, virtual orb_axil_if axil);
    this.peer_sys = peer_sys;
    peer = new("peer", num_seg, max_sof, num_secy, num_rxsc, num_rule, peer_sys, s_etx, m_etx,
               s_irx, m_irx, axil);
    peer.test_name = env.test_name;
    link = new();
    link.near = env;
    link.far = peer;
    env.partner = link;
    peer.partner = link;
    env.etx_sink.passive = 1;
  endfunction

  function void check(bit condition, string text);
    if (!condition) begin
      failures++;
      $display("[%0d] %s: FAIL %s", sys.cb.cycle, env.test_name, text);
    end
  endfunction

  // Reset, wait for the counter sweep and enable the install interrupts. The tests named chan_
  // run the large build in the channelized mode.
  task bring_up();
    bit chan = test_name.len() > 5 && test_name.substr(0, 4) == "chan_";
    sys.chan_mode = chan;
    env.set_mode(chan);
    if (peer != null) begin
      peer_sys.chan_mode = chan;
      peer.set_mode(chan);
    end
    sys.rst = 1;
    if (peer != null) peer_sys.rst = 1;
    env.host.axil.idle();
    if (peer != null) peer.host.axil.idle();
    // Drive the first engine's s_irx idle in a pair too, so it never starts from random state
    env.start(1);
    if (peer != null) peer.start(0);
    repeat (8) @(sys.cb);
    sys.set_reset(0);
    if (peer != null) peer_sys.set_reset(0);
    $display("%s: reset released at cycle %0d", env.test_name, sys.cb.cycle);
    env.host.init();
    if (peer != null) peer.host.init();
    $display("%s: engine ready at cycle %0d", env.test_name, sys.cb.cycle);
  endtask

  task run();
    bring_up();
    case (test_name)
      "smoke": test_smoke();
      "suites": test_suites();
      "ingress_errors": test_ingress_errors();
      "random": test_random();
      "corners": test_corners();
      "reset": test_reset();
      "perf": test_perf();
      "rollover": test_rollover();
      "lowpn": test_lowpn();
      "pair": test_pair();
      "tshark": test_tshark();
      "tokens": test_tokens();
      "ec_bits": test_ec_bits();
      "exhaust": test_exhaust();
      "cut": test_cut();
      "review": test_review();
      "an_switch": test_an_switch();
      "commit_flight": test_commit_flight();
      "reset_held": test_reset_held();
      "outcomes": test_outcomes();
      "short_ends": test_short_ends();
      "release_gap": test_release_gap();
      "finish_beat": test_finish_beat();
      "three_ends": test_three_ends();
      "sl_length": test_sl_length();
      "snapshot": test_snapshot();
      "irx_cut": test_irx_cut();
      default: run_chan_test();
    endcase
    finish();
  endtask

  // Tests of the channelized mode, which only the large build has
  task run_chan_test();
    if (num_seg != 8) begin
      check(0, {"the small build has no channelized mode for test ", test_name});
      return;
    end
    if (!$value$plusargs("CHANNELS=%d", chans)) chans = NUM_CHAN;
    case (test_name)
      "chan_smoke": test_chan_smoke();
      "chan_perf": test_chan_perf();
      "chan_latency": test_chan_latency();
      "chan_rollover": test_chan_rollover();
      "chan_random": test_chan_random();
      "chan_install_end": test_chan_install_end();
      "chan_corners": test_chan_corners();
      "chan_stall_tokens": test_chan_stall_tokens();
      "chan_isolation": test_chan_isolation();
      "chan_stalled_installs": test_chan_stalled_installs();
      "chan_lowpn": test_chan_lowpn();
      "chan_mode": test_chan_mode();
      "chan_pair": test_chan_pair();
      "chan_release_latency": test_chan_release_latency();
      "chan_finish_beat": test_finish_beat();
      default: check(0, {"unknown test ", test_name});
    endcase
  endtask

  task finish();
    int total;
    env.drain();
    if (peer != null) peer.drain();
    check(sys.etx_cuts == env.cuts_sent, $sformatf("s_etx carried %0d sops inside open frames, %0d were sent",
                                                   sys.etx_cuts, env.cuts_sent));
    check(sys.irx_cuts == env.irx_cuts_sent, $sformatf("s_irx carried %0d sops inside open frames, %0d were sent",
                                                       sys.irx_cuts, env.irx_cuts_sent));
    check(env.etx_sink.max_starts <= max_sof && env.etx_sink.max_ends <= max_sof,
          $sformatf("m_etx carried %0d starts and %0d ends in one beat (limit %0d)",
                    env.etx_sink.max_starts, env.etx_sink.max_ends, max_sof));
    env.summary();
    env.report_coverage();
    $display("%s: ended at cycle %0d", env.test_name, sys.cb.cycle);
    total = failures + env.total_errors() + sys.bus_failures + sys.chan_failures;
    if (sys.bus_failures != 0)
      $display("%s: %0d bus rule failures on the engine's ports", env.test_name, sys.bus_failures);
    if (sys.chan_failures != 0)
      $display("%s: %0d channel rule failures on the engine's ports", env.test_name, sys.chan_failures);
    if (env.chan_mode)
      $display("%s: beats per channel: s_etx %0d %0d %0d %0d, m_etx %0d %0d %0d %0d, s_irx %0d %0d %0d %0d, m_irx %0d %0d %0d %0d",
               env.test_name, env.etx_source.chan_beats[0], env.etx_source.chan_beats[1],
               env.etx_source.chan_beats[2], env.etx_source.chan_beats[3], env.etx_sink.chan_beats[0],
               env.etx_sink.chan_beats[1], env.etx_sink.chan_beats[2], env.etx_sink.chan_beats[3],
               env.irx_source.chan_beats[0], env.irx_source.chan_beats[1], env.irx_source.chan_beats[2],
               env.irx_source.chan_beats[3], env.irx_sink.chan_beats[0], env.irx_sink.chan_beats[1],
               env.irx_sink.chan_beats[2], env.irx_sink.chan_beats[3]);
    if (peer != null) begin
      peer.summary();
      total += peer.total_errors() + link.errors + peer_sys.bus_failures;
      $display("%s: %0d frames compared end to end, %0d plain frames left over", env.test_name,
               link.compared, link.plain[0].size() + link.plain[1].size() + link.plain[2].size() +
               link.plain[3].size());
    end
    // Finish normally so that the coverage data is written; the run script reads the verdict
    if (total == 0) $display("PASS");
    else $display("FAIL: %0d errors", total);
  endtask

  // Send frames to every SecY and SC in use and wait for them
  task traffic(int secy_count, int frames, int max_len = 1518, int error_percent = 0);
    for (int i = 0; i < frames; i++) begin
      int target = $urandom_range(secy_count - 1);
      env.etx_source.push(env.make_plain(env.random_length(max_len), target, $urandom_range(5) == 0,
                                         $urandom_range(40) == 0));
      if (peer == null) env.irx_source.push(env.random_ingress(secy_count, error_percent));
    end
  endtask

  // Registers, the reset configuration and one SecY per suite
  task test_smoke();
    bit [31:0] word;
    orb_frame frame;

    // Identify the build
    env.host.axil.read(`ORB_REG_BUILD, word);
    check(word == (num_seg == 8 ? 32'h40804028 : 32'h10201012), $sformatf("BUILD reads %h", word));

    // Error responses
    env.axil.expect_error = 1;
    env.axil.write_simple(16'h0FF0, 32'h1);
    check(env.axil.last_bresp == 2'b10, "write to an unmapped address not answered SLVERR");
    env.axil.read(16'h0FF0, word);
    check(env.axil.last_rresp == 2'b10 && word == 0, "read of an unmapped address not SLVERR and 0");
    env.axil.write_simple(`ORB_REG_COMMIT, 32'h5);
    check(env.axil.last_bresp == 2'b10, "COMMIT with op 5 not answered SLVERR");
    env.axil.expect_error = 0;

    // Frames under the reset configuration pass unchanged
    $display("%s: frames under the reset configuration", env.test_name);
    for (int i = 0; i < 6; i++) begin
      env.etx_source.push(env.make_plain(60 + 50 * i, i));
      env.irx_source.push(env.make_plain(60 + 50 * i, i));
    end
    env.drain();
    env.check_counters(1, 1);

    // One SecY per suite with confidentiality
    $display("%s: one SecY per suite", env.test_name);
    for (int s = 0; s < 4; s++) begin
      policy_t p = env.random_policy();
      p.suite = 2'(s);
      p.conf = 1;
      env.setup_secy(s, p, 2'(s));
    end
    env.setup_port(0, 0);
    env.setup_rules(4);
    traffic(4, 48, 600);
    env.drain();
    env.check_counters(4, 4);
  endtask

  // Every suite, offset and SecTAG form on both directions, over short and straddling lengths
  task test_suites();
    int lengths[$] = '{14, 15, 16, 20, 33, 45, 46, 47, 48, 49, 50, 59, 60, 61, 62, 63, 64, 65, 66,
                       71, 72, 79, 80, 81, 95, 96, 97, 100, 111, 112, 113, 127, 128, 129, 143, 144,
                       200, 255, 256, 257, 511, 1518};
    int per_round = num_secy > 12 ? 12 : num_secy;
    int combo = 0;
    int round = 0;
    env.irx_source.gap_percent = 15;
    while (combo < 48) begin
      int used = 0;
      $display("%s: round %0d from combination %0d", env.test_name, round, combo);
      for (int i = 0; i < per_round && combo < 48; i++) begin
        policy_t p = env.random_policy();
        p.suite = 2'(combo % 4);
        p.conf = (combo / 4) % 4 != 0;
        p.offset = p.conf ? 2'((combo / 4) % 4 - 1) : 2'(0);
        p.include_sci = (combo / 16) == 0;
        p.use_es = (combo / 16) == 1;
        p.window = 8;
        env.setup_secy(i, p, 2'(round % 4));
        combo++;
        used++;
      end
      env.setup_port(0, 2 % used);
      if (round == 0) env.setup_rules(per_round);
      for (int i = 0; i < used; i++) begin
        foreach (lengths[j]) begin
          env.etx_source.push(env.make_plain(lengths[j], i));
          env.irx_source.push(env.make_secured(i, env.tx_an[i], lengths[j], IRX_GOOD));
        end
      end
      env.drain(5000);
      env.check_counters(used, used);
      round++;
    end
  endtask

  // Every ingress error case under Strict, Check and Disabled
  task test_ingress_errors();
    bit [1:0] modes[3] = '{`ORB_VAL_STRICT, `ORB_VAL_CHECK, `ORB_VAL_DISABLED};
    for (int m = 0; m < 3; m++) begin
      $display("%s: validateFrames %0d", env.test_name, modes[m]);
      for (int i = 0; i < 4; i++) begin
        policy_t p = env.random_policy();
        p.validate = modes[m];
        p.suite = 2'(i);
        p.conf = (i % 2) == 0;
        p.replay = 1;
        p.window = 0;
        env.setup_secy(i, p, 2'(m));
      end
      env.setup_port(0, 0);

      // Send every case, then every case again with err on its last segment
      for (int with_err = 0; with_err < 2; with_err++) begin
        if (with_err) $display("%s: validateFrames %0d with input err", env.test_name, modes[m]);
        for (int k = 0; k < IRX_KIND_COUNT; k++) begin
          for (int i = 0; i < 4; i++) begin
            irx_kind_t kind = irx_kind_t'(k);
            bit [1:0] an = kind == IRX_NO_SA ? env.unused_an(i) : env.tx_an[i];
            orb_frame frame = env.make_secured(i, an, $urandom_range(14, 300), kind);
            if (with_err) frame.err = 1;
            env.irx_source.push(frame);
            env.irx_source.push(env.make_secured(i, env.tx_an[i], $urandom_range(60, 200), IRX_GOOD));
          end
        end
        env.drain();
        env.check_counters(4, 4);
      end
    end
    check(env.irx_err_compared > 0, "no frame with input err passed to be compared");
  endtask

  // Reconfiguration events under saturated traffic in both directions
  string event_names[7] = '{"key installs with AN switch", "lowestPN commits", "rule updates",
                             "SecY policy commits", "receive SC changes", "port commits",
                             "counter reads"};
  int event_counts[7];

  task test_random();
    int secy_count = num_secy > 8 ? 8 : num_secy;
    int target_events = size > 0 ? size : 60;
    int check_every = 250;
    int total = 0;
    string text;
    env.etx_source.idle_seg_percent = 3;
    env.irx_source.idle_seg_percent = 3;
    env.etx_sink.ready_percent = 90;
    env.irx_sink.ready_percent = 90;
    env.axil.delay_percent = 30;
    for (int i = 0; i < secy_count; i++) env.setup_secy(i, env.random_policy(), 0);
    env.setup_port(0, 0);
    env.setup_rules(secy_count);
    foreach (event_counts[i]) event_counts[i] = 0;
    $display("%s: %0d events on %0d SecYs under saturated traffic", env.test_name, target_events, secy_count);
    env.start_feeding(0, secy_count, 3000, 20);
    while (total < target_events) begin
      int kind;
      reconfigure_one(secy_count, kind);
      event_counts[kind]++;
      total++;
      if (total % check_every == 0 || total == target_events) begin
        env.stop_feeding();
        env.drain(6000);
        env.check_counters(secy_count, secy_count);
        $display("%s: %0d events, %0d egress and %0d ingress frames, %0d errors at cycle %0d", env.test_name,
                 total, env.etx_in, env.irx_in, env.total_errors() + failures, sys.cb.cycle);
        $fflush();
        if (total < target_events) env.start_feeding(0, secy_count, 3000, 20);
      end
    end
    text = "";
    foreach (event_counts[i]) text = {text, $sformatf("%s%s %0d", choose(i == 0, "", ", "), event_names[i], event_counts[i])};
    $display("%s: events: %s, total %0d", env.test_name, text, total);
  endtask

  // One random reconfiguration event, returning its kind
  task automatic reconfigure_one(input int secy_count, output int kind);
    int target = $urandom_range(secy_count - 1);
    longint response_cycle;
    kind = $urandom_range(6);
    case (kind)
      0: rollover(target);
      1: begin
        int slot = 4 * target + env.tx_an[target];
        bit [63:0] pn = env.peer_pn[slot] + 64'($urandom_range(0, 3));
        if (pn > 3) pn -= 64'($urandom_range(0, 2));
        env.host.set_lowest_pn(slot, pn, response_cycle);
      end
      2: env.set_da_rule(target, target, 2'($urandom_range(2)));
      3: begin
        policy_t p = env.secy_cfg[target];
        p.validate = 2'($urandom_range(2));
        p.replay = $urandom_range(1);
        p.window = $urandom_range(16);
        p.conf = $urandom_range(1);
        p.offset = 2'($urandom_range(2));
        env.secy_cfg[target] = p;
        env.host.set_secy(target, p);
      end
      4: begin
        rxsc_t sc = env.rxsc_cfg[target];
        if (!sc.valid) sc.valid = 1;
        else if ($urandom_range(3) == 0) sc.valid = 0;
        else sc.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
        env.host.set_rxsc(target, sc);
        env.rxsc_cfg[target] = sc;
      end
      5: begin
        port_t port = env.port_cfg;
        port.etx_secy = 6'($urandom_range(secy_count - 1));
        if ($urandom_range(1)) begin
          port.irx_secy = 6'($urandom_range(secy_count - 1));
          port.implicit_sci = env.secy_cfg[port.irx_secy].sci;
        end
        env.port_cfg = port;
        env.host.set_port(port);
      end
      default: begin
        int ingress = $urandom_range(1);
        int entity = $urandom_range(2);
        int count = ingress ? (entity == 0 ? `ORB_IRX_SECY_CNT : entity == 1 ? `ORB_IRX_SC_CNT : `ORB_IRX_SA_CNT) :
                              (entity == 0 ? `ORB_ETX_SECY_CNT : entity == 1 ? `ORB_ETX_SC_CNT : `ORB_ETX_SA_CNT);
        int index = entity == 2 ? 4 * target + $urandom_range(3) : target;
        env.host.read_partial(ingress[0], entity, index, $urandom_range(count - 1));
      end
    endcase
  endtask

  // Install the next AN on both sides, then switch transmit and peer to it
  task rollover(int target);
    bit [1:0] an = env.tx_an[target] + 1;
    sa_t key = env.random_key(env.secy_cfg[target].suite);
    int cycles;
    longint response_cycle;
    env.rx_keys[4*target+an] = key;
    env.host.install(1, 4 * target + an, key, 1, cycles);
    env.rx_installed[4*target+an] = 1;
    env.peer_pn[4*target+an] = 1;
    env.tx_keys[4*target+an] = key;
    env.host.install(0, 4 * target + an, key, 1, cycles);
    env.host.set_encoding_an(target, an, response_cycle);
    env.tx_an[target] = an;
  endtask

  // Corner cases of the specification
  task test_corners();
    policy_t p;
    bit [31:0] word;
    longint response_cycle;
    int cycles;

    // XPN receive across a wrap of the lower half with lowestPN just below it
    $display("%s: XPN lower-half wrap", env.test_name);
    p = env.random_policy();
    p.suite = `ORB_SUITE_XPN128;
    p.window = 4;
    p.include_sci = 1;
    env.setup_secy(0, p, 0, 64'h0000_0002_FFFF_FFF8);
    p.suite = `ORB_SUITE_XPN256;
    env.setup_secy(1, p, 0, 64'h0000_0000_FFFF_FFFA);
    env.setup_port(0, 0);
    env.setup_rules(4);
    for (int i = 0; i < 24; i++) begin
      int sc = (i / 4) % 2;
      int len = i % 4 == 3 ? 64 + 5 * i : 20 + i;
      env.etx_source.push(env.make_plain(len, sc));
      env.irx_source.push(env.make_secured(sc, 0, len, i == 9 ? IRX_LATE : IRX_GOOD, i % 8 == 1 ? 2 : 0));
    end
    env.drain();
    env.check_counters(2, 2);

    // An AN switch between two frames in one beat
    $display("%s: AN switch under back-to-back 64-byte frames", env.test_name);
    p = env.random_policy();
    p.suite = `ORB_SUITE_AES128;
    env.setup_secy(2, p, 0);
    rollover(2);
    for (int k = 0; k < 6; k++) begin
      for (int i = 0; i < 40; i++) env.etx_source.push(env.make_plain(64, 2));
      repeat ($urandom_range(5, 20)) @(sys.cb);
      env.host.set_encoding_an(2, 2'(k % 2 == 0 ? 0 : 1), response_cycle);
      env.tx_an[2] = 2'(k % 2 == 0 ? 0 : 1);
    end
    env.drain();

    // Reinstall the AN left behind while its frames are held by output backpressure
    $display("%s: install into the previous AN with its frames held", env.test_name);
    env.etx_sink.ready_percent = 0;
    for (int i = 0; i < 12; i++) env.etx_source.push(env.make_plain(200, 2));
    repeat (30) @(sys.cb);
    begin
      bit [1:0] old_an = env.tx_an[2];
      sa_t key = env.random_key(p.suite);
      fork
        begin
          env.host.set_encoding_an(2, old_an ^ 2'd1, response_cycle);
          env.tx_an[2] = old_an ^ 2'd1;
          for (int i = 0; i < 4; i++) env.etx_source.push(env.make_plain(120, 2));
          env.host.install(0, 4 * 2 + old_an, key, 1, cycles);
        end
        begin
          repeat (300) @(sys.cb);
          env.etx_sink.ready_percent = 100;
        end
      join
    end
    env.drain();

    // Exhaustion reached with frames in flight, then a new key in the same AN
    $display("%s: PN exhaustion", env.test_name);
    env.host.set_thresholds(32'hFFFF_FFF0, 64'hFFFF_FFFF_FFFF_FFF0);
    p = env.random_policy();
    p.suite = `ORB_SUITE_AES256;
    env.setup_secy(3, p, 1, 64'hFFFF_FFFC);
    for (int i = 0; i < 8; i++) env.etx_source.push(env.make_plain(64 + i, 3));
    env.drain();
    env.host.axil.read(`ORB_REG_TX_PN_EXH_MAP + 16'(4 * ((4 * 3 + 1) / 32)), word);
    check(word[(4*3+1)%32], $sformatf("exhaustion bit of SA 13 clear (map word %h)", word));
    env.host.axil.read(`ORB_REG_TX_PN_THR_MAP + 16'(4 * ((4 * 3 + 1) / 32)), word);
    check(word[(4*3+1)%32], $sformatf("threshold bit of SA 13 clear (map word %h)", word));
    env.host.install(0, 4 * 3 + 1, env.random_key(p.suite), 1, cycles);
    for (int i = 0; i < 4; i++) env.etx_source.push(env.make_plain(100, 3));
    env.drain();

    // Disable the slot in use in both directions
    $display("%s: disabled SAs", env.test_name);
    env.host.disable_sa(0, 4 * 3 + 1);
    env.host.disable_sa(1, 4 * 3 + 1);
    for (int i = 0; i < 3; i++) begin
      env.etx_source.push(env.make_plain(90, 3));
      env.irx_source.push(env.make_secured(3, 1, 90, IRX_GOOD));
    end
    env.drain();
    env.check_counters(4, 4);

    // Offset 50 on short secure data, and SL under 48
    $display("%s: offset 50 and short frames", env.test_name);
    p = env.random_policy();
    p.conf = 1;
    p.offset = `ORB_OFS_50;
    env.setup_secy(4, p, 0);
    env.setup_rules(5);
    for (int len = 14; len < 80; len++) begin
      env.etx_source.push(env.make_plain(len, 4));
      env.irx_source.push(env.make_secured(4, 0, len, IRX_GOOD));
    end
    env.drain();

    // Malformed tags
    $display("%s: malformed SecTAGs", env.test_name);
    for (int i = 0; i < 8; i++) begin
      env.irx_source.push(env.make_secured(4, 0, 80 + i, IRX_V_BIT));
      env.irx_source.push(env.make_secured(4, 0, 80 + i, IRX_ES_SC));
      env.irx_source.push(env.make_secured(4, 0, 80 + i, IRX_SC_SCB));
      env.irx_source.push(env.make_secured(4, 0, 30 + i, IRX_SL_WRONG));
      env.irx_source.push(env.make_secured(4, 0, 90, IRX_GOOD));
    end
    env.drain();
    env.check_counters(5, 5);
  endtask

  // Reset alone, in mid-traffic and an access in the first cycle after it
  task test_reset();
    bit [31:0] word;
    policy_t p;

    // Reset alone, then a read issued in the first cycle after it
    $display("%s: reset alone", env.test_name);
    env.reset_engine(4);
    env.host.axil.read(`ORB_REG_ID, word);
    check(word == `ORB_ID_VALUE, $sformatf("ID read right after reset gives %h", word));
    env.host.init();

    // Reset with traffic in both directions and frames open on both inputs
    for (int k = 0; k < 3; k++) begin
      $display("%s: reset in mid-traffic, pass %0d", env.test_name, k);
      p = env.random_policy();
      env.setup_secy(0, p, 0);
      env.setup_secy(1, env.random_policy(), 0);
      env.setup_port(0, 0);
      env.setup_rules(2);
      env.etx_sink.ready_percent = 70;
      traffic(2, 40, 2000, 10);
      env.irx_source.push(env.make_secured(0, 0, 9000, IRX_GOOD));
      env.etx_source.push(env.make_plain(9000, 0));
      repeat ($urandom_range(60, 200)) @(sys.cb);

      // Reset while a long frame is open on s_irx, so its tail arrives after reset
      while (env.irx_source.current == null || env.irx_source.current.data.size() < 9000) @(sys.cb);
      env.reset_engine($urandom_range(1, 6));

      // A write in the first cycle after reset waits for the sweep
      env.host.axil.write_simple(`ORB_REG_IRQ_ENABLE, 32'h3);
      env.host.axil.read(`ORB_REG_IRQ_ENABLE, word);
      check(word == 32'h3, $sformatf("IRQ_ENABLE reads %h after a write in the first cycle", word));
      env.drain(6000);
      env.check_counters(2, 2);
    end

    // Reset in mid-traffic, then a commit and frames offered from the first cycle after it
    for (int k = 0; k < 2; k++) begin
      longint accept_cycle;
      longint response_cycle;
      $display("%s: commit and frames in the first cycles after reset, pass %0d", env.test_name, k);
      env.setup_secy(0, env.random_policy(), 0);
      env.setup_port(0, 0);
      env.setup_rules(1);
      traffic(1, 30, 1500, 0);
      repeat ($urandom_range(80, 300)) @(sys.cb);
      env.reset_engine($urandom_range(1, 4));
      for (int i = 0; i < 10; i++) begin
        env.etx_source.push(env.make_plain(60 + 24 * i, 0));
        env.irx_source.push(env.make_plain(60 + 24 * i, 0));
      end
      p = '{default: 0};
      p.validate = `ORB_VAL_STRICT;
      p.protect = 1;
      if (k == 0) begin
        env.secy_cfg[0] = p;
        env.host.set_secy(0, p);
      end else begin
        port_t port = '{default: 0};
        port.etx_action = `ORB_ACT_DROP;
        env.port_cfg = port;
        env.host.set_port(port);
      end
      accept_cycle = env.axil.last_accept;
      response_cycle = env.axil.last_response;
      $display("%s: first commit after reset accepted in cycle %0d, answered in %0d", env.test_name,
               accept_cycle, response_cycle);
      env.drain(6000);
      env.host.init();
      env.check_counters(1, 1);
    end

    // Traffic after the last reset
    env.setup_secy(0, env.random_policy(), 0);
    env.setup_port(0, 0);
    traffic(1, 20, 1518, 0);
    env.drain();
    env.check_counters(1, 1);
  endtask

  // Throughput and latency at one size, under GCM-AES-XPN-256 with the SA changing every frame
  task test_perf();
    int count = 4;
    int frames;
    real use_percent;
    longint window;
    string label = size > 0 ? $sformatf("%0d bytes", size) : "random mix";

    for (int i = 0; i < count; i++) begin
      policy_t p = env.random_policy();
      p.suite = `ORB_SUITE_XPN256;
      p.conf = 1;
      p.include_sci = 1;
      p.window = 64;
      env.setup_secy(i, p, 0);
    end
    env.setup_port(0, 0);
    env.setup_rules(count);
    frames = size == 0 ? 60 : size < 200 ? 400 : size < 2000 ? 60 : 12;

    // Saturated egress
    env.etx_source.hold = 1;
    for (int i = 0; i < frames; i++)
      env.etx_source.push(env.make_plain(size > 0 ? size : $urandom_range(64, 9216), i % count));
    env.etx_sink.clear_stats();
    env.etx_source.hold = 0;
    env.drain(6000);
    window = env.etx_sink.last_cycle - env.etx_sink.first_cycle + 1;
    use_percent = 100.0 * env.etx_sink.segments / (real'(num_seg) * window);
    $display("%s: egress %s: %0d frames, %0d segments in %0d cycles, segment use %0.2f%% (target 98%%)",
             env.test_name, label, env.etx_sink.frames, env.etx_sink.segments, window, use_percent);
    check(use_percent >= 98.0, $sformatf("egress segment use %0.2f%% below 98%%", use_percent));

    // Saturated ingress
    env.irx_source.hold = 1;
    for (int i = 0; i < frames; i++)
      env.irx_source.push(env.make_secured(i % count, 0, size > 0 ? size : $urandom_range(64, 9216), IRX_GOOD, 0));
    env.irx_source.clear_stats();
    env.irx_source.measure = 1;
    env.irx_source.hold = 0;

    // Read counters while the frames flow
    repeat (6) begin
      repeat (20) @(sys.cb);
      env.host.read_partial(1, `ORB_KIND_SC, 0, `ORB_CNT_IN_PKTS_OK);
      env.host.read_partial(1, `ORB_KIND_SA, 4, `ORB_CNT_SA_IN_PKTS_OK);
      env.host.read_partial(1, `ORB_KIND_SECY, 2, `ORB_CNT_IN_OCTETS_DECRYPTED);
    end
    env.drain(6000);
    env.irx_source.measure = 0;
    $display("%s: ingress %s: %0d frames in %0d beats, s_irx_ready low on %0d offered beats (target 0)",
             env.test_name, label, env.irx_source.frames, env.irx_source.beats,
             env.irx_source.ready_low_valid_cycles);
    check(env.irx_source.ready_low_valid_cycles == 0, "s_irx_ready fell under saturated ingress");
    $display("%s: %s: first-segment latency egress %0d, ingress %0d cycles (limit 96)",
             env.test_name, label, env.latency_max[0], env.latency_max[1]);
    check(env.latency_limit_hits[0] == 0 && env.latency_limit_hits[1] == 0, "latency over 96 cycles");
    env.check_counters(count, count);
  endtask

  // Key installs: timing on an idle engine, then repeated rollovers under saturated ingress
  task test_rollover();
    int cycles;
    int rounds = size > 0 ? size : 6;
    sa_t key;
    policy_t p;

    // Transmit and receive install of one key, back to back
    p = env.random_policy();
    p.suite = `ORB_SUITE_XPN256;
    env.setup_secy(0, p, 0);
    key = env.random_key(p.suite);
    env.host.install(0, 1, key, 1, cycles);
    $display("%s: egress install on an idle engine took %0d cycles (limit 600)", env.test_name, cycles);
    check(cycles <= 600, "egress install over 600 cycles");
    env.host.install(1, 1, key, 1, cycles);
    $display("%s: ingress install on an idle engine took %0d cycles (limit 600)", env.test_name, cycles);
    check(cycles <= 600, "ingress install over 600 cycles");

    // Rollovers while 64-byte frames saturate ingress and egress sees backpressure
    for (int i = 1; i < 4; i++) begin
      p.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
      env.setup_secy(i, p, 0);
    end
    env.setup_port(0, 0);
    env.setup_rules(4);
    env.etx_sink.ready_percent = 60;
    env.irx_source.measure = 1;
    for (int r = 0; r < rounds; r++) begin
      $display("%s: rollover %0d at cycle %0d", env.test_name, r, sys.cb.cycle);
      for (int i = 0; i < 120; i++) begin
        env.irx_source.push(env.make_secured(i % 4, env.tx_an[i%4], 64, IRX_GOOD, 0));
        if (i % 3 == 0) env.etx_source.push(env.make_plain(64 + i, i % 4));
      end
      rollover(r % 4);
      env.drain(6000);
    end
    env.irx_source.measure = 0;
    $display("%s: s_irx_ready low on %0d offered beats during rollovers (target 0)", env.test_name,
             env.irx_source.ready_low_valid_cycles);
    check(env.irx_source.ready_low_valid_cycles == 0, "s_irx_ready fell during rollovers");
    env.check_counters(4, 4);
  endtask

  // lowestPN commits while long frames of the same SA are in flight
  task test_lowpn();
    longint response_cycle;
    for (int s = 0; s < 2; s++) begin
      policy_t p = env.random_policy();
      p.suite = s == 0 ? `ORB_SUITE_AES128 : `ORB_SUITE_XPN128;
      p.replay = 1;
      p.window = 0;
      env.setup_secy(s, p, 0, s == 0 ? 64'd1 : 64'h0000_0001_FFFF_FF00);
    end
    env.setup_port(0, 0);
    for (int k = 0; k < 8; k++) begin
      int sc = k % 2;
      bit [63:0] base = env.peer_pn[4*sc];
      $display("%s: lowestPN commits during 1518-byte frames, pass %0d", env.test_name, k);
      for (int i = 0; i < 12; i++) env.irx_source.push(env.make_secured(sc, 0, 1518, IRX_GOOD, 0));
      repeat ($urandom_range(10, 60)) @(sys.cb);
      env.host.set_lowest_pn(4 * sc, base + 64'($urandom_range(2, 10)), response_cycle);
      env.drain();
    end
    env.check_counters(2, 2);
  endtask

  // Two engines back to back with mirrored keys
  task test_pair();
    int secy_count = num_secy > 6 ? 6 : num_secy;
    int rounds = size > 0 ? size : 4;
    env.etx_source.gap_percent = 5;
    peer.irx_sink.ready_percent = 90;
    for (int i = 0; i < secy_count; i++) begin
      policy_t p = env.random_policy();
      if (i != 0 && !p.use_es) p.include_sci = 1;
      pair_secy(i, p, 0);
    end
    env.setup_port(0, 0);
    env.setup_rules(secy_count);
    peer.setup_port(0, 0);
    for (int r = 0; r < rounds; r++) begin
      $display("%s: pair round %0d at cycle %0d", env.test_name, r, sys.cb.cycle);
      for (int i = 0; i < 40; i++)
        env.etx_source.push(env.make_plain(env.random_length(2000), $urandom_range(secy_count - 1)));
      pair_rollover($urandom_range(secy_count - 1));
      env.drain(6000);
      peer.drain(6000);
    end
    $display("%s: events: key installs with AN switch %0d, total %0d", env.test_name, rounds, rounds);
    env.check_counters(secy_count, 0);
    peer.check_counters(secy_count, secy_count);
  endtask

  // Program a transmit SecY on the near engine and its mirror on the far one
  task pair_secy(int index, policy_t policy, bit [1:0] an);
    sa_t key;
    int cycles;
    longint response_cycle;
    rxsc_t sc;
    if (policy.use_es && !policy.include_sci) policy.sci = {env.sa_pool[index], 16'h0001};
    env.secy_cfg[index] = policy;
    peer.secy_cfg[index] = policy;
    env.host.set_secy(index, policy);
    peer.host.set_secy(index, policy);
    key = env.random_key(policy.suite);
    sc = '{valid: 1, off: 0, secy: 6'(index), sci: policy.sci};
    peer.host.set_rxsc(index, sc);
    peer.host.install(1, 4 * index + an, key, 1, cycles);
    env.host.install(0, 4 * index + an, key, 1, cycles);
    env.host.set_encoding_an(index, an, response_cycle);
    env.tx_an[index] = an;
  endtask

  task pair_rollover(int index);
    bit [1:0] an = env.tx_an[index] + 1;
    sa_t key = env.random_key(env.secy_cfg[index].suite);
    int cycles;
    longint response_cycle;
    peer.host.install(1, 4 * index + an, key, 1, cycles);
    env.host.install(0, 4 * index + an, key, 1, cycles);
    env.host.set_encoding_an(index, an, response_cycle);
    env.tx_an[index] = an;
  endtask

  // Egress frames in all four suites written for tshark
  task test_tshark();
    string path;
    if (!$value$plusargs("DUMP=%s", path)) path = "egress_frames.txt";
    env.dump_fd = $fopen(path, "w");
    check(env.dump_fd != 0, {"cannot open ", path});
    for (int s = 0; s < 4; s++) begin
      policy_t p = env.random_policy();
      p.suite = 2'(s);
      p.conf = s % 2;
      p.include_sci = s < 2;
      p.use_es = s == 2;
      p.use_scb = s == 3;
      env.setup_secy(s, p, 2'(s));
    end
    env.setup_port(0, 0);
    env.setup_rules(4);
    for (int i = 0; i < 32; i++) env.etx_source.push(env.make_plain(14 + 37 * i, i % 4));
    env.drain();
    $fclose(env.dump_fd);
    env.dump_fd = 0;
    $display("%s: %0d egress frames written to %s", env.test_name, env.etx_out, path);
  endtask
  // Poll the snapshot of one SA until it agrees with the model; a read accepted 100 or more cycles after the change must agree
  task expect_snapshot(bit ingress, int slot, longint since, string what);
    bit match;
    longint accept_cycle;
    forever begin
      env.host.check_sa_state(ingress, slot, match, accept_cycle, 0);
      if (match) begin
        $display("%s: %s shows in the snapshot read %0d cycles after it (limit 100)", env.test_name,
                 what, accept_cycle - since);
        break;
      end
      if (accept_cycle - since >= 100) begin
        env.host.check_sa_state(ingress, slot, match, accept_cycle, 1);
        check(0, $sformatf("%s not in the snapshot read %0d cycles after it", what, accept_cycle - since));
        break;
      end
    end
  endtask

  // Install the next AN of a SecY in both directions, switch to it and commit a lowestPN
  task token_round(int target, bit loaded);
    bit [1:0] an = env.tx_an[target] + 1;
    int slot = 4 * target + an;
    sa_t key = env.random_key(env.secy_cfg[target].suite);
    bit [63:0] pn = 64'($urandom_range(1, 1000));
    string load = choose(loaded, "saturated link", "idle link");
    longint response_cycle;
    int cycles;

    // Transmit install
    env.tx_keys[slot] = key;
    env.host.install(0, slot, key, pn, cycles);
    $display("%s: %s: transmit install took %0d cycles (limit 600 unless its output was held)", env.test_name,
             load, cycles);
    if (!loaded) check(cycles <= 600, $sformatf("transmit install took %0d cycles on an idle link", cycles));
    expect_snapshot(0, slot, env.host.install_done_cycle, {load, ": transmit install"});

    // Receive install
    env.rx_keys[slot] = key;
    env.host.install(1, slot, key, pn, cycles);
    env.rx_installed[slot] = 1;
    env.peer_pn[slot] = pn;
    $display("%s: %s: receive install took %0d cycles (limit 600 unless its output was held)", env.test_name,
             load, cycles);
    if (!loaded) check(cycles <= 600, $sformatf("receive install took %0d cycles on an idle link", cycles));
    if (!loaded) env.cov.hit(7);
    expect_snapshot(1, slot, env.host.install_done_cycle, {load, ": receive install"});

    // Commits in each direction
    env.host.set_encoding_an(target, an, response_cycle);
    env.tx_an[target] = an;
    env.host.set_lowest_pn(slot, pn + 3, response_cycle);
    env.peer_pn[slot] = pn + 3;
    expect_snapshot(1, slot, response_cycle, {load, ": lowestPN commit"});
  endtask

  // Install and commit tokens on an idle link, a saturated link and with each output held
  task test_tokens();
    policy_t p;
    longint response_cycle;
    int cycles;
    bit done;
    for (int i = 0; i < 2; i++) begin
      p = env.random_policy();
      p.window = 0;
      env.setup_secy(i, p, 0);
    end
    env.setup_port(0, 0);
    env.setup_rules(2);

    // Idle link, then frames on the new SAs
    $display("%s: install and commit on an idle link", env.test_name);
    repeat (200) @(sys.cb);
    token_round(0, 0);
    for (int i = 0; i < 4; i++) begin
      env.etx_source.push(env.make_plain(64 + 100 * i, 0));
      env.irx_source.push(env.make_secured(0, env.tx_an[0], 64 + 100 * i, IRX_GOOD, 0));
    end
    env.drain();

    // Saturated link in both directions on the other SecY
    $display("%s: install and commit under saturated traffic", env.test_name);
    env.start_feeding(1, 1, 1518);
    repeat (300) @(sys.cb);
    token_round(0, 1);
    env.stop_feeding();
    for (int i = 0; i < 4; i++) begin
      env.etx_source.push(env.make_plain(64 + 100 * i, 0));
      env.irx_source.push(env.make_secured(0, env.tx_an[0], 64 + 100 * i, IRX_GOOD, 0));
    end
    env.drain();
    env.check_counters(2, 2);

    // Egress install and commit while m_etx_ready is held low behind queued frames
    for (int direction = 0; direction < 2; direction++) begin
      bit [1:0] an = env.tx_an[0] + 1;
      int slot = 4 * 0 + an;
      sa_t key = env.random_key(env.secy_cfg[0].suite);
      bit done_while_held;
      $display("%s: %s install and commit with %s held low", env.test_name,
               choose(direction == 0, "transmit", "receive"), choose(direction == 0, "m_etx_ready", "m_irx_ready"));
      if (direction == 0) env.etx_sink.ready_percent = 0;
      else env.irx_sink.ready_percent = 0;
      for (int i = 0; i < 16; i++) begin
        if (direction == 0) env.etx_source.push(env.make_plain(600, 1));
        else env.irx_source.push(env.make_secured(1, env.tx_an[1], 600, IRX_GOOD, 0));
      end
      repeat (100) @(sys.cb);
      done = 0;
      fork
        begin
          if (direction == 0) begin
            env.tx_keys[slot] = key;
            env.host.install(0, slot, key, 1, cycles);
            env.host.set_encoding_an(0, an, response_cycle);
            env.tx_an[0] = an;
          end else begin
            env.rx_keys[slot] = key;
            env.host.install(1, slot, key, 1, cycles);
            env.rx_installed[slot] = 1;
            env.peer_pn[slot] = 1;
            env.host.set_lowest_pn(slot, 64'd2, response_cycle);
            env.peer_pn[slot] = 2;
            env.rx_keys[slot] = key;
          end
          done = 1;
        end
        begin
          repeat (2000) @(sys.cb);
          done_while_held = done;
          env.etx_sink.ready_percent = 100;
          env.irx_sink.ready_percent = 100;
        end
      join
      env.cov.hit(6);
      $display("%s: install took %0d cycles, %s while the output was held", env.test_name, cycles,
               choose(done_while_held, "completed", "waited"));
      check(done, "install or commit not complete after the output moved");
      if (direction == 0) for (int i = 0; i < 4; i++) env.etx_source.push(env.make_plain(100 + i, 0));
      else for (int i = 0; i < 4; i++) env.irx_source.push(env.make_secured(0, an, 100 + i, IRX_GOOD, 0));
      env.drain();
    end
    env.check_counters(2, 2);
    back_to_back_installs();
  endtask

  // Two installs per direction under saturated traffic of SecY 1, the second staged as soon as
  // the first command has its response, so that its command waits for the engine. The host
  // checks both against 600 cycles from their command writes.
  task back_to_back_installs();
    bit [1:0] an[2];
    sa_t key[2];
    longint accept_cycle[2];
    int cycles[2];
    longint response_cycle;
    $display("%s: two installs per direction back to back under saturated traffic", env.test_name);
    env.start_feeding(1, 1, 1518);
    repeat (300) @(sys.cb);
    for (int direction = 0; direction < 2; direction++) begin
      bit ingress = direction == 1;
      for (int k = 0; k < 2; k++) begin
        an[k] = env.tx_an[0] + 2'(k + 1);
        if (direction == 0) key[k] = env.random_key(env.secy_cfg[0].suite);
        env.host.install_begin(ingress, 4 * 0 + an[k], key[k], 1, accept_cycle[k]);
      end
      for (int k = 0; k < 2; k++) begin
        env.host.install_end(ingress, 4 * 0 + an[k], key[k], 1, accept_cycle[k], cycles[k]);
        if (ingress) begin
          env.rx_keys[an[k]] = key[k];
          env.rx_installed[an[k]] = 1;
          env.peer_pn[an[k]] = 1;
        end else env.tx_keys[an[k]] = key[k];
      end
      $display("%s: %s installs back to back took %0d and %0d cycles from their command writes (limit 600)",
               env.test_name, choose(ingress, "receive", "transmit"), cycles[0], cycles[1]);
    end
    env.stop_feeding();

    // Frames on both new SAs
    for (int k = 0; k < 2; k++) begin
      env.host.set_encoding_an(0, an[k], response_cycle);
      env.tx_an[0] = an[k];
      for (int i = 0; i < 4; i++) begin
        env.etx_source.push(env.make_plain(80 + 50 * i, 0));
        env.irx_source.push(env.make_secured(0, an[k], 80 + 50 * i, IRX_GOOD, 0));
      end
      env.drain();
    end
    env.check_counters(2, 2);
  endtask

  // Every E and C combination under each validateFrames mode, with good and bad ICVs
  task test_ec_bits();
    bit [1:0] modes[3] = '{`ORB_VAL_STRICT, `ORB_VAL_CHECK, `ORB_VAL_DISABLED};
    for (int m = 0; m < 3; m++) begin
      $display("%s: E and C bits under validateFrames %0d", env.test_name, modes[m]);
      for (int i = 0; i < 4; i++) begin
        policy_t p = env.random_policy();
        p.validate = modes[m];
        p.suite = 2'(i);
        p.conf = 1;
        p.offset = 2'(i % 3);
        p.replay = 1;
        p.window = 0;
        env.setup_secy(i, p, 2'(m));
      end
      env.setup_port(0, 0);
      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < 4; i++) begin
          for (int ec = 0; ec < 4; ec++) begin
            for (int bad = 0; bad < 2; bad++) begin
              int len = round == 0 ? $urandom_range(60, 400) : $urandom_range(20, 59);
              env.irx_source.push(env.make_secured_ec(i, env.tx_an[i], len, ec[1], ec[0], bad[0]));
              env.irx_source.push(env.make_secured(i, env.tx_an[i], $urandom_range(60, 120), IRX_GOOD, 0));
            end
          end
        end
      end
      env.drain();
      env.check_counters(4, 4);
    end
  endtask

  // Transmit SAs of a 32-bit and an XPN suite driven past their last PN
  task test_exhaust();
    bit [63:0] last_pn[2] = '{64'hFFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF};
    bit [31:0] word;
    bit match;
    longint accept_cycle;
    int cycles;
    env.host.set_thresholds(32'hFFFF_FF00, 64'hFFFF_FFFF_FFFF_FF00);
    for (int i = 0; i < 2; i++) begin
      policy_t p = env.random_policy();
      p.suite = i == 0 ? `ORB_SUITE_AES128 : `ORB_SUITE_XPN256;
      env.setup_secy(i, p, 1, last_pn[i] - 2);
    end
    env.setup_port(0, 0);
    env.setup_rules(2);
    for (int i = 0; i < 2; i++) begin
      env.host.check_sa_state(0, 4 * i + 1, match, accept_cycle);
      $display("%s: %s SA installed 3 PNs before its last", env.test_name, choose(i == 0, "32-bit", "XPN"));
    end

    // Frames past the last PN in one burst, so the exhausting frame is in flight when the next arrives
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 2; i++) for (int n = 0; n < 4; n++) env.etx_source.push(env.make_plain(64 + 20 * n, i));
      env.drain();
      for (int i = 0; i < 2; i++) begin
        env.host.check_sa_state(0, 4 * i + 1, match, accept_cycle);
        check(match, $sformatf("SA %0d snapshot differs after burst %0d", 4 * i + 1, k));
      end
    end
    env.host.axil.read(`ORB_REG_TX_PN_EXH_MAP, word);
    check(word[1] && word[5], $sformatf("exhaustion bits of SAs 1 and 5 not both set (map word %h)", word));
    env.check_counters(2, 2);

    // A new install clears the exhausted state
    for (int i = 0; i < 2; i++) begin
      sa_t key = env.random_key(env.secy_cfg[i].suite);
      env.tx_keys[4*i+1] = key;
      env.host.install(0, 4 * i + 1, key, 7, cycles);
      env.host.check_sa_state(0, 4 * i + 1, match, accept_cycle);
      check(match, $sformatf("SA %0d snapshot differs after its reinstall", 4 * i + 1));
      for (int n = 0; n < 3; n++) env.etx_source.push(env.make_plain(90, i));
    end
    env.axil.write_simple(`ORB_REG_TX_PN_EXH_MAP, 32'hFFFF_FFFF);
    env.axil.write_simple(`ORB_REG_TX_PN_THR_MAP, 32'hFFFF_FFFF);
    env.drain();
    env.check_counters(2, 2);
  endtask

  // A sop inside an open frame on s_etx, for each egress outcome
  task test_cut();
    bit [31:0] word;
    int cuts = 0;
    policy_t p;
    int rounds = size > 0 ? size : 3;
    p = env.random_policy();
    p.conf = 1;
    env.setup_secy(0, p, 0);
    p = env.random_policy();
    p.conf = 0;
    p.include_sci = 0;
    env.setup_secy(1, p, 0);
    p = env.random_policy();
    env.secy_cfg[2] = p;
    env.host.set_secy(2, p);
    env.setup_port(0, 0);
    env.setup_rules(3);
    env.etx_source.idle_seg_percent = 10;
    env.etx_sink.ready_percent = 80;
    for (int r = 0; r < rounds; r++) begin
      $display("%s: cut frames, round %0d", env.test_name, r);
      for (int i = 0; i < 40; i++) begin
        int target = $urandom_range(4);
        int da = target < 3 ? target : target == 3 ? num_rule - 2 : num_rule - 1;
        orb_frame frame = env.make_plain($urandom_range(40, 700), da, 0, $urandom_range(15) == 0);
        if ($urandom_range(2) == 0) begin
          int keep = 16 * $urandom_range(1, (frame.data.size() - 1) / 16);
          while (frame.data.size() > keep) void'(frame.data.pop_back());
          frame.cut = 1;
          cuts++;
        end else if ($urandom_range(3) == 0) begin
          frame.err = 1;
        end
        env.etx_source.push(frame);
      end
      env.etx_source.push(env.make_plain(100, 0));
      env.drain();
      env.host.read_cut_frames(word);
      $display("%s: ETX_CUT_FRAMES reads %0d, model %0d", env.test_name, word, env.model.cut_frames);
      check(word == 32'(env.model.cut_frames),
            $sformatf("ETX_CUT_FRAMES reads %0d, expected %0d", word, env.model.cut_frames));
      env.model.cut_frames = 0;
      env.check_counters(3, 2);
    end
    $display("%s: %0d frames cut on s_etx", env.test_name, cuts);
    check(env.etx_err_compared > 0, "no egress frame with input err left to be compared");
  endtask

  // Review cases: restage during an install drain, receive SC commit under traffic, two lowestPN commits in one frame
  task test_review();
    policy_t p;
    longint accept_cycle;
    longint response_cycle;
    int cycles;
    bit match;
    for (int i = 0; i < 2; i++) begin
      p = env.random_policy();
      p.suite = `ORB_SUITE_AES256;
      p.replay = 1;
      p.window = 0;
      p.validate = `ORB_VAL_STRICT;
      env.setup_secy(i, p, 0);
    end
    env.setup_port(0, 0);
    env.setup_rules(2);

    // S2: restage the key while an install waits for frames of its slot held at each output
    for (int direction = 0; direction < 2; direction++) begin
      sa_t key = env.random_key(`ORB_SUITE_AES256);
      sa_t other = env.random_key(`ORB_SUITE_AES256);
      bit ingress = direction == 1;
      $display("%s: S2, %s key restaged during the install drain", env.test_name, choose(ingress, "receive", "transmit"));
      if (ingress) env.irx_sink.ready_percent = 0;
      else env.etx_sink.ready_percent = 0;
      for (int i = 0; i < 12; i++) begin
        if (ingress) env.irx_source.push(env.make_secured(0, 0, 300, IRX_GOOD, 0));
        else env.etx_source.push(env.make_plain(300, 0));
      end
      repeat (60) @(sys.cb);

      // The command response can itself wait for the output, so release it in parallel
      fork
        begin
          env.host.install_begin(ingress, 0, key, 64'd40, accept_cycle);
          env.host.stage_key(ingress, other, 64'd9000);
          $display("%s: S2 restaged by cycle %0d, command accepted in %0d", env.test_name, sys.cb.cycle, accept_cycle);
        end
        begin
          repeat (200) @(sys.cb);
          env.irx_sink.ready_percent = 100;
          env.etx_sink.ready_percent = 100;
        end
      join
      env.host.install_end(ingress, 0, key, 64'd40, accept_cycle, cycles);
      if (ingress) begin
        env.rx_keys[0] = key;
        env.peer_pn[0] = 40;
        for (int i = 0; i < 6; i++) env.irx_source.push(env.make_secured(0, 0, 80 + 40 * i, IRX_GOOD, 0));
      end else begin
        env.tx_keys[0] = key;
        for (int i = 0; i < 6; i++) env.etx_source.push(env.make_plain(80 + 40 * i, 0));
      end
      env.drain();
      env.host.check_sa_state(ingress, 0, match, accept_cycle);
      check(match, "snapshot after the restaged install differs");
    end
    env.check_counters(2, 2);

    // S3: receive SC commits while that SC carries saturated traffic
    for (int k = 0; k < 2; k++) begin
      rxsc_t sc = env.rxsc_cfg[0];
      longint bound;
      int last_out;
      $display("%s: S3, receive SC commit %0d under saturated traffic of the SC", env.test_name, k);
      env.irx_log = 1;
      env.irx_log_in.delete();
      env.irx_log_out.delete();
      env.start_feeding(0, 1, k == 0 ? 1518 : 9216);
      repeat (400) @(sys.cb);
      if (k == 0) sc.sci = {8'h02, 8'h77, 32'($urandom), 16'h0001};
      else sc.secy = 6'd1;
      env.host.set_rxsc(0, sc);
      accept_cycle = env.axil.last_accept;
      response_cycle = env.axil.last_response;
      env.rxsc_cfg[0] = sc;
      repeat (300) @(sys.cb);
      env.stop_feeding();
      env.drain();
      env.irx_log = 0;

      // The write response follows the delivery of the SC's frames accepted up to the write
      bound = accept_cycle;
      foreach (env.irx_log_in[i]) if (env.irx_log_in[i] <= accept_cycle && env.irx_log_out[i] > bound) bound = env.irx_log_out[i];
      $display("%s: S3 commit accepted in cycle %0d, earlier frames out by %0d, response in %0d (%0d cycles after)",
               env.test_name, accept_cycle, bound, response_cycle, response_cycle - bound);
      check(response_cycle <= bound + 100,
            $sformatf("receive SC commit answered %0d cycles after its SC drained (limit 100)", response_cycle - bound));
    end
    env.check_counters(2, 2);

    // M1: two lowestPN commits during one long frame of that SA
    for (int k = 0; k < 3; k++) begin
      int slot = 4 * 1 + env.tx_an[1];
      bit [63:0] base;
      longint first_response;
      longint long_start;
      longint frames_before;
      $display("%s: M1, two lowestPN commits during one 9,000-byte frame, pass %0d", env.test_name, k);
      for (int i = 0; i < 3; i++) env.irx_source.push(env.make_secured(1, env.tx_an[1], 100, IRX_GOOD, 0));
      env.drain();
      base = env.peer_pn[slot];
      frames_before = env.irx_source.frames;
      env.irx_source.push(env.make_secured(1, env.tx_an[1], 9000, IRX_GOOD, 0));
      while (env.irx_source.frames == frames_before) @(sys.cb);
      long_start = sys.cb.cycle;
      env.host.set_lowest_pn(slot, base + 1000, first_response);
      env.host.set_lowest_pn(slot, base - 2 + 64'(k), response_cycle);
      $display("%s: M1 commits answered %0d and %0d cycles after the long frame started (%0d beats long)",
               env.test_name, first_response - long_start, response_cycle - long_start, (9000 + 32) / (16 * num_seg));
      check(env.irx_source.current != null, "second lowestPN commit answered after the long frame was sent");

      // A PN below the long frame's own tells whether the later commit won
      env.peer_pn[slot] = base - 1;
      for (int i = 0; i < 6; i++) env.irx_source.push(env.make_secured(1, env.tx_an[1], 120, IRX_GOOD, 0));
      env.drain();
    end
    env.check_counters(2, 2);
  endtask

  // Plain lengths of 5 and 7 segments, which stay odd with either SecTAG and the ICV, so that
  // back-to-back frames end inside a beat at every other boundary of the small build
  function int mid_beat_length(int pick);
    int lengths[16] = '{73, 74, 75, 76, 77, 78, 79, 80, 105, 106, 107, 108, 109, 110, 111, 112};
    return lengths[pick % 16];
  endfunction

  // AN switches between frames of one SecY that meet in one beat, with the commit swept cycle by cycle
  task test_an_switch();
    int frames = num_seg == 8 ? 20 : 16;
    int window = num_seg == 8 ? 12 : 16;
    int sweeps = size > 0 ? size : 2;
    bit [1:0] peer_an = 0;
    longint response_cycle;
    int cycles;
    policy_t p;
    sa_t key;

    // One SecY with transmit and receive SAs at AN 0 and AN 1
    p = env.random_policy();
    p.validate = `ORB_VAL_STRICT;
    env.setup_secy(0, p, 0);
    key = env.random_key(p.suite);
    env.tx_keys[1] = key;
    env.host.install(0, 1, key, 1, cycles);
    env.rx_keys[1] = key;
    env.host.install(1, 1, key, 1, cycles);
    env.rx_installed[1] = 1;
    env.peer_pn[1] = 1;
    env.setup_port(0, 0);
    env.setup_rules(1);

    for (int sweep = 0; sweep < sweeps; sweep++) begin
      int len = mid_beat_length(8 * (sweep % 2) + sweep / 2);
      $display("%s: sweep %0d, %0d frames of %0d bytes, commit 0 to %0d cycles after the first is accepted",
               env.test_name, sweep, frames, len, window - 1);
      for (int delay = 0; delay < window; delay++) begin
        bit [1:0] next_an = env.tx_an[0] ^ 2'd1;
        int switch_at = 1 + (delay + sweep * window) % (frames - 1);
        longint frames_before;

        // Stage the AN and queue both bursts, the peer switching AN at one frame
        env.axil.write_simple(`ORB_REG_TXSC_AN, {30'h0, next_an});
        env.etx_source.hold = 1;
        env.irx_source.hold = 1;
        for (int i = 0; i < frames; i++) begin
          env.etx_source.push(env.make_plain(len, 0));
          env.irx_source.push(env.make_secured(0, i < switch_at ? peer_an : peer_an ^ 2'd1, len, IRX_GOOD));
        end
        peer_an ^= 2'd1;

        // Release the bursts and commit a fixed number of cycles after the first egress frame
        frames_before = env.etx_source.frames;
        env.etx_source.hold = 0;
        env.irx_source.hold = 0;
        while (env.etx_source.frames == frames_before) @(sys.cb);
        repeat (delay) @(sys.cb);
        env.host.commit_encoding_an(0, next_an, response_cycle);
        env.tx_an[0] = next_an;
        env.drain();
      end
      $display("%s: after sweep %0d, frames of two ANs met in %0d s_etx, %0d m_etx and %0d s_irx beats",
               env.test_name, sweep, env.an_switch_hits[0], env.an_switch_hits[1], env.an_switch_hits[2]);
    end
    check(env.an_switch_hits[0] > 0, "no s_etx beat held the tail of an old-AN frame and the start of a new-AN frame");
    check(env.an_switch_hits[1] > 0, "no m_etx beat held frames of one SecY on two ANs");
    check(env.an_switch_hits[2] > 0, "no s_irx beat held frames of one receive SC with two ANs");
    env.check_counters(1, 1);
  endtask

  // Rule, encoding AN and SA disable commits with one, two and three frames of the SecY in flight
  task test_commit_flight();
    string names[3] = '{"rule", "TXSC_AN", "SA disable"};
    int ops[3] = '{`ORB_TOK_RULE, `ORB_TOK_TXSC_AN, 17};
    int passes = size > 0 ? size : 1;
    int cycles;
    sa_t key;

    // SecY 0 with transmit SAs at AN 0 and AN 1, and SecY 1 as another target of its rule
    for (int i = 0; i < 2; i++) env.setup_secy(i, env.random_policy(), 0);
    key = env.random_key(env.secy_cfg[0].suite);
    env.tx_keys[1] = key;
    env.host.install(0, 1, key, 1, cycles);
    env.setup_port(0, 0);
    env.setup_rules(2);
    env.etx_log = 1;

    for (int pass = 0; pass < passes; pass++) begin
      for (int o = 0; o < 3; o++) begin
        for (int count = 1; count <= 3; count++) begin
          longint response_cycle;
          longint accept_cycle;
          longint frames_before;
          int in_flight = 0;
          int slot = env.tx_an[0];
          rule_t rule = '{default: 0};

          // Stage the change before the frames go
          if (o == 0) begin
            rule.valid = 1;
            rule.da = env.da_pool[0];
            rule.da_mask = 48'hFFFF_FFFF_FFFF;
            rule.action = count == 1 ? `ORB_ACT_BYPASS : count == 2 ? `ORB_ACT_DROP : `ORB_ACT_PROTECT;
            rule.secy = 6'(count == 3);
            env.host.stage_rule(rule);
          end
          if (o == 1) env.axil.write_simple(`ORB_REG_TXSC_AN, {30'h0, env.tx_an[0] ^ 2'd1});

          // Commit once the last of the frames has started, and send as many behind it
          env.etx_log_sc.delete();
          env.etx_log_in.delete();
          env.etx_log_out.delete();
          frames_before = env.etx_source.frames;
          for (int i = 0; i < count; i++) env.etx_source.push(env.make_plain($urandom_range(60, 300), 0));
          while (env.etx_source.frames < frames_before + count) @(sys.cb);
          case (o)
            0: env.host.commit_rule(0, rule, response_cycle);
            1: begin
              env.host.commit_encoding_an(0, env.tx_an[0] ^ 2'd1, response_cycle);
              env.tx_an[0] ^= 2'd1;
            end
            default: env.host.disable_begin(0, slot, accept_cycle, response_cycle);
          endcase
          for (int i = 0; i < count; i++) env.etx_source.push(env.make_plain($urandom_range(60, 300), 0));
          if (o == 2) env.host.disable_end(0, accept_cycle);
          env.drain();

          // Count the frames of SecY 0 accepted by the response and not yet out at it
          foreach (env.etx_log_sc[i])
            if (env.etx_log_sc[i] == 0 && env.etx_log_in[i] <= response_cycle && env.etx_log_out[i] >= response_cycle)
              in_flight++;
          env.cov.commit_frames(ops[o], in_flight);
          $display("%s: %s commit answered in cycle %0d with %0d frames of SecY 0 in flight (%0d sent before it)",
                   env.test_name, names[o], response_cycle, in_flight, count);
          check(in_flight == count, $sformatf("%s commit found %0d frames in flight, %0d were sent", names[o],
                                              in_flight, count));

          // Restore the rule or the SA
          if (o == 0) env.set_da_rule(0, 0, `ORB_ACT_PROTECT);
          if (o == 2) begin
            key = env.random_key(env.secy_cfg[0].suite);
            env.tx_keys[slot] = key;
            env.host.install(0, slot, key, 1, cycles);
          end
        end
      end
      env.check_counters(2, 2);
    end
    env.etx_log = 0;
  endtask

  // Port activity while reset is high and right after it
  int reset_faults;
  int reset_offers;
  longint reset_release;
  longint first_accept[4];

  function void reset_fault(string text);
    reset_faults++;
    check(0, text);
  endfunction

  // Watch every port: nothing accepted or offered by the engine during reset, and each output quiet
  // after reset until its input has taken a beat
  task watch_reset();
    virtual orb_stream_if s_etx = env.etx_source.vif;
    virtual orb_stream_if m_etx = env.etx_sink.vif;
    virtual orb_stream_if s_irx = env.irx_source.vif;
    virtual orb_stream_if m_irx = env.irx_sink.vif;
    virtual orb_axil_if axil = env.axil.vif;
    string names[4] = '{"s_etx", "s_irx", "AXI write", "AXI read"};
    bit was_reset = 0;
    bit quiet[2] = '{0, 0};
    forever begin
      bit accepted[4];
      @(sys.cb);
      accepted[0] = s_etx.monitor_cb.valid && s_etx.monitor_cb.ready;
      accepted[1] = s_irx.monitor_cb.valid && s_irx.monitor_cb.ready;
      accepted[2] = axil.monitor_cb.awvalid && axil.monitor_cb.awready;
      accepted[3] = axil.monitor_cb.arvalid && axil.monitor_cb.arready;
      if (sys.rst) begin
        foreach (accepted[i]) if (accepted[i]) reset_fault({names[i], " accepted a transfer during reset"});
        if (axil.monitor_cb.awready || axil.monitor_cb.wready || axil.monitor_cb.arready)
          reset_fault("AXI ready high during reset");
        if (m_etx.monitor_cb.valid) reset_fault("m_etx valid during reset");
        if (m_irx.monitor_cb.valid) reset_fault("m_irx valid during reset");
        if (axil.monitor_cb.bvalid || axil.monitor_cb.rvalid) reset_fault("AXI response valid during reset");
        was_reset = 1;
        continue;
      end

      // The counter sweep starts in the first cycle after reset, so nothing is accepted in it
      if (was_reset) begin
        was_reset = 0;
        reset_release = sys.cb.cycle;
        quiet = '{1, 1};
        foreach (first_accept[i]) first_accept[i] = -1;
        reset_offers = {axil.monitor_cb.arvalid, axil.monitor_cb.awvalid, s_irx.monitor_cb.valid,
                        s_etx.monitor_cb.valid};
        foreach (accepted[i]) if (accepted[i]) reset_fault({names[i], " accepted a transfer in the first cycle after reset"});
      end
      if (quiet[0] && m_etx.monitor_cb.valid) reset_fault("m_etx valid after reset before s_etx took a beat");
      if (quiet[1] && m_irx.monitor_cb.valid) reset_fault("m_irx valid after reset before s_irx took a beat");
      if (accepted[0]) quiet[0] = 0;
      if (accepted[1]) quiet[1] = 0;
      foreach (accepted[i]) if (accepted[i] && first_accept[i] < 0) first_accept[i] = sys.cb.cycle - reset_release;
    end
  endtask

  // Reset with the ingress pipeline held full, then a beat on each input and an AXI read and write
  // in the first cycle after reset
  task test_reset_held();
    int passes = size > 0 ? size : 4;
    string shapes[4] = '{"the held beats", "a tail ending in segment 0 before a start",
                         "a start in segment 0", "a beat of tail and a tail ending before a start"};
    fork
      watch_reset();
    join_none
    for (int pass = 0; pass < passes; pass++) begin
      policy_t p = env.random_policy();
      int shape = pass % 4;
      int stalled = 0;
      longint last_beats;
      bit [31:0] status;
      bit read_done;
      bit write_done;
      longint accept_cycle;
      longint response_cycle;

      p.validate = `ORB_VAL_STRICT;
      env.setup_secy(0, p, 0);
      env.setup_port(0, 0);
      env.setup_rules(1);

      // Fill the ingress pipeline behind m_irx_ready held low
      env.irx_sink.ready_percent = 0;
      last_beats = env.irx_source.beats;
      for (int waited = 0; stalled < 40 && waited < 4000; waited++) begin
        while (env.irx_source.queue.size() < 4)
          env.irx_source.push(env.make_secured(0, 0, mid_beat_length($urandom_range(15)), IRX_GOOD));
        while (env.etx_source.queue.size() < 2) env.etx_source.push(env.make_plain(mid_beat_length($urandom_range(15)), 0));
        @(sys.cb);
        stalled = env.irx_source.beats == last_beats ? stalled + 1 : 0;
        last_beats = env.irx_source.beats;
      end
      check(stalled >= 40, "s_irx never stalled behind m_irx_ready held low");
      $display("%s: pass %0d: s_irx stalled with %0d ingress frames held, reset with %s offered",
               env.test_name, pass, env.irx_outstanding(), shapes[shape]);

      // Reset, shaping the beats that wait at the inputs in its last cycle
      sys.set_reset(1);
      repeat ($urandom_range(0, 5)) @(sys.cb);
      while (env.irx_source.queue.size() > 2) void'(env.irx_source.queue.pop_back());
      while (env.etx_source.queue.size() > 2) void'(env.etx_source.queue.pop_back());
      case (shape)
        1: begin
          env.irx_source.offer_tail(9);
          env.etx_source.offer_tail(9);
        end
        2: begin
          env.irx_source.offer_tail(0);
          env.etx_source.offer_tail(0);
        end
        3: begin
          env.irx_source.offer_tail(16 * num_seg + 9);
          env.etx_source.offer_tail(16 * num_seg + 9);
        end
        default: ;
      endcase
      while (env.irx_source.queue.size() < 2) env.irx_source.push(env.make_plain(mid_beat_length($urandom_range(15)), 0));
      while (env.etx_source.queue.size() < 2) env.etx_source.push(env.make_plain(mid_beat_length($urandom_range(15)), 0));
      @(sys.cb);
      env.forget_engine();

      // Offer a read and a write so that both are seen in the first cycle after reset
      read_done = 0;
      write_done = 0;
      fork
        begin
          env.axil.read(`ORB_REG_STATUS, status, 1);
          read_done = 1;
        end
        begin
          env.axil.write(`ORB_REG_IRQ_ENABLE, 32'h3, accept_cycle, response_cycle, 1);
          write_done = 1;
        end
      join_none
      sys.set_reset(0);
      env.irx_sink.ready_percent = 100;
      wait (read_done && write_done);
      check(reset_offers == 4'hF, $sformatf("not every port was offered a transfer in the first cycle after reset (%b)",
                                             reset_offers));
      check(status[0], "STATUS.INIT_DONE clear in the read offered in the first cycle after reset");
      check(first_accept[3] >= 0 && first_accept[3] <= 1024,
            $sformatf("read offered in the first cycle after reset accepted %0d cycles later (sweep limit 1,024)",
                      first_accept[3]));
      env.drain();
      $display("%s: pass %0d: first transfers after reset at s_etx +%0d, s_irx +%0d, AXI write +%0d, AXI read +%0d cycles",
               env.test_name, pass, first_accept[0], first_accept[1], first_accept[2], first_accept[3]);

      // Reprogram and run frames that end inside a beat through both directions
      env.host.init();
      p = env.random_policy();
      p.validate = `ORB_VAL_STRICT;
      env.setup_secy(0, p, 0);
      env.setup_port(0, 0);
      env.setup_rules(1);
      env.irx_sink.ready_percent = 80;
      for (int i = 0; i < 16; i++) begin
        env.irx_source.push(env.make_secured(0, 0, mid_beat_length(i), IRX_GOOD));
        env.etx_source.push(env.make_plain(mid_beat_length(i + 3), 0));
      end
      env.drain();
      env.irx_sink.ready_percent = 100;
      env.check_counters(1, 1);
    end
    $display("%s: %0d resets with the ingress pipeline held, %0d faults at the ports", env.test_name, passes,
             reset_faults);
  endtask

  // Every ingress outcome under each suite and each validateFrames mode that allows it, short
  // stripped frames behind frame ends, and port and disable commits with frames in flight
  task test_outcomes();
    bit [1:0] modes[3] = '{`ORB_VAL_STRICT, `ORB_VAL_CHECK, `ORB_VAL_DISABLED};
    irx_kind_t kinds[9] = '{IRX_GOOD, IRX_BAD_ICV, IRX_LATE, IRX_UNKNOWN_SCI, IRX_UNTAGGED, IRX_EAPOL,
                            IRX_V_BIT, IRX_NO_SA, IRX_IN_ERR};
    int passing[8] = '{`ORB_IRX_OK, `ORB_IRX_DELAYED, `ORB_IRX_UNCHECKED, `ORB_IRX_INVALID,
                       `ORB_IRX_UNUSED_SA, `ORB_IRX_UNTAGGED, `ORB_IRX_UNKNOWN_SCI, `ORB_IRX_EAPOL};
    int cycles;
    sa_t key;
    policy_t p;

    // One SecY and receive SC per suite
    for (int s = 0; s < 4; s++) begin
      p = env.random_policy();
      p.suite = 2'(s);
      p.window = 0;
      env.setup_secy(s, p, 0);
    end
    env.setup_rules(4);

    // Each mode with integrity only and replay protection, then with confidentiality and without it
    for (int m = 0; m < 3; m++) begin
      for (int conf = 0; conf < 2; conf++) begin
        $display("%s: validateFrames %0d, C bit %0d, replayProtect %0d", env.test_name, modes[m], conf, !conf);
        for (int s = 0; s < 4; s++) begin
          p = env.secy_cfg[s];
          p.validate = modes[m];
          p.conf = conf;
          p.replay = !conf;
          env.secy_cfg[s] = p;
          env.host.set_secy(s, p);
        end

        // Each SC with its SecY as the default one, for the cases without an SC
        for (int s = 0; s < 4; s++) begin
          env.setup_port(0, s);
          for (int i = 0; i < 2; i++) env.irx_source.push(env.make_secured(s, 0, $urandom_range(60, 200), IRX_GOOD));
          foreach (kinds[k]) begin
            bit [1:0] an = kinds[k] == IRX_NO_SA ? env.unused_an(s) : 2'd0;
            orb_frame frame;
            env.irx_source.push(env.make_secured(s, an, $urandom_range(60, 120), kinds[k]));
            env.irx_source.push(env.make_secured(s, 0, $urandom_range(60, 120), IRX_GOOD));

            // Repeat the case with err on its last segment
            if (kinds[k] == IRX_IN_ERR) continue;
            frame = env.make_secured(s, an, $urandom_range(60, 120), kinds[k]);
            frame.err = 1;
            env.irx_source.push(frame);
            env.irx_source.push(env.make_secured(s, 0, $urandom_range(60, 120), IRX_GOOD));
          end
          env.drain();
        end
      end
    end
    env.check_counters(4, 4);

    // Check that every passing outcome was seen with input err
    foreach (passing[i])
      check(env.irx_err_outcomes[passing[i]] > 0,
            $sformatf("ingress outcome %0d never passed with input err", passing[i]));

    // XPN frames whose low PN half is below that of a lowestPN with an upper half of all ones. The
    // recovered upper half wraps to zero, so the PN is below lowestPN, late with replay protection
    // and delayed without it.
    $display("%s: XPN PNs below a lowestPN at the top of the PN space", env.test_name);
    for (int s = 2; s < 4; s++) begin
      int slot = 4 * s + 2;
      key = env.random_key(env.secy_cfg[s].suite);
      env.rx_keys[slot] = key;
      env.host.install(1, slot, key, 64'hFFFF_FFFF_FFFF_FF00, cycles);
      env.rx_installed[slot] = 1;
      for (int replay = 1; replay >= 0; replay--) begin
        p = env.secy_cfg[s];
        p.validate = `ORB_VAL_STRICT;
        p.replay = replay;
        env.secy_cfg[s] = p;
        env.host.set_secy(s, p);
        env.peer_pn[slot] = 64'($urandom_range(1, 1000));
        for (int i = 0; i < 3; i++) env.irx_source.push(env.make_secured(s, 2, $urandom_range(60, 120), IRX_GOOD, 0));
        env.drain();
      end
    end

    // Send a frame that ends in segment 0, one of 14 to 16 bytes once stripped that starts behind
    // it, and one that would end in its own first beat once stripped
    $display("%s: frames stripped to one segment behind a frame end", env.test_name);
    env.setup_port(0, 0);
    for (int r = 0; r < 16; r++) begin
      env.irx_source.push(env.make_secured(0, 0, r % 2 == 0 ? 110 : 125, IRX_GOOD, 1));
      env.irx_source.push(env.make_secured(0, 0, $urandom_range(14, 16), IRX_GOOD, 1));
      env.irx_source.push(env.make_secured(0, 0, $urandom_range(60, 64), IRX_GOOD, 1));
    end
    env.drain();

    // Port, SecY and receive SC commits with two frames in flight, the SecY and SC unchanged
    $display("%s: port, SecY and receive SC commits with frames in flight", env.test_name);
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 2; i++) env.irx_source.push(env.make_secured(1, 0, 300, IRX_GOOD));
      while (env.irx_outstanding() == 0) @(sys.cb);
      case (k)
        0: env.setup_port(0, 1);
        1: env.host.set_secy(1, env.secy_cfg[1]);
        default: env.host.set_rxsc(1, env.rxsc_cfg[1]);
      endcase
      env.drain();
    end

    // Disable the transmit SA of SecY 1 with many frames in flight, then install it again
    $display("%s: SA disable with frames in flight", env.test_name);
    for (int i = 0; i < 12; i++) env.etx_source.push(env.make_plain(64, 1));
    while (env.etx_outstanding() < 6) @(sys.cb);
    env.host.disable_sa(0, 4);
    env.drain();
    key = env.random_key(env.secy_cfg[1].suite);
    env.tx_keys[4] = key;
    env.host.install(0, 4, key, 1, cycles);
    for (int i = 0; i < 4; i++) env.etx_source.push(env.make_plain(64, 1));
    env.drain();
    env.check_counters(4, 4);
  endtask


  // Beat layout as segment marks: [ start, ] end with its byte count, = inside a frame, . idle
  function string beat_layout(bit [7:0] sop, bit [7:0] eop, bit [31:0] empty, inout bit open);
    string text = "";
    for (int k = 0; k < num_seg; k++) begin
      if (sop[k]) open = 1;
      if (!open) text = {text, " ."};
      else if (eop[k]) text = {text, $sformatf(" %s%0d]", sop[k] ? "[" : "", 16 - int'(empty[4*k+:4]))};
      else text = {text, sop[k] ? " [" : " ="};
      if (eop[k]) open = 0;
    end
    return text;
  endfunction

  // Count beats with a frame end in segment k and a whole frame in segment k + 1, and print the
  // first beats of both ingress streams
  int short_pairs[2][8];
  int short_trace[2];
  bit short_open[2];
  int short_shown;
  int short_eops[2];
  string short_labels[$];

  function string short_label(int index);
    return index < short_labels.size() ? short_labels[index] : "?";
  endfunction

  function void note_short_ends(int stream, virtual orb_stream_if vif);
    bit [7:0] sop = vif.monitor_cb.sop;
    bit [7:0] eop = vif.monitor_cb.eop;
    bit open = short_open[stream];
    int index = short_eops[stream];
    string layout;
    if (vif.monitor_cb.valid !== 1'b1 || vif.monitor_cb.ready !== 1'b1) return;
    layout = beat_layout(sop, eop, vif.monitor_cb.empty, open);
    short_open[stream] = open;
    for (int k = 0; k < num_seg; k++) begin
      if (k + 1 < num_seg && eop[k] && sop[k+1] && eop[k+1]) begin
        short_pairs[stream][k]++;
        if (stream == 1 && short_shown < 16) begin
          short_shown++;
          $display("[%0d] %s: m_irx beat%s, %s then %s", sys.cb.cycle, env.test_name, layout,
                   short_label(index), short_label(index + 1));
        end
      end
      if (eop[k]) index++;
    end
    short_eops[stream] = index;
    if (short_trace[stream] > 0) begin
      short_trace[stream]--;
      $display("[%0d] %s: %s beat%s", sys.cb.cycle, env.test_name, choose(stream == 0, "s_irx", "m_irx"), layout);
    end
  endfunction

  task watch_short_ends();
    forever begin
      @(sys.cb);
      note_short_ends(0, env.irx_source.vif);
      note_short_ends(1, env.irx_sink.vif);
    end
  endtask

  // Frame that ends in segment last_seg when it starts in segment first_seg: untagged, EAPOL or
  // secured with an SCI
  function orb_frame lead_frame(int first_seg, int last_seg, output string label);
    int kind = $urandom_range(2);
    int overhead = kind == 2 ? 32 : 0;
    int segments = (last_seg - first_seg + num_seg) % num_seg + 1 + num_seg * $urandom_range(1);
    int low;
    int high;
    while (16 * segments - overhead < 14) segments += num_seg;
    low = 16 * (segments - 1) + 1 - overhead;
    high = 16 * segments - overhead;
    if (low < 14) low = 14;
    label = kind == 2 ? "secured" : kind == 1 ? "EAPOL" : "untagged";
    if (kind == 2) return env.make_secured(0, 0, $urandom_range(low, high), IRX_GOOD, 0);
    return env.make_plain($urandom_range(low, high), 0, 0, kind == 1);
  endfunction

  // Frame of at most 17 bytes on m_irx: untagged, EAPOL, or secured with SL > 0, either as sent
  // or padded by the MAC to 60 bytes
  function orb_frame short_frame(int kind, output int segments, output string label);
    orb_frame frame;
    case (kind)
      0, 1, 2, 3: frame = env.make_plain(14 + kind, 0);
      4: frame = env.make_plain($urandom_range(14, 17), 0, 0, 1);
      default: begin
        frame = env.make_secured(0, 0, $urandom_range(14, 16), IRX_GOOD);
        if (kind == 6) while (frame.data.size() < 60) frame.data.push_back(8'($urandom));
      end
    endcase
    segments = (frame.data.size() + 15) / 16;
    label = kind < 4 ? "untagged" : kind == 4 ? "EAPOL" : kind == 5 ? "secured" : "padded secured";
    label = $sformatf("%s %0d", label, frame.data.size());
    return frame;
  endfunction

  // Back-to-back short frames behind frame ends at every segment, checked against the model
  task test_short_ends();
    bit [1:0] modes[3] = '{`ORB_VAL_CHECK, `ORB_VAL_DISABLED, `ORB_VAL_STRICT};
    string mode_names[3] = '{"Check", "Disabled", "Strict"};
    int rounds = size > 0 ? size : 2;
    int pairs_sent = 0;
    int latency = 0;
    bit conf;
    policy_t p;

    // One SecY and receive SC, also the default SecY with the implicit SCI
    p = env.random_policy();
    p.window = 0;
    env.setup_secy(0, p, 0);
    env.setup_port(0, 0);
    env.irx_source.idle_seg_percent = 0;
    conf = p.conf;
    fork
      watch_short_ends();
    join_none

    foreach (modes[m]) begin
      for (int held = 0; held < 2; held++) begin
        p = env.secy_cfg[0];
        p.validate = modes[m];
        p.conf = m == 1 ? 0 : conf;
        env.secy_cfg[0] = p;
        env.host.set_secy(0, p);
        env.irx_sink.ready_percent = held ? 60 : 100;
        env.latency_max[1] = 0;
        $display("%s: validateFrames %s, C bit %0d, %s, %0d rounds", env.test_name, mode_names[m], p.conf,
                 choose(held, "m_irx_ready low 40% of cycles", "m_irx_ready high"), rounds);

        for (int r = 0; r < rounds; r++) begin
          int pos = 0;

          // Queue the whole group before release, so that frames pack back to back
          env.irx_source.hold = 1;
          for (int last_seg = 0; last_seg < num_seg; last_seg++) begin
            for (int kind = 0; kind < 7; kind++) begin
              string label;
              orb_frame lead;
              int segments;
              lead = lead_frame(pos, last_seg, label);
              env.irx_source.push(lead);
              short_labels.push_back($sformatf("%s %0d", label, lead.data.size()));
              env.irx_source.push(short_frame(kind, segments, label));
              short_labels.push_back(label);
              if (last_seg + 1 < num_seg) pairs_sent++;
              pos = (last_seg + 1 + segments) % num_seg;
            end
          end

          // Then a run of short frames alone, so that whole frames share beats
          for (int i = 0; i < 4 * num_seg; i++) begin
            int segments;
            string label;
            env.irx_source.push(short_frame($urandom_range(6), segments, label));
            short_labels.push_back(label);
          end
          if (m == 0 && held == 0 && r == 0) short_trace = '{24, 24};
          env.irx_source.hold = 0;
          env.drain();
        end
        env.check_counters(1, 1);
        $display("%s: so far %0d s_irx and %0d m_irx beats with an end and a whole frame behind it, latency up to %0d cycles",
                 env.test_name, short_pairs[0].sum(), short_pairs[1].sum(), env.latency_max[1]);
        if (env.latency_max[1] > latency) latency = env.latency_max[1];
      end
    end
    env.irx_sink.ready_percent = 100;
    env.latency_max[1] = latency;

    // Report the beats with an end in segment k and a whole frame in segment k + 1
    for (int k = 0; k + 1 < num_seg; k++) begin
      $display("%s: end in segment %0d and a whole frame in segment %0d, %0d s_irx and %0d m_irx beats",
               env.test_name, k, k + 1, short_pairs[0][k], short_pairs[1][k]);
      check(short_pairs[0][k] > 0, $sformatf("no s_irx beat held an end in segment %0d and a whole frame behind it", k));
    end
    $display("%s: %0d frames queued behind a frame ending in the segment before", env.test_name, pairs_sent);
  endtask
`include "orb_chan_tests.svh"
`include "orb_release_tests.svh"
`include "orb_finish_tests.svh"
`include "orb_snapshot_tests.svh"
`include "orb_irx_cut_tests.svh"
endclass
