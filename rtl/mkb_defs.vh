// Markab-NTB shared definitions

`ifndef MKB_DEFS_VH
`define MKB_DEFS_VH

// Stream geometry
`define MKB_DATA_W        1024
`define MKB_HALF_W        512
`define MKB_BEAT_DW       32
`define MKB_HALF_DW       16
`define MKB_LASTDW_W      4

// Header fields, DWi = hdr[32i+31:32i], bit numbering as in the PCIe figures
`define MKB_HDR_W         128
`define MKB_HPAR_W        4
`define MKB_H_FMT         31:29
`define MKB_H_TYPE        28:24
`define MKB_H_T9          23
`define MKB_H_TC          22:20
`define MKB_H_T8          19
`define MKB_H_IDO         18
`define MKB_H_LN          17
`define MKB_H_TH          16
`define MKB_H_TD          15
`define MKB_H_EP          14
`define MKB_H_RO          13
`define MKB_H_NS          12
`define MKB_H_AT          11:10
`define MKB_H_LEN         9:0
// DW1 of requests
`define MKB_H_RID         63:48
`define MKB_H_TAG         47:40
`define MKB_H_LBE         39:36
`define MKB_H_FBE         35:32
// DW1 and DW2 of completions
`define MKB_H_CID         63:48
`define MKB_H_CSTATUS     47:45
`define MKB_H_BCM         44
`define MKB_H_BCNT        43:32
`define MKB_H_CRID        95:80
`define MKB_H_CTAG        79:72
`define MKB_H_LADDR       70:64
// DW1 of messages
`define MKB_H_MSGCODE     39:32
// DW2 of configuration requests
`define MKB_H_CFG_BUS     95:88
`define MKB_H_CFG_DEV     87:83
`define MKB_H_CFG_FUNC    82:80
`define MKB_H_CFG_REG     75:66

// Fmt
`define MKB_FMT_3DW       3'b000
`define MKB_FMT_4DW       3'b001
`define MKB_FMT_3DW_D     3'b010
`define MKB_FMT_4DW_D     3'b011
`define MKB_FMT_PREFIX    3'b100

// Type
`define MKB_TYPE_MEM      5'b00000
`define MKB_TYPE_MEMLK    5'b00001
`define MKB_TYPE_IO       5'b00010
`define MKB_TYPE_CFG0     5'b00100
`define MKB_TYPE_CFG1     5'b00101
`define MKB_TYPE_CPL      5'b01010
`define MKB_TYPE_CPLLK    5'b01011
`define MKB_TYPE_FADD     5'b01100
`define MKB_TYPE_SWAP     5'b01101
`define MKB_TYPE_CAS      5'b01110
`define MKB_TYPE_MSG_RC   5'b10000
`define MKB_TYPE_MSG_ADDR 5'b10001
`define MKB_TYPE_MSG_ID   5'b10010
`define MKB_TYPE_MSG_BC   5'b10011
`define MKB_TYPE_MSG_LOC  5'b10100
`define MKB_TYPE_MSG_GATH 5'b10101

// Message codes
`define MKB_MSG_PME_TURN_OFF  8'h19
`define MKB_MSG_PME_TO_ACK    8'h1B
`define MKB_MSG_ERR_COR       8'h30
`define MKB_MSG_ERR_NONFATAL  8'h31
`define MKB_MSG_ERR_FATAL     8'h33
`define MKB_MSG_SET_SLOT_PWR  8'h50
`define MKB_MSG_VENDOR0       8'h7E
`define MKB_MSG_VENDOR1       8'h7F

// Completion status
`define MKB_CPL_SC        3'b000
`define MKB_CPL_UR        3'b001
`define MKB_CPL_CRS       3'b010
`define MKB_CPL_CA        3'b100

// Flow control
`define MKB_FC_HDR_W      8
`define MKB_FC_DATA_W     12
`define MKB_FC_HRET_W     2
`define MKB_FC_DRET_W     7
`define MKB_FC_INF_PH     0
`define MKB_FC_INF_PD     1
`define MKB_FC_INF_NPH    2
`define MKB_FC_INF_NPD    3
`define MKB_FC_INF_CPLH   4
`define MKB_FC_INF_CPLD   5
`define MKB_FC_PH_MAX     8'd63
`define MKB_FC_PD_MAX     12'd992
`define MKB_FC_PH_RES     8'd1
`define MKB_FC_PD_RES     12'd32
`define MKB_FC_PH_MIN     8'd1
`define MKB_FC_PD_MIN     12'd32
`define MKB_FC_NPH_INIT   8'd32
`define MKB_FC_NPD_INIT   12'd64

