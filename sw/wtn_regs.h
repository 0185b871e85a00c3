/* Witney-LPM register map and command packet formats */
#ifndef WTN_REGS_H
#define WTN_REGS_H

/* Register offsets on s_axil (bytes) */
#define WTN_REG_ID             0x000u
#define WTN_REG_CTRL           0x004u
#define WTN_REG_STATUS         0x008u
#define WTN_REG_PARAM0         0x00Cu
#define WTN_REG_PARAM1         0x010u
#define WTN_REG_IRQ_STATUS     0x014u
#define WTN_REG_IRQ_ENABLE     0x018u
#define WTN_REG_SCRUB_RATE     0x01Cu
#define WTN_REG_FAULT_STAT     0x020u
#define WTN_REG_FAULT_HEAD     0x024u
#define WTN_REG_FAULT_POP      0x028u
#define WTN_REG_DEF_ADDR       0x030u
#define WTN_REG_DEF_DATA       0x034u
#define WTN_REG_DEF_CMD        0x038u
#define WTN_REG_DEF_STATUS     0x03Cu
#define WTN_REG_CNT_CLEAR      0x040u
#define WTN_REG_OVF_COUNT      0x044u
#define WTN_REG_VERSION        0x048u
#define WTN_REG_ACL_OVF_COUNT  0x04Cu
#define WTN_REG_PARAM2         0x050u
#define WTN_REG_CLASS_CFG(c)   (0x100u + 16u * (c))
#define WTN_REG_CLASS_OCC(c)   (0x104u + 16u * (c))
#define WTN_REG_ACL_CFG(a)     (0x180u + 16u * (a))
#define WTN_REG_ACL_OCC(a)     (0x184u + 16u * (a))
#define WTN_REG_ACL_LEN(a)     (0x188u + 16u * (a))
#define WTN_REG_BANK_OWNER(b)  (0x200u + 4u * (b))
#define WTN_REG_COUNTER(n)     (0x300u + 4u * (n))
#define WTN_REG_SRC_RANGE(n)   (0x400u + 4u * (n))
#define WTN_REG_DST_RANGE(n)   (0x480u + 4u * (n))

/* Reset and fixed values */
#define WTN_ID_VALUE           0x57544E01u
#define WTN_VERSION_VALUE      0x00010000u
#define WTN_SCRUB_RATE_RESET   256u
#define WTN_RESULT_LATENCY     12u
#define WTN_NUM_CLASSES        8u
#define WTN_FAMILY_CLASSES     4u
#define WTN_FIRST_V6_CLASS     4u
#define WTN_FAULT_DEPTH        16u
#define WTN_NUM_ACL_CLASSES    4u
#define WTN_ACL_OWNER_BASE     8u
#define WTN_ACL_MIN_BANKS      4u
#define WTN_ACL_MAX_BANKS      4u
#define WTN_RANGE_RESET        0x0000FFFFu

/* VERSION, release 1.0 */
#define WTN_VERSION_MAJOR_SHIFT    16u
#define WTN_VERSION_MAJOR_MASK     (0xFFFFu << WTN_VERSION_MAJOR_SHIFT)
#define WTN_VERSION_MINOR_SHIFT    0u
#define WTN_VERSION_MINOR_MASK     (0xFFFFu << WTN_VERSION_MINOR_SHIFT)

/* CTRL */
#define WTN_CTRL_ENABLE        (1u << 0)

/* STATUS */
#define WTN_STATUS_INIT_DONE      (1u << 0)
#define WTN_STATUS_IDLE           (1u << 1)
#define WTN_STATUS_CONFIG_ERROR   (1u << 2)
#define WTN_STATUS_SWEEPING       (1u << 3)
#define WTN_STATUS_ENABLED        (1u << 4)
#define WTN_STATUS_DENSITY_SHIFT  8u
#define WTN_STATUS_DENSITY_MASK   (0xFFu << WTN_STATUS_DENSITY_SHIFT)
#define WTN_STATUS_ACL_DENSITY_SHIFT  16u
#define WTN_STATUS_ACL_DENSITY_MASK   (0xFu << WTN_STATUS_ACL_DENSITY_SHIFT)

