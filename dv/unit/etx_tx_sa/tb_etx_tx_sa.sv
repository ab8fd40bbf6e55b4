// Transmit SA state unit testbench

`include "orb_macsec_defs.vh"

module tb_etx_tx_sa;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_SECY = 64;

  localparam int DW = 128 * NUM_SEG;
  localparam int NUM_SA = 4 * NUM_SECY;
  localparam int DESC_W = `ORB_DESC_W;
  localparam int NUM_CHAN = NUM_SECY / 16;
  localparam bit [31:0] THR32 = 32'hFFFF_FFF4;
  localparam bit [63:0] THR64 = 64'hFFFF_FFFF_FFFF_FFF4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic adv;
  logic in_valid;
  logic [DW-1:0] in_data;
  logic [NUM_SEG-1:0] in_sop;
  logic [NUM_SEG-1:0] in_eop;
  logic [4*NUM_SEG-1:0] in_empty;
  logic [NUM_SEG-1:0] in_err;
  logic [NUM_SEG-1:0] in_live;
  logic [`ORB_TOK_W-1:0] in_tok;
  logic [MAX_SOF-1:0] in_start;
  logic [MAX_SOF-1:0] in_eapol;
  logic [MAX_SOF*2-1:0] in_action;
  logic [MAX_SOF*6-1:0] in_secy;
  logic [`ORB_CHAN_W-1:0] in_chan;
  logic [MAX_SOF*7-1:0] in_sof_len;
  logic [`ORB_CHAN_W-1:0] out_chan;
  logic [MAX_SOF*7-1:0] out_sof_len;
  logic out_valid;
  logic [DW-1:0] out_data;
  logic [NUM_SEG-1:0] out_sop;
  logic [NUM_SEG-1:0] out_eop;
  logic [4*NUM_SEG-1:0] out_empty;
  logic [NUM_SEG-1:0] out_err;
  logic [NUM_SEG-1:0] out_live;
  logic [MAX_SOF*DESC_W-1:0] out_desc;
  logic [MAX_SOF-1:0] sel_valid;
  logic [MAX_SOF*9-1:0] sel_sa;
  logic tok_ack_valid;
  logic tok_ack_src;
  logic [8:0] sa_rd_addr;
  logic sa_rd_in_use;
  logic [63:0] sa_rd_next_pn;
  logic sa_rd_exhausted;
  logic [MAX_SOF-1:0] pn_evt_thr;
  logic [MAX_SOF-1:0] pn_evt_exh;
  logic [MAX_SOF*9-1:0] pn_evt_sa;

  orb_tx_sa #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_SECY(NUM_SECY)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .adv          (adv),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_sop       (in_sop),
      .in_eop       (in_eop),
      .in_empty     (in_empty),
      .in_err       (in_err),
      .in_live      (in_live),
      .in_tok       (in_tok),
      .in_start     (in_start),
      .in_eapol     (in_eapol),
      .in_action    (in_action),
      .in_secy      (in_secy),
      .in_chan      (in_chan),
      .in_sof_len   (in_sof_len),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_sop      (out_sop),
      .out_eop      (out_eop),
      .out_empty    (out_empty),
      .out_err      (out_err),
      .out_live     (out_live),
      .out_desc     (out_desc),
      .out_chan     (out_chan),
      .out_sof_len  (out_sof_len),
      .sel_valid    (sel_valid),
      .sel_sa       (sel_sa),
      .tok_ack_valid(tok_ack_valid),
      .tok_ack_src  (tok_ack_src),
      .sa_rd_addr   (sa_rd_addr),
      .sa_rd_in_use (sa_rd_in_use),
      .sa_rd_next_pn(sa_rd_next_pn),
      .sa_rd_exhausted(sa_rd_exhausted),
      .cfg_pn_thr32 (THR32),
      .cfg_pn_thr64 (THR64),
      .pn_evt_thr   (pn_evt_thr),
      .pn_evt_exh   (pn_evt_exh),
      .pn_evt_sa    (pn_evt_sa)
  );

  always #5 clk = ~clk;

  // Reference state
  bit                   m_protect      [NUM_SECY];
  bit                   m_sci_on       [NUM_SECY];
  bit                   m_es           [NUM_SECY];
  bit                   m_scb          [NUM_SECY];
  bit                   m_conf         [NUM_SECY];
  bit     [        1:0] m_offset       [NUM_SECY];
  bit     [        1:0] m_suite        [NUM_SECY];
  bit     [       63:0] m_sci          [NUM_SECY];
  bit     [        1:0] m_an           [NUM_SECY];
  bit                   m_in_use       [  NUM_SA];
  bit     [       63:0] m_next_pn      [  NUM_SA];
  bit                   m_exhausted    [  NUM_SA];

  bit     [ DESC_W-1:0] exp_desc       [       $];
  bit     [MAX_SOF-1:0] exp_start      [       $];
  bit     [        1:0] exp_chan       [       $];
  bit [MAX_SOF*7-1:0]   exp_sof_len    [       $];

  // Channelized mode, chosen by a seed name that starts with chan_
  bit                   chan_mode = 1'b0;
  string                schedule = "";
  int                   chan_now = 0;
  int                   run_left = 0;
  int                   switches = 0;
  int                   chan_beats     [4] = '{default: 0};
  int                   n_cross_pairs = 0;
  int                   prev_chan = -1;
  int                   prev_same = 0;
  int                   prev_low[$];
  int                   exp_sel        [       $];
  int                   exp_evt        [       $];
  int                   exp_ack        [       $];
  string                seed_name;
  int                   errors = 0;
  int                   n_alloc = 0;
  int                   n_same_sa = 0;
  int                   n_exh = 0;
  int                   n_nosa = 0;
  int                   n_thr = 0;
  int                   n_held = 0;
  int                   n_exh_pair = 0;
  int                   n_exh_read = 0;
  longint               cycle = 0;

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
    return h;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // A SecY pool of four makes slots of one SA in one beat common
  function automatic int pick_secy();
    return ($urandom % 8 == 0) ? int'($urandom % NUM_SECY) : int'($urandom % 4);
  endfunction

  // A SecY of the channel's part, as the classifier forms it
  function automatic int pick_part_secy(int chan);
    return 16 * chan + (($urandom % 8 == 0) ? int'($urandom % 16) : int'($urandom % 4));
  endfunction

  // Channel of the next beat: round robin, random or in runs of 1 to 8
  function automatic int next_chan();
    int c;
    if (schedule == "round_robin") c = (chan_now + 1) % NUM_CHAN;
    else if (schedule == "runs" && run_left > 0) begin
      c = chan_now;
      run_left--;
    end else begin
      c = int'($urandom % NUM_CHAN);
      if (schedule == "runs") run_left = int'($urandom % 8);
    end
    if (c != chan_now) switches++;
    chan_now = c;
    return c;
  endfunction

  function automatic bit [`ORB_TOK_W-1:0] make_token();
    bit [`ORB_TOK_W-1:0] t = '0;
    int kind = $urandom % 10;
    int secy = pick_secy();
    bit [63:0] pn;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_ACK]   = ($urandom % 3) == 0;
    t[`ORB_T_SRC]   = 1'($urandom);
    if (kind < 2) begin
      t[`ORB_T_OP] = `ORB_TOK_SECY;
      t[`ORB_T_INDEX] = 9'(secy);
      t[16+`ORB_P_PROTECT] = ($urandom % 6) != 0;
      t[16+`ORB_P_INCLUDE_SCI] = 1'($urandom);
      t[16+`ORB_P_USE_ES] = 1'($urandom);
      t[16+`ORB_P_USE_SCB] = 1'($urandom);
      t[16+`ORB_P_CONF] = 1'($urandom);
      t[16+8+:2] = 2'($urandom % 3);
      t[16+10+:2] = 2'($urandom);
      t[16+44+:64] = {$urandom, $urandom};
    end else if (kind < 4) begin
      t[`ORB_T_OP] = `ORB_TOK_TXSC_AN;
      t[`ORB_T_INDEX] = 9'(secy);
      t[16+:2] = 2'($urandom);
    end else if (kind < 5) begin
      t[`ORB_T_OP] = `ORB_TOK_SA_INVAL;
      t[`ORB_T_INDEX] = 9'(4 * secy + int'($urandom % 4));
    end else begin
      t[`ORB_T_OP] = `ORB_TOK_SA_VALID;
      t[`ORB_T_INDEX] = 9'(4 * secy + int'($urandom % 4));
      case ($urandom % 4)
        0: pn = 64'hFFFF_FFF0 + 64'($urandom % 16);
        1: pn = 64'hFFFF_FFFF_FFFF_FFF0 + 64'($urandom % 16);
        2: pn = {32'($urandom % 4), $urandom};
        default: pn = 64'($urandom % 1000) + 1;
      endcase
      t[16+:64] = pn;
    end
    return t;
  endfunction

  function automatic void model_token(bit [`ORB_TOK_W-1:0] t);
    int index = int'(t[`ORB_T_INDEX]);
    if (!t[`ORB_T_VALID]) return;
    if (t[`ORB_T_ACK]) exp_ack.push_back(int'(t[`ORB_T_SRC]));
    case (t[`ORB_T_OP])
      `ORB_TOK_SECY: begin
        m_protect[index] = t[16+`ORB_P_PROTECT];
        m_sci_on[index] = t[16+`ORB_P_INCLUDE_SCI];
        m_es[index] = t[16+`ORB_P_USE_ES];
        m_scb[index] = t[16+`ORB_P_USE_SCB];
        m_conf[index] = t[16+`ORB_P_CONF];
        m_offset[index] = t[16+8+:2];
        m_suite[index] = t[16+10+:2];
        m_sci[index] = t[16+44+:64];
      end
      `ORB_TOK_TXSC_AN: m_an[index] = t[16+:2];
      `ORB_TOK_SA_INVAL: m_in_use[index] = 1'b0;
      `ORB_TOK_SA_VALID: begin
        m_in_use[index]    = 1'b1;
        m_next_pn[index]   = t[16+:64];
        m_exhausted[index] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // One frame start, in the order of the rules for egress
  function automatic bit [DESC_W-1:0] model_frame(bit eapol, bit [1:0] action, int secy);
    bit [DESC_W-1:0] d = '0;
    int sa = 4 * secy + int'(m_an[secy]);
    bit xpn = m_suite[secy][1];
    bit [63:0] pn = m_next_pn[sa];
    bit [63:0] last = xpn ? {64{1'b1}} : 64'hFFFF_FFFF;
    bit exhausted = m_exhausted[sa] || (!xpn && pn > 64'hFFFF_FFFF);
    d[`ORB_D_SECY] = eapol ? 6'd0 : 6'(secy);
    d[`ORB_D_SC] = {1'b0, d[`ORB_D_SECY]};
    d[`ORB_D_EAPOL] = eapol;
    if (eapol) d[`ORB_D_OUTCOME] = `ORB_ETX_EAPOL;
    else if (action == `ORB_ACT_BYPASS) d[`ORB_D_OUTCOME] = `ORB_ETX_UNTAGGED;
    else if (action != `ORB_ACT_PROTECT) d[`ORB_D_OUTCOME] = `ORB_ETX_DROP_RULE;
    else if (!m_protect[secy]) d[`ORB_D_OUTCOME] = `ORB_ETX_UNTAGGED;
    else if (!m_in_use[sa]) begin
      d[`ORB_D_OUTCOME] = `ORB_ETX_DROP_NOSA;
      n_nosa++;
    end else if (exhausted) begin
      d[`ORB_D_OUTCOME] = `ORB_ETX_DROP_EXHAUSTED;
      exp_evt.push_back(sa * 4 + 1);
      n_exh++;
    end else begin
      d[`ORB_D_OUTCOME] = m_conf[secy] ? `ORB_ETX_ENCRYPTED : `ORB_ETX_PROTECTED;
      d[`ORB_D_GCM_EN] = 1'b1;
      d[`ORB_D_CONF] = m_conf[secy];
      d[`ORB_D_OFFSET] = m_offset[secy];
      d[`ORB_D_TAG_LONG] = m_sci_on[secy];
      d[`ORB_D_SUITE] = m_suite[secy];
      d[`ORB_D_ES] = m_es[secy] && !m_sci_on[secy];
      d[`ORB_D_SCB] = m_scb[secy] && !m_sci_on[secy];
      d[`ORB_D_AN] = m_an[secy];
      d[`ORB_D_SA] = 9'(sa);
      d[`ORB_D_SCI] = m_sci[secy];
      d[`ORB_D_PN] = pn[63:0];
      exp_sel.push_back(sa);
      if ((xpn ? pn[63:0] >= THR64 : pn[31:0] >= THR32) || pn[63:0] == last) begin
        exp_evt.push_back(
            sa * 4 + ((xpn ? pn[63:0] >= THR64 : pn[31:0] >= THR32) ? 2 : 0) +
                          (pn[63:0] == last ? 1 : 0));
        if (pn[63:0] == last) n_exh++;
        else n_thr++;
      end
      if (pn == last) m_exhausted[sa] = 1'b1;
      else m_next_pn[sa] = pn + 1;
      n_alloc++;
    end
    return d;
  endfunction

  // Keep only the fields that mean something for the outcome
  function automatic bit [DESC_W-1:0] visible(bit [DESC_W-1:0] d);
    bit [DESC_W-1:0] v = '0;
    v[`ORB_D_OUTCOME] = d[`ORB_D_OUTCOME];
    v[`ORB_D_GCM_EN] = d[`ORB_D_GCM_EN];
    v[`ORB_D_EAPOL] = d[`ORB_D_EAPOL];
    v[`ORB_D_SECY] = d[`ORB_D_SECY];
    v[`ORB_D_SC] = d[`ORB_D_SC];
    v[`ORB_D_SL] = d[`ORB_D_SL];
    if (d[`ORB_D_GCM_EN]) begin
      v[`ORB_D_CONF] = d[`ORB_D_CONF];
      v[`ORB_D_OFFSET] = d[`ORB_D_OFFSET];
      v[`ORB_D_TAG_LONG] = d[`ORB_D_TAG_LONG];
      v[`ORB_D_SUITE] = d[`ORB_D_SUITE];
      v[`ORB_D_ES] = d[`ORB_D_ES];
      v[`ORB_D_SCB] = d[`ORB_D_SCB];
      v[`ORB_D_AN] = d[`ORB_D_AN];
      v[`ORB_D_SA] = d[`ORB_D_SA];
      v[`ORB_D_SCI] = d[`ORB_D_SCI];
      v[`ORB_D_PN] = d[`ORB_D_PN];
    end
    return v;
  endfunction

  // Drive one beat, with a token in some of them
  bit started = 1'b0;
  task automatic drive_next();
    bit [`ORB_TOK_W-1:0] t = '0;
    bit valid;
    bit [MAX_SOF-1:0] start = '0;
    bit [MAX_SOF-1:0] eapol = '0;
    bit [MAX_SOF*2-1:0] action = '0;
    bit [MAX_SOF*6-1:0] secy = '0;
    int chan = chan_mode ? next_chan() : 0;
    int same = chan_mode ? pick_part_secy(chan) : pick_secy();
    bit [MAX_SOF*7-1:0] sof_len = '0;
    int low[$];
    bit [DESC_W-1:0] full;
    bit [DESC_W-1:0] first = '0;
    // Often repeat the previous beat's SecY index within the part
    if (chan_mode && $urandom % 2 == 0) same = 16 * chan + prev_same % 16;
    prev_same = same;
    // Leave stale fields in the token word of a beat without a token
    t = make_token();
    if ($urandom % 3 != 0) t[`ORB_T_VALID] = 1'b0;
    valid = t[`ORB_T_VALID] || ($urandom % 6 != 0);
    model_token(t);
    for (int s = 0; s < MAX_SOF && valid; s++) begin
      if ($urandom % 5 != 0) begin
        int sy = ($urandom % 2) ? same : chan_mode ? pick_part_secy(chan) : pick_secy();
        start[s] = 1'b1;
        eapol[s] = ($urandom % 20) == 0;
        action[2*s+:2] = ($urandom % 10 < 8) ? `ORB_ACT_PROTECT : 2'($urandom % 3);
        secy[6*s+:6] = 6'(sy);
        if (s > 0 && start[0] && secy[5:0] == 6'(sy) && action[1:0] == `ORB_ACT_PROTECT &&
            action[2*s+:2] == `ORB_ACT_PROTECT)
          n_same_sa++;
        full = model_frame(eapol[s], action[2*s+:2], sy);
        if (full[`ORB_D_GCM_EN]) low.push_back(4 * (sy % 16) + int'(m_an[sy]));
        if (s == 0) first = full;
        else if (first[`ORB_D_GCM_EN] && full[`ORB_D_OUTCOME] == `ORB_ETX_DROP_EXHAUSTED &&
                 first[`ORB_D_SECY] == full[`ORB_D_SECY] &&
                 first[`ORB_D_PN] == (first[`ORB_D_SUITE] >= 2 ? {64{1'b1}} : 64'hFFFF_FFFF))
          n_exh_pair++;
        exp_desc.push_back(visible(full));
      end
    end
    if (chan_mode) for (int s = 0; s < MAX_SOF; s++) sof_len[7*s+:7] = 7'($urandom % 65);
    if (valid) begin
      exp_start.push_back(start);
      exp_chan.push_back(2'(chan));
      exp_sof_len.push_back(sof_len);
      chan_beats[chan]++;
      // Count beats after a beat of another channel that used an SA with the same index in its part
      if (chan_mode && prev_chan >= 0 && prev_chan != chan)
        foreach (low[i]) if (low[i] inside {prev_low}) n_cross_pairs++;
      prev_chan = chan;
      prev_low = low;
    end
    in_chan <= 2'(chan);
    in_sof_len <= sof_len;
    in_valid <= valid;
    in_tok <= t;
    in_start <= start;
    in_eapol <= eapol;
    in_action <= action;
    in_secy <= secy;
  endtask

  // Directed beats: a token, or one protected frame of a SecY in slot 0
  bit dir_pending = 1'b0;
  bit [`ORB_TOK_W-1:0] dir_tok;
  bit dir_frame;
  int dir_secy;
  task automatic drive_directed();
    bit [MAX_SOF-1:0] start = '0;
    bit [MAX_SOF*2-1:0] action = '0;
    bit [MAX_SOF*6-1:0] secy = '0;
    model_token(dir_tok);
    if (dir_frame) begin
      start[0] = 1'b1;
      action[1:0] = `ORB_ACT_PROTECT;
      secy[5:0] = 6'(dir_secy);
      exp_desc.push_back(visible(model_frame(1'b0, `ORB_ACT_PROTECT, dir_secy)));
    end
    exp_start.push_back(start);
    exp_chan.push_back(chan_mode ? 2'(dir_secy / 16) : 2'd0);
    exp_sof_len.push_back('0);
    in_chan <= chan_mode ? 2'(dir_secy / 16) : 2'd0;
    in_sof_len <= '0;
    in_valid <= 1'b1;
    in_tok <= dir_tok;
    in_start <= start;
    in_eapol <= '0;
    in_action <= action;
    in_secy <= secy;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      in_valid <= 1'b0;
      in_tok   <= '0;
      in_start <= '0;
    end else if (adv) begin
      if (started) drive_next();
      else if (dir_pending) begin
        drive_directed();
        dir_pending <= 1'b0;
      end else begin
        in_valid <= 1'b0;
        in_tok   <= '0;
        in_start <= '0;
      end
    end
  end

  // Compare descriptors, selections, events and acknowledgements in order
  always @(posedge clk) begin
    cycle++;
    if (!rst) begin
      if (!adv) n_held++;
      if (adv && out_valid) begin
        bit [MAX_SOF-1:0] st;
        if (exp_start.size() == 0) fail("output beat with none expected");
        else begin
          st = exp_start.pop_front();
          if (out_chan !== exp_chan[0] || out_sof_len !== exp_sof_len[0])
            fail($sformatf("beat channel %0d lookahead %h, expected %0d %h", out_chan, out_sof_len,
                           exp_chan[0], exp_sof_len[0]));
          void'(exp_chan.pop_front());
          void'(exp_sof_len.pop_front());
          for (int s = 0; s < MAX_SOF; s++) begin
            if (st[s]) begin
              bit [DESC_W-1:0] e;
              bit [DESC_W-1:0] g;
              e = exp_desc.pop_front();
              g = visible(out_desc[s*DESC_W+:DESC_W]);
              if (g !== e) fail($sformatf("slot %0d descriptor\n  got %h\n  exp %h", s, g, e));
            end
          end
        end
      end
      for (int s = 0; s < MAX_SOF; s++) begin
        if (sel_valid[s]) begin
          if (!adv) fail("selection while held");
          if (exp_sel.size() == 0) fail("selection with none expected");
          else if (exp_sel.pop_front() != int'(sel_sa[9*s+:9]))
            fail($sformatf("selection of SA %0d", sel_sa[9*s+:9]));
        end
        if (pn_evt_thr[s] || pn_evt_exh[s]) begin
          int g;
          g = int'(pn_evt_sa[9*s+:9]) * 4 + (pn_evt_thr[s] ? 2 : 0) + (pn_evt_exh[s] ? 1 : 0);
          if (exp_evt.size() == 0) fail("event with none expected");
          else if (exp_evt[0] != g) fail($sformatf("event %0d, expected %0d", g, exp_evt[0]));
          if (exp_evt.size() != 0) void'(exp_evt.pop_front());
        end
      end
      if (tok_ack_valid) begin
        if (exp_ack.size() == 0) fail("acknowledgement with none expected");
        else if (exp_ack.pop_front() != int'(tok_ack_src)) fail("acknowledgement source");
      end
    end
  end

  task automatic directed(bit [`ORB_TOK_W-1:0] t, bit frame, int secy);
    dir_tok = t;
    dir_frame = frame;
    dir_secy = secy;
    dir_pending <= 1'b1;
    @(posedge clk);
    while (dir_pending) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  task automatic read_sa(int sa, output bit in_use, output bit exh, output bit [63:0] pn);
    sa_rd_addr <= 9'(sa);
    @(posedge clk);
    @(posedge clk);
    #1;
    in_use = sa_rd_in_use;
    exh = sa_rd_exhausted;
    pn = sa_rd_next_pn;
  endtask

  // Run one SA of a SecY up to its last PN, reading its state after every frame
  task automatic exhaust_sa(int secy, bit [1:0] suite);
    bit [`ORB_TOK_W-1:0] t;
    bit [63:0] last = suite[1] ? {64{1'b1}} : 64'hFFFF_FFFF;
    bit in_use;
    bit exh;
    bit [63:0] pn;
    int sa = 4 * secy + 1;
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_SECY;
    t[`ORB_T_INDEX] = 9'(secy);
    t[16+`ORB_P_PROTECT] = 1'b1;
    t[16+10+:2] = suite;
    directed(t, 1'b0, 0);
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_TXSC_AN;
    t[`ORB_T_INDEX] = 9'(secy);
    t[16+:2] = 2'd1;
    directed(t, 1'b0, 0);
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_SA_VALID;
    t[`ORB_T_INDEX] = 9'(sa);
    t[16+:64] = last - 2;
    directed(t, 1'b0, 0);
    for (int n = 0; n < 5; n++) begin
      bit [63:0] exp_pn = (n < 2) ? last - 2 + 64'(n) : last;
      read_sa(sa, in_use, exh, pn);
      if (!in_use || exh !== (n >= 3) || pn !== exp_pn || exh !== m_exhausted[sa] ||
          pn !== m_next_pn[sa])
        fail($sformatf(
             "suite %0d SA %0d after %0d frames reads in_use %0d exhausted %0d nextPN %h, expected 1 %0d %h",
             suite,
             sa,
             n,
             in_use,
             exh,
             pn,
             n >= 3,
             exp_pn
             ));
      directed('0, 1'b1, secy);
    end
    $display("etx tx_sa: suite %0d SA %0d exhausted, nextPN reads %h", suite, sa, pn);
    // A new install clears the exhausted state
    t = '0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_SA_VALID;
    t[`ORB_T_INDEX] = 9'(sa);
    t[16+:64] = 64'd7;
    directed(t, 1'b0, 0);
    read_sa(sa, in_use, exh, pn);
    if (!in_use || exh || pn !== 64'd7) fail($sformatf("suite %0d SA %0d reinstall reads %0d %0d %h",
                                                     suite, sa, in_use, exh, pn));
  endtask

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "tx_sa_default";
    void'($urandom(hash_name(seed_name)));
    if (seed_name.substr(0, 4) == "chan_") begin
      chan_mode = 1'b1;
      schedule  = seed_name.substr(5, seed_name.len() - 1);
      if (NUM_CHAN < 2) $fatal(1, "channelized mode needs the large build");
    end
    in_chan = '0;
    in_sof_len = '0;
    $display("etx tx_sa: NUM_SEG=%0d MAX_SOF=%0d NUM_SECY=%0d seed %s", NUM_SEG, MAX_SOF, NUM_SECY,
             seed_name);
    adv = 1'b0;
    sa_rd_addr = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    started <= 1'b1;
    for (int n = 0; n < 60000; n++) begin
      @(posedge clk);
      adv <= ($urandom % 4) != 0;
      if (n % 20000 == 0) $display("etx tx_sa: cycle %0d, %0d PNs allocated", n, n_alloc);
      if (errors >= 10) break;
    end
    started <= 1'b0;
    adv <= 1'b1;
    repeat (12) @(posedge clk);
    if (exp_desc.size() != 0 || exp_sel.size() != 0 || exp_evt.size() != 0 || exp_ack.size() != 0) begin
      fail($sformatf(
           "left over: %0d descriptors, %0d selections, %0d events, %0d acknowledgements",
           exp_desc.size(),
           exp_sel.size(),
           exp_evt.size(),
           exp_ack.size()
           ));
    end

    // Read back every SA through the register port
    for (int sa = 0; sa < NUM_SA; sa++) begin
      sa_rd_addr <= 9'(sa);
      @(posedge clk);
      @(posedge clk);
      #1;
      if (sa_rd_in_use !== m_in_use[sa] || sa_rd_exhausted !== m_exhausted[sa] ||
          (m_in_use[sa] && sa_rd_next_pn !== m_next_pn[sa])) begin
        fail($sformatf(
             "SA %0d reads in_use %0d exhausted %0d nextPN %h, expected %0d %0d %h",
             sa,
             sa_rd_in_use,
             sa_rd_exhausted,
             sa_rd_next_pn,
             m_in_use[sa],
             m_exhausted[sa],
             m_next_pn[sa]
             ));
      end
      if (m_exhausted[sa]) n_exh_read++;
    end

    // Exhaust one SA of each PN width and read it back after every frame
    exhaust_sa(NUM_SECY - 1, 2'd0);
    exhaust_sa(NUM_SECY - 2, 2'd3);
    if (exp_desc.size() != 0 || exp_sel.size() != 0 || exp_evt.size() != 0)
      fail("left over after the exhaustion runs");
    $display(
        "etx tx_sa: %0d PNs, %0d same-SA pairs, %0d exhaustion events, %0d not in use, %0d threshold",
        n_alloc, n_same_sa, n_exh, n_nosa, n_thr);
    $display("etx tx_sa: %0d beats where slot 0 took the last PN and slot 1 of its SA was dropped",
             n_exh_pair);
    $display("etx tx_sa: %0d SAs read back exhausted after the random run", n_exh_read);
    if (n_alloc < 1000 || (MAX_SOF > 1 && (n_same_sa < 100 || n_exh_pair < 5)) || n_exh < 20 || n_thr < 20)
      fail("too few cases of some kind");
    if (chan_mode) begin
      $display("etx tx_sa: %s order, beats per channel %0d %0d %0d %0d, %0d channel switches",
               schedule, chan_beats[0], chan_beats[1], chan_beats[2], chan_beats[3], switches);
      $display("etx tx_sa: %0d allocations behind a beat of another channel with the same SA in its part",
               n_cross_pairs);
      if (n_cross_pairs < (schedule == "runs" ? 30 : 300) || switches < 1000) fail("too few channelized cases of some kind");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