// Posted buffer
`define MKB_PB_SLOTS      64
`define MKB_PB_SLOT_W     6
`define MKB_PB_UNITS      1024
`define MKB_PB_UNIT_W     10
`define MKB_PB_UNITS_W    6
`define MKB_PB_LINES      128
`define MKB_PB_LINE_W     7
`define MKB_PB_DWP_W      12
`define MKB_PB_ECC_W      1152
`define MKB_DROP_UNITS_W  9

// Slot end status
`define MKB_END_W         2
`define MKB_END_PENDING   2'd0
`define MKB_END_OK        2'd1
`define MKB_END_NULL      2'd2
`define MKB_END_MALF      2'd3

// Ordering
`define MKB_FENCE_W       16
`define MKB_IDO_BUCKETS   16
`define MKB_RCNT_W        7

// Request classes from mkb_rx
`define MKB_CLS_W         4
`define MKB_CLS_MWR       4'd0
`define MKB_CLS_MRD       4'd1
`define MKB_CLS_CFGRD     4'd2
`define MKB_CLS_CFGWR     4'd3
`define MKB_CLS_MSG       4'd4
`define MKB_CLS_MSGD      4'd5
`define MKB_CLS_UNSUP_NP  4'd6
`define MKB_CLS_UNSUP_P   4'd7

// Request record, mkb_rx to mkb_xlat
`define MKB_REQ_HDR       127:0
`define MKB_REQ_HPAR      131:128
`define MKB_REQ_DATA      195:132
`define MKB_REQ_FENCE     211:196
`define MKB_REQ_FDONE     212
`define MKB_REQ_CLS       216:213
`define MKB_REQ_SLOT      222:217
`define MKB_REQ_UNIT      232:223
`define MKB_REQ_END_KNOWN 233
`define MKB_REQ_END_OK    234
`define MKB_REQ_W         235

// Posted descriptor, mkb_xlat to a mkb_pbuf slot
`define MKB_DEC_W         2
`define MKB_DEC_FORWARD   2'd0
`define MKB_DEC_DISCARD   2'd1
`define MKB_DEC_LOCAL     2'd2
`define MKB_PD_HDR        127:0
`define MKB_PD_HPAR       131:128
`define MKB_PD_ADDR       193:132
`define MKB_PD_APAR       195:194
`define MKB_PD_DEC        197:196
`define MKB_PD_REASON     201:198
`define MKB_PD_W          202

// Posted item, mkb_split to mkb_edit (edit descriptor plus bookkeeping)
`define MKB_PI_HDR        127:0
`define MKB_PI_HPAR       131:128
`define MKB_PI_EADDR      193:132
`define MKB_PI_ELEN       203:194
`define MKB_PI_EFBE       207:204
`define MKB_PI_ELBE       211:208
`define MKB_PI_EPAR       214:212
`define MKB_PI_KIND       215
`define MKB_PI_RCNT       222:216
`define MKB_PI_SLOT       228:223
`define MKB_PI_LAST       229
`define MKB_PI_CUT        230
`define MKB_PI_RDW        242:231
`define MKB_PI_W          243

`define MKB_KIND_TLP      1'b0
`define MKB_KIND_RETIRE   1'b1

// Queue entry, mkb_edit to mkb_order and mkb_order to mkb_tx
`define MKB_SRC_W         2
`define MKB_SRC_NONE      2'd0
`define MKB_SRC_INLINE    2'd1
`define MKB_SRC_PBUF      2'd2
`define MKB_SRC_CPLBUF    2'd3
`define MKB_Q_HDR         127:0
`define MKB_Q_HPAR        131:128
`define MKB_Q_DATA        195:132
`define MKB_Q_KIND        196
`define MKB_Q_RCNT        203:197
`define MKB_Q_SRC         205:204
`define MKB_Q_SLOT        211:206
`define MKB_Q_LAST        212
`define MKB_Q_CUT         213
`define MKB_Q_RDW         225:214
`define MKB_Q_FENCE       241:226
`define MKB_Q_FDONE       242
`define MKB_Q_CHG_CLS     244:243
`define MKB_Q_CHG_DATA    253:245
`define MKB_Q_CHG_HDR     254
`define MKB_Q_REPORTED    255
`define MKB_Q_W           256
`define MKB_CHG_DATA_W    9
// Egress tag copy of a read sub-request, in the inline data field it never uses
`define MKB_Q_ETAG        139:132
`define MKB_Q_ETPAR       140
// Vector and fenced flag of an MSI-X write, in the upper inline DW its one-DW payload never uses
`define MKB_Q_MSI_VECTOR  168:164
`define MKB_Q_MSI_FENCED  169

// Credit classes
`define MKB_CLASS_W       2
`define MKB_CLASS_P       2'd0
`define MKB_CLASS_NP      2'd1
`define MKB_CLASS_CPL     2'd2

