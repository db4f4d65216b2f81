#ifndef HM_PSFP_REGS_H
#define HM_PSFP_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define HM_REG_ID                                0x0000u
#define HM_REG_STATUS                            0x0004u
#define HM_REG_INT_STATUS                        0x0008u
#define HM_REG_INT_ENABLE                        0x000Cu
#define HM_REG_CMD                               0x0010u
#define HM_REG_CMD_INDEX                         0x0014u
#define HM_REG_CMD_STATUS                        0x0018u
#define HM_REG_ECC_INJECT                        0x001Cu
#define HM_REG_MALFORMED_COUNT                   0x0020u
#define HM_REG_RANGE_COUNT                       0x0024u
#define HM_REG_MULTI_HIT_COUNT                   0x0028u
#define HM_REG_ECC_CORR_COUNT                    0x002Cu
#define HM_REG_ECC_UNCORR_COUNT                  0x0030u
#define HM_REG_ECC_LAST                          0x0034u
#define HM_REG_SEQ_TICK                          0x0038u
#define HM_REG_SEQ_TICK_COUNT                    0x003Cu
#define HM_REG_DATA(k)                           (0x0040u + 4u * (k))
#define HM_REG_ATS_INC                           0x0080u
#define HM_REG_ATS_TIME_LO                       0x0084u
#define HM_REG_ATS_TIME_MID                      0x0088u
#define HM_REG_ATS_TIME_HI                       0x008Cu
#define HM_REG_PORT_CFG(p)                       (0x0100u + 4u * (p))

#define HM_ID_VALUE                              0x484D5046u
#define HM_DATA_WORDS                            16u
#define HM_DATA_BITS                             512u
#define HM_NUM_PORTS                             12u

/* STATUS */
#define HM_STATUS_INIT_DONE                      (1u << 0)
#define HM_STATUS_CMD_BUSY                       (1u << 1)

/* CMD */
#define HM_CMD_OP_LSB                            0u
#define HM_CMD_OP_WIDTH                          4u
#define HM_CMD_TBL_LSB                           8u
#define HM_CMD_TBL_WIDTH                         5u
#define HM_CMD_VALUE(op, tbl)                    ((((uint32_t)(tbl) & 0x1Fu) << 8) | ((uint32_t)(op) & 0xFu))

/* CMD_INDEX */
#define HM_CMD_INDEX_WIDTH                       16u

/* CMD_STATUS */
#define HM_CMD_STATUS_BUSY                       (1u << 0)
#define HM_CMD_STATUS_ERR_LSB                    4u
#define HM_CMD_STATUS_ERR_WIDTH                  3u

/* ECC_INJECT */
#define HM_ECC_INJECT_WIDTH                      2u

/* ECC_LAST */
#define HM_ECC_LAST_UNCORR                       (1u << 31)
#define HM_ECC_LAST_CORR                         (1u << 30)
#define HM_ECC_LAST_TBL_LSB                      16u
#define HM_ECC_LAST_TBL_WIDTH                    5u
#define HM_ECC_LAST_INDEX_LSB                    0u
#define HM_ECC_LAST_INDEX_WIDTH                  16u

/* SEQ_TICK, cycles per recovery tick less one; a smaller write is taken as the minimum */
#define HM_SEQ_TICK_WIDTH                        16u
#define HM_SEQ_TICK_MIN                          95u
#define HM_SEQ_TICK_RESET                        95u

/* ATS_INC, ATS time per cycle in units of 2^-20 ns; a write outside the range
 * is taken as the nearest bound */
#define HM_ATS_INC_MIN                           1048576u
#define HM_ATS_INC_MAX                           33554431u
#define HM_ATS_INC_RESET                         10922667u

/* ATS_TIME_LO/MID/HI, the 72-bit ATS time in units of 2^-20 ns. A read of LO
 * keeps bits 71..32 for the next reads of MID and HI. A write of HI loads the
 * time from the LO and MID words written before it. */
#define HM_ATS_TIME_BITS                         72u
#define HM_ATS_TIME_FRAC_BITS                    20u
#define HM_ATS_TIME_HI_WIDTH                     8u

