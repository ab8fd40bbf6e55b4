// Segmented stream source and sink

// Receives frame events from a source or sink
virtual class orb_stream_hook;
  pure virtual function void frame_event(string stream, orb_frame frame);
  virtual function void beat_event(string stream, int starts, int ends);
  endfunction
  virtual function void chan_beat_event(string stream, int chan, int order, bit [7:0] sop, bit [7:0] eop,
                                        longint cycle);
  endfunction
endclass

// Frames of one channel waiting on a source, and the frame being cut
class orb_stream_lane;
  orb_frame queue[$];
  orb_frame current;
  int current_pos;
  bit cut_open;
endclass

typedef enum {
  ORDER_ROUND_ROBIN,
  ORDER_RANDOM,
  ORDER_RUNS
} chan_order_t;

class orb_stream_source;
  string name;
  virtual orb_stream_if vif;
  int num_seg;
  orb_stream_hook hook;

  orb_frame queue[$];
  int gap_percent;
  int idle_seg_percent;
  bit hold;

  // Idle cycles that follow the accepted beat that pause_after counts down to
  int pause_after;
  int pause_cycles;
  int pause_left;

  // Beat under offer
  bit beat_valid;
  bit [1023:0] beat_data;
  bit [7:0] beat_sop;
  bit [7:0] beat_eop;
  bit [31:0] beat_empty;
  bit [7:0] beat_err;
  orb_frame beat_starts[$];
  orb_frame beat_ends[$];

  // Frame being cut into segments
  orb_frame current;
  int current_pos;

  // A cut frame stays open on the bus, so no idle segment may follow it before the next sop
  bit cut_open;

  // Channels sharing the bus. The fields above hold the lane of the active channel, and
  // lanes[] the others.
  int num_chan;
  chan_order_t order;
  int active;
  orb_stream_lane lanes[4];
  bit stalled[4];
  bit stall_request[4];
  int script[$];
  int run_left;
  bit [1:0] beat_chan;
  bit beat_scripted;
  longint chan_beats[4];

  // Random channel numbers on a bus of one channel, which the base mode must ignore
  bit chan_noise;

  // Frame starts allowed in one beat, 0 for any number
  int max_starts;

  // Frames whose first beat waits for a later beat of its channel before it can proceed:
  // on ingress a beat that ends inside a frame, on egress a start short of 64 bytes
  bit release_on_64;
  orb_frame release_wait[4][$];
  orb_frame beat_release[$];

  // Small build on ingress: a frame with a nonzero SL that opens in a beat, whose output ends in
  // that beat and whose end, padded by the MAC to 60 bytes, lies beyond the next beat, holds the
  // beat until the one after the next
  bit sl_far_wait;
  orb_frame release_far[4][$];
  longint far_frames;

  // Cycle and channel of every accepted beat while asked, for the directed cases
  bit log_beats;
  longint beat_log_cycle[$];
  int beat_log_chan[$];

  // Measurements
  longint beats;
  longint frames;
  longint offered_cycles;
  longint ready_low_cycles;
  longint ready_low_valid_cycles;
  longint first_cycle;
  longint last_cycle;
  longint sample_cycles;
  bit measure;

  function new(string name, virtual orb_stream_if vif, int num_seg);
    this.name = name;
    this.vif = vif;
    this.num_seg = num_seg;
    gap_percent = 0;
    idle_seg_percent = 0;
    hold = 0;
    num_chan = 1;
    order = ORDER_ROUND_ROBIN;
    release_on_64 = 0;
    sl_far_wait = 0;
    far_frames = 0;
    log_beats = 0;
    chan_noise = 0;
    max_starts = 0;
    foreach (lanes[c]) lanes[c] = new();
    clear();
  endfunction

  function void clear();
    queue.delete();
    beat_valid = 0;
    beat_starts.delete();
    current = null;
    current_pos = 0;
    cut_open = 0;
    active = 0;
    beat_chan = 0;
    run_left = 0;
    script.delete();
    pause_after = 0;
    pause_left = 0;
    beat_release.delete();
    foreach (lanes[c]) begin
      lanes[c].queue.delete();
      lanes[c].current = null;
      lanes[c].current_pos = 0;
      lanes[c].cut_open = 0;
      stalled[c] = 0;
      stall_request[c] = 0;
      release_wait[c].delete();
      release_far[c].delete();
    end
    clear_stats();
  endfunction

  function void clear_stats();
    beats = 0;
    frames = 0;
    offered_cycles = 0;
    ready_low_cycles = 0;
    ready_low_valid_cycles = 0;
    sample_cycles = 0;
    first_cycle = -1;
    last_cycle = -1;
    foreach (chan_beats[c]) chan_beats[c] = 0;
  endfunction

  function void push(orb_frame frame);
    if (frame.chan == active) queue.push_back(frame);
    else lanes[frame.chan].queue.push_back(frame);
  endfunction

  // Swap the lane of a channel into the working fields
  function void select(int chan);
    if (chan == active) return;
    lanes[active].queue = queue;
    lanes[active].current = current;
    lanes[active].current_pos = current_pos;
    lanes[active].cut_open = cut_open;
    queue = lanes[chan].queue;
    current = lanes[chan].current;
    current_pos = lanes[chan].current_pos;
    cut_open = lanes[chan].cut_open;
    lanes[chan].queue.delete();
    active = chan;
  endfunction

  // Frames queued or open on one channel
  function int pending(int chan);
    if (chan == active) return queue.size() + (current != null);
    return lanes[chan].queue.size() + (lanes[chan].current != null);
  endfunction

  function bit frame_open(int chan);
    return chan == active ? current != null : lanes[chan].current != null;
  endfunction

  // Stop a channel after its next beat that ends inside a frame, and let it go on
  function void stop_mid_frame(int chan);
    stall_request[chan] = 1;
  endfunction

  function void resume(int chan);
    stall_request[chan] = 0;
    stalled[chan] = 0;
  endfunction

  // Channel of the next beat, or -1 for none
  function int choose_channel();
    int ready[$];
    beat_scripted = script.size() > 0;
    if (beat_scripted) return script.pop_front();
    for (int c = 0; c < num_chan; c++) if (!stalled[c] && pending(c) > 0) ready.push_back(c);
    if (ready.size() == 0) return -1;
    case (order)
      ORDER_RANDOM: return ready[$urandom_range(ready.size() - 1)];
      ORDER_RUNS: begin
        if (run_left > 0 && !stalled[active] && pending(active) > 0) begin
          run_left--;
          return active;
        end
        run_left = $urandom_range(7);
        return ready[$urandom_range(ready.size() - 1)];
      end
      default: begin
        foreach (ready[i]) if (ready[i] > active) return ready[i];
        return ready[0];
      end
    endcase
  endfunction

  // Drop the beat under offer and go on with count bytes of a frame whose sop was never sent
  function void offer_tail(int count);
    orb_frame tail = new();
    repeat (count) tail.data.push_back(8'($urandom));
    beat_valid = 0;
    beat_starts.delete();
    beat_ends.delete();
    current = count > 0 ? tail : null;
    current_pos = 0;
    cut_open = 0;
  endfunction

  // Cycle of the count-th logged beat of a channel after a cycle, or -1
  function longint beat_after(int chan, longint cycle, int count = 1);
    foreach (beat_log_cycle[i])
      if (beat_log_chan[i] == chan && beat_log_cycle[i] > cycle) begin
        count--;
        if (count == 0) return beat_log_cycle[i];
      end
    return -1;
  endfunction

  function bit idle();
    for (int c = 0; c < num_chan; c++) if (c != active && pending(c) > 0) return 0;
    return queue.size() == 0 && current == null && !beat_valid;
  endfunction

  // Cut the next beat from the frame queue
  function void build_beat();
    bit carried = 0;
    beat_data = 0;
    beat_sop = 0;
    beat_eop = 0;
    beat_empty = 0;
    beat_err = 0;
    beat_starts.delete();
    beat_ends.delete();
    for (int k = 0; k < num_seg; k++) begin
      int count;
      if (current == null) begin
        if (queue.size() == 0) break;
        if (max_starts > 0 && beat_starts.size() >= max_starts) break;
        if (!cut_open && idle_seg_percent > 0 && $urandom_range(99) < idle_seg_percent) continue;
        current = queue.pop_front();
        cut_open = 0;
        current_pos = 0;
        current.start_seg = k;
        beat_sop[k] = 1;
        beat_starts.push_back(current);
      end
      carried = 1;
      count = current.data.size() - current_pos;
      if (count > 16) count = 16;
      for (int b = 0; b < count; b++) beat_data[128*k+8*b+:8] = current.data[current_pos+b];
      current_pos += count;
      // A cut frame stops without eop, so the next sop falls inside it
      if (current_pos >= current.data.size()) begin
        if (!current.cut) begin
          beat_eop[k] = 1;
          beat_empty[4*k+:4] = 4'(16 - count);
          beat_err[k] = current.err;
          beat_ends.push_back(current);
        end
        cut_open = current.cut;
        current = null;
      end
    end
    beat_valid = carried;
    beat_chan = chan_noise ? 2'($urandom) : 2'(active);
    if (carried) note_release();

    // Stop a channel that asked for it once it is inside a frame
    if (stall_request[active] && current != null) begin
      stalled[active] = 1;
      stall_request[active] = 0;
    end
  endfunction

  // Whether the frame left open by this beat makes the beat wait for the one after the next
  function bit waits_two_beats();
    int sl;
    int tag_len;
    int padded;
    int beat_bytes = 16 * num_seg;
    if (!sl_far_wait || current == null || beat_starts.size() == 0 || beat_starts[$] != current) return 0;
    if (current.data.size() < 16 || current.data[12] != 8'h88 || current.data[13] != 8'hE5) return 0;
    sl = current.data[15];
    if (sl == 0 || sl >= 48) return 0;
    tag_len = current.data[14][5] ? 16 : 8;
    padded = 12 + tag_len + sl + 16;
    if (padded < 60) padded = 60;
    return 12 + sl <= current_pos && padded > current_pos + beat_bytes &&
        current.data.size() > current_pos + beat_bytes;
  endfunction

  // Frames whose first beat can proceed once this beat is accepted
  function void note_release();
    bit wait_next;
    bit wait_far = waits_two_beats();
    if (release_on_64) wait_next = current != null && beat_starts.size() > 0 &&
        beat_starts[$] == current && current_pos < 64;
    else wait_next = current != null || cut_open;
    beat_release = release_wait[active];
    release_wait[active] = release_far[active];
    release_far[active].delete();
    if (wait_far) begin
      release_far[active] = beat_starts;
      far_frames++;
    end else if (wait_next) foreach (beat_starts[i]) release_wait[active].push_back(beat_starts[i]);
    else foreach (beat_starts[i]) beat_release.push_back(beat_starts[i]);
  endfunction

  function void drive();
    vif.source_cb.valid <= beat_valid;
    vif.source_cb.data <= beat_data;
    vif.source_cb.sop <= beat_valid ? beat_sop : 8'h0;
    vif.source_cb.eop <= beat_valid ? beat_eop : 8'h0;
    vif.source_cb.empty <= beat_empty;
    vif.source_cb.err <= beat_err;
    vif.source_cb.chan <= beat_chan;
  endfunction

  task run();
    beat_valid = 0;
    drive();
    forever begin
      @(vif.source_cb);

      // Account the previous cycle
      if (measure) begin
        sample_cycles++;
        if (!vif.source_cb.ready) ready_low_cycles++;
        if (beat_valid) offered_cycles++;
        if (beat_valid && !vif.source_cb.ready) ready_low_valid_cycles++;
      end

      // Retire an accepted beat
      if (beat_valid && vif.source_cb.ready) begin
        beats++;
        if (first_cycle < 0) first_cycle = vif.source_cb.cycle;
        last_cycle = vif.source_cb.cycle;
        chan_beats[beat_chan]++;
        if (log_beats) begin
          beat_log_cycle.push_back(vif.source_cb.cycle);
          beat_log_chan.push_back(active);
        end
        if (hook != null) hook.beat_event(name, beat_starts.size(), $countones(beat_eop));
        if (hook != null && num_chan > 1)
          hook.chan_beat_event(name, int'(beat_chan), beat_scripted ? -1 : int'(order), beat_sop, beat_eop,
                               vif.source_cb.cycle);
        foreach (beat_ends[i]) beat_ends[i].end_cycle = vif.source_cb.cycle;
        foreach (beat_release[i]) beat_release[i].release_cycle = vif.source_cb.cycle;
        beat_release.delete();
        foreach (beat_starts[i]) begin
          beat_starts[i].start_cycle = vif.source_cb.cycle;
          frames++;
          if (hook != null) hook.frame_event(name, beat_starts[i]);
        end
        beat_valid = 0;
        if (pause_after > 0) begin
          pause_after--;
          if (pause_after == 0) pause_left = pause_cycles;
        end
      end

      // Offer the next beat, choosing its channel when the bus is shared
      if (pause_left > 0) pause_left--;
      else if (!beat_valid && !hold && (gap_percent == 0 || $urandom_range(99) >= gap_percent)) begin
        if (num_chan > 1) begin
          int chan = choose_channel();
          if (chan >= 0) begin
            select(chan);
            build_beat();
          end
        end else build_beat();
      end
      drive();
    end
  endtask
endclass

class orb_stream_sink;
  string name;
  virtual orb_stream_if vif;
  int num_seg;
  orb_stream_hook hook;

  int ready_percent;
  bit ready_now;
  bit passive;
  int num_chan;
  orb_frame open_frames[4];
  int errors;
  int max_starts;
  int max_ends;

  // An m_irx beat must carry a segment of some frame, because an s_irx beat with nothing left
  // to deliver gives no output beat
  bit reject_idle_beats;
  longint idle_beats;

  // Measurements
  longint beats;
  longint frames;
  longint segments;
  longint idle_cycles;
  longint sample_cycles;
  longint first_cycle;
  longint last_cycle;
  longint chan_beats[4];
  bit measure;

  function new(string name, virtual orb_stream_if vif, int num_seg);
    this.name = name;
    this.vif = vif;
    this.num_seg = num_seg;
    ready_percent = 100;
    passive = 0;
    errors = 0;
    max_starts = 0;
    max_ends = 0;
    num_chan = 1;
    reject_idle_beats = 0;
    idle_beats = 0;
    drop_open();
    clear_stats();
  endfunction

  function void clear_stats();
    beats = 0;
    frames = 0;
    segments = 0;
    idle_cycles = 0;
    sample_cycles = 0;
    first_cycle = -1;
    last_cycle = -1;
    foreach (chan_beats[c]) chan_beats[c] = 0;
  endfunction

  function void protocol_error(string text);
    errors++;
    if (errors <= 10) $display("[%0d] %s: bus rule broken: %s", vif.monitor_cb.cycle, name, text);
  endfunction

  // Discard a frame left open, as a receiver does after a reset
  function void drop_open();
    foreach (open_frames[c]) open_frames[c] = null;
  endfunction

  // Assemble frames from one accepted beat, each channel on its own
  function void take_beat();
    int starts = 0;
    int ends = 0;
    int used = 0;
    int chan = num_chan > 1 ? int'(vif.monitor_cb.chan) : 0;
    orb_frame open_frame = open_frames[chan];
    chan_beats[chan]++;
    for (int k = 0; k < num_seg; k++) begin
      bit sop = vif.monitor_cb.sop[k];
      bit eop = vif.monitor_cb.eop[k];
      if (sop) begin
        starts++;
        if (open_frame != null) begin
          protocol_error($sformatf("sop in segment %0d with frame %0d open", k, frames));
        end
        open_frame = new();
        open_frame.chan = chan;
        open_frame.start_seg = k;
        open_frame.start_cycle = vif.monitor_cb.cycle;
      end
      if (open_frame == null) begin
        if (eop) protocol_error($sformatf("eop in segment %0d outside a frame", k));
        continue;
      end
      segments++;
      used++;
      if (eop) begin
        int count = 16 - int'(vif.monitor_cb.empty[4*k+:4]);
        for (int b = 0; b < count; b++) open_frame.data.push_back(vif.monitor_cb.data[128*k+8*b+:8]);
        open_frame.err = vif.monitor_cb.err[k];
        open_frame.end_cycle = vif.monitor_cb.cycle;
        open_frame.id = int'(frames);
        frames++;
        ends++;
        if (hook != null) hook.frame_event(name, open_frame);
        open_frame = null;
      end else begin
        if (vif.monitor_cb.empty[4*k+:4] != 0)
          protocol_error($sformatf("empty set without eop in segment %0d", k));
        for (int b = 0; b < 16; b++) open_frame.data.push_back(vif.monitor_cb.data[128*k+8*b+:8]);
        if (open_frame.data.size() > 9216 + 64) begin
          protocol_error("frame longer than any legal frame");
          open_frame = null;
        end
      end
    end
    open_frames[chan] = open_frame;
    if (used == 0) begin
      idle_beats++;
      if (reject_idle_beats) protocol_error($sformatf("beat of channel %0d with every segment idle", chan));
    end
    if (hook != null) hook.beat_event(name, starts, ends);
    if (starts > max_starts) max_starts = starts;
    if (ends > max_ends) max_ends = ends;
  endfunction

  task run();
    ready_now = 1'b1;
    if (!passive) vif.sink_cb.ready <= ready_now;
    forever begin
      if (passive) begin
        @(vif.monitor_cb);
        ready_now = vif.monitor_cb.ready;
      end else begin
        @(vif.sink_cb);
      end
      if (measure) begin
        sample_cycles++;
        if (vif.monitor_cb.valid !== 1'b1) idle_cycles++;
      end
      if (vif.monitor_cb.valid === 1'b1 && ready_now) begin
        beats++;
        if (first_cycle < 0) first_cycle = vif.monitor_cb.cycle;
        last_cycle = vif.monitor_cb.cycle;
        take_beat();
      end
      if (!passive) begin
        ready_now = (ready_percent >= 100) ? 1'b1 : ($urandom_range(99) < ready_percent);
        vif.sink_cb.ready <= ready_now;
      end
    end
  endtask
endclass