// Local record, mkb_xlat to mkb_edit
`define MKB_LK_W          2
`define MKB_LK_CPL        2'd0
`define MKB_LK_CPLD       2'd1
`define MKB_LK_PME_TO_ACK 2'd2
`define MKB_LR_KIND       1:0
`define MKB_LR_STATUS     4:2
`define MKB_LR_RID        20:5
`define MKB_LR_TAG        30:21
`define MKB_LR_TC         33:31
`define MKB_LR_ATTR       36:34
`define MKB_LR_LADDR      43:37
`define MKB_LR_BCNT       55:44
`define MKB_LR_LEN        65:56
`define MKB_LR_DATA       129:66
`define MKB_LR_FENCE      145:130
`define MKB_LR_FDONE      146
`define MKB_LR_PAR        147
`define MKB_LR_W          148

// Tracker and completion buffer
`define MKB_TAGS          256
`define MKB_TAG_W         8
`define MKB_OTAG_W        10
`define MKB_BCNT_W        12
`define MKB_SBYTES_W      13
`define MKB_STAMP_W       21
`define MKB_TICK_CYCLES   16
`define MKB_TAG_VLAT      3
`define MKB_MSIX_N        32
`define MKB_SLOT_DW_W     6

// Read record, mkb_xlat to mkb_split
`define MKB_RR_HDR        127:0
`define MKB_RR_HPAR       131:128
`define MKB_RR_ADDR       193:132
`define MKB_RR_APAR       195:194
`define MKB_RR_FENCE      211:196
`define MKB_RR_FDONE      212
`define MKB_RR_W          213

// Read item, mkb_split to mkb_edit
`define MKB_RI_HDR        127:0
`define MKB_RI_HPAR       131:128
`define MKB_RI_EADDR      193:132
`define MKB_RI_ELEN       203:194
`define MKB_RI_EFBE       207:204
`define MKB_RI_ELBE       211:208
`define MKB_RI_EPAR       214:212
`define MKB_RI_TAG        222:215
`define MKB_RI_FENCE      238:223
`define MKB_RI_FDONE      239
`define MKB_RI_W          240

// Tag allocation, mkb_split to mkb_tag
`define MKB_TA_RID        15:0
`define MKB_TA_OTAG       25:16
`define MKB_TA_TC         28:26
`define MKB_TA_ATTR       31:29
`define MKB_TA_FADDR      43:32
`define MKB_TA_SBYTES     56:44
`define MKB_TA_BCREM      68:57
`define MKB_TA_FIRST      69
`define MKB_TA_LAST       70
`define MKB_TA_ZERO       71
`define MKB_TA_PREV       79:72
`define MKB_TA_STAMP      100:80
`define MKB_TA_NOTAG      101
`define MKB_TA_EXPIRED    102
`define MKB_TA_W          103

// Emitter work, mkb_tag to mkb_cplbuf
`define MKB_EMK_W         2
`define MKB_EMK_DATA      2'd0
`define MKB_EMK_FAIL      2'd1
`define MKB_EMK_ONES      2'd2
`define MKB_EMK_DROP      2'd3
`define MKB_EM_SLOT       7:0
`define MKB_EM_KIND       9:8
`define MKB_EM_STATUS     12:10
`define MKB_EM_RID        28:13
`define MKB_EM_OTAG       38:29
`define MKB_EM_TC         41:39
`define MKB_EM_ATTR       44:42
`define MKB_EM_FADDR      56:45
`define MKB_EM_SBYTES     69:57
`define MKB_EM_BCREM      81:70
`define MKB_EM_ZERO       82
`define MKB_EM_NOSLOT     83
`define MKB_EM_FENCE      99:84
`define MKB_EM_FDONE      100
`define MKB_EM_W          101

// Completion piece, mkb_cplbuf to mkb_edit
`define MKB_CP_RID        15:0
`define MKB_CP_OTAG       25:16
`define MKB_CP_TC         28:26
`define MKB_CP_ATTR       31:29
`define MKB_CP_STATUS     34:32
`define MKB_CP_BCNT       46:35
`define MKB_CP_LADDR      53:47
`define MKB_CP_LEN        63:54
`define MKB_CP_DATA       64
`define MKB_CP_POISON     65
`define MKB_CP_FENCE      81:66
`define MKB_CP_FDONE      82
`define MKB_CP_W          83