/* PORT_CFG, port_cfg_t */
#define HM_PORT_CFG_BITS                         27u
#define HM_PORT_CFG_FN_OTHER_LSB                 25u
#define HM_PORT_CFG_FN_OTHER_WIDTH               2u
#define HM_PORT_CFG_FN_IPV4_LSB                  23u
#define HM_PORT_CFG_FN_IPV4_WIDTH                2u
#define HM_PORT_CFG_FN_IPV6_LSB                  21u
#define HM_PORT_CFG_FN_IPV6_WIDTH                2u
#define HM_PORT_CFG_IP_MASK_LSB                  13u
#define HM_PORT_CFG_IP_MASK_WIDTH                8u
#define HM_PORT_CFG_DEFAULT_VALID_LSB            12u
#define HM_PORT_CFG_DEFAULT_VALID_WIDTH          1u
#define HM_PORT_CFG_DEFAULT_HANDLE_LSB           0u
#define HM_PORT_CFG_DEFAULT_HANDLE_WIDTH         12u

/* Identification functions */
#define HM_SID_FN_OFF                            0u
#define HM_SID_FN_NULL                           1u
#define HM_SID_FN_SMAC                           2u
#define HM_SID_FN_IP                             3u

/* IP key field mask bits */
#define HM_IPM_DA                                (1u << 0)
#define HM_IPM_VID                               (1u << 1)
#define HM_IPM_SRC_IP                            (1u << 2)
#define HM_IPM_DST_IP                            (1u << 3)
#define HM_IPM_DSCP                              (1u << 4)
#define HM_IPM_PROTO                             (1u << 5)
#define HM_IPM_SRC_PORT                          (1u << 6)
#define HM_IPM_DST_PORT                          (1u << 7)

/* INTERRUPT CAUSES, bits of INT_STATUS and INT_ENABLE */
#define HM_IRQ_MALFORMED                         (1u << 0)
#define HM_IRQ_RANGE                             (1u << 1)
#define HM_IRQ_MULTI_HIT                         (1u << 2)
#define HM_IRQ_ECC_CORR                          (1u << 3)
#define HM_IRQ_ECC_UNCORR                        (1u << 4)
#define HM_IRQ_CMD_DONE                          (1u << 5)
#define HM_IRQ_CMD_ERR                           (1u << 6)
#define HM_IRQ_BLOCKED                           (1u << 7)
#define HM_IRQ_GATE_LATCH                        (1u << 8)
#define HM_IRQ_MARK_RED                          (1u << 9)
#define HM_IRQ_GATE_CHANGE                       (1u << 10)
#define HM_IRQ_PTP_STEP                          (1u << 11)
#define HM_IRQ_LATENT                            (1u << 12)
#define HM_IRQ_ATS_DISCARD                       (1u << 13)
#define HM_IRQ_ALL                               0x3FFFu

/* TABLE COMMANDS */
#define HM_CMD_NOP                               0u
#define HM_CMD_READ                              1u
#define HM_CMD_WRITE                             2u
#define HM_CMD_COMMIT                            3u
#define HM_CMD_CLEAR                             4u
#define HM_CMD_READ_CLEAR                        5u
#define HM_CMD_CHANGE                            6u
#define HM_CMD_CANCEL                            7u
#define HM_CMD_LOOKUP                            8u
#define HM_CMD_RESET                             9u

#define HM_TBL_SID_WAY                           0u
#define HM_TBL_SID_CAM                           1u
#define HM_TBL_FILTER_IDX                        2u
#define HM_TBL_FILTER                            3u
#define HM_TBL_METER_CFG                         4u
#define HM_TBL_METER_ST                          5u
#define HM_TBL_GATE_ADMIN                        6u
#define HM_TBL_GATE_OPER                         7u
#define HM_TBL_GATE_CFG                          8u
#define HM_TBL_GATE_ST                           9u
#define HM_TBL_FILTER_CNT                        10u
#define HM_TBL_METER_CNT                         11u

/* Table codes seen only in ECC_LAST (no host command) */
#define HM_TBL_GATE_WIN                          12u
#define HM_TBL_GATE_CNT                          13u
#define HM_TBL_GATE_ENG                          14u

#define HM_TBL_SEQ_MAP                           15u
#define HM_TBL_SEQ_CFG                           16u
#define HM_TBL_SEQ_ST                            17u
#define HM_TBL_SEQ_CNT                           18u
#define HM_TBL_ATS_CFG                           19u
#define HM_TBL_ATS_ST                            20u
#define HM_TBL_ATS_GRP_CFG                       21u
#define HM_TBL_ATS_GRP_ST                        22u
#define HM_TBL_ATS_CNT                           23u
#define HM_TBL_ENV_CFG                           24u
#define HM_TBL_ENV_ST                            25u

