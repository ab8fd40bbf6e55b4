  // Tests of the channelized mode, part of class orb_tests

  string order_names[3] = '{"round robin", "random order", "runs of 1 to 8 beats"};
  int chan_secys;

  // Channels that carry traffic, four unless +CHANNELS gives fewer. A run on channel 0 alone
  // checks the testbench against an engine without the mode.
  int chans = NUM_CHAN;

  // SecY k of a channel, and the receive SC that mirrors it
  function int chan_secy(int chan, int k);
    return PART_SECY * chan + k;
  endfunction

  function int chan_sc(int chan, int k);
    return env.sc_of_secy(chan_secy(chan, k));
  endfunction

  function void set_order(chan_order_t order);
    env.etx_source.order = order;
    env.irx_source.order = order;
    env.cov.chan_order(int'(order));
  endfunction

  // Plain frame of a channel to its SecY k, and a secured one from the peer of its SC k
  function orb_frame chan_plain(int chan, int k, int len);
    orb_frame frame = env.make_plain(len, chan_secy(chan, k));
    frame.chan = chan;
    return frame;
  endfunction

  function orb_frame chan_secured(int chan, int k, int len, irx_kind_t kind = IRX_GOOD, int form = 0);
    int sc = chan_sc(chan, k);
    bit [1:0] an = kind == IRX_NO_SA ? env.unused_an(sc) : env.tx_an[chan_secy(chan, k)];
    return env.make_secured(sc, an, len, kind, form);
  endfunction

  // Program count SecYs on every channel, each mirrored by a receive SC, with a DA rule each.
  // SecY 1 of channel c takes suite c when asked.
  task chan_setup(int count, bit [1:0] suite = 2'd3, bit fixed_suite = 0, bit suite_by_chan = 0);
    chan_secys = count;
    for (int c = 0; c < chans; c++) begin
      for (int k = 0; k < count; k++) begin
        policy_t p = env.random_policy();
        if (suite_by_chan && k == 1) begin
          p.suite = 2'(c);
          p.conf = 1;
        end
        if (fixed_suite) begin
          p.suite = suite;
          p.conf = 1;
          p.include_sci = 1;
          p.use_es = 0;
          p.window = 64;
        end
        env.setup_secy(chan_secy(c, k), p, 0);
        env.set_da_rule(chan_secy(c, k), chan_secy(c, k), `ORB_ACT_PROTECT);
      end
      env.setup_port(chan_secy(c, 0), chan_secy(c, 0), `ORB_ACT_PROTECT, c);
    end
    $display("%s: %0d SecYs and receive SCs on each of the %0d channels", env.test_name, count, chans);
  endtask

  // Compare the counters of the SecYs, SCs and SAs of every channel with the model
  task chan_check_counters(int count);
    for (int c = 0; c < chans; c++) begin
      for (int k = 0; k < count; k++) begin
        int secy = chan_secy(c, k);
        int sc = chan_sc(c, k);
        env.host.check_entity(0, `ORB_KIND_SECY, secy);
        env.host.check_entity(0, `ORB_KIND_SC, secy);
        env.host.check_entity(1, `ORB_KIND_SECY, secy);
        env.host.check_entity(1, `ORB_KIND_SC, sc);
        for (int an = 0; an < 4; an++) begin
          env.host.check_entity(0, `ORB_KIND_SA, 4 * secy + an);
          env.host.check_entity(1, `ORB_KIND_SA, 4 * sc + an);
        end
      end
    end
  endtask

  // Keep every channel of both sources fed, until told to stop
  bit chan_feeding;
  bit chan_fed[NUM_CHAN];
  int chan_feed_len[NUM_CHAN];
  int chan_feed_errors;
  int etx_feed_count[NUM_CHAN];
  int irx_feed_count[NUM_CHAN];

  // Length of a fed frame: fixed, 64 to 9,216 bytes at random (0), or the mix of random_length (-1)
  function int feed_length(int chan);
    if (chan_feed_len[chan] > 0) return chan_feed_len[chan];
    if (chan_feed_len[chan] == 0) return $urandom_range(64, 9216);
    return env.random_length();
  endfunction

  task start_chan_feeding(int size, int error_percent = 0);
    chan_feed_errors = error_percent;
    for (int c = 0; c < chans; c++) begin
      chan_fed[c] = 1;
      chan_feed_len[c] = size == 1 ? (c == 0 ? 64 : c == 1 ? 65 : c == 2 ? 1518 : 9216) : size;
    end
    if (chan_feeding) return;
    chan_feeding = 1;
    fork
      while (chan_feeding) begin
        for (int c = 0; c < chans; c++) begin
          if (!chan_fed[c]) continue;
          while (env.etx_source.pending(c) < 3) begin
            env.etx_source.push(chan_plain(c, etx_feed_count[c] % chan_secys, feed_length(c)));
            etx_feed_count[c]++;
          end
          while (env.irx_source.pending(c) < 3) begin
            int len = feed_length(c) - 32;
            irx_kind_t kind = IRX_GOOD;
            if (chan_feed_errors > 0 && $urandom_range(99) < chan_feed_errors)
              kind = irx_kind_t'($urandom_range(IRX_KIND_COUNT - 1));
            env.irx_source.push(chan_secured(c, irx_feed_count[c] % chan_secys, len < 14 ? 14 : len,
                                             kind, kind == IRX_GOOD ? 0 : -1));
            irx_feed_count[c]++;
          end
        end
        @(sys.cb);
      end
    join_none
  endtask

  task stop_chan_feeding();
    chan_feeding = 0;
    @(sys.cb);
  endtask

  // Check CHAN against the build and the mode in effect
  task check_chan_register(bit mode);
    bit [31:0] word;
    bit [31:0] expected = num_seg == 8 ? {23'h0, mode, 8'h04} : 32'h1;
    env.host.axil.read(`ORB_REG_CHAN, word);
    $display("%s: CHAN reads %h with chan_mode %0d in the last reset cycle", env.test_name, word, mode);
    check(word == expected, $sformatf("CHAN reads %h, expected %h", word, expected));
  endtask

  // Latency of each channel so far, checked against the target when asked
  function void report_chan_latency(string label, bit enforce, int skip_chan = -1);
    string text = "";
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < chans; c++)
        text = {text, $sformatf(" %s%0d:%0d", d == 0 ? "etx" : "irx", c, env.latency_chan_max[d][c])};
    $display("%s: %s: first-segment latency per channel%s (limit 96)", env.test_name, label, text);
    if (!enforce) return;
    for (int d = 0; d < 2; d++)
      for (int c = 0; c < chans; c++)
        if (c != skip_chan)
          check(env.latency_chan_max[d][c] <= 96,
                $sformatf("%s: %s latency of channel %0d is %0d cycles", label, d == 0 ? "egress" : "ingress", c,
                          env.latency_chan_max[d][c]));
  endfunction

  task automatic chan_traffic(int frames_per_chan, int max_len, int error_percent = 0);
    for (int i = 0; i < frames_per_chan; i++) begin
      for (int c = 0; c < chans; c++) begin
        int k = $urandom_range(chan_secys - 1);
        irx_kind_t kind = IRX_GOOD;
        env.etx_source.push(chan_plain(c, k, env.random_length(max_len)));
        if ($urandom_range(99) < error_percent) kind = irx_kind_t'($urandom_range(IRX_KIND_COUNT - 1));
        env.irx_source.push(chan_secured(c, k, env.random_length(max_len), kind, -1));
      end
    end
  endtask

  // Registers and frames on every channel in each order
  task test_chan_smoke();
    bit [31:0] word;
    check_chan_register(1);
    env.host.axil.read(`ORB_REG_BUILD, word);
    check(word == 32'h40804028, $sformatf("BUILD reads %h", word));

    // Frames under the reset configuration pass unchanged on every channel
    $display("%s: frames under the reset configuration", env.test_name);
    for (int i = 0; i < 4; i++)
      for (int c = 0; c < chans; c++) begin
        env.etx_source.push(chan_plain(c, i, 60 + 50 * i));
        begin
          orb_frame frame = chan_plain(c, i, 60 + 50 * i);
          env.irx_source.push(frame);
        end
      end
    env.drain();
    chan_check_counters(1);

    // Two SecYs per channel, each channel on its own suite
    chan_setup(2, 0, 0, 1);
    for (int order = 0; order < 3; order++) begin
      $display("%s: frames on all channels in %s", env.test_name, order_names[order]);
      set_order(chan_order_t'(order));
      env.clear_latency();
      chan_traffic(12, 600, 10);
      env.drain();
      report_chan_latency(order_names[order], 1);
    end
    chan_check_counters(2);
  endtask

  // Saturated channels with XPN-256 and the SA changing every frame, in each order
  task test_chan_perf();
    int window = size == 64 || size == 65 ? 1200 : size == 1518 ? 2500 : 5000;
    string label = size > 1 ? $sformatf("%0d bytes", size) : size == 1 ? "64, 65, 1518 and 9216 bytes by channel" :
        "random mix";
    chan_setup(4, `ORB_SUITE_XPN256, 1);
    for (int order = 0; order < 3; order++) begin
      longint segments;
      longint first;
      longint stop_cycle;
      real use_percent;
      set_order(chan_order_t'(order));
      env.clear_latency();
      env.etx_sink.clear_stats();
      env.irx_source.clear_stats();
      env.irx_source.measure = 1;
      start_chan_feeding(size);

      // Count output segments while every channel is still saturated
      while (env.etx_sink.first_cycle < 0) @(sys.cb);
      first = env.etx_sink.first_cycle;
      repeat (window) @(sys.cb);
      segments = env.etx_sink.segments;
      stop_cycle = sys.cb.cycle;
      stop_chan_feeding();
      env.drain(8000);
      env.irx_source.measure = 0;
      use_percent = 100.0 * segments / (real'(num_seg) * (stop_cycle - first + 1));
      $display("%s: %s, %s: egress %0d segments in %0d cycles, segment use %0.2f%% (target 98%%)",
               env.test_name, label, order_names[order], segments, stop_cycle - first + 1, use_percent);
      $display("%s: %s, %s: ingress %0d frames in %0d beats (per channel %0d %0d %0d %0d), s_irx_ready low on %0d offered beats (target 0)",
               env.test_name, label, order_names[order], env.irx_source.frames, env.irx_source.beats,
               env.irx_source.chan_beats[0], env.irx_source.chan_beats[1], env.irx_source.chan_beats[2],
               env.irx_source.chan_beats[3], env.irx_source.ready_low_valid_cycles);
      check(use_percent >= 98.0, $sformatf("%s: egress segment use %0.2f%% below 98%%", order_names[order], use_percent));
      check(env.irx_source.ready_low_valid_cycles == 0, $sformatf("%s: s_irx_ready fell under saturated ingress",
                                                                 order_names[order]));
      report_chan_latency({label, ", ", order_names[order]}, 1);
    end
    chan_check_counters(4);
  endtask

  // Latency in random order and in runs at every size, in short bursts
  task test_chan_latency();
    int sizes[6] = '{64, 65, 1518, 9216, 0, 1};
    chan_setup(4, `ORB_SUITE_XPN256, 1);
    foreach (sizes[i]) begin
      for (int order = 1; order < 3; order++) begin
        string label = $sformatf("%s, %s", sizes[i] > 1 ? $sformatf("%0d bytes", sizes[i]) :
                                 sizes[i] == 1 ? "sizes by channel" : "random mix", order_names[order]);
        set_order(chan_order_t'(order));
        env.clear_latency();
        env.irx_source.clear_stats();
        env.irx_source.measure = 1;
        start_chan_feeding(sizes[i]);
        repeat (sizes[i] == 9216 || sizes[i] < 2 ? 1500 : 500) @(sys.cb);
        stop_chan_feeding();
        env.drain(8000);
        env.irx_source.measure = 0;
        report_chan_latency(label, 1);
        check(env.irx_source.ready_low_valid_cycles == 0, {label, ": s_irx_ready fell"});
      end
    end
    chan_check_counters(4);
  endtask

  // Install the next AN of SecY k on every channel at once, then switch all four
  task chan_rollover_all(int k, output int worst);
    longint accept_cycle[NUM_CHAN];
    sa_t keys[NUM_CHAN];
    bit [1:0] an[NUM_CHAN];
    longint response_cycle;
    int cycles;
    worst = 0;
    for (int direction = 1; direction >= 0; direction--) begin
      for (int c = 0; c < chans; c++) begin
        int secy = chan_secy(c, k);
        int slot;
        an[c] = env.tx_an[secy] + 1;
        slot = direction ? 4 * chan_sc(c, k) + an[c] : 4 * secy + an[c];
        if (direction) keys[c] = env.random_key(env.secy_cfg[secy].suite);
        env.host.install_begin(direction[0], slot, keys[c], 1, accept_cycle[c]);
      end
      for (int c = 0; c < chans; c++) begin
        int secy = chan_secy(c, k);
        int slot = direction ? 4 * chan_sc(c, k) + an[c] : 4 * secy + an[c];
        env.host.install_wait(direction[0], slot, keys[c], 1, accept_cycle[c], cycles);
        if (cycles > worst) worst = cycles;
        if (direction) begin
          env.rx_keys[slot] = keys[c];
          env.rx_installed[slot] = 1;
          env.peer_pn[slot] = 1;
        end else env.tx_keys[slot] = keys[c];
      end
      env.host.clear_install_done(direction[0]);
    end
    for (int c = 0; c < chans; c++) begin
      env.host.set_encoding_an(chan_secy(c, k), an[c], response_cycle);
      env.tx_an[chan_secy(c, k)] = an[c];
    end
  endtask

  // Rollovers on all four channels at once under saturated 64-byte ingress
  task test_chan_rollover();
    int rounds = size > 0 ? size : 4;
    int worst;
    chan_setup(4, `ORB_SUITE_XPN256, 1);
    env.irx_source.clear_stats();
    env.irx_source.measure = 1;
    start_chan_feeding(64);
    repeat (200) @(sys.cb);
    for (int r = 0; r < rounds; r++) begin
      chan_rollover_all(r % 4, worst);
      $display("%s: rollover %0d on all channels, longest install %0d cycles (limit 600), cycle %0d",
               env.test_name, r, worst, sys.cb.cycle);
      check(worst <= 600, $sformatf("rollover %0d: install took %0d cycles", r, worst));
      repeat (100) @(sys.cb);
    end
    stop_chan_feeding();
    env.drain(8000);
    env.irx_source.measure = 0;
    $display("%s: s_irx_ready low on %0d offered beats during rollovers (target 0)", env.test_name,
             env.irx_source.ready_low_valid_cycles);
    check(env.irx_source.ready_low_valid_cycles == 0, "s_irx_ready fell during rollovers");
    chan_check_counters(4);
  endtask

  // One reconfiguration event of a random channel, returning its kind
  task automatic chan_reconfigure_one(output int kind);
    int c = $urandom_range(chans - 1);
    int k = $urandom_range(chan_secys - 1);
    int secy = chan_secy(c, k);
    int sc = chan_sc(c, k);
    longint response_cycle;
    kind = $urandom_range(6);
    case (kind)
      0: begin
        bit [1:0] an = env.tx_an[secy] + 1;
        sa_t key = env.random_key(env.secy_cfg[secy].suite);
        int cycles;
        env.rx_keys[4*sc+an] = key;
        env.host.chan_install(1, 4 * sc + an, key, 1, cycles);
        env.rx_installed[4*sc+an] = 1;
        env.peer_pn[4*sc+an] = 1;
        env.tx_keys[4*secy+an] = key;
        env.host.chan_install(0, 4 * secy + an, key, 1, cycles);
        env.host.set_encoding_an(secy, an, response_cycle);
        env.tx_an[secy] = an;
      end
      1: begin
        int slot = 4 * sc + env.tx_an[secy];
        bit [63:0] pn = env.peer_pn[slot] + 64'($urandom_range(0, 3));
        if (pn > 3) pn -= 64'($urandom_range(0, 2));
        env.host.set_lowest_pn(slot, pn, response_cycle);
      end
      2: env.set_da_rule(secy, secy, 2'($urandom_range(2)));
      3: begin
        policy_t p = env.secy_cfg[secy];
        p.validate = 2'($urandom_range(2));
        p.replay = $urandom_range(1);
        p.window = $urandom_range(16);
        p.conf = $urandom_range(1);
        p.offset = 2'($urandom_range(2));
        env.secy_cfg[secy] = p;
        env.host.set_secy(secy, p);
      end
      4: begin
        rxsc_t rxsc = env.rxsc_cfg[sc];
        if (!rxsc.valid) rxsc.valid = 1;
        else if ($urandom_range(3) == 0) rxsc.valid = 0;
        else rxsc.sci = {8'h02, 8'h5E, 32'($urandom), 16'h0001};
        env.host.set_rxsc(sc, rxsc);
        env.rxsc_cfg[sc] = rxsc;
      end
      5: begin
        int etx = chan_secy(c, $urandom_range(chan_secys - 1));
        int irx = chan_secy(c, $urandom_range(chan_secys - 1));
        env.setup_port(etx, irx, `ORB_ACT_PROTECT, c);
      end
      default: begin
        int ingress = $urandom_range(1);
        int entity = $urandom_range(2);
        int count = ingress ? (entity == 0 ? `ORB_IRX_SECY_CNT : entity == 1 ? `ORB_IRX_SC_CNT : `ORB_IRX_SA_CNT) :
                              (entity == 0 ? `ORB_ETX_SECY_CNT : entity == 1 ? `ORB_ETX_SC_CNT : `ORB_ETX_SA_CNT);
        int index = entity == 0 ? secy : entity == 1 ? (ingress ? sc : secy) :
            4 * (ingress ? sc : secy) + $urandom_range(3);
        env.host.read_partial(ingress[0], entity, index, $urandom_range(count - 1));
      end
    endcase
  endtask

  // Reconfiguration events spread over the channels under saturated traffic
  task test_chan_random();
    int target_events = size > 0 ? size : 60;
    int check_every = 250;
    int total = 0;
    string text;
    chan_setup(4);
    env.etx_sink.ready_percent = 90;
    env.irx_sink.ready_percent = 90;
    env.axil.delay_percent = 30;
    foreach (event_counts[i]) event_counts[i] = 0;
    $display("%s: %0d events on 4 SecYs of each channel under saturated traffic", env.test_name, target_events);
    while (total < target_events) begin
      int kind;
      set_order(chan_order_t'($urandom_range(2)));
      start_chan_feeding(-1, 20);
      for (int i = 0; i < check_every && total < target_events; i++) begin
        chan_reconfigure_one(kind);
        event_counts[kind]++;
        total++;
      end
      stop_chan_feeding();
      env.drain(8000);
      chan_check_counters(4);
      $display("%s: %0d events, %0d egress and %0d ingress frames, %0d errors at cycle %0d", env.test_name,
               total, env.etx_in, env.irx_in, env.total_errors() + failures, sys.cb.cycle);
      $fflush();
    end
    text = "";
    foreach (event_counts[i]) text = {text, $sformatf("%s%s %0d", choose(i == 0, "", ", "), event_names[i], event_counts[i])};
    $display("%s: events: %s, total %0d", env.test_name, text, total);
  endtask

  // Frames of one receive SA in every cycle around the end of its install. Frames accepted from
  // the first cycle in which INSTALL_DONE reads 1, when irq rises, use the new key. A round hits
  // when a frame of the SA is accepted from that cycle up to the response of the status read
  // that shows the install done, which is where a model that waits for that read goes wrong.
  bit edge_feeding;
  longint edge_irq_rise;
  orb_frame edge_sent[$];

  task test_chan_install_end();
    int rounds = size > 0 ? size : 16;
    int c = 2;
    int secy = chan_secy(c, 0);
    int sc = chan_sc(c, 0);
    bit [1:0] an;
    int hits = 0;
    int window_frames = 0;
    int timed_before;
    chan_setup(1, `ORB_SUITE_AES128, 1);
    an = env.tx_an[secy];
    timed_before = env.host.installs_timed_by_irq;
    $display("%s: %0d installs of receive SC %0d under its own 64-byte frames on channel %0d", env.test_name,
             rounds, sc, c);

    for (int r = 0; r < rounds; r++) begin
      sa_t key = env.random_key(env.secy_cfg[secy].suite);
      int slot;
      int cycles;
      int in_window = 0;
      an = an + 1;
      slot = 4 * sc + an;

      // Send with the new key from here on, and note the rise of irq
      env.rx_keys[slot] = key;
      env.peer_pn[slot] = 1;
      edge_sent.delete();
      edge_irq_rise = -1;
      edge_feeding = 1;
      fork
        feed_one_sa(c, sc, an);
        watch_irq_rise();
      join_none
      repeat (20) @(sys.cb);
      env.host.chan_install(1, slot, key, 1, cycles);
      env.rx_installed[slot] = 1;
      repeat (40) @(sys.cb);
      edge_feeding = 0;
      env.drain(8000);

      // Count the frames accepted between the rise of irq and the response that showed the install done
      foreach (edge_sent[i])
        if (edge_sent[i].start_cycle >= edge_irq_rise && edge_sent[i].start_cycle < env.host.install_seen_cycle)
          in_window++;
      if (in_window > 0) hits++;
      window_frames += in_window;
      $display("%s: round %0d, slot %0d: irq rose in cycle %0d, status read done in %0d answered in %0d, %0d frames between",
               env.test_name, r, slot, edge_irq_rise, env.host.install_done_cycle, env.host.install_seen_cycle,
               in_window);
      check(edge_irq_rise >= 0, $sformatf("round %0d: irq never rose for the install of slot %0d", r, slot));
    end

    chan_check_counters(1);
    $display("%s: %0d of %0d rounds had frames accepted between INSTALL_DONE and its status read, %0d frames",
             env.test_name, hits, rounds, window_frames);
    check(hits > 0, "no frame was accepted between INSTALL_DONE and the status response that showed it");
    $display("%s: %0d of %0d installs put in use by the model at the rise of irq", env.test_name,
             env.host.installs_timed_by_irq - timed_before, rounds);
    check(env.host.installs_timed_by_irq - timed_before == rounds, "an install was not timed by irq");
  endtask

  // Keep three 64-byte frames of one SA waiting on a channel
  task feed_one_sa(int c, int sc, bit [1:0] an);
    while (edge_feeding) begin
      while (env.irx_source.pending(c) < 3) begin
        orb_frame frame = env.make_secured(sc, an, 32, IRX_GOOD, 0);
        env.irx_source.push(frame);
        edge_sent.push_back(frame);
      end
      @(sys.cb);
    end
  endtask

  task watch_irq_rise();
    bit was_high = 1;
    while (edge_irq_rise < 0) begin
      @(sys.cb);
      if (sys.cb.irq === 1'b1 && !was_high) edge_irq_rise = sys.cb.cycle;
      was_high = sys.cb.irq === 1'b1;
    end
  endtask

  // Hold the sources, push frames in the given channel order and let them go
  task run_script(int order[$]);
    env.etx_source.script = order;
    env.irx_source.script = order;
    env.etx_source.hold = 0;
    env.irx_source.hold = 0;
    while (env.etx_source.script.size() > 0 || env.irx_source.script.size() > 0) @(sys.cb);
  endtask

  // Directed cases of the channel interleave, and indices outside the channel's part
  task test_chan_corners();
    int order[$];
    chan_setup(2);

    // A start in the last segment of a beat, then beats of the other three channels: the frame
    // behind it is long in the first pass and short, ending in the channel's next beat, in the second
    for (int pass = 0; pass < 2; pass++) begin
      int tail_len = pass == 0 ? 1518 : 60;
      $display("%s: start in segment 7 followed by the other channels, %0d-byte frame", env.test_name, tail_len);
      env.etx_source.hold = 1;
      env.irx_source.hold = 1;
      repeat (2) @(sys.cb);
      env.clear_latency();
      for (int c = 0; c < chans; c++) begin
        env.etx_source.push(chan_plain(c, 0, 16 * (num_seg - 1)));
        env.etx_source.push(chan_plain(c, 1, tail_len));
        env.irx_source.push(chan_secured(c, 0, 16 * (num_seg - 1) - 32));
        env.irx_source.push(chan_secured(c, 1, tail_len - 32));
      end
      order = '{0, 1, 2, 3, 0, 1, 2, 3};
      run_script(order);
      env.drain();
      report_chan_latency($sformatf("start in segment 7, %0d bytes", tail_len), 1);
    end

    // C5: each channel leaves a frame open, then each ends cleanly, then channel 0 alone
    $display("%s: four channels ending inside frames, then cleanly, then channel 0 alone", env.test_name);
    env.irx_source.hold = 1;
    repeat (2) @(sys.cb);
    env.irx_source.clear_stats();
    env.irx_source.measure = 1;
    for (int c = 0; c < chans; c++) env.irx_source.push(chan_secured(c, 0, 16 * (num_seg + num_seg / 2) - 32));
    for (int i = 0; i < 41; i++) env.irx_source.push(chan_secured(0, i % 2, 8 * num_seg - 32));
    order = '{0, 1, 2, 3, 0, 1, 2, 3};
    repeat (20) order.push_back(0);
    env.irx_source.script = order;
    env.irx_source.hold = 0;
    env.drain();
    env.irx_source.measure = 0;
    $display("%s: C5: s_irx_ready low on %0d offered beats (target 0)", env.test_name,
             env.irx_source.ready_low_valid_cycles);
    check(env.irx_source.ready_low_valid_cycles == 0, "C5: s_irx_ready fell");

    // Indices outside the part: a rule of channel 1 names SecY 40, the egress default of
    // channel 2 names SecY 5, and receive SC 97 of channel 3 names SecY 7
    $display("%s: indices outside the channel's part", env.test_name);
    begin
      policy_t p;
      rxsc_t rxsc;
      sa_t key;
      int cycles;
      longint response_cycle;

      // SecYs 24, 37 and 55 protect, and the SecYs named by the index bypass
      for (int i = 0; i < 3; i++) begin
        int target = i == 0 ? 24 : i == 1 ? 37 : 55;
        p = env.random_policy();
        p.include_sci = 1;
        p.use_es = 0;
        env.setup_secy(target, p, 0);
      end
      for (int i = 0; i < 3; i++) begin
        int named = i == 0 ? 40 : i == 1 ? 5 : 7;
        p = env.random_policy();
        p.protect = 0;
        p.validate = `ORB_VAL_DISABLED;
        env.secy_cfg[named] = p;
        env.host.set_secy(named, p);
      end
      env.set_da_rule(PART_RULE + 2, 40, `ORB_ACT_PROTECT);
      env.setup_port(5, chan_secy(2, 0), `ORB_ACT_PROTECT, 2);

      // Receive SC 97 carries the SCI of SecY 55 and names SecY 7
      rxsc = '{valid: 1, off: 0, secy: 6'd7, sci: env.secy_cfg[55].sci};
      env.rxsc_cfg[97] = rxsc;
      env.host.set_rxsc(97, rxsc);
      key = env.random_key(env.secy_cfg[55].suite);
      env.rx_keys[4*97] = key;
      env.host.chan_install(1, 4 * 97, key, 1, cycles);
      env.rx_installed[4*97] = 1;
      env.peer_pn[4*97] = 1;

      for (int i = 0; i < 6; i++) begin
        orb_frame frame = env.make_plain(100 + 40 * i, PART_RULE + 2);
        frame.chan = 1;
        env.etx_source.push(frame);
        frame = env.make_plain(100 + 40 * i, 60);
        frame.chan = 2;
        env.etx_source.push(frame);
        env.irx_source.push(env.make_secured(97, 0, 100 + 40 * i, IRX_GOOD, 0));
      end
      env.drain();
      for (int i = 0; i < 3; i++) begin
        int target = i == 0 ? 24 : i == 1 ? 37 : 55;
        int named = i == 0 ? 40 : i == 1 ? 5 : 7;
        env.host.check_entity(0, `ORB_KIND_SECY, target);
        env.host.check_entity(0, `ORB_KIND_SC, target);
        env.host.check_entity(0, `ORB_KIND_SECY, named);
        env.host.check_entity(1, `ORB_KIND_SECY, target);
        env.host.check_entity(1, `ORB_KIND_SECY, named);
      end
      env.host.check_entity(1, `ORB_KIND_SC, 97);
      env.host.check_entity(1, `ORB_KIND_SA, 4 * 97);
    end
    chan_check_counters(2);
  endtask

  // Let a channel's queued frames go, then stop it inside a long frame on both inputs. With
  // egress_lead segments the egress frame starts that far into its first beat, so that beat
  // lacks the frame's first 64 bytes when egress_lead is 5 or more.
  task stall_channel(int chan, int egress_lead = 0);
    longint start = sys.cb.cycle;
    chan_fed[chan] = 0;
    while (env.etx_source.pending(chan) > 0 || env.irx_source.pending(chan) > 0) @(sys.cb);
    if (egress_lead > 0) env.etx_source.push(chan_plain(chan, 0, 16 * egress_lead));
    env.etx_source.push(chan_plain(chan, 0, 9000));
    env.irx_source.push(chan_secured(chan, 0, 9000 - 32));
    env.etx_source.stop_mid_frame(chan);
    env.irx_source.stop_mid_frame(chan);
    while ((!env.etx_source.stalled[chan] || !env.irx_source.stalled[chan]) && sys.cb.cycle - start < 20000)
      @(sys.cb);
    check(env.etx_source.stalled[chan] && env.irx_source.stalled[chan],
          $sformatf("channel %0d did not stop inside a frame", chan));
    env.cov.chan_hit(0);
    $display("%s: channel %0d stopped inside a frame at cycle %0d", env.test_name, chan, sys.cb.cycle);
  endtask

  function void resume_channel(int chan);
    env.etx_source.resume(chan);
    env.irx_source.resume(chan);
    $display("%s: channel %0d resumed at cycle %0d", env.test_name, chan, sys.cb.cycle);
  endfunction

  // C1: a stopped channel takes more commits and installs of its own than a token queue holds
  task test_chan_stall_tokens();
    int stalled = 1;
    int issued = 0;
    bit done = 0;
    chan_setup(4);
    set_order(ORDER_ROUND_ROBIN);
    start_chan_feeding(-1);
    repeat (300) @(sys.cb);
    stall_channel(stalled);
    fork
      begin
        longint response_cycle;
        int cycles;
        for (int i = 0; i < 40; i++) begin
          int k = i % chan_secys;
          int secy = chan_secy(stalled, k);
          case (i % 5)
            0: begin
              policy_t p = env.secy_cfg[secy];
              p.conf = !p.conf;
              env.secy_cfg[secy] = p;
              env.host.set_secy(secy, p);
            end
            1: env.set_da_rule(secy, secy, i % 10 == 1 ? `ORB_ACT_BYPASS : `ORB_ACT_PROTECT);
            2: env.host.set_lowest_pn(4 * chan_sc(stalled, k) + env.tx_an[secy], env.peer_pn[4*chan_sc(stalled, k)+env.tx_an[secy]], response_cycle);
            3: env.setup_port(chan_secy(stalled, k), chan_secy(stalled, 0), `ORB_ACT_PROTECT, stalled);
            default: begin
              bit [1:0] an = env.tx_an[secy] + 2;
              sa_t key = env.random_key(env.secy_cfg[secy].suite);
              env.tx_keys[4*secy+an] = key;
              env.host.chan_install(0, 4 * secy + an, key, 1, cycles);
              env.cov.chan_hit(2);
            end
          endcase
          if (env.etx_source.stalled[stalled]) env.cov.chan_hit(1);
          issued++;
        end
        done = 1;
      end
      begin
        repeat (2000) @(sys.cb);
        $display("%s: %0d of 40 commits and installs of channel %0d issued while it was stopped", env.test_name,
                 issued, stalled);
        resume_channel(stalled);
      end
    join
    check(done, "commits of the stopped channel not complete");
    chan_fed[stalled] = 1;
    repeat (500) @(sys.cb);
    stop_chan_feeding();
    env.drain(8000);
    chan_check_counters(4);
    stall_other_channels(stalled);
  endtask

  // Token places per direction and channel, which the commits and installs of a stopped channel
  // fill, each answered, before the AXI write channel waits (interface specification, Writes of
  // a stopped channel)
  localparam int STOPPED_TAKEN = 4;

  // C7: with the stopped channel's token places full in both directions, every other channel
  // commits, commits a receive SC and installs in both directions, each answered as if no channel
  // were stopped, before the channel resumes 2,000 cycles later
  task stall_other_channels(int stalled);
    longint stop_cycle;
    longint resume_cycle = -1;
    longint extra_response = -1;
    longint pending_accept;
    bit [1:0] pending_an = env.tx_an[chan_secy(stalled, 2)] + 1;
    int pending_slot = 4 * chan_sc(stalled, 2) + pending_an;
    sa_t pending_key = env.random_key(env.secy_cfg[chan_secy(stalled, 2)].suite);
    int worst_commit = 0;
    int worst_install = 0;
    int ops = 0;
    int cycles;
    bit finished = 0;
    start_chan_feeding(-1);
    repeat (300) @(sys.cb);
    stall_channel(stalled, num_seg - 2);
    stop_cycle = sys.cb.cycle;
    fork
      begin
        longint response_cycle;

        // Fill the stopped channel's ingress places with a receive SC commit, which takes two,
        // an install and lowestPN commits, and its egress places with rule commits
        env.host.set_rxsc(chan_sc(stalled, 3), env.rxsc_cfg[chan_sc(stalled, 3)]);
        note_stalled_commit($sformatf("receive SC commit of stopped channel %0d", stalled), resume_cycle,
                            worst_commit);
        check(env.axil.last_response - env.axil.last_accept == 1,
              $sformatf("receive SC commit of stopped channel %0d answered %0d cycles after acceptance, expected 1",
                        stalled, env.axil.last_response - env.axil.last_accept));
        env.rx_keys[pending_slot] = pending_key;
        env.host.install_begin(1, pending_slot, pending_key, 1, pending_accept);
        note_stalled_commit($sformatf("install of stopped channel %0d", stalled), resume_cycle, worst_commit);
        env.cov.chan_hit(2);
        for (int i = 3; i < STOPPED_TAKEN; i++) begin
          int slot = 4 * chan_sc(stalled, 0) + env.tx_an[chan_secy(stalled, 0)];
          env.host.set_lowest_pn(slot, env.peer_pn[slot], response_cycle);
          note_stalled_commit($sformatf("lowestPN commit of stopped channel %0d", stalled), resume_cycle,
                              worst_commit);
        end
        for (int i = 0; i < STOPPED_TAKEN; i++) begin
          env.set_da_rule(chan_secy(stalled, i % chan_secys), chan_secy(stalled, i % chan_secys), `ORB_ACT_PROTECT);
          note_stalled_commit($sformatf("rule commit %0d of stopped channel %0d", i, stalled), resume_cycle,
                              worst_commit);
        end
        env.cov.chan_hit(1);
        $display("%s: stopped channel %0d took 3 ingress and %0d egress writes filling %0d token places each, by cycle %0d",
                 env.test_name, stalled, STOPPED_TAKEN, STOPPED_TAKEN, sys.cb.cycle);

        // Every other channel commits and installs meanwhile
        for (int c = 0; c < chans; c++) begin
          int secy = chan_secy(c, 1);
          int sc = chan_sc(c, 1);
          bit [1:0] an = env.tx_an[secy] + 1;
          sa_t key = env.random_key(env.secy_cfg[secy].suite);
          policy_t p = env.secy_cfg[secy];
          longint response_cycle;
          int cycles;
          if (c == stalled) continue;
          p.window = p.window == 0 ? 32 : 0;
          env.secy_cfg[secy] = p;
          env.host.set_secy(secy, p);
          note_stalled_commit($sformatf("policy commit of channel %0d", c), resume_cycle, worst_commit);
          env.set_da_rule(secy, secy, `ORB_ACT_PROTECT);
          note_stalled_commit($sformatf("rule commit of channel %0d", c), resume_cycle, worst_commit);
          env.host.set_lowest_pn(4 * chan_sc(c, 0) + env.tx_an[chan_secy(c, 0)],
                                 env.peer_pn[4*chan_sc(c, 0)+env.tx_an[chan_secy(c, 0)]], response_cycle);
          note_stalled_commit($sformatf("lowestPN commit of channel %0d", c), resume_cycle, worst_commit);
          env.setup_port(chan_secy(c, 0), chan_secy(c, 0), `ORB_ACT_PROTECT, c);
          note_stalled_commit($sformatf("port commit of channel %0d", c), resume_cycle, worst_commit);
          env.host.set_rxsc(sc, env.rxsc_cfg[sc]);
          note_stalled_commit($sformatf("receive SC commit of channel %0d", c), resume_cycle, worst_commit);
          check(env.axil.last_response - env.axil.last_accept == 1,
                $sformatf("receive SC commit of channel %0d answered %0d cycles after acceptance, expected 1", c,
                          env.axil.last_response - env.axil.last_accept));

          // Roll SecY 1 of the channel over to a new AN, timing each install from its last key word
          env.rx_keys[4*sc+an] = key;
          env.host.chan_install(1, 4 * sc + an, key, 1, cycles);
          note_stalled_install($sformatf("ingress install of channel %0d", c), resume_cycle, worst_install);
          env.rx_installed[4*sc+an] = 1;
          env.peer_pn[4*sc+an] = 1;
          env.tx_keys[4*secy+an] = key;
          env.host.chan_install(0, 4 * secy + an, key, 1, cycles);
          note_stalled_install($sformatf("egress install of channel %0d", c), resume_cycle, worst_install);
          env.host.set_encoding_an(secy, an, response_cycle);
          note_stalled_commit($sformatf("AN commit of channel %0d", c), resume_cycle, worst_commit);
          env.tx_an[secy] = an;
          ops += 8;
        end
        finished = 1;
        $display("%s: %0d commits and installs of the other channels done %0d cycles into the stop, longest commit response %0d cycles, longest install %0d cycles from its last key word (limit 600)",
                 env.test_name, ops, sys.cb.cycle - stop_cycle, worst_commit, worst_install);

        // One commit more of the stopped channel finds no place and holds the write channel
        begin
          int slot = 4 * chan_sc(stalled, 0) + env.tx_an[chan_secy(stalled, 0)];
          env.host.set_lowest_pn(slot, env.peer_pn[slot], response_cycle);
          extra_response = response_cycle;
        end
      end
      begin
        while (sys.cb.cycle - stop_cycle < 2000) @(sys.cb);
        resume_cycle = sys.cb.cycle;
        resume_channel(stalled);
      end
    join
    check(finished, "commits and installs of the other channels not done");
    $display("%s: the next commit of stopped channel %0d answered in cycle %0d, the channel resumed in cycle %0d",
             env.test_name, stalled, extra_response, resume_cycle);
    check(extra_response > resume_cycle, "a commit of the stopped channel past its token places was answered before it resumed");

    // The install of the stopped channel completes once it moves. Its done bit may already have
    // been cleared with that of another channel's install, so it is cleared without a check.
    env.host.install_wait(1, pending_slot, pending_key, 1, pending_accept, cycles, 1);
    env.axil.write_simple(`ORB_REG_IRQ_STATUS, 32'(1) << `ORB_IRQ_IRX_INSTALL_DONE);
    env.rx_installed[pending_slot] = 1;
    env.peer_pn[pending_slot] = 1;
    $display("%s: install of stopped channel %0d done %0d cycles after it resumed", env.test_name, stalled,
             env.host.install_done_cycle - resume_cycle);
    chan_fed[stalled] = 1;
    repeat (500) @(sys.cb);
    stop_chan_feeding();
    env.drain(8000);
    chan_check_counters(4);
  endtask

  // Check that the last commit was answered while the channel was still stopped
  function void note_stalled_commit(string label, longint resume_cycle, inout int worst);
    int cycles = int'(env.axil.last_response - env.axil.last_accept);
    if (cycles > worst) worst = cycles;
    check(resume_cycle < 0, $sformatf("%s answered in cycle %0d, after the stopped channel resumed in cycle %0d",
                                      label, env.axil.last_response, resume_cycle));
  endfunction

  function void note_stalled_install(string label, longint resume_cycle, inout int worst);
    int cycles = int'(env.host.install_done_cycle - env.host.staged_cycle);
    if (cycles > worst) worst = cycles;
    check(cycles <= 600, $sformatf("%s done %0d cycles after its last key word (limit 600)", label, cycles));
    check(resume_cycle < 0, $sformatf("%s done in cycle %0d, after the stopped channel resumed in cycle %0d",
                                      label, env.host.install_done_cycle, resume_cycle));
  endfunction

  // C2: one channel stopped 2,000 cycles with an install and a receive SC commit pending, while
  // the others carry traffic, install and commit; then four installs of four channels in a row
  task test_chan_isolation();
    int stalled = 2;
    int sc;
    int slot;
    sa_t key;
    longint accept_cycle;
    longint stall_cycle;
    longint pending_accept;
    int cycles;
    int worst = 0;
    bit [31:0] word;
    longint response_cycle;
    chan_setup(4);
    set_order(ORDER_ROUND_ROBIN);

    // Feed frames of 64 bytes or more, because a beat with more than MAX_SOF starts or ends may lower
    // s_irx_ready, which the check below must not see
    start_chan_feeding(0);
    repeat (300) @(sys.cb);

    // Stop the channel inside a frame, fed no further
    env.clear_latency();
    env.irx_source.clear_stats();
    env.irx_source.measure = 1;
    stall_channel(stalled);
    stall_cycle = sys.cb.cycle;

    // Reinstall the SA of the open ingress frame and commit its SC, both of which wait for it
    begin
      orb_frame open = stalled == env.irx_source.active ? env.irx_source.current : env.irx_source.lanes[stalled].current;
      sc = chan_sc(stalled, 0);
      for (int k = 0; k < chan_secys; k++)
        if (open != null && open.data.size() > 28 && env.rxsc_cfg[chan_sc(stalled, k)].sci == get_be(open.data, 20, 8))
          sc = chan_sc(stalled, k);
    end
    slot = 4 * sc + env.tx_an[env.rxsc_cfg[sc].secy];
    key = env.random_key(env.secy_cfg[env.rxsc_cfg[sc].secy].suite);
    env.host.install_begin(1, slot, key, 1, pending_accept);
    env.cov.chan_hit(2);
    env.host.set_rxsc(sc, env.rxsc_cfg[sc]);
    env.cov.chan_hit(1);
    env.host.read_inst_status(1, word);
    $display("%s: ingress INST_STATUS %h with the install of stopped channel %0d pending", env.test_name, word,
             stalled);
    check(word[4+stalled], $sformatf("INST_STATUS %h does not show channel %0d pending", word, stalled));

    // The other channels install, switch AN and commit meanwhile
    for (int c = 0; c < chans; c++) begin
      int secy = chan_secy(c, 1);
      bit [1:0] an = env.tx_an[secy] + 1;
      sa_t other = env.random_key(env.secy_cfg[secy].suite);
      if (c == stalled) continue;
      env.rx_keys[4*chan_sc(c, 1)+an] = other;
      env.host.chan_install(1, 4 * chan_sc(c, 1) + an, other, 1, cycles);
      if (cycles > worst) worst = cycles;
      env.rx_installed[4*chan_sc(c, 1)+an] = 1;
      env.peer_pn[4*chan_sc(c, 1)+an] = 1;
      env.tx_keys[4*secy+an] = other;
      env.host.chan_install(0, 4 * secy + an, other, 1, cycles);
      if (cycles > worst) worst = cycles;
      env.host.set_encoding_an(secy, an, response_cycle);
      env.tx_an[secy] = an;
      env.host.set_lowest_pn(4 * chan_sc(c, 0) + env.tx_an[chan_secy(c, 0)],
                             env.peer_pn[4*chan_sc(c, 0)+env.tx_an[chan_secy(c, 0)]], response_cycle);
    end
    $display("%s: installs and commits of the other channels done %0d cycles into the stop, longest install %0d cycles",
             env.test_name, sys.cb.cycle - stall_cycle, worst);
    check(sys.cb.cycle - stall_cycle < 2000, "installs and commits of the other channels waited for the stopped channel");
    check(worst <= 600, $sformatf("install of another channel took %0d cycles while channel %0d was stopped", worst,
                                  stalled));
    while (sys.cb.cycle - stall_cycle < 2000) @(sys.cb);
    report_chan_latency("other channels while one is stopped", 1, stalled);
    check(env.irx_source.ready_low_valid_cycles == 0, "s_irx_ready fell while a channel was stopped");

    // Let the channel go and wait for its install
    resume_channel(stalled);
    env.host.install_wait(1, slot, key, 1, pending_accept, cycles, 1);
    env.host.clear_install_done(1);
    env.rx_keys[slot] = key;
    env.peer_pn[slot] = 1;
    $display("%s: install of the stopped channel done %0d cycles after its command", env.test_name, cycles);
    chan_fed[stalled] = 1;
    repeat (300) @(sys.cb);

    // Four installs of four channels one after another
    chan_rollover_all(2, worst);
    $display("%s: four installs of four channels in a row, longest %0d cycles (limit 600)", env.test_name, worst);
    check(worst <= 600, $sformatf("install of four in a row took %0d cycles", worst));
    stop_chan_feeding();
    env.drain(8000);
    env.irx_source.measure = 0;
    chan_check_counters(4);
  endtask

  // Installs into the SAs of frames that stopped channels hold open, in both directions. Channel 0
  // stays stopped 150 cycles under the others' traffic before its installs, and then every
  // channel stops, so that an install of each channel is pending in each direction at once.
  task test_chan_stalled_installs();
    int slot[2][4];
    sa_t key[2][4];
    longint accept[2][4];
    int cycles;
    int worst = 0;
    bit [31:0] word;
    chan_setup(2);
    set_order(ORDER_ROUND_ROBIN);
    start_chan_feeding(0);
    repeat (300) @(sys.cb);

    for (int c = 0; c < chans; c++) begin
      orb_frame open;
      int sc = chan_sc(c, 0);
      int secy = chan_secy(c, 0);
      stall_channel(c);
      if (c == 0) repeat (150) @(sys.cb);

      // Find the SC of the open ingress frame by its SCI
      open = c == env.irx_source.active ? env.irx_source.current : env.irx_source.lanes[c].current;
      for (int k = 0; k < chan_secys; k++)
        if (open != null && open.data.size() > 28 && env.rxsc_cfg[chan_sc(c, k)].sci == get_be(open.data, 20, 8))
          sc = chan_sc(c, k);

      // Reinstall the SA of each open frame
      slot[1][c] = 4 * sc + env.tx_an[env.rxsc_cfg[sc].secy];
      key[1][c] = env.random_key(env.secy_cfg[env.rxsc_cfg[sc].secy].suite);
      env.host.install_begin(1, slot[1][c], key[1][c], 1, accept[1][c]);
      slot[0][c] = 4 * secy + env.tx_an[secy];
      key[0][c] = env.random_key(env.secy_cfg[secy].suite);
      env.host.install_begin(0, slot[0][c], key[0][c], 1, accept[0][c]);
      $display("%s: installs of stopped channel %0d written at cycle %0d, ingress slot %0d, egress slot %0d",
               env.test_name, c, sys.cb.cycle, slot[1][c], slot[0][c]);
    end

    // Every stopped channel shows its install pending in each direction
    for (int d = 0; d < 2; d++) begin
      env.host.read_inst_status(d, word);
      $display("%s: %s INST_STATUS %h with every channel stopped", env.test_name, d ? "ingress" : "egress", word);
      check(word[7:4] == 4'((1 << chans) - 1),
            $sformatf("%s INST_STATUS %h does not show the installs of %0d stopped channels pending",
                      d ? "ingress" : "egress", word, chans));
    end

    // Let the channels go and wait for every install
    for (int c = 0; c < chans; c++) resume_channel(c);
    for (int c = 0; c < chans; c++) begin
      for (int d = 0; d < 2; d++) begin
        env.host.install_wait(d, slot[d][c], key[d][c], 1, accept[d][c], cycles, 1);
        if (cycles > worst) worst = cycles;
      end
      env.rx_keys[slot[1][c]] = key[1][c];
      env.peer_pn[slot[1][c]] = 1;
      env.tx_keys[slot[0][c]] = key[0][c];
    end
    env.host.clear_install_done(0);
    env.host.clear_install_done(1);
    $display("%s: installs of the stopped channels done, longest %0d cycles after its command", env.test_name, worst);
    for (int c = 0; c < chans; c++) chan_fed[c] = 1;
    repeat (300) @(sys.cb);
    stop_chan_feeding();
    env.drain(8000);
    chan_check_counters(2);
  endtask

  // C3: lowestPN commits of two channels while long frames of both are open, with and without XPN
  task test_chan_lowpn();
    longint response_cycle;
    int pair[2];
    for (int c = 0; c < chans; c++) begin
      policy_t p = env.random_policy();
      p.suite = c % 2 == 0 ? `ORB_SUITE_AES128 : `ORB_SUITE_XPN128;
      p.replay = 1;
      p.window = 0;
      p.include_sci = 1;
      p.use_es = 0;
      env.setup_secy(chan_secy(c, 0), p, 0, c % 2 == 0 ? 64'd1 : 64'h0000_0001_FFFF_FF00);
      env.setup_port(chan_secy(c, 0), chan_secy(c, 0), `ORB_ACT_PROTECT, c);
    end
    chan_secys = 1;
    set_order(ORDER_RANDOM);
    for (int k = 0; k < 8; k++) begin
      pair = k % 2 == 0 ? '{0, 3} : '{1, 2};
      $display("%s: lowestPN commits on channels %0d and %0d during 1518-byte frames, pass %0d", env.test_name,
               pair[0], pair[1], k);
      for (int i = 0; i < 12; i++)
        foreach (pair[j]) env.irx_source.push(chan_secured(pair[j], 0, 1518));
      repeat ($urandom_range(10, 60)) @(sys.cb);
      foreach (pair[j]) begin
        int sc = chan_sc(pair[j], 0);
        env.host.set_lowest_pn(4 * sc, env.peer_pn[4*sc] - 64'($urandom_range(2, 10)), response_cycle);
      end
      env.drain();
    end
    chan_check_counters(1);
  endtask

  // chan_mode takes effect at reset only, and the mode off ignores the channel inputs
  task test_chan_mode();
    chan_setup(1);
    check_chan_register(1);
    chan_traffic(6, 400);
    env.drain();

    // A change outside reset has no effect
    sys.chan_mode = 0;
    repeat (20) @(sys.cb);
    check_chan_register(1);
    chan_traffic(6, 400);
    env.drain();
    chan_check_counters(1);

    // Base mode after a reset, with noise on the channel inputs
    $display("%s: reset with chan_mode 0", env.test_name);
    env.reset_engine(4);
    env.set_mode(0);
    env.host.init();
    check_chan_register(0);
    env.etx_source.chan_noise = 1;
    env.irx_source.chan_noise = 1;
    for (int i = 0; i < 2; i++) env.setup_secy(i, env.random_policy(), 0);
    env.setup_port(0, 0);
    env.setup_rules(2);
    traffic(2, 30, 1518);
    env.drain();
    env.check_counters(2, 2);
    env.etx_source.chan_noise = 0;
    env.irx_source.chan_noise = 0;

    // Channelized again
    $display("%s: reset with chan_mode 1", env.test_name);
    sys.chan_mode = 1;
    env.reset_engine(4);
    env.set_mode(1);
    env.host.init();
    check_chan_register(1);
    chan_setup(2);
    chan_traffic(8, 1518);
    env.drain();
    chan_check_counters(2);
  endtask

  // Program SecY k of a channel on the near engine and its mirror on the far one
  task chan_pair_secy(int chan, int k, policy_t policy, bit [1:0] an);
    int secy = chan_secy(chan, k);
    int sc = peer.sc_of_secy(secy);
    sa_t key;
    int cycles;
    longint response_cycle;
    rxsc_t rxsc;
    if (policy.use_es && !policy.include_sci) policy.sci = {env.sa_pool[secy], 16'h0001};
    env.secy_cfg[secy] = policy;
    peer.secy_cfg[secy] = policy;
    env.host.set_secy(secy, policy);
    peer.host.set_secy(secy, policy);
    key = env.random_key(policy.suite);
    rxsc = '{valid: 1, off: 0, secy: 6'(secy), sci: policy.sci};
    peer.rxsc_cfg[sc] = rxsc;
    peer.host.set_rxsc(sc, rxsc);
    peer.host.install(1, 4 * sc + an, key, 1, cycles);
    env.host.install(0, 4 * secy + an, key, 1, cycles);
    env.host.set_encoding_an(secy, an, response_cycle);
    env.tx_an[secy] = an;
  endtask

  // Two engines back to back in the channelized mode, with one rollover per round
  task test_chan_pair();
    int count = 3;
    int rounds = size > 0 ? size : 4;
    if (peer == null) begin
      check(0, "chan_pair needs the pair build");
      return;
    end
    env.etx_source.gap_percent = 5;
    peer.irx_sink.ready_percent = 90;
    for (int c = 0; c < chans; c++) begin
      for (int k = 0; k < count; k++) begin
        policy_t p = env.random_policy();
        if (k != 0 && !p.use_es) p.include_sci = 1;
        chan_pair_secy(c, k, p, 0);
        env.set_da_rule(chan_secy(c, k), chan_secy(c, k), `ORB_ACT_PROTECT);
      end
      env.setup_port(chan_secy(c, 0), chan_secy(c, 0), `ORB_ACT_PROTECT, c);
      peer.setup_port(chan_secy(c, 0), chan_secy(c, 0), `ORB_ACT_PROTECT, c);
    end
    chan_secys = count;
    for (int r = 0; r < rounds; r++) begin
      int c = $urandom_range(chans - 1);
      int secy = chan_secy(c, $urandom_range(count - 1));
      bit [1:0] an = env.tx_an[secy] + 1;
      sa_t key = env.random_key(env.secy_cfg[secy].suite);
      int cycles;
      longint response_cycle;
      set_order(chan_order_t'(r % 3));
      $display("%s: pair round %0d in %s at cycle %0d", env.test_name, r, order_names[r%3], sys.cb.cycle);
      for (int i = 0; i < 40; i++)
        env.etx_source.push(chan_plain($urandom_range(chans - 1), $urandom_range(count - 1), env.random_length(2000)));
      peer.host.install(1, 4 * peer.sc_of_secy(secy) + an, key, 1, cycles);
      env.host.install(0, 4 * secy + an, key, 1, cycles);
      env.host.set_encoding_an(secy, an, response_cycle);
      env.tx_an[secy] = an;
      env.drain(6000);
      peer.drain(6000);
    end
    $display("%s: events: key installs with AN switch %0d, total %0d", env.test_name, rounds, rounds);
    for (int c = 0; c < chans; c++)
      for (int k = 0; k < count; k++) begin
        int secy = chan_secy(c, k);
        int sc = peer.sc_of_secy(secy);
        env.host.check_entity(0, `ORB_KIND_SECY, secy);
        env.host.check_entity(0, `ORB_KIND_SC, secy);
        for (int an = 0; an < 4; an++) env.host.check_entity(0, `ORB_KIND_SA, 4 * secy + an);
        peer.host.check_entity(1, `ORB_KIND_SECY, secy);
        peer.host.check_entity(1, `ORB_KIND_SC, sc);
        for (int an = 0; an < 4; an++) peer.host.check_entity(1, `ORB_KIND_SA, 4 * sc + an);
      end
  endtask
