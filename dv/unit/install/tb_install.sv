// Key store and install engine testbench

`include "orb_macsec_defs.vh"
`include "orb_openssl_dpi.svh"

module tb_install;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;
  parameter int NUM_CHAN = 1;
  parameter bit CHAN_EN = 0;

  localparam int MAX_SLOTS = 512;
  localparam int MAX_CHAN = 4;
  localparam int BUDGET = 600;
  localparam longint WATCHDOG = 400000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DUT ports, packed by direction (0 egress, 1 ingress)
  logic [MAX_SOF-1:0] sel_valid[2];
  logic [MAX_SOF*`ORB_SA_W-1:0] sel_sa[2];
  logic [MAX_SOF-1:0] ret_valid[2];
  logic [MAX_SOF*`ORB_SA_W-1:0] ret_sa[2];
  logic [MAX_SOF-1:0] key_rd_en[2];
  logic [MAX_SOF*`ORB_SA_W-1:0] key_rd_addr[2];
  logic [MAX_SOF*`ORB_KEY_W-1:0] key_rd_data[2];
  logic [MAX_SOF-1:0] hpw_rd_en[2];
  logic [MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr[2];
  logic [MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data[2];
  logic tok_valid[2];
  logic tok_ready[2];
  logic [`ORB_TOK_W-1:0] tok[2];
  logic tok_ack_valid[2];
  logic tok_ack_src[2];
  logic [1:0] tok_ack_chan[2];
  logic inst_valid[2];
  logic inst_ready[2];
  logic inst_op[2];
  logic [`ORB_SA_W-1:0] inst_slot[2];
  logic inst_k256[2];
  logic [255:0] inst_key[2];
  logic [95:0] inst_salt[2];
  logic [31:0] inst_ssci[2];
  logic [63:0] inst_pn[2];
  logic [NUM_CHAN-1:0] inst_pending[2];
  logic inst_done[2];
  logic [NUM_CHAN*`ORB_SC_W-1:0] q_sc;
  logic [NUM_CHAN-1:0] q_sc_idle;

  orb_key_store #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .chan_en          (CHAN_EN),
      .etx_sel_valid    (sel_valid[0]),
      .etx_sel_sa       (sel_sa[0]),
      .etx_ret_valid    (ret_valid[0]),
      .etx_ret_sa       (ret_sa[0]),
      .etx_key_rd_en    (key_rd_en[0]),
      .etx_key_rd_addr  (key_rd_addr[0]),
      .etx_key_rd_data  (key_rd_data[0]),
      .etx_hpw_rd_en    (hpw_rd_en[0]),
      .etx_hpw_rd_addr  (hpw_rd_addr[0]),
      .etx_hpw_rd_data  (hpw_rd_data[0]),
      .etx_tok_valid    (tok_valid[0]),
      .etx_tok_ready    ({NUM_CHAN{tok_ready[0]}}),
      .etx_tok          (tok[0]),
      .etx_tok_ack_valid(tok_ack_valid[0]),
      .etx_tok_ack_src  (tok_ack_src[0]),
      .etx_tok_ack_chan (tok_ack_chan[0]),
      .etx_inst_valid   (inst_valid[0]),
      .etx_inst_ready   (inst_ready[0]),
      .etx_inst_op      (inst_op[0]),
      .etx_inst_slot    (inst_slot[0]),
      .etx_inst_k256    (inst_k256[0]),
      .etx_inst_key     (inst_key[0]),
      .etx_inst_salt    (inst_salt[0]),
      .etx_inst_ssci    (inst_ssci[0]),
      .etx_inst_pn      (inst_pn[0]),
      .etx_inst_pending (inst_pending[0]),
      .etx_inst_done    (inst_done[0]),
      .irx_sel_valid    (sel_valid[1]),
      .irx_sel_sa       (sel_sa[1]),
      .irx_ret_valid    (ret_valid[1]),
      .irx_ret_sa       (ret_sa[1]),
      .irx_key_rd_en    (key_rd_en[1]),
      .irx_key_rd_addr  (key_rd_addr[1]),
      .irx_key_rd_data  (key_rd_data[1]),
      .irx_hpw_rd_en    (hpw_rd_en[1]),
      .irx_hpw_rd_addr  (hpw_rd_addr[1]),
      .irx_hpw_rd_data  (hpw_rd_data[1]),
      .irx_tok_valid    (tok_valid[1]),
      .irx_tok_ready    ({NUM_CHAN{tok_ready[1]}}),
      .irx_tok          (tok[1]),
      .irx_tok_ack_valid(tok_ack_valid[1]),
      .irx_tok_ack_src  (tok_ack_src[1]),
      .irx_tok_ack_chan (tok_ack_chan[1]),
      .irx_inst_valid   (inst_valid[1]),
      .irx_inst_ready   (inst_ready[1]),
      .irx_inst_op      (inst_op[1]),
      .irx_inst_slot    (inst_slot[1]),
      .irx_inst_k256    (inst_k256[1]),
      .irx_inst_key     (inst_key[1]),
      .irx_inst_salt    (inst_salt[1]),
      .irx_inst_ssci    (inst_ssci[1]),
      .irx_inst_pn      (inst_pn[1]),
      .irx_inst_pending (inst_pending[1]),
      .irx_inst_done    (inst_done[1]),
      .q_sc             (q_sc),
      .q_sc_idle        (q_sc_idle)
  );

  // Random numbers from a named seed
  longint unsigned rng_state;

  function automatic longint unsigned fnv_hash(string text);
    longint unsigned hash = 64'hcbf29ce484222325;
    for (int i = 0; i < text.len(); i++) begin
      hash = (hash ^ longint'(text[i])) * 64'h00000100000001b3;
    end
    return hash;
  endfunction

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rnd(int limit);
    return int'(rnd64() % longint'(limit));
  endfunction

  // GCM multiply, bit by bit as in NIST SP 800-38D, Algorithm 1
  function automatic logic [127:0] gf_mul(logic [127:0] x, logic [127:0] y);
    logic [127:0] z = '0;
    logic [127:0] v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? ((v >> 1) ^ {8'he1, 120'd0}) : (v >> 1);
    end
    return z;
  endfunction

  // Test knobs, changed by the scenarios
  int ack_delay = 12;
  int frame_hold = 30;
  int frame_rate = 40;
  int tok_ready_rate = 70;
  int focus_slot[2] = '{-1, -1};
  int watch_slot[2] = '{-1, -1};
  int watch_reads[2] = '{0, 0};
  bit restage[2] = '{0, 0};
  longint restage_cycles[2] = '{0, 0};
  int errors = 0;
  longint cycle = 0;

  // Slot model, as seen by the selection stage
  int num_slots[2];
  logic [`ORB_KEY_W-1:0] exp_key[2][MAX_SLOTS];
  logic [`ORB_HPW_W-1:0] exp_hpw[2][MAX_SLOTS];
  bit slot_valid[2][MAX_SLOTS];
  bit slot_busy[2][MAX_SLOTS];
  int inflight[2][MAX_SLOTS];
  longint slot_change[2][MAX_SLOTS];

  // Command in progress per direction and channel
  logic [`ORB_KEY_W-1:0] cmd_key[2][MAX_CHAN];
  logic [`ORB_HPW_W-1:0] cmd_hpw[2][MAX_CHAN];
  logic [63:0] cmd_pn[2][MAX_CHAN];
  int cmd_slot[2][MAX_CHAN];
  bit cmd_disable[2][MAX_CHAN];
  longint cmd_start[2][MAX_CHAN];
  longint cmd_accept[2][MAX_CHAN];
  longint cmd_ack[2][MAX_CHAN];
  longint cmd_done[2][MAX_CHAN];
  bit cmd_acked[2][MAX_CHAN];
  int inflight_at_ack[2][MAX_CHAN];
  bit cmd_open[2][MAX_CHAN];
  int cmd_count[2];
  int worst_latency[2];
  int last_chan[2] = '{0, 0};
  int worst_free[2] = '{0, 0};

  // Acknowledgements withheld from one channel per direction
  int stall_chan[2] = '{-1, -1};
  int stall_cycles = 2000;
  bit stall_used[2] = '{0, 0};

  // Frames that selected a slot
  typedef struct {
    int slot;
    logic [`ORB_KEY_W-1:0] key;
    logic [`ORB_HPW_W-1:0] hpw;
    longint key_at;
    longint hpw_at;
    longint retire_at;
    bit key_done;
    bit hpw_done;
  } frame_t;
  frame_t frames[2][$];

  // Reads waiting for their data, two cycles from the request to the check
  bit key_issue[2][MAX_SOF];
  logic [`ORB_KEY_W-1:0] key_issue_data[2][MAX_SOF];
  bit hpw_issue[2][MAX_SOF];
  logic [`ORB_HPW_W-1:0] hpw_issue_data[2][MAX_SOF];
  bit key_check[2][MAX_SOF];
  logic [`ORB_KEY_W-1:0] key_expect[2][MAX_SOF];
  bit hpw_check[2][MAX_SOF];
  logic [`ORB_HPW_W-1:0] hpw_expect[2][MAX_SOF];
  longint key_reads = 0;
  longint hpw_reads = 0;
  longint reads_during_write = 0;

  // Scheduled acknowledgements and token effects
  longint ack_at[2][MAX_CHAN];
  longint valid_at[2][MAX_CHAN];
  int valid_slot[2][MAX_CHAN];
  logic [`ORB_KEY_W-1:0] valid_key[2][MAX_CHAN];
  logic [`ORB_HPW_W-1:0] valid_hpw[2][MAX_CHAN];
  longint inval_at[2][MAX_CHAN];
  int inval_slot[2][MAX_CHAN];

  // Channel of a slot, from the partition of the tables
  function automatic int chan_of(int dir, int slot);
    return CHAN_EN ? slot / (num_slots[dir] / NUM_CHAN) : 0;
  endfunction

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Expected memory contents for a command
  function automatic void expect_install(int dir, int c, bit k256, logic [255:0] key,
                                         logic [95:0] salt, logic [31:0] ssci);
    logic [127:0] h;
    logic [127:0] power;
    int status;
    status = orb_dpi_aes_block(k256 ? 256 : 128, key, 128'd0, h);
    if (status != 1) fail("OpenSSL AES failed");
    cmd_key[dir][c] = {k256, ssci, salt, key};
    power = h;
    cmd_hpw[dir][c][127:0] = h;
    for (int i = 1; i < `ORB_HPOW_N; i++) begin
      power = gf_mul(power, h);
      cmd_hpw[dir][c][128*i+:128] = power;
    end
  endfunction

  // Present one command and wait until it is accepted
  task automatic issue(int dir, bit disable_op, int slot, bit k256);
    logic [255:0] key;
    key = {rnd64(), rnd64(), rnd64(), rnd64()};
    if (!k256) key[127:0] = '0;
    inst_op[dir] <= disable_op ? `ORB_INST_DISABLE : `ORB_INST_INSTALL;
    inst_slot[dir] <= slot[`ORB_SA_W-1:0];
    inst_k256[dir] <= k256;
    inst_key[dir] <= key;
    inst_salt[dir] <= 96'({rnd64(), rnd64()});
    inst_ssci[dir] <= 32'(rnd64());
    inst_pn[dir] <= rnd64();
    inst_valid[dir] <= 1'b1;
    last_chan[dir] = chan_of(dir, slot);
    @(posedge clk);
    while (!(inst_valid[dir] && inst_ready[dir])) @(posedge clk);
    inst_valid[dir] <= 1'b0;
    // Let the command tracker see the acceptance first
    @(posedge clk);
  endtask

  // Wait for the commands of a direction to complete
  task automatic finish(int dir);
    bit open = 1'b1;
    while (open) begin
      open = 1'b0;
      for (int c = 0; c < MAX_CHAN; c++) open |= cmd_open[dir][c];
      if (open) @(posedge clk);
    end
  endtask

  // Wait for the command of one channel to complete
  task automatic finish_chan(int dir, int c);
    while (cmd_open[dir][c]) @(posedge clk);
  endtask

  // Track commands, tokens and acknowledgements
  always @(posedge clk) begin
    if (!rst) begin
      for (int d = 0; d < 2; d++) track_commands(d);
    end else begin
      for (int d = 0; d < 2; d++) begin
        tok_ack_valid[d] <= 1'b0;
        tok_ack_chan[d]  <= 2'd0;
      end
    end
  end

  task automatic track_commands(int d);
    int present_chan;
    bit done_expected;
    bit ack_sent;
    present_chan = chan_of(d, int'(inst_slot[d]));
    done_expected = 1'b0;
    tok_ack_valid[d] <= 1'b0;
    tok_ack_src[d] <= `ORB_TOK_SRC_KEYS;
    tok_ack_chan[d] <= 2'(rnd(4));
    tok_ready[d] <= (rnd(100) < tok_ready_rate);

    // Command appears
    if (inst_valid[d] && !cmd_open[d][present_chan] && cmd_start[d][present_chan] < 0) begin
      cmd_start[d][present_chan] = cycle;
    end

    // A second command of a channel must wait while that channel is busy
    if (inst_valid[d] && inst_ready[d] && cmd_open[d][present_chan])
      fail($sformatf("command accepted while channel %0d is busy", present_chan));

    // Tokens
    if (tok_valid[d] && tok_ready[d]) begin
      int slot = int'(tok[d][`ORB_T_INDEX]);
      int c = chan_of(d, slot);
      if (tok[d][`ORB_T_SRC] != `ORB_TOK_SRC_KEYS) fail("token source is not the key store");
      if (int'(tok[d][`ORB_T_CHAN]) != c)
        fail($sformatf("token of slot %0d names channel %0d, expected %0d", slot,
                       tok[d][`ORB_T_CHAN], c));
      if (tok[d][`ORB_T_OP] == `ORB_TOK_SA_INVAL) begin
        if (cmd_open[d][c]) fail("second invalidation before done");
        if (!(inst_valid[d] && inst_ready[d])) fail("inst_ready not given with SA_INVAL");
        cmd_open[d][c] = 1'b1;
        cmd_acked[d][c] = 1'b0;
        cmd_accept[d][c] = cycle;
        cmd_slot[d][c] = slot;
        cmd_disable[d][c] = (inst_op[d] == `ORB_INST_DISABLE);
        cmd_pn[d][c] = inst_pn[d];
        if (slot != int'(inst_slot[d])) fail("SA_INVAL names the wrong slot");
        if (tok[d][`ORB_T_ACK] != !cmd_disable[d][c]) fail("SA_INVAL ACK bit wrong");
        if (!cmd_disable[d][c]) begin
          expect_install(d, c, inst_k256[d], inst_key[d], inst_salt[d], inst_ssci[d]);
          ack_at[d][c] = cycle + longint'(ack_delay);
          if (c == stall_chan[d] && !stall_used[d]) begin
            ack_at[d][c] = cycle + longint'(stall_cycles);
            stall_used[d] = 1'b1;
          end
        end else begin
          inval_at[d][c]   = cycle + 1;
          inval_slot[d][c] = slot;
        end
        slot_busy[d][slot] = 1'b1;
      end else if (tok[d][`ORB_T_OP] == `ORB_TOK_SA_VALID) begin
        if (!cmd_open[d][c] || cmd_disable[d][c]) fail("SA_VALID without an install");
        if (!cmd_acked[d][c]) fail("SA_VALID before the acknowledgement");
        if (slot != cmd_slot[d][c]) fail("SA_VALID names the wrong slot");
        if (inflight[d][slot] != 0) fail("SA_VALID with frames in flight");
        if (tok[d][`ORB_T_DATA] !== {{(`ORB_TOK_DATA_W - 64) {1'b0}}, cmd_pn[d][c]})
          fail("SA_VALID does not carry the PN of the command");
        if (!inst_done[d]) fail("inst_done not given with SA_VALID");
        valid_at[d][c] = cycle + 2 + longint'(rnd(4));
        valid_slot[d][c] = slot;
        valid_key[d][c] = cmd_key[d][c];
        valid_hpw[d][c] = cmd_hpw[d][c];
        done_expected = 1'b1;
        close_command(d, c);
      end else begin
        fail($sformatf("unexpected token op %0d", tok[d][`ORB_T_OP]));
      end
    end

    // A DISABLE completes the cycle after its not-valid token
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (cmd_open[d][c] && cmd_disable[d][c] && cycle == cmd_accept[d][c] + 1) begin
        done_expected = 1'b1;
        close_command(d, c);
      end
    end
    if (inst_done[d] != done_expected)
      fail($sformatf("inst_done %0d, expected %0d", inst_done[d], done_expected));

    // The selection stage applies SA_INVAL and acknowledges it, one a cycle
    ack_sent = 1'b0;
    for (int c = 0; c < NUM_CHAN && !ack_sent; c++) begin
      if (ack_at[d][c] >= 0 && ack_at[d][c] <= cycle) begin
        tok_ack_valid[d] <= 1'b1;
        tok_ack_src[d] <= `ORB_TOK_SRC_KEYS;
        tok_ack_chan[d] <= CHAN_EN ? 2'(c) : 2'(rnd(4));
        slot_valid[d][cmd_slot[d][c]] = 1'b0;
        cmd_acked[d][c] = 1'b1;
        cmd_ack[d][c] = cycle;
        inflight_at_ack[d][c] = inflight[d][cmd_slot[d][c]];
        ack_at[d][c] = -1;
        ack_sent = 1'b1;
      end
    end
    if (!ack_sent && rnd(50) == 0) begin
      // Acknowledgements of register commits must be ignored
      tok_ack_valid[d] <= 1'b1;
      tok_ack_src[d]   <= `ORB_TOK_SRC_REGS;
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (cycle == inval_at[d][c]) begin
        slot_valid[d][inval_slot[d][c]] = 1'b0;
        slot_busy[d][inval_slot[d][c]]  = 1'b0;
      end
      if (cycle == valid_at[d][c]) begin
        slot_valid[d][valid_slot[d][c]] = 1'b1;
        slot_busy[d][valid_slot[d][c]] = 1'b0;
        exp_key[d][valid_slot[d][c]] = valid_key[d][c];
        exp_hpw[d][valid_slot[d][c]] = valid_hpw[d][c];
      end
    end
  endtask

  // Close a completed command and record its latency from its presentation
  function automatic void close_command(int d, int c);
    if (!cmd_disable[d][c]) begin
      int latency = int'(cycle - cmd_start[d][c]);
      if (latency > worst_latency[d]) worst_latency[d] = latency;
      if (c != stall_chan[d] && latency > worst_free[d]) worst_free[d] = latency;
    end
    cmd_done[d][c]  = cycle;
    cmd_open[d][c]  = 1'b0;
    cmd_start[d][c] = -1;
    cmd_count[d]++;
  endfunction

  function automatic int pick_valid(int d);
    int slot = 0;
    for (int tries = 0; tries < 8; tries++) begin
      slot = rnd(num_slots[d]);
      if (slot_valid[d][slot] && !slot_busy[d][slot]) return slot;
    end
    return slot;
  endfunction

  // Frames select valid slots, read the memories and retire
  always @(posedge clk) begin
    if (!rst) begin
      for (int d = 0; d < 2; d++) run_frames(d);
    end else begin
      for (int d = 0; d < 2; d++) begin
        sel_valid[d] <= '0;
        ret_valid[d] <= '0;
        key_rd_en[d] <= '0;
        hpw_rd_en[d] <= '0;
      end
    end
  end

  task automatic run_frames(int d);
    begin
      begin
        logic [MAX_SOF-1:0] sv = '0;
        logic [MAX_SOF-1:0] rv = '0;
        logic [MAX_SOF-1:0] kv = '0;
        logic [MAX_SOF-1:0] hv = '0;
        logic [MAX_SOF*`ORB_SA_W-1:0] ss = '0;
        logic [MAX_SOF*`ORB_SA_W-1:0] rs = '0;
        logic [MAX_SOF*`ORB_SA_W-1:0] ka = '0;
        logic [MAX_SOF*`ORB_SA_W-1:0] ha = '0;
        int key_lane = 0;
        int hpw_lane = 0;
        int ret_lane = 0;
        bit writing = dut.wr_en_dir[d];

        // Check the data of last cycle's reads
        for (int l = 0; l < MAX_SOF; l++) begin
          if (key_check[d][l]) begin
            key_reads++;
            if (key_rd_data[d][l*`ORB_KEY_W+:`ORB_KEY_W] !== key_expect[d][l])
              fail($sformatf(
                   "dir %0d key lane %0d read data wrong: %h, expected %h",
                   d,
                   l,
                   key_rd_data[d][l*`ORB_KEY_W+:`ORB_KEY_W],
                   key_expect[d][l]
                   ));
          end
          if (hpw_check[d][l]) begin
            hpw_reads++;
            if (hpw_rd_data[d][l*`ORB_HPW_W+:`ORB_HPW_W] !== hpw_expect[d][l])
              fail($sformatf("dir %0d H-power lane %0d read data wrong", d, l));
          end
          key_check[d][l]  = key_issue[d][l];
          key_expect[d][l] = key_issue_data[d][l];
          hpw_check[d][l]  = hpw_issue[d][l];
          hpw_expect[d][l] = hpw_issue_data[d][l];
          key_issue[d][l]  = 1'b0;
          hpw_issue[d][l]  = 1'b0;
        end

        // Frame reads that are due, oldest first
        foreach (frames[d][i]) begin
          if (!frames[d][i].key_done && frames[d][i].key_at <= cycle && key_lane < MAX_SOF) begin
            kv[key_lane] = 1'b1;
            ka[key_lane*`ORB_SA_W+:`ORB_SA_W] = frames[d][i].slot[`ORB_SA_W-1:0];
            key_issue[d][key_lane] = 1'b1;
            key_issue_data[d][key_lane] = frames[d][i].key;
            frames[d][i].key_done = 1'b1;
            if (frames[d][i].slot == watch_slot[d]) watch_reads[d]++;
            key_lane++;
          end
          if (!frames[d][i].hpw_done && frames[d][i].hpw_at <= cycle && hpw_lane < MAX_SOF) begin
            hv[hpw_lane] = 1'b1;
            ha[hpw_lane*`ORB_SA_W+:`ORB_SA_W] = frames[d][i].slot[`ORB_SA_W-1:0];
            hpw_issue[d][hpw_lane] = 1'b1;
            hpw_issue_data[d][hpw_lane] = frames[d][i].hpw;
            frames[d][i].hpw_done = 1'b1;
            hpw_lane++;
          end
        end

        // Fill the free lanes with reads of other valid slots
        for (int l = key_lane; l < MAX_SOF; l++) begin
          int slot = pick_valid(d);
          if (slot_valid[d][slot] && !slot_busy[d][slot]) begin
            kv[l] = 1'b1;
            ka[l*`ORB_SA_W+:`ORB_SA_W] = slot[`ORB_SA_W-1:0];
            key_issue[d][l] = 1'b1;
            key_issue_data[d][l] = exp_key[d][slot];
          end
        end
        for (int l = hpw_lane; l < MAX_SOF; l++) begin
          int slot = pick_valid(d);
          if (slot_valid[d][slot] && !slot_busy[d][slot]) begin
            hv[l] = 1'b1;
            ha[l*`ORB_SA_W+:`ORB_SA_W] = slot[`ORB_SA_W-1:0];
            hpw_issue[d][l] = 1'b1;
            hpw_issue_data[d][l] = exp_hpw[d][slot];
          end
        end
        if (writing && (kv != '0 || hv != '0)) reads_during_write++;

        // Retire frames whose reads are done, in any order
        for (int i = 0; i < frames[d].size() && ret_lane < MAX_SOF; i++) begin
          if (frames[d][i].key_done && frames[d][i].hpw_done && frames[d][i].retire_at <= cycle) begin
            int slot = frames[d][i].slot;
            rv[ret_lane] = 1'b1;
            rs[ret_lane*`ORB_SA_W+:`ORB_SA_W] = slot[`ORB_SA_W-1:0];
            inflight[d][slot]--;
            slot_change[d][slot] = cycle;
            frames[d].delete(i);
            i--;
            ret_lane++;
          end
        end

        // New frames on valid slots
        for (int l = 0; l < MAX_SOF; l++) begin
          if (rnd(100) < frame_rate) begin
            int slot = (focus_slot[d] >= 0 && rnd(2) == 0) ? focus_slot[d] : rnd(num_slots[d]);
            if (slot_valid[d][slot]) begin
              frame_t frame;
              frame.slot = slot;
              frame.key = exp_key[d][slot];
              frame.hpw = exp_hpw[d][slot];
              frame.key_at = cycle + 1 + longint'(rnd(8));
              frame.hpw_at = cycle + 4 + longint'(rnd(16));
              frame.retire_at = cycle + 20 + longint'(rnd(frame_hold));
              frame.key_done = 1'b0;
              frame.hpw_done = 1'b0;
              frames[d].push_back(frame);
              sv[l] = 1'b1;
              ss[l*`ORB_SA_W+:`ORB_SA_W] = slot[`ORB_SA_W-1:0];
              inflight[d][slot]++;
              slot_change[d][slot] = cycle;
            end
          end
        end

        sel_valid[d] <= sv;
        sel_sa[d] <= ss;
        ret_valid[d] <= rv;
        ret_sa[d] <= rs;
        key_rd_en[d] <= kv;
        key_rd_addr[d] <= ka;
        hpw_rd_en[d] <= hv;
        hpw_rd_addr[d] <= ha;
      end
    end
  endtask

  // Receive SC drain query against the model, once the counts have settled
  always @(posedge clk) begin
    if (!rst) check_query();
  end

  task automatic check_query();
    for (int c = 0; c < NUM_CHAN; c++) begin
      int sc = int'(q_sc[c*`ORB_SC_W+:`ORB_SC_W]);
      bit idle = 1'b1;
      bit settled = 1'b1;
      for (int k = 0; k < 4; k++) begin
        if (inflight[1][4*sc+k] != 0) idle = 1'b0;
        if (slot_change[1][4*sc+k] + 4 > cycle) settled = 1'b0;
      end
      if (settled && q_sc_idle[c] !== idle)
        fail($sformatf("q_sc_idle of channel %0d wrong for SC %0d", c, sc));
      q_sc[c*`ORB_SC_W+:`ORB_SC_W] <= `ORB_SC_W'(rnd(NUM_RXSC));
    end
  endtask

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("FAIL");
      $fatal(1);
    end
  end

  // Pick a slot that is not valid and has no frame in flight
  function automatic int idle_slot(int dir);
    for (int tries = 0; tries < 10000; tries++) begin
      int slot = rnd(num_slots[dir]);
      if (!slot_valid[dir][slot] && !slot_busy[dir][slot] && inflight[dir][slot] == 0) return slot;
    end
    return 0;
  endfunction

  // Pick an idle slot of one channel
  function automatic int idle_slot_chan(int dir, int c);
    for (int tries = 0; tries < 1000; tries++) begin
      int slot = idle_slot(dir);
      if (chan_of(dir, slot) == c) return slot;
    end
    fail($sformatf("no idle slot in channel %0d", c));
    return 0;
  endfunction

  function automatic int live_slot(int dir);
    for (int tries = 0; tries < 10000; tries++) begin
      int slot = rnd(num_slots[dir]);
      if (slot_valid[dir][slot] && !slot_busy[dir][slot]) return slot;
    end
    return idle_slot(dir);
  endfunction

  // Change every command input, as software restaging the block for its
  // next install would
  task automatic scramble_inputs(int d);
    inst_op[d]   <= 1'(rnd(2));
    inst_slot[d] <= `ORB_SA_W'(rnd(num_slots[d]));
    inst_k256[d] <= 1'(rnd(2));
    inst_key[d]  <= {rnd64(), rnd64(), rnd64(), rnd64()};
    inst_salt[d] <= 96'({rnd64(), rnd64()});
    inst_ssci[d] <= 32'(rnd64());
    inst_pn[d]   <= rnd64();
    restage_cycles[d]++;
  endtask

  // Scenarios
  task automatic fill_slots(int dir, int count);
    for (int i = 0; i < count; i++) begin
      issue(dir, 1'b0, idle_slot(dir), rnd(2) == 1);
      finish(dir);
    end
  endtask

  task automatic budget_pair(bit k256);
    int previous[2];
    for (int d = 0; d < 2; d++) previous[d] = worst_latency[d];
    ack_delay = 16;
    worst_latency[0] = 0;
    worst_latency[1] = 0;
    fork
      begin
        issue(0, 1'b0, idle_slot(0), k256);
        finish(0);
      end
      begin
        issue(1, 1'b0, idle_slot(1), k256);
        finish(1);
      end
    join
    $display("  install latency, %0d-bit key: egress %0d, ingress %0d cycles (limit %0d)",
             k256 ? 256 : 128, worst_latency[0], worst_latency[1], BUDGET);
    for (int d = 0; d < 2; d++) begin
      if (worst_latency[d] > BUDGET)
        fail($sformatf("dir %0d install took %0d cycles", d, worst_latency[d]));
      if (previous[d] > worst_latency[d]) worst_latency[d] = previous[d];
    end
  endtask

  task automatic rekey_live(int dir, int count);
    for (int i = 0; i < count; i++) begin
      ack_delay = 4 + rnd(300);
      issue(dir, 1'b0, live_slot(dir), rnd(2) == 1);
      finish(dir);
    end
  endtask

  // Frames held long after the acknowledgement must still see the old key
  task automatic held_frames(int dir);
    int slot = live_slot(dir);
    int saved_hold = frame_hold;
    int saved_rate = frame_rate;
    frame_hold = 800;
    frame_rate = 90;
    focus_slot[dir] = slot;
    repeat (50) @(posedge clk);
    ack_delay = 300;
    issue(dir, 1'b0, slot, 1'b1);
    while (!cmd_acked[dir][last_chan[dir]]) @(posedge clk);
    focus_slot[dir] = -1;
    frame_hold = saved_hold;
    frame_rate = saved_rate;
    finish(dir);
    if (cmd_done[dir][last_chan[dir]] <= cmd_ack[dir][last_chan[dir]]) fail("held frames: done before the acknowledgement");
    if (inflight_at_ack[dir][last_chan[dir]] == 0)
      fail("held frames: no frame of the slot in flight at the acknowledgement");
    $display("  held frames, dir %0d: ack at +%0d with %0d frames in flight, done at +%0d cycles",
             dir, cmd_ack[dir][last_chan[dir]] - cmd_accept[dir][last_chan[dir]], inflight_at_ack[dir][last_chan[dir]],
             cmd_done[dir][last_chan[dir]] - cmd_accept[dir][last_chan[dir]]);
  endtask

  // Restage the command inputs while an install waits for its drain. The
  // slot must still get the key, H powers and PN of the accepted command.
  task automatic restage_during_drain(int dir);
    int slot = live_slot(dir);
    int saved_hold = frame_hold;
    int saved_rate = frame_rate;
    longint restage_start;
    frame_hold = 400;
    frame_rate = 90;
    focus_slot[dir] = slot;
    repeat (50) @(posedge clk);
    ack_delay = 20 + rnd(100);
    issue(dir, 1'b0, slot, rnd(2) == 1);
    restage_start = restage_cycles[dir];
    restage[dir]  = 1'b1;
    fork
      begin
        while (!cmd_acked[dir][last_chan[dir]]) @(posedge clk);
        focus_slot[dir] = -1;
        frame_hold = saved_hold;
        finish(dir);
        restage[dir] = 1'b0;
      end
      begin
        while (restage[dir]) begin
          scramble_inputs(dir);
          @(posedge clk);
        end
      end
    join
    if (restage_cycles[dir] - restage_start < 100)
      fail($sformatf(
           "restage: only %0d cycles of restaging before done", restage_cycles[dir] - restage_start
           ));
    if (inflight_at_ack[dir][last_chan[dir]] == 0) fail("restage: no frame of the slot in flight at the ack");

    // Read the slot again under the new key
    while (cycle <= valid_at[dir][last_chan[dir]]) @(posedge clk);
    watch_reads[dir] = 0;
    watch_slot[dir]  = slot;
    focus_slot[dir]  = slot;
    repeat (200) @(posedge clk);
    focus_slot[dir] = -1;
    frame_rate = saved_rate;
    repeat (60) @(posedge clk);
    watch_slot[dir] = -1;
    if (watch_reads[dir] == 0) fail("restage: the installed slot was never read");
    $display("  restage, dir %0d: %0d cycles restaged, %0d frames in flight at the ack, %0d reads",
             dir, restage_cycles[dir] - restage_start, inflight_at_ack[dir][last_chan[dir]], watch_reads[dir]);
  endtask

  // A second command waits while the first one runs
  task automatic command_while_busy(int dir);
    int first = live_slot(dir);
    int second = idle_slot_chan(dir, chan_of(dir, first));
    longint first_done;
    ack_delay = 40;
    issue(dir, 1'b0, first, 1'b0);
    issue(dir, 1'b0, second, 1'b1);
    first_done = cmd_done[dir][last_chan[dir]];
    if (cmd_accept[dir][last_chan[dir]] <= first_done) fail("second command accepted before the first was done");
    finish(dir);
    $display("  command while busy, dir %0d: second accepted %0d cycles after the first was done",
             dir, cmd_accept[dir][last_chan[dir]] - first_done);
  endtask

  task automatic disable_slot(int dir);
    int slot = live_slot(dir);
    issue(dir, 1'b1, slot, 1'b0);
    finish(dir);
    repeat (4) @(posedge clk);
    if (slot_valid[dir][slot]) fail("slot still valid after DISABLE");
  endtask

  // Reset hits both engines in the middle of an install. The selection
  // stages reset with them, so every slot is left not valid.
  task automatic reset_mid_install();
    int slot[2];
    ack_delay = 60;
    for (int d = 0; d < 2; d++) slot[d] = idle_slot(d);
    fork
      issue(0, 1'b0, slot[0], 1'b1);
      issue(1, 1'b0, slot[1], 1'b0);
    join
    repeat (20 + rnd(60)) @(posedge clk);
    if (inst_pending[0] == '0 || inst_pending[1] == '0) fail("engines idle before the reset");
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < MAX_CHAN; c++) begin
        cmd_open[d][c] = 1'b0;
        cmd_start[d][c] = -1;
        ack_at[d][c] = -1;
        valid_at[d][c] = -1;
        inval_at[d][c] = -1;
      end
      for (int s = 0; s < MAX_SLOTS; s++) begin
        slot_valid[d][s] = 1'b0;
        slot_busy[d][s]  = 1'b0;
      end
      for (int l = 0; l < MAX_SOF; l++) begin
        key_issue[d][l] = 1'b0;
        hpw_issue[d][l] = 1'b0;
        key_check[d][l] = 1'b0;
        hpw_check[d][l] = 1'b0;
      end
    end
    rst <= 1'b0;

    // Check the first cycle after reset, then install again
    @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      if (inst_pending[d] != '0 || tok_valid[d] || inst_done[d]) fail("engine not idle after reset");
    end
    frame_rate = 40;
    fork
      begin
        issue(0, 1'b0, slot[0], 1'b0);
        finish(0);
      end
      begin
        issue(1, 1'b0, slot[1], 1'b1);
        finish(1);
      end
    join
    fork
      fill_slots(0, 3);
      fill_slots(1, 3);
    join
    frame_rate = 0;
    while (frames[0].size() != 0 || frames[1].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (dut.gen_dir[0].count_reg != '0 || dut.gen_dir[1].count_reg != '0)
      fail("in-flight counts not zero after the second drain");
  endtask

  // Four installs, one per channel, presented one after another. Each must
  // complete within the budget counted from its own presentation.
  task automatic four_channels(bit k256);
    ack_delay = 16;
    for (int d = 0; d < 2; d++) worst_free[d] = 0;
    fork
      for (int c = 0; c < NUM_CHAN; c++) issue(0, 1'b0, idle_slot_chan(0, c), k256);
      for (int c = 0; c < NUM_CHAN; c++) issue(1, 1'b0, idle_slot_chan(1, c), k256);
    join
    fork
      finish(0);
      finish(1);
    join
    $display("  four channels, %0d-bit keys: worst install egress %0d, ingress %0d cycles (limit %0d)",
             k256 ? 256 : 128, worst_free[0], worst_free[1], BUDGET);
    for (int d = 0; d < 2; d++) begin
      if (worst_free[d] > BUDGET)
        fail($sformatf("dir %0d: an install of four took %0d cycles", d, worst_free[d]));
    end
  endtask

  // One channel's acknowledgement is withheld. The other channels install
  // within the budget meanwhile, and a second install of the stalled channel
  // is taken only once its first one is done.
  task automatic stalled_channel(int dir, int stalled);
    int first_chan_slot = idle_slot_chan(dir, stalled);
    longint first_accept;
    longint first_done;
    longint second_present;
    int installs = 0;
    worst_free[dir] = 0;
    ack_delay = 8 + rnd(40);
    stall_chan[dir] = stalled;
    stall_used[dir] = 1'b0;
    issue(dir, 1'b0, first_chan_slot, 1'b1);
    first_accept = cmd_accept[dir][stalled];
    while (cycle < first_accept + longint'(stall_cycles) - 700) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (c != stalled) begin
          issue(dir, rnd(8) == 0, idle_slot_chan(dir, c), rnd(2) == 1);
          installs++;
        end
      end
      for (int c = 0; c < NUM_CHAN; c++) if (c != stalled) finish_chan(dir, c);
    end
    if (!cmd_open[dir][stalled]) fail("stalled install finished early");
    if (cmd_acked[dir][stalled]) fail("stalled install acknowledged early");

    // Present the second install of the stalled channel
    second_present = cycle;
    issue(dir, 1'b0, idle_slot_chan(dir, stalled), 1'b0);
    first_done = cmd_done[dir][stalled];
    if (cmd_accept[dir][stalled] <= first_done)
      fail("second install of the stalled channel taken before the first was done");
    if (first_done < first_accept + longint'(stall_cycles))
      fail("stalled install done before its acknowledgement");
    stall_chan[dir] = -1;
    finish(dir);
    $display("  stalled channel %0d, dir %0d: %0d commands of other channels, worst install %0d cycles; second install held %0d cycles, taken %0d cycles after the first was done",
             stalled, dir, installs, worst_free[dir], cmd_accept[dir][stalled] - second_present,
             cmd_accept[dir][stalled] - first_done);
    if (installs < 3 * (NUM_CHAN - 1)) fail("too few installs of other channels during the stall");
    if (worst_free[dir] > BUDGET)
      fail($sformatf("dir %0d: an install of another channel took %0d cycles during the stall", dir,
                     worst_free[dir]));
  endtask

  // Commands of random channels overlap, each channel waiting only for its own
  task automatic overlapped(int dir, int count);
    for (int i = 0; i < count; i++) begin
      int c = rnd(NUM_CHAN);
      ack_delay = 4 + rnd(300);
      if (rnd(6) == 0) issue(dir, 1'b1, live_slot(dir), 1'b0);
      else issue(dir, 1'b0, rnd(2) == 0 ? idle_slot_chan(dir, c) : live_slot(dir), rnd(2) == 1);
    end
    finish(dir);
  endtask

  // Main sequence
  initial begin
    string seed_name;
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "install_default";
    rng_state = fnv_hash(seed_name) | 64'd1;
    $display("tb_install: NUM_SEG=%0d MAX_SOF=%0d NUM_SECY=%0d NUM_RXSC=%0d NUM_CHAN=%0d CHAN_EN=%0d SEED=%s",
             NUM_SEG, MAX_SOF, NUM_SECY, NUM_RXSC, NUM_CHAN, CHAN_EN, seed_name);
    num_slots[0] = 4 * NUM_SECY;
    num_slots[1] = 4 * NUM_RXSC;
    for (int d = 0; d < 2; d++) begin
      sel_valid[d] = '0;
      ret_valid[d] = '0;
      key_rd_en[d] = '0;
      hpw_rd_en[d] = '0;
      sel_sa[d] = '0;
      ret_sa[d] = '0;
      key_rd_addr[d] = '0;
      hpw_rd_addr[d] = '0;
      tok_ready[d] = 1'b0;
      tok_ack_valid[d] = 1'b0;
      tok_ack_src[d] = 1'b0;
      tok_ack_chan[d] = 2'd0;
      inst_valid[d] = 1'b0;
      inst_op[d] = 1'b0;
      inst_slot[d] = '0;
      inst_k256[d] = 1'b0;
      inst_key[d] = '0;
      inst_salt[d] = '0;
      inst_ssci[d] = '0;
      inst_pn[d] = '0;
      for (int c = 0; c < MAX_CHAN; c++) begin
        cmd_open[d][c] = 1'b0;
        cmd_start[d][c] = -1;
        ack_at[d][c] = -1;
        valid_at[d][c] = -1;
        inval_at[d][c] = -1;
      end
      cmd_count[d] = 0;
      worst_latency[d] = 0;
      for (int s = 0; s < MAX_SLOTS; s++) begin
        slot_valid[d][s] = 1'b0;
        slot_busy[d][s] = 1'b0;
        inflight[d][s] = 0;
        slot_change[d][s] = 0;
      end
      for (int l = 0; l < MAX_SOF; l++) begin
        key_check[d][l] = 1'b0;
        hpw_check[d][l] = 1'b0;
        key_issue[d][l] = 1'b0;
        hpw_issue[d][l] = 1'b0;
      end
    end
    q_sc = '0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    $display("step 1: install keys in idle slots on both directions");
    fork
      fill_slots(0, 8);
      fill_slots(1, 8);
    join

    $display("step 2: transmit and receive installs issued back to back");
    budget_pair(1'b0);
    budget_pair(1'b1);

    $display("step 3: rekey slots that carry traffic");
    fork
      rekey_live(0, 6);
      rekey_live(1, 6);
    join

    $display("step 4: frames held after the acknowledgement");
    held_frames(0);
    held_frames(1);

    $display("step 5: command presented while the engine is busy");
    command_while_busy(0);
    command_while_busy(1);

    $display("step 6: restage the command while an install drains");
    fork
      restage_during_drain(0);
      restage_during_drain(1);
    join

    $display("step 7: DISABLE");
    disable_slot(0);
    disable_slot(1);

    $display("step 8: drain");
    frame_rate = 0;
    while (frames[0].size() != 0 || frames[1].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      for (int s = 0; s < num_slots[d]; s++) begin
        if (inflight[d][s] != 0) fail("model in-flight count not zero");
      end
    end
    for (int d = 0; d < 2; d++) begin
      if (dut.gen_dir[0].count_reg != '0 || dut.gen_dir[1].count_reg != '0)
        fail("in-flight counts not zero after drain");
    end

    $display("step 9: reset during an install, then install again");
    reset_mid_install();

    if (CHAN_EN) begin
      $display("step 10: four channels install one after another");
      four_channels(1'b0);
      four_channels(1'b1);

      $display("step 11: one channel stalled while the others install");
      fork
        stalled_channel(0, rnd(NUM_CHAN));
        stalled_channel(1, rnd(NUM_CHAN));
      join

      $display("step 12: overlapped commands of random channels");
      fork
        overlapped(0, 40);
        overlapped(1, 40);
      join
    end

    $display("commands: egress %0d, ingress %0d; worst install latency %0d and %0d cycles",
             cmd_count[0], cmd_count[1], worst_latency[0], worst_latency[1]);
    $display("reads checked: key %0d, H-power %0d, in %0d cycles with an install write", key_reads,
             hpw_reads, reads_during_write);
    if (reads_during_write == 0) fail("no read met an install write");
    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
