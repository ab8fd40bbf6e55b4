// Ingress output skid buffer

`include "orb_macsec_defs.vh"

module orb_irx_outbuf #(
    parameter NUM_SEG  = 8,
    parameter NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            chan_en,
    output reg                             adv,
    output wire                            adv_next,
    input  wire                            in_valid,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [         128*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    input  wire                            in2_valid,
    input  wire [         128*NUM_SEG-1:0] in2_data,
    input  wire [             NUM_SEG-1:0] in2_sop,
    input  wire [             NUM_SEG-1:0] in2_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in2_empty,
    input  wire [             NUM_SEG-1:0] in2_err,
    output wire                            m_valid,
    input  wire                            m_ready,
    output wire [         `ORB_CHAN_W-1:0] m_chan,
    output wire [         128*NUM_SEG-1:0] m_data,
    output wire [             NUM_SEG-1:0] m_sop,
    output wire [             NUM_SEG-1:0] m_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_empty,
    output wire [             NUM_SEG-1:0] m_err,
    output wire                            overflow
);

  // Advance is registered, so one more cycle of input can arrive after it
  // falls. In channelized mode a cycle can bring two beats, and the extra
  // entries absorb the beats that the strip stage releases in pairs.
  localparam DEPTH = (NUM_CHAN > 1) ? 8 : 4;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam integer BASE_LIMIT = 2;
  localparam integer CHAN_LIMIT = DEPTH - 2;
  localparam BEAT_W = `ORB_CHAN_W + 128 * NUM_SEG + (3 + `ORB_EMPTY_W) * NUM_SEG;

  reg [BEAT_W-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W-1:0] wr_ptr;
  reg [CNT_W-1:0] count;

  wire push = in_valid;
  wire push2 = in_valid && in2_valid;
  wire pop = m_valid && m_ready;
  wire [CNT_W-1:0] count_next = count + {{(CNT_W - 1) {1'b0}}, push} +
      {{(CNT_W - 1) {1'b0}}, push2} - {{(CNT_W - 1) {1'b0}}, pop};
  wire [CNT_W-1:0] limit = chan_en ? CHAN_LIMIT[CNT_W-1:0] : BASE_LIMIT[CNT_W-1:0];
  assign overflow = count_next > DEPTH[CNT_W-1:0];

  // Hold adv_next at the reset value of adv, because the GCM core's enable
  // copies load it in reset too
  assign adv_next = !rst && (count_next <= limit);

  always @(posedge clk) begin
    if (rst) begin
      rd_ptr <= {PTR_W{1'b0}};
      wr_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
      adv    <= 1'b0;
    end else begin
      wr_ptr <= wr_ptr + {{(PTR_W - 1) {1'b0}}, push} + {{(PTR_W - 1) {1'b0}}, push2};
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count_next;
      adv   <= adv_next;
    end
  end

  // Clear empty and err away from frame ends
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] eop_empty_mask;
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] eop_empty_mask2;
  always @* begin : side_mask
    integer k;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      eop_empty_mask[`ORB_EMPTY_W*k+:`ORB_EMPTY_W]  = {`ORB_EMPTY_W{in_eop[k]}};
      eop_empty_mask2[`ORB_EMPTY_W*k+:`ORB_EMPTY_W] = {`ORB_EMPTY_W{in2_eop[k]}};
    end
  end

  // Both beats of a cycle belong to one channel, the held one first
  wire [PTR_W-1:0] wr_ptr2 = wr_ptr + 1'b1;
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= {in_chan, in_err & in_eop, in_empty & eop_empty_mask, in_eop, in_sop, in_data};
    end
    if (push2) begin
      mem[wr_ptr2] <= {
        in_chan, in2_err & in2_eop, in2_empty & eop_empty_mask2, in2_eop, in2_sop, in2_data
      };
    end
  end

  // The array has no reset, so the frame marks are cleared while no beat is
  // held, and leave reset known
  wire [`ORB_CHAN_W-1:0] head_chan;
  wire [NUM_SEG-1:0] head_err;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] head_empty;
  wire [NUM_SEG-1:0] head_eop;
  wire [NUM_SEG-1:0] head_sop;
  assign m_valid = (count != {CNT_W{1'b0}});
  assign {head_chan, head_err, head_empty, head_eop, head_sop, m_data} = mem[rd_ptr];
  assign m_chan = head_chan & {`ORB_CHAN_W{m_valid}};
  assign m_err = head_err & {NUM_SEG{m_valid}};
  assign m_empty = head_empty & {`ORB_EMPTY_W * NUM_SEG{m_valid}};
  assign m_eop = head_eop & {NUM_SEG{m_valid}};
  assign m_sop = head_sop & {NUM_SEG{m_valid}};

endmodule
