// AES key pipeline, cut out of the core proof

module orb_aes_key_pipe (
    // Kept so that the logic feeding the cut stays in the model
    /* verilator lint_off UNUSEDSIGNAL */
    (* keep *) input  wire          clk,
    (* keep *) input  wire          adv_next,
    (* keep *) input  wire [ 255:0] in_key,
    (* keep *) input  wire          in_k256,
    /* verilator lint_on UNUSEDSIGNAL */
               output wire [1791:0] round_keys
);

  // Leave the round keys undriven, so that the proof makes them a free value
  // in every cycle (setundef -undriven -anyseq). The miter gives both copies
  // the same keys and checks that both copies feed the same inputs.
  wire [1791:0] free_keys;

  assign round_keys = free_keys;

endmodule
