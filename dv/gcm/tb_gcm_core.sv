// GCM core testbench

`include "orb_macsec_defs.vh"
`include "orb_gcm_core.vh"
`include "orb_openssl_dpi.svh"

module automatic tb_gcm_core;
  import orb_gcm_tb_pkg::*;

  parameter NUM_SEG = 8;
  parameter MAX_SOF = 2;
  parameter ENCRYPT = 1;
  parameter NUM_CHAN = 1;
  parameter NEXT_SEG = 0;

  localparam USER_W = 8;
  localparam NUM_SA = 24;

  bit                            clk;
  bit                            rst = 1'b1;
  bit                            adv_next;
  bit                            adv;

  bit                            chan_en;
  bit                            in_valid;
  bit  [        `ORB_CHAN_W-1:0] in_chan;
  bit  [        128*NUM_SEG-1:0] in_data;
  bit  [            NUM_SEG-1:0] in_sop;
  bit  [            NUM_SEG-1:0] in_dlast;
  bit  [          4*NUM_SEG-1:0] in_dlast_pos;
  bit  [MAX_SOF*`ORB_DESC_W-1:0] in_desc;
  bit  [             USER_W-1:0] in_user;
  bit  [                  127:0] in_next;
  bit                            in_next_dlast;
  bit  [                    3:0] in_next_dlast_pos;
  bit                            in_next_end;
  wire [            MAX_SOF-1:0] key_rd_en;
  wire [  MAX_SOF*`ORB_SA_W-1:0] key_rd_addr;
  bit  [ MAX_SOF*`ORB_KEY_W-1:0] key_rd_data;
  wire [            MAX_SOF-1:0] hpw_rd_en;
  wire [  MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr;
  bit  [ MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data;
  wire                           out_valid;
  wire [        128*NUM_SEG-1:0] out_data;
  wire [             USER_W-1:0] out_user;
  wire [        `ORB_CHAN_W-1:0] out_chan;
  wire [            NUM_SEG-1:0] out_tag_valid;
  wire [        MAX_SOF*128-1:0] out_tag;
  wire [                  127:0] out_next;
  wire                           out_next_tag_valid;

  orb_gcm_core #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .ENCRYPT (ENCRYPT),
      .USER_W  (USER_W),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(NEXT_SEG)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .adv_next          (adv_next),
      .chan_en           (chan_en),
      .in_valid          (in_valid),
      .in_chan           (in_chan),
      .in_data           (in_data),
      .in_sop            (in_sop),
      .in_dlast          (in_dlast),
      .in_dlast_pos      (in_dlast_pos),
      .in_desc           (in_desc),
      .in_user           (in_user),
      .in_next           (in_next),
      .in_next_dlast     (in_next_dlast),
      .in_next_dlast_pos (in_next_dlast_pos),
      .in_next_end       (in_next_end),
      .key_rd_en         (key_rd_en),
      .key_rd_addr       (key_rd_addr),
      .key_rd_data       (key_rd_data),
      .hpw_rd_en         (hpw_rd_en),
      .hpw_rd_addr       (hpw_rd_addr),
      .hpw_rd_data       (hpw_rd_data),
      .out_valid         (out_valid),
      .out_data          (out_data),
      .out_user          (out_user),
      .out_chan          (out_chan),
      .out_tag_valid     (out_tag_valid),
      .out_tag           (out_tag),
      .out_next          (out_next),
      .out_next_tag_valid(out_next_tag_valid)
  );

  always #5 clk = ~clk;

  // Follow the core's hold enable, one cycle behind adv_next
  always @(posedge clk) adv <= adv_next;

  // Secure association contexts
  class orb_gcm_sa;
    int index;
    bit [1:0] suite;
    bit [255:0] key;
    bit [95:0] salt;
    bit [31:0] ssci;
    bit [127:0] h;

    function int key_bits();
      return suite[0] ? 256 : 128;
    endfunction

    function bit [`ORB_KEY_W-1:0] entry();
      bit [`ORB_KEY_W-1:0] value = '0;
      value[`ORB_K_KEY]  = key;
      value[`ORB_K_SALT] = salt;
      value[`ORB_K_SSCI] = ssci;
      value[`ORB_K_K256] = suite[0];
      return value;
    endfunction
  endclass

  string seed_name;
  int frame_count;
  int min_len;
  int max_len;
  int stall_percent;
  int bubble_percent;
  int gap_percent;
  int directed;
  string kat_path;
  orb_rng rng;
  orb_gcm_packer packers[4];
  orb_gcm_sa sa_list[$];
  orb_gcm_sa sa_table[int];
  orb_gcm_frame expected[4][$];
  int chan_count;
  int order_mode;
  int stop_percent;
  int sched_chan[$];
  int sched_index[$];
  int all_open_steps;
  int four_sa_steps;
  int stop_count;
  int errors;
  int tags_seen;
  int beats_seen;
  int out_beat;
  longint cycle;
  longint cycle_limit;
  int suite_count[4];
  int sweep;
  int integrity_count;
  int past_offset_count;
  int three_frame_beats;
  int mid_reset;
  int user_base;
  int model_checks;
  int next_cases;
  int next_checked;
  int next_changed;
  int next_none;
  int next_integrity;
  int next_cont;
  int next_dlast_count;
  int next_start[8];
  int next_sci[2];
  int next_offset[3];
  int next_suite[4];
  bit next_reached[8][2][3][2];
  int next_end_cases;
  int next_end_percent;
  int next_end_tags;
  int next_end_beats;
  int next_end_followed;
  int next_end_layout[4];
  bit next_end_reached[17][2][4][2];

  // Occupancy model of the core, cleared by reset
  bit model_valid[`ORB_GCM_CORE_LATENCY];
  bit [USER_W-1:0] model_user[`ORB_GCM_CORE_LATENCY];
  bit [`ORB_CHAN_W-1:0] model_chan[`ORB_GCM_CORE_LATENCY];

  function void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  function orb_gcm_sa new_sa(int index, bit [1:0] suite, bit [255:0] key);
    orb_gcm_sa sa = new();
    bit [127:0] h;
    sa.index = index;
    sa.suite = suite;
    sa.key   = key;
    sa.salt  = {rng.next(), 32'(rng.next())};
    sa.ssci  = 32'(rng.next());
    if (orb_dpi_aes_block(sa.key_bits(), key, 128'd0, h) != 1) fail("OpenSSL AES failed");
    sa.h = h;
    sa_table[index] = sa;
    return sa;
  endfunction

  // Build the SA pool, one suite per SA. A 128-bit key keeps garbage in
  // its unused low half.
  function void make_sas();
    for (int i = 0; i < NUM_SA; i++) begin
      int index = (i * 37 + 5) % 512;
      sa_list.push_back(new_sa(index, 2'(i % 4), {rng.block(), rng.block()}));
    end
  endfunction

  // Favour short frames but reach the longest
  function int pick_length();
    int pick = rng.range(0, 99);
    int short_max = (max_len < 200) ? max_len : 200;
    int medium_max = (max_len < 1600) ? max_len : 1600;
    if (pick < 50 && short_max >= min_len) return rng.range(min_len, short_max);
    if (pick < 80 && medium_max >= min_len) return rng.range(min_len, medium_max);
    return rng.range(min_len, max_len);
  endfunction

  function bit [95:0] frame_iv(orb_gcm_frame frame, orb_gcm_sa sa);
    if (sa.suite[1]) return {sa.ssci, frame.pn} ^ sa.salt;
    return {frame.sci, frame.pn[31:0]};
  endfunction

  // Fill in the expected result of one frame with OpenSSL
  function void seal(orb_gcm_frame frame);
    orb_gcm_sa sa = sa_table[frame.sa];
    int a_len;
    int c_start;
    int c_len;
    byte unsigned plain[];
    byte unsigned cipher[];
    bit [127:0] tag;
    int ok;

    plain = frame.data;
    cipher = frame.data;
    frame.result = frame.data;
    if (!frame.gcm_en) return;
    suite_count[frame.suite]++;
    frame.layout(a_len, c_start, c_len);
    if (!frame.conf) integrity_count++;
    else if (c_len == 0) past_offset_count++;
    orb_dpi_reset();
    for (int i = 0; i < a_len; i++) orb_dpi_push_aad(int'(plain[i]));
    for (int i = 0; i < c_len; i++) orb_dpi_push_text(int'(plain[c_start+i]));
    ok = orb_dpi_gcm(1, sa.key_bits(), sa.key, frame_iv(frame, sa), 128'd0);
    if (ok != 1) fail($sformatf("OpenSSL GCM failed on frame %0d", frame.id));
    for (int i = 0; i < c_len; i++) cipher[c_start+i] = 8'(orb_dpi_out(i));
    for (int i = 0; i < 16; i++) tag[127-8*i-:8] = 8'(orb_dpi_tag(i));
    frame.tag = tag;

    if (ENCRYPT != 0) begin
      frame.data   = plain;
      frame.result = cipher;
    end else begin
      frame.data   = cipher;
      frame.result = plain;

      // Open the ciphertext as a receiver would
      orb_dpi_reset();
      for (int i = 0; i < a_len; i++) orb_dpi_push_aad(int'(cipher[i]));
      for (int i = 0; i < c_len; i++) orb_dpi_push_text(int'(cipher[c_start+i]));
      if (orb_dpi_gcm(0, sa.key_bits(), sa.key, frame_iv(frame, sa), tag) != 1)
        fail($sformatf("OpenSSL does not open frame %0d", frame.id));
    end
  endfunction

  function orb_gcm_frame base_frame(int id, orb_gcm_sa sa, int total);
    orb_gcm_frame frame = new();
    frame.id = id;
    frame.gcm_en = 1'b1;
    frame.conf = 1'b1;
    frame.offset = `ORB_OFS_0;
    frame.tag_long = 1'b0;
    frame.sa = `ORB_SA_W'(sa.index);
    frame.suite = sa.suite;
    frame.sci = rng.next();
    frame.pn = sa.suite[1] ? rng.next() : {32'd0, 32'(rng.next())};
    frame.data = new[total];
    foreach (frame.data[i]) frame.data[i] = 8'(rng.next());
    frame.dlast = total - 17;
    frame.has_dlast = 1'b1;
    return frame;
  endfunction

  function orb_gcm_frame random_frame(int id, int total);
    orb_gcm_sa sa = sa_list[rng.range(0, NUM_SA-1)];
    orb_gcm_frame frame;
    bit tag_long = rng.chance(50) && total >= 46;
    if (total < 38) total = 38;
    frame = base_frame(id, sa, total);
    frame.tag_long = tag_long;
    frame.gcm_en = rng.chance(92);
    frame.conf = rng.chance(75);
    frame.offset = 2'(rng.range(0, 2));
    frame.has_dlast = frame.gcm_en || (ENCRYPT == 0 && rng.chance(50));
    if (frame.has_dlast && rng.chance(next_end_percent)) begin
      frame.next_end = 1'b1;
      frame.next_end_dlast = rng.chance(70);
    end
    seal(frame);
    return frame;
  endfunction

  // Frames finished with the beat for GCM-AES-128 and XPN-256, both SecTAG
  // sizes, offsets 0, 30 and 50 and integrity only, with the dlast at every
  // byte of the next segment and in the beat's last segment. Short frames
  // put the end of A into the next segment.
  function void next_end_frames(ref orb_gcm_frame frames[$]);
    int id = 3000;
    for (int pick = 0; pick < 2; pick++) begin
      for (int tag_long = 0; tag_long < 2; tag_long++) begin
        for (int variant = 0; variant < 4; variant++) begin
          for (int where = 0; where <= 16; where++) begin
            for (int copy = 0; copy < 2; copy++) begin
              orb_gcm_sa sa = sa_list[pick*3];
              int header = tag_long ? 28 : 20;
              int dlast_seg = rng.chance(60) ? rng.range(1, 6) : rng.range(7, 3 * NUM_SEG + 8);
              int dlast = 16 * dlast_seg + ((where < 16) ? where : rng.range(0, 15));
              orb_gcm_frame frame;
              while (dlast < header + 1) dlast += 16;
              frame = base_frame(id++, sa, dlast + 17);
              frame.tag_long = 1'(tag_long);
              frame.conf = variant != 3;
              frame.offset = (variant == 3) ? 2'(rng.range(0, 2)) : 2'(variant);
              frame.next_end = 1'b1;
              frame.next_end_dlast = where < 16;
              seal(frame);
              frames.push_back(frame);
            end
          end
        end
      end
    end
  endfunction

  // Frames whose ICV starts in the last segment of a beat, right after
  // their last C byte, for every suite, offset and SecTAG size
  function void straddle_frames(ref orb_gcm_frame frames[$]);
    int id = 0;
    for (int suite = 0; suite < 4; suite++) begin
      for (int offset = 0; offset < 3; offset++) begin
        for (int tag_long = 0; tag_long < 2; tag_long++) begin
          for (int pos = 0; pos < 15; pos++) begin
            orb_gcm_sa sa = sa_list[suite];
            int header = tag_long ? 28 : 20;
            int base = header + 50 + 16 * rng.range(0, 40);
            int dlast = base - base % 16 + pos;
            orb_gcm_frame frame;
            if (dlast < header + 51) dlast += 16;
            frame = base_frame(id++, sa, dlast + 17);
            frame.tag_long = 1'(tag_long);
            frame.offset = 2'(offset);
            seal(frame);
            frames.push_back(frame);
          end
        end
      end
    end
  endfunction

  // Frames that run into the next beat from every start segment, for both
  // SecTAG sizes, every offset, GCM-AES-128 and XPN-256: C through the next
  // segment, dlast in it, and integrity only
  function void next_frames(ref orb_gcm_frame frames[$], ref int starts[$]);
    int id = 2000;
    for (int start = 0; start < NUM_SEG; start++) begin
      for (int tag_long = 0; tag_long < 2; tag_long++) begin
        for (int offset = 0; offset < 3; offset++) begin
          for (int pick = 0; pick < 2; pick++) begin
            for (int kind = 0; kind < 3; kind++) begin
              orb_gcm_sa sa = sa_list[pick*3];
              int boundary = 16 * (NUM_SEG - start);
              int dlast;
              orb_gcm_frame frame;
              if (kind == 1) dlast = boundary + rng.range(0, 15);
              else dlast = boundary + 16 + rng.range(0, 16 * NUM_SEG);
              if (dlast < 21) dlast = 21;
              frame = base_frame(id++, sa, dlast + 17);
              frame.tag_long = 1'(tag_long);
              frame.offset = 2'(offset);
              frame.conf = kind != 2;
              seal(frame);
              frames.push_back(frame);
              starts.push_back(start);
            end
          end
        end
      end
    end
  endfunction

  // Known-answer vectors whose A is a secured header
  function void kat_frames(ref orb_gcm_frame frames[$]);
    orb_gcm_kat list[$];
    if (read_kat(kat_path, list) <= 0) begin
      fail($sformatf("cannot read %s", kat_path));
      return;
    end
    foreach (list[i]) begin
      orb_gcm_kat kat = list[i];
      orb_gcm_sa sa;
      orb_gcm_frame frame;
      int size;
      if (kat.aad.size() != 20 || kat.cipher.size() == 0) continue;
      sa = new_sa(400 + i, kat.key_bits == 256 ? `ORB_SUITE_AES256 : `ORB_SUITE_AES128, kat.key);
      if (sa.h != kat.h) fail($sformatf("%s: H %h, listed %h", kat.name, sa.h, kat.h));
      size = kat.aad.size() + kat.cipher.size();
      frame = base_frame(1000 + i, sa, size + 16);
      frame.sci = kat.iv[95:32];
      frame.pn = {32'd0, kat.iv[31:0]};
      foreach (kat.aad[j]) frame.data[j] = kat.aad[j];
      frame.result = new[frame.data.size()];
      for (int j = 0; j < frame.data.size(); j++) begin
        frame.result[j] = frame.data[j];
      end
      for (int j = 0; j < kat.cipher.size(); j++) begin
        frame.data[20+j]   = (ENCRYPT != 0) ? kat.plain[j] : kat.cipher[j];
        frame.result[20+j] = (ENCRYPT != 0) ? kat.cipher[j] : kat.plain[j];
      end
      frame.tag = kat.tag;
      suite_count[frame.suite]++;
      $display("known answer %s through the core", kat.name);
      frames.push_back(frame);
    end
  endfunction

  // Key and H-power memories answer one cycle after a read, garbage otherwise.
  // A read in reset is not checked, because the core's read enables hold their
  // power-up state until the first reset edge.
  always @(posedge clk) begin
    for (int s = 0; s < MAX_SOF; s++) begin
      if (key_rd_en[s]) begin
        int index = int'(key_rd_addr[s*`ORB_SA_W+:`ORB_SA_W]);
        if (!sa_table.exists(index)) begin
          if (!rst) fail($sformatf("key read of unused SA %0d", index));
        end else begin
          key_rd_data[s*`ORB_KEY_W+:`ORB_KEY_W] <= sa_table[index].entry();
        end
      end else begin
        key_rd_data[s*`ORB_KEY_W+:`ORB_KEY_W] <= {
          rng.block(), rng.block(), rng.block(), rng.block()
        };
      end
      if (hpw_rd_en[s]) begin
        int index = int'(hpw_rd_addr[s*`ORB_SA_W+:`ORB_SA_W]);
        if (!sa_table.exists(index)) begin
          if (!rst) fail($sformatf("H-power read of unused SA %0d", index));
        end else begin
          hpw_rd_data[s*`ORB_HPW_W+:`ORB_HPW_W] <= hpw_entry(sa_table[index].h);
        end
      end else begin
        for (int w = 0; w < `ORB_HPW_W / 128; w++)
        hpw_rd_data[s*`ORB_HPW_W+128*w+:128] <= rng.block();
      end
    end
  end

  // Check the control outputs on every cycle against the occupancy model, so
  // that nothing from before a reset can come out after it
  always @(posedge clk) begin
    if (!rst) begin
      bit tail_valid = model_valid[`ORB_GCM_CORE_LATENCY-1];
      bit [USER_W-1:0] tail_user = model_user[`ORB_GCM_CORE_LATENCY-1];
      if (out_valid !== tail_valid)
        fail($sformatf("cycle %0d: out_valid %b, model %b", cycle, out_valid, tail_valid));
      if (out_user !== tail_user)
        fail($sformatf("cycle %0d: out_user %h, model %h", cycle, out_user, tail_user));
      if (tail_valid && out_chan !== model_chan[`ORB_GCM_CORE_LATENCY-1])
        fail($sformatf(
             "cycle %0d: out_chan %0d, model %0d",
             cycle,
             out_chan,
             model_chan[`ORB_GCM_CORE_LATENCY-1]
             ));
      if (!tail_valid && out_tag_valid !== '0)
        fail($sformatf("cycle %0d: tag marks %b on an empty slot", cycle, out_tag_valid));
      if (!tail_valid && out_next_tag_valid !== 1'b0)
        fail($sformatf("cycle %0d: next-segment tag on an empty slot", cycle));
      if (NEXT_SEG == 0 && out_next_tag_valid !== 1'b0)
        fail($sformatf("cycle %0d: next-segment tag without NEXT_SEG", cycle));
      model_checks++;
    end
    if (rst) begin
      foreach (model_valid[i]) begin
        model_valid[i] <= 1'b0;
        model_user[i]  <= '0;
        model_chan[i]  <= '0;
      end
    end else if (adv) begin
      model_valid[0] <= in_valid;
      model_user[0]  <= in_user;
      model_chan[0]  <= chan_en ? in_chan : '0;
      for (int i = 1; i < `ORB_GCM_CORE_LATENCY; i++) begin
        model_valid[i] <= model_valid[i-1];
        model_user[i]  <= model_user[i-1];
        model_chan[i]  <= model_chan[i-1];
      end
    end
  end

  // Compare every output beat and tag
  always @(posedge clk) begin
    cycle++;
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("FAIL");
      $finish;
    end
    if (!rst && adv && out_valid && out_beat >= sched_chan.size()) begin
      fail($sformatf("beat %0d: more beats out than in", out_beat));
    end else if (!rst && adv && out_valid) begin
      int slot = 0;
      int chan = sched_chan[out_beat];
      int index = sched_index[out_beat];
      orb_gcm_beat beat = packers[chan].beats[index];
      if (out_chan != `ORB_CHAN_W'(chan))
        fail($sformatf("beat %0d: channel %0d, expected %0d", out_beat, out_chan, chan));
      for (int k = 0; k < NUM_SEG; k++) begin
        if (out_data[128*k+:128] != beat.result_seg[k])
          fail($sformatf(
               "beat %0d (channel %0d beat %0d) segment %0d: data %h, expected %h",
               out_beat,
               chan,
               index,
               k,
               out_data[128*k+:128],
               beat.result_seg[k]
               ));
        if (out_tag_valid[k]) begin
          if (expected[chan].size() == 0) begin
            fail($sformatf("beat %0d segment %0d: tag with no frame", out_beat, k));
          end else begin
            orb_gcm_frame frame = expected[chan].pop_front();
            bit [127:0] tag = out_tag[128*slot+:128];
            if (frame.tag_beat != index || frame.tag_seg != k)
              fail($sformatf(
                   "frame %0d: tag at channel %0d beat %0d segment %0d, expected %0d/%0d",
                   frame.id,
                   chan,
                   index,
                   k,
                   frame.tag_beat,
                   frame.tag_seg
                   ));
            if (tag != frame.tag)
              fail($sformatf(
                   "frame %0d (%0d bytes, suite %0d, conf %0d, offset %0d, long %0d): tag %h, expected %h",
                   frame.id,
                   frame.data.size(),
                   frame.suite,
                   frame.conf,
                   frame.offset,
                   frame.tag_long,
                   tag,
                   frame.tag
                   ));
            tags_seen++;
          end
          slot++;
        end
      end
      if (out_next_tag_valid) begin
        check_next_tag(beat, chan, index, slot);
        slot++;
      end
      check_next(beat, chan, index);
      if (out_user != USER_W'(out_beat + user_base))
        fail($sformatf("beat %0d: user %h", out_beat, out_user));
      if (slot > MAX_SOF) fail($sformatf("beat %0d has %0d tags", out_beat, slot));
      out_beat++;
    end
  end

  // List counts in decimal
  function string counts(int values[]);
    string text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : "/", $sformatf("%0d", values[i])};
    return text;
  endfunction

  // Check the tag of the frame finished from the next segment, in the slot
  // after the beat's other tags
  function void check_next_tag(orb_gcm_beat beat, int chan, int index, int slot);
    orb_gcm_frame frame;
    bit [127:0] tag = out_tag[128*slot+:128];
    if (slot >= MAX_SOF) begin
      fail($sformatf("channel %0d beat %0d: next-segment tag past slot %0d", chan, index, slot));
      return;
    end
    if (expected[chan].size() == 0) begin
      fail($sformatf("channel %0d beat %0d: next-segment tag with no frame", chan, index));
      return;
    end
    frame = expected[chan].pop_front();
    if (frame.tag_beat != index || frame.tag_seg != NUM_SEG)
      fail($sformatf(
           "frame %0d: tag from the next segment of channel %0d beat %0d, expected %0d/%0d",
           frame.id,
           chan,
           index,
           frame.tag_beat,
           frame.tag_seg
           ));
    if (tag != frame.tag)
      fail($sformatf(
           "frame %0d (%0d bytes, dlast %0d, suite %0d, conf %0d, offset %0d, long %0d) finished from the next segment: tag %h, expected %h",
           frame.id,
           frame.data.size(),
           frame.dlast,
           frame.suite,
           frame.conf,
           frame.offset,
           frame.tag_long,
           tag,
           frame.tag
           ));
    tags_seen++;
    next_end_tags++;
  endfunction

  // Count the layouts of frames finished with a beat: the next segment all A,
  // A then C, C only in one block and C over two blocks
  function void count_next_end(orb_gcm_frame frame);
    int a_len;
    int c_start;
    int c_len;
    int first = 16 * (frame.dlast / 16);
    int kind;
    int where = frame.next_end_dlast ? frame.dlast % 16 : 16;
    int variant = frame.conf ? int'(frame.offset) : 3;
    frame.layout(a_len, c_start, c_len);
    if (!frame.gcm_en) return;
    if (frame.next_end_dlast) begin
      if (c_len == 0) kind = 0;
      else if (c_start >= first) kind = 1;
      else if (frame.dlast % 16 < a_len % 16) kind = 2;
      else kind = 3;
      next_end_layout[kind]++;
    end
    if (frame.suite == `ORB_SUITE_AES128 || frame.suite == `ORB_SUITE_XPN256)
      next_end_reached[where][frame.tag_long][variant][frame.suite[1]] = 1'b1;
  endfunction

  // Count beats that finish a frame, and those whose channel's next beat
  // starts a frame after the idle head
  function void count_next_end_beats();
    for (int c = 0; c < chan_count; c++) begin
      foreach (packers[c].beats[b]) begin
        if (packers[c].beats[b].next_end) begin
          next_end_beats++;
          if (b + 1 < packers[c].beats.size() && packers[c].beats[b+1].start.size() != 0)
            next_end_followed++;
        end
      end
    end
  endfunction

  // Check the next segment beside each output beat, and count its cases
  function void check_next(orb_gcm_beat beat, int chan, int index);
    orb_gcm_frame frame = beat.end_frame;
    bit [127:0] expected_next = (NEXT_SEG != 0) ? beat.next_result : 128'd0;
    int a_len;
    int c_start;
    int c_len;
    int first;
    if (out_next != expected_next)
      fail($sformatf(
           "channel %0d beat %0d: next segment %h, expected %h (in %h, frame %0d)",
           chan,
           index,
           out_next,
           expected_next,
           beat.next_in,
           frame == null ? -1 : frame.id
           ));
    next_checked++;
    if (beat.next_result != beat.next_in) next_changed++;
    if (frame == null) begin
      next_none++;
      return;
    end
    if (!frame.gcm_en) return;
    if (!frame.conf) next_integrity++;
    frame.layout(a_len, c_start, c_len);
    first = 16 * beat.end_index;
    if (c_len == 0 || c_start > first + 15 || c_start + c_len <= first) return;
    if (frame.first_beat == index) begin
      next_start[frame.start_seg]++;
      if (frame.suite == `ORB_SUITE_AES128 || frame.suite == `ORB_SUITE_XPN256)
        next_reached[frame.start_seg][frame.tag_long][frame.offset][frame.suite[1]] = 1'b1;
    end else begin
      next_cont++;
    end
    next_sci[frame.tag_long]++;
    next_offset[frame.offset]++;
    next_suite[frame.suite]++;
    if (beat.next_dlast) next_dlast_count++;
  endfunction

  // Drive scheduled beats first to last, the first lead ones without a stall or
  // bubble. The enable is chosen a cycle ahead, and adv tells whether this cycle moves.
  task automatic drive(int first, int last, int lead);
    int index = first;
    while (index < last) begin
      bit moves = adv;
      adv_next = !rng.chance(stall_percent) || index < lead;
      if (rng.chance(bubble_percent) && index >= lead) begin
        in_valid = 1'b0;
        in_chan = chan_en ? `ORB_CHAN_W'(rng.next()) : '0;
        in_data = {NUM_SEG{rng.block()}};
        in_sop = NUM_SEG'(rng.next());
        in_dlast = NUM_SEG'(rng.next());
        in_next = rng.block();
        in_next_dlast = rng.chance(50);
        in_next_dlast_pos = 4'(rng.next());
        in_next_end = rng.chance(50);
      end else begin
        orb_gcm_beat beat = packers[sched_chan[index]].beats[sched_index[index]];
        in_valid = 1'b1;
        in_chan  = `ORB_CHAN_W'(sched_chan[index]);
        in_desc  = '0;
        for (int k = 0; k < NUM_SEG; k++) begin
          in_data[128*k+:128] = beat.seg[k];
          in_sop[k] = beat.sop[k];
          in_dlast[k] = beat.dlast[k];
          in_dlast_pos[4*k+:4] = beat.pos[k];
        end
        foreach (beat.start[s]) in_desc[s*`ORB_DESC_W+:`ORB_DESC_W] = beat.start[s].desc();
        in_next = beat.next_in;
        in_next_dlast = beat.next_dlast;
        in_next_dlast_pos = beat.next_pos;

        // Mark a beat without a frame open at its end now and then, which
        // must change nothing
        in_next_end = beat.next_end ||
            (beat.end_frame == null && next_end_percent != 0 && rng.chance(30));
        in_user = USER_W'(index + user_base);
        index++;
      end

      // Hold the beat until a cycle with advance
      @(negedge clk);
      while (!moves) begin
        moves = adv;
        adv_next = !rng.chance(stall_percent);
        @(negedge clk);
      end
      if (index % 1000 == 0 && in_valid)
        $display("beat %0d of %0d in, %0d tags checked", index, sched_chan.size(), tags_seen);
    end
    in_valid = 1'b0;
    adv_next = 1'b1;
  endtask

  // Pick the channel of every input beat. Order 0 is round robin, 1 random,
  // 2 runs of 1 to 8 beats and 3 changes among them every 50 to 400 beats. A
  // channel can also be stopped for 16 to 256 beats of the others.
  function void build_schedule();
    int next[4];
    int left = 0;
    int last_chan = chan_count - 1;
    int run = 0;
    int mode = (order_mode == 3) ? 0 : order_mode;
    int mode_left = rng.range(50, 400);
    int stopped = -1;
    int stop_left = 0;
    int open_sa_index[4][$];

    sched_chan.delete();
    sched_index.delete();
    for (int c = 0; c < chan_count; c++) begin
      next[c] = 0;
      left += packers[c].beats.size();
      packers[c].attach_next();

      // Note the suite of the frame left open after each beat, or -1
      for (int b = 0; b < packers[c].beats.size(); b++) open_sa_index[c].push_back(-1);
    end
    for (int c = 0; c < chan_count; c++) begin
      foreach (packers[c].beats[b]) begin
        foreach (packers[c].beats[b].start[f]) begin
          orb_gcm_frame frame = packers[c].beats[b].start[f];
          for (int i = frame.first_beat; i < frame.last_beat; i++) begin
            open_sa_index[c][i] = frame.gcm_en ? int'(frame.sa) : -1;
          end
        end
      end
    end

    while (left > 0) begin
      int chan;
      int live [$];

      // Stop and restart channels
      if (stopped >= 0 && --stop_left <= 0) stopped = -1;
      if (stopped < 0 && chan_count > 1 && rng.chance(stop_percent)) begin
        stopped   = rng.range(0, chan_count - 1);
        stop_left = rng.range(16, 256);
        stop_count++;
      end
      for (int c = 0; c < chan_count; c++) begin
        if (next[c] < packers[c].beats.size() && c != stopped) live.push_back(c);
      end
      if (live.size() == 0) live.push_back(stopped);

      // Change the order now and then
      if (order_mode == 3 && --mode_left <= 0) begin
        mode = rng.range(0, 2);
        mode_left = rng.range(50, 400);
      end

      chan = live[0];
      case (mode)
        0: begin
          foreach (live[i]) begin
            if (live[i] > last_chan) begin
              chan = live[i];
              break;
            end
          end
        end
        1: chan = live[rng.range(0, live.size()-1)];
        default: begin
          bit still = 1'b0;
          foreach (live[i]) if (live[i] == last_chan) still = 1'b1;
          if (run > 0 && still) begin
            chan = last_chan;
            run--;
          end else begin
            chan = live[rng.range(0, live.size()-1)];
            run  = rng.range(0, 7);
          end
        end
      endcase
      sched_chan.push_back(chan);
      sched_index.push_back(next[chan]);
      next[chan]++;
      last_chan = chan;
      left--;

      // Count beats after which every channel has a frame open, and those with
      // four different SAs open
      if (chan_count > 1) begin
        int open_sa[$];
        for (int c = 0; c < chan_count; c++) begin
          if (next[c] > 0 && next[c] <= open_sa_index[c].size() && open_sa_index[c][next[c]-1] >= 0)
            open_sa.push_back(open_sa_index[c][next[c]-1]);
        end
        if (open_sa.size() == chan_count) begin
          all_open_steps++;
          if (open_sa.unique().size() == chan_count) four_sa_steps++;
        end
      end
    end
  endfunction

  // Place a frame on the bus of its channel
  function void place(orb_gcm_frame frame, bit align_end = 1'b0, int start_at = -1);
    frame.chan = (chan_count > 1) ? rng.range(0, chan_count - 1) : 0;
    packers[frame.chan].add(frame, align_end, start_at);
  endfunction

  function void new_packers();
    for (int c = 0; c < 4; c++) packers[c] = new(NUM_SEG, MAX_SOF, rng, gap_percent);
  endfunction

  function int beat_total();
    int total = 0;
    for (int c = 0; c < chan_count; c++) total += packers[c].beats.size();
    return total;
  endfunction

  function int expected_total();
    int total = 0;
    for (int c = 0; c < 4; c++) total += expected[c].size();
    return total;
  endfunction

  // Reset in the middle of traffic, with the enable and the inputs random
  task automatic pulse_reset(int cycles);
    $display("reset for %0d cycles with %0d beats out", cycles, out_beat);
    rst = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      adv_next = rng.chance(50) || i == cycles - 1;
      in_valid = rng.chance(50);
      in_sop   = NUM_SEG'(rng.next());
      in_dlast = NUM_SEG'(rng.next());
      in_user  = USER_W'(rng.next());
      @(negedge clk);
    end
    rst = 1'b0;
  endtask

  initial begin
    orb_gcm_frame frames[$];
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "gcm_default";
    if (!$value$plusargs("FRAMES=%d", frame_count)) frame_count = 300;
    if (!$value$plusargs("MINLEN=%d", min_len)) min_len = 38;
    if (!$value$plusargs("MAXLEN=%d", max_len)) max_len = 9248;
    if (!$value$plusargs("STALL=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("BUBBLE=%d", bubble_percent)) bubble_percent = 10;
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 15;
    if (!$value$plusargs("DIRECTED=%d", directed)) directed = 0;
    if (!$value$plusargs("KAT=%s", kat_path)) kat_path = "";
    if (!$value$plusargs("SWEEP=%d", sweep)) sweep = 0;
    if (!$value$plusargs("MIDRESET=%d", mid_reset)) mid_reset = 0;
    if (!$value$plusargs("CHANNELS=%d", chan_count)) chan_count = 1;
    if (!$value$plusargs("ORDER=%d", order_mode)) order_mode = 3;
    if (!$value$plusargs("STOP=%d", stop_percent)) stop_percent = 0;
    if (!$value$plusargs("NEXTCASES=%d", next_cases)) next_cases = 0;
    if (!$value$plusargs("NEXTEND=%d", next_end_percent)) next_end_percent = 0;
    if (next_end_percent != 0 && NEXT_SEG == 0) begin
      $display("ERROR: frames finished with the beat need NEXT_SEG");
      $display("FAIL");
      $finish;
    end
    next_end_cases = next_end_percent;
    rng = new(seed_name);
    $display(
        "orb_gcm_core NUM_SEG=%0d MAX_SOF=%0d ENCRYPT=%0d NUM_CHAN=%0d NEXT_SEG=%0d latency %0d seed %s",
        NUM_SEG, MAX_SOF, ENCRYPT, NUM_CHAN, NEXT_SEG, `ORB_GCM_CORE_LATENCY, seed_name);
    if (chan_count < 1 || chan_count > NUM_CHAN || chan_count > 4) begin
      $display("ERROR: %0d channels asked of a core with %0d", chan_count, NUM_CHAN);
      $display("FAIL");
      $finish;
    end
    chan_en = chan_count > 1;
    if (chan_en)
      $display(
          "channelized mode, %0d channels, order %0d, stop %0d%%",
          chan_count,
          order_mode,
          stop_percent
      );

    make_sas();
    if (kat_path != "") kat_frames(frames);
    new_packers();
    foreach (frames[i]) place(frames[i]);
    if (directed != 0) begin
      orb_gcm_frame straddle[$];
      straddle_frames(straddle);
      foreach (straddle[i]) place(straddle[i], 1'b1);
      frames = {frames, straddle};
      $display("%0d frames with the ICV across a beat boundary", straddle.size());
    end
    if (next_cases != 0) begin
      orb_gcm_frame runs[$];
      int starts[$];
      next_frames(runs, starts);
      foreach (runs[i]) place(runs[i], 1'b0, starts[i]);
      frames = {frames, runs};
      $display("%0d frames into the next beat from every start segment", runs.size());
    end
    if (next_end_cases != 0) begin
      orb_gcm_frame finished[$];
      next_end_frames(finished);
      foreach (finished[i]) place(finished[i]);
      frames = {frames, finished};
      $display("%0d frames finished with the beat, dlast in the next or the last segment",
               finished.size());
    end
    if (sweep != 0) begin
      $display("every length from %0d to %0d bytes", min_len, max_len);
      for (int length = min_len; length <= max_len; length++) begin
        orb_gcm_frame frame = random_frame(length, length);
        place(frame);
        frames.push_back(frame);
      end
    end else begin
      for (int i = 0; i < frame_count; i++) begin
        orb_gcm_frame frame = random_frame(i, pick_length());
        place(frame);
        frames.push_back(frame);
      end
    end
    build_schedule();

    // Count beats that carry a frame from before and two new ones
    for (int c = 0; c < chan_count; c++) begin
      foreach (packers[c].beats[i]) begin
        if (packers[c].beats[i].start.size() == MAX_SOF && !packers[c].beats[i].sop[0])
          three_frame_beats++;
      end
    end
    foreach (frames[i]) if (frames[i].gcm_en) expected[frames[i].chan].push_back(frames[i]);
    foreach (frames[i]) if (frames[i].next_end) count_next_end(frames[i]);
    count_next_end_beats();
    $display("%0d frames, %0d with a tag, %0d beats, suites %0d/%0d/%0d/%0d", frames.size(),
             expected_total(), sched_chan.size(), suite_count[0], suite_count[1], suite_count[2],
             suite_count[3]);
    $display("%0d integrity only, %0d with the offset past the data, %0d beats with %0d frames",
             integrity_count, past_offset_count, three_frame_beats, MAX_SOF + 1);
    if (chan_en)
      $display(
          "%0d beats with every channel open, %0d of them with %0d different SAs, %0d stops",
          all_open_steps,
          four_sa_steps,
          chan_count,
          stop_count
      );
    cycle_limit = cycle + 64'(sched_chan.size()) * 20 + 1000;

    repeat (3) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    if (mid_reset != 0) begin
      orb_gcm_frame late[$];
      int cut = sched_chan.size() / 2;

      // Drive half, then reset with the rest of the first frames in flight
      drive(0, cut, 0);
      pulse_reset(rng.range(1, 4));

      // Frames for after the reset, back to back from its first cycle
      new_packers();
      for (int c = 0; c < 4; c++) expected[c].delete();
      for (int i = 0; i < frame_count; i++) begin
        orb_gcm_frame frame = random_frame(5000 + i, pick_length());
        place(frame);
        late.push_back(frame);
      end
      foreach (late[i]) if (late[i].gcm_en) expected[late[i].chan].push_back(late[i]);
      foreach (late[i]) if (late[i].next_end) count_next_end(late[i]);
      count_next_end_beats();
      build_schedule();
      cycle_limit = cycle + 64'(sched_chan.size()) * 20 + 1000;
      out_beat = 0;
      user_base = 128;
      $display("%0d frames after the reset, %0d with a tag, %0d beats", late.size(),
               expected_total(), sched_chan.size());
      drive(0, sched_chan.size(), 4);
    end else begin
      drive(0, sched_chan.size(), 0);
    end
    repeat (`ORB_GCM_CORE_LATENCY + 5) @(negedge clk);

    if (expected_total() != 0) fail($sformatf("%0d tags missing", expected_total()));
    if (out_beat != sched_chan.size())
      fail($sformatf("%0d beats out of %0d", out_beat, sched_chan.size()));
    if (chan_en && max_len > 1600 && frame_count >= 200 && four_sa_steps == 0)
      fail("no beat with every channel open under different SAs");
    if (NEXT_SEG != 0) begin
      $display(
          "%0d next segments checked, %0d of them decrypted, %0d with C and dlast, %0d continued",
          next_checked, next_changed, next_dlast_count, next_cont);
      $display("next segments with C by start segment %s, by SecTAG size %s, offset %s, suite %s",
               counts(next_start), counts(next_sci), counts(next_offset), counts(next_suite));
      $display("%0d beats ending with an integrity-only frame, %0d with no frame open",
               next_integrity, next_none);
      if (next_changed == 0 || next_none == 0)
        fail("no decrypted next segment, or no beat without one");
      if (next_cases != 0) begin
        bit missing = next_dlast_count == 0 || next_cont == 0 || next_integrity == 0 ||
            next_suite[0] == 0 || next_suite[3] == 0;
        for (int k = 0; k < NUM_SEG; k++) if (next_start[k] == 0) missing = 1'b1;

        // Every start, SecTAG size, offset and suite whose C can reach the next segment
        for (int k = 0; k < NUM_SEG; k++) begin
          for (int tag_long = 0; tag_long < 2; tag_long++) begin
            for (int offset = 0; offset < 3; offset++) begin
              int a_len = (tag_long ? 28 : 20) + (offset == 1 ? 30 : offset == 2 ? 50 : 0);
              for (int xpn = 0; xpn < 2; xpn++) begin
                if (NUM_SEG - k >= a_len / 16 && !next_reached[k][tag_long][offset][xpn]) begin
                  $display(
                      "ERROR: no C in the next segment from segment %0d, long %0d, offset %0d, %s",
                      k, tag_long, offset, xpn ? "XPN-256" : "AES-128");
                  missing = 1'b1;
                end
              end
            end
          end
        end
        foreach (next_sci[i]) if (next_sci[i] == 0) missing = 1'b1;
        foreach (next_offset[i]) if (next_offset[i] == 0) missing = 1'b1;
        if (missing) fail("a case of the next segment was not reached");
      end
    end
    if (next_end_percent != 0) begin
      bit missing = 1'b0;
      $display(
          "%0d tags from the next segment, %0d beats finishing a frame, %0d with a start in the next beat",
          next_end_tags, next_end_beats, next_end_followed);
      $display("next-segment layouts all A/A and C/C in one block/C in two blocks %s", counts(
               next_end_layout));
      foreach (next_end_layout[i]) if (next_end_layout[i] == 0) missing = 1'b1;
      if (next_end_tags == 0 || next_end_followed == 0) missing = 1'b1;
      if (next_end_cases != 0 && mid_reset == 0) begin
        for (int where = 0; where <= 16; where++) begin
          for (int tag_long = 0; tag_long < 2; tag_long++) begin
            for (int variant = 0; variant < 4; variant++) begin
              for (int xpn = 0; xpn < 2; xpn++) begin
                if (!next_end_reached[where][tag_long][variant][xpn]) begin
                  $display("ERROR: no frame finished with dlast %s, long %0d, %s, %s",
                           where < 16 ? $sformatf("at byte %0d of the next segment", where)
                           : "in the last segment", tag_long,
                           variant == 3 ? "integrity only" : $sformatf("offset %0d", variant),
                           xpn ? "XPN-256" : "AES-128");
                  missing = 1'b1;
                end
              end
            end
          end
        end
      end
      if (missing) fail("a case of frames finished with the beat was not reached");
    end
    $display("%0d beats and %0d tags checked, %0d cycles of control outputs checked, %0d errors",
             out_beat, tags_seen, model_checks, errors);
    if (errors == 0 && tags_seen > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
