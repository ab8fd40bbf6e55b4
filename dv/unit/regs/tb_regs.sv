// Register block testbench

`timescale 1ns / 1ps
`include "orb_macsec_defs.vh"

module tb_regs;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;
  parameter int NUM_RULE = 64;
  parameter int CUT_W = 32;
  parameter int NUM_CHAN = 1;
  parameter bit CHAN_EN = 0;
  // Channel cases against per-channel stubs instead of the register map model
  parameter bit CHAN_CASES = 0;

  localparam int NUM_TXSA = 4 * NUM_SECY;
  localparam int NUM_RXSA = 4 * NUM_RXSC;
  localparam int INIT_CYCLES = 37;
  localparam int WATCHDOG = CHAN_CASES ? 200000 : 400000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int RESPONSE_LIMIT = 4;

  // Access kinds of the model
  typedef enum int {
    K_NONE,
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_COMMIT,
    K_CMD
  } kind_e;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy = 1'b1;
  longint cycle = 0;
  int errors = 0;

  // AXI master side
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // Token consumers and key store stub
  logic etx_tok_valid;
  logic etx_tok_ready = CHAN_CASES;
  logic [`ORB_TOK_W-1:0] etx_tok;
  logic irx_tok_valid;
  logic irx_tok_ready = CHAN_CASES;
  logic [`ORB_TOK_W-1:0] irx_tok;
  logic irx_tok_ack_valid = 1'b0;
  logic irx_tok_ack_src = 1'b0;
  logic [1:0] irx_tok_ack_chan = 2'd0;
  logic ks_etx_tok_valid;
  wire [NUM_CHAN-1:0] ks_etx_credit;
  wire ks_etx_tok_ready = ks_etx_credit[0];
  logic [`ORB_TOK_W-1:0] ks_etx_tok;
  logic ks_irx_tok_valid;
  wire [NUM_CHAN-1:0] ks_irx_credit;
  wire ks_irx_tok_ready = ks_irx_credit[0];
  logic [`ORB_TOK_W-1:0] ks_irx_tok;
  logic [NUM_CHAN*`ORB_SC_W-1:0] q_sc;
  logic [NUM_CHAN-1:0] q_sc_idle;
  logic [NUM_CHAN-1:0] etx_pending_v;
  logic [NUM_CHAN-1:0] irx_pending_v;

  logic etx_inst_valid, irx_inst_valid;
  logic etx_inst_ready, irx_inst_ready;
  logic etx_inst_op, irx_inst_op;
  logic [`ORB_SA_W-1:0] etx_inst_slot, irx_inst_slot;
  logic etx_inst_k256, irx_inst_k256;
  logic [255:0] etx_inst_key, irx_inst_key;
  logic [95:0] etx_inst_salt, irx_inst_salt;
  logic [31:0] etx_inst_ssci, irx_inst_ssci;
  logic [63:0] etx_inst_pn, irx_inst_pn;
  logic etx_inst_busy, irx_inst_busy;
  logic etx_inst_done, irx_inst_done;

  logic [MAX_SOF-1:0] pn_evt_thr = '0;
  logic [MAX_SOF-1:0] pn_evt_exh = '0;
  logic [MAX_SOF*`ORB_SA_W-1:0] pn_evt_sa = '0;
  logic [31:0] cfg_pn_thr32;
  logic [63:0] cfg_pn_thr64;

  logic [`ORB_SA_W-1:0] etx_sa_rd_addr, irx_sa_rd_addr;
  logic etx_sa_rd_in_use = 1'b0;
  logic [63:0] etx_sa_rd_next_pn = '0;
  logic etx_sa_rd_exhausted = 1'b0;
  logic etx_cut_evt = 1'b0;
  logic irx_sa_rd_in_use = 1'b0;
  logic [63:0] irx_sa_rd_next_pn = '0;
  logic [63:0] irx_sa_rd_lowest_pn = '0;

  logic st_rd_valid;
  logic st_rd_ready = CHAN_CASES;
  logic st_rd_dir;
  logic [1:0] st_rd_kind;
  logic [`ORB_SA_W-1:0] st_rd_index;
  logic [3:0] st_rd_counter;
  logic st_rsp_valid = 1'b0;
  logic [63:0] st_rsp_data = '0;

  orb_regs #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_RULE(NUM_RULE),
      .CUT_W   (CUT_W),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .chan_en            (CHAN_EN),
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
      .etx_tok_ready      ({NUM_CHAN{etx_tok_ready}}),
      .etx_tok            (etx_tok),
      .irx_tok_valid      (irx_tok_valid),
      .irx_tok_ready      ({NUM_CHAN{irx_tok_ready}}),
      .irx_tok            (irx_tok),
      .irx_tok_ack_valid  (irx_tok_ack_valid),
      .irx_tok_ack_src    (irx_tok_ack_src),
      .irx_tok_ack_chan   (irx_tok_ack_chan),
      .ks_etx_tok_valid   (ks_etx_tok_valid),
      .ks_etx_tok_ready   (ks_etx_credit),
      .ks_etx_tok         (ks_etx_tok),
      .ks_irx_tok_valid   (ks_irx_tok_valid),
      .ks_irx_tok_ready   (ks_irx_credit),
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
      .etx_inst_pending   (etx_pending_v),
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
      .irx_inst_pending   (irx_pending_v),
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

  always #1.25 clk = ~clk;

  // Install engine stub states
  typedef enum int {
    KS_IDLE,
    KS_INVAL,
    KS_WORK,
    KS_VALID
  } ks_state_e;

  ks_state_e ks_state[2];

  // ---------------------------------------------------------------------------
  // Reference model, written from the register map

  kind_e kind_of[int];
  logic [31:0] mask_of[int];
  logic [31:0] value_of[int];
  logic [3:0] irq_enable_m;
  logic [1:0] done_m;
  logic [NUM_TXSA-1:0] thr_map_m;
  logic [NUM_TXSA-1:0] exh_map_m;
  logic [63:0] snap_next_m;
  logic [63:0] snap_low_m;
  logic [31:0] stat_hi_m;
  logic [1:0] inst_pending_m;
  logic [31:0] cut_m;
  int cut_events = 0;
  int cut_saturated_reads = 0;

  function automatic void map_reg(int address, kind_e kind, logic [31:0] mask);
    kind_of[address]  = kind;
    mask_of[address]  = mask;
    value_of[address] = '0;
  endfunction

  function automatic void model_reset();
    kind_of.delete();
    map_reg(`ORB_REG_ID, K_RO, '0);
    map_reg(`ORB_REG_BUILD, K_RO, '0);
    map_reg(`ORB_REG_STATUS, K_RO, '0);
    map_reg(`ORB_REG_CHAN, K_RO, '0);
    map_reg(`ORB_REG_IRQ_STATUS, K_W1C, 32'h3);
    map_reg(`ORB_REG_IRQ_ENABLE, K_RW, 32'hF);
    map_reg(`ORB_REG_IRQ_CAUSE, K_RO, '0);
    map_reg(`ORB_REG_TX_PN_THR32, K_RW, '1);
    map_reg(`ORB_REG_TX_PN_THR64_LO, K_RW, '1);
    map_reg(`ORB_REG_TX_PN_THR64_HI, K_RW, '1);
    map_reg(`ORB_REG_ETX_CUT_FRAMES, K_RO, '0);
    for (int w = 0; w < 8; w++) begin
      map_reg(`ORB_REG_TX_PN_THR_MAP + 4 * w, K_W1C, '1);
      map_reg(`ORB_REG_TX_PN_EXH_MAP + 4 * w, K_W1C, '1);
    end
    map_reg(`ORB_REG_COMMIT, K_COMMIT, '0);
    map_reg(`ORB_REG_PORT_ETX_DEFAULT, K_RW, 32'h3F03);
    map_reg(`ORB_REG_PORT_IRX_SECY, K_RW, 32'h3F);
    map_reg(`ORB_REG_PORT_IMPLICIT_SCI_LO, K_RW, '1);
    map_reg(`ORB_REG_PORT_IMPLICIT_SCI_HI, K_RW, '1);
    map_reg(`ORB_REG_SECY_CTRL, K_RW, 32'hFFF);
    map_reg(`ORB_REG_SECY_WINDOW, K_RW, '1);
    map_reg(`ORB_REG_SECY_SCI_LO, K_RW, '1);
    map_reg(`ORB_REG_SECY_SCI_HI, K_RW, '1);
    map_reg(`ORB_REG_TXSC_AN, K_RW, 32'h3);
    map_reg(`ORB_REG_RXSA_LOWPN_LO, K_RW, '1);
    map_reg(`ORB_REG_RXSA_LOWPN_HI, K_RW, '1);
    map_reg(`ORB_REG_RXSC_CTRL, K_RW, 32'h3F01);
    map_reg(`ORB_REG_RXSC_SCI_LO, K_RW, '1);
    map_reg(`ORB_REG_RXSC_SCI_HI, K_RW, '1);
    map_reg(`ORB_REG_RULE_CTRL, K_RW, 32'h33F07);
    map_reg(`ORB_REG_RULE_DA_LO, K_RW, '1);
    map_reg(`ORB_REG_RULE_DA_HI, K_RW, 32'hFFFF);
    map_reg(`ORB_REG_RULE_DA_MASK_LO, K_RW, '1);
    map_reg(`ORB_REG_RULE_DA_MASK_HI, K_RW, 32'hFFFF);
    map_reg(`ORB_REG_RULE_SA_LO, K_RW, '1);
    map_reg(`ORB_REG_RULE_SA_HI, K_RW, 32'hFFFF);
    map_reg(`ORB_REG_RULE_SA_MASK_LO, K_RW, '1);
    map_reg(`ORB_REG_RULE_SA_MASK_HI, K_RW, 32'hFFFF);
    map_reg(`ORB_REG_RULE_ETYPE, K_RW, '1);
    map_reg(`ORB_REG_RULE_VLAN, K_RW, 32'h7FFF7FFF);
    for (int d = 0; d < 2; d++) begin
      int base = d ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
      for (int k = 0; k < 8; k++) map_reg(base + `ORB_INST_KEY0 + 4 * k, K_WO, '1);
      for (int k = 0; k < 3; k++) map_reg(base + `ORB_INST_SALT0 + 4 * k, K_RW, '1);
      map_reg(base + `ORB_INST_SSCI, K_RW, '1);
      map_reg(base + `ORB_INST_PN_LO, K_RW, '1);
      map_reg(base + `ORB_INST_PN_HI, K_RW, '1);
      map_reg(base + `ORB_INST_CMD, K_CMD, '0);
      map_reg(base + `ORB_INST_STATUS, K_RO, '0);
    end
    map_reg(`ORB_REG_SA_SEL, K_RW, 32'h800001FF);
    map_reg(`ORB_REG_SA_STATE, K_RO, '0);
    map_reg(`ORB_REG_SA_NEXTPN_LO, K_RO, '0);
    map_reg(`ORB_REG_SA_NEXTPN_HI, K_RO, '0);
    map_reg(`ORB_REG_SA_LOWPN_LO, K_RO, '0);
    map_reg(`ORB_REG_SA_LOWPN_HI, K_RO, '0);
    map_reg(`ORB_REG_STAT_SEL, K_RW, 32'hB1FF000F);
    map_reg(`ORB_REG_STAT_LO, K_RO, '0);
    map_reg(`ORB_REG_STAT_HI, K_RO, '0);
    done_m = '0;
    thr_map_m = '0;
    exh_map_m = '0;
    snap_next_m = '0;
    snap_low_m = '0;
    stat_hi_m = '0;
    inst_pending_m = '0;
    cut_m = '0;
  endfunction

  function automatic logic [31:0] reg_value(int address);
    return value_of.exists(address) ? value_of[address] : 32'd0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [3:0] irq_status_m();
    return {|exh_map_m, |thr_map_m, done_m};
  endfunction

  function automatic logic [31:0] map_word(logic [NUM_TXSA-1:0] map, int word);
    logic [255:0] wide = '0;
    wide[NUM_TXSA-1:0] = map;
    return wide[32*word+:32];
  endfunction

  function automatic bit stat_sel_valid(logic [31:0] sel);
    int counter = sel[`ORB_STAT_SEL_COUNTER];
    int index = sel[`ORB_STAT_SEL_INDEX];
    bit ingress = sel[`ORB_STAT_SEL_DIR];
    case (sel[`ORB_STAT_SEL_KIND])
      `ORB_KIND_SECY:
      return index < NUM_SECY && counter < (ingress ? `ORB_IRX_SECY_CNT : `ORB_ETX_SECY_CNT);
      `ORB_KIND_SC:
      return index < (ingress ? NUM_RXSC : NUM_SECY) &&
          counter < (ingress ? `ORB_IRX_SC_CNT : `ORB_ETX_SC_CNT);
      `ORB_KIND_SA:
      return index < (ingress ? NUM_RXSA : NUM_TXSA) &&
          counter < (ingress ? `ORB_IRX_SA_CNT : `ORB_ETX_SA_CNT);
      default: return 0;
    endcase
  endfunction

  // Expected read data of a plain register, taken at the accepting cycle
  function automatic void expect_read(int address, output logic [31:0] data,
                                      output logic [1:0] resp);
    int base;
    data = '0;
    resp = OKAY;
    if (!kind_of.exists(address)) begin
      resp = SLVERR;
      return;
    end
    case (address)
      `ORB_REG_ID: data = `ORB_ID_VALUE;
      `ORB_REG_BUILD:
      data = NUM_SEG | (MAX_SOF << 4) | (NUM_SECY << 8) | (NUM_RXSC << 16) | (NUM_RULE << 24);
      `ORB_REG_STATUS: data = 32'd1;
      `ORB_REG_CHAN: data = NUM_CHAN;
      `ORB_REG_IRQ_STATUS: data = {28'd0, irq_status_m()};
      `ORB_REG_IRQ_CAUSE: data = {28'd0, irq_status_m() & value_of[`ORB_REG_IRQ_ENABLE][3:0]};
      `ORB_REG_SA_NEXTPN_LO: data = snap_next_m[31:0];
      `ORB_REG_SA_NEXTPN_HI: data = snap_next_m[63:32];
      `ORB_REG_SA_LOWPN_LO: data = snap_low_m[31:0];
      `ORB_REG_SA_LOWPN_HI: data = snap_low_m[63:32];
      `ORB_REG_STAT_HI: data = stat_hi_m;
      `ORB_REG_ETX_CUT_FRAMES: data = cut_m;
      `ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS:
      // BUSY only, because PENDING reads 0 with the mode off
      data = (inst_pending_m[0] || ks_state[0] != KS_IDLE) ? 32'h1 : 32'h0;
      `ORB_REG_IRX_INSTALL_BASE + `ORB_INST_STATUS:
      // BUSY only, because PENDING reads 0 with the mode off
      data = (inst_pending_m[1] || ks_state[1] != KS_IDLE) ? 32'h1 : 32'h0;
      default: begin
        if (address >= `ORB_REG_TX_PN_THR_MAP && address < `ORB_REG_TX_PN_THR_MAP + 32) begin
          data = map_word(thr_map_m, (address - `ORB_REG_TX_PN_THR_MAP) / 4);
        end else if (address >= `ORB_REG_TX_PN_EXH_MAP && address < `ORB_REG_TX_PN_EXH_MAP + 32) begin
          data = map_word(exh_map_m, (address - `ORB_REG_TX_PN_EXH_MAP) / 4);
        end else if (kind_of[address] == K_RW) begin
          data = value_of[address];
        end
      end
    endcase
  endfunction

  // Expected commit token, built from the staged values
  function automatic logic [`ORB_TOK_W-1:0] expect_token(int op, int index);
    logic [`ORB_TOK_W-1:0] tok = '0;
    logic [`ORB_TOK_DATA_W-1:0] data = '0;
    logic [31:0] rule_ctrl = reg_value(`ORB_REG_RULE_CTRL);
    logic [31:0] vlan = reg_value(`ORB_REG_RULE_VLAN);
    logic [31:0] etype = reg_value(`ORB_REG_RULE_ETYPE);
    tok[`ORB_T_VALID] = 1'b1;
    tok[`ORB_T_OP] = op[3:0];
    tok[`ORB_T_SRC] = `ORB_TOK_SRC_REGS;
    tok[`ORB_T_INDEX] = index[8:0];
    case (op)
      `ORB_TOK_RULE: begin
        data[`ORB_R_VALID] = rule_ctrl[0];
        data[`ORB_R_ACTION] = rule_ctrl[2:1];
        data[`ORB_R_SECY] = rule_ctrl[13:8];
        data[`ORB_R_DA] = {reg_value(`ORB_REG_RULE_DA_HI) [15:0], reg_value(`ORB_REG_RULE_DA_LO)};
        data[`ORB_R_DA_MASK] = {
          reg_value(`ORB_REG_RULE_DA_MASK_HI) [15:0], reg_value(`ORB_REG_RULE_DA_MASK_LO)
        };
        data[`ORB_R_SA] = {reg_value(`ORB_REG_RULE_SA_HI) [15:0], reg_value(`ORB_REG_RULE_SA_LO)};
        data[`ORB_R_SA_MASK] = {
          reg_value(`ORB_REG_RULE_SA_MASK_HI) [15:0], reg_value(`ORB_REG_RULE_SA_MASK_LO)
        };
        data[`ORB_R_ETYPE] = etype[15:0];
        data[`ORB_R_ETYPE_MASK] = etype[31:16];
        data[`ORB_R_VID] = vlan[11:0];
        data[`ORB_R_PCP] = vlan[14:12];
        data[`ORB_R_VID_MASK] = vlan[27:16];
        data[`ORB_R_PCP_MASK] = vlan[30:28];
        data[`ORB_R_TAGGED] = rule_ctrl[16];
        data[`ORB_R_TAGGED_MASK] = rule_ctrl[17];
      end
      `ORB_TOK_SECY: begin
        data[11:0] = reg_value(`ORB_REG_SECY_CTRL) [11:0];
        data[`ORB_P_WINDOW] = reg_value(`ORB_REG_SECY_WINDOW);
        data[`ORB_P_SCI] = {reg_value(`ORB_REG_SECY_SCI_HI), reg_value(`ORB_REG_SECY_SCI_LO)};
      end
      `ORB_TOK_TXSC_AN: data[1:0] = reg_value(`ORB_REG_TXSC_AN) [1:0];
      `ORB_TOK_LOWPN:
      data[63:0] = {reg_value(`ORB_REG_RXSA_LOWPN_HI), reg_value(`ORB_REG_RXSA_LOWPN_LO)};
      `ORB_TOK_RXSC: begin
        data[`ORB_C_VALID] = reg_value(`ORB_REG_RXSC_CTRL) [0];
        data[`ORB_C_SECY]  = reg_value(`ORB_REG_RXSC_CTRL) [13:8];
        data[`ORB_C_SCI]   = {reg_value(`ORB_REG_RXSC_SCI_HI), reg_value(`ORB_REG_RXSC_SCI_LO)};
      end
      `ORB_TOK_PORT: begin
        data[`ORB_PT_ETX_ACTION] = reg_value(`ORB_REG_PORT_ETX_DEFAULT) [1:0];
        data[`ORB_PT_ETX_SECY] = reg_value(`ORB_REG_PORT_ETX_DEFAULT) [13:8];
        data[`ORB_PT_IRX_SECY] = reg_value(`ORB_REG_PORT_IRX_SECY) [5:0];
        data[`ORB_PT_IMPLICIT_SCI] = {
          reg_value(`ORB_REG_PORT_IMPLICIT_SCI_HI), reg_value(`ORB_REG_PORT_IMPLICIT_SCI_LO)
        };
      end
      default: ;
    endcase
    tok[`ORB_T_DATA] = data;
    return tok;
  endfunction

  function automatic int commit_limit(int op);
    case (op)
      `ORB_TOK_RULE: return NUM_RULE;
      `ORB_TOK_SECY, `ORB_TOK_TXSC_AN: return NUM_SECY;
      `ORB_TOK_LOWPN: return NUM_RXSA;
      `ORB_TOK_RXSC: return NUM_RXSC;
      `ORB_TOK_PORT: return 512;
      default: return 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stubs of the token consumers, key store and statistics

  int ks_work[2];
  logic [`ORB_SA_W-1:0] ks_slot[2];
  logic ks_disable[2];
  int etx_ready_pct = 100;
  int irx_ready_pct = 100;
  int ack_delay_max = 4;
  int drain_max = 0;
  int stat_ready_pct = 100;
  int cut_pct = 0;
  longint ack_due = -1;
  longint drain_until = 0;
  logic [63:0] counter_m[longint];
  longint stat_due = -1;
  logic [63:0] stat_value;

  function automatic longint counter_key(logic dir, logic [1:0] kind, logic [8:0] index,
                                         logic [3:0] counter);
    return {dir, kind, index, counter};
  endfunction

  task automatic stub_cycle();
    if (rst) begin
      ks_state[0] <= KS_IDLE;
      ks_state[1] <= KS_IDLE;
    end else begin
      for (int d = 0; d < 2; d++) begin
        logic valid;
        logic ready;
        valid = d ? irx_inst_valid : etx_inst_valid;
        ready = d ? ks_irx_tok_ready : ks_etx_tok_ready;
        case (ks_state[d])
          KS_IDLE:
          if (valid) begin
            ks_state[d] <= KS_INVAL;
            ks_slot[d] <= d ? irx_inst_slot : etx_inst_slot;
            ks_disable[d] <= d ? irx_inst_op : etx_inst_op;
          end
          KS_INVAL:
          if (ready) begin
            ks_state[d] <= ks_disable[d] ? KS_VALID : KS_WORK;
            ks_work[d]  <= $urandom_range(2, 60);
          end
          KS_WORK: begin
            ks_work[d] <= ks_work[d] - 1;
            if (ks_work[d] <= 1) ks_state[d] <= KS_VALID;
          end
          default: if (ready) ks_state[d] <= KS_IDLE;
        endcase
      end
    end
  endtask

  logic sa_in_use_m[2][512];
  logic sa_exh_m[512];
  logic [63:0] sa_next_m[2][512];
  logic [63:0] sa_low_m[2][512];

  // ---------------------------------------------------------------------------
  // Channel cases: token channels, receive SC commits and held writes

  // Channel of a table entry, from the partition of the tables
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

  typedef struct {
    longint at;
    logic [`ORB_TOK_W-1:0] tok;
  } seen_t;
  seen_t etx_seen[$];
  seen_t irx_seen[$];

  // Per-channel key store stub state
  int hold_cycles[2][NUM_CHAN];
  bit ks_busy[2][NUM_CHAN];
  longint ks_until[2][NUM_CHAN];
  bit ks_offer[2];
  bit ks_offer_valid[2];
  int ks_offer_chan[2];
  int ks_installs[2][NUM_CHAN];

  // Selection stage and drain stub state
  longint chan_ack_due[NUM_CHAN];
  bit ack_hold[NUM_CHAN];
  bit sc_drained[NUM_CHAN];

  // Receive SC commit in flight per channel
  logic [`ORB_RXSC_W-1:0] staged_rxsc;
  logic [`ORB_RXSC_W-1:0] rxsc_expect[NUM_CHAN];
  int rxsc_sc[NUM_CHAN];
  longint sc_token_at;

  if (!CHAN_CASES) begin : model_stubs
    // Key store tokens of the install stub
    always_comb begin
      for (int d = 0; d < 2; d++) begin
        logic [`ORB_TOK_W-1:0] tok;
        tok = '0;
        tok[`ORB_T_VALID] = 1'b1;
        tok[`ORB_T_OP] = ks_state[d] == KS_INVAL ? `ORB_TOK_SA_INVAL : `ORB_TOK_SA_VALID;
        tok[`ORB_T_ACK] = ks_state[d] == KS_INVAL;
        tok[`ORB_T_SRC] = `ORB_TOK_SRC_KEYS;
        tok[`ORB_T_INDEX] = ks_slot[d];
        if (d == 0) ks_etx_tok = tok;
        else ks_irx_tok = tok;
      end
    end

    assign ks_etx_tok_valid = ks_state[0] == KS_INVAL || ks_state[0] == KS_VALID;
    assign ks_irx_tok_valid = ks_state[1] == KS_INVAL || ks_state[1] == KS_VALID;
    assign etx_inst_ready = ks_state[0] == KS_INVAL && ks_etx_tok_ready;
    assign irx_inst_ready = ks_state[1] == KS_INVAL && ks_irx_tok_ready;
    assign etx_inst_busy = ks_state[0] != KS_IDLE;
    assign irx_inst_busy = ks_state[1] != KS_IDLE;
    assign etx_inst_done = ks_state[0] == KS_VALID && ks_etx_tok_ready;
    assign irx_inst_done = ks_state[1] == KS_VALID && ks_irx_tok_ready;
    assign q_sc_idle = {NUM_CHAN{cycle >= drain_until}};

    // The base mode puts every command in channel 0
    assign etx_pending_v = NUM_CHAN'(etx_inst_busy);
    assign irx_pending_v = NUM_CHAN'(irx_inst_busy);

    always @(posedge clk) stub_cycle();

    // Drive consumer readiness, acknowledgements and counter reads
    always @(negedge clk) begin
      etx_tok_ready <= $urandom_range(99, 0) < etx_ready_pct;
      irx_tok_ready <= $urandom_range(99, 0) < irx_ready_pct;
      st_rd_ready <= $urandom_range(99, 0) < stat_ready_pct;
      etx_cut_evt <= !rst && $urandom_range(99, 0) < cut_pct;
      irx_tok_ack_valid <= ack_due == cycle;
      irx_tok_ack_src <= `ORB_TOK_SRC_REGS;
      st_rsp_valid <= stat_due == cycle;
      st_rsp_data <= stat_due == cycle ? stat_value : $urandom();
    end

    // Answer SA state reads one cycle after the address
    always @(posedge clk) begin
      etx_sa_rd_in_use <= sa_in_use_m[0][etx_sa_rd_addr];
      etx_sa_rd_next_pn <= sa_next_m[0][etx_sa_rd_addr];
      etx_sa_rd_exhausted <= sa_exh_m[etx_sa_rd_addr];
      irx_sa_rd_in_use <= sa_in_use_m[1][irx_sa_rd_addr];
      irx_sa_rd_next_pn <= sa_next_m[1][irx_sa_rd_addr];
      irx_sa_rd_lowest_pn <= sa_low_m[1][irx_sa_rd_addr];
    end

  end else begin : channel_stubs
    logic inst_valid[2];
    logic [`ORB_SA_W-1:0] inst_slot[2];
    logic inst_ready[2];
    logic [NUM_CHAN-1:0] inst_pending[2];
    logic inst_done[2];
    logic ks_tok_valid[2];
    logic ks_tok_ready[2];
    logic [`ORB_TOK_W-1:0] ks_tok[2];

    assign inst_valid[0] = etx_inst_valid;
    assign inst_valid[1] = irx_inst_valid;
    assign inst_slot[0] = etx_inst_slot;
    assign inst_slot[1] = irx_inst_slot;
    assign ks_tok_ready[0] = ks_etx_tok_ready;
    assign ks_tok_ready[1] = ks_irx_tok_ready;
    assign etx_inst_ready = inst_ready[0];
    assign irx_inst_ready = inst_ready[1];
    assign etx_pending_v = inst_pending[0];
    assign irx_pending_v = inst_pending[1];
    assign etx_inst_done = inst_done[0];
    assign irx_inst_done = inst_done[1];
    assign ks_etx_tok_valid = ks_tok_valid[0];
    assign ks_irx_tok_valid = ks_tok_valid[1];
    assign ks_etx_tok = ks_tok[0];
    assign ks_irx_tok = ks_tok[1];

    // Queue every register token for the checks
    always @(posedge clk) begin
      if (!rst) begin
        if (etx_tok_valid && etx_tok_ready && etx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS)
          etx_seen.push_back('{cycle, etx_tok});
        if (irx_tok_valid && irx_tok_ready && irx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS)
          irx_seen.push_back('{cycle, irx_tok});
      end
    end

    // Key store stub with one command per channel, each held for hold_cycles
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
              ks_busy[d][ks_offer_chan[d]]  <= 1'b1;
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

    // Acknowledge stop tokens in channel order and drain SCs when told
    always @(negedge clk) begin
      int due;
      due = -1;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (due < 0 && !ack_hold[c] && chan_ack_due[c] >= 0 && chan_ack_due[c] <= cycle) due = c;
      end
      irx_tok_ack_valid <= (due >= 0) || ($urandom_range(19, 0) == 0);
      irx_tok_ack_src   <= (due >= 0) ? `ORB_TOK_SRC_REGS : `ORB_TOK_SRC_KEYS;
      irx_tok_ack_chan  <= (due >= 0) ? 2'(due) : 2'($urandom());
      if (due >= 0) chan_ack_due[due] = -1;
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
        chan_ack_due[c] <= cycle + 3 + $urandom_range(10, 0);
      end
    end

    // Statistics reads answer at once with zero
    always @(*) st_rsp_valid = st_rd_valid;
  end

  // ---------------------------------------------------------------------------
  // Cycle monitor: applies the model and checks every handshake

  typedef struct {
    int address;
    bit is_commit;
    bit is_cmd;
    bit is_rxsc;
    int op;
    int dir;
    logic [1:0] resp;
    logic [`ORB_TOK_W-1:0] tok;
    longint accept_cycle;
    longint take_cycle;
    longint ack_cycle;
    longint idle_cycle;
    bit off_seen;
  } write_t;

  write_t wr_open;
  bit wr_busy = 0;
  bit b_seen = 0;
  bit rd_busy = 0;
  bit rd_stat = 0;
  logic [31:0] rd_expect;
  logic [1:0] rd_expect_resp;
  int rd_address;
  int commits_checked = 0;
  int installs_checked = 0;
  int ks_tokens_passed = 0;
  int reads_checked = 0;
  int writes_checked = 0;
  logic [31:0] last_rdata;
  logic [1:0] last_rresp;
  logic [1:0] last_bresp;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL");
      $finish;
    end
  endtask

  function automatic logic [255:0] staged_key(int dir);
    logic [255:0] key;
    int base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    for (int k = 0; k < 8; k++) key[255-32*k-:32] = reg_value(base + `ORB_INST_KEY0 + 4 * k);
    return key;
  endfunction

  task automatic monitor_cycle();
    if (rst) begin
      wr_busy = 0;
      rd_busy = 0;
      model_reset();
    end else begin
      logic [NUM_TXSA-1:0] thr_set = '0;
      logic [NUM_TXSA-1:0] exh_set = '0;
      logic [NUM_TXSA-1:0] thr_clear = '0;
      logic [NUM_TXSA-1:0] exh_clear = '0;
      logic [1:0] done_clear = '0;
      bit etx_regs = etx_tok_valid && etx_tok_ready && !ks_etx_tok_valid;
      bit irx_regs = irx_tok_valid && irx_tok_ready && !ks_irx_tok_valid;

      // Irq follows the cause
      if (irq !== |(irq_status_m() & value_of[`ORB_REG_IRQ_ENABLE][3:0])) begin
        fail($sformatf(
             "irq %0b with status %b enable %b",
             irq,
             irq_status_m(),
             value_of[`ORB_REG_IRQ_ENABLE][3:0]
             ));
      end
      if (cfg_pn_thr32 !== value_of[`ORB_REG_TX_PN_THR32] ||
          cfg_pn_thr64 !== {value_of[`ORB_REG_TX_PN_THR64_HI], value_of[`ORB_REG_TX_PN_THR64_LO]}) begin
        fail("threshold outputs differ from the registers");
      end

      // Read accepted: expectation from the state before this edge
      if (s_axil_arvalid && s_axil_arready) begin
        if (rd_busy) fail("read accepted while one is outstanding");
        rd_busy = 1;
        rd_stat = 0;
        rd_address = {s_axil_araddr[15:2], 2'b00};
        expect_read(rd_address, rd_expect, rd_expect_resp);
        if (rd_address == `ORB_REG_SA_STATE) begin
          logic [31:0] sel = value_of[`ORB_REG_SA_SEL];
          int dir = sel[31];
          int index = sel[8:0];
          bit ok = index < (dir ? NUM_RXSA : NUM_TXSA);
          rd_expect   = {30'd0, ok && dir == 0 && sa_exh_m[index], ok && sa_in_use_m[dir][index]};
          snap_next_m = ok ? sa_next_m[dir][index] : 64'd0;
          snap_low_m  = ok && dir ? sa_low_m[dir][index] : 64'd0;
        end
        if (rd_address == `ORB_REG_ETX_CUT_FRAMES) begin
          if (cut_m == 32'((64'd1 << CUT_W) - 1)) cut_saturated_reads++;
          cut_m = '0;
        end
        if (rd_address == `ORB_REG_STAT_LO) begin
          if (stat_sel_valid(value_of[`ORB_REG_STAT_SEL])) begin
            rd_stat = 1;
          end else begin
            rd_expect_resp = SLVERR;
            stat_hi_m = '0;
          end
        end
      end

      // Counter read handshake: the stub returns and clears the counter
      if (st_rd_valid && st_rd_ready) begin
        logic [31:0] sel = value_of[`ORB_REG_STAT_SEL];
        longint key = counter_key(st_rd_dir, st_rd_kind, st_rd_index, st_rd_counter);
        if (!rd_stat) fail("counter read without a STAT_LO read");
        if ({st_rd_dir, st_rd_kind, st_rd_index, st_rd_counter} !==
            {sel[31], sel[29:28], sel[24:16], sel[3:0]}) begin
          fail("counter read selection differs from STAT_SEL");
        end
        stat_value = counter_m.exists(key) ? counter_m[key] : 64'd0;
        counter_m[key] = 64'd0;
        stat_due = cycle + $urandom_range(1, 8);
        rd_expect = stat_value[31:0];
        stat_hi_m = stat_value[63:32];
        rd_stat = 0;
      end

      // Read response
      if (s_axil_rvalid && s_axil_rready) begin
        if (!rd_busy) fail("read response without a read");
        reads_checked++;
        if (s_axil_rdata !== rd_expect || s_axil_rresp !== rd_expect_resp) begin
          fail($sformatf(
               "read 0x%04x gave %08x/%0d, model %08x/%0d",
               rd_address,
               s_axil_rdata,
               s_axil_rresp,
               rd_expect,
               rd_expect_resp
               ));
        end
        last_rdata = s_axil_rdata;
        last_rresp = s_axil_rresp;
        rd_busy = 0;
      end

      // Write accepted
      if (s_axil_awvalid && s_axil_awready) begin
        int address = {s_axil_awaddr[15:2], 2'b00};
        kind_e kind = kind_of.exists(address) ? kind_of[address] : K_NONE;
        logic [31:0] bytes = strobe_mask(s_axil_wstrb);
        if (wr_busy) fail("write accepted while one is outstanding");
        if (!s_axil_wvalid || !s_axil_wready) fail("address accepted without data");
        wr_busy = 1;
        b_seen = 0;
        wr_open = '{default: 0};
        wr_open.address = address;
        wr_open.accept_cycle = cycle;
        wr_open.resp = OKAY;
        case (kind)
          K_NONE:  wr_open.resp = SLVERR;
          K_RW, K_WO: begin
            value_of[address] = (value_of[address] & ~(bytes & mask_of[address])) |
                (s_axil_wdata & bytes & mask_of[address]);
          end
          K_W1C: begin
            logic [31:0] clear = s_axil_wdata & bytes;
            if (address == `ORB_REG_IRQ_STATUS) done_clear = clear[1:0];
            else if (address < `ORB_REG_TX_PN_EXH_MAP) begin
              for (int b = 0; b < 32; b++) begin
                int bit_index = 32 * ((address - `ORB_REG_TX_PN_THR_MAP) / 4) + b;
                if (bit_index < NUM_TXSA) thr_clear[bit_index] = clear[b];
              end
            end else begin
              for (int b = 0; b < 32; b++) begin
                int bit_index = 32 * ((address - `ORB_REG_TX_PN_EXH_MAP) / 4) + b;
                if (bit_index < NUM_TXSA) exh_clear[bit_index] = clear[b];
              end
            end
          end
          K_COMMIT: begin
            int op = s_axil_wdata[`ORB_COMMIT_OP];
            int index = s_axil_wdata[`ORB_COMMIT_INDEX];
            if (s_axil_wstrb != 4'hF || index >= commit_limit(op)) begin
              wr_open.resp = SLVERR;
            end else begin
              wr_open.is_commit = 1;
              wr_open.op = op;
              wr_open.is_rxsc = op == `ORB_TOK_RXSC;
              wr_open.tok = expect_token(op, index);
            end
          end
          K_CMD: begin
            int dir = address >= `ORB_REG_IRX_INSTALL_BASE;
            int slot = s_axil_wdata[`ORB_INST_CMD_SLOT];
            if (s_axil_wstrb != 4'hF || slot >= (dir ? NUM_RXSA : NUM_TXSA)) begin
              wr_open.resp = SLVERR;
            end else begin
              wr_open.is_cmd = 1;
              wr_open.dir = dir;
              wr_open.op = s_axil_wdata[`ORB_INST_CMD_OP];
              wr_open.tok = '0;
              wr_open.tok[`ORB_SA_W+1:0] = {
                s_axil_wdata[`ORB_INST_CMD_OP], s_axil_wdata[`ORB_INST_CMD_K256], slot[8:0]
              };
              inst_pending_m[dir] = 1'b1;
            end
          end
          default: ;
        endcase

        // The stop token of a receive SC commit enters in this cycle
        if (wr_open.is_rxsc) begin
          logic [`ORB_TOK_W-1:0] off = '0;
          off[`ORB_T_VALID] = 1'b1;
          off[`ORB_T_OP] = `ORB_TOK_RXSC_OFF;
          off[`ORB_T_ACK] = 1'b1;
          off[`ORB_T_SRC] = `ORB_TOK_SRC_REGS;
          off[`ORB_T_INDEX] = s_axil_wdata[`ORB_COMMIT_INDEX];
          if (!irx_regs || irx_tok !== off) fail("receive SC stop token not sent at acceptance");
          else wr_open.off_seen = 1;
          irx_regs = 0;
          ack_due = cycle + $urandom_range(2, ack_delay_max + 2);
          drain_until = cycle + $urandom_range(0, drain_max);
          wr_open.ack_cycle = ack_due;
          wr_open.idle_cycle = drain_until > ack_due ? drain_until : ack_due;
        end
      end

      // Key store tokens pass through unchanged
      if (ks_etx_tok_valid && etx_tok_ready) begin
        if (etx_tok !== ks_etx_tok || !etx_tok_valid) fail("egress key store token altered");
        ks_tokens_passed++;
      end
      if (ks_irx_tok_valid && irx_tok_ready) begin
        if (irx_tok !== ks_irx_tok || !irx_tok_valid) fail("ingress key store token altered");
        ks_tokens_passed++;
      end

      // Register tokens
      if (etx_regs || irx_regs) begin
        int op = (etx_regs ? etx_tok[`ORB_T_OP] : irx_tok[`ORB_T_OP]);
        bit both = wr_open.op == `ORB_TOK_SECY || wr_open.op == `ORB_TOK_PORT;
        bit to_etx = wr_open.op inside {`ORB_TOK_RULE, `ORB_TOK_TXSC_AN} || both;
        bit to_irx = wr_open.op inside {`ORB_TOK_LOWPN, `ORB_TOK_RXSC} || both;
        if (!wr_busy || !wr_open.is_commit || wr_open.take_cycle != 0) begin
          fail($sformatf("unexpected register token op %0d", op));
        end else begin
          if (etx_regs != to_etx || irx_regs != to_irx) begin
            fail($sformatf("commit op %0d entered etx %0b irx %0b", wr_open.op, etx_regs, irx_regs
                 ));
          end
          if (etx_regs && etx_tok !== wr_open.tok) fail("egress commit token differs from model");
          if (irx_regs && irx_tok !== wr_open.tok) fail("ingress commit token differs from model");
          if (wr_open.is_rxsc && (cycle <= wr_open.ack_cycle || cycle < wr_open.idle_cycle)) begin
            fail("receive SC token before its acknowledgement and drain");
          end
          if (wr_open.is_rxsc && q_sc[`ORB_SC_W-1:0] !== wr_open.tok[`ORB_T_INDEX+0][6:0]) begin
            fail("drain query names another SC");
          end
          if (!s_axil_bvalid || b_seen) fail("commit response not given in the token's cycle");
          wr_open.take_cycle = cycle;
          commits_checked++;
        end
      end

      // Install command taken
      for (int d = 0; d < 2; d++) begin
        logic valid = d ? irx_inst_valid : etx_inst_valid;
        logic ready = d ? irx_inst_ready : etx_inst_ready;
        if (valid && ready) begin
          int base = d ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
          logic [255:0] key = staged_key(d);
          logic [`ORB_SA_W+1:0] cmd = d ? {irx_inst_op, irx_inst_k256, irx_inst_slot} :
              {etx_inst_op, etx_inst_k256, etx_inst_slot};
          logic [255:0] got_key = d ? irx_inst_key : etx_inst_key;
          logic [95:0] salt = {
            reg_value(base + `ORB_INST_SALT0),
            reg_value(base + `ORB_INST_SALT0 + 4),
            reg_value(base + `ORB_INST_SALT0 + 8)
          };
          logic [63:0] pn = {reg_value(base + `ORB_INST_PN_HI), reg_value(base + `ORB_INST_PN_LO)};
          if (!wr_busy || !wr_open.is_cmd || wr_open.dir != d || wr_open.take_cycle != 0) begin
            fail("unexpected install command");
          end else begin
            if (cmd !== wr_open.tok[`ORB_SA_W+1:0]) fail("install command fields differ");
            if (got_key[255:128] !== key[255:128] || (cmd[`ORB_SA_W] && got_key[127:0] !== key[127:0]))
              fail("install key differs from the staged words");
            if ((d ? irx_inst_salt : etx_inst_salt) !== salt) fail("install salt differs");
            if ((d ? irx_inst_ssci : etx_inst_ssci) !== reg_value(base + `ORB_INST_SSCI))
              fail("install SSCI differs");
            if ((d ? irx_inst_pn : etx_inst_pn) !== pn) fail("install PN differs");
            if (!s_axil_bvalid || b_seen)
              fail("install response not given when the engine took it");
            wr_open.take_cycle = cycle;
            inst_pending_m[d]  = 1'b0;
            installs_checked++;
          end
        end
      end

      // Write response
      if (s_axil_bvalid) begin
        if (!wr_busy) fail("write response without a write");
        if (cycle == wr_open.accept_cycle) fail("write response in the accepting cycle");
        if ((wr_open.is_commit || wr_open.is_cmd) && wr_open.take_cycle == 0) begin
          fail("commit or install response before its token or command was taken");
        end
        if (s_axil_bresp !== wr_open.resp) begin
          fail($sformatf(
               "write 0x%04x response %0d, model %0d", wr_open.address, s_axil_bresp, wr_open.resp
               ));
        end
        b_seen = 1;
        if (s_axil_bready) begin
          wr_busy = 0;
          writes_checked++;
          last_bresp = s_axil_bresp;
        end
      end

      // Status events: a set in the same cycle as a clear wins
      for (int lane = 0; lane < MAX_SOF; lane++) begin
        int sa = pn_evt_sa[lane*`ORB_SA_W+:`ORB_SA_W];
        if (sa < NUM_TXSA) begin
          thr_set[sa] = thr_set[sa] | pn_evt_thr[lane];
          exh_set[sa] = exh_set[sa] | pn_evt_exh[lane];
        end
      end
      thr_map_m = (thr_map_m & ~thr_clear) | thr_set;
      exh_map_m = (exh_map_m & ~exh_clear) | exh_set;
      done_m = (done_m & ~done_clear) | {irx_inst_done, etx_inst_done};

      // Cut frames count after a read in the same cycle has cleared
      if (etx_cut_evt) begin
        cut_events++;
        if (cut_m != 32'((64'd1 << CUT_W) - 1)) cut_m = cut_m + 1;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("FAIL");
      $finish;
    end
    if (!CHAN_CASES) monitor_cycle();
  end

  // ---------------------------------------------------------------------------
  // AXI master

  int bready_pct = 100;
  int rready_pct = 100;
  longint last_accept;
  longint last_response;

  task automatic axi_write(int address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    @(negedge clk);
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= address[15:0];
    s_axil_awprot  <= 3'($urandom());
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= strobe;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    last_accept = cycle;
    @(negedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_wdata   <= $urandom();
    s_axil_awaddr  <= $urandom();
    forever begin
      s_axil_bready <= $urandom_range(99, 0) < bready_pct;
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) break;
      @(negedge clk);
    end
    last_response = cycle;
    last_bresp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready <= 1'b0;
  endtask

  task automatic axi_read(int address, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= address[15:0];
    s_axil_arprot  <= 3'($urandom());
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid <= 1'b0;
    s_axil_araddr  <= $urandom();
    forever begin
      s_axil_rready <= $urandom_range(99, 0) < rready_pct;
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) break;
      @(negedge clk);
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready <= 1'b0;
  endtask

  task automatic read_check(int address);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
  endtask

  task automatic commit(int op, int index);
    axi_write(`ORB_REG_COMMIT, (index << 16) | op);
  endtask

  task automatic do_reset();
    rst <= 1'b1;
    init_busy <= 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst <= 1'b0;
    repeat (INIT_CYCLES) @(negedge clk);
    init_busy <= 1'b0;
  endtask

  // Every mapped address and a spread of unmapped ones
  int addresses[$];
  task automatic collect_addresses();
    addresses.delete();
    foreach (kind_of[a]) addresses.push_back(a);
    for (int a = 0; a < 16'h0600; a += 4) begin
      if (!kind_of.exists(a) && ($urandom_range(7, 0) == 0 || a < 16'h0040)) addresses.push_back(a);
    end
    addresses.push_back(16'hFFFC);
    addresses.push_back(16'h8000);
  endtask

  task automatic expect_register(int address, logic [31:0] value, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
    if (resp != OKAY || data !== value)
      fail($sformatf("%s reads %h resp %0d, expected %h", what, data, resp, value));
  endtask

  // Find the next register token of an op and index, and check its channel
  task automatic find_token(bit ingress, int op, int index, longint after);
    int expected = part_chan(op, index);
    bit found = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 200 && !found; wait_cycles++) begin
      for (int i = 0; i < (ingress ? irx_seen.size() : etx_seen.size()); i++) begin
        seen_t entry = ingress ? irx_seen[i] : etx_seen[i];
        if (entry.at >= after && int'(entry.tok[`ORB_T_OP]) == op &&
            int'(entry.tok[`ORB_T_INDEX]) == index) begin
          found = 1'b1;
          if (int'(entry.tok[`ORB_T_CHAN]) != expected)
            fail($sformatf(
                 "%s token op %0d index %0d names channel %0d, expected %0d",
                 ingress ? "ingress" : "egress",
                 op,
                 index,
                 entry.tok[`ORB_T_CHAN],
                 expected
                 ));
          if (ingress) irx_seen.delete(i);
          else etx_seen.delete(i);
          break;
        end
      end
      if (!found) @(posedge clk);
    end
    if (!found)
      fail($sformatf("no %s token of op %0d index %0d", ingress ? "ingress" : "egress", op, index));
  endtask

  task automatic check_response(string what, int limit);
    if (last_bresp != OKAY) fail($sformatf("%s answered %0d", what, last_bresp));
    if (last_response - last_accept > limit)
      fail($sformatf(
           "%s answered %0d cycles after acceptance, limit %0d",
           what,
           last_response - last_accept,
           limit
           ));
  endtask

  task automatic chan_register();
    expect_register(`ORB_REG_CHAN, (CHAN_EN ? 32'h100 : 32'h0) | NUM_CHAN, "REG_CHAN");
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
        if (ops[k] != `ORB_TOK_LOWPN) find_token(1'b0, ops[k], index, start);
        if (ops[k] inside {`ORB_TOK_SECY, `ORB_TOK_PORT, `ORB_TOK_LOWPN})
          find_token(1'b1, ops[k], index, start);
      end
    end

    // A port commit names a channel in the channelized mode only
    commit(`ORB_TOK_PORT, 5);
    if (CHAN_EN && last_bresp != SLVERR) fail("port commit of channel 5 not refused");
    if (!CHAN_EN && last_bresp != OKAY) fail("port commit refused in the base mode");
    if (!CHAN_EN) begin
      find_token(1'b0, `ORB_TOK_PORT, 5, last_accept);
      find_token(1'b1, `ORB_TOK_PORT, 5, last_accept);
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
    find_token(1'b1, `ORB_TOK_RXSC_OFF, sc, start);
    rxsc_expect[c] = staged_rxsc;
    rxsc_sc[c] = sc;
    if (check_copy) begin
      // Restage the record, which the pending commit must not see
      axi_write(`ORB_REG_RXSC_SCI_LO, ~sci[31:0]);
      staged_rxsc[38:7] = ~sci[31:0];
    end
  endtask

  // Let a channel's SC drain and check its SC token
  task automatic rxsc_finish(int c);
    int query = part_chan(`ORB_TOK_RXSC, rxsc_sc[c]);
    if (q_sc[query*`ORB_SC_W+:`ORB_SC_W] != rxsc_sc[c][`ORB_SC_W-1:0])
      fail($sformatf(
           "drain query %0d names SC %0d, expected %0d",
           query,
           q_sc[query*`ORB_SC_W+:`ORB_SC_W],
           rxsc_sc[c]
           ));
    sc_drained[c] = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 300; wait_cycles++) begin
      bit found = 1'b0;
      for (int i = 0; i < irx_seen.size(); i++) begin
        if (irx_seen[i].tok[`ORB_T_OP] == `ORB_TOK_RXSC &&
            int'(irx_seen[i].tok[`ORB_T_INDEX]) == rxsc_sc[c]) begin
          if (irx_seen[i].tok[`ORB_T_DATA] !== `ORB_TOK_DATA_W'(rxsc_expect[c]))
            fail($sformatf("SC token of channel %0d carries another record", c));
          if (int'(irx_seen[i].tok[`ORB_T_CHAN]) != part_chan(`ORB_TOK_RXSC, rxsc_sc[c]))
            fail($sformatf(
                 "SC token of channel %0d names channel %0d", c, irx_seen[i].tok[`ORB_T_CHAN]));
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
    expect_register(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS, 32'h0, "INST_STATUS when idle");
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
      fail($sformatf(
           "second install of channel %0d answered after %0d cycles", c, last_response - last_accept
           ));
    $display("  held install: second install of channel %0d answered %0d cycles after acceptance",
             c, last_response - last_accept);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  string seed_name;
  int seed;

  initial begin
    // The register map model knows the base mode only
    if (CHAN_EN && !CHAN_CASES) $fatal(1, "CHAN_EN needs CHAN_CASES");
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "regs_default";
    seed = 0;
    for (int i = 0; i < seed_name.len(); i++) seed = seed * 31 + seed_name[i];
    void'($urandom(seed));
    $display("tb_regs: NUM_SEG=%0d NUM_SECY=%0d NUM_RXSC=%0d SEED=%s (%0d)", NUM_SEG, NUM_SECY,
             NUM_RXSC, seed_name, seed);
    if (CHAN_CASES) channel_cases();
    else model_cases();
    if (errors == 0) $display("PASS");
    else begin
      $display("%0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

  // Every access checked against the register map model
  task automatic model_cases();
    for (int d = 0; d < 2; d++)
      for (int i = 0; i < 512; i++) begin
        sa_in_use_m[d][i] = 1'b0;
        sa_exh_m[i] = 1'b0;
        sa_next_m[d][i] = '0;
        sa_low_m[d][i] = '0;
      end
    model_reset();

    // First-cycle access after reset: requests wait through reset and init
    $display("phase: access in the first cycle after reset");
    fork
      do_reset();
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        @(negedge clk);
        fork
          begin
            axi_read(`ORB_REG_STATUS, data, resp);
          end
          begin
            axi_write(`ORB_REG_IRQ_ENABLE, 32'h5);
          end
        join
      end
    join
    check_first_cycle();

    $display("phase: reset values");
    collect_addresses();
    foreach (addresses[i]) read_check(addresses[i]);

    $display("phase: access types and byte strobes");
    for (int pass = 0; pass < 3; pass++) begin
      foreach (addresses[i]) begin
        int a;
        a = addresses[i];
        if (kind_of.exists(a) && (kind_of[a] == K_COMMIT || kind_of[a] == K_CMD)) continue;
        axi_write(a, $urandom(), pass == 0 ? 4'hF : 4'($urandom()));
        read_check(a);
      end
    end

    $display("phase: PN maps, W1C and set-wins");
    test_maps();

    $display("phase: commits with direction backpressure");
    test_commits();

    $display("phase: installs held while the engine is busy");
    test_installs();

    $display("phase: receive SC commit drain");
    test_rxsc();

    $display("phase: counter reads");
    test_counters();

    $display("phase: SA state snapshots");
    test_sa_state();

    $display("phase: cut frame counter");
    test_cut();

    $display("phase: random traffic");
    test_random(3000);

    $display("phase: reset after traffic, first-cycle access");
    fork
      do_reset();
      begin
        logic [31:0] data;
        logic [ 1:0] resp;
        @(negedge clk);
        fork
          axi_read(`ORB_REG_IRQ_ENABLE, data, resp);
          axi_write(`ORB_REG_SECY_CTRL, 32'hABC);
        join
      end
    join
    check_first_cycle();
    foreach (addresses[i]) read_check(addresses[i]);

    repeat (20) @(posedge clk);
    $display("tb_regs: %0d writes, %0d reads, %0d commits, %0d installs, %0d key store tokens",
             writes_checked, reads_checked, commits_checked, installs_checked, ks_tokens_passed);
    if (commits_checked == 0 || installs_checked == 0 || ks_tokens_passed == 0) begin
      fail("a class of transactions was never exercised");
    end
  endtask

  // Token channels, receive SC commits and writes held by a stalled channel
  task automatic channel_cases();
    for (int c = 0; c < NUM_CHAN; c++) begin
      chan_ack_due[c] = -1;
      ack_hold[c] = 1'b0;
      sc_drained[c] = 1'b1;
      for (int d = 0; d < 2; d++) begin
        hold_cycles[d][c] = 20;
        ks_installs[d][c] = 0;
      end
    end
    $display("tb_regs: NUM_CHAN=%0d CHAN_EN=%0d", NUM_CHAN, CHAN_EN);
    do_reset();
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
  endtask

  // The first read and write are accepted exactly when reset and init end
  longint release_cycle;
  longint first_ar_cycle;
  longint first_aw_cycle;
  always @(posedge clk) begin
    if (rst || init_busy) begin
      release_cycle  <= cycle + 1;
      first_ar_cycle <= -1;
      first_aw_cycle <= -1;
    end else begin
      if (s_axil_arvalid && s_axil_arready && first_ar_cycle < 0) first_ar_cycle <= cycle;
      if (s_axil_awvalid && s_axil_awready && first_aw_cycle < 0) first_aw_cycle <= cycle;
    end
  end

  task automatic check_first_cycle();
    if (first_ar_cycle != release_cycle || first_aw_cycle != release_cycle) begin
      fail($sformatf(
           "first accesses at %0d/%0d, reset released at %0d",
           first_ar_cycle,
           first_aw_cycle,
           release_cycle
           ));
    end else begin
      $display("tb_regs: read and write accepted in cycle %0d, the first after reset",
               release_cycle);
    end
  endtask

  task automatic pulse_event(bit exhausted, int sa, int lane);
    pn_evt_sa[lane*`ORB_SA_W+:`ORB_SA_W] <= sa[8:0];
    if (exhausted) pn_evt_exh[lane] <= 1'b1;
    else pn_evt_thr[lane] <= 1'b1;
  endtask

  task automatic test_maps();
    axi_write(`ORB_REG_IRQ_ENABLE, 32'hF);
    for (int n = 0; n < 40; n++) begin
      int sa = $urandom_range(NUM_TXSA - 1, 0);
      bit exhausted = $urandom_range(1, 0);
      int word = sa / 32;
      int base = exhausted ? `ORB_REG_TX_PN_EXH_MAP : `ORB_REG_TX_PN_THR_MAP;
      @(negedge clk);
      pulse_event(exhausted, sa, 0);
      @(negedge clk);
      pn_evt_thr <= '0;
      pn_evt_exh <= '0;
      read_check(base + 4 * word);
      read_check(`ORB_REG_IRQ_STATUS);
      read_check(`ORB_REG_IRQ_CAUSE);

      // Clear the bit while an event sets it again in the accepting cycle
      fork
        axi_write(base + 4 * word, 32'd1 << (sa % 32), 4'hF);
        begin
          @(negedge clk);
          #0.1;
          while (!s_axil_awready) begin
            @(negedge clk);
            #0.1;
          end
          if (n % 2 == 0) pulse_event(exhausted, sa, MAX_SOF - 1);
          @(negedge clk);
          pn_evt_thr <= '0;
          pn_evt_exh <= '0;
        end
      join
      read_check(base + 4 * word);
      axi_write(base + 4 * word, 32'hFFFFFFFF, 4'($urandom()));
      read_check(base + 4 * word);
      read_check(`ORB_REG_IRQ_STATUS);
    end
  endtask

  task automatic stage_random();
    int staged[25] = '{
        `ORB_REG_PORT_ETX_DEFAULT,
        `ORB_REG_PORT_IRX_SECY,
        `ORB_REG_PORT_IMPLICIT_SCI_LO,
        `ORB_REG_PORT_IMPLICIT_SCI_HI,
        `ORB_REG_SECY_CTRL,
        `ORB_REG_SECY_WINDOW,
        `ORB_REG_SECY_SCI_LO,
        `ORB_REG_SECY_SCI_HI,
        `ORB_REG_TXSC_AN,
        `ORB_REG_RXSA_LOWPN_LO,
        `ORB_REG_RXSA_LOWPN_HI,
        `ORB_REG_RXSC_CTRL,
        `ORB_REG_RXSC_SCI_LO,
        `ORB_REG_RXSC_SCI_HI,
        `ORB_REG_RULE_CTRL,
        `ORB_REG_RULE_DA_LO,
        `ORB_REG_RULE_DA_HI,
        `ORB_REG_RULE_DA_MASK_LO,
        `ORB_REG_RULE_DA_MASK_HI,
        `ORB_REG_RULE_SA_LO,
        `ORB_REG_RULE_SA_HI,
        `ORB_REG_RULE_SA_MASK_LO,
        `ORB_REG_RULE_SA_MASK_HI,
        `ORB_REG_RULE_ETYPE,
        `ORB_REG_RULE_VLAN
    };
    repeat (4) axi_write(staged[$urandom_range(24, 0)], $urandom());
  endtask

  int ops[6] = '{
      `ORB_TOK_RULE,
      `ORB_TOK_SECY,
      `ORB_TOK_TXSC_AN,
      `ORB_TOK_LOWPN,
      `ORB_TOK_RXSC,
      `ORB_TOK_PORT
  };

  task automatic test_commits();
    int patterns[5][2] = '{'{100, 100}, '{20, 100}, '{100, 20}, '{30, 30}, '{5, 60}};
    foreach (patterns[p]) begin
      etx_ready_pct = patterns[p][0];
      irx_ready_pct = patterns[p][1];
      foreach (ops[i]) begin
        stage_random();
        commit(ops[i], $urandom_range(commit_limit(ops[i]) - 1, 0));
      end
    end

    // A direction that stays busy holds the commit, then releases it
    etx_ready_pct = 0;
    fork
      commit(`ORB_TOK_SECY, 3);
      begin
        repeat (200) @(negedge clk);
        if (!wr_busy || wr_open.take_cycle != 0) fail("commit completed while egress was busy");
        etx_ready_pct = 100;
      end
    join

    // Refused commits
    etx_ready_pct = 70;
    irx_ready_pct = 70;
    axi_write(`ORB_REG_COMMIT, `ORB_TOK_SA_INVAL);
    axi_write(`ORB_REG_COMMIT, `ORB_TOK_RXSC_OFF);
    axi_write(`ORB_REG_COMMIT, 15);
    axi_write(`ORB_REG_COMMIT, (NUM_RULE << 16) | `ORB_TOK_RULE);
    axi_write(`ORB_REG_COMMIT, (NUM_RXSA << 16) | `ORB_TOK_LOWPN);
    axi_write(`ORB_REG_COMMIT, `ORB_TOK_SECY, 4'h7);
    read_check(`ORB_REG_COMMIT);
  endtask

  task automatic stage_install(int dir);
    int base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    for (int k = 0; k < 8; k++) axi_write(base + `ORB_INST_KEY0 + 4 * k, $urandom());
    for (int k = 0; k < 3; k++) axi_write(base + `ORB_INST_SALT0 + 4 * k, $urandom());
    axi_write(base + `ORB_INST_SSCI, $urandom());
    axi_write(base + `ORB_INST_PN_LO, $urandom());
    axi_write(base + `ORB_INST_PN_HI, $urandom());
  endtask

  task automatic install(int dir, int slot, bit k256, bit disable_slot);
    int base = dir ? `ORB_REG_IRX_INSTALL_BASE : `ORB_REG_ETX_INSTALL_BASE;
    axi_write(base + `ORB_INST_CMD, (disable_slot << 24) | (k256 << 16) | slot);
  endtask

  task automatic test_installs();
    etx_ready_pct = 80;
    irx_ready_pct = 80;
    for (int n = 0; n < 12; n++) begin
      int dir = n % 2;
      int slots = dir ? NUM_RXSA : NUM_TXSA;
      stage_install(dir);
      install(dir, $urandom_range(slots - 1, 0), $urandom_range(1, 0), n % 5 == 4);

      // Back to back into the same engine: the second waits for the first
      install(dir, $urandom_range(slots - 1, 0), $urandom_range(1, 0), 0);
      read_check(
          dir ? `ORB_REG_IRX_INSTALL_BASE + `ORB_INST_STATUS :
                     `ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS);
      read_check(`ORB_REG_IRQ_STATUS);
      axi_write(`ORB_REG_IRQ_STATUS, 32'h3);
    end

    // Clear a done bit in the cycle the engine sets it again
    for (int dir = 0; dir < 2; dir++) begin
      wait (ks_state[0] == KS_IDLE && ks_state[1] == KS_IDLE);
      if (dir) irx_ready_pct = 100;
      else etx_ready_pct = 100;
      install(dir, 1, 0, 1);
      if (dir) irx_ready_pct = 0;
      else etx_ready_pct = 0;
      wait (ks_state[dir] == KS_VALID);
      fork
        axi_write(`ORB_REG_IRQ_STATUS, 32'h3);
        begin
          @(negedge clk);
          #0.1;
          while (!s_axil_awready) begin
            @(negedge clk);
            #0.1;
          end
          if (dir) irx_tok_ready = 1'b1;
          else etx_tok_ready = 1'b1;
        end
      join
      read_check(`ORB_REG_IRQ_STATUS);
      if (last_rdata[dir] !== 1'b1) fail("done bit lost to a clear in the cycle it was set");
      etx_ready_pct = 80;
      irx_ready_pct = 80;
    end

    // Refused commands
    axi_write(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_CMD, NUM_TXSA);
    axi_write(`ORB_REG_IRX_INSTALL_BASE + `ORB_INST_CMD, NUM_RXSA);
    axi_write(`ORB_REG_IRX_INSTALL_BASE + `ORB_INST_CMD, 1, 4'hE);
    wait (ks_state[0] == KS_IDLE && ks_state[1] == KS_IDLE);
    repeat (2) @(negedge clk);
    read_check(`ORB_REG_IRQ_STATUS);
    read_check(`ORB_REG_ETX_INSTALL_BASE + `ORB_INST_STATUS);
  endtask

  task automatic test_rxsc();
    int delays[4][3] = '{'{100, 0, 4}, '{100, 60, 2}, '{30, 200, 10}, '{5, 20, 30}};
    foreach (delays[p]) begin
      irx_ready_pct = delays[p][0];
      drain_max = delays[p][1];
      ack_delay_max = delays[p][2];
      repeat (5) begin
        stage_random();
        axi_write(`ORB_REG_RXSC_CTRL, $urandom());
        commit(`ORB_TOK_RXSC, $urandom_range(NUM_RXSC - 1, 0));
      end
    end
    drain_max = 0;
    irx_ready_pct = 100;
  endtask

  task automatic test_counters();
    for (int n = 0; n < 60; n++) begin
      logic [31:0] sel;
      logic [63:0] value = {$urandom(), $urandom()};
      sel = 0;
      sel[`ORB_STAT_SEL_DIR] = $urandom_range(1, 0);
      sel[`ORB_STAT_SEL_KIND] = n % 10 == 9 ? 2'd3 : 2'($urandom_range(2, 0));
      sel[`ORB_STAT_SEL_INDEX] = n % 7 == 6 ? 9'h1FF : 9'($urandom_range(NUM_SECY - 1, 0));
      sel[`ORB_STAT_SEL_COUNTER] = n % 8 == 7 ? 4'hF : 4'($urandom_range(4, 0));
      counter_m[counter_key(sel[31], sel[29:28], sel[24:16], sel[3:0])] = value;
      stat_ready_pct = $urandom_range(100, 10);
      axi_write(`ORB_REG_STAT_SEL, sel);
      read_check(`ORB_REG_STAT_LO);
      read_check(`ORB_REG_STAT_HI);
      read_check(`ORB_REG_STAT_LO);
      read_check(`ORB_REG_STAT_HI);
    end
    stat_ready_pct = 100;
  endtask

  task automatic test_sa_state();
    for (int d = 0; d < 2; d++)
      for (int i = 0; i < 512; i++) begin
        sa_in_use_m[d][i] = $urandom_range(1, 0);
        sa_exh_m[i] = $urandom_range(1, 0);
        sa_next_m[d][i] = {$urandom(), $urandom()};
        sa_low_m[d][i] = {$urandom(), $urandom()};
      end
    for (int n = 0; n < 40; n++) begin
      logic [31:0] sel = {1'($urandom_range(1, 0)), 22'd0, 9'($urandom())};
      axi_write(`ORB_REG_SA_SEL, sel);
      read_check(`ORB_REG_SA_STATE);
      read_check(`ORB_REG_SA_NEXTPN_LO);
      read_check(`ORB_REG_SA_NEXTPN_HI);
      read_check(`ORB_REG_SA_LOWPN_LO);
      read_check(`ORB_REG_SA_LOWPN_HI);
    end
  endtask

  // Cut frame counter under events, reads in event cycles and saturation
  task automatic test_cut();
    int rates[4] = '{5, 30, 70, 100};
    int total = cut_events;
    foreach (rates[r]) begin
      cut_pct = rates[r];
      rready_pct = $urandom_range(100, 20);
      repeat (25) begin
        repeat ($urandom_range(12, 0)) @(negedge clk);
        read_check(`ORB_REG_ETX_CUT_FRAMES);
      end
    end
    rready_pct = 100;

    // Fill the counter past its top when it is narrow enough to simulate
    if (CUT_W <= 16) begin
      cut_pct = 100;
      repeat ((1 << CUT_W) + 20) @(negedge clk);
      read_check(`ORB_REG_ETX_CUT_FRAMES);
      if (last_rdata !== 32'((64'd1 << CUT_W) - 1)) fail("cut frame count did not saturate");
    end
    cut_pct = 0;
    repeat (2) @(negedge clk);
    read_check(`ORB_REG_ETX_CUT_FRAMES);
    read_check(`ORB_REG_ETX_CUT_FRAMES);
    if (last_rdata !== 32'd0) fail("cut frame count not cleared by a read");
    axi_write(`ORB_REG_ETX_CUT_FRAMES, $urandom());
    if (last_bresp !== OKAY) fail("write to the read-only cut frame count refused");
    read_check(`ORB_REG_ETX_CUT_FRAMES);
    $display("tb_regs: %0d cut frame events, %0d reads at saturation", cut_events - total,
             cut_saturated_reads);
  endtask

  // Reads and writes on both channels at once with events and backpressure
  task automatic test_random(int count);
    bit writes_done = 0;
    bready_pct = 60;
    rready_pct = 60;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          int choice = $urandom_range(99, 0);
          etx_ready_pct = $urandom_range(100, 10);
          irx_ready_pct = $urandom_range(100, 10);
          drain_max = $urandom_range(30, 0);
          cut_pct = $urandom_range(20, 0);
          if (choice < 40) begin
            int a = addresses[$urandom_range(addresses.size()-1, 0)];
            if (!kind_of.exists(a) || kind_of[a] != K_CMD) axi_write(a, $urandom(), 4'($urandom()));
          end else if (choice < 75) begin
            int op = ops[$urandom_range(5, 0)];
            commit(op, $urandom_range(commit_limit(op) - 1, 0));
          end else if (choice < 90) begin
            int dir = $urandom_range(1, 0);
            if (choice < 80) stage_install(dir);
            install(dir, $urandom_range((dir ? NUM_RXSA : NUM_TXSA) - 1, 0), $urandom_range(1, 0),
                    $urandom_range(3, 0) == 0);
          end else begin
            axi_write(`ORB_REG_IRQ_STATUS, $urandom());
          end
        end
        writes_done = 1;
      end
      begin
        while (!writes_done) begin
          int a = addresses[$urandom_range(addresses.size()-1, 0)];
          if (a == `ORB_REG_STAT_LO) begin
            logic [31:0] sel = value_of[`ORB_REG_STAT_SEL];
            counter_m[counter_key(sel[31], sel[29:28], sel[24:16], sel[3:0])] = {$urandom(),
                                                                                 $urandom()};
          end
          read_check(a);
        end
      end
      begin
        while (!writes_done) begin
          @(negedge clk);
          pn_evt_thr <= MAX_SOF'($urandom()) & MAX_SOF'($urandom());
          pn_evt_exh <= MAX_SOF'($urandom()) & MAX_SOF'($urandom()) & MAX_SOF'($urandom());
          for (int lane = 0; lane < MAX_SOF; lane++) begin
            pn_evt_sa[lane*`ORB_SA_W+:`ORB_SA_W] <= 9'($urandom_range(NUM_TXSA - 1, 0));
          end
        end
        @(negedge clk);
        pn_evt_thr <= '0;
        pn_evt_exh <= '0;
      end
    join
    cut_pct = 0;
    bready_pct = 100;
    rready_pct = 100;
    etx_ready_pct = 100;
    irx_ready_pct = 100;
    wait (ks_state[0] == KS_IDLE && ks_state[1] == KS_IDLE);
    repeat (5) @(negedge clk);
  endtask

endmodule
