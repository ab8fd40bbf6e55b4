// Ingress replay state checker

module orb_irx_replay_checker #(
    parameter int NUM_RXSA = 512,
    parameter int MAX_SOF  = 2
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 adv,
    input logic                 tok_now,
    input logic [          8:0] tok_sa,
    input logic                 park_apply,
    input logic [MAX_SOF*9-1:0] lane_sa,
    input logic [  MAX_SOF-1:0] lane_valid,
    input logic [  MAX_SOF-1:0] lane_replay,
    input logic [  MAX_SOF-1:0] lane_check,
    input logic [  MAX_SOF-1:0] lane_icv_ok,
    input logic [  MAX_SOF-1:0] lane_in_err,
    input logic [  MAX_SOF-1:0] lane_late,
    input logic [NUM_RXSA*64-1:0] low_table,
    input logic [NUM_RXSA*64-1:0] next_table
);

  localparam int IDX_W = $clog2(NUM_RXSA);

  // Compare every SA against its value one cycle ago. The evaluate stage
  // marks the SAs that may change, and the write-back stage writes them at
  // the next advance.
  logic [63:0] low_prev[NUM_RXSA];
  logic [63:0] next_prev[NUM_RXSA];
  logic committed[NUM_RXSA];
  logic updated[NUM_RXSA];
  logic wb_committed[NUM_RXSA];
  logic wb_updated[NUM_RXSA];
  logic primed;
  int bad_sa;
  logic bad_move;
  logic bad_decrease;

  always_ff @(posedge clk) begin
    bad_move <= 1'b0;
    bad_decrease <= 1'b0;
    if (primed) begin
      for (int s = 0; s < NUM_RXSA; s++) begin
        if (low_table[s*64+:64] !== low_prev[s] || next_table[s*64+:64] !== next_prev[s]) begin
          if (!committed[s] && !updated[s]) begin
            bad_move <= 1'b1;
            bad_sa   <= s;
          end
          if (!committed[s] && updated[s] && (low_table[s*64+:64] < low_prev[s] || next_table[s*64+:64] < next_prev[s])) begin
            bad_decrease <= 1'b1;
            bad_sa <= s;
          end
        end
      end
    end
    for (int s = 0; s < NUM_RXSA; s++) begin
      low_prev[s]  <= low_table[s*64+:64];
      next_prev[s] <= next_table[s*64+:64];
      committed[s] <= 1'b0;
      updated[s]   <= 1'b0;
    end
    if (rst) begin
      for (int s = 0; s < NUM_RXSA; s++) begin
        wb_committed[s] <= 1'b0;
        wb_updated[s]   <= 1'b0;
      end
    end else if (adv) begin
      for (int s = 0; s < NUM_RXSA; s++) begin
        committed[s] <= wb_committed[s];
        updated[s] <= wb_updated[s];
        wb_committed[s] <= 1'b0;
        wb_updated[s] <= 1'b0;
      end
      if (tok_now) wb_committed[tok_sa[IDX_W-1:0]] <= 1'b1;
      if (park_apply) wb_committed[lane_sa[IDX_W-1:0]] <= 1'b1;
      for (int lane = 0; lane < MAX_SOF; lane++)
      if (lane_valid[lane] && lane_replay[lane] && lane_check[lane] && lane_icv_ok[lane] &&
            !lane_in_err[lane] && !lane_late[lane])
        wb_updated[lane_sa[lane*9+:IDX_W]] <= 1'b1;
    end
    primed <= !rst;
  end

  a_moves_only_on_valid_icv :
  assert property (@(posedge clk) disable iff (rst) !bad_move)
  else $error("replay state of SA %0d changed without a valid frame or a commit", bad_sa);
  a_never_decreases :
  assert property (@(posedge clk) disable iff (rst) !bad_decrease)
  else $error("replay state of SA %0d decreased on a frame update", bad_sa);

endmodule

bind orb_irx_replay orb_irx_replay_checker #(
    .NUM_RXSA(NUM_RXSA),
    .MAX_SOF (MAX_SOF)
) u_checker (
    .clk        (clk),
    .rst        (rst),
    .adv        (adv),
    .tok_now    (tok_now),
    .tok_sa     (eval_tok_sa_reg),
    .park_apply (park_apply),
    .lane_sa    (eval_sa),
    .lane_valid (eval_valid),
    .lane_replay(eval_replay),
    .lane_check (eval_check),
    .lane_icv_ok(eval_icv_ok),
    .lane_in_err(eval_in_err),
    .lane_late  (eval_late),
    .low_table  (u_low_table.entry_reg),
    .next_table (u_next_table.entry_reg)
);
