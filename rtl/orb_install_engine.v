// Key install engine

`include "orb_macsec_defs.vh"

module orb_install_engine #(
    parameter integer MAX_SOF  = 2,
    parameter integer COPY_W   = 2,
    parameter integer NUM_CHAN = 1,
    // Lowest slot index bit that names the channel
    parameter integer CHAN_LSB = 6
) (
    input  wire                          clk,
    input  wire                          rst,
    // Unused with one channel
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                          chan_en,
    /* verilator lint_on UNUSEDSIGNAL */
    // Command
    input  wire                          inst_valid,
    output wire                          inst_ready,
    input  wire                          inst_op,
    input  wire [         `ORB_SA_W-1:0] inst_slot,
    input  wire                          inst_k256,
    input  wire [                 255:0] inst_key,
    input  wire [                  95:0] inst_salt,
    input  wire [                  31:0] inst_ssci,
    input  wire [                  63:0] inst_pn,
    output wire [          NUM_CHAN-1:0] inst_pending,
    output wire [          NUM_CHAN-1:0] inst_done,
    // Tokens
    output wire                          tok_valid,
    input  wire [          NUM_CHAN-1:0] tok_ready,
    output wire [        `ORB_TOK_W-1:0] tok,
    input  wire                          tok_ack_valid,
    input  wire                          tok_ack_src,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `ORB_CHAN_W-1:0] tok_ack_chan,
    /* verilator lint_on UNUSEDSIGNAL */
    // Slot drain, one query per channel
    output wire [NUM_CHAN*`ORB_SA_W-1:0] drain_slot,
    input  wire [          NUM_CHAN-1:0] drain_idle,
    // Memory writes
    output wire                          wr_en,
    output wire [            COPY_W-1:0] wr_copy,
    output wire [         `ORB_SA_W-1:0] wr_addr,
    output wire [        `ORB_KEY_W-1:0] wr_key,
    output wire [        `ORB_HPW_W-1:0] wr_hpw
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_INVAL = 3'd1;
  localparam [2:0] ST_ACK = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_WRITE = 3'd4;
  localparam [2:0] ST_VALID = 3'd5;
  localparam [2:0] ST_RELEASE = 3'd6;

  // The in-flight count of a slot trails sel_valid by three cycles (input
  // register, count, idle flag), so the count is trusted only this long
  // after the acknowledgement.
  localparam [2:0] SETTLE_CYCLES = 3'd4;

  localparam integer POWER_W = 3;
  localparam [COPY_W-1:0] LAST_COPY = MAX_SOF[COPY_W-1:0];
  localparam integer CHAN_IDX_W = (NUM_CHAN > 1) ? $clog2(NUM_CHAN) : 1;

  // Power steps: seven chained products in the base mode, and four steps of
  // two products each in the channelized mode
  localparam [POWER_W-1:0] LAST_CHAIN_STEP = 3'd7;
  localparam [POWER_W-1:0] LAST_TREE_STEP = 3'd4;

  wire                           chan_on;
  wire [         CHAN_IDX_W-1:0] inst_chan;
  wire [         CHAN_IDX_W-1:0] ack_chan;

  // Per-channel command state
  wire [         3*NUM_CHAN-1:0] state_all;
  wire [           NUM_CHAN-1:0] op_all;
  wire [           NUM_CHAN-1:0] k256_all;
  wire [ NUM_CHAN*`ORB_SA_W-1:0] slot_all;
  wire [       NUM_CHAN*256-1:0] key_all;
  wire [        NUM_CHAN*96-1:0] salt_all;
  wire [        NUM_CHAN*32-1:0] ssci_all;
  wire [        NUM_CHAN*64-1:0] pn_all;
  wire [NUM_CHAN*`ORB_HPW_W-1:0] hpw_all;
  wire [           NUM_CHAN-1:0] tok_want;
  wire [           NUM_CHAN-1:0] write_req;
  wire [           NUM_CHAN-1:0] calc_wait;
  wire [           NUM_CHAN-1:0] done_chan;
  // Observed only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           NUM_CHAN-1:0] powers_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Token arbiter
  reg                            tok_any;
  reg  [         CHAN_IDX_W-1:0] tok_pick;
  reg  [         `ORB_TOK_W-1:0] tok_word;
  wire                           tok_fire;

  // Write sequencer
  reg                            write_busy_reg;
  reg  [         CHAN_IDX_W-1:0] write_chan_reg;
  reg  [             COPY_W-1:0] copy_reg;
  reg                            write_any;
  reg  [         CHAN_IDX_W-1:0] write_pick;
  wire                           write_last;

  // H powers
  reg                            calc_busy_reg;
  reg  [         CHAN_IDX_W-1:0] calc_chan_reg;
  reg                            mul_start_reg;
  reg  [            POWER_W-1:0] power_reg;
  reg                            queue_any;
  reg  [         CHAN_IDX_W-1:0] queue_pick;
  wire                           capture;
  wire                           start_now;
  wire                           start_queued;
  wire                           aes_start;
  wire [         CHAN_IDX_W-1:0] aes_chan;
  wire                           aes_k256;
  wire [                  255:0] aes_key;
  wire                           aes_done;
  wire [                  127:0] aes_block;
  wire                           mul_done;
  wire [                  127:0] mul_product;
  wire                           pair_done;
  wire [                  127:0] pair_product;
  wire                           last_step;
  wire                           calc_finish;
  wire [         `ORB_HPW_W-1:0] calc_hpw;
  wire [            POWER_W-1:0] chain_index;
  reg  [                  127:0] mul_x;
  reg  [                  127:0] mul_y;
  // The second multiplier exists only with more than one channel
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [                  127:0] pair_x;
  reg  [                  127:0] pair_y;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [            POWER_W-1:0] mul_slice;
  reg  [            POWER_W-1:0] pair_slice;

  // Name the channel of a command and of an acknowledgement
  generate
    if (NUM_CHAN > 1) begin : gen_chan_index
      assign chan_on   = chan_en;
      assign inst_chan = chan_on ? inst_slot[CHAN_LSB+:CHAN_IDX_W] : {CHAN_IDX_W{1'b0}};
      assign ack_chan  = chan_on ? tok_ack_chan[CHAN_IDX_W-1:0] : {CHAN_IDX_W{1'b0}};
    end else begin : gen_one_chan
      assign chan_on   = 1'b0;
      assign inst_chan = 1'b0;
      assign ack_chan  = 1'b0;
    end
  endgenerate

  // Take a command into its channel when the channel has none
  assign capture = inst_valid && (state_all[3*inst_chan+:3] == ST_IDLE);

  // Start the key expansion at once when nothing waits for it, else in turn
  assign start_queued = !calc_busy_reg && queue_any;
  assign start_now = capture && (inst_op == `ORB_INST_INSTALL) && !calc_busy_reg && !queue_any;
  assign aes_start = start_now || start_queued;
  assign aes_chan = start_queued ? queue_pick : inst_chan;
  assign aes_k256 = start_queued ? k256_all[queue_pick] : inst_k256;
  assign aes_key = start_queued ? key_all[256*queue_pick+:256] : inst_key;

  genvar chan;
  generate
    for (chan = 0; chan < NUM_CHAN; chan = chan + 1) begin : gen_chan
      reg [2:0] state_reg;
      reg [2:0] settle_reg;
      reg op_reg;
      reg [`ORB_SA_W-1:0] slot_reg;
      reg k256_reg;
      reg [255:0] key_reg;
      reg [95:0] salt_reg;
      reg [31:0] ssci_reg;
      reg [63:0] pn_reg;
      reg calc_wait_reg;
      reg calc_done_reg;
      reg [`ORB_HPW_W-1:0] hpw_reg;

      wire take = capture && (inst_chan == chan);
      wire tok_here = tok_fire && (tok_pick == chan);
      wire ack_here = tok_ack_valid && (tok_ack_src == `ORB_TOK_SRC_KEYS) && (ack_chan == chan);
      wire calc_here = calc_busy_reg && (calc_chan_reg == chan);

      // Command and state
      always @(posedge clk) begin
        if (rst) begin
          state_reg  <= ST_IDLE;
          settle_reg <= 3'd0;
        end else begin
          case (state_reg)
            ST_IDLE: begin
              if (take) begin
                state_reg <= ST_INVAL;
              end
            end
            ST_INVAL: begin
              if (tok_here) begin
                state_reg <= (op_reg == `ORB_INST_DISABLE) ? ST_RELEASE : ST_ACK;
              end
            end
            ST_ACK: begin
              settle_reg <= SETTLE_CYCLES;
              if (ack_here) begin
                state_reg <= ST_DRAIN;
              end
            end
            ST_DRAIN: begin
              if (settle_reg != 3'd0) begin
                settle_reg <= settle_reg - 3'd1;
              end else if (write_req[chan] && !write_busy_reg && (write_pick == chan)) begin
                state_reg <= ST_WRITE;
              end
            end
            ST_WRITE: begin
              if (write_last) begin
                state_reg <= ST_VALID;
              end
            end
            ST_VALID: begin
              if (tok_here) begin
                state_reg <= ST_IDLE;
              end
            end
            ST_RELEASE: begin
              state_reg <= ST_IDLE;
            end
            default: begin
              state_reg <= ST_IDLE;
            end
          endcase
        end
      end

      // The slot may be written once it has drained and its powers are ready
      assign write_req[chan] = (state_reg == ST_DRAIN) && (settle_reg == 3'd0) && calc_done_reg && drain_idle[chan];

      // Copy the command so the staging registers are free at once
      always @(posedge clk) begin
        if (take) begin
          op_reg   <= inst_op;
          slot_reg <= inst_slot;
          k256_reg <= inst_k256;
          key_reg  <= inst_key;
          salt_reg <= inst_salt;
          ssci_reg <= inst_ssci;
          pn_reg   <= inst_pn;
        end
      end

      // Track the key expansion and powers of this channel
      always @(posedge clk) begin
        if (rst) begin
          calc_wait_reg <= 1'b0;
          calc_done_reg <= 1'b0;
        end else begin
          if (take && (inst_op == `ORB_INST_INSTALL)) begin
            calc_wait_reg <= !(start_now && aes_chan == chan);
            calc_done_reg <= 1'b0;
          end else if (start_queued && aes_chan == chan) begin
            calc_wait_reg <= 1'b0;
          end
          if (calc_here && calc_finish) begin
            calc_done_reg <= 1'b1;
          end
        end
      end

      // Store H and its powers as they are made
      always @(posedge clk) begin
        if (calc_here && aes_done) begin
          hpw_reg[127:0] <= aes_block;
        end
        if (calc_here && mul_done) begin
          hpw_reg[128*mul_slice+:128] <= mul_product;
        end
        if (calc_here && pair_done) begin
          hpw_reg[128*pair_slice+:128] <= pair_product;
        end
      end

      assign state_all[3*chan+:3] = state_reg;
      assign op_all[chan] = op_reg;
      assign k256_all[chan] = k256_reg;
      assign slot_all[`ORB_SA_W*chan+:`ORB_SA_W] = slot_reg;
      assign key_all[256*chan+:256] = key_reg;
      assign salt_all[96*chan+:96] = salt_reg;
      assign ssci_all[32*chan+:32] = ssci_reg;
      assign pn_all[64*chan+:64] = pn_reg;
      assign hpw_all[`ORB_HPW_W*chan+:`ORB_HPW_W] = hpw_reg;
      assign calc_wait[chan] = calc_wait_reg;
      assign powers_ready[chan] = calc_done_reg;
      assign tok_want[chan] = (state_reg == ST_INVAL) || (state_reg == ST_VALID);
      assign inst_pending[chan] = (state_reg != ST_IDLE);
      assign done_chan[chan] = ((state_reg == ST_VALID) && tok_here) || (state_reg == ST_RELEASE);
      assign drain_slot[`ORB_SA_W*chan+:`ORB_SA_W] = slot_reg;
    end
  endgenerate

  // Pick the lowest channel that waits, for tokens, writes and key expansion.
  // A token waits only while its own channel has no credit, so the tokens of
  // other channels pass it.
  always @(*) begin : pick
    integer index;
    tok_any = 1'b0;
    tok_pick = {CHAN_IDX_W{1'b0}};
    write_any = 1'b0;
    write_pick = {CHAN_IDX_W{1'b0}};
    queue_any = 1'b0;
    queue_pick = {CHAN_IDX_W{1'b0}};
    for (index = NUM_CHAN - 1; index >= 0; index = index - 1) begin
      if (tok_want[index] && tok_ready[index]) begin
        tok_any  = 1'b1;
        tok_pick = index[CHAN_IDX_W-1:0];
      end
      if (write_req[index]) begin
        write_any  = 1'b1;
        write_pick = index[CHAN_IDX_W-1:0];
      end
      if (calc_wait[index]) begin
        queue_any  = 1'b1;
        queue_pick = index[CHAN_IDX_W-1:0];
      end
    end
  end

  // Offer a token only with its channel's credit, so every offer is taken
  assign tok_fire = tok_any;

  // Tokens
  always @(*) begin
    tok_word = {`ORB_TOK_W{1'b0}};
    tok_word[`ORB_T_VALID] = 1'b1;
    tok_word[`ORB_T_SRC] = `ORB_TOK_SRC_KEYS;
    tok_word[`ORB_T_INDEX] = slot_all[`ORB_SA_W*tok_pick+:`ORB_SA_W];
    if (chan_on) tok_word[`ORB_T_CHAN] = {{(`ORB_CHAN_W - CHAN_IDX_W) {1'b0}}, tok_pick};
    if (state_all[3*tok_pick+:3] == ST_VALID) begin
      tok_word[`ORB_T_OP]   = `ORB_TOK_SA_VALID;
      tok_word[`ORB_T_DATA] = {{(`ORB_TOK_DATA_W - 64) {1'b0}}, pn_all[64*tok_pick+:64]};
    end else begin
      tok_word[`ORB_T_OP]  = `ORB_TOK_SA_INVAL;
      tok_word[`ORB_T_ACK] = (op_all[tok_pick] == `ORB_INST_INSTALL);
    end
  end

  assign tok_valid = tok_any;
  assign tok = tok_word;

  // The presented command is the only one that can be in its INVAL state
  assign inst_ready = tok_fire && (state_all[3*tok_pick+:3] == ST_INVAL);
  assign inst_done = done_chan;

  // Write every copy of one channel's slot, one copy per cycle
  assign write_last = (copy_reg == LAST_COPY);

  always @(posedge clk) begin
    if (rst) begin
      write_busy_reg <= 1'b0;
      write_chan_reg <= {CHAN_IDX_W{1'b0}};
      copy_reg       <= {COPY_W{1'b0}};
    end else if (!write_busy_reg) begin
      if (write_any) begin
        write_busy_reg <= 1'b1;
        write_chan_reg <= write_pick;
        copy_reg       <= {COPY_W{1'b0}};
      end
    end else begin
      copy_reg <= copy_reg + 1'b1;
      if (write_last) begin
        write_busy_reg <= 1'b0;
      end
    end
  end

  assign wr_en = write_busy_reg;
  assign wr_copy = copy_reg;
  assign wr_addr = slot_all[`ORB_SA_W*write_chan_reg+:`ORB_SA_W];
  assign wr_key = {
    k256_all[write_chan_reg],
    ssci_all[32*write_chan_reg+:32],
    salt_all[96*write_chan_reg+:96],
    key_all[256*write_chan_reg+:256]
  };
  assign wr_hpw = hpw_all[`ORB_HPW_W*write_chan_reg+:`ORB_HPW_W];

  // H = E(K, 0)
  orb_aes_iter u_aes (
      .clk      (clk),
      .rst      (rst),
      .start    (aes_start),
      .k256     (aes_k256),
      .key      (aes_key),
      .block_in (128'd0),
      .done     (aes_done),
      .block_out(aes_block)
  );

  // Select the factors of each step from the powers made so far
  assign chain_index = power_reg - 3'd1;
  assign calc_hpw = hpw_all[`ORB_HPW_W*calc_chan_reg+:`ORB_HPW_W];
  assign calc_finish = !aes_start && !aes_done && mul_done && last_step;
  assign last_step = chan_on ? (power_reg == LAST_TREE_STEP) : (power_reg == LAST_CHAIN_STEP);

  always @(*) begin
    if (!chan_on) begin
      mul_x = calc_hpw[128*chain_index+:128];
      mul_y = calc_hpw[127:0];
      mul_slice = power_reg;
    end else begin
      case (power_reg)
        3'd1: begin
          mul_x = calc_hpw[127:0];
          mul_y = calc_hpw[127:0];
          mul_slice = 3'd1;
        end
        3'd2: begin
          mul_x = calc_hpw[255:128];
          mul_y = calc_hpw[127:0];
          mul_slice = 3'd2;
        end
        3'd3: begin
          mul_x = calc_hpw[511:384];
          mul_y = calc_hpw[127:0];
          mul_slice = 3'd4;
        end
        default: begin
          mul_x = calc_hpw[511:384];
          mul_y = calc_hpw[383:256];
          mul_slice = 3'd6;
        end
      endcase
    end
    case (power_reg)
      3'd2: begin
        pair_x = calc_hpw[255:128];
        pair_y = calc_hpw[255:128];
        pair_slice = 3'd3;
      end
      3'd3: begin
        pair_x = calc_hpw[511:384];
        pair_y = calc_hpw[255:128];
        pair_slice = 3'd5;
      end
      default: begin
        pair_x = calc_hpw[511:384];
        pair_y = calc_hpw[511:384];
        pair_slice = 3'd7;
      end
    endcase
  end

  // H^2 to H^8, each the product of two powers already made
  orb_gf128_mul_serial u_mul (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start_reg),
      .x      (mul_x),
      .y      (mul_y),
      .done   (mul_done),
      .product(mul_product)
  );

  // The second multiplier works only in the channelized mode, from step 2
  generate
    if (NUM_CHAN > 1) begin : gen_pair
      orb_gf128_mul_serial u_pair (
          .clk    (clk),
          .rst    (rst),
          .start  (mul_start_reg && chan_on && (power_reg != 3'd1)),
          .x      (pair_x),
          .y      (pair_y),
          .done   (pair_done),
          .product(pair_product)
      );
    end else begin : gen_no_pair
      assign pair_done    = 1'b0;
      assign pair_product = 128'd0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      calc_busy_reg <= 1'b0;
      calc_chan_reg <= {CHAN_IDX_W{1'b0}};
      mul_start_reg <= 1'b0;
      power_reg     <= {POWER_W{1'b0}};
    end else begin
      mul_start_reg <= 1'b0;
      if (aes_start) begin
        calc_busy_reg <= 1'b1;
        calc_chan_reg <= aes_chan;
      end else if (aes_done) begin
        mul_start_reg <= 1'b1;
        power_reg     <= 3'd1;
      end else if (mul_done) begin
        power_reg <= power_reg + 3'd1;
        if (calc_finish) begin
          calc_busy_reg <= 1'b0;
        end else begin
          mul_start_reg <= 1'b1;
        end
      end
    end
  end

endmodule
