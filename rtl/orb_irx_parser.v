// Ingress SecTAG parser and SA selection

`include "orb_macsec_defs.vh"

module orb_irx_parser #(
    parameter NUM_SEG  = `ORB_L_NUM_SEG,
    parameter MAX_SOF  = `ORB_L_MAX_SOF,
    parameter NUM_SECY = `ORB_L_NUM_SECY,
    parameter NUM_RXSC = `ORB_L_NUM_RXSC,
    parameter NUM_CHAN = 1
) (
    input wire clk,
    input wire rst,
    input wire adv_next,
    input wire chan_en,

    input wire                            i_valid,
    input wire [  `ORB_SEG_W*NUM_SEG-1:0] i_data,
    input wire [          `ORB_SEG_W-1:0] i_next,
    input wire                            i_next_valid,
    input wire                            i_next_dlast,
    input wire [        `ORB_EMPTY_W-1:0] i_next_dlast_pos,
    input wire [             NUM_SEG-1:0] i_sop,
    input wire [             NUM_SEG-1:0] i_eop,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_empty,
    input wire [             NUM_SEG-1:0] i_err,
    input wire [             NUM_SEG-1:0] i_dlast,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_dlast_pos,
    input wire [  `ORB_SEG_W*MAX_SOF-1:0] i_icv,
    input wire [             NUM_SEG-1:0] i_len_bad,
    input wire                            i_next_end,
    input wire                            i_next_bad,
    input wire                            i_next_err,
    input wire [             NUM_SEG-1:0] i_skip,
    input wire [             NUM_SEG-1:0] i_end_bad,
    input wire [          `ORB_TOK_W-1:0] i_tok,
    input wire [         `ORB_CHAN_W-1:0] i_chan,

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
    output wire [             NUM_SEG-1:0] p_end_bad,

    output wire                         tok_ack_valid,
    output wire                         tok_ack_src,
    output wire [      `ORB_CHAN_W-1:0] tok_ack_chan,
    output wire [          MAX_SOF-1:0] sel_valid,
    output wire [`ORB_SA_W*MAX_SOF-1:0] sel_sa
);

  localparam SEG_W = `ORB_SEG_W;
  localparam BEAT_W = SEG_W * NUM_SEG;
  localparam TOK_W = `ORB_TOK_W;
  localparam SC_W = `ORB_SC_W;
  localparam SA_W = `ORB_SA_W;
  localparam SECY_W = `ORB_SECY_W;
  localparam CHAN_W = `ORB_CHAN_W;
  localparam PART_SECY_W = `ORB_PART_SECY_W;
  localparam NUM_SA = 4 * NUM_RXSC;
  localparam RANK_W = $clog2(NUM_SEG + 1);
  localparam SECY_IDX_W = $clog2(NUM_SECY);
  localparam SA_IDX_W = $clog2(NUM_SA);

  // Beat bundle carried beside the lookup
  localparam B_DATA = 0;
  localparam B_SOP = B_DATA + BEAT_W;
  localparam B_EOP = B_SOP + NUM_SEG;
  localparam B_EMPTY = B_EOP + NUM_SEG;
  localparam B_ERR = B_EMPTY + 4 * NUM_SEG;
  localparam B_DLAST = B_ERR + NUM_SEG;
  localparam B_DPOS = B_DLAST + NUM_SEG;
  localparam B_ICV = B_DPOS + 4 * NUM_SEG;
  localparam B_TOK = B_ICV + SEG_W * MAX_SOF;
  localparam B_CHAN = B_TOK + TOK_W;
  localparam B_VALID = B_CHAN + CHAN_W;
  localparam B_NEXT = B_VALID + 1;
  localparam B_NVALID = B_NEXT + SEG_W;
  localparam B_NDLAST = B_NVALID + 1;
  localparam B_NPOS = B_NDLAST + 1;
  localparam B_NEND = B_NPOS + 4;
  localparam B_NBAD = B_NEND + 1;
  localparam B_NERR = B_NBAD + 1;
  localparam B_SKIP = B_NERR + 1;
  localparam B_EBAD = B_SKIP + NUM_SEG;
  localparam BUNDLE_W = B_EBAD + NUM_SEG;

  // Per-start fields carried beside the lookup
  localparam F_VALID = 0;
  localparam F_TAGGED = 1;
  localparam F_EAPOL = 2;
  localparam F_BAD = 3;
  localparam F_PN_ZERO = 4;
  localparam F_ES = 5;
  localparam F_SC = 6;
  localparam F_SCB = 7;
  localparam F_E = 8;
  localparam F_C = 9;
  localparam F_AN = 10;
  localparam F_SL = 12;
  localparam F_PN = 18;
  localparam F_SCI = 50;
  localparam FIELD_W = 114;

  // SecY policy as stored
  localparam P_VALIDATE = 0;
  localparam P_REPLAY = 2;
  localparam P_OFFSET = 3;
  localparam P_SUITE = 5;
  localparam P_WINDOW = 7;
  localparam POL_W = 39;

  // Copy the hold enable for each group of stages, the SC CAM, the tables and
  // the outputs
  wire [4:0] adv_copy;
  wire adv_early = adv_copy[0];
  wire adv_late = adv_copy[1];
  wire adv_cam = adv_copy[2];
  wire adv_table = adv_copy[3];
  wire adv = adv_copy[4];

  orb_copy_reg #(
      .COPIES(5),
      .RESET (1)
  ) adv_copies (
      .clk(clk),
      .rst(rst),
      .d  (adv_next),
      .q  (adv_copy)
  );

  // Pipeline registers
  reg [BUNDLE_W-1:0] beat1_reg;
  reg [BUNDLE_W-1:0] beat2_reg;
  reg [BUNDLE_W-1:0] beat3_reg;
  reg [BUNDLE_W-1:0] beat4_reg;
  reg [FIELD_W*MAX_SOF-1:0] field1_reg;
  reg [FIELD_W*MAX_SOF-1:0] field2_reg;
  reg [FIELD_W*MAX_SOF-1:0] field3_reg;
  reg [FIELD_W*MAX_SOF-1:0] field4_reg;
  reg [SECY_W-1:0] def_secy1_reg;
  reg [SECY_W-1:0] def_secy2_reg;
  reg [SECY_W-1:0] def_secy3_reg;
  reg [SECY_W-1:0] def_secy4_reg;

  // Tables, with the port settings and the open frame's tail per channel
  reg [SECY_W*NUM_CHAN-1:0] port_secy_reg;
  reg [64*NUM_CHAN-1:0] port_sci_reg;
  reg [POL_W*NUM_SECY-1:0] policy_reg;
  reg [NUM_SA-1:0] sa_in_use_reg;
  reg [NUM_CHAN-1:0] open_keep_reg;
  reg open_keep_now_reg;

  // Outputs
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg [NUM_SEG-1:0] out_sop_reg;
  reg [NUM_SEG-1:0] out_eop_reg;
  reg [4*NUM_SEG-1:0] out_empty_reg;
  reg [NUM_SEG-1:0] out_err_reg;
  reg [NUM_SEG-1:0] out_dlast_reg;
  reg [4*NUM_SEG-1:0] out_dlast_pos_reg;
  reg [`ORB_DESC_W*MAX_SOF-1:0] out_desc_reg;
  reg [SEG_W*MAX_SOF-1:0] out_icv_reg;
  reg [TOK_W-1:0] out_tok_reg;
  reg [CHAN_W-1:0] out_chan_reg;
  reg [SEG_W-1:0] out_next_reg;
  reg out_next_valid_reg;
  reg out_next_dlast_reg;
  reg [3:0] out_next_dlast_pos_reg;
  reg out_next_end_reg;
  reg out_next_bad_reg;
  reg out_next_err_reg;
  reg [NUM_SEG-1:0] out_skip_reg;
  reg [NUM_SEG-1:0] out_end_bad_reg;
  reg ack_valid_reg;
  reg ack_src_reg;
  reg [`ORB_CHAN_W-1:0] ack_chan_reg;
  reg [MAX_SOF-1:0] sel_valid_reg;
  reg [SA_W*MAX_SOF-1:0] sel_sa_reg;

  // Tokens at the input and at the policy stage
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads only the token fields of the tables it owns.
  wire tok0_valid = i_tok[`ORB_T_VALID];
  wire [`ORB_TOK_OP_W-1:0] tok0_op = i_tok[`ORB_T_OP];
  wire [`ORB_TOK_DATA_W-1:0] tok0_data = i_tok[`ORB_T_DATA];
  wire [8:0] tok0_index = i_tok[`ORB_T_INDEX];
  wire tok0_port = tok0_valid && tok0_op == `ORB_TOK_PORT;
  wire tok0_rxsc_on = tok0_valid && tok0_op == `ORB_TOK_RXSC;
  wire tok0_rxsc_off = tok0_valid && tok0_op == `ORB_TOK_RXSC_OFF;
  wire [TOK_W-1:0] tok3 = beat3_reg[B_TOK+:TOK_W];
  wire [TOK_W-1:0] tok4 = beat4_reg[B_TOK+:TOK_W];
  wire [`ORB_TOK_DATA_W-1:0] tok3_data = tok3[`ORB_T_DATA];
  /* verilator lint_on UNUSEDSIGNAL */

  // Channels of the input beat and of the port token, zero in the base mode
  wire [CHAN_W-1:0] chan0 = chan_en ? i_chan : {CHAN_W{1'b0}};
  wire [CHAN_W-1:0] tok0_chan = chan_en ? i_tok[`ORB_T_CHAN] : {CHAN_W{1'b0}};

  // Read the port settings of the beat's channel
  integer c;
  reg [SECY_W-1:0] port_secy0;
  reg [63:0] port_sci0;
  always @* begin
    port_secy0 = {SECY_W{1'b0}};
    port_sci0  = 64'd0;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (chan0 == c[CHAN_W-1:0]) begin
        port_secy0 = port_secy_reg[SECY_W*c+:SECY_W];
        port_sci0  = port_sci_reg[64*c+:64];
      end
    end
  end

  // Apply a port token to the frames of its channel that it rides with, and
  // take the default SecY modulo the channel's part
  wire tok0_port_own = tok0_port && tok0_chan == chan0;
  wire [SECY_W-1:0] port_secy_new = tok0_port_own ? tok0_data[`ORB_PT_IRX_SECY] : port_secy0;
  wire [SECY_W-1:0] def_secy0 = chan_en ? {chan0, port_secy_new[PART_SECY_W-1:0]} : port_secy_new;
  wire [63:0] implicit_sci0 = tok0_port_own ? tok0_data[`ORB_PT_IMPLICIT_SCI] : port_sci0;

  // Gather the SecTAG of each start
  integer k;
  integer s;
  reg [RANK_W-1:0] rank;
  // Only bytes 6 to 27 of the frame head are parsed.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*SEG_W-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */
  reg head_found;
  reg head_len_bad;
  reg [7:0] tci;
  reg [7:0] sl;
  reg [31:0] pn;
  reg [63:0] sci;
  reg [FIELD_W*MAX_SOF-1:0] field0;
  always @* begin
    field0 = {FIELD_W * MAX_SOF{1'b0}};
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      head = {2 * SEG_W{1'b0}};
      head_found = 1'b0;
      head_len_bad = 1'b0;
      rank = {RANK_W{1'b0}};
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        if (i_sop[k]) begin
          if (rank == s[RANK_W-1:0]) begin
            head_found   = 1'b1;
            head_len_bad = i_len_bad[k];
            if (k == NUM_SEG - 1) head = {i_next, i_data[SEG_W*k+:SEG_W]};
            else head = i_data[SEG_W*k+:2*SEG_W];
          end
          rank = rank + 1'b1;
        end
      end

      tci = head[8*14+:8];
      sl  = head[8*15+:8];
      pn  = {head[8*16+:8], head[8*17+:8], head[8*18+:8], head[8*19+:8]};
      if (tci[5])
        sci = {
          head[8*20+:8],
          head[8*21+:8],
          head[8*22+:8],
          head[8*23+:8],
          head[8*24+:8],
          head[8*25+:8],
          head[8*26+:8],
          head[8*27+:8]
        };
      else if (tci[6])
        sci = {
          head[8*6+:8],
          head[8*7+:8],
          head[8*8+:8],
          head[8*9+:8],
          head[8*10+:8],
          head[8*11+:8],
          16'h0001
        };
      else sci = implicit_sci0;

      field0[FIELD_W*s+F_VALID] = i_valid && head_found;
      field0[FIELD_W*s+F_TAGGED] = {head[8*12+:8], head[8*13+:8]} == `ORB_ETYPE_MACSEC;
      field0[FIELD_W*s+F_EAPOL] = {head[8*12+:8], head[8*13+:8]} == `ORB_ETYPE_EAPOL;
      field0[FIELD_W*s+F_BAD] = tci[7] || (tci[6] && tci[5]) || (tci[5] && tci[4])
          || sl >= 8'd48 || head_len_bad;
      field0[FIELD_W*s+F_PN_ZERO] = pn == 32'd0;
      field0[FIELD_W*s+F_ES] = tci[6];
      field0[FIELD_W*s+F_SC] = tci[5];
      field0[FIELD_W*s+F_SCB] = tci[4];
      field0[FIELD_W*s+F_E] = tci[3];
      field0[FIELD_W*s+F_C] = tci[2];
      field0[FIELD_W*s+F_AN+:2] = tci[1:0];
      field0[FIELD_W*s+F_SL+:6] = sl[5:0];
      field0[FIELD_W*s+F_PN+:32] = pn;
      field0[FIELD_W*s+F_SCI+:64] = sci;
    end
  end

  wire [BUNDLE_W-1:0] beat0 = {
    i_end_bad,
    i_skip,
    i_next_err,
    i_next_bad,
    i_next_end,
    i_next_dlast_pos,
    i_next_dlast,
    i_next_valid,
    i_next,
    i_valid,
    chan0,
    i_tok,
    i_icv,
    i_dlast_pos,
    i_dlast,
    i_err,
    i_empty,
    i_eop,
    i_sop,
    i_data
  };

  // Advance the beat and its fields
  always @(posedge clk) begin
    if (adv_early) begin
      beat1_reg <= beat0;
      beat2_reg <= beat1_reg;
      field1_reg <= field0;
      field2_reg <= field1_reg;
      def_secy1_reg <= def_secy0;
      def_secy2_reg <= def_secy1_reg;
    end
    if (adv_late) begin
      beat3_reg <= beat2_reg;
      beat4_reg <= beat3_reg;
      field3_reg <= field2_reg;
      field4_reg <= field3_reg;
      def_secy3_reg <= def_secy2_reg;
      def_secy4_reg <= def_secy3_reg;
    end
    if (rst) begin
      beat1_reg[B_VALID] <= 1'b0;
      beat2_reg[B_VALID] <= 1'b0;
      beat3_reg[B_VALID] <= 1'b0;
      beat4_reg[B_VALID] <= 1'b0;
      beat3_reg[B_CHAN+:CHAN_W] <= {CHAN_W{1'b0}};
      beat4_reg[B_CHAN+:CHAN_W] <= {CHAN_W{1'b0}};
      beat1_reg[B_TOK+`ORB_T_VALID] <= 1'b0;
      beat2_reg[B_TOK+`ORB_T_VALID] <= 1'b0;
      beat3_reg[B_TOK+`ORB_T_VALID] <= 1'b0;
      beat4_reg[B_TOK+`ORB_T_VALID] <= 1'b0;
    end
  end

  // Look up the SCI of each tagged start
  reg [MAX_SOF-1:0] look_valid;
  reg [64*MAX_SOF-1:0] look_sci;
  wire [MAX_SOF-1:0] cam_hit;
  wire [SC_W*MAX_SOF-1:0] cam_sc;
  wire [SECY_W*MAX_SOF-1:0] cam_secy;
  always @* begin
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      look_valid[s] = field1_reg[FIELD_W*s+F_VALID] && field1_reg[FIELD_W*s+F_TAGGED];
      look_sci[64*s+:64] = field1_reg[FIELD_W*s+F_SCI+:64];
    end
  end

  orb_irx_sc_cam #(
      .NUM_RXSC(NUM_RXSC),
      .MAX_SOF (MAX_SOF)
  ) sc_cam (
      .clk       (clk),
      .rst       (rst),
      .adv       (adv_cam),
      .chan_en   (chan_en),
      .wr_valid  ((tok0_rxsc_on || tok0_rxsc_off) && tok0_index[8:SC_W] == {(9 - SC_W) {1'b0}}),
      .wr_index  (tok0_index[SC_W-1:0]),
      .wr_entry  (tok0_rxsc_on ? tok0_data[`ORB_RXSC_W-1:0] : {`ORB_RXSC_W{1'b0}}),
      .look_valid(look_valid),
      .look_chan (beat1_reg[B_CHAN+:CHAN_W]),
      .look_sci  (look_sci),
      .hit       (cam_hit),
      .hit_sc    (cam_sc),
      .hit_secy  (cam_secy)
  );

  // Update port settings, policy and SA state
  integer x;
  always @(posedge clk) begin
    if (rst) begin
      port_secy_reg <= {SECY_W * NUM_CHAN{1'b0}};
      port_sci_reg <= {64 * NUM_CHAN{1'b0}};
      policy_reg <= {POL_W * NUM_SECY{1'b0}};
      sa_in_use_reg <= {NUM_SA{1'b0}};
    end else if (adv_table) begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (tok0_port && tok0_chan == c[CHAN_W-1:0]) begin
          port_secy_reg[SECY_W*c+:SECY_W] <= tok0_data[`ORB_PT_IRX_SECY];
          port_sci_reg[64*c+:64] <= tok0_data[`ORB_PT_IMPLICIT_SCI];
        end
      end
      if (tok3[`ORB_T_VALID]) begin
        for (x = 0; x < NUM_SECY; x = x + 1) begin
          if (tok3[`ORB_T_OP] == `ORB_TOK_SECY && tok3[`ORB_T_INDEX] == x[8:0]) begin
            policy_reg[POL_W*x+P_VALIDATE+:2] <= tok3_data[`ORB_P_VALIDATE];
            policy_reg[POL_W*x+P_REPLAY] <= tok3_data[`ORB_P_REPLAY];
            policy_reg[POL_W*x+P_OFFSET+:2] <= tok3_data[`ORB_P_OFFSET];
            policy_reg[POL_W*x+P_SUITE+:2] <= tok3_data[`ORB_P_SUITE];
            policy_reg[POL_W*x+P_WINDOW+:32] <= tok3_data[`ORB_P_WINDOW];
          end
        end
        for (x = 0; x < NUM_SA; x = x + 1) begin
          if (tok3[`ORB_T_INDEX] == x[8:0]) begin
            if (tok3[`ORB_T_OP] == `ORB_TOK_SA_INVAL) sa_in_use_reg[x] <= 1'b0;
            if (tok3[`ORB_T_OP] == `ORB_TOK_SA_VALID) sa_in_use_reg[x] <= 1'b1;
          end
        end
      end
    end
  end

  // Take the SC's SecY modulo the channel's part
  wire [CHAN_W-1:0] chan4 = beat4_reg[B_CHAN+:CHAN_W];
  reg [SECY_W*MAX_SOF-1:0] sc_secy;
  always @* begin
    sc_secy = cam_secy;
    if (chan_en) for (s = 0; s < MAX_SOF; s = s + 1) sc_secy[SECY_W*s+PART_SECY_W+:CHAN_W] = chan4;
  end

  // Decide each start
  reg [POL_W-1:0] def_pol;
  reg [POL_W-1:0] sc_pol;
  reg [POL_W-1:0] pol;
  reg [SA_W-1:0] sa;
  reg sa_in_use;
  reg [`ORB_OUTCOME_W-1:0] outcome;
  reg [SECY_W-1:0] secy;
  reg [FIELD_W-1:0] f;
  reg hit;
  reg gcm_en;
  reg [`ORB_DESC_W-1:0] desc;
  reg [`ORB_DESC_W*MAX_SOF-1:0] desc_next;
  reg [MAX_SOF-1:0] keep;
  reg [MAX_SOF-1:0] sel_next;
  reg [SA_W*MAX_SOF-1:0] sel_sa_next;
  always @* begin
    def_pol = policy_reg[POL_W*def_secy4_reg[SECY_IDX_W-1:0]+:POL_W];
    desc_next = {`ORB_DESC_W * MAX_SOF{1'b0}};
    keep = {MAX_SOF{1'b0}};
    sel_next = {MAX_SOF{1'b0}};
    sel_sa_next = {SA_W * MAX_SOF{1'b0}};
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      f = field4_reg[FIELD_W*s+:FIELD_W];
      hit = cam_hit[s];
      sc_pol = policy_reg[POL_W*sc_secy[SECY_W*s+:SECY_IDX_W]+:POL_W];
      sa = {cam_sc[SC_W*s+:SC_W], f[F_AN+:2]};
      sa_in_use = sa_in_use_reg[sa[SA_IDX_W-1:0]];
      gcm_en = 1'b0;
      secy = def_secy4_reg;
      pol = def_pol;

      if (!f[F_TAGGED]) begin
        if (f[F_EAPOL]) outcome = `ORB_IRX_EAPOL;
        else if (def_pol[P_VALIDATE+:2] == `ORB_VAL_STRICT) outcome = `ORB_IRX_NO_TAG;
        else outcome = `ORB_IRX_UNTAGGED;
      end else if (f[F_BAD] || (f[F_PN_ZERO] && !(hit ? sc_pol[P_SUITE+1] : def_pol[P_SUITE+1])))
        outcome = `ORB_IRX_BAD_TAG;
      else if (!hit) begin
        if (def_pol[P_VALIDATE+:2] == `ORB_VAL_STRICT || f[F_C]) outcome = `ORB_IRX_NO_SCI;
        else outcome = `ORB_IRX_UNKNOWN_SCI;
      end else begin
        secy = sc_secy[SECY_W*s+:SECY_W];
        pol  = sc_pol;
        if (sa_in_use) begin
          outcome = `ORB_IRX_PENDING;
          gcm_en  = f[F_C] || sc_pol[P_VALIDATE+:2] != `ORB_VAL_DISABLED;
        end else if (sc_pol[P_VALIDATE+:2] == `ORB_VAL_STRICT || f[F_C])
          outcome = `ORB_IRX_NOT_USING_SA;
        else outcome = `ORB_IRX_UNUSED_SA;
      end

      desc = {`ORB_DESC_W{1'b0}};
      desc[`ORB_D_OUTCOME] = outcome;
      desc[`ORB_D_GCM_EN] = gcm_en;
      desc[`ORB_D_CONF] = f[F_E];
      desc[`ORB_D_CHANGED] = f[F_C];
      desc[`ORB_D_OFFSET] = pol[P_OFFSET+:2];
      desc[`ORB_D_TAG_LONG] = f[F_SC];
      desc[`ORB_D_SUITE] = pol[P_SUITE+:2];
      desc[`ORB_D_ES] = f[F_ES];
      desc[`ORB_D_SCB] = f[F_SCB];
      desc[`ORB_D_AN] = f[F_AN+:2];
      desc[`ORB_D_SECY] = secy;
      if (hit) begin
        desc[`ORB_D_SC] = cam_sc[SC_W*s+:SC_W];
        desc[`ORB_D_SA] = sa;
      end
      desc[`ORB_D_SCI] = f[F_SCI+:64];
      desc[`ORB_D_PN] = {32'd0, f[F_PN+:32]};
      desc[`ORB_D_VALIDATE] = pol[P_VALIDATE+:2];
      desc[`ORB_D_REPLAY] = pol[P_REPLAY];
      desc[`ORB_D_WINDOW] = pol[P_WINDOW+:32];
      desc[`ORB_D_SL] = f[F_SL+:6];
      desc[`ORB_D_EAPOL] = outcome == `ORB_IRX_EAPOL;
      desc[`ORB_D_DEF_SECY] = def_secy4_reg;

      if (f[F_VALID]) begin
        desc_next[`ORB_DESC_W*s+:`ORB_DESC_W] = desc;
        keep[s] = outcome == `ORB_IRX_PENDING || outcome == `ORB_IRX_UNUSED_SA;
        sel_next[s] = gcm_en;
        if (gcm_en) sel_sa_next[SA_W*s+:SA_W] = sa;
      end
    end
  end

  // Keep dlast only where the tail is stripped, and close up the ICV slots
  wire [NUM_SEG-1:0] sop4 = beat4_reg[B_SOP+:NUM_SEG];
  wire [NUM_SEG-1:0] dlast4 = beat4_reg[B_DLAST+:NUM_SEG];
  reg [NUM_SEG-1:0] dlast_next;
  reg [SEG_W*MAX_SOF-1:0] icv_next;
  reg own_keep;
  reg open_keep_next;
  reg [RANK_W-1:0] seg_rank;
  reg [RANK_W-1:0] in_rank;
  reg [RANK_W-1:0] out_rank;
  always @* begin
    dlast_next = {NUM_SEG{1'b0}};
    icv_next = {SEG_W * MAX_SOF{1'b0}};
    own_keep = open_keep_now_reg;
    seg_rank = {RANK_W{1'b0}};
    in_rank = {RANK_W{1'b0}};
    out_rank = {RANK_W{1'b0}};
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (sop4[k]) begin
        for (s = 0; s < MAX_SOF; s = s + 1) if (seg_rank == s[RANK_W-1:0]) own_keep = keep[s];
        seg_rank = seg_rank + 1'b1;
      end
      if (dlast4[k]) begin
        if (own_keep) begin
          dlast_next[k] = 1'b1;
          for (s = 0; s < MAX_SOF; s = s + 1) begin
            for (x = 0; x < MAX_SOF; x = x + 1) begin
              if (in_rank == s[RANK_W-1:0] && out_rank == x[RANK_W-1:0])
                icv_next[SEG_W*x+:SEG_W] = beat4_reg[B_ICV+SEG_W*s+:SEG_W];
            end
          end
          out_rank = out_rank + 1'b1;
        end
        in_rank = in_rank + 1'b1;
      end
    end

    // Rank the ICV of a frame whose dlast is in the next segment last
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      for (x = 0; x < MAX_SOF; x = x + 1) begin
        if (beat4_reg[B_NEND] && beat4_reg[B_NDLAST] && own_keep && in_rank == s[RANK_W-1:0] &&
            out_rank == x[RANK_W-1:0])
          icv_next[SEG_W*x+:SEG_W] = beat4_reg[B_ICV+SEG_W*s+:SEG_W];
      end
    end
    open_keep_next = own_keep;
  end

  // Register the outputs. The beat registers have no reset, so the marks and
  // the key selects are taken only with a valid beat.
  wire valid4 = beat4_reg[B_VALID];
  wire [NUM_SEG-1:0] mask4 = {NUM_SEG{valid4}};

  // Select the open tail state of the next beat's channel a cycle early, and
  // forward this beat's when both are of one channel
  wire [CHAN_W-1:0] chan3 = beat3_reg[B_CHAN+:CHAN_W];
  reg open_keep_ahead;
  always @* begin
    open_keep_ahead = 1'b0;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (chan3 == c[CHAN_W-1:0]) open_keep_ahead = open_keep_reg[c];
    end
    if (valid4 && chan4 == chan3) open_keep_ahead = open_keep_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_sop_reg <= {NUM_SEG{1'b0}};
      out_eop_reg <= {NUM_SEG{1'b0}};
      out_dlast_reg <= {NUM_SEG{1'b0}};
      out_err_reg <= {NUM_SEG{1'b0}};
      out_tok_reg <= {TOK_W{1'b0}};
      out_chan_reg <= {CHAN_W{1'b0}};
      out_next_valid_reg <= 1'b0;
      out_next_dlast_reg <= 1'b0;
      out_next_end_reg <= 1'b0;
      out_next_bad_reg <= 1'b0;
      out_next_err_reg <= 1'b0;
      out_skip_reg <= {NUM_SEG{1'b0}};
      out_end_bad_reg <= {NUM_SEG{1'b0}};
      ack_src_reg <= 1'b0;
      ack_chan_reg <= {`ORB_CHAN_W{1'b0}};
      open_keep_reg <= {NUM_CHAN{1'b0}};
      open_keep_now_reg <= 1'b0;
      ack_valid_reg <= 1'b0;
      sel_valid_reg <= {MAX_SOF{1'b0}};
    end else begin
      ack_valid_reg <= adv && tok4[`ORB_T_VALID] && tok4[`ORB_T_ACK];
      sel_valid_reg <= (adv && valid4) ? sel_next : {MAX_SOF{1'b0}};
      if (adv) begin
        out_valid_reg <= valid4;
        out_sop_reg <= sop4 & mask4;
        out_eop_reg <= beat4_reg[B_EOP+:NUM_SEG] & mask4;
        out_dlast_reg <= dlast_next & mask4;
        out_err_reg <= beat4_reg[B_ERR+:NUM_SEG] & mask4;
        out_tok_reg <= tok4;
        out_chan_reg <= chan4;
        out_next_valid_reg <= valid4 && beat4_reg[B_NVALID];
        out_next_dlast_reg <= valid4 && beat4_reg[B_NDLAST] && open_keep_next;
        out_next_end_reg <= valid4 && beat4_reg[B_NEND];
        out_next_bad_reg <= valid4 && beat4_reg[B_NEND] && beat4_reg[B_NBAD];
        out_next_err_reg <= valid4 && beat4_reg[B_NEND] && beat4_reg[B_NERR];
        out_skip_reg <= beat4_reg[B_SKIP+:NUM_SEG] & mask4;
        out_end_bad_reg <= beat4_reg[B_EBAD+:NUM_SEG] & beat4_reg[B_EOP+:NUM_SEG] & mask4;
        ack_src_reg <= tok4[`ORB_T_VALID] && tok4[`ORB_T_ACK] && tok4[`ORB_T_SRC];
        ack_chan_reg <= tok4[`ORB_T_CHAN];
        open_keep_now_reg <= open_keep_ahead;
        for (c = 0; c < NUM_CHAN; c = c + 1) begin
          if (valid4 && chan4 == c[CHAN_W-1:0]) open_keep_reg[c] <= open_keep_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data_reg <= beat4_reg[B_DATA+:BEAT_W];
      out_empty_reg <= beat4_reg[B_EMPTY+:4*NUM_SEG];
      out_dlast_pos_reg <= beat4_reg[B_DPOS+:4*NUM_SEG];
      out_desc_reg <= desc_next;
      out_icv_reg <= icv_next;
      out_next_reg <= beat4_reg[B_NEXT+:SEG_W];
      out_next_dlast_pos_reg <= beat4_reg[B_NPOS+:4];
      sel_sa_reg <= sel_sa_next;
    end
  end

  assign p_valid = out_valid_reg;
  assign p_data = out_data_reg;
  assign p_sop = out_sop_reg;
  assign p_eop = out_eop_reg;
  assign p_empty = out_empty_reg;
  assign p_err = out_err_reg;
  assign p_dlast = out_dlast_reg;
  assign p_dlast_pos = out_dlast_pos_reg;
  assign p_desc = out_desc_reg;
  assign p_icv = out_icv_reg;
  assign p_tok = out_tok_reg;
  assign p_chan = out_chan_reg;
  assign p_next = out_next_reg;
  assign p_next_valid = out_next_valid_reg;
  assign p_next_dlast = out_next_dlast_reg;
  assign p_next_dlast_pos = out_next_dlast_pos_reg;
  assign p_next_end = out_next_end_reg;
  assign p_next_bad = out_next_bad_reg;
  assign p_next_err = out_next_err_reg;
  assign p_skip = out_skip_reg;
  assign p_end_bad = out_end_bad_reg;
  assign tok_ack_valid = ack_valid_reg;
  assign tok_ack_src = ack_src_reg;
  assign tok_ack_chan = ack_chan_reg;
  assign sel_valid = sel_valid_reg;
  assign sel_sa = sel_sa_reg;

endmodule
