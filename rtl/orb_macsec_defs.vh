// Oribi-MACsec shared definitions

`ifndef ORB_MACSEC_DEFS_VH
`define ORB_MACSEC_DEFS_VH

// Segmented bus
`define ORB_SEG_W 128
`define ORB_SEG_BYTES 16
`define ORB_EMPTY_W 4

// Table sizes, large build
`define ORB_L_NUM_SEG 8
`define ORB_L_MAX_SOF 2
`define ORB_L_NUM_SECY 64
`define ORB_L_NUM_RXSC 128
`define ORB_L_NUM_RULE 64

// Table sizes, small build
`define ORB_S_NUM_SEG 2
`define ORB_S_MAX_SOF 1
`define ORB_S_NUM_SECY 16
`define ORB_S_NUM_RXSC 32
`define ORB_S_NUM_RULE 16

// Index widths sized for the large build, used by both
`define ORB_SECY_W 6
`define ORB_SC_W 7
`define ORB_SA_W 9
`define ORB_RULE_W 6

// Channels of the large build in channelized mode, and the index bits that
// name an entry within a channel's part of each table
`define ORB_L_NUM_CHAN 4
`define ORB_S_NUM_CHAN 1
`define ORB_CHAN_W 2
`define ORB_PART_SECY_W 4
`define ORB_PART_SC_W 5
`define ORB_PART_RULE_W 4

// Frame sizes in bytes
`define ORB_MIN_FRAME 14
`define ORB_MAX_FRAME 9216
`define ORB_OCTETS_W 14
`define ORB_ICV_BYTES 16
`define ORB_ETYPE_MACSEC 16'h88E5
`define ORB_ETYPE_EAPOL 16'h888E
`define ORB_ETYPE_CTAG 16'h8100
`define ORB_ETYPE_STAG 16'h88A8

// Cipher suite, bit 0 is a 256-bit key, bit 1 is XPN
`define ORB_SUITE_W 2
`define ORB_SUITE_AES128 2'd0
`define ORB_SUITE_AES256 2'd1
`define ORB_SUITE_XPN128 2'd2
`define ORB_SUITE_XPN256 2'd3

// Confidentiality offset code
`define ORB_OFS_0 2'd0
`define ORB_OFS_30 2'd1
`define ORB_OFS_50 2'd2

// validateFrames
`define ORB_VAL_DISABLED 2'd0
`define ORB_VAL_CHECK 2'd1
`define ORB_VAL_STRICT 2'd2

// Egress classifier action
`define ORB_ACT_PROTECT 2'd0
`define ORB_ACT_BYPASS 2'd1
`define ORB_ACT_DROP 2'd2

// Egress outcome codes
`define ORB_OUTCOME_W 4
`define ORB_ETX_PENDING 4'd0
`define ORB_ETX_PROTECTED 4'd1
`define ORB_ETX_ENCRYPTED 4'd2
`define ORB_ETX_UNTAGGED 4'd3
`define ORB_ETX_EAPOL 4'd4
`define ORB_ETX_DROP_RULE 4'd5
`define ORB_ETX_DROP_NOSA 4'd6
`define ORB_ETX_DROP_EXHAUSTED 4'd7

// Ingress outcome codes
`define ORB_IRX_PENDING 4'd0
`define ORB_IRX_OK 4'd1
`define ORB_IRX_DELAYED 4'd2
`define ORB_IRX_UNCHECKED 4'd3
`define ORB_IRX_LATE 4'd4
`define ORB_IRX_INVALID 4'd5
`define ORB_IRX_NOT_VALID 4'd6
`define ORB_IRX_NOT_USING_SA 4'd7
`define ORB_IRX_UNUSED_SA 4'd8
`define ORB_IRX_UNTAGGED 4'd9
`define ORB_IRX_NO_TAG 4'd10
`define ORB_IRX_BAD_TAG 4'd11
`define ORB_IRX_UNKNOWN_SCI 4'd12
`define ORB_IRX_NO_SCI 4'd13
`define ORB_IRX_EAPOL 4'd14
`define ORB_IRX_IN_ERR 4'd15

