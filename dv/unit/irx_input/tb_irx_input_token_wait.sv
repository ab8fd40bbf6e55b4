// Ingress input stage, second due token under another channel's commits

`include "orb_macsec_defs.vh"

module tb_irx_input_token_wait;
  localparam int NUM_SEG = 8;
  localparam int MAX_SOF = 2;
  localparam int NUM_CHAN = 4;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int RXSC_WRITES = 100;
  // Receive SA index 0x180 lies in the part of channel 3
  localparam logic [8:0] LOWPN_INDEX = 9'h180;
  // B is accepted in cycle t: A leaves in t+1, channel 3 waits one cycle
  // for its second token in t+2, and B leaves in t+3, so it is on i_* in t+4
  localparam int B_LIMIT = 4;

  bit clk;
  bit rst;

  // AXI write side of the commit block
  logic awvalid;
  logic [31:0] wdata;
  logic is_commit;
  logic is_rxsc;
  wire wr_fire;
  wire awready;
  wire wready;
  wire bvalid;

  wire tok_valid;
  wire [NUM_CHAN-1:0] tok_ready;
  wire [TOK_W-1:0] tok;

  logic s_valid;
  wire s_ready;
  logic [1:0] s_chan;
  logic [NUM_SEG-1:0] s_sop;
  logic [NUM_SEG-1:0] s_eop;

  wire i_valid;
  wire [1:0] i_chan;
  wire [NUM_SEG-1:0] i_eop;
  wire [TOK_W-1:0] i_tok;

  orb_regs_commit #(
      .NUM_SECY(64),
      .NUM_RXSC(128),
      .NUM_RULE(64),
      .NUM_CHAN(NUM_CHAN)
  ) commit_block (
      .clk              (clk),
      .rst              (rst),
      .chan_en          (1'b1),
      .accept_ok        (!rst),
      .s_axil_awvalid   (awvalid),
      .s_axil_awready   (awready),
      .s_axil_wvalid    (awvalid),
      .s_axil_wready    (wready),
      .s_axil_wdata     (wdata),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (),
      .wr_error         (1'b0),
      .wr_is_commit     (is_commit),
      .wr_is_rxsc       (is_rxsc),
      .wr_is_etx_cmd    (1'b0),
      .wr_is_irx_cmd    (1'b0),
      .wr_fire          (wr_fire),
      .etx_tok_valid    (),
      .etx_tok_ready    ({NUM_CHAN{1'b1}}),
      .etx_tok          (),
      .irx_tok_valid    (tok_valid),
      .irx_tok_ready    (tok_ready),
      .irx_tok          (tok),
      .irx_tok_ack_valid(1'b0),
      .irx_tok_ack_src  (1'b0),
      .irx_tok_ack_chan (2'd0),
      .ks_etx_tok_valid (1'b0),
      .ks_etx_tok_ready (),
      .ks_etx_tok       ('0),
      .ks_irx_tok_valid (1'b0),
      .ks_irx_tok_ready (),
      .ks_irx_tok       ('0),
      .q_sc             (),
      .q_sc_idle        ({NUM_CHAN{1'b1}}),
      .stage_rule       ('0),
      .stage_policy     ('0),
      .stage_txsc_an    ('0),
      .stage_lowpn      ('0),
      .stage_rxsc       ('0),
      .stage_port       ('0),
      .stage_etx_key    ('0),
      .stage_etx_salt   ('0),
      .stage_etx_ssci   ('0),
      .stage_etx_pn     ('0),
      .stage_irx_key    ('0),
      .stage_irx_salt   ('0),
      .stage_irx_ssci   ('0),
      .stage_irx_pn     ('0),
      .etx_inst_valid   (),
      .etx_inst_ready   (1'b0),
      .etx_inst_op      (),
      .etx_inst_slot    (),
      .etx_inst_k256    (),
      .etx_inst_key     (),
      .etx_inst_salt    (),
      .etx_inst_ssci    (),
      .etx_inst_pn      (),
      .irx_inst_valid   (),
      .irx_inst_ready   (1'b0),
      .irx_inst_op      (),
      .irx_inst_slot    (),
      .irx_inst_k256    (),
      .irx_inst_key     (),
      .irx_inst_salt    (),
      .irx_inst_ssci    (),
      .irx_inst_pn      (),
      .etx_inst_chan    (),
      .irx_inst_chan    ()
  );

  orb_irx_input #(
      .NUM_SEG (NUM_SEG),
      .MAX_SOF (MAX_SOF),
      .NUM_CHAN(NUM_CHAN)
  ) input_stage (
      .clk             (clk),
      .rst             (rst),
      .adv_next        (1'b1),
      .init_busy       (1'b0),
      .chan_en         (1'b1),
      .s_irx_valid     (s_valid),
      .s_irx_chan      (s_chan),
      .s_irx_ready     (s_ready),
      .s_irx_data      ('0),
      .s_irx_sop       (s_sop),
      .s_irx_eop       (s_eop),
      .s_irx_empty     ('0),
      .s_irx_err       ('0),
      .tok_valid       (tok_valid),
      .tok_ready       (tok_ready),
      .tok             (tok),
      .i_valid         (i_valid),
      .i_chan          (i_chan),
      .i_data          (),
      .i_next          (),
      .i_next_valid    (),
      .i_next_dlast    (),
      .i_next_dlast_pos(),
      .i_sop           (),
      .i_eop           (i_eop),
      .i_empty         (),
      .i_err           (),
      .i_dlast         (),
      .i_dlast_pos     (),
      .i_icv           (),
      .i_len_bad       (),
      .i_tok           (i_tok)
  );

  always #5 clk = ~clk;

  int cycle;
  int writes;
  int tok3_taken;
  int tok0_taken;
  int tok3_out;
  int b_accepted = -1;
  int b_out = -1;

  // Count the writes and tokens, and note when B is accepted and shown
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (wr_fire) writes <= writes + 1;
    if (tok_valid && tok_ready[tok[`ORB_T_CHAN]]) begin
      if (tok[`ORB_T_CHAN] == 2'd3) tok3_taken <= tok3_taken + 1;
      if (tok[`ORB_T_CHAN] == 2'd0) tok0_taken <= tok0_taken + 1;
    end
    if (i_tok[`ORB_T_VALID] && i_tok[`ORB_T_CHAN] == 2'd3) tok3_out <= tok3_out + 1;
    if (s_valid && s_ready && s_chan == 2'd3 && s_eop[0]) b_accepted <= cycle;
    if (i_valid && i_chan == 2'd3 && i_eop[0] && b_out < 0) begin
      b_out <= cycle;
      $display("tb_irx_input_token_wait: cycle %0d, B of channel 3 on i_* after %0d of its tokens",
               cycle, tok3_out + int'(i_tok[`ORB_T_VALID] && i_tok[`ORB_T_CHAN] == 2'd3));
    end
  end

  // Offer the planned writes back to back, each held until it is taken
  int planned;
  int offered;
  always @(posedge clk) begin
    if (rst) begin
      awvalid <= 1'b0;
      offered <= 0;
    end else if (!awvalid || awready) begin
      awvalid <= offered < planned;
      if (offered < planned) begin
        wdata <= '0;
        if (offered < 2) begin
          wdata[`ORB_COMMIT_OP] <= `ORB_TOK_LOWPN;
          wdata[`ORB_COMMIT_INDEX] <= LOWPN_INDEX;
        end else begin
          wdata[`ORB_COMMIT_OP] <= `ORB_TOK_RXSC;
          wdata[`ORB_COMMIT_INDEX] <= 9'd0;
        end
        is_commit <= offered < 2;
        is_rxsc   <= offered >= 2;
        offered   <= offered + 1;
      end
    end
  end

  initial begin
    planned = 0;
    s_valid = 1'b0;
    s_chan = 2'd0;
    s_sop = '0;
    s_eop = '0;
    rst = 1'b1;
    repeat (3) @(posedge clk);
    #1 rst = 1'b0;
    @(posedge clk);

    // Open a frame in beat A of channel 3, and commit lowestPN of a channel 3
    // SA twice, so that two tokens of channel 3 queue behind A
    $display("tb_irx_input_token_wait: beat A and two lowestPN commits of channel 3");
    #1 s_valid = 1'b1;
    s_chan = 2'd3;
    s_sop  = 8'h01;
    s_eop  = 8'h00;
    @(posedge clk);
    #1 s_valid = 1'b0;
    planned = 2;
    wait (writes == 2);
    repeat (4) @(posedge clk);

    // Close the frame with beat B, while receive SC commits of channel 0
    // follow each other on the bus
    $display(
        "tb_irx_input_token_wait: beat B of channel 3, then %0d receive SC commits of channel 0",
        RXSC_WRITES);
    #1 s_valid = 1'b1;
    s_chan  = 2'd3;
    s_sop   = 8'h00;
    s_eop   = 8'h01;
    planned = 2 + RXSC_WRITES;
    @(posedge clk);
    #1 s_valid = 1'b0;
    wait (writes == 2 + RXSC_WRITES);
    repeat (20) @(posedge clk);

    // Judge the wait of B against the one cycle of the document
    $display(
        "tb_irx_input_token_wait: %0d writes, %0d tokens of channel 3 and %0d of channel 0 taken",
        writes, tok3_taken, tok0_taken);
    if (b_accepted < 0 || tok3_taken != 2 || tok0_taken != 2 * RXSC_WRITES) begin
      $display("tb_irx_input_token_wait: the commits were not taken as written");
      $display("FAIL");
    end else if (b_out < 0) begin
      $display("tb_irx_input_token_wait: B never left");
      $display("FAIL");
    end else if (b_out - b_accepted > B_LIMIT) begin
      $display(
          "tb_irx_input_token_wait: B on i_* %0d cycles after it was accepted, at most %0d expected",
          b_out - b_accepted, B_LIMIT);
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