/* Row indices */
#define HM_SID_WAY_INDEX(way, row, rows)         ((way) * (rows) + (row))
#define HM_FILTER_IDX_INDEX(handle, pcp)         ((handle) * 8u + (pcp))
#define HM_GATE_LIST_INDEX(gate, entry, len)     ((gate) * (len) + (entry))
#define HM_FILTER_CNT_INDEX(filter, counter)     ((filter) * 8u + (counter))
#define HM_METER_CNT_INDEX(meter, color)         ((meter) * 4u + (color))
#define HM_SEQ_CNT_INDEX(func, counter)          ((func) * 8u + (counter))
#define HM_ATS_CNT_INDEX(sched, counter)         ((sched) * 2u + (counter))
#define HM_ENV_ST_INDEX(env, part)               ((env) * 2u + (part))

/* Envelope groups: meter 4e + k is member k of group e, with rank 4 - k */
#define HM_ENV_RANKS                             4u
#define HM_ENV_MEMBER(env, k)                    ((env) * 4u + (k))
#define HM_ENV_ST_PART_BUCKETS                   0u
#define HM_ENV_ST_PART_TIME                      1u

#define HM_FCNT_MATCH                            0u
#define HM_FCNT_PASS                             1u
#define HM_FCNT_NOT_PASS                         2u
#define HM_FCNT_SDU_PASS                         3u
#define HM_FCNT_SDU_FAIL                         4u
#define HM_FCNT_RED                              5u
#define HM_COLOR_GREEN                           0u
#define HM_COLOR_YELLOW                          1u
#define HM_COLOR_RED                             2u
#define HM_SCNT_PASSED                           0u
#define HM_SCNT_DISCARDED                        1u
#define HM_SCNT_OUT_OF_ORDER                     2u
#define HM_SCNT_ROGUE                            3u
#define HM_SCNT_LOST                             4u
#define HM_SCNT_TAGLESS                          5u
#define HM_SCNT_RESETS                           6u
#define HM_SCNT_LATENT_RESETS                    7u
#define HM_ACNT_PASSED                           0u
#define HM_ACNT_RESIDENCE                        1u

/* Drop reasons of a result */
#define HM_REASON_NONE                           0u
#define HM_REASON_MALFORMED                      1u
#define HM_REASON_ECC                            2u
#define HM_REASON_BLOCKED                        3u
#define HM_REASON_SDU                            4u
#define HM_REASON_GATE_LATCH                     5u
#define HM_REASON_GATE_CLOSED                    6u
#define HM_REASON_OCTETS                         7u
#define HM_REASON_RED                            8u
#define HM_REASON_YELLOW                         9u
#define HM_REASON_DUPLICATE                      10u
#define HM_REASON_ROGUE                          11u
#define HM_REASON_TAGLESS                        12u
#define HM_REASON_RESIDENCE                      13u

/* Command errors, CMD_STATUS[6:4] */
#define HM_CERR_NONE                             0u
#define HM_CERR_TABLE                            1u
#define HM_CERR_INDEX                            2u
#define HM_CERR_OP                               3u
#define HM_CERR_RANGE                            4u
#define HM_CERR_PENDING                          5u
#define HM_CERR_TOO_LATE                         6u

/* Limits refused with HM_CERR_RANGE */
#define HM_RATE_MAX                              40000000000ull
#define HM_BURST_MAX                             16777216u
#define HM_GATE_INTERVAL_MIN                     2000u
#define HM_GATE_CYCLE_MIN                        16000u
#define HM_SEQ_HIST_LEN_MIN                      2u
#define HM_SEQ_HIST_LEN_MAX                      32u
#define HM_SEQ_PERIOD_MIN                        1024u
#define HM_SEQ_PATHS_MIN                         2u
#define HM_SEQ_PATHS_MAX                         15u
#define HM_ATS_BYTE_TIME_MIN                     209716ull
#define HM_ATS_BYTE_TIME_MAX                     8388608000000ull
#define HM_ATS_CBS_MAX                           16777216u
#define HM_ATS_RATE_MIN                          1000ull
#define HM_ATS_RATE_MAX                          40000000000ull
#define HM_ENV_RATE_MIN                          1000ull

/* ROW FIELDS
 * Bit positions in the 512-bit command data, DATA[k] holding bits
 * 32k+31..32k. Each row is right aligned at bit 0. */

