// Replay per-channel park proof

`include "orb_macsec_defs.vh"

module orb_irx_replay_chan_formal #(
    parameter integer NUM_RXSA   = 4,
    parameter integer MAX_SOF    = 1,
    parameter integer NUM_CHAN   = 2,
    parameter integer INVARIANTS = 1
) (
    input wire                          clk,
    input wire                          adv,
    input wire                          tok_valid,
    input wire                          tok_set_next,
    input wire                          tok_inval,
    input wire [         `ORB_SA_W-1:0] tok_sa,
    input wire [                  63:0] tok_pn,
    input wire [       `ORB_CHAN_W-1:0] tok_chan,
    input wire [       `ORB_CHAN_W-1:0] chan,
    input wire [          NUM_CHAN-1:0] open_replay,
    input wire [NUM_CHAN*`ORB_SA_W-1:0] open_sa,
    input wire [           MAX_SOF-1:0] lane_valid,
    input wire [           MAX_SOF-1:0] lane_open,
    input wire [           MAX_SOF-1:0] lane_replay,
    input wire [           MAX_SOF-1:0] lane_late,
    input wire [           MAX_SOF-1:0] lane_xpn,
    input wire [           MAX_SOF-1:0] lane_protect,
    input wire [           MAX_SOF-1:0] lane_check,
    input wire [           MAX_SOF-1:0] lane_strict,
    input wire [           MAX_SOF-1:0] lane_icv_ok,
    input wire [           MAX_SOF-1:0] lane_in_err,
    input wire [ MAX_SOF*`ORB_SA_W-1:0] lane_sa,
    input wire [        MAX_SOF*64-1:0] lane_pn,
    input wire [        MAX_SOF*32-1:0] lane_window,
    input wire [ MAX_SOF*`ORB_SA_W-1:0] pre_sa
);

  localparam integer IDX_W = (NUM_RXSA > 1) ? $clog2(NUM_RXSA) : 1;
  localparam integer SA_W = `ORB_SA_W;

  // Reset in the first cycle
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  // Watched SA, arbitrary and constant
  reg [SA_W-1:0] watch;
  always @(posedge clk) watch <= watch;

  wire [MAX_SOF*`ORB_OUTCOME_W-1:0] lane_outcome;
  wire [               MAX_SOF-1:0] lane_update;
  wire [            MAX_SOF*64-1:0] pre_low;
  wire [              NUM_CHAN-1:0] park_valid;
  wire [         NUM_CHAN*SA_W-1:0] park_sa;
  wire [              NUM_CHAN-1:0] park_low_set;
  wire [           NUM_CHAN*64-1:0] park_low;
  wire [                      63:0] sa_rd_next_pn;
  wire [                      63:0] sa_rd_lowest_pn;

  orb_irx_replay #(
      .NUM_RXSA(NUM_RXSA),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .adv            (adv),
      .tok_valid      (tok_valid),
      .tok_set_next   (tok_set_next),
      .tok_inval      (tok_inval),
      .tok_sa         (tok_sa),
      .tok_pn         (tok_pn),
      .tok_chan       (tok_chan),
      .chan           (chan),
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

  // Open frame of each channel, as seen by the last beat
  wire close = lane_valid[0] && lane_open[0];
  reg [NUM_CHAN-1:0] keep_reg;
  reg [NUM_CHAN-1:0] eval_keep_reg;
  reg [NUM_CHAN-1:0] last_open_replay_reg;
  reg [NUM_CHAN*SA_W-1:0] last_open_sa_reg;
  integer keep_chan;
  always @(posedge clk) begin
    if (rst) begin
      keep_reg <= {NUM_CHAN{1'b0}};
      eval_keep_reg <= {NUM_CHAN{1'b0}};
    end else if (adv) begin
      eval_keep_reg <= keep_reg;
      for (keep_chan = 0; keep_chan < NUM_CHAN; keep_chan = keep_chan + 1)
      keep_reg[keep_chan] <= !(close && chan == keep_chan);
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      last_open_replay_reg <= open_replay;
      last_open_sa_reg <= open_sa;
    end
  end

  // Environment: channels and indices within the build, only the first lane
  // closes the open frame of the beat's channel, that lane is the open frame,
  // and a channel's open frame stays the same until a beat of that channel
  // closes it
  integer env_lane;
  integer env_chan;
  always @(*) begin
    assume (watch < NUM_RXSA);
    assume (tok_sa < NUM_RXSA);
    assume (chan < NUM_CHAN);
    assume (tok_chan < NUM_CHAN);
    for (env_lane = 0; env_lane < MAX_SOF; env_lane = env_lane + 1) begin
      assume (lane_sa[env_lane*SA_W+:SA_W] < NUM_RXSA);
      assume (pre_sa[env_lane*SA_W+:SA_W] < NUM_RXSA);
      if (env_lane > 0) assume (!(lane_valid[env_lane] && lane_open[env_lane]));
    end
    for (env_chan = 0; env_chan < NUM_CHAN; env_chan = env_chan + 1) begin
      assume (open_sa[env_chan*SA_W+:SA_W] < NUM_RXSA);
      if (!rst && adv && keep_reg[env_chan]) begin
        assume (open_replay[env_chan] == last_open_replay_reg[env_chan]);
        assume (open_sa[env_chan*SA_W+:SA_W] == last_open_sa_reg[env_chan*SA_W+:SA_W]);
      end
    end
    if (close) begin
      assume (lane_sa[0+:SA_W] == open_sa[chan*SA_W+:SA_W]);
      assume (lane_replay[0] == open_replay[chan]);
    end
  end

  // Frame events that may move the watched SA
  reg frame_ok;
  integer ev_lane;
  always @(*) begin
    frame_ok = 1'b0;
    for (ev_lane = 0; ev_lane < MAX_SOF; ev_lane = ev_lane + 1) begin
      if (lane_valid[ev_lane] && lane_replay[ev_lane] && lane_check[ev_lane] &&
          lane_icv_ok[ev_lane] && !lane_in_err[ev_lane] && !lane_late[ev_lane] &&
          lane_sa[ev_lane*SA_W+:SA_W] == watch)
        frame_ok = 1'b1;
    end
  end

  // Decide the token's place from the open frame of its own channel, never
  // from the beat that carries it
  // An SA_INVAL carries no PN, is never parked and must leave both tables
  // and the park alone
  wire tok_pn_valid = tok_valid && !tok_inval;
  wire tok_parks = tok_pn_valid && open_replay[tok_chan] && tok_sa == open_sa[tok_chan*SA_W+:SA_W];

  // Copy of the evaluate stage
  reg eval_frame_reg;
  reg eval_tok_reg;
  reg eval_tok_parks_reg;
  reg [`ORB_CHAN_W-1:0] eval_tok_chan_reg;
  reg [SA_W-1:0] eval_tok_sa_reg;
  reg [63:0] eval_tok_pn_reg;
  reg eval_tok_set_next_reg;
  reg eval_close_reg;
  reg [`ORB_CHAN_W-1:0] eval_chan_reg;
  always @(posedge clk) begin
    if (rst) begin
      eval_frame_reg <= 1'b0;
      eval_tok_reg   <= 1'b0;
      eval_close_reg <= 1'b0;
    end else if (adv) begin
      eval_frame_reg <= frame_ok;
      eval_tok_reg   <= tok_pn_valid;
      eval_close_reg <= close;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      eval_tok_parks_reg <= tok_parks;
      eval_tok_chan_reg <= tok_chan;
      eval_tok_sa_reg <= tok_sa;
      eval_tok_pn_reg <= tok_pn;
      eval_tok_set_next_reg <= tok_set_next;
      eval_chan_reg <= chan;
    end
  end

  // Reference park per channel. A frame end releases only its own channel's
  // token. A parked token of a later beat replaces the lowestPN parked
  // earlier, and the nextPN too when it carries one.
  reg [NUM_CHAN-1:0] ref_valid_reg;
  reg [NUM_CHAN*SA_W-1:0] ref_sa_reg;
  reg [NUM_CHAN*64-1:0] ref_low_reg;
  reg [NUM_CHAN-1:0] ref_next_set_reg;
  reg [NUM_CHAN*64-1:0] ref_next_reg;
  integer ref_chan;
  always @(posedge clk) begin
    if (rst) begin
      ref_valid_reg <= {NUM_CHAN{1'b0}};
    end else if (adv) begin
      for (ref_chan = 0; ref_chan < NUM_CHAN; ref_chan = ref_chan + 1) begin
        if (eval_close_reg && eval_chan_reg == ref_chan) begin
          ref_valid_reg[ref_chan] <= 1'b0;
        end else if (eval_tok_reg && eval_tok_parks_reg && eval_tok_chan_reg == ref_chan) begin
          ref_valid_reg[ref_chan] <= 1'b1;
          ref_sa_reg[ref_chan*SA_W+:SA_W] <= eval_tok_sa_reg;
          ref_low_reg[ref_chan*64+:64] <= eval_tok_pn_reg;
          if (eval_tok_set_next_reg) begin
            ref_next_set_reg[ref_chan] <= 1'b1;
            ref_next_reg[ref_chan*64+:64] <= eval_tok_pn_reg;
          end else if (!ref_valid_reg[ref_chan]) begin
            ref_next_set_reg[ref_chan] <= 1'b0;
          end
        end
      end
    end
  end

  // Commits of the watched SA in the beat at the evaluate stage: a token
  // applied at once, or the park of the closing frame's channel with the
  // beat's own token merged into it
  wire [SA_W-1:0] ref_sa_here = ref_sa_reg[eval_chan_reg*SA_W+:SA_W];
  wire tok_now_watch = eval_tok_reg && !eval_tok_parks_reg && eval_tok_sa_reg == watch;
  wire tok_merges = eval_tok_reg && eval_tok_parks_reg && eval_tok_chan_reg == eval_chan_reg;
  wire release_watch = eval_close_reg &&
      ((ref_valid_reg[eval_chan_reg] && ref_sa_here == watch) ||
       (tok_merges && eval_tok_sa_reg == watch));

  // Values that the release writes, with the beat's own token merged
  wire release_next_set = (tok_merges && eval_tok_set_next_reg) ||
      (ref_valid_reg[eval_chan_reg] && ref_next_set_reg[eval_chan_reg]);
  wire [63:0] release_low = tok_merges ? eval_tok_pn_reg : ref_low_reg[eval_chan_reg*64+:64];
  wire [63:0] release_next = (tok_merges && eval_tok_set_next_reg) ? eval_tok_pn_reg :
      ref_next_reg[eval_chan_reg*64+:64];

  reg wb_frame_reg;
  reg wb_commit_reg;
  reg wb_release_reg;
  reg wb_release_next_set_reg;
  reg [63:0] wb_release_low_reg;
  reg [63:0] wb_release_next_reg;
  always @(posedge clk) begin
    if (rst) begin
      wb_frame_reg   <= 1'b0;
      wb_commit_reg  <= 1'b0;
      wb_release_reg <= 1'b0;
    end else if (adv) begin
      wb_frame_reg   <= eval_frame_reg;
      wb_commit_reg  <= tok_now_watch || release_watch;
      wb_release_reg <= release_watch;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      wb_release_next_set_reg <= release_next_set;
      wb_release_low_reg <= release_low;
      wb_release_next_reg <= release_next;
    end
  end

  reg advanced_reg;
  always @(posedge clk) begin
    if (rst) advanced_reg <= 1'b0;
    else if (adv) advanced_reg <= 1'b1;
  end

  // Line the table writes up with the read port, which trails the table by a
  // cycle
  reg frame_d1_reg;
  reg frame_d2_reg;
  reg commit_d1_reg;
  reg commit_d2_reg;
  reg release_d1_reg;
  reg release_d2_reg;
  reg release_next_set_d1_reg;
  reg release_next_set_d2_reg;
  reg [63:0] release_low_d1_reg;
  reg [63:0] release_low_d2_reg;
  reg [63:0] release_next_d1_reg;
  reg [63:0] release_next_d2_reg;
  reg [63:0] low_prev_reg;
  reg [63:0] next_prev_reg;
  reg [1:0] primed_reg;
  always @(posedge clk) begin
    if (rst) begin
      primed_reg <= 2'd0;
    end else if (primed_reg != 2'd3) begin
      primed_reg <= primed_reg + 2'd1;
    end
    frame_d1_reg <= adv && wb_frame_reg;
    commit_d1_reg <= adv && wb_commit_reg;
    frame_d2_reg <= frame_d1_reg;
    commit_d2_reg <= commit_d1_reg;
    release_d1_reg <= !rst && adv && wb_release_reg;
    release_d2_reg <= release_d1_reg;
    release_next_set_d1_reg <= wb_release_next_set_reg;
    release_next_set_d2_reg <= release_next_set_d1_reg;
    release_low_d1_reg <= wb_release_low_reg;
    release_low_d2_reg <= release_low_d1_reg;
    release_next_d1_reg <= wb_release_next_reg;
    release_next_d2_reg <= release_next_d1_reg;
    low_prev_reg <= sa_rd_lowest_pn;
    next_prev_reg <= sa_rd_next_pn;
  end

  wire moved = (sa_rd_lowest_pn != low_prev_reg) || (sa_rd_next_pn != next_prev_reg);
  wire fell = (sa_rd_lowest_pn < low_prev_reg) || (sa_rd_next_pn < next_prev_reg);

  // Table rule, with a parked token counted only when its own channel's
  // frame end releases it
  always @(posedge clk) begin
    if (!rst && primed_reg == 2'd3) begin
      assert (!moved || frame_d2_reg || commit_d2_reg);
      assert (!fell || commit_d2_reg);
    end
  end

  // A release leaves the watched SA at or above the values parked for it, so
  // the parked token is never lost. A later lane of the same SA in the beat
  // can only raise them.
  always @(posedge clk) begin
    if (!rst && primed_reg == 2'd3) begin
      assert (!release_d2_reg || (sa_rd_lowest_pn >= release_low_d2_reg &&
              (!release_next_set_d2_reg || sa_rd_next_pn >= release_next_d2_reg)));
    end
  end

  // Park per channel: set and cleared as the reference, for the open frame of
  // its own channel at the evaluate stage, holding its own channel's last
  // parked lowestPN
  genvar park_chan;
  generate
    for (park_chan = 0; park_chan < NUM_CHAN; park_chan = park_chan + 1) begin : gen_park
      wire [SA_W-1:0] chan_park_sa = park_sa[park_chan*SA_W+:SA_W];
      wire [SA_W-1:0] chan_open_sa = last_open_sa_reg[park_chan*SA_W+:SA_W];
      always @(posedge clk) begin
        if (!rst) begin
          assert (park_valid[park_chan] == ref_valid_reg[park_chan]);
          assert (!park_valid[park_chan] || (eval_keep_reg[park_chan] &&
                  last_open_replay_reg[park_chan] && chan_park_sa == chan_open_sa));
          assert (!park_valid[park_chan] ||
                  park_low[park_chan*64+:64] == ref_low_reg[park_chan*64+:64]);
        end
      end
    end
  endgenerate

  // Strengthen the induction with the unit's own stages. The evaluate stage
  // holds the beat of the harness copy, the open frame of the token's channel
  // and the table row with the pending write-back applied for every lane of
  // the watched SA.
  wire [63:0] table_low = dut.u_low_table.entry_reg[watch[IDX_W-1:0]*64+:64];
  wire [63:0] table_next = dut.u_next_table.entry_reg[watch[IDX_W-1:0]*64+:64];
  wire [SA_W-1:0] eval_tok_open_sa = last_open_sa_reg[eval_tok_chan_reg*SA_W+:SA_W];
  wire [SA_W-1:0] eval_open_sa_here = last_open_sa_reg[eval_chan_reg*SA_W+:SA_W];
  reg [63:0] after_low;
  reg [63:0] after_next;
  reg stage_ok;
  reg eval_frame;
  integer wb_lane;
  integer st_lane;
  integer st_chan;
  always @(*) begin
    after_low  = table_low;
    after_next = table_next;
    if (dut.wb_tok_reg && dut.wb_tok_sa_reg == watch) begin
      after_low = dut.wb_tok_pn_reg;
      if (dut.wb_tok_set_next_reg) after_next = dut.wb_tok_pn_reg;
    end
    for (wb_lane = 0; wb_lane < MAX_SOF; wb_lane = wb_lane + 1) begin
      if (dut.wb_write_reg[wb_lane] && dut.wb_sa_reg[wb_lane*SA_W+:SA_W] == watch) begin
        after_low  = dut.wb_state_reg[wb_lane*128+64+:64];
        after_next = dut.wb_state_reg[wb_lane*128+:64];
      end
    end
    stage_ok   = 1'b1;
    eval_frame = 1'b0;
    for (st_lane = 0; st_lane < MAX_SOF; st_lane = st_lane + 1) begin
      if (dut.eval_valid[st_lane] && dut.eval_replay[st_lane] && dut.eval_check[st_lane] &&
          dut.eval_icv_ok[st_lane] && !dut.eval_in_err[st_lane] && !dut.eval_late[st_lane] &&
          dut.eval_sa[st_lane*SA_W+:SA_W] == watch)
        eval_frame = 1'b1;
    end
    if (eval_frame != eval_frame_reg) stage_ok = 1'b0;
    if (!advanced_reg && (park_valid != {NUM_CHAN{1'b0}} || dut.eval_tok_reg ||
                          dut.eval_valid != {MAX_SOF{1'b0}} || dut.wb_tok_reg ||
                          dut.wb_write_reg != {MAX_SOF{1'b0}}))
      stage_ok = 1'b0;
    if (dut.wb_tok_reg && dut.wb_tok_sa_reg >= NUM_RXSA) stage_ok = 1'b0;

    // Token and channels at the evaluate stage
    if (dut.eval_tok_reg != eval_tok_reg) stage_ok = 1'b0;
    if (eval_tok_reg && (dut.eval_tok_sa_reg != eval_tok_sa_reg ||
                         dut.eval_tok_pn_reg != eval_tok_pn_reg ||
                         dut.eval_tok_set_next_reg != eval_tok_set_next_reg))
      stage_ok = 1'b0;
    if (eval_tok_reg && eval_tok_sa_reg >= NUM_RXSA) stage_ok = 1'b0;
    if (advanced_reg && (eval_tok_chan_reg >= NUM_CHAN || eval_chan_reg >= NUM_CHAN))
      stage_ok = 1'b0;
    if (advanced_reg && (dut.eval_tok_chan != eval_tok_chan_reg || dut.eval_chan != eval_chan_reg))
      stage_ok = 1'b0;
    if (advanced_reg && (dut.eval_open_sa != eval_tok_open_sa ||
                         dut.eval_open_replay != last_open_replay_reg[eval_tok_chan_reg]))
      stage_ok = 1'b0;
    if (eval_tok_reg && eval_tok_parks_reg != (dut.eval_open_replay &&
                                               eval_tok_sa_reg == eval_tok_open_sa))
      stage_ok = 1'b0;

    // Closing frame at the evaluate stage
    if (dut.eval_valid[0] && dut.eval_open != eval_close_reg) stage_ok = 1'b0;
    if (eval_close_reg && !(dut.eval_valid[0] && dut.eval_open)) stage_ok = 1'b0;
    if (eval_close_reg && dut.eval_sa[0+:SA_W] != eval_open_sa_here) stage_ok = 1'b0;
    if (eval_close_reg && dut.eval_replay[0] != last_open_replay_reg[eval_chan_reg])
      stage_ok = 1'b0;
    for (st_chan = 0; st_chan < NUM_CHAN; st_chan = st_chan + 1) begin
      if (advanced_reg && keep_reg[st_chan] == (eval_close_reg && eval_chan_reg == st_chan))
        stage_ok = 1'b0;
      if (advanced_reg && last_open_sa_reg[st_chan*SA_W+:SA_W] >= NUM_RXSA) stage_ok = 1'b0;
      if (park_valid[st_chan] && park_sa[st_chan*SA_W+:SA_W] >= NUM_RXSA) stage_ok = 1'b0;
      if (park_valid[st_chan] && !park_low_set[st_chan]) stage_ok = 1'b0;
      if (!park_valid[st_chan] && dut.park_next_set_reg[st_chan]) stage_ok = 1'b0;
      if (park_valid[st_chan] && dut.park_next_set_reg[st_chan] != ref_next_set_reg[st_chan])
        stage_ok = 1'b0;
      if (park_valid[st_chan] && ref_next_set_reg[st_chan] &&
          dut.park_next_reg[st_chan*64+:64] != ref_next_reg[st_chan*64+:64])
        stage_ok = 1'b0;
      if (ref_valid_reg[st_chan] && ref_sa_reg[st_chan*SA_W+:SA_W] != park_sa[st_chan*SA_W+:SA_W])
        stage_ok = 1'b0;
    end
    for (st_lane = 0; st_lane < MAX_SOF; st_lane = st_lane + 1) begin
      if (dut.wb_write_reg[st_lane] && dut.wb_sa_reg[st_lane*SA_W+:SA_W] >= NUM_RXSA)
        stage_ok = 1'b0;
      if (dut.eval_valid[st_lane] && dut.eval_sa[st_lane*SA_W+:SA_W] >= NUM_RXSA) stage_ok = 1'b0;
      if (dut.eval_valid[st_lane] && dut.eval_sa[st_lane*SA_W+:SA_W] == watch &&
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
      assert (!wb_release_reg || (after_low >= wb_release_low_reg &&
              (!wb_release_next_set_reg || after_next >= wb_release_next_reg)));
      assert (!release_d1_reg || (table_low >= release_low_d1_reg &&
              (!release_next_set_d1_reg || table_next >= release_next_d1_reg)));
    end
  end

  // Reach both parks held at once, a frame end of channel 1 while both are
  // held, and a release that moves the watched SA while channel 0 holds its
  // token
  always @(posedge clk) begin
    if (!rst && primed_reg == 2'd3) begin
      cover (park_valid == {NUM_CHAN{1'b1}} && park_sa[0+:SA_W] != park_sa[SA_W+:SA_W]);
      cover (commit_d2_reg && fell);
      cover (adv && eval_close_reg && eval_chan_reg == 1 && park_valid[0] && park_valid[1]);
      cover (release_d2_reg && moved && park_valid[0]);
    end
  end

endmodule
