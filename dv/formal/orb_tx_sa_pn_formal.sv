// Transmit PN allocation proof

`include "orb_macsec_defs.vh"

module orb_tx_sa_pn_formal #(
    parameter integer NUM_SEG    = 1,
    parameter integer MAX_SOF    = 2,
    parameter integer NUM_SECY   = 1,
    parameter integer XPN        = 0,
    parameter integer READ       = 0,
    parameter integer INVARIANTS = 1
) (
    input wire                            clk,
    input wire                            adv,
    input wire                            in_valid,
    input wire [  `ORB_SEG_W*NUM_SEG-1:0] in_data,
    input wire [             NUM_SEG-1:0] in_sop,
    input wire [             NUM_SEG-1:0] in_eop,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input wire [             NUM_SEG-1:0] in_err,
    input wire [             NUM_SEG-1:0] in_live,
    input wire [          `ORB_TOK_W-1:0] in_tok,
    input wire [             MAX_SOF-1:0] in_start,
    input wire [             MAX_SOF-1:0] in_eapol,
    input wire [           MAX_SOF*2-1:0] in_action,
    input wire [ MAX_SOF*`ORB_SECY_W-1:0] in_secy,
    input wire [         `ORB_CHAN_W-1:0] in_chan,
    input wire [           MAX_SOF*7-1:0] in_sof_len,
    input wire [                    31:0] cfg_pn_thr32,
    input wire [                    63:0] cfg_pn_thr64
);

  localparam integer NUM_SA = 4 * NUM_SECY;
  localparam integer POL_W = 73;
  localparam [63:0] LAST_PN = XPN ? {64{1'b1}} : {32'd0, {32{1'b1}}};

  // Watched SA, arbitrary and constant
  reg [`ORB_SA_W-1:0] watch;
  always @(posedge clk) watch <= watch;

  wire                            out_valid;
  wire [  `ORB_SEG_W*NUM_SEG-1:0] out_data;
  wire [             NUM_SEG-1:0] out_sop;
  wire [             NUM_SEG-1:0] out_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty;
  wire [             NUM_SEG-1:0] out_err;
  wire [             NUM_SEG-1:0] out_live;
  wire [ MAX_SOF*`ORB_DESC_W-1:0] out_desc;
  wire [         `ORB_CHAN_W-1:0] out_chan;
  wire [           MAX_SOF*7-1:0] out_sof_len;
  wire [             MAX_SOF-1:0] sel_valid;
  wire [   MAX_SOF*`ORB_SA_W-1:0] sel_sa;
  wire                            tok_ack_valid;
  wire                            tok_ack_src;
  wire                            sa_rd_in_use;
  wire [                    63:0] sa_rd_next_pn;
  wire [             MAX_SOF-1:0] pn_evt_thr;
  wire [             MAX_SOF-1:0] pn_evt_exh;
  wire [   MAX_SOF*`ORB_SA_W-1:0] pn_evt_sa;

  // Reset in the first cycle
  reg                             rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  orb_tx_sa #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .adv          (adv),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_sop       (in_sop),
      .in_eop       (in_eop),
      .in_empty     (in_empty),
      .in_err       (in_err),
      .in_live      (in_live),
      .in_tok       (in_tok),
      .in_start     (in_start),
      .in_eapol     (in_eapol),
      .in_action    (in_action),
      .in_secy      (in_secy),
      .in_chan      (in_chan),
      .in_sof_len   (in_sof_len),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_sop      (out_sop),
      .out_eop      (out_eop),
      .out_empty    (out_empty),
      .out_err      (out_err),
      .out_live     (out_live),
      .out_desc     (out_desc),
      .out_chan     (out_chan),
      .out_sof_len  (out_sof_len),
      .sel_valid    (sel_valid),
      .sel_sa       (sel_sa),
      .tok_ack_valid(tok_ack_valid),
      .tok_ack_src  (tok_ack_src),
      .sa_rd_addr   (watch),
      .sa_rd_in_use (sa_rd_in_use),
      .sa_rd_next_pn(sa_rd_next_pn),
      .cfg_pn_thr32 (cfg_pn_thr32),
      .cfg_pn_thr64 (cfg_pn_thr64),
      .pn_evt_thr   (pn_evt_thr),
      .pn_evt_exh   (pn_evt_exh),
      .pn_evt_sa    (pn_evt_sa)
  );

  // Tokens for the watched SA and its SecY
  wire tok_on = adv && in_valid && in_tok[`ORB_T_VALID];
  wire tok_install = tok_on && (in_tok[`ORB_T_OP] == `ORB_TOK_SA_VALID) &&
      (in_tok[`ORB_T_INDEX] == watch);
  wire tok_secy = tok_on && (in_tok[`ORB_T_OP] == `ORB_TOK_SECY) &&
      (in_tok[7+:`ORB_SECY_W] == watch[2+:`ORB_SECY_W]);
  wire [63:0] tok_pn = in_tok[16+:64];

  reg installed_reg;
  always @(posedge clk) begin
    if (rst) installed_reg <= 1'b0;
    else if (tok_install) installed_reg <= 1'b1;
  end

  // Keep to one key per run, a legal initial PN and one PN width
  always @(*) begin
    assume (watch < NUM_SA);
    if (!rst && tok_install) begin
      assume (!installed_reg);
      assume (tok_pn != 64'd0);
      assume (tok_pn <= LAST_PN);
    end
    if (!rst && tok_secy) assume (in_tok[16+11] == XPN[0]);
  end

  // Capture the PNs issued to the watched SA, one cycle after selection
  reg [MAX_SOF-1:0] issued_reg;
  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < MAX_SOF; lane = lane + 1)
    issued_reg[lane] <= !rst && sel_valid[lane] && (sel_sa[lane*`ORB_SA_W+:`ORB_SA_W] == watch);
  end

  // Check issued PNs in lane order against the last one
  reg [63:0] last_pn_reg;
  reg have_last_reg;
  reg [63:0] chain_pn;
  reg chain_have;
  reg issue_ok;
  reg issue_in_range;
  reg [`ORB_DESC_W-1:0] issue_desc;
  reg [63:0] issue_pn;
  integer slot;
  always @(*) begin
    chain_pn = last_pn_reg;
    chain_have = have_last_reg;
    issue_ok = 1'b1;
    issue_in_range = 1'b1;
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      issue_desc = out_desc[slot*`ORB_DESC_W+:`ORB_DESC_W];
      issue_pn   = issue_desc[`ORB_D_PN];
      if (issued_reg[slot]) begin
        if (chain_have && issue_pn <= chain_pn) issue_ok = 1'b0;
        if (issue_desc[`ORB_D_SUITE] < `ORB_SUITE_XPN128 && issue_pn[63:32] != 32'd0)
          issue_in_range = 1'b0;
        chain_pn   = issue_pn;
        chain_have = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      have_last_reg <= 1'b0;
      last_pn_reg   <= 64'd0;
    end else begin
      have_last_reg <= chain_have;
      last_pn_reg   <= chain_pn;
    end
  end

  // Issued PNs rise strictly and stay within the suite's range
  always @(posedge clk) begin
    if (!rst && !READ) begin
      assert (issue_ok);
      assert (issue_in_range);
    end
  end

  // nextPN as read never falls and never passes the last PN
  reg [63:0] read_prev_reg;
  reg read_primed_reg;
  always @(posedge clk) begin
    if (rst) begin
      read_primed_reg <= 1'b0;
    end else begin
      read_primed_reg <= 1'b1;
      read_prev_reg   <= sa_rd_next_pn;
    end
  end

  always @(posedge clk) begin
    if (!rst && READ && read_primed_reg) begin
      assert (sa_rd_next_pn >= read_prev_reg);
      assert (sa_rd_next_pn <= LAST_PN);
    end
  end

  // Strengthen the induction with the unit's own SA state. The table row of
  // the watched SA is read into the allocation stage and brought up to date
  // there by the writes of the beat ahead, so that forwarded value is tied to
  // the table, and the table to the last PN issued.
  wire [63:0] state_pn = dut.u_state.entry_reg[watch*65+:64];
  wire state_in_use = dut.u_in_use.entry_reg[watch];
  wire state_exhausted = dut.u_state.entry_reg[watch*65+64];
  wire [`ORB_SECY_W-1:0] watch_secy = watch[2+:`ORB_SECY_W];

  // Install tokens of the watched SA still in the pipeline
  wire pol_install = dut.pol_tok_reg[`ORB_T_VALID] &&
      dut.pol_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_VALID && dut.pol_tok_reg[`ORB_T_INDEX] == watch;
  wire rd_install = dut.rd_tok_reg[`ORB_T_VALID] &&
      dut.rd_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_VALID && dut.rd_tok_reg[`ORB_T_INDEX] == watch;
  wire al_install = dut.al_valid_reg && dut.al_tok_reg[`ORB_T_VALID] &&
      dut.al_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_VALID && dut.al_tok_reg[`ORB_T_INDEX] == watch;
  wire pending = pol_install || rd_install || al_install;
  wire [63:0] pol_pn = dut.pol_tok_reg[16+:64];
  wire [63:0] rd_pn = dut.rd_tok_reg[16+:64];
  wire [63:0] al_pn = dut.al_tok_reg[16+:64];

  // Allocation stage lanes of the watched SA, before the own token
  reg fwd_ok;
  reg pol_ok;
  reg [63:0] fwd_pn;
  reg fwd_in_use;
  reg fwd_exhausted;
  integer al_lane;
  integer fw_lane;
  always @(*) begin
    fwd_ok = 1'b1;
    pol_ok = 1'b1;
    for (al_lane = 0; al_lane < MAX_SOF; al_lane = al_lane + 1) begin
      fwd_pn = dut.al_pn_reg[al_lane*64+:64];
      fwd_in_use = dut.al_in_use_reg[al_lane];
      fwd_exhausted = dut.al_exhausted_reg[al_lane];
      if (dut.fw_tok_reg && dut.fw_tok_sa_reg == watch) begin
        fwd_in_use = dut.fw_tok_setpn_reg;
        if (dut.fw_tok_setpn_reg) begin
          fwd_exhausted = 1'b0;
          fwd_pn = dut.fw_tok_pn_reg;
        end
      end
      for (fw_lane = 0; fw_lane < MAX_SOF; fw_lane = fw_lane + 1) begin
        if (dut.fw_alloc_reg[fw_lane] && dut.fw_sa_reg[fw_lane*`ORB_SA_W+:`ORB_SA_W] == watch) begin
          fwd_exhausted = dut.fw_exhausted_reg[fw_lane];
          fwd_pn = dut.fw_pn_reg[fw_lane*64+:64];
        end
      end
      if (dut.al_valid_reg && dut.al_sa[al_lane*`ORB_SA_W+:`ORB_SA_W] == watch &&
          (fwd_pn != state_pn || fwd_in_use != state_in_use || fwd_exhausted != state_exhausted))
        fwd_ok = 1'b0;
      if (dut.al_valid_reg && dut.al_secy_reg[al_lane*`ORB_SECY_W+:`ORB_SECY_W] == watch_secy &&
          dut.al_pol_reg[al_lane*POL_W] && dut.al_pol_reg[al_lane*POL_W+8] != XPN[0])
        pol_ok = 1'b0;
      if (dut.rd_valid_reg && dut.rd_secy_reg[al_lane*`ORB_SECY_W+:`ORB_SECY_W] == watch_secy &&
          dut.rd_pol_reg[al_lane*POL_W] && dut.rd_pol_reg[al_lane*POL_W+8] != XPN[0])
        pol_ok = 1'b0;
    end
    if (dut.u_protect.entry_reg[watch_secy] && dut.u_policy.entry_reg[watch_secy*(POL_W-1)+7] != XPN[0])
      pol_ok = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst && INVARIANTS) begin
      assert (fwd_ok);
      assert (pol_ok);
      assert (state_pn <= LAST_PN);
      assert (!chain_have || installed_reg);
      assert (!chain_have || state_pn > chain_pn || (state_exhausted && state_pn == chain_pn));
      assert (!state_exhausted || state_pn == LAST_PN);
      assert (installed_reg || !(state_in_use || state_exhausted || pending || state_pn != 64'd0));
      assert (!pending || !(chain_have || state_in_use || state_exhausted || state_pn != 64'd0));
      assert (pol_install + rd_install + al_install <= 1);
      assert (!pol_install || (pol_pn != 64'd0 && pol_pn <= LAST_PN));
      assert (!rd_install || (rd_pn != 64'd0 && rd_pn <= LAST_PN));
      assert (!al_install || (al_pn != 64'd0 && al_pn <= LAST_PN));
      if (READ && read_primed_reg) assert (sa_rd_next_pn <= state_pn);
    end
  end

  // Reach two PNs in one beat and the last PN
  always @(posedge clk) begin
    if (!rst) begin
      cover (issued_reg == {MAX_SOF{1'b1}});
      cover (issued_reg != {MAX_SOF{1'b0}} && chain_pn == LAST_PN);
    end
  end

endmodule
