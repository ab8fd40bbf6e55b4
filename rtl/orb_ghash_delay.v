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
  genvar stage;
  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      reg             adv_reg;
      reg [WIDTH-1:0] pipe_reg;

      (* keep *)
      always @(posedge clk) begin
        adv_reg <= adv_next;
      end

      if (RESET != 0) begin : g_reset
        always @(posedge clk) begin
          if (rst) begin
            pipe_reg <= {WIDTH{1'b0}};
          end else if (adv_reg) begin
            pipe_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end
      end else begin : g_plain
        always @(posedge clk) begin
          if (adv_reg) begin
            pipe_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end
      end

      assign chain[(stage+1)*WIDTH+:WIDTH] = pipe_reg;
    end
  endgenerate

  assign out = chain[DEPTH*WIDTH+:WIDTH];

endmodule
