// Single-port RAM built from fakeram macros

module orb_ram_sp_macro #(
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

  // Macro shape, fakeram7_64x256 or fakeram7_256x256
  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam integer MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 8;
  localparam integer MACRO_WIDTH = 256;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam integer WIDE_W = COLS * MACRO_WIDTH;

  wire [FULL_ADDR_W+ADDR_W-1:0] addr_ext;
  wire [       FULL_ADDR_W-1:0] addr_full;
  wire [      MACRO_ADDR_W-1:0] macro_addr;
  wire [             ROW_W-1:0] row;
  wire [      WIDE_W+WIDTH-1:0] wdata_ext;
  wire [            WIDE_W-1:0] wdata_wide;
  wire [       ROWS*WIDE_W-1:0] row_data;
  reg  [             ROW_W-1:0] row_reg;

  // Split the address into row and macro address
  assign addr_ext   = {{FULL_ADDR_W{1'b0}}, addr};
  assign addr_full  = addr_ext[FULL_ADDR_W-1:0];
  assign macro_addr = addr_full[MACRO_ADDR_W-1:0];
  assign row        = (ROWS > 1) ? addr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
  assign wdata_ext  = {{WIDE_W{1'b0}}, wdata};
  assign wdata_wide = wdata_ext[WIDE_W-1:0];

  // Remember the row for the read data
  always @(posedge clk) begin
    if (en && !we) begin
      row_reg <= row;
    end
  end

  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : gen_row
      wire row_en = en && (row == row_index);
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : gen_col
        if (MACRO_DEPTH == 64) begin : gen_64
          fakeram7_64x256 u_ram (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[row_index*WIDE_W+col_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : gen_256
          fakeram7_256x256 u_ram (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[row_index*WIDE_W+col_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  assign rdata = row_data[row_reg*WIDE_W+:WIDTH];

endmodule
