// Egress direction

`include "orb_macsec_defs.vh"

module orb_etx #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_SECY = 64,
    parameter integer NUM_RULE = 64,
    parameter integer NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            init_busy,
    input  wire                            chan_en,
    input  wire [         `ORB_CHAN_W-1:0] s_etx_chan,
    output wire [         `ORB_CHAN_W-1:0] m_etx_chan,
    input  wire                            s_etx_valid,
    output wire                            s_etx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_etx_data,
    input  wire [             NUM_SEG-1:0] s_etx_sop,
    input  wire [             NUM_SEG-1:0] s_etx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_etx_empty,
    input  wire [             NUM_SEG-1:0] s_etx_err,
    output wire                            m_etx_valid,
    input  wire                            m_etx_ready,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] m_etx_data,
    output wire [             NUM_SEG-1:0] m_etx_sop,
    output wire [             NUM_SEG-1:0] m_etx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_etx_empty,
    output wire [             NUM_SEG-1:0] m_etx_err,
    input  wire                            tok_valid,
    output wire [            NUM_CHAN-1:0] tok_ready,
    input  wire [          `ORB_TOK_W-1:0] tok,
    output wire                            tok_ack_valid,
    output wire                            tok_ack_src,
    output wire [         `ORB_CHAN_W-1:0] tok_ack_chan,
    output wire [             MAX_SOF-1:0] sel_valid,
    output wire [   MAX_SOF*`ORB_SA_W-1:0] sel_sa,
    output wire [             MAX_SOF-1:0] ret_valid,
    output wire [   MAX_SOF*`ORB_SA_W-1:0] ret_sa,
    output wire [             MAX_SOF-1:0] key_rd_en,
    output wire [   MAX_SOF*`ORB_SA_W-1:0] key_rd_addr,
    input  wire [  MAX_SOF*`ORB_KEY_W-1:0] key_rd_data,
    output wire [             MAX_SOF-1:0] hpw_rd_en,
    output wire [   MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr,
    input  wire [  MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data,
    output wire [             MAX_SOF-1:0] rec_valid,
    output wire [  MAX_SOF*`ORB_REC_W-1:0] rec,
    output wire [             MAX_SOF-1:0] drop_valid,
    output wire [  MAX_SOF*`ORB_REC_W-1:0] drop_rec,
    input  wire [           `ORB_SA_W-1:0] sa_rd_addr,
    output wire                            sa_rd_in_use,
    output wire [                    63:0] sa_rd_next_pn,
    output wire                            sa_rd_exhausted,
    input  wire [                    31:0] cfg_pn_thr32,
    input  wire [                    63:0] cfg_pn_thr64,
    output wire [             MAX_SOF-1:0] pn_evt_thr,
    output wire [             MAX_SOF-1:0] pn_evt_exh,
    output wire [   MAX_SOF*`ORB_SA_W-1:0] pn_evt_sa,
    output wire                            cut_evt
);

  localparam integer DATA_W = `ORB_SEG_W * NUM_SEG;
  localparam integer EMPTY_W = `ORB_EMPTY_W * NUM_SEG;
  localparam integer USER_W = MAX_SOF * (`ORB_REC_W + 1) + NUM_SEG * 11;

  wire                           front_adv;
  wire                           back_adv;
  wire                           back_adv_next_early;

  // Input stage outputs
  wire                           in_valid;
  wire [             DATA_W-1:0] in_data;
  wire [            NUM_SEG-1:0] in_sop;
  wire [            NUM_SEG-1:0] in_eop;
  wire [            EMPTY_W-1:0] in_empty;
  wire [            NUM_SEG-1:0] in_err;
  wire [            NUM_SEG-1:0] in_live;
  wire [         `ORB_TOK_W-1:0] in_tok;
  wire [        `ORB_CHAN_W-1:0] in_chan;
  wire [          MAX_SOF*7-1:0] in_sof_len;

  // Classifier outputs
  wire                           cls_valid;
  wire [             DATA_W-1:0] cls_data;
  wire [            NUM_SEG-1:0] cls_sop;
  wire [            NUM_SEG-1:0] cls_eop;
  wire [            EMPTY_W-1:0] cls_empty;
  wire [            NUM_SEG-1:0] cls_err;
  wire [            NUM_SEG-1:0] cls_live;
  wire [         `ORB_TOK_W-1:0] cls_tok;
  wire [        `ORB_CHAN_W-1:0] cls_chan;
  wire [          MAX_SOF*7-1:0] cls_sof_len;
  wire [            MAX_SOF-1:0] cls_start;
  wire [            MAX_SOF-1:0] cls_eapol;
  wire [          MAX_SOF*2-1:0] cls_action;
  wire [MAX_SOF*`ORB_SECY_W-1:0] cls_secy;

  // SA stage outputs
  wire                           sa_valid;
  wire [             DATA_W-1:0] sa_data;
  wire [            NUM_SEG-1:0] sa_sop;
  wire [            NUM_SEG-1:0] sa_eop;
  wire [            EMPTY_W-1:0] sa_empty;
  wire [            NUM_SEG-1:0] sa_err;
  wire [            NUM_SEG-1:0] sa_live;
  wire [MAX_SOF*`ORB_DESC_W-1:0] sa_desc;
  wire [        `ORB_CHAN_W-1:0] sa_chan;
  wire [          MAX_SOF*7-1:0] sa_sof_len;

  // Framer outputs
  wire                           fr_valid;
  wire [             DATA_W-1:0] fr_data;
  wire [            NUM_SEG-1:0] fr_sop;
  wire [            NUM_SEG-1:0] fr_eop;
  wire [            EMPTY_W-1:0] fr_empty;
  wire [            NUM_SEG-1:0] fr_err;
  wire [            NUM_SEG-1:0] fr_dlast;
  wire [          4*NUM_SEG-1:0] fr_dlast_pos;
  wire [MAX_SOF*`ORB_DESC_W-1:0] fr_desc;
  wire [ MAX_SOF*`ORB_REC_W-1:0] fr_rec;
  wire [            MAX_SOF-1:0] fr_ret;
  wire [        `ORB_CHAN_W-1:0] fr_chan;

  // GCM outputs
  wire                           gcm_valid;
  wire [             DATA_W-1:0] gcm_data;
  wire [             USER_W-1:0] gcm_user;
  wire [            NUM_SEG-1:0] gcm_tag_valid;
  wire [        MAX_SOF*128-1:0] gcm_tag;
  wire [        `ORB_CHAN_W-1:0] gcm_chan;

  orb_etx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) u_input (
      .clk        (clk),
      .rst        (rst),
      .init_busy  (init_busy),
      .chan_en    (chan_en),
      .adv        (front_adv),
      .s_etx_valid(s_etx_valid),
      .s_etx_ready(s_etx_ready),
      .s_etx_chan (s_etx_chan),
      .s_etx_data (s_etx_data),
      .s_etx_sop  (s_etx_sop),
      .s_etx_eop  (s_etx_eop),
      .s_etx_empty(s_etx_empty),
      .s_etx_err  (s_etx_err),
      .tok_valid  (tok_valid),
      .tok_ready  (tok_ready),
      .tok        (tok),
      .out_valid  (in_valid),
      .out_chan   (in_chan),
      .out_data   (in_data),
      .out_sop    (in_sop),
      .out_eop    (in_eop),
      .out_empty  (in_empty),
      .out_err    (in_err),
      .out_live   (in_live),
      .out_tok    (in_tok),
      .out_sof_len(in_sof_len),
      .cut_evt    (cut_evt)
  );

  orb_etx_classifier #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_RULE(NUM_RULE),
      .NUM_CHAN(NUM_CHAN)
  ) u_classifier (
      .clk        (clk),
      .rst        (rst),
      .adv        (front_adv),
      .chan_en    (chan_en),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .in_sop     (in_sop),
      .in_eop     (in_eop),
      .in_empty   (in_empty),
      .in_err     (in_err),
      .in_live    (in_live),
      .in_tok     (in_tok),
      .in_chan    (in_chan),
      .in_sof_len (in_sof_len),
      .out_valid  (cls_valid),
      .out_data   (cls_data),
      .out_sop    (cls_sop),
      .out_eop    (cls_eop),
      .out_empty  (cls_empty),
      .out_err    (cls_err),
      .out_live   (cls_live),
      .out_tok    (cls_tok),
      .out_start  (cls_start),
      .out_eapol  (cls_eapol),
      .out_action (cls_action),
      .out_secy   (cls_secy),
      .out_chan   (cls_chan),
      .out_sof_len(cls_sof_len)
  );

  orb_tx_sa #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY)
  ) u_tx_sa (
      .clk            (clk),
      .rst            (rst),
      .adv            (front_adv),
      .in_valid       (cls_valid),
      .in_data        (cls_data),
      .in_sop         (cls_sop),
      .in_eop         (cls_eop),
      .in_empty       (cls_empty),
      .in_err         (cls_err),
      .in_live        (cls_live),
      .in_tok         (cls_tok),
      .in_start       (cls_start),
      .in_eapol       (cls_eapol),
      .in_action      (cls_action),
      .in_secy        (cls_secy),
      .in_chan        (cls_chan),
      .in_sof_len     (cls_sof_len),
      .out_valid      (sa_valid),
      .out_data       (sa_data),
      .out_sop        (sa_sop),
      .out_eop        (sa_eop),
      .out_empty      (sa_empty),
      .out_err        (sa_err),
      .out_live       (sa_live),
      .out_desc       (sa_desc),
      .out_chan       (sa_chan),
      .out_sof_len    (sa_sof_len),
      .sel_valid      (sel_valid),
      .sel_sa         (sel_sa),
      .tok_ack_valid  (tok_ack_valid),
      .tok_ack_src    (tok_ack_src),
      .tok_ack_chan   (tok_ack_chan),
      .sa_rd_addr     (sa_rd_addr),
      .sa_rd_in_use   (sa_rd_in_use),
      .sa_rd_next_pn  (sa_rd_next_pn),
      .sa_rd_exhausted(sa_rd_exhausted),
      .cfg_pn_thr32   (cfg_pn_thr32),
      .cfg_pn_thr64   (cfg_pn_thr64),
      .pn_evt_thr     (pn_evt_thr),
      .pn_evt_exh     (pn_evt_exh),
      .pn_evt_sa      (pn_evt_sa)
  );

  orb_etx_framer #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) u_framer (
      .clk           (clk),
      .rst           (rst),
      .chan_en       (chan_en),
      .front_adv     (front_adv),
      /* verilator lint_off PINCONNECTEMPTY */
      .front_adv_next(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_valid      (sa_valid),
      .in_data       (sa_data),
      .in_sop        (sa_sop),
      .in_eop        (sa_eop),
      .in_empty      (sa_empty),
      .in_err        (sa_err),
      .in_live       (sa_live),
      .in_desc       (sa_desc),
      .in_chan       (sa_chan),
      .in_sof_len    (sa_sof_len),
      .back_adv      (back_adv),
      .out_valid     (fr_valid),
      .out_chan      (fr_chan),
      .out_data      (fr_data),
      .out_sop       (fr_sop),
      .out_eop       (fr_eop),
      .out_empty     (fr_empty),
      .out_err       (fr_err),
      .out_dlast     (fr_dlast),
      .out_dlast_pos (fr_dlast_pos),
      .out_desc      (fr_desc),
      .out_rec       (fr_rec),
      .out_ret       (fr_ret),
      .drop_valid    (drop_valid),
      .drop_rec      (drop_rec)
  );

  orb_gcm_core #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .ENCRYPT (1),
      .USER_W  (USER_W),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(0)
  ) u_gcm (
      .clk               (clk),
      .rst               (rst),
      .adv_next_early    (back_adv_next_early),
      .chan_en           (chan_en),
      .in_valid          (fr_valid),
      .in_chan           (fr_chan),
      .in_data           (fr_data),
      .in_sop            (fr_sop),
      .in_dlast          (fr_dlast),
      .in_dlast_pos      (fr_dlast_pos),
      .in_desc           (fr_desc),
      .in_user           ({fr_rec, fr_ret, fr_dlast_pos, fr_err, fr_empty, fr_eop, fr_sop}),
      .in_next           (128'd0),
      .in_next_dlast     (1'b0),
      .in_next_dlast_pos (4'd0),
      .in_next_end       (1'b0),
      .key_rd_en         (key_rd_en),
      .key_rd_addr       (key_rd_addr),
      .key_rd_data       (key_rd_data),
      .hpw_rd_en         (hpw_rd_en),
      .hpw_rd_addr       (hpw_rd_addr),
      .hpw_rd_data       (hpw_rd_data),
      .out_valid         (gcm_valid),
      .out_data          (gcm_data),
      .out_user          (gcm_user),
      .out_chan          (gcm_chan),
      .out_tag_valid     (gcm_tag_valid),
      .out_tag           (gcm_tag),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_next          (),
      .out_next_tag_valid()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  orb_etx_tail #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) u_tail (
      .clk           (clk),
      .rst           (rst),
      .chan_en       (chan_en),
      .adv           (back_adv),
      .adv_next_early(back_adv_next_early),
      .in_valid      (gcm_valid),
      .in_chan       (gcm_chan),
      .in_data       (gcm_data),
      .in_sop        (gcm_user[0+:NUM_SEG]),
      .in_eop        (gcm_user[NUM_SEG+:NUM_SEG]),
      .in_empty      (gcm_user[2*NUM_SEG+:EMPTY_W]),
      .in_err        (gcm_user[6*NUM_SEG+:NUM_SEG]),
      .in_dlast      (gcm_tag_valid),
      .in_dlast_pos  (gcm_user[7*NUM_SEG+:4*NUM_SEG]),
      .in_rec        (gcm_user[11*NUM_SEG+MAX_SOF+:MAX_SOF*`ORB_REC_W]),
      .in_ret        (gcm_user[11*NUM_SEG+:MAX_SOF]),
      .in_tag        (gcm_tag),
      .m_etx_valid   (m_etx_valid),
      .m_etx_chan    (m_etx_chan),
      .m_etx_ready   (m_etx_ready),
      .m_etx_data    (m_etx_data),
      .m_etx_sop     (m_etx_sop),
      .m_etx_eop     (m_etx_eop),
      .m_etx_empty   (m_etx_empty),
      .m_etx_err     (m_etx_err),
      .rec_valid     (rec_valid),
      .rec           (rec),
      .ret_valid     (ret_valid),
      .ret_sa        (ret_sa)
  );

endmodule
