// Register address decode and read multiplexer

`include "orb_macsec_defs.vh"

module orb_regs_decode #(
    parameter integer NUM_SEG   = 8,
    parameter integer MAX_SOF   = 2,
    parameter integer NUM_SECY  = 64,
    parameter integer NUM_RXSC  = 128,
    parameter integer NUM_RULE  = 64,
    parameter integer CUT_W     = 32,
    parameter integer MAP_WORDS = 8,
    parameter integer NUM_CHAN  = 1
) (
    input  wire                    chan_en,
    // Write decode
    input  wire [            15:0] wr_addr,
    // Only the commit and install command fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            31:0] wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             3:0] wr_strb,
    input  wire                    stage_wr_hit,
    output reg                     wr_error,
    output reg                     wr_is_commit,
    output reg                     wr_is_rxsc,
    output reg                     wr_is_etx_cmd,
    output reg                     wr_is_irx_cmd,
    // Read multiplexer
    input  wire [            15:0] rd_addr,
    input  wire                    stage_rd_hit,
    input  wire [            31:0] stage_rd_data,
    input  wire                    init_busy,
    input  wire [             3:0] irq_status,
    input  wire [            31:0] irq_enable,
    input  wire [            31:0] thr32,
    input  wire [            31:0] thr64_lo,
    input  wire [            31:0] thr64_hi,
    input  wire [       CUT_W-1:0] cut_count,
    input  wire [             3:0] etx_pending,
    input  wire [             3:0] irx_pending,
    input  wire [            31:0] sa_sel,
    input  wire [            63:0] snap_next_pn,
    input  wire [            63:0] snap_lowest_pn,
    input  wire [            31:0] stat_sel,
    input  wire [            31:0] stat_hi,
    input  wire [32*MAP_WORDS-1:0] thr_map,
    input  wire [32*MAP_WORDS-1:0] exh_map,
    output reg  [            31:0] rd_value,
    output reg                     rd_mapped,
    output reg                     rd_is_sa_state,
    output reg                     rd_is_stat_lo,
    output reg                     rd_is_cut
);

  // Fields that the shared definitions do not name yet
  localparam integer BUILD_NUM_SEG_LSB = 0;
  localparam integer BUILD_MAX_SOF_LSB = 4;
  localparam integer BUILD_NUM_SECY_LSB = 8;
  localparam integer BUILD_NUM_RXSC_LSB = 16;
  localparam integer BUILD_NUM_RULE_LSB = 24;

  localparam integer NUM_TXSA = 4 * NUM_SECY;
  localparam integer NUM_RXSA = 4 * NUM_RXSC;
  localparam [9:0] LIMIT_RULE = NUM_RULE[9:0];
  localparam [9:0] LIMIT_SECY = NUM_SECY[9:0];
  localparam [9:0] LIMIT_RXSC = NUM_RXSC[9:0];
  localparam [9:0] LIMIT_TXSA = NUM_TXSA[9:0];
  localparam [9:0] LIMIT_RXSA = NUM_RXSA[9:0];
  localparam [9:0] LIMIT_CHAN = NUM_CHAN[9:0];
  localparam [3:0] CHAN_COUNT = NUM_CHAN[3:0];

  // Register addresses
  localparam [15:0] A_ID = `ORB_REG_ID;
  localparam [15:0] A_BUILD = `ORB_REG_BUILD;
  localparam [15:0] A_STATUS = `ORB_REG_STATUS;
  localparam [15:0] A_CHAN = `ORB_REG_CHAN;
  localparam [15:0] A_IRQ_STATUS = `ORB_REG_IRQ_STATUS;
  localparam [15:0] A_IRQ_ENABLE = `ORB_REG_IRQ_ENABLE;
  localparam [15:0] A_IRQ_CAUSE = `ORB_REG_IRQ_CAUSE;
  localparam [15:0] A_THR32 = `ORB_REG_TX_PN_THR32;
  localparam [15:0] A_THR64_LO = `ORB_REG_TX_PN_THR64_LO;
  localparam [15:0] A_THR64_HI = `ORB_REG_TX_PN_THR64_HI;
  localparam [15:0] A_CUT_FRAMES = `ORB_REG_ETX_CUT_FRAMES;
  localparam [15:0] A_THR_MAP = `ORB_REG_TX_PN_THR_MAP;
  localparam [15:0] A_EXH_MAP = `ORB_REG_TX_PN_EXH_MAP;
  localparam [15:0] A_COMMIT = `ORB_REG_COMMIT;
  localparam [15:0] A_ETX_INST = `ORB_REG_ETX_INSTALL_BASE;
  localparam [15:0] A_IRX_INST = `ORB_REG_IRX_INSTALL_BASE;
  localparam [15:0] A_SA_SEL = `ORB_REG_SA_SEL;
  localparam [15:0] A_SA_STATE = `ORB_REG_SA_STATE;
  localparam [15:0] A_SA_NEXTPN_LO = `ORB_REG_SA_NEXTPN_LO;
  localparam [15:0] A_SA_NEXTPN_HI = `ORB_REG_SA_NEXTPN_HI;
  localparam [15:0] A_SA_LOWPN_LO = `ORB_REG_SA_LOWPN_LO;
  localparam [15:0] A_SA_LOWPN_HI = `ORB_REG_SA_LOWPN_HI;
  localparam [15:0] A_STAT_SEL = `ORB_REG_STAT_SEL;
  localparam [15:0] A_STAT_LO = `ORB_REG_STAT_LO;
  localparam [15:0] A_STAT_HI = `ORB_REG_STAT_HI;

  // Offsets inside an install block
  localparam [15:0] I_CMD = {10'd0, `ORB_INST_CMD};
  localparam [15:0] I_STATUS = {10'd0, `ORB_INST_STATUS};

  localparam [31:0] BUILD_VALUE = (NUM_SEG << BUILD_NUM_SEG_LSB) |
      (MAX_SOF << BUILD_MAX_SOF_LSB) | (NUM_SECY << BUILD_NUM_SECY_LSB) |
      (NUM_RXSC << BUILD_NUM_RXSC_LSB) | (NUM_RULE << BUILD_NUM_RULE_LSB);

  reg wr_mapped;
  reg commit_index_ok;
  reg cmd_slot_ok;

  // Decode the write
  always @(*) begin
    wr_mapped = 1'b1;
    wr_is_commit = 1'b0;
    wr_is_etx_cmd = 1'b0;
    wr_is_irx_cmd = 1'b0;
    case (wr_addr)
      A_ID, A_BUILD, A_STATUS, A_CHAN, A_IRQ_STATUS, A_IRQ_ENABLE, A_IRQ_CAUSE: ;
      A_THR32, A_THR64_LO, A_THR64_HI, A_CUT_FRAMES: ;
      A_SA_SEL, A_SA_STATE, A_SA_NEXTPN_LO, A_SA_NEXTPN_HI, A_SA_LOWPN_LO, A_SA_LOWPN_HI: ;
      A_STAT_SEL, A_STAT_LO, A_STAT_HI: ;
      A_COMMIT: wr_is_commit = 1'b1;
      default: begin
        if (wr_addr >= A_THR_MAP && wr_addr < A_THR_MAP + 16'd32) begin
          wr_mapped = 1'b1;
        end else if (wr_addr >= A_EXH_MAP && wr_addr < A_EXH_MAP + 16'd32) begin
          wr_mapped = 1'b1;
        end else if (stage_wr_hit) begin
          wr_mapped = 1'b1;
        end else if (wr_addr[15:6] == A_ETX_INST[15:6]) begin
          wr_mapped = (wr_addr[5:0] <= I_STATUS[5:0]);
          wr_is_etx_cmd = (wr_addr[5:0] == I_CMD[5:0]);
        end else if (wr_addr[15:6] == A_IRX_INST[15:6]) begin
          wr_mapped = (wr_addr[5:0] <= I_STATUS[5:0]);
          wr_is_irx_cmd = (wr_addr[5:0] == I_CMD[5:0]);
        end else begin
          wr_mapped = 1'b0;
        end
      end
    endcase
  end

  // Check commit and install indices
  always @(*) begin
    case (wr_data[`ORB_COMMIT_OP])
      `ORB_TOK_RULE: commit_index_ok = {1'b0, wr_data[`ORB_COMMIT_INDEX]} < LIMIT_RULE;
      `ORB_TOK_SECY, `ORB_TOK_TXSC_AN:
      commit_index_ok = {1'b0, wr_data[`ORB_COMMIT_INDEX]} < LIMIT_SECY;
      `ORB_TOK_LOWPN: commit_index_ok = {1'b0, wr_data[`ORB_COMMIT_INDEX]} < LIMIT_RXSA;
      `ORB_TOK_RXSC: commit_index_ok = {1'b0, wr_data[`ORB_COMMIT_INDEX]} < LIMIT_RXSC;
      // A port commit names its channel in the channelized mode
      `ORB_TOK_PORT:
      commit_index_ok = !chan_en || ({1'b0, wr_data[`ORB_COMMIT_INDEX]} < LIMIT_CHAN);
      default: commit_index_ok = 1'b0;
    endcase
    if (wr_is_etx_cmd) begin
      cmd_slot_ok = {1'b0, wr_data[`ORB_INST_CMD_SLOT]} < LIMIT_TXSA;
    end else begin
      cmd_slot_ok = {1'b0, wr_data[`ORB_INST_CMD_SLOT]} < LIMIT_RXSA;
    end
    wr_error = !wr_mapped ||
        ((wr_is_commit || wr_is_etx_cmd || wr_is_irx_cmd) && (wr_strb != 4'hF)) ||
        (wr_is_commit && !commit_index_ok) ||
        ((wr_is_etx_cmd || wr_is_irx_cmd) && !cmd_slot_ok);
    wr_is_rxsc = wr_is_commit && !wr_error && (wr_data[`ORB_COMMIT_OP] == `ORB_TOK_RXSC);
  end

  // Read multiplexer
  always @(*) begin : read_mux
    integer index;
    index = 0;
    rd_value = 32'd0;
    rd_mapped = 1'b1;
    rd_is_sa_state = 1'b0;
    rd_is_stat_lo = 1'b0;
    rd_is_cut = 1'b0;
    case (rd_addr)
      A_ID: rd_value = `ORB_ID_VALUE;
      A_BUILD: rd_value = BUILD_VALUE;
      A_STATUS: rd_value = {31'd0, !init_busy};
      A_CHAN: begin
        rd_value[`ORB_CHAN_NUM]  = CHAN_COUNT;
        rd_value[`ORB_CHAN_MODE] = chan_en;
      end
      A_IRQ_STATUS: rd_value = {28'd0, irq_status};
      A_IRQ_ENABLE: rd_value = irq_enable;
      A_IRQ_CAUSE: rd_value = {28'd0, irq_status & irq_enable[3:0]};
      A_THR32: rd_value = thr32;
      A_THR64_LO: rd_value = thr64_lo;
      A_THR64_HI: rd_value = thr64_hi;
      A_CUT_FRAMES: begin
        rd_value  = {{(32 - CUT_W) {1'b0}}, cut_count};
        rd_is_cut = 1'b1;
      end
      A_COMMIT: rd_value = 32'd0;
      A_ETX_INST + I_STATUS: begin
        if (chan_en) rd_value[`ORB_INST_STATUS_PENDING] = etx_pending;
        rd_value[`ORB_INST_STATUS_BUSY] = |etx_pending;
      end
      A_IRX_INST + I_STATUS: begin
        if (chan_en) rd_value[`ORB_INST_STATUS_PENDING] = irx_pending;
        rd_value[`ORB_INST_STATUS_BUSY] = |irx_pending;
      end
      A_ETX_INST + I_CMD, A_IRX_INST + I_CMD: rd_value = 32'd0;
      A_SA_SEL: rd_value = sa_sel;
      A_SA_STATE: rd_is_sa_state = 1'b1;
      A_SA_NEXTPN_LO: rd_value = snap_next_pn[31:0];
      A_SA_NEXTPN_HI: rd_value = snap_next_pn[63:32];
      A_SA_LOWPN_LO: rd_value = snap_lowest_pn[31:0];
      A_SA_LOWPN_HI: rd_value = snap_lowest_pn[63:32];
      A_STAT_SEL: rd_value = stat_sel;
      A_STAT_LO: rd_is_stat_lo = 1'b1;
      A_STAT_HI: rd_value = stat_hi;
      default: begin
        rd_mapped = 1'b0;
        for (index = 0; index < MAP_WORDS; index = index + 1) begin
          if (rd_addr == A_THR_MAP + {index[13:0], 2'b00}) begin
            rd_value  = thr_map[32*index+:32];
            rd_mapped = 1'b1;
          end
          if (rd_addr == A_EXH_MAP + {index[13:0], 2'b00}) begin
            rd_value  = exh_map[32*index+:32];
            rd_mapped = 1'b1;
          end
        end
        if (stage_rd_hit) begin
          rd_value  = stage_rd_data;
          rd_mapped = 1'b1;
        end
      end
    endcase
  end

endmodule
