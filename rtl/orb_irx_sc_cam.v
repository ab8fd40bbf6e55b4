// Receive SC lookup CAM

`include "orb_macsec_defs.vh"

module orb_irx_sc_cam #(
    parameter NUM_RXSC = `ORB_L_NUM_RXSC,
    parameter MAX_SOF  = `ORB_L_MAX_SOF
) (
    input wire clk,
    input wire rst,
    input wire adv,
    input wire chan_en,

    input wire                   wr_valid,
    input wire [  `ORB_SC_W-1:0] wr_index,
    input wire [`ORB_RXSC_W-1:0] wr_entry,

    input wire [   MAX_SOF-1:0] look_valid,
    input wire [64*MAX_SOF-1:0] look_sci,
    input wire [ `ORB_CHAN_W-1:0] look_chan,

    output wire [            MAX_SOF-1:0] hit,
    output wire [  `ORB_SC_W*MAX_SOF-1:0] hit_sc,
    output wire [`ORB_SECY_W*MAX_SOF-1:0] hit_secy
);

  localparam GROUP = 16;
  localparam NUM_GROUP = NUM_RXSC / GROUP;
  localparam SC_W = `ORB_SC_W;
  localparam SECY_W = `ORB_SECY_W;

  // Entries
  reg     [                NUM_RXSC-1:0] entry_valid_reg;
  reg     [             64*NUM_RXSC-1:0] entry_sci_reg;
  reg     [         SECY_W*NUM_RXSC-1:0] entry_secy_reg;

  // Delayed SecY write
  reg                                    secy_wr_valid_reg;
  reg     [                    SC_W-1:0] secy_wr_index_reg;
  reg     [                  SECY_W-1:0] secy_wr_secy_reg;

  // Compare stage
  reg     [        NUM_RXSC*MAX_SOF-1:0] match_reg;

  // Group stage
  reg     [       NUM_GROUP*MAX_SOF-1:0] group_hit_reg;
  reg     [     NUM_GROUP*MAX_SOF*4-1:0] group_sub_reg;
  reg     [NUM_GROUP*MAX_SOF*SECY_W-1:0] group_secy_reg;

  // Result stage
  reg     [                 MAX_SOF-1:0] hit_reg;
  reg     [            SC_W*MAX_SOF-1:0] hit_sc_reg;
  reg     [          SECY_W*MAX_SOF-1:0] hit_secy_reg;

  // Write an entry
  integer                                e;
  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {NUM_RXSC{1'b0}};
    end else if (adv && wr_valid) begin
      for (e = 0; e < NUM_RXSC; e = e + 1)
      if (wr_index == e[SC_W-1:0]) entry_valid_reg[e] <= wr_entry[`ORB_C_VALID];
    end
    if (adv && wr_valid) begin
      for (e = 0; e < NUM_RXSC; e = e + 1)
      if (wr_index == e[SC_W-1:0]) entry_sci_reg[64*e+:64] <= wr_entry[`ORB_C_SCI];
    end
  end

  // Write the SecY one stage later, because the group stage reads it a
  // cycle after the compare
  always @(posedge clk) begin
    if (rst) secy_wr_valid_reg <= 1'b0;
    else if (adv) secy_wr_valid_reg <= wr_valid && wr_entry[`ORB_C_VALID];
    if (adv) begin
      secy_wr_index_reg <= wr_index;
      secy_wr_secy_reg  <= wr_entry[`ORB_C_SECY];
    end
    if (adv && secy_wr_valid_reg) begin
      for (e = 0; e < NUM_RXSC; e = e + 1)
      if (secy_wr_index_reg == e[SC_W-1:0]) entry_secy_reg[SECY_W*e+:SECY_W] <= secy_wr_secy_reg;
    end
  end

  // Keep only the SCs of the key's channel
  reg [NUM_RXSC-1:0] part_hit;
  always @* begin
    for (e = 0; e < NUM_RXSC; e = e + 1)
    part_hit[e] = !chan_en || look_chan == e[`ORB_PART_SC_W+:`ORB_CHAN_W];
  end

  // Compare every entry with each key
  integer l;
  always @(posedge clk) begin
    if (adv) begin
      for (l = 0; l < MAX_SOF; l = l + 1)
      for (e = 0; e < NUM_RXSC; e = e + 1)
      match_reg[NUM_RXSC*l+e] <= look_valid[l] && entry_valid_reg[e] && part_hit[e]
              && entry_sci_reg[64*e+:64] == look_sci[64*l+:64];
    end
  end

  // Pick the lowest match within each group
  integer g;
  integer b;
  reg [NUM_GROUP*MAX_SOF-1:0] group_hit_next;
  reg [NUM_GROUP*MAX_SOF*4-1:0] group_sub_next;
  reg [NUM_GROUP*MAX_SOF*SECY_W-1:0] group_secy_next;
  always @* begin
    group_hit_next  = {NUM_GROUP * MAX_SOF{1'b0}};
    group_sub_next  = {NUM_GROUP * MAX_SOF * 4{1'b0}};
    group_secy_next = {NUM_GROUP * MAX_SOF * SECY_W{1'b0}};
    for (l = 0; l < MAX_SOF; l = l + 1) begin
      for (g = 0; g < NUM_GROUP; g = g + 1) begin
        for (b = GROUP - 1; b >= 0; b = b - 1) begin
          if (match_reg[NUM_RXSC*l+GROUP*g+b]) begin
            group_hit_next[NUM_GROUP*l+g] = 1'b1;
            group_sub_next[4*(NUM_GROUP*l+g)+:4] = b[3:0];
            group_secy_next[SECY_W*(NUM_GROUP*l+g)+:SECY_W] =
                entry_secy_reg[SECY_W*(GROUP*g+b)+:SECY_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      group_hit_reg  <= group_hit_next;
      group_sub_reg  <= group_sub_next;
      group_secy_reg <= group_secy_next;
    end
  end

  // Pick the lowest group
  reg [MAX_SOF-1:0] hit_next;
  reg [SC_W*MAX_SOF-1:0] hit_sc_next;
  reg [SECY_W*MAX_SOF-1:0] hit_secy_next;
  always @* begin
    hit_next = {MAX_SOF{1'b0}};
    hit_sc_next = {SC_W * MAX_SOF{1'b0}};
    hit_secy_next = {SECY_W * MAX_SOF{1'b0}};
    for (l = 0; l < MAX_SOF; l = l + 1) begin
      for (g = NUM_GROUP - 1; g >= 0; g = g - 1) begin
        if (group_hit_reg[NUM_GROUP*l+g]) begin
          hit_next[l] = 1'b1;
          hit_sc_next[SC_W*l+:SC_W] = {g[SC_W-5:0], group_sub_reg[4*(NUM_GROUP*l+g)+:4]};
          hit_secy_next[SECY_W*l+:SECY_W] = group_secy_reg[SECY_W*(NUM_GROUP*l+g)+:SECY_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      hit_reg <= hit_next;
      hit_sc_reg <= hit_sc_next;
      hit_secy_reg <= hit_secy_next;
    end
  end

  assign hit = hit_reg;
  assign hit_sc = hit_sc_reg;
  assign hit_secy = hit_secy_reg;

endmodule
