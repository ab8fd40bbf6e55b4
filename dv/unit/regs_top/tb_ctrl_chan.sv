// Register block and key store, channelized mode

`timescale 1ns / 1ps
`include "orb_macsec_defs.vh"

module tb_ctrl_chan;

  localparam int NUM_SEG = 8;
  localparam int MAX_SOF = 2;
  localparam int NUM_SECY = 64;
  localparam int NUM_RXSC = 128;
  localparam int NUM_RULE = 64;
  localparam int NUM_CHAN = 4;
  localparam int NUM_TXSA = 4 * NUM_SECY;
  localparam int NUM_RXSA = 4 * NUM_RXSC;
  localparam int INSTALL_LIMIT = 600;
  localparam int STALL_CYCLES = 2000;
  localparam int WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog expired");
      $display("FAIL");
      $finish;
    end
  end

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // AXI master side
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // Direction token ports, driven by the selection stage model below
  logic tok_valid[2];
  logic [NUM_CHAN-1:0] tok_ready[2] = '{'1, '1};
  logic [`ORB_TOK_W-1:0] tok[2];
  logic ack_valid[2] = '{1'b0, 1'b0};
  logic ack_src[2] = '{1'b0, 1'b0};
  logic [1:0] ack_chan[2] = '{2'd0, 2'd0};

  logic ks_tok_valid[2];
  logic [NUM_CHAN-1:0] ks_tok_ready[2];
  logic [`ORB_TOK_W-1:0] ks_tok[2];
  logic [NUM_CHAN*`ORB_SC_W-1:0] q_sc;
  logic [NUM_CHAN-1:0] q_sc_idle;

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

  logic [MAX_SOF*`ORB_KEY_W-1:0] key_rd_data[2];
  logic [MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data[2];
  logic [`ORB_SA_W-1:0] etx_sa_rd_addr, irx_sa_rd_addr;
  logic st_rd_valid, st_rd_dir;
  logic [1:0] st_rd_kind;
  logic [`ORB_SA_W-1:0] st_rd_index;
  logic [3:0] st_rd_counter;
  logic [31:0] cfg_pn_thr32;
  logic [63:0] cfg_pn_thr64;

  orb_regs #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_RULE(NUM_RULE),
      .NUM_CHAN(NUM_CHAN)
  ) u_regs (
      .clk                (clk),
      .rst                (rst),
      .chan_en            (1'b1),
      .init_busy          (1'b0),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (3'd0),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (4'hF),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (1'b1),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (3'd0),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (1'b1),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .etx_tok_valid      (tok_valid[0]),
      .etx_tok_ready      (tok_ready[0]),
      .etx_tok            (tok[0]),
      .irx_tok_valid      (tok_valid[1]),
      .irx_tok_ready      (tok_ready[1]),
      .irx_tok            (tok[1]),
      .irx_tok_ack_valid  (ack_valid[1]),
      .irx_tok_ack_src    (ack_src[1]),
      .irx_tok_ack_chan   (ack_chan[1]),
      .ks_etx_tok_valid   (ks_tok_valid[0]),
      .ks_etx_tok_ready   (ks_tok_ready[0]),
      .ks_etx_tok         (ks_tok[0]),
      .ks_irx_tok_valid   (ks_tok_valid[1]),
      .ks_irx_tok_ready   (ks_tok_ready[1]),
      .ks_irx_tok         (ks_tok[1]),
      .q_sc               (q_sc),
      .q_sc_idle          (q_sc_idle),
      .etx_inst_valid     (inst_valid[0]),
      .etx_inst_ready     (inst_ready[0]),
      .etx_inst_op        (inst_op[0]),
      .etx_inst_slot      (inst_slot[0]),
      .etx_inst_k256      (inst_k256[0]),
      .etx_inst_key       (inst_key[0]),
      .etx_inst_salt      (inst_salt[0]),
      .etx_inst_ssci      (inst_ssci[0]),
      .etx_inst_pn        (inst_pn[0]),
      .etx_inst_pending   (inst_pending[0]),
      .etx_inst_done      (inst_done[0]),
      .irx_inst_valid     (inst_valid[1]),
      .irx_inst_ready     (inst_ready[1]),
      .irx_inst_op        (inst_op[1]),
      .irx_inst_slot      (inst_slot[1]),
      .irx_inst_k256      (inst_k256[1]),
      .irx_inst_key       (inst_key[1]),
      .irx_inst_salt      (inst_salt[1]),
      .irx_inst_ssci      (inst_ssci[1]),
      .irx_inst_pn        (inst_pn[1]),
      .irx_inst_pending   (inst_pending[1]),
      .irx_inst_done      (inst_done[1]),
      .pn_evt_thr         ('0),
      .pn_evt_exh         ('0),
      .pn_evt_sa          ('0),
      .cfg_pn_thr32       (cfg_pn_thr32),
      .cfg_pn_thr64       (cfg_pn_thr64),
      .etx_sa_rd_addr     (etx_sa_rd_addr),
      .etx_sa_rd_in_use   (1'b0),
      .etx_sa_rd_next_pn  (64'd0),
      .etx_sa_rd_exhausted(1'b0),
      .irx_sa_rd_addr     (irx_sa_rd_addr),
      .irx_sa_rd_in_use   (1'b0),
      .irx_sa_rd_next_pn  (64'd0),
      .irx_sa_rd_lowest_pn(64'd0),
      .etx_cut_evt        (1'b0),
      .st_rd_valid        (st_rd_valid),
      .st_rd_ready        (1'b1),
      .st_rd_dir          (st_rd_dir),
      .st_rd_kind         (st_rd_kind),
      .st_rd_index        (st_rd_index),
      .st_rd_counter      (st_rd_counter),
      .st_rsp_valid       (st_rd_valid),
      .st_rsp_data        (64'd0)
  );

  orb_key_store #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_CHAN(NUM_CHAN)
  ) u_key_store (
      .clk              (clk),
      .rst              (rst),
      .chan_en          (1'b1),
      .etx_sel_valid    ('0),
      .etx_sel_sa       ('0),
      .etx_ret_valid    ('0),
      .etx_ret_sa       ('0),
      .etx_key_rd_en    ('0),
      .etx_key_rd_addr  ('0),
      .etx_key_rd_data  (key_rd_data[0]),
      .etx_hpw_rd_en    ('0),
      .etx_hpw_rd_addr  ('0),
      .etx_hpw_rd_data  (hpw_rd_data[0]),
      .etx_tok_valid    (ks_tok_valid[0]),
      .etx_tok_ready    (ks_tok_ready[0]),
      .etx_tok          (ks_tok[0]),
      .etx_tok_ack_valid(ack_valid[0]),
      .etx_tok_ack_src  (ack_src[0]),
      .etx_tok_ack_chan (ack_chan[0]),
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
      .irx_sel_valid    ('0),
      .irx_sel_sa       ('0),
      .irx_ret_valid    ('0),
      .irx_ret_sa       ('0),
      .irx_key_rd_en    ('0),
      .irx_key_rd_addr  ('0),
      .irx_key_rd_data  (key_rd_data[1]),
      .irx_hpw_rd_en    ('0),
      .irx_hpw_rd_addr  ('0),
      .irx_hpw_rd_data  (hpw_rd_data[1]),
      .irx_tok_valid    (ks_tok_valid[1]),
      .irx_tok_ready    (ks_tok_ready[1]),
      .irx_tok          (ks_tok[1]),
      .irx_tok_ack_valid(ack_valid[1]),
      .irx_tok_ack_src  (ack_src[1]),
      .irx_tok_ack_chan (ack_chan[1]),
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

  // ---------------------------------------------------------------------------
  // Input stage and selection stage model. Each channel queues up to four
  // tokens per direction and gives a registered credit while its queue has
  // room. A stopped channel releases none of its tokens. Released tokens are
  // acknowledged in their channel's order, and a channel that is stalled
  // acknowledges nothing.

  typedef struct {
    longint due;
    logic src;
  } ack_t;
  ack_t ack_queue[2][NUM_CHAN][$];
  localparam int TOK_SLOTS = 4;
  bit stalled[2][NUM_CHAN];
  bit stopped[2][NUM_CHAN];
  logic [`ORB_TOK_W-1:0] held_q[2][NUM_CHAN][$];
  int applied[2][NUM_CHAN];
  longint valid_at[2][NUM_TXSA + NUM_RXSA];
  logic [63:0] valid_pn[2][NUM_TXSA + NUM_RXSA];
  longint sc_token_at[NUM_RXSC];

  function automatic void apply_token(int d, logic [`ORB_TOK_W-1:0] t);
    int c = int'(t[`ORB_T_CHAN]);
    int index = int'(t[`ORB_T_INDEX]);
    if (t[`ORB_T_ACK]) ack_queue[d][c].push_back('{cycle + 6, t[`ORB_T_SRC]});
    if (t[`ORB_T_OP] == `ORB_TOK_SA_VALID) begin
      valid_at[d][index] = cycle;
      valid_pn[d][index] = t[`ORB_T_DATA+0][63:0];
    end
    if (t[`ORB_T_OP] == `ORB_TOK_RXSC) sc_token_at[index] = cycle;
    applied[d][c]++;
  endfunction

  always @(posedge clk) begin : selection
    bit sent;
    int c;
    for (int d = 0; d < 2; d++) begin
      sent = 1'b0;
      ack_valid[d] <= 1'b0;
      if (!rst && tok_valid[d]) begin
        c = int'(tok[d][`ORB_T_CHAN]);
        if (tok_ready[d][c]) held_q[d][c].push_back(tok[d]);
      end
      for (int k = 0; k < NUM_CHAN; k++) begin
        if (!stopped[d][k] && held_q[d][k].size() != 0) apply_token(d, held_q[d][k].pop_front());
        tok_ready[d][k] <= held_q[d][k].size() < TOK_SLOTS;
      end
      for (int k = 0; k < NUM_CHAN && !sent; k++) begin
        if (!stalled[d][k] && ack_queue[d][k].size() != 0 && ack_queue[d][k][0].due <= cycle) begin
          ack_valid[d] <= 1'b1;
          ack_src[d] <= ack_queue[d][k][0].src;
          ack_chan[d] <= 2'(k);
          void'(ack_queue[d][k].pop_front());
          sent = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI master

  longint last_accept;
  longint last_response;
  logic [1:0] last_bresp;

  task automatic axi_write(int address, logic [31:0] data);
    @(negedge clk);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= address[15:0];
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= data;
    do @(posedge clk); while (!s_axil_awready);
    last_accept = cycle;
    if (!s_axil_bvalid) do @(posedge clk); while (!s_axil_bvalid);
    last_response = cycle;
    last_bresp = s_axil_bresp;
    @(negedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
  endtask

  // Stage and command one install, and return the cycle of its last word
  task automatic install(int dir, int slot, logic [63:0] pn, output longint last_word);
    int base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    for (int k = 0; k < 8; k++) axi_write(base + 4 * k, $urandom());
    for (int k = 0; k < 3; k++) axi_write(base + `ORB_INST_SALT0 + 4 * k, $urandom());
    axi_write(base + `ORB_INST_SSCI, $urandom());
    axi_write(base + `ORB_INST_PN_LO, pn[31:0]);
    axi_write(base + `ORB_INST_PN_HI, pn[63:32]);
    valid_at[dir][slot] = -1;
    axi_write(base + `ORB_INST_CMD, (1 << 16) | slot);
    last_word = last_accept;
  endtask

  task automatic wait_valid(int dir, int slot, longint last_word, logic [63:0] pn, int limit,
                            string what);
    while (valid_at[dir][slot] < 0 && cycle < last_word + 4 * STALL_CYCLES) @(posedge clk);
    if (valid_at[dir][slot] < 0) begin
      fail($sformatf("%s never completed", what));
    end else begin
      if (valid_at[dir][slot] - last_word > limit)
        fail($sformatf("%s completed %0d cycles after its last word, limit %0d", what,
                       valid_at[dir][slot] - last_word, limit));
      if (valid_pn[dir][slot] !== pn) fail($sformatf("%s valid with another PN", what));
    end
  endtask

  function automatic int tx_slot(int c, int k);
    return c * (NUM_TXSA / NUM_CHAN) + k;
  endfunction

  function automatic int rx_slot(int c, int k);
    return c * (NUM_RXSA / NUM_CHAN) + k;
  endfunction

  // Four channels install one after another in both directions
  task automatic four_installs();
    longint last_word[2][NUM_CHAN];
    logic [63:0] pn[2][NUM_CHAN];
    int worst[2] = '{0, 0};
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int d = 0; d < 2; d++) begin
        pn[d][c] = {$urandom(), $urandom()};
        install(d, d ? rx_slot(c, 3) : tx_slot(c, 3), pn[d][c], last_word[d][c]);
      end
    end
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int d = 0; d < 2; d++) begin
        int slot = d ? rx_slot(c, 3) : tx_slot(c, 3);
        wait_valid(d, slot, last_word[d][c], pn[d][c], INSTALL_LIMIT,
                   $sformatf("install of channel %0d dir %0d", c, d));
        if (valid_at[d][slot] - last_word[d][c] > worst[d])
          worst[d] = int'(valid_at[d][slot] - last_word[d][c]);
      end
    end
    $display("  four installs of four channels: worst %0d cycles egress, %0d ingress after the last word",
             worst[0], worst[1]);
  endtask

  // One channel is stalled with an install and a receive SC commit pending
  task automatic stalled_channel(int s);
    longint first_word;
    longint last_word;
    longint second_word;
    logic [63:0] pn = {$urandom(), $urandom()};
    logic [63:0] second_pn = {$urandom(), $urandom()};
    int worst = 0;
    stalled[0][s] = 1'b1;
    stalled[1][s] = 1'b1;
    install(0, tx_slot(s, 9), pn, first_word);
    axi_write(`ORB_REG_COMMIT, ((s * (NUM_RXSC / NUM_CHAN) + 1) << 16) | `ORB_TOK_RXSC);
    if (last_response - last_accept > 2) fail("receive SC commit of the stalled channel held");

    // Other channels install and commit meanwhile
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (c != s) begin
          logic [63:0] other_pn = {$urandom(), $urandom()};
          int sc = c * (NUM_RXSC / NUM_CHAN) + 2 + round;
          sc_token_at[sc] = -1;
          axi_write(`ORB_REG_COMMIT, (sc << 16) | `ORB_TOK_RXSC);
          if (last_response - last_accept > 2)
            fail($sformatf("receive SC commit of channel %0d held", c));
          install(1, rx_slot(c, 10 + round), other_pn, last_word);
          wait_valid(1, rx_slot(c, 10 + round), last_word, other_pn, INSTALL_LIMIT,
                     $sformatf("install of channel %0d during the stall", c));
          if (valid_at[1][rx_slot(c, 10 + round)] - last_word > worst)
            worst = int'(valid_at[1][rx_slot(c, 10 + round)] - last_word);
          while (sc_token_at[sc] < 0 && cycle < last_word + 200) @(posedge clk);
          if (sc_token_at[sc] < 0) fail($sformatf("SC token of channel %0d missing", c));
        end
      end
    end
    if (valid_at[0][tx_slot(s, 9)] >= 0) fail("stalled install completed during the stall");

    // The second install of the stalled channel waits for the first
    fork
      install(0, tx_slot(s, 12), second_pn, second_word);
      begin
        while (cycle < first_word + STALL_CYCLES) @(posedge clk);
        stalled[0][s] = 1'b0;
        stalled[1][s] = 1'b0;
      end
    join
    if (last_response < valid_at[0][tx_slot(s, 9)])
      fail("second install of the stalled channel answered before the first completed");
    wait_valid(0, tx_slot(s, 9), first_word, pn, STALL_CYCLES + INSTALL_LIMIT,
               "stalled install");
    wait_valid(0, tx_slot(s, 12), last_response, second_pn, INSTALL_LIMIT,
               "second install of the stalled channel");
    $display("  stalled channel %0d: other installs worst %0d cycles, second install answered %0d cycles after the first completed",
             s, worst, last_response - valid_at[0][tx_slot(s, 9)]);
  endtask

  // Check that a write was answered without waiting for its channel
  task automatic expect_quick(string what);
    if (last_response - last_accept > 2)
      fail($sformatf("%s answered %0d cycles after it was taken", what,
                     last_response - last_accept));
  endtask

  // A stopped channel fills both of its token queues with writes that are all
  // answered, and the commits, receive SC commit and install of every other
  // channel then pass it. The next write of the stopped channel that needs a
  // token holds the write channel until the channel moves.
  task automatic stopped_credit(int s);
    int sc_stop = s * (NUM_RXSC / NUM_CHAN) + 5;
    logic [63:0] pn = {$urandom(), $urandom()};
    longint inst_word;
    longint resume_at;
    int applied_before[2][NUM_CHAN];
    for (int d = 0; d < 2; d++) for (int c = 0; c < NUM_CHAN; c++) applied_before[d][c] = applied[d][c];
    stopped[0][s] = 1'b1;
    stopped[1][s] = 1'b1;

    // Four ingress places: a receive SC commit takes two, an install and a
    // lowestPN commit one each
    sc_token_at[sc_stop] = -1;
    axi_write(`ORB_REG_COMMIT, (sc_stop << 16) | `ORB_TOK_RXSC);
    expect_quick("receive SC commit of the stopped channel");
    install(1, rx_slot(s, 20), pn, inst_word);
    expect_quick("install of the stopped channel");
    axi_write(`ORB_REG_COMMIT, (rx_slot(s, 21) << 16) | `ORB_TOK_LOWPN);
    expect_quick("lowestPN commit of the stopped channel");

    // Four egress places, four rule commits
    for (int k = 0; k < 4; k++) begin
      axi_write(`ORB_REG_COMMIT, ((s * (NUM_RULE / NUM_CHAN) + k) << 16) | `ORB_TOK_RULE);
      expect_quick($sformatf("rule commit %0d of the stopped channel", k));
    end
    repeat (4) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      if (held_q[d][s].size() != TOK_SLOTS)
        fail($sformatf("stopped channel holds %0d tokens in direction %0d, expected %0d",
                       held_q[d][s].size(), d, TOK_SLOTS));
      if (tok_ready[d][s]) fail($sformatf("stopped channel has credit in direction %0d", d));
    end

    // Every other channel commits, commits a receive SC and installs
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (c != s) begin
        logic [63:0] other_pn = {$urandom(), $urandom()};
        int sc = c * (NUM_RXSC / NUM_CHAN) + 6;
        longint last_word;
        axi_write(`ORB_REG_COMMIT, ((c * (NUM_RULE / NUM_CHAN) + 1) << 16) | `ORB_TOK_RULE);
        expect_quick($sformatf("rule commit of channel %0d", c));
        axi_write(`ORB_REG_COMMIT, ((c * (NUM_SECY / NUM_CHAN) + 2) << 16) | `ORB_TOK_SECY);
        expect_quick($sformatf("SecY commit of channel %0d", c));
        axi_write(`ORB_REG_COMMIT, (rx_slot(c, 22) << 16) | `ORB_TOK_LOWPN);
        expect_quick($sformatf("lowestPN commit of channel %0d", c));
        sc_token_at[sc] = -1;
        axi_write(`ORB_REG_COMMIT, (sc << 16) | `ORB_TOK_RXSC);
        expect_quick($sformatf("receive SC commit of channel %0d", c));
        install(1, rx_slot(c, 23), other_pn, last_word);
        expect_quick($sformatf("install of channel %0d", c));
        wait_valid(1, rx_slot(c, 23), last_word, other_pn, INSTALL_LIMIT,
                   $sformatf("install of channel %0d beside the stopped channel", c));
        if (sc_token_at[sc] < 0) fail($sformatf("SC token of channel %0d missing", c));
        // Rule and SecY egress, SecY, lowestPN, both receive SC tokens and
        // both install tokens ingress
        if (applied[0][c] - applied_before[0][c] != 2 || applied[1][c] - applied_before[1][c] != 6)
          fail($sformatf("channel %0d applied %0d egress and %0d ingress tokens, expected 2 and 6",
                         c, applied[0][c] - applied_before[0][c],
                         applied[1][c] - applied_before[1][c]));
      end
    end
    for (int d = 0; d < 2; d++)
    if (applied[d][s] != applied_before[d][s])
      fail($sformatf("stopped channel applied a token in direction %0d", d));

    // The next lowestPN commit of the stopped channel finds no place
    fork
      axi_write(`ORB_REG_COMMIT, (rx_slot(s, 24) << 16) | `ORB_TOK_LOWPN);
      begin
        repeat (300) @(posedge clk);
        resume_at = cycle;
        stopped[0][s] = 1'b0;
        stopped[1][s] = 1'b0;
      end
    join
    if (last_response < resume_at)
      fail("commit beyond the stopped channel's four places answered while it was stopped");
    wait_valid(1, rx_slot(s, 20), resume_at, pn, INSTALL_LIMIT,
               "install of the stopped channel after it moved");
    while (sc_token_at[sc_stop] < 0 && cycle < resume_at + 100) @(posedge clk);
    if (sc_token_at[sc_stop] < 0) fail("SC token of the stopped channel missing after it moved");
    $display("  stopped channel %0d: 3 ingress and 4 egress writes answered, the next held %0d cycles, answered %0d cycles after the channel moved",
             s, last_response - last_accept, last_response - resume_at);
  endtask

  initial begin
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        stalled[d][c] = 1'b0;
        stopped[d][c] = 1'b0;
        applied[d][c] = 0;
      end
      for (int i = 0; i < NUM_TXSA + NUM_RXSA; i++) valid_at[d][i] = -1;
    end
    for (int i = 0; i < NUM_RXSC; i++) sc_token_at[i] = -1;
    $display("tb_ctrl_chan: register block and key store, %0d channels", NUM_CHAN);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst <= 1'b0;
    repeat (5) @(negedge clk);

    $display("step 1: four installs of four channels one after another");
    four_installs();

    $display("step 2: a stalled channel with an install and a receive SC commit pending");
    stalled_channel($urandom_range(NUM_CHAN - 1, 0));

    $display("step 3: a stopped channel with full token queues");
    repeat (50) @(posedge clk);
    stopped_credit($urandom_range(NUM_CHAN - 1, 0));

    repeat (20) @(posedge clk);
    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
