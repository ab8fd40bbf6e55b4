// Ingress input stage, second due token under other channels' tokens

`include "orb_macsec_defs.vh"

module tb_irx_input_token_wait;
  localparam int NUM_SEG = 8;
  localparam int MAX_SOF = 2;
  localparam int NUM_CHAN = 4;
  localparam int TOK_W = `ORB_TOK_W;
  localparam int STREAM = 200;
  // B is accepted in cycle t: A leaves in t+1, channel 3 waits one cycle
  // for its second token in t+2, and B leaves in t+3, so it is on i_* in t+4
  localparam int B_LIMIT = 4;

  bit clk;
  bit rst;
  logic s_valid;
  wire s_ready;
  logic [1:0] s_chan;
  logic [128*NUM_SEG-1:0] s_data;
  logic [NUM_SEG-1:0] s_sop;
  logic [NUM_SEG-1:0] s_eop;
  logic tok_valid;
  wire [NUM_CHAN-1:0] tok_ready;
  logic [TOK_W-1:0] tok;

  wire i_valid;
  wire [1:0] i_chan;
  wire [NUM_SEG-1:0] i_sop;
  wire [NUM_SEG-1:0] i_eop;
  wire [TOK_W-1:0] i_tok;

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
      .s_irx_data      (s_data),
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
      .i_sop           (i_sop),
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
  int b_accepted = -1;
  int b_out = -1;
  int tok0_taken;
  int tok3_out;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tok_valid && tok[`ORB_T_CHAN] == 2'd0 && tok_ready[0]) tok0_taken <= tok0_taken + 1;
    if (s_valid && s_ready && s_chan == 2'd3 && s_eop[0]) b_accepted <= cycle;
    if (i_tok[`ORB_T_VALID] && i_tok[`ORB_T_CHAN] == 2'd3) tok3_out <= tok3_out + 1;
    if (i_valid && i_chan == 2'd3 && i_eop[0] && b_out < 0) begin
      b_out <= cycle;
      $display(
          "tb_irx_input_token_wait: cycle %0d, B of channel 3 on i_* with %0d of its tokens out",
          cycle, tok3_out + int'(i_tok[`ORB_T_VALID] && i_tok[`ORB_T_CHAN] == 2'd3));
    end
  end

  function automatic logic [TOK_W-1:0] token(input logic [1:0] chan);
    logic [TOK_W-1:0] word = '0;
    word[`ORB_T_VALID] = 1'b1;
    word[`ORB_T_CHAN]  = chan;
    return word;
  endfunction

  initial begin
    s_valid = 1'b0;
    s_chan = 2'd0;
    s_data = '0;
    s_sop = '0;
    s_eop = '0;
    tok_valid = 1'b0;
    tok = '0;
    rst = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    // Open a frame in beat A of channel 3 and queue two of its tokens behind A
    $display("tb_irx_input_token_wait: beat A and two tokens of channel 3");
    s_valid <= 1'b1;
    s_chan  <= 2'd3;
    s_sop   <= 8'h01;
    s_eop   <= 8'h00;
    @(posedge clk);
    s_valid <= 1'b0;
    tok_valid <= 1'b1;
    tok <= token(2'd3);
    @(posedge clk);
    tok <= token(2'd3);
    @(posedge clk);
    tok_valid <= 1'b0;
    @(posedge clk);

    // Close the frame with beat B, while channel 0 offers a token in every
    // cycle, as back-to-back receive SC commits of channel 0 do
    $display(
        "tb_irx_input_token_wait: beat B of channel 3, then a token of channel 0 in every cycle");
    s_valid <= 1'b1;
    s_chan <= 2'd3;
    s_sop <= 8'h00;
    s_eop <= 8'h01;
    tok_valid <= 1'b1;
    tok <= token(2'd0);
    @(posedge clk);
    s_valid <= 1'b0;
    repeat (STREAM - 1) @(posedge clk);
    tok_valid <= 1'b0;
    repeat (20) @(posedge clk);

    // Judge the wait of B against the document's one cycle
    $display("tb_irx_input_token_wait: %0d tokens of channel 0 taken, B accepted in cycle %0d",
             tok0_taken, b_accepted);
    if (b_accepted < 0 || tok0_taken != STREAM) begin
      $display("tb_irx_input_token_wait: the stream was not taken as offered");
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
