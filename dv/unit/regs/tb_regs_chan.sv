// Register block testbench, channelized mode

`timescale 1ns / 1ps
`include "orb_macsec_defs.vh"

module tb_regs_chan;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;
  parameter int NUM_RULE = 64;
  parameter int NUM_CHAN = 4;
  parameter bit CHAN_EN = 1;

  localparam int NUM_TXSA = 4 * NUM_SECY;
  localparam int NUM_RXSA = 4 * NUM_RXSC;
  localparam int INIT_CYCLES = 37;
  localparam int WATCHDOG = 200000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int RESPONSE_LIMIT = 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #1.25 clk = ~clk;

  // AXI master side
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = 4'hF;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b1;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b1;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // Token consumers and key store stub
  logic etx_tok_valid;
  logic etx_tok_ready = 1'b1;
  logic [`ORB_TOK_W-1:0] etx_tok;
  logic irx_tok_valid;
  logic irx_tok_ready = 1'b1;
  logic [`ORB_TOK_W-1:0] irx_tok;
  logic irx_tok_ack_valid = 1'b0;
  logic irx_tok_ack_src = 1'b0;
  logic [1:0] irx_tok_ack_chan = 2'd0;
  logic ks_tok_valid[2];
  wire [NUM_CHAN-1:0] ks_credit[2];
  wire ks_tok_ready[2];
  assign ks_tok_ready[0] = ks_credit[0][0];
  assign ks_tok_ready[1] = ks_credit[1][0];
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

  logic [`ORB_SA_W-1:0] etx_sa_rd_addr, irx_sa_rd_addr;
  logic st_rd_valid;
  logic st_rd_dir;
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
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .chan_en            (CHAN_EN),
      .init_busy          (init_busy),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (3'd0),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (3'd0),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .etx_tok_valid      (etx_tok_valid),
      .etx_tok_ready      ({NUM_CHAN{etx_tok_ready}}),
      .etx_tok            (etx_tok),
      .irx_tok_valid      (irx_tok_valid),
      .irx_tok_ready      ({NUM_CHAN{irx_tok_ready}}),
      .irx_tok            (irx_tok),
      .irx_tok_ack_valid  (irx_tok_ack_valid),
      .irx_tok_ack_src    (irx_tok_ack_src),
      .irx_tok_ack_chan   (irx_tok_ack_chan),
      .ks_etx_tok_valid   (ks_tok_valid[0]),
      .ks_etx_tok_ready   (ks_credit[0]),
      .ks_etx_tok         (ks_tok[0]),
      .ks_irx_tok_valid   (ks_tok_valid[1]),
      .ks_irx_tok_ready   (ks_credit[1]),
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

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("FAIL");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel model, from the partition of the tables

  function automatic int part_chan(int op, int index);
    if (!CHAN_EN) return 0;
    case (op)
      `ORB_TOK_RULE: return index / (NUM_RULE / NUM_CHAN);
      `ORB_TOK_SECY, `ORB_TOK_TXSC_AN: return index / (NUM_SECY / NUM_CHAN);
      `ORB_TOK_LOWPN: return index / (NUM_RXSA / NUM_CHAN);
      `ORB_TOK_RXSC, `ORB_TOK_RXSC_OFF: return index / (NUM_RXSC / NUM_CHAN);
      `ORB_TOK_PORT: return index;
      default: return 0;
    endcase
  endfunction

  function automatic int slot_chan(int dir, int slot);
    if (!CHAN_EN) return 0;
    return slot / ((dir ? NUM_RXSA : NUM_TXSA) / NUM_CHAN);
  endfunction

  // ---------------------------------------------------------------------------
  // Token monitor: every register token is queued for the checks

  typedef struct {
    longint at;
    logic [`ORB_TOK_W-1:0] tok;
  } seen_t;
  seen_t etx_seen[$];
  seen_t irx_seen[$];

  always @(posedge clk) begin
    if (!rst) begin
      if (etx_tok_valid && etx_tok_ready && etx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS)
        etx_seen.push_back('{cycle, etx_tok});
      if (irx_tok_valid && irx_tok_ready && irx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS)
        irx_seen.push_back('{cycle, irx_tok});
    end
  end

  // ---------------------------------------------------------------------------
  // Key store stub: one command per channel, each held for hold_cycles

  int hold_cycles[2][NUM_CHAN];
  bit ks_busy[2][NUM_CHAN];
  longint ks_until[2][NUM_CHAN];
  bit ks_offer[2];
  bit ks_offer_valid[2];
  int ks_offer_chan[2];
  int ks_installs[2][NUM_CHAN];

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      logic [`ORB_TOK_W-1:0] tok;
      tok = '0;
      tok[`ORB_T_VALID] = 1'b1;
      tok[`ORB_T_SRC] = `ORB_TOK_SRC_KEYS;
      tok[`ORB_T_OP] = ks_offer_valid[d] ? `ORB_TOK_SA_VALID : `ORB_TOK_SA_INVAL;
      tok[`ORB_T_CHAN] = 2'(ks_offer_chan[d]);
      ks_tok[d] = tok;
      ks_tok_valid[d] = ks_offer[d];
      inst_ready[d] = ks_offer[d] && !ks_offer_valid[d] && ks_tok_ready[d];
      for (int c = 0; c < NUM_CHAN; c++) inst_pending[d][c] = ks_busy[d][c];
    end
  end

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      inst_done[d] <= 1'b0;
      if (rst) begin
        ks_offer[d] <= 1'b0;
        for (int c = 0; c < NUM_CHAN; c++) ks_busy[d][c] <= 1'b0;
      end else if (ks_offer[d]) begin
        if (ks_tok_ready[d]) begin
          ks_offer[d] <= 1'b0;
          if (ks_offer_valid[d]) begin
            ks_busy[d][ks_offer_chan[d]] <= 1'b0;
            inst_done[d] <= 1'b1;
          end else begin
            ks_busy[d][ks_offer_chan[d]] <= 1'b1;
            ks_until[d][ks_offer_chan[d]] <= cycle + longint'(hold_cycles[d][ks_offer_chan[d]]);
            ks_installs[d][ks_offer_chan[d]]++;
          end
        end
      end else begin
        int c;
        c = slot_chan(d, int'(inst_slot[d]));
        if (inst_valid[d] && !ks_busy[d][c]) begin
          ks_offer[d] <= 1'b1;
          ks_offer_valid[d] <= 1'b0;
          ks_offer_chan[d] <= c;
        end else begin
          for (int k = NUM_CHAN - 1; k >= 0; k--) begin
            if (ks_busy[d][k] && cycle >= ks_until[d][k]) begin
              ks_offer[d] <= 1'b1;
              ks_offer_valid[d] <= 1'b1;
              ks_offer_chan[d] <= k;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection stage and drain stub for receive SC commits

  longint ack_due[NUM_CHAN];
  bit ack_hold[NUM_CHAN];
  bit sc_drained[NUM_CHAN];

  always @(negedge clk) begin
    int due;
    due = -1;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (due < 0 && !ack_hold[c] && ack_due[c] >= 0 && ack_due[c] <= cycle) due = c;
    end
    irx_tok_ack_valid <= (due >= 0) || ($urandom_range(19, 0) == 0);
    irx_tok_ack_src <= (due >= 0) ? `ORB_TOK_SRC_REGS : `ORB_TOK_SRC_KEYS;
    irx_tok_ack_chan <= (due >= 0) ? 2'(due) : 2'($urandom());
    if (due >= 0) ack_due[due] = -1;
    for (int c = 0; c < NUM_CHAN; c++) q_sc_idle[c] <= sc_drained[c];
    etx_tok_ready <= $urandom_range(99, 0) < 85;
    irx_tok_ready <= $urandom_range(99, 0) < 85;
  end

  // Schedule the acknowledgement of every stop token of the receive SC commits
  always @(posedge clk) begin
    if (!rst && irx_tok_valid && irx_tok_ready && irx_tok[`ORB_T_OP] == `ORB_TOK_RXSC_OFF &&
        irx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS) begin
      int c;
      c = CHAN_EN ? int'(irx_tok[`ORB_T_CHAN]) : 0;
      ack_due[c] <= cycle + 3 + $urandom_range(10, 0);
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
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    last_accept = cycle;
    if (s_axil_bvalid) begin
      last_response = cycle;
      last_bresp = s_axil_bresp;
    end else begin
      do @(posedge clk); while (!s_axil_bvalid);
      last_response = cycle;
      last_bresp = s_axil_bresp;
    end
    @(negedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
  endtask

  task automatic axi_read(int address, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address[15:0];
    do @(posedge clk); while (!s_axil_arready);
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_arvalid <= 1'b0;
  endtask

  task automatic expect_read(int address, logic [31:0] value, string what);
    logic [31:0] data;
    logic [1:0] resp;
    axi_read(address, data, resp);
    if (resp != OKAY || data !== value)
      fail($sformatf("%s reads %h resp %0d, expected %h", what, data, resp, value));
  endtask

  task automatic commit(int op, int index);
    axi_write(`ORB_REG_COMMIT, (index << 16) | op);
  endtask

  // Find the next register token of an op and index, and check its channel
  task automatic expect_token(bit ingress, int op, int index, longint after);
    int expected = part_chan(op, index);
    bit found = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 200 && !found; wait_cycles++) begin
      for (int i = 0; i < (ingress ? irx_seen.size() : etx_seen.size()); i++) begin
        seen_t entry = ingress ? irx_seen[i] : etx_seen[i];
        if (entry.at >= after && int'(entry.tok[`ORB_T_OP]) == op &&
            int'(entry.tok[`ORB_T_INDEX]) == index) begin
          found = 1'b1;
          if (int'(entry.tok[`ORB_T_CHAN]) != expected)
            fail($sformatf("%s token op %0d index %0d names channel %0d, expected %0d",
                           ingress ? "ingress" : "egress", op, index, entry.tok[`ORB_T_CHAN],
                           expected));
          if (ingress) irx_seen.delete(i);
          else etx_seen.delete(i);
          break;
        end
      end
      if (!found) @(posedge clk);
    end
    if (!found) fail($sformatf("no %s token of op %0d index %0d", ingress ? "ingress" : "egress",
                               op, index));
  endtask

  task automatic check_response(string what, int limit);
    if (last_bresp != OKAY) fail($sformatf("%s answered %0d", what, last_bresp));
    if (last_response - last_accept > limit)
      fail($sformatf("%s answered %0d cycles after acceptance, limit %0d", what,
                     last_response - last_accept, limit));
  endtask

  // ---------------------------------------------------------------------------
  // Cases

  task automatic chan_register();
    expect_read(`ORB_REG_CHAN, (CHAN_EN ? 32'h100 : 32'h0) | NUM_CHAN, "REG_CHAN");
  endtask

  // Every commit op carries the channel of the entry it names
  task automatic token_channels();
    int limits[5] = '{NUM_RULE, NUM_SECY, NUM_SECY, NUM_RXSA, 4};
    int ops[5] = '{`ORB_TOK_RULE, `ORB_TOK_SECY, `ORB_TOK_TXSC_AN, `ORB_TOK_LOWPN, `ORB_TOK_PORT};
    for (int k = 0; k < 5; k++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        int part = limits[k] / NUM_CHAN;
        int index = ops[k] == `ORB_TOK_PORT ? c : c * part + $urandom_range(part - 1, 0);
        longint start = cycle;
        commit(ops[k], index);
        check_response($sformatf("commit op %0d", ops[k]), 300);
        if (ops[k] != `ORB_TOK_LOWPN) expect_token(1'b0, ops[k], index, start);
        if (ops[k] inside {`ORB_TOK_SECY, `ORB_TOK_PORT, `ORB_TOK_LOWPN})
          expect_token(1'b1, ops[k], index, start);
      end
    end

    // A port commit names a channel in the channelized mode only
    commit(`ORB_TOK_PORT, 5);
    if (CHAN_EN && last_bresp != SLVERR) fail("port commit of channel 5 not refused");
    if (!CHAN_EN && last_bresp != OKAY) fail("port commit refused in the base mode");
    if (!CHAN_EN) begin
      expect_token(1'b0, `ORB_TOK_PORT, 5, last_accept);
      expect_token(1'b1, `ORB_TOK_PORT, 5, last_accept);
    end
    $display("  token channels: RULE, SECY, TXSC_AN, LOWPN and PORT checked in %0d channels",
             NUM_CHAN);
  endtask

  // A receive SC commit sends its stop token at acceptance. In the channelized
  // mode it answers at once and its SC token follows in the next free slot,
  // and in the base mode both wait until the SC has drained.
  task automatic rxsc_commit(int c, bit check_copy);
    int sc = c * (NUM_RXSC / NUM_CHAN) + $urandom_range(NUM_RXSC / NUM_CHAN - 1, 0);
    logic [63:0] sci = {$urandom(), $urandom()};
    longint start;

    // The base mode answers only after the drain, so the SC drains at once
    sc_drained[c] = !CHAN_EN;
    axi_write(`ORB_REG_RXSC_CTRL, 32'h1 | ((c * 16) << 8));
    axi_write(`ORB_REG_RXSC_SCI_LO, sci[31:0]);
    axi_write(`ORB_REG_RXSC_SCI_HI, sci[63:32]);
    staged_rxsc = {sci, 6'(c * 16), 1'b1};
    start = cycle;
    commit(`ORB_TOK_RXSC, sc);
    check_response("receive SC commit", CHAN_EN ? RESPONSE_LIMIT : 400);
    expect_token(1'b1, `ORB_TOK_RXSC_OFF, sc, start);
    rxsc_expect[c] = staged_rxsc;
    rxsc_sc[c] = sc;
    if (check_copy) begin
      // Restage the record, which the pending commit must not see
      axi_write(`ORB_REG_RXSC_SCI_LO, ~sci[31:0]);
      staged_rxsc[38:7] = ~sci[31:0];
    end
  endtask

  logic [`ORB_RXSC_W-1:0] staged_rxsc;
  logic [`ORB_RXSC_W-1:0] rxsc_expect[NUM_CHAN];
  int rxsc_sc[NUM_CHAN];
  longint sc_token_at;

  // Let a channel's SC drain and check its SC token
  task automatic rxsc_finish(int c);
    int query = part_chan(`ORB_TOK_RXSC, rxsc_sc[c]);
    if (q_sc[query*`ORB_SC_W+:`ORB_SC_W] != rxsc_sc[c][`ORB_SC_W-1:0])
      fail($sformatf("drain query %0d names SC %0d, expected %0d", query,
                     q_sc[query*`ORB_SC_W+:`ORB_SC_W], rxsc_sc[c]));
    sc_drained[c] = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 300; wait_cycles++) begin
      bit found = 1'b0;
      for (int i = 0; i < irx_seen.size(); i++) begin
        if (irx_seen[i].tok[`ORB_T_OP] == `ORB_TOK_RXSC &&
            int'(irx_seen[i].tok[`ORB_T_INDEX]) == rxsc_sc[c]) begin
          if (irx_seen[i].tok[`ORB_T_DATA] !== `ORB_TOK_DATA_W'(rxsc_expect[c]))
            fail($sformatf("SC token of channel %0d carries another record", c));
          if (int'(irx_seen[i].tok[`ORB_T_CHAN]) != part_chan(`ORB_TOK_RXSC, rxsc_sc[c]))
            fail($sformatf("SC token of channel %0d names channel %0d", c,
                           irx_seen[i].tok[`ORB_T_CHAN]));
          sc_token_at = irx_seen[i].at;
          irx_seen.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (found) return;
      @(posedge clk);
    end
    fail($sformatf("no SC token of channel %0d after its drain", c));
  endtask

  // A stalled channel holds only its own installs
  task automatic held_writes();
    int stalled = $urandom_range(NUM_CHAN - 1, 0);
    longint second_accept;
    logic [31:0] status;
    logic [1:0] resp;

    // Stall one channel's install and the acknowledgement of its receive SC commit
    ack_hold[stalled] = 1'b1;
    rxsc_commit(stalled, 1'b1);
    hold_cycles[0][stalled] = 2000;
    axi_write(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_CMD, stalled * (NUM_TXSA / NUM_CHAN) + 1);
    check_response("install of the stalled channel", 20);

    // The other channels commit and install meanwhile
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (c != stalled) begin
        rxsc_commit(c, 1'b0);
        hold_cycles[0][c] = 300;
        axi_write(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_CMD, c * (NUM_TXSA / NUM_CHAN) + 2);
        check_response($sformatf("install of channel %0d", c), 20);
        commit(`ORB_TOK_SECY, stalled * (NUM_SECY / NUM_CHAN));
        check_response("SECY commit of the stalled channel", 300);
      end
    end
    axi_read(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS, status, resp);
    if (status[`ORB_INST_STATUS_PENDING] !== 4'hF || status[`ORB_INST_STATUS_BUSY] !== 1'b1)
      fail($sformatf("INST_STATUS %h with every channel pending", status));
    for (int c = 0; c < NUM_CHAN; c++) if (c != stalled) rxsc_finish(c);

    // A second receive SC commit of the stalled channel is answered at once
    rxsc_finish(stalled);
    commit(`ORB_TOK_RXSC, stalled * (NUM_RXSC / NUM_CHAN) + 3);
    second_accept = last_accept;
    check_response("second receive SC commit of the stalled channel", RESPONSE_LIMIT);
    ack_hold[stalled] = 1'b0;
    if (second_accept <= sc_token_at)
      fail("second receive SC commit taken before the first one's SC token");
    rxsc_expect[stalled] = staged_rxsc;
    rxsc_sc[stalled] = stalled * (NUM_RXSC / NUM_CHAN) + 3;
    rxsc_finish(stalled);

    // The pending installs clear their bits as they complete
    repeat (500) @(posedge clk);
    axi_read(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS, status, resp);
    if (status[`ORB_INST_STATUS_PENDING] !== 4'(1 << stalled))
      fail($sformatf("INST_STATUS %h with only channel %0d pending", status, stalled));
    ks_until[0][stalled] = cycle;
    while (ks_busy[0][stalled]) @(posedge clk);
    expect_read(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS, 32'h0, "INST_STATUS when idle");
    $display("  held writes: channel %0d stalled, %0d other channels committed and installed",
             stalled, NUM_CHAN - 1);
  endtask

  // A second install of one channel waits for the first
  task automatic held_install();
    int c = $urandom_range(NUM_CHAN - 1, 0);
    hold_cycles[1][c] = 400;
    axi_write(`ORB_REG_IRX_INSTALL_BASE + `ORB_INST_CMD, c * (NUM_RXSA / NUM_CHAN) + 5);
    check_response("first install", 20);
    axi_write(`ORB_REG_IRX_INSTALL_BASE + `ORB_INST_CMD, c * (NUM_RXSA / NUM_CHAN) + 6);
    if (last_response - last_accept < 390)
      fail($sformatf("second install of channel %0d answered after %0d cycles", c,
                     last_response - last_accept));
    $display("  held install: second install of channel %0d answered %0d cycles after acceptance",
             c, last_response - last_accept);
  endtask

  initial begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      ack_due[c] = -1;
      ack_hold[c] = 1'b0;
      sc_drained[c] = 1'b1;
      for (int d = 0; d < 2; d++) begin
        hold_cycles[d][c] = 20;
        ks_installs[d][c] = 0;
      end
    end
    $display("tb_regs_chan: NUM_CHAN=%0d CHAN_EN=%0d", NUM_CHAN, CHAN_EN);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst <= 1'b0;
    repeat (INIT_CYCLES) @(negedge clk);
    init_busy <= 1'b0;
    repeat (4) @(negedge clk);

    $display("step 1: REG_CHAN");
    chan_register();

    $display("step 2: channel of every commit token");
    token_channels();

    $display("step 3: receive SC commits in each channel");
    for (int c = 0; c < NUM_CHAN; c++) begin
      rxsc_commit(c, 1'b1);
      rxsc_finish(c);
    end

    if (CHAN_EN) begin
      $display("step 4: writes held only by their own channel");
      held_writes();

      $display("step 5: install held by its own channel");
      held_install();
    end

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
