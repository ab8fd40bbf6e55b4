// Transmit SA state and PN allocation

`include "orb_macsec_defs.vh"

module orb_tx_sa #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_SECY = 64
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            adv,
    input  wire                            in_valid,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    input  wire [             NUM_SEG-1:0] in_live,
    // Token data past the SecY policy is never used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `ORB_TOK_W-1:0] in_tok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             MAX_SOF-1:0] in_start,
    input  wire [             MAX_SOF-1:0] in_eapol,
    input  wire [           MAX_SOF*2-1:0] in_action,
    input  wire [ MAX_SOF*`ORB_SECY_W-1:0] in_secy,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [           MAX_SOF*7-1:0] in_sof_len,
    output reg                             out_valid,
    output reg  [  `ORB_SEG_W*NUM_SEG-1:0] out_data,
    output reg  [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err,
    output reg  [             NUM_SEG-1:0] out_live,
    output reg  [ MAX_SOF*`ORB_DESC_W-1:0] out_desc,
    output reg  [         `ORB_CHAN_W-1:0] out_chan,
    output reg  [           MAX_SOF*7-1:0] out_sof_len,
    output reg  [             MAX_SOF-1:0] sel_valid,
    output reg  [   MAX_SOF*`ORB_SA_W-1:0] sel_sa,
    output wire                            tok_ack_valid,
    output wire                            tok_ack_src,
    output wire [         `ORB_CHAN_W-1:0] tok_ack_chan,
    input  wire [           `ORB_SA_W-1:0] sa_rd_addr,
    output reg                             sa_rd_in_use,
    output reg  [                    63:0] sa_rd_next_pn,
    output reg                             sa_rd_exhausted,
    input  wire [                    31:0] cfg_pn_thr32,
    input  wire [                    63:0] cfg_pn_thr64,
    output reg  [             MAX_SOF-1:0] pn_evt_thr,
    output reg  [             MAX_SOF-1:0] pn_evt_exh,
    output reg  [   MAX_SOF*`ORB_SA_W-1:0] pn_evt_sa
);

  localparam integer NUM_SA = 4 * NUM_SECY;
  localparam integer BEAT_W = `ORB_SEG_W * NUM_SEG + NUM_SEG * (4 + `ORB_EMPTY_W);
  // Policy bits kept, from bit 0 (protect, includeSCI, useES, useSCB, confidentiality, offset, suite, SCI)
  localparam integer POL_W = 73;
  localparam integer TOK_KEEP = 80;
  localparam integer STEP_N = MAX_SOF + 1;
  localparam [`ORB_SA_W-1:0] SECY_COUNT = NUM_SECY[`ORB_SA_W-1:0];
  localparam [`ORB_SA_W-1:0] SA_COUNT = NUM_SA[`ORB_SA_W-1:0];
  localparam integer SA_ADDR_W = `ORB_SECY_W + 2;
  // SA state row: exhausted flag above nextPN
  localparam integer STATE_W = 65;
  localparam integer SA_PORTS = MAX_SOF + 1;
  localparam integer ALLOC_PORT = 1;

  // Table ports
  wire [MAX_SOF-1:0] protect_port;
  wire [MAX_SOF*(POL_W-1)-1:0] policy_port;
  wire [MAX_SOF*2-1:0] an_port;
  wire [SA_PORTS-1:0] in_use_port;
  wire [SA_PORTS*STATE_W-1:0] state_port;
  reg [SA_PORTS*SA_ADDR_W-1:0] state_rd_addr;
  reg [SA_PORTS-1:0] state_hit;
  reg [SA_PORTS-1:0] state_wr_en;
  reg [SA_PORTS*SA_ADDR_W-1:0] state_wr_addr;
  reg [SA_PORTS*STATE_W-1:0] state_wr_data;

  // Policy read stage
  reg pol_valid_reg;
  reg [BEAT_W-1:0] pol_beat_reg;
  reg [TOK_KEEP-1:0] pol_tok_reg;
  reg [`ORB_CHAN_W-1:0] pol_tok_chan_reg;
  reg [MAX_SOF-1:0] pol_start_reg;
  reg [MAX_SOF-1:0] pol_eapol_reg;
  reg [MAX_SOF*2-1:0] pol_action_reg;
  reg [MAX_SOF*`ORB_SECY_W-1:0] pol_secy_reg;
  reg [`ORB_CHAN_W-1:0] pol_chan_reg;
  reg [MAX_SOF*7-1:0] pol_sof_len_reg;

  // SA state read stage
  reg rd_valid_reg;
  reg [BEAT_W-1:0] rd_beat_reg;
  reg [TOK_KEEP-1:0] rd_tok_reg;
  reg [`ORB_CHAN_W-1:0] rd_tok_chan_reg;
  reg [MAX_SOF-1:0] rd_start_reg;
  reg [MAX_SOF-1:0] rd_eapol_reg;
  reg [MAX_SOF*2-1:0] rd_action_reg;
  reg [MAX_SOF*`ORB_SECY_W-1:0] rd_secy_reg;
  reg [MAX_SOF*POL_W-1:0] rd_pol_reg;
  reg [MAX_SOF*2-1:0] rd_an_reg;
  reg [`ORB_CHAN_W-1:0] rd_chan_reg;
  reg [MAX_SOF*7-1:0] rd_sof_len_reg;

  // Allocation stage
  reg al_valid_reg;
  reg [BEAT_W-1:0] al_beat_reg;
  reg [TOK_KEEP-1:0] al_tok_reg;
  reg [`ORB_CHAN_W-1:0] al_tok_chan_reg;
  reg [MAX_SOF-1:0] al_start_reg;
  reg [MAX_SOF-1:0] al_eapol_reg;
  reg [MAX_SOF*2-1:0] al_action_reg;
  reg [MAX_SOF*`ORB_SECY_W-1:0] al_secy_reg;
  reg [MAX_SOF*POL_W-1:0] al_pol_reg;
  reg [MAX_SOF*2-1:0] al_an_reg;
  reg [MAX_SOF-1:0] al_in_use_reg;
  reg [MAX_SOF-1:0] al_exhausted_reg;
  reg [MAX_SOF*64-1:0] al_pn_reg;
  reg [`ORB_CHAN_W-1:0] al_chan_reg;
  reg [MAX_SOF*7-1:0] al_sof_len_reg;

  // Writes of the beat ahead, which the table read missed
  reg [MAX_SOF-1:0] fw_alloc_reg;
  reg [MAX_SOF*`ORB_SA_W-1:0] fw_sa_reg;
  reg [MAX_SOF*64-1:0] fw_pn_reg;
  reg [MAX_SOF-1:0] fw_exhausted_reg;
  reg fw_tok_reg;
  reg fw_tok_setpn_reg;
  reg [`ORB_SA_W-1:0] fw_tok_sa_reg;
  reg [63:0] fw_tok_pn_reg;

  // Event compare stage
  reg [MAX_SOF-1:0] ev_fresh_reg;
  reg [MAX_SOF-1:0] ev_alloc_reg;
  reg [MAX_SOF-1:0] ev_last_reg;
  reg [MAX_SOF-1:0] ev_exh_drop_reg;
  reg [MAX_SOF-1:0] ev_xpn_reg;
  reg [MAX_SOF*64-1:0] ev_pn_reg;
  reg [MAX_SOF*`ORB_SA_W-1:0] ev_sa_reg;

  reg [MAX_SOF-1:0] pol_hit;
  reg [MAX_SOF*POL_W-1:0] pol_read;
  reg [MAX_SOF*2-1:0] an_read;
  reg [MAX_SOF-1:0] in_use_read;
  reg [MAX_SOF-1:0] exhausted_read;
  reg [MAX_SOF*64-1:0] pn_read;
  reg [MAX_SOF-1:0] base_in_use;
  reg [MAX_SOF-1:0] base_exhausted;
  reg [MAX_SOF*64-1:0] base_pn;
  reg [MAX_SOF*STEP_N*64-1:0] step_pn;
  reg [MAX_SOF*STEP_N-1:0] step_last;
  reg [MAX_SOF-1:0] xpn_slot;
  reg [MAX_SOF-1:0] protect;
  reg [MAX_SOF-1:0] alloc;
  reg [MAX_SOF-1:0] exhausted;
  reg [MAX_SOF-1:0] last_use;
  reg [MAX_SOF*64-1:0] pn_use;
  reg [MAX_SOF*64-1:0] pn_after;
  reg [MAX_SOF*`ORB_SA_W-1:0] al_sa;
  reg [MAX_SOF*`ORB_SA_W-1:0] rd_sa;
  reg [MAX_SOF*`ORB_DESC_W-1:0] desc;
  reg [POL_W-1:0] dpol;
  reg [`ORB_DESC_W-1:0] d;
  reg [`ORB_SECY_W-1:0] secy;
  reg [`ORB_SA_W-1:0] rd_index;
  reg [`ORB_SA_W-1:0] al_index;
  reg [`ORB_SA_W-1:0] wr_index;
  reg [63:0] step_base;
  reg [31:0] alloc_high;
  reg [63:0] pn_step;
  reg high_used;

  // Token decode
  wire in_tok_on = in_valid && in_tok[`ORB_T_VALID];
  wire in_tok_secy = in_tok_on && in_tok[`ORB_T_OP] == `ORB_TOK_SECY;
  wire in_tok_an = in_tok_on && in_tok[`ORB_T_OP] == `ORB_TOK_TXSC_AN;
  wire [`ORB_SECY_W-1:0] in_tok_secy_index = in_tok[7+:`ORB_SECY_W];
  wire in_tok_secy_ok = in_tok[`ORB_T_INDEX] < SECY_COUNT;
  wire al_tok_on = al_valid_reg && al_tok_reg[`ORB_T_VALID];
  wire al_tok_inval = al_tok_on && al_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_INVAL;
  wire al_tok_setpn = al_tok_on && al_tok_reg[`ORB_T_OP] == `ORB_TOK_SA_VALID;
  wire [`ORB_SA_W-1:0] al_tok_sa = al_tok_reg[`ORB_T_INDEX];
  wire [63:0] al_tok_pn = al_tok_reg[16+:64];
  wire al_tok_hit = al_tok_sa < SA_COUNT;

  assign tok_ack_valid = adv && al_tok_on && al_tok_reg[`ORB_T_ACK];
  assign tok_ack_src   = al_tok_reg[`ORB_T_SRC];
  assign tok_ack_chan  = al_tok_chan_reg;

  // Policy and encoding AN, written as the token enters stage 1. Only the
  // protect bit of the policy is reset, so the rest of it is a table without
  // reset that must not take a write during reset.
  wire policy_write = adv && in_tok_secy && in_tok_secy_ok;
  wire an_write = adv && in_tok_an && in_tok_secy_ok;

  orb_regfile #(
      .DEPTH   (NUM_SECY),
      .WIDTH   (1),
      .ADDR_W  (`ORB_SECY_W),
      .RD_PORTS(MAX_SOF),
      .WR_PORTS(1),
      .RESET   (1)
  ) u_protect (
      .clk    (clk),
      .rst    (rst),
      .rd_addr(pol_secy_reg),
      .rd_data(protect_port),
      .wr_en  (policy_write),
      .wr_addr(in_tok_secy_index),
      .wr_data(in_tok[16+3])
  );

  orb_regfile #(
      .DEPTH   (NUM_SECY),
      .WIDTH   (POL_W - 1),
      .ADDR_W  (`ORB_SECY_W),
      .RD_PORTS(MAX_SOF),
      .WR_PORTS(1),
      .RESET   (0)
  ) u_policy (
      .clk    (clk),
      .rst    (rst),
      .rd_addr(pol_secy_reg),
      .rd_data(policy_port),
      .wr_en  (policy_write && !rst),
      .wr_addr(in_tok_secy_index),
      .wr_data({in_tok[16+44+:64], in_tok[16+4+:8]})
  );

  orb_regfile #(
      .DEPTH   (NUM_SECY),
      .WIDTH   (2),
      .ADDR_W  (`ORB_SECY_W),
      .RD_PORTS(MAX_SOF),
      .WR_PORTS(1),
      .RESET   (1)
  ) u_an (
      .clk    (clk),
      .rst    (rst),
      .rd_addr(pol_secy_reg),
      .rd_data(an_port),
      .wr_en  (an_write),
      .wr_addr(in_tok_secy_index),
      .wr_data(in_tok[16+:2])
  );

  always @(posedge clk) begin
    if (rst) begin
      pol_valid_reg <= 1'b0;
      pol_tok_reg   <= {TOK_KEEP{1'b0}};
      pol_tok_chan_reg <= {`ORB_CHAN_W{1'b0}};
      pol_start_reg <= {MAX_SOF{1'b0}};
      pol_chan_reg  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      pol_valid_reg <= in_valid;
      pol_tok_reg   <= in_valid ? in_tok[TOK_KEEP-1:0] : {TOK_KEEP{1'b0}};
      pol_tok_chan_reg <= in_tok[`ORB_T_CHAN];
      pol_start_reg <= in_valid ? in_start : {MAX_SOF{1'b0}};
      pol_chan_reg  <= in_chan;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      pol_beat_reg <= {in_data, in_sop, in_eop, in_empty, in_err, in_live};
      pol_sof_len_reg <= in_sof_len;
      pol_eapol_reg <= in_eapol;
      pol_action_reg <= in_action;
      pol_secy_reg <= in_secy;
    end
  end

  // Read policy per slot, a SecY beyond the table as zero
  always @(*) begin : policy_read
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      secy = pol_secy_reg[s*`ORB_SECY_W+:`ORB_SECY_W];
      pol_hit[s] = {{(`ORB_SA_W - `ORB_SECY_W) {1'b0}}, secy} < SECY_COUNT;
      pol_read[s*POL_W+:POL_W] = {
        policy_port[s*(POL_W-1)+:POL_W-1], protect_port[s]
      } & {POL_W{pol_hit[s]}};
      an_read[s*2+:2] = an_port[s*2+:2] & {2{pol_hit[s]}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      rd_tok_reg   <= {TOK_KEEP{1'b0}};
      rd_tok_chan_reg <= {`ORB_CHAN_W{1'b0}};
      rd_start_reg <= {MAX_SOF{1'b0}};
      rd_chan_reg  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      rd_valid_reg <= pol_valid_reg;
      rd_tok_reg   <= pol_tok_reg;
      rd_tok_chan_reg <= pol_tok_chan_reg;
      rd_start_reg <= pol_start_reg;
      rd_chan_reg  <= pol_chan_reg;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      rd_beat_reg    <= pol_beat_reg;
      rd_sof_len_reg <= pol_sof_len_reg;
      rd_eapol_reg   <= pol_eapol_reg;
      rd_action_reg  <= pol_action_reg;
      rd_secy_reg    <= pol_secy_reg;
      rd_pol_reg     <= pol_read;
      rd_an_reg      <= an_read;
    end
  end

  // Address the SA state per slot, the register read port last
  always @(*) begin : state_address
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      rd_sa[s*`ORB_SA_W+:`ORB_SA_W] = {
        1'b0, rd_secy_reg[s*`ORB_SECY_W+:`ORB_SECY_W], rd_an_reg[s*2+:2]
      };
      rd_index = rd_sa[s*`ORB_SA_W+:`ORB_SA_W];
      state_rd_addr[s*SA_ADDR_W+:SA_ADDR_W] = rd_index[SA_ADDR_W-1:0];
      state_hit[s] = rd_index < SA_COUNT;
    end
    state_rd_addr[MAX_SOF*SA_ADDR_W+:SA_ADDR_W] = sa_rd_addr[SA_ADDR_W-1:0];
    state_hit[MAX_SOF] = sa_rd_addr < SA_COUNT;
  end

  // Read SA state from the table only, an SA beyond it as zero
  always @(*) begin : state_read
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      in_use_read[s] = in_use_port[s] && state_hit[s];
      exhausted_read[s] = state_port[s*STATE_W+64] && state_hit[s];
      pn_read[s*64+:64] = state_port[s*STATE_W+:64] & {64{state_hit[s]}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      al_valid_reg <= 1'b0;
      al_tok_reg   <= {TOK_KEEP{1'b0}};
      al_tok_chan_reg <= {`ORB_CHAN_W{1'b0}};
      al_start_reg <= {MAX_SOF{1'b0}};
      al_chan_reg  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      al_valid_reg <= rd_valid_reg;
      al_tok_reg   <= rd_tok_reg;
      al_tok_chan_reg <= rd_tok_chan_reg;
      al_start_reg <= rd_start_reg;
      al_chan_reg  <= rd_chan_reg;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      al_beat_reg      <= rd_beat_reg;
      al_sof_len_reg   <= rd_sof_len_reg;
      al_eapol_reg     <= rd_eapol_reg;
      al_action_reg    <= rd_action_reg;
      al_secy_reg      <= rd_secy_reg;
      al_pol_reg       <= rd_pol_reg;
      al_an_reg        <= rd_an_reg;
      al_in_use_reg    <= in_use_read;
      al_exhausted_reg <= exhausted_read;
      al_pn_reg        <= pn_read;
    end
  end

  // Newest state per slot: table, then the beat ahead, then the own token
  always @(*) begin : state_forward
    integer s;
    integer p;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      al_sa[s*`ORB_SA_W+:`ORB_SA_W] = {
        1'b0, al_secy_reg[s*`ORB_SECY_W+:`ORB_SECY_W], al_an_reg[s*2+:2]
      };
      al_index = al_sa[s*`ORB_SA_W+:`ORB_SA_W];
      base_in_use[s] = al_in_use_reg[s];
      base_exhausted[s] = al_exhausted_reg[s];
      base_pn[s*64+:64] = al_pn_reg[s*64+:64];
      if (fw_tok_reg && fw_tok_sa_reg == al_index) begin
        base_in_use[s] = fw_tok_setpn_reg;
        if (fw_tok_setpn_reg) begin
          base_exhausted[s] = 1'b0;
          base_pn[s*64+:64] = fw_tok_pn_reg;
        end
      end
      for (p = 0; p < MAX_SOF; p = p + 1) begin
        if (fw_alloc_reg[p] && fw_sa_reg[p*`ORB_SA_W+:`ORB_SA_W] == al_index) begin
          base_exhausted[s] = fw_exhausted_reg[p];
          base_pn[s*64+:64] = fw_pn_reg[p*64+:64];
        end
      end
      if ((al_tok_inval || al_tok_setpn) && al_tok_sa == al_index) begin
        base_in_use[s] = al_tok_setpn;
      end
      if (al_tok_setpn && al_tok_sa == al_index) begin
        base_exhausted[s] = 1'b0;
        base_pn[s*64+:64] = al_tok_pn;
      end
    end
  end

  // Add every step a beat can take from the base in parallel, with its last-PN flag
  always @(*) begin : pn_steps
    integer s;
    integer j;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      xpn_slot[s] = al_pol_reg[s*POL_W+8];
      step_base   = base_pn[s*64+:64];
      for (j = 0; j < STEP_N; j = j + 1) begin
        pn_step = {32'd0, j[31:0]};
        step_pn[(s*STEP_N+j)*64+:64] = step_base + pn_step;
        pn_step = ~pn_step;
        step_last[s*STEP_N+j] = xpn_slot[s] ? (step_base == pn_step) : (step_base[31:0] == pn_step[31:0]);
      end
    end
  end

  // Allocate PNs in slot order, counting the earlier slots of the same SA
  always @(*) begin : pn_allocate
    integer s;
    integer p;
    integer ahead;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      protect[s] = al_valid_reg && al_start_reg[s] && !al_eapol_reg[s] &&
          al_action_reg[s*2+:2] == `ORB_ACT_PROTECT && al_pol_reg[s*POL_W];
      alloc_high = base_pn[s*64+32+:32];
      high_used = !xpn_slot[s] && alloc_high != 32'd0;
      ahead = 0;
      exhausted[s] = base_exhausted[s] || high_used;
      for (p = 0; p < s; p = p + 1) begin
        if (alloc[p] && al_sa[p*`ORB_SA_W+:`ORB_SA_W] == al_sa[s*`ORB_SA_W+:`ORB_SA_W]) begin
          if (step_last[s*STEP_N+ahead]) exhausted[s] = 1'b1;
          ahead = ahead + 1;
        end
      end
      alloc[s] = protect[s] && base_in_use[s] && !exhausted[s];
      last_use[s] = step_last[s*STEP_N+ahead];
      pn_use[s*64+:64] = step_pn[(s*STEP_N+ahead)*64+:64];
      pn_after[s*64+:64] = last_use[s] ? step_pn[(s*STEP_N+ahead)*64+:64] :
          step_pn[(s*STEP_N+ahead+1)*64+:64];
    end
  end

  // Build the descriptor per slot
  always @(*) begin : descriptor_build
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      dpol = al_pol_reg[s*POL_W+:POL_W];
      d = {`ORB_DESC_W{1'b0}};
      if (!al_start_reg[s]) d[`ORB_D_OUTCOME] = `ORB_ETX_PENDING;
      else if (al_eapol_reg[s]) d[`ORB_D_OUTCOME] = `ORB_ETX_EAPOL;
      else if (al_action_reg[s*2+:2] == `ORB_ACT_BYPASS) d[`ORB_D_OUTCOME] = `ORB_ETX_UNTAGGED;
      else if (al_action_reg[s*2+:2] != `ORB_ACT_PROTECT) d[`ORB_D_OUTCOME] = `ORB_ETX_DROP_RULE;
      else if (!dpol[0]) d[`ORB_D_OUTCOME] = `ORB_ETX_UNTAGGED;
      else if (!base_in_use[s]) d[`ORB_D_OUTCOME] = `ORB_ETX_DROP_NOSA;
      else if (exhausted[s]) d[`ORB_D_OUTCOME] = `ORB_ETX_DROP_EXHAUSTED;
      else if (dpol[4]) d[`ORB_D_OUTCOME] = `ORB_ETX_ENCRYPTED;
      else d[`ORB_D_OUTCOME] = `ORB_ETX_PROTECTED;
      d[`ORB_D_GCM_EN] = alloc[s];
      d[`ORB_D_CONF] = dpol[4];
      d[`ORB_D_OFFSET] = dpol[6:5];
      d[`ORB_D_TAG_LONG] = dpol[1];
      d[`ORB_D_SUITE] = dpol[8:7];
      d[`ORB_D_ES] = dpol[2] && !dpol[1];
      d[`ORB_D_SCB] = dpol[3] && !dpol[1];
      d[`ORB_D_AN] = al_an_reg[s*2+:2];
      d[`ORB_D_SECY] = al_eapol_reg[s] ? {`ORB_SECY_W{1'b0}} : al_secy_reg[s*`ORB_SECY_W+:`ORB_SECY_W];
      d[`ORB_D_SC] = {1'b0, d[`ORB_D_SECY]};
      d[`ORB_D_SA] = {1'b0, d[`ORB_D_SECY], al_an_reg[s*2+:2]};
      d[`ORB_D_SCI] = dpol[72:9];
      d[`ORB_D_PN] = pn_use[s*64+:64];
      d[`ORB_D_EAPOL] = al_eapol_reg[s];
      desc[s*`ORB_DESC_W+:`ORB_DESC_W] = d;
    end
  end

  // Key store selection, counted in the cycle the stage advances
  always @(*) begin : selection
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      sel_valid[s] = adv && alloc[s];
      sel_sa[s*`ORB_SA_W+:`ORB_SA_W] = al_sa[s*`ORB_SA_W+:`ORB_SA_W];
    end
  end

  // Write SA state. The token has write port 0 and slot s port s + 1, and a
  // higher port wins, so a later slot overrides an earlier one and an
  // allocation overrides the token of its beat. Allocations leave in_use.
  always @(*) begin : state_write
    integer s;
    state_wr_en[0] = adv && al_tok_setpn && al_tok_hit;
    state_wr_addr[0+:SA_ADDR_W] = al_tok_sa[SA_ADDR_W-1:0];
    state_wr_data[0+:STATE_W] = {1'b0, al_tok_pn};
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      wr_index = al_sa[s*`ORB_SA_W+:`ORB_SA_W];
      state_wr_en[ALLOC_PORT+s] = adv && alloc[s] && wr_index < SA_COUNT;
      state_wr_addr[(ALLOC_PORT+s)*SA_ADDR_W+:SA_ADDR_W] = wr_index[SA_ADDR_W-1:0];
      state_wr_data[(ALLOC_PORT+s)*STATE_W+:STATE_W] = {last_use[s], pn_after[s*64+:64]};
    end
  end

  orb_regfile #(
      .DEPTH   (NUM_SA),
      .WIDTH   (1),
      .ADDR_W  (SA_ADDR_W),
      .RD_PORTS(SA_PORTS),
      .WR_PORTS(1),
      .RESET   (1)
  ) u_in_use (
      .clk    (clk),
      .rst    (rst),
      .rd_addr(state_rd_addr),
      .rd_data(in_use_port),
      .wr_en  (adv && (al_tok_inval || al_tok_setpn) && al_tok_hit),
      .wr_addr(al_tok_sa[SA_ADDR_W-1:0]),
      .wr_data(al_tok_setpn)
  );

  orb_regfile #(
      .DEPTH   (NUM_SA),
      .WIDTH   (STATE_W),
      .ADDR_W  (SA_ADDR_W),
      .RD_PORTS(SA_PORTS),
      .WR_PORTS(SA_PORTS),
      .RESET   (1)
  ) u_state (
      .clk    (clk),
      .rst    (rst),
      .rd_addr(state_rd_addr),
      .rd_data(state_port),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data)
  );

  // Keep the writes of this beat for the beat behind
  always @(posedge clk) begin
    if (rst) begin
      fw_alloc_reg <= {MAX_SOF{1'b0}};
      fw_tok_reg   <= 1'b0;
    end else if (adv) begin
      fw_alloc_reg <= alloc;
      fw_tok_reg   <= al_tok_inval || al_tok_setpn;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      fw_sa_reg        <= al_sa;
      fw_pn_reg        <= pn_after;
      fw_exhausted_reg <= last_use;
      fw_tok_setpn_reg <= al_tok_setpn;
      fw_tok_sa_reg    <= al_tok_sa;
      fw_tok_pn_reg    <= al_tok_pn;
    end
  end

  // Output stage. The beat register has no reset, so its marks are cleared
  // without a valid beat.
  wire [NUM_SEG-1:0] al_mask = {NUM_SEG{al_valid_reg}};
  wire [NUM_SEG-1:0] al_sop = al_beat_reg[NUM_SEG*(3+`ORB_EMPTY_W)+:NUM_SEG] & al_mask;
  wire [NUM_SEG-1:0] al_eop = al_beat_reg[NUM_SEG*(2+`ORB_EMPTY_W)+:NUM_SEG] & al_mask;
  wire [NUM_SEG-1:0] al_err = al_beat_reg[NUM_SEG+:NUM_SEG] & al_mask;

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_live  <= {NUM_SEG{1'b0}};
      out_sop   <= {NUM_SEG{1'b0}};
      out_eop   <= {NUM_SEG{1'b0}};
      out_err   <= {NUM_SEG{1'b0}};
      out_chan  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      out_valid <= al_valid_reg;
      out_chan  <= al_chan_reg;
      out_live  <= al_valid_reg ? al_beat_reg[0+:NUM_SEG] : {NUM_SEG{1'b0}};
      out_sop   <= al_sop;
      out_eop   <= al_eop;
      out_err   <= al_err;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data <= al_beat_reg[NUM_SEG*(4+`ORB_EMPTY_W)+:`ORB_SEG_W*NUM_SEG];
      out_empty <= al_beat_reg[NUM_SEG*2+:`ORB_EMPTY_W*NUM_SEG];
      out_desc <= desc;
      out_sof_len <= al_sof_len_reg;
    end
  end

  // Threshold and exhaustion events
  always @(posedge clk) begin : event_stage
    integer s;
    if (rst) begin
      ev_fresh_reg <= {MAX_SOF{1'b0}};
      ev_alloc_reg <= {MAX_SOF{1'b0}};
      ev_last_reg <= {MAX_SOF{1'b0}};
      ev_exh_drop_reg <= {MAX_SOF{1'b0}};
    end else begin
      ev_fresh_reg <= adv ? {MAX_SOF{al_valid_reg}} : {MAX_SOF{1'b0}};
      if (adv) begin
        ev_alloc_reg <= alloc;
        ev_last_reg  <= alloc & last_use;
        for (s = 0; s < MAX_SOF; s = s + 1) begin
          ev_exh_drop_reg[s] <= protect[s] && base_in_use[s] && exhausted[s];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      ev_pn_reg  <= pn_use;
      ev_xpn_reg <= xpn_slot;
      ev_sa_reg  <= al_sa;
    end
  end

  always @(posedge clk) begin : event_out
    integer s;
    if (rst) begin
      pn_evt_thr <= {MAX_SOF{1'b0}};
      pn_evt_exh <= {MAX_SOF{1'b0}};
    end else begin
      for (s = 0; s < MAX_SOF; s = s + 1) begin
        pn_evt_thr[s] <= ev_fresh_reg[s] && ev_alloc_reg[s] &&
            (ev_xpn_reg[s] ? ev_pn_reg[s*64+:64] >= cfg_pn_thr64
                           : ev_pn_reg[s*64+:32] >= cfg_pn_thr32);
        pn_evt_exh[s] <= ev_fresh_reg[s] && (ev_exh_drop_reg[s] || ev_last_reg[s]);
      end
    end
  end

  always @(posedge clk) begin
    pn_evt_sa <= ev_sa_reg;
  end

  // Register read port
  always @(posedge clk) begin : register_read
    if (rst) begin
      sa_rd_in_use    <= 1'b0;
      sa_rd_exhausted <= 1'b0;
      sa_rd_next_pn   <= 64'd0;
    end else begin
      sa_rd_in_use    <= in_use_port[MAX_SOF] && state_hit[MAX_SOF];
      sa_rd_exhausted <= state_port[MAX_SOF*STATE_W+64] && state_hit[MAX_SOF];
      sa_rd_next_pn   <= state_port[MAX_SOF*STATE_W+:64] & {64{state_hit[MAX_SOF]}};
    end
  end

endmodule
