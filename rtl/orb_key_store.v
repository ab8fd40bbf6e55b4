// Key store and slot interlock

`include "orb_macsec_defs.vh"

module orb_key_store #(
    // NUM_SEG is passed down from the top like every unit, but the key store
    // does not depend on the bus width
    /* verilator lint_off UNUSEDPARAM */
    parameter integer NUM_SEG = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer MAX_SOF = 2,
    parameter integer NUM_SECY = 64,
    parameter integer NUM_RXSC = 128,
    parameter integer NUM_CHAN = 1,
    parameter integer INFLIGHT_W = 9
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          chan_en,
    // Egress slot use and memory reads
    input  wire [           MAX_SOF-1:0] etx_sel_valid,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_sel_sa,
    input  wire [           MAX_SOF-1:0] etx_ret_valid,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_ret_sa,
    input  wire [           MAX_SOF-1:0] etx_key_rd_en,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_key_rd_addr,
    output wire [MAX_SOF*`ORB_KEY_W-1:0] etx_key_rd_data,
    input  wire [           MAX_SOF-1:0] etx_hpw_rd_en,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] etx_hpw_rd_addr,
    output wire [MAX_SOF*`ORB_HPW_W-1:0] etx_hpw_rd_data,
    // Egress tokens and install command
    output wire                          etx_tok_valid,
    input  wire [          NUM_CHAN-1:0] etx_tok_ready,
    output wire [        `ORB_TOK_W-1:0] etx_tok,
    input  wire                          etx_tok_ack_valid,
    input  wire                          etx_tok_ack_src,
    input  wire [       `ORB_CHAN_W-1:0] etx_tok_ack_chan,
    input  wire                          etx_inst_valid,
    output wire                          etx_inst_ready,
    input  wire                          etx_inst_op,
    input  wire [         `ORB_SA_W-1:0] etx_inst_slot,
    input  wire                          etx_inst_k256,
    input  wire [                 255:0] etx_inst_key,
    input  wire [                  95:0] etx_inst_salt,
    input  wire [                  31:0] etx_inst_ssci,
    input  wire [                  63:0] etx_inst_pn,
    output wire [          NUM_CHAN-1:0] etx_inst_pending,
    output wire                          etx_inst_done,
    // Ingress slot use and memory reads
    input  wire [           MAX_SOF-1:0] irx_sel_valid,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_sel_sa,
    input  wire [           MAX_SOF-1:0] irx_ret_valid,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_ret_sa,
    input  wire [           MAX_SOF-1:0] irx_key_rd_en,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_key_rd_addr,
    output wire [MAX_SOF*`ORB_KEY_W-1:0] irx_key_rd_data,
    input  wire [           MAX_SOF-1:0] irx_hpw_rd_en,
    input  wire [ MAX_SOF*`ORB_SA_W-1:0] irx_hpw_rd_addr,
    output wire [MAX_SOF*`ORB_HPW_W-1:0] irx_hpw_rd_data,
    // Ingress tokens and install command
    output wire                          irx_tok_valid,
    input  wire [          NUM_CHAN-1:0] irx_tok_ready,
    output wire [        `ORB_TOK_W-1:0] irx_tok,
    input  wire                          irx_tok_ack_valid,
    input  wire                          irx_tok_ack_src,
    input  wire [       `ORB_CHAN_W-1:0] irx_tok_ack_chan,
    input  wire                          irx_inst_valid,
    output wire                          irx_inst_ready,
    input  wire                          irx_inst_op,
    input  wire [         `ORB_SA_W-1:0] irx_inst_slot,
    input  wire                          irx_inst_k256,
    input  wire [                 255:0] irx_inst_key,
    input  wire [                  95:0] irx_inst_salt,
    input  wire [                  31:0] irx_inst_ssci,
    input  wire [                  63:0] irx_inst_pn,
    output wire [          NUM_CHAN-1:0] irx_inst_pending,
    output wire                          irx_inst_done,
    // Receive SC drain queries, one per channel, upper index bits unused in
    // the small build
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [NUM_CHAN*`ORB_SC_W-1:0] q_sc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [          NUM_CHAN-1:0] q_sc_idle
);

  localparam integer NUM_COPY = MAX_SOF + 1;
  localparam integer COPY_W = (NUM_COPY > 2) ? 2 : 1;
  localparam integer LANE_COUNT_W = $clog2(MAX_SOF + 1);
  localparam integer LANE_SA_W = MAX_SOF * `ORB_SA_W;

  // Per-direction signals, egress at index 0 and ingress at index 1
  wire [           2*MAX_SOF-1:0] sel_valid_dir;
  wire [         2*LANE_SA_W-1:0] sel_sa_dir;
  wire [           2*MAX_SOF-1:0] ret_valid_dir;
  wire [         2*LANE_SA_W-1:0] ret_sa_dir;
  wire [           2*MAX_SOF-1:0] key_rd_en_dir;
  wire [         2*LANE_SA_W-1:0] key_rd_addr_dir;
  wire [2*MAX_SOF*`ORB_KEY_W-1:0] key_rd_data_dir;
  wire [           2*MAX_SOF-1:0] hpw_rd_en_dir;
  wire [         2*LANE_SA_W-1:0] hpw_rd_addr_dir;
  wire [2*MAX_SOF*`ORB_HPW_W-1:0] hpw_rd_data_dir;
  wire [          2*NUM_CHAN-1:0] tok_ready_dir;
  wire [                     1:0] tok_ack_valid_dir;
  wire [                     1:0] tok_ack_src_dir;
  wire [       2*`ORB_CHAN_W-1:0] tok_ack_chan_dir;
  wire [                     1:0] inst_valid_dir;
  wire [                     1:0] inst_op_dir;
  wire [         2*`ORB_SA_W-1:0] inst_slot_dir;
  wire [                     1:0] inst_k256_dir;
  wire [                   511:0] inst_key_dir;
  wire [                   191:0] inst_salt_dir;
  wire [                    63:0] inst_ssci_dir;
  wire [                   127:0] inst_pn_dir;
  wire [                     1:0] tok_valid_dir;
  wire [        2*`ORB_TOK_W-1:0] tok_dir;
  wire [                     1:0] inst_ready_dir;
  wire [          2*NUM_CHAN-1:0] inst_pending_dir;
  // Install ends per channel, which the bound checker also reads
  wire [          2*NUM_CHAN-1:0] inst_done_chan_dir;

  // Install writes and drain state, observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                     1:0] wr_en_dir;
  wire [         2*`ORB_SA_W-1:0] wr_addr_dir;
  wire [          2*NUM_CHAN-1:0] drain_idle_dir;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [            NUM_RXSC-1:0] rxsc_idle;

  // Pack both directions
  assign sel_valid_dir = {irx_sel_valid, etx_sel_valid};
  assign sel_sa_dir = {irx_sel_sa, etx_sel_sa};
  assign ret_valid_dir = {irx_ret_valid, etx_ret_valid};
  assign ret_sa_dir = {irx_ret_sa, etx_ret_sa};
  assign key_rd_en_dir = {irx_key_rd_en, etx_key_rd_en};
  assign key_rd_addr_dir = {irx_key_rd_addr, etx_key_rd_addr};
  assign hpw_rd_en_dir = {irx_hpw_rd_en, etx_hpw_rd_en};
  assign hpw_rd_addr_dir = {irx_hpw_rd_addr, etx_hpw_rd_addr};
  assign tok_ready_dir = {irx_tok_ready, etx_tok_ready};
  assign tok_ack_valid_dir = {irx_tok_ack_valid, etx_tok_ack_valid};
  assign tok_ack_src_dir = {irx_tok_ack_src, etx_tok_ack_src};
  assign tok_ack_chan_dir = {irx_tok_ack_chan, etx_tok_ack_chan};
  assign inst_valid_dir = {irx_inst_valid, etx_inst_valid};
  assign inst_op_dir = {irx_inst_op, etx_inst_op};
  assign inst_slot_dir = {irx_inst_slot, etx_inst_slot};
  assign inst_k256_dir = {irx_inst_k256, etx_inst_k256};
  assign inst_key_dir = {irx_inst_key, etx_inst_key};
  assign inst_salt_dir = {irx_inst_salt, etx_inst_salt};
  assign inst_ssci_dir = {irx_inst_ssci, etx_inst_ssci};
  assign inst_pn_dir = {irx_inst_pn, etx_inst_pn};

  genvar dir;
  genvar slot;
  genvar lane;
  genvar copy;
  genvar chan;
  generate
    for (dir = 0; dir < 2; dir = dir + 1) begin : gen_dir
      localparam integer NUM_SLOTS = (dir == 0) ? 4 * NUM_SECY : 4 * NUM_RXSC;
      localparam integer SLOT_W = $clog2(NUM_SLOTS);
      // Slot index bits above the part of one channel name the channel
      localparam integer CHAN_LSB = $clog2(NUM_SLOTS / NUM_CHAN);

      reg  [             MAX_SOF-1:0] sel_valid_reg;
      reg  [           LANE_SA_W-1:0] sel_sa_reg;
      reg  [             MAX_SOF-1:0] ret_valid_reg;
      reg  [           LANE_SA_W-1:0] ret_sa_reg;
      reg  [NUM_SLOTS*INFLIGHT_W-1:0] count_reg;
      wire [           NUM_SLOTS-1:0] slot_idle;
      reg  [            NUM_CHAN-1:0] drain_idle_reg;

      wire                            wr_en;
      wire [              COPY_W-1:0] wr_copy;
      wire [           `ORB_SA_W-1:0] wr_addr;
      wire [          `ORB_KEY_W-1:0] wr_key;
      wire [          `ORB_HPW_W-1:0] wr_hpw;
      // Slot indices are sized for the large build, so upper bits can be unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  NUM_CHAN*`ORB_SA_W-1:0] drain_slot;
      /* verilator lint_on UNUSEDSIGNAL */

      // Register slot use
      always @(posedge clk) begin
        if (rst) begin
          sel_valid_reg <= {MAX_SOF{1'b0}};
          ret_valid_reg <= {MAX_SOF{1'b0}};
        end else begin
          sel_valid_reg <= sel_valid_dir[dir*MAX_SOF+:MAX_SOF];
          ret_valid_reg <= ret_valid_dir[dir*MAX_SOF+:MAX_SOF];
        end
      end

      always @(posedge clk) begin
        sel_sa_reg <= sel_sa_dir[dir*LANE_SA_W+:LANE_SA_W];
        ret_sa_reg <= ret_sa_dir[dir*LANE_SA_W+:LANE_SA_W];
      end

      // Count frames in flight per slot
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : gen_slot
        reg [LANE_COUNT_W-1:0] up;
        reg [LANE_COUNT_W-1:0] down;
        reg [INFLIGHT_W-1:0] count_next;
        integer i;

        // Sum the lanes first so the count sees one add and one subtract
        always @(*) begin
          up   = {LANE_COUNT_W{1'b0}};
          down = {LANE_COUNT_W{1'b0}};
          for (i = 0; i < MAX_SOF; i = i + 1) begin
            if (sel_valid_reg[i] && (sel_sa_reg[i*`ORB_SA_W+:SLOT_W] == slot)) begin
              up = up + 1'b1;
            end
            if (ret_valid_reg[i] && (ret_sa_reg[i*`ORB_SA_W+:SLOT_W] == slot)) begin
              down = down + 1'b1;
            end
          end
          count_next = count_reg[slot*INFLIGHT_W+:INFLIGHT_W] + {{(INFLIGHT_W - LANE_COUNT_W) {1'b0}}, up} -
              {{(INFLIGHT_W - LANE_COUNT_W) {1'b0}}, down};
        end

        always @(posedge clk) begin
          if (rst) begin
            count_reg[slot*INFLIGHT_W+:INFLIGHT_W] <= {INFLIGHT_W{1'b0}};
          end else begin
            count_reg[slot*INFLIGHT_W+:INFLIGHT_W] <= count_next;
          end
        end

        assign slot_idle[slot] = (count_reg[slot*INFLIGHT_W+:INFLIGHT_W] == {INFLIGHT_W{1'b0}});
      end

      // Look up the drain of each channel's pending slot
      for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : gen_drain
        always @(posedge clk) begin
          if (rst) begin
            drain_idle_reg[chan] <= 1'b0;
          end else begin
            drain_idle_reg[chan] <= slot_idle[drain_slot[chan*`ORB_SA_W+:SLOT_W]];
          end
        end
      end

      // Install engine
      orb_install_engine #(
          .MAX_SOF (MAX_SOF),
          .COPY_W  (COPY_W),
          .NUM_CHAN(NUM_CHAN),
          .CHAN_LSB(CHAN_LSB)
      ) u_engine (
          .clk          (clk),
          .rst          (rst),
          .chan_en      (chan_en),
          .inst_valid   (inst_valid_dir[dir]),
          .inst_ready   (inst_ready_dir[dir]),
          .inst_op      (inst_op_dir[dir]),
          .inst_slot    (inst_slot_dir[dir*`ORB_SA_W+:`ORB_SA_W]),
          .inst_k256    (inst_k256_dir[dir]),
          .inst_key     (inst_key_dir[dir*256+:256]),
          .inst_salt    (inst_salt_dir[dir*96+:96]),
          .inst_ssci    (inst_ssci_dir[dir*32+:32]),
          .inst_pn      (inst_pn_dir[dir*64+:64]),
          .inst_pending (inst_pending_dir[dir*NUM_CHAN+:NUM_CHAN]),
          .inst_done    (inst_done_chan_dir[dir*NUM_CHAN+:NUM_CHAN]),
          .tok_valid    (tok_valid_dir[dir]),
          .tok_ready    (tok_ready_dir[dir*NUM_CHAN+:NUM_CHAN]),
          .tok          (tok_dir[dir*`ORB_TOK_W+:`ORB_TOK_W]),
          .tok_ack_valid(tok_ack_valid_dir[dir]),
          .tok_ack_src  (tok_ack_src_dir[dir]),
          .tok_ack_chan (tok_ack_chan_dir[dir*`ORB_CHAN_W+:`ORB_CHAN_W]),
          .drain_slot   (drain_slot),
          .drain_idle   (drain_idle_reg),
          .wr_en        (wr_en),
          .wr_copy      (wr_copy),
          .wr_addr      (wr_addr),
          .wr_key       (wr_key),
          .wr_hpw       (wr_hpw)
      );

      assign wr_en_dir[dir] = wr_en;
      assign wr_addr_dir[dir*`ORB_SA_W+:`ORB_SA_W] = wr_addr;
      assign drain_idle_dir[dir*NUM_CHAN+:NUM_CHAN] = drain_idle_reg;

      // Steer read lane i to copy i, or to copy i+1 when copy i or a lower
      // one is being written, so every read finds a copy that is not.
      reg [MAX_SOF*COPY_W-1:0] key_lane_copy;
      reg [MAX_SOF*COPY_W-1:0] hpw_lane_copy;
      reg [MAX_SOF*COPY_W-1:0] key_lane_copy_reg;
      reg [MAX_SOF*COPY_W-1:0] hpw_lane_copy_reg;
      wire [NUM_COPY*`ORB_KEY_W-1:0] key_copy_data;
      wire [NUM_COPY*`ORB_HPW_W-1:0] hpw_copy_data;
      integer k;

      always @(*) begin
        for (k = 0; k < MAX_SOF; k = k + 1) begin
          key_lane_copy[k*COPY_W+:COPY_W] = k[COPY_W-1:0];
          hpw_lane_copy[k*COPY_W+:COPY_W] = k[COPY_W-1:0];
          if (wr_en && (wr_copy <= k[COPY_W-1:0])) begin
            key_lane_copy[k*COPY_W+:COPY_W] = k[COPY_W-1:0] + 1'b1;
            hpw_lane_copy[k*COPY_W+:COPY_W] = k[COPY_W-1:0] + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        key_lane_copy_reg <= key_lane_copy;
        hpw_lane_copy_reg <= hpw_lane_copy;
      end

      // Memory copies
      for (copy = 0; copy < NUM_COPY; copy = copy + 1) begin : gen_copy
        reg                     key_rd;
        reg                     hpw_rd;
        // Slot indices are sized for the large build
        /* verilator lint_off UNUSEDSIGNAL */
        reg     [`ORB_SA_W-1:0] key_rd_addr;
        reg     [`ORB_SA_W-1:0] hpw_rd_addr;
        /* verilator lint_on UNUSEDSIGNAL */
        wire                    copy_wr;
        integer                 m;

        always @(*) begin
          key_rd = 1'b0;
          key_rd_addr = {`ORB_SA_W{1'b0}};
          hpw_rd = 1'b0;
          hpw_rd_addr = {`ORB_SA_W{1'b0}};
          for (m = 0; m < MAX_SOF; m = m + 1) begin
            if (key_rd_en_dir[dir*MAX_SOF+m] && (key_lane_copy[m*COPY_W+:COPY_W] == copy)) begin
              key_rd = 1'b1;
              key_rd_addr = key_rd_addr_dir[dir*LANE_SA_W+m*`ORB_SA_W+:`ORB_SA_W];
            end
            if (hpw_rd_en_dir[dir*MAX_SOF+m] && (hpw_lane_copy[m*COPY_W+:COPY_W] == copy)) begin
              hpw_rd = 1'b1;
              hpw_rd_addr = hpw_rd_addr_dir[dir*LANE_SA_W+m*`ORB_SA_W+:`ORB_SA_W];
            end
          end
        end

        assign copy_wr = wr_en && (wr_copy == copy);

        orb_ram_sp #(
            .DEPTH(NUM_SLOTS),
            .WIDTH(`ORB_KEY_W)
        ) u_key_ram (
            .clk  (clk),
            .en   (copy_wr || key_rd),
            .we   (copy_wr),
            .addr (copy_wr ? wr_addr[SLOT_W-1:0] : key_rd_addr[SLOT_W-1:0]),
            .wdata(wr_key),
            .rdata(key_copy_data[copy*`ORB_KEY_W+:`ORB_KEY_W])
        );

        orb_ram_sp #(
            .DEPTH(NUM_SLOTS),
            .WIDTH(`ORB_HPW_W)
        ) u_hpw_ram (
            .clk  (clk),
            .en   (copy_wr || hpw_rd),
            .we   (copy_wr),
            .addr (copy_wr ? wr_addr[SLOT_W-1:0] : hpw_rd_addr[SLOT_W-1:0]),
            .wdata(wr_hpw),
            .rdata(hpw_copy_data[copy*`ORB_HPW_W+:`ORB_HPW_W])
        );
      end

      // Return each lane from the copy it read
      for (lane = 0; lane < MAX_SOF; lane = lane + 1) begin : gen_lane
        assign key_rd_data_dir[(dir*MAX_SOF+lane)*`ORB_KEY_W+:`ORB_KEY_W] =
            key_copy_data[key_lane_copy_reg[lane*COPY_W+:COPY_W]*`ORB_KEY_W+:`ORB_KEY_W];
        assign hpw_rd_data_dir[(dir*MAX_SOF+lane)*`ORB_HPW_W+:`ORB_HPW_W] =
            hpw_copy_data[hpw_lane_copy_reg[lane*COPY_W+:COPY_W]*`ORB_HPW_W+:`ORB_HPW_W];
      end

      // Receive SC drain, all four slots of the SC idle
      if (dir == 1) begin : gen_rxsc
        for (slot = 0; slot < NUM_RXSC; slot = slot + 1) begin : gen_sc
          assign rxsc_idle[slot] = &slot_idle[4*slot+:4];
        end
      end
    end
  endgenerate

  // Unpack both directions
  assign etx_key_rd_data = key_rd_data_dir[0+:MAX_SOF*`ORB_KEY_W];
  assign irx_key_rd_data = key_rd_data_dir[MAX_SOF*`ORB_KEY_W+:MAX_SOF*`ORB_KEY_W];
  assign etx_hpw_rd_data = hpw_rd_data_dir[0+:MAX_SOF*`ORB_HPW_W];
  assign irx_hpw_rd_data = hpw_rd_data_dir[MAX_SOF*`ORB_HPW_W+:MAX_SOF*`ORB_HPW_W];
  assign etx_tok_valid = tok_valid_dir[0];
  assign irx_tok_valid = tok_valid_dir[1];
  assign etx_tok = tok_dir[0+:`ORB_TOK_W];
  assign irx_tok = tok_dir[`ORB_TOK_W+:`ORB_TOK_W];
  assign etx_inst_ready = inst_ready_dir[0];
  assign irx_inst_ready = inst_ready_dir[1];
  assign etx_inst_pending = inst_pending_dir[0+:NUM_CHAN];
  assign irx_inst_pending = inst_pending_dir[NUM_CHAN+:NUM_CHAN];
  assign etx_inst_done = |inst_done_chan_dir[0+:NUM_CHAN];
  assign irx_inst_done = |inst_done_chan_dir[NUM_CHAN+:NUM_CHAN];

  // Answer each channel's receive SC drain query
  generate
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : gen_query
      assign q_sc_idle[chan] = rxsc_idle[q_sc[chan*`ORB_SC_W+:$clog2(NUM_RXSC)]];
    end
  endgenerate

endmodule
