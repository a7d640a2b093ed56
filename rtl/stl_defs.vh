// ============================================================================
// stl_defs.vh : shared widths, fields, opcodes and states
// ============================================================================
`ifndef STL_DEFS_VH
`define STL_DEFS_VH

// ----------------------------------------------------------------------------
// Build selection
// ----------------------------------------------------------------------------
`ifdef STL_MINIMAL
`define STL_DEF_HAS_TREE    0
`define STL_DEF_HAS_WEIGHT  0
`define STL_DEF_HAS_ECC     0
`define STL_DEF_HAS_FTAB    0
`else
`define STL_DEF_HAS_TREE    1
`define STL_DEF_HAS_WEIGHT  1
`define STL_DEF_HAS_ECC     1
`define STL_DEF_HAS_FTAB    1
`endif

`ifdef STL_LAYOUT
`define STL_DEF_SLOT_W      8
`define STL_DEF_BKT_W       9
`else
`define STL_DEF_SLOT_W      12
`define STL_DEF_BKT_W       13
`endif
`define STL_DEF_POOL_W      8

// ----------------------------------------------------------------------------
// Fixed widths
// ----------------------------------------------------------------------------
`define STL_SLOT_MAX_W      12
`define STL_BKT_MAX_W       13
`define STL_POOL_MAX_W      8
`define STL_BANKS           8
`define STL_BANK_W          3
`define STL_EPOCH_W         8
`define STL_SEQ_W           16
`define STL_FP_W            64
`define STL_TICK_W          8
`define STL_FTICK_W         16
`define STL_GAP_W           8
`define STL_LOAD_W          16
`define STL_PEND_W          8
`define STL_WEIGHT_W        8
`define STL_CLASS_W         2
`define STL_TVAL_W          18
`define STL_NODE_W          30
`define STL_LEN_W           10
`define STL_LEVEL_W         4
`define STL_STASH           8
`define STL_STASH_W         3
`define STL_WAYS            4
`define STL_RECIP_W         17
`define STL_STAMP_W         16
`define STL_STAMP_SHIFT     6
`define STL_EWMA_FRAC       8
`define STL_EWMA_W          24
`define STL_GCNT            16
`define STL_CNT_W           32

// ----------------------------------------------------------------------------
// Lookup stream payload (s_lookup_tdata)
// ----------------------------------------------------------------------------
`define STL_LK_W            320
`define STL_LK_POOL         7:0
`define STL_LK_SRC          135:8
`define STL_LK_DST          263:136
`define STL_LK_SPORT        279:264
`define STL_LK_DPORT        295:280
`define STL_LK_PROTO        303:296
`define STL_LK_FLAGS        311:304
`define STL_LK_KEY          303:0
`define STL_KEY_W           304
`define STL_PROTO_TCP       8'd6
`define STL_TCP_FIN         0
`define STL_TCP_SYN         1
`define STL_TCP_RST         2

// ----------------------------------------------------------------------------
// Hash polynomials
// ----------------------------------------------------------------------------
`define STL_POLY_FP         64'h42F0E1EBA9EA3693
`define STL_POLY_BKT_A      32'h1EDC6F41
`define STL_POLY_BKT_B      32'h04C11DB7

// ----------------------------------------------------------------------------
// Decision stream payload (m_decision_tdata)
// ----------------------------------------------------------------------------
`define STL_DEC_W           64
`define STL_DEC_MEMBER      11:0
`define STL_DEC_HIT         12
`define STL_DEC_STATUS      15:13
`define STL_DEC_EPOCH       23:16
`define STL_DEC_POOL        31:24
`define STL_DEC_SEQ         47:32
`define STL_DEC_REHOME      48
`define STL_DEC_INSERT      49
`define STL_DEC_DELETE      50
`define STL_DEC_CLOSING     51
`define STL_DEC_FLOWLET     52

`define STL_STS_HIT         3'd0
`define STL_STS_P2C         3'd1
`define STL_STS_ROOT        3'd2
`define STL_STS_FALLBACK    3'd3
`define STL_STS_EMPTY       3'd4
`define STL_STS_NOPOOL      3'd5
`define STL_STS_LIMIT       3'd6

