// Egress framer

`include "orb_macsec_defs.vh"

module orb_etx_framer #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            chan_en,
    output wire                            front_adv,
    output wire                            front_adv_next,
    input  wire                            in_valid,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    input  wire [             NUM_SEG-1:0] in_live,
    input  wire [ MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [           MAX_SOF*7-1:0] in_sof_len,
    input  wire                            back_adv,
    output wire                            out_valid,
    output wire [         `ORB_CHAN_W-1:0] out_chan,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] out_data,
    output wire [             NUM_SEG-1:0] out_sop,
    output wire [             NUM_SEG-1:0] out_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output wire [             NUM_SEG-1:0] out_err,
    output wire [             NUM_SEG-1:0] out_dlast,
    output wire [           4*NUM_SEG-1:0] out_dlast_pos,
    output wire [ MAX_SOF*`ORB_DESC_W-1:0] out_desc,
    output wire [  MAX_SOF*`ORB_REC_W-1:0] out_rec,
    output wire [             MAX_SOF-1:0] out_ret,
    output wire [             MAX_SOF-1:0] drop_valid,
    output wire [  MAX_SOF*`ORB_REC_W-1:0] drop_rec
);

  localparam integer SUB_N = 3 * NUM_SEG;
  localparam integer SLOT_W = (MAX_SOF > 1) ? $clog2(MAX_SOF) : 1;
  localparam integer SUB_W = 128 + 12 + 2 * SLOT_W;
  localparam integer RUN_W = $clog2(NUM_SEG + 1);
  localparam integer RING = (NUM_SEG > 2) ? 32 : 8;
  localparam integer LEVEL_W = $clog2(RING) + 1;
  localparam integer TOTAL = (NUM_CHAN > 1) ? 7 * NUM_SEG : RING;
  localparam integer OFF_W = ($clog2(SUB_N + 1) > $clog2(RING)) ? $clog2(SUB_N + 1) : $clog2(RING);

  wire                            mid_adv_next;
  wire [    NUM_CHAN*LEVEL_W-1:0] ring_level_next;
  wire [             LEVEL_W+1:0] ring_sum_next;
  wire [         `ORB_CHAN_W-1:0] head_chan;

  // Scanned beat
  wire                            a_valid;
  wire [         `ORB_CHAN_W-1:0] a_chan;
  wire [  `ORB_SEG_W*NUM_SEG-1:0] a_data;
  wire [             NUM_SEG-1:0] a_sop;
  wire [             NUM_SEG-1:0] a_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] a_empty;
  wire [             NUM_SEG-1:0] a_err;
  wire [             NUM_SEG-1:0] a_live;
  wire [ MAX_SOF*`ORB_DESC_W-1:0] a_desc;
  wire [         MAX_SOF*128-1:0] a_tag;
  wire [             NUM_SEG-1:0] a_start;
  wire [             NUM_SEG-1:0] a_new;
  wire [      NUM_SEG*SLOT_W-1:0] a_slot;
  wire [      NUM_SEG*SLOT_W-1:0] a_end;
  wire [             NUM_SEG-1:0] a_sec;
  wire [             NUM_SEG-1:0] a_long;
  wire [             NUM_SEG-1:0] a_drop;
  wire [       NUM_SEG*RUN_W-1:0] a_run;
  wire [           2*NUM_SEG-1:0] a_cnt;
  wire [       NUM_SEG*OFF_W-1:0] a_pre;
  wire [               OFF_W-1:0] a_total;

  // Expanded beat
  wire                            xa_push;
  wire [         `ORB_CHAN_W-1:0] xa_chan;
  wire [               OFF_W-1:0] xa_total;
  wire [               SUB_N-1:0] xa_sub_on;
  wire [         SUB_N*OFF_W-1:0] xa_sub_off;
  wire [         SUB_N*SUB_W-1:0] xa_sub;
  wire [ MAX_SOF*`ORB_DESC_W-1:0] xa_desc;
  wire [  MAX_SOF*`ORB_REC_W-1:0] xa_rec;
  wire [             MAX_SOF-1:0] xa_ret;

  orb_etx_scan #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .OFF_W   (OFF_W),
      .SLOT_W  (SLOT_W),
      .RUN_W   (RUN_W)
  ) u_scan (
      .clk           (clk),
      .rst           (rst),
      .chan_en       (chan_en),
      .front_adv     (front_adv),
      .front_adv_next(front_adv_next),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .in_sop        (in_sop),
      .in_eop        (in_eop),
      .in_empty      (in_empty),
      .in_err        (in_err),
      .in_live       (in_live),
      .in_desc       (in_desc),
      .in_chan       (in_chan),
      .in_sof_len    (in_sof_len),
      .mid_adv_next  (mid_adv_next),
      .head_chan     (head_chan),
      .a_valid       (a_valid),
      .a_chan        (a_chan),
      .a_data        (a_data),
      .a_sop         (a_sop),
      .a_eop         (a_eop),
      .a_empty       (a_empty),
      .a_err         (a_err),
      .a_live        (a_live),
      .a_desc        (a_desc),
      .a_tag         (a_tag),
      .a_start       (a_start),
      .a_new         (a_new),
      .a_slot        (a_slot),
      .a_end         (a_end),
      .a_sec         (a_sec),
      .a_long        (a_long),
      .a_drop        (a_drop),
      .a_run         (a_run),
      .a_cnt         (a_cnt),
      .a_pre         (a_pre),
      .a_total       (a_total)
  );

  orb_etx_expand #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .SUB_N  (SUB_N),
      .OFF_W  (OFF_W),
      .SLOT_W (SLOT_W),
      .SUB_W  (SUB_W),
      .RUN_W  (RUN_W),
      .RING   (RING),
      .LEVEL_W(LEVEL_W),
      .TOTAL  (TOTAL)
  ) u_expand (
      .clk            (clk),
      .rst            (rst),
      .mid_adv_next   (mid_adv_next),
      .ring_level_next(ring_level_next),
      .ring_sum_next  (ring_sum_next),
      .head_chan      (head_chan),
      .a_valid        (a_valid),
      .a_chan         (a_chan),
      .a_data         (a_data),
      .a_sop          (a_sop),
      .a_eop          (a_eop),
      .a_empty        (a_empty),
      .a_err          (a_err),
      .a_live         (a_live),
      .a_desc         (a_desc),
      .a_tag          (a_tag),
      .a_start        (a_start),
      .a_new          (a_new),
      .a_slot         (a_slot),
      .a_end          (a_end),
      .a_sec          (a_sec),
      .a_long         (a_long),
      .a_drop         (a_drop),
      .a_run          (a_run),
      .a_cnt          (a_cnt),
      .a_pre          (a_pre),
      .a_total        (a_total),
      .xa_push        (xa_push),
      .xa_chan        (xa_chan),
      .xa_total       (xa_total),
      .xa_sub_on      (xa_sub_on),
      .xa_sub_off     (xa_sub_off),
      .xa_sub         (xa_sub),
      .xa_desc        (xa_desc),
      .xa_rec         (xa_rec),
      .xa_ret         (xa_ret),
      .drop_valid     (drop_valid),
      .drop_rec       (drop_rec)
  );

  orb_etx_pack #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .SUB_N  (SUB_N),
      .OFF_W  (OFF_W),
      .SLOT_W (SLOT_W),
      .SUB_W  (SUB_W),
      .RING   (RING),
      .LEVEL_W(LEVEL_W)
  ) u_pack (
      .clk            (clk),
      .rst            (rst),
      .chan_en        (chan_en),
      .xa_push        (xa_push),
      .xa_chan        (xa_chan),
      .xa_total       (xa_total),
      .xa_sub_on      (xa_sub_on),
      .xa_sub_off     (xa_sub_off),
      .xa_sub         (xa_sub),
      .xa_desc        (xa_desc),
      .xa_rec         (xa_rec),
      .xa_ret         (xa_ret),
      .ring_level_next(ring_level_next),
      .ring_sum_next  (ring_sum_next),
      .adv            (back_adv),
      .out_valid      (out_valid),
      .out_chan       (out_chan),
      .out_data       (out_data),
      .out_sop        (out_sop),
      .out_eop        (out_eop),
      .out_empty      (out_empty),
      .out_err        (out_err),
      .out_dlast      (out_dlast),
      .out_dlast_pos  (out_dlast_pos),
      .out_desc       (out_desc),
      .out_rec        (out_rec),
      .out_ret        (out_ret)
  );

endmodule
