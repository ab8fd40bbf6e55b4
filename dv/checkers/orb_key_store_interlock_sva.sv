// Slot interlock assertions

`include "orb_macsec_defs.vh"

module orb_key_store_interlock_sva #(
    parameter int MAX_SOF      = 2,
    parameter int NUM_SECY     = 64,
    parameter int NUM_RXSC     = 128,
    parameter int NUM_CHAN     = 1,
    parameter int DRAIN_CYCLES = 12
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           chan_en,
    input logic [          2*MAX_SOF-1:0] sel_valid_dir,
    input logic [2*MAX_SOF*`ORB_SA_W-1:0] sel_sa_dir,
    input logic [          2*MAX_SOF-1:0] ret_valid_dir,
    input logic [2*MAX_SOF*`ORB_SA_W-1:0] ret_sa_dir,
    input logic [                    1:0] tok_valid_dir,
    input logic [           2*NUM_CHAN-1:0] tok_ready_dir,
    input logic [       2*`ORB_TOK_W-1:0] tok_dir,
    input logic [                    1:0] tok_ack_valid_dir,
    input logic [                    1:0] tok_ack_src_dir,
    input logic [      2*`ORB_CHAN_W-1:0] tok_ack_chan_dir,
    input logic [                    1:0] inst_valid_dir,
    input logic [                    1:0] inst_ready_dir,
    input logic [                    1:0] inst_op_dir,
    input logic [        2*`ORB_SA_W-1:0] inst_slot_dir,
    input logic [           2*NUM_CHAN-1:0] done_chan_dir,
    input logic [                    1:0] wr_en_dir,
    input logic [        2*`ORB_SA_W-1:0] wr_addr_dir,
    input logic [           2*NUM_CHAN-1:0] powers_ready_dir
);

  localparam int MAX_SLOTS = 512;

  // A held install may wait for the writes of the other channels
  localparam int WAIT_CYCLES = DRAIN_CYCLES + (NUM_CHAN - 1) * (MAX_SOF + 1);

  // Frames in flight per slot, counted from the ports
  int count[2][MAX_SLOTS];
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < 2; d++) for (int s = 0; s < MAX_SLOTS; s++) count[d][s] <= 0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < MAX_SOF; i++) begin
          if (sel_valid_dir[d*MAX_SOF+i])
            count[d][sel_sa_dir[(d*MAX_SOF+i)*`ORB_SA_W+:`ORB_SA_W]] =
                count[d][sel_sa_dir[(d*MAX_SOF+i)*`ORB_SA_W+:`ORB_SA_W]] + 1;
          if (ret_valid_dir[d*MAX_SOF+i])
            count[d][ret_sa_dir[(d*MAX_SOF+i)*`ORB_SA_W+:`ORB_SA_W]] =
                count[d][ret_sa_dir[(d*MAX_SOF+i)*`ORB_SA_W+:`ORB_SA_W]] - 1;
        end
      end
    end
  end

  for (genvar d = 0; d < 2; d++) begin : gen_dir
    localparam int PART = (d == 0 ? 4 * NUM_SECY : 4 * NUM_RXSC) / NUM_CHAN;

    wire [`ORB_TOK_W-1:0] tok = tok_dir[d*`ORB_TOK_W+:`ORB_TOK_W];
    wire [`ORB_SA_W-1:0] wr_addr = wr_addr_dir[d*`ORB_SA_W+:`ORB_SA_W];
    wire [`ORB_SA_W-1:0] inst_slot = inst_slot_dir[d*`ORB_SA_W+:`ORB_SA_W];
    wire ack_any = tok_ack_valid_dir[d] && tok_ack_src_dir[d] == `ORB_TOK_SRC_KEYS;
    wire [`ORB_CHAN_W-1:0] ack_chan = chan_en ? tok_ack_chan_dir[d*`ORB_CHAN_W+:`ORB_CHAN_W] : '0;
    wire [`ORB_CHAN_W-1:0] tok_chan = chan_en ? tok[`ORB_T_CHAN] : '0;
    wire take_any = inst_valid_dir[d] && inst_ready_dir[d];
    int take_chan;
    assign take_chan = chan_en ? int'(inst_slot) / PART : 0;

    a_write_drained :
    assert property (@(posedge clk) disable iff (rst) wr_en_dir[d] |-> count[d][wr_addr] == 0)
    else $error("%m: slot %0d written with %0d frames in flight", wr_addr, count[d][wr_addr]);

    for (genvar c = 0; c < NUM_CHAN; c++) begin : gen_chan
      wire take = take_any && take_chan == c;
      wire ack = ack_any && ack_chan == c;
      wire offer = tok_valid_dir[d] && tok[`ORB_T_OP] == `ORB_TOK_SA_VALID && tok_chan == c;
      wire port_busy = tok_valid_dir[d] && !offer;
      wire credit = tok_ready_dir[d*NUM_CHAN+c];

      logic install;
      logic acked;
      logic [`ORB_SA_W-1:0] slot;
      int since_ready;
      wire ready = install && acked && powers_ready_dir[d*NUM_CHAN+c] && count[d][slot] == 0;

      always_ff @(posedge clk) begin
        if (rst) begin
          install <= 1'b0;
          acked <= 1'b0;
          since_ready <= 0;
        end else begin
          if (take) begin
            install <= inst_op_dir[d] == `ORB_INST_INSTALL;
            acked <= 1'b0;
            slot <= inst_slot;
          end else begin
            if (ack) acked <= 1'b1;
            if (offer || done_chan_dir[d*NUM_CHAN+c]) install <= 1'b0;
          end
          since_ready <= (!ready || offer) ? 0 : since_ready + 1;
        end
      end

      a_install_response :
      assert property (@(posedge clk) disable iff (rst)
          ready && since_ready >= WAIT_CYCLES |-> offer || port_busy || !credit)
      else $error("%m: install of slot %0d held %0d cycles after its drain", slot, since_ready);

      a_install_done :
      assert property (@(posedge clk) disable iff (rst)
          offer && credit |-> done_chan_dir[d*NUM_CHAN+c])
      else $error("%m: valid token taken without the install completing");
    end
  end

endmodule

bind orb_key_store orb_key_store_interlock_sva #(
    .MAX_SOF (MAX_SOF),
    .NUM_SECY(NUM_SECY),
    .NUM_RXSC(NUM_RXSC),
    .NUM_CHAN(NUM_CHAN)
) u_key_store_interlock_sva (
    .clk              (clk),
    .rst              (rst),
    .chan_en          (chan_en),
    .sel_valid_dir    (sel_valid_dir),
    .sel_sa_dir       (sel_sa_dir),
    .ret_valid_dir    (ret_valid_dir),
    .ret_sa_dir       (ret_sa_dir),
    .tok_valid_dir    (tok_valid_dir),
    .tok_ready_dir    (tok_ready_dir),
    .tok_dir          (tok_dir),
    .tok_ack_valid_dir(tok_ack_valid_dir),
    .tok_ack_src_dir  (tok_ack_src_dir),
    .tok_ack_chan_dir (tok_ack_chan_dir),
    .inst_valid_dir   (inst_valid_dir),
    .inst_ready_dir   (inst_ready_dir),
    .inst_op_dir      (inst_op_dir),
    .inst_slot_dir    (inst_slot_dir),
    .done_chan_dir    (inst_done_chan_dir),
    .wr_en_dir        (wr_en_dir),
    .wr_addr_dir      (wr_addr_dir),
    .powers_ready_dir ({gen_dir[1].u_engine.powers_ready, gen_dir[0].u_engine.powers_ready})
);
