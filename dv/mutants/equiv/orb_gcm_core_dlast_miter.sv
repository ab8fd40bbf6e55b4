// GCM core dlast miter

`include "orb_macsec_defs.vh"
`include "orb_gcm_core.vh"

module orb_gcm_core_dlast_miter #(
    parameter integer NUM_SEG = 2,
    parameter integer MAX_SOF = 1,
    parameter integer USER_W  = 1
) (
    input wire                           clk,
    input wire                           rst_in,
    input wire                           adv_next,
    input wire                           in_valid,
    input wire [        128*NUM_SEG-1:0] in_data,
    input wire [            NUM_SEG-1:0] in_sop,
    input wire [            NUM_SEG-1:0] in_dlast,
    input wire [            NUM_SEG-1:0] other_dlast,
    input wire [          4*NUM_SEG-1:0] in_dlast_pos,
    input wire [MAX_SOF*`ORB_DESC_W-1:0] in_desc,
    input wire [             USER_W-1:0] in_user,
    input wire [ MAX_SOF*`ORB_KEY_W-1:0] key_rd_data,
    input wire [ MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data
);

  localparam integer SEG_W = (NUM_SEG > 1) ? $clog2(NUM_SEG) : 1;
  localparam integer FARM_SIDE_W = NUM_SEG * 20 + MAX_SOF * (SEG_W + 1) + 1;
  localparam integer CORE_SIDE_W = 6 * NUM_SEG + USER_W + MAX_SOF * 14;
  localparam integer DLAST_AT = MAX_SOF * 14 + USER_W + 4 * NUM_SEG;
  localparam [CORE_SIDE_W-1:0] NOT_DLAST =
      ~({{(CORE_SIDE_W - NUM_SEG) {1'b0}}, {NUM_SEG{1'b1}}} << DLAST_AT);
  localparam integer OUT_W = 2 * MAX_SOF * (1 + `ORB_SA_W) + 1 + 128 * NUM_SEG + USER_W +
      NUM_SEG + 128 * MAX_SOF;

  // Reset in the first cycle and whenever the input asks
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst = init || rst_in;

  // The second copy sees another dlast on every beat that is not valid
  always @(*) begin
    if (in_valid) assume (other_dlast == in_dlast);
  end

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  orb_gcm_core #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF),
      .ENCRYPT(0),
      .USER_W (USER_W)
  ) gold (
      .clk          (clk),
      .rst          (rst),
      .adv_next     (adv_next),
      .chan_en      (1'b0),
      .in_valid     (in_valid),
      .in_chan      ({`ORB_CHAN_W{1'b0}}),
      .in_data      (in_data),
      .in_sop       (in_sop),
      .in_dlast     (in_dlast),
      .in_dlast_pos (in_dlast_pos),
      .in_desc      (in_desc),
      .in_user      (in_user),
      .key_rd_en    (gold_out[0+:MAX_SOF]),
      .key_rd_addr  (gold_out[MAX_SOF+:MAX_SOF*`ORB_SA_W]),
      .key_rd_data  (key_rd_data),
      .hpw_rd_en    (gold_out[MAX_SOF*(1+`ORB_SA_W)+:MAX_SOF]),
      .hpw_rd_addr  (gold_out[MAX_SOF*(2+`ORB_SA_W)+:MAX_SOF*`ORB_SA_W]),
      .hpw_rd_data  (hpw_rd_data),
      .out_valid    (gold_out[2*MAX_SOF*(1+`ORB_SA_W)]),
      .out_data     (gold_out[2*MAX_SOF*(1+`ORB_SA_W)+1+:128*NUM_SEG]),
      .out_user     (gold_out[2*MAX_SOF*(1+`ORB_SA_W)+1+128*NUM_SEG+:USER_W]),
      .out_chan     (),
      .out_tag_valid(gold_out[2*MAX_SOF*(1+`ORB_SA_W)+1+128*NUM_SEG+USER_W+:NUM_SEG]),
      .out_tag      (gold_out[2*MAX_SOF*(1+`ORB_SA_W)+1+129*NUM_SEG+USER_W+:128*MAX_SOF])
  );

  orb_gcm_core #(
      .NUM_SEG(NUM_SEG),
      .MAX_SOF(MAX_SOF),
      .ENCRYPT(0),
      .USER_W (USER_W)
  ) gate (
      .clk          (clk),
      .rst          (rst),
      .adv_next     (adv_next),
      .chan_en      (1'b0),
      .in_valid     (in_valid),
      .in_chan      ({`ORB_CHAN_W{1'b0}}),
      .in_data      (in_data),
      .in_sop       (in_sop),
      .in_dlast     (other_dlast),
      .in_dlast_pos (in_dlast_pos),
      .in_desc      (in_desc),
      .in_user      (in_user),
      .key_rd_en    (gate_out[0+:MAX_SOF]),
      .key_rd_addr  (gate_out[MAX_SOF+:MAX_SOF*`ORB_SA_W]),
      .key_rd_data  (key_rd_data),
      .hpw_rd_en    (gate_out[MAX_SOF*(1+`ORB_SA_W)+:MAX_SOF]),
      .hpw_rd_addr  (gate_out[MAX_SOF*(2+`ORB_SA_W)+:MAX_SOF*`ORB_SA_W]),
      .hpw_rd_data  (hpw_rd_data),
      .out_valid    (gate_out[2*MAX_SOF*(1+`ORB_SA_W)]),
      .out_data     (gate_out[2*MAX_SOF*(1+`ORB_SA_W)+1+:128*NUM_SEG]),
      .out_user     (gate_out[2*MAX_SOF*(1+`ORB_SA_W)+1+128*NUM_SEG+:USER_W]),
      .out_chan     (),
      .out_tag_valid(gate_out[2*MAX_SOF*(1+`ORB_SA_W)+1+128*NUM_SEG+USER_W+:NUM_SEG]),
      .out_tag      (gate_out[2*MAX_SOF*(1+`ORB_SA_W)+1+129*NUM_SEG+USER_W+:128*MAX_SOF])
  );

  // Outputs agree in every cycle
  always @(*) begin
    if (!init) assert (gold_out == gate_out);
  end

  // Tie the cut AES pipelines together. Both copies share each pipeline's
  // output, so its inputs must be equal from the first cycle on, because
  // the real pipeline's output follows from its input history.
  genvar key;
  genvar lane;
  genvar slot;
  generate
    for (key = 0; key <= MAX_SOF; key = key + 1) begin : gen_key_cut
      always @(*) begin
        assume (gold.u_farm.gen_key[key].key_pipe.round_keys ==
                gate.u_farm.gen_key[key].key_pipe.round_keys);
        assert (gold.u_farm.gen_key[key].key_pipe.in_key ==
                gate.u_farm.gen_key[key].key_pipe.in_key);
        assert (gold.u_farm.gen_key[key].key_pipe.in_k256 ==
                gate.u_farm.gen_key[key].key_pipe.in_k256);
      end
    end

    for (lane = 0; lane < NUM_SEG; lane = lane + 1) begin : gen_lane_cut
      always @(*) begin
        assume (gold.u_farm.gen_lane[lane].data_pipe.out_block ==
                gate.u_farm.gen_lane[lane].data_pipe.out_block);
        assert (gold.u_farm.gen_lane[lane].data_pipe.in_block ==
                gate.u_farm.gen_lane[lane].data_pipe.in_block);
        assert (gold.u_farm.gen_lane[lane].data_pipe.in_first_key ==
                gate.u_farm.gen_lane[lane].data_pipe.in_first_key);
        assert (gold.u_farm.gen_lane[lane].data_pipe.in_select ==
                gate.u_farm.gen_lane[lane].data_pipe.in_select);
        assert (gold.u_farm.gen_lane[lane].data_pipe.in_k256 ==
                gate.u_farm.gen_lane[lane].data_pipe.in_k256);
        assert (gold.u_farm.gen_lane[lane].data_pipe.round_keys ==
                gate.u_farm.gen_lane[lane].data_pipe.round_keys);
      end
    end
  endgenerate

  // Give the cut carry-less products of both copies the same value whenever
  // their operands agree. The final multipliers may see other operands on
  // beats that are not valid, so their inputs are not asserted equal.
  `define ORB_CUT_CLMUL(path) \
    always @(*) begin \
      if (gold.path.a == gate.path.a && gold.path.b == gate.path.b) \
        assume (gold.path.p == gate.path.p); \
    end

  generate
    for (lane = 0; lane < NUM_SEG; lane = lane + 1) begin : gen_lane_product
      `ORB_CUT_CLMUL(u_ghash.gen_lane[lane].u_mul.u_low)
      `ORB_CUT_CLMUL(u_ghash.gen_lane[lane].u_mul.u_mid)
      `ORB_CUT_CLMUL(u_ghash.gen_lane[lane].u_mul.u_high)
    end

    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin : gen_final_product
      `ORB_CUT_CLMUL(u_ghash.gen_final[slot].u_first.u_low)
      `ORB_CUT_CLMUL(u_ghash.gen_final[slot].u_first.u_mid)
      `ORB_CUT_CLMUL(u_ghash.gen_final[slot].u_first.u_high)
      `ORB_CUT_CLMUL(u_ghash.gen_final[slot].u_second.u_low)
      `ORB_CUT_CLMUL(u_ghash.gen_final[slot].u_second.u_mid)
      `ORB_CUT_CLMUL(u_ghash.gen_final[slot].u_second.u_high)
    end
  endgenerate

  `ORB_CUT_CLMUL(u_ghash.u_acc_mul.u_low)
  `ORB_CUT_CLMUL(u_ghash.u_acc_mul.u_mid)
  `ORB_CUT_CLMUL(u_ghash.u_acc_mul.u_high)
  `undef ORB_CUT_CLMUL

  `include "orb_gcm_core_state.svh"

  // Strengthen the induction: a register that may hold a sampled dlast
  // agrees whenever its stage holds a valid beat, and an end is never marked
  // on a stage that is not valid
  always @(*) begin
    if (!init) begin
      if (gold.u_farm.s0_valid_reg) assert (gold.u_farm.s0_dlast_reg == gate.u_farm.s0_dlast_reg);
      if (gold.u_ghash.u_align.a_end_valid_reg != {MAX_SOF{1'b0}})
        assert (gold.u_ghash.u_align.a_valid_reg);
      if (gold.u_ghash.u_align.a_valid_reg) begin
        assert (gold.u_ghash.u_align.a_end_seg_reg == gate.u_ghash.u_align.a_end_seg_reg);
        assert (gold.u_ghash.u_align.a_end_kind_reg == gate.u_ghash.u_align.a_end_kind_reg);
        assert (gold.u_ghash.u_align.a_end_c_byte_reg == gate.u_ghash.u_align.a_end_c_byte_reg);
        assert (gold.u_ghash.u_align.a_end_position_reg == gate.u_ghash.u_align.a_end_position_reg);
        assert (gold.u_ghash.u_align.a_end_frame_reg == gate.u_ghash.u_align.a_end_frame_reg);
        assert (gold.u_ghash.u_align.a_end_bytes_reg == gate.u_ghash.u_align.a_end_bytes_reg);
        assert (gold.u_ghash.u_align.a_end_a_len_reg == gate.u_ghash.u_align.a_end_a_len_reg);
        assert (gold.u_ghash.u_align.a_end_has_c_reg == gate.u_ghash.u_align.a_end_has_c_reg);
        assert (gold.u_ghash.u_align.a_end_ej0_reg == gate.u_ghash.u_align.a_end_ej0_reg);
      end
      if (gold.u_ghash.u_align.b_end_valid_reg != {MAX_SOF{1'b0}})
        assert (gold.u_ghash.u_align.b_valid_reg);
      if (gold.u_ghash.u_align.b_valid_reg) begin
        assert (gold.u_ghash.u_align.b_end_x_reg == gate.u_ghash.u_align.b_end_x_reg);
        assert (gold.u_ghash.u_align.b_end_len_reg == gate.u_ghash.u_align.b_end_len_reg);
        assert (gold.u_ghash.u_align.b_end_h_reg == gate.u_ghash.u_align.b_end_h_reg);
        assert (gold.u_ghash.u_align.b_end_ej0_reg == gate.u_ghash.u_align.b_end_ej0_reg);
        assert (gold.u_ghash.u_align.b_end_frame_reg == gate.u_ghash.u_align.b_end_frame_reg);
      end
    end
  end

  // Pair each stage of the keystream sideband delay with the farm's valid
  // bit of the same stage
  genvar stage;
  generate
    for (stage = 0; stage < `ORB_AES_FARM_LATENCY; stage = stage + 1) begin : gen_side
      wire valid;
      if (stage == 0) begin : gen_s0
        assign valid = gold.u_farm.s0_valid_reg;
      end else if (stage == 1) begin : gen_s1
        assign valid = gold.u_farm.s1_valid_reg;
      end else if (stage == 2) begin : gen_s2
        assign valid = gold.u_farm.s2_side_reg[FARM_SIDE_W-1];
      end else if (stage == `ORB_AES_FARM_LATENCY - 1) begin : gen_out
        assign valid = gold.u_farm.out_valid_reg;
      end else begin : gen_lane
        assign valid = gold.u_farm.side_delay.gen_stage[stage-3].stage_reg[FARM_SIDE_W-1];
      end

      always @(*) begin
        if (!init) begin
          assert ((gold.u_ks_side_delay.gen_stage[stage].stage_reg & NOT_DLAST) ==
                  (gate.u_ks_side_delay.gen_stage[stage].stage_reg & NOT_DLAST));
          if (valid)
            assert (gold.u_ks_side_delay.gen_stage[stage].stage_reg ==
                    gate.u_ks_side_delay.gen_stage[stage].stage_reg);
        end
      end
    end

    // Pair the end blocks, tag masks and final multipliers with the valid
    // bit of the tag delay
    for (stage = 0; stage < 8; stage = stage + 1) begin : gen_tag
      wire [NUM_SEG+MAX_SOF:0] tag = gold.u_ghash.u_tag_delay.gen_stage[stage].stage_reg;
      wire valid = tag[NUM_SEG+MAX_SOF];

      always @(*) begin
        if (!init) begin
          if (tag[MAX_SOF-1:0] != {MAX_SOF{1'b0}}) assert (valid);
          if (valid)
            assert (gold.u_ghash.u_ej0_delay.gen_stage[stage].stage_reg ==
                    gate.u_ghash.u_ej0_delay.gen_stage[stage].stage_reg);
        end
      end

      if (stage < 4) begin : gen_end
        always @(*) begin
          if (!init && valid) begin
            assert (gold.u_ghash.u_end_delay.gen_stage[stage].stage_reg ==
                    gate.u_ghash.u_end_delay.gen_stage[stage].stage_reg);
            assert (gold.u_ghash.u_owner_delay.gen_stage[stage].stage_reg ==
                    gate.u_ghash.u_owner_delay.gen_stage[stage].stage_reg);
          end
        end
      end else if (stage < 6) begin : gen_second
        always @(*) begin
          if (!init && valid)
            assert (gold.u_ghash.u_second_delay.gen_stage[stage-4].stage_reg ==
                    gate.u_ghash.u_second_delay.gen_stage[stage-4].stage_reg);
        end
      end
    end

    for (slot = 0; slot < MAX_SOF; slot = slot + 1) begin : gen_final
      always @(*) begin
        if (!init) begin
          if (gen_tag[4].valid) begin
            assert (gold.u_ghash.gen_final[slot].u_first.low_reg ==
                    gate.u_ghash.gen_final[slot].u_first.low_reg);
            assert (gold.u_ghash.gen_final[slot].u_first.mid_reg ==
                    gate.u_ghash.gen_final[slot].u_first.mid_reg);
            assert (gold.u_ghash.gen_final[slot].u_first.high_reg ==
                    gate.u_ghash.gen_final[slot].u_first.high_reg);
          end
          if (gen_tag[5].valid)
            assert (gold.u_ghash.gen_final[slot].u_first.product_reg ==
                    gate.u_ghash.gen_final[slot].u_first.product_reg);
          if (gen_tag[6].valid) begin
            assert (gold.u_ghash.gen_final[slot].u_second.low_reg ==
                    gate.u_ghash.gen_final[slot].u_second.low_reg);
            assert (gold.u_ghash.gen_final[slot].u_second.mid_reg ==
                    gate.u_ghash.gen_final[slot].u_second.mid_reg);
            assert (gold.u_ghash.gen_final[slot].u_second.high_reg ==
                    gate.u_ghash.gen_final[slot].u_second.high_reg);
          end
          if (gen_tag[7].valid)
            assert (gold.u_ghash.gen_final[slot].u_second.product_reg ==
                    gate.u_ghash.gen_final[slot].u_second.product_reg);
        end
      end
    end
  endgenerate

endmodule
