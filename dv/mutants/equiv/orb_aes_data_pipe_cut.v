// AES data pipeline, cut out of the core proof

module orb_aes_data_pipe #(
    parameter NUM_KEY  = 1,
    parameter SELECT_W = 1
) (
    // Kept so that the logic feeding the cut stays in the model
    /* verilator lint_off UNUSEDSIGNAL */
    (* keep *) input  wire                    clk,
    (* keep *) input  wire                    adv_next,
    (* keep *) input  wire [           127:0] in_block,
    (* keep *) input  wire [           127:0] in_first_key,
    (* keep *) input  wire [    SELECT_W-1:0] in_select,
    (* keep *) input  wire                    in_k256,
    (* keep *) input  wire [NUM_KEY*1792-1:0] round_keys,
    /* verilator lint_on UNUSEDSIGNAL */
               output wire [           127:0] out_block
);

  // Leave the output block undriven, so that the proof makes it a free value
  // in every cycle (setundef -undriven -anyseq). The miter gives both copies
  // the same block and checks that both copies feed the same inputs.
  wire [127:0] free_block;

  assign out_block = free_block;

endmodule
