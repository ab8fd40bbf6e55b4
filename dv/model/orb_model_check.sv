// Reference model self-check

module orb_model_check;
  import orb_model_pkg::*;

  int errors = 0;
  int checked = 0;
  orb_secy_model tx;
  orb_secy_model rx;
  longint stamp = 0;

  function automatic void expect_outcome(string what, orb_result res, int outcome);
    checked++;
    if (res.outcome != outcome) begin
      errors++;
      if (errors < 20) $display("FAIL %s: outcome %0d, expected %0d", what, res.outcome, outcome);
    end
  endfunction

  function automatic orb_frame plain_frame(int len, bit [47:0] sa);
    orb_frame frame = new();
    for (int i = 0; i < 6; i++) frame.data.push_back(8'h02 + 8'(i));
    for (int i = 0; i < 6; i++) frame.data.push_back(sa[47-8*i-:8]);
    frame.data.push_back(8'h08);
    frame.data.push_back(8'h00);
    while (frame.data.size() < len) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  function automatic orb_action make_action(action_kind_t kind, int index);
    orb_action action = new();
    action.kind = kind;
    action.index = index;
    action.stamp = stamp;
    return action;
  endfunction

  // Program one SecY on the transmitter and its receive SC on the receiver
  function automatic void configure(policy_t policy, sa_t sa_key, bit [1:0] an, bit [63:0] pn);
    orb_action action;
    port_t port = '{default: 0};
    action = make_action(ACT_SECY, 0);
    action.policy = policy;
    tx.apply(action);
    rx.apply(action);
    action = make_action(ACT_TXSC_AN, 0);
    action.an = an;
    tx.apply(action);
    action = make_action(ACT_SA_INSTALL, 4 * 0 + an);
    action.sa = sa_key;
    action.pn = pn;
    tx.apply(action);
    action.ingress = 1;
    rx.apply(action);
    action = make_action(ACT_RXSC, 0);
    action.rxsc = '{valid: 1, off: 0, secy: 0, sci: policy.sci};
    rx.apply(action);
    port.implicit_sci = policy.sci;
    action = make_action(ACT_PORT, 0);
    action.port = port;
    tx.apply(action);
    rx.apply(action);
  endfunction

  // Fresh transmitter and receiver with one strict GCM-AES-128 SecY that sends an SCI
  function automatic void strict_gcm128_pair(bit [1:0] an, bit [63:0] pn);
    policy_t policy = '{default: 0};
    sa_t sa_key = '{default: 0};
    policy.protect = 1;
    policy.validate = `ORB_VAL_STRICT;
    policy.replay = 1;
    policy.conf = 1;
    policy.include_sci = 1;
    policy.sci = 64'h0011_2233_4455_0001;
    sa_key.key = {128'h00112233_44556677_8899AABB_CCDDEEFF, 128'h0};
    tx = new("tx", 1, 1, 1);
    rx = new("rx", 1, 1, 1);
    configure(policy, sa_key, an, pn);
  endfunction

  // Secure a plain frame on the transmitter, as the receiver will see it
  function automatic orb_frame secure(orb_frame frame, output orb_result sent);
    orb_frame secured = new();
    stamp++;
    frame.start_cycle = stamp;
    sent = tx.egress(frame);
    secured.data = sent.data;
    secured.start_cycle = stamp;
    return secured;
  endfunction

  function automatic orb_result pass_through(orb_frame frame, output orb_result sent);
    return rx.ingress(secure(frame, sent));
  endfunction

  initial begin
    int lengths[$] = '{14, 15, 30, 45, 46, 47, 48, 59, 60, 61, 62, 64, 65, 79, 80, 100, 128, 200,
                       1518};
    automatic string path;
    automatic int fd;
    automatic bit [47:0] source = 48'h0A_1B_2C_3D_4E_5F;

    if (!$value$plusargs("VECTORS=%s", path)) path = "model_vectors.txt";
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", path);
    $display("tb_model: round trips in all suites, vectors to %s", path);
    tx = new("tx", 1, 1, 1);
    rx = new("rx", 1, 1, 1);
    tx.export_fd = fd;

    // Round trip every suite, offset and SecTAG form
    for (int combo = 0; combo < 48; combo++) begin
      automatic policy_t policy = '{default: 0};
      automatic sa_t sa_key = '{default: 0};
      policy.suite = 2'(combo % 4);
      policy.conf = (combo / 4) % 4 != 0;
      policy.offset = policy.conf ? 2'((combo / 4) % 4 - 1) : 2'(0);
      policy.include_sci = combo / 16 == 0;
      policy.use_es = combo / 16 == 1;
      policy.use_scb = combo / 16 == 2 && combo % 2 == 1;
      policy.protect = 1;
      policy.validate = `ORB_VAL_STRICT;
      policy.replay = 1;
      policy.sci = policy.use_es ? {source, 16'h0001} : {8'h02, 8'h5E, 32'($urandom), 16'h0001};
      sa_key.k256 = policy.suite[0];
      for (int i = 0; i < 8; i++) sa_key.key[32*i+:32] = $urandom;
      if (!sa_key.k256) sa_key.key[127:0] = 0;
      for (int i = 0; i < 3; i++) sa_key.salt[32*i+:32] = $urandom;
      sa_key.ssci = $urandom;
      configure(policy, sa_key, 2'(combo % 4), policy.suite[1] ? 64'h0000_0001_FFFF_FFFE : 64'd1);
      foreach (lengths[j]) begin
        automatic orb_result sent;
        automatic orb_result got;
        automatic orb_frame frame = plain_frame(lengths[j], source);
        got = pass_through(frame, sent);
        expect_outcome($sformatf("suite %0d combo %0d len %0d", policy.suite, combo, lengths[j]),
                       got, `ORB_IRX_OK);
        if (got.data != frame.data) begin
          errors++;
          $display("FAIL round trip data, combo %0d len %0d", combo, lengths[j]);
        end
        if (sent.data.size() != frame.data.size() + (policy.include_sci ? 32 : 24)) begin
          errors++;
          $display("FAIL secured length %0d for plain %0d", sent.data.size(), frame.data.size());
        end
      end
    end
    $fclose(fd);
    tx.export_fd = 0;

    // Tampering, replay and tag checks on GCM-AES-128 with an SCI
    begin
      automatic orb_result sent;
      automatic orb_result got;
      automatic orb_frame frame;
      automatic orb_frame secured;
      strict_gcm128_pair(1, 64'd5);

      // Flip one bit of the ICV
      frame = plain_frame(100, source);
      secured = secure(frame, sent);
      begin
        automatic int last = secured.data.size() - 1;
        secured.data[last] = secured.data[last] ^ 8'h01;
      end
      expect_outcome("flipped ICV", rx.ingress(secured), `ORB_IRX_NOT_VALID);

      // Replay the same frame after a good one moved lowestPN past it
      frame = plain_frame(100, source);
      got = pass_through(frame, sent);
      expect_outcome("good frame", got, `ORB_IRX_OK);
      secured = new();
      secured.data = sent.data;
      secured.start_cycle = ++stamp;
      expect_outcome("replayed frame", rx.ingress(secured), `ORB_IRX_LATE);

      // Malformed tags
      secured.data[14][7] = 1;
      expect_outcome("V set", rx.ingress(secured), `ORB_IRX_BAD_TAG);
      secured.data = sent.data;
      secured.data[14][6] = 1;
      expect_outcome("ES with SC", rx.ingress(secured), `ORB_IRX_BAD_TAG);
      secured.data = sent.data;
      secured.data[14][4] = 1;
      expect_outcome("SC with SCB", rx.ingress(secured), `ORB_IRX_BAD_TAG);
      secured.data = sent.data;
      secured.data[15] = 8'd20;
      expect_outcome("SL against length", rx.ingress(secured), `ORB_IRX_BAD_TAG);
      secured.data = sent.data;
      secured.data[20] ^= 8'h80;
      expect_outcome("unknown SCI under Strict", rx.ingress(secured), `ORB_IRX_NO_SCI);
      secured.data = sent.data;
      secured.data[14][1:0] = 2'd3;
      expect_outcome("AN without an SA", rx.ingress(secured), `ORB_IRX_NOT_USING_SA);

      // A padded runt keeps its SL
      frame = plain_frame(20, source);
      secured = secure(frame, sent);
      while (secured.data.size() < 60) secured.data.push_back(8'h00);
      got = rx.ingress(secured);
      expect_outcome("padded runt", got, `ORB_IRX_OK);
      if (got.data != frame.data) begin
        errors++;
        $display("FAIL padded runt not stripped to its plain length");
      end
      checked++;
      if (rx.irx_sc_cnt[0][`ORB_CNT_IN_PKTS_OK] != 2 || rx.irx_sc_cnt[0][`ORB_CNT_IN_PKTS_LATE] != 1 ||
          rx.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_BAD_TAG] != 4) begin
        errors++;
        $display("FAIL counters OK %0d Late %0d BadTag %0d", rx.irx_sc_cnt[0][`ORB_CNT_IN_PKTS_OK],
                 rx.irx_sc_cnt[0][`ORB_CNT_IN_PKTS_LATE], rx.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_BAD_TAG]);
      end
    end

    // An input err keeps the content of a passed frame and leaves the replay state alone
    begin
      automatic orb_result sent;
      automatic orb_result got;
      automatic orb_frame frame;
      automatic orb_frame secured;
      strict_gcm128_pair(0, 64'd1);

      // Decrypt and strip a good frame that arrives with err
      frame = plain_frame(100, source);
      secured = secure(frame, sent);
      secured.err = 1;
      got = rx.ingress(secured);
      expect_outcome("good frame with err", got, `ORB_IRX_OK);
      checked++;
      if (!got.err || got.discard || got.data != frame.data) begin
        errors++;
        $display("FAIL good frame with err: err %0d, discard %0d, %0d bytes for %0d plain", got.err,
                 got.discard, got.data.size(), frame.data.size());
      end

      // Accept the same PN again without err
      secured.err = 0;
      secured.start_cycle = ++stamp;
      expect_outcome("same PN after the errored frame", rx.ingress(secured), `ORB_IRX_OK);

      // Discard a malformed tag with err
      secured.data[14][7] = 1;
      secured.err = 1;
      secured.start_cycle = ++stamp;
      got = rx.ingress(secured);
      expect_outcome("V set with err", got, `ORB_IRX_BAD_TAG);
      checked++;
      if (!got.err || !got.discard) begin
        errors++;
        $display("FAIL V set with err: err %0d, discard %0d", got.err, got.discard);
      end

      // Count InPktsInErr in place of the outcome counters
      checked++;
      if (rx.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_IN_ERR] != 2 ||
          rx.irx_sc_cnt[0][`ORB_CNT_IN_PKTS_OK] != 1 ||
          rx.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_BAD_TAG] != 0) begin
        errors++;
        $display("FAIL counters InErr %0d OK %0d BadTag %0d",
                 rx.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_IN_ERR], rx.irx_sc_cnt[0][`ORB_CNT_IN_PKTS_OK],
                 rx.irx_secy_cnt[0][`ORB_CNT_IN_PKTS_BAD_TAG]);
      end
    end

    // Transmit exhaustion stops at the last PN
    begin
      automatic policy_t policy = '{default: 0};
      automatic sa_t sa_key = '{default: 0};
      automatic orb_result sent;
      automatic orb_frame frame;
      policy.protect = 1;
      policy.sci = 64'h1;
      configure(policy, sa_key, 0, 64'hFFFF_FFFE);
      for (int i = 0; i < 4; i++) begin
        frame = plain_frame(64, source);
        frame.start_cycle = ++stamp;
        sent = tx.egress(frame);
        expect_outcome($sformatf("exhaustion frame %0d", i), sent,
                       i < 2 ? `ORB_ETX_PROTECTED : `ORB_ETX_DROP_EXHAUSTED);
      end
    end

    $display("tb_model: %0d checks, %0d failures", checked, errors);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end
endmodule
