// MACsec engine top level

`include "orb_macsec_defs.vh"

module orb_macsec #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_SECY = 64,
    parameter integer NUM_RXSC = 128,
    parameter integer NUM_RULE = 64,
    parameter integer NUM_CHAN = 4
) (
    input  wire                            clk,
    input  wire                            rst,
    // Channelized mode, sampled while rst is high
    input  wire                            chan_mode,
    // Egress plain in
    input  wire                            s_etx_valid,
    output wire                            s_etx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_etx_data,
    input  wire [             NUM_SEG-1:0] s_etx_sop,
    input  wire [             NUM_SEG-1:0] s_etx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_etx_empty,
    input  wire [             NUM_SEG-1:0] s_etx_err,
    input  wire [         `ORB_CHAN_W-1:0] s_etx_chan,
    // Egress secured out
    output wire                            m_etx_valid,
    input  wire                            m_etx_ready,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] m_etx_data,
    output wire [             NUM_SEG-1:0] m_etx_sop,
    output wire [             NUM_SEG-1:0] m_etx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_etx_empty,
    output wire [             NUM_SEG-1:0] m_etx_err,
    output wire [         `ORB_CHAN_W-1:0] m_etx_chan,
    // Ingress secured in
    input  wire                            s_irx_valid,
    output wire                            s_irx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_irx_data,
    input  wire [             NUM_SEG-1:0] s_irx_sop,
    input  wire [             NUM_SEG-1:0] s_irx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_irx_empty,
    input  wire [             NUM_SEG-1:0] s_irx_err,
    input  wire [         `ORB_CHAN_W-1:0] s_irx_chan,
    // Ingress plain out
    output wire                            m_irx_valid,
    input  wire                            m_irx_ready,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] m_irx_data,
    output wire [             NUM_SEG-1:0] m_irx_sop,
    output wire [             NUM_SEG-1:0] m_irx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_irx_empty,
    output wire [             NUM_SEG-1:0] m_irx_err,
    output wire [         `ORB_CHAN_W-1:0] m_irx_chan,
    // AXI4-Lite control
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [     `ORB_AXI_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                     2:0] s_axil_awprot,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    input  wire [     `ORB_AXI_DATA_W-1:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    output wire [                     1:0] s_axil_bresp,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    input  wire [     `ORB_AXI_ADDR_W-1:0] s_axil_araddr,
    input  wire [                     2:0] s_axil_arprot,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,
    output wire [     `ORB_AXI_DATA_W-1:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            irq
);

  wire                          init_busy;
  wire                          port_open;
  reg                           chan_en;

  wire                          etx_s_valid;
  wire                          etx_s_ready;
  wire                          etx_m_valid;
  wire                          etx_m_ready;
  wire                          irx_s_valid;
  wire                          irx_s_ready;
  wire                          irx_m_valid;
  wire                          irx_m_ready;

  wire                          etx_tok_valid;
  wire [          NUM_CHAN-1:0] etx_tok_ready;
  wire [        `ORB_TOK_W-1:0] etx_tok;
  wire                          etx_tok_ack_valid;
  wire                          etx_tok_ack_src;
  wire                          irx_tok_valid;
  wire [          NUM_CHAN-1:0] irx_tok_ready;
  wire [        `ORB_TOK_W-1:0] irx_tok;
  wire                          irx_tok_ack_valid;
  wire                          irx_tok_ack_src;
  wire                          ks_etx_tok_valid;
  wire [          NUM_CHAN-1:0] ks_etx_tok_ready;
  wire [        `ORB_TOK_W-1:0] ks_etx_tok;
  wire                          ks_irx_tok_valid;
  wire [          NUM_CHAN-1:0] ks_irx_tok_ready;
  wire [        `ORB_TOK_W-1:0] ks_irx_tok;

  wire [           MAX_SOF-1:0] etx_sel_valid;
  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_sel_sa;
  wire [           MAX_SOF-1:0] etx_ret_valid;
  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_ret_sa;
  wire [           MAX_SOF-1:0] etx_key_rd_en;
  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_key_rd_addr;
  wire [MAX_SOF*`ORB_KEY_W-1:0] etx_key_rd_data;
  wire [           MAX_SOF-1:0] etx_hpw_rd_en;
  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_hpw_rd_addr;
  wire [MAX_SOF*`ORB_HPW_W-1:0] etx_hpw_rd_data;
  wire [           MAX_SOF-1:0] irx_sel_valid;
  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_sel_sa;
  wire [           MAX_SOF-1:0] irx_ret_valid;
  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_ret_sa;
  wire [           MAX_SOF-1:0] irx_key_rd_en;
  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_key_rd_addr;
  wire [MAX_SOF*`ORB_KEY_W-1:0] irx_key_rd_data;
  wire [           MAX_SOF-1:0] irx_hpw_rd_en;
  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_hpw_rd_addr;
  wire [MAX_SOF*`ORB_HPW_W-1:0] irx_hpw_rd_data;

  wire                          etx_inst_valid;
  wire                          etx_inst_ready;
  wire                          etx_inst_op;
  wire [         `ORB_SA_W-1:0] etx_inst_slot;
  wire                          etx_inst_k256;
  wire [                 255:0] etx_inst_key;
  wire [                  95:0] etx_inst_salt;
  wire [                  31:0] etx_inst_ssci;
  wire [                  63:0] etx_inst_pn;
  wire [          NUM_CHAN-1:0] etx_inst_pending;
  wire                          etx_inst_done;
  wire                          irx_inst_valid;
  wire                          irx_inst_ready;
  wire                          irx_inst_op;
  wire [         `ORB_SA_W-1:0] irx_inst_slot;
  wire                          irx_inst_k256;
  wire [                 255:0] irx_inst_key;
  wire [                  95:0] irx_inst_salt;
  wire [                  31:0] irx_inst_ssci;
  wire [                  63:0] irx_inst_pn;
  wire [          NUM_CHAN-1:0] irx_inst_pending;
  wire                          irx_inst_done;
  wire [NUM_CHAN*`ORB_SC_W-1:0] q_sc;
  wire [          NUM_CHAN-1:0] q_sc_idle;
  wire [       `ORB_CHAN_W-1:0] etx_tok_ack_chan;
  wire [       `ORB_CHAN_W-1:0] irx_tok_ack_chan;

  wire [           MAX_SOF-1:0] etx_rec_valid;
  wire [MAX_SOF*`ORB_REC_W-1:0] etx_rec;
  wire [           MAX_SOF-1:0] etx_drop_valid;
  wire [MAX_SOF*`ORB_REC_W-1:0] etx_drop_rec;
  wire [           MAX_SOF-1:0] irx_rec_valid;
  wire [MAX_SOF*`ORB_REC_W-1:0] irx_rec;
  wire [           MAX_SOF-1:0] irx_rec_conf;
  wire                          st_rd_valid;
  wire                          st_rd_ready;
  wire                          st_rd_dir;
  wire [                   1:0] st_rd_kind;
  wire [         `ORB_SA_W-1:0] st_rd_index;
  wire [                   3:0] st_rd_counter;
  wire                          st_rsp_valid;
  wire [                  63:0] st_rsp_data;

  wire [           MAX_SOF-1:0] pn_evt_thr;
  wire [           MAX_SOF-1:0] pn_evt_exh;
  wire [ MAX_SOF*`ORB_SA_W-1:0] pn_evt_sa;
  wire [                  31:0] cfg_pn_thr32;
  wire [                  63:0] cfg_pn_thr64;
  wire [         `ORB_SA_W-1:0] etx_sa_rd_addr;
  wire                          etx_sa_rd_in_use;
  wire [                  63:0] etx_sa_rd_next_pn;
  wire                          etx_sa_rd_exhausted;
  wire                          etx_cut_evt;
  wire [         `ORB_SA_W-1:0] irx_sa_rd_addr;
  wire                          irx_sa_rd_in_use;
  wire [                  63:0] irx_sa_rd_next_pn;
  wire [                  63:0] irx_sa_rd_lowest_pn;

  // Take the channel mode while in reset, so that it changes only across a reset
  always @(posedge clk) begin
    if (rst) chan_en <= (NUM_CHAN > 1) && chan_mode;
  end

  // Close every stream port during reset and the counter sweep
  // Both sides of each handshake are gated, so a unit never sees a transfer
  // that its peer did not.
  assign port_open   = !rst && !init_busy;
  assign etx_s_valid = s_etx_valid && port_open;
  assign s_etx_ready = etx_s_ready && port_open;
  assign m_etx_valid = etx_m_valid && port_open;
  assign etx_m_ready = m_etx_ready && port_open;
  assign irx_s_valid = s_irx_valid && port_open;
  assign s_irx_ready = irx_s_ready && port_open;
  assign m_irx_valid = irx_m_valid && port_open;
  assign irx_m_ready = m_irx_ready && port_open;

  orb_etx #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RULE(NUM_RULE),
      .NUM_CHAN(NUM_CHAN)
  ) u_etx (
      .clk            (clk),
      .rst            (rst),
      .init_busy      (init_busy),
      .chan_en        (chan_en),
      .s_etx_chan     (s_etx_chan),
      .m_etx_chan     (m_etx_chan),
      .s_etx_valid    (etx_s_valid),
      .s_etx_ready    (etx_s_ready),
      .s_etx_data     (s_etx_data),
      .s_etx_sop      (s_etx_sop),
      .s_etx_eop      (s_etx_eop),
      .s_etx_empty    (s_etx_empty),
      .s_etx_err      (s_etx_err),
      .m_etx_valid    (etx_m_valid),
      .m_etx_ready    (etx_m_ready),
      .m_etx_data     (m_etx_data),
      .m_etx_sop      (m_etx_sop),
      .m_etx_eop      (m_etx_eop),
      .m_etx_empty    (m_etx_empty),
      .m_etx_err      (m_etx_err),
      .tok_valid      (etx_tok_valid),
      .tok_ready      (etx_tok_ready),
      .tok            (etx_tok),
      .tok_ack_valid  (etx_tok_ack_valid),
      .tok_ack_src    (etx_tok_ack_src),
      .tok_ack_chan   (etx_tok_ack_chan),
      .sel_valid      (etx_sel_valid),
      .sel_sa         (etx_sel_sa),
      .ret_valid      (etx_ret_valid),
      .ret_sa         (etx_ret_sa),
      .key_rd_en      (etx_key_rd_en),
      .key_rd_addr    (etx_key_rd_addr),
      .key_rd_data    (etx_key_rd_data),
      .hpw_rd_en      (etx_hpw_rd_en),
      .hpw_rd_addr    (etx_hpw_rd_addr),
      .hpw_rd_data    (etx_hpw_rd_data),
      .rec_valid      (etx_rec_valid),
      .rec            (etx_rec),
      .drop_valid     (etx_drop_valid),
      .drop_rec       (etx_drop_rec),
      .sa_rd_addr     (etx_sa_rd_addr),
      .sa_rd_in_use   (etx_sa_rd_in_use),
      .sa_rd_next_pn  (etx_sa_rd_next_pn),
      .sa_rd_exhausted(etx_sa_rd_exhausted),
      .cfg_pn_thr32   (cfg_pn_thr32),
      .cfg_pn_thr64   (cfg_pn_thr64),
      .pn_evt_thr     (pn_evt_thr),
      .pn_evt_exh     (pn_evt_exh),
      .pn_evt_sa      (pn_evt_sa),
      .cut_evt        (etx_cut_evt)
  );

  orb_irx #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_CHAN(NUM_CHAN)
  ) u_irx (
      .clk            (clk),
      .rst            (rst),
      .init_busy      (init_busy),
      .chan_en        (chan_en),
      .s_irx_chan     (s_irx_chan),
      .m_irx_chan     (m_irx_chan),
      .s_irx_valid    (irx_s_valid),
      .s_irx_ready    (irx_s_ready),
      .s_irx_data     (s_irx_data),
      .s_irx_sop      (s_irx_sop),
      .s_irx_eop      (s_irx_eop),
      .s_irx_empty    (s_irx_empty),
      .s_irx_err      (s_irx_err),
      .m_irx_valid    (irx_m_valid),
      .m_irx_ready    (irx_m_ready),
      .m_irx_data     (m_irx_data),
      .m_irx_sop      (m_irx_sop),
      .m_irx_eop      (m_irx_eop),
      .m_irx_empty    (m_irx_empty),
      .m_irx_err      (m_irx_err),
      .tok_valid      (irx_tok_valid),
      .tok_ready      (irx_tok_ready),
      .tok            (irx_tok),
      .tok_ack_valid  (irx_tok_ack_valid),
      .tok_ack_src    (irx_tok_ack_src),
      .tok_ack_chan   (irx_tok_ack_chan),
      .sel_valid      (irx_sel_valid),
      .sel_sa         (irx_sel_sa),
      .ret_valid      (irx_ret_valid),
      .ret_sa         (irx_ret_sa),
      .key_rd_en      (irx_key_rd_en),
      .key_rd_addr    (irx_key_rd_addr),
      .key_rd_data    (irx_key_rd_data),
      .hpw_rd_en      (irx_hpw_rd_en),
      .hpw_rd_addr    (irx_hpw_rd_addr),
      .hpw_rd_data    (irx_hpw_rd_data),
      .rec_valid      (irx_rec_valid),
      .rec            (irx_rec),
      .rec_conf       (irx_rec_conf),
      .sa_rd_addr     (irx_sa_rd_addr),
      .sa_rd_in_use   (irx_sa_rd_in_use),
      .sa_rd_next_pn  (irx_sa_rd_next_pn),
      .sa_rd_lowest_pn(irx_sa_rd_lowest_pn)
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
      .chan_en          (chan_en),
      .etx_tok_ack_chan (etx_tok_ack_chan),
      .irx_tok_ack_chan (irx_tok_ack_chan),
      .etx_sel_valid    (etx_sel_valid),
      .etx_sel_sa       (etx_sel_sa),
      .etx_ret_valid    (etx_ret_valid),
      .etx_ret_sa       (etx_ret_sa),
      .etx_key_rd_en    (etx_key_rd_en),
      .etx_key_rd_addr  (etx_key_rd_addr),
      .etx_key_rd_data  (etx_key_rd_data),
      .etx_hpw_rd_en    (etx_hpw_rd_en),
      .etx_hpw_rd_addr  (etx_hpw_rd_addr),
      .etx_hpw_rd_data  (etx_hpw_rd_data),
      .etx_tok_valid    (ks_etx_tok_valid),
      .etx_tok_ready    (ks_etx_tok_ready),
      .etx_tok          (ks_etx_tok),
      .etx_tok_ack_valid(etx_tok_ack_valid),
      .etx_tok_ack_src  (etx_tok_ack_src),
      .etx_inst_valid   (etx_inst_valid),
      .etx_inst_ready   (etx_inst_ready),
      .etx_inst_op      (etx_inst_op),
      .etx_inst_slot    (etx_inst_slot),
      .etx_inst_k256    (etx_inst_k256),
      .etx_inst_key     (etx_inst_key),
      .etx_inst_salt    (etx_inst_salt),
      .etx_inst_ssci    (etx_inst_ssci),
      .etx_inst_pn      (etx_inst_pn),
      .etx_inst_pending (etx_inst_pending),
      .etx_inst_done    (etx_inst_done),
      .irx_sel_valid    (irx_sel_valid),
      .irx_sel_sa       (irx_sel_sa),
      .irx_ret_valid    (irx_ret_valid),
      .irx_ret_sa       (irx_ret_sa),
      .irx_key_rd_en    (irx_key_rd_en),
      .irx_key_rd_addr  (irx_key_rd_addr),
      .irx_key_rd_data  (irx_key_rd_data),
      .irx_hpw_rd_en    (irx_hpw_rd_en),
      .irx_hpw_rd_addr  (irx_hpw_rd_addr),
      .irx_hpw_rd_data  (irx_hpw_rd_data),
      .irx_tok_valid    (ks_irx_tok_valid),
      .irx_tok_ready    (ks_irx_tok_ready),
      .irx_tok          (ks_irx_tok),
      .irx_tok_ack_valid(irx_tok_ack_valid),
      .irx_tok_ack_src  (irx_tok_ack_src),
      .irx_inst_valid   (irx_inst_valid),
      .irx_inst_ready   (irx_inst_ready),
      .irx_inst_op      (irx_inst_op),
      .irx_inst_slot    (irx_inst_slot),
      .irx_inst_k256    (irx_inst_k256),
      .irx_inst_key     (irx_inst_key),
      .irx_inst_salt    (irx_inst_salt),
      .irx_inst_ssci    (irx_inst_ssci),
      .irx_inst_pn      (irx_inst_pn),
      .irx_inst_pending (irx_inst_pending),
      .irx_inst_done    (irx_inst_done),
      .q_sc             (q_sc),
      .q_sc_idle        (q_sc_idle)
  );

  orb_stats #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC)
  ) u_stats (
      .clk           (clk),
      .rst           (rst),
      .etx_rec_valid (etx_rec_valid),
      .etx_rec       (etx_rec),
      .etx_drop_valid(etx_drop_valid),
      .etx_drop_rec  (etx_drop_rec),
      .irx_rec_valid (irx_rec_valid),
      .irx_rec       (irx_rec),
      .irx_rec_conf  (irx_rec_conf),
      .st_rd_valid   (st_rd_valid),
      .st_rd_ready   (st_rd_ready),
      .st_rd_dir     (st_rd_dir),
      .st_rd_kind    (st_rd_kind),
      .st_rd_index   (st_rd_index),
      .st_rd_counter (st_rd_counter),
      .st_rsp_valid  (st_rsp_valid),
      .st_rsp_data   (st_rsp_data),
      .st_init_busy  (init_busy)
  );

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
      .chan_en            (chan_en),
      .irx_tok_ack_chan   (irx_tok_ack_chan),
      .init_busy          (init_busy),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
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
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .etx_tok_valid      (etx_tok_valid),
      .etx_tok_ready      (etx_tok_ready),
      .etx_tok            (etx_tok),
      .irx_tok_valid      (irx_tok_valid),
      .irx_tok_ready      (irx_tok_ready),
      .irx_tok            (irx_tok),
      .irx_tok_ack_valid  (irx_tok_ack_valid),
      .irx_tok_ack_src    (irx_tok_ack_src),
      .ks_etx_tok_valid   (ks_etx_tok_valid),
      .ks_etx_tok_ready   (ks_etx_tok_ready),
      .ks_etx_tok         (ks_etx_tok),
      .ks_irx_tok_valid   (ks_irx_tok_valid),
      .ks_irx_tok_ready   (ks_irx_tok_ready),
      .ks_irx_tok         (ks_irx_tok),
      .q_sc               (q_sc),
      .q_sc_idle          (q_sc_idle),
      .etx_inst_valid     (etx_inst_valid),
      .etx_inst_ready     (etx_inst_ready),
      .etx_inst_op        (etx_inst_op),
      .etx_inst_slot      (etx_inst_slot),
      .etx_inst_k256      (etx_inst_k256),
      .etx_inst_key       (etx_inst_key),
      .etx_inst_salt      (etx_inst_salt),
      .etx_inst_ssci      (etx_inst_ssci),
      .etx_inst_pn        (etx_inst_pn),
      .etx_inst_pending   (etx_inst_pending),
      .etx_inst_done      (etx_inst_done),
      .irx_inst_valid     (irx_inst_valid),
      .irx_inst_ready     (irx_inst_ready),
      .irx_inst_op        (irx_inst_op),
      .irx_inst_slot      (irx_inst_slot),
      .irx_inst_k256      (irx_inst_k256),
      .irx_inst_key       (irx_inst_key),
      .irx_inst_salt      (irx_inst_salt),
      .irx_inst_ssci      (irx_inst_ssci),
      .irx_inst_pn        (irx_inst_pn),
      .irx_inst_pending   (irx_inst_pending),
      .irx_inst_done      (irx_inst_done),
      .pn_evt_thr         (pn_evt_thr),
      .pn_evt_exh         (pn_evt_exh),
      .pn_evt_sa          (pn_evt_sa),
      .cfg_pn_thr32       (cfg_pn_thr32),
      .cfg_pn_thr64       (cfg_pn_thr64),
      .etx_sa_rd_addr     (etx_sa_rd_addr),
      .etx_sa_rd_in_use   (etx_sa_rd_in_use),
      .etx_sa_rd_next_pn  (etx_sa_rd_next_pn),
      .etx_sa_rd_exhausted(etx_sa_rd_exhausted),
      .irx_sa_rd_addr     (irx_sa_rd_addr),
      .irx_sa_rd_in_use   (irx_sa_rd_in_use),
      .irx_sa_rd_next_pn  (irx_sa_rd_next_pn),
      .irx_sa_rd_lowest_pn(irx_sa_rd_lowest_pn),
      .etx_cut_evt        (etx_cut_evt),
      .st_rd_valid        (st_rd_valid),
      .st_rd_ready        (st_rd_ready),
      .st_rd_dir          (st_rd_dir),
      .st_rd_kind         (st_rd_kind),
      .st_rd_index        (st_rd_index),
      .st_rd_counter      (st_rd_counter),
      .st_rsp_valid       (st_rsp_valid),
      .st_rsp_data        (st_rsp_data)
  );

endmodule
