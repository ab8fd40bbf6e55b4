// Ingress validator

`include "orb_macsec_defs.vh"

module orb_irx_validator #(
    parameter NUM_SEG   = 8,
    parameter MAX_SOF   = 2,
    parameter NUM_RXSC  = 128,
    parameter NUM_RXSA  = 4 * NUM_RXSC,
    parameter TOK_DEPTH = 64,
    parameter USER_W    = 12 * NUM_SEG + MAX_SOF * (`ORB_DESC_W + 130) + 1
) (
    input  wire                            clk,
    input  wire                            rst,
    output wire                            adv,
    output wire                            adv_next,
    input  wire                            p_valid,
    input  wire [         128*NUM_SEG-1:0] p_data,
    input  wire [             NUM_SEG-1:0] p_sop,
    input  wire [             NUM_SEG-1:0] p_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_empty,
    input  wire [             NUM_SEG-1:0] p_err,
    input  wire [             NUM_SEG-1:0] p_dlast,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_dlast_pos,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] p_desc,
    input  wire [         MAX_SOF*128-1:0] p_icv,
    input  wire [          `ORB_TOK_W-1:0] p_tok,
    output wire                            g_in_valid,
    output wire [         128*NUM_SEG-1:0] g_in_data,
    output wire [             NUM_SEG-1:0] g_in_sop,
    output wire [             NUM_SEG-1:0] g_in_dlast,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] g_in_dlast_pos,
    output wire [ MAX_SOF*`ORB_DESC_W-1:0] g_in_desc,
    output wire [              USER_W-1:0] g_in_user,
    input  wire                            g_out_valid,
    input  wire [         128*NUM_SEG-1:0] g_out_data,
    input  wire [              USER_W-1:0] g_out_user,
    input  wire [             NUM_SEG-1:0] g_out_tag_valid,
    input  wire [         MAX_SOF*128-1:0] g_out_tag,
    output wire                            m_irx_valid,
    input  wire                            m_irx_ready,
    output wire [         128*NUM_SEG-1:0] m_irx_data,
    output wire [             NUM_SEG-1:0] m_irx_sop,
    output wire [             NUM_SEG-1:0] m_irx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_irx_empty,
    output wire [             NUM_SEG-1:0] m_irx_err,
    output reg  [             MAX_SOF-1:0] rec_valid,
    output reg  [  MAX_SOF*`ORB_REC_W-1:0] rec,
    output reg  [             MAX_SOF-1:0] rec_conf,
    output reg  [             MAX_SOF-1:0] ret_valid,
    output reg  [   MAX_SOF*`ORB_SA_W-1:0] ret_sa,
    input  wire [           `ORB_SA_W-1:0] sa_rd_addr,
    output wire [                    63:0] sa_rd_next_pn,
    output wire [                    63:0] sa_rd_lowest_pn
);

  // Sideband carried through the GCM core
  localparam U_SOP = 0;
  localparam U_EOP = U_SOP + NUM_SEG;
  localparam U_EMPTY = U_EOP + NUM_SEG;
  localparam U_ERR = U_EMPTY + `ORB_EMPTY_W * NUM_SEG;
  localparam U_DLAST = U_ERR + NUM_SEG;
  localparam U_POS = U_DLAST + NUM_SEG;
  localparam U_DESC = U_POS + `ORB_EMPTY_W * NUM_SEG;
  localparam U_ICV = U_DESC + MAX_SOF * `ORB_DESC_W;
  localparam U_STRIP = U_ICV + MAX_SOF * 128;
  localparam U_REPLAY = U_STRIP + MAX_SOF;
  localparam U_TOK = U_REPLAY + MAX_SOF;
  localparam SLOTS = MAX_SOF + 1;
  localparam SLOT_W = (SLOTS > 2) ? 2 : 1;
  localparam DW = `ORB_DESC_W;

  // Pre-check and look-up
  wire [MAX_SOF*`ORB_SA_W-1:0] low_rd_sa;
  wire [MAX_SOF*64-1:0] low_rd_data;
  wire park_valid;
  wire [`ORB_SA_W-1:0] park_sa;
  wire park_low_set;
  wire [63:0] park_low;
  wire eval_tok_valid;
  wire [`ORB_SA_W-1:0] eval_tok_sa;
  wire [63:0] eval_tok_pn;
  wire [MAX_SOF-1:0] wb_lane_valid;
  wire [MAX_SOF*`ORB_SA_W-1:0] wb_lane_sa;
  wire [MAX_SOF*64-1:0] wb_lane_low;
  wire wb_tok_valid;
  wire [`ORB_SA_W-1:0] wb_tok_sa;
  wire [63:0] wb_tok_low;
  wire tok_pop;
  wire tok_head_valid;
  wire tok_head_set_next;
  wire [`ORB_SA_W-1:0] tok_head_sa;
  wire [63:0] tok_head_pn;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire tok_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_SEG-1:0] q_sop;
  wire [NUM_SEG-1:0] q_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] q_empty;
  wire [NUM_SEG-1:0] q_err;
  wire [NUM_SEG-1:0] q_dlast;
  wire [MAX_SOF*128-1:0] q_icv;
  wire [MAX_SOF-1:0] q_strip;
  wire [MAX_SOF-1:0] q_replay;
  wire q_tok;

  orb_irx_precheck #(
      .NUM_SEG  (NUM_SEG),
      .MAX_SOF  (MAX_SOF),
      .TOK_DEPTH(TOK_DEPTH)
  ) u_precheck (
      .clk              (clk),
      .rst              (rst),
      .adv              (adv),
      .p_valid          (p_valid),
      .p_data           (p_data),
      .p_sop            (p_sop),
      .p_eop            (p_eop),
      .p_empty          (p_empty),
      .p_err            (p_err),
      .p_dlast          (p_dlast),
      .p_dlast_pos      (p_dlast_pos),
      .p_desc           (p_desc),
      .p_icv            (p_icv),
      .p_tok            (p_tok),
      .low_rd_sa        (low_rd_sa),
      .low_rd_data      (low_rd_data),
      .park_valid       (park_valid),
      .park_sa          (park_sa),
      .park_low_set     (park_low_set),
      .park_low         (park_low),
      .eval_tok_valid   (eval_tok_valid),
      .eval_tok_sa      (eval_tok_sa),
      .eval_tok_pn      (eval_tok_pn),
      .wb_lane_valid    (wb_lane_valid),
      .wb_lane_sa       (wb_lane_sa),
      .wb_lane_low      (wb_lane_low),
      .wb_tok_valid     (wb_tok_valid),
      .wb_tok_sa        (wb_tok_sa),
      .wb_tok_low       (wb_tok_low),
      .tok_pop          (tok_pop),
      .tok_head_valid   (tok_head_valid),
      .tok_head_set_next(tok_head_set_next),
      .tok_head_sa      (tok_head_sa),
      .tok_head_pn      (tok_head_pn),
      .tok_overflow     (tok_overflow),
      .q_valid          (g_in_valid),
      .q_data           (g_in_data),
      .q_sop            (q_sop),
      .q_eop            (q_eop),
      .q_empty          (q_empty),
      .q_err            (q_err),
      .q_dlast          (q_dlast),
      .q_gcm_dlast      (g_in_dlast),
      .q_dlast_pos      (g_in_dlast_pos),
      .q_desc           (g_in_desc),
      .q_icv            (q_icv),
      .q_strip          (q_strip),
      .q_replay         (q_replay),
      .q_tok            (q_tok)
  );

  assign g_in_sop = q_sop;
  assign g_in_user = {
    q_tok,
    q_replay,
    q_strip,
    q_icv,
    g_in_desc,
    g_in_dlast_pos,
    q_dlast,
    q_err,
    q_empty,
    q_eop,
    q_sop
  };

  // Swap an ICV from bus order to block order
  function [127:0] block_order;
    input [127:0] bus;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1)
      block_order[127-8*byte_index-:8] = bus[8*byte_index+:8];
    end
  endfunction

  // Compare every tag of the beat with every ICV before the walk, which then
  // only picks a result by rank
  reg [MAX_SOF*MAX_SOF-1:0] tag_match;
  integer tag_slot;
  integer icv_slot;
  always @(*) begin
    for (tag_slot = 0; tag_slot < MAX_SOF; tag_slot = tag_slot + 1)
    for (icv_slot = 0; icv_slot < MAX_SOF; icv_slot = icv_slot + 1)
    tag_match[tag_slot*MAX_SOF+icv_slot] = g_out_tag[tag_slot*128+:128] ==
        block_order(g_out_user[U_ICV+icv_slot*128+:128]);
  end

  // Register the GCM output
  reg                       a_valid;
  reg                       a_tok;
  reg [    128*NUM_SEG-1:0] a_data;
  reg [          U_ICV-1:0] a_user;
  reg [        MAX_SOF-1:0] a_strip;
  reg [        MAX_SOF-1:0] a_replay;
  reg [        NUM_SEG-1:0] a_tag_valid;
  reg [MAX_SOF*MAX_SOF-1:0] a_tag_match;

  always @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
      a_tok   <= 1'b0;
    end else if (adv) begin
      a_valid <= g_out_valid;
      a_tok   <= g_out_user[U_TOK];
    end
  end

  // Tags and ICVs as they leave the core, observed by the ingress top
  // testbench trace only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MAX_SOF*128-1:0] a_tag;
  reg [MAX_SOF*128-1:0] a_icv;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (adv) begin
      a_tag       <= g_out_tag;
      a_icv       <= g_out_user[U_ICV+:MAX_SOF*128];
      a_data      <= g_out_data;
      a_user      <= g_out_user[U_ICV-1:0];
      a_strip     <= g_out_user[U_STRIP+:MAX_SOF];
      a_replay    <= g_out_user[U_REPLAY+:MAX_SOF];
      a_tag_valid <= g_out_valid ? g_out_tag_valid : {NUM_SEG{1'b0}};
      a_tag_match <= tag_match;
    end
  end

  wire [NUM_SEG-1:0] a_sop = a_valid ? a_user[U_SOP+:NUM_SEG] : {NUM_SEG{1'b0}};
  wire [NUM_SEG-1:0] a_eop = a_valid ? a_user[U_EOP+:NUM_SEG] : {NUM_SEG{1'b0}};
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] a_empty = a_user[U_EMPTY+:`ORB_EMPTY_W*NUM_SEG];
  wire [NUM_SEG-1:0] a_err = a_user[U_ERR+:NUM_SEG];
  wire [NUM_SEG-1:0] a_dlast = a_valid ? a_user[U_DLAST+:NUM_SEG] : {NUM_SEG{1'b0}};
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] a_pos = a_user[U_POS+:`ORB_EMPTY_W*NUM_SEG];
  wire [MAX_SOF*DW-1:0] a_desc = a_user[U_DESC+:MAX_SOF*DW];

  // Frame open at this stage
  reg open_valid_reg;
  reg [DW-1:0] open_desc_reg;
  reg open_strip_reg;
  reg open_replay_reg;
  reg open_icv_ok_reg;
  reg [`ORB_OCTETS_W-1:0] open_octets_reg;
  reg [`ORB_OCTETS_W-1:0] open_count_reg;

  // Position of each segment in its frame, counted from the frame's start
  reg [NUM_SEG*`ORB_OCTETS_W-1:0] seg_rel;
  reg [`ORB_OCTETS_W-1:0] end_rel;
  integer rel_seg;
  integer start_seg;
  always @(*) begin
    for (rel_seg = 0; rel_seg < NUM_SEG; rel_seg = rel_seg + 1) begin
      seg_rel[rel_seg*`ORB_OCTETS_W+:`ORB_OCTETS_W] = open_count_reg + rel_seg[`ORB_OCTETS_W-1:0];
      for (start_seg = 0; start_seg <= rel_seg; start_seg = start_seg + 1)
      if (a_sop[start_seg])
        seg_rel[rel_seg*`ORB_OCTETS_W+:`ORB_OCTETS_W] = rel_seg[`ORB_OCTETS_W-1:0] -
            start_seg[`ORB_OCTETS_W-1:0];
    end
    end_rel = seg_rel[(NUM_SEG-1)*`ORB_OCTETS_W+:`ORB_OCTETS_W] + 1'b1;
  end

  // Walk the segments, attach tags, ICVs and ends to their frames. A frame is
  // checked at its last input segment rather than at dlast, so that an input
  // error on the tail can still stop its replay update.
  reg [SLOTS*DW-1:0] slot_desc;
  reg [SLOTS-1:0] slot_strip;
  reg [SLOTS-1:0] slot_replay;
  reg [SLOTS-1:0] slot_icv_ok;
  reg [SLOTS-1:0] slot_ends;
  reg [SLOTS*`ORB_OCTETS_W-1:0] slot_octets;
  reg [NUM_SEG*SLOT_W-1:0] seg_slot;
  reg [MAX_SOF-1:0] lane_valid;
  reg [MAX_SOF*SLOT_W-1:0] lane_slot;
  reg [MAX_SOF-1:0] lane_in_err;
  reg open_end;
  reg [SLOT_W-1:0] open_end_slot;
  reg [`ORB_OCTETS_W-5:0] rel;
  // Only some descriptor fields are read in each block
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DW-1:0] walk_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ORB_EMPTY_W-1:0] pos;
  integer seg;
  integer slot;
  integer frame;
  integer dlast_rank;
  integer tag_rank;
  integer end_rank;
  always @(*) begin
    slot_desc = {SLOTS * DW{1'b0}};
    slot_strip = {SLOTS{1'b0}};
    slot_replay = {SLOTS{1'b0}};
    slot_icv_ok = {SLOTS{1'b0}};
    slot_ends = {SLOTS{1'b0}};
    slot_octets = {SLOTS * `ORB_OCTETS_W{1'b0}};
    slot_desc[0+:DW] = open_desc_reg;
    slot_strip[0] = open_valid_reg && open_strip_reg;
    slot_replay[0] = open_valid_reg && open_replay_reg;
    slot_icv_ok[0] = open_icv_ok_reg;
    slot_octets[0+:`ORB_OCTETS_W] = open_octets_reg;
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      slot_desc[slot*DW+:DW] = a_desc[(slot-1)*DW+:DW];
      slot_strip[slot]       = a_strip[slot-1];
      slot_replay[slot]      = a_replay[slot-1];
    end

    seg_slot    = {NUM_SEG * SLOT_W{1'b0}};
    lane_valid  = {MAX_SOF{1'b0}};
    lane_slot   = {MAX_SOF * SLOT_W{1'b0}};
    lane_in_err = {MAX_SOF{1'b0}};
    open_end    = open_valid_reg;
    frame       = 0;
    dlast_rank  = 0;
    tag_rank    = 0;
    end_rank    = 0;
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      if (a_sop[seg]) begin
        frame    = (frame < MAX_SOF) ? frame + 1 : frame;
        open_end = 1'b1;
      end
      seg_slot[seg*SLOT_W+:SLOT_W] = frame[SLOT_W-1:0];
      walk_desc = slot_desc[frame*DW+:DW];
      pos = a_pos[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W];
      rel = seg_rel[seg*`ORB_OCTETS_W+:`ORB_OCTETS_W-4];

      if (a_dlast[seg]) begin
        slot_icv_ok[frame] = a_tag_valid[seg] &&
            a_tag_match[((tag_rank<MAX_SOF)?tag_rank : 0)*MAX_SOF+((dlast_rank<MAX_SOF)?dlast_rank : 0)];
        slot_octets[frame*`ORB_OCTETS_W+:`ORB_OCTETS_W] =
            {rel[`ORB_OCTETS_W-5:0], 4'd0} + {{(`ORB_OCTETS_W - 4) {1'b0}}, pos} -
            (walk_desc[`ORB_D_TAG_LONG] ? 14'd27 : 14'd19);
        dlast_rank = dlast_rank + 1;
      end
      if (a_tag_valid[seg]) tag_rank = tag_rank + 1;

      if (a_eop[seg]) begin
        slot_ends[frame] = 1'b1;
        if (!slot_strip[frame])
          slot_octets[frame*`ORB_OCTETS_W+:`ORB_OCTETS_W] =
              {rel[`ORB_OCTETS_W-5:0], 4'd0} + 14'd4 -
              {{(`ORB_OCTETS_W - 4) {1'b0}}, a_empty[seg*`ORB_EMPTY_W+:`ORB_EMPTY_W]};
        if (end_rank < MAX_SOF) begin
          lane_valid[end_rank] = 1'b1;
          lane_slot[end_rank*SLOT_W+:SLOT_W] = frame[SLOT_W-1:0];
          lane_in_err[end_rank] = a_err[seg] || walk_desc[`ORB_D_IN_ERR];
        end
        end_rank = end_rank + 1;
        open_end = 1'b0;
      end
    end
    open_end_slot = frame[SLOT_W-1:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      open_valid_reg <= 1'b0;
    end else if (adv && a_valid) begin
      open_valid_reg <= open_end;
    end
  end

  always @(posedge clk) begin
    if (adv && a_valid) begin
      open_desc_reg   <= slot_desc[open_end_slot*DW+:DW];
      open_strip_reg  <= slot_strip[open_end_slot];
      open_replay_reg <= slot_replay[open_end_slot];
      open_icv_ok_reg <= slot_icv_ok[open_end_slot];
      open_octets_reg <= slot_octets[open_end_slot*`ORB_OCTETS_W+:`ORB_OCTETS_W];
      open_count_reg  <= end_rel;
    end
  end

  // Per-lane fields for the final stage
  reg [MAX_SOF*DW-1:0] lane_desc;
  reg [MAX_SOF-1:0] lane_open;
  reg [MAX_SOF-1:0] lane_replay;
  reg [MAX_SOF-1:0] lane_icv_ok;
  reg [MAX_SOF*`ORB_OCTETS_W-1:0] lane_octets;
  reg [SLOT_W-1:0] lane_frame;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin
      lane_frame = lane_slot[lane*SLOT_W+:SLOT_W];
      lane_desc[lane*DW+:DW] = slot_desc[lane_frame*DW+:DW];
      lane_open[lane] = (lane_frame == {SLOT_W{1'b0}});
      lane_replay[lane] = slot_replay[lane_frame];
      lane_icv_ok[lane] = slot_icv_ok[lane_frame];
      lane_octets[lane*`ORB_OCTETS_W+:`ORB_OCTETS_W] =
          slot_octets[lane_frame*`ORB_OCTETS_W+:`ORB_OCTETS_W];
    end
  end

  // Final stage registers
  reg                                 b_valid;
  reg                                 b_tok;
  reg                                 b_open_replay;
  reg     [            `ORB_SA_W-1:0] b_open_sa;
  reg     [              MAX_SOF-1:0] b_lane_valid;
  reg     [              MAX_SOF-1:0] b_lane_open;
  reg     [              MAX_SOF-1:0] b_lane_replay;
  reg     [              MAX_SOF-1:0] b_lane_icv_ok;
  reg     [              MAX_SOF-1:0] b_lane_in_err;
  reg     [       MAX_SOF*SLOT_W-1:0] b_lane_slot;
  reg     [           MAX_SOF*DW-1:0] b_lane_desc;
  reg     [MAX_SOF*`ORB_OCTETS_W-1:0] b_lane_octets;
  reg     [          128*NUM_SEG-1:0] b_data;
  reg     [              NUM_SEG-1:0] b_sop;
  reg     [              NUM_SEG-1:0] b_eop;
  reg     [ `ORB_EMPTY_W*NUM_SEG-1:0] b_empty;
  reg     [              NUM_SEG-1:0] b_dlast;
  reg     [ `ORB_EMPTY_W*NUM_SEG-1:0] b_pos;
  reg     [       NUM_SEG*SLOT_W-1:0] b_seg_slot;
  reg     [                SLOTS-1:0] b_slot_strip;
  reg     [                SLOTS-1:0] b_slot_long;
  reg     [                SLOTS-1:0] b_slot_ends;
  reg                                 b_open_strip;
  reg                                 b_closes_open;

  reg     [                SLOTS-1:0] slot_long;
  wire    [            `ORB_SA_W-1:0] open_sa = open_desc_reg[`ORB_D_SA];
  integer                             long_slot;
  always @(*) begin
    for (long_slot = 0; long_slot < SLOTS; long_slot = long_slot + 1)
    slot_long[long_slot] = slot_desc[long_slot*DW+`ORB_D_TAG_LONG];
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid      <= 1'b0;
      b_tok        <= 1'b0;
      b_lane_valid <= {MAX_SOF{1'b0}};
    end else if (adv) begin
      b_valid      <= a_valid;
      b_tok        <= a_tok;
      b_lane_valid <= lane_valid;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      b_open_replay <= open_valid_reg && open_replay_reg;
      b_open_sa <= open_sa;
      b_lane_open <= lane_open;
      b_lane_replay <= lane_replay;
      b_lane_icv_ok <= lane_icv_ok;
      b_lane_in_err <= lane_in_err;
      b_lane_slot <= lane_slot;
      b_lane_desc <= lane_desc;
      b_lane_octets <= lane_octets;
      b_data <= a_data;
      b_sop <= a_sop;
      b_eop <= a_eop;
      b_empty <= a_empty;
      b_dlast <= a_dlast;
      b_pos <= a_pos;
      b_seg_slot <= seg_slot;
      b_slot_strip <= slot_strip;
      b_slot_long <= slot_long;
      b_slot_ends <= slot_ends;
      b_open_strip  <= a_valid ? (open_end && slot_strip[open_end_slot]) :
          (open_valid_reg && open_strip_reg);
      b_closes_open <= open_valid_reg && slot_ends[0];
    end
  end

  // Replay check and update
  reg [MAX_SOF-1:0] r_xpn;
  reg [MAX_SOF-1:0] r_protect;
  reg [MAX_SOF-1:0] r_check;
  reg [MAX_SOF-1:0] r_strict;
  reg [MAX_SOF-1:0] r_late;
  reg [MAX_SOF*`ORB_SA_W-1:0] r_sa;
  reg [MAX_SOF*64-1:0] r_pn;
  reg [MAX_SOF*32-1:0] r_window;
  // Only some descriptor fields are read in each block
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DW-1:0] r_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  integer r_lane;
  always @(*) begin
    for (r_lane = 0; r_lane < MAX_SOF; r_lane = r_lane + 1) begin
      r_desc = b_lane_desc[r_lane*DW+:DW];
      r_xpn[r_lane] = r_desc[`ORB_D_SUITE] >= `ORB_SUITE_XPN128;
      r_protect[r_lane] = r_desc[`ORB_D_REPLAY];
      r_check[r_lane] = (r_desc[`ORB_D_VALIDATE] != `ORB_VAL_DISABLED) || r_desc[`ORB_D_CHANGED];
      r_strict[r_lane] = (r_desc[`ORB_D_VALIDATE] == `ORB_VAL_STRICT) || r_desc[`ORB_D_CHANGED];
      r_late[r_lane] = r_desc[`ORB_D_OUTCOME] == `ORB_IRX_LATE;
      r_sa[r_lane*`ORB_SA_W+:`ORB_SA_W] = r_desc[`ORB_D_SA];
      r_pn[r_lane*64+:64] = r_desc[`ORB_D_PN];
      r_window[r_lane*32+:32] = r_desc[`ORB_D_WINDOW];
    end
  end

  wire [MAX_SOF*`ORB_OUTCOME_W-1:0] replay_outcome;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_SOF-1:0] replay_update;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tok_pop = adv && b_tok;

  orb_irx_replay #(
      .NUM_RXSA(NUM_RXSA),
      .MAX_SOF (MAX_SOF)
  ) u_replay (
      .clk            (clk),
      .rst            (rst),
      .adv            (adv),
      .tok_valid      (b_tok && tok_head_valid),
      .tok_set_next   (tok_head_set_next),
      .tok_sa         (tok_head_sa),
      .tok_pn         (tok_head_pn),
      .open_replay    (b_open_replay),
      .open_sa        (b_open_sa),
      .lane_valid     (b_lane_valid),
      .lane_open      (b_lane_open),
      .lane_replay    (b_lane_replay),
      .lane_late      (r_late),
      .lane_xpn       (r_xpn),
      .lane_protect   (r_protect),
      .lane_check     (r_check),
      .lane_strict    (r_strict),
      .lane_icv_ok    (b_lane_icv_ok),
      .lane_in_err    (b_lane_in_err),
      .lane_sa        (r_sa),
      .lane_pn        (r_pn),
      .lane_window    (r_window),
      .lane_outcome   (replay_outcome),
      .lane_update    (replay_update),
      .pre_sa         (low_rd_sa),
      .pre_low        (low_rd_data),
      .park_valid     (park_valid),
      .park_sa        (park_sa),
      .park_low_set   (park_low_set),
      .park_low       (park_low),
      .eval_tok_valid (eval_tok_valid),
      .eval_tok_sa    (eval_tok_sa),
      .eval_tok_pn    (eval_tok_pn),
      .wb_lane_valid  (wb_lane_valid),
      .wb_lane_sa     (wb_lane_sa),
      .wb_lane_low    (wb_lane_low),
      .wb_tok_valid   (wb_tok_valid),
      .wb_tok_sa      (wb_tok_sa),
      .wb_tok_low     (wb_tok_low),
      .sa_rd_addr     (sa_rd_addr),
      .sa_rd_next_pn  (sa_rd_next_pn),
      .sa_rd_lowest_pn(sa_rd_lowest_pn)
  );

  // Frames wait one cycle for the replay evaluate stage
  reg                             e_valid;
  reg [              MAX_SOF-1:0] e_lane_valid;
  reg [              MAX_SOF-1:0] e_lane_replay;
  reg [              MAX_SOF-1:0] e_lane_in_err;
  reg [       MAX_SOF*SLOT_W-1:0] e_lane_slot;
  reg [           MAX_SOF*DW-1:0] e_lane_desc;
  reg [MAX_SOF*`ORB_OCTETS_W-1:0] e_lane_octets;
  reg [          128*NUM_SEG-1:0] e_data;
  reg [              NUM_SEG-1:0] e_sop;
  reg [              NUM_SEG-1:0] e_eop;
  reg [ `ORB_EMPTY_W*NUM_SEG-1:0] e_empty;
  reg [              NUM_SEG-1:0] e_dlast;
  reg [ `ORB_EMPTY_W*NUM_SEG-1:0] e_pos;
  reg [       NUM_SEG*SLOT_W-1:0] e_seg_slot;
  reg [                SLOTS-1:0] e_slot_strip;
  reg [                SLOTS-1:0] e_slot_long;
  reg [                SLOTS-1:0] e_slot_ends;
  reg                             e_open_strip;
  reg                             e_closes_open;

  always @(posedge clk) begin
    if (rst) begin
      e_valid      <= 1'b0;
      e_lane_valid <= {MAX_SOF{1'b0}};
    end else if (adv) begin
      e_valid      <= b_valid;
      e_lane_valid <= b_lane_valid;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      e_lane_replay <= b_lane_replay;
      e_lane_in_err <= b_lane_in_err;
      e_lane_slot   <= b_lane_slot;
      e_lane_desc   <= b_lane_desc;
      e_lane_octets <= b_lane_octets;
      e_data        <= b_data;
      e_sop         <= b_sop;
      e_eop         <= b_eop;
      e_empty       <= b_empty;
      e_dlast       <= b_dlast;
      e_pos         <= b_pos;
      e_seg_slot    <= b_seg_slot;
      e_slot_strip  <= b_slot_strip;
      e_slot_long   <= b_slot_long;
      e_slot_ends   <= b_slot_ends;
      e_open_strip  <= b_open_strip;
      e_closes_open <= b_closes_open;
    end
  end

  // Final outcome and verdict per frame
  reg [MAX_SOF*`ORB_OUTCOME_W-1:0] lane_outcome;
  reg [MAX_SOF-1:0] lane_err;
  reg [SLOTS-1:0] slot_err;
  reg [`ORB_OUTCOME_W-1:0] outcome;
  integer v_lane;
  always @(*) begin
    slot_err = {SLOTS{1'b0}};
    for (v_lane = 0; v_lane < MAX_SOF; v_lane = v_lane + 1) begin
      outcome = e_lane_replay[v_lane] ?
          replay_outcome[v_lane*`ORB_OUTCOME_W+:`ORB_OUTCOME_W] :
          e_lane_desc[v_lane*DW+`ORB_OUTCOME_W-1-:`ORB_OUTCOME_W];
      lane_err[v_lane] = e_lane_in_err[v_lane] ||
          (outcome == `ORB_IRX_LATE) || (outcome == `ORB_IRX_NOT_VALID) ||
          (outcome == `ORB_IRX_NO_TAG) || (outcome == `ORB_IRX_BAD_TAG) ||
          (outcome == `ORB_IRX_NO_SCI) || (outcome == `ORB_IRX_NOT_USING_SA);
      lane_outcome[v_lane*`ORB_OUTCOME_W+:`ORB_OUTCOME_W] =
          e_lane_in_err[v_lane] ? `ORB_IRX_IN_ERR : outcome;
      if (e_lane_valid[v_lane]) slot_err[e_lane_slot[v_lane*SLOT_W+:SLOT_W]] = lane_err[v_lane];
    end
  end

  // Spread frame verdicts over their segments
  reg [NUM_SEG-1:0] seg_strip;
  reg [NUM_SEG-1:0] seg_long;
  reg [NUM_SEG-1:0] seg_ends;
  reg [NUM_SEG-1:0] seg_err;
  reg [ SLOT_W-1:0] seg_frame;
  always @(*) begin
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      seg_frame      = e_seg_slot[seg*SLOT_W+:SLOT_W];
      seg_strip[seg] = e_slot_strip[seg_frame];
      seg_long[seg]  = e_slot_long[seg_frame];
      seg_ends[seg]  = e_slot_ends[seg_frame];
      seg_err[seg]   = slot_err[seg_frame];
    end
  end

  // Records and slot retirement
  reg [MAX_SOF*`ORB_REC_W-1:0] record;
  reg [MAX_SOF-1:0] record_conf;
  reg [MAX_SOF-1:0] retire;
  reg [MAX_SOF*`ORB_SA_W-1:0] retire_sa;
  // Only some descriptor fields are read in each block
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DW-1:0] rec_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`ORB_REC_W-1:0] rec_word;
  integer rec_lane;
  always @(*) begin
    record = {MAX_SOF * `ORB_REC_W{1'b0}};
    for (rec_lane = 0; rec_lane < MAX_SOF; rec_lane = rec_lane + 1) begin
      rec_desc = e_lane_desc[rec_lane*DW+:DW];
      rec_word = {`ORB_REC_W{1'b0}};
      rec_word[`ORB_REC_OUTCOME] = lane_outcome[rec_lane*`ORB_OUTCOME_W+:`ORB_OUTCOME_W];
      rec_word[`ORB_REC_SECY] = rec_desc[`ORB_D_SECY];
      rec_word[`ORB_REC_SC] = rec_desc[`ORB_D_SC];
      rec_word[`ORB_REC_SA] = rec_desc[`ORB_D_SA];
      rec_word[`ORB_REC_OCTETS] = e_lane_octets[rec_lane*`ORB_OCTETS_W+:`ORB_OCTETS_W];
      record[rec_lane*`ORB_REC_W+:`ORB_REC_W] = rec_word;
      record_conf[rec_lane] = rec_desc[`ORB_D_CONF];
      retire[rec_lane] = e_lane_valid[rec_lane] && rec_desc[`ORB_D_GCM_EN];
      retire_sa[rec_lane*`ORB_SA_W+:`ORB_SA_W] = rec_desc[`ORB_D_SA];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rec_valid <= {MAX_SOF{1'b0}};
      ret_valid <= {MAX_SOF{1'b0}};
    end else begin
      rec_valid <= adv ? e_lane_valid : {MAX_SOF{1'b0}};
      ret_valid <= adv ? retire : {MAX_SOF{1'b0}};
    end
  end

  always @(posedge clk) begin
    rec      <= record;
    rec_conf <= record_conf;
    ret_sa   <= retire_sa;
  end

  // Strip stage input
  reg                            c_valid;
  reg [         128*NUM_SEG-1:0] c_data;
  reg [             NUM_SEG-1:0] c_sop;
  reg [             NUM_SEG-1:0] c_eop;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] c_empty;
  reg [             NUM_SEG-1:0] c_dlast;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] c_pos;
  reg [             NUM_SEG-1:0] c_strip;
  reg [             NUM_SEG-1:0] c_long;
  reg [             NUM_SEG-1:0] c_ends;
  reg [             NUM_SEG-1:0] c_err;
  reg                            c_open_strip;
  reg                            c_res_valid;
  reg                            c_res_err;

  always @(posedge clk) begin
    if (rst) begin
      c_valid <= 1'b0;
    end else if (adv) begin
      c_valid <= e_valid;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      c_data       <= e_data;
      c_sop        <= e_sop;
      c_eop        <= e_eop;
      c_empty      <= e_empty;
      c_dlast      <= e_dlast;
      c_pos        <= e_pos;
      c_strip      <= seg_strip;
      c_long       <= seg_long;
      c_ends       <= seg_ends;
      c_err        <= seg_err;
      c_open_strip <= e_open_strip;
      c_res_valid  <= e_valid && e_closes_open && e_slot_strip[0];
      c_res_err    <= slot_err[0];
    end
  end

  wire strip_valid;
  wire [128*NUM_SEG-1:0] strip_data;
  wire [NUM_SEG-1:0] strip_sop;
  wire [NUM_SEG-1:0] strip_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] strip_empty;
  wire [NUM_SEG-1:0] strip_err;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire strip_overflow;
  wire outbuf_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  orb_irx_strip #(
      .NUM_SEG(NUM_SEG)
  ) u_strip (
      .clk          (clk),
      .rst          (rst),
      .adv          (adv),
      .in_valid     (c_valid),
      .in_data      (c_data),
      .in_sop       (c_sop),
      .in_eop       (c_eop),
      .in_empty     (c_empty),
      .in_dlast     (c_dlast),
      .in_dlast_pos (c_pos),
      .in_strip     (c_strip),
      .in_long      (c_long),
      .in_ends      (c_ends),
      .in_frame_err (c_err),
      .in_open_strip(c_open_strip),
      .in_res_valid (c_res_valid),
      .in_res_err   (c_res_err),
      .out_valid    (strip_valid),
      .out_data     (strip_data),
      .out_sop      (strip_sop),
      .out_eop      (strip_eop),
      .out_empty    (strip_empty),
      .out_err      (strip_err),
      .overflow     (strip_overflow)
  );

  orb_irx_outbuf #(
      .NUM_SEG(NUM_SEG)
  ) u_outbuf (
      .clk     (clk),
      .rst     (rst),
      .adv     (adv),
      .adv_next(adv_next),
      .in_valid(strip_valid),
      .in_data (strip_data),
      .in_sop  (strip_sop),
      .in_eop  (strip_eop),
      .in_empty(strip_empty),
      .in_err  (strip_err),
      .m_valid (m_irx_valid),
      .m_ready (m_irx_ready),
      .m_data  (m_irx_data),
      .m_sop   (m_irx_sop),
      .m_eop   (m_irx_eop),
      .m_empty (m_irx_empty),
      .m_err   (m_irx_err),
      .overflow(outbuf_overflow)
  );

endmodule
