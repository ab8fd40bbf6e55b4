// Top-level register access and install test

`timescale 1ns / 1ps
`include "orb_macsec_defs.vh"

module tb_regs_top;

  parameter int LARGE = 0;
  parameter bit CHAN_MODE = 0;
  // Register block and key store alone, against a selection stage model
  parameter bit CTRL_ONLY = 0;

  localparam int NUM_SEG = LARGE ? 8 : 2;
  localparam int NUM_SECY = LARGE ? 64 : 16;
  localparam int NUM_RXSC = LARGE ? 128 : 32;
  localparam int NUM_RULE = LARGE ? 64 : 16;
  localparam int MAX_SOF = LARGE ? 2 : 1;
  localparam int NUM_CHAN = LARGE ? 4 : 1;
  localparam int NUM_TXSA = 4 * NUM_SECY;
  localparam int NUM_RXSA = 4 * NUM_RXSC;
  localparam int SWEEP_LIMIT = 1024;
  localparam int INSTALL_LIMIT = 600;
  localparam int STALL_CYCLES = 2000;
  localparam int WATCHDOG = CTRL_ONLY ? 100000 : 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;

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

  always #1.25 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog expired");
      $display("FAIL");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Input and selection stage model state, used by the control cases
  typedef struct {
    longint due;
    logic   src;
  } ack_t;
  ack_t ack_queue[2][NUM_CHAN][$];
  localparam int TOK_SLOTS = 4;
  logic [NUM_CHAN-1:0] tok_ready[2] = '{'1, '1};
  bit stalled[2][NUM_CHAN];
  bit stopped[2][NUM_CHAN];
  logic [`ORB_TOK_W-1:0] held_q[2][NUM_CHAN][$];
  int applied[2][NUM_CHAN];
  longint valid_at[2][NUM_TXSA + NUM_RXSA];
  logic [63:0] valid_pn[2][NUM_TXSA + NUM_RXSA];
  longint sc_token_at[NUM_RXSC];

  // First AXI acceptance after reset, seen by the top configuration
  longint release_cycle = -1;

  if (CTRL_ONLY) begin : control
    logic tok_valid[2];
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
        .chan_en            (CHAN_MODE),
        .init_busy          (1'b0),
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
        .chan_en          (CHAN_MODE),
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

    // Each channel queues up to four tokens per direction and gives a
    // registered credit while its queue has room. A stopped channel releases
    // none of its tokens. Released tokens are acknowledged in their channel's
    // order, and a stalled channel acknowledges nothing.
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
          if (!stalled[d][k] && ack_queue[d][k].size() != 0 && ack_queue[d][k][0].due <= cycle)
          begin
            ack_valid[d] <= 1'b1;
            ack_src[d]   <= ack_queue[d][k][0].src;
            ack_chan[d]  <= 2'(k);
            void'(ack_queue[d][k].pop_front());
            sent = 1'b1;
          end
        end
      end
    end

  end else begin : top
    logic s_etx_ready, m_etx_valid, s_irx_ready, m_irx_valid;
    logic [128*NUM_SEG-1:0] m_etx_data, m_irx_data;
    logic [NUM_SEG-1:0] m_etx_sop, m_etx_eop, m_etx_err, m_irx_sop, m_irx_eop, m_irx_err;
    logic [4*NUM_SEG-1:0] m_etx_empty, m_irx_empty;

    // Idle streams
    orb_macsec #(
        .NUM_SEG (NUM_SEG),
        .MAX_SOF (MAX_SOF),
        .NUM_SECY(NUM_SECY),
        .NUM_RXSC(NUM_RXSC),
        .NUM_RULE(NUM_RULE),
        .NUM_CHAN(NUM_CHAN)
    ) dut (
        .clk           (clk),
        .rst           (rst),
        .chan_mode     (CHAN_MODE),
        .s_etx_valid   (1'b0),
        .s_etx_ready   (s_etx_ready),
        .s_etx_data    ('0),
        .s_etx_sop     ('0),
        .s_etx_eop     ('0),
        .s_etx_empty   ('0),
        .s_etx_err     ('0),
        .s_etx_chan    ('0),
        .m_etx_valid   (m_etx_valid),
        .m_etx_ready   (1'b1),
        .m_etx_data    (m_etx_data),
        .m_etx_sop     (m_etx_sop),
        .m_etx_eop     (m_etx_eop),
        .m_etx_empty   (m_etx_empty),
        .m_etx_err     (m_etx_err),
        .m_etx_chan    (),
        .s_irx_valid   (1'b0),
        .s_irx_ready   (s_irx_ready),
        .s_irx_data    ('0),
        .s_irx_sop     ('0),
        .s_irx_eop     ('0),
        .s_irx_empty   ('0),
        .s_irx_err     ('0),
        .s_irx_chan    ('0),
        .m_irx_valid   (m_irx_valid),
        .m_irx_ready   (1'b1),
        .m_irx_data    (m_irx_data),
        .m_irx_sop     (m_irx_sop),
        .m_irx_eop     (m_irx_eop),
        .m_irx_empty   (m_irx_empty),
        .m_irx_err     (m_irx_err),
        .m_irx_chan    (),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (3'd0),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (3'd0),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .irq           (irq)
    );

    // Ports stay closed until the sweep ends
    always @(posedge clk) begin
      if (!rst && release_cycle < 0 && (s_axil_arready || s_axil_awready)) release_cycle <= cycle;
      if (rst && (s_etx_ready || s_irx_ready || m_etx_valid || m_irx_valid || s_axil_arready ||
                  s_axil_awready || s_axil_bvalid || s_axil_rvalid)) begin
        fail("a port is open during reset");
      end
    end
  end

  // AXI master
  longint last_accept;
  longint last_response;
  logic [1:0] last_bresp;

  task automatic axi_write(int address, logic [31:0] data, output logic [1:0] resp,
                           output longint accepted);
    @(negedge clk);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address[15:0];
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    do @(posedge clk); while (!s_axil_awready);
    accepted = cycle;
    last_accept = cycle;
    @(negedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    last_response = cycle;
    last_bresp = s_axil_bresp;
  endtask

  // Write and leave one idle cycle, the pace of the control cases
  task automatic write_word(int address, logic [31:0] data);
    logic [1:0] resp;
    longint accepted;
    axi_write(address, data, resp, accepted);
    @(negedge clk);
  endtask

  task automatic axi_read(int address, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address[15:0];
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid <= 1'b0;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
  endtask

  task automatic expect_read(int address, logic [31:0] expected, string name);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
    if (data !== expected || resp !== 2'b00) begin
      fail($sformatf("%s read %08x/%0d, expected %08x", name, data, resp, expected));
    end else begin
      $display("tb_regs_top: %s = %08x", name, data);
    end
  endtask

  localparam int SNAPSHOT_LIMIT = 100;
  localparam int SNAPSHOT_MARGIN = 10;

  // Wait until a snapshot read is due, a given time after an event
  task automatic wait_snapshot(longint event_cycle, int delay);
    while (cycle < event_cycle + delay) @(posedge clk);
  endtask

  task automatic check_snapshot(int dir, int slot, longint event_cycle, int delay,
                                logic [31:0] next_pn, logic [31:0] lowest_pn, string name);
    logic [1:0] resp;
    logic [31:0] data;
    longint accepted;
    axi_write(`ORB_REG_SA_SEL, (dir << 31) | slot, resp, accepted);
    wait_snapshot(event_cycle, delay);
    axi_read(`ORB_REG_SA_STATE, data, resp);
    $display("tb_regs_top: %s snapshot answered %0d cycles after the event", name,
             cycle - event_cycle);
    if (cycle > event_cycle + SNAPSHOT_LIMIT) fail($sformatf("%s: snapshot read too late", name));
    if (data !== 32'd1) fail($sformatf("%s: SA_STATE %08x, expected in use", name, data));
    axi_read(`ORB_REG_SA_NEXTPN_LO, data, resp);
    if (data !== next_pn)
      fail($sformatf("%s: SA_NEXTPN_LO %08x, expected %08x", name, data, next_pn));
    axi_read(`ORB_REG_SA_LOWPN_LO, data, resp);
    if (data !== lowest_pn)
      fail($sformatf("%s: SA_LOWPN_LO %08x, expected %08x", name, data, lowest_pn));
    $display("tb_regs_top: %s snapshot checked", name);
  endtask

  // Both install engines and a commit on idle links
  task automatic idle_link_installs();
    logic [1:0] resp;
    logic [31:0] data;
    longint accepted;
    longint cmd_cycle[2];
    longint done_cycle[2];
    int slot[2] = '{9, 10};
    logic [31:0] pn[2] = '{32'h100, 32'h200};
    for (int dir = 0; dir < 2; dir++) begin
      int base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
      for (int k = 0; k < 8; k++) axi_write(base + 4 * k, $urandom(), resp, accepted);
      axi_write(base + `ORB_INST_PN_LO, pn[dir], resp, accepted);
      axi_write(base + `ORB_INST_PN_HI, 32'd0, resp, accepted);
    end
    axi_write(`ORB_REG_IRQ_STATUS, 32'h3, resp, accepted);
    axi_write(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_CMD, (1 << 16) | slot[0], resp, accepted);
    cmd_cycle[0] = accepted;
    axi_write(`ORB_REG_IRX_INSTALL_BASE + `ORB_INST_CMD, (1 << 16) | slot[1], resp, accepted);
    cmd_cycle[1] = accepted;
    done_cycle   = '{-1, -1};
    while ((done_cycle[0] < 0 || done_cycle[1] < 0) && cycle - cmd_cycle[0] < 4 * INSTALL_LIMIT)
    begin
      axi_read(`ORB_REG_IRQ_STATUS, data, resp);
      for (int dir = 0; dir < 2; dir++)
      if (data[dir] && done_cycle[dir] < 0) done_cycle[dir] = cycle;
    end
    for (int dir = 0; dir < 2; dir++) begin
      string name = dir ? "ingress" : "egress";
      if (done_cycle[dir] < 0) begin
        fail($sformatf("idle link: %s install never done", name));
      end else begin
        $display("tb_regs_top: idle link, %s install done within %0d cycles", name,
                 done_cycle[dir] - cmd_cycle[dir]);
        if (done_cycle[dir] - cmd_cycle[dir] > INSTALL_LIMIT)
          fail($sformatf("idle link: %s install not done within 600 cycles", name));
      end
    end
    if (done_cycle[0] >= 0 && done_cycle[1] >= 0) begin
      int first = done_cycle[1] < done_cycle[0];
      check_snapshot(first, slot[first], done_cycle[first], SNAPSHOT_LIMIT / 2, pn[first],
                     first ? pn[first] : 32'd0,
                     first ? "idle link ingress install" : "idle link egress install");
      check_snapshot(!first, slot[!first], done_cycle[!first], SNAPSHOT_LIMIT - SNAPSHOT_MARGIN,
                     pn[!first], !first ? pn[!first] : 32'd0,
                     !first ? "idle link ingress install" : "idle link egress install");
    end
    axi_write(`ORB_REG_IRQ_STATUS, 32'h3, resp, accepted);

    // Commits answered with no frame sent, and a lowestPN commit in the snapshot
    axi_write(`ORB_REG_COMMIT, (4 << 16) | `ORB_TOK_SECY, resp, accepted);
    $display("tb_regs_top: idle link, SECY commit answered after %0d cycles", cycle - accepted);
    axi_write(`ORB_REG_TXSC_AN, 32'd1, resp, accepted);
    axi_write(`ORB_REG_COMMIT, (2 << 16) | `ORB_TOK_TXSC_AN, resp, accepted);
    $display("tb_regs_top: idle link, TXSC_AN commit answered after %0d cycles", cycle - accepted);
    axi_write(`ORB_REG_RXSA_LOWPN_LO, 32'h180, resp, accepted);
    axi_write(`ORB_REG_RXSA_LOWPN_HI, 32'd0, resp, accepted);
    axi_write(`ORB_REG_COMMIT, (slot[1] << 16) | `ORB_TOK_LOWPN, resp, accepted);
    if (resp !== 2'b00) fail("idle link: LOWPN commit refused");
    $display("tb_regs_top: idle link, LOWPN commit answered after %0d cycles", cycle - accepted);
    check_snapshot(1, slot[1], cycle, SNAPSHOT_LIMIT - SNAPSHOT_MARGIN, pn[1], 32'h180,
                   "idle link lowestPN commit");
  endtask

  longint rst_fall;

  // Stage and command one install, and return the cycle of its last word
  task automatic install(int dir, int slot, logic [63:0] pn, output longint last_word);
    int base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    for (int k = 0; k < 8; k++) write_word(base + 4 * k, $urandom());
    for (int k = 0; k < 3; k++) write_word(base + `ORB_INST_SALT0 + 4 * k, $urandom());
    write_word(base + `ORB_INST_SSCI, $urandom());
    write_word(base + `ORB_INST_PN_LO, pn[31:0]);
    write_word(base + `ORB_INST_PN_HI, pn[63:32]);
    valid_at[dir][slot] = -1;
    write_word(base + `ORB_INST_CMD, (1 << 16) | slot);
    last_word = last_accept;
  endtask

  task automatic wait_valid(int dir, int slot, longint last_word, logic [63:0] pn, int limit,
                            string what);
    while (valid_at[dir][slot] < 0 && cycle < last_word + 4 * STALL_CYCLES) @(posedge clk);
    if (valid_at[dir][slot] < 0) begin
      fail($sformatf("%s never completed", what));
    end else begin
      if (valid_at[dir][slot] - last_word > limit)
        fail($sformatf(
             "%s completed %0d cycles after its last word, limit %0d",
             what,
             valid_at[dir][slot] - last_word,
             limit
             ));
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
        wait_valid(d, slot, last_word[d][c], pn[d][c], INSTALL_LIMIT, $sformatf(
                   "install of channel %0d dir %0d", c, d));
        if (valid_at[d][slot] - last_word[d][c] > worst[d])
          worst[d] = int'(valid_at[d][slot] - last_word[d][c]);
      end
    end
    $display(
        "  four installs of four channels: worst %0d cycles egress, %0d ingress after the last word",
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
    write_word(`ORB_REG_COMMIT, ((s * (NUM_RXSC / NUM_CHAN) + 1) << 16) | `ORB_TOK_RXSC);
    if (last_response - last_accept > 2) fail("receive SC commit of the stalled channel held");

    // Other channels install and commit meanwhile
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (c != s) begin
          logic [63:0] other_pn = {$urandom(), $urandom()};
          int sc = c * (NUM_RXSC / NUM_CHAN) + 2 + round;
          sc_token_at[sc] = -1;
          write_word(`ORB_REG_COMMIT, (sc << 16) | `ORB_TOK_RXSC);
          if (last_response - last_accept > 2)
            fail($sformatf("receive SC commit of channel %0d held", c));
          install(1, rx_slot(c, 10 + round), other_pn, last_word);
          wait_valid(1, rx_slot(c, 10 + round), last_word, other_pn, INSTALL_LIMIT, $sformatf(
                     "install of channel %0d during the stall", c));
          if (valid_at[1][rx_slot(c, 10+round)] - last_word > worst)
            worst = int'(valid_at[1][rx_slot(c, 10+round)] - last_word);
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
    wait_valid(0, tx_slot(s, 9), first_word, pn, STALL_CYCLES + INSTALL_LIMIT, "stalled install");
    wait_valid(0, tx_slot(s, 12), last_response, second_pn, INSTALL_LIMIT,
               "second install of the stalled channel");
    $display(
        "  stalled channel %0d: other installs worst %0d cycles, second install answered %0d cycles after the first completed",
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
    write_word(`ORB_REG_COMMIT, (sc_stop << 16) | `ORB_TOK_RXSC);
    expect_quick("receive SC commit of the stopped channel");
    install(1, rx_slot(s, 20), pn, inst_word);
    expect_quick("install of the stopped channel");
    write_word(`ORB_REG_COMMIT, (rx_slot(s, 21) << 16) | `ORB_TOK_LOWPN);
    expect_quick("lowestPN commit of the stopped channel");

    // Four egress places, four rule commits
    for (int k = 0; k < 4; k++) begin
      write_word(`ORB_REG_COMMIT, ((s * (NUM_RULE / NUM_CHAN) + k) << 16) | `ORB_TOK_RULE);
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
        write_word(`ORB_REG_COMMIT, ((c * (NUM_RULE / NUM_CHAN) + 1) << 16) | `ORB_TOK_RULE);
        expect_quick($sformatf("rule commit of channel %0d", c));
        write_word(`ORB_REG_COMMIT, ((c * (NUM_SECY / NUM_CHAN) + 2) << 16) | `ORB_TOK_SECY);
        expect_quick($sformatf("SecY commit of channel %0d", c));
        write_word(`ORB_REG_COMMIT, (rx_slot(c, 22) << 16) | `ORB_TOK_LOWPN);
        expect_quick($sformatf("lowestPN commit of channel %0d", c));
        sc_token_at[sc] = -1;
        write_word(`ORB_REG_COMMIT, (sc << 16) | `ORB_TOK_RXSC);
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
      write_word(`ORB_REG_COMMIT, (rx_slot(s, 24) << 16) | `ORB_TOK_LOWPN);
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

  // Reset, the first accesses, commits, installs and counters at the top
  task automatic top_cases();
    logic [1:0] resp;
    logic [31:0] data;
    longint accepted;
    longint start;
    int base;
    $display("tb_regs_top: %s build, channel mode %0d", LARGE ? "large" : "small", CHAN_MODE);
    repeat (8) @(negedge clk);
    rst <= 1'b0;
    rst_fall = cycle + 1;

    // The first read waits for the counter sweep
    expect_read(`ORB_REG_STATUS, 32'd1, "STATUS");
    $display("tb_regs_top: first access accepted %0d cycles after reset", release_cycle - rst_fall);
    if (release_cycle - rst_fall > SWEEP_LIMIT) fail("counter sweep longer than 1,024 cycles");
    expect_read(`ORB_REG_ID, `ORB_ID_VALUE, "ID");
    expect_read(`ORB_REG_BUILD,
                NUM_SEG | (MAX_SOF << 4) | (NUM_SECY << 8) | (NUM_RXSC << 16) | (NUM_RULE << 24),
                "BUILD");
    expect_read(`ORB_REG_CHAN, ((LARGE && CHAN_MODE) << `ORB_CHAN_MODE) | NUM_CHAN, "CHAN");

    // Commits reach both real pipelines
    axi_write(`ORB_REG_SECY_CTRL, 32'h008, resp, accepted);
    axi_write(`ORB_REG_COMMIT, (1 << 16) | `ORB_TOK_SECY, resp, accepted);
    if (resp !== 2'b00) fail("SECY commit refused");
    axi_write(`ORB_REG_COMMIT, (2 << 16) | `ORB_TOK_RULE, resp, accepted);
    axi_write(`ORB_REG_COMMIT, `ORB_TOK_PORT, resp, accepted);
    axi_write(`ORB_REG_COMMIT, (5 << 16) | `ORB_TOK_LOWPN, resp, accepted);
    axi_write(`ORB_REG_RXSC_CTRL, 32'h1, resp, accepted);
    axi_write(`ORB_REG_COMMIT, (3 << 16) | `ORB_TOK_RXSC, resp, accepted);
    if (resp !== 2'b00) fail("RXSC commit refused");
    $display("tb_regs_top: commits answered");

    // Installs through the real key store, timed against the target
    axi_write(`ORB_REG_IRQ_ENABLE, 32'h3, resp, accepted);
    for (int dir = 0; dir < 2; dir++) begin
      base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
      for (int k = 0; k < 8; k++) axi_write(base + 4 * k, $urandom(), resp, accepted);
      axi_write(base + `ORB_INST_PN_LO, 32'd1, resp, accepted);
      axi_write(base + `ORB_INST_CMD, (1 << 16) | 6, resp, accepted);
      start = accepted;
      while (!irq && cycle - start < 2 * INSTALL_LIMIT) @(posedge clk);
      $display("tb_regs_top: %s install done after %0d cycles", dir ? "ingress" : "egress",
               cycle - start);
      if (!irq || cycle - start > INSTALL_LIMIT) fail("install not done within 600 cycles");
      repeat (100) @(posedge clk);
      axi_write(`ORB_REG_SA_SEL, (dir << 31) | 6, resp, accepted);
      expect_read(`ORB_REG_SA_STATE, 32'd1, "SA_STATE");
      expect_read(`ORB_REG_SA_NEXTPN_LO, 32'd1, "SA_NEXTPN_LO");
      axi_write(`ORB_REG_IRQ_STATUS, 32'h3, resp, accepted);
    end

    // Installs in both directions at once and a commit, with both links idle
    idle_link_installs();

    // Counters read as zero with no traffic
    axi_write(`ORB_REG_STAT_SEL, (1 << 31) | (2 << 28) | (6 << 16), resp, accepted);
    expect_read(`ORB_REG_STAT_LO, 32'd0, "STAT_LO");
    expect_read(`ORB_REG_STAT_HI, 32'd0, "STAT_HI");
    repeat (10) @(posedge clk);
  endtask

  // Installs and commits of several channels, one of them stalled, then one stopped
  task automatic control_cases();
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        stalled[d][c] = 1'b0;
        stopped[d][c] = 1'b0;
        applied[d][c] = 0;
      end
      for (int i = 0; i < NUM_TXSA + NUM_RXSA; i++) valid_at[d][i] = -1;
    end
    for (int i = 0; i < NUM_RXSC; i++) sc_token_at[i] = -1;
    $display("tb_regs_top: register block and key store alone, %0d channels", NUM_CHAN);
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
  endtask

  initial begin
    // The selection stage model knows the partition of the large build only
    if (CTRL_ONLY && !(LARGE && CHAN_MODE)) $fatal(1, "CTRL_ONLY needs LARGE and CHAN_MODE");
    if (CTRL_ONLY) control_cases();
    else top_cases();
    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
