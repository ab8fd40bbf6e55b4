// Delay line under advance

module orb_ghash_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1,
    parameter RESET = 0
) (
    input              clk,
    // Reset is only used with RESET set
    /* verilator lint_off UNUSEDSIGNAL */
    input              rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input              adv_next,
    input  [WIDTH-1:0] in,
    output [WIDTH-1:0] out
);

  wire [WIDTH*(DEPTH+1)-1:0] chain;

  assign chain[WIDTH-1:0] = in;

  // Give every stage its own copy of the hold enable
  wire [DEPTH-1:0] adv_copy;

  orb_copy_reg #(
      .COPIES(DEPTH),
      .RESET (0)
  ) adv_copies (
      .clk(clk),
      .rst(1'b0),
      .d  (adv_next),
      .q  (adv_copy)
  );

  genvar stage;
  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      reg [WIDTH-1:0] pipe_reg;

      if (RESET != 0) begin : g_reset
        always @(posedge clk) begin
          if (rst) begin
            pipe_reg <= {WIDTH{1'b0}};
          end else if (adv_copy[stage]) begin
            pipe_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end
      end else begin : g_plain
        always @(posedge clk) begin
          if (adv_copy[stage]) begin
            pipe_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end
      end

      assign chain[(stage+1)*WIDTH+:WIDTH] = pipe_reg;
    end
  endgenerate

  assign out = chain[DEPTH*WIDTH+:WIDTH];

endmodule