/* sid_way_row_t (TBL_SID_WAY) */
#define HM_SID_WAY_BITS                          223u
#define HM_SID_WAY_VALID_LSB                     222u
#define HM_SID_WAY_VALID_WIDTH                   1u
#define HM_SID_WAY_WIDE_LSB                      221u
#define HM_SID_WAY_WIDE_WIDTH                    1u
#define HM_SID_WAY_UPPER_LSB                     220u
#define HM_SID_WAY_UPPER_WIDTH                   1u
#define HM_SID_WAY_PAIR_TAG_LSB                  208u
#define HM_SID_WAY_PAIR_TAG_WIDTH                12u
#define HM_SID_WAY_PORT_MASK_LSB                 196u
#define HM_SID_WAY_PORT_MASK_WIDTH               12u
#define HM_SID_WAY_HANDLE_LSB                    184u
#define HM_SID_WAY_HANDLE_WIDTH                  12u
#define HM_SID_WAY_KEY_HALF_LSB                  0u
#define HM_SID_WAY_KEY_HALF_WIDTH                184u

/* sid_cam_row_t (TBL_SID_CAM) */
#define HM_SID_CAM_BITS                          393u
#define HM_SID_CAM_VALID_LSB                     392u
#define HM_SID_CAM_VALID_WIDTH                   1u
#define HM_SID_CAM_PORT_MASK_LSB                 380u
#define HM_SID_CAM_PORT_MASK_WIDTH               12u
#define HM_SID_CAM_HANDLE_LSB                    368u
#define HM_SID_CAM_HANDLE_WIDTH                  12u
#define HM_SID_CAM_KEY_LSB                       0u
#define HM_SID_CAM_KEY_WIDTH                     368u

/* sid_lookup_t (CMD_LOOKUP result) */
#define HM_SID_LOOKUP_BITS                       28u
#define HM_SID_LOOKUP_HIT_LSB                    27u
#define HM_SID_LOOKUP_HIT_WIDTH                  1u
#define HM_SID_LOOKUP_MULTI_HIT_LSB              26u
#define HM_SID_LOOKUP_MULTI_HIT_WIDTH            1u
#define HM_SID_LOOKUP_IN_CAM_LSB                 25u
#define HM_SID_LOOKUP_IN_CAM_WIDTH               1u
#define HM_SID_LOOKUP_LOCATION_LSB               12u
#define HM_SID_LOOKUP_LOCATION_WIDTH             13u
#define HM_SID_LOOKUP_HANDLE_LSB                 0u
#define HM_SID_LOOKUP_HANDLE_WIDTH               12u

/* desc_t (CMD_LOOKUP data)
 * The sequence and port fields lie above bit 511, so a lookup takes its
 * port from CMD_INDEX[3:0] instead. */
#define HM_DESC_BITS                             533u
#define HM_DESC_SEQ_VALID_LSB                    532u
#define HM_DESC_SEQ_VALID_WIDTH                  1u
#define HM_DESC_SEQ_NUM_LSB                      516u
#define HM_DESC_SEQ_NUM_WIDTH                    16u
#define HM_DESC_PORT_LSB                         512u
#define HM_DESC_PORT_WIDTH                       4u
#define HM_DESC_TS_SEC_LSB                       464u
#define HM_DESC_TS_SEC_WIDTH                     48u
#define HM_DESC_TS_NS_LSB                        432u
#define HM_DESC_TS_NS_WIDTH                      32u
#define HM_DESC_LENGTH_LSB                       418u
#define HM_DESC_LENGTH_WIDTH                     14u
#define HM_DESC_PCP_LSB                          415u
#define HM_DESC_PCP_WIDTH                        3u
#define HM_DESC_DEI_LSB                          414u
#define HM_DESC_DEI_WIDTH                        1u
#define HM_DESC_VLAN_TAGGED_LSB                  413u
#define HM_DESC_VLAN_TAGGED_WIDTH                1u
#define HM_DESC_VID_LSB                          401u
#define HM_DESC_VID_WIDTH                        12u
#define HM_DESC_DA_LSB                           353u
#define HM_DESC_DA_WIDTH                         48u
#define HM_DESC_SA_LSB                           305u
#define HM_DESC_SA_WIDTH                         48u
#define HM_DESC_L3_TYPE_LSB                      303u
#define HM_DESC_L3_TYPE_WIDTH                    2u
#define HM_DESC_SRC_IP_LSB                       175u
#define HM_DESC_SRC_IP_WIDTH                     128u
#define HM_DESC_DST_IP_LSB                       47u
#define HM_DESC_DST_IP_WIDTH                     128u
#define HM_DESC_DSCP_LSB                         41u
#define HM_DESC_DSCP_WIDTH                       6u
#define HM_DESC_IP_PROTO_LSB                     33u
#define HM_DESC_IP_PROTO_WIDTH                   8u
#define HM_DESC_L4_VALID_LSB                     32u
#define HM_DESC_L4_VALID_WIDTH                   1u
#define HM_DESC_SRC_PORT_LSB                     16u
#define HM_DESC_SRC_PORT_WIDTH                   16u
#define HM_DESC_DST_PORT_LSB                     0u
#define HM_DESC_DST_PORT_WIDTH                   16u