// ----------------------------------------------------------------------------
// Telemetry stream payload (s_tel_tdata)
// ----------------------------------------------------------------------------
`define STL_TEL_W           64
`define STL_TEL_SRC         11:0
`define STL_TEL_KIND        13:12
`define STL_TEL_SEQ         31:16
`define STL_TEL_DEPTH       63:32
`define STL_TEL_RATE        47:32

`define STL_KIND_DEPTH      2'd0
`define STL_KIND_ECN        2'd1

// ----------------------------------------------------------------------------
// Event stream payload (m_event_tdata)
// ----------------------------------------------------------------------------
`define STL_EV_W            128
`define STL_EV_TYPE         3:0
`define STL_EV_POOL         15:8
`define STL_EV_SLOT         27:16
`define STL_EV_SLOT2        39:28
`define STL_EV_LOC_STASH    40
`define STL_EV_LOC_SUB      41
`define STL_EV_LOC_WAY      43:42
`define STL_EV_LOC_INDEX    56:44
`define STL_EV_FP           127:64
`define STL_EV_SYNDROME     71:64

`define STL_EVT_EVICTED     4'd1
`define STL_EVT_REHOMED     4'd2
`define STL_EVT_ECC_CORR    4'd3
`define STL_EVT_ECC_LOST    4'd4
`define STL_EVT_POOL_EMPTY  4'd5
`define STL_EVT_POOL_FULL   4'd6

// ----------------------------------------------------------------------------
// Commands (CMD_HI:CMD_LO)
// ----------------------------------------------------------------------------
`define STL_CMD_OP          63:60
`define STL_OP_POOL_SET     4'd1
`define STL_OP_MEMBER_ADD   4'd2
`define STL_OP_MEMBER_DRAIN 4'd3
`define STL_OP_MEMBER_DOWN  4'd4
`define STL_OP_EPOCH_COMMIT 4'd5
`define STL_OP_SNAPSHOT     4'd6
`define STL_OP_POOL_KEY     4'd7

`define STL_PS_POOL         7:0
`define STL_PS_BASE         19:8
`define STL_PS_SIZE_LOG     23:20
`define STL_PS_POLICY       24
`define STL_PS_DSEL         26:25
`define STL_PS_WEIGHTED     27
`define STL_PS_ALPHA        31:28
`define STL_PS_HYST         35:32
`define STL_PS_STALE        51:36
`define STL_PS_GAP          59:52

`define STL_MA_SLOT         11:0
`define STL_MA_POOL         19:12
`define STL_MA_WEIGHT       27:20
`define STL_MA_SRC          39:28
`define STL_MA_SRC_VALID    40
`define STL_MA_LIMIT        56:41
`define STL_MA_RAMP         59:57

`define STL_PK_POOL         7:0
`define STL_PK_DEPTH        8
`define STL_PK_ECN          9
`define STL_PK_GAIN         15:12
`define STL_PK_ECN_ALPHA    19:16
`define STL_PK_ECN_HYST     23:20

// Pool parameter record of the command engine: POOL_SET fields, then the key
// settings with the depth enable inverted, so the sweep's zeros read as the
// reset key
`define STL_PSET_W          36
`define STL_PKEY_W          14
`define STL_PREC_W          50
`define STL_PKEY_DEPTH      0
`define STL_PKEY_ECN        1
`define STL_PKEY_GAIN       2
`define STL_PKEY_ECN_ALPHA  6
`define STL_PKEY_ECN_HYST   10

// Per-pool telemetry parameters
`define STL_TPAR_W          34
`define STL_TPAR_ALPHA      0
`define STL_TPAR_HYST       4
`define STL_TPAR_LIMIT      8
`define STL_TPAR_DEPTH_ON   24
`define STL_TPAR_ECN_ON     25
`define STL_TPAR_ECN_ALPHA  26
`define STL_TPAR_ECN_HYST   30

