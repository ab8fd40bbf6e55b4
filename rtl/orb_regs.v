// Register block

`include "orb_macsec_defs.vh"

module orb_regs #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_SECY = 64,
    parameter integer NUM_RXSC = 128,
    parameter integer NUM_RULE = 64,
    parameter integer CUT_W    = 32,
    parameter integer NUM_CHAN = 1
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          chan_en,
    input  wire                          init_busy,
    // AXI4-Lite slave
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    // Byte lanes are selected by wstrb, so address bits 1:0 are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ORB_AXI_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Protection bits are not used by this slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    input  wire [   `ORB_AXI_DATA_W-1:0] s_axil_wdata,
    input  wire [                   3:0] s_axil_wstrb,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    output wire [                   1:0] s_axil_bresp,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ORB_AXI_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,
    output wire [   `ORB_AXI_DATA_W-1:0] s_axil_rdata,
    output wire [                   1:0] s_axil_rresp,
    output wire                          irq,
    // Tokens to the direction pipelines
    output wire                          etx_tok_valid,
    input  wire [          NUM_CHAN-1:0] etx_tok_ready,
    output wire [        `ORB_TOK_W-1:0] etx_tok,
    output wire                          irx_tok_valid,
    input  wire [          NUM_CHAN-1:0] irx_tok_ready,
    output wire [        `ORB_TOK_W-1:0] irx_tok,
    input  wire                          irx_tok_ack_valid,
    input  wire                          irx_tok_ack_src,
    input  wire [       `ORB_CHAN_W-1:0] irx_tok_ack_chan,
    // Tokens from the key store
    input  wire                          ks_etx_tok_valid,
    output wire [          NUM_CHAN-1:0] ks_etx_tok_ready,
    input  wire [        `ORB_TOK_W-1:0] ks_etx_tok,
    input  wire                          ks_irx_tok_valid,
    output wire [          NUM_CHAN-1:0] ks_irx_tok_ready,
    input  wire [        `ORB_TOK_W-1:0] ks_irx_tok,
    // Receive SC drain queries, one per channel
    output wire [NUM_CHAN*`ORB_SC_W-1:0] q_sc,
    input  wire [          NUM_CHAN-1:0] q_sc_idle,
    // Install commands
    output wire                          etx_inst_valid,
    input  wire                          etx_inst_ready,
    output wire                          etx_inst_op,
    output wire [         `ORB_SA_W-1:0] etx_inst_slot,
    output wire                          etx_inst_k256,
    output wire [                 255:0] etx_inst_key,
    output wire [                  95:0] etx_inst_salt,
    output wire [                  31:0] etx_inst_ssci,
    output wire [                  63:0] etx_inst_pn,
    input  wire [          NUM_CHAN-1:0] etx_inst_pending,
    input  wire                          etx_inst_done,
    output wire                          irx_inst_valid,
    input  wire                          irx_inst_ready,
    output wire                          irx_inst_op,
    output wire [         `ORB_SA_W-1:0] irx_inst_slot,
    output wire                          irx_inst_k256,
    output wire [                 255:0] irx_inst_key,
    output wire [                  95:0] irx_inst_salt,
    output wire [                  31:0] irx_inst_ssci,
    output wire [                  63:0] irx_inst_pn,
    input  wire [          NUM_CHAN-1:0] irx_inst_pending,
    input  wire                          irx_inst_done,
    // Transmit PN events and thresholds
    input  wire [           MAX_SOF-1:0] pn_evt_thr,
    input  wire [           MAX_SOF-1:0] pn_evt_exh,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] pn_evt_sa,
    output wire [                  31:0] cfg_pn_thr32,
    output wire [                  63:0] cfg_pn_thr64,
    // SA state reads
    output wire [         `ORB_SA_W-1:0] etx_sa_rd_addr,
    input  wire                          etx_sa_rd_in_use,
    input  wire [                  63:0] etx_sa_rd_next_pn,
    input  wire                          etx_sa_rd_exhausted,
    output wire [         `ORB_SA_W-1:0] irx_sa_rd_addr,
    input  wire                          irx_sa_rd_in_use,
    input  wire [                  63:0] irx_sa_rd_next_pn,
    input  wire [                  63:0] irx_sa_rd_lowest_pn,
    // Egress frames cut by a sop
    input  wire                          etx_cut_evt,
    // Counter reads
    output wire                          st_rd_valid,
    input  wire                          st_rd_ready,
    output wire                          st_rd_dir,
    output wire [                   1:0] st_rd_kind,
    output wire [         `ORB_SA_W-1:0] st_rd_index,
    output wire [                   3:0] st_rd_counter,
    input  wire                          st_rsp_valid,
    input  wire [                  63:0] st_rsp_data
);

  localparam integer NUM_TXSA = 4 * NUM_SECY;
  localparam integer NUM_RXSA = 4 * NUM_RXSC;
  localparam integer MAP_WORDS = 8;
  localparam [9:0] LIMIT_SECY = NUM_SECY[9:0];
  localparam [9:0] LIMIT_RXSC = NUM_RXSC[9:0];
  localparam [9:0] LIMIT_TXSA = NUM_TXSA[9:0];
  localparam [9:0] LIMIT_RXSA = NUM_RXSA[9:0];
  localparam integer MAP_BITS = 32 * MAP_WORDS;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Writable bits per register
  localparam [31:0] MASK_IRQ_ENABLE = 32'h0000_000F;
  localparam [31:0] MASK_SA_SEL = 32'h8000_01FF;
  localparam [31:0] MASK_STAT_SEL = 32'hB1FF_000F;
  localparam [31:0] MASK_ALL = 32'hFFFF_FFFF;

  // Register addresses
  localparam [15:0] A_IRQ_STATUS = `ORB_REG_IRQ_STATUS;
  localparam [15:0] A_IRQ_ENABLE = `ORB_REG_IRQ_ENABLE;
  localparam [15:0] A_THR32 = `ORB_REG_TX_PN_THR32;
  localparam [15:0] A_THR64_LO = `ORB_REG_TX_PN_THR64_LO;
  localparam [15:0] A_THR64_HI = `ORB_REG_TX_PN_THR64_HI;
  localparam [15:0] A_THR_MAP = `ORB_REG_TX_PN_THR_MAP;
  localparam [15:0] A_EXH_MAP = `ORB_REG_TX_PN_EXH_MAP;
  localparam [15:0] A_SA_SEL = `ORB_REG_SA_SEL;
  localparam [15:0] A_STAT_SEL = `ORB_REG_STAT_SEL;

  // Read channel states
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_RESP = 3'd1;
  localparam [2:0] R_SA = 3'd2;
  localparam [2:0] R_STAT_REQ = 3'd3;
  localparam [2:0] R_STAT_RSP = 3'd4;

  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    input [31:0] mask;
    reg [31:0] byte_mask;
    begin
      byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}} & mask;
      merge = (old_value & ~byte_mask) | (new_value & byte_mask);
    end
  endfunction

  reg  [                2:0] rstate_reg;
  reg  [               31:0] rdata_reg;
  reg  [                1:0] rresp_reg;
  reg                        rd_sa_dir_reg;
  reg                        rd_sa_ok_reg;
  reg                        st_dir_reg;
  reg  [                1:0] st_kind_reg;
  reg  [      `ORB_SA_W-1:0] st_index_reg;
  reg  [                3:0] st_counter_reg;

  reg  [                1:0] irq_done_reg;
  reg  [               31:0] irq_enable_reg;
  reg  [               31:0] thr32_reg;
  reg  [               31:0] thr64_lo_reg;
  reg  [               31:0] thr64_hi_reg;
  reg  [       MAP_BITS-1:0] thr_map_reg;
  reg  [       MAP_BITS-1:0] exh_map_reg;
  reg  [       MAP_BITS-1:0] thr_map_next;
  reg  [       MAP_BITS-1:0] exh_map_next;

  reg  [               31:0] sa_sel_reg;
  reg  [               63:0] snap_next_pn_reg;
  reg  [               63:0] snap_lowest_pn_reg;
  reg  [               31:0] stat_sel_reg;
  reg  [               31:0] stat_hi_reg;
  reg  [          CUT_W-1:0] cut_count_reg;

  wire [               31:0] stage_rd_data;
  wire                       stage_wr_hit;
  wire                       stage_rd_hit;
  wire [`ORB_RULE_REC_W-1:0] stage_rule;
  wire [  `ORB_POLICY_W-1:0] stage_policy;
  wire [                1:0] stage_txsc_an;
  wire [               63:0] stage_lowpn;
  wire [    `ORB_RXSC_W-1:0] stage_rxsc;
  wire [    `ORB_PORT_W-1:0] stage_port;
  wire [              255:0] stage_etx_key;
  wire [               95:0] stage_etx_salt;
  wire [               31:0] stage_etx_ssci;
  wire [               63:0] stage_etx_pn;
  wire [              255:0] stage_irx_key;
  wire [               95:0] stage_irx_salt;
  wire [               31:0] stage_irx_ssci;
  wire [               63:0] stage_irx_pn;

  wire                       accept_ok;
  wire                       wr_fire;
  wire                       rd_fire;
  wire [               15:0] wr_addr;
  wire [               15:0] rd_addr;
  wire [                3:0] irq_status;
  wire [    `ORB_CHAN_W-1:0] etx_inst_chan;
  wire [    `ORB_CHAN_W-1:0] irx_inst_chan;
  reg  [                3:0] etx_pending;
  reg  [                3:0] irx_pending;

  wire                       wr_error;
  wire                       wr_is_commit;
  wire                       wr_is_rxsc;
  wire                       wr_is_etx_cmd;
  wire                       wr_is_irx_cmd;
  wire [               31:0] rd_value;
  wire                       rd_mapped;
  wire                       rd_is_sa_state;
  wire                       rd_is_stat_lo;
  wire                       rd_is_cut;
  reg                        stat_sel_ok;
  reg                        sa_sel_ok;
  reg  [               31:0] map_clear;
  reg  [       MAP_BITS-1:0] thr_set;
  reg  [       MAP_BITS-1:0] exh_set;

  assign accept_ok = !rst && !init_busy;
  assign wr_addr   = {s_axil_awaddr[15:2], 2'b00};
  assign rd_addr   = {s_axil_araddr[15:2], 2'b00};

  // Address decode and read multiplexer
  orb_regs_decode #(
      .NUM_SEG  (NUM_SEG),
      .MAX_SOF  (MAX_SOF),
      .NUM_SECY (NUM_SECY),
      .NUM_RXSC (NUM_RXSC),
      .NUM_RULE (NUM_RULE),
      .CUT_W    (CUT_W),
      .MAP_WORDS(MAP_WORDS),
      .NUM_CHAN (NUM_CHAN)
  ) u_decode (
      .chan_en       (chan_en),
      .wr_addr       (wr_addr),
      .wr_data       (s_axil_wdata),
      .wr_strb       (s_axil_wstrb),
      .stage_wr_hit  (stage_wr_hit),
      .wr_error      (wr_error),
      .wr_is_commit  (wr_is_commit),
      .wr_is_rxsc    (wr_is_rxsc),
      .wr_is_etx_cmd (wr_is_etx_cmd),
      .wr_is_irx_cmd (wr_is_irx_cmd),
      .rd_addr       (rd_addr),
      .stage_rd_hit  (stage_rd_hit),
      .stage_rd_data (stage_rd_data),
      .init_busy     (init_busy),
      .irq_status    (irq_status),
      .irq_enable    (irq_enable_reg),
      .thr32         (thr32_reg),
      .thr64_lo      (thr64_lo_reg),
      .thr64_hi      (thr64_hi_reg),
      .cut_count     (cut_count_reg),
      .etx_pending   (etx_pending),
      .irx_pending   (irx_pending),
      .sa_sel        (sa_sel_reg),
      .snap_next_pn  (snap_next_pn_reg),
      .snap_lowest_pn(snap_lowest_pn_reg),
      .stat_sel      (stat_sel_reg),
      .stat_hi       (stat_hi_reg),
      .thr_map       (thr_map_reg),
      .exh_map       (exh_map_reg),
      .rd_value      (rd_value),
      .rd_mapped     (rd_mapped),
      .rd_is_sa_state(rd_is_sa_state),
      .rd_is_stat_lo (rd_is_stat_lo),
      .rd_is_cut     (rd_is_cut)
  );

  // Staging registers
  orb_regs_stage u_stage (
      .clk       (clk),
      .rst       (rst),
      .wr_en     (wr_fire && !wr_error),
      .wr_addr   (wr_addr),
      .wr_data   (s_axil_wdata),
      .wr_strb   (s_axil_wstrb),
      .rd_addr   (rd_addr),
      .rd_data   (stage_rd_data),
      .wr_hit    (stage_wr_hit),
      .rd_hit    (stage_rd_hit),
      .rule_rec  (stage_rule),
      .policy_rec(stage_policy),
      .txsc_an   (stage_txsc_an),
      .lowpn     (stage_lowpn),
      .rxsc_rec  (stage_rxsc),
      .port_rec  (stage_port),
      .etx_key   (stage_etx_key),
      .etx_salt  (stage_etx_salt),
      .etx_ssci  (stage_etx_ssci),
      .etx_pn    (stage_etx_pn),
      .irx_key   (stage_irx_key),
      .irx_salt  (stage_irx_salt),
      .irx_ssci  (stage_irx_ssci),
      .irx_pn    (stage_irx_pn)
  );

  // Write channel, commit tokens and install commands
  orb_regs_commit #(
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_RULE(NUM_RULE),
      .NUM_CHAN(NUM_CHAN)
  ) u_commit (
      .clk              (clk),
      .rst              (rst),
      .chan_en          (chan_en),
      .accept_ok        (accept_ok),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .wr_error         (wr_error),
      .wr_is_commit     (wr_is_commit),
      .wr_is_rxsc       (wr_is_rxsc),
      .wr_is_etx_cmd    (wr_is_etx_cmd),
      .wr_is_irx_cmd    (wr_is_irx_cmd),
      .wr_fire          (wr_fire),
      .etx_tok_valid    (etx_tok_valid),
      .etx_tok_ready    (etx_tok_ready),
      .etx_tok          (etx_tok),
      .irx_tok_valid    (irx_tok_valid),
      .irx_tok_ready    (irx_tok_ready),
      .irx_tok          (irx_tok),
      .irx_tok_ack_valid(irx_tok_ack_valid),
      .irx_tok_ack_src  (irx_tok_ack_src),
      .irx_tok_ack_chan (irx_tok_ack_chan),
      .ks_etx_tok_valid (ks_etx_tok_valid),
      .ks_etx_tok_ready (ks_etx_tok_ready),
      .ks_etx_tok       (ks_etx_tok),
      .ks_irx_tok_valid (ks_irx_tok_valid),
      .ks_irx_tok_ready (ks_irx_tok_ready),
      .ks_irx_tok       (ks_irx_tok),
      .q_sc             (q_sc),
      .q_sc_idle        (q_sc_idle),
      .stage_rule       (stage_rule),
      .stage_policy     (stage_policy),
      .stage_txsc_an    (stage_txsc_an),
      .stage_lowpn      (stage_lowpn),
      .stage_rxsc       (stage_rxsc),
      .stage_port       (stage_port),
      .stage_etx_key    (stage_etx_key),
      .stage_etx_salt   (stage_etx_salt),
      .stage_etx_ssci   (stage_etx_ssci),
      .stage_etx_pn     (stage_etx_pn),
      .stage_irx_key    (stage_irx_key),
      .stage_irx_salt   (stage_irx_salt),
      .stage_irx_ssci   (stage_irx_ssci),
      .stage_irx_pn     (stage_irx_pn),
      .etx_inst_valid   (etx_inst_valid),
      .etx_inst_ready   (etx_inst_ready),
      .etx_inst_op      (etx_inst_op),
      .etx_inst_slot    (etx_inst_slot),
      .etx_inst_k256    (etx_inst_k256),
      .etx_inst_key     (etx_inst_key),
      .etx_inst_salt    (etx_inst_salt),
      .etx_inst_ssci    (etx_inst_ssci),
      .etx_inst_pn      (etx_inst_pn),
      .irx_inst_valid   (irx_inst_valid),
      .irx_inst_ready   (irx_inst_ready),
      .irx_inst_op      (irx_inst_op),
      .irx_inst_slot    (irx_inst_slot),
      .irx_inst_k256    (irx_inst_k256),
      .irx_inst_key     (irx_inst_key),
      .irx_inst_salt    (irx_inst_salt),
      .irx_inst_ssci    (irx_inst_ssci),
      .irx_inst_pn      (irx_inst_pn),
      .etx_inst_chan    (etx_inst_chan),
      .irx_inst_chan    (irx_inst_chan)
  );

  // Mark each channel with an install command taken or presented
  always @(*) begin : pending
    integer index;
    etx_pending = 4'd0;
    irx_pending = 4'd0;
    for (index = 0; index < NUM_CHAN; index = index + 1) begin
      etx_pending[index] = etx_inst_pending[index] ||
          (etx_inst_valid && (etx_inst_chan == index[`ORB_CHAN_W-1:0]));
      irx_pending[index] = irx_inst_pending[index] ||
          (irx_inst_valid && (irx_inst_chan == index[`ORB_CHAN_W-1:0]));
    end
  end

  // Collect PN events and map clears
  always @(*) begin : collect_events
    integer lane_index;
    integer index;
    thr_set = {MAP_BITS{1'b0}};
    exh_set = {MAP_BITS{1'b0}};
    for (lane_index = 0; lane_index < MAX_SOF; lane_index = lane_index + 1) begin
      for (index = 0; index < NUM_TXSA; index = index + 1) begin
        if (pn_evt_sa[lane_index*`ORB_SA_W+:`ORB_SA_W] == index[`ORB_SA_W-1:0]) begin
          thr_set[index] = thr_set[index] | pn_evt_thr[lane_index];
          exh_set[index] = exh_set[index] | pn_evt_exh[lane_index];
        end
      end
    end
    map_clear = merge(32'd0, s_axil_wdata, s_axil_wstrb, MASK_ALL);
    thr_map_next = thr_map_reg;
    exh_map_next = exh_map_reg;
    for (index = 0; index < MAP_WORDS; index = index + 1) begin
      if (wr_fire && !wr_error && wr_addr == A_THR_MAP + {index[13:0], 2'b00}) begin
        thr_map_next[32*index+:32] = thr_map_reg[32*index+:32] & ~map_clear;
      end
      if (wr_fire && !wr_error && wr_addr == A_EXH_MAP + {index[13:0], 2'b00}) begin
        exh_map_next[32*index+:32] = exh_map_reg[32*index+:32] & ~map_clear;
      end
    end
    thr_map_next = thr_map_next | thr_set;
    exh_map_next = exh_map_next | exh_set;
  end

  // Status and maps
  always @(posedge clk) begin
    if (rst) begin
      irq_done_reg <= 2'b00;
      thr_map_reg  <= {MAP_BITS{1'b0}};
      exh_map_reg  <= {MAP_BITS{1'b0}};
    end else begin
      if (wr_fire && !wr_error && wr_addr == A_IRQ_STATUS && s_axil_wstrb[0]) begin
        irq_done_reg <= (irq_done_reg & ~s_axil_wdata[1:0]) | {irx_inst_done, etx_inst_done};
      end else begin
        irq_done_reg <= irq_done_reg | {irx_inst_done, etx_inst_done};
      end
      thr_map_reg <= thr_map_next;
      exh_map_reg <= exh_map_next;
    end
  end

  // Plain registers
  always @(posedge clk) begin
    if (rst) begin
      irq_enable_reg <= 32'd0;
      thr32_reg <= 32'd0;
      thr64_lo_reg <= 32'd0;
      thr64_hi_reg <= 32'd0;
      sa_sel_reg <= 32'd0;
      stat_sel_reg <= 32'd0;
    end else if (wr_fire && !wr_error) begin
      case (wr_addr)
        A_IRQ_ENABLE:
        irq_enable_reg <= merge(irq_enable_reg, s_axil_wdata, s_axil_wstrb, MASK_IRQ_ENABLE);
        A_THR32: thr32_reg <= merge(thr32_reg, s_axil_wdata, s_axil_wstrb, MASK_ALL);
        A_THR64_LO: thr64_lo_reg <= merge(thr64_lo_reg, s_axil_wdata, s_axil_wstrb, MASK_ALL);
        A_THR64_HI: thr64_hi_reg <= merge(thr64_hi_reg, s_axil_wdata, s_axil_wstrb, MASK_ALL);
        A_SA_SEL: sa_sel_reg <= merge(sa_sel_reg, s_axil_wdata, s_axil_wstrb, MASK_SA_SEL);
        A_STAT_SEL: stat_sel_reg <= merge(stat_sel_reg, s_axil_wdata, s_axil_wstrb, MASK_STAT_SEL);
        default: ;
      endcase
    end
  end

  assign cfg_pn_thr32 = thr32_reg;
  assign cfg_pn_thr64 = {thr64_hi_reg, thr64_lo_reg};

  // Count cut egress frames, saturating
  // A read restarts the count from the event of its own cycle, so no cut is
  // lost or reported twice.
  always @(posedge clk) begin
    if (rst) begin
      cut_count_reg <= {CUT_W{1'b0}};
    end else if (rd_fire && rd_is_cut) begin
      cut_count_reg <= {{(CUT_W - 1) {1'b0}}, etx_cut_evt};
    end else if (etx_cut_evt && !(&cut_count_reg)) begin
      cut_count_reg <= cut_count_reg + 1'b1;
    end
  end

  // Interrupt
  assign irq_status = {|exh_map_reg, |thr_map_reg, irq_done_reg};
  assign irq = |(irq_status & irq_enable_reg[3:0]);

  // Check the counter and SA selections
  always @(*) begin
    case (stat_sel_reg[`ORB_STAT_SEL_KIND])
      `ORB_KIND_SECY: begin
        stat_sel_ok = {1'b0, stat_sel_reg[`ORB_STAT_SEL_INDEX]} < LIMIT_SECY;
        if (stat_sel_reg[`ORB_STAT_SEL_DIR]) begin
          stat_sel_ok = stat_sel_ok && (stat_sel_reg[`ORB_STAT_SEL_COUNTER] < `ORB_IRX_SECY_CNT);
        end else begin
          stat_sel_ok = stat_sel_ok && (stat_sel_reg[`ORB_STAT_SEL_COUNTER] < `ORB_ETX_SECY_CNT);
        end
      end
      `ORB_KIND_SC: begin
        if (stat_sel_reg[`ORB_STAT_SEL_DIR]) begin
          stat_sel_ok = ({1'b0, stat_sel_reg[`ORB_STAT_SEL_INDEX]} < LIMIT_RXSC) &&
              (stat_sel_reg[`ORB_STAT_SEL_COUNTER] < `ORB_IRX_SC_CNT);
        end else begin
          stat_sel_ok = ({1'b0, stat_sel_reg[`ORB_STAT_SEL_INDEX]} < LIMIT_SECY) &&
              (stat_sel_reg[`ORB_STAT_SEL_COUNTER] < `ORB_ETX_SC_CNT);
        end
      end
      `ORB_KIND_SA: begin
        if (stat_sel_reg[`ORB_STAT_SEL_DIR]) begin
          stat_sel_ok = ({1'b0, stat_sel_reg[`ORB_STAT_SEL_INDEX]} < LIMIT_RXSA) &&
              (stat_sel_reg[`ORB_STAT_SEL_COUNTER] < `ORB_IRX_SA_CNT);
        end else begin
          stat_sel_ok = ({1'b0, stat_sel_reg[`ORB_STAT_SEL_INDEX]} < LIMIT_TXSA) &&
              (stat_sel_reg[`ORB_STAT_SEL_COUNTER] < `ORB_ETX_SA_CNT);
        end
      end
      default: stat_sel_ok = 1'b0;
    endcase
    if (sa_sel_reg[`ORB_SA_SEL_DIR]) begin
      sa_sel_ok = {1'b0, sa_sel_reg[`ORB_SA_SEL_INDEX]} < LIMIT_RXSA;
    end else begin
      sa_sel_ok = {1'b0, sa_sel_reg[`ORB_SA_SEL_INDEX]} < LIMIT_TXSA;
    end
  end

  assign rd_fire = accept_ok && (rstate_reg == R_IDLE) && s_axil_arvalid;
  assign s_axil_arready = rd_fire;
  assign s_axil_rvalid = !rst && (rstate_reg == R_RESP);
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign etx_sa_rd_addr = sa_sel_reg[`ORB_SA_SEL_INDEX];
  assign irx_sa_rd_addr = sa_sel_reg[`ORB_SA_SEL_INDEX];

  assign st_rd_valid = (rstate_reg == R_STAT_REQ);
  assign st_rd_dir = st_dir_reg;
  assign st_rd_kind = st_kind_reg;
  assign st_rd_index = st_index_reg;
  assign st_rd_counter = st_counter_reg;

  // Read channel
  always @(posedge clk) begin
    if (rst) begin
      rstate_reg <= R_IDLE;
      rdata_reg <= 32'd0;
      rresp_reg <= RESP_OKAY;
      rd_sa_dir_reg <= 1'b0;
      rd_sa_ok_reg <= 1'b0;
      st_dir_reg <= 1'b0;
      st_kind_reg <= 2'd0;
      st_index_reg <= {`ORB_SA_W{1'b0}};
      st_counter_reg <= 4'd0;
      snap_next_pn_reg <= 64'd0;
      snap_lowest_pn_reg <= 64'd0;
      stat_hi_reg <= 32'd0;
    end else begin
      case (rstate_reg)
        R_IDLE: begin
          if (rd_fire) begin
            rdata_reg <= rd_value;
            rresp_reg <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
            rd_sa_dir_reg <= sa_sel_reg[`ORB_SA_SEL_DIR];
            rd_sa_ok_reg <= sa_sel_ok;
            st_dir_reg <= stat_sel_reg[`ORB_STAT_SEL_DIR];
            st_kind_reg <= stat_sel_reg[`ORB_STAT_SEL_KIND];
            st_index_reg <= stat_sel_reg[`ORB_STAT_SEL_INDEX];
            st_counter_reg <= stat_sel_reg[`ORB_STAT_SEL_COUNTER];
            if (rd_is_sa_state) begin
              rstate_reg <= R_SA;
            end else if (rd_is_stat_lo && stat_sel_ok) begin
              rstate_reg <= R_STAT_REQ;
            end else if (rd_is_stat_lo) begin
              rresp_reg   <= RESP_SLVERR;
              stat_hi_reg <= 32'd0;
              rstate_reg  <= R_RESP;
            end else begin
              rstate_reg <= R_RESP;
            end
          end
        end
        R_SA: begin
          // Read data of the selection at the accepting cycle arrives now
          if (!rd_sa_ok_reg) begin
            snap_next_pn_reg   <= 64'd0;
            snap_lowest_pn_reg <= 64'd0;
          end else if (rd_sa_dir_reg) begin
            snap_next_pn_reg   <= irx_sa_rd_next_pn;
            snap_lowest_pn_reg <= irx_sa_rd_lowest_pn;
          end else begin
            snap_next_pn_reg   <= etx_sa_rd_next_pn;
            snap_lowest_pn_reg <= 64'd0;
          end
          rdata_reg <= {
            30'd0,
            rd_sa_ok_reg && !rd_sa_dir_reg && etx_sa_rd_exhausted,
            rd_sa_ok_reg && (rd_sa_dir_reg ? irx_sa_rd_in_use : etx_sa_rd_in_use)
          };
          rstate_reg <= R_RESP;
        end
        R_STAT_REQ: begin
          if (st_rd_ready && st_rsp_valid) begin
            rdata_reg   <= st_rsp_data[31:0];
            stat_hi_reg <= st_rsp_data[63:32];
            rstate_reg  <= R_RESP;
          end else if (st_rd_ready) begin
            rstate_reg <= R_STAT_RSP;
          end
        end
        R_STAT_RSP: begin
          if (st_rsp_valid) begin
            rdata_reg   <= st_rsp_data[31:0];
            stat_hi_reg <= st_rsp_data[63:32];
            rstate_reg  <= R_RESP;
          end
        end
        default: begin
          if (s_axil_rready) rstate_reg <= R_IDLE;
        end
      endcase
    end
  end

endmodule
