// Ingress output skid buffer

`include "orb_macsec_defs.vh"

module orb_irx_outbuf #(
    parameter NUM_SEG = 8
) (
    input  wire                            clk,
    input  wire                            rst,
    output reg                             adv,
    output wire                            adv_next,
    input  wire                            in_valid,
    input  wire [         128*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    output wire                            m_valid,
    input  wire                            m_ready,
    output wire [         128*NUM_SEG-1:0] m_data,
    output wire [             NUM_SEG-1:0] m_sop,
    output wire [             NUM_SEG-1:0] m_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_empty,
    output wire [             NUM_SEG-1:0] m_err,
    output wire                            overflow
);

  // Advance is registered, so one more beat can arrive after it falls
  localparam DEPTH = 4;
  localparam BEAT_W = 128 * NUM_SEG + (3 + `ORB_EMPTY_W) * NUM_SEG;

  reg [BEAT_W-1:0] mem[0:DEPTH-1];
  reg [1:0] rd_ptr;
  reg [1:0] wr_ptr;
  reg [2:0] count;

  wire push = in_valid;
  wire pop = m_valid && m_ready;
  wire [2:0] count_next = count + {2'd0, push} - {2'd0, pop};
  assign overflow = push && !pop && (count == DEPTH);

  // Hold adv_next at the reset value of adv, because the GCM core's enable
  // copies load it in reset too
  assign adv_next = !rst && (count_next <= 3'd2);

  always @(posedge clk) begin
    if (rst) begin
      rd_ptr <= 2'd0;
      wr_ptr <= 2'd0;
      count  <= 3'd0;
      adv    <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 2'd1;
      if (pop) rd_ptr <= rd_ptr + 2'd1;
      count <= count_next;
      adv   <= adv_next;
    end
  end

  // Clear empty and err away from frame ends
  reg [`ORB_EMPTY_W*NUM_SEG-1:0] eop_empty_mask;
  always @* begin : side_mask
    integer k;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      eop_empty_mask[`ORB_EMPTY_W*k+:`ORB_EMPTY_W] = {`ORB_EMPTY_W{in_eop[k]}};
    end
  end

  always @(posedge clk) begin
    if (push) mem[wr_ptr] <= {in_err & in_eop, in_empty & eop_empty_mask, in_eop, in_sop, in_data};
  end

  // The array has no reset, so the frame marks are cleared while no beat is
  // held, and leave reset known
  wire [NUM_SEG-1:0] head_err;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] head_empty;
  wire [NUM_SEG-1:0] head_eop;
  wire [NUM_SEG-1:0] head_sop;
  assign m_valid = (count != 3'd0);
  assign {head_err, head_empty, head_eop, head_sop, m_data} = mem[rd_ptr];
  assign m_err = head_err & {NUM_SEG{m_valid}};
  assign m_empty = head_empty & {`ORB_EMPTY_W * NUM_SEG{m_valid}};
  assign m_eop = head_eop & {NUM_SEG{m_valid}};
  assign m_sop = head_sop & {NUM_SEG{m_valid}};

endmodule