`define STL_MS_SLOT         11:0
`define STL_EC_POOL         7:0

`define STL_POLICY_P2C      1'b0
`define STL_POLICY_LL       1'b1

`define STL_ERR_NONE        8'd0
`define STL_ERR_OPCODE      8'd1
`define STL_ERR_POOL        8'd2
`define STL_ERR_ALIGN       8'd3
`define STL_ERR_OVERLAP     8'd4
`define STL_ERR_UNSUPPORTED 8'd5
`define STL_ERR_SLOT_RANGE  8'd6
`define STL_ERR_WEIGHT      8'd7
`define STL_ERR_SOURCE_FULL 8'd8
`define STL_ERR_NOT_MEMBER  8'd9
`define STL_ERR_RETIRING    8'd10
`define STL_ERR_EXISTS      8'd11
`define STL_ERR_RAMP        8'd12
`define STL_ERR_KEY         8'd13

// ----------------------------------------------------------------------------
// Member admin states
// ----------------------------------------------------------------------------
`define STL_ADMIN_ABSENT    2'd0
`define STL_ADMIN_UP        2'd1
`define STL_ADMIN_DRAIN     2'd2
`define STL_ADMIN_DOWN      2'd3

`define STL_CLASS_FRESH     2'd0
`define STL_CLASS_STALE     2'd1
`define STL_CLASS_OUT       2'd2

// ----------------------------------------------------------------------------
// Active pool descriptor (configuration bus and descriptor copies)
// ----------------------------------------------------------------------------
`define STL_DESC_W          168
`define STL_DESC_VALID      0
`define STL_DESC_EPOCH      8:1
`define STL_DESC_BASE       20:9
`define STL_DESC_SIZE_LOG   24:21
`define STL_DESC_POLICY     25
`define STL_DESC_DSEL       27:26
`define STL_DESC_WEIGHTED   28
`define STL_DESC_ALPHA      32:29
`define STL_DESC_HYST       36:33
`define STL_DESC_STALE      52:37
`define STL_DESC_LENS       132:53
`define STL_DESC_LENS_LSB   53
`define STL_DESC_UPCNT      145:133
`define STL_DESC_GAP        153:146
`define STL_DESC_KEY_DEPTH  154
`define STL_DESC_KEY_ECN    155
`define STL_DESC_GAIN       159:156
`define STL_DESC_ECN_ALPHA  163:160
`define STL_DESC_ECN_HYST   167:164

// ----------------------------------------------------------------------------
// Configuration bus
// ----------------------------------------------------------------------------
`define STL_CFG_KIND_W      4
`define STL_CFG_ADDR_W      16
`define STL_CFG_DATA_W      168

`define STL_CFG_DESC        4'd1
`define STL_CFG_SLOT        4'd2
`define STL_CFG_LIST        4'd3
`define STL_CFG_SRC         4'd4
`define STL_CFG_TSLOT       4'd5
`define STL_CFG_DIRTY       4'd6

`define STL_CFGS_ADMIN      1:0
`define STL_CFGS_WEIGHT     9:2
`define STL_CFGS_POOL       17:10
`define STL_CFGS_RESET      18
`define STL_CFGS_INPOOL     19
`define STL_CFGS_LIMIT      35:20
`define STL_CFGS_RAMP       38:36
`define STL_CFGS_CLEAR      39

`define STL_CFGL_BANK       15:13
`define STL_CFGL_ROW        12:0

