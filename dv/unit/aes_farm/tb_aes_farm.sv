// Keystream farm testbench

`include "orb_macsec_defs.vh"
`include "orb_aes_farm.vh"
`include "orb_openssl_dpi.svh"

module tb_aes_farm #(
    parameter int NUM_SEG = 8,
    parameter int MAX_SOF = 2,
    parameter int NUM_CHAN = 1,
    parameter int NEXT_SEG = 0
);
  import orb_aes_tb_pkg::*;

  `include "farm_classes.svh"

  localparam int LATENCY = `ORB_AES_FARM_LATENCY;
  localparam int MAX_CYCLES = 2000000;

  bit clk;
  logic rst;
  logic adv_next;
  logic adv = 1'b0;
  logic in_valid;
  logic [`ORB_CHAN_W-1:0] in_chan;
  logic [NUM_SEG-1:0] in_sop;
  logic [NUM_SEG-1:0] in_dlast;
  logic [4*NUM_SEG-1:0] in_dlast_pos;
  logic [MAX_SOF*`ORB_DESC_W-1:0] in_desc;
  logic in_next_dlast;
  logic [3:0] in_next_dlast_pos;
  wire [MAX_SOF-1:0] key_rd_en;
  wire [MAX_SOF*`ORB_SA_W-1:0] key_rd_addr;
  logic [MAX_SOF*`ORB_KEY_W-1:0] key_rd_data;
  wire out_valid;
  wire [128*NUM_SEG-1:0] out_ks;
  wire [MAX_SOF*128-1:0] out_ej0;
  wire [127:0] out_next_ks;

  orb_aes_farm #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN),
      .NEXT_SEG(NEXT_SEG)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .adv_next    (adv_next),
      .in_valid    (in_valid),
      .in_chan     (in_chan),
      .in_sop      (in_sop),
      .in_dlast    (in_dlast),
      .in_dlast_pos(in_dlast_pos),
      .in_desc     (in_desc),
      .in_next_dlast(in_next_dlast),
      .in_next_dlast_pos(in_next_dlast_pos),
      .in_next_end(1'b0),
      .key_rd_en   (key_rd_en),
      .key_rd_addr (key_rd_addr),
      .key_rd_data (key_rd_data),
      .out_valid   (out_valid),
      .out_ks      (out_ks),
      .out_ej0     (out_ej0),
      .out_next_ks (out_next_ks)
  );

  always #5 clk = ~clk;

  // Follow the farm's hold enable, one cycle behind adv_next
  always @(posedge clk) adv <= adv_next;

  aes_rng rng;
  farm_key_mem mem;
  farm_frame_gen gen;
  farm_packer packers[4];
  farm_beat order[$];
  farm_beat history[$];
  farm_beat bubble;

  int errors = 0;
  int beats_checked = 0;
  int bytes_checked = 0;
  int ej0_checked = 0;
  int next_checked = 0;
  int next_bytes = 0;
  int next_dlast_checked = 0;
  int key_reads = 0;
  int expected_reads = 0;

  function automatic void report(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endfunction

  // Print the frame of a start slot
  function automatic void describe(farm_beat beat, int slot);
    int seen = 0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (beat.sop[k]) begin
        if (seen == slot && errors <= 20) begin
          farm_frame frame = packers[beat.chan].frames[beat.frame_id[k]];
          $display("  frame %0d at segment %0d: gcm %0d conf %0d suite %0d offset %0d tag_long %0d sa %0d length %0d",
                   frame.id, k, frame.gcm, frame.conf, frame.suite, frame.offset_code,
                   frame.tag_long, frame.sa, frame.length);
        end
        seen++;
      end
    end
  endfunction

  // Compare one output beat with its prediction
  function automatic void check_beat(farm_beat beat, int cycle);
    if (beat.valid) begin
      beats_checked++;
      if (beats_checked % 2000 == 0) $display("checked %0d beats", beats_checked);
    end
    if (out_valid !== beat.valid) begin
      report($sformatf("cycle %0d beat %0d: out_valid %b, expected %b", cycle, beat.index, out_valid,
                       beat.valid));
      return;
    end
    if (!beat.valid) return;
    for (int k = 0; k < NUM_SEG; k++) begin
      for (int x = 0; x < 16; x++) begin
        if (out_ks[128*k+8*x+:8] !== beat.exp_ks[128*k+8*x+:8]) begin
          report($sformatf(
                 "cycle %0d channel %0d beat %0d segment %0d byte %0d (frame %0d seg %0d): ks %h, expected %h",
                 cycle, beat.chan, beat.index, k, x, beat.frame_id[k], beat.frame_seg[k], out_ks[128*k+8*x+:8],
                 beat.exp_ks[128*k+8*x+:8]));
        end
        if (beat.exp_ks[128*k+8*x+:8] != 0) bytes_checked++;
      end
    end
    for (int s = 0; s < MAX_SOF; s++) begin
      if (out_ej0[128*s+:128] !== beat.exp_ej0[128*s+:128]) begin
        report($sformatf("cycle %0d beat %0d slot %0d: ej0 %h, expected %h", cycle, beat.index, s,
                         out_ej0[128*s+:128], beat.exp_ej0[128*s+:128]));
        describe(beat, s);
      end
      if (beat.exp_ej0[128*s+:128] != 0) ej0_checked++;
    end

    // Check the next segment's keystream, zero without the option or without an open C
    begin
      bit [127:0] exp_next = (NEXT_SEG != 0) ? beat.exp_next : 128'd0;
      for (int x = 0; x < 16; x++) begin
        if (out_next_ks[8*x+:8] !== exp_next[8*x+:8])
          report($sformatf("cycle %0d channel %0d beat %0d next segment byte %0d (frame %0d): ks %h, expected %h",
                           cycle, beat.chan, beat.index, x, beat.frame_id[NUM_SEG-1], out_next_ks[8*x+:8],
                           exp_next[8*x+:8]));
        if (exp_next[8*x+:8] != 0) next_bytes++;
      end
      if (exp_next != 0) begin
        next_checked++;
        if (beat.next_dlast) next_dlast_checked++;
      end
    end
  endfunction

  // Random words of any width, filled bit by bit to stay in range
  function automatic void fill_random(ref bit [MAX_SOF*`ORB_KEY_W-1:0] value, input int width);
    for (int i = 0; i < width; i += 64) begin
      bit [63:0] word = rng.next64();
      for (int j = 0; j < 64 && i + j < width; j++) value[i+j] = word[j];
    end
  endfunction

  initial begin
    string seed_name;
    int frames;
    int stall_percent;
    int bubble_percent;
    int gap_percent;
    int long_percent;
    int cycle = 0;
    int edges = 0;
    int next_beat = 0;
    int total_beats;
    bit [MAX_SOF*`ORB_KEY_W-1:0] noise;
    bit [MAX_SOF-1:0] read_pending;
    bit [MAX_SOF*`ORB_SA_W-1:0] read_addr;
    int suite_count[4];
    int offset_count[3];
    int short_count = 0;
    int start_count[FARM_MAX_SEG];
    int channels;
    int run = 0;
    int chan = 0;
    int next_index[4];

    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "farm_default";
    if (!$value$plusargs("frames=%d", frames)) frames = 400;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 25;
    if (!$value$plusargs("bubble=%d", bubble_percent)) bubble_percent = 10;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 30;
    if (!$value$plusargs("long=%d", long_percent)) long_percent = 5;
    if (!$value$plusargs("channels=%d", channels)) channels = 1;
    if (channels < 1 || channels > NUM_CHAN || channels > 4) begin
      $display("FAIL: %0d channels asked of a farm with %0d", channels, NUM_CHAN);
      $finish;
    end
    rng = new(seed_name);
    $display("NUM_SEG=%0d MAX_SOF=%0d seed %s: %0d frames, %0d%% stalls, %0d%% bubbles", NUM_SEG,
             MAX_SOF, seed_name, frames, stall_percent, bubble_percent);

    // Build the frames and predict every beat
    mem = new(rng);
    gen = new(rng, mem, long_percent);
    for (int c = 0; c < 4; c++) packers[c] = new(NUM_SEG, MAX_SOF, rng, gap_percent);
    foreach (start_count[k]) start_count[k] = 0;
    foreach (suite_count[i]) suite_count[i] = 0;
    foreach (offset_count[i]) offset_count[i] = 0;
    for (int i = 0; i < frames; i++) begin
      farm_frame frame;
      frame = gen.next();
      packers[(channels > 1) ? rng.range(0, channels - 1) : 0].add(frame);
      if (frame.gcm) begin
        expected_reads++;
        suite_count[frame.suite]++;
        if (frame.conf) offset_count[frame.offset_code]++;
        if (frame.conf && frame.c_length() == 0) short_count++;
      end
    end
    for (int c = 0; c < channels; c++) begin
      packers[c].predict();
      foreach (packers[c].beats[b]) begin
        packers[c].beats[b].chan = c;
        for (int k = 0; k < NUM_SEG; k++) if (packers[c].beats[b].sop[k]) start_count[k]++;
      end
      next_index[c] = 0;
    end

    // Interleave the channels in runs of 1 to 8 beats, each channel in order
    while (1) begin
      int live[$];
      live.delete();
      for (int c = 0; c < channels; c++) if (next_index[c] < packers[c].beats.size()) live.push_back(c);
      if (live.size() == 0) break;
      if (run == 0 || next_index[chan] >= packers[chan].beats.size()) begin
        chan = live[rng.range(0, live.size() - 1)];
        run  = rng.range(1, 8);
      end
      order.push_back(packers[chan].beats[next_index[chan]++]);
      run--;
    end
    total_beats = order.size();
    $display("packed %0d frames into %0d beats of %0d channels", frames, total_beats, channels);
    $display("GCM frames by suite: %0d %0d %0d %0d, C by offset: %0d %0d %0d, empty C: %0d",
             suite_count[0], suite_count[1], suite_count[2], suite_count[3], offset_count[0],
             offset_count[1], offset_count[2], short_count);
    for (int k = 0; k < NUM_SEG; k++) $display("starts in segment %0d: %0d", k, start_count[k]);
    if (gen.model_errors != 0) errors += gen.model_errors;

    bubble = new(-1);
    bubble.valid = 0;

    // Reset
    rst = 1;
    adv_next = 0;
    in_valid = 0;
    in_chan = '0;
    in_sop = '0;
    in_dlast = '0;
    in_dlast_pos = '0;
    in_desc = '0;
    in_next_dlast = 1'b0;
    in_next_dlast_pos = '0;
    key_rd_data = '0;
    read_pending = '0;
    read_addr = '0;
    repeat (4) @(negedge clk);
    rst = 0;

    while (beats_checked < total_beats) begin
      farm_beat beat;
      @(negedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) begin
        $display("FAIL: watchdog after %0d cycles", cycle);
        $finish;
      end

      // Answer last cycle's key reads, noise otherwise
      fill_random(noise, MAX_SOF * `ORB_KEY_W);
      key_rd_data = noise;
      for (int s = 0; s < MAX_SOF; s++) begin
        if (read_pending[s]) key_rd_data[s*`ORB_KEY_W+:`ORB_KEY_W] = mem.entry[read_addr[s*`ORB_SA_W+:`ORB_SA_W]];
      end

      // Offer a beat, a bubble or noise, choosing the enable a cycle ahead
      adv_next = !rng.chance(stall_percent);
      if (adv && next_beat < total_beats && !rng.chance(bubble_percent)) begin
        beat = order[next_beat++];
      end else begin
        beat = bubble;
      end
      in_valid = adv ? beat.valid : rng.chance(20);
      in_chan = beat.valid ? `ORB_CHAN_W'(beat.chan) : (channels > 1) ? `ORB_CHAN_W'(rng.range(0, 3)) : '0;
      if (beat.valid) begin
        in_sop = beat.sop[NUM_SEG-1:0];
        in_dlast = beat.dlast[NUM_SEG-1:0];
        in_dlast_pos = beat.dlast_pos[4*NUM_SEG-1:0];
        in_desc = beat.desc[MAX_SOF*`ORB_DESC_W-1:0];

        // Mark the open frame's dlast in the next segment, noise with no frame open
        if (beat.next_open) begin
          in_next_dlast = beat.next_dlast;
          in_next_dlast_pos = beat.next_pos;
        end else begin
          in_next_dlast = rng.chance(50);
          in_next_dlast_pos = 4'(rng.next64());
        end
      end else begin
        in_next_dlast = rng.chance(50);
        in_next_dlast_pos = 4'(rng.next64());
        in_sop = NUM_SEG'(rng.next64());
        in_dlast = NUM_SEG'(rng.next64());
        in_dlast_pos = (4 * NUM_SEG)'(rng.next64());
        fill_random(noise, MAX_SOF * `ORB_DESC_W);
        in_desc = noise[MAX_SOF*`ORB_DESC_W-1:0];
      end
      #1;

      // Record this cycle's key reads
      read_pending = key_rd_en;
      read_addr = key_rd_addr;
      if (key_rd_en != 0 && !adv) report($sformatf("cycle %0d: key read while adv is low", cycle));
      for (int s = 0; s < MAX_SOF; s++) key_reads += key_rd_en[s];

      // Check the output beat on every advancing cycle
      if (adv) begin
        if (edges >= LATENCY) check_beat(history[edges-LATENCY], cycle);
        else if (out_valid !== 1'b0) report($sformatf("cycle %0d: out_valid set after reset", cycle));
        history.push_back(beat);
        edges++;
      end
    end

    if (key_reads != expected_reads)
      report($sformatf("%0d key reads, expected %0d", key_reads, expected_reads));
    if (NEXT_SEG != 0) begin
      $display("%0d next segments with keystream (%0d bytes), %0d of them with the frame's dlast",
               next_checked, next_bytes, next_dlast_checked);
      if (next_checked == 0 || next_dlast_checked == 0)
        report("no next segment with keystream, or none with a dlast");
    end
    $display("%0d beats checked, %0d keystream bytes, %0d E(J0) values, %0d key reads, %0d errors",
             beats_checked, bytes_checked, ej0_checked, key_reads, errors);
    if (errors == 0 && next_beat == total_beats && beats_checked >= total_beats) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
