// Transmit SA checker

module orb_tx_sa_checker #(
    parameter int MAX_SOF  = 2,
    parameter int NUM_SECY = 64
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  adv,
    input logic [   MAX_SOF-1:0] alloc,
    input logic [   MAX_SOF-1:0] xpn,
    input logic [ MAX_SOF*9-1:0] sa,
    input logic [MAX_SOF*64-1:0] pn,
    input logic [   MAX_SOF-1:0] sel_valid,
    input logic                  tok_setpn,
    input logic [           8:0] tok_sa,
    input logic [           8:0] rd_addr,
    input logic                  rd_exhausted,
    input logic [          63:0] rd_next_pn,
    input logic [           1:0] chan,
    input logic [   MAX_SOF-1:0] fw_alloc,
    input logic [ MAX_SOF*9-1:0] fw_sa
);

  localparam int NUM_SA = 4 * NUM_SECY;

  // Last PN given out per SA since its last install
  logic [       63:0] last_pn[NUM_SA];
  logic               seen   [NUM_SA];
  logic [MAX_SOF-1:0] pn_ok;
  logic               rd_seen_reg;
  logic [       63:0] rd_last_reg;
  logic [        1:0] fw_chan_reg;
  logic [MAX_SOF-1:0] fw_hit;

  // A write of the beat ahead reaches only an SA of the same channel
  always_comb begin
    for (int s = 0; s < MAX_SOF; s++) begin
      fw_hit[s] = 1'b0;
      for (int p = 0; p < MAX_SOF; p++) if (fw_alloc[p] && fw_sa[9*p+:9] == sa[9*s+:9]) fw_hit[s] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) fw_chan_reg <= chan;
  end

  always_comb begin
    for (int s = 0; s < MAX_SOF; s++) begin
      pn_ok[s] = !seen[sa[9*s+:9]] || (tok_setpn && tok_sa == sa[9*s+:9]) ||
          pn[64*s+:64] > last_pn[sa[9*s+:9]];
      for (int p = 0; p < s; p++) begin
        if (alloc[p] && sa[9*p+:9] == sa[9*s+:9] && pn[64*s+:64] <= pn[64*p+:64]) pn_ok[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_seen_reg <= seen[rd_addr];
    rd_last_reg <= last_pn[rd_addr];
    if (rst) begin
      for (int k = 0; k < NUM_SA; k++) seen[k] <= 1'b0;
    end else if (adv) begin
      if (tok_setpn) seen[tok_sa] <= 1'b0;
      for (int s = 0; s < MAX_SOF; s++) begin
        if (alloc[s]) begin
          seen[sa[9*s+:9]] <= 1'b1;
          last_pn[sa[9*s+:9]] <= pn[64*s+:64];
        end
      end
    end
  end

  for (genvar s = 0; s < MAX_SOF; s++) begin : g_slot
    a_pn_increasing :
    assert property (@(posedge clk) disable iff (rst) (adv && alloc[s]) |-> pn_ok[s])
    else $error("SA %0d allocated PN %h out of order", sa[9*s+:9], pn[64*s+:64]);

    a_pn_in_range :
    assert property (@(posedge clk) disable iff (rst) (adv && alloc[s] && !xpn[s]) |->
        pn[64*s+32+:32] == 32'd0)
    else $error("SA %0d allocated a PN past 2^32-1", sa[9*s+:9]);

    a_forward_same_channel :
    assert property (@(posedge clk) disable iff (rst) (adv && alloc[s] && fw_hit[s]) |->
        fw_chan_reg == chan)
    else $error("SA %0d takes the state written by a beat of channel %0d into channel %0d",
                sa[9*s+:9], fw_chan_reg, chan);

    a_sel_only_on_advance :
    assert property (@(posedge clk) disable iff (rst) sel_valid[s] |-> (adv && alloc[s]))
    else $error("selection without an allocation");
  end

  // An exhausted SA reads the last PN that it used
  a_exhausted_read :
  assert property (@(posedge clk) disable iff (rst) rd_exhausted |->
      (rd_seen_reg && rd_next_pn == rd_last_reg))
  else $error("exhausted SA reads nextPN %h, last PN used %h", rd_next_pn, rd_last_reg);

endmodule

bind orb_tx_sa orb_tx_sa_checker #(
    .MAX_SOF (MAX_SOF),
    .NUM_SECY(NUM_SECY)
) u_tx_sa_checker (
    .clk         (clk),
    .rst         (rst),
    .adv         (adv),
    .alloc       (alloc),
    .xpn         (xpn_slot),
    .sa          (al_sa),
    .pn          (pn_use),
    .sel_valid   (sel_valid),
    .tok_setpn   (adv && al_tok_setpn),
    .tok_sa      (al_tok_sa),
    .rd_addr     (sa_rd_addr),
    .rd_exhausted(sa_rd_exhausted),
    .rd_next_pn  (sa_rd_next_pn),
    .chan        (al_chan_reg),
    .fw_alloc    (fw_alloc_reg),
    .fw_sa       (fw_sa_reg)
);
