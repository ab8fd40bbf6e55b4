// Ingress parser testbench, channelized mode

`include "orb_macsec_defs.vh"

module tb_irx_parser_chan;
  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;

  localparam int NUM_CHAN = NUM_RXSC / 32;
  localparam int NUM_SA = 4 * NUM_RXSC;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int DESC_W = `ORB_DESC_W;
  localparam int SA_W = `ORB_SA_W;
  localparam int STALL_LIMIT = 5000;

  bit clk;
  bit rst = 1'b1;
  // The parser registers its own copies of the hold enable from adv_next
  bit adv_next;
  bit adv;
  bit adv_prev;
  always #5 clk = ~clk;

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
  logic [TOK_W-1:0] i_tok;
  logic [`ORB_CHAN_W-1:0] i_chan;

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
      .chan_en         (1'b1),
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
      .p_desc          (p_desc),
      .p_icv           (p_icv),
      .p_tok           (p_tok),
      .p_chan          (p_chan),
      .tok_ack_valid   (tok_ack_valid),
      .tok_ack_src     (tok_ack_src),
      .sel_valid       (sel_valid),
      .sel_sa          (sel_sa)
  );

  // Scenario knobs, chosen by seed name
  string seed_name;
  string schedule = "random";
  int beats_wanted = 30000;
  int pct_stall = 15;
  int pct_bubble = 8;
  int pct_tok = 6;
  int max_len = 600;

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

  int errors = 0;
  int cycle = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL");
      $fatal(1, "too many errors");
    end
  endfunction

  // Reference tables, indexed as software writes them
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

  // Case counters
  int n_frames = 0;
  int n_hit = 0;
  int n_twin = 0;
  int n_sc_outside = 0;
  int n_def_outside = 0;
  int n_implicit = 0;
  int n_port[4] = '{default: 0};
  int n_passed_open = 0;
  int n_stopped_open = 0;
  int n_kept_later = 0;
  int n_next_dlast = 0;
  int n_switches = 0;
  int chan_beats[4] = '{default: 0};
  int outcome_count[16];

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

  class frame_t;
    int id;
    int chan;
    byte unsigned bytes[$];
    bit err;
    bit len_bad;
    int dlast_off;
    bit [127:0] icv;
    bit keep;
    logic [DESC_W-1:0] desc;
    logic [DESC_W-1:0] mask;
  endclass

  function automatic byte unsigned at(frame_t f, int i);
    return (i < f.bytes.size()) ? f.bytes[i] : 8'h00;
  endfunction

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
    logic [DESC_W-1:0] d = '0;
    logic [DESC_W-1:0] mk = '0;

    if (tci[5])
      sci = {
        at(f, 20), at(f, 21), at(f, 22), at(f, 23), at(f, 24), at(f, 25), at(f, 26), at(f, 27)
      };
    else if (tci[6]) sci = {at(f, 6), at(f, 7), at(f, 8), at(f, 9), at(f, 10), at(f, 11), 16'h0001};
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
        end else if (m_validate[secy] == `ORB_VAL_STRICT || tci[2]) outcome = `ORB_IRX_NOT_USING_SA;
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
    if (is_tagged) begin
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
    n_frames++;
  endfunction

  // SCIs that every channel's part holds at the same place
  bit [63:0] sci_pool[32];

  function automatic void put_bytes(frame_t f, int from, bit [63:0] value, int count);
    for (int i = 0; i < count; i++) f.bytes[from+i] = value[8*(count-1-i)+:8];
  endfunction

  int next_id = 0;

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
  } seg_t;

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
      seg_q[c].push_back(e);
    end
  endfunction

  function automatic void refill(int c);
    while (seg_q[c].size() < 3 * NUM_SEG) begin
      queue_frame(make_frame(c));
      if (chance(15)) queue_idle(c, rnd(1, NUM_SEG));
    end
  endfunction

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
  endclass

  beat_t expect_q[$];
  bit open_keep[4] = '{default: 0};
  bit open_frame[4] = '{default: 0};
  int open_since[4] = '{default: 0};
  int beats_driven = 0;
  int acks_expected = 0;
  int acks_seen = 0;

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

  // Tokens
  logic [TOK_W-1:0] tok_q[$];

  function automatic logic [TOK_W-1:0] make_token(bit [3:0] op, int index, int chan,
                                                  logic [`ORB_TOK_DATA_W-1:0] data);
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
        return make_token(`ORB_TOK_PORT, index, index, port_data());
      end
      2: begin
        index = rnd(0, NUM_SECY - 1);
        return make_token(`ORB_TOK_SECY, index, index / 16, random_policy());
      end
      3, 4: begin
        index = rnd(0, NUM_RXSC - 1);
        return make_token(`ORB_TOK_RXSC, index, index / 32, rxsc_data(index % 32));
      end
      5: begin
        index = rnd(0, NUM_RXSC - 1);
        return make_token(`ORB_TOK_RXSC_OFF, index, index / 32, '0);
      end
      6, 7: begin
        index = rnd(0, NUM_SA - 1);
        return make_token(`ORB_TOK_SA_VALID, index, index / 128, {$urandom, $urandom});
      end
      8: begin
        index = rnd(0, NUM_SA - 1);
        return make_token(`ORB_TOK_SA_INVAL, index, index / 128, '0);
      end
      default: return make_token(`ORB_TOK_NOP, 0, rnd(0, NUM_CHAN - 1), '0);
    endcase
  endfunction

  // Program every part with the same SCIs at the same places
  function automatic void queue_setup();
    for (int j = 0; j < 32; j++) begin
      sci_pool[j] = {$urandom, $urandom};
      if (j % 3 == 0) sci_pool[j][15:0] = 16'h0001;
    end
    for (int c = 0; c < NUM_CHAN; c++)
    tok_q.push_back(make_token(`ORB_TOK_PORT, c, c, port_data()));
    for (int i = 0; i < NUM_SECY; i++)
    tok_q.push_back(make_token(`ORB_TOK_SECY, i, i / 16, random_policy()));
    for (int i = 0; i < NUM_RXSC; i++)
    tok_q.push_back(make_token(`ORB_TOK_RXSC, i, i / 32, rxsc_data(i % 32)));
    for (int i = 0; i < NUM_SA; i++)
    if (chance(75))
      tok_q.push_back(make_token(`ORB_TOK_SA_VALID, i, i / 128, {$urandom, $urandom}));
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
        if (e.sop) begin
          frame_t f = sop_q[c].pop_front();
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

      // Attach the next segment of the frame left open
      b.next = seg_q[c][0].data;
      b.next_valid = open_frame[c];
      b.next_dlast = open_frame[c] && seg_q[c][0].dlast && open_keep[c];
      b.next_pos = seg_q[c][0].dlast_pos;
      if (b.next_dlast) n_next_dlast++;
    end
    i_valid <= valid;
    i_chan <= 2'(c);
    i_tok <= t;
    i_data <= data;
    i_next <= valid ? seg_q[c][0].data : '0;
    i_next_valid <= valid && open_frame[c];
    i_next_dlast <= valid && open_frame[c] && seg_q[c][0].dlast;
    i_next_dlast_pos <= seg_q[c][0].dlast_pos;
    i_sop <= sop;
    i_eop <= eop;
    i_empty <= empty;
    i_err <= err;
    i_dlast <= dlast;
    i_dlast_pos <= dlast_pos;
    i_icv <= icv;
    i_len_bad <= len_bad;
    if (valid || t[`ORB_T_VALID]) expect_q.push_back(b);
  endtask

  bit driving = 0;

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
  int last_progress = 0;
  int last_report = 0;

  always @(posedge clk) begin
    if (!rst) begin
      bit fresh;
      fresh = adv_prev;
      if (tok_ack_valid) begin
        acks_seen++;
        if (!fresh || !p_tok[`ORB_T_VALID] || !p_tok[`ORB_T_ACK] || tok_ack_src != p_tok[`ORB_T_SRC])
          fail("acknowledgement without its token on p_tok");
      end else if (fresh && p_tok[`ORB_T_VALID] && p_tok[`ORB_T_ACK])
        fail("token with ACK passed without an acknowledgement");
      for (int s = 0; s < MAX_SOF; s++) begin
        bit want;
        want = fresh && p_valid && $countones(p_sop) > s && p_desc[DESC_W*s+`ORB_D_GCM_EN];
        if (sel_valid[s] != want)
          fail($sformatf("sel_valid[%0d] is %0d, expected %0d", s, sel_valid[s], want));
        if (want && sel_sa[SA_W*s+:SA_W] != p_desc[DESC_W*s+28+:SA_W])
          fail("sel_sa differs from the descriptor SA");
      end

      if (adv && (p_valid || p_tok[`ORB_T_VALID])) begin
        beat_t b;
        if (expect_q.size() == 0) fail("output with none expected");
        else begin
          b = expect_q.pop_front();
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
    if (b.next_dlast && p_next_dlast_pos !== b.next_pos) fail("next dlast position differs");
    for (int k = 0; k < NUM_SEG; k++) begin
      if (p_data[128*k+:128] !== b.data[128*k+:128])
        fail($sformatf("channel %0d segment %0d data differs", b.chan, k));
      if (b.eop[k] && p_empty[4*k+:4] !== b.empty[4*k+:4]) fail("empty differs");
      if (b.dlast[k] && p_dlast_pos[4*k+:4] !== b.dlast_pos[4*k+:4]) fail("dlast_pos differs");
    end
    for (int s = 0; s < MAX_SOF; s++) begin
      if (s < $countones(b.dlast) && p_icv[128*s+:128] !== b.icv[128*s+:128])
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
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "chan_random";
    void'($urandom(hash_name(seed_name)));
    if (seed_name.substr(0, 4) == "chan_") schedule = seed_name.substr(5, seed_name.len() - 1);
    if (schedule == "long") begin
      schedule = "random";
      max_len = 2000;
      beats_wanted = 20000;
    end
    $display("tb_irx_parser_chan NUM_SEG=%0d MAX_SOF=%0d NUM_CHAN=%0d seed %s, %s order", NUM_SEG,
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
    while (expect_q.size() != 0 && cycle - last_progress < STALL_LIMIT) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expect_q.size() != 0) fail($sformatf("%0d beats never left", expect_q.size()));
    if (acks_seen != acks_expected)
      fail($sformatf("%0d acknowledgements, expected %0d", acks_seen, acks_expected));

    $display("%0d beats, %0d starts checked, beats per channel %0d %0d %0d %0d, %0d switches",
             beats_out, starts_checked, chan_beats[0], chan_beats[1], chan_beats[2], chan_beats[3],
             n_switches);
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
      $fatal(1, "tb_irx_parser_chan failed");
    end
  end

endmodule
