// AXI4-Lite master and MKA-style host

class orb_axil_master;
  // A held commit waits at most for an SC to drain under backpressure
  localparam int WRITE_LIMIT = 20000;

  virtual orb_axil_if vif;
  int delay_percent;
  int errors;
  longint last_accept;
  longint last_response;
  longint last_read_accept;
  bit [1:0] last_bresp;
  bit [1:0] last_rresp;
  bit expect_error;
  bit trace;

  // Change that takes effect in the cycle the next write is accepted, scheduled as it is accepted
  orb_secy_model model;
  orb_action accept_action;

  function new(virtual orb_axil_if vif);
    this.vif = vif;
    delay_percent = 0;
    errors = 0;
    expect_error = 0;
    trace = $test$plusargs("TRACE_AXI");
  endfunction

  function void idle();
    vif.cb.awvalid <= 0;
    vif.cb.wvalid <= 0;
    vif.cb.bready <= 0;
    vif.cb.arvalid <= 0;
    vif.cb.rready <= 0;
    vif.cb.awprot <= 0;
    vif.cb.arprot <= 0;
    vif.cb.wstrb <= 4'hF;
  endfunction

  // Write one word, returning the cycles of the address and data handshake and of BVALID. A write
  // at once is driven in the current clock step, so that it is seen at the next edge.
  task write(input bit [15:0] addr, input bit [31:0] data, output longint accept_cycle,
             output longint response_cycle, input bit at_once = 0);
    longint start_cycle;
    int wait_cycles = (delay_percent > 0 && $urandom_range(99) < delay_percent) ? $urandom_range(1, 4) : 0;

    // Offer address and data together
    if (trace) $display("[%0d] axil: write %h = %h offered", vif.cb.cycle, addr, data);
    if (!at_once) repeat (wait_cycles + 1) @(vif.cb);
    vif.cb.awaddr <= addr;
    vif.cb.wdata <= data;
    vif.cb.wstrb <= 4'hF;
    vif.cb.awvalid <= 1;
    vif.cb.wvalid <= 1;
    vif.cb.bready <= 1;
    start_cycle = vif.cb.cycle;
    do begin
      @(vif.cb);
      if (vif.cb.cycle - start_cycle > WRITE_LIMIT)
        $fatal(1, "FAIL: write of %h to %h not accepted in %0d cycles", data, addr, WRITE_LIMIT);
      if (vif.cb.awready !== vif.cb.wready) begin
        errors++;
        $display("[%0d] axil: awready and wready differ", vif.cb.cycle);
      end
    end while (vif.cb.awready !== 1'b1 || vif.cb.wready !== 1'b1);
    vif.cb.awvalid <= 0;
    vif.cb.wvalid <= 0;
    accept_cycle = vif.cb.cycle;
    if (accept_action != null) begin
      accept_action.stamp = accept_cycle;
      model.schedule(accept_action);
      accept_action = null;
    end

    // Wait for the response
    do begin
      @(vif.cb);
      if (vif.cb.cycle - accept_cycle > WRITE_LIMIT)
        $fatal(1, "FAIL: write of %h to %h accepted in cycle %0d has no response after %0d cycles",
               data, addr, accept_cycle, WRITE_LIMIT);
    end while (vif.cb.bvalid !== 1'b1);
    response_cycle = vif.cb.cycle;
    last_bresp = vif.cb.bresp;
    if (vif.cb.bresp != 2'b00 && !expect_error) begin
      errors++;
      $display("[%0d] axil: write to %h answered %0d", vif.cb.cycle, addr, vif.cb.bresp);
    end
    vif.cb.bready <= 0;
    last_accept = accept_cycle;
    last_response = response_cycle;
    if (trace) $display("[%0d] axil: write %h = %h accepted %0d response %0d", vif.cb.cycle, addr, data,
                        accept_cycle, response_cycle);
  endtask

  task write_simple(input bit [15:0] addr, input bit [31:0] data);
    longint accept_cycle;
    longint response_cycle;
    write(addr, data, accept_cycle, response_cycle);
  endtask

  task read(input bit [15:0] addr, output bit [31:0] data, input bit at_once = 0);
    longint start_cycle;
    if (!at_once) @(vif.cb);
    vif.cb.araddr <= addr;
    vif.cb.arvalid <= 1;
    vif.cb.rready <= 1;
    start_cycle = vif.cb.cycle;
    do begin
      @(vif.cb);
      if (vif.cb.cycle - start_cycle > WRITE_LIMIT)
        $fatal(1, "FAIL: read of %h not accepted in %0d cycles", addr, WRITE_LIMIT);
    end while (vif.cb.arready !== 1'b1);
    vif.cb.arvalid <= 0;
    start_cycle = vif.cb.cycle;
    last_read_accept = start_cycle;
    do begin
      @(vif.cb);
      if (vif.cb.cycle - start_cycle > 64) $fatal(1, "FAIL: read of %h not answered within 64 cycles", addr);
    end while (vif.cb.rvalid !== 1'b1);
    data = vif.cb.rdata;
    last_rresp = vif.cb.rresp;
    if (vif.cb.rresp != 2'b00 && !expect_error) begin
      errors++;
      $display("[%0d] axil: read of %h answered %0d", vif.cb.cycle, addr, vif.cb.rresp);
    end
    vif.cb.rready <= 0;
    if (trace) $display("[%0d] axil: read %h = %h", vif.cb.cycle, addr, data);
  endtask
endclass

class orb_host;
  // Install target from the CMD write, and the depth of the held-cycle history
  localparam int INSTALL_LIMIT = 600;
  localparam int HELD_DEPTH = 32768;

  orb_axil_master axil;
  virtual orb_sys_if sys;
  orb_secy_model model;
  orb_coverage cov;
  string name;
  int errors;
  int install_max_cycles;
  int install_count;
  int installs_timed_by_irq;
  int counter_reads;
  bit chan_mode;
  longint install_done_cycle;
  longint install_seen_cycle;
  longint staged_cycle;

  // Install and disable commands written whose INSTALL_DONE the host has not yet seen. An
  // install written while none was open waits here for irq, which puts its slot in use in the
  // model in the cycle it rises, unless another command is written first.
  int commands_open;
  int commands_written;
  orb_action alone_install;
  int alone_serial;
  orb_action timed_install;
  bit irq_watched;

  // Outputs of each direction (m_etx, m_irx), and per cycle the count of cycles so far in which
  // each one was held
  virtual orb_stream_if outputs[2];
  longint held_total[2][HELD_DEPTH];
  longint held_seen[2];
  int installs_checked;
  int installs_checked_max;
  int installs_held;
  int installs_held_max;
  int installs_stopped;
  longint unsigned partial[string];
  int mismatches[string];

  function new(string name, orb_axil_master axil, virtual orb_sys_if sys, orb_secy_model model);
    this.name = name;
    this.sys = sys;
    this.axil = axil;
    this.model = model;
    axil.model = model;
    errors = 0;
    install_max_cycles = 0;
    install_count = 0;
    installs_timed_by_irq = 0;
    counter_reads = 0;
    commands_open = 0;
    commands_written = 0;
    irq_watched = 0;
    held_seen = '{-1, -1};
    installs_checked = 0;
    installs_checked_max = 0;
    installs_held = 0;
    installs_held_max = 0;
    installs_stopped = 0;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $display("%s: %s", name, text);
  endfunction

  // Wait for the counter sweep and enable the install-done interrupts
  task init();
    bit [31:0] word;
    axil.idle();
    axil.read(`ORB_REG_STATUS, word);
    if (!word[0]) fail("STATUS.INIT_DONE clear on the first read");
    axil.read(`ORB_REG_ID, word);
    if (word != `ORB_ID_VALUE) fail($sformatf("ID reads %h", word));
    axil.write_simple(`ORB_REG_IRQ_ENABLE, 32'h3);

    // Drop the commands that a reset lost, and start the irq watch once
    commands_open = 0;
    alone_install = null;
    timed_install = null;
    if (!irq_watched) begin
      irq_watched = 1;
      fork
        watch_irq();
      join_none
      for (int direction = 0; direction < 2; direction++)
        if (outputs[direction] != null)
          fork
            automatic int d = direction;
            watch_output(d);
          join_none
    end
  endtask

  // Count the cycles in which an output is held, by cycle number
  task watch_output(int direction);
    longint total = 0;
    forever begin
      @(outputs[direction].monitor_cb);
      if (outputs[direction].monitor_cb.ready !== 1'b1) total++;
      held_total[direction][outputs[direction].monitor_cb.cycle % HELD_DEPTH] = total;
      held_seen[direction] = outputs[direction].monitor_cb.cycle;
    end
  endtask

  // Cycles from first to last, both included, in which the output of a direction was held. A
  // window longer than the history is returned as -1, and one without a monitor as 0.
  task held_cycles(input bit ingress, input longint first, input longint last, output longint held);
    if (outputs[ingress] == null) begin
      held = 0;
      return;
    end
    while (held_seen[ingress] < last) @(sys.cb);
    if (last - first + 1 >= HELD_DEPTH) held = -1;
    else held = held_total[ingress][last % HELD_DEPTH] - held_total[ingress][(first - 1) % HELD_DEPTH];
  endtask

  // Check an install against the target of 600 cycles from its CMD write, the last word written
  // for it, plus the cycles in which its direction's output was held meanwhile. An install whose
  // slot waits for a stopped channel is reported and left unchecked.
  task check_install(input bit ingress, input int slot, input longint accept_cycle,
                     input longint done_cycle, input bit stopped = 0);
    int cycles = int'(done_cycle - accept_cycle);
    string what = $sformatf("%s install of slot %0d", choose(ingress, "ingress", "egress"), slot);
    longint held;
    if (stopped) begin
      installs_stopped++;
      $display("%s: %s took %0d cycles behind its stopped channel, not checked against %0d", name, what,
               cycles, INSTALL_LIMIT);
      return;
    end
    held_cycles(ingress, accept_cycle, done_cycle, held);
    if (held > 0) begin
      installs_held++;
      if (cycles > installs_held_max) installs_held_max = cycles;
      $display("%s: %s took %0d cycles with %s held in %0d of them (limit %0d plus the held cycles)", name,
               what, cycles, choose(ingress, "m_irx_ready", "m_etx_ready"), held, INSTALL_LIMIT);
      if (cycles > INSTALL_LIMIT + held)
        fail($sformatf("%s done %0d cycles after its CMD write accepted in cycle %0d (limit %0d plus %0d held)",
                       what, cycles, accept_cycle, INSTALL_LIMIT, held));
      return;
    end
    installs_checked++;
    if (cycles > installs_checked_max) installs_checked_max = cycles;
    if (cycles > INSTALL_LIMIT)
      fail($sformatf("%s done %0d cycles after its CMD write accepted in cycle %0d (limit %0d, output not held)",
                     what, cycles, accept_cycle, INSTALL_LIMIT));
  endtask

  // Only the install-done causes raise irq, so with one command open a rise of irq is its
  // INSTALL_DONE, and frames accepted from that cycle on use the new key. The slot is put in use
  // in the model at once, because the model takes each frame one cycle after it is accepted,
  // which is before a status read could show the install done.
  task watch_irq();
    bit was_high = 1;
    forever begin
      @(sys.cb);
      if (sys.cb.irq === 1'b1 && !was_high && alone_install != null && alone_serial == commands_written) begin
        alone_install.stamp = sys.cb.cycle - 1;
        model.schedule(alone_install);
        timed_install = alone_install;
        alone_install = null;
        installs_timed_by_irq++;
      end
      was_high = sys.cb.irq === 1'b1;
    end
  endtask

  // Count a command as it is written, and keep an install written while none was open
  function void open_command(orb_action install);
    alone_install = commands_open == 0 ? install : null;
    alone_serial = commands_written + 1;
    commands_open++;
    commands_written++;
  endfunction

  // Close a command whose INSTALL_DONE was seen, returning whether the irq watch has already
  // put its slot in use
  function bit close_command(bit ingress, int slot);
    bit timed = timed_install != null && timed_install.ingress == ingress && timed_install.index == slot;
    if (timed) timed_install = null;
    if (alone_install != null && alone_install.ingress == ingress && alone_install.index == slot)
      alone_install = null;
    commands_open--;
    return timed;
  endfunction

  // Build the SA_VALID action of an install
  function orb_action install_action(bit ingress, int slot, sa_t sa, bit [63:0] pn);
    orb_action valid = new();
    valid.kind = ACT_SA_INSTALL;
    valid.ingress = ingress;
    valid.index = slot;
    valid.sa = sa;
    valid.pn = pn;
    return valid;
  endfunction

  // Put an installed slot in use in the model from install_done_cycle, unless the irq watch has
  function void install_in_use(bit ingress, int slot, sa_t sa, bit [63:0] pn);
    orb_action valid = install_action(ingress, slot, sa, pn);
    valid.stamp = install_done_cycle - 1;
    if (!close_command(ingress, slot)) model.schedule(valid);
  endfunction

  // Channel of the entry a commit names, as the model's owner of its action, and the directions
  // its token goes to
  function int commit_chan(bit [3:0] op, int index);
    case (op)
      `ORB_TOK_LOWPN: return index / (4 * PART_RXSC);
      `ORB_TOK_RXSC: return index / PART_RXSC;
      `ORB_TOK_PORT: return index % NUM_CHAN;
      `ORB_TOK_RULE: return index / PART_RULE;
      default: return index / PART_SECY;
    endcase
  endfunction

  function int commit_directions(bit [3:0] op);
    case (op)
      `ORB_TOK_RULE, `ORB_TOK_TXSC_AN: return 1;
      `ORB_TOK_LOWPN, `ORB_TOK_RXSC: return 2;
      default: return 3;
    endcase
  endfunction

  // Commit the staged values of one table entry
  task commit(input bit [3:0] op, input int index, output longint accept_cycle,
              output longint response_cycle);
    bit [31:0] word = 0;
    word[3:0] = op;
    word[24:16] = 9'(index);
    if (cov != null) cov.commit(op);
    if (cov != null && chan_mode) cov.chan_write(0, commit_directions(op), commit_chan(op, index), sys.cb.cycle);
    axil.write(`ORB_REG_COMMIT, word, accept_cycle, response_cycle);
  endtask

  task write64(input bit [15:0] low_addr, input bit [15:0] high_addr, input bit [63:0] value);
    axil.write_simple(low_addr, value[31:0]);
    axil.write_simple(high_addr, value[63:32]);
  endtask

  task set_secy(input int index, input policy_t policy);
    longint accept_cycle;
    longint response_cycle;
    bit [31:0] ctrl = 0;
    orb_action action = new();
    ctrl[1:0] = policy.validate;
    ctrl[2] = policy.replay;
    ctrl[3] = policy.protect;
    ctrl[4] = policy.include_sci;
    ctrl[5] = policy.use_es;
    ctrl[6] = policy.use_scb;
    ctrl[7] = policy.conf;
    ctrl[9:8] = policy.offset;
    ctrl[11:10] = policy.suite;
    axil.write_simple(`ORB_REG_SECY_CTRL, ctrl);
    axil.write_simple(`ORB_REG_SECY_WINDOW, policy.window);
    write64(`ORB_REG_SECY_SCI_LO, `ORB_REG_SECY_SCI_HI, policy.sci);
    commit(`ORB_TOK_SECY, index, accept_cycle, response_cycle);
    action.kind = ACT_SECY;
    action.index = index;
    action.policy = policy;
    action.stamp = response_cycle;
    model.schedule(action);
  endtask

  task set_encoding_an(input int secy_index, input bit [1:0] an, output longint response_cycle);
    axil.write_simple(`ORB_REG_TXSC_AN, {30'h0, an});
    commit_encoding_an(secy_index, an, response_cycle);
  endtask

  // Commit an encoding AN already staged in TXSC_AN
  task commit_encoding_an(input int secy_index, input bit [1:0] an, output longint response_cycle);
    longint accept_cycle;
    orb_action action = new();
    commit(`ORB_TOK_TXSC_AN, secy_index, accept_cycle, response_cycle);
    action.kind = ACT_TXSC_AN;
    action.index = secy_index;
    action.an = an;
    action.stamp = response_cycle;
    model.schedule(action);
  endtask

  task set_rule(input int index, input rule_t rule);
    longint response_cycle;
    stage_rule(rule);
    commit_rule(index, rule, response_cycle);
  endtask

  // Write a rule to the staging registers
  task stage_rule(input rule_t rule);
    bit [31:0] ctrl = 0;
    ctrl[`ORB_RULE_CTRL_VALID] = rule.valid;
    ctrl[`ORB_RULE_CTRL_ACTION] = rule.action;
    ctrl[`ORB_RULE_CTRL_SECY] = rule.secy;
    ctrl[`ORB_RULE_CTRL_TAGGED] = rule.vlan_present;
    ctrl[`ORB_RULE_CTRL_TAGGED_MASK] = rule.vlan_present_mask;
    axil.write_simple(`ORB_REG_RULE_CTRL, ctrl);
    write64(`ORB_REG_RULE_DA_LO, `ORB_REG_RULE_DA_HI, {16'h0, rule.da});
    write64(`ORB_REG_RULE_DA_MASK_LO, `ORB_REG_RULE_DA_MASK_HI, {16'h0, rule.da_mask});
    write64(`ORB_REG_RULE_SA_LO, `ORB_REG_RULE_SA_HI, {16'h0, rule.sa});
    write64(`ORB_REG_RULE_SA_MASK_LO, `ORB_REG_RULE_SA_MASK_HI, {16'h0, rule.sa_mask});
    axil.write_simple(`ORB_REG_RULE_ETYPE, {rule.etype_mask, rule.etype});
    axil.write_simple(`ORB_REG_RULE_VLAN, {1'b0, rule.pcp_mask, rule.vid_mask, 1'b0, rule.pcp,
                                           rule.vid});
  endtask

  // Commit a rule already staged
  task commit_rule(input int index, input rule_t rule, output longint response_cycle);
    longint accept_cycle;
    orb_action action = new();
    commit(`ORB_TOK_RULE, index, accept_cycle, response_cycle);
    action.kind = ACT_RULE;
    action.index = index;
    action.rule = rule;
    action.stamp = response_cycle;
    model.schedule(action);
  endtask

  // A port commit names its channel in the index, which the base mode ignores
  task set_port(input port_t port, input int chan = 0);
    longint accept_cycle;
    longint response_cycle;
    bit [31:0] word = 0;
    orb_action action = new();
    word[`ORB_PORT_ETX_ACTION] = port.etx_action;
    word[`ORB_PORT_ETX_SECY] = port.etx_secy;
    axil.write_simple(`ORB_REG_PORT_ETX_DEFAULT, word);
    axil.write_simple(`ORB_REG_PORT_IRX_SECY, {26'h0, port.irx_secy});
    write64(`ORB_REG_PORT_IMPLICIT_SCI_LO, `ORB_REG_PORT_IMPLICIT_SCI_HI, port.implicit_sci);
    commit(`ORB_TOK_PORT, chan, accept_cycle, response_cycle);
    action.kind = ACT_PORT;
    action.index = chan;
    action.port = port;
    action.stamp = response_cycle;
    model.schedule(action);
  endtask

  // The SC stops matching once the commit is accepted and takes its new values at BVALID
  task set_rxsc(input int index, input rxsc_t rxsc);
    longint accept_cycle;
    longint response_cycle;
    bit [31:0] word = 0;
    orb_action off_action = new();
    orb_action action = new();
    word[`ORB_RXSC_CTRL_VALID] = rxsc.valid;
    word[`ORB_RXSC_CTRL_SECY] = rxsc.secy;
    axil.write_simple(`ORB_REG_RXSC_CTRL, word);
    write64(`ORB_REG_RXSC_SCI_LO, `ORB_REG_RXSC_SCI_HI, rxsc.sci);

    // Frames in flight during the drain are modelled as they arrive, so the SC goes off at acceptance
    off_action.kind = ACT_RXSC_OFF;
    off_action.index = index;
    axil.accept_action = off_action;
    commit(`ORB_TOK_RXSC, index, accept_cycle, response_cycle);
    action.kind = ACT_RXSC;
    action.index = index;
    action.rxsc = rxsc;
    action.rxsc.off = 0;
    action.stamp = response_cycle;
    model.schedule(action);
  endtask

  task set_lowest_pn(input int slot, input bit [63:0] pn, output longint response_cycle);
    longint accept_cycle;
    orb_action action = new();
    write64(`ORB_REG_RXSA_LOWPN_LO, `ORB_REG_RXSA_LOWPN_HI, pn);
    commit(`ORB_TOK_LOWPN, slot, accept_cycle, response_cycle);
    action.kind = ACT_LOWPN;
    action.index = slot;
    action.pn = pn;
    action.stamp = response_cycle;
    model.schedule(action);
  endtask

  task set_thresholds(input bit [31:0] thr32, input bit [63:0] thr64);
    orb_action action = new();
    axil.write_simple(`ORB_REG_TX_PN_THR32, thr32);
    axil.write_simple(`ORB_REG_TX_PN_THR64_LO, thr64[31:0]);
    axil.write_simple(`ORB_REG_TX_PN_THR64_HI, thr64[63:32]);
    action.kind = ACT_THRESHOLD;
    action.thr32 = thr32;
    action.thr64 = thr64;
    action.stamp = axil.last_response;
    model.schedule(action);
  endtask

  // Install a key into an idle slot and wait for INSTALL_DONE
  task install(input bit ingress, input int slot, input sa_t sa, input bit [63:0] pn,
               output int cycles);
    longint accept_cycle;
    install_begin(ingress, slot, sa, pn, accept_cycle);
    install_end(ingress, slot, sa, pn, accept_cycle, cycles);
  endtask

  // Write key, salt, SSCI and initial PN to the staging registers of one direction
  task stage_key(input bit ingress, input sa_t sa, input bit [63:0] pn);
    bit [15:0] base = ingress ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    for (int i = 0; i < 8; i++) axil.write_simple(base + `ORB_INST_KEY0 + 16'(4 * i), sa.key[255-32*i-:32]);
    for (int i = 0; i < 3; i++) axil.write_simple(base + `ORB_INST_SALT0 + 16'(4 * i), sa.salt[95-32*i-:32]);
    axil.write_simple(base + `ORB_INST_SSCI, sa.ssci);
    axil.write_simple(base + `ORB_INST_PN_LO, pn[31:0]);
    axil.write_simple(base + `ORB_INST_PN_HI, pn[63:32]);
    staged_cycle = axil.last_accept;
  endtask

  // Stage a key and write the install command, returning once it has its response
  task install_begin(input bit ingress, input int slot, input sa_t sa, input bit [63:0] pn,
                     output longint accept_cycle);
    bit [15:0] base = ingress ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    bit [31:0] word;
    longint response_cycle;
    orb_action inval = new();

    stage_key(ingress, sa, pn);

    // Issue the command
    word = 0;
    word[`ORB_INST_CMD_SLOT] = 9'(slot);
    word[`ORB_INST_CMD_K256] = sa.k256;
    word[`ORB_INST_CMD_OP] = `ORB_INST_INSTALL;
    if (cov != null) cov.commit(16);
    if (cov != null && chan_mode) cov.chan_write(1, ingress ? 2 : 1, slot_chan(ingress, slot), sys.cb.cycle);
    open_command(install_action(ingress, slot, sa, pn));
    axil.write(base + `ORB_INST_CMD, word, accept_cycle, response_cycle);
    inval.kind = ACT_SA_INVAL;
    inval.ingress = ingress;
    inval.index = slot;
    inval.stamp = response_cycle;
    model.schedule(inval);
  endtask

  // Wait for INSTALL_DONE of a command begun earlier; frames accepted in its first cycle use the new key
  task install_end(input bit ingress, input int slot, input sa_t sa, input bit [63:0] pn,
                   input longint accept_cycle, output int cycles);
    int done_bit = ingress ? `ORB_IRQ_IRX_INSTALL_DONE : `ORB_IRQ_ETX_INSTALL_DONE;
    longint done_cycle;
    wait_done(done_bit, accept_cycle, cycles);
    done_cycle = install_done_cycle;
    install_count++;
    if (cycles > install_max_cycles) install_max_cycles = cycles;
    install_in_use(ingress, slot, sa, pn);
    clear_done(done_bit);
    check_install(ingress, slot, accept_cycle, done_cycle);
  endtask

  // Wait for irq, which only the install-done causes are allowed to raise
  task wait_done(input int done_bit, input longint accept_cycle, output int cycles);
    while (sys.cb.irq !== 1'b1 && sys.cb.cycle - accept_cycle < 20000) @(sys.cb);
    install_done_cycle = sys.cb.cycle;
    cycles = int'(install_done_cycle - accept_cycle);
    if (sys.cb.irq !== 1'b1) fail($sformatf("install-done bit %0d never set", done_bit));
  endtask

  // Check and clear an install-done bit
  task clear_done(input int done_bit);
    bit [31:0] word;
    axil.read(`ORB_REG_IRQ_STATUS, word);
    if (!word[done_bit]) fail($sformatf("irq rose without install-done bit %0d (IRQ_STATUS %h)", done_bit, word));
    axil.write_simple(`ORB_REG_IRQ_STATUS, 32'(1) << done_bit);
    axil.read(`ORB_REG_IRQ_CAUSE, word);
    if (word != 0) fail($sformatf("IRQ_CAUSE %h after clearing the install-done bit", word));
  endtask

  // Channel of an SA slot in the channelized mode
  function int slot_chan(bit ingress, int slot);
    return ingress ? slot / (4 * PART_RXSC) : slot / (4 * PART_SECY);
  endfunction

  task read_inst_status(input bit ingress, output bit [31:0] word);
    axil.read((ingress ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE) + `ORB_INST_STATUS, word);
  endtask

  // Wait until the install of a channel no longer shows as pending, and put its slot in use in
  // the model unless the irq watch has. The cycles counted run to the status read that first
  // shows it done. When other commands were open, irq cannot tell which one completed, so the
  // slot goes in use from that read, which is at or after the real end, and frames of the slot
  // must be kept away until then. An install of a stopped channel is not held to the target.
  task install_wait(input bit ingress, input int slot, input sa_t sa, input bit [63:0] pn,
                    input longint accept_cycle, output int cycles, input bit stopped = 0,
                    input int limit = 20000);
    bit [31:0] word;
    int chan = slot_chan(ingress, slot);
    bit busy_alone = 0;
    forever begin
      read_inst_status(ingress, word);
      if (!word[`ORB_INST_STATUS_BUSY] && word[4+chan])
        fail($sformatf("%s INST_STATUS %h shows channel %0d pending without BUSY",
                       choose(ingress, "ingress", "egress"), word, chan));
      if (cov != null && $countones(word[7:4]) > 1) cov.chan_hit(3);
      if (word[`ORB_INST_STATUS_BUSY] && word[7:4] == 0 && !busy_alone) begin
        fail($sformatf("%s INST_STATUS %h shows BUSY without a pending channel",
                       choose(ingress, "ingress", "egress"), word));
        busy_alone = 1;
      end
      if (!word[4+chan] && !(word[`ORB_INST_STATUS_BUSY] && word[7:4] == 0)) break;
      if (axil.last_read_accept - accept_cycle > limit) begin
        fail($sformatf("%s install of slot %0d still pending after %0d cycles (INST_STATUS %h)",
                       choose(ingress, "ingress", "egress"), slot, limit, word));
        break;
      end
    end
    install_done_cycle = axil.last_read_accept;
    install_seen_cycle = sys.cb.cycle;
    cycles = int'(install_done_cycle - accept_cycle);
    install_count++;
    if (cycles > install_max_cycles) install_max_cycles = cycles;
    install_in_use(ingress, slot, sa, pn);
    check_install(ingress, slot, accept_cycle, install_done_cycle, stopped);
  endtask

  // Clear the install-done bit of a direction after every install of a group is done
  task clear_install_done(input bit ingress);
    bit [31:0] word;
    int done_bit = ingress ? `ORB_IRQ_IRX_INSTALL_DONE : `ORB_IRQ_ETX_INSTALL_DONE;
    axil.read(`ORB_REG_IRQ_STATUS, word);
    if (!word[done_bit]) fail($sformatf("install-done bit %0d clear after the installs (IRQ_STATUS %h)", done_bit, word));
    axil.write_simple(`ORB_REG_IRQ_STATUS, 32'(1) << done_bit);
  endtask

  // Install one key of a channel and wait for it by the status of the channel
  task chan_install(input bit ingress, input int slot, input sa_t sa, input bit [63:0] pn,
                    output int cycles);
    longint accept_cycle;
    install_begin(ingress, slot, sa, pn, accept_cycle);
    install_wait(ingress, slot, sa, pn, accept_cycle, cycles);
    clear_install_done(ingress);
  endtask

  task disable_sa(input bit ingress, input int slot);
    longint accept_cycle;
    longint response_cycle;
    disable_begin(ingress, slot, accept_cycle, response_cycle);
    disable_end(ingress, accept_cycle);
  endtask

  // Write a DISABLE command, returning once it has its response
  task disable_begin(input bit ingress, input int slot, output longint accept_cycle,
                     output longint response_cycle);
    bit [15:0] base = ingress ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    bit [31:0] word = 0;
    orb_action inval = new();
    word[`ORB_INST_CMD_SLOT] = 9'(slot);
    word[`ORB_INST_CMD_OP] = `ORB_INST_DISABLE;
    if (cov != null) cov.commit(17);
    open_command(null);
    axil.write(base + `ORB_INST_CMD, word, accept_cycle, response_cycle);
    inval.kind = ACT_SA_INVAL;
    inval.ingress = ingress;
    inval.index = slot;
    inval.stamp = response_cycle;
    model.schedule(inval);
  endtask

  // Wait for the INSTALL_DONE of a DISABLE command begun earlier
  task disable_end(input bit ingress, input longint accept_cycle);
    int cycles;
    wait_done(ingress ? `ORB_IRQ_IRX_INSTALL_DONE : `ORB_IRQ_ETX_INSTALL_DONE, accept_cycle, cycles);
    void'(close_command(ingress, -1));
    clear_done(ingress ? `ORB_IRQ_IRX_INSTALL_DONE : `ORB_IRQ_ETX_INSTALL_DONE);
  endtask

  // Take a snapshot of one SA and compare it with the model
  task read_sa_state(input bit ingress, input int slot, output bit [31:0] state,
                     output bit [63:0] next_pn, output bit [63:0] lowest_pn,
                     output longint accept_cycle);
    bit [31:0] word = 0;
    word[`ORB_SA_SEL_INDEX] = 9'(slot);
    word[`ORB_SA_SEL_DIR] = ingress;
    axil.write_simple(`ORB_REG_SA_SEL, word);
    axil.read(`ORB_REG_SA_STATE, state);
    accept_cycle = axil.last_read_accept;
    axil.read(`ORB_REG_SA_NEXTPN_LO, next_pn[31:0]);
    axil.read(`ORB_REG_SA_NEXTPN_HI, next_pn[63:32]);
    axil.read(`ORB_REG_SA_LOWPN_LO, lowest_pn[31:0]);
    axil.read(`ORB_REG_SA_LOWPN_HI, lowest_pn[63:32]);
  endtask

  // Compare a snapshot with the model; the PNs of an SA out of use are not defined
  task check_sa_state(input bit ingress, input int slot, output bit match,
                      output longint accept_cycle, input bit report = 1);
    bit [31:0] state;
    bit [63:0] next_pn;
    bit [63:0] lowest_pn;
    bit [31:0] want_state;
    bit [63:0] want_next;
    bit [63:0] want_lowest;
    read_sa_state(ingress, slot, state, next_pn, lowest_pn, accept_cycle);
    model.sa_snapshot(ingress, slot, accept_cycle, want_state, want_next, want_lowest);
    match = state[`ORB_SA_STATE_IN_USE] == want_state[`ORB_SA_STATE_IN_USE];
    if (want_state[`ORB_SA_STATE_IN_USE])
      match &= state == want_state && next_pn == want_next && lowest_pn == want_lowest;
    if (!match && report)
      fail($sformatf("%s SA %0d snapshot: expected state %0h nextPN %0h lowestPN %0h, read state %0h nextPN %0h lowestPN %0h",
                     choose(ingress, "receive", "transmit"), slot, want_state, want_next, want_lowest,
                     state, next_pn, lowest_pn));
  endtask

  // Read and clear the count of cut egress frames
  task read_cut_frames(output bit [31:0] value);
    axil.read(`ORB_REG_ETX_CUT_FRAMES, value);
  endtask

  // List the counters that disagreed with the model
  function void report_mismatches();
    foreach (mismatches[key]) $display("%s: %s disagreed on %0d reads", name, key, mismatches[key]);
  endfunction

  // Read one 64-bit counter, low word first
  task read_counter(input bit ingress, input int kind, input int index, input int counter,
                    output longint unsigned value);
    bit [31:0] word = 0;
    bit [31:0] low;
    bit [31:0] high;
    word[`ORB_STAT_SEL_COUNTER] = 4'(counter);
    word[`ORB_STAT_SEL_INDEX] = 9'(index);
    word[`ORB_STAT_SEL_KIND] = 2'(kind);
    word[`ORB_STAT_SEL_DIR] = ingress;
    axil.write_simple(`ORB_REG_STAT_SEL, word);
    axil.read(`ORB_REG_STAT_LO, low);
    axil.read(`ORB_REG_STAT_HI, high);
    value = {high, low};
    counter_reads++;
  endtask

  // Read a counter under traffic and keep the value for the final comparison
  task read_partial(input bit ingress, input int kind, input int index, input int counter);
    longint unsigned value;
    string key = $sformatf("%0d.%0d.%0d.%0d", ingress, kind, index, counter);
    read_counter(ingress, kind, index, counter, value);
    if (!partial.exists(key)) partial[key] = 0;
    partial[key] += value;
  endtask

  // Compare every counter of one entity with the model
  task check_entity(input bit ingress, input int kind, input int index);
    int count;
    longint unsigned seen;
    longint unsigned expected;
    model.apply_all();
    if (!ingress) count = kind == `ORB_KIND_SECY ? `ORB_ETX_SECY_CNT :
                          kind == `ORB_KIND_SC ? `ORB_ETX_SC_CNT : `ORB_ETX_SA_CNT;
    else count = kind == `ORB_KIND_SECY ? `ORB_IRX_SECY_CNT :
                 kind == `ORB_KIND_SC ? `ORB_IRX_SC_CNT : `ORB_IRX_SA_CNT;
    for (int counter = 0; counter < count; counter++) begin
      string key = $sformatf("%0d.%0d.%0d.%0d", ingress, kind, index, counter);
      read_counter(ingress, kind, index, counter, seen);
      if (partial.exists(key)) begin
        seen += partial[key];
        partial.delete(key);
      end
      expected = model.read_counter(ingress, kind, index, counter);
      if (seen != expected) begin
        string kind_name = kind == `ORB_KIND_SECY ? "SecY" : kind == `ORB_KIND_SC ? "SC" : "SA";
        string key = $sformatf("%s %s counter %0d", ingress ? "ingress" : "egress", kind_name, counter);
        mismatches[key] = mismatches.exists(key) ? mismatches[key] + 1 : 1;
      end
      if (seen != expected)
        fail($sformatf("counter dir %0d kind %0d index %0d number %0d: expected %0d, read %0d",
                       ingress, kind, index, counter, expected, seen));
    end
  endtask
endclass
