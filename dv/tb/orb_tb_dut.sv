// Engine under test on testbench interfaces

module orb_tb_dut #(
    parameter int BUILD = 400
) (
    orb_sys_if sys,
    orb_stream_if s_etx,
    orb_stream_if m_etx,
    orb_stream_if s_irx,
    orb_stream_if m_irx,
    orb_axil_if axil
);

  localparam int NUM_SEG = BUILD == 400 ? `ORB_L_NUM_SEG : `ORB_S_NUM_SEG;
  localparam int W = 128 * NUM_SEG;

  // Drive the unused upper lanes of the outputs to zero
  if (NUM_SEG < 8) begin : g_pad
    assign m_etx.data[1023:W] = '0;
    assign m_etx.sop[7:NUM_SEG] = '0;
    assign m_etx.eop[7:NUM_SEG] = '0;
    assign m_etx.empty[31:4*NUM_SEG] = '0;
    assign m_etx.err[7:NUM_SEG] = '0;
    assign m_irx.data[1023:W] = '0;
    assign m_irx.sop[7:NUM_SEG] = '0;
    assign m_irx.eop[7:NUM_SEG] = '0;
    assign m_irx.empty[31:4*NUM_SEG] = '0;
    assign m_irx.err[7:NUM_SEG] = '0;
  end

  // The small build has no channels
  if (BUILD != 400) begin : g_no_chan
    assign m_etx.chan = '0;
    assign m_irx.chan = '0;
  end

  if (BUILD == 400) begin : g_400g
    orb_macsec_400g u_dut (
        .clk(sys.clk),
        .rst(sys.rst),
        .chan_mode(sys.chan_mode),
        .s_etx_valid(s_etx.valid),
        .s_etx_ready(s_etx.ready),
        .s_etx_data(s_etx.data[W-1:0]),
        .s_etx_sop(s_etx.sop[NUM_SEG-1:0]),
        .s_etx_eop(s_etx.eop[NUM_SEG-1:0]),
        .s_etx_empty(s_etx.empty[4*NUM_SEG-1:0]),
        .s_etx_err(s_etx.err[NUM_SEG-1:0]),
        .s_etx_chan(s_etx.chan),
        .m_etx_valid(m_etx.valid),
        .m_etx_ready(m_etx.ready),
        .m_etx_data(m_etx.data[W-1:0]),
        .m_etx_sop(m_etx.sop[NUM_SEG-1:0]),
        .m_etx_eop(m_etx.eop[NUM_SEG-1:0]),
        .m_etx_empty(m_etx.empty[4*NUM_SEG-1:0]),
        .m_etx_err(m_etx.err[NUM_SEG-1:0]),
        .m_etx_chan(m_etx.chan),
        .s_irx_valid(s_irx.valid),
        .s_irx_ready(s_irx.ready),
        .s_irx_data(s_irx.data[W-1:0]),
        .s_irx_sop(s_irx.sop[NUM_SEG-1:0]),
        .s_irx_eop(s_irx.eop[NUM_SEG-1:0]),
        .s_irx_empty(s_irx.empty[4*NUM_SEG-1:0]),
        .s_irx_err(s_irx.err[NUM_SEG-1:0]),
        .s_irx_chan(s_irx.chan),
        .m_irx_valid(m_irx.valid),
        .m_irx_ready(m_irx.ready),
        .m_irx_data(m_irx.data[W-1:0]),
        .m_irx_sop(m_irx.sop[NUM_SEG-1:0]),
        .m_irx_eop(m_irx.eop[NUM_SEG-1:0]),
        .m_irx_empty(m_irx.empty[4*NUM_SEG-1:0]),
        .m_irx_err(m_irx.err[NUM_SEG-1:0]),
        .m_irx_chan(m_irx.chan),
        .s_axil_awvalid(axil.awvalid),
        .s_axil_awready(axil.awready),
        .s_axil_awaddr(axil.awaddr),
        .s_axil_awprot(axil.awprot),
        .s_axil_wvalid(axil.wvalid),
        .s_axil_wready(axil.wready),
        .s_axil_wdata(axil.wdata),
        .s_axil_wstrb(axil.wstrb),
        .s_axil_bvalid(axil.bvalid),
        .s_axil_bready(axil.bready),
        .s_axil_bresp(axil.bresp),
        .s_axil_arvalid(axil.arvalid),
        .s_axil_arready(axil.arready),
        .s_axil_araddr(axil.araddr),
        .s_axil_arprot(axil.arprot),
        .s_axil_rvalid(axil.rvalid),
        .s_axil_rready(axil.rready),
        .s_axil_rdata(axil.rdata),
        .s_axil_rresp(axil.rresp),
        .irq(sys.irq)
    );

    // Channel rules at the ports
    bind orb_macsec_400g orb_chan_checker #(
        .NUM_SEG(`ORB_L_NUM_SEG)
    ) u_chan_check (
        .clk(clk),
        .rst(rst),
        .chan_mode(chan_mode),
        .s_etx_valid(s_etx_valid),
        .s_etx_ready(s_etx_ready),
        .s_etx_chan(s_etx_chan),
        .m_etx_valid(m_etx_valid),
        .m_etx_ready(m_etx_ready),
        .m_etx_chan(m_etx_chan),
        .s_irx_valid(s_irx_valid),
        .s_irx_ready(s_irx_ready),
        .s_irx_sop(s_irx_sop),
        .s_irx_eop(s_irx_eop),
        .s_irx_chan(s_irx_chan),
        .m_irx_valid(m_irx_valid),
        .m_irx_ready(m_irx_ready),
        .m_irx_sop(m_irx_sop),
        .m_irx_chan(m_irx_chan)
    );
    assign sys.chan_failures = u_dut.u_chan_check.failures;
  end else begin : g_100g
    orb_macsec_100g u_dut (
        .clk(sys.clk),
        .rst(sys.rst),
        .s_etx_valid(s_etx.valid),
        .s_etx_ready(s_etx.ready),
        .s_etx_data(s_etx.data[W-1:0]),
        .s_etx_sop(s_etx.sop[NUM_SEG-1:0]),
        .s_etx_eop(s_etx.eop[NUM_SEG-1:0]),
        .s_etx_empty(s_etx.empty[4*NUM_SEG-1:0]),
        .s_etx_err(s_etx.err[NUM_SEG-1:0]),
        .m_etx_valid(m_etx.valid),
        .m_etx_ready(m_etx.ready),
        .m_etx_data(m_etx.data[W-1:0]),
        .m_etx_sop(m_etx.sop[NUM_SEG-1:0]),
        .m_etx_eop(m_etx.eop[NUM_SEG-1:0]),
        .m_etx_empty(m_etx.empty[4*NUM_SEG-1:0]),
        .m_etx_err(m_etx.err[NUM_SEG-1:0]),
        .s_irx_valid(s_irx.valid),
        .s_irx_ready(s_irx.ready),
        .s_irx_data(s_irx.data[W-1:0]),
        .s_irx_sop(s_irx.sop[NUM_SEG-1:0]),
        .s_irx_eop(s_irx.eop[NUM_SEG-1:0]),
        .s_irx_empty(s_irx.empty[4*NUM_SEG-1:0]),
        .s_irx_err(s_irx.err[NUM_SEG-1:0]),
        .m_irx_valid(m_irx.valid),
        .m_irx_ready(m_irx.ready),
        .m_irx_data(m_irx.data[W-1:0]),
        .m_irx_sop(m_irx.sop[NUM_SEG-1:0]),
        .m_irx_eop(m_irx.eop[NUM_SEG-1:0]),
        .m_irx_empty(m_irx.empty[4*NUM_SEG-1:0]),
        .m_irx_err(m_irx.err[NUM_SEG-1:0]),
        .s_axil_awvalid(axil.awvalid),
        .s_axil_awready(axil.awready),
        .s_axil_awaddr(axil.awaddr),
        .s_axil_awprot(axil.awprot),
        .s_axil_wvalid(axil.wvalid),
        .s_axil_wready(axil.wready),
        .s_axil_wdata(axil.wdata),
        .s_axil_wstrb(axil.wstrb),
        .s_axil_bvalid(axil.bvalid),
        .s_axil_bready(axil.bready),
        .s_axil_bresp(axil.bresp),
        .s_axil_arvalid(axil.arvalid),
        .s_axil_arready(axil.arready),
        .s_axil_araddr(axil.araddr),
        .s_axil_arprot(axil.arprot),
        .s_axil_rvalid(axil.rvalid),
        .s_axil_rready(axil.rready),
        .s_axil_rdata(axil.rdata),
        .s_axil_rresp(axil.rresp),
        .irq(sys.irq)
    );

    // Beat rules of m_irx, with the channel inputs of a build that has none tied to 0
    orb_chan_checker #(
        .NUM_SEG(NUM_SEG)
    ) u_chan_check (
        .clk(sys.clk),
        .rst(sys.rst),
        .chan_mode(1'b0),
        .s_etx_valid(s_etx.valid),
        .s_etx_ready(s_etx.ready),
        .s_etx_chan(2'd0),
        .m_etx_valid(m_etx.valid),
        .m_etx_ready(m_etx.ready),
        .m_etx_chan(2'd0),
        .s_irx_valid(s_irx.valid),
        .s_irx_ready(s_irx.ready),
        .s_irx_sop(s_irx.sop[NUM_SEG-1:0]),
        .s_irx_eop(s_irx.eop[NUM_SEG-1:0]),
        .s_irx_chan(2'd0),
        .m_irx_valid(m_irx.valid),
        .m_irx_ready(m_irx.ready),
        .m_irx_sop(m_irx.sop[NUM_SEG-1:0]),
        .m_irx_chan(2'd0)
    );
    assign sys.chan_failures = u_chan_check.failures;
  end

  // Bus rules on the four streams
  orb_stream_checker #(
      .NUM_SEG  (NUM_SEG),
      .ALLOW_CUT(1)
  ) u_s_etx_check (
      .clk(sys.clk),
      .rst(sys.rst),
      .chan_mode(sys.chan_mode),
      .valid(s_etx.valid),
      .ready(s_etx.ready),
      .data(s_etx.data[W-1:0]),
      .sop(s_etx.sop[NUM_SEG-1:0]),
      .eop(s_etx.eop[NUM_SEG-1:0]),
      .empty(s_etx.empty[4*NUM_SEG-1:0]),
      .err(s_etx.err[NUM_SEG-1:0]),
      .chan(s_etx.chan)
  );

  orb_stream_checker #(
      .NUM_SEG(NUM_SEG),
      .OUTPUT_PORT(1)
  ) u_m_etx_check (
      .clk(sys.clk),
      .rst(sys.rst),
      .chan_mode(sys.chan_mode),
      .valid(m_etx.valid),
      .ready(m_etx.ready),
      .data(m_etx.data[W-1:0]),
      .sop(m_etx.sop[NUM_SEG-1:0]),
      .eop(m_etx.eop[NUM_SEG-1:0]),
      .empty(m_etx.empty[4*NUM_SEG-1:0]),
      .err(m_etx.err[NUM_SEG-1:0]),
      .chan(m_etx.chan)
  );

  orb_stream_checker #(
      .NUM_SEG  (NUM_SEG),
      .ALLOW_CUT(1)
  ) u_s_irx_check (
      .clk(sys.clk),
      .rst(sys.rst),
      .chan_mode(sys.chan_mode),
      .valid(s_irx.valid),
      .ready(s_irx.ready),
      .data(s_irx.data[W-1:0]),
      .sop(s_irx.sop[NUM_SEG-1:0]),
      .eop(s_irx.eop[NUM_SEG-1:0]),
      .empty(s_irx.empty[4*NUM_SEG-1:0]),
      .err(s_irx.err[NUM_SEG-1:0]),
      .chan(s_irx.chan)
  );

  orb_stream_checker #(
      .NUM_SEG(NUM_SEG),
      .OUTPUT_PORT(1)
  ) u_m_irx_check (
      .clk(sys.clk),
      .rst(sys.rst),
      .chan_mode(sys.chan_mode),
      .valid(m_irx.valid),
      .ready(m_irx.ready),
      .data(m_irx.data[W-1:0]),
      .sop(m_irx.sop[NUM_SEG-1:0]),
      .eop(m_irx.eop[NUM_SEG-1:0]),
      .empty(m_irx.empty[4*NUM_SEG-1:0]),
      .err(m_irx.err[NUM_SEG-1:0]),
      .chan(m_irx.chan)
  );

  // Bus rule failures for the end of the test
  assign sys.bus_failures = u_s_etx_check.failures + u_m_etx_check.failures +
      u_s_irx_check.failures + u_m_irx_check.failures;
  assign sys.etx_cuts = u_s_etx_check.cuts;
  assign sys.irx_cuts = u_s_irx_check.cuts;

endmodule
