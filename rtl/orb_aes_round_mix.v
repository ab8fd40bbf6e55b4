// AES round, mix and key addition stage

module orb_aes_round_mix #(
    parameter ROUND = 1,
    parameter NUM_KEY = 1,
    parameter SELECT_W = 1
) (
    input  wire                   clk,
    input  wire                   adv,
    input  wire [          127:0] in_state,
    input  wire [   SELECT_W-1:0] in_select,
    input  wire                   in_k256,
    input  wire [NUM_KEY*128-1:0] round_keys,
    output wire [          127:0] out_state,
    output wire [   SELECT_W-1:0] out_select,
    output wire                   out_k256
);

  reg  [       127:0] round_key;
  wire [       127:0] shifted;
  reg  [       127:0] mixed;
  wire                last_round;
  wire                bypass;

  reg  [       127:0] state_reg;
  reg  [SELECT_W-1:0] select_reg;
  reg                 k256_reg;

  function automatic [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (8'h1b & {8{value[7]}});
    end
  endfunction

  function automatic [31:0] mix_column;
    input [31:0] column;
    reg [7:0] a0, a1, a2, a3;
    begin
      a0 = column[31:24];
      a1 = column[23:16];
      a2 = column[15:8];
      a3 = column[7:0];
      mix_column = {
        xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3,
        a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3,
        a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3,
        xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3)
      };
    end
  endfunction

  // Pick the round key of this lane's frame
  always @* begin : select_key
    integer key;
    round_key = round_keys[127:0];
    for (key = 1; key < NUM_KEY; key = key + 1) begin
      if (in_select == key[SELECT_W-1:0]) round_key = round_keys[key*128+:128];
    end
  end

  // Shift rows
  genvar row, column;
  generate
    for (column = 0; column < 4; column = column + 1) begin : gen_shift_column
      for (row = 0; row < 4; row = row + 1) begin : gen_shift_row
        assign shifted[127-8*(row+4*column)-:8] = in_state[127-8*(row+4*((column+row)%4))-:8];
      end
    end
  endgenerate

  // Mix columns
  always @* begin : mix
    integer word;
    /*verilator unroll_disable*/
    for (word = 0; word < 4; word = word + 1) begin
      mixed[32*word+:32] = mix_column(shifted[32*word+:32]);
    end
  end

  // Pick the final round form and the AES-128 pass-through
  assign last_round = (ROUND == 14) || ((ROUND == 10) && !in_k256);
  assign bypass = (ROUND > 10) && !in_k256;

  always @(posedge clk) begin
    if (adv) begin
      state_reg  <= bypass ? in_state : (last_round ? shifted : mixed) ^ round_key;
      select_reg <= in_select;
      k256_reg   <= in_k256;
    end
  end

  assign out_state  = state_reg;
  assign out_select = select_reg;
  assign out_k256   = k256_reg;

endmodule
