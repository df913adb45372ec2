/* Daphnite-FC register and record layout */

#ifndef DFC_REGS_H
#define DFC_REGS_H

/* Identification: "DFC" in [31:8], major version [7:4], minor version [3:0] */
#define DFC_ID_VALUE 0x44464310u
#define DFC_ID_MAJOR(id) (((id) >> 4) & 0xFu)
#define DFC_ID_MINOR(id) ((id) & 0xFu)

/* Register offsets */
#define DFC_REG_ID           0x000u
#define DFC_REG_BUILD        0x004u
#define DFC_REG_SIZES        0x008u
#define DFC_REG_IRQ_STATUS   0x010u
#define DFC_REG_IRQ_ENABLE   0x014u
#define DFC_REG_VXLAN_PORT   0x020u
#define DFC_REG_GENEVE_PORT  0x024u
#define DFC_REG_GTPU_PORT    0x028u
#define DFC_REG_PORT0_CFG    0x030u
#define DFC_REG_PORT1_CFG    0x034u
#define DFC_REG_PORT_CFG(p)  (0x030u + 4u * (p))
#define DFC_REG_DSCP_COLOR(i) (0x040u + 4u * (i))

/* Statistics */
#define DFC_REG_PORT_STATS(p) (0x100u + 0x20u * (p))
#define DFC_STAT_STARTED     0x00u
#define DFC_STAT_ACCEPTED    0x04u
#define DFC_STAT_OVERFLOW    0x08u
#define DFC_STAT_FRAME_ERR   0x0Cu
#define DFC_STAT_PARSE_ERR   0x10u
#define DFC_REG_CMD_DONE     0x140u
#define DFC_REG_CMD_ERR(s)   (0x144u + 4u * ((s) - 1u))
#define DFC_REG_COMMITS      0x160u
#define DFC_REG_EX_REFUSED   0x164u
#define DFC_REG_STASH_USED   0x168u
#define DFC_REG_STASH_HIGH   0x16Cu
#define DFC_REG_STASH_STAGE  0x170u

/* STASH_STAGE fields: entries in use in stage s */
#define DFC_STASH_STAGE(v, s) (((v) >> (8u * (s))) & 0x1Fu)

/* BUILD fields */
#define DFC_BUILD_STAGES(v)    ((v) & 0xFu)
#define DFC_BUILD_DIRECTION(v) (((v) >> 4) & 0xFu)
#define DFC_BUILD_L(v)         (((v) >> 8) & 0xFFu)

/* SIZES fields */
#define DFC_SIZES_WC_RULES(v)   ((v) & 0xFFFFu)
#define DFC_SIZES_EX_BUCKETS(v) (((v) >> 16) & 0xFFFFu)

/* PORTn_CFG fields */
#define DFC_PORT_CFG_GROUP_SHIFT 0
#define DFC_PORT_CFG_GROUP_MASK  0xFu
#define DFC_PORT_CFG_QUEUE_SHIFT 16
#define DFC_PORT_CFG_QUEUE_MASK  0xFFFu

/* Interrupt status bits */
#define DFC_IRQ_P0_OVERFLOW  0
#define DFC_IRQ_P1_OVERFLOW  1
#define DFC_IRQ_CMD_ERR      2
#define DFC_IRQ_EX_REFUSED   3
#define DFC_IRQ_P0_FRAME_ERR 4
#define DFC_IRQ_P1_FRAME_ERR 5
#define DFC_IRQ_P0_PARSE_ERR 6
#define DFC_IRQ_P1_PARSE_ERR 7

/* Reset values */
#define DFC_VXLAN_PORT_RESET  4789u
#define DFC_GENEVE_PORT_RESET 6081u
#define DFC_GTPU_PORT_RESET   2152u

/* Command header, bit offsets in beat 0 */
#define DFC_CMD_OPCODE 0
#define DFC_CMD_BEATS  8
#define DFC_CMD_TAG    16
#define DFC_CMD_STAGE  32
#define DFC_CMD_ARGS   64
#define DFC_CMD_BEAT_BITS 256

/* Opcodes */
#define DFC_OP_NOP        0x01u
#define DFC_OP_PROFILE    0x10u
#define DFC_OP_DEFAULT    0x11u
#define DFC_OP_LPM_WRITE  0x20u
#define DFC_OP_LPM_DELETE 0x21u
#define DFC_OP_RNG_WRITE  0x22u
#define DFC_OP_RNG_DELETE 0x23u
#define DFC_OP_WC_BURST   0x30u
#define DFC_OP_WC_DELETE  0x31u
#define DFC_OP_WC_SEGSWAP 0x32u
#define DFC_OP_EX_INSERT  0x40u
#define DFC_OP_EX_DELETE  0x41u
#define DFC_OP_COMMIT     0x50u
#define DFC_OP_CNT_READ   0x60u
#define DFC_OP_MTR_CONFIG 0x61u
#define DFC_OP_MTR_READ   0x62u
#define DFC_OP_RSS_KEY    0x70u
#define DFC_OP_RSS_TABLE  0x71u

