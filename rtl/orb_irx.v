// Ingress direction

`include "orb_macsec_defs.vh"

module orb_irx #(
    parameter NUM_SEG  = `ORB_L_NUM_SEG,
    parameter MAX_SOF  = `ORB_L_MAX_SOF,
    parameter NUM_SECY = `ORB_L_NUM_SECY,
    parameter NUM_RXSC = `ORB_L_NUM_RXSC,
    parameter NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            init_busy,
    input  wire                            chan_en,
    input  wire [         `ORB_CHAN_W-1:0] s_irx_chan,
    output wire [         `ORB_CHAN_W-1:0] m_irx_chan,
    input  wire                            s_irx_valid,
    output wire                            s_irx_ready,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] s_irx_data,
    input  wire [             NUM_SEG-1:0] s_irx_sop,
    input  wire [             NUM_SEG-1:0] s_irx_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] s_irx_empty,
    input  wire [             NUM_SEG-1:0] s_irx_err,
    output wire                            m_irx_valid,
    input  wire                            m_irx_ready,
    output wire [  `ORB_SEG_W*NUM_SEG-1:0] m_irx_data,
    output wire [             NUM_SEG-1:0] m_irx_sop,
    output wire [             NUM_SEG-1:0] m_irx_eop,
    output wire [`ORB_EMPTY_W*NUM_SEG-1:0] m_irx_empty,
    output wire [             NUM_SEG-1:0] m_irx_err,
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
    output wire [             MAX_SOF-1:0] rec_conf,
    input  wire [           `ORB_SA_W-1:0] sa_rd_addr,
    output wire                            sa_rd_in_use,
    output wire [                    63:0] sa_rd_next_pn,
    output wire [                    63:0] sa_rd_lowest_pn
);

  localparam NUM_RXSA = 4 * NUM_RXSC;
  localparam USER_W = 13 * NUM_SEG + MAX_SOF * (`ORB_DESC_W + 130) + 10;

  wire adv;
  wire adv_next_early;
  wire front_adv_next;

  // Input stage
  wire i_valid;
  wire [`ORB_SEG_W*NUM_SEG-1:0] i_data;
  wire [`ORB_SEG_W-1:0] i_next;
  wire i_next_valid;
  wire i_next_dlast;
  wire [`ORB_EMPTY_W-1:0] i_next_dlast_pos;
  wire [NUM_SEG-1:0] i_sop;
  wire [NUM_SEG-1:0] i_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_empty;
  wire [NUM_SEG-1:0] i_err;
  wire [NUM_SEG-1:0] i_dlast;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] i_dlast_pos;
  wire [`ORB_SEG_W*MAX_SOF-1:0] i_icv;
  wire [NUM_SEG-1:0] i_len_bad;
  wire i_next_end;
  wire i_next_bad;
  wire i_next_err;
  wire [NUM_SEG-1:0] i_skip;
  wire [NUM_SEG-1:0] i_end_bad;
  wire [`ORB_TOK_W-1:0] i_tok;
  wire [`ORB_CHAN_W-1:0] i_chan;

  // Four channels in the large build, one in the small build
  orb_irx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) u_input (
      .clk             (clk),
      .rst             (rst),
      .adv_next        (front_adv_next),
      .init_busy       (init_busy),
      .chan_en         (chan_en),
      .s_irx_valid     (s_irx_valid),
      .s_irx_chan      (s_irx_chan),
      .s_irx_ready     (s_irx_ready),
      .s_irx_data      (s_irx_data),
      .s_irx_sop       (s_irx_sop),
      .s_irx_eop       (s_irx_eop),
      .s_irx_empty     (s_irx_empty),
      .s_irx_err       (s_irx_err),
      .tok_valid       (tok_valid),
      .tok_ready       (tok_ready),
      .tok             (tok),
      .i_valid         (i_valid),
      .i_chan          (i_chan),
      .i_data          (i_data),
      .i_next          (i_next),
      .i_next_valid    (i_next_valid),
      .i_next_dlast    (i_next_dlast),
      .i_next_dlast_pos(i_next_dlast_pos),
      .i_sop           (i_sop),
      .i_eop           (i_eop),
      .i_empty         (i_empty),
      .i_err           (i_err),
      .i_dlast         (i_dlast),
      .i_dlast_pos     (i_dlast_pos),
      .i_icv           (i_icv),
      .i_len_bad       (i_len_bad),
      .i_next_end      (i_next_end),
      .i_next_bad      (i_next_bad),
      .i_next_err      (i_next_err),
      .i_skip          (i_skip),
      .i_end_bad       (i_end_bad),
      .i_tok           (i_tok)
  );

  // Parser and SC lookup
  wire f_valid;
  wire [`ORB_SEG_W*NUM_SEG-1:0] f_data;
  wire [NUM_SEG-1:0] f_sop;
  wire [NUM_SEG-1:0] f_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] f_empty;
  wire [NUM_SEG-1:0] f_err;
  wire [NUM_SEG-1:0] f_dlast;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] f_dlast_pos;
  wire [`ORB_DESC_W*MAX_SOF-1:0] f_desc;
  wire [`ORB_SEG_W*MAX_SOF-1:0] f_icv;
  wire [`ORB_TOK_W-1:0] f_tok;
  wire [`ORB_CHAN_W-1:0] f_chan;
  wire [`ORB_SEG_W-1:0] f_next;
  wire f_next_valid;
  wire f_next_dlast;
  wire [`ORB_EMPTY_W-1:0] f_next_dlast_pos;
  wire f_next_end;
  wire f_next_bad;
  wire f_next_err;
  wire [NUM_SEG-1:0] f_skip;
  wire [NUM_SEG-1:0] f_end_bad;

  orb_irx_parser #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_CHAN(NUM_CHAN)
  ) u_parser (
      .clk             (clk),
      .rst             (rst),
      .adv_next        (front_adv_next),
      .chan_en         (chan_en),
      .i_valid         (i_valid),
      .i_data          (i_data),
      .i_next          (i_next),
      .i_next_valid    (i_next_valid),
      .i_next_dlast    (i_next_dlast),
      .i_next_dlast_pos(i_next_dlast_pos),
      .i_sop           (i_sop),
      .i_eop           (i_eop),
      .i_empty         (i_empty),
      .i_err           (i_err),
      .i_dlast         (i_dlast),
      .i_dlast_pos     (i_dlast_pos),
      .i_icv           (i_icv),
      .i_len_bad       (i_len_bad),
      .i_next_end      (i_next_end),
      .i_next_bad      (i_next_bad),
      .i_next_err      (i_next_err),
      .i_skip          (i_skip),
      .i_end_bad       (i_end_bad),
      .i_tok           (i_tok),
      .i_chan          (i_chan),
      .p_valid         (f_valid),
      .p_data          (f_data),
      .p_sop           (f_sop),
      .p_eop           (f_eop),
      .p_empty         (f_empty),
      .p_err           (f_err),
      .p_dlast         (f_dlast),
      .p_dlast_pos     (f_dlast_pos),
      .p_desc          (f_desc),
      .p_icv           (f_icv),
      .p_tok           (f_tok),
      .p_chan          (f_chan),
      .p_next          (f_next),
      .p_next_valid    (f_next_valid),
      .p_next_dlast    (f_next_dlast),
      .p_next_dlast_pos(f_next_dlast_pos),
      .p_next_end      (f_next_end),
      .p_next_bad      (f_next_bad),
      .p_next_err      (f_next_err),
      .p_skip          (f_skip),
      .p_end_bad       (f_end_bad),
      .tok_ack_valid   (tok_ack_valid),
      .tok_ack_src     (tok_ack_src),
      .tok_ack_chan    (tok_ack_chan),
      .sel_valid       (sel_valid),
      .sel_sa          (sel_sa)
  );

  // Skid buffer between the front and the validator's hold domain
  wire p_valid;
  wire [`ORB_SEG_W*NUM_SEG-1:0] p_data;
  wire [NUM_SEG-1:0] p_sop;
  wire [NUM_SEG-1:0] p_eop;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_empty;
  wire [NUM_SEG-1:0] p_err;
  wire [NUM_SEG-1:0] p_dlast;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_dlast_pos;
  wire [`ORB_DESC_W*MAX_SOF-1:0] p_desc;
  wire [`ORB_SEG_W*MAX_SOF-1:0] p_icv;
  wire [`ORB_TOK_W-1:0] p_tok;
  wire [`ORB_CHAN_W-1:0] p_chan;
  wire [`ORB_SEG_W-1:0] p_next;
  wire p_next_valid;
  wire p_next_dlast;
  wire [`ORB_EMPTY_W-1:0] p_next_dlast_pos;
  wire p_next_end;
  wire p_next_bad;
  wire p_next_err;
  wire [NUM_SEG-1:0] p_skip;
  wire [NUM_SEG-1:0] p_end_bad;

  orb_irx_front_buf #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF)
  ) u_front_buf (
      .clk             (clk),
      .rst             (rst),
      .adv             (adv),
      .front_adv_next  (front_adv_next),
      .f_valid         (f_valid),
      .f_data          (f_data),
      .f_sop           (f_sop),
      .f_eop           (f_eop),
      .f_empty         (f_empty),
      .f_err           (f_err),
      .f_dlast         (f_dlast),
      .f_dlast_pos     (f_dlast_pos),
      .f_desc          (f_desc),
      .f_icv           (f_icv),
      .f_tok           (f_tok),
      .f_chan          (f_chan),
      .f_next          (f_next),
      .f_next_valid    (f_next_valid),
      .f_next_dlast    (f_next_dlast),
      .f_next_dlast_pos(f_next_dlast_pos),
      .f_next_end      (f_next_end),
      .f_next_bad      (f_next_bad),
      .f_next_err      (f_next_err),
      .f_skip          (f_skip),
      .f_end_bad       (f_end_bad),
      .p_valid         (p_valid),
      .p_data          (p_data),
      .p_sop           (p_sop),
      .p_eop           (p_eop),
      .p_empty         (p_empty),
      .p_err           (p_err),
      .p_dlast         (p_dlast),
      .p_dlast_pos     (p_dlast_pos),
      .p_desc          (p_desc),
      .p_icv           (p_icv),
      .p_tok           (p_tok),
      .p_chan          (p_chan),
      .p_next          (p_next),
      .p_next_valid    (p_next_valid),
      .p_next_dlast    (p_next_dlast),
      .p_next_dlast_pos(p_next_dlast_pos),
      .p_next_end      (p_next_end),
      .p_next_bad      (p_next_bad),
      .p_next_err      (p_next_err),
      .p_skip          (p_skip),
      .p_end_bad       (p_end_bad)
  );

  // Validator around the GCM core
  wire g_in_valid;
  wire [`ORB_SEG_W*NUM_SEG-1:0] g_in_data;
  wire [NUM_SEG-1:0] g_in_sop;
  wire [NUM_SEG-1:0] g_in_dlast;
  wire [`ORB_EMPTY_W*NUM_SEG-1:0] g_in_dlast_pos;
  wire [MAX_SOF*`ORB_DESC_W-1:0] g_in_desc;
  wire [USER_W-1:0] g_in_user;
  wire g_out_valid;
  wire [`ORB_SEG_W*NUM_SEG-1:0] g_out_data;
  wire [USER_W-1:0] g_out_user;
  wire [NUM_SEG-1:0] g_out_tag_valid;
  wire [MAX_SOF*128-1:0] g_out_tag;
  wire [`ORB_CHAN_W-1:0] g_in_chan;
  wire [`ORB_CHAN_W-1:0] g_out_chan;
  wire [`ORB_SEG_W-1:0] g_in_next;
  wire g_in_next_dlast;
  wire [`ORB_EMPTY_W-1:0] g_in_next_dlast_pos;
  wire [`ORB_SEG_W-1:0] g_out_next;
  wire g_in_next_end;
  wire g_out_next_tag_valid;

  orb_irx_validator #(
      .NUM_SEG  (NUM_SEG),
      .MAX_SOF  (MAX_SOF),
      .NUM_RXSA (NUM_RXSA),
      .TOK_DEPTH(64),
      .USER_W   (USER_W),
      .NUM_CHAN (NUM_CHAN)
  ) u_validator (
      .clk                 (clk),
      .rst                 (rst),
      .chan_en             (chan_en),
      .adv                 (adv),
      .adv_next_early      (adv_next_early),
      .p_valid             (p_valid),
      .p_chan              (p_chan),
      .p_data              (p_data),
      .p_sop               (p_sop),
      .p_eop               (p_eop),
      .p_empty             (p_empty),
      .p_err               (p_err),
      .p_dlast             (p_dlast),
      .p_dlast_pos         (p_dlast_pos),
      .p_desc              (p_desc),
      .p_icv               (p_icv),
      .p_tok               (p_tok),
      .p_next              (p_next),
      .p_next_valid        (p_next_valid),
      .p_next_dlast        (p_next_dlast),
      .p_next_dlast_pos    (p_next_dlast_pos),
      .p_next_end          (p_next_end),
      .p_next_bad          (p_next_bad),
      .p_next_err          (p_next_err),
      .p_skip              (p_skip),
      .p_end_bad           (p_end_bad),
      .g_in_valid          (g_in_valid),
      .g_in_chan           (g_in_chan),
      .g_in_data           (g_in_data),
      .g_in_sop            (g_in_sop),
      .g_in_dlast          (g_in_dlast),
      .g_in_dlast_pos      (g_in_dlast_pos),
      .g_in_desc           (g_in_desc),
      .g_in_user           (g_in_user),
      .g_in_next           (g_in_next),
      .g_in_next_dlast     (g_in_next_dlast),
      .g_in_next_dlast_pos (g_in_next_dlast_pos),
      .g_in_next_end       (g_in_next_end),
      .g_out_valid         (g_out_valid),
      .g_out_chan          (g_out_chan),
      .g_out_data          (g_out_data),
      .g_out_user          (g_out_user),
      .g_out_tag_valid     (g_out_tag_valid),
      .g_out_tag           (g_out_tag),
      .g_out_next_tag_valid(g_out_next_tag_valid),
      .g_out_next          (g_out_next),
      .m_irx_valid         (m_irx_valid),
      .m_irx_ready         (m_irx_ready),
      .m_irx_chan          (m_irx_chan),
      .m_irx_data          (m_irx_data),
      .m_irx_sop           (m_irx_sop),
      .m_irx_eop           (m_irx_eop),
      .m_irx_empty         (m_irx_empty),
      .m_irx_err           (m_irx_err),
      .rec_valid           (rec_valid),
      .rec                 (rec),
      .rec_conf            (rec_conf),
      .ret_valid           (ret_valid),
      .ret_sa              (ret_sa),
      .sa_rd_addr          (sa_rd_addr),
      .sa_rd_in_use        (sa_rd_in_use),
      .sa_rd_next_pn       (sa_rd_next_pn),
      .sa_rd_lowest_pn     (sa_rd_lowest_pn)
  );

  orb_gcm_core #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .ENCRYPT (0),
      .USER_W  (USER_W),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(1)
  ) u_gcm (
      .clk               (clk),
      .rst               (rst),
      .adv_next_early    (adv_next_early),
      .chan_en           (chan_en),
      .in_valid          (g_in_valid),
      .in_chan           (g_in_chan),
      .in_data           (g_in_data),
      .in_sop            (g_in_sop),
      .in_dlast          (g_in_dlast),
      .in_dlast_pos      (g_in_dlast_pos),
      .in_desc           (g_in_desc),
      .in_user           (g_in_user),
      .in_next           (g_in_next),
      .in_next_dlast     (g_in_next_dlast),
      .in_next_dlast_pos (g_in_next_dlast_pos),
      .in_next_end       (g_in_next_end),
      .key_rd_en         (key_rd_en),
      .key_rd_addr       (key_rd_addr),
      .key_rd_data       (key_rd_data),
      .hpw_rd_en         (hpw_rd_en),
      .hpw_rd_addr       (hpw_rd_addr),
      .hpw_rd_data       (hpw_rd_data),
      .out_valid         (g_out_valid),
      .out_data          (g_out_data),
      .out_user          (g_out_user),
      .out_chan          (g_out_chan),
      .out_tag_valid     (g_out_tag_valid),
      .out_tag           (g_out_tag),
      .out_next          (g_out_next),
      .out_next_tag_valid(g_out_next_tag_valid)
  );

endmodule
