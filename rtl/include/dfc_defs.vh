// Daphnite-FC shared definitions

`ifndef DFC_DEFS_VH
`define DFC_DEFS_VH

// Tap and bus widths
`define DFC_TAP_W 512
`define DFC_KEEP_W 64
`define DFC_CMD_W 256
`define DFC_CPL_W 256
`define DFC_RES_W 128
`define DFC_AXIL_AW 12
`define DFC_AXIL_DW 32
`define DFC_TIME_W 64

// Capture window
`define DFC_WIN_BYTES 128
`define DFC_WIN_W 1024
`define DFC_HDR_QDEPTH 4
`define DFC_SEQ_W 16
`define DFC_LEN_W 14

// Slot schedule (32-cycle frame, update slots at 15 and 31)
`define DFC_SLOT_FRAME 32
`define DFC_SLOT_POS_W 5
`define DFC_SLOT_UPD_A 5'd15
`define DFC_SLOT_UPD_B 5'd31
// Port that owns lookup position P (P not an update slot)
`define DFC_SLOT_PORT(P) (((P) < 5'd15) ? (((P) & 5'd1) != 5'd0) : (((P) & 5'd1) == 5'd0))

// Unit latencies (cycles from unit input to unit output)
`define DFC_ING_LAT 1
`define DFC_PARSE_LAT 12
`define DFC_CMP_LAT 3
`define DFC_KB_LAT 2
`define DFC_EX_LAT 5
`define DFC_WC_LAT 4
`define DFC_RSV_LAT 4
`define DFC_STAGE_LAT 10
`define DFC_POST_LAT 7
`define DFC_RESULT_LAT 1
// L = 24 + 10 * stages
`define DFC_L_FIXED (`DFC_ING_LAT + `DFC_PARSE_LAT + `DFC_CMP_LAT + `DFC_POST_LAT + `DFC_RESULT_LAT)
`define DFC_L(STAGES) (`DFC_L_FIXED + `DFC_STAGE_LAT * (STAGES))

// Table size rules: a power of two from LOW to HIGH, or a multiple of STEP
// from STEP to HIGH
`define DFC_SIZE_IN(N, LOW, HIGH) (((N) >= (LOW)) && ((N) <= (HIGH)))
`define DFC_POWER_OF_TWO_IN(N, LOW, HIGH) (`DFC_SIZE_IN(N, LOW, HIGH) && (((N) & ((N) - 1)) == 0))
`define DFC_MULTIPLE_IN(N, STEP, HIGH) (`DFC_SIZE_IN(N, STEP, HIGH) && (((N) % (STEP)) == 0))

// Reset copies: every unit behind the port-facing ones registers the port
// reset once, and large state takes a second copy from the unit's own
`define DFC_RST_UNIT_DEPTH 1
`define DFC_RST_GROUP_DEPTH 2
// Port-facing units ignore what units behind them send for this many
// cycles after the port reset falls, while the copies still clear them
`define DFC_RST_TAIL 2

// Header metadata carried beside every header
`define DFC_META_PORT 0
`define DFC_META_EPOCH 1
`define DFC_META_SEQ 2
`define DFC_META_TS 18
`define DFC_META_FRAME_ERR 82
`define DFC_META_ENDED 83
`define DFC_META_WIN 84
`define DFC_META_WIN_W 8
`define DFC_META_LEN 92
`define DFC_META_LEN_EST 106
`define DFC_META_W 107

