// GCM testbench support

`include "orb_macsec_defs.vh"

package orb_gcm_tb_pkg;

  // Seeded generator. The seed name is hashed with 64-bit FNV-1a so that
  // every simulator draws the same sequence.
  class orb_rng;
    bit [63:0] state;

    function new(string name);
      state = 64'hcbf29ce484222325;
      foreach (name[i]) begin
        state = (state ^ {56'd0, name[i]}) * 64'h100000001b3;
      end
      if (state == 64'd0) state = 64'd1;
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int range(int low, int high);
      bit [63:0] span;
      if (high < low) $fatal(1, "empty range %0d to %0d", low, high);
      span = 64'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function bit [127:0] block();
      return {next(), next()};
    endfunction
  endclass

  // GF(2^128) product in block order, bit by bit as in NIST SP 800-38D
  function automatic bit [127:0] gf_mul(bit [127:0] x, bit [127:0] y);
    bit [127:0] z = '0;
    bit [127:0] v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      if (v[0]) v = (v >> 1) ^ {8'he1, 120'd0};
      else v = v >> 1;
    end
    return z;
  endfunction

  // H-power memory entry with H^(i+1) at [128*i +: 128]
  function automatic bit [`ORB_HPW_W-1:0] hpw_entry(bit [127:0] h);
    bit [`ORB_HPW_W-1:0] entry;
    bit [127:0] power = h;
    for (int i = 0; i < `ORB_HPOW_N; i++) begin
      entry[128*i+:128] = power;
      power = gf_mul(power, h);
    end
    return entry;
  endfunction

  function automatic bit [127:0] block_at(const ref byte unsigned data[], input int start,
                                          input int count);
    bit [127:0] value = '0;
    for (int j = 0; j < 16 && j < count; j++) begin
      value[127-8*j-:8] = data[start+j];
    end
    return value;
  endfunction

  // GHASH over A and C taken from one byte array
  function automatic bit [127:0] ghash(bit [127:0] h, const ref byte unsigned data[],
                                       input int a_start, input int a_len, input int c_start,
                                       input int c_len);
    bit [127:0] y = '0;
    for (int i = 0; i < a_len; i += 16) begin
      y = gf_mul(y ^ block_at(data, a_start + i, a_len - i), h);
    end
    for (int i = 0; i < c_len; i += 16) begin
      y = gf_mul(y ^ block_at(data, c_start + i, c_len - i), h);
    end
    y = gf_mul(y ^ {64'(a_len) * 8, 64'(c_len) * 8}, h);
    return y;
  endfunction

  function automatic int hex_bytes(string text, ref byte unsigned data[]);
    int count = (text == "-") ? 0 : text.len() / 2;
    data = new[count];
    for (int i = 0; i < count; i++) begin
      data[i] = byte'(text.substr(2 * i, 2 * i + 1).atohex());
    end
    return count;
  endfunction

  function automatic bit [255:0] hex_value(string text);
    bit [255:0] value = '0;
    for (int i = 0; i < text.len(); i++) begin
      string digit = text.substr(i, i);
      value = {value[251:0], 4'(digit.atohex())};
    end
    return value;
  endfunction

  // Known-answer vector
  class orb_gcm_kat;
    string name;
    string key_text;
    bit [255:0] key;
    int key_bits;
    bit [95:0] iv;
    byte unsigned plain[];
    byte unsigned aad[];
    byte unsigned cipher[];
    bit [127:0] h;
    bit [127:0] ek_y0;
    bit [127:0] hash;
    bit [127:0] tag;
  endclass

  function automatic int read_kat(string path, ref orb_gcm_kat list[$]);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) return -1;
    while ($fgets(line, fd)) begin
      string field[10];
      int count;
      orb_gcm_kat kat;
      if (line.len() < 2 || line[0] == "#") continue;
      count = $sscanf(line, "%s %s %s %s %s %s %s %s %s %s", field[0], field[1], field[2],
                      field[3], field[4], field[5], field[6], field[7], field[8], field[9]);
      if (count != 10) begin
        $fclose(fd);
        return -1;
      end
      kat = new();
      kat.name = field[0];
      kat.key_bits = field[1].len() * 4;
      kat.key = hex_value(field[1]) << (256 - kat.key_bits);
      kat.iv = 96'(hex_value(field[2]));
      void'(hex_bytes(field[3], kat.plain));
      void'(hex_bytes(field[4], kat.aad));
      void'(hex_bytes(field[5], kat.cipher));
      kat.h = 128'(hex_value(field[6]));
      kat.ek_y0 = 128'(hex_value(field[7]));
      kat.hash = 128'(hex_value(field[8]));
      kat.tag = 128'(hex_value(field[9]));
      list.push_back(kat);
    end
    $fclose(fd);
    return list.size();
  endfunction

  // One frame in the secured layout
  class orb_gcm_frame;
    int id;
    byte unsigned data[];
    byte unsigned result[];
    bit gcm_en;
    bit conf;
    bit [1:0] offset;
    bit tag_long;
    bit [1:0] suite;
    bit [`ORB_SA_W-1:0] sa;
    bit [63:0] sci;
    bit [63:0] pn;
    bit has_dlast;
    int dlast;
    bit [127:0] ej0;
    bit [127:0] tag;
    int tag_beat;
    int tag_seg;
    int chan;
    int first_beat;
    int last_beat;
    int start_seg;

    // Finished with the beat that holds its last full segment before the
    // ICV, with the dlast in the next segment or in that beat's last one
    bit next_end;
    bit next_end_dlast;

    function int header_len();
      return tag_long ? 28 : 20;
    endfunction

    function int offset_len();
      return offset == `ORB_OFS_30 ? 30 : offset == `ORB_OFS_50 ? 50 : 0;
    endfunction

    // Split the secure data into A and C
    function void layout(output int a_len, output int c_start, output int c_len);
      int a_conf = header_len() + offset_len();
      if (conf && a_conf <= dlast) begin
        a_len = a_conf;
        c_start = a_conf;
        c_len = dlast + 1 - a_conf;
      end else begin
        a_len = dlast + 1;
        c_start = dlast + 1;
        c_len = 0;
      end
    endfunction

    function bit [`ORB_DESC_W-1:0] desc();
      bit [`ORB_DESC_W-1:0] value = '0;
      value[`ORB_D_GCM_EN] = gcm_en;
      value[`ORB_D_CONF] = conf;
      value[`ORB_D_OFFSET] = offset;
      value[`ORB_D_TAG_LONG] = tag_long;
      value[`ORB_D_SUITE] = suite;
      value[`ORB_D_SA] = sa;
      value[`ORB_D_SCI] = sci;
      value[`ORB_D_PN] = pn;
      return value;
    endfunction

    function int segments();
      return (data.size() + 15) / 16;
    endfunction
  endclass

  // One bus beat before packing into vectors
  class orb_gcm_beat;
    bit [127:0] seg[];
    bit [127:0] result_seg[];
    bit sop[];
    bit dlast[];
    bit [3:0] pos[];
    orb_gcm_frame start[$];

    // Frame that runs into the next beat, and its segment index there
    orb_gcm_frame end_frame;
    int end_index;

    // First segment of the channel's next beat, as driven and as expected
    bit [127:0] next_in;
    bit [127:0] next_result;
    bit next_dlast;
    bit [3:0] next_pos;

    // The frame open at the end is finished with this beat
    bit next_end;
    bit next_end_dlast;
    bit [3:0] next_end_pos;
    bit [127:0] next_end_result;

    function new(int num_seg);
      seg = new[num_seg];
      result_seg = new[num_seg];
      sop = new[num_seg];
      dlast = new[num_seg];
      pos = new[num_seg];
    endfunction
  endclass

  // Place frames on the bus. A start is pushed to the next beat when the
  // beat is out of starts, or when its dlast would land in a beat that is
  // out of dlast slots. The segments of a frame after the beat that finishes
  // it are idle and pass unchanged.
  class orb_gcm_packer;
    int num_seg;
    int max_sof;
    int gap_percent;
    orb_rng rng;
    orb_gcm_beat beats[$];
    orb_gcm_beat current;
    int position;
    int starts;
    int ends;

    function new(int num_seg, int max_sof, orb_rng rng, int gap_percent);
      this.num_seg = num_seg;
      this.max_sof = max_sof;
      this.rng = rng;
      this.gap_percent = gap_percent;
      position = num_seg;
    endfunction

    function void next_segment();
      if (position == num_seg) begin
        current = new(num_seg);
        foreach (current.seg[i]) begin
          current.seg[i] = rng.block();
          current.result_seg[i] = current.seg[i];
        end
        beats.push_back(current);
        position = 0;
        starts = 0;
        ends = 0;
      end
    endfunction

    function void close_beat();
      position = num_seg;
    endfunction

    // With align_end set, the frame is placed so that its dlast falls in
    // the last segment of a beat. With start_at set, it starts in that segment.
    function void add(orb_gcm_frame frame, bit align_end = 1'b0, int start_at = -1);
      int count = frame.segments();
      int dlast_seg = frame.dlast / 16;
      int finish_seg = frame.next_end_dlast ? dlast_seg - 1 : dlast_seg;
      int dlast_reach = frame.next_end_dlast ? num_seg + 1 : num_seg;

      if (frame.next_end && !frame.next_end_dlast) align_end = 1'b1;

      // Insert idle segments
      while (rng.chance(gap_percent)) begin
        next_segment();
        position++;
      end
      forever begin
        next_segment();
        if (starts == max_sof ||
            (frame.has_dlast && position + dlast_seg < dlast_reach && ends == max_sof)) begin
          close_beat();
        end else if (frame.next_end_dlast && (position + dlast_seg) % num_seg != 0) begin
          position++;
        end else if (align_end && (position + dlast_seg) % num_seg != num_seg - 1) begin
          position++;
        end else if (start_at >= 0 && position != start_at) begin
          position++;
        end else begin
          break;
        end
      end

      for (int i = 0; i < count; i++) begin
        bit [127:0] value = '0;
        bit [127:0] result_value = '0;
        next_segment();
        for (int b = 0; b < 16; b++) begin
          if (16 * i + b < frame.data.size()) begin
            value[8*b+:8] = frame.data[16*i+b];
            result_value[8*b+:8] = frame.result.size() ? frame.result[16*i+b] : frame.data[16*i+b];
          end else begin
            value[8*b+:8] = 8'(rng.next());
            result_value[8*b+:8] = value[8*b+:8];
          end
        end
        current.seg[position] = value;
        current.result_seg[position] = result_value;
        if (frame.next_end && i > finish_seg) begin
          current.result_seg[position] = value;
          if (i == finish_seg + 1) beats[beats.size()-2].next_end_result = result_value;
        end
        if (frame.next_end && i == finish_seg) begin
          current.next_end = 1'b1;
          if (frame.next_end_dlast) begin
            current.next_end_dlast = 1'b1;
            current.next_end_pos = 4'(frame.dlast % 16);
            frame.tag_beat = beats.size() - 1;
            frame.tag_seg = num_seg;
            ends++;
          end
        end
        if (i == 0) begin
          current.sop[position] = 1'b1;
          current.start.push_back(frame);
          frame.first_beat = beats.size() - 1;
          frame.start_seg = position;
          starts++;
        end
        if (frame.has_dlast && i == dlast_seg && !frame.next_end_dlast) begin
          current.dlast[position] = 1'b1;
          current.pos[position] = 4'(frame.dlast % 16);
          frame.tag_beat = beats.size() - 1;
          frame.tag_seg = position;
          ends++;
        end
        if (position == num_seg - 1 && i < count - 1) begin
          current.end_frame = frame;
          current.end_index = i + 1;
        end
        position++;
      end
      frame.last_beat = beats.size() - 1;
    endfunction

    // Give every beat the first segment of the next one where a frame runs
    // on, and a random segment where none does
    function void attach_next();
      foreach (beats[b]) begin
        orb_gcm_beat beat = beats[b];
        if (beat.next_end) begin
          beat.next_in = beats[b+1].seg[0];
          beat.next_result = beat.next_end_result;
          beat.next_dlast = beat.next_end_dlast;
          beat.next_pos = beat.next_end_pos;
        end else if (beat.end_frame != null) begin
          orb_gcm_beat next = beats[b+1];
          beat.next_in = next.seg[0];
          beat.next_result = next.result_seg[0];
          beat.next_dlast = next.dlast[0];
          beat.next_pos = next.pos[0];
        end else begin
          beat.next_in = rng.block();
          beat.next_result = beat.next_in;
          beat.next_dlast = rng.chance(50);
          beat.next_pos = 4'(rng.next());
        end
      end
    endfunction
  endclass

endpackage
