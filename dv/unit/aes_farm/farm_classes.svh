// Keystream farm testbench classes

`include "orb_macsec_defs.vh"

localparam int FARM_MAX_SEG = 8;
localparam int FARM_MAX_SOF = 2;
localparam int FARM_NUM_SA = 512;

// Key memory model
class farm_key_mem;
  bit [`ORB_KEY_W-1:0] entry[FARM_NUM_SA];

  function new(aes_rng rng);
    foreach (entry[i]) begin
      entry[i] = {rng.next64(), rng.next64(), rng.next64(), rng.next64(), rng.next64(),
                  rng.next64(), rng.next64()};
    end
  endfunction

  function bit [255:0] key(int sa);
    return entry[sa][`ORB_K_KEY];
  endfunction

  function bit [95:0] salt(int sa);
    return entry[sa][`ORB_K_SALT];
  endfunction

  function bit [31:0] ssci(int sa);
    return entry[sa][`ORB_K_SSCI];
  endfunction
endclass

// One frame in the secured layout
class farm_frame;
  int id;
  bit gcm;
  bit conf;
  bit tag_long;
  bit [1:0] suite;
  bit [1:0] offset_code;
  bit [8:0] sa;
  bit [63:0] sci;
  bit [63:0] pn;
  bit [`ORB_DESC_W-1:0] desc;
  bit has_dlast;
  int length;
  int secure_length;
  int dlast_index;
  int c_start;
  int c_end;
  bit [95:0] iv;
  bit [127:0] ej0;
  bit [127:0] blocks[];

  function int segments();
    return (length + 15) / 16;
  endfunction

  function int c_length();
    return (c_end >= c_start) ? c_end - c_start + 1 : 0;
  endfunction

  function int offset_bytes();
    return offset_code == `ORB_OFS_30 ? 30 : offset_code == `ORB_OFS_50 ? 50 : 0;
  endfunction

  // Keystream byte for frame byte index, zero outside C
  function bit [7:0] ks_byte(int index);
    int c_index;
    if (!gcm || index < c_start || index > c_end) return 8'h00;
    c_index = index - c_start;
    return blocks[c_index/16][127-8*(c_index%16)-:8];
  endfunction
endclass