/* filter_idx_t (TBL_FILTER_IDX) */
#define HM_FILTER_IDX_BITS                       11u
#define HM_FILTER_IDX_VALID_LSB                  10u
#define HM_FILTER_IDX_VALID_WIDTH                1u
#define HM_FILTER_IDX_FILTER_ID_LSB              0u
#define HM_FILTER_IDX_FILTER_ID_WIDTH            10u

/* filter_cfg_t (TBL_FILTER) */
#define HM_FILTER_CFG_BITS                       45u
#define HM_FILTER_CFG_ATS_VALID_LSB              44u
#define HM_FILTER_CFG_ATS_VALID_WIDTH            1u
#define HM_FILTER_CFG_ATS_ID_LSB                 34u
#define HM_FILTER_CFG_ATS_ID_WIDTH               10u
#define HM_FILTER_CFG_MAX_SDU_LSB                20u
#define HM_FILTER_CFG_MAX_SDU_WIDTH              14u
#define HM_FILTER_CFG_BLOCK_EN_LSB               19u
#define HM_FILTER_CFG_BLOCK_EN_WIDTH             1u
#define HM_FILTER_CFG_GATE_VALID_LSB             18u
#define HM_FILTER_CFG_GATE_VALID_WIDTH           1u
#define HM_FILTER_CFG_GATE_ID_LSB                11u
#define HM_FILTER_CFG_GATE_ID_WIDTH              7u
#define HM_FILTER_CFG_METER_VALID_LSB            10u
#define HM_FILTER_CFG_METER_VALID_WIDTH          1u
#define HM_FILTER_CFG_METER_ID_LSB               0u
#define HM_FILTER_CFG_METER_ID_WIDTH             10u

/* meter_cfg_t (TBL_METER_CFG) */
#define HM_METER_CFG_BITS                        135u
#define HM_METER_CFG_CIR_LSB                     99u
#define HM_METER_CFG_CIR_WIDTH                   36u
#define HM_METER_CFG_CBS_LSB                     74u
#define HM_METER_CFG_CBS_WIDTH                   25u
#define HM_METER_CFG_EIR_LSB                     38u
#define HM_METER_CFG_EIR_WIDTH                   36u
#define HM_METER_CFG_EBS_LSB                     13u
#define HM_METER_CFG_EBS_WIDTH                   25u
#define HM_METER_CFG_MODE_LSB                    12u
#define HM_METER_CFG_MODE_WIDTH                  1u
#define HM_METER_CFG_COUPLING_LSB                11u
#define HM_METER_CFG_COUPLING_WIDTH              1u
#define HM_METER_CFG_COLOR_AWARE_LSB             10u
#define HM_METER_CFG_COLOR_AWARE_WIDTH           1u
#define HM_METER_CFG_DROP_YELLOW_LSB             9u
#define HM_METER_CFG_DROP_YELLOW_WIDTH           1u
#define HM_METER_CFG_MARK_RED_EN_LSB             8u
#define HM_METER_CFG_MARK_RED_EN_WIDTH           1u
#define HM_METER_CFG_OVERHEAD_LSB                0u
#define HM_METER_CFG_OVERHEAD_WIDTH              8u

/* meter_state_t (TBL_METER_ST) */
#define HM_METER_STATE_BITS                      178u
#define HM_METER_STATE_C_BUCKET_LSB              121u
#define HM_METER_STATE_C_BUCKET_WIDTH            57u
#define HM_METER_STATE_E_BUCKET_LSB              64u
#define HM_METER_STATE_E_BUCKET_WIDTH            57u
#define HM_METER_STATE_T_LAST_LSB                0u
#define HM_METER_STATE_T_LAST_WIDTH              64u

