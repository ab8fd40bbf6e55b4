// Register file read rules

module orb_regfile_checker #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 8,
    parameter int ADDR_W = 6,
    parameter int RD_PORTS = 1,
    parameter int WR_PORTS = 1,
    parameter int RESET = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic                       clk,
    input logic                       rst,
    input logic [RD_PORTS*ADDR_W-1:0] rd_addr,
    input logic [ RD_PORTS*WIDTH-1:0] rd_data,
    input logic [       WR_PORTS-1:0] wr_en,
    input logic [WR_PORTS*ADDR_W-1:0] wr_addr,
    input logic [ WR_PORTS*WIDTH-1:0] wr_data
);

  // Last value written per entry, the highest write port of a cycle last
  logic [WIDTH-1:0] last_value[DEPTH];
  logic [DEPTH-1:0] written;

  initial written = '0;

  always @(posedge clk) begin
    if (rst && RESET != 0) begin
      for (int k = 0; k < DEPTH; k++) last_value[k] <= RESET_VALUE;
      written <= '1;
    end else begin
      for (int port = 0; port < WR_PORTS; port++) begin
        if (wr_en[port] && int'(wr_addr[port*ADDR_W+:ADDR_W]) < DEPTH) begin
          last_value[wr_addr[port*ADDR_W+:ADDR_W]] <= wr_data[port*WIDTH+:WIDTH];
          written[wr_addr[port*ADDR_W+:ADDR_W]] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < RD_PORTS; port++) begin : gen_read
    wire [ADDR_W-1:0] addr = rd_addr[port*ADDR_W+:ADDR_W];
    wire [WIDTH-1:0] data = rd_data[port*WIDTH+:WIDTH];
    wire in_table = int'(addr) < DEPTH;

    a_read_last_written :
    assert property (@(posedge clk) in_table && written[addr] |-> data == last_value[addr])
    else $error("%m: entry %0d reads %h, last written %h", addr, data, last_value[addr]);

    // Reads in and after a reset cycle hold the reset value until written
    if (RESET != 0) begin : gen_reset
      a_reset_value :
      assert property (@(posedge clk) $past(rst) && in_table |-> data == RESET_VALUE)
      else $error("%m: entry %0d reads %h after reset", addr, data);
    end
  end

endmodule

bind orb_regfile orb_regfile_checker #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .ADDR_W     (ADDR_W),
    .RD_PORTS   (RD_PORTS),
    .WR_PORTS   (WR_PORTS),
    .RESET      (RESET),
    .RESET_VALUE(RESET_VALUE)
) u_regfile_checker (
    .clk    (clk),
    .rst    (rst),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