/* PARAM0 and PARAM1 */
#define WTN_PARAM0_NUM_BANKS_SHIFT  0u
#define WTN_PARAM0_NUM_BANKS_MASK   (0xFFu << WTN_PARAM0_NUM_BANKS_SHIFT)
#define WTN_PARAM0_SET_BITS_SHIFT   8u
#define WTN_PARAM0_SET_BITS_MASK    (0xFFu << WTN_PARAM0_SET_BITS_SHIFT)
#define WTN_PARAM0_WAYS_SHIFT       16u
#define WTN_PARAM0_WAYS_MASK        (0xFFu << WTN_PARAM0_WAYS_SHIFT)
#define WTN_PARAM0_VRF_BITS_SHIFT   24u
#define WTN_PARAM0_VRF_BITS_MASK    (0xFFu << WTN_PARAM0_VRF_BITS_SHIFT)
#define WTN_PARAM1_OVF_DEPTH_SHIFT  0u
#define WTN_PARAM1_OVF_DEPTH_MASK   (0xFFFFu << WTN_PARAM1_OVF_DEPTH_SHIFT)
#define WTN_PARAM1_NH_BITS_SHIFT    16u
#define WTN_PARAM1_NH_BITS_MASK     (0xFFu << WTN_PARAM1_NH_BITS_SHIFT)
#define WTN_PARAM1_LATENCY_SHIFT    24u
#define WTN_PARAM1_LATENCY_MASK     (0xFFu << WTN_PARAM1_LATENCY_SHIFT)

/* PARAM2 */
#define WTN_PARAM2_ACL_ID_BITS_SHIFT     0u
#define WTN_PARAM2_ACL_ID_BITS_MASK      (0xFFu << WTN_PARAM2_ACL_ID_BITS_SHIFT)
#define WTN_PARAM2_RANGE_CHECKERS_SHIFT  8u
#define WTN_PARAM2_RANGE_CHECKERS_MASK   (0xFFu << WTN_PARAM2_RANGE_CHECKERS_SHIFT)
#define WTN_PARAM2_ACL_OVF_DEPTH_SHIFT   16u
#define WTN_PARAM2_ACL_OVF_DEPTH_MASK    (0xFFFFu << WTN_PARAM2_ACL_OVF_DEPTH_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE; bit 0 is read-only, bits 1 and 2 clear on writing 1 */
#define WTN_IRQ_FAULT_PENDING    (1u << 0)
#define WTN_IRQ_FAULT_OVERFLOW   (1u << 1)
#define WTN_IRQ_REPORT_DROPPED   (1u << 2)
#define WTN_IRQ_ALL              0x7u

/* FAULT_STAT */
#define WTN_FAULT_STAT_ENTRIES_SHIFT  0u
#define WTN_FAULT_STAT_ENTRIES_MASK   (0x1Fu << WTN_FAULT_STAT_ENTRIES_SHIFT)
#define WTN_FAULT_STAT_LOST_SHIFT     16u
#define WTN_FAULT_STAT_LOST_MASK      (0xFFFFu << WTN_FAULT_STAT_LOST_SHIFT)

/* FAULT_HEAD; the default table shows as bank NUM_BANKS (IPv4) and NUM_BANKS + 1 (IPv6) */
#define WTN_FAULT_HEAD_VALID       (1u << 31)
#define WTN_FAULT_HEAD_KIND_SHIFT  29u
#define WTN_FAULT_HEAD_KIND_MASK   (0x3u << WTN_FAULT_HEAD_KIND_SHIFT)
#define WTN_FAULT_HEAD_BANK_SHIFT  24u
#define WTN_FAULT_HEAD_BANK_MASK   (0x1Fu << WTN_FAULT_HEAD_BANK_SHIFT)
#define WTN_FAULT_HEAD_WAY_SHIFT   16u
#define WTN_FAULT_HEAD_WAY_MASK    (0xFFu << WTN_FAULT_HEAD_WAY_SHIFT)
#define WTN_FAULT_HEAD_SET_SHIFT   0u
#define WTN_FAULT_HEAD_SET_MASK    (0xFFFFu << WTN_FAULT_HEAD_SET_SHIFT)

/* FAULT_HEAD kind values */
#define WTN_FAULT_KIND_UNCORR      0u
#define WTN_FAULT_KIND_STUCK       1u
#define WTN_FAULT_KIND_FLUSH       2u