// Frame descriptor, one per frame start
`define ORB_D_OUTCOME 3:0
`define ORB_D_GCM_EN 4
// CONF holds the SecTAG's E bit and CHANGED its C bit
`define ORB_D_CONF 5
`define ORB_D_OFFSET 7:6
`define ORB_D_TAG_LONG 8
`define ORB_D_SUITE 10:9
`define ORB_D_ES 11
`define ORB_D_SCB 12
`define ORB_D_AN 14:13
`define ORB_D_SECY 20:15
`define ORB_D_SC 27:21
`define ORB_D_SA 36:28
`define ORB_D_SCI 100:37
`define ORB_D_PN 164:101
`define ORB_D_VALIDATE 166:165
`define ORB_D_REPLAY 167
`define ORB_D_WINDOW 199:168
`define ORB_D_SL 205:200
`define ORB_D_IN_ERR 206
`define ORB_D_EAPOL 207
`define ORB_D_CHANGED 208
`define ORB_D_DEF_SECY 214:209
`define ORB_DESC_W 215

// Key memory entry
`define ORB_K_KEY 255:0
`define ORB_K_SALT 351:256
`define ORB_K_SSCI 383:352
`define ORB_K_K256 384
`define ORB_KEY_W 385

// H-power memory entry, H^(i+1) at [128*i +: 128]
`define ORB_HPOW_N 8
`define ORB_HPW_W 1024

// Token operations
`define ORB_TOK_OP_W 4
`define ORB_TOK_NOP 4'd0
`define ORB_TOK_RULE 4'd1
`define ORB_TOK_SECY 4'd2
`define ORB_TOK_TXSC_AN 4'd3
`define ORB_TOK_SA_INVAL 4'd4
`define ORB_TOK_SA_VALID 4'd5
`define ORB_TOK_LOWPN 4'd6
`define ORB_TOK_RXSC 4'd7
`define ORB_TOK_RXSC_OFF 4'd8
`define ORB_TOK_PORT 4'd9

// Token source, echoed by the selection stage acknowledgement
`define ORB_TOK_SRC_REGS 1'b0
`define ORB_TOK_SRC_KEYS 1'b1

// Token fields
`define ORB_T_VALID 0
`define ORB_T_OP 4:1
`define ORB_T_ACK 5
`define ORB_T_SRC 6
`define ORB_T_INDEX 15:7
`define ORB_T_DATA 285:16
`define ORB_TOK_DATA_W 270
`define ORB_T_CHAN 287:286
`define ORB_TOK_W 288

// SecY policy, data of ORB_TOK_SECY
`define ORB_P_VALIDATE 1:0
`define ORB_P_REPLAY 2
`define ORB_P_PROTECT 3
`define ORB_P_INCLUDE_SCI 4
`define ORB_P_USE_ES 5
`define ORB_P_USE_SCB 6
`define ORB_P_CONF 7
`define ORB_P_OFFSET 9:8
`define ORB_P_SUITE 11:10
`define ORB_P_WINDOW 43:12
`define ORB_P_SCI 107:44
`define ORB_POLICY_W 108

// Classifier rule, data of ORB_TOK_RULE
`define ORB_R_VALID 0
`define ORB_R_ACTION 2:1
`define ORB_R_SECY 8:3
`define ORB_R_DA 56:9
`define ORB_R_DA_MASK 104:57
`define ORB_R_SA 152:105
`define ORB_R_SA_MASK 200:153
`define ORB_R_ETYPE 216:201
`define ORB_R_ETYPE_MASK 232:217
`define ORB_R_VID 244:233
`define ORB_R_VID_MASK 256:245
`define ORB_R_PCP 259:257
`define ORB_R_PCP_MASK 262:260
`define ORB_R_TAGGED 263
`define ORB_R_TAGGED_MASK 264
`define ORB_RULE_REC_W 265

// Receive SC, data of ORB_TOK_RXSC
`define ORB_C_VALID 0
`define ORB_C_SECY 6:1
`define ORB_C_SCI 70:7
`define ORB_RXSC_W 71

// Port settings, data of ORB_TOK_PORT
`define ORB_PT_ETX_ACTION 1:0
`define ORB_PT_ETX_SECY 7:2
`define ORB_PT_IRX_SECY 13:8
`define ORB_PT_IMPLICIT_SCI 77:14
`define ORB_PORT_W 78

// Statistics record
`define ORB_REC_OUTCOME 3:0
`define ORB_REC_SECY 9:4
`define ORB_REC_SC 16:10
`define ORB_REC_SA 25:17
`define ORB_REC_OCTETS 39:26
`define ORB_REC_W 40

// Counter kinds and indices
`define ORB_KIND_SECY 2'd0
`define ORB_KIND_SC 2'd1
`define ORB_KIND_SA 2'd2

