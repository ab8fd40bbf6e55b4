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
    input wire [                    31:0] cfg_pn_thr32,
    input wire [                    63:0] cfg_pn_thr64
);

  localparam integer NUM_SA = 4 * NUM_SECY;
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
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_sop      (out_sop),
      .out_eop      (out_eop),
      .out_empty    (out_empty),
      .out_err      (out_err),
      .out_live     (out_live),
      .out_desc     (out_desc),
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

  // Strengthen the induction with the unit's own SA state. The PN of the
  // watched SA is held in next_pn_reg and copied into al_pn_reg for every lane
  // of the allocation stage, so both are tied to the last PN issued.
  wire [64:0] state_pn = dut.next_pn_reg[watch];
  wire state_in_use = dut.in_use_reg[watch];
  wire [`ORB_SA_W-1:0] rd_tok_sa = dut.rd_tok_reg[`ORB_T_INDEX];
  wire [`ORB_SA_W-1:0] pol_tok_sa = dut.pol_tok_reg[`ORB_T_INDEX];
  wire rd_install = dut.rd_tok_reg[`ORB_T_VALID] && dut.rd_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_VALID &&
      rd_tok_sa == watch;
  wire pol_install = dut.pol_tok_reg[`ORB_T_VALID] && dut.pol_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_VALID &&
      pol_tok_sa == watch;
  reg al_pn_ok;
  reg al_in_use;
  integer al_lane;
  always @(*) begin
    al_pn_ok  = 1'b1;
    al_in_use = 1'b0;
    for (al_lane = 0; al_lane < MAX_SOF; al_lane = al_lane + 1) begin
      if (dut.al_valid_reg && dut.al_sa[al_lane*`ORB_SA_W+:`ORB_SA_W] == watch &&
          dut.al_pn_reg[al_lane*65+:65] != state_pn)
        al_pn_ok = 1'b0;
      if (dut.al_valid_reg && dut.al_sa[al_lane*`ORB_SA_W+:`ORB_SA_W] == watch &&
          dut.al_in_use_reg[al_lane])
        al_in_use = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst && INVARIANTS) begin
      assert (al_pn_ok);
      assert (!chain_have || state_pn > {1'b0, chain_pn});
      assert (!chain_have || installed_reg);
      assert (!(chain_have || state_in_use || al_in_use) || !(rd_install || pol_install));
      assert (installed_reg || !(state_in_use || al_in_use || rd_install || pol_install));
      assert (!(rd_install && pol_install));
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
