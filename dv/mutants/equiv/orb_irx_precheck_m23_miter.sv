// Pre-check reset value miter

`include "orb_macsec_defs.vh"

module orb_irx_precheck_m23_miter #(
    parameter integer NUM_SEG = 8,
    parameter integer MAX_SOF = 2,
    parameter integer TOK_DEPTH = 64,
    parameter integer QUIET_RESET = 0,
    parameter integer IDLE_SIDEBAND = 1
) (
    input wire                            clk,
    input wire                            adv,
    input wire                            p_valid,
    input wire [         128*NUM_SEG-1:0] p_data,
    input wire [             NUM_SEG-1:0] p_sop,
    input wire [             NUM_SEG-1:0] p_eop,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_empty,
    input wire [             NUM_SEG-1:0] p_err,
    input wire [             NUM_SEG-1:0] p_dlast,
    input wire [`ORB_EMPTY_W*NUM_SEG-1:0] p_dlast_pos,
    input wire [ MAX_SOF*`ORB_DESC_W-1:0] p_desc,
    input wire [         MAX_SOF*128-1:0] p_icv,
    input wire [          `ORB_TOK_W-1:0] p_tok,
    input wire [          MAX_SOF*64-1:0] low_rd_data,
    input wire                            park_valid,
    input wire [           `ORB_SA_W-1:0] park_sa,
    input wire                            park_low_set,
    input wire [                    63:0] park_low,
    input wire                            eval_tok_valid,
    input wire [           `ORB_SA_W-1:0] eval_tok_sa,
    input wire [                    63:0] eval_tok_pn,
    input wire [             MAX_SOF-1:0] wb_lane_valid,
    input wire [   MAX_SOF*`ORB_SA_W-1:0] wb_lane_sa,
    input wire [          MAX_SOF*64-1:0] wb_lane_low,
    input wire                            wb_tok_valid,
    input wire [           `ORB_SA_W-1:0] wb_tok_sa,
    input wire [                    63:0] wb_tok_low,
    input wire                            tok_pop
);

  localparam integer OUT_W = MAX_SOF * `ORB_SA_W + 1 + 1 + `ORB_SA_W + 64 + 1 + 1 + 128 * NUM_SEG +
      5 * NUM_SEG + 2 * `ORB_EMPTY_W * NUM_SEG + MAX_SOF * `ORB_DESC_W + MAX_SOF * 128 +
      2 * MAX_SOF + 1;

  localparam integer GCM_DLAST_AT = (MAX_SOF + 1) * `ORB_SA_W + 68 + 136 * NUM_SEG;

  // Reset in the first cycle
  reg rst = 1'b1;
  reg init = 1'b1;
  always @(posedge clk) begin
    rst  <= 1'b0;
    init <= 1'b0;
  end

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  orb_irx_precheck #(
      .NUM_SEG  (NUM_SEG),
      .MAX_SOF  (MAX_SOF),
      .TOK_DEPTH(TOK_DEPTH)
  ) gold (
      .clk(clk),
      .rst(rst),
      .adv(adv),
      .p_valid(p_valid),
      .p_data(p_data),
      .p_sop(p_sop),
      .p_eop(p_eop),
      .p_empty(p_empty),
      .p_err(p_err),
      .p_dlast(p_dlast),
      .p_dlast_pos(p_dlast_pos),
      .p_desc(p_desc),
      .p_icv(p_icv),
      .p_tok(p_tok),
      .low_rd_sa(gold_out[0+:MAX_SOF*`ORB_SA_W]),
      .low_rd_data(low_rd_data),
      .park_valid(park_valid),
      .park_sa(park_sa),
      .park_low_set(park_low_set),
      .park_low(park_low),
      .eval_tok_valid(eval_tok_valid),
      .eval_tok_sa(eval_tok_sa),
      .eval_tok_pn(eval_tok_pn),
      .wb_lane_valid(wb_lane_valid),
      .wb_lane_sa(wb_lane_sa),
      .wb_lane_low(wb_lane_low),
      .wb_tok_valid(wb_tok_valid),
      .wb_tok_sa(wb_tok_sa),
      .wb_tok_low(wb_tok_low),
      .tok_pop(tok_pop),
      .tok_head_valid(gold_out[MAX_SOF*`ORB_SA_W]),
      .tok_head_set_next(gold_out[MAX_SOF*`ORB_SA_W+1]),
      .tok_head_sa(gold_out[MAX_SOF*`ORB_SA_W+2+:`ORB_SA_W]),
      .tok_head_pn(gold_out[(MAX_SOF+1)*`ORB_SA_W+2+:64]),
      .tok_overflow(gold_out[(MAX_SOF+1)*`ORB_SA_W+66]),
      .q_valid(gold_out[(MAX_SOF+1)*`ORB_SA_W+67]),
      .q_data(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+:128*NUM_SEG]),
      .q_sop(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+128*NUM_SEG+:NUM_SEG]),
      .q_eop(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+129*NUM_SEG+:NUM_SEG]),
      .q_empty(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+130*NUM_SEG+:`ORB_EMPTY_W*NUM_SEG]),
      .q_err(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+134*NUM_SEG+:NUM_SEG]),
      .q_dlast(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+135*NUM_SEG+:NUM_SEG]),
      .q_gcm_dlast(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+136*NUM_SEG+:NUM_SEG]),
      .q_dlast_pos(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+137*NUM_SEG+:`ORB_EMPTY_W*NUM_SEG]),
      .q_desc(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+:MAX_SOF*`ORB_DESC_W]),
      .q_icv(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*`ORB_DESC_W+:MAX_SOF*128]),
      .q_strip(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*(`ORB_DESC_W+128)+:MAX_SOF]),
      .q_replay(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*(`ORB_DESC_W+129)+:MAX_SOF]),
      .q_tok(gold_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*(`ORB_DESC_W+130)])
  );

  orb_irx_precheck_m23 #(
      .NUM_SEG  (NUM_SEG),
      .MAX_SOF  (MAX_SOF),
      .TOK_DEPTH(TOK_DEPTH)
  ) gate (
      .clk(clk),
      .rst(rst),
      .adv(adv),
      .p_valid(p_valid),
      .p_data(p_data),
      .p_sop(p_sop),
      .p_eop(p_eop),
      .p_empty(p_empty),
      .p_err(p_err),
      .p_dlast(p_dlast),
      .p_dlast_pos(p_dlast_pos),
      .p_desc(p_desc),
      .p_icv(p_icv),
      .p_tok(p_tok),
      .low_rd_sa(gate_out[0+:MAX_SOF*`ORB_SA_W]),
      .low_rd_data(low_rd_data),
      .park_valid(park_valid),
      .park_sa(park_sa),
      .park_low_set(park_low_set),
      .park_low(park_low),
      .eval_tok_valid(eval_tok_valid),
      .eval_tok_sa(eval_tok_sa),
      .eval_tok_pn(eval_tok_pn),
      .wb_lane_valid(wb_lane_valid),
      .wb_lane_sa(wb_lane_sa),
      .wb_lane_low(wb_lane_low),
      .wb_tok_valid(wb_tok_valid),
      .wb_tok_sa(wb_tok_sa),
      .wb_tok_low(wb_tok_low),
      .tok_pop(tok_pop),
      .tok_head_valid(gate_out[MAX_SOF*`ORB_SA_W]),
      .tok_head_set_next(gate_out[MAX_SOF*`ORB_SA_W+1]),
      .tok_head_sa(gate_out[MAX_SOF*`ORB_SA_W+2+:`ORB_SA_W]),
      .tok_head_pn(gate_out[(MAX_SOF+1)*`ORB_SA_W+2+:64]),
      .tok_overflow(gate_out[(MAX_SOF+1)*`ORB_SA_W+66]),
      .q_valid(gate_out[(MAX_SOF+1)*`ORB_SA_W+67]),
      .q_data(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+:128*NUM_SEG]),
      .q_sop(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+128*NUM_SEG+:NUM_SEG]),
      .q_eop(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+129*NUM_SEG+:NUM_SEG]),
      .q_empty(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+130*NUM_SEG+:`ORB_EMPTY_W*NUM_SEG]),
      .q_err(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+134*NUM_SEG+:NUM_SEG]),
      .q_dlast(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+135*NUM_SEG+:NUM_SEG]),
      .q_gcm_dlast(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+136*NUM_SEG+:NUM_SEG]),
      .q_dlast_pos(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+137*NUM_SEG+:`ORB_EMPTY_W*NUM_SEG]),
      .q_desc(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+:MAX_SOF*`ORB_DESC_W]),
      .q_icv(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*`ORB_DESC_W+:MAX_SOF*128]),
      .q_strip(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*(`ORB_DESC_W+128)+:MAX_SOF]),
      .q_replay(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*(`ORB_DESC_W+129)+:MAX_SOF]),
      .q_tok(gate_out[(MAX_SOF+1)*`ORB_SA_W+68+141*NUM_SEG+MAX_SOF*(`ORB_DESC_W+130)])
  );

  // Segments of a beat that come before its first start
  function [NUM_SEG-1:0] before_start;
    input [NUM_SEG-1:0] sop;
    integer seg;
    reg seen;
    begin
      seen = 1'b0;
      for (seg = 0; seg < NUM_SEG; seg = seg + 1) begin
        seen = seen || sop[seg];
        before_start[seg] = !seen;
      end
    end
  endfunction

  // Interface rule: after reset, no dlast comes before the first frame start
  reg started_reg;
  always @(posedge clk) begin
    if (rst) started_reg <= 1'b0;
    else if (adv && p_valid && p_sop != {NUM_SEG{1'b0}}) started_reg <= 1'b1;
  end

  always @(*) begin
    if (rst && QUIET_RESET) assume (!p_valid);
    assume ($countones(p_sop) <= MAX_SOF);
    if (!rst && adv && p_valid && !started_reg)
      assume ((p_dlast & before_start(p_sop)) == {NUM_SEG{1'b0}});
  end

  // Both copies start in the same state
  integer entry;
  always @(*) begin
    if (init) begin
      assume (gold.fifo_set_next == gate.fifo_set_next);
      assume (gold.fifo_count == gate.fifo_count);
      assume (gold.open_gcm_reg == gate.open_gcm_reg);
      assume ($countones(gold.look_sop) <= MAX_SOF);
      for (entry = 0; entry < TOK_DEPTH; entry = entry + 1) begin
        assume (gold.fifo_sa[entry] == gate.fifo_sa[entry]);
        assume (gold.fifo_pn[entry] == gate.fifo_pn[entry]);
      end
      assume ({gold.look_valid, gold.look_data, gold.look_sop, gold.look_eop, gold.look_empty,
               gold.look_err, gold.look_dlast, gold.look_dlast_pos, gold.look_desc, gold.look_icv,
               gold.look_low, gold.look_tok} ==
              {gate.look_valid, gate.look_data, gate.look_sop, gate.look_eop, gate.look_empty,
               gate.look_err, gate.look_dlast, gate.look_dlast_pos, gate.look_desc, gate.look_icv,
               gate.look_low, gate.look_tok});
      assume (gold_out == gate_out);
    end
  end

  // Outputs agree in every cycle, and with IDLE_SIDEBAND clear the GCM dlast
  // of a beat that is not valid is left out
  wire [NUM_SEG-1:0] gold_gcm_dlast = gold.q_gcm_dlast;
  wire [NUM_SEG-1:0] gate_gcm_dlast = gate.q_gcm_dlast;
  always @(posedge clk) begin
    if (!init) begin
      assert (gold_out[OUT_W-1:GCM_DLAST_AT+NUM_SEG] == gate_out[OUT_W-1:GCM_DLAST_AT+NUM_SEG]);
      assert (gold_out[GCM_DLAST_AT-1:0] == gate_out[GCM_DLAST_AT-1:0]);
      if (IDLE_SIDEBAND || gold.q_valid) assert (gold_gcm_dlast == gate_gcm_dlast);
    end
  end

  // Strengthen the induction: the state agrees apart from the open-frame
  // flag, which differs only before the first start has left the look-up
  // stage, and until then the look-up stage holds no dlast before a start
  reg look_started_reg;
  always @(posedge clk) begin
    if (rst) look_started_reg <= 1'b0;
    else if (adv && gold.look_valid && gold.look_sop != {NUM_SEG{1'b0}}) look_started_reg <= 1'b1;
  end

  integer check_entry;
  always @(posedge clk) begin
    if (!init) begin
      assert (gold.fifo_count == gate.fifo_count);
      assert (gold.fifo_set_next == gate.fifo_set_next);
      for (check_entry = 0; check_entry < TOK_DEPTH; check_entry = check_entry + 1) begin
        assert (gold.fifo_sa[check_entry] == gate.fifo_sa[check_entry]);
        assert (gold.fifo_pn[check_entry] == gate.fifo_pn[check_entry]);
      end
      assert ({gold.look_valid, gold.look_data, gold.look_sop, gold.look_eop, gold.look_empty,
               gold.look_err, gold.look_dlast, gold.look_dlast_pos, gold.look_desc, gold.look_icv,
               gold.look_low, gold.look_tok} ==
              {gate.look_valid, gate.look_data, gate.look_sop, gate.look_eop, gate.look_empty,
               gate.look_err, gate.look_dlast, gate.look_dlast_pos, gate.look_desc, gate.look_icv,
               gate.look_low, gate.look_tok});
      assert ($countones(gold.look_sop) <= MAX_SOF);
      if (look_started_reg) assert (gold.open_gcm_reg == gate.open_gcm_reg);
      if (!look_started_reg && gold.look_valid)
        assert ((gold.look_dlast & before_start(gold.look_sop)) == {NUM_SEG{1'b0}});
      if (!started_reg) assert (!look_started_reg);
      if (gold.look_valid && gold.look_sop != {NUM_SEG{1'b0}}) assert (started_reg);
      if (started_reg && !look_started_reg)
        assert (gold.look_valid && gold.look_sop != {NUM_SEG{1'b0}});
    end
  end

endmodule