`define STL_CFGR_ENTRY_W    13
`define STL_CFGR_VALID      12
`define STL_CFGR_SLOT       11:0

`define STL_CFGT_POOL       7:0
`define STL_CFGT_ASSIGNED   8

// ----------------------------------------------------------------------------
// Lookup context carried down the pipeline
// ----------------------------------------------------------------------------
`define STL_CTX_W           311
`define STL_CTX_SCAN        0
`define STL_CTX_FIN         1
`define STL_CTX_RST         2
`define STL_CTX_SYN         3
`define STL_CTX_SEQ         19:4
`define STL_CTX_POOL        27:20
`define STL_CTX_EPOCH       35:28
`define STL_CTX_PVALID      36
`define STL_CTX_BASE        48:37
`define STL_CTX_SIZE_LOG    52:49
`define STL_CTX_POLICY      53
`define STL_CTX_DSEL        55:54
`define STL_CTX_WEIGHTED    56
`define STL_CTX_UPCNT       69:57
`define STL_CTX_LENS        149:70
`define STL_CTX_LENS_LSB    70
`define STL_CTX_FP          213:150
`define STL_CTX_BKT_A       226:214
`define STL_CTX_BKT_B       239:227
`define STL_CTX_TICK        247:240
`define STL_CTX_FTICK       263:248
`define STL_CTX_GAP         271:264
`define STL_CTX_KEY_DEPTH   272
`define STL_CTX_KEY_ECN     273
`define STL_CTX_GAIN        277:274

// Sync op (its fingerprint rides in STL_CTX_FP), walk and scan modes
`define STL_CTX_SYNC        278
`define STL_CTX_SYNC_STASH  279
`define STL_CTX_SYNC_SUB    280
`define STL_CTX_SYNC_WAY    282:281
`define STL_CTX_SYNC_VALID  283
`define STL_CTX_SYNC_CLOSING 284
`define STL_CTX_SYNC_MEMBER 296:285
`define STL_CTX_WALK        297
`define STL_CTX_WALK_FIRST  298
`define STL_CTX_WALK_LAST   299
`define STL_CTX_WALK_GEN    307:300
`define STL_CTX_NO_AGE      308
`define STL_CTX_NO_PURGE    309
`define STL_CTX_RESTAMP     310
`define STL_CTX_SCAN_FLAGS  310:297

// Scan op flags from the scanner, in context order from STL_CTX_WALK
`define STL_SCAN_FLAGS_W    14
`define STL_SCAN_MODE_NORMAL  2'd0
`define STL_SCAN_MODE_STANDBY 2'd1
`define STL_SCAN_MODE_RESTAMP 2'd2

// ----------------------------------------------------------------------------
// Telemetry writes into the load banks
// ----------------------------------------------------------------------------
`define STL_TW_ACCEPT       1'b0
`define STL_TW_STALE        1'b1

// ----------------------------------------------------------------------------
// Counter requests (selector to output)
// ----------------------------------------------------------------------------
`define STL_CF_W            9
`define STL_CF_LOOKUP       0
`define STL_CF_HIT          1
`define STL_CF_NEW          2
`define STL_CF_REHOME       3
`define STL_CF_FALLBACK     4
`define STL_CF_EMPTY        5
`define STL_CF_MEMBER       6
`define STL_CF_FLOWLET      7
`define STL_CF_LIMIT        8

`define STL_GC_INSERTED     4'd0
`define STL_GC_LIVE         4'd1
`define STL_GC_AGED         4'd2
`define STL_GC_CLOSED       4'd3
`define STL_GC_RESET        4'd4
`define STL_GC_EVICTED      4'd5
`define STL_GC_ECC_LOST     4'd6
`define STL_GC_ECC_CORR     4'd7
`define STL_GC_PURGED       4'd8
`define STL_GC_TEL_ACCEPT   4'd9
`define STL_GC_TEL_OLD      4'd10
`define STL_GC_TEL_UNMAPPED 4'd11
`define STL_GC_EVENT_DROP   4'd12
`define STL_GC_LOOKUPS      4'd13
`define STL_GC_DECISIONS    4'd14
`define STL_GC_SCAN_OPS     4'd15

`define STL_CG_SLOT_DEC     4'd0
`define STL_CG_SLOT_NEW     4'd1
`define STL_CG_POOL_LOOKUP  4'd2
`define STL_CG_POOL_HIT     4'd3
`define STL_CG_POOL_NEW     4'd4
`define STL_CG_POOL_REHOME  4'd5
`define STL_CG_POOL_FALLBK  4'd6
`define STL_CG_POOL_EMPTY   4'd7
`define STL_CG_POOL_FLOWLET 4'd8
`define STL_CG_POOL_LIMIT   4'd9

