// Delay line under advance

module orb_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1,
    parameter RESET = 0
) (
    input  wire             clk,
    // Reset is only used with RESET set
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             adv_next,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  wire [WIDTH*(DEPTH+1)-1:0] chain;

  assign chain[WIDTH-1:0] = in_data;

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
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : gen_stage
      reg [WIDTH-1:0] stage_reg;

      if (RESET != 0) begin : gen_reset
        always @(posedge clk) begin
          if (rst) begin
            stage_reg <= {WIDTH{1'b0}};
          end else if (adv_copy[stage]) begin
            stage_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end
      end else begin : gen_plain
        always @(posedge clk) begin
          if (adv_copy[stage]) begin
            stage_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end
      end

      assign chain[(stage+1)*WIDTH+:WIDTH] = stage_reg;
    end
  endgenerate

  assign out_data = chain[DEPTH*WIDTH+:WIDTH];

endmodule
