  // SA snapshots across installs and disables, part of class orb_tests

  // State of the watched SA as the model held it from a cycle on
  typedef struct {
    bit [1:0] state;
    bit [63:0] next_pn;
    bit [63:0] lowest_pn;
    longint begin_cycle;
  } snap_entry_t;

  bit snap_ingress;
  int snap_slot;
  bit snap_reading;
  bit snap_reader_done;
  bit snap_lock;
  snap_entry_t snap_history[$];
  longint snap_tokens[$];
  int snap_floor;
  longint snap_last_accept;
  int snap_checks;
  int snap_in_use;
  int snap_out_of_use;
  int snap_phase_checks;
  int snap_failures;
  int snap_gap_min;
  int snap_gap_max;
  int snap_near_done;
  longint snap_done_cycle;
  longint snap_done_entry;
  int snap_shown_after;

  // Take the AXI read channel from the snapshot reader, or give it back
  task snap_acquire();
    while (snap_lock) @(sys.cb);
    snap_lock = 1;
  endtask

  function void snap_release();
    snap_lock = 0;
  endfunction

  // Take the changes of the watched SA that the model has made so far. The changes stamped
  // before the previous cycle are applied first, which every frame still to be modelled does too.
  function void snap_collect();
    bit [31:0] state;
    bit [63:0] next_pn;
    bit [63:0] lowest_pn;
    env.model.apply_until(sys.cb.cycle - 1);
    while (env.model.watch_log.size() > 0) begin
      env.model.sa_view(snap_ingress, env.model.watch_log.pop_front(), state, next_pn, lowest_pn);
      snap_note(state, next_pn, lowest_pn, env.model.watch_cycles.pop_front());
    end
  endfunction

  function void snap_note(bit [31:0] state, bit [63:0] next_pn, bit [63:0] lowest_pn, longint cycle);
    snap_entry_t entry;
    entry.state = state[1:0];
    entry.next_pn = state[`ORB_SA_STATE_IN_USE] ? next_pn : 64'h0;
    entry.lowest_pn = state[`ORB_SA_STATE_IN_USE] ? lowest_pn : 64'h0;
    entry.begin_cycle = cycle;
    if (snap_history.size() == 0 || snap_history[$].state != entry.state ||
        snap_history[$].next_pn != entry.next_pn || snap_history[$].lowest_pn != entry.lowest_pn)
      snap_history.push_back(entry);
  endfunction

  // Watch one SA from now on, selecting it for the reader
  task snap_select(bit ingress, int slot);
    bit [31:0] word = 0;
    bit [31:0] state;
    bit [63:0] next_pn;
    bit [63:0] lowest_pn;
    snap_acquire();
    word[`ORB_SA_SEL_INDEX] = 9'(slot);
    word[`ORB_SA_SEL_DIR] = ingress;
    env.axil.write_simple(`ORB_REG_SA_SEL, word);
    snap_release();
    snap_ingress = ingress;
    snap_slot = slot;
    snap_history.delete();
    snap_tokens.delete();
    snap_floor = 0;
    env.model.apply_until(sys.cb.cycle - 1);
    env.model.watch_slot = slot;
    env.model.watch_ingress = ingress;
    env.model.watch_log.delete();
    env.model.watch_cycles.delete();
    env.model.sa_snapshot(ingress, slot, sys.cb.cycle - 1, state, next_pn, lowest_pn);
    snap_note(state, next_pn, lowest_pn, sys.cb.cycle - 1);
  endtask

  // A state stays readable until 100 cycles after the install, disable or commit that ended it.
  // One ended by a frame stays readable, because the frames a snapshot includes are not defined.
  function bit snap_visible(int index, longint accept_cycle, longint response_cycle);
    longint end_cycle;
    if (snap_history[index].begin_cycle > response_cycle + 2) return 0;
    if (index + 1 >= snap_history.size()) return 1;
    end_cycle = snap_history[index+1].begin_cycle;
    foreach (snap_tokens[t]) if (snap_tokens[t] >= end_cycle - 3 && snap_tokens[t] < accept_cycle - 100) return 0;
    return 1;
  endfunction

  // Match a snapshot with a readable state no older than the one the previous snapshot matched
  function void snap_check(bit [31:0] state, bit [63:0] next_pn, bit [63:0] lowest_pn,
                           longint accept_cycle, longint response_cycle);
    int found = -1;
    bit in_use = state[`ORB_SA_STATE_IN_USE];
    string text;
    snap_collect();
    snap_checks++;
    snap_phase_checks++;
    if (in_use) snap_in_use++;
    else snap_out_of_use++;
    if (snap_done_cycle >= 0 && accept_cycle >= snap_done_cycle && accept_cycle < snap_done_cycle + 100)
      snap_near_done++;
    for (int i = snap_floor; i < snap_history.size(); i++) begin
      if (!snap_visible(i, accept_cycle, response_cycle)) continue;
      if (snap_history[i].state != state[1:0]) continue;
      if (in_use && (snap_history[i].next_pn != next_pn || snap_history[i].lowest_pn != lowest_pn)) continue;
      found = i;
      break;
    end
    if (found >= 0) begin
      snap_floor = found;
      if (snap_done_entry >= 0 && found == snap_done_entry && in_use && snap_shown_after < 0)
        snap_shown_after = int'(accept_cycle - snap_done_cycle);
      return;
    end

    // Report the snapshot with the states it could have read
    snap_failures++;
    text = $sformatf("%s SA %0d snapshot read in cycle %0d: state %0h nextPN %0h lowestPN %0h",
                     choose(snap_ingress, "receive", "transmit"), snap_slot, accept_cycle, state, next_pn,
                     lowest_pn);
    if (snap_done_cycle >= 0) text = {text, $sformatf(", %0d cycles after the last INSTALL_DONE", accept_cycle - snap_done_cycle)};
    text = {text, ", readable states:"};
    for (int i = snap_floor; i < snap_history.size(); i++)
      if (snap_visible(i, accept_cycle, response_cycle))
        text = {text, $sformatf(" [from %0d state %0h nextPN %0h lowestPN %0h]", snap_history[i].begin_cycle,
                                snap_history[i].state, snap_history[i].next_pn, snap_history[i].lowest_pn)};
    if (snap_failures <= 12) check(0, text);
    else failures++;
  endfunction

  // Take one snapshot. The PNs of an SA out of use are not defined, so they are read only in use.
  task snap_take();
    bit [31:0] state;
    bit [63:0] next_pn = 0;
    bit [63:0] lowest_pn = 0;
    longint accept_cycle;
    longint response_cycle;
    snap_acquire();
    env.axil.read(`ORB_REG_SA_STATE, state, 1);
    accept_cycle = env.axil.last_read_accept;
    response_cycle = sys.cb.cycle;
    if (state[`ORB_SA_STATE_IN_USE]) begin
      env.axil.read(`ORB_REG_SA_NEXTPN_LO, next_pn[31:0], 1);
      env.axil.read(`ORB_REG_SA_NEXTPN_HI, next_pn[63:32], 1);
      env.axil.read(`ORB_REG_SA_LOWPN_LO, lowest_pn[31:0], 1);
      env.axil.read(`ORB_REG_SA_LOWPN_HI, lowest_pn[63:32], 1);
    end
    snap_release();
    if (snap_last_accept >= 0) begin
      int gap = int'(accept_cycle - snap_last_accept);
      if (gap < snap_gap_min) snap_gap_min = gap;
      if (gap > snap_gap_max) snap_gap_max = gap;
    end
    snap_last_accept = accept_cycle;
    snap_check(state, next_pn, lowest_pn, accept_cycle, response_cycle);
  endtask

  // Read snapshots with 3 to 16 idle cycles between them until told to stop
  task snap_start();
    snap_reading = 1;
    snap_reader_done = 0;
    snap_last_accept = -1;
    fork
      begin
        while (snap_reading) begin
          snap_take();
          repeat ($urandom_range(3, 16)) @(sys.cb);
        end
        snap_reader_done = 1;
      end
    join_none
  endtask

  task snap_stop();
    snap_reading = 0;
    while (!snap_reader_done) @(sys.cb);
  endtask

  // Count the snapshots of a phase after reading them for a while longer
  task snap_phase_end(string what, int cycles = 300);
    repeat (cycles) @(sys.cb);
    snap_stop();
    $display("%s: %s: %0d snapshots checked, %0d of them within 100 cycles of the last INSTALL_DONE", env.test_name, what,
             snap_phase_checks, snap_near_done);
    if (snap_shown_after >= 0)
      $display("%s: %s: the last install first showed in a snapshot read %0d cycles after its INSTALL_DONE (limit 100)",
               env.test_name, what, snap_shown_after);
    check(snap_phase_checks >= 10, $sformatf("%s: only %0d snapshots read", what, snap_phase_checks));
    if (snap_done_cycle >= 0)
      check(snap_near_done >= 3, $sformatf("%s: only %0d snapshots read within 100 cycles of INSTALL_DONE", what,
                                           snap_near_done));
    snap_phase_checks = 0;
    snap_near_done = 0;
  endtask

  task snap_phase_begin(string what);
    $display("%s: %s", env.test_name, what);
    snap_phase_checks = 0;
    snap_near_done = 0;
    snap_done_cycle = -1;
    snap_done_entry = -1;
    snap_shown_after = -1;
    snap_start();
    repeat ($urandom_range(40, 80)) @(sys.cb);
  endtask

  // Wait for the INSTALL_DONE of the one open command and clear it, with the read channel taken
  task snap_wait_done(bit ingress, longint accept_cycle, output int cycles);
    int done_bit = ingress ? `ORB_IRQ_IRX_INSTALL_DONE : `ORB_IRQ_ETX_INSTALL_DONE;
    env.host.wait_done(done_bit, accept_cycle, cycles);
  endtask

  task snap_clear_done(bit ingress);
    snap_acquire();
    env.host.clear_done(ingress ? `ORB_IRQ_IRX_INSTALL_DONE : `ORB_IRQ_ETX_INSTALL_DONE);
    snap_release();
  endtask

  // Install a key while the snapshots run, optionally disabling the slot right after INSTALL_DONE
  task snap_install(bit ingress, int slot, sa_t key, bit [63:0] pn, bit disable_after = 0);
    longint accept_cycle;
    longint response_cycle;
    int cycles;
    if (ingress) begin
      env.rx_keys[slot] = key;
      env.rx_installed[slot] = 1;
      env.peer_pn[slot] = pn;
    end else env.tx_keys[slot] = key;
    env.host.install_begin(ingress, slot, key, pn, accept_cycle);
    if (slot == snap_slot && ingress == snap_ingress) snap_tokens.push_back(env.axil.last_response);
    snap_wait_done(ingress, accept_cycle, cycles);
    env.host.install_count++;
    if (cycles > env.host.install_max_cycles) env.host.install_max_cycles = cycles;
    env.host.install_in_use(ingress, slot, key, pn);
    if (slot == snap_slot && ingress == snap_ingress) begin
      snap_tokens.push_back(env.host.install_done_cycle - 1);
      snap_done_cycle = env.host.install_done_cycle;
      snap_collect();
      snap_done_entry = snap_history.size();
      snap_shown_after = -1;
    end
    $display("%s: %s SA %0d installed with PN %0h, INSTALL_DONE %0d cycles after the command", env.test_name,
             choose(ingress, "receive", "transmit"), slot, pn, cycles);
    if (disable_after) begin
      env.host.disable_begin(ingress, slot, accept_cycle, response_cycle);
      if (slot == snap_slot && ingress == snap_ingress) snap_tokens.push_back(response_cycle);
      if (ingress) env.rx_installed[slot] = 0;
      $display("%s: %s SA %0d disabled by a command answered %0d cycles after INSTALL_DONE", env.test_name,
               choose(ingress, "receive", "transmit"), slot, response_cycle - env.host.install_done_cycle);
      repeat (4) @(sys.cb);
      void'(env.host.close_command(ingress, -1));
    end
    snap_clear_done(ingress);
  endtask

  // Disable a slot while the snapshots run
  task snap_disable(bit ingress, int slot, output bit flowing);
    longint accept_cycle;
    longint response_cycle;
    int cycles;
    env.host.disable_begin(ingress, slot, accept_cycle, response_cycle);
    flowing = !env.irx_source.idle();
    if (slot == snap_slot && ingress == snap_ingress) snap_tokens.push_back(response_cycle);
    if (ingress) env.rx_installed[slot] = 0;
    snap_wait_done(ingress, accept_cycle, cycles);
    void'(env.host.close_command(ingress, -1));
    snap_clear_done(ingress);
    $display("%s: %s SA %0d disabled, INSTALL_DONE %0d cycles after the command", env.test_name,
             choose(ingress, "receive", "transmit"), slot, cycles);
  endtask

  task snap_lowest_pn(int slot, bit [63:0] pn);
    longint response_cycle;
    env.host.set_lowest_pn(slot, pn, response_cycle);
    if (slot == snap_slot && snap_ingress) snap_tokens.push_back(response_cycle);
    if (env.peer_pn[slot] < pn) env.peer_pn[slot] = pn;
  endtask

  // Frames of one receive SA, short so that their updates land soon after they arrive
  function void snap_frames(int sc, bit [1:0] an, int count);
    for (int i = 0; i < count; i++)
      env.irx_source.push(env.make_secured(sc, an, $urandom_range(60, 160), IRX_GOOD, 0));
  endfunction

  function bit [63:0] snap_pn(bit [1:0] suite, bit [31:0] low);
    bit [63:0] pn = {32'h0, low};
    if (suite_xpn(suite)) pn[63:32] = $urandom_range(1, 3);
    return pn;
  endfunction

  // Receive snapshots across installs and disables of one SA, and transmit snapshots across an install
  task test_snapshot();
    int slot = num_seg == 8 ? 314 : 96;
    int sc = slot / 4;
    bit [1:0] an = 2'(slot % 4);
    int tx_slot;
    bit [1:0] suite;
    policy_t p;
    rxsc_t sc_cfg;
    sa_t key;
    longint response_cycle;
    int first_in;
    bit flowing;

    // SecYs 0 and 1 carry the other traffic, and SecY 2 owns the receive SC of the watched SA
    for (int i = 0; i < 3; i++) begin
      p = env.random_policy();
      p.include_sci = 1;
      p.use_es = 0;
      env.setup_secy(i, p, 0);
    end
    env.setup_port(0, 0);
    env.setup_rules(2);
    suite = env.secy_cfg[2].suite;
    sc_cfg = '{valid: 1, off: 0, secy: 6'd2, sci: {8'h02, 8'h5F, 32'($urandom), 16'h0009}};
    env.rxsc_cfg[sc] = sc_cfg;
    env.host.set_rxsc(sc, sc_cfg);
    snap_gap_min = 1 << 30;
    snap_gap_max = 0;
    snap_checks = 0;
    snap_failures = 0;
    snap_lock = 0;
    $display("%s: receive SA %0d (SC %0d, AN %0d) on SecY 2, suite %0d, replayWindow %0d", env.test_name, slot, sc,
             an, suite, env.secy_cfg[2].window);
    snap_select(1, slot);

    // Install on an idle link, as MKA does for a new SA
    snap_phase_begin("install on an idle link");
    snap_install(1, slot, env.random_key(suite), 64'h1cd9);
    snap_phase_end("install on an idle link");

    // Frames of the SA and a lowestPN commit move the PNs
    snap_phase_begin("frames of the SA and a lowestPN commit");
    snap_frames(sc, an, 6);
    env.drain();
    snap_lowest_pn(slot, env.peer_pn[slot] + 5);
    snap_frames(sc, an, 3);
    env.drain();
    snap_phase_end("frames of the SA and a lowestPN commit");

    // Disable of the SA in use on an idle link
    snap_phase_begin("disable of the SA in use on an idle link");
    snap_disable(1, slot, flowing);
    snap_phase_end("disable of the SA in use on an idle link");

    // Install while frames of other SAs flow
    snap_phase_begin("install under traffic of other SAs");
    env.start_feeding(0, 2, 600);
    repeat (200) @(sys.cb);
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h0000_0400));
    snap_phase_end("install under traffic of other SAs");
    env.stop_feeding();
    env.drain();

    // Reinstall of a slot in use whose PNs frames have moved
    snap_phase_begin("reinstall with other PNs on an idle link");
    snap_frames(sc, an, 5);
    env.drain();
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h0000_7777));
    snap_phase_end("reinstall with other PNs on an idle link");

    // Reinstalls under traffic of other SAs, the first after frames of the SA
    snap_phase_begin("reinstalls under traffic of other SAs");
    snap_frames(sc, an, 4);
    env.start_feeding(0, 2, 600);
    repeat (300) @(sys.cb);
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h0000_0021));
    repeat ($urandom_range(150, 250)) @(sys.cb);
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h00AB_0000));
    snap_phase_end("reinstalls under traffic of other SAs");
    env.stop_feeding();
    env.drain();

    // Disable while frames of the SA flow beside those of other SAs
    snap_phase_begin("disable with frames of the SA flowing");
    first_in = env.irx_in;
    for (int i = 0; i < 60; i++) begin
      env.irx_source.push(env.make_secured(sc, an, $urandom_range(60, 400), IRX_GOOD, 0));
      if (i % 3 == 0) env.irx_source.push(env.make_secured(i % 2, env.tx_an[i%2], $urandom_range(60, 300), IRX_GOOD, 0));
    end
    while (env.irx_in < first_in + 15) @(sys.cb);
    snap_disable(1, slot, flowing);
    check(flowing, "the frames of the SA ended before the disable was answered");
    env.drain();
    snap_phase_end("disable with frames of the SA flowing");

    // Disable written right after INSTALL_DONE, on an idle link and under traffic of other SAs
    snap_phase_begin("disable right after INSTALL_DONE on an idle link");
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h0000_0100), 1);
    snap_phase_end("disable right after INSTALL_DONE on an idle link");
    snap_phase_begin("disable right after INSTALL_DONE under traffic of other SAs");
    env.start_feeding(0, 2, 600);
    repeat (200) @(sys.cb);
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h0000_0200), 1);
    snap_phase_end("disable right after INSTALL_DONE under traffic of other SAs");
    env.stop_feeding();
    env.drain();

    // Install again and send frames, so the slot ends in use with its counters checked
    snap_phase_begin("install after the disables, then frames of the SA");
    snap_install(1, slot, env.random_key(suite), snap_pn(suite, 32'h0000_0055));
    snap_frames(sc, an, 4);
    env.drain();
    snap_phase_end("install after the disables, then frames of the SA");

    // Transmit control: the next AN of SecY 0, installed under egress traffic and then in use
    tx_slot = 4 * 0 + int'(env.tx_an[0] + 2'd1);
    snap_select(0, tx_slot);
    snap_phase_begin("transmit install on an idle link");
    key = env.random_key(env.secy_cfg[0].suite);
    snap_install(0, tx_slot, key, 64'h0000_0040);
    snap_phase_end("transmit install on an idle link");
    tx_slot = 4 * 0 + int'(env.tx_an[0] + 2'd2);
    snap_select(0, tx_slot);
    snap_phase_begin("transmit install under traffic, then frames on it");
    env.start_feeding(0, 2, 600);
    repeat (200) @(sys.cb);
    key = env.random_key(env.secy_cfg[0].suite);
    snap_install(0, tx_slot, key, 64'h0000_1000);
    env.host.set_encoding_an(0, 2'(tx_slot % 4), response_cycle);
    env.tx_an[0] = 2'(tx_slot % 4);
    repeat (300) @(sys.cb);
    snap_phase_end("transmit install under traffic, then frames on it");
    env.stop_feeding();
    env.drain();
    env.model.watch_slot = -1;

    // Counters of every SecY, SC and SA that carried frames
    for (int i = 0; i < 3; i++) begin
      env.host.check_entity(0, `ORB_KIND_SECY, i);
      env.host.check_entity(0, `ORB_KIND_SC, i);
      env.host.check_entity(1, `ORB_KIND_SECY, i);
      env.host.check_entity(1, `ORB_KIND_SC, i);
      for (int a = 0; a < 4; a++) begin
        env.host.check_entity(0, `ORB_KIND_SA, 4 * i + a);
        env.host.check_entity(1, `ORB_KIND_SA, 4 * i + a);
      end
    end
    env.host.check_entity(1, `ORB_KIND_SC, sc);
    env.host.check_entity(1, `ORB_KIND_SA, slot);
    $display("%s: %0d snapshots checked (%0d in use, %0d out of use), %0d to %0d cycles apart, %0d inconsistent",
             env.test_name, snap_checks, snap_in_use, snap_out_of_use, snap_gap_min, snap_gap_max, snap_failures);
    check(snap_in_use > 0 && snap_out_of_use > 0, "the snapshots never saw the SA both in use and out of use");
  endtask
