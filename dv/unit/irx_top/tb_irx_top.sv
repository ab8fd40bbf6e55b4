// Ingress direction testbench with OpenSSL-built frames

`include "orb_macsec_defs.vh"
`include "orb_openssl_dpi.svh"

module tb_irx_top;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;

  localparam int NS = NUM_SEG;
  localparam int MS = MAX_SOF;
  localparam int NUM_SC_USED = 4;
  localparam int SECY = 3;
  localparam int LATENCY_LIMIT = 96;
  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic init_busy;
  logic s_valid;
  wire s_ready;
  logic [128*NS-1:0] s_data;
  logic [NS-1:0] s_sop, s_eop, s_err;
  logic [4*NS-1:0] s_empty;
  wire m_valid;
  logic m_ready;
  wire [128*NS-1:0] m_data;
  wire [NS-1:0] m_sop, m_eop, m_err;
  wire [4*NS-1:0] m_empty;
  logic tok_valid;
  wire [(NS > 2 ? 4 : 1)-1:0] tok_credit;
  wire tok_ready = tok_credit[0];
  logic [`ORB_TOK_W-1:0] tok;
  wire tok_ack_valid, tok_ack_src;
  wire [MS-1:0] sel_valid, ret_valid, key_rd_en, hpw_rd_en, rec_valid;
  wire [MS*`ORB_SA_W-1:0] sel_sa, ret_sa, key_rd_addr, hpw_rd_addr;
  logic [MS*`ORB_KEY_W-1:0] key_rd_data;
  logic [MS*`ORB_HPW_W-1:0] hpw_rd_data;
  wire [MS*`ORB_REC_W-1:0] rec;
  logic [`ORB_SA_W-1:0] sa_rd_addr = '0;
  wire sa_rd_in_use;
  wire [63:0] sa_rd_next_pn, sa_rd_lowest_pn;

  orb_irx #(
      .NUM_SEG (NS),
      .MAX_SOF (MS),
      .NUM_SECY(NUM_SECY),
      .NUM_RXSC(NUM_RXSC),
      .NUM_CHAN(NS > 2 ? 4 : 1)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .init_busy      (init_busy),
      .chan_en        (1'b0),
      .s_irx_chan     (2'd0),
      .m_irx_chan     (),
      .tok_ack_chan   (),
      .s_irx_valid    (s_valid),
      .s_irx_ready    (s_ready),
      .s_irx_data     (s_data),
      .s_irx_sop      (s_sop),
      .s_irx_eop      (s_eop),
      .s_irx_empty    (s_empty),
      .s_irx_err      (s_err),
      .m_irx_valid    (m_valid),
      .m_irx_ready    (m_ready),
      .m_irx_data     (m_data),
      .m_irx_sop      (m_sop),
      .m_irx_eop      (m_eop),
      .m_irx_empty    (m_empty),
      .m_irx_err      (m_err),
      .tok_valid      (tok_valid),
      .tok_ready      (tok_credit),
      .tok            (tok),
      .tok_ack_valid  (tok_ack_valid),
      .tok_ack_src    (tok_ack_src),
      .sel_valid      (sel_valid),
      .sel_sa         (sel_sa),
      .ret_valid      (ret_valid),
      .ret_sa         (ret_sa),
      .key_rd_en      (key_rd_en),
      .key_rd_addr    (key_rd_addr),
      .key_rd_data    (key_rd_data),
      .hpw_rd_en      (hpw_rd_en),
      .hpw_rd_addr    (hpw_rd_addr),
      .hpw_rd_data    (hpw_rd_data),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .sa_rd_addr     (sa_rd_addr),
      .sa_rd_in_use   (sa_rd_in_use),
      .sa_rd_next_pn  (sa_rd_next_pn),
      .sa_rd_lowest_pn(sa_rd_lowest_pn)
  );

  // GF(2^128) product in GCM bit order
  function automatic logic [127:0] gf_mul(logic [127:0] x, logic [127:0] y);
    logic [127:0] z = '0;
    logic [127:0] v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? ((v >> 1) ^ {8'hE1, 120'd0}) : (v >> 1);
    end
    return z;
  endfunction

  // Key store model: data one cycle after the read, for that cycle only
  logic [`ORB_KEY_W-1:0] key_mem[int];
  logic [`ORB_HPW_W-1:0] hpw_mem[int];
  always @(posedge clk) begin
    for (int l = 0; l < MS; l++) begin
      int a;
      a = int'(key_rd_addr[l*`ORB_SA_W+:`ORB_SA_W]);
      key_rd_data[l*`ORB_KEY_W+:`ORB_KEY_W] <= (key_rd_en[l] && key_mem.exists(
          a
      )) ? key_mem[a] : 'x;
      a = int'(hpw_rd_addr[l*`ORB_SA_W+:`ORB_SA_W]);
      hpw_rd_data[l*`ORB_HPW_W+:`ORB_HPW_W] <= (hpw_rd_en[l] && hpw_mem.exists(
          a
      )) ? hpw_mem[a] : 'x;
    end
  end

  // Test configuration
  string seed_name;
  string scen;
  int n_frames;
  int fixed_len;
  logic [1:0] suite;
  bit conf;
  // Confidentiality offset in bytes, and whether the SecTAG carries the SCI
  int offset = 0;
  bit with_sci = 1'b1;
  int bad_pct;
  int ready_pct;
  int failures = 0;

  logic [255:0] sa_key[int];
  logic [95:0] sa_salt[int];
  logic [31:0] sa_ssci[int];
  logic [63:0] sc_sci[int];
  longint unsigned sa_pn[int];
  longint unsigned sa_first_pn[int];

  typedef struct {
    int id;
    int sa;
    bit bad;
    int len;
  } frame_info_t;

  byte unsigned wire_bytes[$];
  int frame_start[$];
  int frame_len[$];
  byte unsigned plain_bytes[$][$];
  frame_info_t info[$];

  // Frames finished with the beat before their end, and beats left with no
  // segment of a frame
  int cov_finish = 0;
  int cov_finish_next = 0;
  int cov_consumed = 0;
  always @(posedge clk) begin
    if (!rst && dut.adv) begin
      if (dut.u_validator.u_precheck.look_valid && dut.u_validator.u_precheck.finish) begin
        cov_finish++;
        if (dut.u_validator.u_precheck.look_next_dlast) cov_finish_next++;
      end
      if (dut.u_validator.c_valid && !dut.u_validator.c_live) cov_consumed++;
    end
  end

  function automatic void fail(string msg);
    failures++;
    if (failures < 20) $display("ERROR t=%0t %s", $time, msg);
  endfunction

  function automatic int unsigned hash_name(string s);
    int unsigned h = 32'h811C_9DC5;
    for (int i = 0; i < s.len(); i++) h = (h ^ s[i]) * 32'h0100_0193;
    return h;
  endfunction

  // Install keys in the memory model and derive H powers with OpenSSL AES
  task automatic make_keys();
    for (int sc = 0; sc < NUM_SC_USED; sc++) begin
      sc_sci[sc] = {32'h0012_3456, 16'h0000, 16'(sc + 1)};
      for (int an = 0; an < 4; an++) begin
        int sa;
        logic [127:0] h, power;
        logic [`ORB_KEY_W-1:0] entry;
        logic [`ORB_HPW_W-1:0] powers;
        sa = (sc + 5) * 4 + an;
        sa_key[sa] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        if (!suite[0]) sa_key[sa][127:0] = '0;
        sa_salt[sa] = {$urandom, $urandom, $urandom};
        sa_ssci[sa] = $urandom;
        sa_pn[sa] = suite[1] ? 64'h0000_0002_FFFF_FFF0 + 64'(an) : 64'(100 + an);
        sa_first_pn[sa] = sa_pn[sa];
        if (orb_dpi_aes_block(suite[0] ? 256 : 128, sa_key[sa], 128'd0, h) != 1)
          fail("OpenSSL AES failed");
        power = h;
        for (int i = 0; i < `ORB_HPOW_N; i++) begin
          powers[128*i+:128] = power;
          power = gf_mul(power, h);
        end
        entry = '0;
        entry[`ORB_K_KEY] = sa_key[sa];
        entry[`ORB_K_SALT] = sa_salt[sa];
        entry[`ORB_K_SSCI] = sa_ssci[sa];
        entry[`ORB_K_K256] = suite[0];
        key_mem[sa] = entry;
        hpw_mem[sa] = powers;
      end
    end
  endtask

  // Build one secured frame with OpenSSL GCM
  task automatic make_frame(int id, int sa, int plain_len, bit bad);
    byte unsigned plain[$];
    byte unsigned secured[$];
    byte unsigned tag_bytes[$];
    logic [63:0] sci;
    logic [63:0] pn;
    logic [95:0] iv;
    logic [127:0] tag;
    int sl;
    frame_info_t fi;
    sci = sc_sci[sa/4-5];
    pn = sa_pn[sa];
    sa_pn[sa] = sa_pn[sa] + 1;
    for (int i = 0; i < plain_len; i++) plain.push_back(8'($urandom));
    plain[12] = 8'h08;
    plain[13] = 8'h00;
    sl = (plain_len - 12 < 48) ? plain_len - 12 : 0;
    for (int i = 0; i < 12; i++) secured.push_back(plain[i]);
    secured.push_back(8'h88);
    secured.push_back(8'hE5);
    secured.push_back({1'b0, 1'b0, with_sci, 1'b0, conf, conf, 2'(sa % 4)});
    secured.push_back(8'(sl));
    for (int i = 3; i >= 0; i--) secured.push_back(pn[8*i+:8]);
    if (with_sci) for (int i = 7; i >= 0; i--) secured.push_back(sci[8*i+:8]);
    if (suite[1]) iv = {sa_ssci[sa], pn} ^ sa_salt[sa];
    else iv = {sci, pn[31:0]};
    orb_dpi_reset();
    foreach (secured[i]) orb_dpi_push_aad(int'(secured[i]));
    // The first offset bytes of the secure data stay in the clear
    for (int i = 12; i < plain_len; i++) begin
      if (conf && i - 12 >= offset) orb_dpi_push_text(int'(plain[i]));
      else orb_dpi_push_aad(int'(plain[i]));
    end
    if (orb_dpi_gcm(1, suite[0] ? 256 : 128, sa_key[sa], iv, 128'd0) != 1)
      fail("OpenSSL GCM failed");
    for (int i = 12; i < plain_len; i++)
      secured.push_back((conf && i - 12 >= offset) ? 8'(orb_dpi_out(i - 12 - offset)) : plain[i]);
    for (int i = 0; i < 16; i++) secured.push_back(8'(orb_dpi_tag(i)));
    if (bad) secured[secured.size()-1-($urandom%16)] ^= 8'h01;
    while (secured.size() < 60) secured.push_back(8'h00);
    frame_start.push_back(wire_bytes.size());
    frame_len.push_back(secured.size());
    foreach (secured[i]) wire_bytes.push_back(secured[i]);
    plain_bytes.push_back(plain);
    fi.id  = id;
    fi.sa  = sa;
    fi.bad = bad;
    fi.len = plain_len;
    info.push_back(fi);
  endtask

  // Pack frames back to back on segment boundaries
  typedef struct {
    logic [128*NS-1:0] data;
    logic [NS-1:0] sop;
    logic [NS-1:0] eop;
    logic [4*NS-1:0] empty;
  } beat_t;
  beat_t beats[$];
  int frame_first_beat[$];
  task automatic pack();
    int seg = 0;
    foreach (frame_len[f]) begin
      int nseg;
      nseg = (frame_len[f] + 15) / 16;
      for (int i = 0; i < nseg; i++) begin
        int b, k;
        b = seg / NS;
        k = seg % NS;
        while (beats.size() <= b) begin
          beat_t nb;
          nb.data  = '0;
          nb.sop   = '0;
          nb.eop   = '0;
          nb.empty = '0;
          beats.push_back(nb);
        end
        for (int j = 0; j < 16; j++)
        beats[b].data[128*k+8*j+:8] = (16 * i + j < frame_len[f]) ? wire_bytes[frame_start[f]+16*i+j] : 8'h00;
        if (i == 0) begin
          beats[b].sop[k] = 1'b1;
          frame_first_beat.push_back(b);
        end
        if (i == nseg - 1) begin
          beats[b].eop[k] = 1'b1;
          beats[b].empty[4*k+:4] = 4'(nseg * 16 - frame_len[f]);
        end
        seg++;
      end
    end
  endtask

  // Send a configuration token
  longint tok_taken_at;
  task automatic send_token(logic [3:0] op, int index, logic [`ORB_TOK_DATA_W-1:0] data,
                            bit ack = 1'b0);
    @(negedge clk);
    tok = '0;
    tok[`ORB_T_VALID] = 1'b1;
    tok[`ORB_T_OP] = op;
    tok[`ORB_T_ACK] = ack;
    tok[`ORB_T_SRC] = `ORB_TOK_SRC_KEYS;
    tok[`ORB_T_INDEX] = `ORB_SA_W'(index);
    tok[`ORB_T_DATA] = data;
    tok_valid = 1'b1;

    // Ready is stable between edges, the next rising edge takes the token
    while (!tok_ready) @(negedge clk);
    tok_taken_at = cycle;
    @(negedge clk);
    tok_valid = 1'b0;
  endtask

  // Acknowledgements seen, for the idle-link checks
  int acks_seen = 0;
  longint last_ack_at = 0;
  always @(posedge clk)
    if (!rst && tok_ack_valid) begin
      acks_seen++;
      last_ack_at = cycle;
    end

  // Read the SA state until it shows the wanted values or the limit passes
  localparam int STATE_LIMIT = 100;
  localparam int ACK_LIMIT = 40;
  int worst_state_wait = 0;
  int worst_ack_wait = 0;
  task automatic expect_state(string what, int sa, bit in_use, longint unsigned next_pn,
                              longint unsigned lowest_pn);
    longint waited;
    bit ok;
    ok = 1'b0;
    @(negedge clk);
    sa_rd_addr = `ORB_SA_W'(sa);
    while (!ok && cycle - tok_taken_at <= STATE_LIMIT) begin
      @(negedge clk);
      ok = sa_rd_in_use == in_use && sa_rd_next_pn == next_pn && sa_rd_lowest_pn == lowest_pn;
    end
    waited = cycle - tok_taken_at;
    if (!ok)
      fail($sformatf(
           "%s: SA %0d reads in use %0b, next %h, lowest %h after %0d cycles, expected %0b %h %h",
           what,
           sa,
           sa_rd_in_use,
           sa_rd_next_pn,
           sa_rd_lowest_pn,
           waited,
           in_use,
           next_pn,
           lowest_pn
           ));
    else if (int'(waited) > worst_state_wait) worst_state_wait = int'(waited);
  endtask

  task automatic expect_ack(string what);
    int acks_before;
    acks_before = acks_seen;
    while (acks_seen == acks_before && cycle - tok_taken_at <= ACK_LIMIT) @(negedge clk);
    if (acks_seen == acks_before) fail($sformatf("%s: no acknowledgement in %0d cycles", what, ACK_LIMIT));
    else if (int'(last_ack_at - tok_taken_at) > worst_ack_wait)
      worst_ack_wait = int'(last_ack_at - tok_taken_at);
  endtask

  // Commits and installs on an idle link, ending with the original state
  task automatic idle_checks();
    logic [`ORB_TOK_DATA_W-1:0] d;
    longint unsigned first;
    longint unsigned other;
    for (int sa = 20; sa < 20 + 4 * NUM_SC_USED; sa++) begin
      first = sa_first_pn[sa];
      other = first + 64'h0000_0001_0000_0100 + 64'($urandom % 1000);
      expect_state("configured", sa, 1'b1, first, first);

      // Install with another PN, then the original one
      send_token(`ORB_TOK_SA_INVAL, sa, '0, 1'b1);
      expect_ack("not-valid token");
      expect_state("not valid", sa, 1'b0, first, first);
      d = '0;
      d[63:0] = other;
      send_token(`ORB_TOK_SA_VALID, sa, d, 1'b1);
      expect_ack("valid token");
      expect_state("installed", sa, 1'b1, other, other);

      // Commit a lowest PN above it
      d[63:0] = other + 64'd7;
      send_token(`ORB_TOK_LOWPN, sa, d);
      expect_state("lowest PN commit", sa, 1'b1, other, other + 64'd7);

      send_token(`ORB_TOK_SA_INVAL, sa, '0, 1'b1);
      expect_ack("not-valid token");
      d[63:0] = first;
      send_token(`ORB_TOK_SA_VALID, sa, d, 1'b1);
      expect_ack("valid token");
      expect_state("reinstalled", sa, 1'b1, first, first);
    end
    $display("idle link: state read after at most %0d cycles, acknowledgement after %0d",
             worst_state_wait, worst_ack_wait);
  endtask

  task automatic configure();
    logic [`ORB_TOK_DATA_W-1:0] d;
    int index;
    d = '0;
    d[`ORB_PT_IRX_SECY] = 6'(SECY);
    // Frames without an SCI belong to the first receive SC
    d[`ORB_PT_IMPLICIT_SCI] = with_sci ? 64'h0000_0000_0000_0001 : sc_sci[0];
    send_token(`ORB_TOK_PORT, 0, d);
    d = '0;
    d[`ORB_P_VALIDATE] = `ORB_VAL_STRICT;
    d[`ORB_P_REPLAY] = 1'b1;
    d[`ORB_P_PROTECT] = 1'b1;
    d[`ORB_P_INCLUDE_SCI] = 1'b1;
    d[`ORB_P_CONF] = conf;
    d[`ORB_P_OFFSET] = (offset == 50) ? `ORB_OFS_50 : (offset == 30) ? `ORB_OFS_30 : `ORB_OFS_0;
    d[`ORB_P_SUITE] = suite;
    d[`ORB_P_WINDOW] = 32'd0;
    d[`ORB_P_SCI] = 64'h00AA_BBCC_DDEE_0001;
    send_token(`ORB_TOK_SECY, SECY, d);
    index = 0;
    while (index < NUM_SC_USED) begin
      d = '0;
      d[`ORB_C_VALID] = 1'b1;
      d[`ORB_C_SECY] = 6'(SECY);
      d[`ORB_C_SCI] = sc_sci[index];
      send_token(`ORB_TOK_RXSC, index + 5, d);
      index = index + 1;
    end
    index = 20;
    while (index < 20 + 4 * NUM_SC_USED) begin
      d = '0;
      d[63:0] = sa_first_pn[index];
      send_token(`ORB_TOK_SA_VALID, index, d);
      index = index + 1;
    end
  endtask

  // Drive the input beats, measuring ready under load
  int beat_index = 0;
  bit sending = 1'b0;
  longint ready_low = 0;
  longint cycle = 0;
  longint sop_time[$];
  int max_latency = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (sending) begin
      if (s_valid && s_ready) begin
        for (int k = 0; k < NS; k++) if (s_sop[k]) sop_time.push_back(cycle);
        beat_index = beat_index + 1;
      end else if (s_valid && !s_ready) ready_low++;
      if (beat_index < beats.size()) begin
        s_valid <= 1'b1;
        s_data  <= beats[beat_index].data;
        s_sop   <= beats[beat_index].sop;
        s_eop   <= beats[beat_index].eop;
        s_empty <= beats[beat_index].empty;
      end else s_valid <= 1'b0;
    end
    m_ready <= ($urandom % 100) < ready_pct;
  end

  always @(posedge clk)
    if ($test$plusargs("trace")) begin
      if (tok_valid && tok_ready)
        $display("t=%0t token in op %0d index %0d", $time, tok[`ORB_T_OP], tok[`ORB_T_INDEX]);
      if (dut.p_tok[`ORB_T_VALID] && dut.adv)
        $display(
            "t=%0t token at parser out op %0d index %0d",
            $time,
            dut.p_tok[`ORB_T_OP],
            dut.p_tok[`ORB_T_INDEX]
        );
    end

  always @(posedge clk)
    if ($test$plusargs("trace") && dut.u_validator.adv && dut.u_validator.u_walk.in_valid)
      for (int k = 0; k < NS; k++)
        if (dut.u_validator.u_walk.in_tag_valid[k])
          $display(
              "t=%0t tag %h icv %h pn %h",
              $time,
              dut.u_validator.u_walk.in_tag[0+:128],
              dut.u_validator.u_walk.in_icv[0+:128],
              dut.u_validator.u_walk.in_desc[101+:64]
          );

  always @(posedge clk)
    if ($test$plusargs("trace") && m_valid && m_ready)
      $display("t=%0t out sop %b eop %b err %b empty %h", $time, m_sop, m_eop, m_err, m_empty);
  always @(posedge clk)
    if ($test$plusargs("trace") && s_valid && s_ready)
      $display("t=%0t in sop %b eop %b empty %h", $time, s_sop, s_eop, s_empty);

  // Output and record monitors
  int out_frames = 0;
  bit out_open = 1'b0;
  byte unsigned out_bytes[$];
  always @(posedge clk) begin
    if (!rst && m_valid && m_ready) begin
      for (int k = 0; k < NS; k++) begin
        if (m_sop[k]) begin
          int latency;
          out_open = 1'b1;
          out_bytes.delete();
          if (sop_time.size() > 0) begin
            latency = int'(cycle - sop_time.pop_front());
            if (latency > max_latency) max_latency = latency;
          end
        end
        if (out_open) begin
          int n;
          n = m_eop[k] ? 16 - int'(m_empty[4*k+:4]) : 16;
          for (int j = 0; j < n; j++) out_bytes.push_back(m_data[128*k+8*j+:8]);
        end
        if (m_eop[k] && out_open) begin
          out_open = 1'b0;
          if (out_frames >= info.size()) fail("extra output frame");
          else if (m_err[k] != info[out_frames].bad)
            fail($sformatf(
                 "frame %0d err %0b, expected %0b", out_frames, m_err[k], info[out_frames].bad));
          else if (!info[out_frames].bad && out_bytes != plain_bytes[out_frames])
            fail($sformatf(
                 "frame %0d (%0d bytes, SA %0d) differs from the plain frame, %0d bytes out",
                 out_frames,
                 info[out_frames].len,
                 info[out_frames].sa,
                 out_bytes.size()
                 ));
          out_frames++;
        end
      end
    end
  end

  int rec_count = 0;
  int ret_count = 0;
  int sel_count = 0;
  always @(posedge clk) begin
    if (!rst) begin
      for (int l = 0; l < MS; l++) begin
        if (sel_valid[l]) sel_count++;
        if (ret_valid[l]) ret_count++;
        if (rec_valid[l]) begin
          logic [3:0] outcome;
          outcome = rec[l*`ORB_REC_W+:4];
          if (rec_count < info.size()) begin
            logic [3:0] expected;
            expected = info[rec_count].bad ? `ORB_IRX_NOT_VALID : `ORB_IRX_OK;
            if (outcome != expected)
              fail($sformatf("frame %0d outcome %0d, expected %0d", rec_count, outcome, expected));
          end
          rec_count++;
        end
      end
    end
  end

  initial begin
    int sizes  [4] = '{64, 65, 1518, 9216};
    int forced;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "default";
    if (!$value$plusargs("scen=%s", scen)) scen = "mix";
    if (!$value$plusargs("frames=%d", n_frames)) n_frames = 400;
    void'($urandom(hash_name({seed_name, "/", scen})));
    fixed_len = 0;
    suite = `ORB_SUITE_XPN256;
    conf = 1'b1;
    bad_pct = 0;
    ready_pct = 100;
    case (scen)
      "sat64":   fixed_len = 64;
      "sat65":   fixed_len = 65;
      "sat1518": fixed_len = 1518;
      "sat9216": fixed_len = 9216;
      "check": begin
        bad_pct = 15;
        ready_pct = 70;
        suite = 2'($urandom % 4);
        conf = $urandom % 2;
      end
      default:   ;
    endcase
    if ($value$plusargs("suite=%d", forced)) suite = 2'(forced);
    if ($value$plusargs("conf=%d", forced)) conf = forced[0];
    if ($value$plusargs("offset=%d", forced)) offset = forced;
    if ($value$plusargs("sci=%d", forced)) with_sci = forced[0];
    $display(
        "irx_top: NUM_SEG=%0d MAX_SOF=%0d scenario %s seed %s suite %0d conf %0d offset %0d SCI %0d",
        NS, MS, scen, seed_name, suite, conf, offset, with_sci);
    make_keys();
    for (int n = 0; n < n_frames; n++) begin
      int len;
      int sa;
      len = fixed_len ? fixed_len : (($urandom % 4 == 0) ? sizes[$urandom % 4] : 60 + int'($urandom % 1459));
      sa = ((n % NUM_SC_USED) + 5) * 4 + (n / NUM_SC_USED) % 4;
      if (!with_sci) sa = 5 * 4 + n % 4;
      make_frame(n, sa, len, ($urandom % 100) < bad_pct);
    end
    pack();
    $display("built %0d frames in %0d beats", n_frames, beats.size());

    init_busy = 1'b1;
    s_valid   = 1'b0;
    s_err     = '0;
    tok_valid = 1'b0;
    m_ready   = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (300) @(posedge clk);
    init_busy <= 1'b0;
    configure();
    if (scen == "idle") idle_checks();
    repeat (10) @(posedge clk);
    @(negedge clk);
    sending = 1'b1;
    while (out_frames < n_frames && cycle < WATCHDOG) begin
      repeat (2000) @(posedge clk);
      $display("cycle %0d: %0d of %0d beats in, %0d frames out, %0d errors", cycle, beat_index,
               beats.size(), out_frames, failures);
    end
    if (cycle >= WATCHDOG) fail("watchdog: traffic did not drain");
    repeat (100) @(posedge clk);
    if (rec_count != n_frames) fail($sformatf("%0d records for %0d frames", rec_count, n_frames));
    if (sel_count != ret_count)
      fail($sformatf("%0d selections, %0d retirements", sel_count, ret_count));
    if (ready_pct == 100 && ready_low != 0)
      fail($sformatf("s_irx_ready was low for %0d beats", ready_low));
    if (ready_pct == 100 && max_latency > LATENCY_LIMIT)
      fail($sformatf("latency %0d cycles over %0d", max_latency, LATENCY_LIMIT));
    $display("results: ready low %0d beats, first-segment latency max %0d cycles, %0d selections",
             ready_low, max_latency, sel_count);
    $display("coverage: %0d frames finished with the beat, %0d from the next segment, %0d beats wholly consumed",
             cov_finish, cov_finish_next, cov_consumed);
    if (scen == "mix" && cov_finish == 0) fail("no frame finished with the beat before its end");
    if (failures == 0) $display("PASS irx_top %s %s", scen, seed_name);
    else $display("FAIL irx_top %s %s: %0d errors", scen, seed_name, failures);
    $finish;
  end

endmodule