/* Default-table window */
#define WTN_DEF_ADDR_VRF_SHIFT     0u
#define WTN_DEF_ADDR_VRF_MASK      (0xFFFFu << WTN_DEF_ADDR_VRF_SHIFT)
#define WTN_DEF_ADDR_FAMILY        (1u << 16)
#define WTN_DEF_DATA_VALID         (1u << 31)
#define WTN_DEF_DATA_NH_SHIFT      0u
#define WTN_DEF_DATA_NH_MASK(nh_bits)  ((1u << (nh_bits)) - 1u)
#define WTN_DEF_CMD_READ           1u
#define WTN_DEF_CMD_WRITE          2u
#define WTN_DEF_STATUS_BUSY        (1u << 0)
#define WTN_DEF_STATUS_ERR_SHIFT   1u
#define WTN_DEF_STATUS_ERR_MASK    (0x3u << WTN_DEF_STATUS_ERR_SHIFT)

/* CNT_CLEAR */
#define WTN_CNT_CLEAR_ALL          1u

/* CLASS_CFG */
#define WTN_CLASS_MIN_LEN_SHIFT    0u
#define WTN_CLASS_MIN_LEN_MASK     (0xFFu << WTN_CLASS_MIN_LEN_SHIFT)
#define WTN_CLASS_MAX_LEN_SHIFT    8u
#define WTN_CLASS_MAX_LEN_MASK     (0xFFu << WTN_CLASS_MAX_LEN_SHIFT)
#define WTN_CLASS_INDEX_END_SHIFT  16u
#define WTN_CLASS_INDEX_END_MASK   (0xFFu << WTN_CLASS_INDEX_END_SHIFT)
#define WTN_CLASS_ENABLED          (1u << 31)

/* ACL_CFG and ACL_LEN, class registers like CLASS_CFG */
#define WTN_ACL_CFG_FAMILY         (1u << 0)
#define WTN_ACL_CFG_EXACT_PROTO    (1u << 1)
#define WTN_ACL_CFG_EXACT_DPORT    (1u << 2)
#define WTN_ACL_CFG_EXACT_SPORT    (1u << 3)
#define WTN_ACL_CFG_ENABLED        (1u << 31)
#define WTN_ACL_LEN_DST_MIN_SHIFT  0u
#define WTN_ACL_LEN_DST_MIN_MASK   (0xFFu << WTN_ACL_LEN_DST_MIN_SHIFT)
#define WTN_ACL_LEN_DST_MAX_SHIFT  8u
#define WTN_ACL_LEN_DST_MAX_MASK   (0xFFu << WTN_ACL_LEN_DST_MAX_SHIFT)
#define WTN_ACL_LEN_SRC_MIN_SHIFT  16u
#define WTN_ACL_LEN_SRC_MIN_MASK   (0xFFu << WTN_ACL_LEN_SRC_MIN_SHIFT)
#define WTN_ACL_LEN_SRC_MAX_SHIFT  24u
#define WTN_ACL_LEN_SRC_MAX_MASK   (0xFFu << WTN_ACL_LEN_SRC_MAX_SHIFT)

/* BANK_OWNER; classes 8 to 11 are ACL classes 0 to 3 */
#define WTN_OWNER_CLASS_SHIFT      0u
#define WTN_OWNER_CLASS_MASK       (0xFu << WTN_OWNER_CLASS_SHIFT)
#define WTN_OWNER_OWNED            (1u << 31)
#define WTN_OWNER_ACL_CLASS(a)     (WTN_ACL_OWNER_BASE + (a))

/* SRC_RANGE and DST_RANGE; a port p is in range when lo <= p <= hi */
#define WTN_RANGE_LO_SHIFT         0u
#define WTN_RANGE_LO_MASK          (0xFFFFu << WTN_RANGE_LO_SHIFT)
#define WTN_RANGE_HI_SHIFT         16u
#define WTN_RANGE_HI_MASK          (0xFFFFu << WTN_RANGE_HI_SHIFT)

