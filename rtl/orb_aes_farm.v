// AES-CTR keystream farm

`include "orb_macsec_defs.vh"
`include "orb_aes_farm.vh"

module orb_aes_farm #(
    parameter NUM_SEG  = 8,
    parameter MAX_SOF  = 2,
    parameter NUM_CHAN = 1,
    parameter NEXT_SEG = 0
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           adv_next,
    input  wire                           in_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A build with fewer channels reads only the low bits
    input  wire [        `ORB_CHAN_W-1:0] in_chan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            NUM_SEG-1:0] in_sop,
    input  wire [            NUM_SEG-1:0] in_dlast,
    input  wire [          4*NUM_SEG-1:0] in_dlast_pos,
    input  wire [MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only with NEXT_SEG set
    input  wire                           in_next_dlast,
    input  wire [                    3:0] in_next_dlast_pos,
    input  wire                           in_next_end,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [            MAX_SOF-1:0] key_rd_en,
    output wire [  MAX_SOF*`ORB_SA_W-1:0] key_rd_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // The key length comes from SUITE, so the entry's own K256 bit is not read
    input  wire [ MAX_SOF*`ORB_KEY_W-1:0] key_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                           out_valid,
    output wire [        128*NUM_SEG-1:0] out_ks,
    output wire [        MAX_SOF*128-1:0] out_ej0,
    output wire [                  127:0] out_next_ks
);

  localparam SEG_W = (NUM_SEG > 1) ? $clog2(NUM_SEG) : 1;
  localparam FRAME_W = $clog2(MAX_SOF + 1);
  // Block indices run from -4 to 577 in a 9,248-byte frame, sign in the top bit
  localparam BLOCK_W = 12;
  localparam ENTRY_W = 384;
  localparam LANE_LATENCY = `ORB_AES_LANE_LATENCY;
  localparam SIDE_W = NUM_SEG * 20 + MAX_SOF * (SEG_W + 1) + 1;
  localparam CHAN_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Descriptor fields the farm uses
  localparam F_GCM_EN = 0;
  localparam F_CONF = 1;
  localparam F_TAG_LONG = 2;
  localparam F_K256 = 3;
  localparam F_XPN = 4;
  localparam F_OFFSET = 6;
  localparam F_SCI = 8;
  localparam F_PN = 72;
  localparam FIELD_W = 136;

  // Register the input beat

  reg                          s0_valid_reg;
  reg  [          NUM_SEG-1:0] s0_sop_reg;
  reg  [          NUM_SEG-1:0] s0_dlast_reg;
  reg  [        4*NUM_SEG-1:0] s0_dlast_pos_reg;
  reg  [  MAX_SOF*FIELD_W-1:0] s0_field_reg;
  reg  [MAX_SOF*`ORB_SA_W-1:0] s0_sa_reg;
  reg  [           CHAN_W-1:0] s0_chan_reg;
  reg                          open_live_reg;
  reg  [         NUM_CHAN-1:0] open_live_chan_reg;
  wire [           CHAN_W-1:0] in_index = in_chan[CHAN_W-1:0];
  wire [                  3:0] adv_copy;
  wire                         s0_adv = adv_copy[0];
  wire                         s1_adv = adv_copy[1];
  wire                         s2_adv = adv_copy[2];
  wire                         out_adv = adv_copy[3];

  wire [  MAX_SOF*FIELD_W-1:0] in_field;
  wire [MAX_SOF*`ORB_SA_W-1:0] in_sa;

  // Pick the used descriptor fields
  genvar g;
  generate
    for (g = 0; g < MAX_SOF; g = g + 1) begin : gen_field
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the GCM fields of the descriptor are used here
      wire [`ORB_DESC_W-1:0] desc = in_desc[g*`ORB_DESC_W+:`ORB_DESC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign in_field[g*FIELD_W+:FIELD_W] = {
        desc[`ORB_D_PN],
        desc[`ORB_D_SCI],
        desc[`ORB_D_OFFSET],
        1'b0,
        desc[`ORB_D_SUITE],
        desc[`ORB_D_TAG_LONG],
        desc[`ORB_D_CONF],
        desc[`ORB_D_GCM_EN]
      };
      assign in_sa[g*`ORB_SA_W+:`ORB_SA_W] = desc[`ORB_D_SA];
    end
  endgenerate

  // Copy the hold enable for each stage
  orb_copy_reg #(
      .COPIES(4),
      .RESET (0)
  ) adv_copies (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next),
      .q  (adv_copy)
  );

  always @(posedge clk) begin
    if (rst) begin
      s0_valid_reg     <= 1'b0;
      s0_sop_reg       <= {NUM_SEG{1'b0}};
      s0_dlast_reg     <= {NUM_SEG{1'b0}};
      s0_dlast_pos_reg <= {(4 * NUM_SEG) {1'b0}};
      s0_field_reg     <= {(MAX_SOF * FIELD_W) {1'b0}};
      s0_sa_reg        <= {(MAX_SOF * `ORB_SA_W) {1'b0}};
      s0_chan_reg      <= {CHAN_W{1'b0}};
    end else if (s0_adv) begin
      s0_valid_reg     <= in_valid;
      s0_sop_reg       <= in_sop;
      s0_dlast_reg     <= in_dlast;
      s0_dlast_pos_reg <= in_dlast_pos;
      s0_field_reg     <= in_field;
      s0_sa_reg        <= in_sa;
      s0_chan_reg      <= in_index;
    end
  end

  wire [        NUM_SEG-1:0] s0_sop = s0_sop_reg & {NUM_SEG{s0_valid_reg}};
  wire [        NUM_SEG-1:0] s0_dlast = s0_dlast_reg & {NUM_SEG{s0_valid_reg}};

  reg  [NUM_SEG*FRAME_W-1:0] s0_frame;
  reg  [        NUM_SEG-1:0] s0_live;
  reg  [  MAX_SOF*SEG_W-1:0] s0_start_seg;
  reg  [        MAX_SOF-1:0] s0_start_has;
  reg  [        MAX_SOF-1:0] s0_start_gcm;
  reg  [          FRAME_W:0] frame_count;
  reg                        chain_live;
  reg                        chain_dlast;
  reg  [        FRAME_W-1:0] this_frame;

  // Number the frames of the beat, 0 being the one left open
  always @* begin : number_frames
    integer k;
    frame_count = {(FRAME_W + 1) {1'b0}};
    s0_frame = {(NUM_SEG * FRAME_W) {1'b0}};
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (s0_sop[k]) frame_count = frame_count + 1'b1;
      s0_frame[k*FRAME_W+:FRAME_W] = frame_count[FRAME_W-1:0];
    end
  end

  // Locate the starts
  always @* begin : locate_starts
    integer s;
    integer k;
    s0_start_seg = {(MAX_SOF * SEG_W) {1'b0}};
    s0_start_has = {MAX_SOF{1'b0}};
    s0_start_gcm = {MAX_SOF{1'b0}};
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        if (s0_sop[k] && s0_frame[k*FRAME_W+:FRAME_W] == s[FRAME_W-1:0] + 1'b1) begin
          s0_start_seg[s*SEG_W+:SEG_W] = k[SEG_W-1:0];
          s0_start_has[s] = 1'b1;
        end
      end
      s0_start_gcm[s] = s0_start_has[s] && s0_field_reg[s*FIELD_W+F_GCM_EN];
    end
  end

  // Mark the segments of GCM frames up to their last secure-data byte
  always @* begin : mark_live
    integer k;
    integer s;
    s = 0;
    chain_live = open_live_reg;
    chain_dlast = 1'b0;
    s0_live = {NUM_SEG{1'b0}};
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      this_frame = s0_frame[k*FRAME_W+:FRAME_W];
      if (s0_sop[k]) begin
        chain_live = 1'b0;
        for (s = 0; s < MAX_SOF; s = s + 1) begin
          if (this_frame == s[FRAME_W-1:0] + 1'b1) chain_live = s0_field_reg[s*FIELD_W+F_GCM_EN];
        end
      end else begin
        chain_live = chain_live && !chain_dlast;
      end
      chain_dlast = s0_dlast[k];
      s0_live[k]  = chain_live && s0_valid_reg;
    end
  end

  // Keep the last frame open unless the beat finishes it
  wire s0_next_end;
  wire s0_open_end = s0_live[NUM_SEG-1] && !s0_dlast[NUM_SEG-1] && !s0_next_end;

  // Load the next beat's open flag, forwarded when it is of the same channel
  wire open_live_next = s0_valid_reg ? s0_open_end : open_live_reg;
  wire open_live_forward = s0_valid_reg && (NUM_CHAN == 1 || s0_chan_reg == in_index);
  reg  open_live_stored;

  always @* begin : pick_open_live
    integer c;
    open_live_stored = open_live_reg;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && in_index == c[CHAN_W-1:0]) open_live_stored = open_live_chan_reg[c];
    end
  end

  always @(posedge clk) begin : keep_open_live
    integer c;
    if (rst) begin
      open_live_reg <= 1'b0;
      open_live_chan_reg <= {NUM_CHAN{1'b0}};
    end else if (s0_adv) begin
      open_live_reg <= open_live_forward ? open_live_next : open_live_stored;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (s0_valid_reg && s0_chan_reg == c[CHAN_W-1:0]) open_live_chan_reg[c] <= open_live_next;
      end
    end
  end

  // Read the key of every GCM start. Frames without GCM_EN carry no valid SA, so they skip the read.
  assign key_rd_en   = s0_start_gcm & {MAX_SOF{s1_adv}};
  assign key_rd_addr = s0_sa_reg;

  // Counter and mask stage

  reg                            s1_valid_reg;
  reg [             NUM_SEG-1:0] s1_sop_reg;
  reg [             NUM_SEG-1:0] s1_dlast_reg;
  reg [           4*NUM_SEG-1:0] s1_dlast_pos_reg;
  reg [             NUM_SEG-1:0] s1_live_reg;
  reg [     NUM_SEG*FRAME_W-1:0] s1_frame_reg;
  reg [       MAX_SOF*SEG_W-1:0] s1_start_seg_reg;
  reg [             MAX_SOF-1:0] s1_start_gcm_reg;
  reg [     MAX_SOF*FIELD_W-1:0] s1_field_reg;
  reg [             MAX_SOF-1:0] key_fresh_reg;
  reg [              CHAN_W-1:0] s1_chan_reg;
  reg [             BLOCK_W-1:0] open_block_reg;
  reg                            open_conf_reg;
  reg [                     3:0] open_shift_reg;
  reg [NUM_CHAN*(BLOCK_W+5)-1:0] open_place_chan_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg     <= 1'b0;
      s1_sop_reg       <= {NUM_SEG{1'b0}};
      s1_dlast_reg     <= {NUM_SEG{1'b0}};
      s1_dlast_pos_reg <= {(4 * NUM_SEG) {1'b0}};
      s1_live_reg      <= {NUM_SEG{1'b0}};
      s1_frame_reg     <= {(NUM_SEG * FRAME_W) {1'b0}};
      s1_start_seg_reg <= {(MAX_SOF * SEG_W) {1'b0}};
      s1_start_gcm_reg <= {MAX_SOF{1'b0}};
      s1_field_reg     <= {(MAX_SOF * FIELD_W) {1'b0}};
      s1_chan_reg      <= {CHAN_W{1'b0}};
    end else if (s1_adv) begin
      s1_chan_reg      <= s0_chan_reg;
      s1_valid_reg     <= s0_valid_reg;
      s1_sop_reg       <= s0_sop;
      s1_dlast_reg     <= s0_dlast;
      s1_dlast_pos_reg <= s0_dlast_pos_reg;
      s1_live_reg      <= s0_live;
      s1_frame_reg     <= s0_frame;
      s1_start_seg_reg <= s0_start_seg;
      s1_start_gcm_reg <= s0_start_gcm;
      s1_field_reg     <= s0_field_reg;
    end
  end

  reg [(MAX_SOF+1)-1:0] frame_conf;
  reg [(MAX_SOF+1)*4-1:0] frame_shift;
  reg [(MAX_SOF+1)*3-1:0] frame_c_segment;
  reg [6:0] a_length;
  reg [BLOCK_W-1:0] block;
  reg [BLOCK_W-1:0] s1_last_block;
  reg [NUM_SEG*BLOCK_W-1:0] s1_counter;
  reg [NUM_SEG*16-1:0] s1_mask;
  reg [NUM_SEG*4-1:0] s1_shift;
  reg [3:0] shift;
  reg [3:0] last_pos;
  reg conf;
  reg [SEG_W-1:0] start_seg;
  reg [FRAME_W-1:0] frame_index;

  // Place C within each frame of the beat
  always @* begin : place_c
    integer s;
    frame_conf = {(MAX_SOF + 1) {1'b0}};
    frame_shift = {((MAX_SOF + 1) * 4) {1'b0}};
    frame_c_segment = {((MAX_SOF + 1) * 3) {1'b0}};
    frame_conf[0] = open_conf_reg;
    frame_shift[3:0] = open_shift_reg;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      a_length = s1_field_reg[s*FIELD_W+F_TAG_LONG] ? 7'd28 : 7'd20;
      case (s1_field_reg[s*FIELD_W+F_OFFSET+:2])
        `ORB_OFS_30: a_length = a_length + 7'd30;
        `ORB_OFS_50: a_length = a_length + 7'd50;
        default: a_length = a_length;
      endcase
      frame_conf[s+1] = s1_field_reg[s*FIELD_W+F_CONF];
      frame_shift[(s+1)*4+:4] = a_length[3:0];
      frame_c_segment[(s+1)*3+:3] = a_length[6:4];
    end
  end

  // Give each segment its block index, counter and C bytes
  always @* begin : map_segments
    integer k;
    integer s;
    integer x;
    s1_last_block = {BLOCK_W{1'b0}};
    s1_counter = {(NUM_SEG * BLOCK_W) {1'b0}};
    s1_mask = {(NUM_SEG * 16) {1'b0}};
    s1_shift = {(NUM_SEG * 4) {1'b0}};
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      frame_index = s1_frame_reg[k*FRAME_W+:FRAME_W];
      start_seg   = {SEG_W{1'b0}};
      for (s = 0; s < MAX_SOF; s = s + 1) begin
        if (frame_index == s[FRAME_W-1:0] + 1'b1) start_seg = s1_start_seg_reg[s*SEG_W+:SEG_W];
      end
      if (frame_index == 0) begin
        block = open_block_reg + k[BLOCK_W-1:0];
      end else begin
        block = k[BLOCK_W-1:0] - {{(BLOCK_W - SEG_W) {1'b0}}, start_seg}
            - {{(BLOCK_W - 3) {1'b0}}, frame_c_segment[frame_index*3+:3]};
      end
      conf = frame_conf[frame_index];
      shift = frame_shift[frame_index*4+:4];
      last_pos = s1_dlast_pos_reg[4*k+:4];
      if (k == NUM_SEG - 1) s1_last_block = block;
      s1_counter[k*BLOCK_W+:BLOCK_W] = s1_sop_reg[k] ? {{(BLOCK_W - 1) {1'b0}}, 1'b1} : block + {{(BLOCK_W - 2) {1'b0}}, 2'd2};
      s1_shift[k*4+:4] = shift;
      for (x = 0; x < 16; x = x + 1) begin
        s1_mask[k*16+x] = s1_live_reg[k] && conf && !block[BLOCK_W-1]
            && (block != 0 || x >= shift) && (!s1_dlast_reg[k] || x <= last_pos);
      end
    end
  end

  wire [FRAME_W-1:0] s1_last_frame = s1_frame_reg[(NUM_SEG-1)*FRAME_W+:FRAME_W];
  wire s1_open_end = s1_live_reg[NUM_SEG-1] && !s1_dlast_reg[NUM_SEG-1];

  // Load the next beat's placement, forwarded when it is of the same channel
  wire [BLOCK_W+4:0] open_place = {open_block_reg, open_conf_reg, open_shift_reg};
  wire open_place_update = s1_valid_reg && s1_open_end;
  wire [BLOCK_W+4:0] open_place_next = open_place_update ?
      {s1_last_block + 1'b1, frame_conf[s1_last_frame], frame_shift[s1_last_frame*4+:4]} :
      open_place;
  wire open_place_forward = s1_valid_reg && (NUM_CHAN == 1 || s1_chan_reg == s0_chan_reg);
  reg [BLOCK_W+4:0] open_place_stored;

  always @* begin : pick_open_place
    integer c;
    open_place_stored = open_place;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && s0_chan_reg == c[CHAN_W-1:0])
        open_place_stored = open_place_chan_reg[c*(BLOCK_W+5)+:BLOCK_W+5];
    end
  end

  always @(posedge clk) begin : keep_open_place
    integer c;
    if (rst) begin
      open_block_reg <= {BLOCK_W{1'b0}};
      open_conf_reg <= 1'b0;
      open_shift_reg <= 4'd0;
      open_place_chan_reg <= {(NUM_CHAN * (BLOCK_W + 5)) {1'b0}};
    end else if (s1_adv) begin
      {open_block_reg, open_conf_reg, open_shift_reg} <= open_place_forward ?
          open_place_next : open_place_stored;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (open_place_update && s1_chan_reg == c[CHAN_W-1:0])
          open_place_chan_reg[c*(BLOCK_W+5)+:BLOCK_W+5] <= open_place_next;
      end
    end
  end

  // Capture key data in the cycle it is valid, whatever adv does
  reg [ENTRY_W-1:0] key_hold_reg[0:MAX_SOF-1];
  reg [MAX_SOF*ENTRY_W-1:0] key_now;

  always @(posedge clk) begin
    if (rst) begin
      key_fresh_reg <= {MAX_SOF{1'b0}};
    end else begin
      key_fresh_reg <= key_rd_en;
    end
  end

  always @(posedge clk) begin : hold_keys
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      if (key_fresh_reg[s]) key_hold_reg[s] <= key_rd_data[s*`ORB_KEY_W+:ENTRY_W];
    end
  end

  always @* begin : select_keys
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      key_now[s*ENTRY_W+:ENTRY_W] = key_fresh_reg[s] ? key_rd_data[s*`ORB_KEY_W+:ENTRY_W] : key_hold_reg[s];
    end
  end

  // Form the IV of each start, (SSCI || PN) XOR salt under XPN
  reg [MAX_SOF*96-1:0] s1_iv;
  reg [127:0] entry;
  reg [FIELD_W-1:0] field;

  always @* begin : form_iv
    integer s;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      entry = key_now[s*ENTRY_W+256+:128];
      field = s1_field_reg[s*FIELD_W+:FIELD_W];
      if (field[F_XPN]) begin
        s1_iv[s*96+:96] = {entry[127:96], field[F_PN+:64]} ^ entry[95:0];
      end else begin
        s1_iv[s*96+:96] = {field[F_SCI+:64], field[F_PN+:32]};
      end
    end
  end

  // Lane feed stage

  reg                       s2_valid_reg;
  reg [NUM_SEG*FRAME_W-1:0] s2_frame_reg;
  reg [NUM_SEG*BLOCK_W-1:0] s2_counter_reg;
  reg [    MAX_SOF*256-1:0] s2_key_reg;
  reg [     MAX_SOF*96-1:0] s2_iv_reg;
  reg [        MAX_SOF-1:0] s2_k256_reg;
  reg                       s2_open_end_reg;
  reg [        FRAME_W-1:0] s2_last_frame_reg;
  reg [         SIDE_W-1:0] s2_side_reg;
  reg [         CHAN_W-1:0] s2_chan_reg;
  reg [              255:0] open_key_reg;
  reg [               95:0] open_iv_reg;
  reg                       open_k256_reg;
  reg [   NUM_CHAN*352-1:0] open_key_chan_reg;
  reg [       NUM_CHAN-1:0] open_k256_chan_reg;

  always @(posedge clk) begin : feed_lanes
    integer s;
    if (rst) begin
      s2_valid_reg      <= 1'b0;
      s2_frame_reg      <= {(NUM_SEG * FRAME_W) {1'b0}};
      s2_counter_reg    <= {(NUM_SEG * BLOCK_W) {1'b0}};
      s2_open_end_reg   <= 1'b0;
      s2_last_frame_reg <= {FRAME_W{1'b0}};
      s2_side_reg       <= {SIDE_W{1'b0}};
      s2_k256_reg       <= {MAX_SOF{1'b0}};
      s2_chan_reg       <= {CHAN_W{1'b0}};
    end else if (s2_adv) begin
      s2_valid_reg      <= s1_valid_reg;
      s2_chan_reg       <= s1_chan_reg;
      s2_frame_reg      <= s1_frame_reg;
      s2_counter_reg    <= s1_counter;
      s2_open_end_reg   <= s1_open_end;
      s2_last_frame_reg <= s1_last_frame;
      s2_side_reg       <= {s1_valid_reg, s1_start_gcm_reg, s1_start_seg_reg, s1_shift, s1_mask};
      for (s = 0; s < MAX_SOF; s = s + 1) begin
        s2_k256_reg[s] <= s1_field_reg[s*FIELD_W+F_K256];
      end
    end
  end

  always @(posedge clk) begin : feed_keys
    integer s;
    if (s2_adv) begin
      s2_iv_reg <= s1_iv;
      for (s = 0; s < MAX_SOF; s = s + 1) begin
        s2_key_reg[s*256+:256] <= key_now[s*ENTRY_W+:256];
      end
    end
  end

  // Keep the key and IV of the frame left open, one set per channel
  wire open_take = s2_valid_reg && s2_open_end_reg && s2_last_frame_reg != 0;
  wire open_key_forward = s2_valid_reg && (NUM_CHAN == 1 || s2_chan_reg == s1_chan_reg);
  reg open_k256_next;
  reg [351:0] open_key_next;
  reg open_k256_stored;
  reg [351:0] open_key_stored;

  always @* begin : pick_open_key
    integer s;
    open_k256_next = open_k256_reg;
    open_key_next  = {open_key_reg, open_iv_reg};
    if (open_take) begin
      for (s = 0; s < MAX_SOF; s = s + 1) begin
        if (s2_last_frame_reg == s[FRAME_W-1:0] + 1'b1) begin
          open_k256_next = s2_k256_reg[s];
          open_key_next  = {s2_key_reg[s*256+:256], s2_iv_reg[s*96+:96]};
        end
      end
    end
  end

  always @* begin : pick_stored_key
    integer c;
    open_k256_stored = open_k256_reg;
    open_key_stored  = {open_key_reg, open_iv_reg};
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && s1_chan_reg == c[CHAN_W-1:0]) begin
        open_k256_stored = open_k256_chan_reg[c];
        open_key_stored  = open_key_chan_reg[c*352+:352];
      end
    end
  end

  always @(posedge clk) begin : keep_open_flag
    integer c;
    if (rst) begin
      open_k256_reg      <= 1'b0;
      open_k256_chan_reg <= {NUM_CHAN{1'b0}};
    end else if (s2_adv) begin
      open_k256_reg <= open_key_forward ? open_k256_next : open_k256_stored;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (open_take && s2_chan_reg == c[CHAN_W-1:0]) open_k256_chan_reg[c] <= open_k256_next;
      end
    end
  end

  always @(posedge clk) begin : keep_open_key
    integer c;
    if (s2_adv) begin
      {open_key_reg, open_iv_reg} <= open_key_forward ? open_key_next : open_key_stored;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (open_take && s2_chan_reg == c[CHAN_W-1:0])
          open_key_chan_reg[c*352+:352] <= open_key_next;
      end
    end
  end

  wire [     NUM_SEG*128-1:0] lane_out;
  wire [ (MAX_SOF+1)*256-1:0] frame_key;
  wire [           MAX_SOF:0] frame_k256;
  wire [(MAX_SOF+1)*1792-1:0] round_keys;

  // Gather the keys of the beat, the open frame first
  assign frame_key  = {s2_key_reg, open_key_reg};
  assign frame_k256 = {s2_k256_reg, open_k256_reg};

  // Expand one key schedule per frame of the beat
  generate
    for (g = 0; g <= MAX_SOF; g = g + 1) begin : gen_key
      orb_aes_key_pipe key_pipe (
          .clk       (clk),
          .adv_next  (adv_next),
          .in_key    (frame_key[g*256+:256]),
          .in_k256   (frame_k256[g]),
          .round_keys(round_keys[g*1792+:1792])
      );
    end
  endgenerate

  // Run one data pipeline per segment on the round keys of its frame
  generate
    for (g = 0; g < NUM_SEG; g = g + 1) begin : gen_lane
      wire [FRAME_W-1:0] lane_frame = s2_frame_reg[g*FRAME_W+:FRAME_W];
      reg  [      127:0] lane_first_key;
      reg  [       95:0] lane_iv;
      reg                lane_k256;

      always @* begin : select_frame
        integer f;
        lane_first_key = open_key_reg[255:128];
        lane_iv = open_iv_reg;
        lane_k256 = open_k256_reg;
        for (f = 1; f <= MAX_SOF; f = f + 1) begin
          if (lane_frame == f[FRAME_W-1:0]) begin
            lane_first_key = s2_key_reg[(f-1)*256+128+:128];
            lane_iv = s2_iv_reg[(f-1)*96+:96];
            lane_k256 = s2_k256_reg[f-1];
          end
        end
      end

      orb_aes_data_pipe #(
          .NUM_KEY (MAX_SOF + 1),
          .SELECT_W(FRAME_W)
      ) data_pipe (
          .clk         (clk),
          .adv_next    (adv_next),
          .in_block    ({lane_iv, {(32 - BLOCK_W) {1'b0}}, s2_counter_reg[g*BLOCK_W+:BLOCK_W]}),
          .in_first_key(lane_first_key),
          .in_select   (lane_frame),
          .in_k256     (lane_k256),
          .round_keys  (round_keys),
          .out_block   (lane_out[g*128+:128])
      );
    end
  endgenerate

  // Delay the sideband to the lane outputs
  wire [SIDE_W-1:0] side;

  orb_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(LANE_LATENCY),
      .RESET(1)
  ) side_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (s2_side_reg),
      .out_data(side)
  );

  // Bring the channel to the lane outputs, and the next beat's a cycle ahead
  wire [CHAN_W-1:0] side_next_chan;
  wire [CHAN_W-1:0] side_chan;

  orb_delay #(
      .WIDTH(CHAN_W),
      .DEPTH(LANE_LATENCY - 1),
      .RESET(1)
  ) chan_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (s2_chan_reg),
      .out_data(side_next_chan)
  );

  orb_delay #(
      .WIDTH(CHAN_W),
      .DEPTH(1),
      .RESET(1)
  ) side_chan_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_next),
      .in_data (side_next_chan),
      .out_data(side_chan)
  );

  wire                     side_valid = side[SIDE_W-1];
  wire [   NUM_SEG*16-1:0] side_mask = side[NUM_SEG*16-1:0];
  wire [    NUM_SEG*4-1:0] side_shift = side[NUM_SEG*20-1:NUM_SEG*16];
  wire [MAX_SOF*SEG_W-1:0] side_start_seg = side[NUM_SEG*20+:MAX_SOF*SEG_W];
  wire [      MAX_SOF-1:0] side_start_gcm = side[NUM_SEG*20+MAX_SOF*SEG_W+:MAX_SOF];

  reg  [            127:0] carry_reg;
  reg  [ NUM_CHAN*128-1:0] carry_chan_reg;
  reg                      out_valid_reg;
  reg  [  128*NUM_SEG-1:0] out_ks_reg;
  reg  [  MAX_SOF*128-1:0] out_ej0_reg;
  reg  [  128*NUM_SEG-1:0] ks_next;
  reg  [  MAX_SOF*128-1:0] ej0_next;
  reg  [            255:0] window;
  reg  [            255:0] shifted;

  // Funnel blocks j-1 and j onto the C bytes of each segment. The lane to the left may
  // serve another frame, which is harmless because the mask blanks every byte taken from it.
  always @* begin : funnel
    integer k;
    integer x;
    for (k = 0; k < NUM_SEG; k = k + 1) begin
      if (k == 0) window = {carry_reg, lane_out[127:0]};
      else window = {lane_out[(k-1)*128+:128], lane_out[k*128+:128]};
      shifted = window >> (8 * side_shift[k*4+:4]);
      for (x = 0; x < 16; x = x + 1) begin
        ks_next[128*k+8*x+:8] = shifted[127-8*x-:8] & {8{side_mask[k*16+x]}};
      end
    end
  end

  // Pick E(J0) from the start segment of each frame
  always @* begin : pick_ej0
    integer s;
    integer k;
    for (s = 0; s < MAX_SOF; s = s + 1) begin
      ej0_next[s*128+:128] = 128'd0;
      for (k = 0; k < NUM_SEG; k = k + 1) begin
        if (side_start_gcm[s] && side_start_seg[s*SEG_W+:SEG_W] == k[SEG_W-1:0])
          ej0_next[s*128+:128] = lane_out[k*128+:128];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (out_adv) begin
      out_valid_reg <= side_valid;
    end
  end

  // Carry only real beats so that bubbles inside a frame keep block j-1. The next
  // beat's carry is loaded here, forwarded when it is of the same channel.
  wire carry_forward = side_valid && (NUM_CHAN == 1 || side_chan == side_next_chan);
  reg [127:0] carry_stored;

  always @* begin : pick_carry
    integer c;
    carry_stored = carry_reg;
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (NUM_CHAN > 1 && side_next_chan == c[CHAN_W-1:0])
        carry_stored = carry_chan_reg[c*128+:128];
    end
  end

  always @(posedge clk) begin : keep_carry
    integer c;
    if (out_adv) begin
      out_ks_reg  <= ks_next;
      out_ej0_reg <= ej0_next;
      carry_reg   <= carry_forward ? lane_out[(NUM_SEG-1)*128+:128] : carry_stored;
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (side_valid && side_chan == c[CHAN_W-1:0])
          carry_chan_reg[c*128+:128] <= lane_out[(NUM_SEG-1)*128+:128];
      end
    end
  end

  // Add a lane for the block after the last segment, for the frame still open at the end of
  // the beat. Segment 0 of the next beat computes the same block again, because a beat whose
  // frame starts in segment 0 with offset 0 already needs every segment lane.
  generate
    if (NEXT_SEG != 0) begin : gen_next
      reg                s0_next_dlast_reg;
      reg  [        3:0] s0_next_pos_reg;
      reg                s1_next_dlast_reg;
      reg  [        3:0] s1_next_pos_reg;
      reg  [BLOCK_W-1:0] next_block;
      reg                next_conf;
      reg  [        3:0] next_shift;
      reg  [       15:0] next_mask;
      reg  [BLOCK_W-1:0] s2_next_counter_reg;
      reg  [       19:0] s2_next_side_reg;
      wire [       19:0] next_side;
      reg  [      127:0] next_first_key;
      reg  [       95:0] next_iv;
      reg                next_k256;
      wire [      127:0] next_lane_out;
      wire [      255:0] next_window;
      wire [      255:0] next_shifted;
      reg  [      127:0] next_ks;
      reg  [      127:0] out_next_ks_reg;

      reg                s0_next_end_reg;

      // Carry the next segment's dlast with the beat
      always @(posedge clk) begin
        if (rst) begin
          s0_next_dlast_reg <= 1'b0;
          s0_next_pos_reg   <= 4'd0;
          s0_next_end_reg   <= 1'b0;
          s1_next_dlast_reg <= 1'b0;
          s1_next_pos_reg   <= 4'd0;
        end else begin
          if (s0_adv) begin
            s0_next_dlast_reg <= in_next_dlast;
            s0_next_pos_reg   <= in_next_dlast_pos;
            s0_next_end_reg   <= in_next_end;
          end
          if (s1_adv) begin
            s1_next_dlast_reg <= s0_next_dlast_reg;
            s1_next_pos_reg   <= s0_next_pos_reg;
          end
        end
      end

      assign s0_next_end = s0_next_end_reg;

      // Place C of the open frame in the next segment
      always @* begin : place_next
        integer x;
        next_block = s1_last_block + 1'b1;
        next_conf  = frame_conf[s1_last_frame];
        next_shift = frame_shift[s1_last_frame*4+:4];
        for (x = 0; x < 16; x = x + 1) begin
          next_mask[x] = s1_open_end && next_conf && !next_block[BLOCK_W-1]
              && (next_block != 0 || x >= next_shift)
              && (!s1_next_dlast_reg || x <= s1_next_pos_reg);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          s2_next_counter_reg <= {BLOCK_W{1'b0}};
          s2_next_side_reg    <= 20'd0;
        end else if (s2_adv) begin
          s2_next_counter_reg <= next_block + {{(BLOCK_W - 2) {1'b0}}, 2'd2};
          s2_next_side_reg    <= {next_shift, next_mask};
        end
      end

      orb_delay #(
          .WIDTH(20),
          .DEPTH(LANE_LATENCY),
          .RESET(1)
      ) next_side_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_next),
          .in_data (s2_next_side_reg),
          .out_data(next_side)
      );

      // Run the extra lane on the keys of the last frame
      always @* begin : select_next_frame
        integer f;
        next_first_key = open_key_reg[255:128];
        next_iv = open_iv_reg;
        next_k256 = open_k256_reg;
        for (f = 1; f <= MAX_SOF; f = f + 1) begin
          if (s2_last_frame_reg == f[FRAME_W-1:0]) begin
            next_first_key = s2_key_reg[(f-1)*256+128+:128];
            next_iv = s2_iv_reg[(f-1)*96+:96];
            next_k256 = s2_k256_reg[f-1];
          end
        end
      end

      orb_aes_data_pipe #(
          .NUM_KEY (MAX_SOF + 1),
          .SELECT_W(FRAME_W)
      ) next_pipe (
          .clk         (clk),
          .adv_next    (adv_next),
          .in_block    ({next_iv, {(32 - BLOCK_W) {1'b0}}, s2_next_counter_reg}),
          .in_first_key(next_first_key),
          .in_select   (s2_last_frame_reg),
          .in_k256     (next_k256),
          .round_keys  (round_keys),
          .out_block   (next_lane_out)
      );

      // Funnel the last lane and the extra lane onto the next segment
      assign next_window  = {lane_out[(NUM_SEG-1)*128+:128], next_lane_out};
      assign next_shifted = next_window >> (8 * next_side[19:16]);

      always @* begin : funnel_next
        integer x;
        for (x = 0; x < 16; x = x + 1) begin
          next_ks[8*x+:8] = next_shifted[127-8*x-:8] & {8{next_side[x]}};
        end
      end

      always @(posedge clk) begin
        if (out_adv) out_next_ks_reg <= next_ks;
      end

      assign out_next_ks = out_next_ks_reg;
    end else begin : gen_no_next
      assign s0_next_end = 1'b0;
      assign out_next_ks = 128'd0;
    end
  endgenerate

  assign out_valid = out_valid_reg;
  assign out_ks    = out_ks_reg;
  assign out_ej0   = out_ej0_reg;

endmodule