// ----------------------------------------------------------------------------
// Register map (byte addresses)
// ----------------------------------------------------------------------------
`define STL_AXIL_ADDR_W     12
`define STL_REG_ID          12'h000
`define STL_REG_BUILD       12'h004
`define STL_REG_STATUS      12'h008
`define STL_REG_CMD_LO      12'h00C
`define STL_REG_CMD_HI      12'h010
`define STL_REG_ERR_INFO    12'h014
`define STL_REG_ERR_COUNT   12'h018
`define STL_REG_ERR_CLEAR   12'h01C
`define STL_REG_DONE_COUNT  12'h020
`define STL_REG_ERR_CMD_LO  12'h024
`define STL_REG_ERR_CMD_HI  12'h028
`define STL_REG_TICK_PERIOD 12'h040
`define STL_REG_IDLE_TMO    12'h044
`define STL_REG_CLOSE_TMO   12'h048
`define STL_REG_SCAN_INTVL  12'h04C
`define STL_REG_TEL_SCALE   12'h050
`define STL_REG_PEND_SHIFT  12'h054
`define STL_REG_TPEND_SHIFT 12'h058
`define STL_REG_STALE_RATE  12'h05C
`define STL_REG_EVENT_MASK  12'h060
`define STL_REG_ECC_INJECT  12'h064
`define STL_REG_FLOWLET_TICK_PERIOD 12'h068
`define STL_REG_SCAN_FORCE  12'h06C
`define STL_REG_RAMP_PERIOD 12'h070
`define STL_REG_CONN_SELECT 12'h074
`define STL_REG_CONN_COUNT  12'h078
`define STL_REG_CONN_LIMIT  12'h07C
`define STL_REG_GCNT_BASE   12'h080
`define STL_REG_CNT_SELECT  12'h0C0
`define STL_REG_CNT_DATA    12'h0C4
`define STL_REG_SNAP_COUNT  12'h0C8
`define STL_REG_SCAN_PASSES 12'h0CC
`define STL_REG_TICK        12'h0D0
`define STL_REG_FTICK       12'h0D4
`define STL_REG_CONN_STATE  12'h0D8
`define STL_REG_RAMP_TIME   12'h0DC
`define STL_REG_TEL_KIND    12'h0E0

`define STL_ID_VALUE        32'h53544C42

`define STL_RST_TICK_PERIOD 32'd65536
`define STL_RST_IDLE_TMO    8'd64
`define STL_RST_CLOSE_TMO   8'd2
`define STL_RST_SCAN_INTVL  16'd16
`define STL_RST_TEL_SCALE   5'd0
`define STL_RST_PEND_SHIFT  4'd8
`define STL_RST_TPEND_SHIFT 4'd2
`define STL_RST_STALE_RATE  16'd16
`define STL_RST_EVENT_MASK  8'hFE
`define STL_RST_FLOWLET_TICK_PERIOD 32'd0
`define STL_RST_SCAN_FORCE  16'd0
`define STL_RST_RAMP_PERIOD 32'd65536

`define STL_EVENT_MASK_W    8

`define STL_CS_STAGE        2:0
`define STL_CS_RAMPING      3
`define STL_CS_FULL0        4
`define STL_CS_FULL1        5
`define STL_CS_RAMP         10:8
`define STL_CS_ARMED        12

// ----------------------------------------------------------------------------
// Flow table entry
// ----------------------------------------------------------------------------
`define STL_ENT_W           103
`define STL_ENT_TICK        7:0
`define STL_ENT_SLOT        19:8
`define STL_ENT_SLOT_LSB    8
`define STL_ENT_FP          83:20
`define STL_ENT_FP_LSB      20
`define STL_ENT_CLOSING     84
`define STL_ENT_VALID       85
`define STL_ENT_FSTAMP      101:86
`define STL_ENT_FSTAMP_LSB  86
`define STL_ENT_MARK        102
`define STL_ENT_CHECK_W     8