/* Command arguments, bit offsets in beat 0 */
#define DFC_ARG_GROUP        64
#define DFC_ARG_DEFAULT_ACT  96
#define DFC_ARG_LPM_TABLE    64
#define DFC_ARG_LPM_ENTRY    72
#define DFC_ARG_LPM_LEN      80
#define DFC_ARG_LPM_CLASS    88
#define DFC_ARG_LPM_VALUE    96
#define DFC_ARG_RNG_FIELD    64
#define DFC_ARG_RNG_ENTRY    72
#define DFC_ARG_RNG_CLASS    80
#define DFC_ARG_RNG_LOW      96
#define DFC_ARG_RNG_HIGH     112
#define DFC_ARG_WC_SEGMENT   64
#define DFC_ARG_WC_FIRST     72
#define DFC_ARG_WC_COUNT     80
#define DFC_ARG_WC_MASK      128
#define DFC_ARG_SWAP_A       64
#define DFC_ARG_SWAP_B       72
#define DFC_ARG_EX_KEY_LO    64
#define DFC_ARG_EX_KEY_HI    0
#define DFC_ARG_EX_ACT       128
#define DFC_ARG_COMMIT_TIME  64
#define DFC_ARG_MTR_METER    64
#define DFC_ARG_MTR_CONFIG   80

/* Meter index of MTR_CONFIG and MTR_READ: 16 bits, BAD_ARG from DFC_MTR_METERS up */
#define DFC_ARG_MTR_METER_BITS 16
#define DFC_MTR_METERS         1024u

/* Burst rule beats: value and mask in the odd beat, action in the even beat */
#define DFC_BURST_VALUE 0
#define DFC_BURST_MASK  96

/* Beat counts */
#define DFC_BEATS_PROFILE   4
#define DFC_BEATS_EX        2
#define DFC_BEATS_BURST(n)  (1 + 2 * (n))

/* Completion record */
#define DFC_CPL_OPCODE 0
#define DFC_CPL_STATUS 8
#define DFC_CPL_TAG    16
#define DFC_CPL_INFO   32
#define DFC_CPL_DATA   64

/* Completion status */
#define DFC_ST_OK         0u
#define DFC_ST_BAD_OPCODE 1u
#define DFC_ST_BAD_BEATS  2u
#define DFC_ST_BAD_ARG    3u
#define DFC_ST_VISIBLE    4u
#define DFC_ST_EXISTS     5u
#define DFC_ST_MISSING    6u
#define DFC_ST_STASH_FULL 7u

/* Exact insert and delete info */
#define DFC_EXI_PLACE  0
#define DFC_EXI_WAY    2
#define DFC_EXI_INDEX  4
#define DFC_EXI_TABLE0 0u
#define DFC_EXI_TABLE1 1u
#define DFC_EXI_STASH  2u

/* Meter read completion, bit offsets in the record */
#define DFC_CPL_MTR_ENABLE 32
#define DFC_CPL_MTR_AWARE  33
#define DFC_CPL_MTR_DROP   34
#define DFC_CPL_MTR_CIR    64
#define DFC_CPL_MTR_PIR    96
#define DFC_CPL_MTR_CBS    128
#define DFC_CPL_MTR_PBS    160
#define DFC_CPL_MTR_TC     64
#define DFC_CPL_MTR_TP     120
#define DFC_CPL_MTR_TIME   176
#define DFC_MTR_TOKEN_BITS 56
#define DFC_MTR_FRAC_BITS  24

/* Action, 96 bits */
#define DFC_ACT_FATE       0
#define DFC_ACT_QUEUE      2
#define DFC_ACT_QUEUE_W    12
#define DFC_ACT_MARK_V     14
#define DFC_ACT_MARK       15
#define DFC_ACT_JUMP_V     47
#define DFC_ACT_JUMP_STAGE 48
#define DFC_ACT_JUMP_GROUP 50
#define DFC_ACT_CNT_V      54
#define DFC_ACT_CNT        55
#define DFC_ACT_MTR_V      69
#define DFC_ACT_MTR        70
#define DFC_ACT_EDIT_V     80
#define DFC_ACT_EDIT       81

#define DFC_FATE_NONE  0u
#define DFC_FATE_DROP  1u
#define DFC_FATE_QUEUE 2u
#define DFC_FATE_RSS   3u

/* Profile */
#define DFC_PROF_BSEL  0
#define DFC_PROF_MASK  312
#define DFC_PROF_NSEL  624
#define DFC_PROF_EXEN  762
#define DFC_PROF_BITS  768
#define DFC_EX_SEL_N   39
#define DFC_WC_SEL_N   23
#define DFC_KSP_BYTES  176

