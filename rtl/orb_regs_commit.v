// Write channel, commit tokens and install commands

`include "orb_macsec_defs.vh"

module orb_regs_commit (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       accept_ok,
    // AXI4-Lite write channels
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    // Only the commit and install command fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ORB_AXI_DATA_W-1:0] s_axil_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    // Write decode
    input  wire                       wr_error,
    input  wire                       wr_is_commit,
    input  wire                       wr_is_rxsc,
    input  wire                       wr_is_etx_cmd,
    input  wire                       wr_is_irx_cmd,
    output wire                       wr_fire,
    // Tokens to the direction pipelines
    output wire                       etx_tok_valid,
    input  wire                       etx_tok_ready,
    output wire [     `ORB_TOK_W-1:0] etx_tok,
    output wire                       irx_tok_valid,
    input  wire                       irx_tok_ready,
    output wire [     `ORB_TOK_W-1:0] irx_tok,
    input  wire                       irx_tok_ack_valid,
    input  wire                       irx_tok_ack_src,
    // Tokens from the key store
    input  wire                       ks_etx_tok_valid,
    output wire                       ks_etx_tok_ready,
    input  wire [     `ORB_TOK_W-1:0] ks_etx_tok,
    input  wire                       ks_irx_tok_valid,
    output wire                       ks_irx_tok_ready,
    input  wire [     `ORB_TOK_W-1:0] ks_irx_tok,
    // Receive SC drain query
    output wire [      `ORB_SC_W-1:0] q_sc,
    input  wire                       q_sc_idle,
    // Staged records
    input  wire [`ORB_RULE_REC_W-1:0] stage_rule,
    input  wire [  `ORB_POLICY_W-1:0] stage_policy,
    input  wire [                1:0] stage_txsc_an,
    input  wire [               63:0] stage_lowpn,
    input  wire [    `ORB_RXSC_W-1:0] stage_rxsc,
    input  wire [    `ORB_PORT_W-1:0] stage_port,
    input  wire [              255:0] stage_etx_key,
    input  wire [               95:0] stage_etx_salt,
    input  wire [               31:0] stage_etx_ssci,
    input  wire [               63:0] stage_etx_pn,
    input  wire [              255:0] stage_irx_key,
    input  wire [               95:0] stage_irx_salt,
    input  wire [               31:0] stage_irx_ssci,
    input  wire [               63:0] stage_irx_pn,
    // Install commands
    output wire                       etx_inst_valid,
    input  wire                       etx_inst_ready,
    output wire                       etx_inst_op,
    output wire [      `ORB_SA_W-1:0] etx_inst_slot,
    output wire                       etx_inst_k256,
    output wire [              255:0] etx_inst_key,
    output wire [               95:0] etx_inst_salt,
    output wire [               31:0] etx_inst_ssci,
    output wire [               63:0] etx_inst_pn,
    output wire                       irx_inst_valid,
    input  wire                       irx_inst_ready,
    output wire                       irx_inst_op,
    output wire [      `ORB_SA_W-1:0] irx_inst_slot,
    output wire                       irx_inst_k256,
    output wire [              255:0] irx_inst_key,
    output wire [               95:0] irx_inst_salt,
    output wire [               31:0] irx_inst_ssci,
    output wire [               63:0] irx_inst_pn
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Write channel states
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_RESP = 3'd1;
  localparam [2:0] W_TOKEN = 3'd2;
  localparam [2:0] W_INST = 3'd3;
  localparam [2:0] W_RXSC_ACK = 3'd4;
  localparam [2:0] W_RXSC_SETTLE = 3'd5;
  localparam [2:0] W_RXSC_DRAIN = 3'd6;
  localparam [2:0] W_RXSC_TOKEN = 3'd7;

  reg  [                2:0] wstate_reg;
  reg  [                1:0] bresp_reg;
  reg  [  `ORB_TOK_OP_W-1:0] commit_op_reg;
  reg  [      `ORB_SA_W-1:0] commit_index_reg;
  reg                        inst_dir_reg;
  reg  [                1:0] settle_reg;

  reg                        etx_cmd_op_reg;
  reg                        etx_cmd_k256_reg;
  reg  [      `ORB_SA_W-1:0] etx_cmd_slot_reg;
  reg                        irx_cmd_op_reg;
  reg                        irx_cmd_k256_reg;
  reg  [      `ORB_SA_W-1:0] irx_cmd_slot_reg;

  reg  [`ORB_TOK_DATA_W-1:0] tok_data;
  reg  [     `ORB_TOK_W-1:0] tok_word;

  wire                       etx_free;
  wire                       irx_free;
  wire                       regs_etx_valid;
  wire                       regs_irx_valid;
  wire                       regs_tok_fire;
  wire                       inst_fire;
  wire                       resp_now;
  wire [     `ORB_TOK_W-1:0] regs_tok;

  // Token slots are free when the key store is not using them
  assign etx_free = etx_tok_ready && !ks_etx_tok_valid;
  assign irx_free = irx_tok_ready && !ks_irx_tok_valid;

  // Accept address and data together
  // The receive SC commit sends its stop token in the accepting cycle, so it
  // waits for a free ingress token slot before it is accepted.
  assign wr_fire = accept_ok && (wstate_reg == W_IDLE) && s_axil_awvalid && s_axil_wvalid &&
      (!wr_is_rxsc || irx_free);
  assign s_axil_awready = wr_fire;
  assign s_axil_wready = wr_fire;

  // Build the commit token
  // The stop token of a receive SC commit is built from the write data
  // because it leaves in the accepting cycle.
  always @(*) begin
    tok_data = {`ORB_TOK_DATA_W{1'b0}};
    tok_word = {`ORB_TOK_W{1'b0}};
    tok_word[`ORB_T_VALID] = 1'b1;
    tok_word[`ORB_T_SRC] = `ORB_TOK_SRC_REGS;
    if (wstate_reg == W_IDLE) begin
      tok_word[`ORB_T_OP] = `ORB_TOK_RXSC_OFF;
      tok_word[`ORB_T_ACK] = 1'b1;
      tok_word[`ORB_T_INDEX] = s_axil_wdata[`ORB_COMMIT_INDEX];
    end else begin
      tok_word[`ORB_T_OP] = commit_op_reg;
      tok_word[`ORB_T_INDEX] = commit_index_reg;
      case (commit_op_reg)
        `ORB_TOK_RULE: tok_data[`ORB_RULE_REC_W-1:0] = stage_rule;
        `ORB_TOK_SECY: tok_data[`ORB_POLICY_W-1:0] = stage_policy;
        `ORB_TOK_TXSC_AN: tok_data[1:0] = stage_txsc_an;
        `ORB_TOK_LOWPN: tok_data[63:0] = stage_lowpn;
        `ORB_TOK_RXSC: tok_data[`ORB_RXSC_W-1:0] = stage_rxsc;
        `ORB_TOK_PORT: tok_data[`ORB_PORT_W-1:0] = stage_port;
        default: tok_data = {`ORB_TOK_DATA_W{1'b0}};
      endcase
    end
    tok_word[`ORB_T_DATA] = tok_data;
  end
  assign regs_tok = tok_word;

  // Offer commit tokens only into free slots, so an offer always transfers
  // and the key store keeps its own offers stable.
  assign regs_etx_valid = (wstate_reg == W_TOKEN) && (
      ((commit_op_reg == `ORB_TOK_SECY || commit_op_reg == `ORB_TOK_PORT) && etx_free && irx_free) ||
      ((commit_op_reg == `ORB_TOK_RULE || commit_op_reg == `ORB_TOK_TXSC_AN) && etx_free));
  assign regs_irx_valid = (wr_fire && wr_is_rxsc) ||
      ((wstate_reg == W_RXSC_TOKEN) && irx_free) ||
      ((wstate_reg == W_TOKEN) && (
      ((commit_op_reg == `ORB_TOK_SECY || commit_op_reg == `ORB_TOK_PORT) && etx_free && irx_free) ||
      (commit_op_reg == `ORB_TOK_LOWPN && irx_free)));
  assign regs_tok_fire = ((wstate_reg == W_TOKEN) && (regs_etx_valid || regs_irx_valid)) ||
      ((wstate_reg == W_RXSC_TOKEN) && regs_irx_valid);

  // Merge with the key store tokens
  assign etx_tok_valid = ks_etx_tok_valid || regs_etx_valid;
  assign etx_tok = ks_etx_tok_valid ? ks_etx_tok : regs_tok;
  assign ks_etx_tok_ready = etx_tok_ready;
  assign irx_tok_valid = ks_irx_tok_valid || regs_irx_valid;
  assign irx_tok = ks_irx_tok_valid ? ks_irx_tok : regs_tok;
  assign ks_irx_tok_ready = irx_tok_ready;

  // Install commands
  assign etx_inst_valid = (wstate_reg == W_INST) && !inst_dir_reg;
  assign irx_inst_valid = (wstate_reg == W_INST) && inst_dir_reg;
  assign inst_fire = (etx_inst_valid && etx_inst_ready) || (irx_inst_valid && irx_inst_ready);
  assign etx_inst_op = etx_cmd_op_reg;
  assign etx_inst_slot = etx_cmd_slot_reg;
  assign etx_inst_k256 = etx_cmd_k256_reg;
  assign etx_inst_key = {stage_etx_key[255:128], etx_inst_k256 ? stage_etx_key[127:0] : 128'd0};
  assign etx_inst_salt = stage_etx_salt;
  assign etx_inst_ssci = stage_etx_ssci;
  assign etx_inst_pn = stage_etx_pn;
  assign irx_inst_op = irx_cmd_op_reg;
  assign irx_inst_slot = irx_cmd_slot_reg;
  assign irx_inst_k256 = irx_cmd_k256_reg;
  assign irx_inst_key = {stage_irx_key[255:128], irx_inst_k256 ? stage_irx_key[127:0] : 128'd0};
  assign irx_inst_salt = stage_irx_salt;
  assign irx_inst_ssci = stage_irx_ssci;
  assign irx_inst_pn = stage_irx_pn;

  // Give the write response in the cycle the token or command is taken
  assign resp_now = regs_tok_fire || inst_fire;
  assign s_axil_bvalid = !rst && ((wstate_reg == W_RESP) || resp_now);
  assign s_axil_bresp = bresp_reg;

  assign q_sc = commit_index_reg[`ORB_SC_W-1:0];

  // Write channel
  always @(posedge clk) begin
    if (rst) begin
      wstate_reg <= W_IDLE;
      bresp_reg <= RESP_OKAY;
      commit_op_reg <= `ORB_TOK_NOP;
      commit_index_reg <= {`ORB_SA_W{1'b0}};
      inst_dir_reg <= 1'b0;
      settle_reg <= 2'd0;
    end else begin
      case (wstate_reg)
        W_IDLE: begin
          if (wr_fire) begin
            bresp_reg <= wr_error ? RESP_SLVERR : RESP_OKAY;
            commit_op_reg <= s_axil_wdata[`ORB_COMMIT_OP];
            commit_index_reg <= s_axil_wdata[`ORB_COMMIT_INDEX];
            inst_dir_reg <= wr_is_irx_cmd;
            if (wr_error) begin
              wstate_reg <= W_RESP;
            end else if (wr_is_rxsc) begin
              wstate_reg <= W_RXSC_ACK;
            end else if (wr_is_commit) begin
              wstate_reg <= W_TOKEN;
            end else if (wr_is_etx_cmd || wr_is_irx_cmd) begin
              wstate_reg <= W_INST;
            end else begin
              wstate_reg <= W_RESP;
            end
          end
        end
        W_RESP: begin
          if (s_axil_bready) wstate_reg <= W_IDLE;
        end
        W_TOKEN, W_INST, W_RXSC_TOKEN: begin
          if (resp_now) wstate_reg <= s_axil_bready ? W_IDLE : W_RESP;
        end
        W_RXSC_ACK: begin
          settle_reg <= 2'd0;
          if (irx_tok_ack_valid && irx_tok_ack_src == `ORB_TOK_SRC_REGS) begin
            wstate_reg <= W_RXSC_SETTLE;
          end
        end
        W_RXSC_SETTLE: begin
          // Wait two cycles so that a registered idle flag has seen the
          // frames counted up at the acknowledging stage.
          settle_reg <= settle_reg + 2'd1;
          if (settle_reg == 2'd1) wstate_reg <= W_RXSC_DRAIN;
        end
        default: begin
          if (q_sc_idle) wstate_reg <= W_RXSC_TOKEN;
        end
      endcase
    end
  end

  // Hold the install commands
  always @(posedge clk) begin
    if (rst) begin
      etx_cmd_op_reg   <= 1'b0;
      etx_cmd_k256_reg <= 1'b0;
      etx_cmd_slot_reg <= {`ORB_SA_W{1'b0}};
      irx_cmd_op_reg   <= 1'b0;
      irx_cmd_k256_reg <= 1'b0;
      irx_cmd_slot_reg <= {`ORB_SA_W{1'b0}};
    end else if (wr_fire && !wr_error && wr_is_etx_cmd) begin
      etx_cmd_op_reg   <= s_axil_wdata[`ORB_INST_CMD_OP];
      etx_cmd_k256_reg <= s_axil_wdata[`ORB_INST_CMD_K256];
      etx_cmd_slot_reg <= s_axil_wdata[`ORB_INST_CMD_SLOT];
    end else if (wr_fire && !wr_error && wr_is_irx_cmd) begin
      irx_cmd_op_reg   <= s_axil_wdata[`ORB_INST_CMD_OP];
      irx_cmd_k256_reg <= s_axil_wdata[`ORB_INST_CMD_K256];
      irx_cmd_slot_reg <= s_axil_wdata[`ORB_INST_CMD_SLOT];
    end
  end

endmodule
