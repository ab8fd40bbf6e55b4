// Transmit PN allocation assertions

`include "orb_macsec_defs.vh"

module orb_tx_sa_pn_sva #(
    parameter int MAX_SOF  = 2,
    parameter int NUM_SECY = 64
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         adv,
    input logic [          MAX_SOF-1:0] alloc,
    input logic [MAX_SOF*`ORB_SA_W-1:0] al_sa,
    input logic [       MAX_SOF*64-1:0] pn_use,
    input logic [       MAX_SOF*73-1:0] al_pol_reg,
    input logic                         al_tok_setpn,
    input logic [        `ORB_SA_W-1:0] al_tok_sa,
    input logic [        `ORB_SA_W-1:0] sa_rd_addr,
    input logic [                 63:0] sa_rd_next_pn
);

  localparam int NUM_SA = 4 * NUM_SECY;

  // Last PN issued per SA since its install
  logic [63:0] last_pn[NUM_SA];
  logic [NUM_SA-1:0] have_last;
  logic [63:0] read_prev;

  always_ff @(posedge clk) begin
    if (rst) begin
      have_last <= '0;
    end else if (adv) begin
      // Clear on an install before the allocations of its own beat
      if (al_tok_setpn && al_tok_sa < NUM_SA) have_last[al_tok_sa] <= 1'b0;
      for (int s = 0; s < MAX_SOF; s++) begin
        if (alloc[s]) begin
          last_pn[al_sa[s*`ORB_SA_W+:`ORB_SA_W]]   <= pn_use[s*64+:64];
          have_last[al_sa[s*`ORB_SA_W+:`ORB_SA_W]] <= 1'b1;
        end
      end
    end
  end

  // Line reads and installs up with the read data, which trails the address
  // and the SA state by a cycle each
  logic [`ORB_SA_W-1:0] addr_d1;
  logic [`ORB_SA_W-1:0] addr_d2;
  logic [NUM_SA-1:0] install_d1;
  logic [NUM_SA-1:0] install_d2;
  logic [1:0] read_age;
  always_ff @(posedge clk) begin
    if (rst) begin
      read_age   <= 2'd0;
      install_d1 <= '0;
      install_d2 <= '0;
    end else begin
      if (read_age != 2'd3) read_age <= read_age + 2'd1;
      install_d1 <= '0;
      if (adv && al_tok_setpn && al_tok_sa < NUM_SA) install_d1[al_tok_sa] <= 1'b1;
      install_d2 <= install_d1;
    end
    read_prev <= sa_rd_next_pn;
    addr_d1   <= sa_rd_addr;
    addr_d2   <= addr_d1;
  end

  for (genvar s = 0; s < MAX_SOF; s++) begin : gen_lane
    wire [`ORB_SA_W-1:0] sa = al_sa[s*`ORB_SA_W+:`ORB_SA_W];
    wire [63:0] pn = pn_use[s*64+:64];
    wire xpn = al_pol_reg[s*73+8];
    // An install in the same beat restarts the SA ahead of this allocation
    wire fresh = al_tok_setpn && al_tok_sa == sa;

    a_pn_rises :
    assert property (@(posedge clk) disable iff (rst)
        adv && alloc[s] && have_last[sa] && !fresh |-> pn > last_pn[sa])
    else $error("%m: SA %0d issued PN %0h after %0h", sa, pn, last_pn[sa]);

    a_pn_in_range :
    assert property (@(posedge clk) disable iff (rst)
        adv && alloc[s] && !xpn |-> pn[63:32] == 32'd0)
    else $error("%m: SA %0d issued PN %0h past 2^32-1", sa, pn);

    if (s > 0) begin : gen_chain
      wire [`ORB_SA_W-1:0] sa_before = al_sa[(s-1)*`ORB_SA_W+:`ORB_SA_W];
      wire [63:0] pn_before = pn_use[(s-1)*64+:64];

      a_pn_rises_in_beat :
      assert property (@(posedge clk) disable iff (rst)
          adv && alloc[s] && alloc[s-1] && sa == sa_before |-> pn > pn_before)
      else $error("%m: two starts of SA %0d took PN %0h and %0h", sa, pn_before, pn);
    end
  end

  // nextPN as read never falls between two reads of one SA without an install
  a_next_pn_no_wrap :
  assert property (@(posedge clk) disable iff (rst)
      read_age == 2'd3 && addr_d1 == addr_d2 && addr_d1 < NUM_SA &&
      !install_d2[addr_d1] |-> sa_rd_next_pn >= read_prev)
  else $error("%m: nextPN of SA %0d read %0h after %0h", addr_d1, sa_rd_next_pn, read_prev);

endmodule

bind orb_tx_sa orb_tx_sa_pn_sva #(
    .MAX_SOF (MAX_SOF),
    .NUM_SECY(NUM_SECY)
) u_tx_sa_pn_sva (
    .clk          (clk),
    .rst          (rst),
    .adv          (adv),
    .alloc        (alloc),
    .al_sa        (al_sa),
    .pn_use       (pn_use),
    .al_pol_reg   (al_pol_reg),
    .al_tok_setpn (al_tok_setpn),
    .al_tok_sa    (al_tok_sa),
    .sa_rd_addr   (sa_rd_addr),
    .sa_rd_next_pn(sa_rd_next_pn)
);
