// Register block token and command rules

`include "orb_macsec_defs.vh"

module orb_regs_checker #(
    parameter int NUM_SECY = 64,
    parameter int NUM_RXSC = 128,
    parameter int NUM_RULE = 64,
    parameter int NUM_CHAN = 1
) (
    input logic clk,
    input logic rst,
    input logic chan_en,
    input logic etx_tok_valid,
    input logic [NUM_CHAN-1:0] etx_tok_ready,
    input logic [`ORB_TOK_W-1:0] etx_tok,
    input logic irx_tok_valid,
    input logic [NUM_CHAN-1:0] irx_tok_ready,
    input logic [`ORB_TOK_W-1:0] irx_tok,
    input logic ks_etx_tok_valid,
    input logic [NUM_CHAN-1:0] ks_etx_tok_ready,
    input logic [`ORB_TOK_W-1:0] ks_etx_tok,
    input logic ks_irx_tok_valid,
    input logic [NUM_CHAN-1:0] ks_irx_tok_ready,
    input logic [`ORB_TOK_W-1:0] ks_irx_tok,
    input logic etx_inst_valid,
    input logic etx_inst_ready,
    input logic [`ORB_SA_W+1:0] etx_inst_cmd,
    input logic [447:0] etx_inst_data,
    input logic irx_inst_valid,
    input logic irx_inst_ready,
    input logic [`ORB_SA_W+1:0] irx_inst_cmd,
    input logic [447:0] irx_inst_data,
    input logic st_rd_valid,
    input logic st_rd_ready,
    input logic [`ORB_SA_W+6:0] st_rd_select
);

  wire etx_from_regs = etx_tok_valid && !ks_etx_tok_valid;
  wire irx_from_regs = irx_tok_valid && !ks_irx_tok_valid;
  wire [`ORB_TOK_OP_W-1:0] etx_op = etx_tok[`ORB_T_OP];
  wire [`ORB_TOK_OP_W-1:0] irx_op = irx_tok[`ORB_T_OP];
  wire etx_both = etx_op == `ORB_TOK_SECY || etx_op == `ORB_TOK_PORT;
  wire irx_both = irx_op == `ORB_TOK_SECY || irx_op == `ORB_TOK_PORT;

  // Channel of a register token, from the partition of the tables
  function automatic int part_chan(logic [`ORB_TOK_W-1:0] tok);
    int index = int'(tok[`ORB_T_INDEX]);
    if (!chan_en || NUM_CHAN < 2) return 0;
    case (tok[`ORB_T_OP])
      `ORB_TOK_RULE: return index / (NUM_RULE / NUM_CHAN);
      `ORB_TOK_SECY, `ORB_TOK_TXSC_AN: return index / (NUM_SECY / NUM_CHAN);
      `ORB_TOK_LOWPN: return index / (4 * NUM_RXSC / NUM_CHAN);
      `ORB_TOK_RXSC, `ORB_TOK_RXSC_OFF: return index / (NUM_RXSC / NUM_CHAN);
      `ORB_TOK_PORT: return index;
      default: return -1;
    endcase
  endfunction

  a_etx_chan :
  assert property (@(posedge clk) disable iff (rst)
      etx_from_regs |-> int'(etx_tok[`ORB_T_CHAN]) == part_chan(etx_tok))
  else $error("%m: egress register token of op %0d names channel %0d", etx_op, etx_tok[`ORB_T_CHAN]);

  a_irx_chan :
  assert property (@(posedge clk) disable iff (rst)
      irx_from_regs |-> int'(irx_tok[`ORB_T_CHAN]) == part_chan(irx_tok))
  else $error("%m: ingress register token of op %0d names channel %0d", irx_op, irx_tok[`ORB_T_CHAN]);

  // Credit of the offered token's channel
  function automatic logic credit_of(logic [NUM_CHAN-1:0] ready, logic [`ORB_TOK_W-1:0] tok);
    int chan;
    chan = (chan_en && NUM_CHAN > 1) ? int'(tok[`ORB_T_CHAN]) % NUM_CHAN : 0;
    return ready[chan];
  endfunction

  wire etx_credit = credit_of(etx_tok_ready, etx_tok);
  wire irx_credit = credit_of(irx_tok_ready, irx_tok);

  // Offered tokens hold until taken
  a_etx_tok_hold :
  assert property (@(posedge clk) disable iff (rst)
      etx_tok_valid && !etx_credit |=> etx_tok_valid && $stable(
      etx_tok
  ))
  else $error("%m: egress token changed while waiting");

  a_irx_tok_hold :
  assert property (@(posedge clk) disable iff (rst)
      irx_tok_valid && !irx_credit |=> irx_tok_valid && $stable(
      irx_tok
  ))
  else $error("%m: ingress token changed while waiting");

  // Key store tokens pass through unchanged
  a_etx_ks_pass :
  assert property (@(posedge clk) disable iff (rst)
      ks_etx_tok_valid |-> etx_tok_valid && etx_tok == ks_etx_tok)
  else $error("%m: egress key store token not passed through");

  a_irx_ks_pass :
  assert property (@(posedge clk) disable iff (rst)
      ks_irx_tok_valid |-> irx_tok_valid && irx_tok == ks_irx_tok)
  else $error("%m: ingress key store token not passed through");

  a_ks_ready :
  assert property (@(posedge clk) disable iff (rst)
      ks_etx_tok_ready == etx_tok_ready && ks_irx_tok_ready == irx_tok_ready)
  else $error("%m: key store ready differs from the direction ready");

  // Register tokens are offered only into a free slot of their channel
  a_etx_regs_taken :
  assert property (@(posedge clk) disable iff (rst) etx_from_regs |-> etx_credit)
  else $error("%m: register token offered to a busy egress slot");

  a_irx_regs_taken :
  assert property (@(posedge clk) disable iff (rst) irx_from_regs |-> irx_credit)
  else $error("%m: register token offered to a busy ingress slot");

  a_regs_src :
  assert property (@(posedge clk) disable iff (rst)
      (etx_from_regs |-> etx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS && etx_tok[`ORB_T_VALID]) and
      (irx_from_regs |-> irx_tok[`ORB_T_SRC] == `ORB_TOK_SRC_REGS && irx_tok[`ORB_T_VALID]))
  else $error("%m: register token with a wrong source or valid bit");

  // Two-direction tokens enter both directions together
  a_etx_both :
  assert property (@(posedge clk) disable iff (rst)
      etx_from_regs && etx_both |-> irx_from_regs && irx_tok == etx_tok)
  else $error("%m: two-direction token entered egress alone");

  a_irx_both :
  assert property (@(posedge clk) disable iff (rst)
      irx_from_regs && irx_both |-> etx_from_regs && irx_tok == etx_tok)
  else $error("%m: two-direction token entered ingress alone");

  // Direction-bound operations
  a_etx_ops :
  assert property (@(posedge clk) disable iff (rst)
      etx_from_regs |-> etx_op inside {`ORB_TOK_RULE, `ORB_TOK_SECY, `ORB_TOK_TXSC_AN, `ORB_TOK_PORT})
  else $error("%m: register token of op %0d sent to egress", etx_op);

  a_irx_ops :
  assert property (@(posedge clk) disable iff (rst)
      irx_from_regs |-> irx_op inside {`ORB_TOK_SECY, `ORB_TOK_LOWPN, `ORB_TOK_RXSC,
                                       `ORB_TOK_RXSC_OFF, `ORB_TOK_PORT})
  else $error("%m: register token of op %0d sent to ingress", irx_op);

  // Install commands and counter reads hold until taken
  a_etx_inst_hold :
  assert property (@(posedge clk) disable iff (rst)
      etx_inst_valid && !etx_inst_ready |=> etx_inst_valid && $stable(
      etx_inst_cmd
  ) && $stable(
      etx_inst_data
  ))
  else $error("%m: egress install command dropped or changed while waiting");

  a_irx_inst_hold :
  assert property (@(posedge clk) disable iff (rst)
      irx_inst_valid && !irx_inst_ready |=> irx_inst_valid && $stable(
      irx_inst_cmd
  ) && $stable(
      irx_inst_data
  ))
  else $error("%m: ingress install command dropped or changed while waiting");

  a_one_inst :
  assert property (@(posedge clk) disable iff (rst) !(etx_inst_valid && irx_inst_valid))
  else $error("%m: install commands to both engines at once");

  a_st_hold :
  assert property (@(posedge clk) disable iff (rst)
      st_rd_valid && !st_rd_ready |=> st_rd_valid && $stable(
      st_rd_select
  ))
  else $error("%m: counter read dropped or changed while waiting");

endmodule

bind orb_regs orb_regs_checker #(
    .NUM_SECY(NUM_SECY),
    .NUM_RXSC(NUM_RXSC),
    .NUM_RULE(NUM_RULE),
    .NUM_CHAN(NUM_CHAN)
) u_regs_checker (
    .clk             (clk),
    .rst             (rst),
    .chan_en         (chan_en),
    .etx_tok_valid   (etx_tok_valid),
    .etx_tok_ready   (etx_tok_ready),
    .etx_tok         (etx_tok),
    .irx_tok_valid   (irx_tok_valid),
    .irx_tok_ready   (irx_tok_ready),
    .irx_tok         (irx_tok),
    .ks_etx_tok_valid(ks_etx_tok_valid),
    .ks_etx_tok_ready(ks_etx_tok_ready),
    .ks_etx_tok      (ks_etx_tok),
    .ks_irx_tok_valid(ks_irx_tok_valid),
    .ks_irx_tok_ready(ks_irx_tok_ready),
    .ks_irx_tok      (ks_irx_tok),
    .etx_inst_valid  (etx_inst_valid),
    .etx_inst_ready  (etx_inst_ready),
    .etx_inst_cmd    ({etx_inst_op, etx_inst_k256, etx_inst_slot}),
    .etx_inst_data   ({etx_inst_key, etx_inst_salt, etx_inst_ssci, etx_inst_pn}),
    .irx_inst_valid  (irx_inst_valid),
    .irx_inst_ready  (irx_inst_ready),
    .irx_inst_cmd    ({irx_inst_op, irx_inst_k256, irx_inst_slot}),
    .irx_inst_data   ({irx_inst_key, irx_inst_salt, irx_inst_ssci, irx_inst_pn}),
    .st_rd_valid     (st_rd_valid),
    .st_rd_ready     (st_rd_ready),
    .st_rd_select    ({st_rd_dir, st_rd_kind, st_rd_index, st_rd_counter})
);
