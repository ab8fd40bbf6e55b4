// Replay state update assertions

`include "orb_macsec_defs.vh"

module orb_irx_replay_update_sva #(
    parameter int NUM_RXSA = 512,
    parameter int MAX_SOF  = 2,
    parameter int NUM_CHAN = 1
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          adv,
    input logic                          tok_valid,
    input logic                          tok_valid_all,
    input logic                          tok_set_next,
    input logic                          tok_inval,
    input logic [         `ORB_SA_W-1:0] tok_sa,
    input logic [                  63:0] tok_pn,
    input logic [       `ORB_CHAN_W-1:0] tok_chan,
    input logic [          NUM_CHAN-1:0] open_replay,
    input logic [NUM_CHAN*`ORB_SA_W-1:0] open_sa,
    input logic [           MAX_SOF-1:0] lane_valid,
    input logic [           MAX_SOF-1:0] lane_open,
    input logic [           MAX_SOF-1:0] lane_replay,
    input logic [           MAX_SOF-1:0] lane_late,
    input logic [           MAX_SOF-1:0] lane_check,
    input logic [           MAX_SOF-1:0] lane_icv_ok,
    input logic [           MAX_SOF-1:0] lane_in_err,
    input logic [ MAX_SOF*`ORB_SA_W-1:0] lane_sa,
    input logic [       `ORB_CHAN_W-1:0] chan,
    input logic [          NUM_CHAN-1:0] park_valid,
    input logic [NUM_CHAN*`ORB_SA_W-1:0] park_sa,
    input logic [       NUM_CHAN*64-1:0] park_low,
    input logic [       NUM_RXSA*64-1:0] low_table,
    input logic [       NUM_RXSA*64-1:0] next_table,
    input logic [          NUM_RXSA-1:0] in_use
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

  // Reference park per channel. A token parks behind the open frame of its
  // own channel, and only a frame end of that channel releases it.
  localparam int SA_W = `ORB_SA_W;
  int   tok_index;
  int   beat_index;
  logic tok_parks;
  always_comb begin
    tok_index  = (NUM_CHAN > 1) ? int'(tok_chan) % NUM_CHAN : 0;
    beat_index = (NUM_CHAN > 1) ? int'(chan) % NUM_CHAN : 0;
    tok_parks  = tok_valid && open_replay[tok_index] && tok_sa == open_sa[tok_index*SA_W+:SA_W];
  end

  logic eval_tok;
  logic eval_tok_parks;
  int eval_tok_index;
  logic [SA_W-1:0] eval_tok_sa;
  logic [63:0] eval_tok_pn;
  logic eval_tok_set_next;
  logic [NUM_CHAN-1:0] keep;
  logic [NUM_CHAN-1:0] eval_keep;
  logic [NUM_CHAN-1:0] last_open_replay;
  logic [NUM_CHAN*SA_W-1:0] last_open_sa;
  logic [NUM_CHAN-1:0] ref_valid;
  logic [NUM_CHAN*SA_W-1:0] ref_sa;
  logic [NUM_CHAN*64-1:0] ref_low;
  logic [NUM_CHAN-1:0] ref_next_set;
  logic [NUM_CHAN*64-1:0] ref_next;
  always_ff @(posedge clk) begin
    if (rst) begin
      eval_tok  <= 1'b0;
      keep      <= '0;
      eval_keep <= '0;
      ref_valid <= '0;
    end else if (adv) begin
      eval_tok  <= tok_valid;
      eval_keep <= keep;
      for (int c = 0; c < NUM_CHAN; c++) begin
        keep[c] <= !(lane_valid[0] && lane_open[0] && beat_index == c);
        if (eval_close && eval_chan == c) begin
          ref_valid[c] <= 1'b0;
        end else if (eval_tok && eval_tok_parks && eval_tok_index == c) begin
          ref_valid[c] <= 1'b1;
          ref_sa[c*SA_W+:SA_W] <= eval_tok_sa;
          ref_low[c*64+:64] <= eval_tok_pn;
          if (eval_tok_set_next) begin
            ref_next_set[c] <= 1'b1;
            ref_next[c*64+:64] <= eval_tok_pn;
          end else if (!ref_valid[c]) begin
            ref_next_set[c] <= 1'b0;
          end
        end
      end
    end
    if (adv) begin
      eval_tok_parks <= tok_parks;
      eval_tok_index <= tok_index;
      eval_tok_sa <= tok_sa;
      eval_tok_pn <= tok_pn;
      eval_tok_set_next <= tok_set_next;
      last_open_replay <= open_replay;
      last_open_sa <= open_sa;
    end
  end

  // Commits per SA with a parked token counted only at its release
  logic [NUM_RXSA-1:0] applied_commit;
  logic [NUM_RXSA-1:0] wb_applied;
  logic [NUM_RXSA-1:0] applied_prev;
  always_comb begin
    applied_commit = '0;
    if (eval_tok && !eval_tok_parks && eval_tok_sa < NUM_RXSA) applied_commit[eval_tok_sa] = 1'b1;
    if (eval_close && ref_valid[eval_chan] && ref_sa[eval_chan*SA_W+:SA_W] < NUM_RXSA)
      applied_commit[ref_sa[eval_chan*SA_W+:SA_W]] = 1'b1;
    if (eval_close && eval_tok && eval_tok_parks && eval_tok_index == eval_chan &&
        eval_tok_sa < NUM_RXSA)
      applied_commit[eval_tok_sa] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) wb_applied <= '0;
    else if (adv) wb_applied <= applied_commit;
    applied_prev <= adv ? wb_applied : '0;
  end

  // Values that a release writes, with the beat's own token merged into the
  // park of its channel
  logic tok_merges;
  logic freed_valid;
  logic [SA_W-1:0] freed_sa;
  logic [63:0] freed_low;
  logic freed_next_set;
  logic [63:0] freed_next;
  always_comb begin
    tok_merges = eval_tok && eval_tok_parks && eval_tok_index == eval_chan;
    freed_valid = eval_close && (ref_valid[eval_chan] || tok_merges);
    freed_sa = tok_merges ? eval_tok_sa : ref_sa[eval_chan*SA_W+:SA_W];
    freed_low = tok_merges ? eval_tok_pn : ref_low[eval_chan*64+:64];
    freed_next_set = (tok_merges && eval_tok_set_next) ||
        (ref_valid[eval_chan] && ref_next_set[eval_chan]);
    freed_next = (tok_merges && eval_tok_set_next) ? eval_tok_pn : ref_next[eval_chan*64+:64];
  end

  logic wb_freed;
  logic [SA_W-1:0] wb_freed_sa;
  logic [63:0] wb_freed_low;
  logic wb_freed_next_set;
  logic [63:0] wb_freed_next;
  logic freed_prev;
  logic [SA_W-1:0] freed_sa_prev;
  logic [63:0] freed_low_prev;
  logic freed_next_set_prev;
  logic [63:0] freed_next_prev;
  always_ff @(posedge clk) begin
    if (rst) wb_freed <= 1'b0;
    else if (adv) wb_freed <= freed_valid && freed_sa < NUM_RXSA;
    if (adv) begin
      wb_freed_sa <= freed_sa;
      wb_freed_low <= freed_low;
      wb_freed_next_set <= freed_next_set;
      wb_freed_next <= freed_next;
    end
    freed_prev <= !rst && adv && wb_freed;
    freed_sa_prev <= wb_freed_sa;
    freed_low_prev <= wb_freed_low;
    freed_next_set_prev <= wb_freed_next_set;
    freed_next_prev <= wb_freed_next;
  end

  logic freed_kept;
  always_comb begin
    freed_kept = 1'b1;
    if (freed_prev)
      freed_kept = low_table[freed_sa_prev*64+:64] >= freed_low_prev &&
          (!freed_next_set_prev || next_table[freed_sa_prev*64+:64] >= freed_next_prev);
  end

  // Parked token per channel against the reference
  logic [NUM_CHAN-1:0] park_open_ok;
  logic [NUM_CHAN-1:0] park_low_ok;
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      park_open_ok[c] = eval_keep[c] && last_open_replay[c] &&
          park_sa[c*SA_W+:SA_W] == last_open_sa[c*SA_W+:SA_W];
      park_low_ok[c] = park_low[c*64+:64] == ref_low[c*64+:64];
    end
  end

  a_park_own_channel :
  assert property (@(posedge clk) disable iff (rst) park_valid == ref_valid)
  else $error("%m: parked tokens %b differ from their channels' rule %b", park_valid, ref_valid);

  a_park_open_frame :
  assert property (@(posedge clk) disable iff (rst) (park_valid & ~park_open_ok) == '0)
  else $error("%m: a parked token is not for its own channel's open frame");

  a_park_own_value :
  assert property (@(posedge clk) disable iff (rst) (park_valid & ~park_low_ok) == '0)
  else $error("%m: a parked lowestPN is not its own channel's last token");

  a_park_release :
  assert property (@(posedge clk) disable iff (rst) freed_kept)
  else $error("%m: SA %0d lost the token released at its frame end", freed_sa_prev);

  a_move_cause_park :
  assert property (@(posedge clk) disable iff (rst)
      primed |-> (moved & ~good_prev & ~applied_prev) == '0)
  else $error("%m: replay state moved for a token still parked");

  a_no_fall_park :
  assert property (@(posedge clk) disable iff (rst) primed |-> (fell & ~applied_prev) == '0)
  else $error("%m: replay state fell without an applied or released commit");

  // In-use marks. An SA goes in use only in the edge that writes a token's
  // PN, and out of use only in the edge that ends an SA_INVAL's write-back.
  logic [NUM_RXSA-1:0] inval_port;
  logic [NUM_RXSA-1:0] eval_inval;
  logic [NUM_RXSA-1:0] wb_inval;
  logic [NUM_RXSA-1:0] inval_prev;
  logic [NUM_RXSA-1:0] use_prev;
  always_comb begin
    inval_port = '0;
    if (tok_valid_all && tok_inval && tok_sa < NUM_RXSA) inval_port[tok_sa] = 1'b1;
  end
  always_ff @(posedge clk) begin
    if (rst) begin
      eval_inval <= '0;
      wb_inval   <= '0;
    end else if (adv) begin
      eval_inval <= inval_port;
      wb_inval   <= eval_inval;
    end
    inval_prev <= adv ? wb_inval : '0;
    use_prev   <= in_use;
  end

  a_use_rise :
  assert property (@(posedge clk) disable iff (rst)
      primed |-> (in_use & ~use_prev & ~applied_prev) == '0)
  else $error("%m: an SA went in use without a token written with it");

  a_use_fall :
  assert property (@(posedge clk) disable iff (rst)
      primed |-> (~in_use & use_prev & ~inval_prev) == '0)
  else $error("%m: an SA went out of use without an SA_INVAL");

endmodule

bind orb_irx_replay orb_irx_replay_update_sva #(
    .NUM_RXSA(NUM_RXSA),
    .MAX_SOF (MAX_SOF),
    .NUM_CHAN(NUM_CHAN)
) u_replay_update_sva (
    .clk         (clk),
    .rst         (rst),
    .adv         (adv),
    .tok_valid   (tok_valid && !tok_inval),
    .tok_valid_all(tok_valid),
    .tok_set_next(tok_set_next),
    .tok_inval   (tok_inval),
    .tok_sa      (tok_sa),
    .tok_pn      (tok_pn),
    .tok_chan    (tok_chan),
    .open_replay (open_replay),
    .open_sa     (open_sa),
    .lane_valid  (lane_valid),
    .lane_open   (lane_open),
    .lane_replay (lane_replay),
    .lane_late   (lane_late),
    .lane_check  (lane_check),
    .lane_icv_ok (lane_icv_ok),
    .lane_in_err (lane_in_err),
    .lane_sa     (lane_sa),
    .chan        (chan),
    .park_valid  (park_valid_reg),
    .park_sa     (park_sa_reg),
    .park_low    (park_low_reg),
    .low_table   (u_low_table.entry_reg),
    .next_table  (u_next_table.entry_reg),
    .in_use      (in_use_reg)
);