// Random frame source
class farm_frame_gen;
  aes_rng rng;
  farm_key_mem mem;
  int next_id = 0;
  int long_percent;
  int model_errors = 0;

  function new(aes_rng rng, farm_key_mem mem, int long_percent);
    this.rng = rng;
    this.mem = mem;
    this.long_percent = long_percent;
  endfunction

  function bit [127:0] aes(farm_frame frame, bit [127:0] block);
    bit [127:0] result;
    if (orb_dpi_aes_block(frame.suite[0] ? 256 : 128, mem.key(frame.sa), block, result) != 1) begin
      $display("FAIL: OpenSSL AES call failed");
      $finish;
    end
    return result;
  endfunction

  function int pick_secure_length(int tag_bytes, int offset);
    int low = (38 - 28 - tag_bytes) > 2 ? (38 - 28 - tag_bytes) : 2;
    int high = 9248 - 28 - tag_bytes;
    int roll = rng.range(0, 99);
    int value;
    if (roll < long_percent) value = rng.range(1500, high);
    else if (roll < long_percent + 15) value = rng.range(81, 1500);
    else if (roll < long_percent + 30) value = offset + rng.range(0, 4) - 2;
    else value = rng.range(low, 80);
    if (value < low) value = low;
    if (value > high) value = high;
    return value;
  endfunction

  function farm_frame next();
    farm_frame frame;
    int tag_bytes;
    int blocks;
    frame = new;
    frame.id = next_id++;
    frame.gcm = rng.chance(88);
    frame.conf = rng.chance(75);
    frame.tag_long = rng.chance(50);
    frame.suite = 2'(rng.range(0, 3));
    frame.offset_code = 2'(rng.range(0, 2));
    frame.sa = 9'(rng.range(0, FARM_NUM_SA - 1));
    frame.sci = rng.next64();
    frame.pn = rng.next64();
    frame.has_dlast = frame.gcm || rng.chance(50);
    tag_bytes = frame.tag_long ? 16 : 8;
    frame.secure_length = pick_secure_length(tag_bytes, frame.offset_bytes());
    frame.length = 12 + tag_bytes + frame.secure_length + 16;
    frame.dlast_index = 12 + tag_bytes + frame.secure_length - 1;
    frame.c_start = 12 + tag_bytes + frame.offset_bytes();
    frame.c_end = frame.dlast_index;
    if (!frame.conf) frame.c_end = frame.c_start - 1;

    // Fill unused descriptor fields with noise
    frame.desc = {rng.next64(), rng.next64(), rng.next64(), rng.next64()};
    frame.desc[`ORB_D_GCM_EN] = frame.gcm;
    frame.desc[`ORB_D_CONF] = frame.conf;
    frame.desc[`ORB_D_OFFSET] = frame.offset_code;
    frame.desc[`ORB_D_TAG_LONG] = frame.tag_long;
    frame.desc[`ORB_D_SUITE] = frame.suite;
    frame.desc[`ORB_D_SA] = frame.sa;
    frame.desc[`ORB_D_SCI] = frame.sci;
    frame.desc[`ORB_D_PN] = frame.pn;

    if (frame.suite[1]) frame.iv = {mem.ssci(frame.sa), frame.pn} ^ mem.salt(frame.sa);
    else frame.iv = {frame.sci, frame.pn[31:0]};

    // Compute E(J0) and the counter blocks of C
    if (frame.gcm) begin
      frame.ej0 = aes(frame, {frame.iv, 32'd1});
      blocks = (frame.c_length() + 15) / 16;
      frame.blocks = new[blocks];
      for (int j = 0; j < blocks; j++) frame.blocks[j] = aes(frame, {frame.iv, 32'(j + 2)});
      cross_check(frame);
    end
    return frame;
  endfunction

  // Compare the block model with OpenSSL GCM encrypting zeros
  function void cross_check(farm_frame frame);
    bit [255:0] key = mem.key(frame.sa);
    if (frame.c_length() == 0) return;
    orb_dpi_reset();
    for (int i = 0; i < frame.c_length(); i++) orb_dpi_push_text(0);
    if (orb_dpi_gcm(1, frame.suite[0] ? 256 : 128, key, frame.iv, '0) != 1) begin
      $display("FAIL: OpenSSL GCM call failed");
      $finish;
    end
    for (int i = 0; i < frame.c_length(); i++) begin
      if (orb_dpi_out(i) != int'(frame.ks_byte(frame.c_start + i))) begin
        model_errors++;
        $display("ERROR: block model and GCM disagree, frame %0d byte %0d", frame.id, i);
        return;
      end
    end
  endfunction
endclass

// One beat with its expected farm output
class farm_beat;
  bit valid;
  bit [FARM_MAX_SEG-1:0] sop;
  bit [FARM_MAX_SEG-1:0] dlast;
  bit [4*FARM_MAX_SEG-1:0] dlast_pos;
  bit [FARM_MAX_SOF*`ORB_DESC_W-1:0] desc;
  bit [128*FARM_MAX_SEG-1:0] exp_ks;
  bit [128*FARM_MAX_SOF-1:0] exp_ej0;
  bit next_open;
  bit next_dlast;
  bit [3:0] next_pos;
  bit [127:0] exp_next;
  int index;
  int chan;
  int frame_id[FARM_MAX_SEG];
  int frame_seg[FARM_MAX_SEG];
  int starts;
  int dlasts;

  function new(int index);
    this.index = index;
    valid = 1;
    foreach (frame_id[k]) frame_id[k] = -1;
  endfunction
endclass

// Place frames on segments and predict each beat
class farm_packer;
  int num_seg;
  int max_sof;
  aes_rng rng;
  farm_beat beats[$];
  farm_frame frames[int];
  int cursor = 0;
  int gap_percent;

  function new(int num_seg, int max_sof, aes_rng rng, int gap_percent);
    this.num_seg = num_seg;
    this.max_sof = max_sof;
    this.rng = rng;
    this.gap_percent = gap_percent;
  endfunction

  function farm_beat beat_at(int segment);
    while (beats.size() <= segment / num_seg) begin
      farm_beat beat = new(beats.size());
      beats.push_back(beat);
    end
    return beats[segment/num_seg];
  endfunction

  function bit fits(farm_frame frame, int segment);
    farm_beat first = beat_at(segment);
    int last_segment = segment + frame.dlast_index / 16;
    if (first.starts >= max_sof) return 0;
    if (frame.has_dlast && last_segment / num_seg == segment / num_seg && first.dlasts >= max_sof)
      return 0;
    return 1;
  endfunction

  function void add(farm_frame frame);
    int first;
    farm_beat beat;
    frames[frame.id] = frame;

    // Leave idle segments, sometimes up to the next beat
    if (rng.chance(gap_percent)) begin
      if (rng.chance(30)) cursor = ((cursor + num_seg - 1) / num_seg) * num_seg;
      else cursor += rng.range(1, 2 * num_seg);
    end
    while (!fits(frame, cursor)) cursor++;
    first = cursor;

    for (int m = 0; m < frame.segments(); m++) begin
      beat = beat_at(first + m);
      beat.frame_id[(first+m)%num_seg] = frame.id;
      beat.frame_seg[(first+m)%num_seg] = m;
    end
    beat = beat_at(first);
    beat.sop[first%num_seg] = 1;
    beat.desc[beat.starts*`ORB_DESC_W+:`ORB_DESC_W] = frame.desc;
    beat.starts++;
    if (frame.has_dlast) begin
      int segment = first + frame.dlast_index / 16;
      beat = beat_at(segment);
      beat.dlast[segment%num_seg] = 1;
      beat.dlast_pos[4*(segment%num_seg)+:4] = 4'(frame.dlast_index % 16);
      beat.dlasts++;
    end
    cursor = first + frame.segments();
  endfunction

  // Fill in the expected keystream and E(J0) of every beat
  function void predict();
    foreach (beats[b]) begin
      farm_beat beat = beats[b];
      int slot = 0;
      for (int k = 0; k < num_seg; k++) begin
        farm_frame frame;
        if (beat.frame_id[k] < 0) continue;
        frame = frames[beat.frame_id[k]];
        for (int x = 0; x < 16; x++)
          beat.exp_ks[128*k+8*x+:8] = frame.ks_byte(16 * beat.frame_seg[k] + x);
        if (beat.sop[k]) begin
          beat.exp_ej0[128*slot+:128] = frame.gcm ? frame.ej0 : 128'd0;
          slot++;
        end
      end

      // Predict the next beat's first segment for a frame that runs on
      if (beat.frame_id[num_seg-1] >= 0) begin
        farm_frame frame = frames[beat.frame_id[num_seg-1]];
        int next_seg = beat.frame_seg[num_seg-1] + 1;
        if (next_seg < frame.segments()) begin
          beat.next_open = 1;
          beat.next_dlast = frame.has_dlast && frame.dlast_index / 16 == next_seg;
          beat.next_pos = 4'(frame.dlast_index % 16);
          for (int x = 0; x < 16; x++) beat.exp_next[8*x+:8] = frame.ks_byte(16 * next_seg + x);
        end
      end
    end
  endfunction
endclass
