// Flip-flop register file

module orb_regfile #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 8,
    parameter integer ADDR_W = 6,
    parameter integer RD_PORTS = 1,
    parameter integer WR_PORTS = 1,
    parameter integer RESET = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                       clk,
    // Unused when RESET is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [RD_PORTS*ADDR_W-1:0] rd_addr,
    output wire [ RD_PORTS*WIDTH-1:0] rd_data,
    input  wire [       WR_PORTS-1:0] wr_en,
    input  wire [WR_PORTS*ADDR_W-1:0] wr_addr,
    input  wire [ WR_PORTS*WIDTH-1:0] wr_data
);

  reg [DEPTH*WIDTH-1:0] entry_reg;

  // Write each entry, the highest write port winning
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : gen_entry
      reg                 hit;
      reg     [WIDTH-1:0] value;
      integer             port;

      always @(*) begin
        hit   = 1'b0;
        value = entry_reg[entry*WIDTH+:WIDTH];
        for (port = 0; port < WR_PORTS; port = port + 1) begin
          if (wr_en[port] && wr_addr[port*ADDR_W+:ADDR_W] == entry) begin
            hit   = 1'b1;
            value = wr_data[port*WIDTH+:WIDTH];
          end
        end
      end

      if (RESET != 0) begin : gen_reset
        always @(posedge clk) begin
          if (rst) entry_reg[entry*WIDTH+:WIDTH] <= RESET_VALUE;
          else if (hit) entry_reg[entry*WIDTH+:WIDTH] <= value;
        end
      end else begin : gen_plain
        always @(posedge clk) begin
          if (hit) entry_reg[entry*WIDTH+:WIDTH] <= value;
        end
      end
    end
  endgenerate

  // Read each port through its own multiplexer tree
  genvar port_rd;
  generate
    for (port_rd = 0; port_rd < RD_PORTS; port_rd = port_rd + 1) begin : gen_read
      assign rd_data[port_rd*WIDTH+:WIDTH] =
          entry_reg[rd_addr[port_rd*ADDR_W+:ADDR_W]*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
