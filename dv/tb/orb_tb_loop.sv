// Stream agent self-test

module orb_tb_loop;
  import orb_model_pkg::*;
  import orb_tb_pkg::*;

  logic clk = 0;
  logic rst = 1'b1;
  logic chan_mode = 1'b0;
  longint cycle = 0;
  int num_seg;
  int num_chan;
  string seed_name;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  orb_stream_if bus (
      .clk(clk),
      .cycle(cycle)
  );

  orb_stream_checker #(
      .NUM_SEG(8)
  ) u_checker (
      .clk(clk),
      .rst(rst),
      .chan_mode(chan_mode),
      .valid(bus.valid),
      .ready(bus.ready),
      .data(bus.data),
      .sop(bus.sop),
      .eop(bus.eop),
      .empty(bus.empty),
      .err(bus.err),
      .chan(bus.chan)
  );

  // Compares every frame taken by the sink with the one sent
  // Frames of each channel keep their order
  class loop_check extends orb_stream_hook;
    orb_frame sent[4][$];
    orb_frame every[$];
    int received;
    int errors;
    virtual function void frame_event(string stream, orb_frame frame);
      if (stream == "source") begin
        sent[frame.chan].push_back(frame);
        every.push_back(frame);
        return;
      end
      received++;
      if (sent[frame.chan].size() == 0) begin
        errors++;
        $display("FAIL: extra frame on channel %0d: %s", frame.chan, frame.hex());
        return;
      end
      begin
        orb_frame expected = sent[frame.chan].pop_front();
        if (expected.data != frame.data || expected.err != frame.err ||
            expected.start_seg != frame.start_seg) begin
          errors++;
          if (errors < 5)
            $display("FAIL: frame %0d differs: sent %s err %0d seg %0d, got %s err %0d seg %0d",
                     received, expected.hex(), expected.err, expected.start_seg, frame.hex(),
                     frame.err, frame.start_seg);
        end
      end
    endfunction
  endclass

  initial begin
    orb_stream_source source;
    orb_stream_sink sink;
    loop_check check = new();
    int total = 0;
    int pending = 0;
    int stalls = 0;

    if (!$value$plusargs("NUM_SEG=%d", num_seg)) num_seg = 8;
    if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "loop";
    if (!$value$plusargs("NUM_CHAN=%d", num_chan)) num_chan = 1;
    void'($urandom(seed_hash(seed_name)));
    $display("tb_stream_loop: %0d segments, %0d channels, seed %s", num_seg, num_chan, seed_name);
    chan_mode = num_chan > 1;
    source = new("source", bus, num_seg);
    sink = new("sink", bus, num_seg);
    source.num_chan = num_chan;
    sink.num_chan = num_chan;
    source.hook = check;
    sink.hook = check;
    source.gap_percent = 20;
    source.idle_seg_percent = 15;
    sink.ready_percent = 70;

    // Start with the bus idle and hold the source until the checker has been
    // reset on the first edge. Valid is written directly because the agents'
    // first drives land only on that edge. The source offers nothing on it, so
    // its next drive of valid cannot be lost against the direct write.
    bus.valid = 1'b0;
    source.hold = 1;
    fork
      source.run();
      sink.run();
    join_none

    // Send frames of every small length and random long ones
    for (int len = 14; len < 200; len++) begin
      orb_frame frame;
      frame = new();
      for (int i = 0; i < len; i++) frame.data.push_back(8'($urandom));
      frame.err = ($urandom_range(9) == 0);
      frame.chan = $urandom_range(num_chan - 1);
      source.push(frame);
      total++;
    end
    for (int i = 0; i < 40; i++) begin
      orb_frame frame;
      int len;
      frame = new();
      len = $urandom_range(14, 9216);
      for (int j = 0; j < len; j++) frame.data.push_back(8'($urandom));
      frame.chan = $urandom_range(num_chan - 1);
      source.push(frame);
      total++;
    end

    // Release the checker, then the source
    @(posedge clk) rst <= 1'b0;
    @(negedge clk) source.hold = 0;

    // Change the channel order now and then, and stop one channel inside a frame for a while
    if (num_chan > 1) fork
      forever begin
        int chan = $urandom_range(num_chan - 1);
        source.order = chan_order_t'($urandom_range(2));
        source.release_on_64 = $urandom_range(1);
        repeat ($urandom_range(100, 400)) @(posedge clk);
        source.stop_mid_frame(chan);
        repeat ($urandom_range(50, 300)) @(posedge clk);
        if (source.stalled[chan]) stalls++;
        source.resume(chan);
      end
    join_none

    while (!source.idle() || check.received < total) begin
      @(posedge clk);
      if (cycle > 200000) begin
        $fatal(1, "FAIL: watchdog after %0d cycles, %0d of %0d frames", cycle, check.received, total);
      end
    end
    repeat (10) @(posedge clk);

    // Every first beat is released once the bus is idle, and never before it was accepted
    foreach (check.every[i])
      if (check.every[i].release_cycle < check.every[i].start_cycle) begin
        check.errors++;
        if (check.errors < 5)
          $display("FAIL: frame %0d of channel %0d released in cycle %0d, accepted in %0d", i,
                   check.every[i].chan, check.every[i].release_cycle, check.every[i].start_cycle);
      end
    $display("tb_stream_loop: %0d frames sent, %0d received, %0d bus errors, %0d mismatches, %0d checker failures",
             total, check.received, sink.errors, check.errors, u_checker.failures);
    if (num_chan > 1)
      $display("tb_stream_loop: beats per channel %0d %0d %0d %0d, %0d channels stopped inside a frame",
               source.chan_beats[0], source.chan_beats[1], source.chan_beats[2], source.chan_beats[3], stalls);
    for (int c = 0; c < 4; c++) pending += check.sent[c].size();
    if (check.errors == 0 && sink.errors == 0 && check.received == total && pending == 0 &&
        u_checker.failures == 0 && (num_chan == 1 || stalls > 0))
      $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end
endmodule