/* gate_entry_t (TBL_GATE_ADMIN, TBL_GATE_OPER) */
#define HM_GATE_ENTRY_BITS                       69u
#define HM_GATE_ENTRY_STATE_LSB                  68u
#define HM_GATE_ENTRY_STATE_WIDTH                1u
#define HM_GATE_ENTRY_IPV_VALID_LSB              67u
#define HM_GATE_ENTRY_IPV_VALID_WIDTH            1u
#define HM_GATE_ENTRY_IPV_LSB                    64u
#define HM_GATE_ENTRY_IPV_WIDTH                  3u
#define HM_GATE_ENTRY_INTERVAL_LSB               32u
#define HM_GATE_ENTRY_INTERVAL_WIDTH             32u
#define HM_GATE_ENTRY_OCTET_MAX_LSB              0u
#define HM_GATE_ENTRY_OCTET_MAX_WIDTH            32u

/* gate_cfg_t (TBL_GATE_CFG, and GATE_STATUS_OPER) */
#define HM_GATE_CFG_BITS                         143u
#define HM_GATE_CFG_ENABLE_LSB                   142u
#define HM_GATE_CFG_ENABLE_WIDTH                 1u
#define HM_GATE_CFG_ADMIN_STATE_LSB              141u
#define HM_GATE_CFG_ADMIN_STATE_WIDTH            1u
#define HM_GATE_CFG_ADMIN_IPV_VALID_LSB          140u
#define HM_GATE_CFG_ADMIN_IPV_VALID_WIDTH        1u
#define HM_GATE_CFG_ADMIN_IPV_LSB                137u
#define HM_GATE_CFG_ADMIN_IPV_WIDTH              3u
#define HM_GATE_CFG_INV_RX_EN_LSB                136u
#define HM_GATE_CFG_INV_RX_EN_WIDTH              1u
#define HM_GATE_CFG_OCTETS_EN_LSB                135u
#define HM_GATE_CFG_OCTETS_EN_WIDTH              1u
#define HM_GATE_CFG_LIST_LEN_LSB                 128u
#define HM_GATE_CFG_LIST_LEN_WIDTH               7u
#define HM_GATE_CFG_BASE_TIME_LSB                64u
#define HM_GATE_CFG_BASE_TIME_WIDTH              64u
#define HM_GATE_CFG_CYCLE_TIME_LSB               32u
#define HM_GATE_CFG_CYCLE_TIME_WIDTH             32u
#define HM_GATE_CFG_CYCLE_EXT_LSB                0u
#define HM_GATE_CFG_CYCLE_EXT_WIDTH              32u

/* gate_status_t (TBL_GATE_ST) */
#define HM_GATE_STATUS_BITS                      212u
#define HM_GATE_STATUS_PENDING_LSB               211u
#define HM_GATE_STATUS_PENDING_WIDTH             1u
#define HM_GATE_STATUS_CHANGE_KNOWN_LSB          210u
#define HM_GATE_STATUS_CHANGE_KNOWN_WIDTH        1u
#define HM_GATE_STATUS_CHANGE_TIME_LSB           146u
#define HM_GATE_STATUS_CHANGE_TIME_WIDTH         64u
#define HM_GATE_STATUS_INV_RX_LATCHED_LSB        145u
#define HM_GATE_STATUS_INV_RX_LATCHED_WIDTH      1u
#define HM_GATE_STATUS_OCTETS_LATCHED_LSB        144u
#define HM_GATE_STATUS_OCTETS_LATCHED_WIDTH      1u
#define HM_GATE_STATUS_OPER_VALID_LSB            143u
#define HM_GATE_STATUS_OPER_VALID_WIDTH          1u
#define HM_GATE_STATUS_OPER_LSB                  0u
#define HM_GATE_STATUS_OPER_WIDTH                143u

/* seq_map_t (TBL_SEQ_MAP) */
#define HM_SEQ_MAP_BITS                          11u
#define HM_SEQ_MAP_VALID_LSB                     10u
#define HM_SEQ_MAP_VALID_WIDTH                   1u
#define HM_SEQ_MAP_FUNC_LSB                      0u
#define HM_SEQ_MAP_FUNC_WIDTH                    10u