// ----------------------------------------------------------------------------
// Locations of one view (A ways, B ways, stash entries)
// ----------------------------------------------------------------------------
`define STL_LOC_N           16
`define STL_LOC_WAYS        8
`define STL_LOC_A_LSB       0
`define STL_LOC_B_LSB       4
`define STL_LOC_STASH_LSB   8

// ----------------------------------------------------------------------------
// Pipeline depth
// ----------------------------------------------------------------------------
`define STL_LAT_DEFAULT     19
`define STL_LAT_MINIMAL     15
`define STL_DEC_FIFO_DEPTH  32
`define STL_SCAN_SPACING    16'd9
`define STL_EV_FIFO_DEPTH   32

// ----------------------------------------------------------------------------
// Copies of high-fanout registers
// ----------------------------------------------------------------------------
`define STL_VIEW_COPIES     20
`define STL_POOL_COPIES     16

// ----------------------------------------------------------------------------
// Pending count row, two generations {C1, C0}
// ----------------------------------------------------------------------------
`define STL_PEND_ROW_W      16

// ----------------------------------------------------------------------------
// Connection limits
// ----------------------------------------------------------------------------
`define STL_CONN_CNT_W      17
`define STL_CONN_LIM_W      16
`define STL_CONN_STAGE_W    3
`define STL_CONN_STAGE_TOP  3'd4

// Configuration events kept for the walker and for the lanes
`define STL_CONN_EVENTS     7
`define STL_CONN_LAND       4

// Bank that holds a slot's live count, or none after a clear
`define STL_CONN_SRC_INC    2'd0
`define STL_CONN_SRC_DEC    2'd1
`define STL_CONN_SRC_SCAN   2'd2
`define STL_CONN_SRC_ZERO   2'd3

// Ramp record of a slot
`define STL_CONN_RR_W       21
`define STL_CONN_RR_STAMP   15:0
`define STL_CONN_RR_RAMP    18:16
`define STL_CONN_RR_ARMED   19
`define STL_CONN_RR_HOLD    20

// ----------------------------------------------------------------------------
// State sync records (m_sync_tdata, s_sync_tdata)
// ----------------------------------------------------------------------------
`define STL_SYNC_W          192
`define STL_SR_KIND         3:0
`define STL_SR_STATE        5:4
`define STL_SR_SEQ          23:8
`define STL_SR_GEN          31:24
`define STL_SR_LOC_STASH    32
`define STL_SR_LOC_SUB      33
`define STL_SR_LOC_WAY      35:34
`define STL_SR_LOC_INDEX    48:36
`define STL_SR_VALID        49
`define STL_SR_CLOSING      50
`define STL_SR_MEMBER       62:51
`define STL_SR_FP           127:64
`define STL_SR_GEOM         63:32
`define STL_SR_BODY         175:0
`define STL_SR_BODY_W       176
`define STL_SR_CRC          191:176
`define STL_SRK_DATA        4'd1
`define STL_SRK_WALK_START  4'd2
`define STL_SRK_WALK_END    4'd3
`define STL_SRK_HEARTBEAT   4'd4
`define STL_SRK_STATUS      4'd5
`define STL_SYNC_CRC_POLY   16'h1021
`define STL_SYNC_CRC_INIT   16'hFFFF
`define STL_SYNC_VERSION    4'd1

// Protocol states (both sides) and roles
`define STL_SS_OUT          2'd0
`define STL_SS_WALK         2'd1
`define STL_SS_WAIT         2'd2
`define STL_SS_IN_SYNC      2'd3
`define STL_ROLE_ALONE      2'd0
`define STL_ROLE_ACTIVE     2'd1
`define STL_ROLE_STANDBY    2'd2

