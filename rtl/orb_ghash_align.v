// GHASH block alignment

`include "orb_macsec_defs.vh"

module orb_ghash_align #(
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
    /* verilator lint_off UNUSEDSIGNAL */
    // A build with fewer channels reads only the low bits
    input [        `ORB_CHAN_W-1:0] in_next_chan,
    /* verilator lint_on UNUSEDSIGNAL */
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

    output                                 blk_valid,
    output [              `ORB_CHAN_W-1:0] blk_chan,
    output [                  NUM_SEG-1:0] blk_tag_valid,
    output [                  NUM_SEG-1:0] blk_lane_valid,
    output [              128*NUM_SEG-1:0] blk_lane_x,
    output [              128*NUM_SEG-1:0] blk_lane_h,
    output [NUM_SEG*$clog2(MAX_SOF+1)-1:0] blk_lane_frame,
    output [        $clog2(MAX_SOF+1)-1:0] blk_open_frame,
    output [                        127:0] blk_acc_h,
    output [                  MAX_SOF-1:0] blk_end_valid,
    output [MAX_SOF*$clog2(MAX_SOF+1)-1:0] blk_end_frame,
    output [              MAX_SOF*128-1:0] blk_end_x,
    output [              MAX_SOF*128-1:0] blk_end_len,
    output [              MAX_SOF*128-1:0] blk_end_h,
    output [              MAX_SOF*128-1:0] blk_end_ej0,
    output                                 blk_next_tag,
    output [                  MAX_SOF-1:0] blk_next_slot,
    output [                        127:0] blk_next_x,
    output [                        127:0] blk_next_h,
    output [                        127:0] blk_next_pow
);

  localparam FRAME_W = $clog2(MAX_SOF + 1);
  localparam SEG_W = (NUM_SEG > 1) ? $clog2(NUM_SEG) : 1;
  localparam INDEX_W = 10;
  localparam NUM_FRAME = MAX_SOF + 1;
  localparam CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;
  localparam OPEN_W = 2 + 3 + 4 + 7 + INDEX_W;

  localparam LANE_NONE = 2'd0;
  localparam LANE_FULL = 2'd1;
  localparam LANE_TAIL = 2'd2;
  localparam LANE_FUNNEL = 2'd3;

  localparam END_A = 2'd0;
  localparam END_C_SEG = 2'd1;
  localparam END_C_FUNNEL = 2'd2;

  localparam NEXT_A = 2'd0;
  localparam NEXT_SPLIT = 2'd1;
  localparam NEXT_FUNNEL = 2'd2;
  localparam NEXT_FUNNEL_SPLIT = 2'd3;

  // Reverse a block value into polynomial order
  function automatic [127:0] poly_of_block;
    input [127:0] block;
    integer i;
    begin
      for (i = 0; i < 128; i = i + 1) begin
        poly_of_block[i] = block[127-i];
      end
    end
  endfunction

  // Cut a block out of a two-segment window. Byte j of the block is window
  // byte offset+j, and bytes past last are zero.
  function automatic [127:0] gather;
    input [255:0] window;
    input [4:0] offset;
    input [4:0] last;
    reg [511:0] wide;
    reg [5:0] index;
    integer j;
    begin
      wide = {256'd0, window};
      for (j = 0; j < 16; j = j + 1) begin
        index = {1'b0, offset} + j[5:0];
        gather[8*j+:8] = (j[4:0] <= last) ? wide[8*index+:8] : 8'd0;
      end
    end
  endfunction

  // Copy the hold enable for each group of registers
  wire [4:0] adv_copy;
  wire in_adv = adv_copy[0];
  wire a_adv = adv_copy[1];
  wire power_adv = adv_copy[2];
  wire b_lane_adv = adv_copy[3];
  wire b_end_adv = adv_copy[4];

  orb_copy_reg #(
      .COPIES(5),
      .RESET (0)
  ) adv_copies (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next),
      .q  (adv_copy)
  );

  // Open frame at the input
  reg                        open_data_reg;
  reg                        open_conf_reg;
  reg  [                2:0] open_a_seg_reg;
  reg  [                3:0] open_c_byte_reg;
  reg  [                6:0] open_a_len_reg;
  reg  [        INDEX_W-1:0] open_index_reg;
  reg  [NUM_CHAN*OPEN_W-1:0] open_chan_reg;
  reg  [   NUM_CHAN*128-1:0] open_ej0_chan_reg;
  reg  [   NUM_CHAN*128-1:0] last_seg_chan_reg;
  wire [         CHAN_W-1:0] in_index = in_chan[CHAN_W-1:0];
  wire [         CHAN_W-1:0] ahead_index = in_next_chan[CHAN_W-1:0];
  reg  [              127:0] open_ej0_now;
  reg  [              127:0] last_seg_now;

  // Read the carries of the beat's channel
  always @* begin : pick_carries
    integer c;
    open_ej0_now = open_ej0_chan_reg[127:0];
    last_seg_now = last_seg_chan_reg[127:0];
    for (c = 1; c < NUM_CHAN; c = c + 1) begin
      if (in_index == c[CHAN_W-1:0]) begin
        open_ej0_now = open_ej0_chan_reg[128*c+:128];
        last_seg_now = last_seg_chan_reg[128*c+:128];
      end
    end
  end

  // Segment classification
  reg     [          NUM_SEG-1:0] seg_tag_valid;
  reg     [        2*NUM_SEG-1:0] seg_lane_kind;
  reg     [        4*NUM_SEG-1:0] seg_c_byte;
  reg     [  NUM_SEG*FRAME_W-1:0] seg_frame;
  reg     [          MAX_SOF-1:0] end_valid;
  reg     [    MAX_SOF*SEG_W-1:0] end_seg;
  reg     [        2*MAX_SOF-1:0] end_kind;
  reg     [        4*MAX_SOF-1:0] end_c_byte;
  reg     [        4*MAX_SOF-1:0] end_position;
  reg     [  MAX_SOF*FRAME_W-1:0] end_frame;
  reg     [       14*MAX_SOF-1:0] end_bytes;
  reg     [        7*MAX_SOF-1:0] end_a_len;
  reg     [          MAX_SOF-1:0] end_has_c;
  reg     [      MAX_SOF*128-1:0] end_ej0;
  reg     [          MAX_SOF-1:0] read_en;
  reg     [MAX_SOF*`ORB_SA_W-1:0] read_addr;
  integer                         start_count;
  reg                             next_data;
  reg                             next_conf;
  reg     [                  2:0] next_a_seg;
  reg     [                  3:0] next_c_byte;
  reg     [                  6:0] next_a_len;
  reg     [          INDEX_W-1:0] next_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only with NEXT_SEG set
  reg                             next_finish;
  reg     [          MAX_SOF-1:0] next_slot;
  reg     [                  1:0] next_kind;
  reg     [          INDEX_W-1:0] next_seg_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the GCM fields of a descriptor are read here
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      `ORB_DESC_W-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                         end_count;
  reg     [                  3:0] position;
  reg     [                  6:0] base_len;
  reg     [                  6:0] offset_len;
  integer                         s;

  always @* begin : classify_segments
    integer k;
    seg_tag_valid = {NUM_SEG{1'b0}};
    seg_lane_kind = {2 * NUM_SEG{1'b0}};
    seg_c_byte = {4 * NUM_SEG{1'b0}};
    seg_frame = {NUM_SEG * FRAME_W{1'b0}};
    end_valid = {MAX_SOF{1'b0}};
    end_seg = {MAX_SOF * SEG_W{1'b0}};
    end_kind = {2 * MAX_SOF{1'b0}};
    end_c_byte = {4 * MAX_SOF{1'b0}};
    end_position = {4 * MAX_SOF{1'b0}};
    end_frame = {MAX_SOF * FRAME_W{1'b0}};
    end_bytes = {14 * MAX_SOF{1'b0}};
    end_a_len = {7 * MAX_SOF{1'b0}};
    end_has_c = {MAX_SOF{1'b0}};
    end_ej0 = {MAX_SOF * 128{1'b0}};
    read_en = {MAX_SOF{1'b0}};
    read_addr = {MAX_SOF * `ORB_SA_W{1'b0}};
    desc = {`ORB_DESC_W{1'b0}};
    base_len = 7'd0;
    offset_len = 7'd0;
    start_count = 0;
    end_count = 0;
    next_data = open_data_reg;
    next_conf = open_conf_reg;
    next_a_seg = open_a_seg_reg;
    next_c_byte = open_c_byte_reg;
    next_a_len = open_a_len_reg;
    next_index = open_index_reg;
    next_finish = 1'b0;
    next_slot = {MAX_SOF{1'b0}};
    next_kind = NEXT_A;
    next_seg_index = {INDEX_W{1'b0}};

    for (k = 0; k < NUM_SEG; k = k + 1) begin
      position = in_dlast_pos[4*k+:4];

      // Take up a new frame
      if (in_sop[k]) begin
        if (start_count < MAX_SOF) begin
          desc = in_desc[start_count*`ORB_DESC_W+:`ORB_DESC_W];
          read_en[start_count] = in_valid & in_adv & desc[`ORB_D_GCM_EN];
          read_addr[start_count*`ORB_SA_W+:`ORB_SA_W] = desc[`ORB_D_SA];
        end
        start_count = start_count + 1;
        base_len = desc[`ORB_D_TAG_LONG] ? 7'd28 : 7'd20;
        case (desc[`ORB_D_OFFSET])
          `ORB_OFS_30: offset_len = 7'd30;
          `ORB_OFS_50: offset_len = 7'd50;
          default: offset_len = 7'd0;
        endcase
        next_data   = desc[`ORB_D_GCM_EN];
        next_conf   = desc[`ORB_D_CONF];
        next_a_len  = base_len + offset_len;
        next_a_seg  = next_a_len[6:4];
        next_c_byte = next_a_len[3:0];
        next_index  = {INDEX_W{1'b0}};
      end else if (next_index != {INDEX_W{1'b1}}) begin
        next_index = next_index + 1'b1;
      end
      seg_frame[k*FRAME_W+:FRAME_W] = start_count[FRAME_W-1:0];
      seg_c_byte[4*k+:4] = next_c_byte;

      // Pick the lane block and the last block
      if (next_data) begin
        if (!next_conf || next_index < {7'd0, next_a_seg}) begin
          seg_lane_kind[2*k+:2] = in_dlast[k] ? LANE_NONE : LANE_FULL;
        end else if (next_index == {7'd0, next_a_seg}) begin
          seg_lane_kind[2*k+:2] = (in_dlast[k] && position < next_c_byte) ? LANE_NONE : LANE_TAIL;
        end else begin
          seg_lane_kind[2*k+:2] = (in_dlast[k] && position < next_c_byte) ? LANE_NONE : LANE_FUNNEL;
        end

        if (in_dlast[k] && end_count < MAX_SOF) begin
          seg_tag_valid[k] = 1'b1;
          end_valid[end_count] = 1'b1;
          end_seg[end_count*SEG_W+:SEG_W] = k[SEG_W-1:0];
          end_c_byte[4*end_count+:4] = next_c_byte;
          end_position[4*end_count+:4] = position;
          end_frame[end_count*FRAME_W+:FRAME_W] = start_count[FRAME_W-1:0];
          end_bytes[14*end_count+:14] = {next_index, 4'd0} + {10'd0, position} + 14'd1;
          end_a_len[7*end_count+:7] = next_a_len;
          if (!next_conf || next_index < {7'd0, next_a_seg} ||
              (next_index == {7'd0, next_a_seg} && position < next_c_byte)) begin
            end_kind[2*end_count+:2] = END_A;
          end else if (position >= next_c_byte) begin
            end_kind[2*end_count+:2] = END_C_SEG;
            end_has_c[end_count] = 1'b1;
          end else begin
            end_kind[2*end_count+:2] = END_C_FUNNEL;
            end_has_c[end_count] = 1'b1;
          end
          if (start_count == 0) begin
            end_ej0[128*end_count+:128] = open_ej0_now;
          end else begin
            end_ej0[128*end_count+:128] = in_ej0[128*(start_count-1)+:128];
          end
          end_count = end_count + 1;
        end
      end

      // Close the data part after the last byte
      if (in_dlast[k]) begin
        next_data = 1'b0;
      end
    end

    // Take the end of the frame left open from the next segment, in the
    // slot after the beat's own ends
    if (NEXT_SEG != 0 && in_next_end && in_next_dlast && next_data && end_count < MAX_SOF) begin
      position = in_next_pos;
      next_seg_index = (next_index != {INDEX_W{1'b1}}) ? next_index + 1'b1 : next_index;
      next_finish = 1'b1;
      next_slot[end_count] = 1'b1;
      end_valid[end_count] = 1'b1;
      end_frame[end_count*FRAME_W+:FRAME_W] = start_count[FRAME_W-1:0];
      end_bytes[14*end_count+:14] = {next_seg_index, 4'd0} + {10'd0, position} + 14'd1;
      end_a_len[7*end_count+:7] = next_a_len;
      if (!next_conf || next_seg_index < {7'd0, next_a_seg} ||
          (next_seg_index == {7'd0, next_a_seg} && position < next_c_byte)) begin
        next_kind = NEXT_A;
      end else if (next_seg_index == {7'd0, next_a_seg}) begin
        next_kind = NEXT_SPLIT;
        end_has_c[end_count] = 1'b1;
      end else if (position < next_c_byte) begin
        next_kind = NEXT_FUNNEL;
        end_has_c[end_count] = 1'b1;
      end else begin
        next_kind = NEXT_FUNNEL_SPLIT;
        end_has_c[end_count] = 1'b1;
      end
      if (start_count == 0) begin
        end_ej0[128*end_count+:128] = open_ej0_now;
      end else begin
        end_ej0[128*end_count+:128] = in_ej0[128*(start_count-1)+:128];
      end
    end

    // Close every context of a frame finished with the beat
    if (NEXT_SEG != 0 && in_next_end) begin
      next_data = 1'b0;
    end
  end

  assign hpw_rd_en   = read_en;
  assign hpw_rd_addr = read_addr;

  // Track the open frame of each channel. The next beat's state is loaded a
  // cycle ahead, forwarded when the two beats are of the same channel.
  wire [OPEN_W-1:0] open_now = {
    open_data_reg, open_conf_reg, open_a_seg_reg, open_c_byte_reg, open_a_len_reg, open_index_reg
  };
  wire [OPEN_W-1:0] open_next = {
    next_data, next_conf, next_a_seg, next_c_byte, next_a_len, next_index
  };
  wire open_forward = in_valid && (NUM_CHAN == 1 || in_index == ahead_index);
  reg [OPEN_W-1:0] open_stored;

  always @* begin : pick_open
    integer c;
    open_stored = open_now;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && ahead_index == c[CHAN_W-1:0])
        open_stored = open_chan_reg[OPEN_W*c+:OPEN_W];
    end
  end

  always @(posedge clk) begin : keep_open
    integer c;
    if (rst) begin
      open_data_reg   <= 1'b0;
      open_conf_reg   <= 1'b0;
      open_a_seg_reg  <= 3'd0;
      open_c_byte_reg <= 4'd0;
      open_a_len_reg  <= 7'd0;
      open_index_reg  <= {INDEX_W{1'b0}};
      open_chan_reg   <= {(NUM_CHAN * OPEN_W) {1'b0}};
    end else if (in_adv) begin
      {open_data_reg, open_conf_reg, open_a_seg_reg, open_c_byte_reg, open_a_len_reg,
       open_index_reg} <= open_forward ? open_next : open_stored;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (in_valid && in_index == c[CHAN_W-1:0]) open_chan_reg[OPEN_W*c+:OPEN_W] <= open_next;
      end
    end
  end

  always @(posedge clk) begin : keep_carries
    integer c;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (in_adv && in_valid && in_index == c[CHAN_W-1:0]) begin
        last_seg_chan_reg[128*c+:128] <= in_data[128*(NUM_SEG-1)+:128];
        if (start_count != 0) begin
          open_ej0_chan_reg[128*c+:128] <= in_ej0[128*(start_count-1)+:128];
        end
      end
    end
  end

  // Stage A registers
  reg                       a_valid_reg;
  reg [    `ORB_CHAN_W-1:0] a_chan_reg;
  reg [        MAX_SOF-1:0] a_read_reg;
  reg [    128*NUM_SEG-1:0] a_data_reg;
  reg [              127:0] a_carry_reg;
  reg [        NUM_SEG-1:0] a_sop_reg;
  reg [        NUM_SEG-1:0] a_tag_valid_reg;
  reg [      2*NUM_SEG-1:0] a_lane_kind_reg;
  reg [      4*NUM_SEG-1:0] a_c_byte_reg;
  reg [NUM_SEG*FRAME_W-1:0] a_frame_reg;
  reg [        FRAME_W-1:0] a_starts_reg;
  reg [        MAX_SOF-1:0] a_end_valid_reg;
  reg [  MAX_SOF*SEG_W-1:0] a_end_seg_reg;
  reg [      2*MAX_SOF-1:0] a_end_kind_reg;
  reg [      4*MAX_SOF-1:0] a_end_c_byte_reg;
  reg [      4*MAX_SOF-1:0] a_end_position_reg;
  reg [MAX_SOF*FRAME_W-1:0] a_end_frame_reg;
  reg [     14*MAX_SOF-1:0] a_end_bytes_reg;
  reg [      7*MAX_SOF-1:0] a_end_a_len_reg;
  reg [        MAX_SOF-1:0] a_end_has_c_reg;
  reg [    MAX_SOF*128-1:0] a_end_ej0_reg;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg        <= 1'b0;
      a_chan_reg         <= {`ORB_CHAN_W{1'b0}};
      a_tag_valid_reg    <= {NUM_SEG{1'b0}};
      a_end_valid_reg    <= {MAX_SOF{1'b0}};
      a_sop_reg          <= {NUM_SEG{1'b0}};
      a_lane_kind_reg    <= {2 * NUM_SEG{1'b0}};
      a_c_byte_reg       <= {4 * NUM_SEG{1'b0}};
      a_frame_reg        <= {NUM_SEG * FRAME_W{1'b0}};
      a_starts_reg       <= {FRAME_W{1'b0}};
      a_end_seg_reg      <= {MAX_SOF * SEG_W{1'b0}};
      a_end_kind_reg     <= {2 * MAX_SOF{1'b0}};
      a_end_c_byte_reg   <= {4 * MAX_SOF{1'b0}};
      a_end_position_reg <= {4 * MAX_SOF{1'b0}};
      a_end_frame_reg    <= {MAX_SOF * FRAME_W{1'b0}};
      a_end_bytes_reg    <= {14 * MAX_SOF{1'b0}};
      a_end_a_len_reg    <= {7 * MAX_SOF{1'b0}};
      a_end_has_c_reg    <= {MAX_SOF{1'b0}};
    end else if (a_adv) begin
      a_valid_reg        <= in_valid;
      a_chan_reg         <= in_chan;
      a_tag_valid_reg    <= in_valid ? seg_tag_valid : {NUM_SEG{1'b0}};
      a_end_valid_reg    <= in_valid ? end_valid : {MAX_SOF{1'b0}};
      a_sop_reg          <= in_sop;
      a_lane_kind_reg    <= in_valid ? seg_lane_kind : {2 * NUM_SEG{1'b0}};
      a_c_byte_reg       <= seg_c_byte;
      a_frame_reg        <= seg_frame;
      a_starts_reg       <= in_valid ? start_count[FRAME_W-1:0] : {FRAME_W{1'b0}};
      a_end_seg_reg      <= end_seg;
      a_end_kind_reg     <= end_kind;
      a_end_c_byte_reg   <= end_c_byte;
      a_end_position_reg <= end_position;
      a_end_frame_reg    <= end_frame;
      a_end_bytes_reg    <= end_bytes;
      a_end_a_len_reg    <= end_a_len;
      a_end_has_c_reg    <= end_has_c;
    end
  end

  // The H-power read returns one cycle after the request whatever adv does
  always @(posedge clk) begin
    if (rst) begin
      a_read_reg <= {MAX_SOF{1'b0}};
    end else begin
      a_read_reg <= read_en;
    end
  end

  always @(posedge clk) begin
    if (a_adv) begin
      a_data_reg    <= in_data;
      a_carry_reg   <= last_seg_now;
      a_end_ej0_reg <= end_ej0;
    end
  end

  // H powers of the frames in stage A
  reg  [  MAX_SOF*`ORB_HPW_W-1:0] hpw_hold_reg;
  reg  [          `ORB_HPW_W-1:0] hpw_open_reg;
  reg  [ NUM_CHAN*`ORB_HPW_W-1:0] hpw_open_chan_reg;
  wire [  MAX_SOF*`ORB_HPW_W-1:0] hpw_current;
  wire [NUM_FRAME*`ORB_HPW_W-1:0] frame_powers;

  genvar slot;
  generate
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin : gen_hold
      assign hpw_current[slot*`ORB_HPW_W+:`ORB_HPW_W] = a_read_reg[slot] ?
          hpw_rd_data[slot*`ORB_HPW_W+:`ORB_HPW_W] : hpw_hold_reg[slot*`ORB_HPW_W+:`ORB_HPW_W];

      always @(posedge clk) begin
        if (a_read_reg[slot]) begin
          hpw_hold_reg[slot*`ORB_HPW_W+:`ORB_HPW_W] <= hpw_rd_data[slot*`ORB_HPW_W+:`ORB_HPW_W];
        end
      end
    end
  endgenerate

  // Reverse every power into polynomial order
  wire [NUM_FRAME*`ORB_HPW_W-1:0] frame_powers_block = {hpw_current, hpw_open_reg};

  genvar bit_index;
  generate
    for (
        bit_index = 0; bit_index < NUM_FRAME * `ORB_HPW_W; bit_index = bit_index + 1
    ) begin : gen_power_bit
      assign frame_powers[bit_index] =
          frame_powers_block[bit_index-bit_index%128+127-bit_index%128];
    end
  endgenerate

  // Reverse the bits of each byte, which puts bus data in polynomial order
  wire [128*NUM_SEG-1:0] data_poly;
  wire [          127:0] carry_poly;

  generate
    for (bit_index = 0; bit_index < 128 * NUM_SEG; bit_index = bit_index + 1) begin : gen_data_bit
      assign data_poly[bit_index] = a_data_reg[bit_index-bit_index%8+7-bit_index%8];
    end
    for (bit_index = 0; bit_index < 128; bit_index = bit_index + 1) begin : gen_carry_bit
      assign carry_poly[bit_index] = a_carry_reg[bit_index-bit_index%8+7-bit_index%8];
    end
  endgenerate

  wire [FRAME_W-1:0] open_slot = a_starts_reg - 1'b1;

  // Keep the powers of a frame that stays open, one set per channel, and load
  // the next beat's set a cycle ahead
  wire hpw_open_update = a_valid_reg && a_starts_reg != {FRAME_W{1'b0}};
  wire hpw_open_forward = a_valid_reg && (NUM_CHAN == 1 || a_chan_reg[CHAN_W-1:0] == in_index);

  reg [`ORB_HPW_W-1:0] hpw_open_stored;

  always @* begin : pick_powers
    integer c;
    hpw_open_stored = hpw_open_reg;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && in_index == c[CHAN_W-1:0])
        hpw_open_stored = hpw_open_chan_reg[`ORB_HPW_W*c+:`ORB_HPW_W];
    end
  end

  always @(posedge clk) begin : keep_powers
    integer c;
    if (power_adv) begin
      if (hpw_open_forward) begin
        if (hpw_open_update) hpw_open_reg <= hpw_current[open_slot*`ORB_HPW_W+:`ORB_HPW_W];
      end else begin
        hpw_open_reg <= hpw_open_stored;
      end
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (hpw_open_update && a_chan_reg[CHAN_W-1:0] == c[CHAN_W-1:0]) begin
          hpw_open_chan_reg[`ORB_HPW_W*c+:`ORB_HPW_W] <=
              hpw_current[open_slot*`ORB_HPW_W+:`ORB_HPW_W];
        end
      end
    end
  end

  // Count lane blocks to the end of each frame part
  reg [4*NUM_SEG-1:0] exponent;
  reg [3:0] run;

  always @* begin : count_exponents
    integer k;
    exponent = {4 * NUM_SEG{1'b0}};
    run = 4'd0;
    for (k = NUM_SEG - 1; k >= 0; k = k - 1) begin
      if (k < NUM_SEG - 1 && a_sop_reg[k+1]) begin
        run = 4'd0;
      end
      if (a_lane_kind_reg[2*k+:2] != LANE_NONE) begin
        run = run + 1'b1;
      end else begin
        run = 4'd0;
      end
      exponent[4*k+:4] = run;
    end
  end

  // Form lane blocks and their powers
  reg [128*NUM_SEG-1:0] lane_x;
  reg [128*NUM_SEG-1:0] lane_h;
  reg [NUM_SEG-1:0] lane_valid;
  reg [255:0] lane_window;
  reg [3:0] shift;
  reg [FRAME_W-1:0] frame;
  reg [2:0] power;

  always @* begin : select_lanes
    integer k;
    lane_x = {128 * NUM_SEG{1'b0}};
    lane_h = {128 * NUM_SEG{1'b0}};
    lane_valid = {NUM_SEG{1'b0}};
    lane_window = 256'd0;
    shift = 4'd0;
    frame = {FRAME_W{1'b0}};
    power = 3'd0;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (k == 0) begin
        lane_window = {data_poly[127:0], carry_poly};
      end else begin
        lane_window = data_poly[128*(k-1)+:256];
      end
      shift = a_c_byte_reg[4*k+:4];
      frame = a_frame_reg[k*FRAME_W+:FRAME_W];
      power = exponent[4*k+:3] - 3'd1;
      lane_valid[k] = a_lane_kind_reg[2*k+:2] != LANE_NONE;
      case (a_lane_kind_reg[2*k+:2])
        LANE_TAIL: lane_x[128*k+:128] = gather(lane_window, 5'd16, {1'b0, shift} - 5'd1);
        LANE_FUNNEL: lane_x[128*k+:128] = gather(lane_window, {1'b0, shift}, 5'd15);
        default: lane_x[128*k+:128] = gather(lane_window, 5'd16, 5'd15);
      endcase
      lane_h[128*k+:128] = frame_powers[frame*`ORB_HPW_W+128*power+:128];
    end
  end

  // Pick the accumulator power of the frame carried in
  reg  [127:0] acc_h;
  wire [  2:0] acc_power = exponent[2:0] - 3'd1;

  always @* begin
    if (!a_sop_reg[0] && exponent[3:0] != 4'd0) begin
      acc_h = frame_powers[128*acc_power+:128];
    end else begin
      acc_h = {127'd0, 1'b1};
    end
  end

  // Form the blocks of a frame finished from the next segment. Its lanes in
  // the beat end with H, so the final unit multiplies the first block by H^2
  // when a second block follows and by H otherwise, and the second block's
  // product with H is added to the length block.
  wire [MAX_SOF-1:0] next_slot_a;
  wire [      127:0] next_first;

  generate
    if (NEXT_SEG != 0) begin : gen_next
      reg                a_next_tag_reg;
      reg  [MAX_SOF-1:0] a_next_slot_reg;
      reg  [        1:0] a_next_kind_reg;
      reg  [        3:0] a_next_c_byte_reg;
      reg  [        3:0] a_next_position_reg;
      reg  [      127:0] a_next_data_reg;
      reg                b_next_tag_reg;
      reg  [MAX_SOF-1:0] b_next_slot_reg;
      reg  [      127:0] b_next_x_reg;
      reg  [      127:0] b_next_h_reg;
      reg  [      127:0] b_next_first_h_reg;
      wire [      127:0] next_poly;
      wire [      255:0] next_window;
      reg  [      127:0] first;
      reg  [      127:0] second;
      wire               two_blocks;

      always @(posedge clk) begin
        if (rst) begin
          a_next_tag_reg      <= 1'b0;
          a_next_slot_reg     <= {MAX_SOF{1'b0}};
          a_next_kind_reg     <= NEXT_A;
          a_next_c_byte_reg   <= 4'd0;
          a_next_position_reg <= 4'd0;
        end else if (a_adv) begin
          a_next_tag_reg      <= in_valid && next_finish;
          a_next_slot_reg     <= in_valid ? next_slot : {MAX_SOF{1'b0}};
          a_next_kind_reg     <= next_kind;
          a_next_c_byte_reg   <= next_c_byte;
          a_next_position_reg <= in_next_pos;
        end
      end

      always @(posedge clk) begin
        if (a_adv) begin
          a_next_data_reg <= in_next;
        end
      end

      for (bit_index = 0; bit_index < 128; bit_index = bit_index + 1) begin : gen_next_bit
        assign next_poly[bit_index] = a_next_data_reg[bit_index-bit_index%8+7-bit_index%8];
      end

      // Gather from the beat's last segment and the next one
      assign next_window = {next_poly, data_poly[128*(NUM_SEG-1)+:128]};
      assign two_blocks  = a_next_kind_reg == NEXT_SPLIT || a_next_kind_reg == NEXT_FUNNEL_SPLIT;

      always @* begin
        case (a_next_kind_reg)
          NEXT_SPLIT: first = gather(next_window, 5'd16, {1'b0, a_next_c_byte_reg} - 5'd1);
          NEXT_FUNNEL:
          first = gather(
            next_window,
            {
              1'b0, a_next_c_byte_reg
            },
            5'd16 - {1'b0, a_next_c_byte_reg} + {1'b0, a_next_position_reg}
          );
          NEXT_FUNNEL_SPLIT: first = gather(next_window, {1'b0, a_next_c_byte_reg}, 5'd15);
          default: first = gather(next_window, 5'd16, {1'b0, a_next_position_reg});
        endcase
        second = two_blocks ? gather(next_window, {1'b1, a_next_c_byte_reg},
                                     {1'b0, a_next_position_reg - a_next_c_byte_reg}) : 128'd0;
      end

      assign next_slot_a = a_next_slot_reg;
      assign next_first  = first;

      always @(posedge clk) begin
        if (rst) begin
          b_next_tag_reg  <= 1'b0;
          b_next_slot_reg <= {MAX_SOF{1'b0}};
        end else if (b_end_adv) begin
          b_next_tag_reg  <= a_next_tag_reg;
          b_next_slot_reg <= a_next_slot_reg;
        end
      end

      always @(posedge clk) begin
        if (b_end_adv) begin
          b_next_x_reg <= second;
          b_next_h_reg <= frame_powers[a_starts_reg*`ORB_HPW_W+:128];
          b_next_first_h_reg <= frame_powers[a_starts_reg*`ORB_HPW_W+(two_blocks?128 : 0)+:128];
        end
      end

      assign blk_next_tag = b_next_tag_reg;
      assign blk_next_slot = b_next_slot_reg;
      assign blk_next_x = b_next_x_reg;
      assign blk_next_h = b_next_h_reg;
      assign blk_next_pow = b_next_first_h_reg;
    end else begin : gen_no_next
      assign next_slot_a = {MAX_SOF{1'b0}};
      assign next_first = 128'd0;
      assign blk_next_tag = 1'b0;
      assign blk_next_slot = {MAX_SOF{1'b0}};
      assign blk_next_x = 128'd0;
      assign blk_next_h = 128'd0;
      assign blk_next_pow = 128'd0;
    end
  endgenerate

  // Form last blocks, length blocks and final powers
  reg [MAX_SOF*128-1:0] end_x;
  reg [MAX_SOF*128-1:0] end_len;
  reg [MAX_SOF*128-1:0] end_h;
  reg [SEG_W-1:0] seg;
  reg [SEG_W-1:0] prev_seg;
  reg [255:0] end_window;
  reg [13:0] len_a;
  reg [13:0] len_c;
  reg [3:0] end_shift;
  reg [3:0] end_position_value;

  always @* begin
    end_x = {MAX_SOF * 128{1'b0}};
    end_len = {MAX_SOF * 128{1'b0}};
    end_h = {MAX_SOF * 128{1'b0}};
    seg = {SEG_W{1'b0}};
    prev_seg = {SEG_W{1'b0}};
    end_window = 256'd0;
    len_a = 14'd0;
    len_c = 14'd0;
    end_shift = 4'd0;
    end_position_value = 4'd0;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      seg = a_end_seg_reg[s*SEG_W+:SEG_W];
      prev_seg = seg - 1'b1;
      if (seg == {SEG_W{1'b0}}) begin
        end_window = {data_poly[127:0], carry_poly};
      end else begin
        end_window = data_poly[128*prev_seg+:256];
      end
      end_shift = a_end_c_byte_reg[4*s+:4];
      end_position_value = a_end_position_reg[4*s+:4];
      case (a_end_kind_reg[2*s+:2])
        END_C_SEG:
        end_x[128*s+:128] =
            gather(end_window, {1'b1, end_shift}, {1'b0, end_position_value - end_shift});
        END_C_FUNNEL:
        end_x[128*s+:128] = gather(end_window, {1'b0, end_shift},
                                   5'd16 - {1'b0, end_shift} + {1'b0, end_position_value});
        default: end_x[128*s+:128] = gather(end_window, 5'd16, {1'b0, end_position_value});
      endcase

      if (a_end_has_c_reg[s]) begin
        len_a = {7'd0, a_end_a_len_reg[7*s+:7]};
        len_c = a_end_bytes_reg[14*s+:14] - {7'd0, a_end_a_len_reg[7*s+:7]};
      end else begin
        len_a = a_end_bytes_reg[14*s+:14];
        len_c = 14'd0;
      end
      end_len[128*s+:128] = poly_of_block({47'd0, len_a, 3'd0, 47'd0, len_c, 3'd0});

      end_h[128*s+:128]   = frame_powers[a_end_frame_reg[s*FRAME_W+:FRAME_W]*`ORB_HPW_W+:128];

      if (next_slot_a[s]) end_x[128*s+:128] = next_first;
    end
  end

  // Stage B registers
  reg                       b_valid_reg;
  reg [    `ORB_CHAN_W-1:0] b_chan_reg;
  reg [        NUM_SEG-1:0] b_tag_valid_reg;
  reg [        NUM_SEG-1:0] b_lane_valid_reg;
  reg [    128*NUM_SEG-1:0] b_lane_x_reg;
  reg [    128*NUM_SEG-1:0] b_lane_h_reg;
  reg [NUM_SEG*FRAME_W-1:0] b_lane_frame_reg;
  reg [        FRAME_W-1:0] b_open_frame_reg;
  reg [              127:0] b_acc_h_reg;
  reg [        MAX_SOF-1:0] b_end_valid_reg;
  reg [MAX_SOF*FRAME_W-1:0] b_end_frame_reg;
  reg [    MAX_SOF*128-1:0] b_end_x_reg;
  reg [    MAX_SOF*128-1:0] b_end_len_reg;
  reg [    MAX_SOF*128-1:0] b_end_h_reg;
  reg [    MAX_SOF*128-1:0] b_end_ej0_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg      <= 1'b0;
      b_chan_reg       <= {`ORB_CHAN_W{1'b0}};
      b_tag_valid_reg  <= {NUM_SEG{1'b0}};
      b_end_valid_reg  <= {MAX_SOF{1'b0}};
      b_lane_valid_reg <= {NUM_SEG{1'b0}};
      b_lane_frame_reg <= {NUM_SEG * FRAME_W{1'b0}};
      b_open_frame_reg <= {FRAME_W{1'b0}};
      b_end_frame_reg  <= {MAX_SOF * FRAME_W{1'b0}};
    end else if (b_end_adv) begin
      b_valid_reg      <= a_valid_reg;
      b_chan_reg       <= a_chan_reg;
      b_tag_valid_reg  <= a_tag_valid_reg;
      b_end_valid_reg  <= a_end_valid_reg;
      b_lane_valid_reg <= lane_valid;
      b_lane_frame_reg <= a_frame_reg;
      b_open_frame_reg <= a_starts_reg;
      b_end_frame_reg  <= a_end_frame_reg;
    end
  end

  always @(posedge clk) begin
    if (b_lane_adv) begin
      b_lane_x_reg <= lane_x;
      b_lane_h_reg <= lane_h;
    end
  end

  always @(posedge clk) begin
    if (b_end_adv) begin
      b_acc_h_reg   <= acc_h;
      b_end_x_reg   <= end_x;
      b_end_len_reg <= end_len;
      b_end_h_reg   <= end_h;
      b_end_ej0_reg <= a_end_ej0_reg;
    end
  end

  assign blk_valid      = b_valid_reg;
  assign blk_chan       = b_chan_reg;
  assign blk_tag_valid  = b_tag_valid_reg;
  assign blk_lane_valid = b_lane_valid_reg;
  assign blk_lane_x     = b_lane_x_reg;
  assign blk_lane_h     = b_lane_h_reg;
  assign blk_lane_frame = b_lane_frame_reg;
  assign blk_open_frame = b_open_frame_reg;
  assign blk_acc_h      = b_acc_h_reg;
  assign blk_end_valid  = b_end_valid_reg;
  assign blk_end_frame  = b_end_frame_reg;
  assign blk_end_x      = b_end_x_reg;
  assign blk_end_len    = b_end_len_reg;
  assign blk_end_h      = b_end_h_reg;
  assign blk_end_ej0    = b_end_ej0_reg;

endmodule
