// Ingress validator

`include "orb_macsec_defs.vh"

module orb_irx_validator #(
    parameter NUM_SEG   = 8,
    parameter MAX_SOF   = 2,
    parameter NUM_RXSC  = 128,
    parameter NUM_RXSA  = 4 * NUM_RXSC,
    parameter TOK_DEPTH = 64,
    parameter USER_W    = 13 * NUM_SEG + MAX_SOF * (`ORB_DESC_W + 130) + 10,
    parameter NUM_CHAN  = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            chan_en,
    output wire                            adv,
    output wire                            adv_next_early,
    input  wire                            p_valid,
    input  wire [         `ORB_CHAN_W-1:0] p_chan,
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
    input  wire [                   127:0] p_next,
    input  wire                            p_next_valid,
    input  wire                            p_next_dlast,
    input  wire [        `ORB_EMPTY_W-1:0] p_next_dlast_pos,
    input  wire                            p_next_end,
    input  wire                            p_next_bad,
    input  wire                            p_next_err,
    input  wire [             NUM_SEG-1:0] p_skip,
    input  wire [             NUM_SEG-1:0] p_end_bad,
    output wire                            g_in_valid,
    output wire [         `ORB_CHAN_W-1:0] g_in_chan,
    output wire [         128*NUM_SEG-1:0] g_in_data,
    output wire [             NUM_SEG-1:0] g_in_sop,
    output wire [             NUM_SEG-1:0] g_in_dlast,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] g_in_dlast_pos,
    output wire [ MAX_SOF*`ORB_DESC_W-1:0] g_in_desc,
    output wire [              USER_W-1:0] g_in_user,
    output wire [                   127:0] g_in_next,
    output wire                            g_in_next_dlast,
    output wire [        `ORB_EMPTY_W-1:0] g_in_next_dlast_pos,
    output wire                            g_in_next_end,
    input  wire                            g_out_valid,
    input  wire [         `ORB_CHAN_W-1:0] g_out_chan,
    input  wire [         128*NUM_SEG-1:0] g_out_data,
    input  wire [              USER_W-1:0] g_out_user,
    input  wire [             NUM_SEG-1:0] g_out_tag_valid,
    input  wire [         MAX_SOF*128-1:0] g_out_tag,
    input  wire                            g_out_next_tag_valid,
    input  wire [                   127:0] g_out_next,
    output wire                            m_irx_valid,
    input  wire                            m_irx_ready,
    output wire [         `ORB_CHAN_W-1:0] m_irx_chan,
    output wire [         128*NUM_SEG-1:0] m_irx_data,
    output wire [             NUM_SEG-1:0] m_irx_sop,
    output wire [             NUM_SEG-1:0] m_irx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_irx_empty,
    output wire [             NUM_SEG-1:0] m_irx_err,
    output wire [             MAX_SOF-1:0] rec_valid,
    output wire [  MAX_SOF*`ORB_REC_W-1:0] rec,
    output wire [             MAX_SOF-1:0] rec_conf,
    output wire [             MAX_SOF-1:0] ret_valid,
    output wire [   MAX_SOF*`ORB_SA_W-1:0] ret_sa,
    input  wire [           `ORB_SA_W-1:0] sa_rd_addr,
    output wire                            sa_rd_in_use,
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
  localparam U_NVALID = U_TOK + 1;
  localparam U_NDLAST = U_NVALID + 1;
  localparam U_NPOS = U_NDLAST + 1;
  localparam U_NEND = U_NPOS + `ORB_EMPTY_W;
  localparam U_NBAD = U_NEND + 1;
  localparam U_NERR = U_NBAD + 1;
  localparam U_EBAD = U_NERR + 1;
  localparam SLOTS = MAX_SOF + 1;
  localparam SLOT_W = (SLOTS > 2) ? 2 : 1;
  localparam DW = `ORB_DESC_W;

  // Pre-check and look-up
  wire [MAX_SOF*`ORB_SA_W-1:0] low_rd_sa;
  wire [MAX_SOF*64-1:0] low_rd_data;
  wire [NUM_CHAN-1:0] park_valid;
  wire [NUM_CHAN*`ORB_SA_W-1:0] park_sa;
  wire [NUM_CHAN-1:0] park_low_set;
  wire [NUM_CHAN*64-1:0] park_low;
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
  wire tok_head_inval;
  wire [`ORB_SA_W-1:0] tok_head_sa;
  wire [63:0] tok_head_pn;
  wire [`ORB_CHAN_W-1:0] tok_head_chan;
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
  wire q_next_valid;
  wire q_next_dlast;
  wire q_next_end;
  wire q_next_bad;
  wire q_next_err;
  wire [NUM_SEG-1:0] q_end_bad;

  orb_irx_precheck #(
      .NUM_SEG  (NUM_SEG),
      .MAX_SOF  (MAX_SOF),
      .TOK_DEPTH(TOK_DEPTH),
      .NUM_CHAN (NUM_CHAN)
  ) u_precheck (
      .clk              (clk),
      .rst              (rst),
      .adv              (adv),
      .chan_en          (chan_en),
      .p_valid          (p_valid),
      .p_chan           (p_chan),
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
      .p_next           (p_next),
      .p_next_valid     (p_next_valid),
      .p_next_dlast     (p_next_dlast),
      .p_next_dlast_pos (p_next_dlast_pos),
      .p_next_end       (p_next_end),
      .p_next_bad       (p_next_bad),
      .p_next_err       (p_next_err),
      .p_skip           (p_skip),
      .p_end_bad        (p_end_bad),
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
      .tok_head_inval   (tok_head_inval),
      .tok_head_sa      (tok_head_sa),
      .tok_head_pn      (tok_head_pn),
      .tok_head_chan    (tok_head_chan),
      .tok_overflow     (tok_overflow),
      .q_valid          (g_in_valid),
      .q_chan           (g_in_chan),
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
      .q_tok            (q_tok),
      .q_next           (g_in_next),
      .q_next_valid     (q_next_valid),
      .q_next_dlast     (q_next_dlast),
      .q_gcm_next_dlast (g_in_next_dlast),
      .q_next_dlast_pos (g_in_next_dlast_pos),
      .q_next_end       (q_next_end),
      .q_gcm_next_end   (g_in_next_end),
      .q_next_bad       (q_next_bad),
      .q_next_err       (q_next_err),
      .q_end_bad        (q_end_bad)
  );

  assign g_in_sop = q_sop;
  assign g_in_user = {
    q_end_bad,
    q_next_err,
    q_next_bad,
    q_next_end,
    g_in_next_dlast_pos,
    q_next_dlast,
    q_next_valid,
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


  // Segment walk and tag compare, up to the final stage
  wire b_valid;
  wire [`ORB_CHAN_W-1:0] b_chan;
  wire b_tok;
  wire [NUM_CHAN-1:0] b_open_replay;
  wire [NUM_CHAN*`ORB_SA_W-1:0] b_open_sa;
  wire [MAX_SOF-1:0] b_lane_valid;
  wire [MAX_SOF-1:0] b_lane_open;
  wire [MAX_SOF-1:0] b_lane_replay;
  wire [MAX_SOF-1:0] b_lane_icv_ok;
  wire [MAX_SOF-1:0] b_lane_in_err;
  wire [MAX_SOF-1:0] b_lane_bad;
  wire b_live;
  wire [MAX_SOF*SLOT_W-1:0] b_lane_slot;
  wire [MAX_SOF*DW-1:0] b_lane_desc;
  wire [MAX_SOF*`ORB_OCTETS_W-1:0] b_lane_octets;
  wire [128*NUM_SEG-1:0] b_data;
  wire [NUM_SEG-1:0] b_sop;
  wire [NUM_SEG-1:0] b_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] b_empty;
  wire [NUM_SEG-1:0] b_dlast;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] b_pos;
  wire [NUM_SEG*SLOT_W-1:0] b_seg_slot;
  wire [SLOTS-1:0] b_slot_strip;
  wire [SLOTS-1:0] b_slot_long;
  wire b_open_strip;
  wire [127:0] b_next;
  wire b_next_valid;
  wire b_next_dlast;
  wire [`ORB_EMPTY_W-1:0] b_next_pos;

  orb_irx_walk #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .SLOT_W  (SLOT_W),
      .NUM_CHAN(NUM_CHAN)
  ) u_walk (
      .clk              (clk),
      .rst              (rst),
      .adv              (adv),
      .in_valid         (g_out_valid),
      .in_chan          (g_out_chan),
      .in_data          (g_out_data),
      .in_sop           (g_out_user[U_SOP+:NUM_SEG]),
      .in_eop           (g_out_user[U_EOP+:NUM_SEG]),
      .in_empty         (g_out_user[U_EMPTY+:`ORB_EMPTY_W*NUM_SEG]),
      .in_err           (g_out_user[U_ERR+:NUM_SEG]),
      .in_dlast         (g_out_user[U_DLAST+:NUM_SEG]),
      .in_pos           (g_out_user[U_POS+:`ORB_EMPTY_W*NUM_SEG]),
      .in_desc          (g_out_user[U_DESC+:MAX_SOF*DW]),
      .in_icv           (g_out_user[U_ICV+:MAX_SOF*128]),
      .in_strip         (g_out_user[U_STRIP+:MAX_SOF]),
      .in_replay        (g_out_user[U_REPLAY+:MAX_SOF]),
      .in_tok           (g_out_user[U_TOK]),
      .in_next          (g_out_next),
      .in_next_valid    (g_out_user[U_NVALID]),
      .in_next_dlast    (g_out_user[U_NDLAST]),
      .in_next_pos      (g_out_user[U_NPOS+:`ORB_EMPTY_W]),
      .in_next_end      (g_out_user[U_NEND]),
      .in_next_bad      (g_out_user[U_NBAD]),
      .in_next_err      (g_out_user[U_NERR]),
      .in_end_bad       (g_out_user[U_EBAD+:NUM_SEG]),
      .in_tag_valid     (g_out_tag_valid),
      .in_next_tag_valid(g_out_next_tag_valid),
      .in_tag           (g_out_tag),
      .b_valid          (b_valid),
      .b_chan           (b_chan),
      .b_tok            (b_tok),
      .b_open_replay    (b_open_replay),
      .b_open_sa        (b_open_sa),
      .b_lane_valid     (b_lane_valid),
      .b_lane_open      (b_lane_open),
      .b_lane_replay    (b_lane_replay),
      .b_lane_icv_ok    (b_lane_icv_ok),
      .b_lane_in_err    (b_lane_in_err),
      .b_lane_bad       (b_lane_bad),
      .b_live           (b_live),
      .b_lane_slot      (b_lane_slot),
      .b_lane_desc      (b_lane_desc),
      .b_lane_octets    (b_lane_octets),
      .b_data           (b_data),
      .b_sop            (b_sop),
      .b_eop            (b_eop),
      .b_empty          (b_empty),
      .b_dlast          (b_dlast),
      .b_pos            (b_pos),
      .b_seg_slot       (b_seg_slot),
      .b_slot_strip     (b_slot_strip),
      .b_slot_long      (b_slot_long),
      .b_open_strip     (b_open_strip),
      .b_next           (b_next),
      .b_next_valid     (b_next_valid),
      .b_next_dlast     (b_next_dlast),
      .b_next_pos       (b_next_pos)
  );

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
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) u_replay (
      .clk            (clk),
      .rst            (rst),
      .adv            (adv),
      .tok_valid      (b_tok && tok_head_valid),
      .tok_set_next   (tok_head_set_next),
      .tok_inval      (tok_head_inval),
      .tok_sa         (tok_head_sa),
      .tok_pn         (tok_head_pn),
      .tok_chan       (tok_head_chan),
      .chan           (b_chan),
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
      .lane_in_err    (b_lane_in_err | b_lane_bad),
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
      .sa_rd_in_use   (sa_rd_in_use),
      .sa_rd_next_pn  (sa_rd_next_pn),
      .sa_rd_lowest_pn(sa_rd_lowest_pn)
  );


  // Outcome, records and frame marking for the strip stage
  wire c_valid;
  wire [`ORB_CHAN_W-1:0] c_chan;
  wire [128*NUM_SEG-1:0] c_data;
  wire [NUM_SEG-1:0] c_sop;
  wire [NUM_SEG-1:0] c_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] c_empty;
  wire [NUM_SEG-1:0] c_dlast;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] c_pos;
  wire [NUM_SEG-1:0] c_strip;
  wire [NUM_SEG-1:0] c_long;
  wire [NUM_SEG-1:0] c_err;
  wire c_open_strip;
  wire c_live;
  wire [127:0] c_next;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire c_next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire c_next_dlast;
  wire [`ORB_EMPTY_W-1:0] c_next_pos;

  orb_irx_verdict #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF),
      .SLOT_W (SLOT_W)
  ) u_verdict (
      .clk           (clk),
      .rst           (rst),
      .adv           (adv),
      .b_valid       (b_valid),
      .b_chan        (b_chan),
      .b_lane_valid  (b_lane_valid),
      .b_lane_replay (b_lane_replay),
      .b_lane_in_err (b_lane_in_err),
      .b_lane_bad    (b_lane_bad),
      .b_live        (b_live),
      .b_lane_slot   (b_lane_slot),
      .b_lane_desc   (b_lane_desc),
      .b_lane_octets (b_lane_octets),
      .b_data        (b_data),
      .b_sop         (b_sop),
      .b_eop         (b_eop),
      .b_empty       (b_empty),
      .b_dlast       (b_dlast),
      .b_pos         (b_pos),
      .b_seg_slot    (b_seg_slot),
      .b_slot_strip  (b_slot_strip),
      .b_slot_long   (b_slot_long),
      .b_open_strip  (b_open_strip),
      .b_next        (b_next),
      .b_next_valid  (b_next_valid),
      .b_next_dlast  (b_next_dlast),
      .b_next_pos    (b_next_pos),
      .replay_outcome(replay_outcome),
      .rec_valid     (rec_valid),
      .rec           (rec),
      .rec_conf      (rec_conf),
      .ret_valid     (ret_valid),
      .ret_sa        (ret_sa),
      .c_valid       (c_valid),
      .c_chan        (c_chan),
      .c_data        (c_data),
      .c_sop         (c_sop),
      .c_eop         (c_eop),
      .c_empty       (c_empty),
      .c_dlast       (c_dlast),
      .c_pos         (c_pos),
      .c_strip       (c_strip),
      .c_long        (c_long),
      .c_err         (c_err),
      .c_open_strip  (c_open_strip),
      .c_live        (c_live),
      .c_next        (c_next),
      .c_next_valid  (c_next_valid),
      .c_next_dlast  (c_next_dlast),
      .c_next_pos    (c_next_pos)
  );

  wire strip_valid;
  wire [`ORB_CHAN_W-1:0] strip_chan;
  wire [128*NUM_SEG-1:0] strip_data;
  wire [NUM_SEG-1:0] strip_sop;
  wire [NUM_SEG-1:0] strip_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] strip_empty;
  wire [NUM_SEG-1:0] strip_err;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire outbuf_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  orb_irx_strip #(
      .NUM_SEG(NUM_SEG)
  ) u_strip (
      .adv              (adv),
      .in_valid         (c_valid),
      .in_live          (c_live),
      .in_chan          (c_chan),
      .in_data          (c_data),
      .in_sop           (c_sop),
      .in_eop           (c_eop),
      .in_empty         (c_empty),
      .in_dlast         (c_dlast),
      .in_dlast_pos     (c_pos),
      .in_strip         (c_strip),
      .in_long          (c_long),
      .in_frame_err     (c_err),
      .in_open_strip    (c_open_strip),
      .in_next          (c_next),
      .in_next_dlast    (c_next_dlast),
      .in_next_dlast_pos(c_next_pos),
      .out_valid        (strip_valid),
      .out_chan         (strip_chan),
      .out_data         (strip_data),
      .out_sop          (strip_sop),
      .out_eop          (strip_eop),
      .out_empty        (strip_empty),
      .out_err          (strip_err)
  );

  // Output buffer
  orb_irx_outbuf #(
      .NUM_SEG(NUM_SEG)
  ) u_outbuf (
      .clk           (clk),
      .rst           (rst),
      .adv           (adv),
      .adv_next_early(adv_next_early),
      .in_valid      (strip_valid),
      .in_chan       (strip_chan),
      .in_data       (strip_data),
      .in_sop        (strip_sop),
      .in_eop        (strip_eop),
      .in_empty      (strip_empty),
      .in_err        (strip_err),
      .m_valid       (m_irx_valid),
      .m_ready       (m_irx_ready),
      .m_chan        (m_irx_chan),
      .m_data        (m_irx_data),
      .m_sop         (m_irx_sop),
      .m_eop         (m_irx_eop),
      .m_empty       (m_irx_empty),
      .m_err         (m_irx_err),
      .overflow      (outbuf_overflow)
  );

endmodule

