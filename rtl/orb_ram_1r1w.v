// Two-port RAM wrapper, one read and one write

module orb_ram_1r1w #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // Arrays above the flow's memory limit become ASAP7 fakeregfile macros
  // when synthesis defines ORB_FAKERAM
`ifdef ORB_FAKERAM
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : gen_macro
      orb_ram_1r1w_macro #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_macro (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : gen_model
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      // Read port. A read of the address being written returns the inverted
      // write data, so that no user can rely on either the old or the new word.
      always @(posedge clk) begin
        if (rd_en) begin
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_reg <= ~wr_data;
          end else begin
            rd_data_reg <= mem_reg[rd_addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
