// Ingress outcome and frame marking

`include "orb_macsec_defs.vh"

module orb_irx_verdict #(
    parameter NUM_SEG = 8,
    parameter MAX_SOF = 2,
    parameter SLOT_W  = (MAX_SOF > 1) ? 2 : 1
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              adv,
    input  wire                              b_valid,
    input  wire [           `ORB_CHAN_W-1:0] b_chan,
    input  wire [               MAX_SOF-1:0] b_lane_valid,
    input  wire [               MAX_SOF-1:0] b_lane_replay,
    input  wire [               MAX_SOF-1:0] b_lane_in_err,
    input  wire [               MAX_SOF-1:0] b_lane_bad,
    input  wire                              b_live,
    input  wire [        MAX_SOF*SLOT_W-1:0] b_lane_slot,
    input  wire [   MAX_SOF*`ORB_DESC_W-1:0] b_lane_desc,
    input  wire [ MAX_SOF*`ORB_OCTETS_W-1:0] b_lane_octets,
    input  wire [           128*NUM_SEG-1:0] b_data,
    input  wire [               NUM_SEG-1:0] b_sop,
    input  wire [               NUM_SEG-1:0] b_eop,
    input  wire [  `ORB_EMPTY_W*NUM_SEG-1:0] b_empty,
    input  wire [               NUM_SEG-1:0] b_dlast,
    input  wire [  `ORB_EMPTY_W*NUM_SEG-1:0] b_pos,
    input  wire [        NUM_SEG*SLOT_W-1:0] b_seg_slot,
    input  wire [                 MAX_SOF:0] b_slot_strip,
    input  wire [                 MAX_SOF:0] b_slot_long,
    input  wire                              b_open_strip,
    input  wire [                     127:0] b_next,
    input  wire                              b_next_valid,
    input  wire                              b_next_dlast,
    input  wire [          `ORB_EMPTY_W-1:0] b_next_pos,
    input  wire [MAX_SOF*`ORB_OUTCOME_W-1:0] replay_outcome,
    output reg  [               MAX_SOF-1:0] rec_valid,
    output reg  [    MAX_SOF*`ORB_REC_W-1:0] rec,
    output reg  [               MAX_SOF-1:0] rec_conf,
    output reg  [               MAX_SOF-1:0] ret_valid,
    output reg  [     MAX_SOF*`ORB_SA_W-1:0] ret_sa,
    output reg                               c_valid,
    output reg  [           `ORB_CHAN_W-1:0] c_chan,
    output reg  [           128*NUM_SEG-1:0] c_data,
    output reg  [               NUM_SEG-1:0] c_sop,
    output reg  [               NUM_SEG-1:0] c_eop,
    output reg  [  `ORB_EMPTY_W*NUM_SEG-1:0] c_empty,
    output reg  [               NUM_SEG-1:0] c_dlast,
    output reg  [  `ORB_EMPTY_W*NUM_SEG-1:0] c_pos,
    output reg  [               NUM_SEG-1:0] c_strip,
    output reg  [               NUM_SEG-1:0] c_long,
    output reg  [               NUM_SEG-1:0] c_err,
    output reg                               c_open_strip,
    output reg                               c_live,
    output reg  [                     127:0] c_next,
    output reg                               c_next_valid,
    output reg                               c_next_dlast,
    output reg  [          `ORB_EMPTY_W-1:0] c_next_pos
);

  localparam SLOTS = MAX_SOF + 1;
  localparam DW = `ORB_DESC_W;

  // Frames wait one cycle for the replay evaluate stage
  reg                             e_valid;
  reg [          `ORB_CHAN_W-1:0] e_chan;
  reg [              MAX_SOF-1:0] e_lane_valid;
  reg [              MAX_SOF-1:0] e_lane_replay;
  reg [              MAX_SOF-1:0] e_lane_in_err;
  reg [              MAX_SOF-1:0] e_lane_bad;
  reg                             e_live;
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
  reg                             e_open_strip;
  reg [                    127:0] e_next;
  reg                             e_next_valid;
  reg                             e_next_dlast;
  reg [         `ORB_EMPTY_W-1:0] e_next_pos;

  // The validator holds adv low in reset, so the frame marks of this stage
  // are reset too, or they would reach the output at the first advance
  always @(posedge clk) begin
    if (rst) begin
      e_valid      <= 1'b0;
      e_lane_valid <= {MAX_SOF{1'b0}};
      e_sop        <= {NUM_SEG{1'b0}};
      e_eop        <= {NUM_SEG{1'b0}};
      e_open_strip <= 1'b0;
      e_next_valid <= 1'b0;
      e_next_dlast <= 1'b0;
      e_live       <= 1'b0;
    end else if (adv) begin
      e_valid      <= b_valid;
      e_next_valid <= b_next_valid;
      e_next_dlast <= b_next_dlast;
      e_lane_valid <= b_lane_valid;
      e_sop        <= b_sop;
      e_eop        <= b_eop;
      e_open_strip <= b_open_strip;
      e_live       <= b_live;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      e_chan        <= b_chan;
      e_lane_replay <= b_lane_replay;
      e_lane_in_err <= b_lane_in_err;
      e_lane_bad    <= b_lane_bad;
      e_lane_slot   <= b_lane_slot;
      e_lane_desc   <= b_lane_desc;
      e_lane_octets <= b_lane_octets;
      e_data        <= b_data;
      e_empty       <= b_empty;
      e_dlast       <= b_dlast;
      e_pos         <= b_pos;
      e_seg_slot    <= b_seg_slot;
      e_slot_strip  <= b_slot_strip;
      e_slot_long   <= b_slot_long;
      e_next        <= b_next;
      e_next_pos    <= b_next_pos;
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
      // A length found against SL at the frame's end decides ahead of the
      // replay and ICV checks
      outcome = e_lane_replay[v_lane] ?
          replay_outcome[v_lane*`ORB_OUTCOME_W+:`ORB_OUTCOME_W] :
          e_lane_desc[v_lane*DW+`ORB_OUTCOME_W-1-:`ORB_OUTCOME_W];
      if (e_lane_bad[v_lane]) outcome = `ORB_IRX_BAD_TAG;
      lane_err[v_lane] = e_lane_in_err[v_lane] ||
          (outcome == `ORB_IRX_LATE) || (outcome == `ORB_IRX_NOT_VALID) ||
          (outcome == `ORB_IRX_NO_TAG) || (outcome == `ORB_IRX_BAD_TAG) ||
          (outcome == `ORB_IRX_NO_SCI) || (outcome == `ORB_IRX_NOT_USING_SA);
      // An EAPOL frame keeps its outcome, so that it counts nothing
      lane_outcome[v_lane*`ORB_OUTCOME_W+:`ORB_OUTCOME_W] =
          (e_lane_in_err[v_lane] && outcome != `ORB_IRX_EAPOL) ? `ORB_IRX_IN_ERR : outcome;
      if (e_lane_valid[v_lane]) slot_err[e_lane_slot[v_lane*SLOT_W+:SLOT_W]] = lane_err[v_lane];
    end
  end

  // Spread frame verdicts over their segments
  integer seg;
  reg [NUM_SEG-1:0] seg_strip;
  reg [NUM_SEG-1:0] seg_long;
  reg [NUM_SEG-1:0] seg_err;
  reg [SLOT_W-1:0] seg_frame;
  always @(*) begin
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      seg_frame      = e_seg_slot[seg*SLOT_W+:SLOT_W];
      seg_strip[seg] = e_slot_strip[seg_frame];
      seg_long[seg]  = e_slot_long[seg_frame];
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
      rec_word[`ORB_REC_SECY] = e_lane_bad[rec_lane] ? rec_desc[`ORB_D_DEF_SECY] :
          rec_desc[`ORB_D_SECY];
      rec_word[`ORB_REC_SC] = rec_desc[`ORB_D_SC];
      rec_word[`ORB_REC_SA] = rec_desc[`ORB_D_SA];
      rec_word[`ORB_REC_OCTETS] = e_lane_octets[rec_lane*`ORB_OCTETS_W+:`ORB_OCTETS_W];
      record[rec_lane*`ORB_REC_W+:`ORB_REC_W] = rec_word;
      record_conf[rec_lane] = e_lane_valid[rec_lane] && rec_desc[`ORB_D_CONF];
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
  always @(posedge clk) begin
    if (rst) begin
      c_valid      <= 1'b0;
      c_sop        <= {NUM_SEG{1'b0}};
      c_eop        <= {NUM_SEG{1'b0}};
      c_err        <= {NUM_SEG{1'b0}};
      c_open_strip <= 1'b0;
      c_live       <= 1'b0;
      c_next_valid <= 1'b0;
      c_next_dlast <= 1'b0;
    end else if (adv) begin
      c_valid      <= e_valid;
      c_sop        <= e_sop;
      c_eop        <= e_eop;
      c_err        <= seg_err;
      c_open_strip <= e_open_strip;
      c_live       <= e_valid && e_live;
      c_next_valid <= e_next_valid;
      c_next_dlast <= e_next_dlast;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      c_chan <= e_chan;
      c_data <= e_data;
      c_empty <= e_empty;
      c_dlast <= e_dlast;
      c_pos <= e_pos;
      c_strip <= seg_strip;
      c_long <= seg_long;
      c_next <= e_next;
      c_next_pos <= e_next_pos;
    end
  end

endmodule
