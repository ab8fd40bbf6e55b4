// Ingress validator unit testbench

`include "orb_macsec_defs.vh"

module tb_irx_validator;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_RXSA = 512;
  parameter int GCM_LAT = 48;

  localparam int NS = NUM_SEG;
  localparam int MS = MAX_SOF;
  localparam int DW = `ORB_DESC_W;
  localparam int USER_W = 13 * NS + MS * (DW + 130) + 10;
  localparam int SA_COUNT = 8;
  localparam int NUM_CHAN = (MAX_SOF > 1) ? 4 : 1;
  localparam longint WATCHDOG = 2000000;

  typedef logic [DW-1:0] desc_t;

  // Secured frame as seen by the validator and its expected result
  class Frame;
    int id;
    int chan;
    byte unsigned bytes[$];
    byte unsigned plain[$];
    desc_t desc;
    bit strip;
    bit replay;
    bit gcm_en;
    bit genuine;
    bit in_err;
    bit tag_long;
    int secure_len;
    int dlast_byte;
    longint unsigned true_pn;
    int start_seg;
    logic [3:0] outcome;
    bit err;
    int octets;
    bit cand;
    bit too_long;
    bit finished;
    bit declined;
  endclass

  typedef struct {
    bit is_token;
    int frame;
    bit set_next;
    bit inval;
    int sa;
    longint unsigned pn;
  } event_t;

  // State of an SA as a snapshot shows it
  typedef struct {
    bit in_use;
    longint unsigned next;
    longint unsigned low;
  } snap_t;

  typedef struct {
    logic valid;
    logic [128*NS-1:0] data;
    logic [NS-1:0] sop;
    logic [NS-1:0] eop;
    logic [4*NS-1:0] empty;
    logic [NS-1:0] err;
    logic [NS-1:0] dlast;
    logic [4*NS-1:0] pos;
    logic [MS*DW-1:0] desc;
    logic [MS*128-1:0] icv;
    logic [`ORB_TOK_W-1:0] tok;
    logic [`ORB_CHAN_W-1:0] chan;
    logic [127:0] next;
    logic next_valid;
    logic next_dlast;
    logic [3:0] next_pos;
    logic next_end;
    logic next_bad;
    logic next_err;
    logic [NS-1:0] skip;
    logic [NS-1:0] end_bad;
    bit fin;
    bit live;
    int nsop;
    int neop;
    int ndlast;
  } beat_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DUT signals
  wire adv;
  logic chan_en = 1'b0;
  logic p_valid;
  logic [`ORB_CHAN_W-1:0] p_chan;
  logic [128*NS-1:0] p_data;
  logic [NS-1:0] p_sop, p_eop, p_err, p_dlast;
  logic [4*NS-1:0] p_empty, p_dlast_pos;
  logic [MS*DW-1:0] p_desc;
  logic [MS*128-1:0] p_icv;
  logic [`ORB_TOK_W-1:0] p_tok;
  logic [127:0] p_next;
  logic p_next_valid, p_next_dlast;
  logic [3:0] p_next_dlast_pos;
  logic p_next_end, p_next_bad, p_next_err;
  logic [NS-1:0] p_skip, p_end_bad;
  wire g_in_next_end;
  logic g_out_next_tag_valid;
  wire [127:0] g_in_next;
  wire g_in_next_dlast;
  wire [3:0] g_in_next_dlast_pos;
  logic [127:0] g_out_next;
  wire g_in_valid;
  wire [`ORB_CHAN_W-1:0] g_in_chan;
  logic [`ORB_CHAN_W-1:0] g_out_chan;
  wire [`ORB_CHAN_W-1:0] m_chan;
  wire [128*NS-1:0] g_in_data;
  wire [NS-1:0] g_in_sop, g_in_dlast;
  wire [4*NS-1:0] g_in_dlast_pos;
  wire [MS*DW-1:0] g_in_desc;
  wire [USER_W-1:0] g_in_user;
  logic g_out_valid;
  logic [128*NS-1:0] g_out_data;
  logic [USER_W-1:0] g_out_user;
  logic [NS-1:0] g_out_tag_valid;
  logic [MS*128-1:0] g_out_tag;
  wire m_valid;
  logic m_ready;
  wire [128*NS-1:0] m_data;
  wire [NS-1:0] m_sop, m_eop, m_err;
  wire [4*NS-1:0] m_empty;
  wire [MS-1:0] rec_valid, ret_valid, rec_conf;
  wire [MS*`ORB_REC_W-1:0] rec;
  wire [MS*`ORB_SA_W-1:0] ret_sa;
  logic [`ORB_SA_W-1:0] sa_rd_addr;
  wire sa_rd_in_use;
  wire [63:0] sa_rd_next_pn, sa_rd_lowest_pn;

  orb_irx_validator #(
      .NUM_SEG  (NS),
      .MAX_SOF  (MS),
      .NUM_RXSA (NUM_RXSA),
      .TOK_DEPTH(64),
      .USER_W   (USER_W),
      .NUM_CHAN (NUM_CHAN)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .chan_en        (chan_en),
      .adv            (adv),
      .p_valid        (p_valid),
      .p_chan         (p_chan),
      .p_data         (p_data),
      .p_sop          (p_sop),
      .p_eop          (p_eop),
      .p_empty        (p_empty),
      .p_err          (p_err),
      .p_dlast        (p_dlast),
      .p_dlast_pos    (p_dlast_pos),
      .p_desc         (p_desc),
      .p_icv          (p_icv),
      .p_tok          (p_tok),
      .p_next         (p_next),
      .p_next_valid   (p_next_valid),
      .p_next_dlast   (p_next_dlast),
      .p_next_dlast_pos(p_next_dlast_pos),
      .p_next_end     (p_next_end),
      .p_next_bad     (p_next_bad),
      .p_next_err     (p_next_err),
      .p_skip         (p_skip),
      .p_end_bad      (p_end_bad),
      .g_in_next_end  (g_in_next_end),
      .g_out_next_tag_valid(g_out_next_tag_valid),
      .g_in_next      (g_in_next),
      .g_in_next_dlast(g_in_next_dlast),
      .g_in_next_dlast_pos(g_in_next_dlast_pos),
      .g_out_next     (g_out_next),
      .g_in_valid     (g_in_valid),
      .g_in_chan      (g_in_chan),
      .g_in_data      (g_in_data),
      .g_in_sop       (g_in_sop),
      .g_in_dlast     (g_in_dlast),
      .g_in_dlast_pos (g_in_dlast_pos),
      .g_in_desc      (g_in_desc),
      .g_in_user      (g_in_user),
      .g_out_valid    (g_out_valid),
      .g_out_chan     (g_out_chan),
      .g_out_data     (g_out_data),
      .g_out_user     (g_out_user),
      .g_out_tag_valid(g_out_tag_valid),
      .g_out_tag      (g_out_tag),
      .m_irx_valid    (m_valid),
      .m_irx_ready    (m_ready),
      .m_irx_chan     (m_chan),
      .m_irx_data     (m_data),
      .m_irx_sop      (m_sop),
      .m_irx_eop      (m_eop),
      .m_irx_empty    (m_empty),
      .m_irx_err      (m_err),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_conf       (rec_conf),
      .ret_valid      (ret_valid),
      .ret_sa         (ret_sa),
      .sa_rd_addr     (sa_rd_addr),
      .sa_rd_in_use   (sa_rd_in_use),
      .sa_rd_next_pn  (sa_rd_next_pn),
      .sa_rd_lowest_pn(sa_rd_lowest_pn)
  );

  // Tag model: any fixed function of SA, PN and frame identity works here
  function automatic logic [127:0] tag_of(int sa, longint unsigned pn, logic [63:0] sci);
    logic [63:0] mix;
    mix = pn * 64'h9E37_79B9_7F4A_7C15 ^ sci ^ (64'(sa) << 40);
    mix = mix ^ (mix >> 29);
    return {mix * 64'hBF58_476D_1CE4_E5B9, pn ^ {sci[31:0], sci[63:32]}};
  endfunction

  function automatic logic [127:0] to_bus(logic [127:0] block);
    for (int i = 0; i < 16; i++) to_bus[8*i+:8] = block[127-8*i-:8];
  endfunction

  // GCM core model: fixed delay under adv, tags from the IV PN it is given
  localparam int PIPE_W = `ORB_CHAN_W + 1 + 128 * NS + USER_W + NS + 1 + MS * 128;
  logic [PIPE_W-1:0] gcm_pipe[GCM_LAT];
  // The attached segment passes unchanged, as the rest of the data does
  logic [127:0] next_pipe[GCM_LAT];
  always @(posedge clk) begin
    if (adv) begin
      next_pipe[0] <= g_in_next;
      for (int i = 1; i < GCM_LAT; i++) next_pipe[i] <= next_pipe[i-1];
    end
  end
  assign g_out_next = next_pipe[GCM_LAT-1];
  logic [MS*128-1:0] gcm_tags;
  logic [NS-1:0] gcm_tag_valid;
  logic gcm_next_tag_valid;
  desc_t gcm_open_desc[4];
  desc_t gcm_desc_next;
  always_comb begin
    int starts;
    int ends;
    desc_t d;
    gcm_tags = '0;
    gcm_tag_valid = '0;
    gcm_next_tag_valid = 1'b0;
    d = gcm_open_desc[g_in_chan];
    starts = 0;
    ends = 0;
    for (int k = 0; k < NS; k++) begin
      if (g_in_valid && g_in_sop[k]) begin
        d = g_in_desc[starts*DW+:DW];
        starts++;
      end
      if (g_in_valid && g_in_dlast[k] && d[`ORB_D_GCM_EN]) begin
        gcm_tag_valid[k] = 1'b1;
        gcm_tags[ends*128+:128] = tag_of(int'(d[`ORB_D_SA]), d[`ORB_D_PN], d[`ORB_D_SCI]);
        ends++;
      end
    end
    // A frame finished from the next segment has its tag after the beat's
    if (g_in_valid && g_in_next_end && g_in_next_dlast && d[`ORB_D_GCM_EN] && ends < MS) begin
      gcm_next_tag_valid = 1'b1;
      gcm_tags[ends*128+:128] = tag_of(int'(d[`ORB_D_SA]), d[`ORB_D_PN], d[`ORB_D_SCI]);
    end
    gcm_desc_next = d;
  end

  // Reset every stage, sideband included, as the core does
  always @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < GCM_LAT; i++) gcm_pipe[i] <= '0;
      for (int c = 0; c < 4; c++) gcm_open_desc[c] <= '0;
    end else if (adv) begin
      gcm_pipe[0] <= {
        g_in_chan, g_in_valid, g_in_data, g_in_user, gcm_tag_valid, gcm_next_tag_valid, gcm_tags
      };
      for (int i = 1; i < GCM_LAT; i++) gcm_pipe[i] <= gcm_pipe[i-1];
      if (g_in_valid) gcm_open_desc[g_in_chan] <= gcm_desc_next;
      for (int k = 0; k < NS; k++)
      if (gcm_tag_valid[k] && $test$plusargs("trace")) $display("gcm tag seg %0d t=%0t", k, $time);
      for (int s = 0; s < MS; s++)
      if (g_in_valid && $test$plusargs("trace") && g_in_sop != 0)
        $display(
            "gcm desc slot %0d sci %0h pn %0h sa %0d t=%0t",
            s,
            g_in_desc[s*DW+37+:64],
            g_in_desc[s*DW+101+:64],
            g_in_desc[s*DW+28+:9],
            $time
        );
    end
  end

  assign {g_out_chan, g_out_valid, g_out_data, g_out_user, g_out_tag_valid, g_out_next_tag_valid,
          g_out_tag} = gcm_pipe[GCM_LAT-1];

  // Scenario
  string seed_name;
  string scen;
  int n_frames;
  int unsigned seed;
  Frame frames[$];
  event_t events[$];
  beat_t beats[$];
  int tok_beat[$];
  logic [`ORB_TOK_W-1:0] tok_word[$];
  int cursor;
  int failures = 0;

  // Channelized runs: stimulus per channel, then interleaved per beat
  int chans;
  int cur_chan;
  string order;
  bit stop_chan;
  Frame chan_frames[4][$];
  beat_t chan_items[4][$];
  int all_sa[$];
  int stop_len;
  int cov_stop = 0;
  int cov_cross_tok = 0;
  int cov_next_dlast = 0;
  int cov_fin_next = 0;
  int cov_skip_multi = 0;
  int expect_beats = 0;
  int out_beats = 0;
  int cov_open_end[2] = '{0, 0};
  int cov_next_dlast_open[2] = '{0, 0};

  // Per-SA policy and sequential model state
  int sa_id[SA_COUNT];
  logic [1:0] sa_suite[SA_COUNT];
  longint unsigned model_low[int];
  longint unsigned model_next[int];
  bit model_use[int];
  snap_t snap_seq[int][$];
  bit sa_off[int];
  longint unsigned gen_next[int];

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic int unsigned hash_name(string s);
    int unsigned h = 32'h811C_9DC5;
    for (int i = 0; i < s.len(); i++) h = (h ^ s[i]) * 32'h0100_0193;
    return h;
  endfunction

  function automatic void fail(string msg);
    failures++;
    if (failures < 20) $display("ERROR t=%0t %s", $time, msg);
  endfunction

  function automatic beat_t empty_beat();
    beat_t b;
    b.valid = 1'b1;
    b.data = '0;
    b.sop = '0;
    b.eop = '0;
    b.empty = '0;
    b.err = '0;
    b.dlast = '0;
    b.pos = '0;
    b.desc = '0;
    b.icv = '0;
    b.tok = '0;
    b.chan = '0;
    b.next = '0;
    b.next_valid = 1'b0;
    b.next_dlast = 1'b0;
    b.next_pos = '0;
    b.next_end = 1'b0;
    b.next_bad = 1'b0;
    b.next_err = 1'b0;
    b.skip = '0;
    b.end_bad = '0;
    b.fin = 1'b0;
    b.live = 1'b0;
    b.nsop = 0;
    b.neop = 0;
    b.ndlast = 0;
    return b;
  endfunction

  function automatic void ensure_beat(int b);
    while (beats.size() <= b) beats.push_back(empty_beat());
  endfunction

  // Find the first beat after the frames generated so far that holds no
  // frame start, and move the cursor to it
  function automatic int token_beat();
    int b;
    b = cursor / NS;
    ensure_beat(b);
    if (beats[b].nsop > 0) b++;
    ensure_beat(b);
    if (cursor < b * NS) cursor = b * NS;
    return b;
  endfunction

  // Place a token so that it applies to the frames generated after it
  function automatic void place_token(bit set_next, int sa, longint unsigned pn);
    place_token_at(token_beat(), set_next, sa, pn);
  endfunction

  // Place a token on a given beat, which must hold no frame start
  function automatic void place_token_at(int b, bit set_next, int sa, longint unsigned pn);
    place_op_at(b, set_next ? `ORB_TOK_SA_VALID : `ORB_TOK_LOWPN, sa, pn);
  endfunction

  // Take an SA out of use with an SA_INVAL, after the frames generated so far
  function automatic void place_inval(int sa);
    place_op_at(token_beat(), `ORB_TOK_SA_INVAL, sa, 64'd0);
  endfunction

  function automatic void place_op_at(int b, logic [`ORB_TOK_OP_W-1:0] op, int sa,
                                      longint unsigned pn);
    logic [`ORB_TOK_W-1:0] t;
    event_t e;
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = op;
    t[`ORB_T_INDEX] = `ORB_SA_W'(sa);
    t[`ORB_T_CHAN] = `ORB_CHAN_W'(cur_chan);
    t[`ORB_T_DATA] = `ORB_TOK_DATA_W'(pn);
    tok_beat.push_back(b);
    tok_word.push_back(t);
    e.is_token = 1'b1;
    e.frame = -1;
    e.set_next = (op == `ORB_TOK_SA_VALID);
    e.inval = (op == `ORB_TOK_SA_INVAL);
    e.sa = sa;
    e.pn = pn;
    events.push_back(e);
  endfunction

  // Where the input stage finishes a tagged frame early: the beat at whose
  // end the frame is open and its stripped output ends, and whether its
  // dlast lies in the next beat's first segment
  function automatic void finish_geometry(Frame f, int g0, int nseg, output int fin,
                                          output bit next_dl);
    int dl_seg;
    int dl_beat;
    int eop_beat;
    fin = -1;
    next_dl = 1'b0;
    if (!f.cand) return;
    dl_seg = g0 + f.dlast_byte / 16;
    dl_beat = dl_seg / NS;
    eop_beat = (g0 + nseg - 1) / NS;
    if (dl_seg % NS == 0 && dl_seg > g0 && (f.tag_long || f.dlast_byte % 16 < 8)) begin
      fin = dl_beat - 1;
      next_dl = 1'b1;
    end else if (dl_beat < eop_beat) fin = dl_beat;
  endfunction

  // Place a frame at the first position that keeps the per-beat limits: at
  // most MS starts, MS completions (ends, and a frame finished early) and MS
  // dlast marks (the next segment's counted for a frame finished early)
  function automatic void place_frame(Frame f, int gap);
    int len;
    int nseg;
    int g0;
    int g;
    int b;
    int k;
    int fin;
    bit next_dl;
    event_t e;
    len  = f.bytes.size();
    nseg = (len + 15) / 16;
    cursor += gap;
    forever begin
      bit ok;
      g0 = cursor;
      ensure_beat((g0 + nseg) / NS + 1);
      finish_geometry(f, g0, nseg, fin, next_dl);
      ok = beats[g0/NS].nsop < MS;
      ok &= beats[(g0+nseg-1)/NS].neop < MS;
      if (fin >= 0) ok &= beats[fin].neop < MS;
      if (f.strip) ok &= beats[next_dl ? fin : (g0+f.dlast_byte/16)/NS].ndlast < MS;
      if (ok) break;
      cursor++;
    end
    for (int i = 0; i < nseg; i++) begin
      g = g0 + i;
      b = g / NS;
      k = g % NS;
      for (int j = 0; j < 16; j++)
      beats[b].data[128*k+8*j+:8] = (16 * i + j < len) ? f.bytes[16*i+j] : 8'h00;
      if (i == 0) begin
        beats[b].sop[k] = 1'b1;
        beats[b].desc[beats[b].nsop*DW+:DW] = f.desc;
        beats[b].nsop++;
      end
      if (i == nseg - 1) begin
        beats[b].eop[k] = 1'b1;
        beats[b].empty[4*k+:4] = 4'(nseg * 16 - len);
        beats[b].err[k] = f.in_err;
        beats[b].neop++;
        // The SL check rides the end of a frame that is not finished early,
        // and may ride that of a declined one too
        if (f.too_long && (fin < 0 || ($urandom % 2))) beats[b].end_bad[k] = 1'b1;
      end
      if (fin >= 0 && b > fin) beats[b].skip[k] = 1'b1;
      if (f.strip && (i == f.dlast_byte / 16) && !next_dl) begin
        beats[b].dlast[k] = 1'b1;
        beats[b].pos[4*k+:4] = 4'(f.dlast_byte % 16);
        beats[b].icv[beats[b].ndlast*128+:128] = to_bus(icv_of(f));
        beats[b].ndlast++;
      end
    end

    // Finish the frame with the beat it is open at the end of, its ICV
    // ranked last
    if (fin >= 0) begin
      beats[fin].next_end = 1'b1;
      beats[fin].next_bad = f.too_long;
      beats[fin].next_err = f.in_err;
      beats[fin].fin = f.strip && !f.too_long;
      beats[fin].neop++;
      if (f.strip && next_dl) begin
        beats[fin].next_dlast = 1'b1;
        beats[fin].next_pos = 4'(f.dlast_byte % 16);
        beats[fin].icv[beats[fin].ndlast*128+:128] = to_bus(icv_of(f));
        beats[fin].ndlast++;
      end
      // A frame found too long is left unstripped and judged at its end
      f.finished = f.strip && !f.too_long;
      f.declined = !f.finished;
      if (f.strip && f.too_long) f.octets = f.bytes.size() - 12;
      if (next_dl) cov_fin_next++;
      if ((g0 + nseg - 1) / NS - fin >= 2) cov_skip_multi++;
    end
    f.start_seg = g0 % NS;
    cursor = g0 + nseg;
    e.is_token = 1'b0;
    e.frame = f.id;
    e.set_next = 1'b0;
    e.inval = 1'b0;
    e.sa = 0;
    e.pn = 0;
    events.push_back(e);
  endfunction

  function automatic logic [127:0] icv_of(Frame f);
    logic [127:0] icv;
    icv = tag_of(int'(f.desc[`ORB_D_SA]), f.true_pn, f.desc[`ORB_D_SCI]);
    if (!f.genuine) icv[0] = ~icv[0];
    return icv;
  endfunction

  // Scenario knobs
  int long_pct;
  int small_pct;
  int bad_pct;
  int too_long_pct;
  int in_err_pct;
  int lowpn_pct;
  int other_pct;
  int reorder;
  int window_max;
  int gap_max;
  int bubble_pct;
  int ready_pct;
  int sa_used;
  bit force_xpn;
  bit xpn_wrap;
  bit pn_top;
  int cov_top = 0;
  string suite_sel;

  function automatic void setup_scenario();
    long_pct = 5;
    small_pct = 40;
    bad_pct = 8;
    too_long_pct = 0;
    in_err_pct = 4;
    lowpn_pct = 3;
    other_pct = 10;
    reorder = 6;
    window_max = 8;
    gap_max = 2;
    bubble_pct = 10;
    ready_pct = 90;
    sa_used = 6;
    force_xpn = 0;
    xpn_wrap = 0;
    pn_top = 0;
    case (scen)
      "same_sa_pairs": begin
        small_pct = 95;
        long_pct = 0;
        sa_used = 2;
        gap_max = 0;
        other_pct = 2;
        bubble_pct = 3;
        reorder = 4;
        window_max = 3;
      end
      "xpn_wrap": begin
        force_xpn = 1;
        xpn_wrap = 1;
        small_pct = 70;
        sa_used = 3;
        lowpn_pct = 4;
        other_pct = 2;
        reorder = 8;
        window_max = 16;
      end
      "late_frames": begin
        small_pct = 80;
        sa_used = 2;
        reorder = 20;
        window_max = 2;
        lowpn_pct = 2;
        other_pct = 2;
        gap_max = 0;
      end
      "lowpn_long", "lowpn_open": begin
        long_pct  = 60;
        small_pct = 20;
        sa_used   = 2;
        lowpn_pct = 35;
        reorder   = 10;
        other_pct = 2;
        bad_pct   = 4;
      end
      "mixed": too_long_pct = 2;
      "finish": begin
        small_pct = 90;
        long_pct = 0;
        too_long_pct = 15;
        bad_pct = 15;
        in_err_pct = 8;
        other_pct = 25;
        sa_used = 2;
        reorder = 20;
        window_max = 2;
        gap_max = 1;
      end
      "policies": begin
        too_long_pct = 5;
        bad_pct = 30;
        in_err_pct = 10;
        other_pct = 25;
        window_max = 4;
      end
      "backpressure": begin
        ready_pct  = 40;
        bubble_pct = 30;
      end
      "lowpn_twice": begin
        long_pct  = 70;
        small_pct = 20;
        sa_used   = 2;
        lowpn_pct = 5;
        reorder   = 10;
        other_pct = 2;
        bad_pct   = 4;
        in_err_pct = 2;
      end
      "pn_top": begin
        force_xpn = 1;
        pn_top = 1;
        small_pct = 80;
        sa_used = 3;
        lowpn_pct = 2;
        other_pct = 2;
        reorder = 6;
      end
      "pairs_wrap": begin
        force_xpn = 1;
        xpn_wrap = 1;
        small_pct = 98;
        long_pct = 0;
        sa_used = 2;
        gap_max = 0;
        other_pct = 1;
        bubble_pct = 3;
        bad_pct = 4;
        in_err_pct = 2;
        lowpn_pct = 1;
        reorder = 6;
        window_max = 3;
      end
      "reset_mid": begin
        sa_used   = 2;
        lowpn_pct = 20;
        gap_max   = 0;
      end
      "snapshot": begin
        long_pct  = 40;
        small_pct = 40;
        sa_used   = 4;
        lowpn_pct = 5;
        other_pct = 2;
        bad_pct   = 4;
      end
      default: ;
    endcase
    if (suite_sel == "xpn") force_xpn = 1;
  endfunction

  // Build one frame of the given SA with the current policy
  function automatic Frame make_frame(int id);
    Frame f;
    int sa_index;
    int sa;
    int kind;
    int len;
    logic [1:0] validate;
    bit conf;
    bit changed;
    bit protect;
    int window;
    longint unsigned pn;
    f = new();
    f.id = id;
    f.chan = cur_chan;
    sa_index = urange(0, sa_used - 1);
    // Frames only of SAs in use, and the first SA is never taken out of use
    while (sa_off.exists(sa_index) && sa_off[sa_index]) sa_index = urange(0, sa_used - 1);
    sa = sa_id[sa_index];
    validate = 2'(urange(0, 2));
    if ($urandom % 100 < 60) validate = `ORB_VAL_STRICT;
    conf = ($urandom % 100) < 50;
    changed = ($urandom % 100) < 50;
    protect = ($urandom % 100) < 80;
    window = urange(0, window_max);
    f.tag_long = $urandom % 2;
    f.genuine = ($urandom % 100) >= bad_pct;
    f.in_err = ($urandom % 100) < in_err_pct;

    // Secure data length
    if ($urandom % 100 < long_pct)
      f.secure_len = urange(1500, (scen == "lowpn_long") ? 9100 : 3000);
    else if ($urandom % 100 < small_pct) f.secure_len = urange(1, 60);
    else f.secure_len = urange(61, 600);

    // PN around the sender's running counter, some reordered
    pn = gen_next[sa];
    if ($urandom % 100 < 30) pn = pn - longint'(urange(0, reorder));
    else pn = pn + longint'(urange(0, 2));
    if (pn == 0) pn = 1;
    if (sa_suite[sa_index] < `ORB_SUITE_XPN128 && pn > 64'hFFFF_FFFF) pn = 64'hFFFF_FFFF;
    // The last XPN stays the last one, as a sender never wraps to zero
    if (pn_top && pn < 64'hFFFF_FFFF_0000_0000) pn = 64'hFFFF_FFFF_FFFF_FFFF;
    if (pn >= gen_next[sa]) gen_next[sa] = (&pn) ? pn : pn + 1;
    if (&pn) cov_top++;
    f.true_pn = pn;

    kind = ($urandom % 100 < other_pct) ? urange(1, 8) : 0;
    f.desc = '0;
    f.desc[`ORB_D_SECY] = 6'(sa / 8);
    f.desc[`ORB_D_SC] = 7'(sa / 4);
    f.desc[`ORB_D_SA] = 9'(sa);
    f.desc[`ORB_D_AN] = 2'(sa % 4);
    f.desc[`ORB_D_SCI] = {32'h5A5A_0000, 32'(id)};
    f.desc[`ORB_D_SUITE] = sa_suite[sa_index];
    f.desc[`ORB_D_TAG_LONG] = f.tag_long;
    f.desc[`ORB_D_CONF] = conf;
    f.desc[`ORB_D_CHANGED] = changed;
    f.desc[`ORB_D_VALIDATE] = validate;
    f.desc[`ORB_D_REPLAY] = protect;
    f.desc[`ORB_D_WINDOW] = 32'(window);
    f.desc[`ORB_D_PN] = {32'd0, pn[31:0]};
    f.desc[`ORB_D_DEF_SECY] = 6'(urange(32, 63));
    case (kind)
      1: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_UNTAGGED;
      2: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_EAPOL;
      3: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_NO_TAG;
      4: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_BAD_TAG;
      5: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_NO_SCI;
      6: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_UNKNOWN_SCI;
      7: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_NOT_USING_SA;
      8: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_UNUSED_SA;
      default: f.desc[`ORB_D_OUTCOME] = `ORB_IRX_PENDING;
    endcase
    f.replay = (kind == 0);
    f.strip = (kind == 0) || (kind == 8);
    f.gcm_en = (kind == 0) && (validate != `ORB_VAL_DISABLED || changed);
    f.desc[`ORB_D_GCM_EN] = f.gcm_en;

    // Bytes on the wire: addresses, SecTAG, secure data, ICV, padding
    if (f.strip) begin
      int tag_bytes;
      tag_bytes = f.tag_long ? 16 : 8;
      len = 12 + tag_bytes + f.secure_len + 16;
      if (len < 60) len = 60;
      for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
      f.bytes[12]  = 8'h88;
      f.bytes[13]  = 8'hE5;
      f.dlast_byte = 12 + tag_bytes + f.secure_len - 1;
      for (int i = 0; i < 12; i++) f.plain.push_back(f.bytes[i]);
      for (int i = 12 + tag_bytes; i <= f.dlast_byte; i++) f.plain.push_back(f.bytes[i]);
      f.octets = f.secure_len;
      f.cand = 1'b1;
    end else begin
      len = 14 + f.secure_len;
      for (int i = 0; i < len; i++) f.bytes.push_back(8'($urandom));
      // A tagged frame passed or discarded unstripped is still a candidate
      // of the input stage, which takes its last 16 bytes as the ICV
      f.cand = (kind inside {5, 6, 7}) && len >= 12 + (f.tag_long ? 16 : 8) + 1 + 16;
      f.dlast_byte = len - 17;
    end

    // A frame with a nonzero SL that runs on past the end its SL gives
    f.too_long = f.cand && f.secure_len < 48 && ($urandom % 100) < too_long_pct;
    if (f.too_long) begin
      int extra;
      extra = urange(1, 300);
      for (int i = 0; i < extra; i++) f.bytes.push_back(8'($urandom));
    end
    if (!f.strip) begin
      f.plain  = f.bytes;
      f.octets = f.bytes.size() - 12;
    end
    return f;
  endfunction

  // Sequential reference: one frame at a time, tokens between frames
  function automatic void model_frame(Frame f);
    int sa;
    longint unsigned low, next, pn_r, pn_plus, next_new, floor;
    logic [31:0] upper;
    bit xpn, below, late, check, strict, good;
    logic [3:0] outcome;
    logic [1:0] validate;
    sa = int'(f.desc[`ORB_D_SA]);
    outcome = f.desc[`ORB_D_OUTCOME];
    // A length against SL found at the frame's end decides before the SCI
    if (f.too_long) outcome = `ORB_IRX_BAD_TAG;
    else if (f.replay) begin
      low = model_low[sa];
      next = model_next[sa];
      xpn = f.desc[`ORB_D_SUITE] >= `ORB_SUITE_XPN128;
      upper = (f.true_pn[31:0] >= low[31:0]) ? low[63:32] : low[63:32] + 1;
      pn_r = xpn ? {upper, f.true_pn[31:0]} : {32'd0, f.true_pn[31:0]};
      below = pn_r < low;
      late = f.desc[`ORB_D_REPLAY] && below;
      validate = f.desc[`ORB_D_VALIDATE];
      check = (validate != `ORB_VAL_DISABLED) || f.desc[`ORB_D_CHANGED];
      strict = (validate == `ORB_VAL_STRICT) || f.desc[`ORB_D_CHANGED];
      good = f.genuine && (pn_r == f.true_pn);
      if (late) outcome = `ORB_IRX_LATE;
      else if (!check) outcome = `ORB_IRX_UNCHECKED;
      else if (!good) outcome = strict ? `ORB_IRX_NOT_VALID : `ORB_IRX_INVALID;
      else begin
        outcome = below ? `ORB_IRX_DELAYED : `ORB_IRX_OK;
        if (!f.in_err) begin
          pn_plus = (pn_r == 64'hFFFF_FFFF_FFFF_FFFF) ? pn_r : pn_r + 1;
          next_new = (pn_plus > next) ? pn_plus : next;
          floor = (next_new > longint'(f.desc[`ORB_D_WINDOW])) ?
              next_new - longint'(f.desc[`ORB_D_WINDOW]) : 0;
          model_next[sa] = next_new;
          model_low[sa] = (floor > low) ? floor : low;
        end
      end
    end
    f.err = f.in_err || outcome inside {`ORB_IRX_LATE, `ORB_IRX_NOT_VALID, `ORB_IRX_NO_TAG,
        `ORB_IRX_BAD_TAG, `ORB_IRX_NO_SCI, `ORB_IRX_NOT_USING_SA};
    f.outcome = (f.in_err && outcome != `ORB_IRX_EAPOL) ? `ORB_IRX_IN_ERR : outcome;
  endfunction

  // Install an SA with a fresh PN or take it out of use, after the frames
  // generated so far
  function automatic void toggle_sa(int index);
    int sa;
    longint unsigned init;
    sa = sa_id[index];
    if (sa_off[index]) begin
      init = longint'(urange(1, 5000));
      if (sa_suite[index] >= `ORB_SUITE_XPN128 && ($urandom % 2))
        init = 64'h0000_0002_FFFF_FF00 + longint'(urange(0, 255));
      gen_next[sa] = init;
      place_token(1'b1, sa, init);
    end else place_inval(sa);
    sa_off[index] = !sa_off[index];
  endfunction

  // Disable and reinstall an SA on beats inside its own open frame, and
  // sometimes disable it again right after the install
  function automatic void toggle_in_frame(Frame f);
    int first;
    int last;
    int b1;
    int b2;
    int sa;
    int index;
    first = (cursor - (f.bytes.size() + 15) / 16) / NS;
    last  = (cursor - 1) / NS;
    sa = int'(f.desc[`ORB_D_SA]);
    index = -1;
    for (int i = 1; i < sa_used; i++) if (sa_id[i] == sa) index = i;
    if (index < 0 || last - first < 4) return;
    b1 = urange(first + 1, last - 3);
    b2 = urange(b1 + 1, last - 2);
    place_op_at(b1, `ORB_TOK_SA_INVAL, sa, 64'd0);
    if ($urandom % 3 == 0) begin
      sa_off[index] = 1'b1;
      return;
    end
    gen_next[sa] = longint'(urange(1, 5000));
    place_token_at(b2, 1'b1, sa, gen_next[sa]);
    if ($urandom % 2) begin
      place_op_at(urange(b2, last - 1), `ORB_TOK_SA_INVAL, sa, 64'd0);
      sa_off[index] = 1'b1;
    end
  endfunction

  // Build the whole stimulus and the expected results
  task automatic build();
    int sa;
    setup_scenario();
    cursor = 0;
    sa_off.delete();
    for (int i = 0; i < sa_used; i++) sa_off[i] = 1'b0;
    for (int i = 0; i < SA_COUNT; i++) begin
      sa_id[i] = (i * 37 + int'(seed % 11)) % NUM_RXSA;
      // Receive SA index bits 8:7 name the channel
      if (chans > 1) sa_id[i] = (i * 37 + int'(seed % 11)) % 128 + 128 * cur_chan;
      sa_suite[i] = force_xpn ? 2'(2 + urange(0, 1)) : 2'(urange(0, 3));
      if (suite_sel == "pn32") sa_suite[i] = 2'(urange(0, 1));
    end
    for (int i = 0; i < sa_used; i++) begin
      longint unsigned init;
      sa   = sa_id[i];
      init = longint'(urange(1, 1000));
      if (xpn_wrap) init = 64'h0000_0001_FFFF_FFC0 - longint'(urange(0, 64));
      if (pn_top) init = 64'hFFFF_FFFF_FFFF_FFFF - longint'(urange(40, 200));
      if (sa_suite[i] >= `ORB_SUITE_XPN128 && !xpn_wrap && ($urandom % 2))
        init = 64'h0000_0003_FFFF_FF00 + longint'(urange(0, 255));
      gen_next[sa] = init;
      all_sa.push_back(sa);
      place_token(1'b1, sa, init);
    end
    for (int n = 0; n < n_frames; n++) begin
      Frame f;
      if ($urandom % 100 < lowpn_pct) begin
        int pick;
        longint unsigned value;
        pick  = sa_id[urange(0, sa_used-1)];
        value = gen_next[pick] - longint'(urange(0, 40));
        if ($urandom % 4 == 0) value = gen_next[pick] + longint'(urange(0, 8));
        if (pn_top && value < 64'hFFFF_FFFF_0000_0000) value = 64'hFFFF_FFFF_FFFF_FFFF;
        if (value == 0) value = 1;
        place_token(1'b0, pick, value);
      end
      // Installs and disables between frames
      if (scen == "snapshot" && ($urandom % 100 < 4)) toggle_sa(urange(1, sa_used - 1));
      f = make_frame(n);
      frames.push_back(f);
      place_frame(f, urange(0, gap_max));
      if (scen == "snapshot" && f.replay && ($urandom % 100 < 30)) toggle_in_frame(f);

      // Commits of the SA on beats inside its long frame, one or two. A
      // commit right after a frame finds that frame already closed when its
      // verdict comes with the beat before the frame's last one, so the
      // long-frame scenario commits inside frames too.
      if ((scen == "lowpn_twice" || scen == "lowpn_open" ||
           (scen == "lowpn_long" && ($urandom % 100 < 40))) && f.replay &&
          ($urandom % 100 < 60)) begin
        int first;
        int last;
        int b1;
        int b2;
        first = (cursor - (f.bytes.size() + 15) / 16) / NS;
        last  = (cursor - 1) / NS;
        if (last - first >= 3) begin
          b1 = urange(first + 1, last - 2);
          b2 = urange(b1 + 1, last - 1);
          sa = int'(f.desc[`ORB_D_SA]);
          place_token_at(b1, 1'b0, sa, gen_next[sa] - longint'(urange(0, 30)));
          if (scen == "lowpn_twice" || (scen == "lowpn_open" && ($urandom % 2)))
            place_token_at(b2, 1'b0, sa, gen_next[sa] - longint'(urange(0, 30)));
        end
      end
    end

    // Installs and disables with no frame, spaced out on empty beats, some
    // right after one another
    if (scen == "snapshot") begin
      for (int k = 0; k < 16; k++) begin
        int index;
        index = urange(1, sa_used - 1);
        cursor += NS * urange(4, 40);
        toggle_sa(index);
        if ($urandom % 3 == 0) toggle_sa(index);
        else if (!sa_off[index] && ($urandom % 3 == 0)) begin
          cursor += NS * urange(0, 4);
          place_token(1'b0, sa_id[index], gen_next[sa_id[index]] + longint'(urange(0, 8)));
        end
      end
      cursor += NS * 8;
      ensure_beat(cursor / NS);
    end

    // Walk the events in order through the sequential model, and keep each
    // SA's states in order for the snapshot check
    for (int i = 0; i < sa_used; i++) begin
      snap_t first;
      first.in_use = 1'b0;
      first.next = 0;
      first.low = 0;
      if (!snap_seq.exists(sa_id[i])) snap_seq[sa_id[i]].push_back(first);
    end
    foreach (events[i]) begin
      snap_t st;
      int sa_ev;
      if (events[i].is_token) begin
        sa_ev = events[i].sa;
        if (events[i].inval) model_use[sa_ev] = 1'b0;
        else begin
          model_low[sa_ev] = events[i].pn;
          if (events[i].set_next) begin
            model_next[sa_ev] = events[i].pn;
            model_use[sa_ev]  = 1'b1;
          end
        end
      end else begin
        sa_ev = int'(frames[events[i].frame].desc[`ORB_D_SA]);
        model_frame(frames[events[i].frame]);
      end
      st.in_use = model_use.exists(sa_ev) ? model_use[sa_ev] : 1'b0;
      st.next = model_next.exists(sa_ev) ? model_next[sa_ev] : 0;
      st.low = model_low.exists(sa_ev) ? model_low[sa_ev] : 0;
      snap_seq[sa_ev].push_back(st);
      if ($test$plusargs("trace")) begin
        if (events[i].is_token)
          $display(
              "token sa %0d pn %0h set_next %0d inval %0d", events[i].sa, events[i].pn,
              events[i].set_next, events[i].inval
          );
        else begin
          Frame f;
          f = frames[events[i].frame];
          $display(
              "frame %0d sa %0d pn %0h suite %0d win %0d protect %0d val %0d e %0d c %0d genuine %0d in_err %0d len %0d long %0d out %0d -> low %0h next %0h",
              f.id, f.desc[`ORB_D_SA], f.true_pn, f.desc[`ORB_D_SUITE], f.desc[`ORB_D_WINDOW],
              f.desc[`ORB_D_REPLAY], f.desc[`ORB_D_VALIDATE], f.desc[`ORB_D_CONF],
              f.desc[`ORB_D_CHANGED], f.genuine,
              f.in_err, f.secure_len, f.tag_long, f.outcome, model_low[f.desc[`ORB_D_SA]],
              model_next[f.desc[`ORB_D_SA]]);
        end
      end
    end
  endtask

  // Attach to each beat the first segment of the channel's next beat, with
  // the dlast of the frame left open at the beat's end
  task automatic attach_next();
    bit open;
    bit open_long;
    open = 1'b0;
    open_long = 1'b0;
    foreach (beats[b]) begin
      int starts;
      starts = 0;
      for (int k = 0; k < NS; k++) begin
        if (beats[b].sop[k]) begin
          open_long = beats[b].desc[starts*DW+`ORB_D_TAG_LONG];
          starts++;
        end
      end
      open = leaves_open(beats[b], open);
      beats[b].next_valid = open;
      if (b + 1 < beats.size()) beats[b].next = beats[b+1].data[127:0];
      if (open) cov_open_end[open_long]++;
      if (open && beats[b].next_dlast) begin
        cov_next_dlast++;
        if (b + 1 < beats.size()) cov_next_dlast_open[leaves_open(beats[b+1], 1'b1)]++;
      end
    end
  endtask

  // Mark the beats that keep a segment of a frame once the segments of
  // frames finished early are consumed
  task automatic mark_live();
    bit open;
    bit consume;
    open = 1'b0;
    consume = 1'b0;
    foreach (beats[b]) begin
      beats[b].live = 1'b0;
      for (int k = 0; k < NS; k++) begin
        if (!beats[b].skip[k]) consume = 1'b0;
        if (!consume) begin
          if (beats[b].sop[k]) open = 1'b1;
          if (open) beats[b].live = 1'b1;
          if (beats[b].eop[k]) open = 1'b0;
        end
      end
      if (beats[b].fin) begin
        consume = 1'b1;
        open = 1'b0;
      end
      if (beats[b].live) expect_beats++;
    end
  endtask

  // Cycle items: beats with tokens, bubbles with or without a token
  beat_t items[$];
  task automatic make_items();
    int t = 0;
    attach_next();
    mark_live();
    foreach (beats[b]) begin
      int last;
      last = -1;
      while (t < tok_beat.size() && tok_beat[t] == b) begin
        if (last >= 0) begin
          beat_t bubble;
          bubble = empty_beat();
          bubble.valid = 1'b0;
          bubble.data = {NS{128'hDEAD}};
          bubble.chan = `ORB_CHAN_W'(cur_chan);
          bubble.tok = tok_word[last];
          items.push_back(bubble);
        end
        last = t;
        t++;
      end
      if ($urandom % 100 < bubble_pct) begin
        beat_t bubble;
        bubble = empty_beat();
        bubble.valid = 1'b0;
        bubble.chan = `ORB_CHAN_W'(cur_chan);
        if (last >= 0 && ($urandom % 2)) begin
          bubble.tok = tok_word[last];
          last = -1;
        end
        items.push_back(bubble);
      end
      if (last >= 0) beats[b].tok = tok_word[last];
      beats[b].chan = `ORB_CHAN_W'(cur_chan);
      items.push_back(beats[b]);
    end
  endtask

  // Build every channel's stimulus on its own, against its own model
  task automatic build_channels();
    for (int c = 0; c < chans; c++) begin
      cur_chan = c;
      frames.delete();
      events.delete();
      beats.delete();
      tok_beat.delete();
      tok_word.delete();
      items.delete();
      build();
      make_items();
      chan_frames[c] = frames;
      chan_items[c] = items;
    end
    frames.delete();
    items.delete();
  endtask

  // Whether a channel's beat leaves a frame open at its end
  function automatic bit leaves_open(beat_t b, bit open);
    for (int k = 0; k < NS; k++) begin
      if (b.sop[k]) open = 1'b1;
      if (b.eop[k]) open = 1'b0;
    end
    return open;
  endfunction

  // Interleave the channels per beat: round robin, at random or in runs of 1
  // to 8. A token on a bubble may move onto the next beat of another channel.
  // With a stop, one channel halts in mid-frame while the others run.
  task automatic interleave();
    int pos[4];
    bit open[4];
    int c;
    int run;
    int stopped;
    int stop_at;
    int stop_left;
    bit holding;
    beat_t held;
    c = 0;
    run = 0;
    stopped = -1;
    stop_left = 0;
    holding = 1'b0;
    stop_at = urange(0, chans - 1);
    for (int k = 0; k < 4; k++) begin
      pos[k]  = 0;
      open[k] = 1'b0;
    end
    forever begin
      int live[$];
      beat_t it;
      for (int k = 0; k < chans; k++) if (pos[k] < chan_items[k].size() && k != stopped) live.push_back(k);
      if (live.size() == 0) begin
        if (stopped < 0) break;
        stopped = -1;
        continue;
      end
      if (order == "rr") begin
        do c = (c + 1) % chans; while (!(c inside {live}));
      end else if (order == "runs") begin
        if (run == 0 || !(c inside {live})) begin
          c   = live[urange(0, live.size() - 1)];
          run = urange(1, 8);
        end
        run--;
      end else c = live[urange(0, live.size() - 1)];
      it = chan_items[c][pos[c]];
      pos[c]++;
      if (it.valid) open[c] = leaves_open(it, open[c]);

      // Carry a token of one channel on a beat of another
      if (holding) begin
        if (it.valid && it.tok == '0 && held.chan != it.chan) begin
          it.tok = held.tok;
          cov_cross_tok++;
        end else items.push_back(held);
        holding = 1'b0;
      end
      if (!it.valid && it.tok != '0 && chans > 1 && ($urandom % 2)) begin
        held = it;
        holding = 1'b1;
      end else items.push_back(it);

      // Halt a channel after a beat that leaves a frame open, whose verdict
      // does not wait for the channel's next beat
      if (stop_chan && stopped < 0 && stop_at >= 0 && c == stop_at && open[c] && it.valid &&
          !it.next_dlast && pos[c] > chan_items[c].size() / 3) begin
        stopped = c;
        stop_left = stop_len;
        stop_at = -1;
        cov_stop++;
      end else if (stopped >= 0) begin
        stop_left--;
        if (stop_left <= 0) stopped = -1;
      end
    end
    if (holding) items.push_back(held);
  endtask

  // Drive items, advancing only when the validator takes them
  int item_index;
  task automatic drive(int i);
    beat_t it;
    if (i < items.size()) it = items[i];
    else begin
      it = empty_beat();
      it.valid = 1'b0;
    end
    p_valid <= it.valid;
    p_chan <= it.chan;
    p_data <= it.data;
    p_sop <= it.valid ? it.sop : NS'($urandom);
    p_eop <= it.valid ? it.eop : NS'($urandom);
    p_empty <= it.empty;
    p_err <= it.err;
    p_dlast <= it.valid ? it.dlast : NS'($urandom);
    p_dlast_pos <= it.pos;
    p_desc <= it.desc;
    p_icv <= it.icv;
    p_tok <= it.tok;
    p_next <= it.next;
    p_next_valid <= it.valid && it.next_valid;
    p_next_dlast <= it.valid && it.next_dlast;
    p_next_dlast_pos <= it.next_pos;
    p_next_end <= it.valid && it.next_end;
    p_next_bad <= it.next_bad;
    p_next_err <= it.next_err;
    p_skip <= it.valid ? it.skip : NS'($urandom);
    p_end_bad <= it.valid ? it.end_bad : NS'($urandom);
  endtask

  // Present traffic from the first cycle after reset
  bit go = 1'b0;
  always @(posedge clk) begin
    if (!rst && adv && go) begin
      item_index <= item_index + 1;
      drive(item_index + 1);
    end
    m_ready <= ($urandom % 100) < ready_pct;
  end

  // Output monitor, per channel
  int out_frames[4];
  int out_open[4];
  int out_start[4];
  byte unsigned out_bytes[4][$];
  function automatic int total_out();
    return out_frames[0] + out_frames[1] + out_frames[2] + out_frames[3];
  endfunction
  function automatic int total_frames();
    return chan_frames[0].size() + chan_frames[1].size() + chan_frames[2].size() +
        chan_frames[3].size();
  endfunction
  always @(posedge clk) begin
    if (!rst && m_valid && m_ready) begin
      int c;
      out_beats++;
      c = int'(m_chan);
      if (chans == 1 && c != 0) fail($sformatf("output beat of channel %0d in the base mode", c));
      if (c >= chans) c = 0;
      for (int k = 0; k < NS; k++) begin
        if (m_sop[k]) begin
          if (out_open[c])
            fail($sformatf("sop with frame open, channel %0d frame %0d", c, out_frames[c]));
          out_open[c]  = 1;
          out_start[c] = k;
          out_bytes[c].delete();
        end
        if (out_open[c]) begin
          int n;
          n = m_eop[k] ? 16 - int'(m_empty[4*k+:4]) : 16;
          for (int j = 0; j < n; j++) out_bytes[c].push_back(m_data[128*k+8*j+:8]);
        end else if (m_eop[k]) fail($sformatf("eop without sop, channel %0d", c));
        if (m_eop[k] && out_open[c]) begin
          Frame f;
          out_open[c] = 0;
          if (out_frames[c] >= chan_frames[c].size())
            fail($sformatf("extra output frame on channel %0d", c));
          else begin
            f = chan_frames[c][out_frames[c]];
            if (out_start[c] != f.start_seg)
              fail($sformatf(
                   "channel %0d frame %0d starts at segment %0d, expected %0d",
                   c,
                   f.id,
                   out_start[c],
                   f.start_seg
                   ));
            if (m_err[k] != f.err)
              fail($sformatf(
                   "channel %0d frame %0d err %0b, expected %0b (outcome %0d)",
                   c,
                   f.id,
                   m_err[k],
                   f.err,
                   f.outcome
                   ));
            else if (!f.err) begin
              if (out_bytes[c].size() != f.plain.size())
                fail($sformatf(
                     "channel %0d frame %0d length %0d, expected %0d",
                     c,
                     f.id,
                     out_bytes[c].size(),
                     f.plain.size()
                     ));
              else if (out_bytes[c] != f.plain)
                fail($sformatf("channel %0d frame %0d data differs", c, f.id));
            end
          end
          out_frames[c]++;
        end
      end
    end
  end

  // Record and retirement monitors, per channel by the SA's channel bits
  int cov_policy[12];
  int rec_count[4];
  int ret_count[4];
  int ret_expect[4][$];
  function automatic int chan_of_sa(logic [`ORB_SA_W-1:0] sa);
    return (chans > 1) ? int'(sa[8:7]) : 0;
  endfunction
  function automatic int total_rec();
    return rec_count[0] + rec_count[1] + rec_count[2] + rec_count[3];
  endfunction
  always @(posedge clk) begin
    if (!rst) begin
      for (int lane = 0; lane < MS; lane++) begin
        if (rec_valid[lane]) begin
          logic [`ORB_REC_W-1:0] r;
          int c;
          r = rec[lane*`ORB_REC_W+:`ORB_REC_W];
          c = chan_of_sa(r[`ORB_REC_SA]);
          if (rec_count[c] >= chan_frames[c].size())
            fail($sformatf("extra record on channel %0d", c));
          else begin
            Frame f;
            f = chan_frames[c][rec_count[c]];
            if (r[`ORB_REC_OUTCOME] != f.outcome)
              fail($sformatf(
                   "channel %0d frame %0d outcome %0d, expected %0d (suite %0d pn %0h len %0d long %0d start %0d)",
                   c,
                   f.id,
                   r[`ORB_REC_OUTCOME],
                   f.outcome,
                   f.desc[`ORB_D_SUITE],
                   f.true_pn,
                   f.secure_len,
                   f.tag_long,
                   f.start_seg
                   ));
            if (r[`ORB_REC_SA] != f.desc[`ORB_D_SA] || r[`ORB_REC_SC] != f.desc[`ORB_D_SC] ||
                r[`ORB_REC_SECY] != (f.too_long ? f.desc[`ORB_D_DEF_SECY] : f.desc[`ORB_D_SECY]))
              fail($sformatf("channel %0d frame %0d record indices differ", c, f.id));
            if (f.replay)
              cov_policy[int'(f.desc[`ORB_D_VALIDATE])*4+int'(f.desc[`ORB_D_CONF])*2+
                         int'(f.desc[`ORB_D_CHANGED])]++;
            if (rec_conf[lane] != f.desc[`ORB_D_CONF])
              fail($sformatf("frame %0d octet counter bit %0b, expected E = %0b", f.id,
                             rec_conf[lane], f.desc[`ORB_D_CONF]));
            if (int'(r[`ORB_REC_OCTETS]) != f.octets)
              fail($sformatf(
                   "frame %0d octets %0d, expected %0d", f.id, r[`ORB_REC_OCTETS], f.octets));
          end
          rec_count[c]++;
        end
        if (ret_valid[lane]) begin
          int c;
          c = chan_of_sa(ret_sa[lane*`ORB_SA_W+:`ORB_SA_W]);
          if (ret_count[c] >= ret_expect[c].size())
            fail($sformatf("extra slot retirement on channel %0d", c));
          else if (int'(ret_sa[lane*`ORB_SA_W+:`ORB_SA_W]) != ret_expect[c][ret_count[c]])
            fail($sformatf(
                 "retirement %0d for SA %0d, expected %0d",
                 ret_count[c],
                 ret_sa[lane*`ORB_SA_W+:`ORB_SA_W],
                 ret_expect[c][ret_count[c]]
                 ));
          ret_count[c]++;
        end
      end
    end
  end

  always @(posedge clk)
    if ($test$plusargs(
            "trace"
        ) && adv && (dut.u_replay.tok_valid || dut.u_precheck.push || dut.b_tok))
      $display(
          "t=%0t tok push %0d b_tok %0d head_valid %0d sa %0d pn %0h now %0d park %0d count %0d",
          $time,
          dut.u_precheck.push,
          dut.b_tok,
          dut.tok_head_valid,
          dut.tok_head_sa,
          dut.tok_head_pn,
          dut.u_replay.tok_now,
          dut.u_replay.tok_park,
          dut.u_precheck.fifo_count
      );

  // Coverage of the replay corner cases
  int cov_park = 0;
  int cov_park_apply = 0;
  int cov_pair = 0;
  int cov_pair_update = 0;
  int cov_pre_late = 0;
  int cov_final_late = 0;
  int cov_wrap = 0;
  int cov_park_twice = 0;
  int cov_pair_wrap = 0;
  int cov_multi_park = 0;
  int cov_multi_open = 0;
  int cov_park_other = 0;
  int cov_finish = 0;
  int cov_finish_from_next = 0;
  int cov_decline = 0;
  int cov_next_bad = 0;
  int cov_end_bad = 0;
  int cov_consumed_beat = 0;
  always @(posedge clk) begin
    if (!rst && adv) begin
      if (dut.u_precheck.look_valid && dut.u_precheck.finish) begin
        cov_finish++;
        if (dut.u_precheck.look_next_dlast) cov_finish_from_next++;
      end
      if (dut.u_precheck.look_valid && dut.u_precheck.known_bad) cov_next_bad++;
      if (dut.u_precheck.look_valid && dut.u_precheck.look_next_end && !dut.u_precheck.finish)
        cov_decline++;
      if (dut.u_precheck.q_end_bad != '0) cov_end_bad++;
      if (dut.c_valid && !dut.c_live) cov_consumed_beat++;
    end
  end
  always @(posedge clk) begin
    if (!rst && adv) begin
      if ($countones(dut.u_replay.park_valid_reg) > 1) cov_multi_park++;
      if ($countones(dut.b_open_replay) > 1) cov_multi_open++;
      if (dut.u_replay.tok_park && !dut.u_replay.tok_park_here) cov_park_other++;
      if (dut.u_replay.tok_park) cov_park++;
      if (dut.u_replay.tok_park && dut.u_replay.park_valid_reg[dut.u_replay.eval_tok_chan])
        cov_park_twice++;
      if (dut.u_replay.park_apply) cov_park_apply++;
      for (int lane = 0; lane < MS; lane++) begin
        if (dut.u_replay.eval_valid[lane] && dut.u_replay.eval_replay[lane]) begin
          if (dut.u_replay.eval_late[lane]) cov_pre_late++;
          else if (dut.replay_outcome[lane*4+:4] == `ORB_IRX_LATE) cov_final_late++;
          if (dut.u_replay.eval_xpn[lane] && dut.u_replay.eval_pn[lane*64+32+:32] == 32'd2)
            cov_wrap++;
        end
      end
      if (MS > 1 && dut.u_replay.eval_valid == '1 && dut.u_replay.eval_replay == '1 &&
          dut.u_replay.eval_sa[0+:9] == dut.u_replay.eval_sa[9+:9]) begin
        cov_pair++;
        if (dut.replay_update[0]) cov_pair_update++;
        if (dut.u_replay.eval_xpn[0] &&
            dut.u_replay.eval_pn[32+:32] != dut.u_replay.eval_pn[64+32+:32])
          cov_pair_wrap++;
      end
    end
  end

  // Snapshot monitor. Read a random SA every cycle and match each answer to
  // the SA's model states in order. An SA in use must show one model state in
  // use, nextPN and lowestPN included, and an SA out of use any PN.
  bit snap_on = 1'b0;
  int snap_pos[int];
  bit snap_seen_use[int];
  int snap_reads = 0;
  int cov_snap_rise = 0;
  int cov_snap_fall = 0;
  int cov_inval_open = 0;
  int cov_inval_parked = 0;
  int snap_addr_d1 = -1;
  int snap_addr_d2 = -1;
  always @(posedge clk) begin
    if (rst || !snap_on) begin
      snap_addr_d1 <= -1;
      snap_addr_d2 <= -1;
    end else begin
      int sa;
      if (snap_addr_d2 >= 0) check_snapshot(snap_addr_d2, sa_rd_in_use, sa_rd_next_pn, sa_rd_lowest_pn);
      sa = all_sa[urange(0, all_sa.size() - 1)];
      sa_rd_addr <= `ORB_SA_W'(sa);
      snap_addr_d1 <= sa;
      snap_addr_d2 <= snap_addr_d1;
    end
  end

  function automatic void check_snapshot(int sa, bit in_use, longint unsigned next,
                                         longint unsigned low);
    int pos;
    int found;
    snap_reads++;
    pos = snap_pos.exists(sa) ? snap_pos[sa] : 0;
    found = -1;
    for (int i = pos; i < snap_seq[sa].size() && found < 0; i++)
    if (snap_seq[sa][i].in_use == in_use &&
        (!in_use || (snap_seq[sa][i].next == next && snap_seq[sa][i].low == low)))
      found = i;
    if (found < 0) begin
      fail($sformatf(
           "snapshot of SA %0d in use %0d next %0h low %0h matches no model state from %0d of %0d",
           sa, in_use, next, low, pos, snap_seq[sa].size()));
      return;
    end
    if (snap_seen_use.exists(sa) && snap_seen_use[sa] != in_use) begin
      if (in_use) cov_snap_rise++;
      else cov_snap_fall++;
    end
    snap_seen_use[sa] = in_use;
    snap_pos[sa] = found;
  endfunction

  always @(posedge clk) begin
    if (!rst && adv && dut.u_replay.inval_cancel) begin
      cov_inval_open++;
      if (dut.u_replay.park_use_set_reg[dut.u_replay.eval_tok_chan]) cov_inval_parked++;
    end
  end

  // Test sequence
  longint cycle = 0;
  longint reset_cycle = 0;
  longint first_item_cycle = -1;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) reset_cycle <= cycle + 1;
    else if (adv && first_item_cycle < 0) first_item_cycle <= cycle - reset_cycle;
  end

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("scen=%s", scen)) scen = "mixed";
    if (!$value$plusargs("frames=%d", n_frames)) n_frames = 2000;
    if (!$value$plusargs("chans=%d", chans)) chans = 1;
    if (!$value$plusargs("suite=%s", suite_sel)) suite_sel = "any";
    if (!$value$plusargs("order=%s", order)) order = "random";
    if (!$value$plusargs("stop=%d", stop_len)) stop_len = 0;
    stop_chan = stop_len > 0;
    if (chans > NUM_CHAN) chans = NUM_CHAN;
    if (chans < 1) chans = 1;
    chan_en = chans > 1;
    seed = hash_name({seed_name, "/", scen});
    void'($urandom(seed));
    $display("irx_validator: NUM_SEG=%0d MAX_SOF=%0d GCM_LAT=%0d scenario %s seed %s (%0d)", NS,
             MS, GCM_LAT, scen, seed_name, seed);
    cur_chan = 0;
    if (chans == 1) begin
      build();
      make_items();
      chan_frames[0] = frames;
      $display("built %0d frames, %0d tokens, %0d beats, %0d cycle items", frames.size(),
               tok_beat.size(), beats.size(), items.size());
    end else begin
      build_channels();
      interleave();
      $display("built %0d frames on %0d channels, %0d cycle items, order %s, stop %0d",
               total_frames(), chans, items.size(), order, stop_len);
    end
    for (int c = 0; c < chans; c++)
    foreach (chan_frames[c][i])
    if (chan_frames[c][i].gcm_en) ret_expect[c].push_back(int'(chan_frames[c][i].desc[`ORB_D_SA]));
    item_index = 0;
    m_ready = 1'b1;
    sa_rd_addr = '0;
    drive(0);
    go = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    snap_on = (scen == "snapshot");

    // Reset in mid-traffic, then replay the stimulus from its first token
    if (scen == "reset_mid") begin
      wait (item_index >= items.size() / 2);
      @(posedge clk);
      rst <= 1'b1;
      repeat (3) @(posedge clk);
      $display("cycle %0d: reset after %0d items, %0d frames out, %0d records", cycle, item_index,
               total_out(), total_rec());
      if (total_out() == 0) fail("no frame left before the reset");
      item_index <= 0;
      drive(0);
      for (int c = 0; c < 4; c++) begin
        out_frames[c] = 0;
        out_beats = 0;
        out_open[c] = 0;
        rec_count[c] = 0;
        ret_count[c] = 0;
      end
      first_item_cycle = -1;
      rst <= 1'b0;
    end
    while ((total_out() < total_frames() || (snap_on && item_index < items.size())) &&
           cycle < WATCHDOG) begin
      repeat (1000) @(posedge clk);
      $display("cycle %0d: %0d of %0d items taken, %0d frames out, %0d records, %0d errors", cycle,
               item_index, items.size(), total_out(), total_rec(), failures);
    end
    if (cycle >= WATCHDOG) fail("watchdog: traffic did not drain");
    repeat (GCM_LAT + 20) @(posedge clk);
    snap_on = 1'b0;
    @(posedge clk);
    for (int c = 0; c < chans; c++) begin
      if (rec_count[c] != chan_frames[c].size())
        fail($sformatf(
             "channel %0d: %0d records for %0d frames", c, rec_count[c], chan_frames[c].size()));
      if (ret_count[c] != ret_expect[c].size())
        fail($sformatf(
             "channel %0d: %0d retirements, expected %0d", c, ret_count[c], ret_expect[c].size()));
    end

    // Compare the replay state of every SA in use
    foreach (all_sa[i]) begin
      sa_rd_addr <= `ORB_SA_W'(all_sa[i]);
      @(posedge clk);
      @(posedge clk);
      if (sa_rd_in_use != model_use[all_sa[i]] ||
          (model_use[all_sa[i]] &&
           (sa_rd_next_pn != model_next[all_sa[i]] || sa_rd_lowest_pn != model_low[all_sa[i]])))
        fail($sformatf(
             "SA %0d state in use %0d next %0h low %0h, expected in use %0d next %0h low %0h",
             all_sa[i],
             sa_rd_in_use,
             sa_rd_next_pn,
             sa_rd_lowest_pn,
             model_use[all_sa[i]],
             model_next[all_sa[i]],
             model_low[all_sa[i]]
             ));
    end
    begin
      int counts[16];
      for (int c = 0; c < chans; c++) foreach (chan_frames[c][i]) counts[chan_frames[c][i].outcome]++;
      $display(
          "outcomes: ok %0d delayed %0d unchecked %0d late %0d invalid %0d notvalid %0d in_err %0d other %0d",
          counts[1], counts[2], counts[3], counts[4], counts[5], counts[6], counts[15],
          counts[7] + counts[8] + counts[9] + counts[10] + counts[11] + counts[12] + counts[13] + counts[14]);
    end
    $display(
        "coverage: park %0d applied %0d same-SA pairs %0d (first updated %0d) late at pre-check %0d at final %0d upper-half 2 %0d",
        cov_park, cov_park_apply, cov_pair, cov_pair_update, cov_pre_late, cov_final_late,
        cov_wrap);

    if (scen == "snapshot") begin
      $display(
          "coverage: snapshots %0d, seen going in use %0d and out of use %0d, SA_INVAL with its SA's frame open %0d (over a parked SA_VALID %0d)",
          snap_reads, cov_snap_rise, cov_snap_fall, cov_inval_open, cov_inval_parked);
      if (cov_snap_rise == 0 || cov_snap_fall == 0) fail("no snapshot saw an SA go in and out of use");
      if (cov_inval_open == 0 || cov_inval_parked == 0)
        fail("no SA_INVAL met its SA's open frame with an SA_VALID parked");
    end

    // Each directed scenario must reach the case it is named after
    if ((scen == "lowpn_long" || scen == "lowpn_open") && cov_park_apply == 0)
      fail("no token was parked and applied");
    if (scen == "same_sa_pairs" && MS > 1 && cov_pair_update == 0)
      fail("no same-SA pair ended in one beat");
    if (scen == "late_frames" && (cov_pre_late == 0 || cov_final_late == 0))
      fail("late frames not seen at both stages");
    if (scen == "xpn_wrap" && cov_wrap == 0) fail("no frame crossed the lower-half wrap");
    $display("coverage: frames with the last PN %0d", cov_top);
    if (scen == "pn_top" && cov_top == 0) fail("no frame carried the last PN");
    $display("coverage: second commit parked %0d, same-SA pairs across the wrap %0d",
             cov_park_twice, cov_pair_wrap);
    if (scen == "lowpn_twice" && cov_park_twice == 0)
      fail("no second commit during one open frame");
    if (scen == "pairs_wrap" && MS > 1 && cov_pair_wrap == 0)
      fail("no same-SA pair ended in one beat across the lower-half wrap");
    // Beats that end inside a frame, and frames whose dlast lies in the next
    // beat's first segment
    $display(
        "coverage: beats ending in a frame without and with an SCI %0d %0d, with the frame's dlast in the next beat %0d (%0d and %0d with that beat closed and open at its end)",
        cov_open_end[0], cov_open_end[1], cov_next_dlast, cov_next_dlast_open[0],
        cov_next_dlast_open[1]);
    if (scen == "mixed" && (cov_open_end[0] == 0 || cov_open_end[1] == 0))
      fail("no beat ended inside a frame with and without an SCI");
    if (scen == "mixed" && (cov_next_dlast_open[0] == 0 || cov_next_dlast_open[1] == 0))
      fail("no frame had its dlast in the next beat's first segment with that beat closed and open");
    if (chans > 1) begin
      $display(
          "coverage: parks of two or more channels %0d, open frames of two or more channels %0d, tokens parked behind another channel's beat %0d, tokens moved onto another channel's beat %0d, stops %0d",
          cov_multi_park, cov_multi_open, cov_park_other, cov_cross_tok, cov_stop);
      if (cov_multi_open == 0) fail("no two channels had frames open at the final stage at once");
      if ((scen == "lowpn_open" || scen == "lowpn_twice") && cov_multi_park == 0)
        fail("no two channels had a parked token at once");
      if (stop_chan && cov_stop == 0) fail("no channel stopped in mid-frame");
    end
    if (scen == "reset_mid") begin
      $display("first item taken %0d cycles after reset", first_item_cycle);
      if (first_item_cycle < 0 || first_item_cycle > 2) fail("first item not taken right after reset");
    end
    if (scen == "policies" || scen == "mixed")
      for (int v = 0; v < 3; v++)
      for (int ec = 0; ec < 4; ec++)
      if (cov_policy[v*4+ec] == 0)
        fail($sformatf("no checked record for validateFrames %0d E %0d C %0d", v, ec / 2, ec % 2));

    // Frames finished with the beat at their output's end, and beats left
    // with no segment of a frame
    begin
      int fin_out[16];
      int n_fin;
      int n_decl;
      int n_decl_unknown;
      int n_decl_long;
      n_fin = 0;
      n_decl_long = 0;
      n_decl = 0;
      n_decl_unknown = 0;
      for (int c = 0; c < chans; c++)
      foreach (chan_frames[c][i]) begin
        if (chan_frames[c][i].finished) begin
          n_fin++;
          fin_out[chan_frames[c][i].outcome]++;
        end
        if (chan_frames[c][i].declined) begin
          n_decl++;
          if (chan_frames[c][i].outcome == `ORB_IRX_UNKNOWN_SCI) n_decl_unknown++;
          if (chan_frames[c][i].too_long) n_decl_long++;
        end
      end
      $display("output beats %0d, expected %0d", out_beats, expect_beats);
      if (out_beats != expect_beats)
        fail($sformatf("%0d output beats, expected %0d", out_beats, expect_beats));
      $display(
          "coverage: finished early %0d (ok %0d delayed %0d late %0d invalid %0d notvalid %0d unchecked %0d in_err %0d bad_tag %0d), from the next segment %0d, declined %0d (unknown SCI %0d), consumed over two beats or more %0d",
          n_fin, fin_out[1], fin_out[2], fin_out[4], fin_out[5], fin_out[6], fin_out[3],
          fin_out[15], fin_out[11], cov_fin_next, n_decl, n_decl_unknown, cov_skip_multi);
      $display(
          "coverage: finished at the pre-check %0d (from the next segment %0d), found too long %0d, declined %0d, ends too long %0d, beats wholly consumed %0d",
          cov_finish, cov_finish_from_next, cov_next_bad, cov_decline, cov_end_bad,
          cov_consumed_beat);
      if (scen == "mixed" && (cov_finish == 0 || cov_finish_from_next == 0))
        fail("no frame finished early, from the beat and from the next segment");
      if (scen == "finish") begin
        if (fin_out[1] + fin_out[2] == 0) fail("no frame finished early with a good ICV");
        if (fin_out[5] == 0 || fin_out[6] == 0)
          fail("no frame finished early with a bad ICV under Check and under Strict");
        if (fin_out[4] == 0) fail("no frame finished early below lowestPN");
        if (fin_out[15] == 0) fail("no frame finished early with an input error");
        if (n_decl_long == 0 || cov_next_bad == 0) fail("no frame found too long at the pre-check and left unstripped");
        if (cov_end_bad == 0) fail("no frame found too long at its end");
        if (n_decl_unknown == 0 || cov_decline == 0) fail("no candidate with an unknown SCI declined");
        if (cov_skip_multi == 0) fail("no frame consumed over two beats or more");
        if (cov_consumed_beat == 0) fail("no beat wholly consumed");
      end
    end
    if (failures == 0) $display("PASS irx_validator %s %s", scen, seed_name);
    else $display("FAIL irx_validator %s %s: %0d errors", scen, seed_name, failures);
    $finish;
  end

endmodule