`define ORB_CNT_OUT_PKTS_UNTAGGED 0
`define ORB_CNT_OUT_PKTS_TOO_LONG 1
`define ORB_CNT_OUT_PKTS_DROP_RULE 2
`define ORB_CNT_OUT_PKTS_SA_NOT_IN_USE 3
`define ORB_CNT_OUT_PKTS_PN_EXHAUSTED 4
`define ORB_ETX_SECY_CNT 5

`define ORB_CNT_OUT_PKTS_PROTECTED 0
`define ORB_CNT_OUT_PKTS_ENCRYPTED 1
`define ORB_CNT_OUT_OCTETS_PROTECTED 2
`define ORB_CNT_OUT_OCTETS_ENCRYPTED 3
`define ORB_ETX_SC_CNT 4

`define ORB_ETX_SA_CNT 2

`define ORB_CNT_IN_PKTS_UNTAGGED 0
`define ORB_CNT_IN_PKTS_NO_TAG 1
`define ORB_CNT_IN_PKTS_BAD_TAG 2
`define ORB_CNT_IN_PKTS_UNKNOWN_SCI 3
`define ORB_CNT_IN_PKTS_NO_SCI 4
`define ORB_CNT_IN_PKTS_OVERRUN 5
`define ORB_CNT_IN_OCTETS_VALIDATED 6
`define ORB_CNT_IN_OCTETS_DECRYPTED 7
`define ORB_CNT_IN_PKTS_IN_ERR 8
`define ORB_IRX_SECY_CNT 9

`define ORB_CNT_IN_PKTS_OK 0
`define ORB_CNT_IN_PKTS_UNCHECKED 1
`define ORB_CNT_IN_PKTS_DELAYED 2
`define ORB_CNT_IN_PKTS_LATE 3
`define ORB_CNT_IN_PKTS_INVALID 4
`define ORB_CNT_IN_PKTS_NOT_VALID 5
`define ORB_CNT_IN_PKTS_NOT_USING_SA 6
`define ORB_CNT_IN_PKTS_UNUSED_SA 7
`define ORB_IRX_SC_CNT 8

`define ORB_CNT_SA_IN_PKTS_OK 0
`define ORB_CNT_SA_IN_PKTS_INVALID 1
`define ORB_CNT_SA_IN_PKTS_NOT_VALID 2
`define ORB_CNT_SA_IN_PKTS_NOT_USING_SA 3
`define ORB_CNT_SA_IN_PKTS_UNUSED_SA 4
`define ORB_IRX_SA_CNT 5

// Install engine commands
`define ORB_INST_INSTALL 1'b0
`define ORB_INST_DISABLE 1'b1

// AXI4-Lite
`define ORB_AXI_ADDR_W 16
`define ORB_AXI_DATA_W 32

// Register map, byte offsets
`define ORB_REG_ID 16'h0000
`define ORB_REG_BUILD 16'h0004
`define ORB_REG_STATUS 16'h0008
`define ORB_REG_CHAN 16'h000C
`define ORB_REG_IRQ_STATUS 16'h0010
`define ORB_REG_IRQ_ENABLE 16'h0014
`define ORB_REG_IRQ_CAUSE 16'h0018
`define ORB_REG_TX_PN_THR32 16'h0020
`define ORB_REG_TX_PN_THR64_LO 16'h0024
`define ORB_REG_TX_PN_THR64_HI 16'h0028
`define ORB_REG_ETX_CUT_FRAMES 16'h0030
`define ORB_REG_TX_PN_THR_MAP 16'h0100
`define ORB_REG_TX_PN_EXH_MAP 16'h0120
`define ORB_REG_COMMIT 16'h0200
`define ORB_REG_PORT_ETX_DEFAULT 16'h0210
`define ORB_REG_PORT_IRX_SECY 16'h0214
`define ORB_REG_PORT_IMPLICIT_SCI_LO 16'h0218
`define ORB_REG_PORT_IMPLICIT_SCI_HI 16'h021C
`define ORB_REG_SECY_CTRL 16'h0220
`define ORB_REG_SECY_WINDOW 16'h0224
`define ORB_REG_SECY_SCI_LO 16'h0228
`define ORB_REG_SECY_SCI_HI 16'h022C
`define ORB_REG_TXSC_AN 16'h0230
`define ORB_REG_RXSA_LOWPN_LO 16'h0234
`define ORB_REG_RXSA_LOWPN_HI 16'h0238
`define ORB_REG_RXSC_CTRL 16'h0240
`define ORB_REG_RXSC_SCI_LO 16'h0244
`define ORB_REG_RXSC_SCI_HI 16'h0248
`define ORB_REG_RULE_CTRL 16'h0260
`define ORB_REG_RULE_DA_LO 16'h0264
`define ORB_REG_RULE_DA_HI 16'h0268
`define ORB_REG_RULE_DA_MASK_LO 16'h026C
`define ORB_REG_RULE_DA_MASK_HI 16'h0270
`define ORB_REG_RULE_SA_LO 16'h0274
`define ORB_REG_RULE_SA_HI 16'h0278
`define ORB_REG_RULE_SA_MASK_LO 16'h027C
`define ORB_REG_RULE_SA_MASK_HI 16'h0280
`define ORB_REG_RULE_ETYPE 16'h0284
`define ORB_REG_RULE_VLAN 16'h0288
`define ORB_REG_ETX_INSTALL_BASE 16'h0300
`define ORB_REG_IRX_INSTALL_BASE 16'h0340
`define ORB_REG_SA_SEL 16'h0400
`define ORB_REG_SA_STATE 16'h0404
`define ORB_REG_SA_NEXTPN_LO 16'h0408
`define ORB_REG_SA_NEXTPN_HI 16'h040C
`define ORB_REG_SA_LOWPN_LO 16'h0410
`define ORB_REG_SA_LOWPN_HI 16'h0414
`define ORB_REG_STAT_SEL 16'h0500
`define ORB_REG_STAT_LO 16'h0504
`define ORB_REG_STAT_HI 16'h0508

// Install block, offsets from ORB_REG_ETX_INSTALL_BASE or ORB_REG_IRX_INSTALL_BASE
`define ORB_INST_KEY0 6'h00
`define ORB_INST_SALT0 6'h20
`define ORB_INST_SSCI 6'h2C
`define ORB_INST_PN_LO 6'h30
`define ORB_INST_PN_HI 6'h34
`define ORB_INST_CMD 6'h38
`define ORB_INST_STATUS 6'h3C

