// Carry-less product, cut out of the core proof

module orb_gf128_clmul64 (
    // Kept so that the logic feeding the cut stays in the model
    /* verilator lint_off UNUSEDSIGNAL */
    (* keep *) input [63:0] a,
    (* keep *) input [63:0] b,
    /* verilator lint_on UNUSEDSIGNAL */
    output [126:0] p
);

  // Leave the product undriven, so that the proof makes it a free value in
  // every cycle (setundef -undriven -anyseq). The miter gives both copies the
  // same product whenever their operands are equal.
  wire [126:0] free_product;

  assign p = free_product;

endmodule
