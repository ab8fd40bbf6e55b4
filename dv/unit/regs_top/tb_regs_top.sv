// Top-level register access and install smoke test

`timescale 1ns / 1ps
`include "orb_macsec_defs.vh"

module tb_regs_top;

  parameter int LARGE = 0;
  parameter bit CHAN_MODE = 0;

  localparam int NUM_SEG = LARGE ? 8 : 2;
  localparam int NUM_SECY = LARGE ? 64 : 16;
  localparam int NUM_RXSC = LARGE ? 128 : 32;
  localparam int NUM_RULE = LARGE ? 64 : 16;
  localparam int MAX_SOF = LARGE ? 2 : 1;
  localparam int NUM_CHAN = LARGE ? 4 : 1;
  localparam int SWEEP_LIMIT = 1024;
  localparam int INSTALL_LIMIT = 600;
  localparam int WATCHDOG = 200000;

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

  logic s_etx_ready, m_etx_valid, s_irx_ready, m_irx_valid;
  logic [128*NUM_SEG-1:0] m_etx_data, m_irx_data;
  logic [NUM_SEG-1:0] m_etx_sop, m_etx_eop, m_etx_err, m_irx_sop, m_irx_eop, m_irx_err;
  logic [4*NUM_SEG-1:0] m_etx_empty, m_irx_empty;

  always #1.25 clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog expired");
      $display("FAIL");
      $finish;
    end
  end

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

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic axi_write(int address, logic [31:0] data, output logic [1:0] resp,
                           output longint accepted);
    @(negedge clk);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address[15:0];
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    do @(posedge clk); while (!s_axil_awready);
    accepted = cycle;
    @(negedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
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

  // Ports stay closed until the sweep ends
  longint release_cycle = -1;
  always @(posedge clk) begin
    if (!rst && release_cycle < 0 && (s_axil_arready || s_axil_awready)) release_cycle <= cycle;
    if (rst && (s_etx_ready || s_irx_ready || m_etx_valid || m_irx_valid || s_axil_arready ||
                s_axil_awready || s_axil_bvalid || s_axil_rvalid)) begin
      fail("a port is open during reset");
    end
  end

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
  initial begin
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
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
