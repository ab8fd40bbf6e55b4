// Single-port RAM wrapper

module orb_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Arrays above the flow's memory limit become ASAP7 fakeram macros when
  // synthesis defines ORB_FAKERAM
`ifdef ORB_FAKERAM
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : gen_macro
      orb_ram_sp_macro #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : gen_model
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write, or read with one cycle of latency
      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
      end

      // A macro gives no defined output after a write, so the model drives the
      // inverted write data to expose any reader that relies on it.
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            rdata_reg <= ~wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