/* Header vector, byte offsets in the key space */
#define DFC_HV_BYTES       160
#define DFC_HV_OUTER       0
#define DFC_HV_INNER       72
#define DFC_HV_BLOCK_BYTES 72
#define DFC_HV_TUN_TYPE    144
#define DFC_HV_TUN_ID      148
#define DFC_HV_PFLAGS      152
#define DFC_HV_FRAME_LEN   154

/* Layer block, byte offsets from DFC_HV_OUTER or DFC_HV_INNER */
#define DFC_L_DMAC      0
#define DFC_L_SMAC      6
#define DFC_L_VLAN0     12
#define DFC_L_VLAN1     14
#define DFC_L_ETYPE     16
#define DFC_L_PROTO     18
#define DFC_L_TOS       19
#define DFC_L_TTL       20
#define DFC_L_L3INFO    21
#define DFC_L_FRAG      22
#define DFC_L_FLOWLABEL 24
#define DFC_L_SRC       28
#define DFC_L_DST       44
#define DFC_L_SPORT     60
#define DFC_L_DPORT     62
#define DFC_L_TCPFLAGS  64
#define DFC_L_ICMPTYPE  65
#define DFC_L_ICMPCODE  66
#define DFC_L_L4TYPE    67
#define DFC_L_IPLEN     68

/* L3 info bits, the VLAN tag count in [5:4] */
#define DFC_L3I_IPV4       0
#define DFC_L3I_IPV6       1
#define DFC_L3I_FRAG       2
#define DFC_L3I_OPTS       3
#define DFC_L3I_VLANS      4
#define DFC_L3I_EXT        6
#define DFC_L3I_FIRST_FRAG 7

/* L4 types */
#define DFC_L4_NONE  0u
#define DFC_L4_TCP   1u
#define DFC_L4_UDP   2u
#define DFC_L4_SCTP  3u
#define DFC_L4_ICMP  4u
#define DFC_L4_ICMP6 5u
#define DFC_L4_OTHER 6u

/* Tunnel types */
#define DFC_TUN_NONE   0u
#define DFC_TUN_VXLAN  1u
#define DFC_TUN_GENEVE 2u
#define DFC_TUN_GRE    3u
#define DFC_TUN_GTPU   4u

/* Parse flag bits */
#define DFC_PF_PARSE_ERR 0
#define DFC_PF_FRAME_ERR 1
#define DFC_PF_LEN_EST   2
#define DFC_PF_TUNNEL    3
#define DFC_PF_INNER_L2  4
#define DFC_PF_INNER_L3  5
#define DFC_PF_OUTER_L4  6
#define DFC_PF_INNER_L4  7
#define DFC_PF_OUTER_L3  8

/* Class code bytes */
#define DFC_CLS_BYTES   16
#define DFC_CLS_O_ETYPE 0
#define DFC_CLS_O_PROTO 1
#define DFC_CLS_O_DSCP  2
#define DFC_CLS_I_ETYPE 3
#define DFC_CLS_I_PROTO 4
#define DFC_CLS_I_DSCP  5
#define DFC_CLS_V4_SRC  6
#define DFC_CLS_V4_DST  7
#define DFC_CLS_V6_SRC  8
#define DFC_CLS_V6_DST  9
#define DFC_CLS_TUN_ID  10
#define DFC_CLS_TUN_DST 11
#define DFC_CLS_SPORT   12
#define DFC_CLS_DPORT   13

/* Short field vector, byte offsets */
#define DFC_SFV_BYTES    32
#define DFC_SFV_CLS      0
#define DFC_SFV_SPORT    16
#define DFC_SFV_DPORT    18
#define DFC_SFV_TCPFLAGS 20
#define DFC_SFV_ICMPTYPE 21
#define DFC_SFV_ICMPCODE 22
#define DFC_SFV_L4TYPE   23
#define DFC_SFV_L3INFO   24
#define DFC_SFV_PFLAGS   25
#define DFC_SFV_TUN_TYPE 27
#define DFC_SFV_O_DPORT  28
#define DFC_SFV_O_L4TYPE 30
#define DFC_SFV_O_L3INFO 31

/* Result record, 128 bits */
#define DFC_RES_RSS_HASH 0
#define DFC_RES_MARK     32
#define DFC_RES_SEQ      64
#define DFC_RES_QUEUE    80
#define DFC_RES_FATE     92
#define DFC_RES_COLOR    94
#define DFC_RES_EDIT     96
#define DFC_RES_EDIT_V   108
#define DFC_RES_MARK_V   109
#define DFC_RES_RSS_V    110
#define DFC_RES_PORT     111
#define DFC_RES_FLAGS    112
#define DFC_RES_EPOCH    120

#define DFC_RFATE_PASS  0u
#define DFC_RFATE_DROP  1u
#define DFC_RFATE_QUEUE 2u
#define DFC_RFATE_RSS   3u

#define DFC_RF_FRAME_ERR 0
#define DFC_RF_PARSE_ERR 1
#define DFC_RF_LEN_EST   2
#define DFC_RF_TUNNEL    3

#endif
