// Replay state update proof

`include "orb_macsec_defs.vh"

module orb_irx_replay_formal #(
    parameter integer NUM_RXSA   = 4,
    parameter integer MAX_SOF    = 2,
    parameter integer INVARIANTS = 1
) (
    input wire                         clk,
    input wire                         adv,
    input wire                         tok_valid,
    input wire                         tok_set_next,
    input wire                         tok_inval,
    input wire [        `ORB_SA_W-1:0] tok_sa,
    input wire [                 63:0] tok_pn,
    input wire                         open_replay,
    input wire [        `ORB_SA_W-1:0] open_sa,
    input wire [          MAX_SOF-1:0] lane_valid,
    input wire [          MAX_SOF-1:0] lane_open,
    input wire [          MAX_SOF-1:0] lane_replay,
    input wire [          MAX_SOF-1:0] lane_late,
    input wire [          MAX_SOF-1:0] lane_xpn,
    input wire [          MAX_SOF-1:0] lane_protect,
    input wire [          MAX_SOF-1:0] lane_check,
    input wire [          MAX_SOF-1:0] lane_strict,
    input wire [          MAX_SOF-1:0] lane_icv_ok,
    input wire [          MAX_SOF-1:0] lane_in_err,
    input wire [MAX_SOF*`ORB_SA_W-1:0] lane_sa,
    input wire [       MAX_SOF*64-1:0] lane_pn,
    input wire [       MAX_SOF*32-1:0] lane_window,
    input wire [MAX_SOF*`ORB_SA_W-1:0] pre_sa
);

  localparam integer IDX_W = (NUM_RXSA > 1) ? $clog2(NUM_RXSA) : 1;

  // Reset in the first cycle
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  // Watched SA, arbitrary and constant
  reg [`ORB_SA_W-1:0] watch;
  always @(posedge clk) watch <= watch;

  wire [MAX_SOF*`ORB_OUTCOME_W-1:0] lane_outcome;
  wire [               MAX_SOF-1:0] lane_update;
  wire [            MAX_SOF*64-1:0] pre_low;
  wire                              park_valid;
  wire [             `ORB_SA_W-1:0] park_sa;
  wire                              park_low_set;
  wire [                      63:0] park_low;
  wire [                      63:0] sa_rd_next_pn;
  wire [                      63:0] sa_rd_lowest_pn;

  orb_irx_replay #(
      .NUM_RXSA(NUM_RXSA),
      .MAX_SOF (MAX_SOF)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .adv            (adv),
      .tok_valid      (tok_valid),
      .tok_set_next   (tok_set_next),
      .tok_inval      (tok_inval),
      .tok_sa         (tok_sa),
      .tok_pn         (tok_pn),
      .tok_chan       (2'd0),
      .chan           (2'd0),
      .open_replay    (open_replay),
      .open_sa        (open_sa),
      .lane_valid     (lane_valid),
      .lane_open      (lane_open),
      .lane_replay    (lane_replay),
      .lane_late      (lane_late),
      .lane_xpn       (lane_xpn),
      .lane_protect   (lane_protect),
      .lane_check     (lane_check),
      .lane_strict    (lane_strict),
      .lane_icv_ok    (lane_icv_ok),
      .lane_in_err    (lane_in_err),
      .lane_sa        (lane_sa),
      .lane_pn        (lane_pn),
      .lane_window    (lane_window),
      .lane_outcome   (lane_outcome),
      .lane_update    (lane_update),
      .pre_sa         (pre_sa),
      .pre_low        (pre_low),
      .park_valid     (park_valid),
      .park_sa        (park_sa),
      .park_low_set   (park_low_set),
      .park_low       (park_low),
      .sa_rd_addr     (watch),
      .sa_rd_next_pn  (sa_rd_next_pn),
      .sa_rd_lowest_pn(sa_rd_lowest_pn)
  );

  // Open frame kept across beats until a first lane closes it
  wire close = lane_valid[0] && lane_open[0];
  reg keep_reg;
  reg keep_replay_reg;
  reg [`ORB_SA_W-1:0] keep_sa_reg;
  always @(posedge clk) begin
    if (rst) begin
      keep_reg <= 1'b0;
    end else if (adv) begin
      keep_reg <= !close;
      keep_replay_reg <= open_replay;
      keep_sa_reg <= open_sa;
    end
  end

  // Environment: indices within the table, only the first lane closes the
  // open frame, that lane is the open frame, and the open frame stays the
  // same until it is closed
  integer env_lane;
  always @(*) begin
    assume (watch < NUM_RXSA);
    assume (tok_sa < NUM_RXSA);
    assume (open_sa < NUM_RXSA);
    for (env_lane = 0; env_lane < MAX_SOF; env_lane = env_lane + 1) begin
      assume (lane_sa[env_lane*`ORB_SA_W+:`ORB_SA_W] < NUM_RXSA);
      assume (pre_sa[env_lane*`ORB_SA_W+:`ORB_SA_W] < NUM_RXSA);
      if (env_lane > 0) assume (!(lane_valid[env_lane] && lane_open[env_lane]));
    end
    if (close) begin
      assume (lane_sa[0+:`ORB_SA_W] == open_sa);
      assume (lane_replay[0] == open_replay);
    end
    if (!rst && adv && keep_reg) begin
      assume (open_replay == keep_replay_reg);
      assume (open_sa == keep_sa_reg);
    end
  end

  // Events that may move the watched SA: a frame with a good ICV and no
  // input error, or a commit token applied now or released from the park
  reg frame_ok;
  integer ev_lane;
  always @(*) begin
    frame_ok = 1'b0;
    for (ev_lane = 0; ev_lane < MAX_SOF; ev_lane = ev_lane + 1) begin
      if (lane_valid[ev_lane] && lane_replay[ev_lane] && lane_check[ev_lane] &&
          lane_icv_ok[ev_lane] && !lane_in_err[ev_lane] && !lane_late[ev_lane] &&
          lane_sa[ev_lane*`ORB_SA_W+:`ORB_SA_W] == watch)
        frame_ok = 1'b1;
    end
  end
  // An SA_INVAL carries no PN and must leave both tables alone
  wire tok_watch = tok_valid && !tok_inval && tok_sa == watch;

  // Carry the events of a beat through the evaluate and write-back stages,
  // where the token parks or is released against the frame closing there
  reg eval_frame_reg;
  reg eval_tok_reg;
  reg eval_close_reg;
  reg eval_keep_reg;
  reg eval_open_replay_reg;
  reg [`ORB_SA_W-1:0] eval_open_sa_reg;
  reg wb_frame_reg;
  reg wb_commit_reg;
  wire release_watch = eval_close_reg && park_valid && park_sa == watch;
  always @(posedge clk) begin
    if (rst) begin
      eval_frame_reg <= 1'b0;
      eval_tok_reg   <= 1'b0;
      eval_close_reg <= 1'b0;
      eval_keep_reg  <= 1'b0;
      wb_frame_reg   <= 1'b0;
      wb_commit_reg  <= 1'b0;
    end else if (adv) begin
      eval_frame_reg <= frame_ok;
      eval_tok_reg   <= tok_watch;
      eval_close_reg <= close;
      eval_keep_reg  <= keep_reg;
      wb_frame_reg   <= eval_frame_reg;
      wb_commit_reg  <= eval_tok_reg || release_watch;
    end
  end

  reg advanced_reg;
  always @(posedge clk) begin
    if (rst) advanced_reg <= 1'b0;
    else if (adv) advanced_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (adv) begin
      eval_open_replay_reg <= open_replay;
      eval_open_sa_reg     <= open_sa;
    end
  end

  // Line the table writes up with the read port, which trails the table by a
  // cycle
  reg frame_d1_reg;
  reg frame_d2_reg;
  reg commit_d1_reg;
  reg commit_d2_reg;
  reg [63:0] low_prev_reg;
  reg [63:0] next_prev_reg;
  reg [1:0] primed_reg;
  always @(posedge clk) begin
    if (rst) begin
      primed_reg <= 2'd0;
    end else if (primed_reg != 2'd3) begin
      primed_reg <= primed_reg + 2'd1;
    end
    frame_d1_reg  <= adv && wb_frame_reg;
    commit_d1_reg <= adv && wb_commit_reg;
    frame_d2_reg  <= frame_d1_reg;
    commit_d2_reg <= commit_d1_reg;
    low_prev_reg  <= sa_rd_lowest_pn;
    next_prev_reg <= sa_rd_next_pn;
  end

  wire moved = (sa_rd_lowest_pn != low_prev_reg) || (sa_rd_next_pn != next_prev_reg);
  wire fell = (sa_rd_lowest_pn < low_prev_reg) || (sa_rd_next_pn < next_prev_reg);

  always @(posedge clk) begin
    if (!rst && primed_reg == 2'd3) begin
      assert (!moved || frame_d2_reg || commit_d2_reg);
      assert (!fell || commit_d2_reg);
    end
  end

  // A parked token belongs to the frame still open at the evaluate stage
  always @(posedge clk) begin
    if (!rst && park_valid) begin
      assert (eval_keep_reg);
      assert (eval_open_replay_reg);
      assert (park_sa == eval_open_sa_reg);
    end
  end

  // Strengthen the induction with the unit's own stages. Every SA in flight
  // is within the table, the frame closing at the evaluate stage is the open
  // one, and the state a lane of the watched SA starts from is the table row
  // with the pending write-back applied.
  wire [63:0] table_low = dut.u_low_table.entry_reg[watch[IDX_W-1:0]*64+:64];
  wire [63:0] table_next = dut.u_next_table.entry_reg[watch[IDX_W-1:0]*64+:64];
  reg [63:0] after_low;
  reg [63:0] after_next;
  reg stage_ok;
  reg eval_frame;
  integer wb_lane;
  integer st_lane;
  always @(*) begin
    after_low  = table_low;
    after_next = table_next;
    if (dut.wb_tok_reg && dut.wb_tok_sa_reg == watch) begin
      after_low = dut.wb_tok_pn_reg;
      if (dut.wb_tok_set_next_reg) after_next = dut.wb_tok_pn_reg;
    end
    for (wb_lane = 0; wb_lane < MAX_SOF; wb_lane = wb_lane + 1) begin
      if (dut.wb_write_reg[wb_lane] && dut.wb_sa_reg[wb_lane*`ORB_SA_W+:`ORB_SA_W] == watch) begin
        after_low  = dut.wb_state_reg[wb_lane*128+64+:64];
        after_next = dut.wb_state_reg[wb_lane*128+:64];
      end
    end
    stage_ok = 1'b1;
    eval_frame = 1'b0;
    for (st_lane = 0; st_lane < MAX_SOF; st_lane = st_lane + 1) begin
      if (dut.eval_valid[st_lane] && dut.eval_replay[st_lane] && dut.eval_check[st_lane] &&
          dut.eval_icv_ok[st_lane] && !dut.eval_in_err[st_lane] && !dut.eval_late[st_lane] &&
          dut.eval_sa[st_lane*`ORB_SA_W+:`ORB_SA_W] == watch)
        eval_frame = 1'b1;
    end
    if (eval_frame != eval_frame_reg) stage_ok = 1'b0;
    if (!advanced_reg && (park_valid || dut.eval_tok_reg || dut.eval_valid != {MAX_SOF{1'b0}} ||
                          dut.wb_tok_reg || dut.wb_write_reg != {MAX_SOF{1'b0}}))
      stage_ok = 1'b0;
    if (dut.wb_tok_reg && dut.wb_tok_sa_reg >= NUM_RXSA) stage_ok = 1'b0;
    if (dut.eval_tok_reg && dut.eval_tok_sa_reg >= NUM_RXSA) stage_ok = 1'b0;
    if (park_valid && park_sa >= NUM_RXSA) stage_ok = 1'b0;
    if (eval_tok_reg != (dut.eval_tok_reg && dut.eval_tok_sa_reg == watch)) stage_ok = 1'b0;
    if (dut.eval_valid[0] && dut.eval_open != eval_close_reg) stage_ok = 1'b0;
    if (eval_close_reg && !(dut.eval_valid[0] && dut.eval_open)) stage_ok = 1'b0;
    if (eval_close_reg && dut.eval_sa[0+:`ORB_SA_W] != eval_open_sa_reg) stage_ok = 1'b0;
    if (eval_close_reg && dut.eval_replay[0] != eval_open_replay_reg) stage_ok = 1'b0;
    if (advanced_reg && (keep_reg == eval_close_reg || keep_sa_reg != eval_open_sa_reg ||
                         keep_replay_reg != eval_open_replay_reg))
      stage_ok = 1'b0;
    if (advanced_reg &&
        (dut.eval_open_sa != eval_open_sa_reg || dut.eval_open_replay != eval_open_replay_reg))
      stage_ok = 1'b0;
    for (st_lane = 0; st_lane < MAX_SOF; st_lane = st_lane + 1) begin
      if (dut.wb_write_reg[st_lane] && dut.wb_sa_reg[st_lane*`ORB_SA_W+:`ORB_SA_W] >= NUM_RXSA)
        stage_ok = 1'b0;
      if (dut.eval_valid[st_lane] && dut.eval_sa[st_lane*`ORB_SA_W+:`ORB_SA_W] >= NUM_RXSA)
        stage_ok = 1'b0;
      if (dut.eval_valid[st_lane] && dut.eval_sa[st_lane*`ORB_SA_W+:`ORB_SA_W] == watch &&
          dut.base_state[st_lane*128+:128] != {after_low, after_next})
        stage_ok = 1'b0;
    end
  end

  // A pending write-back of the watched SA only moves it for a good frame or
  // a commit, and only a commit lowers it
  wire wb_same = after_low == table_low && after_next == table_next;
  wire wb_rises = after_low >= table_low && after_next >= table_next;

  always @(posedge clk) begin
    if (!rst && INVARIANTS) begin
      assert (stage_ok);
      assert (wb_same || wb_frame_reg || wb_commit_reg);
      assert (wb_rises || wb_commit_reg);
    end
  end

  // Reach an update and a parked release on the watched SA
  always @(posedge clk) begin
    if (!rst && primed_reg == 2'd3) begin
      cover (moved && frame_d2_reg && !commit_d2_reg);
      cover (commit_d2_reg && fell);
    end
  end

endmodule
