// Two-port RAM built from fakeregfile macros

module orb_ram_1r1w_macro #(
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

  // Macro shape, fakeregfile_64x64 or fakeregfile_128x64
  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam integer MACRO_WIDTH = 64;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam integer WIDE_W = COLS * MACRO_WIDTH;

  wire [FULL_ADDR_W+ADDR_W-1:0] rd_addr_ext;
  wire [FULL_ADDR_W+ADDR_W-1:0] wr_addr_ext;
  wire [       FULL_ADDR_W-1:0] rd_addr_full;
  wire [       FULL_ADDR_W-1:0] wr_addr_full;
  wire [             ROW_W-1:0] rd_row;
  wire [             ROW_W-1:0] wr_row;
  wire [      WIDE_W+WIDTH-1:0] wr_data_ext;
  wire [            WIDE_W-1:0] wr_data_wide;
  wire [       ROWS*WIDE_W-1:0] row_data;
  reg  [             ROW_W-1:0] rd_row_reg;

  // Split the addresses into row and macro address
  assign rd_addr_ext = {{FULL_ADDR_W{1'b0}}, rd_addr};
  assign wr_addr_ext = {{FULL_ADDR_W{1'b0}}, wr_addr};
  assign rd_addr_full = rd_addr_ext[FULL_ADDR_W-1:0];
  assign wr_addr_full = wr_addr_ext[FULL_ADDR_W-1:0];
  assign rd_row = (ROWS > 1) ? rd_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
  assign wr_row = (ROWS > 1) ? wr_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
  assign wr_data_ext = {{WIDE_W{1'b0}}, wr_data};
  assign wr_data_wide = wr_data_ext[WIDE_W-1:0];

  // Remember the row for the read data
  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_reg <= rd_row;
    end
  end

  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : gen_row
      wire row_rd = rd_en && (rd_row == row_index);
      wire row_wr = wr_en && (wr_row == row_index);
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : gen_col
        if (MACRO_DEPTH == 64) begin : gen_64
          fakeregfile_64x64 u_ram (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row_index*WIDE_W+col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_wr),
              .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_wide[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : gen_128
          fakeregfile_128x64 u_ram (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd),
              .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(row_data[row_index*WIDE_W+col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_wr),
              .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_wide[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

  assign rd_data = row_data[rd_row_reg*WIDE_W+:WIDTH];

endmodule