/* seq_cfg_t (TBL_SEQ_CFG) */
#define HM_SEQ_CFG_BITS                          135u
#define HM_SEQ_CFG_ALG_LSB                       134u
#define HM_SEQ_CFG_ALG_WIDTH                     1u
#define HM_SEQ_CFG_HIST_LEN_LSB                  128u
#define HM_SEQ_CFG_HIST_LEN_WIDTH                6u
#define HM_SEQ_CFG_TAKE_NO_SEQ_LSB               127u
#define HM_SEQ_CFG_TAKE_NO_SEQ_WIDTH             1u
#define HM_SEQ_CFG_RESET_TICKS_LSB               97u
#define HM_SEQ_CFG_RESET_TICKS_WIDTH             30u
#define HM_SEQ_CFG_LAT_EN_LSB                    96u
#define HM_SEQ_CFG_LAT_EN_WIDTH                  1u
#define HM_SEQ_CFG_LAT_PATHS_LSB                 92u
#define HM_SEQ_CFG_LAT_PATHS_WIDTH               4u
#define HM_SEQ_CFG_LAT_DIFF_LSB                  60u
#define HM_SEQ_CFG_LAT_DIFF_WIDTH                32u
#define HM_SEQ_CFG_LAT_TEST_TICKS_LSB            30u
#define HM_SEQ_CFG_LAT_TEST_TICKS_WIDTH          30u
#define HM_SEQ_CFG_LAT_RESET_TICKS_LSB           0u
#define HM_SEQ_CFG_LAT_RESET_TICKS_WIDTH         30u
#define HM_SEQ_ALG_VECTOR                        0u
#define HM_SEQ_ALG_MATCH                         1u

/* seq_state_t (TBL_SEQ_ST) */
#define HM_SEQ_STATE_BITS                        180u
#define HM_SEQ_STATE_TAKE_ANY_LSB                179u
#define HM_SEQ_STATE_TAKE_ANY_WIDTH              1u
#define HM_SEQ_STATE_REC_SEQ_LSB                 163u
#define HM_SEQ_STATE_REC_SEQ_WIDTH               16u
#define HM_SEQ_STATE_HISTORY_LSB                 131u
#define HM_SEQ_STATE_HISTORY_WIDTH               32u
#define HM_SEQ_STATE_TIMER_RUN_LSB               130u
#define HM_SEQ_STATE_TIMER_RUN_WIDTH             1u
#define HM_SEQ_STATE_TIMER_TICK_LSB              98u
#define HM_SEQ_STATE_TIMER_TICK_WIDTH            32u
#define HM_SEQ_STATE_LAT_RUN_LSB                 97u
#define HM_SEQ_STATE_LAT_RUN_WIDTH               1u
#define HM_SEQ_STATE_LAT_FLAG_LSB                96u
#define HM_SEQ_STATE_LAT_FLAG_WIDTH              1u
#define HM_SEQ_STATE_LAT_ACC_LSB                 64u
#define HM_SEQ_STATE_LAT_ACC_WIDTH               32u
#define HM_SEQ_STATE_LAT_TEST_TICK_LSB           32u
#define HM_SEQ_STATE_LAT_TEST_TICK_WIDTH         32u
#define HM_SEQ_STATE_LAT_RESET_TICK_LSB          0u
#define HM_SEQ_STATE_LAT_RESET_TICK_WIDTH        32u

/* ats_cfg_t (TBL_ATS_CFG) */
#define HM_ATS_CFG_BITS                          77u
#define HM_ATS_CFG_ENABLE_LSB                    76u
#define HM_ATS_CFG_ENABLE_WIDTH                  1u
#define HM_ATS_CFG_GROUP_ID_LSB                  68u
#define HM_ATS_CFG_GROUP_ID_WIDTH                8u
#define HM_ATS_CFG_BYTE_TIME_LSB                 25u
#define HM_ATS_CFG_BYTE_TIME_WIDTH               43u
#define HM_ATS_CFG_CBS_LSB                       0u
#define HM_ATS_CFG_CBS_WIDTH                     25u

/* ats_state_t (TBL_ATS_ST), BucketEmptyTime in units of 2^-20 ns */
#define HM_ATS_STATE_BITS                        72u
#define HM_ATS_STATE_BUCKET_EMPTY_LSB            0u
#define HM_ATS_STATE_BUCKET_EMPTY_WIDTH          72u

