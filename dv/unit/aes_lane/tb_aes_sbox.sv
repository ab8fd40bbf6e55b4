// AES S-box testbench

module tb_aes_sbox;

  logic [7:0] in_byte;
  wire  [7:0] out_byte;
  wire  [7:0] table_byte;

  orb_aes_sbox dut (
      .in_byte (in_byte),
      .out_byte(out_byte)
  );

  orb_aes_sbox_table reference_table (
      .in_byte (in_byte),
      .out_byte(table_byte)
  );

  // Multiply in GF(2^8) modulo x^8 + x^4 + x^3 + x + 1
  function automatic bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
    bit [7:0] product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= a;
      a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
    end
    return product;
  endfunction

  // S-box from its definition, inverse then affine transform
  function automatic bit [7:0] definition(bit [7:0] value);
    bit [7:0] inverse = '0;
    bit [7:0] result;
    for (int c = 1; c < 256; c++) begin
      if (value != 0 && gf_mul(value, 8'(c)) == 8'h01) inverse = 8'(c);
    end
    for (int i = 0; i < 8; i++) begin
      result[i] = inverse[i] ^ inverse[(i+4)%8] ^ inverse[(i+5)%8] ^ inverse[(i+6)%8]
          ^ inverse[(i+7)%8];
    end
    return result ^ 8'h63;
  endfunction

  initial begin
    int errors = 0;
    int checks = 0;
    bit [7:0] expected;

    // Check the published corner values first
    if (definition(
            8'h00
        ) != 8'h63 || definition(
            8'h53
        ) != 8'hed || definition(
            8'hff
        ) != 8'h16) begin
      $display("FAIL: reference definition disagrees with FIPS 197");
      $finish;
    end

    // Apply every input
    for (int value = 0; value < 256; value++) begin
      in_byte = 8'(value);
      #1;
      expected = definition(8'(value));
      if (table_byte !== expected) begin
        $display("ERROR: table %02h -> %02h, expected %02h", value, table_byte, expected);
        errors++;
      end
      if (out_byte !== expected) begin
        $display("ERROR: S-box %02h -> %02h, expected %02h", value, out_byte, expected);
        errors++;
      end
      checks++;
    end
    $display("%0d inputs checked against the table and the definition, %0d errors", checks, errors);
    if (errors == 0 && checks == 256) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