/* Counter indices for WTN_REG_COUNTER(n) */
#define WTN_CNT_SEARCHES           0u
#define WTN_CNT_HITS               1u
#define WTN_CNT_ERR_RESULTS        2u
#define WTN_CNT_CMD_OK             3u
#define WTN_CNT_CMD_EXISTS         4u
#define WTN_CNT_CMD_NOT_FOUND      5u
#define WTN_CNT_CMD_FULL           6u
#define WTN_CNT_CMD_BAD_COMMAND    7u
#define WTN_CNT_CMD_DISABLED       8u
#define WTN_CNT_MAINT_CMD          9u
#define WTN_CNT_CORRECTED          10u
#define WTN_CNT_UNCORRECTABLE      11u
#define WTN_CNT_DROPPED            12u
#define WTN_CNT_SCRUB_PASSES       13u
#define WTN_CNT_REPAIRS            14u
#define WTN_CNT_STUCK              15u
#define WTN_NUM_COUNTERS           16u
#define WTN_CNT_ACL_HITS           16u
#define WTN_CNT_ACL_ERR_RESULTS    17u
#define WTN_NUM_COUNTERS_ACL       18u

/* Command opcodes */
#define WTN_OP_INSERT              1u
#define WTN_OP_DELETE              2u
#define WTN_OP_MODIFY              3u
#define WTN_OP_READ_SLOT           4u
#define WTN_OP_WRITE_SLOT          5u
#define WTN_OP_FLUSH_VRF           6u
#define WTN_OP_ACL_INSERT          7u
#define WTN_OP_ACL_DELETE          8u
#define WTN_OP_ACL_MODIFY          9u
#define WTN_OP_FLUSH_ACL           10u

/* Completion status codes */
#define WTN_ST_OK                  0u
#define WTN_ST_EXISTS              1u
#define WTN_ST_NOT_FOUND           2u
#define WTN_ST_FULL                3u
#define WTN_ST_BAD_COMMAND         4u
#define WTN_ST_DISABLED            5u

/* Families and SECDED error classes */
#define WTN_FAMILY_V4              0u
#define WTN_FAMILY_V6              1u
#define WTN_ERR_NONE               0u
#define WTN_ERR_CORRECTED          1u
#define WTN_ERR_UNCORRECTABLE      2u

/* Command header beat */
#define WTN_HDR_OPCODE_SHIFT       60u
#define WTN_HDR_OPCODE_MASK        (0xFull << WTN_HDR_OPCODE_SHIFT)
#define WTN_HDR_FAMILY             (1ull << 59)
#define WTN_HDR_LEN_SHIFT          48u
#define WTN_HDR_LEN_MASK           (0xFFull << WTN_HDR_LEN_SHIFT)
#define WTN_HDR_VRF_SHIFT          32u
#define WTN_HDR_VRF_MASK           (0xFFFFull << WTN_HDR_VRF_SHIFT)
#define WTN_HDR_TAG_SHIFT          0u
#define WTN_HDR_TAG_MASK           (0xFFFFull << WTN_HDR_TAG_SHIFT)
#define WTN_HDR_TABLE_SHIFT        32u
#define WTN_HDR_TABLE_MASK         (0xFFFFull << WTN_HDR_TABLE_SHIFT)

/* ACL rule beat */
#define WTN_ARULE_DST_LEN_SHIFT    56u
#define WTN_ARULE_DST_LEN_MASK     (0xFFull << WTN_ARULE_DST_LEN_SHIFT)
#define WTN_ARULE_SRC_LEN_SHIFT    48u
#define WTN_ARULE_SRC_LEN_MASK     (0xFFull << WTN_ARULE_SRC_LEN_SHIFT)
#define WTN_ARULE_PROTO_SHIFT      40u
#define WTN_ARULE_PROTO_MASK       (0xFFull << WTN_ARULE_PROTO_SHIFT)
#define WTN_ARULE_PROTO_KIND_SHIFT 36u
#define WTN_ARULE_PROTO_KIND_MASK  (0x3ull << WTN_ARULE_PROTO_KIND_SHIFT)
#define WTN_ARULE_DPORT_KIND_SHIFT 34u
#define WTN_ARULE_DPORT_KIND_MASK  (0x3ull << WTN_ARULE_DPORT_KIND_SHIFT)
#define WTN_ARULE_SPORT_KIND_SHIFT 32u
#define WTN_ARULE_SPORT_KIND_MASK  (0x3ull << WTN_ARULE_SPORT_KIND_SHIFT)
#define WTN_ARULE_DPORT_SHIFT      16u
#define WTN_ARULE_DPORT_MASK       (0xFFFFull << WTN_ARULE_DPORT_SHIFT)
#define WTN_ARULE_SPORT_SHIFT      0u
#define WTN_ARULE_SPORT_MASK       (0xFFFFull << WTN_ARULE_SPORT_SHIFT)