// Attribute vector {IDO, RO, NS}
`define MKB_ATTR_IDO      2
`define MKB_ATTR_RO       1
`define MKB_ATTR_NS       0

// Function configuration vector, mkb_cfg to the units
`define MKB_FC_BUS        7:0
`define MKB_FC_DEV        12:8
`define MKB_FC_BUS_VALID  13
`define MKB_FC_MSE        14
`define MKB_FC_BME        15
`define MKB_FC_MPS        18:16
`define MKB_FC_MRRS       21:19
`define MKB_FC_RCB        22
`define MKB_FC_RO_EN      23
`define MKB_FC_NS_EN      24
`define MKB_FC_IDO_REQ_EN 25
`define MKB_FC_IDO_CPL_EN 26
`define MKB_FC_EXT_TAG_EN 27
`define MKB_FC_TAG10_EN   28
`define MKB_FC_WIN1_EN    29
`define MKB_FC_WIN2_EN    30
`define MKB_FC_WIN4_EN    31
`define MKB_FC_BAR0       63:32
`define MKB_FC_BAR1       95:64
`define MKB_FC_BAR2       159:96
`define MKB_FC_BAR4       223:160
`define MKB_FC_XLAT2      287:224
`define MKB_FC_XLAT4      351:288
`define MKB_FC_SZ0        357:352
`define MKB_FC_SZ1        363:358
`define MKB_FC_SZ2        369:364
`define MKB_FC_SZ4        375:370
`define MKB_FC_D3HOT      376
`define MKB_FC_MSIX_EN    377
`define MKB_FC_MSIX_MASK  378
`define MKB_FC_SERR_EN    379
`define MKB_FC_COR_REP    380
`define MKB_FC_NF_REP     381
`define MKB_FC_FATAL_REP  382
`define MKB_FC_UR_REP     383
`define MKB_FCFG_W        384

// Register port, mkb_xlat to the mkb_cfg access arbiter
`define MKB_REG_ADDR_W    12
`define MKB_RSP_W         2
`define MKB_RSP_OK        2'd0
`define MKB_RSP_UR        2'd1
`define MKB_RSP_CA        2'd2

// Table port, mkb_cfg to mkb_xlat: 0x000-0x0FF lookup table, 0x100-0x17F allow lists
`define MKB_TBL_ADDR_W    9
`define MKB_TBL_LUT_BASE  9'h000
`define MKB_TBL_ALLOW_BASE 9'h100
`define MKB_ALLOW_N       32
`define MKB_WIN_N         3

// Event vector, one-cycle pulses counted per side in mkb_cfg
`define MKB_EVT_N             16
`define MKB_EVT_RX_MALFORMED  0
`define MKB_EVT_RX_NULLIFIED  1
`define MKB_EVT_RX_OVERFLOW   2
`define MKB_EVT_HDR_PARITY    3
`define MKB_EVT_UR            4
`define MKB_EVT_CA            5
`define MKB_EVT_PEER_DROP     6
`define MKB_EVT_BAR0_DROP     7
`define MKB_EVT_ECC_COR       8
`define MKB_EVT_ECC_UNCOR     9
`define MKB_EVT_TX_NULLIFIED  10
`define MKB_EVT_CPL_UNEXP     11
`define MKB_EVT_CPL_TIMEOUT   12
`define MKB_EVT_MSG_DROPPED   13
`define MKB_EVT_RX_POISONED   14
`define MKB_EVT_SPARE         15
`define MKB_EVT_SRC           12
`define MKB_LOG_SRC           11
`define MKB_LOG_CODE_W        4

// Event sources of one side, by index in the event vector of mkb_cfg. The peer units are those
// of the other side's egress that carry this side's requests, the own units those of this
// side's egress that carry its local completions.
`define MKB_EVT_SRC_RX         0
`define MKB_EVT_SRC_XLAT       1
`define MKB_EVT_SRC_PBUF       2
`define MKB_EVT_SRC_SPLIT      3
`define MKB_EVT_SRC_PEER_EDIT  4
`define MKB_EVT_SRC_PEER_ORDER 5
`define MKB_EVT_SRC_PEER_TX    6
`define MKB_EVT_SRC_TAG        7
`define MKB_EVT_SRC_CPLBUF     8
`define MKB_EVT_SRC_OWN_EDIT   9
`define MKB_EVT_SRC_OWN_ORDER  10
`define MKB_EVT_SRC_OWN_TX     11

// Log sources of one side, by index in the log vectors of mkb_cfg. The receive parser has two.
`define MKB_LOG_SRC_RX         0
`define MKB_LOG_SRC_XLAT       2
`define MKB_LOG_SRC_SPLIT      3
`define MKB_LOG_SRC_TAG        4
`define MKB_LOG_SRC_PEER_EDIT  5
`define MKB_LOG_SRC_PEER_ORDER 6
`define MKB_LOG_SRC_PEER_TX    7
`define MKB_LOG_SRC_OWN_EDIT   8
`define MKB_LOG_SRC_OWN_ORDER  9
`define MKB_LOG_SRC_OWN_TX     10

// UR and CA events by request kind, mkb_cfg to mkb_err
`define MKB_REJ_N             4
`define MKB_REJ_UR_NP         0
`define MKB_REJ_CA_NP         1
`define MKB_REJ_UR_P          2
`define MKB_REJ_CA_P          3

`endif
