// AES S-box function in GF((2^4)^2)

  // GF(2^4) is taken modulo y^4 + y + 1, and GF(2^8) as GF(2^4)[x] modulo
  // x^2 + x + 14, where 14 stands for y^3 + y^2 + y. The two basis changes
  // in aes_sub_byte were derived for exactly this pair of polynomials and
  // hold for no other. The functions are automatic so that a simulator can
  // share one body among every caller.

  // Multiply in GF(2^4)
  function automatic [3:0] gf16_mul;
    input [3:0] a;
    input [3:0] b;
    reg [6:0] p;
    begin
      p[0] = a[0] & b[0];
      p[1] = (a[1] & b[0]) ^ (a[0] & b[1]);
      p[2] = (a[2] & b[0]) ^ (a[1] & b[1]) ^ (a[0] & b[2]);
      p[3] = (a[3] & b[0]) ^ (a[2] & b[1]) ^ (a[1] & b[2]) ^ (a[0] & b[3]);
      p[4] = (a[3] & b[1]) ^ (a[2] & b[2]) ^ (a[1] & b[3]);
      p[5] = (a[3] & b[2]) ^ (a[2] & b[3]);
      p[6] = a[3] & b[3];
      gf16_mul = {p[3] ^ p[6], p[2] ^ p[5] ^ p[6], p[1] ^ p[4] ^ p[5], p[0] ^ p[4]};
    end
  endfunction

  // Invert in GF(2^4), zero to zero
  function automatic [3:0] gf16_inv;
    input [3:0] a;
    begin
      gf16_inv[0] = a[0] ^ a[1] ^ a[2] ^ (a[0] & a[2]) ^ (a[1] & a[2]) ^ (a[0] & a[1] & a[2])
          ^ a[3] ^ (a[1] & a[2] & a[3]);
      gf16_inv[1] = (a[0] & a[1]) ^ (a[0] & a[2]) ^ (a[1] & a[2]) ^ a[3] ^ (a[1] & a[3])
          ^ (a[0] & a[1] & a[3]);
      gf16_inv[2] = (a[0] & a[1]) ^ a[2] ^ (a[0] & a[2]) ^ a[3] ^ (a[0] & a[3])
          ^ (a[0] & a[2] & a[3]);
      gf16_inv[3] = a[1] ^ a[2] ^ a[3] ^ (a[0] & a[3]) ^ (a[1] & a[3]) ^ (a[2] & a[3])
          ^ (a[1] & a[2] & a[3]);
    end
  endfunction

  // Substitute one byte
  function automatic [7:0] aes_sub_byte;
    input [7:0] a;
    reg [3:0] high;
    reg [3:0] low;
    reg [3:0] high_scaled;
    reg [3:0] low_squared;
    reg [3:0] norm;
    reg [3:0] norm_inv;
    reg [3:0] inv_high;
    reg [3:0] inv_low;
    reg [7:0] w;
    begin
      // Map into the tower field
      low[0] = a[0] ^ a[1] ^ a[6];
      low[1] = a[2] ^ a[3] ^ a[6] ^ a[7];
      low[2] = a[2] ^ a[4] ^ a[7];
      low[3] = a[1] ^ a[2] ^ a[6] ^ a[7];
      high[0] = a[1] ^ a[2] ^ a[3] ^ a[5] ^ a[7];
      high[1] = a[1] ^ a[4] ^ a[5] ^ a[6];
      high[2] = a[2] ^ a[3];
      high[3] = a[5] ^ a[7];

      // Form the norm, 14 * high^2 + high * low + low^2
      high_scaled = {high[0] ^ high[1], high[0] ^ high[1] ^ high[3], high[0], high[1] ^ high[2]};
      low_squared = {low[3], low[1] ^ low[3], low[2], low[0] ^ low[2]};
      norm = high_scaled ^ gf16_mul(high, low) ^ low_squared;

      // Invert through the subfield
      norm_inv = gf16_inv(norm);
      inv_high = gf16_mul(high, norm_inv);
      inv_low = gf16_mul(high ^ low, norm_inv);
      w = {inv_high, inv_low};

      // Map back and apply the affine transform
      aes_sub_byte[0] = ~(w[0] ^ w[1] ^ w[5] ^ w[6]);
      aes_sub_byte[1] = ~(w[0] ^ w[7]);
      aes_sub_byte[2] = w[0] ^ w[1] ^ w[2] ^ w[4] ^ w[5];
      aes_sub_byte[3] = w[0] ^ w[1];
      aes_sub_byte[4] = w[0] ^ w[2] ^ w[3] ^ w[4] ^ w[7];
      aes_sub_byte[5] = ~(w[1] ^ w[2] ^ w[3] ^ w[7]);
      aes_sub_byte[6] = ~(w[4] ^ w[5] ^ w[7]);
      aes_sub_byte[7] = w[1] ^ w[2] ^ w[7];
    end
  endfunction
