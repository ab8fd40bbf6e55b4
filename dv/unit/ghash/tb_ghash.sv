// GHASH unit testbench

`include "orb_macsec_defs.vh"

module automatic tb_ghash;
  import orb_gcm_tb_pkg::*;

  parameter NUM_SEG = 8;
  parameter MAX_SOF = 2;
  parameter NUM_CHAN = 1;

  localparam LATENCY = 10;

  bit clk;
  bit rst = 1'b1;
  bit adv_next;
  bit adv;

  bit                              in_valid;
  bit  [          `ORB_CHAN_W-1:0] in_chan;
  bit  [          `ORB_CHAN_W-1:0] in_next_chan;
  bit  [          128*NUM_SEG-1:0] in_data;
  bit  [              NUM_SEG-1:0] in_sop;
  bit  [              NUM_SEG-1:0] in_dlast;
  bit  [            4*NUM_SEG-1:0] in_dlast_pos;
  bit  [  MAX_SOF*`ORB_DESC_W-1:0] in_desc;
  bit  [          MAX_SOF*128-1:0] in_ej0;
  wire [              MAX_SOF-1:0] hpw_rd_en;
  wire [    MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr;
  bit  [   MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data;
  wire                             out_valid;
  wire [              NUM_SEG-1:0] out_tag_valid;
  wire [          MAX_SOF*128-1:0] out_tag;

  orb_ghash #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .adv_next     (adv_next),
      .in_valid     (in_valid),
      .in_chan      (in_chan),
      .in_next_chan (in_next_chan),
      .in_data      (in_data),
      .in_sop       (in_sop),
      .in_dlast     (in_dlast),
      .in_dlast_pos (in_dlast_pos),
      .in_desc      (in_desc),
      .in_ej0       (in_ej0),
      .hpw_rd_en    (hpw_rd_en),
      .hpw_rd_addr  (hpw_rd_addr),
      .hpw_rd_data  (hpw_rd_data),
      .out_valid    (out_valid),
      .out_tag_valid(out_tag_valid),
      .out_tag      (out_tag),
      .in_next           (128'd0),
      .in_next_dlast     (1'b0),
      .in_next_pos(4'd0),
      .in_next_end       (1'b0),
      .out_next_tag()
  );

  always #5 clk = ~clk;

  string seed_name;
  int frame_count;
  int min_len;
  int max_len;
  int stall_percent;
  int bubble_percent;
  int gap_percent;
  int kat_mode;
  string kat_path;
  orb_rng rng;
  orb_gcm_packer packers[4];
  orb_gcm_frame expected[4][$];
  int chan_count;
  int order_mode;
  int sched_chan[$];
  int sched_index[$];
  int slots[$];
  bit [`ORB_HPW_W-1:0] hpw_table[int];
  bit [127:0] h_table[int];
  int errors;
  int tags_seen;
  int out_beat;
  longint cycle;
  longint cycle_limit;

  // Report a mismatch and keep going
  function void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  // Give each SA a hash key and its powers
  function bit [`ORB_SA_W-1:0] pick_sa();
    int index = rng.range(0, 15) * 31 % 512;
    if (!h_table.exists(index)) begin
      h_table[index] = rng.block();
      hpw_table[index] = hpw_entry(h_table[index]);
    end
    return `ORB_SA_W'(index);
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

  // Build one random frame and its expected tag
  function orb_gcm_frame random_frame(int id);
    orb_gcm_frame frame = new();
    int total;
    int a_len;
    int c_start;
    int c_len;
    frame.id = id;
    frame.gcm_en = rng.chance(92);
    frame.conf = rng.chance(75);
    frame.offset = 2'(rng.range(0, 2));
    frame.tag_long = rng.chance(50);
    frame.sa = pick_sa();
    total = pick_length();
    if (total < frame.header_len() + 18) total = frame.header_len() + 18;
    frame.data = new[total];
    foreach (frame.data[i]) frame.data[i] = 8'(rng.next());
    frame.dlast = total - 17;
    frame.has_dlast = frame.gcm_en || rng.chance(50);
    frame.ej0 = rng.block();
    frame.layout(a_len, c_start, c_len);
    frame.tag = ghash(h_table[frame.sa], frame.data, 0, a_len, c_start, c_len) ^ frame.ej0;
    return frame;
  endfunction

  // Check the model and build frames from the known-answer vectors
  function void kat_frames(ref orb_gcm_frame frames[$]);
    orb_gcm_kat list[$];
    int count = read_kat(kat_path, list);
    if (count <= 0) begin
      fail($sformatf("cannot read %s", kat_path));
      return;
    end
    foreach (list[i]) begin
      orb_gcm_kat kat = list[i];
      byte unsigned joined[];
      bit [127:0] hash;
      joined = new[kat.aad.size() + kat.cipher.size()];
      foreach (kat.aad[j]) joined[j] = kat.aad[j];
      foreach (kat.cipher[j]) joined[kat.aad.size()+j] = kat.cipher[j];
      hash = ghash(kat.h, joined, 0, kat.aad.size(), kat.aad.size(), kat.cipher.size());
      if (hash != kat.hash) fail($sformatf("model GHASH %s: %h, listed %h", kat.name, hash,
                                           kat.hash));
      if ((hash ^ kat.ek_y0) != kat.tag) fail($sformatf("model tag %s", kat.name));
      $display("model %s GHASH %h", kat.name, hash);

      // Only vectors whose A is a secured header fit the frame layout
      if (kat.aad.size() == 20 && kat.cipher.size() >= 1) for (int copy = 0; copy < 3; copy++) begin
        orb_gcm_frame frame = new();
        int index = 500 + i;
        frame.id = i;
        frame.gcm_en = 1'b1;
        frame.conf = 1'b1;
        frame.offset = `ORB_OFS_0;
        frame.tag_long = 1'b0;
        frame.sa = `ORB_SA_W'(index);
        h_table[index] = kat.h;
        hpw_table[index] = hpw_entry(kat.h);
        frame.data = new[joined.size() + 16];
        foreach (joined[j]) frame.data[j] = joined[j];
        frame.dlast = joined.size() - 1;
        frame.has_dlast = 1'b1;
        frame.ej0 = kat.ek_y0;
        frame.tag = kat.tag;
        $display("DUT gets %s (A %0d bytes, C %0d bytes)", kat.name, kat.aad.size(),
                 kat.cipher.size());
        frames.push_back(frame);
      end
    end
  endfunction

  // H-power memory answers one cycle after a read and gives garbage otherwise
  always @(posedge clk) begin
    for (int s = 0; s < MAX_SOF; s++) begin
      if (hpw_rd_en[s]) begin
        int index = int'(hpw_rd_addr[s*`ORB_SA_W+:`ORB_SA_W]);
        if (!hpw_table.exists(index)) fail($sformatf("read of unused SA %0d", index));
        hpw_rd_data[s*`ORB_HPW_W+:`ORB_HPW_W] <= hpw_table[index];
      end else begin
        for (int w = 0; w < `ORB_HPW_W / 64; w++)
        hpw_rd_data[s*`ORB_HPW_W+64*w+:64] <= rng.next();
      end
    end
  end

  // Check tags against the model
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
      for (int k = 0; k < NUM_SEG; k++) begin
        if (out_tag_valid[k]) begin
          if (expected[chan].size() == 0) begin
            fail($sformatf("beat %0d segment %0d: tag with no frame", out_beat, k));
          end else begin
            orb_gcm_frame frame = expected[chan].pop_front();
            bit [127:0] tag = out_tag[128*slot+:128];
            if (frame.tag_beat != index || frame.tag_seg != k)
              fail($sformatf("frame %0d: tag at channel %0d beat %0d segment %0d, expected %0d/%0d",
                             frame.id, chan, index, k, frame.tag_beat, frame.tag_seg));
            if (tag != frame.tag)
              fail($sformatf("frame %0d (%0d bytes, conf %0d, offset %0d, long %0d): tag %h, expected %h",
                             frame.id, frame.data.size(), frame.conf, frame.offset,
                             frame.tag_long, tag, frame.tag));
            tags_seen++;
          end
          slot++;
        end
      end
      if (slot > MAX_SOF) fail($sformatf("beat %0d has %0d tags", out_beat, slot));
      out_beat++;
    end
  end

  // Follow the unit's hold enable, one cycle behind adv_next
  always @(posedge clk) adv <= adv_next;

  // Pick the channel of every input beat: round robin, random or runs of 1 to
  // 8 beats, changing among them every 50 to 400 beats
  function void build_schedule();
    int next[4];
    int left = 0;
    int last_chan = chan_count - 1;
    int run = 0;
    int mode = (order_mode == 3) ? 0 : order_mode;
    int mode_left = rng.range(50, 400);
    for (int c = 0; c < chan_count; c++) begin
      next[c] = 0;
      left += packers[c].beats.size();
    end
    while (left > 0) begin
      int chan;
      int live[$];
      for (int c = 0; c < chan_count; c++) begin
        if (next[c] < packers[c].beats.size()) live.push_back(c);
      end
      if (order_mode == 3 && --mode_left <= 0) begin
        mode = rng.range(0, 2);
        mode_left = rng.range(50, 400);
      end
      chan = live[0];
      if (mode == 0) begin
        foreach (live[i]) begin
          if (live[i] > last_chan) begin
            chan = live[i];
            break;
          end
        end
      end else if (mode == 1 || run == 0 || !(last_chan inside {live})) begin
        chan = live[rng.range(0, live.size() - 1)];
        run  = (mode == 2) ? rng.range(0, 7) : 0;
      end else begin
        chan = last_chan;
        run--;
      end
      sched_chan.push_back(chan);
      sched_index.push_back(next[chan]);
      next[chan]++;
      last_chan = chan;
      left--;
    end

    // Place the bubbles ahead, so that the channel of the next slot is known
    foreach (sched_chan[i]) begin
      while (rng.chance(bubble_percent)) slots.push_back(-1);
      slots.push_back(i);
    end
  endfunction

  function int slot_chan(int position);
    if (position >= slots.size()) return 0;
    if (slots[position] < 0) return (chan_count > 1) ? rng.range(0, 3) : 0;
    return sched_chan[slots[position]];
  endfunction

  // Drive the slots with random stalls, choosing the enable a cycle ahead. Each
  // slot also gives the channel of the slot after it.
  task automatic drive();
    int position = 0;
    int index = 0;
    int after = slot_chan(0);
    @(negedge clk);
    while (position < slots.size()) begin
      bit moves = adv;
      adv_next = !rng.chance(stall_percent);
      in_chan = `ORB_CHAN_W'(after);
      after = slot_chan(position + 1);
      in_next_chan = `ORB_CHAN_W'(after);
      if (slots[position] < 0) begin
        in_valid = 1'b0;
      end else begin
        orb_gcm_beat beat = packers[sched_chan[slots[position]]].beats[sched_index[slots[position]]];
        in_valid = 1'b1;
        in_desc = '0;
        in_ej0 = '0;
        for (int k = 0; k < NUM_SEG; k++) begin
          in_data[128*k+:128] = beat.seg[k];
          in_sop[k] = beat.sop[k];
          in_dlast[k] = beat.dlast[k];
          in_dlast_pos[4*k+:4] = beat.pos[k];
        end
        foreach (beat.start[s]) begin
          in_desc[s*`ORB_DESC_W+:`ORB_DESC_W] = beat.start[s].desc();
          in_ej0[128*s+:128] = beat.start[s].ej0;
        end
        index++;
      end
      position++;

      // Hold the beat until a cycle with advance
      @(negedge clk);
      while (!moves) begin
        moves = adv;
        adv_next = !rng.chance(stall_percent);
        @(negedge clk);
      end
      if (index % 500 == 0 && in_valid) $display("beat %0d of %0d, %0d tags checked", index,
                                                   sched_chan.size(), tags_seen);
    end
    in_valid = 1'b0;
    adv_next = 1'b1;
  endtask

  function int expected_total();
    int total = 0;
    for (int c = 0; c < 4; c++) total += expected[c].size();
    return total;
  endfunction

  initial begin
    orb_gcm_frame frames[$];
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "ghash_default";
    if (!$value$plusargs("FRAMES=%d", frame_count)) frame_count = 400;
    if (!$value$plusargs("MINLEN=%d", min_len)) min_len = 38;
    if (!$value$plusargs("MAXLEN=%d", max_len)) max_len = 9248;
    if (!$value$plusargs("STALL=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("BUBBLE=%d", bubble_percent)) bubble_percent = 10;
    if (!$value$plusargs("GAP=%d", gap_percent)) gap_percent = 15;
    if (!$value$plusargs("KAT=%s", kat_path)) kat_path = "";
    if (!$value$plusargs("CHANNELS=%d", chan_count)) chan_count = 1;
    if (!$value$plusargs("ORDER=%d", order_mode)) order_mode = 3;
    rng = new(seed_name);
    $display("orb_ghash NUM_SEG=%0d MAX_SOF=%0d seed %s (%h)", NUM_SEG, MAX_SOF, seed_name,
             rng.state);

    if (kat_path != "") kat_frames(frames);
    for (int i = 0; i < frame_count; i++) frames.push_back(random_frame(i));

    if (chan_count < 1 || chan_count > NUM_CHAN || chan_count > 4) begin
      $display("ERROR: %0d channels asked of a unit with %0d", chan_count, NUM_CHAN);
      $display("FAIL");
      $finish;
    end
    if (chan_count > 1) $display("%0d interleaved channels, order %0d", chan_count, order_mode);
    for (int c = 0; c < 4; c++) packers[c] = new(NUM_SEG, MAX_SOF, rng, gap_percent);
    foreach (frames[i]) begin
      int chan = (chan_count > 1) ? rng.range(0, chan_count - 1) : 0;
      packers[chan].add(frames[i]);
      if (frames[i].gcm_en) expected[chan].push_back(frames[i]);
    end
    build_schedule();
    $display("%0d frames, %0d with a tag, %0d beats", frames.size(), expected_total(),
             sched_chan.size());

    cycle_limit = cycle + 64'(slots.size()) * 20 + 1000;

    repeat (3) @(negedge clk);
    rst = 1'b0;
    drive();
    repeat (LATENCY + 5) @(negedge clk);

    if (expected_total() != 0) fail($sformatf("%0d tags missing", expected_total()));
    if (out_beat != sched_chan.size())
      fail($sformatf("%0d beats out of %0d", out_beat, sched_chan.size()));
    $display("%0d tags checked, %0d errors", tags_seen, errors);
    if (errors == 0 && tags_seen > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end


endmodule
