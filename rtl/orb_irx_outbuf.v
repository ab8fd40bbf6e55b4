// Ingress output skid buffer

`include "orb_macsec_defs.vh"

module orb_irx_outbuf #(
    parameter NUM_SEG = 8
) (
    input  wire                            clk,
    input  wire                            rst,
    output reg                             adv,
    output wire                            adv_next_early,
    input  wire                            in_valid,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [         128*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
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

  // Limit on the registered count. The decision of a cycle sets adv two
  // cycles later, and one beat leaves a cycle at most, so a limit two above
  // that of a rule on the next count (2) never stops the pipeline in a state
  // where that rule would advance.
  localparam integer LIMIT = 4;

  // The pushes of the cycle of a decision, of the cycle after it and of the
  // cycle it governs are not in the count, and the strip pushes one beat a
  // cycle at most
  localparam integer DEPTH = LIMIT + 3;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam integer LAST = DEPTH - 1;
  localparam BEAT_W = `ORB_CHAN_W + 128 * NUM_SEG + (3 + `ORB_EMPTY_W) * NUM_SEG;

  reg [BEAT_W-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W-1:0] wr_ptr;
  reg [CNT_W-1:0] count;

  wire push = in_valid;
  wire pop = m_valid && m_ready;
  wire [CNT_W-1:0] count_next = count + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
  assign overflow = count_next > DEPTH[CNT_W-1:0];

  // Wrap the pointers at the last entry
  wire [PTR_W-1:0] wr_ptr_inc = (wr_ptr == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
  wire [PTR_W-1:0] rd_ptr_inc = (rd_ptr == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;

  // Decide the advance of two cycles later from the registered count alone,
  // so that neither m_ready nor the strip's valid reaches the enable copies
  // of the GCM core. Hold the decision at the reset value of adv, because
  // the copies load it in reset too.
  reg adv_next_reg;
  assign adv_next_early = !rst && (count <= LIMIT[CNT_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      rd_ptr       <= {PTR_W{1'b0}};
      wr_ptr       <= {PTR_W{1'b0}};
      count        <= {CNT_W{1'b0}};
      adv_next_reg <= 1'b0;
      adv          <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr_inc;
      if (pop) rd_ptr <= rd_ptr_inc;
      count        <= count_next;
      adv_next_reg <= adv_next_early;
      adv          <= adv_next_reg;
    end
  end

  // Clear empty and err away from frame ends
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] eop_empty_mask;
  always @* begin : side_mask
    integer k;
    for (k = 0; k < NUM_SEG; k = k + 1)
    eop_empty_mask[`ORB_EMPTY_W*k+:`ORB_EMPTY_W] = {`ORB_EMPTY_W{in_eop[k]}};
  end

  // Store the beat
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= {in_chan, in_err & in_eop, in_empty & eop_empty_mask, in_eop, in_sop, in_data};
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
