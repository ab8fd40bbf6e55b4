// Write channel, commit tokens and install commands

`include "orb_macsec_defs.vh"

module orb_regs_commit #(
    parameter integer NUM_SECY = 64,
    parameter integer NUM_RXSC = 128,
    parameter integer NUM_RULE = 64,
    parameter integer NUM_CHAN = 1
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          chan_en,
    input  wire                          accept_ok,
    // AXI4-Lite write channels
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    // Only the commit and install command fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ORB_AXI_DATA_W-1:0] s_axil_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    output wire [                   1:0] s_axil_bresp,
    // Write decode
    input  wire                          wr_error,
    input  wire                          wr_is_commit,
    input  wire                          wr_is_rxsc,
    input  wire                          wr_is_etx_cmd,
    input  wire                          wr_is_irx_cmd,
    output wire                          wr_fire,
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
    // Staged records
    input  wire [   `ORB_RULE_REC_W-1:0] stage_rule,
    input  wire [     `ORB_POLICY_W-1:0] stage_policy,
    input  wire [                   1:0] stage_txsc_an,
    input  wire [                  63:0] stage_lowpn,
    input  wire [       `ORB_RXSC_W-1:0] stage_rxsc,
    input  wire [       `ORB_PORT_W-1:0] stage_port,
    input  wire [                 255:0] stage_etx_key,
    input  wire [                  95:0] stage_etx_salt,
    input  wire [                  31:0] stage_etx_ssci,
    input  wire [                  63:0] stage_etx_pn,
    input  wire [                 255:0] stage_irx_key,
    input  wire [                  95:0] stage_irx_salt,
    input  wire [                  31:0] stage_irx_ssci,
    input  wire [                  63:0] stage_irx_pn,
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
    output wire                          irx_inst_valid,
    input  wire                          irx_inst_ready,
    output wire                          irx_inst_op,
    output wire [         `ORB_SA_W-1:0] irx_inst_slot,
    output wire                          irx_inst_k256,
    output wire [                 255:0] irx_inst_key,
    output wire [                  95:0] irx_inst_salt,
    output wire [                  31:0] irx_inst_ssci,
    output wire [                  63:0] irx_inst_pn,
    // Channel of the presented install commands
    output wire [       `ORB_CHAN_W-1:0] etx_inst_chan,
    output wire [       `ORB_CHAN_W-1:0] irx_inst_chan
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Write channel states
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_RESP = 3'd1;
  localparam [2:0] W_TOKEN = 3'd2;
  localparam [2:0] W_INST = 3'd3;
  localparam [2:0] W_RXSC_HOLD = 3'd4;

  // Receive SC commit states, one machine per channel
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_ACK = 3'd1;
  localparam [2:0] R_SETTLE = 3'd2;
  localparam [2:0] R_DRAIN = 3'd3;
  localparam [2:0] R_TOKEN = 3'd4;

  // Index bits above one channel's part of each table
  localparam integer SECY_LSB = $clog2(NUM_SECY / NUM_CHAN);
  localparam integer RULE_LSB = $clog2(NUM_RULE / NUM_CHAN);
  localparam integer RXSC_LSB = $clog2(NUM_RXSC / NUM_CHAN);
  localparam integer TXSA_LSB = $clog2(4 * NUM_SECY / NUM_CHAN);
  localparam integer RXSA_LSB = $clog2(4 * NUM_RXSC / NUM_CHAN);
  localparam integer CHAN_IDX_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Channel of a token, 0 in the base mode
  function automatic [`ORB_CHAN_W-1:0] token_chan;
    input on;
    input [`ORB_TOK_OP_W-1:0] op;
    input [`ORB_SA_W-1:0] index;
    // Only the channel bits of the shifted index are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [`ORB_SA_W-1:0] part;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (op)
        `ORB_TOK_RULE: part = index >> RULE_LSB;
        `ORB_TOK_SECY, `ORB_TOK_TXSC_AN: part = index >> SECY_LSB;
        `ORB_TOK_LOWPN: part = index >> RXSA_LSB;
        `ORB_TOK_RXSC, `ORB_TOK_RXSC_OFF: part = index >> RXSC_LSB;
        `ORB_TOK_PORT: part = index;
        default: part = {`ORB_SA_W{1'b0}};
      endcase
      token_chan = (on && NUM_CHAN > 1) ? part[`ORB_CHAN_W-1:0] : {`ORB_CHAN_W{1'b0}};
    end
  endfunction

  reg  [                     2:0] wstate_reg;
  reg  [                     1:0] bresp_reg;
  reg  [       `ORB_TOK_OP_W-1:0] commit_op_reg;
  reg  [           `ORB_SA_W-1:0] commit_index_reg;
  reg                             inst_dir_reg;

  reg                             etx_cmd_op_reg;
  reg                             etx_cmd_k256_reg;
  reg  [           `ORB_SA_W-1:0] etx_cmd_slot_reg;
  reg                             irx_cmd_op_reg;
  reg                             irx_cmd_k256_reg;
  reg  [           `ORB_SA_W-1:0] irx_cmd_slot_reg;

  reg  [     `ORB_TOK_DATA_W-1:0] tok_data;
  reg  [          `ORB_TOK_W-1:0] tok_word;
  reg  [          `ORB_TOK_W-1:0] rxsc_word;

  wire                            chan_on;
  wire [            NUM_CHAN-1:0] etx_free;
  wire [            NUM_CHAN-1:0] irx_free;
  wire [         `ORB_CHAN_W-1:0] commit_chan;
  wire                            commit_etx_free;
  wire                            commit_irx_free;
  wire                            regs_etx_valid;
  wire                            regs_irx_valid;
  wire                            regs_tok_fire;
  wire                            commit_etx_valid;
  wire                            commit_irx_valid;
  // Only the channel bits of the shifted slot are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           `ORB_SA_W-1:0] etx_cmd_part;
  wire [           `ORB_SA_W-1:0] irx_cmd_part;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            inst_fire;
  wire                            resp_now;
  wire [          `ORB_TOK_W-1:0] regs_tok;
  wire [         `ORB_CHAN_W-1:0] wr_rxsc_chan;
  wire [         `ORB_CHAN_W-1:0] ack_chan;
  wire                            commit_uses_irx;
  wire                            rxsc_held;
  wire                            rxsc_offer;
  wire                            rxsc_fire;
  wire [            NUM_CHAN-1:0] rxsc_busy;
  wire [            NUM_CHAN-1:0] rxsc_want;
  wire [  NUM_CHAN*`ORB_SA_W-1:0] rxsc_index_all;
  wire [NUM_CHAN*`ORB_RXSC_W-1:0] rxsc_rec_all;
  reg                             rxsc_any;
  reg  [          CHAN_IDX_W-1:0] rxsc_pick;

  assign chan_on = chan_en && (NUM_CHAN > 1);
  assign wr_rxsc_chan = token_chan(chan_on, `ORB_TOK_RXSC, s_axil_wdata[`ORB_COMMIT_INDEX]);
  assign ack_chan = chan_on ? irx_tok_ack_chan : {`ORB_CHAN_W{1'b0}};

  // A channel's token slot is free when the channel has credit and the key
  // store is not using the slot. The key store offers a token only with its
  // channel's credit, so its offer always takes the slot.
  assign etx_free = etx_tok_ready & {NUM_CHAN{!ks_etx_tok_valid}};
  assign irx_free = irx_tok_ready & {NUM_CHAN{!ks_irx_tok_valid}};
  assign commit_chan = token_chan(chan_on, commit_op_reg, commit_index_reg);
  assign commit_etx_free = etx_free[commit_chan[CHAN_IDX_W-1:0]];
  assign commit_irx_free = irx_free[commit_chan[CHAN_IDX_W-1:0]];

  // Hold a receive SC commit while its channel has one pending
  assign rxsc_held = rxsc_busy[wr_rxsc_chan[CHAN_IDX_W-1:0]] || rxsc_any;

  // Accept address and data together
  // The receive SC commit sends its stop token in the accepting cycle, so it
  // waits for a free ingress token slot of its channel before it is accepted.
  assign wr_fire = accept_ok && (wstate_reg == W_IDLE) && s_axil_awvalid && s_axil_wvalid &&
      (!wr_is_rxsc || (irx_free[wr_rxsc_chan[CHAN_IDX_W-1:0]] && !rxsc_held));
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
      tok_word[`ORB_T_CHAN] = wr_rxsc_chan;
    end else begin
      tok_word[`ORB_T_OP] = commit_op_reg;
      tok_word[`ORB_T_INDEX] = commit_index_reg;
      tok_word[`ORB_T_CHAN] = commit_chan;
      case (commit_op_reg)
        `ORB_TOK_RULE: tok_data[`ORB_RULE_REC_W-1:0] = stage_rule;
        `ORB_TOK_SECY: tok_data[`ORB_POLICY_W-1:0] = stage_policy;
        `ORB_TOK_TXSC_AN: tok_data[1:0] = stage_txsc_an;
        `ORB_TOK_LOWPN: tok_data[63:0] = stage_lowpn;
        `ORB_TOK_PORT: tok_data[`ORB_PORT_W-1:0] = stage_port;
        default: tok_data = {`ORB_TOK_DATA_W{1'b0}};
      endcase
    end
    tok_word[`ORB_T_DATA] = tok_data;
  end
  assign regs_tok = tok_word;

  // Build the receive SC token of the channel whose SC has drained
  always @(*) begin
    rxsc_word = {`ORB_TOK_W{1'b0}};
    rxsc_word[`ORB_T_VALID] = 1'b1;
    rxsc_word[`ORB_T_SRC] = `ORB_TOK_SRC_REGS;
    rxsc_word[`ORB_T_OP] = `ORB_TOK_RXSC;
    rxsc_word[`ORB_T_INDEX] = rxsc_index_all[`ORB_SA_W*rxsc_pick+:`ORB_SA_W];
    rxsc_word[`ORB_T_CHAN] =
        token_chan(chan_on, `ORB_TOK_RXSC, rxsc_index_all[`ORB_SA_W*rxsc_pick+:`ORB_SA_W]);
    rxsc_word[`ORB_T_DATA] = {
      {(`ORB_TOK_DATA_W - `ORB_RXSC_W) {1'b0}}, rxsc_rec_all[`ORB_RXSC_W*rxsc_pick+:`ORB_RXSC_W]
    };
  end

  // Offer commit tokens only into free slots of their channel, so an offer
  // always transfers. A commit token that can go now goes ahead of a receive
  // SC token, and one that waits for its channel's credit lets it pass.
  assign commit_etx_valid = (wstate_reg == W_TOKEN) && (
      ((commit_op_reg == `ORB_TOK_SECY || commit_op_reg == `ORB_TOK_PORT) &&
      commit_etx_free && commit_irx_free) ||
      ((commit_op_reg == `ORB_TOK_RULE || commit_op_reg == `ORB_TOK_TXSC_AN) && commit_etx_free));
  assign commit_irx_valid = (wstate_reg == W_TOKEN) && (
      ((commit_op_reg == `ORB_TOK_SECY || commit_op_reg == `ORB_TOK_PORT) &&
      commit_etx_free && commit_irx_free) ||
      (commit_op_reg == `ORB_TOK_LOWPN && commit_irx_free));
  assign commit_uses_irx = commit_irx_valid;
  assign rxsc_offer = rxsc_any && !commit_uses_irx;
  assign rxsc_fire = rxsc_offer;
  assign regs_etx_valid = commit_etx_valid;
  assign regs_irx_valid = (wr_fire && wr_is_rxsc) ||
      ((wstate_reg == W_TOKEN) && (
      ((commit_op_reg == `ORB_TOK_SECY || commit_op_reg == `ORB_TOK_PORT) &&
      commit_etx_free && commit_irx_free) ||
      (commit_op_reg == `ORB_TOK_LOWPN && commit_irx_free))) || rxsc_offer;
  assign regs_tok_fire = commit_etx_valid || commit_irx_valid;

  // Merge with the key store tokens
  assign etx_tok_valid = ks_etx_tok_valid || regs_etx_valid;
  assign etx_tok = ks_etx_tok_valid ? ks_etx_tok : regs_tok;
  assign ks_etx_tok_ready = etx_tok_ready;
  assign irx_tok_valid = ks_irx_tok_valid || regs_irx_valid;
  assign irx_tok = ks_irx_tok_valid ? ks_irx_tok : (rxsc_offer ? rxsc_word : regs_tok);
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
  assign etx_cmd_part = etx_cmd_slot_reg >> TXSA_LSB;
  assign irx_cmd_part = irx_cmd_slot_reg >> RXSA_LSB;
  assign etx_inst_chan = chan_on ? etx_cmd_part[`ORB_CHAN_W-1:0] : {`ORB_CHAN_W{1'b0}};
  assign irx_inst_chan = chan_on ? irx_cmd_part[`ORB_CHAN_W-1:0] : {`ORB_CHAN_W{1'b0}};

  // Give the write response in the cycle the token or command is taken. In
  // the base mode a receive SC commit answers when its SC token is taken.
  assign resp_now = regs_tok_fire || inst_fire || ((wstate_reg == W_RXSC_HOLD) && rxsc_fire);
  assign s_axil_bvalid = !rst && ((wstate_reg == W_RESP) || resp_now);
  assign s_axil_bresp = bresp_reg;

  // Write channel
  always @(posedge clk) begin
    if (rst) begin
      wstate_reg <= W_IDLE;
      bresp_reg <= RESP_OKAY;
      commit_op_reg <= `ORB_TOK_NOP;
      commit_index_reg <= {`ORB_SA_W{1'b0}};
      inst_dir_reg <= 1'b0;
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
              wstate_reg <= chan_on ? W_RESP : W_RXSC_HOLD;
            end else if (wr_is_commit) begin
              wstate_reg <= W_TOKEN;
            end else if (wr_is_etx_cmd || wr_is_irx_cmd) begin
              wstate_reg <= W_INST;
            end else begin
              wstate_reg <= W_RESP;
            end
          end
        end
        W_TOKEN, W_INST, W_RXSC_HOLD: begin
          if (resp_now) wstate_reg <= s_axil_bready ? W_IDLE : W_RESP;
        end
        default: begin
          if (s_axil_bready) wstate_reg <= W_IDLE;
        end
      endcase
    end
  end

  // Receive SC commits, each waiting for its stop token and its SC's drain
  genvar chan;
  generate
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : gen_rxsc
      reg [2:0] state_reg;
      reg [1:0] settle_reg;
      reg [`ORB_SA_W-1:0] index_reg;
      reg [`ORB_RXSC_W-1:0] rec_reg;

      wire take = wr_fire && wr_is_rxsc && (wr_rxsc_chan == chan);
      wire                     ack_here = irx_tok_ack_valid &&
          (irx_tok_ack_src == `ORB_TOK_SRC_REGS) && (ack_chan == chan);

      always @(posedge clk) begin
        if (rst) begin
          state_reg  <= R_IDLE;
          settle_reg <= 2'd0;
        end else begin
          case (state_reg)
            R_IDLE: begin
              // Send the new SC right behind the stop token in the channelized
              // mode, because frames accepted after the early response must
              // find the new SC rather than wait for the SC's drain.
              if (take) state_reg <= chan_on ? R_TOKEN : R_ACK;
            end
            R_ACK: begin
              settle_reg <= 2'd0;
              if (ack_here) state_reg <= R_SETTLE;
            end
            R_SETTLE: begin
              // Wait two cycles so that a registered idle flag has seen the
              // frames counted up at the acknowledging stage.
              settle_reg <= settle_reg + 2'd1;
              if (settle_reg == 2'd1) state_reg <= R_DRAIN;
            end
            R_DRAIN: begin
              if (q_sc_idle[chan]) state_reg <= R_TOKEN;
            end
            default: begin
              if (rxsc_fire && (rxsc_pick == chan)) state_reg <= R_IDLE;
            end
          endcase
        end
      end

      // Copy the commit, because the staging registers are free once it is taken
      always @(posedge clk) begin
        if (take) begin
          index_reg <= s_axil_wdata[`ORB_COMMIT_INDEX];
          rec_reg   <= stage_rxsc;
        end
      end

      assign rxsc_busy[chan] = (state_reg != R_IDLE);
      assign rxsc_want[chan] = (state_reg == R_TOKEN);
      assign rxsc_index_all[`ORB_SA_W*chan+:`ORB_SA_W] = index_reg;
      assign rxsc_rec_all[`ORB_RXSC_W*chan+:`ORB_RXSC_W] = rec_reg;
      assign q_sc[`ORB_SC_W*chan+:`ORB_SC_W] = index_reg[`ORB_SC_W-1:0];
    end
  endgenerate

  // Send the lowest channel's drained commit first, among the channels with
  // a free ingress slot
  always @(*) begin : pick
    integer index;
    rxsc_any  = 1'b0;
    rxsc_pick = {CHAN_IDX_W{1'b0}};
    for (index = NUM_CHAN - 1; index >= 0; index = index - 1) begin
      if (rxsc_want[index] && irx_free[index]) begin
        rxsc_any  = 1'b1;
        rxsc_pick = index[CHAN_IDX_W-1:0];
      end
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
