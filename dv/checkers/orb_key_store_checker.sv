// Key store invariants

`include "orb_macsec_defs.vh"

module orb_key_store_checker #(
    parameter int MAX_SOF = 2,
    parameter int NUM_SECY = 64,
    parameter int NUM_RXSC = 128,
    parameter int NUM_CHAN = 1,
    parameter int INFLIGHT_W = 9
) (
    input logic clk,
    input logic rst,
    input logic chan_en,
    input logic [MAX_SOF-1:0] etx_sel_valid,
    input logic [MAX_SOF*`ORB_SA_W-1:0] etx_sel_sa,
    input logic [MAX_SOF-1:0] etx_ret_valid,
    input logic [MAX_SOF*`ORB_SA_W-1:0] etx_ret_sa,
    input logic [MAX_SOF-1:0] irx_sel_valid,
    input logic [MAX_SOF*`ORB_SA_W-1:0] irx_sel_sa,
    input logic [MAX_SOF-1:0] irx_ret_valid,
    input logic [MAX_SOF*`ORB_SA_W-1:0] irx_ret_sa,
    input logic etx_tok_valid,
    input logic [NUM_CHAN-1:0] etx_tok_ready,
    input logic [`ORB_TOK_W-1:0] etx_tok,
    input logic irx_tok_valid,
    input logic [NUM_CHAN-1:0] irx_tok_ready,
    input logic [`ORB_TOK_W-1:0] irx_tok,
    input logic etx_inst_valid,
    input logic etx_inst_ready,
    input logic [`ORB_SA_W-1:0] etx_inst_slot,
    input logic [NUM_CHAN-1:0] etx_inst_pending,
    input logic [NUM_CHAN-1:0] etx_done_chan,
    input logic etx_inst_done,
    input logic irx_inst_valid,
    input logic irx_inst_ready,
    input logic [`ORB_SA_W-1:0] irx_inst_slot,
    input logic [NUM_CHAN-1:0] irx_inst_pending,
    input logic [NUM_CHAN-1:0] irx_done_chan,
    input logic irx_inst_done,
    input logic [1:0] wr_en_dir,
    input logic [2*`ORB_SA_W-1:0] wr_addr_dir
);

  localparam int MAX_SLOTS = 512;
  localparam int COUNT_MAX = (1 << INFLIGHT_W) - 1;

  // Shadow in-flight counts from the ports
  int count[2][MAX_SLOTS];
  logic [1:0] underflow;
  logic [1:0] overflow;
  logic [1:0] write_in_flight;

  logic [MAX_SOF-1:0] sel_valid[2];
  logic [MAX_SOF*`ORB_SA_W-1:0] sel_sa[2];
  logic [MAX_SOF-1:0] ret_valid[2];
  logic [MAX_SOF*`ORB_SA_W-1:0] ret_sa[2];

  assign sel_valid[0] = etx_sel_valid;
  assign sel_valid[1] = irx_sel_valid;
  assign sel_sa[0] = etx_sel_sa;
  assign sel_sa[1] = irx_sel_sa;
  assign ret_valid[0] = etx_ret_valid;
  assign ret_valid[1] = irx_ret_valid;
  assign ret_sa[0] = etx_ret_sa;
  assign ret_sa[1] = irx_ret_sa;

  // Evaluate this cycle's changes against the shadow counts
  always_comb begin
    underflow = 2'b00;
    overflow = 2'b00;
    write_in_flight = 2'b00;
    for (int d = 0; d < 2; d++) begin
      underflow[d] = 1'b0;
      overflow[d]  = 1'b0;
      for (int i = 0; i < MAX_SOF; i++) begin
        int up;
        int down;
        int slot;
        up   = 0;
        down = 0;
        slot = 0;
        if (ret_valid[d][i]) begin
          slot = int'(ret_sa[d][i*`ORB_SA_W+:`ORB_SA_W]);
          up   = 0;
          down = 0;
          for (int j = 0; j < MAX_SOF; j++) begin
            if (sel_valid[d][j] && int'(sel_sa[d][j*`ORB_SA_W+:`ORB_SA_W]) == slot) up++;
            if (ret_valid[d][j] && int'(ret_sa[d][j*`ORB_SA_W+:`ORB_SA_W]) == slot) down++;
          end
          if (count[d][slot] + up < down) underflow[d] = 1'b1;
        end
        if (sel_valid[d][i]) begin
          slot = int'(sel_sa[d][i*`ORB_SA_W+:`ORB_SA_W]);
          if (count[d][slot] + MAX_SOF > COUNT_MAX) overflow[d] = 1'b1;
        end
      end
      write_in_flight[d] = wr_en_dir[d] && count[d][int'(wr_addr_dir[d*`ORB_SA_W+:`ORB_SA_W])] != 0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < 2; d++) begin
        for (int s = 0; s < MAX_SLOTS; s++) count[d][s] <= 0;
      end
    end else begin
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < MAX_SOF; i++) begin
          int sel_slot;
          int ret_slot;
          sel_slot = int'(sel_sa[d][i*`ORB_SA_W+:`ORB_SA_W]);
          ret_slot = int'(ret_sa[d][i*`ORB_SA_W+:`ORB_SA_W]);
          if (sel_valid[d][i]) count[d][sel_slot] = count[d][sel_slot] + 1;
          if (ret_valid[d][i]) count[d][ret_slot] = count[d][ret_slot] - 1;
        end
      end
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst) underflow == 2'b00)
  else $error("%m: a frame retired from a slot with no frame in flight");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) overflow == 2'b00)
  else $error("%m: in-flight count would overflow");

  a_no_write_in_flight :
  assert property (@(posedge clk) disable iff (rst) write_in_flight == 2'b00)
  else $error("%m: install write to a slot with frames in flight");

  // Every accepted command completes before its channel goes idle, and a
  // channel holds one command at a time
  localparam int TXSA_PART = 4 * NUM_SECY / NUM_CHAN;
  localparam int RXSA_PART = 4 * NUM_RXSC / NUM_CHAN;

  logic [NUM_CHAN-1:0] outstanding_chan[2];
  logic [NUM_CHAN-1:0] take_chan[2];
  logic [NUM_CHAN-1:0] pending[2];
  logic [NUM_CHAN-1:0] done_chan[2];
  logic [1:0] take_twice;
  logic [1:0] done_without;
  logic [1:0] idle_open;
  logic [1:0] done_mismatch;

  assign pending[0] = etx_inst_pending;
  assign pending[1] = irx_inst_pending;
  assign done_chan[0] = etx_done_chan;
  assign done_chan[1] = irx_done_chan;

  always_comb begin
    int etx_chan;
    int irx_chan;
    etx_chan = chan_en ? int'(etx_inst_slot) / TXSA_PART : 0;
    irx_chan = chan_en ? int'(irx_inst_slot) / RXSA_PART : 0;
    take_chan[0] = '0;
    take_chan[1] = '0;
    if (etx_inst_valid && etx_inst_ready && etx_chan < NUM_CHAN) take_chan[0][etx_chan] = 1'b1;
    if (irx_inst_valid && irx_inst_ready && irx_chan < NUM_CHAN) take_chan[1][irx_chan] = 1'b1;
    for (int d = 0; d < 2; d++) begin
      take_twice[d] = |(take_chan[d] & outstanding_chan[d]);
      done_without[d] = |(done_chan[d] & ~outstanding_chan[d]);
      idle_open[d] = |(~pending[d] & outstanding_chan[d]);
    end
    done_mismatch = {irx_inst_done != |irx_done_chan, etx_inst_done != |etx_done_chan};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding_chan[0] <= '0;
      outstanding_chan[1] <= '0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        outstanding_chan[d] <= (outstanding_chan[d] & ~done_chan[d]) | take_chan[d];
      end
    end
  end

  a_one_command_per_chan :
  assert property (@(posedge clk) disable iff (rst) take_twice == 2'b00)
  else $error("%m: command accepted while its channel has one open");

  a_done_open :
  assert property (@(posedge clk) disable iff (rst) done_without == 2'b00)
  else $error("%m: done without an accepted command of that channel");

  a_complete :
  assert property (@(posedge clk) disable iff (rst) idle_open == 2'b00)
  else $error("%m: channel idle with an accepted command not done");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) done_mismatch == 2'b00)
  else $error("%m: inst_done is not the OR of the channels' completions");

  // Credit of the offered token's channel
  function automatic logic credit_of(logic [NUM_CHAN-1:0] ready, logic [`ORB_TOK_W-1:0] tok);
    int chan;
    chan = (chan_en && NUM_CHAN > 1) ? int'(tok[`ORB_T_CHAN]) % NUM_CHAN : 0;
    return ready[chan];
  endfunction

  wire etx_credit = credit_of(etx_tok_ready, etx_tok);
  wire irx_credit = credit_of(irx_tok_ready, irx_tok);

  // Tokens hold while they wait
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

  // A token is offered only with its channel's credit
  a_etx_tok_credit :
  assert property (@(posedge clk) disable iff (rst) etx_tok_valid |-> etx_credit)
  else $error("%m: egress token offered without its channel's credit");

  a_irx_tok_credit :
  assert property (@(posedge clk) disable iff (rst) irx_tok_valid |-> irx_credit)
  else $error("%m: ingress token offered without its channel's credit");

endmodule

bind orb_key_store orb_key_store_checker #(
    .MAX_SOF   (MAX_SOF),
    .NUM_SECY  (NUM_SECY),
    .NUM_RXSC  (NUM_RXSC),
    .NUM_CHAN  (NUM_CHAN),
    .INFLIGHT_W(INFLIGHT_W)
) u_key_store_checker (
    .clk           (clk),
    .rst           (rst),
    .chan_en       (chan_en),
    .etx_sel_valid (etx_sel_valid),
    .etx_sel_sa    (etx_sel_sa),
    .etx_ret_valid (etx_ret_valid),
    .etx_ret_sa    (etx_ret_sa),
    .irx_sel_valid (irx_sel_valid),
    .irx_sel_sa    (irx_sel_sa),
    .irx_ret_valid (irx_ret_valid),
    .irx_ret_sa    (irx_ret_sa),
    .etx_tok_valid (etx_tok_valid),
    .etx_tok_ready (etx_tok_ready),
    .etx_tok       (etx_tok),
    .irx_tok_valid (irx_tok_valid),
    .irx_tok_ready (irx_tok_ready),
    .irx_tok       (irx_tok),
    .etx_inst_valid(etx_inst_valid),
    .etx_inst_ready(etx_inst_ready),
    .etx_inst_slot (etx_inst_slot),
    .etx_inst_pending(etx_inst_pending),
    .etx_done_chan (inst_done_chan_dir[0+:NUM_CHAN]),
    .etx_inst_done (etx_inst_done),
    .irx_inst_valid(irx_inst_valid),
    .irx_inst_ready(irx_inst_ready),
    .irx_inst_slot (irx_inst_slot),
    .irx_inst_pending(irx_inst_pending),
    .irx_done_chan (inst_done_chan_dir[NUM_CHAN+:NUM_CHAN]),
    .irx_inst_done (irx_inst_done),
    .wr_en_dir     (wr_en_dir),
    .wr_addr_dir   (wr_addr_dir)
);