// Header vector: 160 bytes, byte i at hv[8*i +: 8], fields in network order
`define DFC_HV_BYTES 160
`define DFC_HV_W 1280
// Layer blocks: outer at 0, inner at 72
`define DFC_HV_OUTER 0
`define DFC_HV_INNER 72
`define DFC_HV_BLOCK_BYTES 72
// Offsets inside a layer block (bytes)
`define DFC_L_DMAC 0
`define DFC_L_SMAC 6
`define DFC_L_VLAN0 12
`define DFC_L_VLAN1 14
`define DFC_L_ETYPE 16
`define DFC_L_PROTO 18
`define DFC_L_TOS 19
`define DFC_L_TTL 20
`define DFC_L_L3INFO 21
`define DFC_L_FRAG 22
`define DFC_L_FLOWLABEL 24
`define DFC_L_SRC 28
`define DFC_L_DST 44
`define DFC_L_SPORT 60
`define DFC_L_DPORT 62
`define DFC_L_TCPFLAGS 64
`define DFC_L_ICMPTYPE 65
`define DFC_L_ICMPCODE 66
`define DFC_L_L4TYPE 67
`define DFC_L_IPLEN 68
// Tunnel and global fields
`define DFC_HV_TUN_TYPE 144
`define DFC_HV_TUN_ID 148
`define DFC_HV_PFLAGS 152
`define DFC_HV_FRAME_LEN 154

// L3 info byte bits
`define DFC_L3I_IPV4 0
`define DFC_L3I_IPV6 1
`define DFC_L3I_FRAG 2
`define DFC_L3I_OPTS 3
`define DFC_L3I_VLANS 4
`define DFC_L3I_EXT 6
`define DFC_L3I_FIRST_FRAG 7

// L4 type codes
`define DFC_L4_NONE 8'd0
`define DFC_L4_TCP 8'd1
`define DFC_L4_UDP 8'd2
`define DFC_L4_SCTP 8'd3
`define DFC_L4_ICMP 8'd4
`define DFC_L4_ICMP6 8'd5
`define DFC_L4_OTHER 8'd6

// Tunnel type codes
`define DFC_TUN_NONE 8'd0
`define DFC_TUN_VXLAN 8'd1
`define DFC_TUN_GENEVE 8'd2
`define DFC_TUN_GRE 8'd3
`define DFC_TUN_GTPU 8'd4

// Parser step kinds
`define DFC_KIND_W 4
`define DFC_KIND_NONE 4'd0
`define DFC_KIND_ETH 4'd1
`define DFC_KIND_IPV4 4'd2
`define DFC_KIND_IPV6 4'd3
`define DFC_KIND_IP_ANY 4'd4
`define DFC_KIND_EXT 4'd5
`define DFC_KIND_L4 4'd6
`define DFC_KIND_L4_OPAQUE 4'd7
`define DFC_KIND_UDP_PAYLOAD 4'd8
`define DFC_KIND_GRE 4'd9
`define DFC_KIND_GTPU_EXT 4'd10

