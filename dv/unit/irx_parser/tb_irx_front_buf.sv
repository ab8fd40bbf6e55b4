// Ingress front skid buffer testbench

`include "orb_macsec_defs.vh"

module tb_irx_front_buf;
  parameter int NUM_SEG = 8;
  parameter int MAX_SOF = 2;
  // Passed to every front testbench, unused here
  parameter int NUM_SECY = 64;
  parameter int NUM_RXSC = 128;

  localparam int TOK_W = `ORB_TOK_W;
  localparam int DESC_W = `ORB_DESC_W;

  bit clk;
  bit rst;
  bit adv;
  always #5 clk = ~clk;

  wire front_adv_next;
  logic f_valid;
  logic [128*NUM_SEG-1:0] f_data;
  logic [NUM_SEG-1:0] f_sop;
  logic [NUM_SEG-1:0] f_eop;
  logic [4*NUM_SEG-1:0] f_empty;
  logic [NUM_SEG-1:0] f_err;
  logic [NUM_SEG-1:0] f_dlast;
  logic [4*NUM_SEG-1:0] f_dlast_pos;
  logic [DESC_W*MAX_SOF-1:0] f_desc;
  logic [128*MAX_SOF-1:0] f_icv;
  logic [TOK_W-1:0] f_tok;
  logic [`ORB_CHAN_W-1:0] f_chan;
  logic [127:0] f_next;
  logic f_next_valid;
  logic f_next_dlast;
  logic [3:0] f_next_dlast_pos;
  logic f_next_end;
  logic f_next_bad;
  logic f_next_err;
  logic [NUM_SEG-1:0] f_skip;
  logic [NUM_SEG-1:0] f_end_bad;

  wire p_valid;
  wire [128*NUM_SEG-1:0] p_data;
  wire [NUM_SEG-1:0] p_sop;
  wire [NUM_SEG-1:0] p_eop;
  wire [4*NUM_SEG-1:0] p_empty;
  wire [NUM_SEG-1:0] p_err;
  wire [NUM_SEG-1:0] p_dlast;
  wire [4*NUM_SEG-1:0] p_dlast_pos;
  wire [DESC_W*MAX_SOF-1:0] p_desc;
  wire [128*MAX_SOF-1:0] p_icv;
  wire [TOK_W-1:0] p_tok;
  wire [`ORB_CHAN_W-1:0] p_chan;
  wire [127:0] p_next;
  wire p_next_valid;
  wire p_next_dlast;
  wire [3:0] p_next_dlast_pos;
  wire p_next_end;
  wire p_next_bad;
  wire p_next_err;
  wire [NUM_SEG-1:0] p_skip;
  wire [NUM_SEG-1:0] p_end_bad;

  orb_irx_front_buf #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .adv           (adv),
      .front_adv_next(front_adv_next),
      .f_valid       (f_valid),
      .f_data        (f_data),
      .f_sop         (f_sop),
      .f_eop         (f_eop),
      .f_empty       (f_empty),
      .f_err         (f_err),
      .f_dlast       (f_dlast),
      .f_dlast_pos   (f_dlast_pos),
      .f_desc        (f_desc),
      .f_icv         (f_icv),
      .f_tok         (f_tok),
      .f_chan        (f_chan),
      .f_next        (f_next),
      .f_next_valid  (f_next_valid),
      .f_next_dlast  (f_next_dlast),
      .f_next_dlast_pos(f_next_dlast_pos),
      .f_next_end    (f_next_end),
      .f_next_bad    (f_next_bad),
      .f_next_err    (f_next_err),
      .f_skip        (f_skip),
      .f_end_bad     (f_end_bad),
      .p_valid       (p_valid),
      .p_data        (p_data),
      .p_sop         (p_sop),
      .p_eop         (p_eop),
      .p_empty       (p_empty),
      .p_err         (p_err),
      .p_dlast       (p_dlast),
      .p_dlast_pos   (p_dlast_pos),
      .p_desc        (p_desc),
      .p_icv         (p_icv),
      .p_tok         (p_tok),
      .p_chan        (p_chan),
      .p_next        (p_next),
      .p_next_valid  (p_next_valid),
      .p_next_dlast  (p_next_dlast),
      .p_next_dlast_pos(p_next_dlast_pos),
      .p_next_end    (p_next_end),
      .p_next_bad    (p_next_bad),
      .p_next_err    (p_next_err),
      .p_skip        (p_skip),
      .p_end_bad     (p_end_bad)
  );

  // Front stand-in: output registers that change only when the front advances
  bit front_adv;
  int produced = 0;
  int consumed = 0;
  int errors = 0;
  int cycle = 0;
  int front_holds = 0;
  longint unsigned seq = 0;
  int pct_stall = 30;
  int run_cycles = 200000;
  longint unsigned sent_q[$];
  bit sent_tok_q[$];
  bit [`ORB_CHAN_W-1:0] sent_chan_q[$];
  bit [133:0] sent_next_q[$];
  bit [2*NUM_SEG+2:0] sent_end_q[$];
  int end_marks = 0;
  int chan_seen[4] = '{default: 0};

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    front_adv <= rst ? 1'b0 : front_adv_next;
    adv <= !(int'($urandom % 100) < pct_stall);
    if (rst) begin
      f_valid <= 1'b0;
      f_tok   <= '0;
      f_sop   <= '0;
      f_next_end <= 1'b0;
      f_next_bad <= 1'b0;
      f_next_err <= 1'b0;
      f_skip <= '0;
      f_end_bad <= '0;
    end else if (front_adv) begin
      // A beat, a token, both or a bubble, each carrying a sequence number
      int kind;
      kind = int'($urandom % 4);
      f_data <= {$urandom, $urandom, $urandom, $urandom};
      f_valid <= kind != 0;
      f_chan <= `ORB_CHAN_W'($urandom);
      f_next <= {$urandom, $urandom, $urandom, $urandom};
      f_next_valid <= kind != 0 && $urandom % 2 == 1;
      f_next_dlast <= kind != 0 && $urandom % 2 == 1;
      f_next_dlast_pos <= 4'($urandom);
      f_next_end <= kind != 0 && $urandom % 2 == 1;
      f_next_bad <= kind != 0 && $urandom % 2 == 1;
      f_next_err <= kind != 0 && $urandom % 2 == 1;
      f_skip <= (kind != 0) ? NUM_SEG'($urandom) : '0;
      f_end_bad <= (kind != 0) ? NUM_SEG'($urandom) : '0;
      f_sop <= (kind != 0) ? NUM_SEG'(1) : '0;
      f_tok <= '0;
      if (kind == 3 || (kind == 0 && $urandom % 2 == 1)) f_tok[`ORB_T_VALID] <= 1'b1;
      f_desc <= '0;
      f_desc[63:0] <= seq;
      seq <= seq + 1;
    end
    if (!rst && !front_adv) front_holds++;
  end

  // Record what the front produced, in the cycle after it advanced
  bit fresh;
  always @(posedge clk) begin
    if (rst) fresh <= 1'b0;
    else fresh <= front_adv;
  end

  always @(negedge clk) begin
    if (!rst && fresh && (f_valid || f_tok[`ORB_T_VALID])) begin
      sent_q.push_back(longint'(f_desc[63:0]));
      sent_tok_q.push_back(f_tok[`ORB_T_VALID]);
      sent_chan_q.push_back(f_chan);
      sent_next_q.push_back({f_next_dlast_pos, f_next_dlast && f_valid, f_next_valid && f_valid,
                             f_next});
      sent_end_q.push_back({f_next_end, f_next_bad, f_next_err, f_skip, f_end_bad});
      produced++;
    end
  end

  // The validator takes what is shown whenever it advances
  always @(posedge clk) begin
    if (!rst && adv && (p_valid || p_tok[`ORB_T_VALID])) begin
      if (sent_q.size() == 0) fail("validator took a beat the front never made");
      else begin
        if (longint'(p_desc[63:0]) != sent_q[0])
          fail($sformatf("beat %0d shown, expected %0d", p_desc[63:0], sent_q[0]));
        if (p_tok[`ORB_T_VALID] != sent_tok_q[0]) fail("token mark changed");
        if (p_valid && p_chan != sent_chan_q[0])
          fail($sformatf("beat of channel %0d shown as channel %0d", sent_chan_q[0], p_chan));
        if (p_valid) chan_seen[p_chan]++;
        if (p_valid && {p_next_dlast_pos, p_next_dlast, p_next_valid, p_next} != sent_next_q[0])
          fail("next segment or its marks changed on the way");
        if (!p_valid && (p_next_valid || p_next_dlast)) fail("next segment marked on a bubble");
        if ({p_next_end, p_next_bad, p_next_err, p_skip, p_end_bad} != sent_end_q[0])
          fail("end, SL or skip marks changed on the way");
        if (p_valid && p_next_end) end_marks++;
        void'(sent_q.pop_front());
        void'(sent_tok_q.pop_front());
        void'(sent_chan_q.pop_front());
        void'(sent_next_q.pop_front());
        void'(sent_end_q.pop_front());
      end
      consumed++;
    end
    if (!rst && !p_valid && !p_tok[`ORB_T_VALID] && (p_sop != '0 || p_eop != '0 || p_dlast != '0 ||
        p_next_end || p_skip != '0 || p_end_bad != '0))
      fail("sideband on a bubble");
    if (!rst && dut.count_reg > 2'd2) fail("buffer over two entries");
  end

  initial begin
    int holds_at_full_rate;
    $display("tb_irx_front_buf NUM_SEG=%0d MAX_SOF=%0d", NUM_SEG, MAX_SOF);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (run_cycles) @(posedge clk);

    // With the validator always advancing the front never holds
    pct_stall = 0;
    repeat (20) @(posedge clk);
    holds_at_full_rate = front_holds;
    repeat (20000) @(posedge clk);
    if (front_holds != holds_at_full_rate)
      fail($sformatf("front held %0d times under a steady output", front_holds - holds_at_full_rate));
    repeat (10) @(posedge clk);
    $display("%0d beats and tokens made, %0d taken, %0d left, front held %0d cycles", produced,
             consumed, sent_q.size(), front_holds);
    if (produced - consumed > 2) fail("more than two entries never taken");
    $display("beats taken per channel: %0d %0d %0d %0d", chan_seen[0], chan_seen[1], chan_seen[2],
             chan_seen[3]);
    for (int c = 0; c < 4; c++) if (chan_seen[c] < 1000) fail("too few beats of a channel");
    $display("%0d beats taken with a frame finished early", end_marks);
    if (end_marks < 1000) fail("too few beats with a frame finished early");
    if (errors == 0 && consumed > 1000) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "tb_irx_front_buf failed");
    end
  end

endmodule
