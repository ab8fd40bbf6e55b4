// Egress classifier

`include "orb_macsec_defs.vh"

module orb_etx_classifier #(
    parameter integer NUM_SEG  = 8,
    parameter integer MAX_SOF  = 2,
    parameter integer NUM_RULE = 64,
    parameter integer NUM_CHAN = 1
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            adv,
    input  wire                            chan_en,
    input  wire                            in_valid,
    input  wire [  `ORB_SEG_W*NUM_SEG-1:0] in_data,
    input  wire [             NUM_SEG-1:0] in_sop,
    input  wire [             NUM_SEG-1:0] in_eop,
    input  wire [`ORB_EMPTY_W*NUM_SEG-1:0] in_empty,
    input  wire [             NUM_SEG-1:0] in_err,
    input  wire [             NUM_SEG-1:0] in_live,
    input  wire [          `ORB_TOK_W-1:0] in_tok,
    input  wire [         `ORB_CHAN_W-1:0] in_chan,
    input  wire [           MAX_SOF*7-1:0] in_sof_len,
    output reg                             out_valid,
    output reg  [  `ORB_SEG_W*NUM_SEG-1:0] out_data,
    output reg  [             NUM_SEG-1:0] out_sop,
    output reg  [             NUM_SEG-1:0] out_eop,
    output reg  [`ORB_EMPTY_W*NUM_SEG-1:0] out_empty,
    output reg  [             NUM_SEG-1:0] out_err,
    output reg  [             NUM_SEG-1:0] out_live,
    output reg  [          `ORB_TOK_W-1:0] out_tok,
    output reg  [             MAX_SOF-1:0] out_start,
    output reg  [             MAX_SOF-1:0] out_eapol,
    output reg  [           MAX_SOF*2-1:0] out_action,
    output reg  [ MAX_SOF*`ORB_SECY_W-1:0] out_secy,
    output reg  [         `ORB_CHAN_W-1:0] out_chan,
    output reg  [           MAX_SOF*7-1:0] out_sof_len
);

  localparam integer HDR_W = 128;
  localparam integer BEAT_W = `ORB_SEG_W * NUM_SEG + NUM_SEG * (4 + `ORB_EMPTY_W);
  localparam integer RULE_W = `ORB_RULE_REC_W;
  localparam integer PICK_W = 2 + `ORB_SECY_W;

  // Rule table and port default per channel
  reg [NUM_RULE*RULE_W-1:0] rule_table_reg;
  reg [NUM_CHAN*2-1:0] default_action_reg;
  reg [NUM_CHAN*`ORB_SECY_W-1:0] default_secy_reg;

  // Header stage, one header per start slot
  reg hdr_valid_reg;
  reg [BEAT_W-1:0] hdr_beat_reg;
  reg [`ORB_TOK_W-1:0] hdr_tok_reg;
  reg [MAX_SOF-1:0] hdr_slot_reg;
  reg [MAX_SOF*HDR_W-1:0] hdr_field_reg;
  reg [`ORB_CHAN_W-1:0] hdr_chan_reg;
  reg [MAX_SOF*7-1:0] hdr_sof_len_reg;

  // Match stage, with the actions of the table version that was compared
  reg match_valid_reg;
  reg [BEAT_W-1:0] match_beat_reg;
  reg [`ORB_TOK_W-1:0] match_tok_reg;
  reg [MAX_SOF-1:0] match_slot_reg;
  reg [MAX_SOF-1:0] match_eapol_reg;
  reg [MAX_SOF*NUM_RULE-1:0] match_hit_reg;
  reg [PICK_W*NUM_RULE-1:0] match_pick_reg;
  reg [PICK_W-1:0] match_default_reg;
  reg [`ORB_CHAN_W-1:0] match_chan_reg;
  reg [MAX_SOF*7-1:0] match_sof_len_reg;

  reg [MAX_SOF*HDR_W-1:0] slot_field;
  reg [MAX_SOF-1:0] slot_found;
  reg [MAX_SOF*NUM_RULE-1:0] hit_now;
  reg [MAX_SOF-1:0] eapol_now;
  reg [PICK_W*NUM_RULE-1:0] pick_now;
  reg [MAX_SOF*2-1:0] pick_action;
  reg [MAX_SOF*`ORB_SECY_W-1:0] pick_secy;
  reg [NUM_RULE-1:0] hit_row;
  reg [NUM_RULE-1:0] hit_seen;
  reg [NUM_RULE-1:0] hit_first;
  reg [NUM_RULE-1:0] pick_column;
  reg [PICK_W-1:0] pick_value;
  reg [NUM_RULE-1:0] part_hit;
  reg [PICK_W-1:0] default_pick;
  reg [7:0] bytes[0:15];
  reg [15:0] etype;
  // The DEI bit of the tag and the action fields of a rule are not compared
  /* verilator lint_off UNUSEDSIGNAL */
  reg [15:0] vlan;
  reg has_tag;
  reg [47:0] da;
  reg [47:0] sa;
  reg [RULE_W-1:0] rule;
  reg [RULE_W-1:0] rule_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  wire in_tok_rule = in_valid && in_tok[`ORB_T_VALID] && (in_tok[`ORB_T_OP] == `ORB_TOK_RULE);
  wire in_tok_port = in_valid && in_tok[`ORB_T_VALID] && (in_tok[`ORB_T_OP] == `ORB_TOK_PORT);

  // Channel of the port token and of the header stage, zero in the base mode
  wire [`ORB_CHAN_W-1:0] port_chan = chan_en ? in_tok[`ORB_T_CHAN] : {`ORB_CHAN_W{1'b0}};
  wire [`ORB_CHAN_W-1:0] hdr_chan = chan_en ? hdr_chan_reg : {`ORB_CHAN_W{1'b0}};

  // Pick the first segment of each start slot
  always @(*) begin : slot_pick
    integer seg;
    integer slot;
    slot_field = {MAX_SOF * HDR_W{1'b0}};
    slot_found = {MAX_SOF{1'b0}};
    slot = 0;
    for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
      if (in_sop[seg] && in_live[seg] && slot < MAX_SOF) begin
        slot_field[slot*HDR_W+:HDR_W] = in_data[`ORB_SEG_W*seg+:HDR_W];
        slot_found[slot] = 1'b1;
        slot = slot + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hdr_valid_reg <= 1'b0;
      hdr_tok_reg   <= {`ORB_TOK_W{1'b0}};
      hdr_slot_reg  <= {MAX_SOF{1'b0}};
      hdr_chan_reg  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      hdr_valid_reg <= in_valid;
      hdr_tok_reg   <= in_valid ? in_tok : {`ORB_TOK_W{1'b0}};
      hdr_slot_reg  <= in_valid ? slot_found : {MAX_SOF{1'b0}};
      hdr_chan_reg  <= in_chan;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      hdr_beat_reg    <= {in_data, in_sop, in_eop, in_empty, in_err, in_live};
      hdr_field_reg   <= slot_field;
      hdr_sof_len_reg <= in_sof_len;
    end
  end

  // Write the tables as the token enters the header stage, so that its own beat sees it
  always @(posedge clk) begin : table_write
    integer r;
    integer c;
    if (rst) begin
      for (r = 0; r < NUM_RULE; r = r + 1) begin
        rule_table_reg[r*RULE_W+`ORB_R_VALID] <= 1'b0;
      end
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        default_action_reg[c*2+:2] <= `ORB_ACT_PROTECT;
        default_secy_reg[c*`ORB_SECY_W+:`ORB_SECY_W] <= {`ORB_SECY_W{1'b0}};
      end
    end else if (adv) begin
      for (r = 0; r < NUM_RULE; r = r + 1) begin
        if (in_tok_rule && in_tok[`ORB_T_INDEX] == r[`ORB_SA_W-1:0])
          rule_table_reg[r*RULE_W+:RULE_W] <= in_tok[16+:RULE_W];
      end
      for (c = 0; c < NUM_CHAN; c = c + 1) begin
        if (in_tok_port && port_chan == c[`ORB_CHAN_W-1:0]) begin
          default_action_reg[c*2+:2] <= in_tok[16+:2];
          default_secy_reg[c*`ORB_SECY_W+:`ORB_SECY_W] <= in_tok[16+2+:`ORB_SECY_W];
        end
      end
    end
  end

  // Select the rules and the port default of the header stage's channel
  always @(*) begin : part_select
    integer r;
    integer c;
    for (r = 0; r < NUM_RULE; r = r + 1) begin
      part_hit[r] = !chan_en || hdr_chan == r[`ORB_PART_RULE_W+:`ORB_CHAN_W];
    end
    default_pick = {{`ORB_SECY_W{1'b0}}, `ORB_ACT_PROTECT};
    for (c = 0; c < NUM_CHAN; c = c + 1) begin
      if (hdr_chan == c[`ORB_CHAN_W-1:0])
        default_pick = {default_secy_reg[c*`ORB_SECY_W+:`ORB_SECY_W], default_action_reg[c*2+:2]};
    end
  end

  // Compare every rule for each slot
  always @(*) begin : rule_compare
    integer slot;
    integer r;
    integer b;
    hit_now   = {MAX_SOF * NUM_RULE{1'b0}};
    eapol_now = {MAX_SOF{1'b0}};
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      for (b = 0; b < 16; b = b + 1) begin
        bytes[b] = hdr_field_reg[slot*HDR_W+8*b+:8];
      end
      da = {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
      sa = {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]};
      etype = {bytes[12], bytes[13]};
      vlan = {bytes[14], bytes[15]};
      has_tag = (etype == `ORB_ETYPE_CTAG) || (etype == `ORB_ETYPE_STAG);
      eapol_now[slot] = hdr_slot_reg[slot] && (etype == `ORB_ETYPE_EAPOL);
      for (r = 0; r < NUM_RULE; r = r + 1) begin
        rule = rule_table_reg[r*RULE_W+:RULE_W];
        hit_now[slot*NUM_RULE+r] = hdr_slot_reg[slot] && part_hit[r] && rule[`ORB_R_VALID] &&
            (((da ^ rule[`ORB_R_DA]) & rule[`ORB_R_DA_MASK]) == 48'd0) &&
            (((sa ^ rule[`ORB_R_SA]) & rule[`ORB_R_SA_MASK]) == 48'd0) &&
            (((etype ^ rule[`ORB_R_ETYPE]) & rule[`ORB_R_ETYPE_MASK]) == 16'd0) &&
            (((has_tag ^ rule[`ORB_R_TAGGED]) & rule[`ORB_R_TAGGED_MASK]) == 1'b0) &&
            (!has_tag ||
             ((((vlan[11:0] ^ rule[`ORB_R_VID]) & rule[`ORB_R_VID_MASK]) == 12'd0) &&
              (((vlan[15:13] ^ rule[`ORB_R_PCP]) & rule[`ORB_R_PCP_MASK]) == 3'd0)));
      end
    end
  end

  // Snapshot the action and SecY of every rule with the compare
  always @(*) begin : pick_snapshot
    integer r;
    for (r = 0; r < NUM_RULE; r = r + 1) begin
      rule_entry = rule_table_reg[r*RULE_W+:RULE_W];
      pick_now[r*PICK_W+:PICK_W] = {rule_entry[`ORB_R_SECY], rule_entry[`ORB_R_ACTION]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      match_valid_reg <= 1'b0;
      match_tok_reg   <= {`ORB_TOK_W{1'b0}};
      match_slot_reg  <= {MAX_SOF{1'b0}};
      match_chan_reg  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      match_valid_reg <= hdr_valid_reg;
      match_tok_reg   <= hdr_tok_reg;
      match_slot_reg  <= hdr_slot_reg;
      match_chan_reg  <= hdr_chan_reg;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      match_beat_reg    <= hdr_beat_reg;
      match_eapol_reg   <= eapol_now;
      match_hit_reg     <= hit_now;
      match_pick_reg    <= pick_now;
      match_default_reg <= default_pick;
      match_sof_len_reg <= hdr_sof_len_reg;
    end
  end

  // Lowest matching rule through a prefix OR and a one-hot select, EAPOL first, port default last
  always @(*) begin : rule_select
    integer slot;
    integer step;
    integer r;
    integer b;
    pick_action = {MAX_SOF * 2{1'b0}};
    pick_secy   = {MAX_SOF * `ORB_SECY_W{1'b0}};
    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin
      hit_row  = match_hit_reg[slot*NUM_RULE+:NUM_RULE];
      hit_seen = hit_row;
      for (step = 1; step < NUM_RULE; step = step * 2) begin
        hit_seen = hit_seen | (hit_seen << step);
      end
      hit_first = hit_row & ~(hit_seen << 1);
      for (b = 0; b < PICK_W; b = b + 1) begin
        for (r = 0; r < NUM_RULE; r = r + 1) begin
          pick_column[r] = match_pick_reg[r*PICK_W+b];
        end
        pick_value[b] = |(hit_first & pick_column);
      end
      if (hit_row == {NUM_RULE{1'b0}}) pick_value = match_default_reg;
      if (match_eapol_reg[slot]) pick_value = {{`ORB_SECY_W{1'b0}}, `ORB_ACT_BYPASS};
      pick_action[slot*2+:2] = pick_value[1:0];
      pick_secy[slot*`ORB_SECY_W+:`ORB_SECY_W] = pick_value[2+:`ORB_SECY_W];
      // Take the SecY modulo the channel's part
      if (chan_en) pick_secy[slot*`ORB_SECY_W+`ORB_PART_SECY_W+:`ORB_CHAN_W] = match_chan_reg;
    end
  end

  // The beat register has no reset, so its marks are cleared without a valid beat
  wire [NUM_SEG-1:0] match_mask = {NUM_SEG{match_valid_reg}};
  wire [NUM_SEG-1:0] match_live = match_beat_reg[0+:NUM_SEG] & match_mask;
  wire [NUM_SEG-1:0] match_sop = match_beat_reg[NUM_SEG*(3+`ORB_EMPTY_W)+:NUM_SEG] & match_mask;
  wire [NUM_SEG-1:0] match_eop = match_beat_reg[NUM_SEG*(2+`ORB_EMPTY_W)+:NUM_SEG] & match_mask;
  wire [NUM_SEG-1:0] match_err = match_beat_reg[NUM_SEG+:NUM_SEG] & match_mask;

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_tok   <= {`ORB_TOK_W{1'b0}};
      out_live  <= {NUM_SEG{1'b0}};
      out_sop   <= {NUM_SEG{1'b0}};
      out_eop   <= {NUM_SEG{1'b0}};
      out_err   <= {NUM_SEG{1'b0}};
      out_eapol <= {MAX_SOF{1'b0}};
      out_start <= {MAX_SOF{1'b0}};
      out_chan  <= {`ORB_CHAN_W{1'b0}};
    end else if (adv) begin
      out_chan  <= match_chan_reg;
      out_start <= match_valid_reg ? match_slot_reg : {MAX_SOF{1'b0}};
      out_valid <= match_valid_reg;
      out_tok   <= match_tok_reg;
      out_live  <= match_live;
      out_sop   <= match_sop;
      out_eop   <= match_eop;
      out_err   <= match_err;
      out_eapol <= match_eapol_reg & match_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      out_data <= match_beat_reg[NUM_SEG*(4+`ORB_EMPTY_W)+:`ORB_SEG_W*NUM_SEG];
      out_empty <= match_beat_reg[NUM_SEG*2+:`ORB_EMPTY_W*NUM_SEG];
      out_action <= pick_action;
      out_secy <= pick_secy;
      out_sof_len <= match_sof_len_reg;
    end
  end

endmodule
