// Replicated hold-enable register

module orb_copy_reg #(
    parameter integer COPIES = 1,
    parameter integer RESET  = 1
) (
    input  wire              clk,
    // Reset is only used with RESET set
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire              rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              d,
    output wire [COPIES-1:0] q
);

  reg [COPIES-1:0] copy_reg;

  // Register each copy in its own kept process. Yosys merges the bits of one
  // vector register even when its process is kept, so one process per copy
  // is what keeps the copies apart through synthesis.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : gen_copy
      if (RESET != 0) begin : gen_reset
        (* keep *)
        always @(posedge clk) begin
          if (rst) copy_reg[copy] <= 1'b0;
          else copy_reg[copy] <= d;
        end
      end else begin : gen_plain
        (* keep *)
        always @(posedge clk) begin
          copy_reg[copy] <= d;
        end
      end
    end
  endgenerate

  assign q = copy_reg;

endmodule
