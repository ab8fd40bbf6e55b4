// Slot interlock proof

`include "orb_macsec_defs.vh"

module orb_key_store_interlock_formal #(
    parameter integer MAX_SOF        = 2,
    parameter integer NUM_SECY       = 1,
    parameter integer NUM_RXSC       = 2,
    parameter integer INFLIGHT_W     = 3,
    parameter integer DRAIN_CYCLES   = 12,
    parameter integer CHECK_RESPONSE = 0,
    // Check the engine's shared state in the proofs, where it strengthens
    // the induction, and leave it out of the bounded runs of planted faults
    parameter integer ENGINE_HELPERS = 0,
    parameter integer CHECK_DIRS     = 3
) (
    input wire                         clk,
    input wire [          MAX_SOF-1:0] etx_sel_valid,
    input wire [MAX_SOF*`ORB_SA_W-1:0] etx_sel_sa,
    input wire [          MAX_SOF-1:0] etx_ret_valid,
    input wire [MAX_SOF*`ORB_SA_W-1:0] etx_ret_sa,
    input wire [          MAX_SOF-1:0] etx_key_rd_en,
    input wire [MAX_SOF*`ORB_SA_W-1:0] etx_key_rd_addr,
    input wire [          MAX_SOF-1:0] etx_hpw_rd_en,
    input wire [MAX_SOF*`ORB_SA_W-1:0] etx_hpw_rd_addr,
    input wire                         etx_tok_ready,
    input wire                         etx_tok_ack_valid,
    input wire                         etx_tok_ack_src,
    input wire                         etx_inst_valid,
    input wire                         etx_inst_op,
    input wire [        `ORB_SA_W-1:0] etx_inst_slot,
    input wire                         etx_inst_k256,
    input wire [                255:0] etx_inst_key,
    input wire [                 95:0] etx_inst_salt,
    input wire [                 31:0] etx_inst_ssci,
    input wire [                 63:0] etx_inst_pn,
    input wire [          MAX_SOF-1:0] irx_sel_valid,
    input wire [MAX_SOF*`ORB_SA_W-1:0] irx_sel_sa,
    input wire [          MAX_SOF-1:0] irx_ret_valid,
    input wire [MAX_SOF*`ORB_SA_W-1:0] irx_ret_sa,
    input wire [          MAX_SOF-1:0] irx_key_rd_en,
    input wire [MAX_SOF*`ORB_SA_W-1:0] irx_key_rd_addr,
    input wire [          MAX_SOF-1:0] irx_hpw_rd_en,
    input wire [MAX_SOF*`ORB_SA_W-1:0] irx_hpw_rd_addr,
    input wire                         irx_tok_ready,
    input wire                         irx_tok_ack_valid,
    input wire                         irx_tok_ack_src,
    input wire                         irx_inst_valid,
    input wire                         irx_inst_op,
    input wire [        `ORB_SA_W-1:0] irx_inst_slot,
    input wire                         irx_inst_k256,
    input wire [                255:0] irx_inst_key,
    input wire [                 95:0] irx_inst_salt,
    input wire [                 31:0] irx_inst_ssci,
    input wire [                 63:0] irx_inst_pn,
    input wire [        `ORB_SC_W-1:0] q_sc
);

  localparam integer COUNT_MAX = (1 << INFLIGHT_W) - 1;
  localparam integer TIMER_W = 10;

  // Reset in the first cycle
  reg rst = 1'b1;
  always @(posedge clk) rst <= 1'b0;

  wire [MAX_SOF*`ORB_KEY_W-1:0] etx_key_rd_data;
  wire [MAX_SOF*`ORB_HPW_W-1:0] etx_hpw_rd_data;
  wire                          etx_tok_valid;
  wire [        `ORB_TOK_W-1:0] etx_tok;
  wire                          etx_inst_ready;
  wire                          etx_inst_busy;
  wire                          etx_inst_pending;
  wire                          etx_inst_done;
  wire [MAX_SOF*`ORB_KEY_W-1:0] irx_key_rd_data;
  wire [MAX_SOF*`ORB_HPW_W-1:0] irx_hpw_rd_data;
  wire                          irx_tok_valid;
  wire [        `ORB_TOK_W-1:0] irx_tok;
  wire                          irx_inst_ready;
  wire                          irx_inst_busy;
  wire                          irx_inst_pending;
  wire                          irx_inst_done;
  wire                          q_sc_idle;

  // One channel, the base mode
  assign etx_inst_busy = etx_inst_pending;
  assign irx_inst_busy = irx_inst_pending;

  orb_key_store #(
      .NUM_SEG   (1),
      .MAX_SOF   (MAX_SOF),
      .NUM_SECY  (NUM_SECY),
      .NUM_RXSC  (NUM_RXSC),
      .INFLIGHT_W(INFLIGHT_W)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .chan_en          (1'b0),
      .etx_sel_valid    (etx_sel_valid),
      .etx_sel_sa       (etx_sel_sa),
      .etx_ret_valid    (etx_ret_valid),
      .etx_ret_sa       (etx_ret_sa),
      .etx_key_rd_en    (etx_key_rd_en),
      .etx_key_rd_addr  (etx_key_rd_addr),
      .etx_key_rd_data  (etx_key_rd_data),
      .etx_hpw_rd_en    (etx_hpw_rd_en),
      .etx_hpw_rd_addr  (etx_hpw_rd_addr),
      .etx_hpw_rd_data  (etx_hpw_rd_data),
      .etx_tok_valid    (etx_tok_valid),
      .etx_tok_ready    (etx_tok_ready),
      .etx_tok          (etx_tok),
      .etx_tok_ack_valid(etx_tok_ack_valid),
      .etx_tok_ack_src  (etx_tok_ack_src),
      .etx_tok_ack_chan (2'd0),
      .etx_inst_valid   (etx_inst_valid),
      .etx_inst_ready   (etx_inst_ready),
      .etx_inst_op      (etx_inst_op),
      .etx_inst_slot    (etx_inst_slot),
      .etx_inst_k256    (etx_inst_k256),
      .etx_inst_key     (etx_inst_key),
      .etx_inst_salt    (etx_inst_salt),
      .etx_inst_ssci    (etx_inst_ssci),
      .etx_inst_pn      (etx_inst_pn),
      .etx_inst_pending (etx_inst_pending),
      .etx_inst_done    (etx_inst_done),
      .irx_sel_valid    (irx_sel_valid),
      .irx_sel_sa       (irx_sel_sa),
      .irx_ret_valid    (irx_ret_valid),
      .irx_ret_sa       (irx_ret_sa),
      .irx_key_rd_en    (irx_key_rd_en),
      .irx_key_rd_addr  (irx_key_rd_addr),
      .irx_key_rd_data  (irx_key_rd_data),
      .irx_hpw_rd_en    (irx_hpw_rd_en),
      .irx_hpw_rd_addr  (irx_hpw_rd_addr),
      .irx_hpw_rd_data  (irx_hpw_rd_data),
      .irx_tok_valid    (irx_tok_valid),
      .irx_tok_ready    (irx_tok_ready),
      .irx_tok          (irx_tok),
      .irx_tok_ack_valid(irx_tok_ack_valid),
      .irx_tok_ack_src  (irx_tok_ack_src),
      .irx_tok_ack_chan (2'd0),
      .irx_inst_valid   (irx_inst_valid),
      .irx_inst_ready   (irx_inst_ready),
      .irx_inst_op      (irx_inst_op),
      .irx_inst_slot    (irx_inst_slot),
      .irx_inst_k256    (irx_inst_k256),
      .irx_inst_key     (irx_inst_key),
      .irx_inst_salt    (irx_inst_salt),
      .irx_inst_ssci    (irx_inst_ssci),
      .irx_inst_pn      (irx_inst_pn),
      .irx_inst_pending (irx_inst_pending),
      .irx_inst_done    (irx_inst_done),
      .q_sc             (q_sc),
      .q_sc_idle        (q_sc_idle)
  );

  // Pack both directions, egress at index 0
  wire [2*MAX_SOF-1:0] sel_valid_dir = {irx_sel_valid, etx_sel_valid};
  wire [2*MAX_SOF*`ORB_SA_W-1:0] sel_sa_dir = {irx_sel_sa, etx_sel_sa};
  wire [2*MAX_SOF-1:0] ret_valid_dir = {irx_ret_valid, etx_ret_valid};
  wire [2*MAX_SOF*`ORB_SA_W-1:0] ret_sa_dir = {irx_ret_sa, etx_ret_sa};
  wire [2*MAX_SOF*`ORB_SA_W-1:0] key_rd_addr_dir = {irx_key_rd_addr, etx_key_rd_addr};
  wire [2*MAX_SOF*`ORB_SA_W-1:0] hpw_rd_addr_dir = {irx_hpw_rd_addr, etx_hpw_rd_addr};
  wire [1:0] tok_valid_dir = {irx_tok_valid, etx_tok_valid};
  wire [1:0] tok_ready_dir = {irx_tok_ready, etx_tok_ready};
  wire [2*`ORB_TOK_W-1:0] tok_dir = {irx_tok, etx_tok};
  wire [1:0] ack_dir = {
    irx_tok_ack_valid && (irx_tok_ack_src == `ORB_TOK_SRC_KEYS),
    etx_tok_ack_valid && (etx_tok_ack_src == `ORB_TOK_SRC_KEYS)
  };
  wire [1:0] inst_valid_dir = {irx_inst_valid, etx_inst_valid};
  wire [1:0] inst_op_dir = {irx_inst_op, etx_inst_op};
  wire [2*`ORB_SA_W-1:0] inst_slot_dir = {irx_inst_slot, etx_inst_slot};
  wire [1:0] inst_busy_dir = {irx_inst_busy, etx_inst_busy};
  wire [1:0] inst_done_dir = {irx_inst_done, etx_inst_done};

  genvar dir;
  generate
    for (dir = 0; dir < 2; dir = dir + 1) begin : gen_dir
      localparam integer CHECKED = (CHECK_DIRS >> dir) & 1;
      localparam integer NUM_SLOTS = (dir == 0) ? 4 * NUM_SECY : 4 * NUM_RXSC;

      reg [INFLIGHT_W-1:0] count_reg[0:NUM_SLOTS-1];
      reg [NUM_SLOTS-1:0] blocked_reg;
      reg ack_wait_reg;
      reg [`ORB_SA_W-1:0] ack_slot_reg;

      wire [`ORB_TOK_W-1:0] tok = tok_dir[dir*`ORB_TOK_W+:`ORB_TOK_W];
      wire tok_fire = tok_valid_dir[dir] && tok_ready_dir[dir];
      wire tok_is_valid = tok[`ORB_T_OP] == `ORB_TOK_SA_VALID;
      wire ack = ack_dir[dir];

      // Count frames in flight per slot from the ports
      reg [INFLIGHT_W+1:0] up[0:NUM_SLOTS-1];
      reg [INFLIGHT_W+1:0] down[0:NUM_SLOTS-1];
      integer slot;
      integer lane;
      always @(*) begin
        for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
          up[slot]   = 0;
          down[slot] = 0;
          for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin
            if (sel_valid_dir[dir*MAX_SOF+lane] &&
                sel_sa_dir[(dir*MAX_SOF+lane)*`ORB_SA_W+:`ORB_SA_W] == slot)
              up[slot] = up[slot] + 1'b1;
            if (ret_valid_dir[dir*MAX_SOF+lane] &&
                ret_sa_dir[(dir*MAX_SOF+lane)*`ORB_SA_W+:`ORB_SA_W] == slot)
              down[slot] = down[slot] + 1'b1;
          end
        end
      end

      integer count_slot;
      always @(posedge clk) begin
        for (count_slot = 0; count_slot < NUM_SLOTS; count_slot = count_slot + 1) begin
          if (rst) count_reg[count_slot] <= {INFLIGHT_W{1'b0}};
          else count_reg[count_slot] <= count_reg[count_slot] + up[count_slot] - down[count_slot];
        end
      end

      // Track the acknowledged invalidation and the slots it closes
      always @(posedge clk) begin
        if (rst) begin
          ack_wait_reg <= 1'b0;
          blocked_reg  <= {NUM_SLOTS{1'b0}};
        end else begin
          if (ack) begin
            ack_wait_reg <= 1'b0;
            blocked_reg[ack_slot_reg[$clog2(NUM_SLOTS)-1:0]] <= 1'b1;
          end
          if (tok_fire && tok[`ORB_T_ACK] && tok[`ORB_T_SRC] == `ORB_TOK_SRC_KEYS) begin
            ack_wait_reg <= 1'b1;
            ack_slot_reg <= tok[`ORB_T_INDEX];
          end
          if (tok_fire && tok_is_valid) blocked_reg[tok[$clog2(NUM_SLOTS)+6:7]] <= 1'b0;
        end
      end

      // Environment: slots within the build, no retire without a frame, no
      // overflow, one acknowledgement per acknowledged token and no selection
      // of a slot after its invalidation is acknowledged
      integer env_lane;
      integer env_slot;
      always @(*) begin
        if (CHECKED) begin
          for (env_lane = 0; env_lane < MAX_SOF; env_lane = env_lane + 1) begin
            assume (sel_sa_dir[(dir*MAX_SOF+env_lane)*`ORB_SA_W+:`ORB_SA_W] < NUM_SLOTS);
            assume (ret_sa_dir[(dir*MAX_SOF+env_lane)*`ORB_SA_W+:`ORB_SA_W] < NUM_SLOTS);
            assume (key_rd_addr_dir[(dir*MAX_SOF+env_lane)*`ORB_SA_W+:`ORB_SA_W] < NUM_SLOTS);
            assume (hpw_rd_addr_dir[(dir*MAX_SOF+env_lane)*`ORB_SA_W+:`ORB_SA_W] < NUM_SLOTS);
            if (!rst && sel_valid_dir[dir*MAX_SOF+env_lane])
              assume (!blocked_reg[sel_sa_dir[(dir*MAX_SOF+env_lane)*`ORB_SA_W+:$clog2(
                  NUM_SLOTS
              )]]);
          end
          assume (inst_slot_dir[dir*`ORB_SA_W+:`ORB_SA_W] < NUM_SLOTS);
          for (env_slot = 0; env_slot < NUM_SLOTS; env_slot = env_slot + 1) begin
            if (!rst) begin
              assume (down[env_slot] <= count_reg[env_slot]);
              assume (count_reg[env_slot] + up[env_slot] - down[env_slot] <= COUNT_MAX);
            end
          end
          if (!rst && ack) assume (ack_wait_reg);
        end
      end

      // No key, salt, SSCI or H power is written to a slot with a frame in flight
      wire wr_en = dut.wr_en_dir[dir];
      wire [`ORB_SA_W-1:0] wr_addr = dut.wr_addr_dir[dir*`ORB_SA_W+:`ORB_SA_W];
      always @(posedge clk) begin
        if (!rst && CHECKED && !CHECK_RESPONSE && wr_en) begin
          assert (wr_addr < NUM_SLOTS);
          assert (count_reg[wr_addr[$clog2(NUM_SLOTS)-1:0]] == {INFLIGHT_W{1'b0}});
        end
      end

      // Strengthen the induction with the unit's own counts, which trail the
      // ports by the input register, and with the engine state
      wire [MAX_SOF-1:0] unit_sel_valid = dut.gen_dir[dir].sel_valid_reg;
      wire [MAX_SOF*`ORB_SA_W-1:0] unit_sel_sa = dut.gen_dir[dir].sel_sa_reg;
      wire [MAX_SOF-1:0] unit_ret_valid = dut.gen_dir[dir].ret_valid_reg;
      wire [MAX_SOF*`ORB_SA_W-1:0] unit_ret_sa = dut.gen_dir[dir].ret_sa_reg;
      wire [2:0] engine_state = dut.gen_dir[dir].u_engine.gen_chan[0].state_reg;
      wire [`ORB_SA_W-1:0] engine_slot = dut.gen_dir[dir].u_engine.gen_chan[0].slot_reg;

      // The shared token, write and key expansion state serve channel 0 only,
      // and hold what the channel's state says
      wire write_busy = dut.gen_dir[dir].u_engine.write_busy_reg;
      wire aes_active = dut.gen_dir[dir].u_engine.u_aes.busy_reg ||
          dut.gen_dir[dir].u_engine.u_aes.done_reg;
      wire mul_active = dut.gen_dir[dir].u_engine.u_mul.busy_reg ||
          dut.gen_dir[dir].u_engine.u_mul.done_reg || dut.gen_dir[dir].u_engine.mul_start_reg;
      wire shared_agree = (dut.gen_dir[dir].u_engine.write_chan_reg == 1'b0) &&
          (dut.gen_dir[dir].u_engine.calc_chan_reg == 1'b0) &&
          !dut.gen_dir[dir].u_engine.gen_chan[0].calc_wait_reg &&
          (write_busy == (engine_state == 3'd4)) &&
          (!dut.gen_dir[dir].u_engine.calc_busy_reg || (!dut.gen_dir[dir].u_engine.gen_chan[0].calc_done_reg &&
          dut.gen_dir[dir].u_engine.gen_chan[0].op_reg == `ORB_INST_INSTALL &&
          (engine_state == 3'd1 || engine_state == 3'd2 || engine_state == 3'd3))) &&
          (!aes_active || !mul_active) &&
          (dut.gen_dir[dir].u_engine.calc_busy_reg || (!aes_active && !mul_active));
      reg counts_agree;
      reg [INFLIGHT_W+1:0] pending;
      integer inv_slot;
      integer inv_lane;
      always @(*) begin
        counts_agree = 1'b1;
        for (inv_slot = 0; inv_slot < NUM_SLOTS; inv_slot = inv_slot + 1) begin
          pending = dut.gen_dir[dir].count_reg[inv_slot*INFLIGHT_W+:INFLIGHT_W];
          for (inv_lane = 0; inv_lane < MAX_SOF; inv_lane = inv_lane + 1) begin
            if (unit_sel_valid[inv_lane] && unit_sel_sa[inv_lane*`ORB_SA_W+:$clog2(
                    NUM_SLOTS
                )] == inv_slot)
              pending = pending + 1'b1;
            if (unit_ret_valid[inv_lane] && unit_ret_sa[inv_lane*`ORB_SA_W+:$clog2(
                    NUM_SLOTS
                )] == inv_slot)
              pending = pending - 1'b1;
          end
          if (pending != count_reg[inv_slot]) counts_agree = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst && CHECKED && !CHECK_RESPONSE) begin
          assert (counts_agree);
          if (ENGINE_HELPERS) assert (shared_agree);
          if (engine_state == 3'd3 || engine_state == 3'd4 || engine_state == 3'd5)
            assert (blocked_reg[engine_slot[$clog2(NUM_SLOTS)-1:0]] && !ack_wait_reg);
          if (engine_state != 3'd0) assert (engine_slot < NUM_SLOTS);
          if (engine_state == 3'd0 || engine_state == 3'd1 || engine_state == 3'd6)
            assert (!ack_wait_reg);
          if (engine_state == 3'd2) assert (ack_wait_reg && ack_slot_reg == engine_slot);
        end
      end

      // Time a held install from the cycle its slot has drained and its hash
      // key powers are ready
      reg install_reg;
      reg acked_reg;
      reg [`ORB_SA_W-1:0] install_slot_reg;
      reg [TIMER_W-1:0] since_ready_reg;
      wire take = inst_valid_dir[dir] && !inst_busy_dir[dir];
      wire offer = tok_valid_dir[dir] && tok_is_valid;
      wire powers_ready = dut.gen_dir[dir].u_engine.gen_chan[0].calc_done_reg;
      wire ready = install_reg && acked_reg && powers_ready && count_reg[install_slot_reg[$clog2(
          NUM_SLOTS
      )-1:0]] == {INFLIGHT_W{1'b0}};

      always @(posedge clk) begin
        if (rst) begin
          install_reg <= 1'b0;
          acked_reg <= 1'b0;
          since_ready_reg <= {TIMER_W{1'b0}};
        end else begin
          if (take) begin
            install_reg <= inst_op_dir[dir] == `ORB_INST_INSTALL;
            acked_reg <= 1'b0;
            install_slot_reg <= inst_slot_dir[dir*`ORB_SA_W+:`ORB_SA_W];
          end else begin
            if (ack) acked_reg <= 1'b1;
            if (offer || inst_done_dir[dir]) install_reg <= 1'b0;
          end
          if (!ready || offer) since_ready_reg <= {TIMER_W{1'b0}};
          else if (~&since_ready_reg) since_ready_reg <= since_ready_reg + 1'b1;
        end
      end

      // A held install offers its valid token within DRAIN_CYCLES of being
      // ready, or at once when its credit returns later, and completes in the
      // cycle the token is taken
      always @(posedge clk) begin
        if (!rst && CHECKED && CHECK_RESPONSE) begin
          assert (!(ready && !offer && tok_ready_dir[dir] && since_ready_reg >= DRAIN_CYCLES));
          if (offer && tok_ready_dir[dir]) assert (inst_done_dir[dir]);
        end
      end

      // Strengthen the induction for the response: the harness follows the
      // engine through an install
      always @(posedge clk) begin
        if (!rst && CHECKED && CHECK_RESPONSE) begin
          assert (counts_agree);
          if (ENGINE_HELPERS) assert (shared_agree);
          if (engine_state != 3'd0) assert (engine_slot < NUM_SLOTS);
          if (engine_state == 3'd0 || engine_state == 3'd1 || engine_state == 3'd6)
            assert (!ack_wait_reg);
          if (engine_state == 3'd2) assert (ack_wait_reg && ack_slot_reg == engine_slot);
          if (engine_state == 3'd3 || engine_state == 3'd4 || engine_state == 3'd5)
            assert (blocked_reg[engine_slot[$clog2(NUM_SLOTS)-1:0]] && !ack_wait_reg);
          if (engine_state == 3'd2 || engine_state == 3'd3 || engine_state == 3'd4)
            assert (install_reg && install_slot_reg == engine_slot);
          if (engine_state == 3'd3 || engine_state == 3'd4) assert (acked_reg);
          if (engine_state == 3'd1 || engine_state == 3'd2) assert (!acked_reg);
          if (engine_state == 3'd1)
            assert (install_reg == (dut.gen_dir[dir].u_engine.gen_chan[0].op_reg == `ORB_INST_INSTALL) &&
                    (!install_reg || install_slot_reg == engine_slot));
          if (engine_state == 3'd6) assert (!install_reg);
          if (engine_state == 3'd0) assert (!install_reg);
        end
      end
    end
  endgenerate

endmodule
