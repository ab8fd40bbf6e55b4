// GCM core

`include "orb_macsec_defs.vh"
`include "orb_gcm_core.vh"

module orb_gcm_core #(
    parameter NUM_SEG  = 8,
    parameter MAX_SOF  = 2,
    parameter ENCRYPT  = 1,
    parameter USER_W   = 1,
    parameter NUM_CHAN = 1,
    parameter NEXT_SEG = 0
) (
    input clk,
    input rst,
    input adv_next_early,
    input chan_en,

    input                           in_valid,
    input [        `ORB_CHAN_W-1:0] in_chan,
    input [        128*NUM_SEG-1:0] in_data,
    input [            NUM_SEG-1:0] in_sop,
    input [            NUM_SEG-1:0] in_dlast,
    input [          4*NUM_SEG-1:0] in_dlast_pos,
    input [MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input [             USER_W-1:0] in_user,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only with NEXT_SEG set
    input [                  127:0] in_next,
    input                           in_next_dlast,
    input [                    3:0] in_next_dlast_pos,
    input                           in_next_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output [           MAX_SOF-1:0] key_rd_en,
    output [ MAX_SOF*`ORB_SA_W-1:0] key_rd_addr,
    input  [MAX_SOF*`ORB_KEY_W-1:0] key_rd_data,

    output [           MAX_SOF-1:0] hpw_rd_en,
    output [ MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr,
    input  [MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data,

    output                   out_valid,
    output [128*NUM_SEG-1:0] out_data,
    output [     USER_W-1:0] out_user,
    output [`ORB_CHAN_W-1:0] out_chan,
    output [    NUM_SEG-1:0] out_tag_valid,
    output [MAX_SOF*128-1:0] out_tag,
    output [          127:0] out_next,
    output                   out_next_tag_valid
);

  localparam FARM_LATENCY = `ORB_AES_FARM_LATENCY;
  localparam GHASH_LATENCY = `ORB_GHASH_LATENCY;
  // Documented latency, which testbenches take from the include
  /* verilator lint_off UNUSEDPARAM */
  localparam LATENCY = `ORB_GCM_CORE_LATENCY;
  /* verilator lint_on UNUSEDPARAM */
  localparam FIELD_W = 14;

  // Keep the descriptor fields GHASH reads
  wire [MAX_SOF*FIELD_W-1:0] in_field;
  wire [MAX_SOF*FIELD_W-1:0] ks_field;
  wire [MAX_SOF*`ORB_DESC_W-1:0] ks_desc;

  genvar slot;
  generate
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin : gen_field
      /* verilator lint_off UNUSEDSIGNAL */
      // GHASH needs only its framing fields and the SA
      wire [`ORB_DESC_W-1:0] desc = in_desc[slot*`ORB_DESC_W+:`ORB_DESC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [FIELD_W-1:0] field = ks_field[slot*FIELD_W+:FIELD_W];
      reg [`ORB_DESC_W-1:0] rebuilt;

      assign in_field[slot*FIELD_W+:FIELD_W] = {
        desc[`ORB_D_SA],
        desc[`ORB_D_TAG_LONG],
        desc[`ORB_D_OFFSET],
        desc[`ORB_D_CONF],
        desc[`ORB_D_GCM_EN]
      };

      // Rebuild a descriptor with the other fields zero
      always @* begin
        rebuilt = {`ORB_DESC_W{1'b0}};
        {rebuilt[`ORB_D_SA], rebuilt[`ORB_D_TAG_LONG], rebuilt[`ORB_D_OFFSET],
         rebuilt[`ORB_D_CONF], rebuilt[`ORB_D_GCM_EN]} = field;
      end

      assign ks_desc[slot*`ORB_DESC_W+:`ORB_DESC_W] = rebuilt;
    end
  endgenerate

  // Register the first level of enable copies, each for a group of delay
  // lines, so that no enable net drives more than about 64 copies before
  // placement. The farm and GHASH register their own first level.
  localparam ADV_DATA = 0;
  localparam ADV_SIDE = 1;
  localparam ADV_CHAN = 2;
  localparam ADV_NEXT = 3;
  localparam ADV_GROUPS = (NEXT_SEG != 0) ? 4 : 3;

  wire [ADV_GROUPS-1:0] adv_group;

  orb_copy_reg #(
      .COPIES(ADV_GROUPS),
      .RESET (0)
  ) adv_groups (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next_early),
      .q  (adv_group)
  );

  // Use channel 0 for every beat in the base mode
  wire [`ORB_CHAN_W-1:0] chan = in_chan & {`ORB_CHAN_W{chan_en}};

  // Generate keystream
  wire                   farm_valid;
  wire [128*NUM_SEG-1:0] farm_ks;
  wire [MAX_SOF*128-1:0] farm_ej0;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only with NEXT_SEG set
  wire [          127:0] farm_next_ks;
  /* verilator lint_on UNUSEDSIGNAL */

  orb_aes_farm #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(NEXT_SEG)
  ) u_farm (
      .clk              (clk),
      .rst              (rst),
      .adv_next_early   (adv_next_early),
      .in_valid         (in_valid),
      .in_chan          (chan),
      .in_sop           (in_sop),
      .in_dlast         (in_dlast),
      .in_dlast_pos     (in_dlast_pos),
      .in_desc          (in_desc),
      .in_next_dlast    (in_next_dlast),
      .in_next_dlast_pos(in_next_dlast_pos),
      .in_next_end      (in_next_end),
      .key_rd_en        (key_rd_en),
      .key_rd_addr      (key_rd_addr),
      .key_rd_data      (key_rd_data),
      .out_valid        (farm_valid),
      .out_ks           (farm_ks),
      .out_ej0          (farm_ej0),
      .out_next_ks      (farm_next_ks)
  );

  // Delay data and sideband to the keystream
  wire [128*NUM_SEG-1:0] ks_data;
  wire [    NUM_SEG-1:0] ks_sop;
  wire [    NUM_SEG-1:0] ks_dlast;
  wire [  4*NUM_SEG-1:0] ks_dlast_pos;
  wire [     USER_W-1:0] ks_user;
  wire [`ORB_CHAN_W-1:0] ks_next_chan;
  wire [`ORB_CHAN_W-1:0] ks_chan;

  orb_delay #(
      .WIDTH(128 * NUM_SEG),
      .DEPTH(FARM_LATENCY),
      .RESET(0)
  ) u_ks_data_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_group[ADV_DATA]),
      .in_data (in_data),
      .out_data(ks_data)
  );

  // Reset the sideband, which carries the user's control bits
  orb_delay #(
      .WIDTH(6 * NUM_SEG + USER_W + MAX_SOF * FIELD_W),
      .DEPTH(FARM_LATENCY),
      .RESET(1)
  ) u_ks_side_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_group[ADV_SIDE]),
      .in_data ({in_sop, in_dlast, in_dlast_pos, in_user, in_field}),
      .out_data({ks_sop, ks_dlast, ks_dlast_pos, ks_user, ks_field})
  );

  // Bring the channel to GHASH, and the next beat's a cycle ahead
  orb_delay #(
      .WIDTH(`ORB_CHAN_W),
      .DEPTH(FARM_LATENCY - 1),
      .RESET(1)
  ) u_ks_next_chan_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_group[ADV_CHAN]),
      .in_data (chan),
      .out_data(ks_next_chan)
  );

  orb_delay #(
      .WIDTH(`ORB_CHAN_W),
      .DEPTH(1),
      .RESET(1)
  ) u_ks_chan_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_group[ADV_SIDE]),
      .in_data (ks_next_chan),
      .out_data(ks_chan)
  );

  // Apply keystream
  wire [128*NUM_SEG-1:0] xor_data = ks_data ^ farm_ks;
  wire [128*NUM_SEG-1:0] cipher_data = (ENCRYPT != 0) ? xor_data : ks_data;

  // Bring the next segment and its end marks to GHASH
  wire [          127:0] hash_next;
  wire                   hash_next_dlast;
  wire [            3:0] hash_next_dlast_pos;
  wire                   hash_next_end;

  // Authenticate the ciphertext
  orb_ghash #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(NEXT_SEG)
  ) u_ghash (
      .clk           (clk),
      .rst           (rst),
      .adv_next_early(adv_next_early),
      .in_valid      (farm_valid),
      .in_chan       (ks_chan),
      .in_next_chan  (ks_next_chan),
      .in_data       (cipher_data),
      .in_sop        (ks_sop),
      .in_dlast      (ks_dlast),
      .in_dlast_pos  (ks_dlast_pos),
      .in_desc       (ks_desc),
      .in_ej0        (farm_ej0),
      .hpw_rd_en     (hpw_rd_en),
      .hpw_rd_addr   (hpw_rd_addr),
      .hpw_rd_data   (hpw_rd_data),
      .out_valid     (out_valid),
      .out_tag_valid (out_tag_valid),
      .out_tag       (out_tag),
      .in_next       (hash_next),
      .in_next_dlast (hash_next_dlast),
      .in_next_pos   (hash_next_dlast_pos),
      .in_next_end   (hash_next_end),
      .out_next_tag  (out_next_tag_valid)
  );

  // Hold data until its tags are ready
  orb_delay #(
      .WIDTH(128 * NUM_SEG),
      .DEPTH(GHASH_LATENCY),
      .RESET(0)
  ) u_out_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_group[ADV_DATA]),
      .in_data (xor_data),
      .out_data(out_data)
  );

  orb_delay #(
      .WIDTH(USER_W + `ORB_CHAN_W),
      .DEPTH(GHASH_LATENCY),
      .RESET(1)
  ) u_user_delay (
      .clk     (clk),
      .rst     (rst),
      .adv_next(adv_group[ADV_SIDE]),
      .in_data ({ks_chan, ks_user}),
      .out_data({out_chan, out_user})
  );

  // Decrypt the next beat's first segment beside the beat
  generate
    if (NEXT_SEG != 0) begin : gen_next
      wire [127:0] ks_next;

      orb_delay #(
          .WIDTH(128),
          .DEPTH(FARM_LATENCY),
          .RESET(0)
      ) u_ks_next_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_group[ADV_NEXT]),
          .in_data (in_next),
          .out_data(ks_next)
      );

      orb_delay #(
          .WIDTH(128),
          .DEPTH(GHASH_LATENCY),
          .RESET(0)
      ) u_out_next_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_group[ADV_NEXT]),
          .in_data (ks_next ^ farm_next_ks),
          .out_data(out_next)
      );

      // Reset the end marks, which finish a frame
      orb_delay #(
          .WIDTH(6),
          .DEPTH(FARM_LATENCY),
          .RESET(1)
      ) u_ks_next_side_delay (
          .clk     (clk),
          .rst     (rst),
          .adv_next(adv_group[ADV_NEXT]),
          .in_data ({in_next_end, in_next_dlast, in_next_dlast_pos}),
          .out_data({hash_next_end, hash_next_dlast, hash_next_dlast_pos})
      );

      assign hash_next = (ENCRYPT != 0) ? ks_next ^ farm_next_ks : ks_next;
    end else begin : gen_no_next
      assign out_next = 128'd0;
      assign hash_next = 128'd0;
      assign hash_next_dlast = 1'b0;
      assign hash_next_dlast_pos = 4'd0;
      assign hash_next_end = 1'b0;
    end
  endgenerate

endmodule
