// Ingress front skid buffer

`include "orb_macsec_defs.vh"

module orb_irx_front_buf #(
    parameter NUM_SEG = `ORB_L_NUM_SEG,
    parameter MAX_SOF = `ORB_L_MAX_SOF
) (
    input wire clk,
    input wire rst,
    input wire adv,

    output wire front_adv_next,

    input wire                            f_valid,
    input wire [  `ORB_SEG_W*NUM_SEG-1:0] f_data,
    input wire [             NUM_SEG-1:0] f_sop,
    input wire [             NUM_SEG-1:0] f_eop,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] f_empty,
    input wire [             NUM_SEG-1:0] f_err,
    input wire [             NUM_SEG-1:0] f_dlast,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] f_dlast_pos,
    input wire [ `ORB_DESC_W*MAX_SOF-1:0] f_desc,
    input wire [  `ORB_SEG_W*MAX_SOF-1:0] f_icv,
    input wire [          `ORB_TOK_W-1:0] f_tok,
    input wire [         `ORB_CHAN_W-1:0] f_chan,
    input wire [          `ORB_SEG_W-1:0] f_next,
    input wire                            f_next_valid,
    input wire                            f_next_dlast,
    input wire [        `ORB_EMPTY_W-1:0] f_next_dlast_pos,
    input wire                            f_next_end,
    input wire                            f_next_bad,
    input wire                            f_next_err,
    input wire [             NUM_SEG-1:0] f_skip,
    input wire [             NUM_SEG-1:0] f_end_bad,

    output wire                            p_valid,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] p_data,
    output wire [             NUM_SEG-1:0] p_sop,
    output wire [             NUM_SEG-1:0] p_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_empty,
    output wire [             NUM_SEG-1:0] p_err,
    output wire [             NUM_SEG-1:0] p_dlast,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_dlast_pos,
    output wire [ `ORB_DESC_W*MAX_SOF-1:0] p_desc,
    output wire [  `ORB_SEG_W*MAX_SOF-1:0] p_icv,
    output wire [          `ORB_TOK_W-1:0] p_tok,
    output wire [         `ORB_CHAN_W-1:0] p_chan,
    output wire [          `ORB_SEG_W-1:0] p_next,
    output wire                            p_next_valid,
    output wire                            p_next_dlast,
    output wire [        `ORB_EMPTY_W-1:0] p_next_dlast_pos,
    output wire                            p_next_end,
    output wire                            p_next_bad,
    output wire                            p_next_err,
    output wire [             NUM_SEG-1:0] p_skip,
    output wire [             NUM_SEG-1:0] p_end_bad
);

  localparam SEG_W = `ORB_SEG_W;
  localparam EMPTY_W = `ORB_EMPTY_W;
  localparam TOK_W = `ORB_TOK_W;

  // Entry layout
  localparam E_DATA = 0;
  localparam E_SOP = E_DATA + SEG_W * NUM_SEG;
  localparam E_EOP = E_SOP + NUM_SEG;
  localparam E_EMPTY = E_EOP + NUM_SEG;
  localparam E_ERR = E_EMPTY + EMPTY_W * NUM_SEG;
  localparam E_DLAST = E_ERR + NUM_SEG;
  localparam E_DPOS = E_DLAST + NUM_SEG;
  localparam E_DESC = E_DPOS + EMPTY_W * NUM_SEG;
  localparam E_ICV = E_DESC + `ORB_DESC_W * MAX_SOF;
  localparam E_TOK = E_ICV + SEG_W * MAX_SOF;
  localparam E_CHAN = E_TOK + TOK_W;
  localparam E_VALID = E_CHAN + `ORB_CHAN_W;
  localparam E_NEXT = E_VALID + 1;
  localparam E_NVALID = E_NEXT + SEG_W;
  localparam E_NDLAST = E_NVALID + 1;
  localparam E_NPOS = E_NDLAST + 1;
  localparam E_NEND = E_NPOS + EMPTY_W;
  localparam E_NBAD = E_NEND + 1;
  localparam E_NERR = E_NBAD + 1;
  localparam E_SKIP = E_NERR + 1;
  localparam E_EBAD = E_SKIP + NUM_SEG;
  localparam ENTRY_W = E_EBAD + NUM_SEG;

  // Front enable copy and the parser output it produced
  reg front_adv_reg;
  reg fresh_reg;

  // Two entries, written at the write pointer
  reg [ENTRY_W-1:0] entry0_reg;
  reg [ENTRY_W-1:0] entry1_reg;
  reg wr_ptr_reg;
  reg rd_ptr_reg;
  reg [1:0] count_reg;

  wire [ENTRY_W-1:0] incoming = {
    f_end_bad,
    f_skip,
    f_next_err,
    f_next_bad,
    f_next_end,
    f_next_dlast_pos,
    f_next_dlast,
    f_next_valid,
    f_next,
    f_valid,
    f_chan,
    f_tok,
    f_icv,
    f_desc,
    f_dlast_pos,
    f_dlast,
    f_err,
    f_empty,
    f_eop,
    f_sop,
    f_data
  };

  // A parser beat or token is new in the cycle after the front advanced
  wire fresh = fresh_reg && (f_valid || f_tok[`ORB_T_VALID]);
  wire stored = (count_reg != 2'd0);
  wire pop = adv && stored;
  wire push = fresh && (stored || !adv);
  wire [1:0] count_next = count_reg + {1'b0, push} - {1'b0, pop};

  // Hold the front while the two entries could fill. An advance now gives a
  // beat next cycle and one more comes from the enable being decided.
  assign front_adv_next = (count_next == 2'd0) || (count_next == 2'd1 && !front_adv_reg);

  always @(posedge clk) begin
    if (rst) begin
      front_adv_reg <= 1'b0;
      fresh_reg <= 1'b0;
      wr_ptr_reg <= 1'b0;
      rd_ptr_reg <= 1'b0;
      count_reg <= 2'd0;
    end else begin
      front_adv_reg <= front_adv_next;
      fresh_reg <= front_adv_reg;
      if (push) wr_ptr_reg <= !wr_ptr_reg;
      if (pop) rd_ptr_reg <= !rd_ptr_reg;
      count_reg <= count_next;
    end
  end

  // Write every new beat, and keep it only when the validator does not take it
  always @(posedge clk) begin
    if (fresh && !wr_ptr_reg) entry0_reg <= incoming;
    if (fresh && wr_ptr_reg) entry1_reg <= incoming;
  end

  // Present the oldest entry, else the new beat, else a bubble
  wire [ENTRY_W-1:0] head = rd_ptr_reg ? entry1_reg : entry0_reg;
  wire [ENTRY_W-1:0] shown = stored ? head : incoming;
  wire shown_live = stored || fresh;

  assign p_valid = shown_live && shown[E_VALID];
  assign p_data = shown[E_DATA+:SEG_W*NUM_SEG];
  assign p_sop = shown_live ? shown[E_SOP+:NUM_SEG] : {NUM_SEG{1'b0}};
  assign p_eop = shown_live ? shown[E_EOP+:NUM_SEG] : {NUM_SEG{1'b0}};
  assign p_empty = shown[E_EMPTY+:EMPTY_W*NUM_SEG];
  assign p_err = shown_live ? shown[E_ERR+:NUM_SEG] : {NUM_SEG{1'b0}};
  assign p_dlast = shown_live ? shown[E_DLAST+:NUM_SEG] : {NUM_SEG{1'b0}};
  assign p_dlast_pos = shown[E_DPOS+:EMPTY_W*NUM_SEG];
  assign p_desc = shown[E_DESC+:`ORB_DESC_W*MAX_SOF];
  assign p_icv = shown[E_ICV+:SEG_W*MAX_SOF];
  assign p_tok = shown_live ? shown[E_TOK+:TOK_W] : {TOK_W{1'b0}};
  assign p_chan = shown[E_CHAN+:`ORB_CHAN_W];
  assign p_next = shown[E_NEXT+:SEG_W];
  assign p_next_valid = shown_live && shown[E_NVALID];
  assign p_next_dlast = shown_live && shown[E_NDLAST];
  assign p_next_dlast_pos = shown[E_NPOS+:EMPTY_W];
  assign p_next_end = shown_live && shown[E_NEND];
  assign p_next_bad = shown_live && shown[E_NBAD];
  assign p_next_err = shown_live && shown[E_NERR];
  assign p_skip = shown_live ? shown[E_SKIP+:NUM_SEG] : {NUM_SEG{1'b0}};
  assign p_end_bad = shown_live ? shown[E_EBAD+:NUM_SEG] : {NUM_SEG{1'b0}};

endmodule
