// Ingress replay state

`include "orb_macsec_defs.vh"

module orb_irx_replay #(
    parameter NUM_RXSA = 512,
    parameter MAX_SOF  = 2,
    parameter NUM_CHAN = 1
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              adv,
    input  wire                              tok_valid,
    input  wire                              tok_set_next,
    input  wire                              tok_inval,
    input  wire [             `ORB_SA_W-1:0] tok_sa,
    input  wire [                      63:0] tok_pn,
    /* verilator lint_off UNUSEDSIGNAL */
    // Channel bits above the channel count are zero
    input  wire [           `ORB_CHAN_W-1:0] tok_chan,
    input  wire [           `ORB_CHAN_W-1:0] chan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              NUM_CHAN-1:0] open_replay,
    input  wire [    NUM_CHAN*`ORB_SA_W-1:0] open_sa,
    input  wire [               MAX_SOF-1:0] lane_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first lane can close the frame open at this stage
    input  wire [               MAX_SOF-1:0] lane_open,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               MAX_SOF-1:0] lane_replay,
    input  wire [               MAX_SOF-1:0] lane_late,
    input  wire [               MAX_SOF-1:0] lane_xpn,
    input  wire [               MAX_SOF-1:0] lane_protect,
    input  wire [               MAX_SOF-1:0] lane_check,
    input  wire [               MAX_SOF-1:0] lane_strict,
    input  wire [               MAX_SOF-1:0] lane_icv_ok,
    input  wire [               MAX_SOF-1:0] lane_in_err,
    input  wire [     MAX_SOF*`ORB_SA_W-1:0] lane_sa,
    input  wire [            MAX_SOF*64-1:0] lane_pn,
    input  wire [            MAX_SOF*32-1:0] lane_window,
    output wire [MAX_SOF*`ORB_OUTCOME_W-1:0] lane_outcome,
    output wire [               MAX_SOF-1:0] lane_update,
    /* verilator lint_off UNUSEDSIGNAL */
    // Index bits above the table size are zero in the small build
    input  wire [     MAX_SOF*`ORB_SA_W-1:0] pre_sa,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [            MAX_SOF*64-1:0] pre_low,
    output wire [              NUM_CHAN-1:0] park_valid,
    output wire [    NUM_CHAN*`ORB_SA_W-1:0] park_sa,
    output wire [              NUM_CHAN-1:0] park_low_set,
    output wire [           NUM_CHAN*64-1:0] park_low,
    output wire                              eval_tok_valid,
    output wire [             `ORB_SA_W-1:0] eval_tok_sa,
    output wire [                      63:0] eval_tok_pn,
    output wire [               MAX_SOF-1:0] wb_lane_valid,
    output wire [     MAX_SOF*`ORB_SA_W-1:0] wb_lane_sa,
    output wire [            MAX_SOF*64-1:0] wb_lane_low,
    output wire                              wb_tok_valid,
    output wire [             `ORB_SA_W-1:0] wb_tok_sa,
    output wire [                      63:0] wb_tok_low,
    /* verilator lint_off UNUSEDSIGNAL */
    // Index bits above the table size are zero in the small build
    input  wire [             `ORB_SA_W-1:0] sa_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                               sa_rd_in_use,
    output reg  [                      63:0] sa_rd_next_pn,
    output reg  [                      63:0] sa_rd_lowest_pn
);

  localparam IDX_W = (NUM_RXSA > 1) ? $clog2(NUM_RXSA) : 1;
  localparam JUDGE_W = `ORB_OUTCOME_W + 1;
  localparam SA_W = `ORB_SA_W;

  // Table ports. The lowestPN table is read by the lanes, the pre-check and
  // the register read, the nextPN table by the lanes and the register read.
  localparam LOW_RD = 2 * MAX_SOF + 1;
  localparam NEXT_RD = MAX_SOF + 1;
  localparam TABLE_WR = MAX_SOF + 1;

  localparam CHAN_IDX_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Parked token per channel, for the SA of that channel's frame open at the
  // evaluate stage
  reg [     NUM_CHAN-1:0] park_valid_reg;
  reg [NUM_CHAN*SA_W-1:0] park_sa_reg;
  reg [     NUM_CHAN-1:0] park_low_set_reg;
  reg [  NUM_CHAN*64-1:0] park_low_reg;
  reg [     NUM_CHAN-1:0] park_next_set_reg;
  reg [  NUM_CHAN*64-1:0] park_next_reg;
  reg [     NUM_CHAN-1:0] park_use_set_reg;

  // Write-back stage
  reg [      MAX_SOF-1:0] wb_write_reg;
  reg [ MAX_SOF*SA_W-1:0] wb_sa_reg;
  reg [  MAX_SOF*128-1:0] wb_state_reg;
  reg                     wb_tok_reg;
  reg                     wb_tok_set_next_reg;
  reg [         SA_W-1:0] wb_tok_sa_reg;
  reg [             63:0] wb_tok_pn_reg;
  reg                     wb_inval_reg;
  reg                     wb_park_use_reg;

  // SA in use, written with the PN tables
  reg [     NUM_RXSA-1:0] in_use_reg;

  // Judge one frame against a lowestPN and give its outcome and whether it
  // updates the state. The PN comes recovered from the pre-check, so the
  // exact recovery only has to be confirmed here.
  function [`ORB_OUTCOME_W:0] judge;
    input [63:0] low;
    input [63:0] pn;
    input [31:0] pn_hi_less;
    input xpn;
    input protect;
    input check;
    input strict;
    input icv_ok;
    input in_err;
    input late_in;
    reg lo_ge;
    reg mismatch;
    reg below;
    reg late;
    reg good;
    reg [`ORB_OUTCOME_W-1:0] outcome;
    begin
      lo_ge = pn[31:0] >= low[31:0];
      mismatch = xpn && (lo_ge ? (pn[63:32] != low[63:32]) : (pn_hi_less != low[63:32]));
      below = xpn ? (!lo_ge && (&low[63:32])) : (!lo_ge || (low[63:32] != 32'd0));
      late = late_in || (protect && below);
      good = icv_ok && !mismatch;
      if (late) outcome = `ORB_IRX_LATE;
      else if (!check) outcome = `ORB_IRX_UNCHECKED;
      else if (!good) outcome = strict ? `ORB_IRX_NOT_VALID : `ORB_IRX_INVALID;
      else if (below) outcome = `ORB_IRX_DELAYED;
      else outcome = `ORB_IRX_OK;
      judge = {outcome, !late && check && good && !in_err};
    end
  endfunction

  // Value less the window, never below zero
  function [63:0] floor_sub;
    input [63:0] value;
    input [31:0] window;
    reg [64:0] diff;
    begin
      diff = {1'b0, value} - {33'd0, window};
      floor_sub = diff[64] ? 64'd0 : diff[63:0];
    end
  endfunction

  // Evaluate stage registers. eval_tok_reg marks a token that carries a PN,
  // eval_inval_reg an SA_INVAL.
  reg eval_tok_reg;
  reg eval_inval_reg;
  reg eval_tok_set_next_reg;
  reg [SA_W-1:0] eval_tok_sa_reg;
  reg [63:0] eval_tok_pn_reg;
  reg eval_open_replay;
  reg [SA_W-1:0] eval_open_sa;
  wire [CHAN_IDX_W-1:0] eval_tok_chan;
  wire [CHAN_IDX_W-1:0] eval_chan;
  reg [MAX_SOF-1:0] eval_valid;
  reg eval_open;
  reg [MAX_SOF-1:0] eval_replay;
  reg [MAX_SOF-1:0] eval_late;
  reg [MAX_SOF-1:0] eval_xpn;
  reg [MAX_SOF-1:0] eval_protect;
  reg [MAX_SOF-1:0] eval_check;
  reg [MAX_SOF-1:0] eval_strict;
  reg [MAX_SOF-1:0] eval_icv_ok;
  reg [MAX_SOF-1:0] eval_in_err;
  reg [MAX_SOF*SA_W-1:0] eval_sa;
  reg [MAX_SOF*64-1:0] eval_pn;
  reg [MAX_SOF*32-1:0] eval_hi_less;
  reg [MAX_SOF*64-1:0] eval_plus;
  reg [MAX_SOF*32-1:0] eval_window;
  reg [MAX_SOF*128-1:0] eval_read;
  reg [MAX_SOF*MAX_SOF-1:0] eval_fwd_lane;
  reg [MAX_SOF-1:0] eval_fwd_tok;

  // Read and write addresses of both tables
  wire [MAX_SOF*IDX_W-1:0] lane_idx;
  wire [MAX_SOF*IDX_W-1:0] pre_idx;
  wire [TABLE_WR-1:0] low_wr_en;
  wire [TABLE_WR-1:0] next_wr_en;
  wire [TABLE_WR*IDX_W-1:0] wr_idx;
  wire [TABLE_WR*64-1:0] low_wr_data;
  wire [TABLE_WR*64-1:0] next_wr_data;

  // The token takes write port 0 and lane k port k+1. The highest port wins,
  // so a lane of the same SA overwrites the token, and a later lane an earlier
  // one.
  assign low_wr_en[0] = adv && wb_tok_reg;
  assign next_wr_en[0] = adv && wb_tok_reg && wb_tok_set_next_reg;
  assign wr_idx[0+:IDX_W] = wb_tok_sa_reg[IDX_W-1:0];
  assign low_wr_data[0+:64] = wb_tok_pn_reg;
  assign next_wr_data[0+:64] = wb_tok_pn_reg;

  genvar port;
  generate
    for (port = 0; port < MAX_SOF; port = port + 1) begin : gen_port
      assign lane_idx[port*IDX_W+:IDX_W] = lane_sa[port*SA_W+:IDX_W];
      assign pre_idx[port*IDX_W+:IDX_W] = pre_sa[port*SA_W+:IDX_W];
      assign low_wr_en[port+1] = adv && wb_write_reg[port];
      assign next_wr_en[port+1] = adv && wb_write_reg[port];
      assign wr_idx[(port+1)*IDX_W+:IDX_W] = wb_sa_reg[port*SA_W+:IDX_W];
      assign low_wr_data[(port+1)*64+:64] = wb_state_reg[port*128+64+:64];
      assign next_wr_data[(port+1)*64+:64] = wb_state_reg[port*128+:64];
    end
  endgenerate

  // Lowest and next PN per receive SA. The tables have no reset, because the
  // SA_VALID token of an install loads both before the SA is used.
  wire [MAX_SOF*64-1:0] lane_low_rd;
  wire [MAX_SOF*64-1:0] lane_next_rd;
  wire [63:0] reg_low_rd;
  wire [63:0] reg_next_rd;

  orb_regfile #(
      .DEPTH   (NUM_RXSA),
      .WIDTH   (64),
      .ADDR_W  (IDX_W),
      .RD_PORTS(LOW_RD),
      .WR_PORTS(TABLE_WR),
      .RESET   (0)
  ) u_low_table (
      .clk    (clk),
      .rst    (rst),
      .rd_addr({sa_rd_addr[IDX_W-1:0], pre_idx, lane_idx}),
      .rd_data({reg_low_rd, pre_low, lane_low_rd}),
      .wr_en  (low_wr_en),
      .wr_addr(wr_idx),
      .wr_data(low_wr_data)
  );

  orb_regfile #(
      .DEPTH   (NUM_RXSA),
      .WIDTH   (64),
      .ADDR_W  (IDX_W),
      .RD_PORTS(NEXT_RD),
      .WR_PORTS(TABLE_WR),
      .RESET   (0)
  ) u_next_table (
      .clk    (clk),
      .rst    (rst),
      .rd_addr({sa_rd_addr[IDX_W-1:0], lane_idx}),
      .rd_data({reg_next_rd, lane_next_rd}),
      .wr_en  (next_wr_en),
      .wr_addr(wr_idx),
      .wr_data(next_wr_data)
  );

  // Read stage: table read with the write-back bypassed, and the frame terms
  // that do not depend on the state
  reg [MAX_SOF*128-1:0] read_state;
  reg [MAX_SOF*MAX_SOF-1:0] read_fwd_lane;
  reg [MAX_SOF-1:0] read_fwd_tok;
  reg [MAX_SOF*32-1:0] read_hi_less;
  reg [MAX_SOF*64-1:0] read_plus;
  reg [SA_W-1:0] read_sa;
  reg [63:0] read_pn;
  integer lane;
  integer src;
  always @(*) begin
    for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin
      read_sa = lane_sa[lane*SA_W+:SA_W];
      read_pn = lane_pn[lane*64+:64];
      read_state[lane*128+:128] = {lane_low_rd[lane*64+:64], lane_next_rd[lane*64+:64]};
      if (wb_tok_reg && (wb_tok_sa_reg == read_sa)) begin
        read_state[lane*128+64+:64] = wb_tok_pn_reg;
        if (wb_tok_set_next_reg) read_state[lane*128+:64] = wb_tok_pn_reg;
      end
      for (src = 0; src < MAX_SOF; src = src + 1)
      if (wb_write_reg[src] && (wb_sa_reg[src*SA_W+:SA_W] == read_sa))
        read_state[lane*128+:128] = wb_state_reg[src*128+:128];
      for (src = 0; src < MAX_SOF; src = src + 1)
      read_fwd_lane[lane*MAX_SOF+src] = (eval_sa[src*SA_W+:SA_W] == read_sa);
      read_fwd_tok[lane] = (eval_tok_sa_reg == read_sa);
      read_hi_less[lane*32+:32] = read_pn[63:32] - 32'd1;
      // PN + 1 saturates so that nextPN never wraps to zero
      read_plus[lane*64+:64] = (&read_pn) ? read_pn : read_pn + 64'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      eval_tok_reg   <= 1'b0;
      eval_inval_reg <= 1'b0;
      eval_valid     <= {MAX_SOF{1'b0}};
    end else if (adv) begin
      eval_tok_reg   <= tok_valid && !tok_inval;
      eval_inval_reg <= tok_valid && tok_inval;
      eval_valid     <= lane_valid;
    end
  end

  // Open frame of the token's own channel, and the channels at the evaluate
  // stage
  wire [CHAN_IDX_W-1:0] read_tok_chan;
  generate
    if (NUM_CHAN > 1) begin : gen_read_chan
      reg [CHAN_IDX_W-1:0] eval_tok_chan_reg;
      reg [CHAN_IDX_W-1:0] eval_chan_reg;
      assign read_tok_chan = tok_chan[CHAN_IDX_W-1:0];
      always @(posedge clk) begin
        if (adv) begin
          eval_tok_chan_reg <= read_tok_chan;
          eval_chan_reg <= chan[CHAN_IDX_W-1:0];
        end
      end
      assign eval_tok_chan = eval_tok_chan_reg;
      assign eval_chan = eval_chan_reg;
    end else begin : gen_read_one
      assign read_tok_chan = 1'b0;
      assign eval_tok_chan = 1'b0;
      assign eval_chan = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (adv) begin
      eval_tok_set_next_reg <= tok_set_next;
      eval_tok_sa_reg <= tok_sa;
      eval_tok_pn_reg <= tok_pn;
      eval_open_replay <= open_replay[read_tok_chan];
      eval_open_sa <= open_sa[read_tok_chan*SA_W+:SA_W];
      eval_open <= lane_open[0];
      eval_replay <= lane_replay;
      eval_late <= lane_late;
      eval_xpn <= lane_xpn;
      eval_protect <= lane_protect;
      eval_check <= lane_check;
      eval_strict <= lane_strict;
      eval_icv_ok <= lane_icv_ok;
      eval_in_err <= lane_in_err;
      eval_sa <= lane_sa;
      eval_pn <= lane_pn;
      eval_hi_less <= read_hi_less;
      eval_plus <= read_plus;
      eval_window <= lane_window;
      eval_read <= read_state;
      eval_fwd_lane <= read_fwd_lane;
      eval_fwd_tok <= read_fwd_tok;
    end
  end

  // Pick the state of each lane from the registered candidates: the frames
  // and token that left this stage one cycle ago, else the table read
  reg [MAX_SOF*128-1:0] base_state;
  always @(*) begin
    for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin
      base_state[lane*128+:128] = eval_read[lane*128+:128];
      if (wb_tok_reg && eval_fwd_tok[lane]) begin
        base_state[lane*128+64+:64] = wb_tok_pn_reg;
        if (wb_tok_set_next_reg) base_state[lane*128+:64] = wb_tok_pn_reg;
      end
      for (src = 0; src < MAX_SOF; src = src + 1)
      if (wb_write_reg[src] && eval_fwd_lane[lane*MAX_SOF+src])
        base_state[lane*128+:128] = wb_state_reg[src*128+:128];
    end
  end

  // Token placement, behind the open frame of the token's own channel
  wire tok_open_sa = eval_open_replay && (eval_tok_sa_reg == eval_open_sa);
  wire tok_park = eval_tok_reg && tok_open_sa;
  wire tok_now = eval_tok_reg && !tok_park;
  wire tok_park_here = tok_park && (eval_tok_chan == eval_chan);

  // An SA_INVAL is never parked, so that a disable shows without waiting for
  // the open frame. It withdraws the in-use mark of an SA_VALID parked for
  // the same SA instead, which would otherwise land after it.
  wire inval_cancel = eval_inval_reg && tok_open_sa;
  wire inval_cancel_here = inval_cancel && (eval_tok_chan == eval_chan);

  // Parked token of the beat's channel and of the token's channel
  wire park_valid_here = park_valid_reg[eval_chan];
  wire park_low_set_here = park_low_set_reg[eval_chan];
  wire [63:0] park_low_here = park_low_reg[eval_chan*64+:64];
  wire park_next_set_here = park_next_set_reg[eval_chan];
  wire [63:0] park_next_here = park_next_reg[eval_chan*64+:64];
  wire park_next_set_tok = park_next_set_reg[eval_tok_chan];
  wire park_use_set_here = park_use_set_reg[eval_chan];
  wire [63:0] park_next_tok = park_next_reg[eval_tok_chan*64+:64];

  // Merge the token of this beat into the parked one of the beat's channel
  wire merge_low_set = park_low_set_here || tok_park_here;
  wire [63:0] merge_low = tok_park_here ? eval_tok_pn_reg : park_low_here;
  wire merge_next_set = park_next_set_here || (tok_park_here && eval_tok_set_next_reg);
  wire [63:0] merge_next = (tok_park_here && eval_tok_set_next_reg) ? eval_tok_pn_reg :
      park_next_here;
  wire merge_use_set = (park_use_set_here && !inval_cancel_here) ||
      (tok_park_here && eval_tok_set_next_reg);

  // Park register of the token's channel after the token
  wire tok_next_set = park_next_set_tok || eval_tok_set_next_reg;
  wire [63:0] tok_next = eval_tok_set_next_reg ? eval_tok_pn_reg : park_next_tok;

  // Lane zero. The new lowestPN is max(lowestPN, nextPN - window, PN + 1 -
  // window), taken by compares that all start together.
  wire [SA_W-1:0] sa0 = eval_sa[0+:SA_W];
  wire tok_hit0 = tok_now && (eval_tok_sa_reg == sa0);
  wire [63:0] low0 = tok_hit0 ? eval_tok_pn_reg : base_state[64+:64];
  wire [63:0] next0 = (tok_hit0 && eval_tok_set_next_reg) ? eval_tok_pn_reg : base_state[0+:64];
  wire [63:0] plus0 = eval_plus[0+:64];
  wire [JUDGE_W-1:0] judge0 = judge(
      low0,
      eval_pn[0+:64],
      eval_hi_less[0+:32],
      eval_xpn[0],
      eval_protect[0],
      eval_check[0],
      eval_strict[0],
      eval_icv_ok[0],
      eval_in_err[0],
      eval_late[0]
  );
  wire [63:0] next_floor0 = floor_sub(next0, eval_window[0+:32]);
  wire [63:0] plus_floor0 = floor_sub(plus0, eval_window[0+:32]);
  wire plus_above0 = plus0 > next0;
  wire pick_plus0 = (plus_floor0 >= low0) && (plus_floor0 >= next_floor0);
  wire pick_next0 = !pick_plus0 && (next_floor0 >= low0);
  wire update0 = eval_valid[0] && eval_replay[0] && judge0[0];
  wire [63:0] low0_update = pick_plus0 ? plus_floor0 : pick_next0 ? next_floor0 : low0;
  wire [63:0] next0_update = plus_above0 ? plus0 : next0;

  // The parked token goes over the state of the frame that closes
  wire park_apply = eval_valid[0] && eval_open && (park_valid_here || tok_park_here);
  wire park_low_take = park_apply && merge_low_set;
  wire park_next_take = park_apply && merge_next_set;
  wire park_use_take = park_apply && merge_use_set;
  wire [63:0] post0_low = park_low_take ? merge_low : update0 ? low0_update : low0;
  wire [63:0] post0_next = park_next_take ? merge_next : update0 ? next0_update : next0;
  wire write0 = eval_valid[0] && (eval_replay[0] || park_apply);

  assign lane_outcome[0+:`ORB_OUTCOME_W] = judge0[JUDGE_W-1-:`ORB_OUTCOME_W];
  assign lane_update[0] = update0;

  wire [MAX_SOF-1:0] lane_write;
  wire [MAX_SOF*128-1:0] lane_state;
  assign lane_write[0] = write0;
  assign lane_state[0+:128] = {post0_low, post0_next};

  // Second lane. Its state is one of a few candidates computed in parallel
  // with lane zero (the table, or what lane zero keeps, updates or parks),
  // and every compare it needs is made against every candidate, so lane zero
  // only selects.
  generate
    if (MAX_SOF > 1) begin : gen_lane1
      localparam LOW_CANDS = 5;
      localparam NEXT_CANDS = 4;
      wire [SA_W-1:0] sa1 = eval_sa[SA_W+:SA_W];
      wire tok_hit1 = tok_now && (eval_tok_sa_reg == sa1);
      wire [63:0] direct_low = tok_hit1 ? eval_tok_pn_reg : base_state[128+64+:64];
      wire [63:0] direct_next = (tok_hit1 && eval_tok_set_next_reg) ? eval_tok_pn_reg :
          base_state[128+:64];
      wire same_sa = write0 && (sa1 == sa0);
      wire [63:0] plus1 = eval_plus[64+:64];
      wire [63:0] plus_floor1 = floor_sub(plus1, eval_window[32+:32]);

      // Candidates: direct read, lane zero kept, updated by lowestPN source,
      // and parked
      wire [LOW_CANDS*64-1:0] low_cand = {merge_low, plus_floor0, next_floor0, low0, direct_low};
      wire [LOW_CANDS-1:0] low_sel;
      assign low_sel[0] = !same_sa;
      assign low_sel[1] = same_sa && !park_low_take && !(update0 && (pick_plus0 || pick_next0));
      assign low_sel[2] = same_sa && !park_low_take && update0 && pick_next0;
      assign low_sel[3] = same_sa && !park_low_take && update0 && pick_plus0;
      assign low_sel[4] = same_sa && park_low_take;
      wire [NEXT_CANDS*64-1:0] next_cand = {merge_next, plus0, next0, direct_next};
      wire [NEXT_CANDS-1:0] next_sel;
      assign next_sel[0] = !same_sa;
      assign next_sel[1] = same_sa && !park_next_take && !(update0 && plus_above0);
      assign next_sel[2] = same_sa && !park_next_take && update0 && plus_above0;
      assign next_sel[3] = same_sa && park_next_take;

      // Judge and compare against every candidate
      reg [LOW_CANDS*JUDGE_W-1:0] judge_cand;
      reg [NEXT_CANDS*64-1:0] floor_cand;
      reg [NEXT_CANDS-1:0] plus_above_cand;
      reg [LOW_CANDS-1:0] plus_floor_ge_low;
      reg [NEXT_CANDS-1:0] plus_floor_ge_floor;
      reg [LOW_CANDS*NEXT_CANDS-1:0] floor_ge_low;
      integer low_index;
      integer next_index;
      always @(*) begin
        for (low_index = 0; low_index < LOW_CANDS; low_index = low_index + 1) begin
          judge_cand[low_index*JUDGE_W+:JUDGE_W] = judge(
            low_cand[low_index*64+:64],
            eval_pn[64+:64],
            eval_hi_less[32+:32],
            eval_xpn[1],
            eval_protect[1],
            eval_check[1],
            eval_strict[1],
            eval_icv_ok[1],
            eval_in_err[1],
            eval_late[1]
          );
          plus_floor_ge_low[low_index] = plus_floor1 >= low_cand[low_index*64+:64];
        end
        for (next_index = 0; next_index < NEXT_CANDS; next_index = next_index + 1) begin
          floor_cand[next_index*64+:64] =
              floor_sub(next_cand[next_index*64+:64], eval_window[32+:32]);
          plus_above_cand[next_index] = plus1 > next_cand[next_index*64+:64];
          plus_floor_ge_floor[next_index] = plus_floor1 >= floor_cand[next_index*64+:64];
          for (low_index = 0; low_index < LOW_CANDS; low_index = low_index + 1)
          floor_ge_low[low_index*NEXT_CANDS+next_index] =
              floor_cand[next_index*64+:64] >= low_cand[low_index*64+:64];
        end
      end

      // Select by the candidate that lane zero leaves
      reg [JUDGE_W-1:0] judge1;
      reg [63:0] low1;
      reg [63:0] next1;
      reg [63:0] floor1;
      reg plus_above1;
      reg plus_ge_low1;
      reg plus_ge_floor1;
      reg floor_ge_low1;
      always @(*) begin
        judge1 = {JUDGE_W{1'b0}};
        low1 = 64'd0;
        next1 = 64'd0;
        floor1 = 64'd0;
        plus_above1 = 1'b0;
        plus_ge_low1 = 1'b0;
        plus_ge_floor1 = 1'b0;
        floor_ge_low1 = 1'b0;
        for (low_index = 0; low_index < LOW_CANDS; low_index = low_index + 1) begin
          judge1 = judge1 | ({JUDGE_W{low_sel[low_index]}} &
                             judge_cand[low_index*JUDGE_W+:JUDGE_W]);
          low1 = low1 | ({64{low_sel[low_index]}} & low_cand[low_index*64+:64]);
          plus_ge_low1 = plus_ge_low1 | (low_sel[low_index] && plus_floor_ge_low[low_index]);
          for (next_index = 0; next_index < NEXT_CANDS; next_index = next_index + 1)
          floor_ge_low1 = floor_ge_low1 | (low_sel[low_index] && next_sel[next_index] &&
                                           floor_ge_low[low_index*NEXT_CANDS+next_index]);
        end
        for (next_index = 0; next_index < NEXT_CANDS; next_index = next_index + 1) begin
          next1 = next1 | ({64{next_sel[next_index]}} & next_cand[next_index*64+:64]);
          floor1 = floor1 | ({64{next_sel[next_index]}} & floor_cand[next_index*64+:64]);
          plus_above1 = plus_above1 | (next_sel[next_index] && plus_above_cand[next_index]);
          plus_ge_floor1 = plus_ge_floor1 |
              (next_sel[next_index] && plus_floor_ge_floor[next_index]);
        end
      end

      wire update1 = judge1[0];
      wire pick_plus1 = plus_ge_low1 && plus_ge_floor1;
      wire pick_next1 = !pick_plus1 && floor_ge_low1;
      wire [63:0] post1_low = !update1 ? low1 : pick_plus1 ? plus_floor1 : pick_next1 ? floor1 :
          low1;
      wire [63:0] post1_next = (update1 && plus_above1) ? plus1 : next1;
      assign lane_outcome[`ORB_OUTCOME_W+:`ORB_OUTCOME_W] = judge1[JUDGE_W-1-:`ORB_OUTCOME_W];
      assign lane_update[1] = eval_valid[1] && eval_replay[1] && update1;
      assign lane_write[1] = eval_valid[1] && eval_replay[1];
      assign lane_state[128+:128] = {post1_low, post1_next};
    end
  endgenerate

  // Write-back stage
  always @(posedge clk) begin
    if (rst) begin
      wb_write_reg    <= {MAX_SOF{1'b0}};
      wb_tok_reg      <= 1'b0;
      wb_inval_reg    <= 1'b0;
      wb_park_use_reg <= 1'b0;
    end else if (adv) begin
      wb_write_reg    <= lane_write;
      wb_tok_reg      <= tok_now;
      wb_inval_reg    <= eval_inval_reg;
      wb_park_use_reg <= park_use_take;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      wb_sa_reg <= eval_sa;
      wb_state_reg <= lane_state;
      wb_tok_set_next_reg <= eval_tok_set_next_reg;
      wb_tok_sa_reg <= eval_tok_sa_reg;
      wb_tok_pn_reg <= eval_tok_pn_reg;
    end
  end

  // Set and clear the in-use marks in the same edge as the PN writes of the
  // same token. A parked SA_VALID marks the SA when its frame closes, and an
  // SA_INVAL clears it last, as it is the later of the two.
  always @(posedge clk) begin
    if (rst) begin
      in_use_reg <= {NUM_RXSA{1'b0}};
    end else if (adv) begin
      if (wb_park_use_reg) in_use_reg[wb_sa_reg[IDX_W-1:0]] <= 1'b1;
      if (wb_tok_reg && wb_tok_set_next_reg) in_use_reg[wb_tok_sa_reg[IDX_W-1:0]] <= 1'b1;
      if (wb_inval_reg) in_use_reg[wb_tok_sa_reg[IDX_W-1:0]] <= 1'b0;
    end
  end

  // Park a token for the open frame of its channel, release it after that
  // frame's update
  integer park_chan;
  always @(posedge clk) begin
    if (rst) begin
      park_valid_reg    <= {NUM_CHAN{1'b0}};
      park_low_set_reg  <= {NUM_CHAN{1'b0}};
      park_next_set_reg <= {NUM_CHAN{1'b0}};
      park_use_set_reg  <= {NUM_CHAN{1'b0}};
    end else if (adv) begin
      for (park_chan = 0; park_chan < NUM_CHAN; park_chan = park_chan + 1) begin
        if (eval_valid[0] && eval_open && (eval_chan == park_chan[CHAN_IDX_W-1:0])) begin
          park_valid_reg[park_chan]    <= 1'b0;
          park_low_set_reg[park_chan]  <= 1'b0;
          park_next_set_reg[park_chan] <= 1'b0;
          park_use_set_reg[park_chan]  <= 1'b0;
        end else if (tok_park && (eval_tok_chan == park_chan[CHAN_IDX_W-1:0])) begin
          park_valid_reg[park_chan]    <= 1'b1;
          park_low_set_reg[park_chan]  <= 1'b1;
          park_next_set_reg[park_chan] <= tok_next_set;
          park_use_set_reg[park_chan]  <= park_use_set_reg[park_chan] || eval_tok_set_next_reg;
        end else if (inval_cancel && (eval_tok_chan == park_chan[CHAN_IDX_W-1:0])) begin
          park_use_set_reg[park_chan] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (park_chan = 0; park_chan < NUM_CHAN; park_chan = park_chan + 1) begin
      if (adv && tok_park && (eval_tok_chan == park_chan[CHAN_IDX_W-1:0])) begin
        park_sa_reg[park_chan*SA_W+:SA_W] <= eval_open_sa;
        park_low_reg[park_chan*64+:64]    <= eval_tok_pn_reg;
        park_next_reg[park_chan*64+:64]   <= tok_next;
      end
    end
  end

  assign park_valid     = park_valid_reg;
  assign park_sa        = park_sa_reg;
  assign park_low_set   = park_low_set_reg;
  assign park_low       = park_low_reg;

  // Values in flight for the pre-check
  assign eval_tok_valid = eval_tok_reg;
  assign eval_tok_sa    = eval_tok_sa_reg;
  assign eval_tok_pn    = eval_tok_pn_reg;
  assign wb_tok_valid   = wb_tok_reg;
  assign wb_tok_sa      = wb_tok_sa_reg;
  assign wb_tok_low     = wb_tok_pn_reg;
  assign wb_lane_valid  = wb_write_reg;
  assign wb_lane_sa     = wb_sa_reg;

  genvar read;
  generate
    for (read = 0; read < MAX_SOF; read = read + 1) begin : gen_pre
      assign wb_lane_low[read*64+:64] = wb_state_reg[read*128+64+:64];
    end
  endgenerate

  // Register read, every field from the same cycle
  always @(posedge clk) begin
    sa_rd_in_use    <= in_use_reg[sa_rd_addr[IDX_W-1:0]];
    sa_rd_next_pn   <= reg_next_rd;
    sa_rd_lowest_pn <= reg_low_rd;
  end

endmodule
