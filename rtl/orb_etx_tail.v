// Egress ICV insertion and output

`include "orb_macsec_defs.vh"

module orb_etx_tail #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            chan_en,
    output wire                            adv,
    output wire                            adv_next_early,
    input  wire                            in_valid,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    input  wire [             NUM_SEG-1:0] in_dlast,
    input  wire [           4*NUM_SEG-1:0] in_dlast_pos,
    input  wire [  MAX_SOF*`ORB_REC_W-1:0] in_rec,
    input  wire [             MAX_SOF-1:0] in_ret,
    input  wire [         MAX_SOF*128-1:0] in_tag,
    output wire                            m_etx_valid,
    output wire [         `ORB_CHAN_W-1:0] m_etx_chan,
    input  wire                            m_etx_ready,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] m_etx_data,
    output wire [             NUM_SEG-1:0] m_etx_sop,
    output wire [             NUM_SEG-1:0] m_etx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_etx_empty,
    output wire [             NUM_SEG-1:0] m_etx_err,
    output reg  [             MAX_SOF-1:0] rec_valid,
    output reg  [  MAX_SOF*`ORB_REC_W-1:0] rec,
    output reg  [             MAX_SOF-1:0] ret_valid,
    output reg  [   MAX_SOF*`ORB_SA_W-1:0] ret_sa
);

  // The decision of a cycle sets adv two cycles later, and one beat leaves a
  // cycle at most, so a limit two above that of a rule on the next count (3)
  // never stops the pipeline where that rule would advance. The skid holds
  // the limit and three cycles of one push.
  localparam integer SKID_LIMIT = 5;
  localparam integer SKID = SKID_LIMIT + 3;
  localparam integer SKID_W = 3;
  localparam integer CNT_W = $clog2(NUM_SEG + 1);
  localparam [SKID_W:0] SKID_MOST = SKID_LIMIT[SKID_W:0];
  localparam integer BEAT_W = `ORB_CHAN_W + `ORB_SEG_W * NUM_SEG + NUM_SEG * (3 + `ORB_EMPTY_W);
  localparam integer COPIES = NUM_SEG + 1;

  // Channelized mode, never in a build of one channel
  wire chan_on = (NUM_CHAN > 1) && chan_en;

  // Back advance, one copy per lane beside the one that leaves
  wire [COPIES:0] adv_copy;

  // Insert stage
  reg ins_valid_reg;
  reg [`ORB_CHAN_W-1:0] ins_chan_reg;
  reg [`ORB_SEG_W*NUM_SEG-1:0] ins_data_reg;
  reg [NUM_SEG-1:0] ins_sop_reg;
  reg [NUM_SEG-1:0] ins_eop_reg;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] ins_empty_reg;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] eop_empty_mask;
  reg [NUM_SEG-1:0] ins_err_reg;

  // Tag bytes left over for the next beat of each channel
  reg [NUM_CHAN-1:0] carry_valid_reg;
  reg [NUM_CHAN*4-1:0] carry_pos_reg;
  reg [NUM_CHAN*128-1:0] carry_tag_reg;

  // Output skid buffer
  reg [SKID*BEAT_W-1:0] skid_reg;
  reg [SKID_W-1:0] skid_wr_reg;
  reg [SKID_W-1:0] skid_rd_reg;
  reg [SKID_W:0] skid_count_reg;

  reg [`ORB_SEG_W*NUM_SEG-1:0] ins_data;
  reg prev_on;
  reg [3:0] prev_pos;
  reg [127:0] prev_tag;
  reg [127:0] cur_tag;
  reg [3:0] cur_pos;
  reg [4:0] index;
  reg [CNT_W-1:0] end_count;
  reg [`ORB_CHAN_W-1:0] chan;

  wire adv_own = adv_copy[NUM_SEG];
  wire push = adv_own && ins_valid_reg;
  wire pop = m_etx_valid && m_etx_ready;
  wire [SKID_W:0] skid_next = skid_count_reg + {{SKID_W{1'b0}}, push} - {{SKID_W{1'b0}}, pop};

  // Place each tag right after its last secure-data byte
  always @(*) begin : tag_insert
    integer k;
    integer b;
    integer t;
    ins_data = in_data;
    chan = chan_on ? in_chan : {`ORB_CHAN_W{1'b0}};
    prev_on = carry_valid_reg[0];
    prev_pos = carry_pos_reg[0+:4];
    prev_tag = carry_tag_reg[0+:128];
    for (k = 1; k < NUM_CHAN; k = k + 1) begin
      if (chan == k[`ORB_CHAN_W-1:0]) begin
        prev_on  = carry_valid_reg[k];
        prev_pos = carry_pos_reg[4*k+:4];
        prev_tag = carry_tag_reg[128*k+:128];
      end
    end
    cur_tag = 128'd0;
    cur_pos = 4'd0;
    index = 5'd0;
    t = 0;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      cur_pos = in_dlast_pos[4*k+:4];
      cur_tag = (t < MAX_SOF) ? in_tag[128*t+:128] : 128'd0;
      for (b = 0; b < 16; b = b + 1) begin
        if (in_dlast[k] && b > cur_pos) begin
          index = b[4:0] - {1'b0, cur_pos} - 5'd1;
          ins_data[128*k+8*b+:8] = cur_tag[127-8*index-:8];
        end else if (prev_on && b <= prev_pos) begin
          index = 5'd15 - {1'b0, prev_pos} + b[4:0];
          ins_data[128*k+8*b+:8] = prev_tag[127-8*index-:8];
        end
      end
      prev_on  = in_dlast[k];
      prev_pos = cur_pos;
      prev_tag = cur_tag;
      if (in_dlast[k]) t = t + 1;
    end
  end

  always @(posedge clk) begin : carry_flags
    integer c;
    if (rst) begin
      carry_valid_reg <= {NUM_CHAN{1'b0}};
    end else if (adv_own && in_valid) begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (chan == c[`ORB_CHAN_W-1:0]) carry_valid_reg[c] <= prev_on;
      end
    end
  end

  always @(posedge clk) begin : carry_data
    integer c;
    if (adv_own && in_valid) begin
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (chan == c[`ORB_CHAN_W-1:0]) begin
          carry_pos_reg[4*c+:4] <= prev_pos;
          carry_tag_reg[128*c+:128] <= prev_tag;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ins_valid_reg <= 1'b0;
      ins_chan_reg  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv_own) begin
      ins_valid_reg <= in_valid;
      ins_chan_reg  <= chan;
    end
  end

  // Clear empty and err away from frame ends
  always @(*) begin : side_mask
    integer k;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      eop_empty_mask[`ORB_EMPTY_W*k+:`ORB_EMPTY_W] = {`ORB_EMPTY_W{in_eop[k]}};
    end
  end

  always @(posedge clk) begin : insert_lanes
    integer k;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (adv_copy[k]) begin
        ins_data_reg[`ORB_SEG_W*k+:`ORB_SEG_W] <= ins_data[`ORB_SEG_W*k+:`ORB_SEG_W];
        ins_sop_reg[k] <= in_sop[k];
        ins_eop_reg[k] <= in_eop[k];
        ins_empty_reg[`ORB_EMPTY_W*k+:`ORB_EMPTY_W] <=
            in_empty[`ORB_EMPTY_W*k+:`ORB_EMPTY_W] & eop_empty_mask[`ORB_EMPTY_W*k+:`ORB_EMPTY_W];
        ins_err_reg[k] <= in_err[k] & in_eop[k];
      end
    end
  end

  // Count frame ends
  always @(*) begin : end_count_sum
    integer k;
    end_count = {CNT_W{1'b0}};
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (in_eop[k]) end_count = end_count + 1'b1;
    end
  end

  // Records and retirement as each frame end passes
  always @(posedge clk) begin : record_out
    integer s;
    if (rst) begin
      rec_valid <= {MAX_SOF{1'b0}};
      ret_valid <= {MAX_SOF{1'b0}};
    end else begin
      for (s = 0; s < MAX_SOF; s = s + 1) begin
        rec_valid[s] <= adv_own && in_valid && (s[CNT_W-1:0] < end_count);
        ret_valid[s] <= adv_own && in_valid && (s[CNT_W-1:0] < end_count) && in_ret[s];
      end
    end
  end

  always @(posedge clk) begin : record_data
    integer s;
    rec <= in_rec;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      ret_sa[s*`ORB_SA_W+:`ORB_SA_W] <= in_rec[s*`ORB_REC_W+17+:`ORB_SA_W];
    end
  end

  // Decide the back advance of two cycles later from the registered skid
  // count alone, so that m_etx_ready never reaches the enable copies of the
  // GCM core. The copies load the decision in reset too, so it is held at
  // the reset value of adv there.
  reg adv_next_reg;
  assign adv_next_early = !rst && (skid_count_reg <= SKID_MOST);

  always @(posedge clk) begin
    if (rst) begin
      skid_wr_reg    <= {SKID_W{1'b0}};
      skid_rd_reg    <= {SKID_W{1'b0}};
      skid_count_reg <= {(SKID_W + 1) {1'b0}};
      adv_next_reg   <= 1'b0;
    end else begin
      if (push) skid_wr_reg <= skid_wr_reg + 1'b1;
      if (pop) skid_rd_reg <= skid_rd_reg + 1'b1;
      skid_count_reg <= skid_next;
      adv_next_reg   <= adv_next_early;
    end
  end

  // Copy the back advance for each lane and for the output
  orb_copy_reg #(
      .COPIES(COPIES + 1),
      .RESET (1)
  ) adv_copies (
      .clk(clk),
      .rst(rst),
      .d  (adv_next_reg),
      .q  (adv_copy)
  );

  assign adv = adv_copy[COPIES];

  always @(posedge clk) begin
    if (push) begin
      skid_reg[skid_wr_reg*BEAT_W+:BEAT_W] <= {
        ins_chan_reg, ins_data_reg, ins_sop_reg, ins_eop_reg, ins_empty_reg, ins_err_reg
      };
    end
  end

  // The skid buffer has no reset, so the frame marks are cleared while it is
  // empty, and leave reset known
  wire [NUM_SEG-1:0] head_sop;
  wire [NUM_SEG-1:0] head_eop;
  wire [NUM_SEG-1:0] head_err;
  wire [`ORB_CHAN_W-1:0] head_chan;
  assign m_etx_valid = skid_count_reg != {(SKID_W + 1) {1'b0}};
  assign {head_chan, m_etx_data, head_sop, head_eop, m_etx_empty, head_err} =
      skid_reg[skid_rd_reg*BEAT_W+:BEAT_W];
  assign m_etx_chan = head_chan & {`ORB_CHAN_W{m_etx_valid}};
  assign m_etx_sop = head_sop & {NUM_SEG{m_etx_valid}};
  assign m_etx_eop = head_eop & {NUM_SEG{m_etx_valid}};
  assign m_etx_err = head_err & {NUM_SEG{m_etx_valid}};

endmodule
