// Ingress front testbench

`include "orb_macsec_defs.vh"

module tb_irx_front;
  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;
  // Channelized mode: the parser alone, driven per channel
  parameter bit CHAN_EN = 0;

  localparam int NUM_CHAN = CHAN_EN ? NUM_RXSC / 32 : 1;
  localparam int NUM_SA = 4 * NUM_RXSC;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int DESC_W = `ORB_DESC_W;
  localparam int SA_W = `ORB_SA_W;
  localparam int MAX_CYCLES = 3000000;
  localparam int STALL_LIMIT = CHAN_EN ? 5000 : 20000;

  bit clk;
  bit rst;
  // The units register their own copies of the hold enable from adv_next
  bit adv_next;
  bit adv;
  bit adv_prev;
  bit init_busy;

  logic s_valid;
  wire s_ready;
  logic [128*NUM_SEG-1:0] s_data;
  logic [NUM_SEG-1:0] s_sop;
  logic [NUM_SEG-1:0] s_eop;
  logic [4*NUM_SEG-1:0] s_empty;
  logic [NUM_SEG-1:0] s_err;
  logic tok_valid;
  wire tok_ready;
  logic [TOK_W-1:0] tok;

  logic i_valid;
  logic [128*NUM_SEG-1:0] i_data;
  logic [127:0] i_next;
  logic i_next_valid;
  logic i_next_dlast;
  logic [3:0] i_next_dlast_pos;
  logic [NUM_SEG-1:0] i_sop;
  logic [NUM_SEG-1:0] i_eop;
  logic [4*NUM_SEG-1:0] i_empty;
  logic [NUM_SEG-1:0] i_err;
  logic [NUM_SEG-1:0] i_dlast;
  logic [4*NUM_SEG-1:0] i_dlast_pos;
  logic [128*MAX_SOF-1:0] i_icv;
  logic [NUM_SEG-1:0] i_len_bad;
  logic i_next_end;
  logic i_next_bad;
  logic i_next_err;
  logic [NUM_SEG-1:0] i_skip;
  logic [NUM_SEG-1:0] i_end_bad;
  logic [TOK_W-1:0] i_tok;
  logic [`ORB_CHAN_W-1:0] i_chan = '0;

`ifdef WITH_PARSER
  localparam bit CHECK_PARSER = 1;
  wire p_valid;
  wire [128*NUM_SEG-1:0] p_data;
  wire [NUM_SEG-1:0] p_sop;
  wire [NUM_SEG-1:0] p_eop;
  wire [4*NUM_SEG-1:0] p_empty;
  wire [NUM_SEG-1:0] p_err;
  wire [NUM_SEG-1:0] p_dlast;
  wire [4*NUM_SEG-1:0] p_dlast_pos;
  wire [127:0] p_next;
  wire p_next_valid;
  wire p_next_dlast;
  wire [3:0] p_next_dlast_pos;
  wire p_next_end;
  wire p_next_bad;
  wire p_next_err;
  wire [NUM_SEG-1:0] p_skip;
  wire [NUM_SEG-1:0] p_end_bad;
  wire [DESC_W*MAX_SOF-1:0] p_desc;
  wire [128*MAX_SOF-1:0] p_icv;
  wire [TOK_W-1:0] p_tok;
  wire [`ORB_CHAN_W-1:0] p_chan;
  wire tok_ack_valid;
  wire tok_ack_src;
  wire [MAX_SOF-1:0] sel_valid;
  wire [SA_W*MAX_SOF-1:0] sel_sa;

  orb_irx_parser #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_CHAN(NUM_CHAN)
  ) parser (
      .clk             (clk),
      .rst             (rst),
      .adv_next        (adv_next),
      .chan_en         (CHAN_EN),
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
      .p_valid         (p_valid),
      .p_data          (p_data),
      .p_sop           (p_sop),
      .p_eop           (p_eop),
      .p_empty         (p_empty),
      .p_err           (p_err),
      .p_dlast         (p_dlast),
      .p_dlast_pos     (p_dlast_pos),
      .p_next          (p_next),
      .p_next_valid    (p_next_valid),
      .p_next_dlast    (p_next_dlast),
      .p_next_dlast_pos(p_next_dlast_pos),
      .p_next_end      (p_next_end),
      .p_next_bad      (p_next_bad),
      .p_next_err      (p_next_err),
      .p_skip          (p_skip),
      .p_end_bad       (p_end_bad),
      .p_desc          (p_desc),
      .p_icv           (p_icv),
      .p_tok           (p_tok),
      .p_chan          (p_chan),
      .tok_ack_valid   (tok_ack_valid),
      .tok_ack_src     (tok_ack_src),
      .sel_valid       (sel_valid),
      .sel_sa          (sel_sa)
  );

  // Observe the parser outputs
  wire o_valid = p_valid;
  wire [128*NUM_SEG-1:0] o_data = p_data;
  wire [NUM_SEG-1:0] o_sop = p_sop;
  wire [NUM_SEG-1:0] o_eop = p_eop;
  wire [4*NUM_SEG-1:0] o_empty = p_empty;
  wire [NUM_SEG-1:0] o_err = p_err;
  wire [NUM_SEG-1:0] o_dlast = p_dlast;
  wire [4*NUM_SEG-1:0] o_dlast_pos = p_dlast_pos;
  wire [127:0] o_next = p_next;
  wire o_next_valid = p_next_valid;
  wire o_next_dlast = p_next_dlast;
  wire [3:0] o_next_pos = p_next_dlast_pos;
  wire [128*MAX_SOF-1:0] o_icv = p_icv;
  wire [TOK_W-1:0] o_tok = p_tok;
  wire o_next_end = p_next_end;
  wire o_next_bad = p_next_bad;
  wire o_next_err = p_next_err;
  wire [NUM_SEG-1:0] o_skip = p_skip;
  wire [NUM_SEG-1:0] o_end_bad = p_end_bad;
`else
  localparam bit CHECK_PARSER = 0;
  wire [DESC_W*MAX_SOF-1:0] p_desc = '0;
  wire tok_ack_valid = 1'b0;
  wire tok_ack_src = 1'b0;
  wire [MAX_SOF-1:0] sel_valid = '0;
  wire [`ORB_SA_W*MAX_SOF-1:0] sel_sa = '0;

  // Observe the input stage outputs
  wire o_valid = i_valid;
  wire [128*NUM_SEG-1:0] o_data = i_data;
  wire [NUM_SEG-1:0] o_sop = i_sop;
  wire [NUM_SEG-1:0] o_eop = i_eop;
  wire [4*NUM_SEG-1:0] o_empty = i_empty;
  wire [NUM_SEG-1:0] o_err = i_err;
  wire [NUM_SEG-1:0] o_dlast = i_dlast;
  wire [4*NUM_SEG-1:0] o_dlast_pos = i_dlast_pos;
  wire [127:0] o_next = i_next;
  wire o_next_valid = i_next_valid;
  wire o_next_dlast = i_next_dlast;
  wire [3:0] o_next_pos = i_next_dlast_pos;
  wire [128*MAX_SOF-1:0] o_icv = i_icv;
  wire [TOK_W-1:0] o_tok = i_tok;
  wire o_next_end = i_next_end;
  wire o_next_bad = i_next_bad;
  wire o_next_err = i_next_err;
  wire [NUM_SEG-1:0] o_skip = i_skip;
  wire [NUM_SEG-1:0] o_end_bad = i_end_bad;
