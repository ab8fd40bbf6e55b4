// Functional coverage of the test plan

class orb_coverage;
  int suite;
  int protection;
  int tag_form;
  int short_data;
  int start_seg;
  int outcome;
  int error_kind;
  int in_err;
  int starts;
  int ends;
  int stream;
  int commit_op;
  int in_flight;
  int validate;
  int ec;
  int bad_icv;
  int corner;
  int etx_outcome;
  int secy_frames;
  int chan_order_kind;
  int chan_event_kind;
  int chan_input;
  int chan_input_order;
  int run_length;
  int stall_event;
  int stall_direction;

  // Port view of each input of the channelized mode (0 s_etx, 1 s_irx), per channel: a frame
  // open after the channel's last beat, the cycle of that beat, and the run of beats under way
  localparam int STALL_CYCLES = 100;
  bit chan_open[2][4];
  longint chan_last[2][4];
  longint input_last[2];
  int run_chan[2];
  int run_beats[2];
  bit run_in_order[2];

  // Secured egress frames
  covergroup cg_egress;
    cp_suite: coverpoint suite {bins value[] = {[0 : 3]};}
    cp_protection: coverpoint protection {bins integrity = {0}; bins offset_0 = {1}; bins offset_30 = {2}; bins offset_50 = {3};}
    cp_form: coverpoint tag_form {bins sci = {0}; bins es = {1}; bins implicit = {2};}
    cp_short: coverpoint short_data {bins under_48 = {1}; bins other = {0};}
    cp_start: coverpoint start_seg {bins segment[] = {[0 : 7]};}
    x_suite_protection: cross cp_suite, cp_protection;
    x_suite_form: cross cp_suite, cp_form;
  endgroup

  // Ingress frames by outcome and by generated case
  covergroup cg_ingress;
    cp_outcome: coverpoint outcome {
      bins ok = {`ORB_IRX_OK};
      bins delayed = {`ORB_IRX_DELAYED};
      bins unchecked = {`ORB_IRX_UNCHECKED};
      bins late = {`ORB_IRX_LATE};
      bins invalid = {`ORB_IRX_INVALID};
      bins not_valid = {`ORB_IRX_NOT_VALID};
      bins not_using_sa = {`ORB_IRX_NOT_USING_SA};
      bins unused_sa = {`ORB_IRX_UNUSED_SA};
      bins untagged = {`ORB_IRX_UNTAGGED};
      bins no_tag = {`ORB_IRX_NO_TAG};
      bins bad_tag = {`ORB_IRX_BAD_TAG};
      bins unknown_sci = {`ORB_IRX_UNKNOWN_SCI};
      bins no_sci = {`ORB_IRX_NO_SCI};
      bins eapol = {`ORB_IRX_EAPOL};
    }
    cp_suite: coverpoint suite {bins value[] = {[0 : 3]};}
    cp_start: coverpoint start_seg {bins segment[] = {[0 : 7]};}
    cp_in_err: coverpoint in_err {bins clean = {0}; bins errored = {1};}
    cp_validate: coverpoint validate {bins disabled = {0}; bins check = {1}; bins strict = {2};}
    x_outcome_suite: cross cp_outcome, cp_suite;
    x_outcome_validate: cross cp_outcome, cp_validate;
  endgroup

  // Egress frames by outcome
  covergroup cg_egress_outcome;
    cp_outcome: coverpoint etx_outcome {
      bins integrity = {`ORB_ETX_PROTECTED};
      bins encrypted = {`ORB_ETX_ENCRYPTED};
      bins untagged = {`ORB_ETX_UNTAGGED};
      bins eapol = {`ORB_ETX_EAPOL};
      bins drop_rule = {`ORB_ETX_DROP_RULE};
      bins drop_no_sa = {`ORB_ETX_DROP_NOSA};
      bins drop_exhausted = {`ORB_ETX_DROP_EXHAUSTED};
    }
  endgroup

  // Received E and C combinations in each validateFrames mode, with good and bad ICVs
  covergroup cg_ec;
    cp_ec: coverpoint ec {bins none = {0}; bins c_only = {1}; bins e_only = {2}; bins both = {3};}
    cp_validate: coverpoint validate {bins disabled = {0}; bins check = {1}; bins strict = {2};}
    cp_icv: coverpoint bad_icv {bins good = {0}; bins bad = {1};}
    x_ec_validate_icv: cross cp_ec, cp_validate, cp_icv;
  endgroup

  // Corner cases of the specification, each one bin
  covergroup cg_corner;
    cp_corner: coverpoint corner {
      bins xpn_wrap_below_lowest = {0};
      bins an_switch_s_etx_beat = {1};
      bins exhausted_with_frame_in_flight = {2};
      bins offset_50_short_data = {3};
      bins sl_under_48_ingress = {4};
      bins cut_frame = {5};
      bins install_output_held = {6};
      bins install_idle_link = {7};
      bins three_ends_in_one_beat = {8};
      bins an_switch_m_etx_beat = {9};
      bins an_switch_s_irx_beat = {10};
    }
  endgroup

  covergroup cg_generated;
    cp_kind: coverpoint error_kind {bins kind[] = {[0 : 14]};}
    cp_form: coverpoint tag_form {bins sci = {0}; bins es = {1}; bins implicit = {2};}
  endgroup

  // Frame starts and ends per beat on each stream
  covergroup cg_beat;
    cp_stream: coverpoint stream {bins s_etx = {0}; bins m_etx = {1}; bins s_irx = {2}; bins m_irx = {3};}
    cp_starts: coverpoint starts {bins none = {0}; bins one = {1}; bins two = {2}; bins more = {[3 : 8]};}
    cp_ends: coverpoint ends {bins none = {0}; bins one = {1}; bins two = {2}; bins more = {[3 : 8]};}
  endgroup

  // Commits against frames in flight
  covergroup cg_commit;
    cp_op: coverpoint commit_op {bins rule = {1}; bins secy = {2}; bins txsc_an = {3}; bins lowpn = {6}; bins rxsc = {7}; bins port = {9}; bins install = {16}; bins disable_sa = {17};}
    cp_in_flight: coverpoint in_flight {bins idle = {0}; bins few = {[1 : 3]}; bins many = {[4 : $]};}
    x_op_in_flight: cross cp_op, cp_in_flight;
  endgroup

  // Commits that change the values of a SecY with its own frames in flight at the response
  covergroup cg_commit_frames;
    cp_op: coverpoint commit_op {bins rule = {1}; bins txsc_an = {3}; bins disable_sa = {17};}
    cp_frames: coverpoint secy_frames {bins one = {1}; bins two = {2}; bins three = {3};}
    x_op_frames: cross cp_op, cp_frames;
  endgroup

  // Frame starts and ends per beat by stream
  covergroup cg_beat_stream;
    cp_stream: coverpoint stream {bins s_etx = {0}; bins m_etx = {1}; bins s_irx = {2}; bins m_irx = {3};}
    cp_ends: coverpoint ends {bins none = {0}; bins one = {1}; bins two = {2}; bins more = {[3 : 8]};}
    x_stream_ends: cross cp_stream, cp_ends;
  endgroup

  // Orders of the channels on the inputs of the channelized mode
  covergroup cg_chan_order;
    cp_order: coverpoint chan_order_kind {bins round_robin = {0}; bins random = {1}; bins runs = {2};}
  endgroup

  // Stopped channels and the work held for them
  covergroup cg_chan_event;
    cp_event: coverpoint chan_event_kind {
      bins stalled_channel = {0};
      bins commit_of_stalled_channel = {1};
      bins install_of_stalled_channel = {2};
      bins installs_pending_on_several_channels = {3};
    }
  endgroup

  // Orders seen at each input, from the source's order when the beat was accepted
  covergroup cg_chan_input;
    cp_input: coverpoint chan_input {bins s_etx = {0}; bins s_irx = {1};}
    cp_order: coverpoint chan_input_order {bins round_robin = {0}; bins random = {1}; bins runs = {2};}
    x_input_order: cross cp_input, cp_order;
  endgroup

  // Runs of one channel's beats at each input while the source sends runs of 1 to 8 beats
  covergroup cg_chan_run;
    cp_input: coverpoint chan_input {bins s_etx = {0}; bins s_irx = {1};}
    cp_length: coverpoint run_length {bins beats[] = {[1 : 8]};}
    x_input_length: cross cp_input, cp_length;
  endgroup

  // A channel stalled inside a frame at one input, and AXI writes of commits and installs made
  // while it is, of the stalled channel and of another one
  covergroup cg_chan_stall;
    cp_event: coverpoint stall_event {
      bins stalled = {0};
      bins commit_of_stalled = {1};
      bins install_of_stalled = {2};
      bins commit_of_other = {3};
      bins install_of_other = {4};
    }
    cp_direction: coverpoint stall_direction {bins egress = {0}; bins ingress = {1};}
    x_event_direction: cross cp_event, cp_direction;
  endgroup

  function new();
    cg_chan_input = new();
    cg_chan_run = new();
    cg_chan_stall = new();
    chan_clear();
    cg_chan_order = new();
    cg_chan_event = new();
    cg_egress = new();
    cg_ingress = new();
    cg_generated = new();
    cg_beat = new();
    cg_commit = new();
    cg_egress_outcome = new();
    cg_ec = new();
    cg_corner = new();
    cg_beat_stream = new();
    cg_commit_frames = new();
  endfunction

  function void egress(int suite, int protection, int tag_form, bit short_data, int start_seg);
    this.suite = suite;
    this.protection = protection;
    this.tag_form = tag_form;
    this.short_data = short_data;
    this.start_seg = start_seg;
    cg_egress.sample();
  endfunction

  function void ingress(int outcome, int suite, int start_seg, bit in_err, int validate);
    this.validate = validate;
    this.outcome = outcome;
    this.suite = suite;
    this.start_seg = start_seg;
    this.in_err = in_err;
    cg_ingress.sample();
  endfunction

  function void generated(int error_kind, int tag_form);
    this.error_kind = error_kind;
    this.tag_form = tag_form;
    cg_generated.sample();
  endfunction

  function void beat(int stream, int starts, int ends);
    this.stream = stream;
    this.starts = starts;
    this.ends = ends;
    cg_beat.sample();
    cg_beat_stream.sample();
    if (stream != 1 && stream != 3 && ends >= 3) hit(8);
  endfunction

  function void egress_outcome(int outcome);
    etx_outcome = outcome;
    cg_egress_outcome.sample();
  endfunction

  function void ec_frame(bit e_bit, bit c_bit, int validate, bit bad_icv);
    this.ec = {e_bit, c_bit};
    this.validate = validate;
    this.bad_icv = bad_icv;
    cg_ec.sample();
  endfunction

  function void hit(int corner);
    this.corner = corner;
    cg_corner.sample();
  endfunction

  function void commit(int op);
    commit_op = op;
    cg_commit.sample();
  endfunction

  function void chan_order(int order);
    chan_order_kind = order;
    cg_chan_order.sample();
  endfunction

  function void chan_hit(int kind);
    chan_event_kind = kind;
    cg_chan_event.sample();
  endfunction

  // Forget the port view, as after a reset of the engine
  function void chan_clear();
    foreach (chan_open[d, c]) begin
      chan_open[d][c] = 0;
      chan_last[d][c] = 0;
    end
    foreach (input_last[d]) begin
      input_last[d] = 0;
      run_chan[d] = -1;
      run_beats[d] = 0;
      run_in_order[d] = 0;
    end
  endfunction

  function bit chan_stalled(int direction, int chan, longint cycle);
    return chan_open[direction][chan] && cycle - chan_last[direction][chan] >= STALL_CYCLES &&
        input_last[direction] > chan_last[direction][chan];
  endfunction

  // Take one accepted beat of an input. Order is the source's order, or -1 for a scripted beat.
  function void chan_beat(int direction, int chan, int order, bit [7:0] sop, bit [7:0] eop, longint cycle);
    chan_input = direction;
    if (order >= 0) begin
      chan_input_order = order;
      cg_chan_input.sample();
    end

    // Close a run when the channel changes
    if (chan != run_chan[direction]) begin
      if (run_in_order[direction] && run_beats[direction] > 0) begin
        run_length = run_beats[direction];
        cg_chan_run.sample();
      end
      run_chan[direction] = chan;
      run_beats[direction] = 0;
      run_in_order[direction] = 1;
    end
    run_beats[direction]++;
    if (order != 2) run_in_order[direction] = 0;

    // A beat of another channel passes one that waits inside a frame
    for (int c = 0; c < 4; c++) begin
      if (c != chan && chan_open[direction][c] && cycle - chan_last[direction][c] >= STALL_CYCLES) begin
        stall_event = 0;
        stall_direction = direction;
        cg_chan_stall.sample();
      end
    end

    // Follow the channel's frame through the beat's segments
    for (int k = 0; k < 8; k++) begin
      if (sop[k]) chan_open[direction][chan] = 1;
      if (eop[k]) chan_open[direction][chan] = 0;
    end
    chan_last[direction][chan] = cycle;
    input_last[direction] = cycle;
  endfunction

  // Take an AXI write of a commit or install of a channel, to the directions in mask (bit 0
  // egress, bit 1 ingress)
  function void chan_write(bit install, int mask, int chan, longint cycle);
    for (int d = 0; d < 2; d++) begin
      bit other = 0;
      if (!mask[d]) continue;
      for (int c = 0; c < 4; c++) if (c != chan && chan_stalled(d, c, cycle)) other = 1;
      stall_direction = d;
      if (chan_stalled(d, chan, cycle)) begin
        stall_event = install ? 2 : 1;
        cg_chan_stall.sample();
      end else if (other) begin
        stall_event = install ? 4 : 3;
        cg_chan_stall.sample();
      end
    end
  endfunction

  function void commit_frames(int op, int frames);
    commit_op = op;
    secy_frames = frames;
    cg_commit_frames.sample();
  endfunction
endclass