// Flow state of one location {member, fp, closing, valid}
`define STL_SF_W            78
`define STL_SF_VALID        0
`define STL_SF_CLOSING      1
`define STL_SF_FP           65:2
`define STL_SF_MEMBER       77:66

// Location of a sync op {index, way, sub, stash}
`define STL_SLOC_W          17
`define STL_SLOC_STASH      0
`define STL_SLOC_SUB        1
`define STL_SLOC_WAY        3:2
`define STL_SLOC_INDEX      16:4

// Sync op from the receiver to ingress {flow state, location}
`define STL_SOP_W           95
`define STL_SOP_LOC         16:0
`define STL_SOP_STATE       94:17

// Record queue of the active side
`define STL_SQ_LANES        9
`define STL_SQ_DEPTH_W      6
`define STL_SQ_INFLIGHT     24
`define STL_SRX_DEPTH_W     3

// SYNC event fields and causes
`define STL_EVT_SYNC        4'd7
`define STL_EV_SYNC_CAUSE   19:16
`define STL_EV_SYNC_ROLE    21:20
`define STL_EV_SYNC_STATE   23:22
`define STL_EV_SYNC_GEN     31:24
`define STL_EV_SYNC_SEQ     47:32
`define STL_EV_SYNC_KIND    51:48
`define STL_SEC_WALK        4'd1
`define STL_SEC_BAD_CRC     4'd2
`define STL_SEC_BAD_KIND    4'd3
`define STL_SEC_BAD_RANGE   4'd4
`define STL_SEC_UNEXPECTED  4'd5
`define STL_SEC_GAP         4'd6
`define STL_SEC_REFUSED     4'd7
`define STL_SEC_DROP        4'd8
`define STL_SEC_TIMEOUT     4'd9
`define STL_SEC_PEER_STATE  4'd10
`define STL_SEC_ECC_LOST    4'd11
`define STL_SEC_ROLE        4'd12
`define STL_SEC_STATUS      4'd13
`define STL_SEC_STALL       4'd14

// Sync registers (byte addresses) and reset values
`define STL_REG_SYNC_ROLE     12'h100
`define STL_REG_SYNC_CTRL     12'h104
`define STL_REG_SYNC_HB       12'h108
`define STL_REG_SYNC_STATUS_PERIOD 12'h10C
`define STL_REG_SYNC_TIMEOUT  12'h110
`define STL_REG_WALK_INTVL    12'h114
`define STL_REG_SYNC_STATUS   12'h118
`define STL_REG_SYNC_SEQ      12'h11C
`define STL_REG_SYNC_PEER     12'h120
`define STL_REG_SCNT_BASE     12'h140
`define STL_SCNT              13
`define STL_SCNT_SENT         4'd0
`define STL_SCNT_DROPPED      4'd1
`define STL_SCNT_APPLIED      4'd2
`define STL_SCNT_BAD_CRC      4'd3
`define STL_SCNT_BAD_KIND     4'd4
`define STL_SCNT_BAD_RANGE    4'd5
`define STL_SCNT_UNEXPECTED   4'd6
`define STL_SCNT_GAPS         4'd7
`define STL_SCNT_WALKS        4'd8
`define STL_SCNT_ADDED        4'd9
`define STL_SCNT_REMOVED      4'd10
`define STL_SCNT_TIMEOUTS     4'd11
`define STL_SCNT_STALLS       4'd12
`define STL_RST_SYNC_HB       16'd256
`define STL_RST_SYNC_STATUS_PERIOD 16'd1024
`define STL_RST_SYNC_TIMEOUT  16'd4096
`define STL_RST_WALK_INTVL    16'd9
`define STL_WALK_SPACING      16'd9
`define STL_SST_ROLE          1:0
`define STL_SST_STATE         5:4
`define STL_SST_GEN           15:8
`define STL_SST_PROMO_STATE   17:16
`define STL_SST_PROMOTED      20
`define STL_SST_REFUSED       21
`define STL_SST_WALKING       22
`define STL_SST_DRAINING      23
`define STL_SST_ROLE_REFUSED  24
`define STL_SST_STALLED       25

`endif