// Parse flags (16 bits at DFC_HV_PFLAGS, bit numbers of the 16-bit field)
`define DFC_PF_PARSE_ERR 0
`define DFC_PF_FRAME_ERR 1
`define DFC_PF_LEN_EST 2
`define DFC_PF_TUNNEL 3
`define DFC_PF_INNER_L2 4
`define DFC_PF_INNER_L3 5
`define DFC_PF_OUTER_L4 6
`define DFC_PF_INNER_L4 7
`define DFC_PF_OUTER_L3 8
// Header vector bit of parse flag F, the field being stored high byte first
`define DFC_PF_HV_BIT(F) (8 * (`DFC_HV_PFLAGS + 1 - (F) / 8) + (F) % 8)

// Tunnel UDP ports after reset
`define DFC_VXLAN_PORT 16'd4789
`define DFC_GENEVE_PORT 16'd6081
`define DFC_GTPU_PORT 16'd2152

// Class codes: 16 bytes, one table or range field per byte, zero-extended
`define DFC_CLS_BYTES 16
`define DFC_CLS_W 128
`define DFC_LPM_TABLES 12
`define DFC_LPM_ENTRIES 32
`define DFC_RNG_FIELDS 2
`define DFC_RNG_ENTRIES 16
`define DFC_CLS_O_ETYPE 0
`define DFC_CLS_O_PROTO 1
`define DFC_CLS_O_DSCP 2
`define DFC_CLS_I_ETYPE 3
`define DFC_CLS_I_PROTO 4
`define DFC_CLS_I_DSCP 5
`define DFC_CLS_V4_SRC 6
`define DFC_CLS_V4_DST 7
`define DFC_CLS_V6_SRC 8
`define DFC_CLS_V6_DST 9
`define DFC_CLS_TUN_ID 10
`define DFC_CLS_TUN_DST 11
`define DFC_CLS_SPORT 12
`define DFC_CLS_DPORT 13

// Class code widths
`define DFC_CLSW_ETYPE 4
`define DFC_CLSW_PROTO 4
`define DFC_CLSW_DSCP 3
`define DFC_CLSW_ADDR 8
`define DFC_CLSW_TUN 6
`define DFC_CLSW_RNG 5

// Short field vector for wildcard nibble selectors: 32 bytes, 64 nibbles
`define DFC_SFV_BYTES 32
`define DFC_SFV_W 256
`define DFC_SFV_CLS 0
`define DFC_SFV_SPORT 16
`define DFC_SFV_DPORT 18
`define DFC_SFV_TCPFLAGS 20
`define DFC_SFV_ICMPTYPE 21
`define DFC_SFV_ICMPCODE 22
`define DFC_SFV_L4TYPE 23
`define DFC_SFV_L3INFO 24
`define DFC_SFV_PFLAGS 25
`define DFC_SFV_TUN_TYPE 27
`define DFC_SFV_O_DPORT 28
`define DFC_SFV_O_L4TYPE 30
`define DFC_SFV_O_L3INFO 31

// Key space for exact byte selectors: header vector then class codes
`define DFC_KSP_BYTES 176
`define DFC_KSP_W 1408

// Group profiles
`define DFC_GROUPS 16
`define DFC_GROUP_W 4
`define DFC_EX_KEY_W 320
`define DFC_EX_SEL_N 39
`define DFC_EX_SEL_W 8
`define DFC_WC_KEY_W 96
`define DFC_WC_SEL_N 23
`define DFC_WC_SEL_W 6
`define DFC_PROF_BSEL 0
`define DFC_PROF_MASK 312
`define DFC_PROF_NSEL 624
`define DFC_PROF_EXEN 762
`define DFC_PROF_W 763

// Wildcard memory
`define DFC_WC_STRIDES 24
`define DFC_WC_ROWS 16
`define DFC_WC_SEG_RULES 64
`define DFC_WC_SPARE_SEGS 2

// Exact table entry: key, action, bucket index in the other table
`define DFC_EX_WAYS 4
`define DFC_EX_STASH 16
`define DFC_EX_ALT_W 10
`define DFC_EXE_KEY 0
`define DFC_EXE_ACT 320
`define DFC_EXE_ALT 416
`define DFC_EXE_W 432

// Action (96 bits)
`define DFC_ACT_W 96
`define DFC_ACT_FATE 0
`define DFC_ACT_FATE_W 2
`define DFC_ACT_QUEUE 2
`define DFC_ACT_QUEUE_W 12
`define DFC_ACT_MARK_V 14
`define DFC_ACT_MARK 15
`define DFC_ACT_JUMP_V 47
`define DFC_ACT_JUMP_STAGE 48
`define DFC_ACT_JUMP_STAGE_W 2
`define DFC_ACT_JUMP_GROUP 50
`define DFC_ACT_CNT_V 54
`define DFC_ACT_CNT 55
`define DFC_ACT_CNT_W 14
// Counter bank in the top bits of the counter field
`define DFC_ACT_CNT_BANK 67
`define DFC_ACT_CNT_BANK_W 2
`define DFC_ACT_MTR_V 69
`define DFC_ACT_MTR 70
`define DFC_ACT_MTR_W 10
`define DFC_ACT_EDIT_V 80
`define DFC_ACT_EDIT 81
`define DFC_ACT_EDIT_W 12
`define DFC_ACT_RSVD 93

// Action fates
`define DFC_FATE_NONE 2'd0
`define DFC_FATE_DROP 2'd1
`define DFC_FATE_QUEUE 2'd2
`define DFC_FATE_RSS 2'd3

// Lookup state carried between stages
`define DFC_LS_ACTIVE 0
`define DFC_LS_STAGE 1
`define DFC_LS_GROUP 3
`define DFC_LS_FATE 7
`define DFC_LS_QUEUE 9
`define DFC_LS_MARK_V 21
`define DFC_LS_MARK 22
`define DFC_LS_MTR_V 54
`define DFC_LS_MTR 55
`define DFC_LS_EDIT_V 65
`define DFC_LS_EDIT 66
`define DFC_LS_CNT_V 78
`define DFC_LS_CNT 82
`define DFC_LS_CNT_IDX_W 12
`define DFC_LS_W 130

// Result record (128 bits)
`define DFC_RES_RSS_HASH 0
`define DFC_RES_MARK 32
`define DFC_RES_SEQ 64
`define DFC_RES_QUEUE 80
`define DFC_RES_FATE 92
`define DFC_RES_COLOR 94
`define DFC_RES_EDIT 96
`define DFC_RES_EDIT_V 108
`define DFC_RES_MARK_V 109
`define DFC_RES_RSS_V 110
`define DFC_RES_PORT 111
`define DFC_RES_FLAGS 112
`define DFC_RES_EPOCH 120

// Result fates
`define DFC_RFATE_PASS 2'd0
`define DFC_RFATE_DROP 2'd1
`define DFC_RFATE_QUEUE 2'd2
`define DFC_RFATE_RSS 2'd3

// Result flag bits (byte at DFC_RES_FLAGS)
`define DFC_RF_FRAME_ERR 0
`define DFC_RF_PARSE_ERR 1
`define DFC_RF_LEN_EST 2
`define DFC_RF_TUNNEL 3

// Meter colors
`define DFC_COLOR_NONE 2'd0
`define DFC_COLOR_GREEN 2'd1
`define DFC_COLOR_YELLOW 2'd2
`define DFC_COLOR_RED 2'd3

// Command header (low 64 bits of beat 0)
`define DFC_CMD_OPCODE 0
`define DFC_CMD_OPCODE_W 8
`define DFC_CMD_BEATS 8
`define DFC_CMD_BEATS_W 8
`define DFC_CMD_TAG 16
`define DFC_CMD_TAG_W 16
`define DFC_CMD_STAGE 32
`define DFC_CMD_STAGE_W 2
`define DFC_CMD_ARGS 64

// Command arguments, bits of beat 0 unless a later beat is named
// PROFILE and DEFAULT
`define DFC_CMD_GROUP 64
`define DFC_CMD_GROUP_W 4
// PROFILE, beats 1 to 3
`define DFC_CMD_PROF_BITS 0
`define DFC_CMD_PROF_BITS_W 768
// DEFAULT
`define DFC_CMD_DEF_ACTION 96
`define DFC_CMD_DEF_ACTION_W 96
// LPM_WRITE and LPM_DELETE
`define DFC_CMD_LPM_TABLE 64
`define DFC_CMD_LPM_TABLE_W 4
`define DFC_CMD_LPM_ENTRY 72
`define DFC_CMD_LPM_ENTRY_W 5
`define DFC_CMD_LPM_LENGTH 80
`define DFC_CMD_LPM_LENGTH_W 8
`define DFC_CMD_LPM_CLASS 88
`define DFC_CMD_LPM_CLASS_W 8
`define DFC_CMD_LPM_VALUE 96
`define DFC_CMD_LPM_VALUE_W 128
// RNG_WRITE and RNG_DELETE
`define DFC_CMD_RNG_FIELD 64
`define DFC_CMD_RNG_ENTRY 72
`define DFC_CMD_RNG_ENTRY_W 4
`define DFC_CMD_RNG_CLASS 80
`define DFC_CMD_RNG_CLASS_W 8
`define DFC_CMD_RNG_LOW 96
`define DFC_CMD_RNG_LOW_W 16
`define DFC_CMD_RNG_HIGH 112
`define DFC_CMD_RNG_HIGH_W 16
// WC_BURST and WC_DELETE
`define DFC_CMD_WC_SEGMENT 64
`define DFC_CMD_WC_SEGMENT_W 5
`define DFC_CMD_WC_FIRST_RULE 72
`define DFC_CMD_WC_FIRST_RULE_W 6
`define DFC_CMD_WC_N 80
`define DFC_CMD_WC_N_W 7
`define DFC_CMD_WC_RULE_MASK 128
`define DFC_CMD_WC_RULE_MASK_W 64
// WC_BURST rule beats: value and mask in beat 2i+1, action in beat 2i+2
`define DFC_CMD_WC_VALUE 0
`define DFC_CMD_WC_VALUE_W 96
`define DFC_CMD_WC_MASK 96
`define DFC_CMD_WC_MASK_W 96
`define DFC_CMD_WC_ACTION 0
`define DFC_CMD_WC_ACTION_W 96
// WC_SEGSWAP
`define DFC_CMD_WC_POSITION_A 64
`define DFC_CMD_WC_POSITION_A_W 5
`define DFC_CMD_WC_POSITION_B 72
`define DFC_CMD_WC_POSITION_B_W 5
// EX_INSERT and EX_DELETE: key bits 191:0 in beat 0, key bits 319:192 and
// the action in beat 1
`define DFC_CMD_EX_KEY_LOW 64
`define DFC_CMD_EX_KEY_LOW_W 192
`define DFC_CMD_EX_KEY_HIGH 0
`define DFC_CMD_EX_KEY_HIGH_W 128
`define DFC_CMD_EX_ACTION 128
`define DFC_CMD_EX_ACTION_W 96
// COMMIT
`define DFC_CMD_COMMIT_TIME 64
`define DFC_CMD_COMMIT_TIME_W 64
// CNT_READ
`define DFC_CMD_CNT_BANK 64
`define DFC_CMD_CNT_BANK_W 2
`define DFC_CMD_CNT_INDEX 72
`define DFC_CMD_CNT_INDEX_W 12
`define DFC_CMD_CNT_CLEAR 88
// MTR_CONFIG and MTR_READ
`define DFC_CMD_MTR_METER 64
`define DFC_CMD_MTR_METER_W 16
`define DFC_CMD_MTR_AWARE 80
`define DFC_CMD_MTR_DROP 81
`define DFC_CMD_MTR_ENABLE 82
`define DFC_CMD_MTR_CONFIG 80
// MTR_CONFIG, beat 1
`define DFC_CMD_MTR_CIR 0
`define DFC_CMD_MTR_CIR_W 32
`define DFC_CMD_MTR_PIR 32
`define DFC_CMD_MTR_PIR_W 32
`define DFC_CMD_MTR_CBS 64
`define DFC_CMD_MTR_CBS_W 32
`define DFC_CMD_MTR_PBS 96
`define DFC_CMD_MTR_PBS_W 32
// RSS_KEY and RSS_TABLE
`define DFC_CMD_RSS_CONTEXT 64
`define DFC_CMD_RSS_CONTEXT_W 6
`define DFC_CMD_RSS_TYPE 72
`define DFC_CMD_RSS_TYPE_W 8
`define DFC_CMD_RSS_FIRST_ENTRY 72
`define DFC_CMD_RSS_FIRST_ENTRY_W 7
// RSS_KEY beats 1 and 2, RSS_TABLE beat 1
`define DFC_CMD_RSS_KEY 0
`define DFC_CMD_RSS_KEY_W 320
`define DFC_CMD_RSS_QUEUES 0
`define DFC_CMD_RSS_QUEUES_W 192

// Opcodes
`define DFC_OP_NOP 8'h01
`define DFC_OP_PROFILE 8'h10
`define DFC_OP_DEFAULT 8'h11
`define DFC_OP_LPM_WRITE 8'h20
`define DFC_OP_LPM_DELETE 8'h21
`define DFC_OP_RNG_WRITE 8'h22
`define DFC_OP_RNG_DELETE 8'h23
`define DFC_OP_WC_BURST 8'h30
`define DFC_OP_WC_DELETE 8'h31
`define DFC_OP_WC_SEGSWAP 8'h32
`define DFC_OP_EX_INSERT 8'h40
`define DFC_OP_EX_DELETE 8'h41
`define DFC_OP_COMMIT 8'h50
`define DFC_OP_CNT_READ 8'h60
`define DFC_OP_MTR_CONFIG 8'h61
`define DFC_OP_MTR_READ 8'h62
`define DFC_OP_RSS_KEY 8'h70
`define DFC_OP_RSS_TABLE 8'h71

// Completion record
`define DFC_CPL_OPCODE 0
`define DFC_CPL_STATUS 8
`define DFC_CPL_TAG 16
`define DFC_CPL_INFO 32
`define DFC_CPL_DATA 64

// Completion status codes
`define DFC_ST_W 8
`define DFC_ST_OK 8'd0
`define DFC_ST_BAD_OPCODE 8'd1
`define DFC_ST_BAD_BEATS 8'd2
`define DFC_ST_BAD_ARG 8'd3
`define DFC_ST_VISIBLE 8'd4
`define DFC_ST_EXISTS 8'd5
`define DFC_ST_MISSING 8'd6
`define DFC_ST_STASH_FULL 8'd7

// Update bus targets
`define DFC_TGT_W 3
`define DFC_TGT_COMPRESS 3'd0
`define DFC_TGT_KEYBUILD 3'd1
`define DFC_TGT_WCAM 3'd2
`define DFC_TGT_EXACT 3'd3
`define DFC_TGT_RESOLVE 3'd4
`define DFC_TGT_CNTMTR 3'd5
`define DFC_TGT_RSS 3'd6

// Update bus widths
`define DFC_UPD_OP_W 4
`define DFC_UPD_ADDR_W 16
`define DFC_UPD_MASK_W 64
`define DFC_UPD_DATA_W 1536
`define DFC_UPD_RSP_W 2048

// Update ops: compress
`define DFC_UOP_LPM_WRITE 4'd0
`define DFC_UOP_LPM_VIS 4'd1
`define DFC_UOP_RNG_WRITE 4'd2
`define DFC_UOP_RNG_VIS 4'd3
// Update ops: keybuild
`define DFC_UOP_PROF_WRITE 4'd0
// Update ops: wcam
`define DFC_UOP_WC_ROW 4'd0
`define DFC_UOP_WC_VIS 4'd1
`define DFC_UOP_WC_SEGSWAP 4'd2
// Update ops: exact
`define DFC_UOP_EX_SEARCH 4'd0
`define DFC_UOP_EX_WRITE 4'd1
`define DFC_UOP_EX_VIS 4'd2
`define DFC_UOP_EX_STASH_WR 4'd3
`define DFC_UOP_EX_STASH_VIS 4'd4
`define DFC_UOP_EX_READ 4'd5
`define DFC_UOP_EX_STASH_RD 4'd6
// Update ops: resolve
`define DFC_UOP_ACT_WRITE 4'd0
`define DFC_UOP_DEF_WRITE 4'd1
// Update ops: cntmtr
`define DFC_UOP_CNT_READ 4'd0
`define DFC_UOP_MTR_WRITE 4'd1
`define DFC_UOP_MTR_READ 4'd2
// Update ops: rss
`define DFC_UOP_RSS_KEY 4'd0
`define DFC_UOP_RSS_TABLE 4'd1

// Update fields: group profile and default
`define DFC_UPD_GROUP 0
`define DFC_UPD_GROUP_W 4
// Update fields: wildcard row and visibility, and segment swap positions
`define DFC_UPD_WC_ROW 0
`define DFC_UPD_WC_ROW_W 4
`define DFC_UPD_WC_SEGMENT 4
`define DFC_UPD_WC_SEGMENT_W 5
`define DFC_UPD_WC_POSITION_A 0
`define DFC_UPD_WC_POSITION_B 5
`define DFC_UPD_WC_POSITION_W 5
// Update fields: wildcard actions, four to a row, addressed by rule index
`define DFC_UPD_ACT_SLOT 0
`define DFC_UPD_ACT_SLOT_W 2
`define DFC_UPD_ACT_ROW 2
`define DFC_UPD_ACT_SEGMENT 6
// Visibility query address: a wildcard segment, or a prefix table or range
// field with the range bit set
`define DFC_UPD_VQ_W 5
`define DFC_UPD_VQ_SEGMENT 0
`define DFC_UPD_VQ_INDEX 0
`define DFC_UPD_VQ_INDEX_W 4
`define DFC_UPD_VQ_RANGE 4
// Update fields: compress LPM
`define DFC_UPD_LPM_ENTRY 0
`define DFC_UPD_LPM_ENTRY_W 5
`define DFC_UPD_LPM_TABLE 5
`define DFC_UPD_LPM_TABLE_W 4
`define DFC_UPD_LPM_VALUE 0
`define DFC_UPD_LPM_VALUE_W 128
`define DFC_UPD_LPM_LENGTH 128
`define DFC_UPD_LPM_LENGTH_W 8
`define DFC_UPD_LPM_CLASS 136
`define DFC_UPD_CLASS_W 8
`define DFC_UPD_LPM_DATA_W 144
// Update fields: compress range
`define DFC_UPD_RNG_ENTRY 0
`define DFC_UPD_RNG_ENTRY_W 4
`define DFC_UPD_RNG_FIELD 4
`define DFC_UPD_RNG_LOW 0
`define DFC_UPD_RNG_HIGH 16
`define DFC_UPD_RNG_BOUND_W 16
`define DFC_UPD_RNG_CLASS 32
// Update fields: exact address
`define DFC_UPD_EX_BUCKET 0
`define DFC_UPD_EX_BUCKET_W 10
`define DFC_UPD_EX_WAY 13
`define DFC_UPD_EX_WAY_W 2
`define DFC_UPD_EX_TABLE 15
`define DFC_UPD_EX_STASH 0
`define DFC_UPD_EX_STASH_W 4
// Exact read replies: a bucket word then two visibility bits per way, or a
// stash entry then its two bits
`define DFC_EXR_WORD 0
`define DFC_EXR_WORD_W (`DFC_EX_WAYS * `DFC_EXE_W)
`define DFC_EXR_WORD_VIS (`DFC_EX_WAYS * `DFC_EXE_W)
`define DFC_EXR_READ_W (`DFC_EX_WAYS * `DFC_EXE_W + 2 * `DFC_EX_WAYS)
`define DFC_EXR_ENTRY 0
`define DFC_EXR_ENTRY_VIS `DFC_EXE_W
`define DFC_EXR_STASH_RD_W (`DFC_EXE_W + 2)
`define DFC_EXR_SEARCH_W (`DFC_EXR_STASH_FREE + `DFC_EX_STASH)
// Exact insert and delete completion info: place, way, bucket or stash index
`define DFC_EXI_PLACE 0
`define DFC_EXI_WAY 2
`define DFC_EXI_INDEX 4
`define DFC_EXI_INDEX_W 12
`define DFC_EXI_TABLE0 2'd0
`define DFC_EXI_TABLE1 2'd1
`define DFC_EXI_STASH 2'd2
// Update fields: counter read
`define DFC_UPD_CNT_INDEX 0
`define DFC_UPD_CNT_INDEX_W 12
`define DFC_UPD_CNT_BANK 12
`define DFC_UPD_CNT_BANK_W 2
`define DFC_UPD_CNT_CLEAR 0
`define DFC_UPD_CNT_PACKETS 0
`define DFC_UPD_CNT_BYTES 64
// Update fields: meter write
`define DFC_UPD_MTR_METER 0
`define DFC_UPD_MTR_METER_W 10
`define DFC_UPD_MTR_CIR 0
`define DFC_UPD_MTR_PIR 32
`define DFC_UPD_MTR_CBS 64
`define DFC_UPD_MTR_PBS 96
`define DFC_UPD_MTR_AWARE 128
`define DFC_UPD_MTR_DROP 129
`define DFC_UPD_MTR_ENABLE 130

// Meter read reply on the update response
`define DFC_MTR_RSP_CIR 0
`define DFC_MTR_RSP_PIR 32
`define DFC_MTR_RSP_CBS 64
`define DFC_MTR_RSP_PBS 96
`define DFC_MTR_RSP_AWARE 128
`define DFC_MTR_RSP_DROP 129
`define DFC_MTR_RSP_ENABLE 130
`define DFC_MTR_RSP_TC 136
`define DFC_MTR_RSP_TP 192
`define DFC_MTR_RSP_TIME 248
`define DFC_MTR_RSP_W 312

// MTR_READ completion layout (bits of the beat)
`define DFC_CPL_MTR_ENABLE 32
`define DFC_CPL_MTR_AWARE 33
`define DFC_CPL_MTR_DROP 34
`define DFC_CPL_MTR_CIR 64
`define DFC_CPL_MTR_PIR 96
`define DFC_CPL_MTR_CBS 128
`define DFC_CPL_MTR_PBS 160
`define DFC_CPL_MTR_TC 64
`define DFC_CPL_MTR_TP 120
`define DFC_CPL_MTR_TIME 176
// Update fields: RSS
`define DFC_UPD_RSS_CONTEXT 0
`define DFC_UPD_RSS_CONTEXT_W 6
`define DFC_UPD_RSS_GROUP 6
`define DFC_UPD_RSS_GROUP_W 3
`define DFC_UPD_RSS_KEY 0
`define DFC_UPD_RSS_KEY_W 320
`define DFC_UPD_RSS_TYPE 320
`define DFC_UPD_RSS_TYPE_W 8
`define DFC_UPD_RSS_QUEUES 0
`define DFC_UPD_RSS_QUEUES_W 192

// Meter arithmetic (rates in bytes per ns with fraction bits, bursts in bytes)
`define DFC_MTR_RATE_W 32
`define DFC_MTR_BURST_W 32
`define DFC_MTR_FRAC_W 24
`define DFC_MTR_TOKEN_W (`DFC_MTR_BURST_W + `DFC_MTR_FRAC_W)
`define DFC_MTR_ELAPSED_W 40
`define DFC_MTR_SKEW_NS 1000

// Cuckoo mover limits
`define DFC_MOVER_NODES 64
`define DFC_MOVER_MOVES 8

// Exact search response fields
`define DFC_EXR_HIT 0
`define DFC_EXR_HIT_VIS 8
`define DFC_EXR_FREE 24
`define DFC_EXR_BKT0 32
`define DFC_EXR_BKT1 48
`define DFC_EXR_STASH_HIT 64
`define DFC_EXR_STASH_VIS 80
`define DFC_EXR_STASH_FREE 112

// Statistic events
`define DFC_EV_P0_STARTED 0
`define DFC_EV_P0_ACCEPTED 1
`define DFC_EV_P0_OVERFLOW 2
`define DFC_EV_P0_FRAME_ERR 3
`define DFC_EV_P0_PARSE_ERR 4
`define DFC_EV_P1_STARTED 5
`define DFC_EV_P1_ACCEPTED 6
`define DFC_EV_P1_OVERFLOW 7
`define DFC_EV_P1_FRAME_ERR 8
`define DFC_EV_P1_PARSE_ERR 9
`define DFC_EV_CMD_DONE 10
`define DFC_EV_CMD_ERR 11
`define DFC_EV_COMMIT 18
`define DFC_EV_EX_REFUSED 19
`define DFC_EV_W 20

// Interrupt status bits
`define DFC_IRQ_P0_OVERFLOW 0
`define DFC_IRQ_P1_OVERFLOW 1
`define DFC_IRQ_CMD_ERR 2
`define DFC_IRQ_EX_REFUSED 3
`define DFC_IRQ_P0_FRAME_ERR 4
`define DFC_IRQ_P1_FRAME_ERR 5
`define DFC_IRQ_P0_PARSE_ERR 6
`define DFC_IRQ_P1_PARSE_ERR 7
`define DFC_IRQ_W 8

`endif
