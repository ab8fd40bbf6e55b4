// GHASH unit

`include "orb_macsec_defs.vh"

module orb_ghash #(
    parameter NUM_SEG  = 8,
    parameter MAX_SOF  = 2,
    parameter NUM_CHAN = 1,
    parameter NEXT_SEG = 0
) (
    input clk,
    input rst,
    input adv_next,

    input                           in_valid,
    input [        `ORB_CHAN_W-1:0] in_chan,
    input [        `ORB_CHAN_W-1:0] in_next_chan,
    input [        128*NUM_SEG-1:0] in_data,
    input [            NUM_SEG-1:0] in_sop,
    input [            NUM_SEG-1:0] in_dlast,
    input [          4*NUM_SEG-1:0] in_dlast_pos,
    input [MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input [        MAX_SOF*128-1:0] in_ej0,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only with NEXT_SEG set
    input [                  127:0] in_next,
    input                           in_next_dlast,
    input [                    3:0] in_next_pos,
    input                           in_next_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output [           MAX_SOF-1:0] hpw_rd_en,
    output [ MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr,
    input  [MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data,

    output                   out_valid,
    output [    NUM_SEG-1:0] out_tag_valid,
    output [MAX_SOF*128-1:0] out_tag,
    output                   out_next_tag
);

  localparam FRAME_W = $clog2(MAX_SOF + 1);
  localparam NUM_FRAME = MAX_SOF + 1;
  localparam CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Reverse a polynomial into a block value
  function automatic [127:0] block_of_poly;
    input [127:0] poly;
    integer i;
    begin
      for (i = 0; i < 128; i = i + 1) begin
        block_of_poly[i] = poly[127-i];
      end
    end
  endfunction

  wire                       blk_valid;
  wire [    `ORB_CHAN_W-1:0] blk_chan;
  wire [        NUM_SEG-1:0] blk_tag_valid;
  wire [        NUM_SEG-1:0] blk_lane_valid;
  wire [    128*NUM_SEG-1:0] blk_lane_x;
  wire [    128*NUM_SEG-1:0] blk_lane_h;
  wire [NUM_SEG*FRAME_W-1:0] blk_lane_frame;
  wire [        FRAME_W-1:0] blk_open_frame;
  wire [              127:0] blk_acc_h;
  wire [        MAX_SOF-1:0] blk_end_valid;
  wire [MAX_SOF*FRAME_W-1:0] blk_end_frame;
  wire [    MAX_SOF*128-1:0] blk_end_x;
  wire [    MAX_SOF*128-1:0] blk_end_len;
  wire [    MAX_SOF*128-1:0] blk_end_h;
  wire [    MAX_SOF*128-1:0] blk_end_ej0;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only with NEXT_SEG set
  wire                       blk_next_tag;
  wire [        MAX_SOF-1:0] blk_next_slot;
  wire [              127:0] blk_next_x;
  wire [              127:0] blk_next_h;
  wire [              127:0] blk_next_pow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Align blocks and fetch powers
  orb_ghash_align #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(NEXT_SEG)
  ) u_align (
      .clk           (clk),
      .rst           (rst),
      .adv_next      (adv_next),
      .in_valid      (in_valid),
      .in_chan       (in_chan),
      .in_next_chan  (in_next_chan),
      .in_data       (in_data),
      .in_sop        (in_sop),
      .in_dlast      (in_dlast),
      .in_dlast_pos  (in_dlast_pos),
      .in_desc       (in_desc),
      .in_ej0        (in_ej0),
      .hpw_rd_en     (hpw_rd_en),
      .hpw_rd_addr   (hpw_rd_addr),
      .hpw_rd_data   (hpw_rd_data),
      .blk_valid     (blk_valid),
      .blk_chan      (blk_chan),
      .blk_tag_valid (blk_tag_valid),
      .blk_lane_valid(blk_lane_valid),
      .blk_lane_x    (blk_lane_x),
      .blk_lane_h    (blk_lane_h),
      .blk_lane_frame(blk_lane_frame),
      .blk_open_frame(blk_open_frame),
      .blk_acc_h     (blk_acc_h),
      .blk_end_valid (blk_end_valid),
      .blk_end_frame (blk_end_frame),
      .blk_end_x     (blk_end_x),
      .blk_end_len   (blk_end_len),
      .blk_end_h     (blk_end_h),
      .blk_end_ej0   (blk_end_ej0),
      .in_next       (in_next),
      .in_next_dlast (in_next_dlast),
      .in_next_pos   (in_next_pos),
      .in_next_end   (in_next_end),
      .blk_next_tag  (blk_next_tag),
      .blk_next_slot (blk_next_slot),
      .blk_next_x    (blk_next_x),
      .blk_next_h    (blk_next_h),
      .blk_next_pow  (blk_next_pow)
  );

  // Multiply each lane by its power
  wire [255*NUM_SEG-1:0] lane_product;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_SEG; lane = lane + 1) begin : gen_lane
      orb_gf128_mul_pipe #(
          .REDUCE(0)
      ) u_mul (
          .clk(clk),
          .adv_next(adv_next),
          .a(blk_lane_x[128*lane+:128]),
          .b(blk_lane_h[128*lane+:128]),
          .p(lane_product[255*lane+:255])
      );
    end
  endgenerate

  // Carry lane owners beside the products
  wire [        NUM_SEG-1:0] m_lane_valid;
  wire [NUM_SEG*FRAME_W-1:0] m_lane_frame;

  orb_delay #(
      .WIDTH(NUM_SEG * (1 + FRAME_W)),
      .DEPTH(2),
      .RESET(1)
  ) u_lane_delay (
      .clk(clk),
      .rst(rst),
      .adv_next(adv_next),
      .in_data({blk_lane_valid, blk_lane_frame}),
      .out_data({m_lane_valid, m_lane_frame})
  );

  // Fold and reduce the products of each frame
  reg [255*NUM_FRAME-1:0] fold;
  wire [128*NUM_FRAME-1:0] frame_sum;
  integer k;
  integer f;

  always @* begin
    fold = {255 * NUM_FRAME{1'b0}};
    for (f = 0; f < NUM_FRAME; f = f + 1) begin
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        if (m_lane_valid[k] && m_lane_frame[k*FRAME_W+:FRAME_W] == f[FRAME_W-1:0]) begin
          fold[255*f+:255] = fold[255*f+:255] ^ lane_product[255*k+:255];
        end
      end
    end
  end

  genvar frame;
  generate
    for (frame = 0; frame < NUM_FRAME; frame = frame + 1) begin : gen_reduce
      orb_gf128_reduce u_reduce (
          .p(fold[255*frame+:255]),
          .r(frame_sum[128*frame+:128])
      );
    end
  endgenerate

  reg  [128*NUM_FRAME-1:0] f_sum_reg;
  wire [              1:0] adv_copy;
  wire                     sum_adv = adv_copy[0];
  wire                     acc_adv = adv_copy[1];

  // Copy the hold enable for the sums and for the accumulator
  orb_copy_reg #(
      .COPIES(2),
      .RESET (0)
  ) adv_copies (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next),
      .q  (adv_copy)
  );

  always @(posedge clk) begin
    if (sum_adv) begin
      f_sum_reg <= frame_sum;
    end
  end

  // Bring the frame controls to the accumulator
  wire               f_valid;
  wire [FRAME_W-1:0] f_open_frame;
  wire [      127:0] f_acc_h;

  orb_delay #(
      .WIDTH(1),
      .DEPTH(3),
      .RESET(1)
  ) u_valid_delay (
      .clk(clk),
      .rst(rst),
      .adv_next(adv_next),
      .in_data(blk_valid),
      .out_data(f_valid)
  );

  orb_delay #(
      .WIDTH(FRAME_W),
      .DEPTH(3),
      .RESET(1)
  ) u_open_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (blk_open_frame),
      .out_data(f_open_frame)
  );

  orb_delay #(
      .WIDTH(128),
      .DEPTH(3),
      .RESET(0)
  ) u_acc_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (blk_acc_h),
      .out_data(f_acc_h)
  );

  // Bring the channel to the accumulator, and the next beat's a cycle ahead
  wire [`ORB_CHAN_W-1:0] m_chan;
  /* verilator lint_off UNUSEDSIGNAL */
  // A build with fewer channels reads only the low bits
  wire [`ORB_CHAN_W-1:0] f_chan;
  /* verilator lint_on UNUSEDSIGNAL */

  orb_delay #(
      .WIDTH(`ORB_CHAN_W),
      .DEPTH(2),
      .RESET(1)
  ) u_next_chan_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (blk_chan),
      .out_data(m_chan)
  );

  orb_delay #(
      .WIDTH(`ORB_CHAN_W),
      .DEPTH(1),
      .RESET(1)
  ) u_chan_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (m_chan),
      .out_data(f_chan)
  );

  // Fold the frame carried across beats. The product, XOR and select form
  // the one-cycle loop, so the power comes straight from a register. Each
  // channel keeps its own sum. The next beat's sum is picked a cycle ahead,
  // so the loop sees one 2:1 select whether or not the channel changes.
  reg  [            127:0] acc_reg;
  reg  [ NUM_CHAN*128-1:0] acc_chan_reg;
  reg  [128*NUM_FRAME-1:0] y_reg;
  wire [            127:0] acc_product;
  wire [            127:0] carried_sum;
  wire [       CHAN_W-1:0] f_index = f_chan[CHAN_W-1:0];
  wire [       CHAN_W-1:0] m_index = m_chan[CHAN_W-1:0];
  wire                     acc_forward = f_valid && (NUM_CHAN == 1 || f_index == m_index);
  wire                     acc_carried = f_open_frame == {FRAME_W{1'b0}};
  wire [            127:0] acc_opened = f_sum_reg[128*f_open_frame+:128];
  reg  [            127:0] acc_stored;

  always @* begin : pick_acc
    integer c;
    acc_stored = acc_reg;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && m_index == c[CHAN_W-1:0]) acc_stored = acc_chan_reg[128*c+:128];
    end
  end

  orb_gf128_mul u_acc_mul (
      .a(acc_reg),
      .b(f_acc_h),
      .r(acc_product)
  );

  assign carried_sum = acc_product ^ f_sum_reg[127:0];

  always @(posedge clk) begin : keep_acc
    integer c;
    if (acc_adv) begin
      y_reg <= {f_sum_reg[128*NUM_FRAME-1:128], carried_sum};
      if (acc_forward && acc_carried) begin
        acc_reg <= carried_sum;
      end else begin
        acc_reg <= acc_forward ? acc_opened : acc_stored;
      end
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (f_valid && f_index == c[CHAN_W-1:0])
          acc_chan_reg[128*c+:128] <= acc_carried ? carried_sum : acc_opened;
      end
    end
  end

  // Bring the last blocks to the final units
  wire [MAX_SOF*FRAME_W-1:0] y_end_frame;
  wire [    MAX_SOF*128-1:0] y_end_x;
  wire [    MAX_SOF*128-1:0] y_end_h;
  wire [    MAX_SOF*128-1:0] y_end_len;
  wire [    MAX_SOF*128-1:0] y_end_len_own;
  wire [    MAX_SOF*128-1:0] y_next_len;
  wire [    MAX_SOF*128-1:0] y_first_h;
  wire [    MAX_SOF*128-1:0] u_end_h;
  wire [    MAX_SOF*128-1:0] u_end_len;
  wire [    MAX_SOF*128-1:0] s_end_ej0;
  wire                       s_valid;
  wire [        NUM_SEG-1:0] s_tag_valid;
  wire [        MAX_SOF-1:0] s_end_valid;

  orb_delay #(
      .WIDTH(MAX_SOF * FRAME_W),
      .DEPTH(4),
      .RESET(1)
  ) u_owner_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (blk_end_frame),
      .out_data(y_end_frame)
  );

  orb_delay #(
      .WIDTH(MAX_SOF * 384),
      .DEPTH(4),
      .RESET(0)
  ) u_end_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data ({blk_end_x, blk_end_h, blk_end_len}),
      .out_data({y_end_x, y_end_h, y_end_len_own})
  );

  orb_delay #(
      .WIDTH(MAX_SOF * 256),
      .DEPTH(2),
      .RESET(0)
  ) u_second_delay (
      .clk(clk),
      .rst(rst),
      .adv_next(adv_next),
      .in_data({y_end_h, y_end_len}),
      .out_data({u_end_h, u_end_len})
  );

  orb_delay #(
      .WIDTH(MAX_SOF * 128),
      .DEPTH(8),
      .RESET(0)
  ) u_ej0_delay (
      .clk(clk),
      .rst(rst),
      .adv_next(adv_next),
      .in_data(blk_end_ej0),
      .out_data(s_end_ej0)
  );

  orb_delay #(
      .WIDTH(1 + NUM_SEG + MAX_SOF),
      .DEPTH(8),
      .RESET(1)
  ) u_tag_delay (
      .clk(clk),
      .rst(rst),
      .adv_next(adv_next),
      .in_data({blk_valid, blk_tag_valid, blk_end_valid}),
      .out_data({s_valid, s_tag_valid, s_end_valid})
  );

  genvar slot;

  // Weight the second block of a frame finished from the next segment by H
  // and add it to that frame's length block. The frame's first block then
  // takes H^2 in its final unit.
  generate
    if (NEXT_SEG != 0) begin : gen_next
      /* verilator lint_off UNUSEDSIGNAL */
      // The reducing multiplier leaves the top 127 bits zero
      wire [254:0] next_product;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [127:0] y_next_product;
      wire [127:0] y_next_pow;
      wire [MAX_SOF-1:0] y_next_slot;

      orb_gf128_mul_pipe #(
          .REDUCE(1)
      ) u_next_mul (
          .clk(clk),
          .adv_next(adv_next),
          .a(blk_next_x),
          .b(blk_next_h),
          .p(next_product)
      );

      orb_delay #(
          .WIDTH(128),
          .DEPTH(2),
          .RESET(0)
      ) u_next_product_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_next),
          .in_data (next_product[127:0]),
          .out_data(y_next_product)
      );

      orb_delay #(
          .WIDTH(128),
          .DEPTH(4),
          .RESET(0)
      ) u_next_power_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_next),
          .in_data (blk_next_pow),
          .out_data(y_next_pow)
      );

      orb_delay #(
          .WIDTH(MAX_SOF),
          .DEPTH(4),
          .RESET(1)
      ) u_next_slot_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_next),
          .in_data (blk_next_slot),
          .out_data(y_next_slot)
      );

      orb_delay #(
          .WIDTH(1),
          .DEPTH(8),
          .RESET(1)
      ) u_next_tag_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_next),
          .in_data (blk_next_tag),
          .out_data(out_next_tag)
      );

      for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin : gen_next_len
        assign y_next_len[128*slot+:128] = {128{y_next_slot[slot]}} & y_next_product;
        assign y_first_h[128*slot+:128]  = y_next_slot[slot] ? y_next_pow : y_end_h[128*slot+:128];
      end
    end else begin : gen_no_next
      assign y_next_len = {MAX_SOF * 128{1'b0}};
      assign y_first_h = y_end_h;
      assign out_next_tag = 1'b0;
    end
  endgenerate

  assign y_end_len = y_end_len_own ^ y_next_len;

  // Final units
  generate
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin : gen_final
      wire [FRAME_W-1:0] owner = y_end_frame[slot*FRAME_W+:FRAME_W];
      wire [127:0] first_in = y_reg[128*owner+:128] ^ y_end_x[128*slot+:128];
      /* verilator lint_off UNUSEDSIGNAL */
      // The reducing multipliers leave the top 127 bits zero
      wire [254:0] first_product;
      wire [254:0] second_product;
      /* verilator lint_on UNUSEDSIGNAL */

      orb_gf128_mul_pipe #(
          .REDUCE(1)
      ) u_first (
          .clk(clk),
          .adv_next(adv_next),
          .a(first_in),
          .b(y_first_h[128*slot+:128]),
          .p(first_product)
      );

      orb_gf128_mul_pipe #(
          .REDUCE(1)
      ) u_second (
          .clk(clk),
          .adv_next(adv_next),
          .a(first_product[127:0] ^ u_end_len[128*slot+:128]),
          .b(u_end_h[128*slot+:128]),
          .p(second_product)
      );

      assign out_tag[128*slot+:128] = {128{s_end_valid[slot]}} & (block_of_poly(
          second_product[127:0]
      ) ^ s_end_ej0[128*slot+:128]);
    end
  endgenerate

  assign out_valid     = s_valid;
  assign out_tag_valid = s_tag_valid;

endmodule