// Register fields
`define ORB_ID_VALUE 32'h4F524231
`define ORB_IRQ_ETX_INSTALL_DONE 0
`define ORB_IRQ_IRX_INSTALL_DONE 1
`define ORB_IRQ_TX_PN_THRESHOLD 2
`define ORB_IRQ_TX_PN_EXHAUSTED 3
`define ORB_IRQ_W 4
`define ORB_COMMIT_OP 3:0
`define ORB_COMMIT_INDEX 24:16
`define ORB_INST_CMD_SLOT 8:0
`define ORB_INST_CMD_K256 16
`define ORB_INST_CMD_OP 24
`define ORB_SA_SEL_INDEX 8:0
`define ORB_SA_SEL_DIR 31
`define ORB_STAT_SEL_COUNTER 3:0
`define ORB_STAT_SEL_INDEX 24:16
`define ORB_STAT_SEL_KIND 29:28
`define ORB_STAT_SEL_DIR 31
`define ORB_RULE_CTRL_VALID 0
`define ORB_RULE_CTRL_ACTION 2:1
`define ORB_RULE_CTRL_SECY 13:8
`define ORB_RULE_CTRL_TAGGED 16
`define ORB_RULE_CTRL_TAGGED_MASK 17
`define ORB_RULE_VLAN_VID 11:0
`define ORB_RULE_VLAN_PCP 14:12
`define ORB_RULE_VLAN_VID_MASK 27:16
`define ORB_RULE_VLAN_PCP_MASK 30:28
`define ORB_RXSC_CTRL_VALID 0
`define ORB_RXSC_CTRL_SECY 13:8
`define ORB_PORT_ETX_ACTION 1:0
`define ORB_PORT_ETX_SECY 13:8
`define ORB_BUILD_NUM_SEG 3:0
`define ORB_BUILD_MAX_SOF 7:4
`define ORB_BUILD_NUM_SECY 15:8
`define ORB_BUILD_NUM_RXSC 23:16
`define ORB_BUILD_NUM_RULE 31:24
`define ORB_STATUS_INIT_DONE 0
`define ORB_CHAN_NUM 3:0
`define ORB_CHAN_MODE 8
`define ORB_PORT_IRX_SECY 5:0
`define ORB_RULE_ETYPE_VALUE 15:0
`define ORB_RULE_ETYPE_MASK 31:16
`define ORB_TXSC_AN_VALUE 1:0
`define ORB_SA_STATE_IN_USE 0
`define ORB_SA_STATE_EXHAUSTED 1
`define ORB_INST_STATUS_BUSY 0
`define ORB_INST_STATUS_PENDING 7:4

`endif