/* ats_group_cfg_t (TBL_ATS_GRP_CFG), MaxResidenceTime in ns */
#define HM_ATS_GROUP_CFG_BITS                    32u
#define HM_ATS_GROUP_CFG_MAX_RESIDENCE_LSB       0u
#define HM_ATS_GROUP_CFG_MAX_RESIDENCE_WIDTH     32u

/* ats_group_state_t (TBL_ATS_GRP_ST), GroupEligibilityTime in units of 2^-20 ns */
#define HM_ATS_GROUP_STATE_BITS                  72u
#define HM_ATS_GROUP_STATE_GROUP_ELIG_LSB        0u
#define HM_ATS_GROUP_STATE_GROUP_ELIG_WIDTH      72u

/* env_cfg_t (TBL_ENV_CFG), member k = 0..3. A cap is 0 or
 * HM_ENV_RATE_MIN..HM_RATE_MAX. */
#define HM_ENV_CFG_BITS                          289u
#define HM_ENV_CFG_CF0_LSB                       288u
#define HM_ENV_CFG_CF0_WIDTH                     1u
#define HM_ENV_CFG_MEMBER_BITS                   72u
#define HM_ENV_CFG_CIR_MAX_LSB(k)                (72u * (k) + 36u)
#define HM_ENV_CFG_CIR_MAX_WIDTH                 36u
#define HM_ENV_CFG_EIR_MAX_LSB(k)                (72u * (k))
#define HM_ENV_CFG_EIR_MAX_WIDTH                 36u

/* TBL_ENV_ST part 0: the eight buckets, each right aligned in a 64-bit lane,
 * lane k holding C and lane 4 + k holding E of member k */
#define HM_ENV_ST_LANE_BITS                      64u
#define HM_ENV_ST_C_BUCKET_LSB(k)                (64u * (k))
#define HM_ENV_ST_E_BUCKET_LSB(k)                (64u * (4u + (k)))
#define HM_ENV_ST_BUCKET_WIDTH                   57u

/* TBL_ENV_ST part 1: t_last on the envelope timeline */
#define HM_ENV_ST_T_LAST_LSB                     0u
#define HM_ENV_ST_T_LAST_WIDTH                   64u

/* Counters (TBL_FILTER_CNT, TBL_METER_CNT, TBL_SEQ_CNT, TBL_ATS_CNT) */
#define HM_COUNTER_BITS                          48u
#define HM_COUNTER_COUNT_LSB                     0u
#define HM_COUNTER_COUNT_WIDTH                   48u

/* Bits beside the rows */
#define HM_FILTER_CFG_BLOCKED_BIT                45u
#define HM_METER_STATE_MARK_RED_BIT              178u
#define HM_METER_CFG_COMMIT_REFILL_BIT           511u
#define HM_ENV_CFG_ENABLE_BIT                    289u
#define HM_ENV_CFG_COMMIT_REFILL_BIT             511u

/* ATS RATE
 * Octet time P = ceil(8 x 10^9 x 2^20 / rate) for ats_cfg_t.byte_time, with the
 * rate in bit/s. The numerator is below 2^53, so 64-bit arithmetic is exact.
 * A rate outside HM_ATS_RATE_MIN..HM_ATS_RATE_MAX gives 0, which the block
 * refuses for an enabled scheduler. */
static inline uint64_t hm_ats_byte_time(uint64_t rate_bps)
{
    const uint64_t numerator = 8000000000ull << 20;
    if (rate_bps < HM_ATS_RATE_MIN || rate_bps > HM_ATS_RATE_MAX) {
        return 0;
    }
    return numerator / rate_bps + (numerator % rate_bps != 0u ? 1u : 0u);
}

/* FIELD ACCESS
 * Fields of up to 64 bits in a copy of the 16 DATA words. */
static inline uint64_t hm_field_get(const uint32_t data[16], unsigned lsb, unsigned width)
{
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
        unsigned bit = lsb + i;
        value |= (uint64_t)((data[bit / 32u] >> (bit % 32u)) & 1u) << i;
    }
    return value;
}

static inline void hm_field_set(uint32_t data[16], unsigned lsb, unsigned width, uint64_t value)
{
    for (unsigned i = 0; i < width; i++) {
        unsigned bit = lsb + i;
        uint32_t mask = 1u << (bit % 32u);
        if ((value >> i) & 1u) {
            data[bit / 32u] |= mask;
        } else {
            data[bit / 32u] &= ~mask;
        }
    }
}

#endif /* HM_PSFP_REGS_H */
