// Egress direction smoke testbench

`include "orb_macsec_defs.vh"
`include "orb_openssl_dpi.svh"

module tb_etx_top;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RULE = 64;

  localparam int DW = 128 * NUM_SEG;
  localparam int NUM_SA = 4 * NUM_SECY;
  localparam int NUM_USED = 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_busy = 1'b1;
  logic s_valid;
  logic s_ready;
  logic [DW-1:0] s_data;
  logic [NUM_SEG-1:0] s_sop;
  logic [NUM_SEG-1:0] s_eop;
  logic [4*NUM_SEG-1:0] s_empty;
  logic [NUM_SEG-1:0] s_err;
  logic m_valid;
  logic m_ready;
  logic [DW-1:0] m_data;
  logic [NUM_SEG-1:0] m_sop;
  logic [NUM_SEG-1:0] m_eop;
  logic [4*NUM_SEG-1:0] m_empty;
  logic [NUM_SEG-1:0] m_err;
  logic tok_valid;
  wire [(NUM_SEG > 2 ? 4 : 1)-1:0] tok_credit;
  wire tok_ready = tok_credit[0];
  logic [`ORB_TOK_W-1:0] tok;
  logic tok_ack_valid;
  logic tok_ack_src;
  logic [MAX_SOF-1:0] sel_valid;
  logic [MAX_SOF*9-1:0] sel_sa;
  logic [MAX_SOF-1:0] ret_valid;
  logic [MAX_SOF*9-1:0] ret_sa;
  logic [MAX_SOF-1:0] key_rd_en;
  logic [MAX_SOF*9-1:0] key_rd_addr;
  logic [MAX_SOF*`ORB_KEY_W-1:0] key_rd_data;
  logic [MAX_SOF-1:0] hpw_rd_en;
  logic [MAX_SOF*9-1:0] hpw_rd_addr;
  logic [MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data;
  logic [MAX_SOF-1:0] rec_valid;
  logic [MAX_SOF*`ORB_REC_W-1:0] rec;
  logic [MAX_SOF-1:0] drop_valid;
  logic [MAX_SOF*`ORB_REC_W-1:0] drop_rec;
  logic [8:0] sa_rd_addr = '0;
  logic sa_rd_in_use;
  logic [63:0] sa_rd_next_pn;
  logic sa_rd_exhausted;
  logic cut_evt;
  logic [MAX_SOF-1:0] pn_evt_thr;
  logic [MAX_SOF-1:0] pn_evt_exh;
  logic [MAX_SOF*9-1:0] pn_evt_sa;

  orb_etx #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY),
      .NUM_RULE(NUM_RULE),
      .NUM_CHAN(NUM_SEG > 2 ? 4 : 1)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .init_busy    (init_busy),
      .chan_en      (1'b0),
      .s_etx_chan   (2'd0),
      .m_etx_chan   (),
      .tok_ack_chan (),
      .s_etx_valid  (s_valid),
      .s_etx_ready  (s_ready),
      .s_etx_data   (s_data),
      .s_etx_sop    (s_sop),
      .s_etx_eop    (s_eop),
      .s_etx_empty  (s_empty),
      .s_etx_err    (s_err),
      .m_etx_valid  (m_valid),
      .m_etx_ready  (m_ready),
      .m_etx_data   (m_data),
      .m_etx_sop    (m_sop),
      .m_etx_eop    (m_eop),
      .m_etx_empty  (m_empty),
      .m_etx_err    (m_err),
      .tok_valid    (tok_valid),
      .tok_ready    (tok_credit),
      .tok          (tok),
      .tok_ack_valid(tok_ack_valid),
      .tok_ack_src  (tok_ack_src),
      .sel_valid    (sel_valid),
      .sel_sa       (sel_sa),
      .ret_valid    (ret_valid),
      .ret_sa       (ret_sa),
      .key_rd_en    (key_rd_en),
      .key_rd_addr  (key_rd_addr),
      .key_rd_data  (key_rd_data),
      .hpw_rd_en    (hpw_rd_en),
      .hpw_rd_addr  (hpw_rd_addr),
      .hpw_rd_data  (hpw_rd_data),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .drop_valid   (drop_valid),
      .drop_rec     (drop_rec),
      .sa_rd_addr   (sa_rd_addr),
      .sa_rd_in_use (sa_rd_in_use),
      .sa_rd_next_pn(sa_rd_next_pn),
      .sa_rd_exhausted(sa_rd_exhausted),
      .cfg_pn_thr32 (32'hFFFF_FFFF),
      .cfg_pn_thr64 (64'hFFFF_FFFF_FFFF_FFFF),
      .pn_evt_thr   (pn_evt_thr),
      .pn_evt_exh   (pn_evt_exh),
      .pn_evt_sa    (pn_evt_sa),
      .cut_evt      (cut_evt)
  );

  always #5 clk = ~clk;

  // Configuration of the SecYs in use
  bit                  m_sci_on [NUM_USED];
  bit                  m_es     [NUM_USED];
  bit                  m_scb    [NUM_USED];
  bit                  m_conf   [NUM_USED];
  bit [           1:0] m_offset [NUM_USED];
  bit [           1:0] m_suite  [NUM_USED];
  bit [          63:0] m_sci    [NUM_USED];
  bit [           1:0] m_an     [NUM_USED];
  bit [          63:0] m_next_pn[NUM_USED];
  bit [         255:0] m_key    [NUM_USED];
  bit [          95:0] m_salt   [NUM_USED];
  bit [          31:0] m_ssci   [NUM_USED];
  bit [`ORB_KEY_W-1:0] key_mem  [  NUM_SA];
  bit [`ORB_HPW_W-1:0] hpw_mem  [  NUM_SA];
  bit [          47:0] da_pool  [       7];
  bit [  `ORB_TOK_W-1:0] secy_tok [NUM_USED];
  bit [  `ORB_TOK_W-1:0] rule_tok [       6];

  typedef byte unsigned bytes_t[];
  bytes_t expect_q[$];
  bit expect_err_q[$];
  // Byte left undefined by a cut (-1 for none), and whether the ICV depends on it
  int expect_skip_q[$];
  bit expect_skip_icv_q[$];
  string seed_name;
  bit debug;
  bit runts;
  int sat_len = -1;
  longint seg_used = 0;
  longint last_out_cycle = -1;
  bit cuts;
  bit idle_tokens;
  bit hold_ready = 1'b0;
  int cut_count = 0;
  int cut_frames_out = 0;
  int cut_events = 0;
  int acks = 0;
  int last_ack_src;
  longint last_ack_cycle = -1;
  longint accept_cycle;
  int errors = 0;
  int frames_out = 0;
  int secured = 0;
  int dropped = 0;
  int passed = 0;
  int records = 0;
  int drop_records = 0;
  int sel_count = 0;
  int ret_count = 0;
  longint cycle = 0;
  longint watchdog_cycles = 1000000;
  longint first_in_cycle = -1;
  longint first_out_cycle = -1;

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
    return h;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // GF(2^128) product in the GCM bit order
  function automatic bit [127:0] gf_mul(bit [127:0] x, bit [127:0] y);
    bit [127:0] z = '0;
    bit [127:0] v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? ((v >> 1) ^ {8'hE1, 120'd0}) : (v >> 1);
    end
    return z;
  endfunction

  // Key and H-power memories, read data one cycle after the enable
  always @(posedge clk) begin
    for (int s = 0; s < MAX_SOF; s++) begin
      key_rd_data[s*`ORB_KEY_W+:`ORB_KEY_W] <= key_rd_en[s] ? key_mem[key_rd_addr[9*s+:9]] : 'x;
      hpw_rd_data[s*`ORB_HPW_W+:`ORB_HPW_W] <= hpw_rd_en[s] ? hpw_mem[hpw_rd_addr[9*s+:9]] : 'x;
    end
  end

  // Drive at the falling edge, where ready already holds its value for the next rising edge
  task automatic send_token(bit [`ORB_TOK_W-1:0] t);
    @(negedge clk);
    tok = t;
    tok_valid = 1'b1;
    #1;
    while (!tok_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    accept_cycle = cycle;
    @(negedge clk);
    tok_valid = 1'b0;
  endtask

  task automatic send_beat(bit [DW-1:0] data, bit [NUM_SEG-1:0] sop, bit [NUM_SEG-1:0] eop,
                           bit [4*NUM_SEG-1:0] empty, bit [NUM_SEG-1:0] err);
    @(negedge clk);
    s_valid = 1'b1;
    s_data  = data;
    s_sop   = sop;
    s_eop   = eop;
    s_empty = empty;
    s_err   = err;
    #1;
    while (!s_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    if (first_in_cycle < 0) first_in_cycle = cycle;
    // Under saturation the next beat follows at once
    if (sat_len < 0) begin
      @(negedge clk);
      s_valid = 1'b0;
    end
  endtask

  // Program the port, four SecYs and their SAs, and the rules
  task automatic configure();
    bit [`ORB_TOK_W-1:0] t;
    bit [127:0] h;
    bit [127:0] p;
    bit [127:0] hb;
    int sa;
    for (int i = 0; i < 7; i++) da_pool[i] = {16'h0200, $urandom};
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_PORT;
    t[16+:2] = `ORB_ACT_PROTECT;
    t[18+:6] = 6'd0;
    send_token(t);
    for (int y = 0; y < NUM_USED; y++) begin
      m_sci_on[y] = 1'($urandom);
      m_es[y] = 1'($urandom);
      m_scb[y] = 1'($urandom);
      m_conf[y] = ($urandom % 4) != 0;
      m_offset[y] = 2'($urandom % 3);
      m_suite[y] = 2'(y);
      m_sci[y] = {$urandom, $urandom};
      m_an[y] = 2'($urandom);
      m_next_pn[y] = (m_suite[y][1] && $urandom % 2) ? {32'h0000_0003, 32'hFFFF_FF00} : 64'($urandom % 5000 + 1);
      m_key[y] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (!m_suite[y][0]) m_key[y][127:0] = '0;
      m_salt[y] = {$urandom, $urandom, $urandom};
      m_ssci[y] = $urandom;
      sa = 4 * y + int'(m_an[y]);
      key_mem[sa] = '0;
      key_mem[sa][`ORB_K_KEY] = m_key[y];
      key_mem[sa][`ORB_K_SALT] = m_salt[y];
      key_mem[sa][`ORB_K_SSCI] = m_ssci[y];
      key_mem[sa][`ORB_K_K256] = m_suite[y][0];
      void'(orb_dpi_aes_block(m_suite[y][0] ? 256 : 128, m_key[y], 128'd0, hb));
      h = hb;
      p = h;
      for (int i = 0; i < `ORB_HPOW_N; i++) begin
        hpw_mem[sa][128*i+:128] = p;
        p = gf_mul(p, h);
      end
      t = '0;
      t[`ORB_T_VALID] = 1'b1;
      t[`ORB_T_OP] = `ORB_TOK_SECY;
      t[`ORB_T_INDEX] = 9'(y);
      t[16+`ORB_P_PROTECT] = 1'b1;
      t[16+`ORB_P_INCLUDE_SCI] = m_sci_on[y];
      t[16+`ORB_P_USE_ES] = m_es[y];
      t[16+`ORB_P_USE_SCB] = m_scb[y];
      t[16+`ORB_P_CONF] = m_conf[y];
      t[16+8+:2] = m_offset[y];
      t[16+10+:2] = m_suite[y];
      t[16+44+:64] = m_sci[y];
      secy_tok[y] = t;
      send_token(t);
      t = '0;
      t[`ORB_T_VALID] = 1'b1;
      t[`ORB_T_OP] = `ORB_TOK_TXSC_AN;
      t[`ORB_T_INDEX] = 9'(y);
      t[16+:2] = m_an[y];
      send_token(t);
      t = '0;
      t[`ORB_T_VALID] = 1'b1;
      t[`ORB_T_OP] = `ORB_TOK_SA_VALID;
      t[`ORB_T_INDEX] = 9'(sa);
      t[16+:64] = m_next_pn[y];
      send_token(t);
      $display("etx top: SecY %0d suite %0d SCI %0d conf %0d offset %0d AN %0d first PN %h", y,
               m_suite[y], m_sci_on[y], m_conf[y], m_offset[y], m_an[y], m_next_pn[y]);
    end
    // Rules: DA pool entry y protects on SecY y, 4 bypasses, 5 drops
    for (int r = 0; r < 6; r++) begin
      bit [`ORB_RULE_REC_W-1:0] rule = '0;
      rule[`ORB_R_VALID] = 1'b1;
      rule[`ORB_R_ACTION] = r < 4 ? `ORB_ACT_PROTECT : (r == 4 ? `ORB_ACT_BYPASS : `ORB_ACT_DROP);
      rule[`ORB_R_SECY] = 6'(r < 4 ? r : 0);
      rule[`ORB_R_DA] = da_pool[r];
      rule[`ORB_R_DA_MASK] = {48{1'b1}};
      t = '0;
      t[`ORB_T_VALID] = 1'b1;
      t[`ORB_T_OP] = `ORB_TOK_RULE;
      t[`ORB_T_INDEX] = 9'(r);
      t[16+:`ORB_RULE_REC_W] = rule;
      rule_tok[r] = t;
      send_token(t);
    end
  endtask

  // Expected secured frame from OpenSSL
  function automatic bytes_t secure(byte unsigned plain[], int y);
    byte unsigned out[];
    int tlen = m_sci_on[y] ? 16 : 8;
    int slen = plain.size() - 12;
    int ofs = m_offset[y] == 1 ? 30 : (m_offset[y] == 2 ? 50 : 0);
    int a_end;
    bit [63:0] pn = m_next_pn[y];
    bit [95:0] iv;
    byte unsigned tag[16];
    m_next_pn[y] = pn + 1;
    tag[0] = 8'h88;
    tag[1] = 8'hE5;
    tag[2] = {
      1'b0,
      m_es[y] && !m_sci_on[y],
      m_sci_on[y],
      m_scb[y] && !m_sci_on[y],
      m_conf[y],
      m_conf[y],
      m_an[y]
    };
    tag[3] = slen < 48 ? 8'(slen) : 8'd0;
    for (int i = 0; i < 4; i++) tag[4+i] = pn[31-8*i-:8];
    for (int i = 0; i < 8; i++) tag[8+i] = m_sci[y][63-8*i-:8];
    out = new[plain.size() + tlen + 16];
    for (int i = 0; i < 12; i++) out[i] = plain[i];
    for (int i = 0; i < tlen; i++) out[12+i] = tag[i];
    for (int i = 12; i < plain.size(); i++) out[tlen+i] = plain[i];
    // A runs to the offset with confidentiality, else over everything
    a_end = m_conf[y] ? 12 + tlen + ofs : plain.size() + tlen;
    if (a_end > plain.size() + tlen) a_end = plain.size() + tlen;
    orb_dpi_reset();
    for (int i = 0; i < a_end; i++) orb_dpi_push_aad(out[i]);
    for (int i = a_end; i < plain.size() + tlen; i++) orb_dpi_push_text(out[i]);
    if (m_suite[y][1]) iv = {m_ssci[y], pn} ^ m_salt[y];
    else iv = {m_sci[y], pn[31:0]};
    void'(orb_dpi_gcm(1, m_suite[y][0] ? 256 : 128, m_key[y], iv, 128'd0));
    for (int i = a_end; i < plain.size() + tlen; i++) out[i] = 8'(orb_dpi_out(i - a_end));
    for (int i = 0; i < 16; i++) out[plain.size()+tlen+i] = 8'(orb_dpi_tag(i));
    return out;
  endfunction

  // Frame source
  typedef struct {
    int len;
    bit err;
    int beat_gap;
  } plan_t;

  task automatic send_frames(int count, int force_y = -1);
    byte unsigned plain[];
    byte unsigned whole[];
    int keep;
    bit cut_now;
    int seg = 0;
    int starts = 0;
    int ends = 0;
    int len;
    int y;
    int kind;
    bit err;
    bit [DW-1:0] b_data = '0;
    bit [NUM_SEG-1:0] b_sop = '0;
    bit [NUM_SEG-1:0] b_eop = '0;
    bit [4*NUM_SEG-1:0] b_empty = '0;
    bit [NUM_SEG-1:0] b_err = '0;
    for (int n = 0; n < count; n++) begin
      kind = $urandom % 10;
      len  = ($urandom % 6 == 0) ? int'($urandom % 46 + 14) : int'($urandom % 260 + 60);
      if ($urandom % 40 == 0) len = 1518;
      if (runts) len = int'($urandom % 35) + 14;
      if (sat_len > 0) len = sat_len;
      else if (sat_len == 0) len = ($urandom % 20 == 0) ? 9216 : int'($urandom % 1455) + 64;
      plain = new[len];
      foreach (plain[i]) plain[i] = 8'($urandom);
      y = $urandom % 7;
      if (force_y >= 0) begin
        y = force_y;
        kind = 1;
      end
      if (sat_len >= 0) begin
        y = $urandom % 4;
        kind = 1;
      end
      for (int i = 0; i < 6; i++) plain[i] = da_pool[y][47-8*i-:8];
      err = sat_len < 0 && ($urandom % 20) == 0;
      if (kind == 0) begin
        plain[12] = 8'h88;
        plain[13] = 8'h8E;
      end else if (plain[12] == 8'h88 && plain[13] == 8'h8E) begin
        plain[13] = 8'h00;
      end
      // A cut frame is sent up to a segment boundary and ends with one undefined byte
      keep = (len + 15) / 16;
      cut_now = 1'b0;
      if (cuts && keep >= 2 && n < count - 1 && $urandom % 6 == 0) begin
        keep = 1 + int'($urandom % (keep - 1));
        cut_now = 1'b1;
        cut_count++;
        whole = new[16 * keep + 1];
        foreach (whole[i]) whole[i] = i < 16 * keep ? plain[i] : 8'h00;
        err = 1'b1;
      end else begin
        whole = plain;
      end
      if (kind == 0 || y == 4) begin
        expect_q.push_back(whole);
        expect_err_q.push_back(err);
        expect_skip_q.push_back(cut_now ? 16 * keep : -1);
        expect_skip_icv_q.push_back(1'b0);
        passed++;
      end else if (y == 5) begin
        dropped++;
      end else begin
        expect_q.push_back(secure(whole, y < 4 ? y : 0));
        expect_err_q.push_back(err);
        expect_skip_q.push_back(cut_now ? 16 * keep + (m_sci_on[y<4?y:0] ? 16 : 8) : -1);
        expect_skip_icv_q.push_back(cut_now);
        secured++;
      end
      if (debug) $display("in %0d len %0d da %0d kind %0d keep %0d", n, len, y, kind, keep);
      // Put the frame on the bus, a beat at a time
      for (int k = 0; k < keep; k++) begin
        if (seg == NUM_SEG) begin
          send_beat(b_data, b_sop, b_eop, b_empty, b_err);
          b_sop = '0;
          b_eop = '0;
          b_err = '0;
          b_empty = '0;
          seg = 0;
          if (sat_len < 0 && $urandom % 4 == 0) repeat ($urandom % 3) @(posedge clk);
        end
        for (int i = 0; i < 16; i++)
        b_data[128*seg+8*i+:8] = (16 * k + i < len) ? plain[16*k+i] : 8'h00;
        b_sop[seg] = k == 0;
        if (k == (len + 15) / 16 - 1) begin
          b_eop[seg] = 1'b1;
          b_empty[4*seg+:4] = 4'(16 * ((len + 15) / 16) - len);
          b_err[seg] = err;
        end
        seg++;
      end
    end
    if (seg != 0) send_beat(b_data, b_sop, b_eop, b_empty, b_err);
    if (sat_len >= 0) begin
      @(negedge clk);
      s_valid = 1'b0;
    end
  endtask

  // Output monitor
  byte unsigned cur[$];
  bit cur_open = 1'b0;
  bit cur_err;
  always @(posedge clk) begin
    cycle++;
    if (cycle == watchdog_cycles) begin
      $display("FAIL watchdog: the run did not end within %0d cycles", watchdog_cycles);
      $finish;
    end
    m_ready <= hold_ready || ($urandom % 5) != 0;
    if (!rst && cut_evt) cut_events++;
    if (!rst && tok_ack_valid) begin
      acks++;
      last_ack_cycle = cycle;
      last_ack_src = int'(tok_ack_src);
    end
    // Count only out of reset. The outputs hold their power-up state until the first reset edge.
    for (int s = 0; s < MAX_SOF; s++) begin
      if (!rst && sel_valid[s]) sel_count++;
      if (!rst && ret_valid[s]) ret_count++;
      if (!rst && rec_valid[s]) records++;
      if (!rst && drop_valid[s]) drop_records++;
    end
    if (!rst && m_valid && m_ready) begin
      if (first_out_cycle < 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      for (int k = 0; k < NUM_SEG; k++) begin
        if (m_sop[k]) begin
          if (cur_open) fail("start inside an open frame");
          cur.delete();
          cur_open = 1'b1;
        end
        if (cur_open) begin
          int valid_bytes;
          seg_used++;
          valid_bytes = m_eop[k] ? 16 - int'(m_empty[4*k+:4]) : 16;
          for (int i = 0; i < valid_bytes; i++) cur.push_back(m_data[128*k+8*i+:8]);
          if (m_eop[k]) begin
            byte unsigned e[];
            bit e_err;
            int e_skip;
            bit e_skip_icv;
            cur_open = 1'b0;
            if (expect_q.size() == 0) fail("frame with none expected");
            else begin
              e = expect_q.pop_front();
              e_err = expect_err_q.pop_front();
              e_skip = expect_skip_q.pop_front();
              e_skip_icv = expect_skip_icv_q.pop_front();
              if (e_skip >= 0) cut_frames_out++;
              if (cur.size() != e.size())
                fail($sformatf(
                     "frame %0d length %0d, expected %0d", frames_out, cur.size(), e.size()));
              else begin
                for (int i = 0; i < e.size(); i++) begin
                  if (i == e_skip || (e_skip_icv && i >= e.size() - 16)) continue;
                  if (cur[i] != e[i]) begin
                    fail($sformatf(
                         "frame %0d (%0d bytes, undefined byte %0d) byte %0d is %02x, expected %02x",
                         frames_out,
                         e.size(),
                         e_skip,
                         i,
                         cur[i],
                         e[i]
                         ));
                    break;
                  end
                end
              end
              if (m_err[k] != e_err) fail($sformatf("frame %0d err %0d", frames_out, m_err[k]));
            end
            if (debug)
              $display(
                  "out %0d len %0d first %02x%02x%02x%02x%02x%02x",
                  frames_out,
                  cur.size(),
                  cur[0],
                  cur[1],
                  cur[2],
                  cur[3],
                  cur[4],
                  cur[5]
              );
            frames_out++;
          end
        end
      end
    end
  end

  // A token on an idle link is applied and acknowledged within a few tens of cycles
  localparam int IDLE_ACK_LIMIT = 40;
  localparam int LATENCY_LIMIT = 96;

  task automatic idle_token(bit [`ORB_TOK_W-1:0] t, bit src, string what);
    int acks_before = acks;
    int waited = 0;
    t[`ORB_T_ACK] = 1'b1;
    t[`ORB_T_SRC] = src;
    send_token(t);
    while (acks == acks_before && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    if (acks == acks_before) fail($sformatf("%s token not acknowledged on an idle link", what));
    else if (last_ack_cycle - accept_cycle > IDLE_ACK_LIMIT)
      fail($sformatf("%s token acknowledged %0d cycles after it was taken, limit %0d", what,
                     last_ack_cycle - accept_cycle, IDLE_ACK_LIMIT));
    else if (last_ack_src != int'(src)) fail($sformatf("%s token acknowledged for source %0d", what, last_ack_src));
    else
      $display("etx top: %s token acknowledged %0d cycles after it was taken on an idle link", what,
               last_ack_cycle - accept_cycle);
    repeat (3) @(posedge clk);
  endtask

  task automatic idle_tokens_run();
    bit [`ORB_TOK_W-1:0] t;
    int sa_sel;
    int out_before;
    sa_sel = int'(m_an[0]);
    repeat (60) @(posedge clk);
    out_before = frames_out;
    sa_rd_addr = 9'(sa_sel);
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_SA_INVAL;
    t[`ORB_T_INDEX] = 9'(sa_sel);
    idle_token(t, 1'b1, "not-valid");
    if (sa_rd_in_use !== 1'b0) fail("SA still in use after its not-valid token");
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_SA_VALID;
    t[`ORB_T_INDEX] = 9'(sa_sel);
    t[16+:64] = m_next_pn[0];
    idle_token(t, 1'b1, "valid");
    if (sa_rd_in_use !== 1'b1 || sa_rd_exhausted !== 1'b0 || sa_rd_next_pn !== m_next_pn[0])
      fail($sformatf("SA %0d reads %0d %0d %h after its valid token, expected 1 0 %h", sa_sel,
                     sa_rd_in_use, sa_rd_exhausted, sa_rd_next_pn, m_next_pn[0]));
    idle_token(secy_tok[0], 1'b0, "SecY commit");
    idle_token(rule_tok[0], 1'b0, "rule commit");
    if (frames_out != out_before || m_valid) fail("output moved during the idle token run");
    if (first_in_cycle >= 0) fail("a frame was sent during the idle token run");
  endtask

  initial begin
    int count;
    longint limit;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "etx_top_default";
    if (!$value$plusargs("frames=%d", count)) count = 400;
    watchdog_cycles = 200000 + 64'(count) * 2000;
    debug = $test$plusargs("debug");
    // +cuts cuts frames of any length, +cut_runts cuts frames under 49 bytes
    runts = $test$plusargs("runts") || $test$plusargs("cut_runts");
    cuts = $test$plusargs("cuts") || $test$plusargs("cut_runts");
    idle_tokens = $test$plusargs("idle_tokens");
    // +sat=N sends N-byte protected frames back to back with the output ready, +sat=0 a mix
    if (!$value$plusargs("sat=%d", sat_len)) sat_len = -1;
    if (sat_len >= 0) hold_ready = 1'b1;
    void'($urandom(hash_name(seed_name)));
    $display("etx top: NUM_SEG=%0d MAX_SOF=%0d seed %s", NUM_SEG, MAX_SOF, seed_name);
    tok_valid = 1'b0;
    s_valid   = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);
    init_busy <= 1'b0;
    configure();
    if (idle_tokens) begin
      idle_tokens_run();
      // Time the first frame with the output always ready
      hold_ready = 1'b1;
      send_frames(1, 0);
      while (first_out_cycle < 0 && cycle < first_in_cycle + 1000) @(posedge clk);
      if (first_out_cycle < 0 || first_out_cycle - first_in_cycle > LATENCY_LIMIT)
        fail($sformatf("first-segment latency %0d cycles, limit %0d", first_out_cycle - first_in_cycle,
                       LATENCY_LIMIT));
      hold_ready = 1'b0;
    end
    send_frames(count);
    limit = cycle + 20000;
    while (cycle < limit && expect_q.size() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    if (expect_q.size() != 0) fail($sformatf("watchdog: %0d frames missing", expect_q.size()));
    if (records != secured + passed)
      fail($sformatf("%0d records for %0d frames", records, secured + passed));
    if (drop_records != dropped)
      fail($sformatf("%0d drop records for %0d drops", drop_records, dropped));
    if (sel_count != secured || ret_count != secured) begin
      fail(
          $sformatf(
          "%0d selections and %0d retirements for %0d secured frames", sel_count, ret_count, secured
          ));
    end
    if (cut_events != cut_count)
      fail($sformatf("%0d cut events for %0d frames cut", cut_events, cut_count));
    if (cuts && cut_count < 10) fail($sformatf("only %0d frames cut", cut_count));
    $display(
        "etx top: %0d frames out (%0d secured, %0d passed), %0d dropped, first-in to first-out %0d cycles",
        frames_out, secured, passed, dropped, first_out_cycle - first_in_cycle);
    if (sat_len >= 0) begin
      real seg_use;
      seg_use = 100.0 * real'(seg_used) / real'(NUM_SEG * (last_out_cycle - first_out_cycle + 1));
      $display("etx top: saturated, %0d output segments in %0d cycles, %.2f%% segment use", seg_used,
               last_out_cycle - first_out_cycle + 1, seg_use);
      if (seg_use < 98.0) fail($sformatf("segment use %.2f%% under the 98%% target", seg_use));
    end
    if (cuts) $display("etx top: %0d frames cut, %0d of them out with err, %0d cut events", cut_count,
                       cut_frames_out, cut_events);
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
