// Ingress parser rules

`include "orb_macsec_defs.vh"

module orb_irx_parser_checker #(
    parameter int NUM_SEG = 8,
    parameter int MAX_SOF = 2
) (
    input logic clk,
    input logic rst,
    input logic adv,
    input logic chan_en,
    input logic p_valid,
    input logic [`ORB_CHAN_W-1:0] p_chan,
    input logic [NUM_SEG-1:0] p_sop,
    input logic [NUM_SEG-1:0] p_eop,
    input logic [NUM_SEG-1:0] p_dlast,
    input logic p_next_valid,
    input logic p_next_dlast,
    input logic p_next_end,
    input logic [`ORB_DESC_W*MAX_SOF-1:0] p_desc,
    input logic [287:0] p_tok,
    input logic tok_ack_valid,
    input logic [MAX_SOF-1:0] sel_valid,
    input logic [`ORB_SA_W*MAX_SOF-1:0] sel_sa
);

  localparam int NUM_CTX = 1 << `ORB_CHAN_W;

  // Frame state per channel
  logic [NUM_CTX-1:0] open_reg;
  logic [NUM_CTX-1:0] need_reg;
  logic [NUM_CTX-1:0] seen_reg;
  logic open_after;
  logic need_after;
  logic seen_after;
  logic order_ok;
  logic dlast_ok;
  logic desc_ok;
  logic sel_ok;
  logic part_ok;
  int starts;

  // Walk the frames of the beat with the descriptor of each start
  always_comb begin
    logic open;
    logic need;
    logic seen;
    logic [`ORB_DESC_W-1:0] desc;
    open = open_reg[p_chan];
    need = need_reg[p_chan];
    seen = seen_reg[p_chan];
    order_ok = 1'b1;
    dlast_ok = 1'b1;
    starts = 0;
    for (int k = 0; k < NUM_SEG; k++) begin
      if (p_sop[k]) begin
        if (open) order_ok = 1'b0;
        desc = p_desc[`ORB_DESC_W*(starts%MAX_SOF)+:`ORB_DESC_W];
        open = 1'b1;
        seen = 1'b0;
        need = desc[`ORB_D_OUTCOME] ==
        `ORB_IRX_PENDING
        || desc[`ORB_D_OUTCOME] == `ORB_IRX_UNUSED_SA;
        starts++;
      end
      if (p_dlast[k]) begin
        if (!open || seen) dlast_ok = 1'b0;
        seen = 1'b1;
      end
      if (p_eop[k]) begin
        if (!open) order_ok = 1'b0;
        if (seen != need) dlast_ok = 1'b0;
        open = 1'b0;
      end
    end
    // A kept tail in the segment after the beat is the dlast of the frame
    // left open when that frame is finished with the beat, and is repeated
    // in the next beat otherwise
    if (p_next_dlast && p_next_end) begin
      if (!open || seen) dlast_ok = 1'b0;
      seen = 1'b1;
    end
    open_after = open;
    need_after = need;
    seen_after = seen;

    // One descriptor per start, and empty slots beyond the starts
    desc_ok = 1'b1;
    sel_ok = 1'b1;
    part_ok = 1'b1;
    for (int s = 0; s < MAX_SOF; s++) begin
      desc = p_desc[`ORB_DESC_W*s+:`ORB_DESC_W];
      if (s >= starts && desc != '0) desc_ok = 1'b0;
      if (desc[`ORB_D_GCM_EN] && desc[`ORB_D_OUTCOME] != `ORB_IRX_PENDING) desc_ok = 1'b0;
      if (sel_valid[s] && !(s < starts && desc[`ORB_D_GCM_EN])) sel_ok = 1'b0;

      // Every index of a start lies in its channel's part
      if (chan_en && s < starts) begin
        if (desc[`ORB_D_SECY] >> `ORB_PART_SECY_W != p_chan) part_ok = 1'b0;
        if ((desc[`ORB_D_OUTCOME] == `ORB_IRX_PENDING ||
             desc[`ORB_D_OUTCOME] == `ORB_IRX_NOT_USING_SA ||
             desc[`ORB_D_OUTCOME] == `ORB_IRX_UNUSED_SA) &&
            (desc[`ORB_D_SC] >> `ORB_PART_SC_W != p_chan ||
             desc[`ORB_D_SA] >> (`ORB_PART_SC_W + 2) != p_chan))
          part_ok = 1'b0;
      end
      if (chan_en && sel_valid[s] && sel_sa[`ORB_SA_W*s+:`ORB_SA_W] >> (`ORB_PART_SC_W + 2) != p_chan)
        part_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg <= '0;
      need_reg <= '0;
      seen_reg <= '0;
    end else if (adv && p_valid) begin
      open_reg[p_chan] <= open_after;
      need_reg[p_chan] <= need_after;
      seen_reg[p_chan] <= seen_after;
    end
  end

  a_limits :
  assert property (@(posedge clk) disable iff (rst) p_valid |-> $countones(
      p_sop
  ) <= MAX_SOF && $countones(
      p_eop
  ) <= MAX_SOF && $countones(
      p_dlast
  ) + int'(p_next_dlast && p_next_end) <= MAX_SOF)
  else $error("%m: beat over the start, end or dlast limit");

  a_next_end :
  assert property (@(posedge clk) disable iff (rst) p_valid && p_next_end |-> p_next_valid)
  else $error("%m: frame finished with the beat without a frame open at its end");

  a_order :
  assert property (@(posedge clk) disable iff (rst) adv && p_valid |-> order_ok)
  else $error("%m: frame order broken at the parser output");

  a_dlast :
  assert property (@(posedge clk) disable iff (rst) adv && p_valid |-> dlast_ok)
  else $error("%m: dlast missing, repeated or on a frame that keeps its tail");

  a_desc :
  assert property (@(posedge clk) disable iff (rst) p_valid |-> desc_ok)
  else $error("%m: descriptor without a start or GCM_EN without PENDING");

  a_sel :
  assert property (@(posedge clk) disable iff (rst) sel_ok)
  else $error("%m: sel_valid without a GCM_EN start");

  a_part :
  assert property (@(posedge clk) disable iff (rst) p_valid |-> part_ok)
  else $error("%m: SecY, SC or SA outside the beat's channel part");

  a_base_chan :
  assert property (@(posedge clk) disable iff (rst) !chan_en && p_valid |-> p_chan == '0)
  else $error("%m: channel other than 0 in the base mode");

  a_ack :
  assert property (@(posedge clk) disable iff (rst) tok_ack_valid |-> p_tok[`ORB_T_VALID]
      && p_tok[`ORB_T_ACK])
  else $error("%m: acknowledgement without its token");

endmodule

bind orb_irx_parser orb_irx_parser_checker #(
    .NUM_SEG(NUM_SEG),
    .MAX_SOF(MAX_SOF)
) parser_checker (.*);
