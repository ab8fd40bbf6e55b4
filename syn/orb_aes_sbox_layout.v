// S-box between registers, for layout only

module orb_aes_sbox_layout (
    input  wire       clk,
    input  wire       rst,
    input  wire       in_valid,
    input  wire [7:0] in_byte,
    output reg        out_valid,
    output reg  [7:0] out_byte
);

  reg        valid_reg;
  reg  [7:0] byte_reg;
  wire [7:0] sub_byte;

  orb_aes_sbox sbox (
      .in_byte (byte_reg),
      .out_byte(sub_byte)
  );

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_reg <= in_valid;
      out_valid <= valid_reg;
    end
  end

  always @(posedge clk) begin
    byte_reg <= in_byte;
    out_byte <= sub_byte;
  end

endmodule