/* Protocol and port spec kinds */
#define WTN_SPEC_ANY               0u
#define WTN_SPEC_EXACT             1u
#define WTN_SPEC_RANGE             2u

/* ACL data beat */
#define WTN_ADATA_PRIO_SHIFT       48u
#define WTN_ADATA_PRIO_MASK        (0xFFFFull << WTN_ADATA_PRIO_SHIFT)
#define WTN_ADATA_RESULT_SHIFT     0u

/* Location beat of READ_SLOT and WRITE_SLOT */
#define WTN_LOC_OVERFLOW           (1ull << 63)
#define WTN_LOC_ACL                (1ull << 62)
#define WTN_LOC_BANK_SHIFT         48u
#define WTN_LOC_BANK_MASK          (0xFFull << WTN_LOC_BANK_SHIFT)
#define WTN_LOC_INDEX_SHIFT        16u
#define WTN_LOC_INDEX_MASK         (0xFFFFFFFFull << WTN_LOC_INDEX_SHIFT)
#define WTN_LOC_WAY_SHIFT          0u
#define WTN_LOC_WAY_MASK           (0xFFull << WTN_LOC_WAY_SHIFT)

/* IPv4 address within its address beat */
#define WTN_V4_ADDR_SHIFT          32u

/* Completion header beat */
#define WTN_CPL_OPCODE_SHIFT       60u
#define WTN_CPL_OPCODE_MASK        (0xFull << WTN_CPL_OPCODE_SHIFT)
#define WTN_CPL_STATUS_SHIFT       56u
#define WTN_CPL_STATUS_MASK        (0xFull << WTN_CPL_STATUS_SHIFT)
#define WTN_CPL_ERR_SHIFT          40u
#define WTN_CPL_ERR_MASK           (0x3ull << WTN_CPL_ERR_SHIFT)
#define WTN_CPL_CHECK_SHIFT        32u
#define WTN_CPL_CHECK_MASK         (0xFFull << WTN_CPL_CHECK_SHIFT)
#define WTN_CPL_TAG_SHIFT          0u
#define WTN_CPL_TAG_MASK           (0xFFFFull << WTN_CPL_TAG_SHIFT)

/* Overflow entry beat A; beats B and C hold the prefix, high half first */
#define WTN_OVE_VALID              (1ull << 63)
#define WTN_OVE_FAMILY             (1ull << 62)
#define WTN_OVE_LEN_SHIFT          48u
#define WTN_OVE_LEN_MASK           (0xFFull << WTN_OVE_LEN_SHIFT)
#define WTN_OVE_VRF_SHIFT          32u
#define WTN_OVE_VRF_MASK           (0xFFFFull << WTN_OVE_VRF_SHIFT)
#define WTN_OVE_NH_SHIFT           0u

/* ACL overflow entry beat A; then destination, source, rule and data beats */
#define WTN_AOE_VALID              (1ull << 63)
#define WTN_AOE_FAMILY             (1ull << 62)
#define WTN_AOE_TABLE_SHIFT        32u
#define WTN_AOE_TABLE_MASK         (0xFFFFull << WTN_AOE_TABLE_SHIFT)
#define WTN_AOE_BEATS              7u

/* Slot data word */
#define WTN_SLOT_VALID             (1ull << 63)
#define WTN_SLOT_TYPE_SHIFT        60u
#define WTN_SLOT_TYPE_MASK         (0x7ull << WTN_SLOT_TYPE_SHIFT)
#define WTN_SLOT_TYPE_EMPTY        0u
#define WTN_SLOT_TYPE_V4           1u
#define WTN_SLOT_TYPE_V6_TWO_WAY   2u
#define WTN_SLOT_TYPE_V6_FOUR_WAY  4u

/* Slot types of every way of a rule in a bank of an ACL class */
#define WTN_SLOT_TYPE_ACL_V4       1u
#define WTN_SLOT_TYPE_ACL_V6_SHORT 2u
#define WTN_SLOT_TYPE_ACL_V6_DST   3u
#define WTN_SLOT_TYPE_ACL_V6_SRC   4u

#endif /* WTN_REGS_H */
