// Replay state update assertions

`include "orb_macsec_defs.vh"

module orb_irx_replay_update_sva #(
    parameter int NUM_RXSA = 512,
    parameter int MAX_SOF  = 2,
    parameter int NUM_CHAN = 1
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         adv,
    input logic                         tok_valid,
    input logic [        `ORB_SA_W-1:0] tok_sa,
    input logic [          MAX_SOF-1:0] lane_valid,
    input logic [          MAX_SOF-1:0] lane_open,
    input logic [          MAX_SOF-1:0] lane_replay,
    input logic [          MAX_SOF-1:0] lane_late,
    input logic [          MAX_SOF-1:0] lane_check,
    input logic [          MAX_SOF-1:0] lane_icv_ok,
    input logic [          MAX_SOF-1:0] lane_in_err,
    input logic [MAX_SOF*`ORB_SA_W-1:0] lane_sa,
    input logic [      `ORB_CHAN_W-1:0] chan,
    input logic [         NUM_CHAN-1:0] park_valid,
    input logic [NUM_CHAN*`ORB_SA_W-1:0] park_sa,
    input logic [NUM_RXSA*64-1:0] low_table,
    input logic [NUM_RXSA*64-1:0] next_table
);

  // Events of a beat per SA at the ports: a good frame or a commit token
  logic [NUM_RXSA-1:0] good_frame;
  logic [NUM_RXSA-1:0] tok_commit;
  always_comb begin
    good_frame = '0;
    tok_commit = '0;
    for (int lane = 0; lane < MAX_SOF; lane++) begin
      if (lane_valid[lane] && lane_replay[lane] && lane_check[lane] && lane_icv_ok[lane] &&
          !lane_in_err[lane] && !lane_late[lane] &&
          lane_sa[lane*`ORB_SA_W+:`ORB_SA_W] < NUM_RXSA)
        good_frame[lane_sa[lane*`ORB_SA_W+:`ORB_SA_W]] = 1'b1;
    end
    if (tok_valid && tok_sa < NUM_RXSA) tok_commit[tok_sa] = 1'b1;
  end

  // Carry the events to the write-back stage. A parked token is released
  // against the frame of its channel that closes at the evaluate stage.
  logic [NUM_RXSA-1:0] eval_good;
  logic [NUM_RXSA-1:0] eval_commit;
  logic eval_close;
  int eval_chan;
  logic [`ORB_SA_W-1:0] release_sa;
  logic [NUM_RXSA-1:0] release_commit;
  logic [NUM_RXSA-1:0] wb_good;
  logic [NUM_RXSA-1:0] wb_commit;
  always_comb begin
    release_commit = '0;
    release_sa = park_sa[eval_chan*`ORB_SA_W+:`ORB_SA_W];
    if (eval_close && park_valid[eval_chan] && release_sa < NUM_RXSA)
      release_commit[release_sa] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eval_good   <= '0;
      eval_commit <= '0;
      eval_close  <= 1'b0;
      eval_chan   <= 0;
      wb_good     <= '0;
      wb_commit   <= '0;
    end else if (adv) begin
      eval_good   <= good_frame;
      eval_commit <= tok_commit;
      eval_close  <= lane_valid[0] && lane_open[0];
      eval_chan   <= (NUM_CHAN > 1) ? int'(chan) % NUM_CHAN : 0;
      wb_good     <= eval_good;
      wb_commit   <= eval_commit | release_commit;
    end
  end

  // The table is written at an advance from the write-back stage
  logic [NUM_RXSA-1:0] good_write;
  logic [NUM_RXSA-1:0] commit_write;
  assign good_write   = adv ? wb_good : '0;
  assign commit_write = adv ? wb_commit : '0;

  // Compare every SA with its value a cycle ago
  logic [63:0] low_prev[NUM_RXSA];
  logic [63:0] next_prev[NUM_RXSA];
  logic [NUM_RXSA-1:0] good_prev;
  logic [NUM_RXSA-1:0] commit_prev;
  logic primed;
  logic [NUM_RXSA-1:0] moved;
  logic [NUM_RXSA-1:0] fell;

  always_ff @(posedge clk) begin
    primed <= !rst;
    good_prev <= good_write;
    commit_prev <= commit_write;
    for (int s = 0; s < NUM_RXSA; s++) begin
      low_prev[s]  <= low_table[s*64+:64];
      next_prev[s] <= next_table[s*64+:64];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_RXSA; s++) begin
      moved[s] = low_table[s*64+:64] != low_prev[s] || next_table[s*64+:64] != next_prev[s];
      fell[s]  = low_table[s*64+:64] < low_prev[s] || next_table[s*64+:64] < next_prev[s];
    end
  end

  a_move_cause :
  assert property (@(posedge clk) disable iff (rst)
      primed |-> (moved & ~good_prev & ~commit_prev) == '0)
  else $error("%m: replay state moved without a good frame or a commit");

  a_no_fall :
  assert property (@(posedge clk) disable iff (rst) primed |-> (fell & ~commit_prev) == '0)
  else $error("%m: replay state fell without a commit");

endmodule

bind orb_irx_replay orb_irx_replay_update_sva #(
    .NUM_RXSA(NUM_RXSA),
    .MAX_SOF (MAX_SOF),
    .NUM_CHAN(NUM_CHAN)
) u_replay_update_sva (
    .clk        (clk),
    .rst        (rst),
    .adv        (adv),
    .tok_valid  (tok_valid),
    .tok_sa     (tok_sa),
    .lane_valid (lane_valid),
    .lane_open  (lane_open),
    .lane_replay(lane_replay),
    .lane_late  (lane_late),
    .lane_check (lane_check),
    .lane_icv_ok(lane_icv_ok),
    .lane_in_err(lane_in_err),
    .lane_sa    (lane_sa),
    .chan       (chan),
    .park_valid (park_valid_reg),
    .park_sa    (park_sa_reg),
    .low_table  (u_low_table.entry_reg),
    .next_table (u_next_table.entry_reg)
);
