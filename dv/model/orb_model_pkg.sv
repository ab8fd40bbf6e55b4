// SecY reference model

package orb_model_pkg;

`include "orb_macsec_defs.vh"
`include "orb_openssl_dpi.svh"

  typedef bit [7:0] bytes_t[$];

  localparam int MAX_SECY = 64;
  localparam int MAX_RXSC = 128;
  localparam int MAX_RULE = 64;

  // Channels of the large build and the part of each table that one channel owns
  localparam int NUM_CHAN = 4;
  localparam int PART_SECY = 16;
  localparam int PART_RXSC = 32;
  localparam int PART_RULE = 16;

  // Frame on a stream
  class orb_frame;
    bytes_t data;
    bit err;
    longint start_cycle;
    longint end_cycle;
    int start_seg;
    int id;
    bit cut;
    int chan;
    longint release_cycle = -1;
    longint out_cycle = -1;

    function orb_frame copy();
      orb_frame other = new();
      other.data = data;
      other.err = err;
      other.start_cycle = start_cycle;
      other.end_cycle = end_cycle;
      other.start_seg = start_seg;
      other.id = id;
      other.cut = cut;
      other.chan = chan;
      other.release_cycle = release_cycle;
      other.out_cycle = out_cycle;
      return other;
    endfunction

    function string hex(int limit = 64);
      string text = "";
      for (int i = 0; i < data.size() && i < limit; i++) text = {text, $sformatf("%02x", data[i])};
      if (data.size() > limit) text = {text, "..."};
      return text;
    endfunction
  endclass

  typedef struct {
    bit [1:0] validate;
    bit replay;
    bit protect;
    bit include_sci;
    bit use_es;
    bit use_scb;
    bit conf;
    bit [1:0] offset;
    bit [1:0] suite;
    bit [31:0] window;
    bit [63:0] sci;
  } policy_t;

  typedef struct {
    bit valid;
    bit [1:0] action;
    bit [5:0] secy;
    bit [47:0] da;
    bit [47:0] da_mask;
    bit [47:0] sa;
    bit [47:0] sa_mask;
    bit [15:0] etype;
    bit [15:0] etype_mask;
    bit [11:0] vid;
    bit [11:0] vid_mask;
    bit [2:0] pcp;
    bit [2:0] pcp_mask;
    bit vlan_present;
    bit vlan_present_mask;
  } rule_t;

  typedef struct {
    bit in_use;
    bit k256;
    bit [255:0] key;
    bit [95:0] salt;
    bit [31:0] ssci;
    bit [64:0] next_pn;
    bit [63:0] lowest_pn;
    bit threshold;
    bit exhausted;
  } sa_t;

  typedef struct {
    bit valid;
    bit off;
    bit [5:0] secy;
    bit [63:0] sci;
  } rxsc_t;

  typedef struct {
    bit [1:0] etx_action;
    bit [5:0] etx_secy;
    bit [5:0] irx_secy;
    bit [63:0] implicit_sci;
  } port_t;

  typedef enum {
    ACT_SECY,
    ACT_TXSC_AN,
    ACT_RULE,
    ACT_PORT,
    ACT_LOWPN,
    ACT_RXSC,
    ACT_RXSC_OFF,
    ACT_SA_INVAL,
    ACT_SA_INSTALL,
    ACT_THRESHOLD
  } action_kind_t;

  // Configuration change stamped with its cycle
  class orb_action;
    action_kind_t kind;
    longint stamp;
    bit ingress;
    int index;
    policy_t policy;
    rule_t rule;
    port_t port;
    rxsc_t rxsc;
    bit [1:0] an;
    bit [63:0] pn;
    sa_t sa;
    bit [31:0] thr32;
    bit [63:0] thr64;
  endclass

  // Expected result of one frame. An ingress frame has err set when it is discarded or arrived
  // with err, and only a discarded one has undefined content.
  class orb_result;
    bit drop;
    bit err;
    bit discard;
    int outcome;
    int secy;
    int sc;
    int sa;
    bit [63:0] pn;
    bytes_t data;
    bit xpn_wrap;
    int undefined[$];
    string note;
  endclass

  // Numeric helpers
  function automatic bit [47:0] get48(const ref bytes_t f, input int at);
    bit [47:0] value = 0;
    for (int i = 0; i < 6; i++) value = {value[39:0], f[at+i]};
    return value;
  endfunction

  function automatic bit [63:0] get_be(const ref bytes_t f, input int at, input int count);
    bit [63:0] value = 0;
    for (int i = 0; i < count; i++) value = {value[55:0], f[at+i]};
    return value;
  endfunction

  function automatic void put_be(ref bytes_t f, input bit [63:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) f.push_back(value[8*i+:8]);
  endfunction

  function automatic int offset_bytes(bit [1:0] code);
    case (code)
      `ORB_OFS_30: return 30;
      `ORB_OFS_50: return 50;
      default: return 0;
    endcase
  endfunction

  function automatic bit suite_xpn(bit [1:0] suite);
    return suite[1];
  endfunction

  function automatic bit [95:0] make_iv(bit xpn, bit [63:0] sci, bit [63:0] pn, bit [31:0] ssci,
                                        bit [95:0] salt);
    if (xpn) return {ssci, pn} ^ salt;
    return {sci, pn[31:0]};
  endfunction

  // AES-GCM through OpenSSL, returns 1 on success (tag match for decrypt)
  function automatic int gcm(input bit encrypt, input bit k256, input bit [255:0] key,
                             input bit [95:0] iv, const ref bytes_t aad, const ref bytes_t text,
                             ref bytes_t out, inout bit [127:0] tag);
    int status;
    orb_dpi_reset();
    foreach (aad[i]) orb_dpi_push_aad(aad[i]);
    foreach (text[i]) orb_dpi_push_text(text[i]);
    status = orb_dpi_gcm(encrypt, k256 ? 256 : 128, key, iv, tag);
    if (status < 0) $fatal(1, "OpenSSL GCM call failed");
    out.delete();
    for (int i = 0; i < text.size(); i++) out.push_back(orb_dpi_out(i));
    if (encrypt) for (int i = 0; i < 16; i++) tag[127-8*i-:8] = orb_dpi_tag(i);
    return status;
  endfunction

  // Secure one plain frame under an SA, as a transmitting SecY does
  function automatic bytes_t protect_frame(const ref bytes_t plain, input policy_t policy,
                                           input bit [1:0] an, input sa_t sa,
                                           input bit [63:0] pn);
    return protect_frame_ec(plain, policy, an, sa, pn, policy.conf, policy.conf);
  endfunction

  // Secure a frame with E and C given apart; E alone selects encryption after the offset
  function automatic bytes_t protect_frame_ec(const ref bytes_t plain, input policy_t policy,
                                              input bit [1:0] an, input sa_t sa,
                                              input bit [63:0] pn, input bit e_bit,
                                              input bit c_bit);
    bytes_t secured;
    bytes_t aad;
    bytes_t text;
    bytes_t cipher;
    bit [127:0] tag = 0;
    bit [7:0] tci;
    int secure_len = plain.size() - 12;
    int clear;
    int status;

    // Build the header and SecTAG
    tci = 0;
    tci[6] = policy.use_es && !policy.include_sci;
    tci[5] = policy.include_sci;
    tci[4] = policy.use_scb && !policy.include_sci;
    tci[3] = e_bit;
    tci[2] = c_bit;
    tci[1:0] = an;
    for (int i = 0; i < 12; i++) secured.push_back(plain[i]);
    put_be(secured, 64'h88E5, 2);
    secured.push_back(tci);
    secured.push_back(secure_len < 48 ? 8'(secure_len) : 8'd0);
    put_be(secured, pn[31:0], 4);
    if (policy.include_sci) put_be(secured, policy.sci, 8);

    // Split the secure data into clear and encrypted parts
    aad = secured;
    clear = e_bit ? offset_bytes(policy.offset) : secure_len;
    if (clear > secure_len) clear = secure_len;
    for (int i = 0; i < clear; i++) aad.push_back(plain[12+i]);
    for (int i = clear; i < secure_len; i++) text.push_back(plain[12+i]);

    // Encrypt and append the ICV
    status = gcm(1, sa.k256, sa.key, make_iv(suite_xpn(policy.suite), policy.sci, pn, sa.ssci,
                                              sa.salt), aad, text, cipher, tag);
    for (int i = 0; i < clear; i++) secured.push_back(plain[12+i]);
    foreach (cipher[i]) secured.push_back(cipher[i]);
    for (int i = 0; i < 16; i++) secured.push_back(tag[127-8*i-:8]);
    return secured;
  endfunction

  // SecY model for both directions of one engine
  class orb_secy_model;
    string name;
    int num_secy;
    int num_rxsc;
    int num_rule;

    policy_t secy[MAX_SECY];
    bit [1:0] encoding_an[MAX_SECY];
    rule_t rules[MAX_RULE];
    port_t port;
    rxsc_t rxsc[MAX_RXSC];
    sa_t tx_sa[4*MAX_SECY];
    sa_t rx_sa[4*MAX_RXSC];
    bit [31:0] thr32;
    bit [63:0] thr64;

    longint unsigned etx_secy_cnt[MAX_SECY][`ORB_ETX_SECY_CNT];
    longint unsigned etx_sc_cnt[MAX_SECY][`ORB_ETX_SC_CNT];
    longint unsigned etx_sa_cnt[4*MAX_SECY][`ORB_ETX_SA_CNT];
    longint unsigned irx_secy_cnt[MAX_SECY][`ORB_IRX_SECY_CNT];
    longint unsigned irx_sc_cnt[MAX_RXSC][`ORB_IRX_SC_CNT];
    longint unsigned irx_sa_cnt[4*MAX_RXSC][`ORB_IRX_SA_CNT];

    longint unsigned cut_frames;

    // Channel whose part of the tables this model uses, or -1 for the whole tables of the base mode
    int chan;

    orb_action pending[$];
    int outcome_hits[2][16];
    int export_fd;

    // Every change of one watched SA in order, with the first cycle whose frames see it
    int watch_slot;
    bit watch_ingress;
    sa_t watch_log[$];
    longint watch_cycles[$];

    function new(string name, int num_secy, int num_rxsc, int num_rule);
      this.name = name;
      this.num_secy = num_secy;
      this.num_rxsc = num_rxsc;
      this.num_rule = num_rule;
      export_fd = 0;
      chan = -1;
      watch_slot = -1;
      reset();
    endfunction

    // SecY index that a frame of this model's channel uses for a SecY named by a rule, port or SC
    function int part_secy(int index);
      return chan < 0 ? index : PART_SECY * chan + index % PART_SECY;
    endfunction

    virtual function policy_t secy_policy(int index);
      return secy[index];
    endfunction

    // Return every table to its reset state
    virtual function void reset();
      policy_t blank_policy;
      rule_t blank_rule;
      sa_t blank_sa;
      rxsc_t blank_sc;
      blank_policy = '{default: 0};
      blank_rule = '{default: 0};
      blank_sa = '{default: 0};
      blank_sc = '{default: 0};
      foreach (secy[i]) secy[i] = blank_policy;
      foreach (encoding_an[i]) encoding_an[i] = 0;
      foreach (rules[i]) rules[i] = blank_rule;
      foreach (rxsc[i]) rxsc[i] = blank_sc;
      foreach (tx_sa[i]) tx_sa[i] = blank_sa;
      foreach (rx_sa[i]) rx_sa[i] = blank_sa;
      port = '{default: 0};
      thr32 = 0;
      thr64 = 0;
      pending.delete();
      clear_counters();
    endfunction

    function void clear_counters();
      foreach (etx_secy_cnt[i, j]) etx_secy_cnt[i][j] = 0;
      foreach (etx_sc_cnt[i, j]) etx_sc_cnt[i][j] = 0;
      foreach (etx_sa_cnt[i, j]) etx_sa_cnt[i][j] = 0;
      foreach (irx_secy_cnt[i, j]) irx_secy_cnt[i][j] = 0;
      foreach (irx_sc_cnt[i, j]) irx_sc_cnt[i][j] = 0;
      foreach (irx_sa_cnt[i, j]) irx_sa_cnt[i][j] = 0;
      cut_frames = 0;
    endfunction

    // Queue a change that takes effect after its stamp
    virtual function void schedule(orb_action action);
      int at = pending.size();
      while (at > 0 && pending[at-1].stamp > action.stamp) at--;
      pending.insert(at, action);
    endfunction

    // Apply every change stamped before the given cycle
    function void apply_until(longint cycle);
      while (pending.size() > 0 && pending[0].stamp < cycle) apply(pending.pop_front());
    endfunction

    virtual function void apply_all();
      while (pending.size() > 0) apply(pending.pop_front());
    endfunction

    function void apply(orb_action action);
      case (action.kind)
        ACT_SECY: secy[action.index] = action.policy;
        ACT_TXSC_AN: encoding_an[action.index] = action.an;
        ACT_RULE: rules[action.index] = action.rule;
        ACT_PORT: port = action.port;
        ACT_LOWPN: rx_sa[action.index].lowest_pn = action.pn;
        ACT_RXSC: rxsc[action.index] = action.rxsc;
        ACT_RXSC_OFF: rxsc[action.index].off = 1;
        ACT_THRESHOLD: begin
          thr32 = action.thr32;
          thr64 = action.thr64;
        end
        ACT_SA_INVAL: begin
          if (action.ingress) rx_sa[action.index].in_use = 0;
          else tx_sa[action.index].in_use = 0;
        end
        ACT_SA_INSTALL: begin
          sa_t entry = action.sa;
          entry.in_use = 1;
          entry.next_pn = {1'b0, action.pn};
          entry.lowest_pn = action.pn;
          entry.exhausted = 0;
          if (action.ingress) rx_sa[action.index] = entry;
          else begin
            entry.threshold = tx_sa[action.index].threshold;
            tx_sa[action.index] = entry;
          end
        end
        default: ;
      endcase
      if (action.kind == ACT_LOWPN) note_sa(1, action.index, action.stamp + 1);
      if (action.kind == ACT_SA_INVAL || action.kind == ACT_SA_INSTALL)
        note_sa(action.ingress, action.index, action.stamp + 1);
    endfunction

    function void note_sa(bit ingress, int slot, longint cycle);
      if (slot != watch_slot || ingress != watch_ingress) return;
      watch_log.push_back(ingress ? rx_sa[slot] : tx_sa[slot]);
      watch_cycles.push_back(cycle);
    endfunction

    // Classify an egress frame against the rule table
    function void classify(const ref bytes_t f, output bit [1:0] action, output int secy_index);
      bit vlan_present = f.size() >= 16 && (get_be(f, 12, 2) == 16'h8100 || get_be(f, 12, 2) == 16'h88A8);
      bit [47:0] da = get48(f, 0);
      bit [47:0] sa = get48(f, 6);
      bit [15:0] etype = get_be(f, 12, 2);
      bit [15:0] tci = vlan_present ? 16'(get_be(f, 14, 2)) : 16'h0;
      int first = chan < 0 ? 0 : PART_RULE * chan;
      int last = chan < 0 ? num_rule : first + PART_RULE;
      for (int i = first; i < last; i++) begin
        rule_t r = rules[i];
        bit match = r.valid;
        match &= ((da ^ r.da) & r.da_mask) == 0;
        match &= ((sa ^ r.sa) & r.sa_mask) == 0;
        match &= ((etype ^ r.etype) & r.etype_mask) == 0;
        match &= !r.vlan_present_mask || (r.vlan_present == vlan_present);
        if (vlan_present) begin
          match &= ((tci[11:0] ^ r.vid) & r.vid_mask) == 0;
          match &= ((tci[15:13] ^ r.pcp) & r.pcp_mask) == 0;
        end
        if (match) begin
          action = r.action;
          secy_index = part_secy(r.secy);
          return;
        end
      end
      action = port.etx_action;
      secy_index = part_secy(port.etx_secy);
    endfunction

    // Egress processing of one plain frame, or of a frame cut by a sop inside it
    virtual function orb_result egress(orb_frame input_frame);
      orb_result res = new();
      orb_frame frame = input_frame;
      bit [1:0] action;
      int index;
      int slot;
      policy_t policy;
      bit [63:0] max_pn;

      apply_until(frame.start_cycle);

      // A cut frame ends with one byte of undefined value and err
      if (frame.cut) begin
        frame = input_frame.copy();
        frame.data.push_back(8'h00);
        frame.err = 1;
        cut_frames++;
        res.undefined.push_back(frame.data.size() - 1);
      end
      res.err = frame.err;
      res.data = frame.data;
      res.sc = -1;
      res.sa = -1;

      // Pass EAPOL
      if (get_be(frame.data, 12, 2) == `ORB_ETYPE_EAPOL) begin
        res.outcome = `ORB_ETX_EAPOL;
        res.secy = -1;
        return count_etx(res);
      end

      // Classify
      classify(frame.data, action, index);
      res.secy = index;
      if (action == `ORB_ACT_DROP || action == 2'd3) begin
        res.drop = 1;
        res.outcome = `ORB_ETX_DROP_RULE;
        etx_secy_cnt[index][`ORB_CNT_OUT_PKTS_DROP_RULE]++;
        return count_etx(res);
      end
      policy = secy[index];
      if (action == `ORB_ACT_BYPASS || !policy.protect) begin
        res.outcome = `ORB_ETX_UNTAGGED;
        etx_secy_cnt[index][`ORB_CNT_OUT_PKTS_UNTAGGED]++;
        return count_etx(res);
      end

      // Select the SA at the encoding AN
      slot = 4 * index + encoding_an[index];
      res.sc = index;
      res.sa = slot;
      if (!tx_sa[slot].in_use) begin
        res.drop = 1;
        res.outcome = `ORB_ETX_DROP_NOSA;
        etx_secy_cnt[index][`ORB_CNT_OUT_PKTS_SA_NOT_IN_USE]++;
        return count_etx(res);
      end
      max_pn = suite_xpn(policy.suite) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'hFFFF_FFFF;
      if (tx_sa[slot].exhausted || tx_sa[slot].next_pn > {1'b0, max_pn} ||
          tx_sa[slot].next_pn == 0) begin
        res.drop = 1;
        res.outcome = `ORB_ETX_DROP_EXHAUSTED;
        etx_secy_cnt[index][`ORB_CNT_OUT_PKTS_PN_EXHAUSTED]++;
        return count_etx(res);
      end

      // Allocate the PN
      res.pn = tx_sa[slot].next_pn[63:0];
      tx_sa[slot].next_pn++;
      if (res.pn == max_pn) tx_sa[slot].exhausted = 1;
      if (res.pn >= (suite_xpn(policy.suite) ? thr64 : {32'h0, thr32}))
        tx_sa[slot].threshold = 1;
      note_sa(0, slot, frame.start_cycle);

      // Secure and count; the undefined byte of a cut frame moves behind the SecTAG and spoils the ICV
      res.data = protect_frame(frame.data, policy, encoding_an[index], tx_sa[slot], res.pn);
      if (frame.cut) begin
        res.undefined.delete();
        res.undefined.push_back(res.data.size() - 17);
        for (int i = res.data.size() - 16; i < res.data.size(); i++) res.undefined.push_back(i);
      end
      if (policy.conf) begin
        res.outcome = `ORB_ETX_ENCRYPTED;
        etx_sc_cnt[index][`ORB_CNT_OUT_PKTS_ENCRYPTED]++;
        etx_sc_cnt[index][`ORB_CNT_OUT_OCTETS_ENCRYPTED] += frame.data.size() - 12;
        etx_sa_cnt[slot][`ORB_CNT_OUT_PKTS_ENCRYPTED]++;
      end else begin
        res.outcome = `ORB_ETX_PROTECTED;
        etx_sc_cnt[index][`ORB_CNT_OUT_PKTS_PROTECTED]++;
        etx_sc_cnt[index][`ORB_CNT_OUT_OCTETS_PROTECTED] += frame.data.size() - 12;
        etx_sa_cnt[slot][`ORB_CNT_OUT_PKTS_PROTECTED]++;
      end
      if (export_fd != 0) export_vector(frame.data, res.data, policy, encoding_an[index],
                                        tx_sa[slot], res.pn);
      return count_etx(res);
    endfunction

    function orb_result count_etx(orb_result res);
      outcome_hits[0][res.outcome]++;
      return res;
    endfunction

    // Write one secured frame for the scapy and tshark checks
    function void export_vector(const ref bytes_t plain, const ref bytes_t secured,
                                input policy_t policy, input bit [1:0] an, input sa_t sa,
                                input bit [63:0] pn);
      string line;
      line = $sformatf("suite=%0d k256=%0d key=%064x salt=%024x ssci=%08x sci=%016x an=%0d pn=%016x",
                       policy.suite, sa.k256, sa.key, sa.salt, sa.ssci, policy.sci, an, pn);
      line = {line, $sformatf(" sc=%0d es=%0d scb=%0d conf=%0d offset=%0d", policy.include_sci,
                              policy.use_es, policy.use_scb, policy.conf,
                              offset_bytes(policy.offset))};
      line = {line, " plain="};
      foreach (plain[i]) line = {line, $sformatf("%02x", plain[i])};
      line = {line, " secured="};
      foreach (secured[i]) line = {line, $sformatf("%02x", secured[i])};
      $fdisplay(export_fd, "%s", line);
    endfunction

    // SA state as a snapshot reads it once the changes up to a cycle are applied
    virtual function void sa_snapshot(bit ingress, int slot, longint cycle, output bit [31:0] state,
                              output bit [63:0] next_pn, output bit [63:0] lowest_pn);
      sa_t sa;
      apply_until(cycle);
      state = 0;
      next_pn = 0;
      lowest_pn = 0;
      if (slot >= (ingress ? 4 * num_rxsc : 4 * num_secy)) return;
      sa = ingress ? rx_sa[slot] : tx_sa[slot];
      sa_view(ingress, sa, state, next_pn, lowest_pn);
    endfunction

    // Fields of a snapshot of an SA entry
    function void sa_view(bit ingress, sa_t sa, output bit [31:0] state, output bit [63:0] next_pn,
                          output bit [63:0] lowest_pn);
      state = 0;
      next_pn = 0;
      lowest_pn = 0;
      state[`ORB_SA_STATE_IN_USE] = sa.in_use;
      if (ingress) begin
        next_pn = sa.next_pn[63:0];
        lowest_pn = sa.lowest_pn;
      end else begin
        // An exhausted SA keeps reading its last PN
        state[`ORB_SA_STATE_EXHAUSTED] = sa.exhausted;
        next_pn = sa.exhausted ? 64'(sa.next_pn - 65'd1) : sa.next_pn[63:0];
      end
    endfunction

    // Find a valid receive SC by SCI
    function int find_rxsc(bit [63:0] sci);
      int first = chan < 0 ? 0 : PART_RXSC * chan;
      int last = chan < 0 ? num_rxsc : first + PART_RXSC;
      for (int i = first; i < last; i++) if (rxsc[i].valid && !rxsc[i].off && rxsc[i].sci == sci) return i;
      return -1;
    endfunction

    // Ingress processing of one secured frame. A frame cut by a sop is a frame of the cut length
    // that arrived with err.
    virtual function orb_result ingress(orb_frame frame);
      orb_result res = new();
      bytes_t f = frame.data;
      int len = f.size();
      int dsecy;
      policy_t policy;
      bit [7:0] tci;
      bit [7:0] sl;
      bit v_bit, es_bit, sc_bit, scb_bit, e_bit, c_bit;
      bit [1:0] an;
      int tag_len;
      bit [63:0] sci;
      int sc_index;
      int slot;
      bit [1:0] suite;
      bit bad;
      int secure_len;
      bit [63:0] pn;
      bit [63:0] lowest;
      bytes_t aad;
      bytes_t text;
      bytes_t plain;
      bit [127:0] icv;
      int clear;
      int status;

      // Read the default SecY only once the changes before this frame are applied
      apply_until(frame.start_cycle);
      if (frame.cut) begin
        frame = frame.copy();
        frame.err = 1;
      end
      dsecy = part_secy(port.irx_secy);
      res.sc = -1;
      res.sa = -1;
      res.secy = dsecy;

      // Untagged and EAPOL
      if (len < 14 || get_be(f, 12, 2) != 16'h88E5) begin
        res.data = f;
        if (get_be(f, 12, 2) == `ORB_ETYPE_EAPOL) begin
          res.outcome = `ORB_IRX_EAPOL;
          res.err = frame.err;
          return count_irx(res);
        end
        if (secy[dsecy].validate == `ORB_VAL_STRICT) begin
          res.outcome = `ORB_IRX_NO_TAG;
          res.discard = 1;
          return finish_irx(res, frame, dsecy, `ORB_CNT_IN_PKTS_NO_TAG, -1, -1, -1, -1);
        end
        res.outcome = `ORB_IRX_UNTAGGED;
        return finish_irx(res, frame, dsecy, `ORB_CNT_IN_PKTS_UNTAGGED, -1, -1, -1, -1);
      end

      // Parse the SecTAG
      bad = 0;
      tci = len > 14 ? f[14] : 8'h0;
      sl = len > 15 ? f[15] : 8'h0;
      {v_bit, es_bit, sc_bit, scb_bit, e_bit, c_bit, an} = tci;
      tag_len = sc_bit ? 16 : 8;
      if (len < 12 + tag_len + 16) bad = 1;
      pn = (len >= 20) ? get_be(f, 16, 4) : 64'h0;
      if (sc_bit) sci = (len >= 28) ? get_be(f, 20, 8) : 64'h0;
      else if (es_bit) sci = {get48(f, 6), 16'h0001};
      else sci = port.implicit_sci;
      sc_index = bad ? -1 : find_rxsc(sci);
      suite = sc_index >= 0 ? secy[part_secy(rxsc[sc_index].secy)].suite : secy[dsecy].suite;

      // Check the SecTAG
      if (v_bit || (es_bit && sc_bit) || (sc_bit && scb_bit)) bad = 1;
      if (sl[7:6] != 0 || sl >= 48) bad = 1;
      if (!suite_xpn(suite) && pn == 0) bad = 1;
      if (sl == 0) begin
        if (len - 12 - tag_len - 16 < 48) bad = 1;
      end else begin
        if (!(len == 12 + tag_len + sl + 16 || (len == 60 && 12 + tag_len + sl + 16 < 60)))
          bad = 1;
      end
      if (bad) begin
        res.outcome = `ORB_IRX_BAD_TAG;
        res.discard = 1;
        return finish_irx(res, frame, dsecy, `ORB_CNT_IN_PKTS_BAD_TAG, -1, -1, -1, -1);
      end
      secure_len = sl != 0 ? int'(sl) : len - 12 - tag_len - 16;

      // Look up the SC
      if (sc_index < 0) begin
        if (secy[dsecy].validate == `ORB_VAL_STRICT || c_bit) begin
          res.outcome = `ORB_IRX_NO_SCI;
          res.discard = 1;
          return finish_irx(res, frame, dsecy, `ORB_CNT_IN_PKTS_NO_SCI, -1, -1, -1, -1);
        end
        res.data = f;
        res.outcome = `ORB_IRX_UNKNOWN_SCI;
        return finish_irx(res, frame, dsecy, `ORB_CNT_IN_PKTS_UNKNOWN_SCI, -1, -1, -1, -1);
      end
      res.secy = part_secy(rxsc[sc_index].secy);
      res.sc = sc_index;
      policy = secy[res.secy];
      slot = 4 * sc_index + an;
      res.sa = slot;

      // Strip helper data
      for (int i = 0; i < 12; i++) plain.push_back(f[i]);

      // Select the SA
      if (!rx_sa[slot].in_use) begin
        if (policy.validate == `ORB_VAL_STRICT || c_bit) begin
          res.outcome = `ORB_IRX_NOT_USING_SA;
          res.discard = 1;
          return finish_irx(res, frame, res.secy, -1, `ORB_CNT_IN_PKTS_NOT_USING_SA,
                            `ORB_CNT_SA_IN_PKTS_NOT_USING_SA, -1, -1);
        end
        for (int i = 0; i < secure_len; i++) plain.push_back(f[12+tag_len+i]);
        res.data = plain;
        res.outcome = `ORB_IRX_UNUSED_SA;
        return finish_irx(res, frame, res.secy, -1, `ORB_CNT_IN_PKTS_UNUSED_SA,
                          `ORB_CNT_SA_IN_PKTS_UNUSED_SA, -1, -1);
      end

      // Recover the XPN upper half
      lowest = rx_sa[slot].lowest_pn;
      if (suite_xpn(policy.suite)) begin
        if (pn[31:0] >= lowest[31:0]) pn[63:32] = lowest[63:32];
        else pn[63:32] = lowest[63:32] + 1;
        res.xpn_wrap = pn[31:0] < lowest[31:0] && lowest[31:0] >= 32'hFFFF_0000;
      end
      res.pn = pn;

      // Replay check
      if (policy.replay && pn < lowest) begin
        res.outcome = `ORB_IRX_LATE;
        res.discard = 1;
        return finish_irx(res, frame, res.secy, -1, `ORB_CNT_IN_PKTS_LATE, -1, -1, -1);
      end

      // Unchecked frame
      if (policy.validate == `ORB_VAL_DISABLED && !c_bit) begin
        for (int i = 0; i < secure_len; i++) plain.push_back(f[12+tag_len+i]);
        res.data = plain;
        res.outcome = `ORB_IRX_UNCHECKED;
        return finish_irx(res, frame, res.secy, -1, `ORB_CNT_IN_PKTS_UNCHECKED, -1, -1, -1);
      end

      // Check the ICV
      for (int i = 0; i < 12 + tag_len; i++) aad.push_back(f[i]);
      clear = e_bit ? offset_bytes(policy.offset) : secure_len;
      if (clear > secure_len) clear = secure_len;
      for (int i = 0; i < clear; i++) aad.push_back(f[12+tag_len+i]);
      for (int i = clear; i < secure_len; i++) text.push_back(f[12+tag_len+i]);
      for (int i = 0; i < 16; i++) icv[127-8*i-:8] = f[12+tag_len+secure_len+i];
      begin
        bytes_t decrypted;
        status = gcm(0, rx_sa[slot].k256, rx_sa[slot].key,
                     make_iv(suite_xpn(policy.suite), sci, pn, rx_sa[slot].ssci,
                             rx_sa[slot].salt), aad, text, decrypted, icv);
        for (int i = 0; i < clear; i++) plain.push_back(f[12+tag_len+i]);
        if (e_bit) foreach (decrypted[i]) plain.push_back(decrypted[i]);
        else foreach (text[i]) plain.push_back(text[i]);
      end
      if (status != 1) begin
        if (policy.validate == `ORB_VAL_STRICT || c_bit) begin
          res.outcome = `ORB_IRX_NOT_VALID;
          res.discard = 1;
          return finish_irx(res, frame, res.secy, -1, `ORB_CNT_IN_PKTS_NOT_VALID,
                            `ORB_CNT_SA_IN_PKTS_NOT_VALID, -1, -1);
        end
        res.data = plain;
        res.outcome = `ORB_IRX_INVALID;
        return finish_irx(res, frame, res.secy, -1, `ORB_CNT_IN_PKTS_INVALID,
                          `ORB_CNT_SA_IN_PKTS_INVALID, -1, -1);
      end

      // Accept and update the replay state
      res.data = plain;
      if (pn < lowest) res.outcome = `ORB_IRX_DELAYED;
      else res.outcome = `ORB_IRX_OK;
      res = finish_irx(res, frame, res.secy,
                       e_bit ? `ORB_CNT_IN_OCTETS_DECRYPTED : `ORB_CNT_IN_OCTETS_VALIDATED,
                       res.outcome == `ORB_IRX_OK ? `ORB_CNT_IN_PKTS_OK : `ORB_CNT_IN_PKTS_DELAYED,
                       res.outcome == `ORB_IRX_OK ? `ORB_CNT_SA_IN_PKTS_OK : -1, secure_len,
                       slot);
      return res;
    endfunction

    // Count an ingress outcome, or InPktsInErr for an errored input
    function orb_result finish_irx(orb_result res, orb_frame frame, int secy_index, int secy_counter,
                                   int sc_counter, int sa_counter, int octets, int update_slot);
      // An errored input keeps the content and discard of its outcome
      if (frame.err) begin
        res.err = 1;
        irx_secy_cnt[secy_index][`ORB_CNT_IN_PKTS_IN_ERR]++;
        return count_irx(res);
      end
      res.err = res.discard;
      if (secy_counter >= 0) begin
        if (octets >= 0) irx_secy_cnt[secy_index][secy_counter] += octets;
        else irx_secy_cnt[secy_index][secy_counter]++;
      end
      if (sc_counter >= 0) irx_sc_cnt[res.sc][sc_counter]++;
      if (sa_counter >= 0) irx_sa_cnt[res.sa][sa_counter]++;
      if (update_slot >= 0) begin
        sa_t sa = rx_sa[update_slot];
        bit [64:0] floor;
        if (sa.next_pn < {1'b0, res.pn} + 65'd1) sa.next_pn = {1'b0, res.pn} + 65'd1;
        floor = sa.next_pn > {33'h0, secy[secy_index].window} ?
            sa.next_pn - {33'h0, secy[secy_index].window} : 65'h0;
        if (floor > {1'b0, sa.lowest_pn}) sa.lowest_pn = floor[63:0];
        rx_sa[update_slot] = sa;
        note_sa(1, update_slot, frame.start_cycle);
      end
      return count_irx(res);
    endfunction

    function orb_result count_irx(orb_result res);
      outcome_hits[1][res.outcome]++;
      return res;
    endfunction

    // Expected value of a counter, cleared as the hardware does on read
    virtual function longint unsigned read_counter(bit ingress, int kind, int index, int counter);
      longint unsigned value;
      if (!ingress) begin
        case (kind)
          `ORB_KIND_SECY: begin
            value = etx_secy_cnt[index][counter];
            etx_secy_cnt[index][counter] = 0;
          end
          `ORB_KIND_SC: begin
            value = etx_sc_cnt[index][counter];
            etx_sc_cnt[index][counter] = 0;
          end
          default: begin
            value = etx_sa_cnt[index][counter];
            etx_sa_cnt[index][counter] = 0;
          end
        endcase
      end else begin
        case (kind)
          `ORB_KIND_SECY: begin
            value = irx_secy_cnt[index][counter];
            irx_secy_cnt[index][counter] = 0;
          end
          `ORB_KIND_SC: begin
            value = irx_sc_cnt[index][counter];
            irx_sc_cnt[index][counter] = 0;
          end
          default: begin
            value = irx_sa_cnt[index][counter];
            irx_sa_cnt[index][counter] = 0;
          end
        endcase
      end
      return value;
    endfunction
  endclass

  // Model of the channelized mode: one SecY model per channel, each on its own part of the tables
  class orb_chan_model extends orb_secy_model;
    orb_secy_model parts[NUM_CHAN];

    function new(string name, int num_secy, int num_rxsc, int num_rule);
      super.new(name, num_secy, num_rxsc, num_rule);
      foreach (parts[c]) begin
        parts[c] = new($sformatf("%s.chan%0d", name, c), num_secy, num_rxsc, num_rule);
        parts[c].chan = c;
      end
    endfunction

    virtual function void reset();
      super.reset();
      foreach (parts[c]) if (parts[c] != null) parts[c].reset();
    endfunction

    // Channel that owns the entry an action writes
    function int owner(orb_action action);
      case (action.kind)
        ACT_SECY, ACT_TXSC_AN: return action.index / PART_SECY;
        ACT_RULE: return action.index / PART_RULE;
        ACT_PORT: return action.index % NUM_CHAN;
        ACT_LOWPN: return action.index / (4 * PART_RXSC);
        ACT_RXSC, ACT_RXSC_OFF: return action.index / PART_RXSC;
        ACT_SA_INVAL, ACT_SA_INSTALL:
          return action.ingress ? action.index / (4 * PART_RXSC) : action.index / (4 * PART_SECY);
        default: return -1;
      endcase
    endfunction

    // Thresholds are shared, and every other change goes to its channel alone
    virtual function void schedule(orb_action action);
      int c = owner(action);
      if (c < 0) foreach (parts[i]) parts[i].schedule(action);
      else parts[c].schedule(action);
    endfunction

    virtual function void apply_all();
      foreach (parts[c]) parts[c].apply_all();
    endfunction

    virtual function policy_t secy_policy(int index);
      return parts[index / PART_SECY].secy[index];
    endfunction

    virtual function orb_result egress(orb_frame input_frame);
      orb_result res = parts[input_frame.chan].egress(input_frame);
      return count_etx(res);
    endfunction

    virtual function orb_result ingress(orb_frame frame);
      orb_result res = parts[frame.chan].ingress(frame);
      return count_irx(res);
    endfunction

    virtual function void sa_snapshot(bit ingress, int slot, longint cycle, output bit [31:0] state,
                                      output bit [63:0] next_pn, output bit [63:0] lowest_pn);
      int c = ingress ? slot / (4 * PART_RXSC) : slot / (4 * PART_SECY);
      parts[c].sa_snapshot(ingress, slot, cycle, state, next_pn, lowest_pn);
    endfunction

    virtual function longint unsigned read_counter(bit ingress, int kind, int index, int counter);
      int c;
      case (kind)
        `ORB_KIND_SECY: c = index / PART_SECY;
        `ORB_KIND_SC: c = ingress ? index / PART_RXSC : index / PART_SECY;
        default: c = ingress ? index / (4 * PART_RXSC) : index / (4 * PART_SECY);
      endcase
      return parts[c].read_counter(ingress, kind, index, counter);
    endfunction
  endclass

endpackage