`endif

  always #5 clk = ~clk;

  // Scenario knobs, chosen by seed name
  string seed_name;
  int unsigned seed_value;
  int frames_wanted = 12000;
  int pct_gap = 15;
  int pct_stall = 15;
  int pct_idle = 20;
  int pct_untagged = 12;
  int pct_eapol = 4;
  int pct_bad = 12;
  int pct_unknown = 10;
  int pct_short = 30;
  int pct_runt = 10;
  int pct_trunc = 2;
  int pct_err = 3;
  int pct_tok = 3;
  int max_len = 300;
  int resets_wanted = 0;
  bit garbage_after_reset = 1;
  bit sl_pairs = 0;
  bit idle_tokens = 0;
  bit late_cuts = 0;
  int idle_rounds = 40;
  // Cycles from acceptance to the output for a token on an idle pipeline
  int idle_limit = 24;

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811c9dc5;
    for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
    return h;
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // Reference model of the configuration and the ingress rules
  class frame_t;
    int id;
    int chan;
    byte unsigned bytes[$];
    bit err;
    bit truncated;
    // Input stage view
    bit is_tagged;
    bit len_bad;
    bit cand;
    int cand_off;
    // Input stage view once the frame's start is seen: taken as good at its
    // start, checked at its end, its dlast, and finished with an earlier beat
    bit in_cand;
    bit in_check;
    int in_dlast;
    bit finished;
    int start_seg;
    // Lowest dlast that keeps the frame's output end out of the beats it
    // was not finished with, and a dlast moved to the last byte by a late cut
    int min_dlast;
    bit late_dlast;
    // Parser view, and the descriptor for the other decision of a frame whose
    // length the input stage may or may not know at its start
    bit ambiguous;
    logic [DESC_W-1:0] alt_desc;
    logic [DESC_W-1:0] alt_mask;
    bit alt_keep;
    logic [DESC_W-1:0] desc;
    logic [DESC_W-1:0] mask;
    bit keep;
    int dlast_off;
    bit [127:0] icv;
  endclass

  class event_t;
    bit is_tok;
    logic [TOK_W-1:0] tok;
    frame_t frame;
    // Frame segments accepted up to the token, and when it was accepted
    int segs_before;
    int accepted_at;
  endclass

  // Segment streams per channel
  typedef struct {
    logic [127:0] data;
    bit sop;
    bit eop;
    bit [3:0] empty;
    bit err;
    bit dlast;
    bit [3:0] dlast_pos;
    bit len_bad;
    bit [127:0] icv;
    bit skip;
    bit end_bad;
  } seg_t;

  // Expected parser output for one input beat or token
  class beat_t;
    bit valid;
    int chan;
    logic [128*NUM_SEG-1:0] data;
    bit [NUM_SEG-1:0] sop;
    bit [NUM_SEG-1:0] eop;
    bit [4*NUM_SEG-1:0] empty;
    bit [NUM_SEG-1:0] err;
    bit [NUM_SEG-1:0] dlast;
    bit [4*NUM_SEG-1:0] dlast_pos;
    bit [128*MAX_SOF-1:0] icv;
    int starts;
    logic [DESC_W-1:0] desc[MAX_SOF];
    logic [DESC_W-1:0] mask[MAX_SOF];
    int frame_id[MAX_SOF];
    logic [TOK_W-1:0] tok;
    logic [127:0] next;
    bit next_valid;
    bit next_dlast;
    bit [3:0] next_pos;
    bit next_end;
    bit next_bad;
    bit next_err;
    bit [NUM_SEG-1:0] skip;
    bit [NUM_SEG-1:0] end_bad;
  endclass

  bit [5:0] m_port_secy[4];
  bit [63:0] m_port_sci[4];
  bit [1:0] m_validate[NUM_SECY];
  bit m_replay[NUM_SECY];
  bit [1:0] m_offset[NUM_SECY];
  bit [1:0] m_suite[NUM_SECY];
  bit [31:0] m_window[NUM_SECY];
  bit m_sc_valid[NUM_RXSC];
  bit [5:0] m_sc_secy[NUM_RXSC];
  bit [63:0] m_sc_sci[NUM_RXSC];
  bit m_sa_in_use[NUM_SA];
  int n_port[4] = '{default: 0};

  function automatic void model_reset();
    m_port_secy = '{default: 0};
    m_port_sci  = '{default: 0};
    for (int i = 0; i < NUM_SECY; i++) begin
      m_validate[i] = 0;
      m_replay[i] = 0;
      m_offset[i] = 0;
      m_suite[i] = 0;
      m_window[i] = 0;
    end
    for (int i = 0; i < NUM_RXSC; i++) m_sc_valid[i] = 0;
    for (int i = 0; i < NUM_SA; i++) m_sa_in_use[i] = 0;
  endfunction

  function automatic void model_apply(logic [TOK_W-1:0] t);
    logic [`ORB_TOK_DATA_W-1:0] d = t[`ORB_T_DATA];
    int index = int'(t[`ORB_T_INDEX]);
    int c = int'(t[`ORB_T_CHAN]);
    if (!t[`ORB_T_VALID]) return;
    case (t[`ORB_T_OP])
      `ORB_TOK_PORT: begin
        m_port_secy[c] = d[`ORB_PT_IRX_SECY];
        m_port_sci[c]  = d[`ORB_PT_IMPLICIT_SCI];
        n_port[c]++;
      end
      `ORB_TOK_SECY:
      if (index < NUM_SECY) begin
        m_validate[index] = d[`ORB_P_VALIDATE];
        m_replay[index] = d[`ORB_P_REPLAY];
        m_offset[index] = d[`ORB_P_OFFSET];
        m_suite[index] = d[`ORB_P_SUITE];
        m_window[index] = d[`ORB_P_WINDOW];
      end
      `ORB_TOK_RXSC:
      if (index < NUM_RXSC) begin
        m_sc_valid[index] = d[`ORB_C_VALID];
        m_sc_secy[index]  = d[`ORB_C_SECY];
        m_sc_sci[index]   = d[`ORB_C_SCI];
      end
      `ORB_TOK_RXSC_OFF: if (index < NUM_RXSC) m_sc_valid[index] = 0;
      `ORB_TOK_SA_INVAL: if (index < NUM_SA) m_sa_in_use[index] = 0;
      `ORB_TOK_SA_VALID: if (index < NUM_SA) m_sa_in_use[index] = 1;
      default: ;
    endcase
  endfunction

  function automatic byte unsigned at(frame_t f, int i);
    return (i < f.bytes.size()) ? f.bytes[i] : 8'h00;
  endfunction

  // Expected descriptor and the fields that are defined for its outcome
  function automatic void describe(frame_t f, bit [3:0] outcome, bit gcm_en, int secy,
                                   bit tag_fields, bit [7:0] tci, bit [63:0] sci, bit [31:0] pn,
                                   bit [7:0] sl, int sc_index, int def_secy);
    logic [DESC_W-1:0] d = '0;
    logic [DESC_W-1:0] mk = '0;
    d[`ORB_D_OUTCOME] = outcome;
    mk[`ORB_D_OUTCOME] = '1;
    d[`ORB_D_GCM_EN] = gcm_en;
    mk[`ORB_D_GCM_EN] = 1;
    d[`ORB_D_SECY] = 6'(secy);
    mk[`ORB_D_SECY] = '1;
    d[`ORB_D_OFFSET] = m_offset[secy];
    d[`ORB_D_SUITE] = m_suite[secy];
    d[`ORB_D_VALIDATE] = m_validate[secy];
    d[`ORB_D_REPLAY] = m_replay[secy];
    d[`ORB_D_WINDOW] = m_window[secy];
    mk[`ORB_D_OFFSET] = '1;
    mk[`ORB_D_SUITE] = '1;
    mk[`ORB_D_VALIDATE] = '1;
    mk[`ORB_D_REPLAY] = '1;
    mk[`ORB_D_WINDOW] = '1;
    d[`ORB_D_EAPOL] = outcome == `ORB_IRX_EAPOL;
    mk[`ORB_D_EAPOL] = 1;
    d[`ORB_D_DEF_SECY] = 6'(def_secy);
    mk[`ORB_D_DEF_SECY] = '1;
    if (tag_fields) begin
      d[`ORB_D_CONF] = tci[3];
      d[`ORB_D_CHANGED] = tci[2];
      d[`ORB_D_TAG_LONG] = tci[5];
      d[`ORB_D_ES] = tci[6];
      d[`ORB_D_SCB] = tci[4];
      d[`ORB_D_AN] = tci[1:0];
      d[`ORB_D_SCI] = sci;
      d[`ORB_D_PN] = {32'd0, pn};
      d[`ORB_D_SL] = sl[5:0];
      mk[`ORB_D_CONF] = 1;
      mk[`ORB_D_CHANGED] = 1;
      mk[`ORB_D_TAG_LONG] = 1;
      mk[`ORB_D_ES] = 1;
      mk[`ORB_D_SCB] = 1;
      mk[`ORB_D_AN] = '1;
      mk[`ORB_D_SCI] = '1;
      mk[`ORB_D_PN] = '1;
      mk[`ORB_D_SL] = '1;
    end
    if (outcome == `ORB_IRX_PENDING || outcome == `ORB_IRX_NOT_USING_SA ||
        outcome == `ORB_IRX_UNUSED_SA) begin
      d[`ORB_D_SC]  = 7'(sc_index);
      d[`ORB_D_SA]  = 9'(4 * sc_index + tci[1:0]);
      mk[`ORB_D_SC] = '1;
      mk[`ORB_D_SA] = '1;
    end
    f.desc = d;
    f.mask = mk;
    f.keep = outcome == `ORB_IRX_PENDING || outcome == `ORB_IRX_UNUSED_SA;
  endfunction

  // Apply the ingress rules to one frame with the configuration as it stands
  function automatic void model_frame(frame_t f);
    int len = f.bytes.size();
    bit [15:0] etype = {at(f, 12), at(f, 13)};
    bit [7:0] tci = at(f, 14);
    bit [7:0] sl = at(f, 15);
    bit v = tci[7], es = tci[6], sc = tci[5], scb = tci[4], c = tci[2];
    bit [1:0] an = tci[1:0];
    int tag = sc ? 16 : 8;
    int sl6 = int'(sl[5:0]);
    bit [31:0] pn = {at(f, 16), at(f, 17), at(f, 18), at(f, 19)};
    bit [63:0] sci;
    bit hit = 0;
    int sc_index = 0;
    bit too_short, len_ok, bad;
    int secy;
    bit [3:0] outcome;
    bit gcm_en = 0;

    f.is_tagged = etype == `ORB_ETYPE_MACSEC;
    too_short   = len < 12 + tag + 16;
    if (sl6 == 0) len_ok = len - 12 - tag - 16 >= 48;
    else len_ok = (len == 12 + tag + sl6 + 16) || (len == 60 && 12 + tag + sl6 + 16 < 60);
    // The input stage also flags an SL of 48 or more, which no length can match
    f.len_bad = f.is_tagged && (too_short || !len_ok || sl6 >= 48);
    f.cand = f.is_tagged && !f.len_bad;
    f.cand_off = (sl6 != 0) ? 12 + tag + sl6 - 1 : len - 17;
    model_start(f, f.start_seg);

    if (sc)
      sci = {
        at(f, 20), at(f, 21), at(f, 22), at(f, 23), at(f, 24), at(f, 25), at(f, 26), at(f, 27)
      };
    else if (es) sci = {at(f, 6), at(f, 7), at(f, 8), at(f, 9), at(f, 10), at(f, 11), 16'h0001};
    else sci = m_port_sci[0];
    for (int i = NUM_RXSC - 1; i >= 0; i--)
    if (m_sc_valid[i] && m_sc_sci[i] == sci) begin
      hit = 1;
      sc_index = i;
    end

    // The parser sees the length check only as the input stage made it at
    // the frame's start. A frame that the stage may or may not have seen
    // whole gets the descriptor of the other choice as well.
    for (int pass = f.ambiguous ? 0 : 1; pass < 2; pass++) begin
      bit len_bad_start;
      len_bad_start = f.is_tagged && ((pass == 1) ? !f.in_cand : f.in_cand);
      secy = m_port_secy[0];
      gcm_en = 0;
      if (!f.is_tagged) begin
        if (etype == `ORB_ETYPE_EAPOL) outcome = `ORB_IRX_EAPOL;
        else if (m_validate[secy] == `ORB_VAL_STRICT) outcome = `ORB_IRX_NO_TAG;
        else outcome = `ORB_IRX_UNTAGGED;
      end else begin
        bad = v || (es && sc) || (sc && scb) || sl[7:6] != 0 || sl >= 48 || len_bad_start;
        if (pn == 0 && !(hit ? m_suite[m_sc_secy[sc_index]][1] : m_suite[secy][1])) bad = 1;
        if (bad) outcome = `ORB_IRX_BAD_TAG;
        else if (!hit) begin
          if (m_validate[secy] == `ORB_VAL_STRICT || c) outcome = `ORB_IRX_NO_SCI;
          else outcome = `ORB_IRX_UNKNOWN_SCI;
        end else begin
          secy = m_sc_secy[sc_index];
          if (m_sa_in_use[4*sc_index+an]) begin
            outcome = `ORB_IRX_PENDING;
            gcm_en  = c || m_validate[secy] != `ORB_VAL_DISABLED;
          end else if (m_validate[secy] == `ORB_VAL_STRICT || c) outcome = `ORB_IRX_NOT_USING_SA;
          else outcome = `ORB_IRX_UNUSED_SA;
        end
      end

      describe(f, outcome, gcm_en, secy, f.is_tagged && !too_short, tci, sci, pn, sl, sc_index,
               int'(m_port_secy[0]));
      if (pass == 0) begin
        f.alt_desc = f.desc;
        f.alt_mask = f.mask;
        f.alt_keep = f.keep;
      end
    end
    f.dlast_off = f.in_dlast;
  endfunction

  // Frame generator
  int next_id = 0;
  frame_t gen_q[$];

  function automatic void put_bytes(frame_t f, int from, bit [63:0] value, int count);
    for (int i = 0; i < count; i++) f.bytes[from+i] = value[8*(count-1-i)+:8];
  endfunction

  // Pick an SCI that the receive SC table holds, and shape the tag for it
  function automatic bit pick_known(output bit [63:0] sci);
    int tries = 0;
    int i;
    while (tries < 8) begin
      i = rnd(0, NUM_RXSC - 1);
      if (m_sc_valid[i]) begin
        sci = m_sc_sci[i];
        return 1;
      end
      tries++;
    end
    return 0;
  endfunction

  function automatic frame_t make_tagged(int kind, int want_len);
    frame_t f = new;
    bit sc = chance(50);
    bit es = !sc && chance(50);
    bit [63:0] sci = {$urandom, $urandom};
    bit known;
    int tag, data_len, len, sl;
    bit e, c;
    known = (kind != 3) && pick_known(sci);
    if (known && !sc && es && sci[15:0] != 16'h0001) sc = 1;
    if (known && !sc && !es && sci != m_port_sci[0]) sc = 1;
    if (!known && !sc && !es) sc = 1;
    if (sc) es = 0;
    tag = sc ? 16 : 8;
    c   = chance(60);
    e   = chance(50);

    // Secure data length and SL
    if (chance(pct_short)) begin
      data_len = rnd(1, 47);
      sl = data_len;
      len = 12 + tag + data_len + 16;
    end else begin
      data_len = rnd(48, want_len > 12 + tag + 16 + 48 ? want_len - 12 - tag - 16 : 48);
      sl = 0;
      len = 12 + tag + data_len + 16;
    end
    f.bytes = {};
    for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
    if (sl != 0 && len < 60 && chance(50))
      while (f.bytes.size() < 60) f.bytes.push_back(8'($urandom));
    f.bytes[12] = 8'h88;
    f.bytes[13] = 8'hE5;
    f.bytes[14] = {1'b0, es, sc, 1'b0, e, c, 2'($urandom)};
    if (!sc && !es && chance(30)) f.bytes[14][4] = 1'b1;
    f.bytes[15] = 8'(sl);
    put_bytes(f, 16, 64'($urandom | 1), 4);
    if (sc) put_bytes(f, 20, sci, 8);
    else if (es) put_bytes(f, 6, {16'd0, sci[63:16]}, 6);

    // Break one rule of the tag
    if (kind == 4) begin
      case (rnd(
          0, 9
      ))
        0: f.bytes[14][7] = 1'b1;
        1: f.bytes[14][6:5] = 2'b11;
        2: f.bytes[14][5:4] = 2'b11;
        3: f.bytes[15][7:6] = 2'(rnd(1, 3));
        4: f.bytes[15] = 8'(rnd(48, 63));
        5: put_bytes(f, 16, 64'd0, 4);
        6: begin
          // SL disagrees with the length
          if (sl != 0) begin
            if (chance(50)) f.bytes.push_back(8'($urandom));
            else f.bytes.pop_back();
            if (f.bytes.size() == 60 && chance(50)) f.bytes.push_back(8'h00);
          end else f.bytes[15] = 8'(rnd(1, 47));
        end
        7: begin
          // Too little secure data for SL zero
          f.bytes[15] = 8'd0;
          while (f.bytes.size() > 12 + tag + 16 + 47) void'(f.bytes.pop_back());
          while (f.bytes.size() > rnd(12 + tag + 16, 12 + tag + 16 + 47)) void'(f.bytes.pop_back());
        end
        8: begin
          // Too short for the tag and ICV
          while (f.bytes.size() > rnd(14, 12 + tag + 15)) void'(f.bytes.pop_back());
        end
        default: begin
          if (f.bytes.size() < 60 && sl != 0) f.bytes[15] = 8'(sl + rnd(1, 3));
          else f.bytes[14][7] = 1'b1;
        end
      endcase
    end
    return f;
  endfunction

  function automatic frame_t make_untagged(bit eapol, int want_len);
    frame_t f = new;
    int len = rnd(14, want_len < 14 ? 14 : want_len);
    for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
    if (eapol) begin
      f.bytes[12] = 8'h88;
      f.bytes[13] = 8'h8E;
    end else if (f.bytes[12] == 8'h88) f.bytes[12] = 8'h08;
    return f;
  endfunction

  function automatic frame_t make_frame();
    int want;
    int pick = rnd(0, 99);
    frame_t f;
    want = chance(pct_runt) ? rnd(14, 48) : rnd(49, max_len);
    if (chance(1) && max_len > 1000) want = chance(50) ? 1518 : 9216;
    if (pick < pct_eapol) f = make_untagged(1, want);
    else if (pick < pct_eapol + pct_untagged) f = make_untagged(0, want);
    else if (pick < pct_eapol + pct_untagged + pct_bad) f = make_tagged(4, want);
    else if (pick < pct_eapol + pct_untagged + pct_bad + pct_unknown) f = make_tagged(3, want);
    else f = make_tagged(2, want);
    if (f.bytes.size() < 14) $fatal(1, "generator made a frame under 14 bytes");
    f.id  = next_id++;
    f.err = chance(pct_err);
    return f;
  endfunction

  // Segment queue for the driver
  logic [127:0] q_data[$];
  bit q_sop[$];
  bit q_eop[$];
  bit [3:0] q_empty[$];
  bit q_err[$];
  bit q_used[$];
  frame_t q_frame[$];
  int frames_queued = 0;
  bit directed = 0;
  // Idle cycles before a given beat, and the cycles in which beats were taken
  int beats_sent = 0;
  int pause_beat = -1;
  int pause_left = 0;
  int take_cycle[$];

  function automatic void queue_idle();
    q_data.push_back({$urandom, $urandom, $urandom, $urandom});
    q_sop.push_back(0);
    q_eop.push_back(0);
    q_empty.push_back(0);
    q_err.push_back(0);
    q_used.push_back(0);
    q_frame.push_back(null);
  endfunction

  // Segments with neither start nor a frame open are dropped after reset
  function automatic void queue_garbage();
    int count = rnd(1, 2 * NUM_SEG);
    for (int i = 0; i < count; i++) begin
      queue_idle();
      q_eop[$]   = chance(30);
      q_empty[$] = 4'($urandom);
    end
  endfunction

  function automatic void queue_frame(frame_t f, bit cut, int cut_segs = 0);
    int segs = (f.bytes.size() + 15) / 16;
    if (cut) begin
      segs = (cut_segs > 0) ? cut_segs : rnd(1, segs - 1);
      f.bytes = f.bytes[0:16*segs-1];
      f.err = 1;
      f.truncated = 1;
    end
    for (int s = 0; s < segs; s++) begin
      logic [127:0] w = '0;
      for (int b = 0; b < 16; b++) if (16 * s + b < f.bytes.size()) w[8*b+:8] = f.bytes[16*s+b];
      q_data.push_back(w);
      q_sop.push_back(s == 0);
      q_eop.push_back(!cut && s == segs - 1);
      q_empty.push_back((!cut && s == segs - 1) ? 4'(16 * segs - f.bytes.size()) : 4'd0);
      q_err.push_back(!cut && s == segs - 1 && f.err);
      q_used.push_back(1);
      q_frame.push_back(s == 0 ? f : null);
    end
    frames_queued++;
  endfunction

  // Keep the queue ahead of the driver
  function automatic void refill();
    frame_t f;
    while (q_data.size() < 3 * NUM_SEG && frames_queued < frames_wanted && !directed) begin
      f = make_frame();
      if (sl_pairs && chance(30)) begin
        // A tag with SL against the length, then a good short frame
        frame_t g;
        f = make_tagged(4, 60);
        f.id = next_id++;
        f.bytes[15] = 8'(rnd(1, 47));
        if (f.bytes.size() == 12 + ((f.bytes[14][5]) ? 16 : 8) + int'(f.bytes[15]) + 16)
          f.bytes[15] = f.bytes[15] + 8'd1;
        queue_frame(f, 0);
        g = make_tagged(2, 60);
        g.id = next_id++;
        queue_frame(g, 0);
        continue;
      end
      if (f.bytes.size() > 16 && chance(pct_trunc)) begin
        queue_frame(f, 1);
        // A cut frame must be followed at once by a start
        f = make_frame();
        queue_frame(f, 0);
      end else queue_frame(f, 0);
      if (chance(pct_idle)) repeat (rnd(1, NUM_SEG)) queue_idle();
    end
  endfunction

  // Good tagged frame of an exact length, SL carrying the secure data length
  function automatic frame_t make_exact(int len);
    frame_t f = make_tagged(2, 60);
    int tag;
    f.bytes[14][7] = 1'b0;
    tag = f.bytes[14][5] ? 16 : 8;
    f.bytes[15] = 8'(len - 12 - tag - 16);
    while (f.bytes.size() > len) void'(f.bytes.pop_back());
    while (f.bytes.size() < len) f.bytes.push_back(8'($urandom));
    f.id = next_id++;
    return f;
  endfunction

  // Good tagged frame of an exact length, with or without an SCI
  function automatic frame_t make_exact_sc(int len, bit sc);
    frame_t f = make_exact(len);
    f.bytes[14][6:4] = {1'b0, sc, 1'b0};
    f.bytes[15] = 8'(len - 12 - (sc ? 16 : 8) - 16);
    return f;
  endfunction

  function automatic void align_to(int seg);
    while (q_data.size() % NUM_SEG != seg) queue_idle();
  endfunction

  // Directed beat over the end limit only through a frame finished with it:
  // a 64-byte frame ends in segment 1, a whole one fills 2 to 5, and a
  // 56-byte frame without SCI starts in 6 with its last data byte at byte 7
  // of the next beat's segment 0
  function automatic void queue_early_end_split();
    align_to((NUM_SEG + NUM_SEG - 2) % NUM_SEG);
    queue_frame(make_exact(64), 0);
    queue_frame(make_exact(64), 0);
    queue_frame(make_exact_sc(56, 0), 0);
    queue_frame(make_frame(), 0);
  endfunction

  // Frames whose length disagrees with SL by one, a padded runt and a long
  // frame with a small SL, each starting in every segment, with and without
  // SCI, each followed by traffic
  function automatic void queue_sl_cases();
    for (int start = 0; start < NUM_SEG; start++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int sc = 0; sc < 2; sc++) begin
          frame_t f;
          int tag = sc ? 16 : 8;
          case (kind)
            0, 1: begin
              f = make_exact_sc(rnd(12 + tag + 2 + 16, 12 + tag + 46 + 16), sc[0]);
              f.bytes[15] = kind == 0 ? f.bytes[15] + 8'd1 : f.bytes[15] - 8'd1;
            end
            2: begin
              f = make_exact_sc(rnd(12 + tag + 1 + 16, 59), sc[0]);
              while (f.bytes.size() < 60) f.bytes.push_back(8'($urandom));
            end
            default: begin
              f = make_exact_sc(rnd(100, 300), sc[0]);
              f.bytes[15] = 8'(rnd(1, 20));
            end
          endcase
          align_to(start);
          queue_frame(f, 0);
          queue_frame(make_frame(), 0);
        end
      end
    end
  endfunction

  // Frame without SL, with an SCI whose SC has an SA in use, long enough to
  // be cut after the given number of segments
  function automatic frame_t make_late_cut(int segs);
    frame_t f = make_exact_sc((16 * segs < 200) ? 212 : 16 * segs + 100, 1);
    int first = rnd(0, NUM_RXSC - 1);
    f.bytes[15] = 8'd0;
    for (int n = 0; n < NUM_RXSC; n++) begin
      int i = (first + n) % NUM_RXSC;
      bit lowest = m_sc_valid[i];
      for (int j = 0; j < i; j++) if (m_sc_valid[j] && m_sc_sci[j] == m_sc_sci[i]) lowest = 0;
      for (int an = 0; an < 4; an++)
      if (lowest && m_sa_in_use[4*i+an]) begin
        put_bytes(f, 20, m_sc_sci[i], 8);
        f.bytes[14][1:0] = 2'(an);
        return f;
      end
    end
    return f;
  endfunction

  // Directed beat with three frames finishing: A ends in segment 1, B fills 2 to 5, and C
  // starts in 6 with its last data byte in 7 and its ICV in the next beat
  function automatic void queue_three_ends();
    while (q_data.size() % NUM_SEG != 0) queue_idle();
    repeat (NUM_SEG - 1) queue_idle();
    queue_frame(make_exact(48), 0);
    queue_frame(make_exact(64), 0);
    queue_frame(make_exact(48), 0);
  endfunction

  // Tokens
  logic [TOK_W-1:0] tok_q[$];
  int acks_expected = 0;
  int acks_seen = 0;
  int tokens_sent = 0;

  function automatic logic [TOK_W-1:0] make_token(bit [3:0] op, int index,
                                                  logic [`ORB_TOK_DATA_W-1:0] data, int chan = 0);
    logic [TOK_W-1:0] t = '0;
    t[`ORB_T_VALID] = 1;
    t[`ORB_T_OP] = op;
    t[`ORB_T_ACK] = chance(20);
    t[`ORB_T_SRC] = 1'($urandom);
    t[`ORB_T_INDEX] = 9'(index);
    t[`ORB_T_CHAN] = 2'(chan);
    t[`ORB_T_DATA] = data;
    return t;
  endfunction

  function automatic logic [`ORB_TOK_DATA_W-1:0] random_policy();
    logic [`ORB_TOK_DATA_W-1:0] d = '0;
    d[`ORB_P_VALIDATE] = 2'(rnd(0, 2));
    d[`ORB_P_REPLAY] = 1'($urandom);
    d[`ORB_P_PROTECT] = 1'($urandom);
    d[`ORB_P_OFFSET] = 2'(rnd(0, 2));
    d[`ORB_P_SUITE] = 2'($urandom);
    d[`ORB_P_WINDOW] = $urandom;
    d[`ORB_P_SCI] = {$urandom, $urandom};
    return d;
  endfunction

  bit [63:0] sci_pool[$];

  function automatic logic [`ORB_TOK_DATA_W-1:0] random_rxsc();
    logic [`ORB_TOK_DATA_W-1:0] d = '0;
    d[`ORB_C_VALID] = 1;
    d[`ORB_C_SECY]  = 6'(rnd(0, NUM_SECY - 1));
    d[`ORB_C_SCI]   = sci_pool[rnd(0, sci_pool.size()-1)];
    return d;
  endfunction

  function automatic logic [TOK_W-1:0] random_token();
    logic [`ORB_TOK_DATA_W-1:0] d = '0;
    case (rnd(
        0, 9
    ))
      0: begin
        d[`ORB_PT_IRX_SECY] = 6'(rnd(0, NUM_SECY - 1));
        d[`ORB_PT_IMPLICIT_SCI] = sci_pool[rnd(0, sci_pool.size()-1)];
        d[`ORB_PT_ETX_SECY] = 6'($urandom);
        return make_token(`ORB_TOK_PORT, 0, d);
      end
      1, 2: return make_token(`ORB_TOK_SECY, rnd(0, NUM_SECY - 1), random_policy());
      3: return make_token(`ORB_TOK_RXSC, rnd(0, NUM_RXSC - 1), random_rxsc());
      4: return make_token(`ORB_TOK_RXSC_OFF, rnd(0, NUM_RXSC - 1), '0);
      5, 6: return make_token(`ORB_TOK_SA_VALID, rnd(0, NUM_SA - 1), {$urandom, $urandom});
      7: return make_token(`ORB_TOK_SA_INVAL, rnd(0, NUM_SA - 1), '0);
      8: return make_token(`ORB_TOK_LOWPN, rnd(0, NUM_SA - 1), {$urandom, $urandom});
      default: return make_token(`ORB_TOK_NOP, 0, '0);
    endcase
  endfunction

  // Program a configuration in which most frames find their SC and SA
  function automatic void queue_setup();
    logic [`ORB_TOK_DATA_W-1:0] d = '0;
    sci_pool = {};
    for (int i = 0; i < 48; i++) begin
      bit [63:0] sci = {$urandom, $urandom};
      if (i % 3 == 0) sci[15:0] = 16'h0001;
      sci_pool.push_back(sci);
    end
    d[`ORB_PT_IRX_SECY] = 6'(rnd(0, NUM_SECY - 1));
    d[`ORB_PT_IMPLICIT_SCI] = sci_pool[0];
    tok_q.push_back(make_token(`ORB_TOK_PORT, 0, d));
    for (int i = 0; i < NUM_SECY; i++)
    tok_q.push_back(make_token(`ORB_TOK_SECY, i, random_policy()));
    for (int i = 0; i < NUM_RXSC; i++) begin
      d = random_rxsc();
      if (i < sci_pool.size()) d[`ORB_C_SCI] = sci_pool[i];
      if (chance(20)) d[`ORB_C_VALID] = 0;
      tok_q.push_back(make_token(`ORB_TOK_RXSC, i, d));
    end
    for (int i = 0; i < NUM_SA; i++)
    if (chance(75)) tok_q.push_back(make_token(`ORB_TOK_SA_VALID, i, {$urandom, $urandom}));
  endfunction

  // Accepted order of frames and tokens
  event_t expect_q[$];
  int segs_in = 0;
  int segs_out = 0;
  int tokens_out = 0;
  int last_tok_latency = -1;
  int worst_idle_latency = 0;
  int beat_budget = -1;
  int ec_count[4][16];
  int frames_in = 0;
  int frames_out = 0;
  int errors = 0;
  int cycle = 0;
  int last_progress = 0;
  int splits_seen = 0;
  int next_end_seen = 0;
  int next_bad_seen = 0;
  int end_bad_seen = 0;
  int skip_beats_seen = 0;
  int wait_more_seen = 0;
  int skip_through_seen = 0;
  int late_dlast_seen = 0;
  int late_cases = 0;
  int outcome_count[16];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void push_frame_event(frame_t f);
    event_t ev = new;
    model_frame(f);
    ev.is_tok = 0;
    ev.frame  = f;
    expect_q.push_back(ev);
    frames_in++;
  endfunction

  function automatic void push_token_event(logic [TOK_W-1:0] t);
    event_t ev = new;
    model_apply(t);
    ev.is_tok = 1;
    ev.tok = t;
    ev.segs_before = segs_in;
    ev.accepted_at = cycle;
    expect_q.push_back(ev);
    if (t[`ORB_T_ACK]) acks_expected++;
    tokens_sent++;
  endfunction

  // Driver
  bit driving = 0;
  bit setup_done = 0;
  logic [NUM_SEG-1:0] beat_has_frame;
  frame_t beat_frames[NUM_SEG];
  int beat_used;

  task automatic load_beat();
    s_valid <= 1'b1;
    beat_used = 0;
    beats_sent++;
    if (beat_budget > 0) beat_budget--;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (q_data.size() == 0) queue_idle();
      beat_used += int'(q_used.pop_front());
      s_data[128*k+:128] <= q_data.pop_front();
      s_sop[k] <= q_sop.pop_front();
      s_eop[k] <= q_eop.pop_front();
      s_empty[4*k+:4] <= q_empty.pop_front();
      s_err[k] <= q_err.pop_front();
      beat_frames[k] = q_frame.pop_front();
    end
  endtask

  // Input stage view of a frame that starts in segment m of its beat. Its
  // length is known when its end lies in that beat or the next, or when the
  // two beats hold its first six segments.
  function automatic void model_start(frame_t f, int m);
    int len = f.bytes.size();
    int tag = at(f, 14) & 8'h20 ? 16 : 8;
    int sl6 = int'(at(f, 15) & 8'h3f);
    int segs = (len + 15) / 16;
    bit known = m + segs <= 2 * NUM_SEG || m + 5 < 2 * NUM_SEG;
    bit bad_start = f.is_tagged && (known ? f.len_bad : sl6 >= 48);
    f.in_cand = f.is_tagged && !bad_start;
    f.in_check = f.in_cand && !known;
    f.finished = 0;
    f.start_seg = m;
    f.min_dlast = 0;
    f.late_dlast = 0;
    f.ambiguous = f.truncated && f.is_tagged && sl6 < 48 && m + len / 16 == 2 * NUM_SEG;
    if (sl6 == 0) f.in_dlast = len - 17;
    else if (12 + tag + sl6 - 1 > len - 1) f.in_dlast = len - 1;
    else f.in_dlast = 12 + tag + sl6 - 1;
  endfunction

  // Length decision of every start as the input stage gave it to the parser,
  // for the frames whose decision depends on timing
  bit len_bad_q[$];
  bit start_len_bad;
  always @(posedge clk) begin
    if (rst) len_bad_q.delete();
    else if (!CHAN_EN && CHECK_PARSER && adv && i_valid)
      for (int k = 0; k < NUM_SEG; k++) if (i_sop[k]) len_bad_q.push_back(i_len_bad[k]);
  end

  // Monitor
  frame_t cur;
  byte unsigned got[$];
  int got_dlast;
  bit [127:0] got_icv;
  bit got_err;
  int start_slot;
  int end_slot;

  function automatic void check_frame_end();
    frame_t f = cur;
    frame_t r;
    if (got.size() != f.bytes.size())
      fail($sformatf("frame %0d length %0d, expected %0d", f.id, got.size(), f.bytes.size()));
    else
      for (int i = 0; i < got.size(); i++)
      if (got[i] != f.bytes[i]) begin
        fail($sformatf("frame %0d byte %0d is %02x, expected %02x", f.id, i, got[i], f.bytes[i]));
        break;
      end
    if (got_err != (f.err || f.truncated))
      fail($sformatf("frame %0d err %0d, expected %0d", f.id, got_err, f.err || f.truncated));
    if (CHECK_PARSER ? f.keep : f.in_cand) begin
      int want_dlast;
      want_dlast = CHECK_PARSER ? f.dlast_off : f.in_dlast;
      if (got_dlast != want_dlast)
        fail($sformatf(
             "frame %0d dlast at %0d, expected %0d (len %0d)",
             f.id,
             got_dlast,
             want_dlast,
             f.bytes.size()
             ));
      else if (!f.len_bad && !f.late_dlast)
        for (int i = 0; i < 16; i++)
        if (got_icv[8*i+:8] != at(f, f.dlast_off + 1 + i)) begin
          fail($sformatf(
               "frame %0d ICV byte %0d is %02x, expected %02x",
               f.id,
               i,
               got_icv[8*i+:8],
               at(
                   f, f.dlast_off + 1 + i
               )
               ));
          break;
        end
    end else if (got_dlast >= 0)
      fail($sformatf("frame %0d has dlast at %0d, expected none", f.id, got_dlast));
    if (got_dlast >= 0 && got_dlast < f.min_dlast)
      fail($sformatf(
           "frame %0d dlast at %0d puts its output end in a beat that left without it (len %0d)",
           f.id,
           got_dlast,
           f.bytes.size()
           ));
    frames_out++;
    last_progress = cycle;
    if (frames_out % 500 == 0)
      $display(
          "cycle %0d: %0d frames checked, %0d tokens sent, %0d splits",
          cycle,
          frames_out,
          tokens_sent,
          splits_seen
      );
    cur = null;
  endfunction

  // Acknowledgement and selection come with a new parser beat
  always @(posedge clk) begin
    if (!rst && CHECK_PARSER) begin
      bit fresh;
      fresh = adv_prev;
      if (tok_ack_valid) begin
        acks_seen++;
        if (!fresh || !o_tok[`ORB_T_VALID] || !o_tok[`ORB_T_ACK] || tok_ack_src != o_tok[`ORB_T_SRC])
          fail("acknowledgement without its token on p_tok");
      end else if (fresh && o_tok[`ORB_T_VALID] && o_tok[`ORB_T_ACK])
        fail("token with ACK passed without an acknowledgement");
      for (int s = 0; s < MAX_SOF; s++) begin
        bit want;
        want = fresh && o_valid && $countones(o_sop) > s && p_desc[DESC_W*s+`ORB_D_GCM_EN];
        if (sel_valid[s] != want)
          fail($sformatf("sel_valid[%0d] is %0d, expected %0d", s, sel_valid[s], want));
        if (want && sel_sa[SA_W*s+:SA_W] != p_desc[DESC_W*s+28+:SA_W])
          fail("sel_sa differs from the descriptor SA");
      end
    end
  end

  // Wait until every queued frame and token has left
  task automatic wait_drained();
    int start;
    start = cycle;
    while ((q_data.size() != 0 || s_valid || tok_q.size() != 0 || tok_valid
            || expect_q.size() != 0 || !setup_done) && cycle - start < STALL_LIMIT)
      @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Run directed cases on a link without stalls or gaps, and restore the
  // random rates after them
  int directed_stall;
  int directed_gap;
  task automatic begin_directed();
    directed_stall = pct_stall;
    directed_gap = pct_gap;
    directed = 1;
    pct_stall = 0;
    pct_gap = 0;
    wait_drained();
  endtask

  task automatic end_directed();
    pct_stall = directed_stall;
    pct_gap   = directed_gap;
    directed  = 0;
  endtask

  // Send one token and wait for it at the output
  task automatic send_and_wait(logic [TOK_W-1:0] t, int limit, string what);
    int seen;
    int start;
    seen = tokens_out;
    tok_q.push_back(t);
    while (tok_q.size() != 0 || tok_valid) @(posedge clk);
    start = cycle;
    while (tokens_out == seen && cycle - start < limit + 200) @(posedge clk);
    if (tokens_out == seen)
      fail($sformatf("%s: token still inside after %0d cycles", what, cycle - start));
    else if (last_tok_latency > limit)
      fail($sformatf("%s: token took %0d cycles, limit %0d", what, last_tok_latency, limit));
  endtask

  // Tokens on an idle link, alone and behind a frame left open
  task automatic run_idle_tokens();
    int held_segs;
    int seen;
    frame_t f;
    logic [TOK_W-1:0] t;
    begin_directed();
    $display("cycle %0d: idle link, %0d rounds", cycle, idle_rounds);
    for (int r = 0; r < idle_rounds; r++) begin
      t = random_token();
      t[`ORB_T_ACK] = 1'b1;
      send_and_wait(t, idle_limit, "idle link");
      if (last_tok_latency > worst_idle_latency) worst_idle_latency = last_tok_latency;

      // A frame that stops after a few beats, then a token
      do begin
        f = make_tagged(2, 16 * NUM_SEG * 4);
      end while (f.bytes.size() <= 16 * NUM_SEG * 2);
      f.id = next_id++;
      queue_frame(f, 0);
      beat_budget = rnd(1, (f.bytes.size() + 16 * NUM_SEG - 1) / (16 * NUM_SEG) - 1);
      while (beat_budget != 0 || s_valid) @(posedge clk);
      repeat (rnd(0, 10)) @(posedge clk);
      held_segs = segs_in;
      seen = tokens_out;
      t = random_token();
      t[`ORB_T_ACK] = 1'b1;
      tok_q.push_back(t);
      repeat (60) @(posedge clk);
      if (segs_out >= held_segs)
        fail($sformatf("open frame %0d: no beat held after 60 idle cycles", f.id));
      if (tokens_out != seen) fail("token passed a beat of an open frame");

      // Send the rest of the frame, and the token follows it
      beat_budget = -1;
      wait_drained();
      if (tokens_out == seen) fail("token behind an open frame never left");
      else if (r == 0)
        $display(
            "cycle %0d: token behind an open frame left %0d cycles after acceptance",
            cycle,
            last_tok_latency
        );
    end
    $display("cycle %0d: idle link tokens took at most %0d cycles", cycle, worst_idle_latency);
    end_directed();
  endtask

  // Sequence
  task automatic do_reset();
    rst <= 1'b1;
    driving = 0;
    repeat (4) @(posedge clk);
    q_data = {};
    q_sop = {};
    q_eop = {};
    q_empty = {};
    q_err = {};
    q_used = {};
    q_frame = {};
    tok_q = {};
    expect_q = {};
    segs_in = 0;
    segs_out = 0;
    beat_budget = -1;
    cur = null;
    model_reset();
    acks_expected = 0;
    acks_seen = 0;
    setup_done = 0;
    rst <= 1'b0;
    init_busy <= 1'b1;
    repeat (12) @(posedge clk);
    init_busy <= 1'b0;
    if (garbage_after_reset) queue_garbage();
    queue_setup();
    driving = 1;
  endtask

  // Base mode: the input stage, and the parser behind it, against the ingress rules model
  if (!CHAN_EN) begin : front
    orb_irx_input #(
        .NUM_SEG(NUM_SEG),
        .MAX_SOF(MAX_SOF)
    ) input_stage (
        .clk             (clk),
        .rst             (rst),
        .adv_next        (adv_next),
        .init_busy       (init_busy),
        .chan_en         (1'b0),
        .s_irx_valid     (s_valid),
        .s_irx_chan      (2'd0),
        .s_irx_ready     (s_ready),
        .s_irx_data      (s_data),
        .s_irx_sop       (s_sop),
        .s_irx_eop       (s_eop),
        .s_irx_empty     (s_empty),
        .s_irx_err       (s_err),
        .tok_valid       (tok_valid),
        .tok_ready       (tok_ready),
        .tok             (tok),
        .i_valid         (i_valid),
        .i_chan          (),
        .i_data          (i_data),
        .i_next          (i_next),
        .i_next_valid    (i_next_valid),
        .i_next_dlast    (i_next_dlast),
        .i_next_dlast_pos(i_next_dlast_pos),
        .i_next_end      (i_next_end),
        .i_next_bad      (i_next_bad),
        .i_next_err      (i_next_err),
        .i_sop           (i_sop),
        .i_eop           (i_eop),
        .i_empty         (i_empty),
        .i_err           (i_err),
        .i_dlast         (i_dlast),
        .i_dlast_pos     (i_dlast_pos),
        .i_skip          (i_skip),
        .i_end_bad       (i_end_bad),
        .i_icv           (i_icv),
        .i_len_bad       (i_len_bad),
        .i_tok           (i_tok)
    );

    always @(posedge clk) begin
      cycle <= cycle + 1;
      adv_prev <= adv;
      adv <= rst ? 1'b0 : adv_next;
      adv_next <= !chance(pct_stall);
      if (rst) begin
        s_valid   <= 1'b0;
        tok_valid <= 1'b0;
      end else begin
        // Record what the design took in this cycle, frames before the token
        if (s_valid && s_ready) begin
          for (int k = 0; k < NUM_SEG; k++)
          if (beat_frames[k] != null) begin
            beat_frames[k].start_seg = k;
            push_frame_event(beat_frames[k]);
          end
          segs_in += beat_used;
          if (directed) take_cycle.push_back(cycle);
          s_valid <= 1'b0;
        end
        if (tok_valid && tok_ready) begin
          push_token_event(tok);
          tok_valid <= 1'b0;
        end

        if (driving) begin
          refill();
          if (tok_q.size() == 0) setup_done = 1;
          if ((!s_valid || s_ready) && !chance(
                  pct_gap
              ) && q_data.size() != 0 && setup_done && beat_budget != 0) begin
            if (pause_left > 0 && beats_sent == pause_beat) pause_left--;
            else load_beat();
          end
          if ((!tok_valid || tok_ready) && tok_q.size() != 0 && chance(60)) begin
            tok_valid <= 1'b1;
            tok <= tok_q.pop_front();
          end else if ((!tok_valid || tok_ready) && tok_q.size() == 0 && chance(
                  pct_tok
              ) && frames_queued < frames_wanted && !directed) begin
            tok_valid <= 1'b1;
            tok <= random_token();
          end
        end
      end
    end

    always @(posedge clk) begin
      if (rst) begin
        cur = null;
      end else begin
        if (input_stage.adv && input_stage.releasable && !input_stage.final_part) splits_seen++;
        if (adv) begin
          if (o_tok[`ORB_T_VALID]) begin
            if (expect_q.size() == 0 || !expect_q[0].is_tok) fail("token out of order");
            else begin
              if (expect_q[0].tok !== o_tok) fail("token changed on its way");
              // A token leaves after every segment accepted before it
              if (segs_out < expect_q[0].segs_before)
                fail($sformatf(
                     "token left after %0d segments, ahead of %0d accepted before it",
                     segs_out,
                     expect_q[0].segs_before
                     ));
              last_tok_latency = cycle - expect_q[0].accepted_at;
              void'(expect_q.pop_front());
            end
            tokens_out++;
            last_progress = cycle;
          end
          if (o_valid) begin
            if ($countones(
                    o_sop
                ) > MAX_SOF || $countones(
                    o_eop
                ) > MAX_SOF || $countones(
                    o_dlast
                ) > MAX_SOF)
              fail("beat over the start, end or dlast limit");
            // A frame finished with the beat counts as one of its ends
            if ($countones(
                    o_eop
                ) + int'(o_next_end) > MAX_SOF || $countones(
                    o_dlast
                ) + int'(o_next_end && o_next_dlast) > MAX_SOF)
              fail("beat over the end or dlast limit with its early end");
            if (o_skip != '0) skip_beats_seen++;
            start_slot = 0;
            end_slot   = 0;
            for (int k = 0; k < NUM_SEG; k++) begin
              if (o_sop[k]) begin
                if (cur != null) fail("start inside an open frame");
                if (expect_q.size() == 0 || expect_q[0].is_tok) begin
                  fail("frame start out of order");
                  cur = null;
                end else begin
                  cur = expect_q.pop_front().frame;
                  start_len_bad = 1'b0;
                  if (CHECK_PARSER) begin
                    if (len_bad_q.size() == 0) fail("start with no length decision recorded");
                    else start_len_bad = len_bad_q.pop_front();
                  end
                  got = {};
                  got_dlast = -1;
                  got_err = 0;
                  if (!CHECK_PARSER) model_start(cur, k);
                  // The length of a frame cut at the last segment of the
                  // next beat is known only if the cutting start has arrived,
                  // so the stage's choice is taken, and with the parser the
                  // descriptor of that choice
                  if (cur.ambiguous) begin
                    bit took_good;
                    took_good = CHECK_PARSER ? !start_len_bad : !i_len_bad[k];
                    if (CHECK_PARSER && took_good != cur.in_cand) begin
                      cur.desc = cur.alt_desc;
                      cur.mask = cur.alt_mask;
                      cur.keep = cur.alt_keep;
                    end
                    cur.in_cand  = took_good;
                    cur.in_check = cur.in_cand;
                  end
                  if (!CHECK_PARSER && o_sop[k] && i_len_bad[k] != (cur.is_tagged && !cur.in_cand))
                    fail($sformatf(
                         "frame %0d len_bad %0d, expected %0d (len %0d, tag %02x %02x)",
                         cur.id,
                         i_len_bad[k],
                         cur.is_tagged && !cur.in_cand,
                         cur.bytes.size(),
                         at(
                             cur, 14
                         ),
                         at(
                             cur, 15
                         )
                         ));
                  if (CHECK_PARSER) begin
                    logic [DESC_W-1:0] d;
                    d = p_desc[DESC_W*start_slot+:DESC_W];
                    outcome_count[cur.desc[3:0]]++;
                    if (cur.is_tagged && cur.mask[`ORB_D_CHANGED] === 1'b1) begin
                      int ec;
                      int oc;
                      ec = 2 * int'(cur.desc[`ORB_D_CONF]) + int'(cur.desc[`ORB_D_CHANGED]);
                      oc = int'(cur.desc[`ORB_D_OUTCOME]);
                      ec_count[ec][oc] = ec_count[ec][oc] + 1;
                    end
                    if ((d & cur.mask) !== (cur.desc & cur.mask))
                      fail($sformatf(
                           "frame %0d descriptor %h, expected %h under mask %h",
                           cur.id,
                           d,
                           cur.desc,
                           cur.mask
                           ));
                  end
                end
                start_slot++;
              end
              if (cur != null) begin
                int take;
                take = o_eop[k] ? 16 - int'(o_empty[4*k+:4]) : 16;
                // Skip marks cover a frame finished with an earlier beat, and
                // the SL check of a frame taken as good rides its end
                begin
                  bit want_bad;
                  want_bad = o_eop[k] && !cur.finished && cur.in_check && cur.len_bad;
                  if (o_skip[k] != cur.finished)
                    fail($sformatf(
                         "frame %0d skip mark %0d, expected %0d", cur.id, o_skip[k], cur.finished));
                  if (o_end_bad[k] != want_bad)
                    fail($sformatf(
                         "frame %0d end_bad %0d, expected %0d (len %0d, SL %0d)",
                         cur.id,
                         o_end_bad[k],
                         want_bad,
                         cur.bytes.size(),
                         at(
                             cur, 15
                         )
                         ));
                  if (want_bad) end_bad_seen++;
                end
                if (o_dlast[k]) begin
                  if (got_dlast >= 0) fail($sformatf("frame %0d has a second dlast", cur.id));
                  got_dlast = got.size() + int'(o_dlast_pos[4*k+:4]);
                  got_icv   = o_icv[128*end_slot+:128];
                  end_slot++;
                end
                for (int b = 0; b < take; b++) got.push_back(o_data[128*k+8*b+:8]);
                segs_out++;
                if (o_eop[k]) begin
                  got_err = o_err[k];
                  check_frame_end();
                end
              end else begin
                if (o_eop[k] || o_dlast[k]) fail("end or dlast outside a frame");
                if (o_skip[k] || o_end_bad[k]) fail("skip or end_bad mark outside a frame");
              end
            end
            check_next();
          end
        end
      end
    end

    // The segment that travels with a beat is the next one of the frame left
    // open at the beat's end, with that frame's dlast when it lies there
    int next_seen = 0;
    int next_dlast_seen = 0;
    function automatic void check_next();
      bit want_dlast;
      int from;
      if (o_next_valid != (cur != null)) begin
        fail($sformatf(
             "next segment valid %0d with a frame %0s at the beat's end",
             o_next_valid,
             cur != null ? "open" : "closed"
             ));
        return;
      end
      if (cur == null) return;
      next_seen++;
      from = got.size();
      for (int b = 0; b < 16; b++)
      if (from + b < cur.bytes.size() && o_next[8*b+:8] != cur.bytes[from+b]) begin
        fail($sformatf(
             "frame %0d next segment byte %0d is %02x, expected %02x",
             cur.id,
             b,
             o_next[8*b+:8],
             cur.bytes[from+b]
             ));
        break;
      end
      want_dlast = cur.in_cand && !cur.finished && cur.in_dlast >= from && cur.in_dlast < from + 16;
      // The parser keeps the mark only for a frame that keeps its tail
      if (CHECK_PARSER) want_dlast = want_dlast && cur.keep;
      // A cut at the window's end is seen only once the start that cuts it has
      // arrived, which depends on timing, and the dlast copy then follows it
      if (open_cut(from)) want_dlast = o_next_dlast;
      if (o_next_dlast != want_dlast)
        fail($sformatf(
             "frame %0d next dlast %0d, expected %0d (len %0d, SL %0d, at %0d)",
             cur.id,
             o_next_dlast,
             want_dlast,
             cur.bytes.size(),
             at(
                 cur, 15
             ),
             from
             ));
      else if (want_dlast) begin
        next_dlast_seen++;
        if (int'(o_next_pos) != (CHECK_PARSER ? cur.dlast_off : cur.in_dlast) - from)
          fail($sformatf(
               "frame %0d next dlast at %0d, expected %0d",
               cur.id,
               o_next_pos,
               (CHECK_PARSER ? cur.dlast_off : cur.in_dlast) - from
               ));
      end
      check_next_end(from, want_dlast);
      // A frame left open here must have its output end in a later beat
      if (cur.in_cand && !cur.finished) cur.min_dlast = from + ((at(cur, 14) & 8'h20) ? 16 : 8);
    endfunction

    // Window after the beat in bytes, with the beat after next for a short
    // frame of the small build
    function automatic int window_after(int from);
      int tag = at(cur, 14) & 8'h20 ? 16 : 8;
      int sl6 = int'(at(cur, 15) & 8'h3f);
      int pad_end = (12 + tag + sl6 + 16 < 60) ? 59 : 12 + tag + sl6 + 15;
      int span = 16 * NUM_SEG;
      bit more = NUM_SEG < 4 && sl6 != 0 && pad_end >= from + span
          && cur.bytes.size() - from > span;
      return more ? 2 * span : span;
    endfunction

    function automatic bit open_cut(int from);
      return cur.truncated && cur.bytes.size() - from == window_after(from);
    endfunction

    // A frame whose output ends in this beat is finished with it, decided
    // from its end in the next beat (or the one after, for a short frame of
    // the small build), and its ICV follows the beat's own end slots
    function automatic void check_next_end(int from, bit next_dlast);
      int tag = at(cur, 14) & 8'h20 ? 16 : 8;
      int sl6 = int'(at(cur, 15) & 8'h3f);
      int rem = cur.bytes.size() - from;
      bit want_end = cur.in_cand && !cur.finished && cur.in_dlast < from + tag;
      bit want_err = (cur.err || cur.truncated) && rem <= window_after(from);
      if (cur.finished) begin
        if (o_next_end) fail($sformatf("frame %0d finished twice", cur.id));
        skip_through_seen++;
        return;
      end
      if (open_cut(from)) begin
        if (o_next_end && next_dlast) begin
          got_dlast = from + int'(o_next_pos);
          got_icv   = o_icv[128*end_slot+:128];
        end
        cur.finished = o_next_end;
        // Without the cut in sight, a frame whose output would end in this
        // beat gets its dlast on its last byte, where its cut end lies
        if (!o_next_end && cur.in_cand && cur.in_dlast < from + tag) begin
          cur.in_dlast   = cur.bytes.size() - 1;
          cur.dlast_off  = cur.in_dlast;
          cur.late_dlast = 1;
          late_dlast_seen++;
        end
        return;
      end
      if (o_next_end != want_end) begin
        fail($sformatf(
             "frame %0d next_end %0d, expected %0d (len %0d, SL %0d, at %0d)",
             cur.id,
             o_next_end,
             want_end,
             cur.bytes.size(),
             sl6,
             from
             ));
        return;
      end
      if (!want_end) return;
      next_end_seen++;
      if (window_after(from) > 16 * NUM_SEG) wait_more_seen++;
      if (o_next_bad != cur.len_bad)
        fail($sformatf(
             "frame %0d next_bad %0d, expected %0d (len %0d, SL %0d)",
             cur.id,
             o_next_bad,
             cur.len_bad,
             cur.bytes.size(),
             sl6
             ));
      if (cur.len_bad) next_bad_seen++;
      // The stage may already hold the beat with the frame's end beyond its
      // window, depending on arrival timing, and then gives that end's err
      if (o_next_err != want_err
          && !(rem > window_after(from) && o_next_err == (cur.err || cur.truncated)))
        fail($sformatf("frame %0d next_err %0d, expected %0d", cur.id, o_next_err, want_err));
      if (next_dlast) begin
        got_dlast = from + int'(o_next_pos);
        got_icv   = o_icv[128*end_slot+:128];
      end
      cur.finished = 1;
    endfunction

    // Frames without SL cut at the end of their second beat, starting in the
    // first and in the last segment of a beat, with the cutting start at
    // once and after 1, 5 and 40 idle cycles
    task automatic run_late_cuts();
      int gaps[4] = '{0, 1, 5, 40};
      int first;
      int idle;
      int segs;
      frame_t f;
      frame_t g;
      begin_directed();
      foreach (gaps[i]) begin
        for (int start = 0; start < NUM_SEG; start += NUM_SEG - 1) begin
          segs = 2 * NUM_SEG - start;
          align_to(start);
          first = take_cycle.size();
          f = make_late_cut(segs);
          f.id = next_id++;
          queue_frame(f, 1, segs);
          g = make_untagged(0, 64);
          while (g.bytes.size() < 64) g.bytes.push_back(8'($urandom));
          g.id = next_id++;
          queue_frame(g, 0);
          pause_beat = beats_sent + 2;
          pause_left = gaps[i];
          wait_drained();
          idle = take_cycle[first+2] - take_cycle[first+1] - 1;
          $display(
              "cycle %0d: frame %0d of %0d bytes cut at its second beat's end, %0d idle cycles",
              cycle, f.id, f.bytes.size(), idle);
          if (idle != gaps[i])
            fail($sformatf("cutting start came after %0d idle cycles, wanted %0d", idle, gaps[i]));
          late_cases++;
        end
      end
      end_directed();
    endtask

    initial begin
      if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "mixed_traffic";
      seed_value = hash_name(seed_name);
      void'($urandom(seed_value));
      case (seed_name)
        "back_to_back_runts": begin
          pct_runt  = 85;
          pct_idle  = 0;
          pct_gap   = 5;
          pct_short = 60;
          max_len   = 120;
        end
        "tag_checks": begin
          pct_bad = 45;
          pct_untagged = 15;
          pct_unknown = 15;
        end
        "token_storm": begin
          pct_tok = 40;
          frames_wanted = 8000;
        end
        "icv_gaps": begin
          pct_gap   = 45;
          pct_stall = 30;
          pct_short = 10;
          max_len   = 260;
        end
        "sl_mismatch_pairs": begin
          sl_pairs = 1;
          pct_idle = 0;
        end
        "reset_discard": begin
          resets_wanted = 4;
          pct_trunc = 8;
        end
        "idle_tokens": begin
          idle_tokens = 1;
          frames_wanted = 3000;
          pct_tok = 10;
        end
        "long_frames": begin
          max_len = 2000;
          frames_wanted = 2000;
        end
        "late_cut": begin
          late_cuts = 1;
          frames_wanted = 2000;
        end
        default: ;
      endcase
      void'($value$plusargs("FRAMES=%d", frames_wanted));
      $display("tb_irx_front NUM_SEG=%0d MAX_SOF=%0d parser=%0d seed %s (%08x)", NUM_SEG, MAX_SOF,
               CHECK_PARSER, seed_name, seed_value);
      s_valid   = 0;
      tok_valid = 0;
      do_reset();
      queue_three_ends();
      queue_three_ends();
      queue_early_end_split();
      queue_sl_cases();
      if (late_cuts) run_late_cuts();
      if (idle_tokens) run_idle_tokens();
      for (int r = 0; r < resets_wanted; r++) begin
        int target;
        target = frames_out + frames_wanted / (resets_wanted + 1);
        while (frames_out < target && cycle < MAX_CYCLES) @(posedge clk);
        $display("cycle %0d: reset in mid-traffic after %0d frames", cycle, frames_out);
        frames_queued = 0;
        do_reset();
      end
      while ((frames_queued < frames_wanted || q_data.size() != 0 || expect_q.size() != 0
            || tok_q.size() != 0 || tok_valid || s_valid) && errors == 0) begin
        @(posedge clk);
        if (cycle > MAX_CYCLES) begin
          fail("cycle limit reached");
          break;
        end
        if (cycle - last_progress > STALL_LIMIT) begin
          fail($sformatf(
               "no progress for %0d cycles, %0d events pending", STALL_LIMIT, expect_q.size()));
          break;
        end
      end
      repeat (50) @(posedge clk);
      if (CHECK_PARSER && acks_seen != acks_expected)
        fail($sformatf("%0d acknowledgements, expected %0d", acks_seen, acks_expected));
      if (cur != null) fail("a frame is still open at the end");
      $display("%0d frames in, %0d checked, %0d tokens, %0d acknowledgements, %0d split beats",
               frames_in, frames_out, tokens_sent, acks_seen, splits_seen);
      $display("%0d beats left a frame open, %0d with its dlast in the next segment", next_seen,
               next_dlast_seen);
      $display("%0d frames finished with an earlier beat, %0d of them bad, %0d beats with skips",
               next_end_seen, next_bad_seen, skip_beats_seen);
      $display("%0d frames found bad at their end, %0d finished after the beat after next",
               end_bad_seen, wait_more_seen);
      $display("%0d beats skipped through by a frame finished earlier", skip_through_seen);
      $display("%0d frames cut late with their dlast moved, %0d directed late cuts",
               late_dlast_seen, late_cases);
      // Below four segments every directed cut is found after the beat left
      if (NUM_SEG < 4 && late_dlast_seen < late_cases)
        fail("a directed late cut did not move its frame's dlast");
      if (NUM_SEG < 4 && wait_more_seen == 0) fail("no frame waited for the beat after next");
      if (NUM_SEG < 4 && skip_through_seen == 0) fail("no frame was skipped through a whole beat");
      if (next_end_seen == 0) fail("no frame finished with the beat before its end");
      if (NUM_SEG < 4 && end_bad_seen == 0 && frames_out >= 1000)
        fail("no frame found bad at its end");
      if (next_dlast_seen == 0) fail("no frame had its dlast in the segment after a beat");
      if (CHECK_PARSER)
        for (int o = 0; o < 16; o++)
        if (outcome_count[o] != 0) $display("outcome %0d: %0d frames", o, outcome_count[o]);
      // Every E and C combination must reach the outcomes that C decides
      if (CHECK_PARSER && frames_out >= 1000)
        for (int ec = 0; ec < 4; ec++) begin
          int sci_miss;
          int sa_off;
          int pending;
          sci_miss = ec_count[ec][`ORB_IRX_NO_SCI] + ec_count[ec][`ORB_IRX_UNKNOWN_SCI];
          sa_off   = ec_count[ec][`ORB_IRX_NOT_USING_SA] + ec_count[ec][`ORB_IRX_UNUSED_SA];
          pending  = ec_count[ec][`ORB_IRX_PENDING];
          $display("E=%0d C=%0d: %0d pending, %0d unknown SCI, %0d SA not in use", ec[1], ec[0],
                   pending, sci_miss, sa_off);
          if (pending == 0 || sci_miss == 0 || sa_off == 0)
            fail($sformatf("E=%0d C=%0d not seen with every outcome", ec[1], ec[0]));
        end
      if (errors == 0 && frames_out > 0) begin
        $display("PASS");
        $finish;
      end else begin
        $display("FAIL");
        $fatal(1, "tb_irx_front failed");
      end
    end
  end

`ifdef WITH_PARSER
  // Channelized mode: the parser alone, each beat of one channel
  if (CHAN_EN) begin : channels
    // Scenario knobs, chosen by seed name
    string schedule = "random";
    int beats_wanted = 30000;
    int pct_stall = 15;
    int pct_bubble = 8;
    int pct_tok = 6;
    int max_len = 600;

    // Case counters
    int n_frames = 0;
    int n_hit = 0;
    int n_twin = 0;
    int n_sc_outside = 0;
    int n_def_outside = 0;
    int n_implicit = 0;
    int n_passed_open = 0;
    int n_stopped_open = 0;
    int n_kept_later = 0;
    int n_next_dlast = 0;
    int n_next_end = 0;
    int n_next_icv = 0;
    int n_skip = 0;
    int n_end_bad = 0;
    int n_switches = 0;
    int chan_beats[4] = '{default: 0};

    // Decide one frame start of channel c with the tables as they stand
    function automatic void model_frame(frame_t f);
      int c = f.chan;
      bit [15:0] etype = {at(f, 12), at(f, 13)};
      bit [7:0] tci = at(f, 14);
      bit [7:0] sl = at(f, 15);
      bit [31:0] pn = {at(f, 16), at(f, 17), at(f, 18), at(f, 19)};
      bit is_tagged = etype == `ORB_ETYPE_MACSEC;
      bit [63:0] sci;
      bit hit = 0;
      bit bad;
      int sc_index = 0;
      int def_secy = 16 * c + int'(m_port_secy[c][3:0]);
      int secy = def_secy;
      bit [3:0] outcome;
      bit gcm_en = 0;

      if (tci[5])
        sci = {
          at(f, 20), at(f, 21), at(f, 22), at(f, 23), at(f, 24), at(f, 25), at(f, 26), at(f, 27)
        };
      else if (tci[6])
        sci = {at(f, 6), at(f, 7), at(f, 8), at(f, 9), at(f, 10), at(f, 11), 16'h0001};
      else sci = m_port_sci[c];

      // Only the SCs of the frame's own channel
      for (int i = 32 * c + 31; i >= 32 * c; i--)
      if (m_sc_valid[i] && m_sc_sci[i] == sci) begin
        hit = 1;
        sc_index = i;
      end

      if (!is_tagged) begin
        if (etype == `ORB_ETYPE_EAPOL) outcome = `ORB_IRX_EAPOL;
        else if (m_validate[secy] == `ORB_VAL_STRICT) outcome = `ORB_IRX_NO_TAG;
        else outcome = `ORB_IRX_UNTAGGED;
      end else begin
        int sc_secy = hit ? 16 * c + int'(m_sc_secy[sc_index][3:0]) : def_secy;
        bad = tci[7] || (tci[6] && tci[5]) || (tci[5] && tci[4]) || sl >= 48 || f.len_bad;
        if (pn == 0 && !m_suite[sc_secy][1]) bad = 1;
        if (bad) outcome = `ORB_IRX_BAD_TAG;
        else if (!hit) begin
          if (m_validate[secy] == `ORB_VAL_STRICT || tci[2]) outcome = `ORB_IRX_NO_SCI;
          else outcome = `ORB_IRX_UNKNOWN_SCI;
        end else begin
          secy = sc_secy;
          if (m_sa_in_use[4*sc_index+tci[1:0]]) begin
            outcome = `ORB_IRX_PENDING;
            gcm_en  = tci[2] || m_validate[secy] != `ORB_VAL_DISABLED;
          end else if (m_validate[secy] == `ORB_VAL_STRICT || tci[2])
            outcome = `ORB_IRX_NOT_USING_SA;
          else outcome = `ORB_IRX_UNUSED_SA;
        end
      end

      // Count the cases that only the channel decides
      if (is_tagged && !bad) begin
        if (!tci[5] && !tci[6]) n_implicit++;
        if (hit) begin
          n_hit++;
          if (m_sc_secy[sc_index][5:4] != 2'(c)) n_sc_outside++;
          for (int o = 0; o < NUM_CHAN; o++)
          if (o != c && m_sc_valid[32*o+sc_index%32] && m_sc_sci[32*o+sc_index%32] == sci) begin
            n_twin++;
            break;
          end
        end
      end
      if ((!hit || !is_tagged) && m_port_secy[c][5:4] != 2'(c)) n_def_outside++;
      outcome_count[outcome]++;

      describe(f, outcome, gcm_en, secy, is_tagged, tci, sci, pn, sl, sc_index, def_secy);
      n_frames++;
    endfunction

    // SCIs that every channel's part holds at the same place
    bit [63:0] sci_pool[32];

    function automatic frame_t make_frame(int c);
      frame_t f = new;
      int len;
      int kind = rnd(0, 99);
      bit sc;
      bit es;
      bit [63:0] sci;
      f.id = next_id++;
      f.chan = c;
      len = chance(70) ? rnd(32, 200) : chance(95) ? rnd(32, max_len) : 1518;
      if (kind < 5) len = rnd(14, 80);
      for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
      if (kind < 5) begin
        // EAPOL or untagged
        if (kind < 2) begin
          f.bytes[12] = 8'h88;
          f.bytes[13] = 8'h8E;
        end else if (f.bytes[12] == 8'h88) f.bytes[12] = 8'h08;
      end else if (kind < 12) begin
        if (f.bytes[12] == 8'h88) f.bytes[12] = 8'h08;
      end else begin
        f.bytes[12] = 8'h88;
        f.bytes[13] = 8'hE5;
        // SCI of the pool, of the channel's implicit SCI or unknown
        case (rnd(
            0, 9
        ))
          0: sci = {$urandom, $urandom};
          1, 2: sci = m_port_sci[c];
          default: sci = sci_pool[rnd(0, 31)];
        endcase
        sc = sci != m_port_sci[c] || chance(30);
        es = !sc && sci[15:0] == 16'h0001 && chance(50);
        if (!sc && !es && sci != m_port_sci[c]) sc = 1;
        if (!sc && sci[15:0] == 16'h0001 && chance(50)) es = 1;
        if (es) put_bytes(f, 6, {16'd0, sci[63:16]}, 6);
        if (sc) put_bytes(f, 20, sci, 8);
        f.bytes[14] = {1'b0, es, sc, 1'b0, 1'($urandom), 1'(chance(60)), 2'($urandom)};
        f.bytes[15] = chance(50) ? 8'(rnd(1, 47)) : 8'd0;
        put_bytes(f, 16, 64'($urandom | 1), 4);
        if (chance(4)) put_bytes(f, 16, 64'd0, 4);
        if (chance(8)) begin
          case (rnd(
              0, 3
          ))
            0: f.bytes[14][7] = 1'b1;
            1: f.bytes[14][5:4] = 2'b11;
            2: f.bytes[15] = 8'(rnd(48, 255));
            default: f.len_bad = 1'b1;
          endcase
        end
      end
      f.err = chance(3);
      // The input stage marks the last data byte of every tagged frame, and
      // here of some others, whose mark the parser must drop
      f.dlast_off = (len >= 17 && (kind >= 12 || chance(50))) ? len - 17 : -1;
      f.icv = {$urandom, $urandom, $urandom, $urandom};
      return f;
    endfunction

    seg_t   seg_q[4][$];
    frame_t sop_q[4][$];

    function automatic void queue_frame(frame_t f);
      int segs = (f.bytes.size() + 15) / 16;
      int c = f.chan;
      for (int s = 0; s < segs; s++) begin
        seg_t e;
        e.data = '0;
        for (int b = 0; b < 16; b++)
        if (16 * s + b < f.bytes.size()) e.data[8*b+:8] = f.bytes[16*s+b];
        e.sop = s == 0;
        e.eop = s == segs - 1;
        e.empty = e.eop ? 4'(16 * segs - f.bytes.size()) : 4'd0;
        e.err = e.eop && f.err;
        e.dlast = f.dlast_off >= 0 && f.dlast_off / 16 == s;
        e.dlast_pos = 4'(f.dlast_off % 16);
        e.len_bad = e.sop && f.len_bad;
        e.icv = f.icv;
        e.skip = 0;
        e.end_bad = e.eop && chance(10);
        seg_q[c].push_back(e);
      end
      sop_q[c].push_back(f);
    endfunction

    function automatic void queue_idle(int c, int count);
      for (int i = 0; i < count; i++) begin
        seg_t e;
        e.data = {$urandom, $urandom, $urandom, $urandom};
        e.sop = 0;
        e.eop = 0;
        e.empty = 4'($urandom);
        e.err = 0;
        e.dlast = 0;
        e.dlast_pos = 0;
        e.len_bad = 0;
        e.icv = 0;
        e.skip = 0;
        e.end_bad = 0;
        seg_q[c].push_back(e);
      end
    endfunction

    function automatic void refill(int c);
      while (seg_q[c].size() < 3 * NUM_SEG) begin
        queue_frame(make_frame(c));
        if (chance(15)) queue_idle(c, rnd(1, NUM_SEG));
      end
    endfunction

    beat_t beat_q[$];
    bit open_keep[4] = '{default: 0};
    bit open_frame[4] = '{default: 0};
    bit open_long[4] = '{default: 0};
    int open_since[4] = '{default: 0};
    int beats_driven = 0;

    // Channel schedule: round robin, random or runs of 1 to 8, with one
    // channel stopped now and then
    int chan_now = 0;
    int run_left = 0;
    int stopped = -1;
    int stop_left = 0;

    function automatic int next_chan();
      int c = chan_now;
      if (stop_left > 0) stop_left--;
      else if (stopped >= 0) stopped = -1;
      else if (beats_driven % 1000 == 500) begin
        stopped   = rnd(0, NUM_CHAN - 1);
        stop_left = rnd(100, 400);
        if (open_frame[stopped]) n_stopped_open++;
      end
      for (int tries = 0; tries < 16; tries++) begin
        if (schedule == "round_robin") c = (chan_now + 1) % NUM_CHAN;
        else if (schedule == "runs") begin
          if (run_left > 0) begin
            c = chan_now;
            run_left--;
          end else begin
            c = rnd(0, NUM_CHAN - 1);
            run_left = rnd(0, 7);
          end
        end else c = rnd(0, NUM_CHAN - 1);
        if (c != stopped) break;
        chan_now = c;
        run_left = 0;
      end
      if (c != chan_now) n_switches++;
      chan_now = c;
      return c;
    endfunction

    function automatic logic [`ORB_TOK_DATA_W-1:0] random_policy();
      logic [`ORB_TOK_DATA_W-1:0] d = '0;
      d[`ORB_P_VALIDATE] = 2'(rnd(0, 2));
      d[`ORB_P_REPLAY] = 1'($urandom);
      d[`ORB_P_OFFSET] = 2'(rnd(0, 2));
      d[`ORB_P_SUITE] = 2'($urandom);
      d[`ORB_P_WINDOW] = $urandom;
      return d;
    endfunction

    function automatic logic [`ORB_TOK_DATA_W-1:0] rxsc_data(int j);
      logic [`ORB_TOK_DATA_W-1:0] d = '0;
      d[`ORB_C_VALID] = !chance(15);
      d[`ORB_C_SECY]  = 6'($urandom);
      d[`ORB_C_SCI]   = sci_pool[j];
      return d;
    endfunction

    function automatic logic [`ORB_TOK_DATA_W-1:0] port_data();
      logic [`ORB_TOK_DATA_W-1:0] d = '0;
      d[`ORB_PT_IRX_SECY] = 6'($urandom);
      d[`ORB_PT_IMPLICIT_SCI] = sci_pool[rnd(0, 31)];
      d[`ORB_PT_ETX_SECY] = 6'($urandom);
      return d;
    endfunction

    function automatic logic [TOK_W-1:0] random_token();
      int index;
      case (rnd(
          0, 9
      ))
        0, 1: begin
          index = rnd(0, NUM_CHAN - 1);
          return make_token(`ORB_TOK_PORT, index, port_data(), index);
        end
        2: begin
          index = rnd(0, NUM_SECY - 1);
          return make_token(`ORB_TOK_SECY, index, random_policy(), index / 16);
        end
        3, 4: begin
          index = rnd(0, NUM_RXSC - 1);
          return make_token(`ORB_TOK_RXSC, index, rxsc_data(index % 32), index / 32);
        end
        5: begin
          index = rnd(0, NUM_RXSC - 1);
          return make_token(`ORB_TOK_RXSC_OFF, index, '0, index / 32);
        end
        6, 7: begin
          index = rnd(0, NUM_SA - 1);
          return make_token(`ORB_TOK_SA_VALID, index, {$urandom, $urandom}, index / 128);
        end
        8: begin
          index = rnd(0, NUM_SA - 1);
          return make_token(`ORB_TOK_SA_INVAL, index, '0, index / 128);
        end
        default: return make_token(`ORB_TOK_NOP, 0, '0, rnd(0, NUM_CHAN - 1));
      endcase
    endfunction

    // Program every part with the same SCIs at the same places
    function automatic void queue_setup();
      for (int j = 0; j < 32; j++) begin
        sci_pool[j] = {$urandom, $urandom};
        if (j % 3 == 0) sci_pool[j][15:0] = 16'h0001;
      end
      for (int c = 0; c < NUM_CHAN; c++)
      tok_q.push_back(make_token(`ORB_TOK_PORT, c, port_data(), c));
      for (int i = 0; i < NUM_SECY; i++)
      tok_q.push_back(make_token(`ORB_TOK_SECY, i, random_policy(), i / 16));
      for (int i = 0; i < NUM_RXSC; i++)
      tok_q.push_back(make_token(`ORB_TOK_RXSC, i, rxsc_data(i % 32), i / 32));
      for (int i = 0; i < NUM_SA; i++)
      if (chance(75))
        tok_q.push_back(make_token(`ORB_TOK_SA_VALID, i, {$urandom, $urandom}, i / 128));
    endfunction

    // Build one beat of channel c and its expected output
    task automatic drive_beat(bit valid, int c, logic [TOK_W-1:0] t);
      beat_t b = new;
      int sops = 0;
      int eops = 0;
      int dlasts = 0;
      int out_rank = 0;
      bit stop = 0;
      bit passed = 0;
      logic [128*NUM_SEG-1:0] data;
      bit [NUM_SEG-1:0] sop = '0, eop = '0, err = '0, dlast = '0, len_bad = '0;
      bit [NUM_SEG-1:0] skip = '0, end_bad = '0;
      bit dlast_open = 0;
      bit next_dlast = 0;
      bit next_end = 0;
      bit next_bad = 0;
      bit next_err = 0;
      bit [3:0] next_pos = '0;
      bit [4*NUM_SEG-1:0] empty = '0, dlast_pos = '0;
      bit [128*MAX_SOF-1:0] icv = '0;
      seg_t e;

      model_apply(t);
      if (t[`ORB_T_VALID] && t[`ORB_T_ACK]) acks_expected++;
      b.valid = valid;
      b.chan = c;
      b.tok = t;
      b.starts = 0;
      b.icv = '0;
      for (int s = 0; s < MAX_SOF; s++) begin
        b.desc[s] = '0;
        b.mask[s] = '1;
        b.frame_id[s] = -1;
      end
      b.dlast = '0;
      data = {NUM_SEG{$urandom, $urandom, $urandom, $urandom}};

      if (valid) begin
        refill(c);
        for (int o = 0; o < NUM_CHAN; o++) if (o != c && open_frame[o]) passed = 1;
        for (int k = 0; k < NUM_SEG; k++) begin
          // Start no frame once a limit of starts, ends or tails is reached
          if (!stop && seg_q[c][0].sop && (sops == MAX_SOF || eops == MAX_SOF || dlasts == MAX_SOF))
            stop = 1;
          if (stop) continue;
          e = seg_q[c].pop_front();
          data[128*k+:128] = e.data;
          sop[k] = e.sop;
          eop[k] = e.eop;
          empty[4*k+:4] = e.empty;
          err[k] = e.err;
          len_bad[k] = e.len_bad;
          skip[k] = e.skip;
          end_bad[k] = e.eop ? e.end_bad : chance(10);
          if (e.sop) begin
            frame_t f = sop_q[c].pop_front();
            open_long[c] = f.bytes[14][5];
            dlast_open   = 0;
            model_frame(f);
            b.desc[sops] = f.desc;
            b.mask[sops] = f.mask;
            b.frame_id[sops] = f.id;
            open_keep[c] = f.keep;
            open_frame[c] = 1;
            open_since[c] = beats_driven;
            sops++;
          end
          if (e.dlast) begin
            dlast_open = 1;
            dlast[k] = 1;
            dlast_pos[4*k+:4] = e.dlast_pos;
            icv[128*dlasts+:128] = e.icv;
            if (open_keep[c]) begin
              b.dlast[k] = 1;
              b.icv[128*out_rank+:128] = e.icv;
              out_rank++;
              if (!e.sop && open_since[c] != beats_driven) n_kept_later++;
            end
            dlasts++;
          end
          if (e.eop) begin
            open_frame[c] = 0;
            eops++;
          end
        end
        b.starts = sops;
        b.data = data;
        b.sop = sop;
        b.eop = eop;
        b.empty = empty;
        b.err = err;
        b.dlast_pos = dlast_pos;
        if (passed) n_passed_open++;
        chan_beats[c]++;
        beats_driven++;
        refill(c);

        // Finish the frame left open with this beat when its output ends
        // here: its dlast in this beat, or in the next segment, whose mark
        // and ICV then move into this beat while it has a dlast slot left
        next_dlast = open_frame[c] && seg_q[c][0].dlast && dlasts < MAX_SOF &&
            (open_long[c] || seg_q[c][0].dlast_pos < 8);
        next_end = open_frame[c] && (dlast_open || next_dlast);
        if (next_dlast) begin
          next_pos = seg_q[c][0].dlast_pos;
          icv[128*dlasts+:128] = seg_q[c][0].icv;
          if (open_keep[c]) begin
            b.icv[128*out_rank+:128] = seg_q[c][0].icv;
            n_next_icv++;
          end
          seg_q[c][0].dlast = 0;
        end
        if (next_end) begin
          next_bad = chance(20);
          next_err = chance(10);
          n_next_end++;
          for (int q = 0; q < seg_q[c].size(); q++) begin
            seg_q[c][q].skip = 1;
            if (seg_q[c][q].eop) break;
          end
        end
        if (skip != '0) n_skip++;
        if ((end_bad & eop) != '0) n_end_bad++;

        // Attach the next segment of the frame left open
        b.next = seg_q[c][0].data;
        b.next_valid = open_frame[c];
        b.next_dlast = next_dlast && open_keep[c];
        b.next_pos = next_pos;
        b.next_end = next_end;
        b.next_bad = next_bad;
        b.next_err = next_err;
        b.skip = skip;
        b.end_bad = end_bad & eop;
        if (b.next_dlast) n_next_dlast++;
      end
      i_valid <= valid;
      i_chan <= 2'(c);
      i_tok <= t;
      i_data <= data;
      i_next <= valid ? seg_q[c][0].data : '0;
      i_next_valid <= valid && open_frame[c];
      i_next_dlast <= valid && next_dlast;
      i_next_dlast_pos <= next_dlast ? next_pos : 4'($urandom);
      i_next_end <= valid && next_end;
      i_next_bad <= next_bad;
      i_next_err <= next_err;
      i_skip <= skip;
      i_end_bad <= end_bad;
      i_sop <= sop;
      i_eop <= eop;
      i_empty <= empty;
      i_err <= err;
      i_dlast <= dlast;
      i_dlast_pos <= dlast_pos;
      i_icv <= icv;
      i_len_bad <= len_bad;
      if (valid || t[`ORB_T_VALID]) beat_q.push_back(b);
    endtask

    always @(posedge clk) begin
      cycle <= cycle + 1;
      adv_prev <= adv;
      adv <= rst ? 1'b0 : adv_next;
      adv_next <= !chance(pct_stall);
      if (rst) begin
        i_valid <= 1'b0;
        i_tok <= '0;
        i_sop <= '0;
        i_eop <= '0;
        i_dlast <= '0;
        i_next_valid <= 1'b0;
        i_next_dlast <= 1'b0;
        i_next_end <= 1'b0;
        i_skip <= '0;
        i_end_bad <= '0;
      end else if (adv) begin
        logic [TOK_W-1:0] t;
        bit valid;
        t = '0;
        if (tok_q.size() != 0 && chance(60)) t = tok_q.pop_front();
        else if (tok_q.size() == 0 && driving && chance(pct_tok)) t = random_token();
        valid = driving && tok_q.size() == 0 && !chance(pct_bubble);
        if (valid || t[`ORB_T_VALID])
          drive_beat(valid, valid ? next_chan() : rnd(0, NUM_CHAN - 1), t);
        else begin
          i_valid <= 1'b0;
          i_tok   <= '0;
          i_chan  <= 2'($urandom);
        end
      end
    end

    // Compare what the next stage would take with the expected beat
    int beats_out = 0;
    int starts_checked = 0;
    int last_report = 0;

    always @(posedge clk) begin
      if (!rst) begin
        if (adv && (p_valid || p_tok[`ORB_T_VALID])) begin
          beat_t b;
          if (beat_q.size() == 0) fail("output with none expected");
          else begin
            b = beat_q.pop_front();
            last_progress = cycle;
            beats_out++;
            if (p_tok !== b.tok) fail("token changed on its way");
            if (p_valid !== b.valid) fail($sformatf("valid %0d, expected %0d", p_valid, b.valid));
            if (b.valid) check_beat(b);
          end
        end
      end
    end

    task automatic check_beat(beat_t b);
      if (p_chan !== 2'(b.chan)) fail($sformatf("beat of channel %0d out as %0d", b.chan, p_chan));
      if (p_sop !== b.sop || p_eop !== b.eop || p_err !== b.err)
        fail($sformatf(
             "channel %0d marks sop %b eop %b err %b, expected %b %b %b",
             b.chan,
             p_sop,
             p_eop,
             p_err,
             b.sop,
             b.eop,
             b.err
             ));
      if (p_dlast !== b.dlast)
        fail($sformatf("channel %0d dlast %b, expected %b", b.chan, p_dlast, b.dlast));
      if (p_next_valid !== b.next_valid || p_next_dlast !== b.next_dlast)
        fail($sformatf(
             "channel %0d next marks %0d %0d, expected %0d %0d",
             b.chan,
             p_next_valid,
             p_next_dlast,
             b.next_valid,
             b.next_dlast
             ));
      if (b.next_valid && p_next !== b.next) fail("next segment differs");
      if (p_next_end !== b.next_end || p_next_bad !== (b.next_end && b.next_bad) ||
          p_next_err !== (b.next_end && b.next_err))
        fail($sformatf(
             "channel %0d finish marks %0d %0d %0d, expected %0d %0d %0d",
             b.chan,
             p_next_end,
             p_next_bad,
             p_next_err,
             b.next_end,
             b.next_end && b.next_bad,
             b.next_end && b.next_err
             ));
      if (p_skip !== b.skip || p_end_bad !== b.end_bad)
        fail($sformatf(
             "channel %0d skip %b end_bad %b, expected %b %b",
             b.chan,
             p_skip,
             p_end_bad,
             b.skip,
             b.end_bad
             ));
      if (b.next_dlast && p_next_dlast_pos !== b.next_pos) fail("next dlast position differs");
      for (int k = 0; k < NUM_SEG; k++) begin
        if (p_data[128*k+:128] !== b.data[128*k+:128])
          fail($sformatf("channel %0d segment %0d data differs", b.chan, k));
        if (b.eop[k] && p_empty[4*k+:4] !== b.empty[4*k+:4]) fail("empty differs");
        if (b.dlast[k] && p_dlast_pos[4*k+:4] !== b.dlast_pos[4*k+:4]) fail("dlast_pos differs");
      end
      for (int s = 0; s < MAX_SOF; s++) begin
        if (s < $countones(b.dlast) + int'(b.next_dlast) && p_icv[128*s+:128] !== b.icv[128*s+:128])
          fail($sformatf("channel %0d ICV slot %0d differs", b.chan, s));
        if (s < b.starts) begin
          starts_checked++;
          if ((p_desc[DESC_W*s+:DESC_W] & b.mask[s]) !== (b.desc[s] & b.mask[s]))
            fail($sformatf(
                 "channel %0d frame %0d descriptor %h, expected %h under mask %h",
                 b.chan,
                 b.frame_id[s],
                 p_desc[DESC_W*s+:DESC_W],
                 b.desc[s],
                 b.mask[s]
                 ));
        end else if (p_desc[DESC_W*s+:DESC_W] !== '0) fail("descriptor without a start");
      end
    endtask

    initial begin
      rst = 1'b1;
      if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "chan_random";
      void'($urandom(hash_name(seed_name)));
      if (seed_name.substr(0, 4) == "chan_") schedule = seed_name.substr(5, seed_name.len() - 1);
      if (schedule == "long") begin
        schedule = "random";
        max_len = 2000;
        beats_wanted = 20000;
      end
      $display("tb_irx_front NUM_SEG=%0d MAX_SOF=%0d NUM_CHAN=%0d seed %s, %s order", NUM_SEG,
               MAX_SOF, NUM_CHAN, seed_name, schedule);
      if (NUM_CHAN < 2) $fatal(1, "channelized mode needs the large build");
      i_valid = 0;
      i_tok   = '0;
      i_chan  = '0;
      repeat (4) @(posedge clk);
      rst <= 1'b0;
      queue_setup();
      for (int c = 0; c < NUM_CHAN; c++) refill(c);
      driving = 1;
      while (beats_driven < beats_wanted && errors == 0) begin
        @(posedge clk);
        if (beats_driven >= last_report + 5000) begin
          last_report = beats_driven;
          $display("cycle %0d: %0d beats in, %0d out, %0d starts checked", cycle, beats_driven,
                   beats_out, starts_checked);
        end
        if (cycle - last_progress > STALL_LIMIT && tok_q.size() == 0) begin
          fail("no progress");
          break;
        end
      end
      driving = 0;
      while (beat_q.size() != 0 && cycle - last_progress < STALL_LIMIT) @(posedge clk);
      repeat (20) @(posedge clk);
      if (beat_q.size() != 0) fail($sformatf("%0d beats never left", beat_q.size()));
      if (acks_seen != acks_expected)
        fail($sformatf("%0d acknowledgements, expected %0d", acks_seen, acks_expected));

      $display("%0d beats, %0d starts checked, beats per channel %0d %0d %0d %0d, %0d switches",
               beats_out, starts_checked, chan_beats[0], chan_beats[1], chan_beats[2],
               chan_beats[3], n_switches);
      $display("%0d SC hits, %0d with the same SCI in another part, %0d SC SecYs outside the part",
               n_hit, n_twin, n_sc_outside);
      $display("%0d frames on a default SecY outside the part, %0d on the implicit SCI",
               n_def_outside, n_implicit);
      $display("port commits per channel %0d %0d %0d %0d", n_port[0], n_port[1], n_port[2],
               n_port[3]);
      $display("%0d beats passed an open frame of another channel, %0d stops in mid-frame",
               n_passed_open, n_stopped_open);
      $display("%0d tails kept in a later beat than the frame start", n_kept_later);
      $display("%0d kept tails in the segment after a beat", n_next_dlast);
      if (n_next_dlast == 0) fail("no kept tail in the segment after a beat");
      $display(
          "%0d frames finished with the beat, %0d ICVs from the next segment, %0d beats with skip marks, %0d with an end found too long",
          n_next_end, n_next_icv, n_skip, n_end_bad);
      if (n_next_end < 100 || n_next_icv < 100 || n_skip < 100 || n_end_bad < 100)
        fail("too few frames finished with the beat of some kind");
      for (int o = 0; o < 16; o++)
      if (outcome_count[o] != 0) $display("outcome %0d: %0d frames", o, outcome_count[o]);
      if (n_twin < 1000 || n_sc_outside < 500 || n_def_outside < 200 || n_implicit < 100 ||
        n_passed_open < 1000 || n_stopped_open < 3 || n_kept_later < 500 ||
        outcome_count[`ORB_IRX_PENDING] < 1000 || outcome_count[`ORB_IRX_UNKNOWN_SCI] +
        outcome_count[`ORB_IRX_NO_SCI] < 100)
        fail("too few channelized cases of some kind");
      for (int c = 0; c < NUM_CHAN; c++)
      if (n_port[c] < 5 || chan_beats[c] < 1000) fail($sformatf("channel %0d saw too little", c));
      if (errors == 0) begin
        $display("PASS");
        $finish;
      end else begin
        $display("FAIL");
        $fatal(1, "tb_irx_front failed");
      end
    end

  end
`else
  if (CHAN_EN) begin : no_parser
    initial $fatal(1, "the channelized mode needs WITH_PARSER");
  end
`endif

endmodule
