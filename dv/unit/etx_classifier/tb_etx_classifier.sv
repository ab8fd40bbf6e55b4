// Egress classifier unit testbench

`include "orb_macsec_defs.vh"

module tb_etx_classifier;

  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  parameter int NUM_RULE = 64;

  localparam int DW = 128 * NUM_SEG;
  localparam int NUM_CHAN = NUM_RULE / 16;

  typedef struct packed {
    logic [MAX_SOF-1:0] start;
    logic [MAX_SOF-1:0] eapol;
    logic [MAX_SOF*2-1:0] action;
    logic [MAX_SOF*`ORB_SECY_W-1:0] secy;
    logic [`ORB_CHAN_W-1:0] chan;
    logic [MAX_SOF*7-1:0] sof_len;
  } result_t;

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
  logic out_valid;
  logic [DW-1:0] out_data;
  logic [NUM_SEG-1:0] out_sop;
  logic [NUM_SEG-1:0] out_eop;
  logic [4*NUM_SEG-1:0] out_empty;
  logic [NUM_SEG-1:0] out_err;
  logic [NUM_SEG-1:0] out_live;
  logic [`ORB_TOK_W-1:0] out_tok;
  logic [MAX_SOF-1:0] out_start;
  logic [MAX_SOF-1:0] out_eapol;
  logic [MAX_SOF*2-1:0] out_action;
  logic [MAX_SOF*`ORB_SECY_W-1:0] out_secy;
  logic chan_en;
  logic [`ORB_CHAN_W-1:0] in_chan;
  logic [MAX_SOF*7-1:0] in_sof_len;
  logic [`ORB_CHAN_W-1:0] out_chan;
  logic [MAX_SOF*7-1:0] out_sof_len;

  orb_etx_classifier #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_RULE(NUM_RULE),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .adv       (adv),
      .chan_en   (chan_en),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_sop    (in_sop),
      .in_eop    (in_eop),
      .in_empty  (in_empty),
      .in_err    (in_err),
      .in_live   (in_live),
      .in_tok    (in_tok),
      .in_chan   (in_chan),
      .in_sof_len(in_sof_len),
      .out_valid (out_valid),
      .out_data  (out_data),
      .out_sop   (out_sop),
      .out_eop   (out_eop),
      .out_empty (out_empty),
      .out_err   (out_err),
      .out_live  (out_live),
      .out_tok   (out_tok),
      .out_start (out_start),
      .out_eapol (out_eapol),
      .out_action(out_action),
      .out_secy  (out_secy),
      .out_chan  (out_chan),
      .out_sof_len(out_sof_len)
  );

  always #5 clk = ~clk;

  // Reference rule table, kept as fields
  bit       m_valid [NUM_RULE];
  bit [1:0] m_action[NUM_RULE];
  bit [5:0] m_secy  [NUM_RULE];
  bit [47:0] m_da[NUM_RULE], m_da_mask[NUM_RULE];
  bit [47:0] m_sa[NUM_RULE], m_sa_mask[NUM_RULE];
  bit [15:0] m_etype[NUM_RULE], m_etype_mask[NUM_RULE];
  bit [11:0] m_vid[NUM_RULE], m_vid_mask[NUM_RULE];
  bit [2:0] m_pcp[NUM_RULE], m_pcp_mask[NUM_RULE];
  bit m_tag[NUM_RULE], m_tag_mask[NUM_RULE];
  bit [1:0] m_default_action[4] = '{default: `ORB_ACT_PROTECT};
  bit [5:0] m_default_secy[4] = '{default: 6'd0};

  // Channelized mode, chosen by a seed name that starts with chan_
  bit chan_mode = 1'b0;
  string schedule = "";
  bit open_frame[4] = '{default: 1'b0};
  int chan_now = 0;
  int run_left = 0;
  int stopped = -1;
  int stop_left = 0;
  int beats_driven = 0;
  int chan_beats[4] = '{default: 0};
  int open_passed = 0;
  int mirror_hits = 0;
  int outside_hits = 0;
  int port_commits[4] = '{default: 0};
  int switches = 0;
  bit [`ORB_TOK_W-1:0] tok_pending[$];

  result_t expected[$];
  string seed_name;
  int errors = 0;
  int beats_in = 0;
  int beats_out = 0;
  int starts_checked = 0;
  int rule_hits = 0;
  int eapol_hits = 0;
  int default_hits = 0;
  int reset_default_hits = 0;
  bit port_seen[4] = '{default: 1'b0};
  longint cycle = 0;

  bit [47:0] da_pool[4] = '{48'h0180C2000003, 48'h001122334455, 48'hFFFFFFFFFFFF, 48'h3C0000000001};
  bit [47:0] sa_pool[3] = '{48'h020000000001, 48'h020000000002, 48'h0A0B0C0D0E0F};
  bit [15:0] etype_pool[6] = '{16'h0800, 16'h86DD, 16'h8100, 16'h88A8, 16'h888E, 16'h88F7};

  function automatic int unsigned hash_name(string name);
    int unsigned h = 32'h811C9DC5;
    for (int i = 0; i < name.len(); i++) h = (h ^ name[i]) * 32'h01000193;
    return h;
  endfunction

  function automatic bit [47:0] pick_mask48();
    case ($urandom % 4)
      0: return 48'd0;
      1: return {48{1'b1}};
      2: return 48'hFFFFFF000000;
      default: return 48'($urandom) << 16;
    endcase
  endfunction

  // Random rule token with values drawn from the header pools
  function automatic bit [`ORB_TOK_W-1:0] make_rule_token(int index);
    bit [`ORB_TOK_W-1:0] t = '0;
    bit [`ORB_RULE_REC_W-1:0] r = '0;
    r[`ORB_R_VALID] = ($urandom % 5) != 0;
    r[`ORB_R_ACTION] = 2'($urandom % 3);
    r[`ORB_R_SECY] = 6'($urandom);
    r[`ORB_R_DA] = da_pool[$urandom%4];
    r[`ORB_R_DA_MASK] = pick_mask48();
    r[`ORB_R_SA] = sa_pool[$urandom%3];
    r[`ORB_R_SA_MASK] = pick_mask48();
    r[`ORB_R_ETYPE] = etype_pool[$urandom%6];
    r[`ORB_R_ETYPE_MASK] = ($urandom % 2) ? 16'hFFFF : 16'h0000;
    r[`ORB_R_VID] = 12'($urandom % 4);
    r[`ORB_R_VID_MASK] = ($urandom % 3) == 0 ? 12'hFFF : 12'h000;
    r[`ORB_R_PCP] = 3'($urandom);
    r[`ORB_R_PCP_MASK] = ($urandom % 4) == 0 ? 3'h4 : 3'h0;
    r[`ORB_R_TAGGED] = 1'($urandom);
    r[`ORB_R_TAGGED_MASK] = ($urandom % 3) == 0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_RULE;
    t[`ORB_T_INDEX] = 9'(index);
    t[16+:`ORB_RULE_REC_W] = r;
    return t;
  endfunction

  function automatic bit [`ORB_TOK_W-1:0] make_port_token();
    bit [`ORB_TOK_W-1:0] t = '0;
    int c = chan_mode ? int'($urandom % NUM_CHAN) : 0;
    t[`ORB_T_VALID] = 1'b1;
    t[`ORB_T_OP] = `ORB_TOK_PORT;
    t[16+:2] = 2'($urandom % 3);
    t[16+2+:6] = 6'($urandom);
    if (chan_mode) begin
      t[`ORB_T_INDEX] = 9'(c);
      t[`ORB_T_CHAN]  = 2'(c);
    end
    return t;
  endfunction

  // Rule token of a channel's part, sometimes with the same match fields
  // queued for the same rule of every other part
  function automatic bit [`ORB_TOK_W-1:0] make_part_rule_token(int index);
    bit [`ORB_TOK_W-1:0] t = make_rule_token(index);
    bit [`ORB_TOK_W-1:0] copy;
    t[`ORB_T_CHAN] = 2'(index / 16);
    if ($urandom % 5 < 2) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (c == index / 16) continue;
        copy = t;
        copy[`ORB_T_INDEX] = 9'(16 * c + index % 16);
        copy[`ORB_T_CHAN] = 2'(c);
        copy[16+`ORB_R_VALID] = 1'b1;
        copy[16+1+:2] = 2'($urandom % 3);
        copy[16+3+:6] = 6'($urandom);
        tok_pending.push_back(copy);
      end
    end
    return t;
  endfunction

  // Apply a token to the reference table
  function automatic void model_token(bit [`ORB_TOK_W-1:0] t);
    bit [`ORB_RULE_REC_W-1:0] r;
    int index;
    if (!t[`ORB_T_VALID]) return;
    if (t[`ORB_T_OP] == `ORB_TOK_PORT) begin
      int c = chan_mode ? int'(t[`ORB_T_CHAN]) : 0;
      port_seen[c] = 1'b1;
      port_commits[c]++;
      m_default_action[c] = t[16+:2];
      m_default_secy[c] = t[18+:6];
    end else if (t[`ORB_T_OP] == `ORB_TOK_RULE) begin
      index = int'(t[`ORB_T_INDEX]);
      if (index >= NUM_RULE) return;
      r = t[16+:`ORB_RULE_REC_W];
      m_valid[index] = r[0];
      m_action[index] = r[2:1];
      m_secy[index] = r[8:3];
      m_da[index] = r[56:9];
      m_da_mask[index] = r[104:57];
      m_sa[index] = r[152:105];
      m_sa_mask[index] = r[200:153];
      m_etype[index] = r[216:201];
      m_etype_mask[index] = r[232:217];
      m_vid[index] = r[244:233];
      m_vid_mask[index] = r[256:245];
      m_pcp[index] = r[259:257];
      m_pcp_mask[index] = r[262:260];
      m_tag[index] = r[263];
      m_tag_mask[index] = r[264];
    end
  endfunction

  // Same match fields as the rule at the same place of another part
  function automatic bit mirrored(int r);
    for (int c = 0; c < NUM_CHAN; c++) begin
      int q = 16 * c + r % 16;
      if (q == r || !m_valid[q]) continue;
      if (m_da[q] == m_da[r] && m_da_mask[q] == m_da_mask[r] && m_sa[q] == m_sa[r] &&
          m_sa_mask[q] == m_sa_mask[r] && m_etype[q] == m_etype[r] &&
          m_etype_mask[q] == m_etype_mask[r] && m_vid[q] == m_vid[r] &&
          m_vid_mask[q] == m_vid_mask[r] && m_pcp[q] == m_pcp[r] &&
          m_pcp_mask[q] == m_pcp_mask[r] && m_tag[q] == m_tag[r] && m_tag_mask[q] == m_tag_mask[r])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Classify one header of a channel the slow way
  function automatic void model_classify(bit [127:0] seg, int chan, output bit eapol,
                                         output bit [1:0] action, output bit [5:0] secy);
    int first_rule = chan_mode ? 16 * chan : 0;
    int end_rule = chan_mode ? 16 * chan + 16 : NUM_RULE;
    bit [47:0] da;
    bit [47:0] sa;
    bit [15:0] etype;
    bit [15:0] tci;
    bit outer;
    for (int i = 0; i < 6; i++) begin
      da = {da[39:0], seg[8*i+:8]};
      sa = {sa[39:0], seg[8*(6+i)+:8]};
    end
    etype = {seg[96+:8], seg[104+:8]};
    tci   = {seg[112+:8], seg[120+:8]};
    outer = etype == 16'h8100 || etype == 16'h88A8;
    eapol = etype == 16'h888E;
    if (eapol) begin
      action = `ORB_ACT_BYPASS;
      secy   = chan_mode ? 6'(16 * chan) : 6'd0;
      eapol_hits++;
      return;
    end
    for (int r = first_rule; r < end_rule; r++) begin
      if (!m_valid[r]) continue;
      if ((da & m_da_mask[r]) != (m_da[r] & m_da_mask[r])) continue;
      if ((sa & m_sa_mask[r]) != (m_sa[r] & m_sa_mask[r])) continue;
      if ((etype & m_etype_mask[r]) != (m_etype[r] & m_etype_mask[r])) continue;
      if (m_tag_mask[r] && outer != m_tag[r]) continue;
      if (outer && (tci[11:0] & m_vid_mask[r]) != (m_vid[r] & m_vid_mask[r])) continue;
      if (outer && (tci[15:13] & m_pcp_mask[r]) != (m_pcp[r] & m_pcp_mask[r])) continue;
      action = m_action[r];
      secy   = m_secy[r];
      if (chan_mode) begin
        if (int'(secy[5:4]) != chan) outside_hits++;
        if (mirrored(r)) mirror_hits++;
        secy = {2'(chan), secy[3:0]};
      end
      rule_hits++;
      return;
    end
    action = m_default_action[chan];
    secy   = m_default_secy[chan];
    if (chan_mode) begin
      if (int'(secy[5:4]) != chan) outside_hits++;
      secy = {2'(chan), secy[3:0]};
    end
    default_hits++;
    if (!port_seen[chan]) reset_default_hits++;
  endfunction

  // Channel of the next beat: round robin, random or in runs of 1 to 8, with
  // one channel stopped now and then
  function automatic int next_chan();
    int c;
    if (stop_left > 0) stop_left--;
    else if (stopped >= 0) stopped = -1;
    else if (beats_driven % 1500 == 700) begin
      stopped   = int'($urandom % NUM_CHAN);
      stop_left = 100 + int'($urandom % 300);
    end
    for (int tries = 0; tries < 16; tries++) begin
      if (schedule == "round_robin") c = (chan_now + 1) % NUM_CHAN;
      else if (schedule == "runs") begin
        if (run_left > 0) begin
          c = chan_now;
          run_left--;
        end else begin
          c = int'($urandom % NUM_CHAN);
          run_left = int'($urandom % 8);
        end
      end else c = int'($urandom % NUM_CHAN);
      if (c != stopped) break;
      chan_now = c;
      run_left = 0;
    end
    if (c != chan_now) switches++;
    chan_now = c;
    return c;
  endfunction

  function automatic bit [127:0] make_header();
    bit [127:0] seg;
    bit [ 47:0] da = da_pool[$urandom%4];
    bit [ 47:0] sa = sa_pool[$urandom%3];
    bit [ 15:0] etype = etype_pool[$urandom%6];
    bit [ 15:0] tci = {3'($urandom), 1'b0, 12'($urandom % 4)};
    if ($urandom % 8 == 0) da = {$urandom, 16'($urandom)};
    for (int i = 0; i < 6; i++) begin
      seg[8*i+:8] = da[47-8*i-:8];
      seg[8*(6+i)+:8] = sa[47-8*i-:8];
    end
    seg[96+:8]  = etype[15:8];
    seg[104+:8] = etype[7:0];
    seg[112+:8] = tci[15:8];
    seg[120+:8] = tci[7:0];
    return seg;
  endfunction

  // Present a new input every advancing cycle and predict its result
  task automatic drive_next();
    result_t res;
    bit [127:0] seg;
    bit e;
    bit [1:0] a;
    bit [5:0] s;
    int slot;
    bit valid;
    bit [`ORB_TOK_W-1:0] t;
    int c;
    t = '0;
    if (chan_mode && tok_pending.size() != 0 && $urandom % 2 == 0) t = tok_pending.pop_front();
    else if ($urandom % 4 == 0)
      t = ($urandom % 6 == 0) ? make_port_token() :
          chan_mode ? make_part_rule_token($urandom % NUM_RULE) : make_rule_token($urandom % NUM_RULE);
    valid = ($urandom % 8 != 0) || t[`ORB_T_VALID];
    in_tok   <= t;
    in_valid <= valid;
    in_sop   <= '0;
    in_eop   <= '0;
    in_live  <= '0;
    res  = '0;
    slot = 0;
    model_token(t);
    if (chan_mode) begin
      drive_chan_beat(valid);
      return;
    end
    in_chan <= '0;
    in_sof_len <= '0;
    for (int k = 0; k < NUM_SEG; k++) begin
      seg = make_header();
      in_data[128*k+:128] <= seg;
      if (valid && slot < MAX_SOF && $urandom % 3 == 0) begin
        in_sop[k]  <= 1'b1;
        in_eop[k]  <= 1'b1;
        in_live[k] <= 1'b1;
        model_classify(seg, 0, e, a, s);
        res.start[slot] = 1'b1;
        res.eapol[slot] = e;
        res.action[2*slot+:2] = a;
        res.secy[6*slot+:6] = s;
        slot++;
      end
    end
    if (valid) expected.push_back(res);
  endtask

  // One beat of a channel, continuing the frame that the channel left open
  task automatic drive_chan_beat(bit valid);
    result_t res;
    bit [127:0] seg;
    bit e;
    bit [1:0] a;
    bit [5:0] s;
    int slot;
    int c;
    bit [MAX_SOF*7-1:0] sof_len;
    bit passed;
    res = '0;
    slot = 0;
    c = next_chan();
    if (!valid) c = int'($urandom % NUM_CHAN);
    sof_len = '0;
    for (int i = 0; i < MAX_SOF; i++) sof_len[7*i+:7] = 7'($urandom % 65);
    in_chan <= 2'(c);
    in_sof_len <= sof_len;
    passed = 1'b0;
    for (int o = 0; o < NUM_CHAN; o++) if (o != c && open_frame[o]) passed = 1'b1;
    for (int k = 0; k < NUM_SEG; k++) begin
      seg = make_header();
      in_data[128*k+:128] <= seg;
      if (!valid) continue;
      if (open_frame[c]) begin
        in_live[k] <= 1'b1;
        if ($urandom % 6 == 0) begin
          in_eop[k] <= 1'b1;
          open_frame[c] = 1'b0;
        end
      end else if (slot < MAX_SOF && $urandom % 3 == 0) begin
        in_sop[k]  <= 1'b1;
        in_live[k] <= 1'b1;
        if ($urandom % 2 == 0) in_eop[k] <= 1'b1;
        else open_frame[c] = 1'b1;
        model_classify(seg, c, e, a, s);
        res.start[slot] = 1'b1;
        res.eapol[slot] = e;
        res.action[2*slot+:2] = a;
        res.secy[6*slot+:6] = s;
        slot++;
      end
    end
    if (valid) begin
      res.chan = 2'(c);
      res.sof_len = sof_len;
      expected.push_back(res);
      beats_driven++;
      chan_beats[c]++;
      if (passed) open_passed++;
    end
  endtask

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Input side
  bit started = 1'b0;
  always @(posedge clk) begin
    if (rst) begin
      in_valid <= 1'b0;
      in_tok   <= '0;
      in_live  <= '0;
      in_sop   <= '0;
    end else if (started && adv) begin
      drive_next();
    end else if (adv) begin
      in_valid <= 1'b0;
      in_tok   <= '0;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst && adv && in_valid) begin
      beats_in++;
    end
  end

  // Output side: compare whatever the next stage would take
  always @(posedge clk) begin
    if (!rst && adv && out_valid) begin
      result_t e;
      result_t got;
      got.start  = out_start;
      got.eapol  = out_eapol;
      got.action = out_action;
      got.secy   = out_secy;
      got.chan   = out_chan;
      got.sof_len = out_sof_len;
      beats_out++;
      if (expected.size() == 0) begin
        fail("output beat with none expected");
      end else begin
        e = expected.pop_front();
        for (int s = 0; s < MAX_SOF; s++) begin
          if (!e.start[s]) begin
            e.action[2*s+:2] = got.action[2*s+:2];
            e.secy[6*s+:6] = got.secy[6*s+:6];
            e.eapol[s] = got.eapol[s];
          end else begin
            starts_checked++;
          end
        end
        if (got !== e) fail($sformatf("result %h, expected %h", got, e));
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "classifier_default";
    void'($urandom(hash_name(seed_name)));
    if (seed_name.substr(0, 4) == "chan_") begin
      chan_mode = 1'b1;
      schedule  = seed_name.substr(5, seed_name.len() - 1);
      if (NUM_CHAN < 2) $fatal(1, "channelized mode needs the large build");
    end
    chan_en = chan_mode;
    in_chan = '0;
    in_sof_len = '0;
    $display("etx classifier: NUM_SEG=%0d MAX_SOF=%0d NUM_RULE=%0d seed %s", NUM_SEG, MAX_SOF,
             NUM_RULE, seed_name);
    adv = 1'b0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    started <= 1'b1;
    for (int n = 0; n < 40000; n++) begin
      @(posedge clk);
      adv <= ($urandom % 5) != 0;
      if (n % 10000 == 0)
        $display(
            "etx classifier: cycle %0d, %0d beats out, %0d starts checked",
            n,
            beats_out,
            starts_checked
        );
      if (errors >= 10) break;
    end
    adv <= 1'b1;
    started <= 1'b0;
    repeat (10) @(posedge clk);
    $display("etx classifier: %0d starts checked, %0d rule hits, %0d EAPOL, %0d default",
             starts_checked, rule_hits, eapol_hits, default_hits);
    $display("etx classifier: %0d starts took the reset default before the first port token",
             reset_default_hits);
    if (rule_hits < 1000 || default_hits < 1000 || eapol_hits < 100 || reset_default_hits < 1)
      fail("too few hits of some kind");
    if (chan_mode) begin
      $display("etx classifier: %s order, beats per channel %0d %0d %0d %0d, %0d channel switches",
               schedule, chan_beats[0], chan_beats[1], chan_beats[2], chan_beats[3], switches);
      $display("etx classifier: %0d beats passed an open frame of another channel", open_passed);
      $display("etx classifier: %0d hits of rules mirrored in another part, %0d SecYs outside the part",
               mirror_hits, outside_hits);
      $display("etx classifier: port commits per channel %0d %0d %0d %0d", port_commits[0],
               port_commits[1], port_commits[2], port_commits[3]);
      if (mirror_hits < 200 || outside_hits < 500 || open_passed < 1000 || switches < 1000)
        fail("too few channelized cases of some kind");
      for (int c = 0; c < NUM_CHAN; c++)
        if (port_commits[c] < 10 || chan_beats[c] < 1000) fail("a channel saw too little");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
