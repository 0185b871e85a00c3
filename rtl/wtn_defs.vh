// Witney-LPM shared definitions
//
// Included inside the body of every module after its parameter list. Every
// module declares the same parameters (NUM_BANKS, SET_BITS, WAYS, V4_BITS,
// V6_BITS, VRF_BITS, NH_BITS, OVF_DEPTH, REPAIR_DEPTH, ACL_ID_BITS,
// RANGE_CHECKERS, ACL_OVF_DEPTH), so the derived widths below agree across the
// design and the testbench.

// Derived widths
localparam ADDR_BITS       = V6_BITS;
localparam V6_HALF         = V6_BITS / 2;
localparam V4_LEN_BITS     = $clog2(V4_BITS + 1);
localparam V6S_LEN_BITS    = $clog2(V6_HALF + 1);
localparam V6L_LEN_BITS    = $clog2(V6_BITS + 1);
localparam LEN_BITS        = 8;
localparam V4_TAG_BITS     = V4_BITS - SET_BITS;
localparam V6S_TAG_BITS    = V6_HALF - SET_BITS;
localparam V6L_TAG_BITS    = V6_BITS - SET_BITS;
localparam TAG_BITS        = V6L_TAG_BITS;
localparam BANK_BITS       = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
localparam WAY_BITS        = (WAYS > 1) ? $clog2(WAYS) : 1;
localparam SETS            = 1 << SET_BITS;
localparam VRFS            = 1 << VRF_BITS;
localparam OVF_IDX_BITS    = (OVF_DEPTH > 1) ? $clog2(OVF_DEPTH) : 1;
localparam ACL_OVF_IDX_BITS = (ACL_OVF_DEPTH > 1) ? $clog2(ACL_OVF_DEPTH) : 1;
localparam OVF_CNT_BITS    = $clog2(OVF_DEPTH + 1);
localparam SEARCH_TAG_BITS = 16;

// Slot code word
localparam SLOT_DATA_BITS    = 64;
localparam SLOT_CHECK_BITS   = 8;
localparam SLOT_BITS         = SLOT_DATA_BITS + SLOT_CHECK_BITS;
localparam ROW_BITS          = WAYS * SLOT_BITS;
localparam ROW_DATA_BITS     = WAYS * SLOT_DATA_BITS;
localparam SLOT_VALID_BIT    = 63;
localparam SLOT_TYPE_MSB     = 62;
localparam SLOT_TYPE_LSB     = 60;
localparam SLOT_PAYLOAD_BITS = 60;

// Slot types; a four-way entry uses TYPE_V6L_0 + way
localparam [2:0] TYPE_EMPTY = 3'd0;
localparam [2:0] TYPE_V4    = 3'd1;
localparam [2:0] TYPE_V6S_0 = 3'd2;
localparam [2:0] TYPE_V6S_1 = 3'd3;
localparam [2:0] TYPE_V6L_0 = 3'd4;

// Entry widths (class kinds); an ACL rule fills a whole set
localparam [1:0] KIND_V4  = 2'd0;
localparam [1:0] KIND_V6S = 2'd1;
localparam [1:0] KIND_V6L = 2'd2;
localparam [1:0] KIND_ACL = 2'd3;

// Entry payload fields, counted from the most significant payload bit.
// A one-slot entry's payload is slot[59:0]; a two-way entry's is
// {way0[59:0], way1[59:0]}; a four-way entry's is {way0..way3 [59:0]}.
localparam V4_PAYLOAD_BITS  = SLOT_PAYLOAD_BITS;
localparam V6S_PAYLOAD_BITS = 2 * SLOT_PAYLOAD_BITS;
localparam V6L_PAYLOAD_BITS = 4 * SLOT_PAYLOAD_BITS;
localparam V4_USED_BITS     = VRF_BITS + V4_LEN_BITS + V4_TAG_BITS + NH_BITS;
localparam V6S_USED_BITS    = VRF_BITS + V6S_LEN_BITS + V6S_TAG_BITS + NH_BITS;
localparam V6L_USED_BITS    = VRF_BITS + V6L_LEN_BITS + V6L_TAG_BITS + NH_BITS;

// Classes and banks
localparam NUM_CLASSES    = 8;
localparam CLASS_BITS     = 3;
localparam FAMILY_CLASSES = 4;
localparam MAX_EXPAND_LOG = 8;
localparam WALK_DEPTH     = 8;
// Key reads to an insert check transaction, a power of two
localparam CHECK_GROUP    = 8;
localparam POISON_DEPTH   = 16;
localparam FAULT_DEPTH    = 16;

// Stuck slots: the last repaired slots and the stuck list, per repair queue
localparam RECENT_DEPTH   = 2;
localparam STUCK_DEPTH    = 2;

// A remembered slot expires within STUCK_WINDOW cycles of its repair's write,
// counted in eighths of the window by a shared tick. The proof size uses a
// shorter window so that its tests reach the expiry quickly.
localparam STUCK_WINDOW    = (SET_BITS < 6) ? 512 : 4096;
localparam STUCK_AGE_BITS  = 3;
localparam STUCK_TICK_BITS = $clog2(STUCK_WINDOW) - STUCK_AGE_BITS;

// Fault queue entry kinds (FAULT_HEAD.kind)
localparam FAULT_KIND_BITS = 2;
localparam [1:0] FAULT_UNCORR = 2'd0;
localparam [1:0] FAULT_STUCK  = 2'd1;
localparam [1:0] FAULT_FLUSH  = 2'd2;

// Fixed pipeline
localparam RESULT_LATENCY = 12;
localparam RESULT_FIFO_DEPTH = 16;
localparam MAINT_PERIOD   = 16;

// Families
localparam FAMILY_V4 = 1'b0;
localparam FAMILY_V6 = 1'b1;

// Command opcodes
localparam [3:0] OP_INSERT     = 4'd1;
localparam [3:0] OP_DELETE     = 4'd2;
localparam [3:0] OP_MODIFY     = 4'd3;
localparam [3:0] OP_READ_SLOT  = 4'd4;
localparam [3:0] OP_WRITE_SLOT = 4'd5;
localparam [3:0] OP_FLUSH_VRF  = 4'd6;

// Completion status codes
localparam [3:0] ST_OK          = 4'd0;
localparam [3:0] ST_EXISTS      = 4'd1;
localparam [3:0] ST_NOT_FOUND   = 4'd2;
localparam [3:0] ST_FULL        = 4'd3;
localparam [3:0] ST_BAD_COMMAND = 4'd4;
localparam [3:0] ST_DISABLED    = 4'd5;
localparam NUM_STATUS           = 6;

// Command header beat
localparam HDR_OPCODE_LSB = 60;
localparam HDR_FAMILY_BIT = 59;
localparam HDR_LEN_LSB    = 48;
localparam HDR_VRF_LSB    = 32;
localparam HDR_VRF_FIELD  = 16;
localparam HDR_TAG_LSB    = 0;

// Slot location beat (read-slot, write-slot)
localparam LOC_SPACE_BIT = 63;
localparam LOC_BANK_LSB  = 48;
localparam LOC_INDEX_LSB = 16;
localparam LOC_WAY_LSB   = 0;
localparam SPACE_BANK    = 1'b0;
localparam SPACE_OVF     = 1'b1;

// Completion header beat
localparam CPL_OPCODE_LSB = 60;
localparam CPL_STATUS_LSB = 56;
localparam CPL_ERR_LSB    = 40;
localparam CPL_CHECK_LSB  = 32;
localparam CPL_TAG_LSB    = 0;

// Overflow entry beat A (read-slot data, write-slot data); beats B and C
// carry the 128-bit prefix, most significant half first
localparam OVE_VALID_BIT  = 63;
localparam OVE_FAMILY_BIT = 62;
localparam OVE_LEN_LSB    = 48;
localparam OVE_VRF_LSB    = 32;
localparam OVE_NH_LSB     = 0;

// SECDED error classes
localparam [1:0] ERR_NONE = 2'd0;
localparam [1:0] ERR_CORR = 2'd1;
localparam [1:0] ERR_UNC  = 2'd2;

// Default table entry: {valid, next hop} under its own check bits
localparam DEF_DATA_BITS  = 1 + NH_BITS;
localparam DEF_CHECK_BITS = 6;
localparam DEF_BITS       = DEF_DATA_BITS + DEF_CHECK_BITS;

// Hamming syndrome of a correctable word, naming the bit in error (0 for the
// overall parity bit)
localparam SYN_BITS       = SLOT_CHECK_BITS - 1;
localparam DEF_SYN_BITS   = DEF_CHECK_BITS - 1;

// Maintenance operations (slot kinds other than a search)
localparam MOP_BITS = 5;
localparam [4:0] MOP_READ_KEY   = 5'd0;
localparam [4:0] MOP_READ_SETS  = 5'd1;
localparam [4:0] MOP_WRITE_ROW  = 5'd2;
localparam [4:0] MOP_INIT_ROW   = 5'd3;
localparam [4:0] MOP_OVF_WRITE  = 5'd4;
localparam [4:0] MOP_OVF_READ   = 5'd5;
localparam [4:0] MOP_OVF_CLEAR  = 5'd6;
localparam [4:0] MOP_DEF_READ   = 5'd7;
localparam [4:0] MOP_DEF_WRITE  = 5'd8;
localparam [4:0] MOP_FLUSH      = 5'd9;
localparam [4:0] MOP_PENDING    = 5'd10;
localparam [4:0] MOP_OVF_FLUSH  = 5'd11;
localparam [4:0] MOP_READ_MOVE  = 5'd12;
localparam [4:0] MOP_OVF_UPDATE = 5'd13;
localparam [4:0] MOP_NOP        = 5'd15;

// Maintenance agents, highest priority first
localparam AGENT_BITS = 2;
localparam [1:0] AGENT_ECC = 2'd0;
localparam [1:0] AGENT_CSR = 2'd1;
localparam [1:0] AGENT_INS = 2'd2;
localparam [1:0] AGENT_DEL = 2'd3;

// Class configuration bus from wtn_csr, per class
// {valid, index end P[7:0], max_len[7:0], min_len[7:0]}
localparam CC_MIN_LSB   = 0;
localparam CC_MAX_LSB   = 8;
localparam CC_P_LSB     = 16;
localparam CC_VALID_BIT = 24;
localparam CC_BITS      = 25;
// Bank ownership bus, per bank {owned, class[3:0]}; classes 8 to 11 are the
// ACL classes, so bit 3 of the class is the ACL flag
localparam BO_BITS      = 5;
localparam BO_ACL_BIT   = 3;

// Register map (byte offsets on s_axil)
localparam [11:0] REG_ID          = 12'h000;
localparam [11:0] REG_CTRL        = 12'h004;
localparam [11:0] REG_STATUS      = 12'h008;
localparam [11:0] REG_PARAM0      = 12'h00C;
localparam [11:0] REG_PARAM1      = 12'h010;
localparam [11:0] REG_IRQ_STATUS  = 12'h014;
localparam [11:0] REG_IRQ_ENABLE  = 12'h018;
localparam [11:0] REG_SCRUB_RATE  = 12'h01C;
localparam [11:0] REG_FAULT_STAT  = 12'h020;
localparam [11:0] REG_FAULT_HEAD  = 12'h024;
localparam [11:0] REG_FAULT_POP   = 12'h028;
localparam [11:0] REG_DEF_ADDR    = 12'h030;
localparam [11:0] REG_DEF_DATA    = 12'h034;
localparam [11:0] REG_DEF_CMD     = 12'h038;
localparam [11:0] REG_DEF_STATUS  = 12'h03C;
localparam [11:0] REG_CNT_CLEAR   = 12'h040;
localparam [11:0] REG_OVF_COUNT   = 12'h044;
localparam [11:0] REG_VERSION     = 12'h048;
localparam [11:0] REG_CLASS_BASE  = 12'h100;
localparam        REG_CLASS_STRIDE = 16;
localparam [11:0] REG_OWNER_BASE  = 12'h200;
localparam [11:0] REG_CNT_BASE    = 12'h300;
localparam [31:0] ID_VALUE        = 32'h5754_4E01;
localparam [15:0] VERSION_MAJOR   = 16'd1;
localparam [15:0] VERSION_MINOR   = 16'd0;
localparam [31:0] SCRUB_RATE_RESET = 32'd256;

// Counters, in register order from REG_CNT_BASE
localparam CNT_SEARCHES    = 0;
localparam CNT_HITS        = 1;
localparam CNT_ERR_RESULTS = 2;
localparam CNT_CMD_STATUS  = 3;
localparam CNT_MAINT_CMD   = 3 + NUM_STATUS;
localparam CNT_CORRECTED   = CNT_MAINT_CMD + 1;
localparam CNT_UNCORR      = CNT_MAINT_CMD + 2;
localparam CNT_DROPPED     = CNT_MAINT_CMD + 3;
localparam CNT_SCRUB_PASS  = CNT_MAINT_CMD + 4;
localparam CNT_REPAIRS     = CNT_MAINT_CMD + 5;
localparam CNT_STUCK       = CNT_MAINT_CMD + 6;
localparam NUM_COUNTERS    = CNT_MAINT_CMD + 7;

// Command engine location field
localparam LOC_OVF_BITS    = (OVF_IDX_BITS > ACL_OVF_IDX_BITS) ? OVF_IDX_BITS : ACL_OVF_IDX_BITS;
localparam LOC_INDEX_BITS = (SET_BITS > LOC_OVF_BITS) ? SET_BITS : LOC_OVF_BITS;
localparam COUNTER_BITS   = 32;
localparam OCC_BITS       = 32;

// ACL classification (version 1.1)
localparam NUM_ACL_CLASSES  = 4;
localparam ACL_OWNER_BASE   = 8;
localparam OWNER_CLASS_BITS = 4;
localparam ACL_MIN_BANKS    = 4;
localparam ACL_TABLE_FIELD  = 8;
localparam ACL_PROTO_BITS   = 8;
localparam ACL_PORT_BITS    = 16;
localparam ACL_KIND_BITS    = 2;
localparam PRIORITY_BITS    = 16;

// ACL command opcodes
localparam [3:0] OP_ACL_INS   = 4'd7;
localparam [3:0] OP_ACL_DEL   = 4'd8;
localparam [3:0] OP_ACL_MOD   = 4'd9;
localparam [3:0] OP_ACL_FLUSH = 4'd10;

// Protocol and port spec kinds
localparam [1:0] SPEC_ANY   = 2'd0;
localparam [1:0] SPEC_EXACT = 2'd1;
localparam [1:0] SPEC_RANGE = 2'd2;

// Rule shapes, as slot types of every way of a rule in an ACL bank
localparam [2:0] TYPE_ACL_V4       = 3'd1;
localparam [2:0] TYPE_ACL_V6_SHORT = 3'd2;
localparam [2:0] TYPE_ACL_V6_DST   = 3'd3;
localparam [2:0] TYPE_ACL_V6_SRC   = 3'd4;

// Rule payload of a whole set, {way0..wayN [59:0]}; each offset counts the
// field's first bit from the most significant payload bit
localparam ACL_RULE_BITS     = WAYS * SLOT_PAYLOAD_BITS;
localparam ACLR_TABLE_OFF    = 0;
localparam ACLR_DLEN_OFF     = ACLR_TABLE_OFF + ACL_TABLE_FIELD;
localparam ACLR_SLEN_OFF     = ACLR_DLEN_OFF + LEN_BITS;
localparam ACLR_PROTO_OFF    = ACLR_SLEN_OFF + LEN_BITS;
localparam ACLR_PKIND_OFF    = ACLR_PROTO_OFF + ACL_PROTO_BITS;
localparam ACLR_DKIND_OFF    = ACLR_PKIND_OFF + ACL_KIND_BITS;
localparam ACLR_SKIND_OFF    = ACLR_DKIND_OFF + ACL_KIND_BITS;
localparam ACLR_DPORT_OFF    = ACLR_SKIND_OFF + ACL_KIND_BITS;
localparam ACLR_SPORT_OFF    = ACLR_DPORT_OFF + ACL_PORT_BITS;
localparam ACLR_PRIO_OFF     = ACLR_SPORT_OFF + ACL_PORT_BITS;
localparam ACLR_RESULT_OFF   = ACLR_PRIO_OFF + PRIORITY_BITS;
localparam ACLR_PREFIX_OFF   = ACLR_RESULT_OFF + NH_BITS;
localparam ACL_V4_USED_BITS  = ACLR_PREFIX_OFF + 2 * V4_BITS;
localparam ACL_V6S_USED_BITS = ACLR_PREFIX_OFF + 2 * V6_HALF;
localparam ACL_V6L_USED_BITS = ACLR_PREFIX_OFF + V6_BITS;

// Set function material word, field LSBs from bit 0; the table id sits on top
localparam ACLM_SPORT_LSB = 0;
localparam ACLM_DPORT_LSB = ACLM_SPORT_LSB + ACL_PORT_BITS;
localparam ACLM_PROTO_LSB = ACLM_DPORT_LSB + ACL_PORT_BITS;
localparam ACLM_SRC_LSB   = ACLM_PROTO_LSB + ACL_PROTO_BITS;
localparam ACLM_DST_LSB   = ACLM_SRC_LSB + V6_BITS;
localparam ACLM_TABLE_LSB = ACLM_DST_LSB + V6_BITS;

// Set function matrix seeds: bit k of row j of bank b's matrix is bit 0 of
// mix32(ACL_MIX_BASE + ACL_MIX_BANK_STEP * b + ACL_MIX_ROW_STEP * j + k)
localparam [31:0] ACL_MIX_BASE      = 32'h6200_0000;
localparam        ACL_MIX_BANK_STEP = 65536;
localparam        ACL_MIX_ROW_STEP  = 1024;

// ACL key of a slot, field LSBs from bit 0; the table id sits on top, so a
// module with ACL_ID_BITS has ACL_KEY_BITS = ACLK_TABLE_LSB + ACL_ID_BITS
localparam ACLK_L4_BIT     = 0;
localparam ACLK_SPORT_LSB  = 1;
localparam ACLK_DPORT_LSB  = ACLK_SPORT_LSB + ACL_PORT_BITS;
localparam ACLK_SKIND_LSB  = ACLK_DPORT_LSB + ACL_PORT_BITS;
localparam ACLK_DKIND_LSB  = ACLK_SKIND_LSB + ACL_KIND_BITS;
localparam ACLK_PKIND_LSB  = ACLK_DKIND_LSB + ACL_KIND_BITS;
localparam ACLK_PROTO_LSB  = ACLK_PKIND_LSB + ACL_KIND_BITS;
localparam ACLK_SLEN_LSB   = ACLK_PROTO_LSB + ACL_PROTO_BITS;
localparam ACLK_SRC_LSB    = ACLK_SLEN_LSB + LEN_BITS;
localparam ACLK_TABLE_LSB  = ACLK_SRC_LSB + V6_BITS;

// Widths that depend on the ACL parameters
localparam ACL_MAT_BITS     = ACLM_TABLE_LSB + ACL_ID_BITS;
localparam ACL_KEY_BITS     = ACLK_TABLE_LSB + ACL_ID_BITS;
localparam CHECKER_BITS     = (RANGE_CHECKERS > 1) ? $clog2(RANGE_CHECKERS) : 1;
localparam ACL_OVF_CNT_BITS = $clog2(ACL_OVF_DEPTH + 1);

// Maintenance operations of ACL classification, beside the route ones above
localparam [4:0] MOP_ACL_KEY        = 5'd16;
localparam [4:0] MOP_ACL_OVF_WRITE  = 5'd17;
localparam [4:0] MOP_ACL_OVF_READ   = 5'd18;
localparam [4:0] MOP_ACL_OVF_UPDATE = 5'd19;
localparam [4:0] MOP_ACL_OVF_FLUSH  = 5'd20;
localparam [4:0] MOP_ACL_FLUSH      = 5'd21;

// ACL class configuration bus from wtn_csr, per ACL class
// {enabled, family, exact_proto, exact_dport, exact_sport, src_max, src_min,
// dst_max, dst_min}
localparam ACC_DMIN_LSB    = 0;
localparam ACC_DMAX_LSB    = 8;
localparam ACC_SMIN_LSB    = 16;
localparam ACC_SMAX_LSB    = 24;
localparam ACC_SPORT_BIT   = 32;
localparam ACC_DPORT_BIT   = 33;
localparam ACC_PROTO_BIT   = 34;
localparam ACC_FAMILY_BIT  = 35;
localparam ACC_ENABLED_BIT = 36;
localparam ACC_BITS        = 37;

// ACL command beats: table id in the header's VRF field, then the rule and
// data beats
localparam HDR_TABLE_LSB    = HDR_VRF_LSB;
localparam HDR_TABLE_FIELD  = HDR_VRF_FIELD;
localparam ARULE_DLEN_LSB   = 56;
localparam ARULE_SLEN_LSB   = 48;
localparam ARULE_PROTO_LSB  = 40;
localparam ARULE_PKIND_LSB  = 36;
localparam ARULE_DKIND_LSB  = 34;
localparam ARULE_SKIND_LSB  = 32;
localparam ARULE_DPORT_LSB  = 16;
localparam ARULE_SPORT_LSB  = 0;
localparam ADATA_PRIO_LSB   = 48;
localparam ADATA_RESULT_LSB = 0;

// ACL overflow entry (read-slot, write-slot): beat A, destination beats,
// source beats, rule beat, data beat
localparam AOE_VALID_BIT       = 63;
localparam AOE_FAMILY_BIT      = 62;
localparam AOE_TABLE_LSB       = 32;
localparam ACL_OVF_ENTRY_BEATS = 7;

// Location beat: space field [63:62], bit 62 used only with bit 63 set
localparam LOC_ACL_BIT         = 62;
localparam [1:0] SPACE_ACL_OVF = 2'b11;

// Location space of a slot command as wtn_cmd hands it on, {ACL, overflow}
localparam [1:0] LOC_BANK      = 2'b00;
localparam [1:0] LOC_ROUTE_OVF = 2'b01;

// ACL registers
localparam [11:0] REG_ACL_OVF_COUNT  = 12'h04C;
localparam [11:0] REG_PARAM2         = 12'h050;
localparam [11:0] REG_ACL_CLASS_BASE = 12'h180;
localparam        REG_ACL_CFG_OFF    = 0;
localparam        REG_ACL_OCC_OFF    = 4;
localparam        REG_ACL_LEN_OFF    = 8;
localparam [11:0] REG_SRC_RANGE_BASE = 12'h400;
localparam [11:0] REG_DST_RANGE_BASE = 12'h480;
localparam [31:0] RANGE_RESET        = 32'h0000_FFFF;
localparam        RANGE_REG_BITS     = 32;
localparam        RANGE_LO_LSB       = 0;
localparam        RANGE_HI_LSB       = 16;
localparam [15:0] VERSION_MINOR_ACL  = 16'd1;

// ACL register fields
localparam ACFG_FAMILY_BIT     = 0;
localparam ACFG_PROTO_BIT      = 1;
localparam ACFG_DPORT_BIT      = 2;
localparam ACFG_SPORT_BIT      = 3;
localparam ACFG_ENABLED_BIT    = 31;
localparam ALEN_DMIN_LSB       = 0;
localparam ALEN_DMAX_LSB       = 8;
localparam ALEN_SMIN_LSB       = 16;
localparam ALEN_SMAX_LSB       = 24;
localparam STATUS_ACL_WARN_LSB = 16;
localparam PARAM2_ID_BITS_LSB  = 0;
localparam PARAM2_CHECKERS_LSB = 8;
localparam PARAM2_OVF_LSB      = 16;

// ACL counters, after the route counters
localparam CNT_ACL_HITS        = NUM_COUNTERS;
localparam CNT_ACL_ERR_RESULTS = NUM_COUNTERS + 1;
localparam NUM_COUNTERS_ACL    = NUM_COUNTERS + 2;

// Maintenance request bundle, field LSBs from bit 0
localparam MQ_OP_LSB      = 0;
localparam MQ_FAMILY_LSB  = MQ_OP_LSB + MOP_BITS;
localparam MQ_VRF_LSB     = MQ_FAMILY_LSB + 1;
localparam MQ_LEN_LSB     = MQ_VRF_LSB + VRF_BITS;
localparam MQ_ADDR_LSB    = MQ_LEN_LSB + LEN_BITS;
localparam MQ_MASK_LSB    = MQ_ADDR_LSB + ADDR_BITS;
localparam MQ_SETS_LSB    = MQ_MASK_LSB + NUM_BANKS;
localparam MQ_ROW_LSB     = MQ_SETS_LSB + NUM_BANKS * SET_BITS;
localparam MQ_RAW_LSB     = MQ_ROW_LSB + ROW_BITS;
localparam MQ_OLDV_LSB    = MQ_RAW_LSB + WAYS;
localparam MQ_NH_LSB      = MQ_OLDV_LSB + WAYS;
localparam MQ_EVALID_LSB  = MQ_NH_LSB + NH_BITS;
localparam MQ_OVF_IDX_LSB = MQ_EVALID_LSB + 1;
localparam MQ_INITDEF_LSB = MQ_OVF_IDX_LSB + OVF_IDX_BITS;
localparam MQ_ACL_KEY_LSB = MQ_INITDEF_LSB + 1;
localparam MQ_PRIO_LSB    = MQ_ACL_KEY_LSB + ACL_KEY_BITS;
localparam MQ_ACL_IDX_LSB = MQ_PRIO_LSB + PRIORITY_BITS;
localparam MQ_BITS        = MQ_ACL_IDX_LSB + ACL_OVF_IDX_BITS;

// Maintenance response bundle: per bank and way {exact, err[1:0],
// check[7:0], data[63:0]}, then per-bank read flags, then the overflow and
// default-table fields, then the set read in every bank, then the ACL overflow
// store: identity hit, first free entry, live count and the entry read
localparam MR_WAY_BITS     = 1 + 2 + SLOT_CHECK_BITS + SLOT_DATA_BITS;
localparam MR_WAY_DATA_LSB = 0;
localparam MR_WAY_CHK_LSB  = SLOT_DATA_BITS;
localparam MR_WAY_ERR_LSB  = SLOT_DATA_BITS + SLOT_CHECK_BITS;
localparam MR_WAY_EXACT    = SLOT_DATA_BITS + SLOT_CHECK_BITS + 2;
localparam MR_ROWS_BITS    = NUM_BANKS * WAYS * MR_WAY_BITS;
localparam MR_READ_LSB     = MR_ROWS_BITS;
localparam MR_OVF_HIT_LSB  = MR_READ_LSB + NUM_BANKS;
localparam MR_OVF_FREE_LSB = MR_OVF_HIT_LSB + 1;
localparam MR_OVF_FIDX_LSB = MR_OVF_FREE_LSB + 1;
localparam MR_OVF_CNT_LSB  = MR_OVF_FIDX_LSB + OVF_IDX_BITS;
localparam MR_OVE_VALID    = MR_OVF_CNT_LSB + OVF_CNT_BITS;
localparam MR_OVE_FAMILY   = MR_OVE_VALID + 1;
localparam MR_OVE_VRF_LSB  = MR_OVE_FAMILY + 1;
localparam MR_OVE_LEN_LSB  = MR_OVE_VRF_LSB + VRF_BITS;
localparam MR_OVE_ADDR_LSB = MR_OVE_LEN_LSB + LEN_BITS;
localparam MR_OVE_NH_LSB   = MR_OVE_ADDR_LSB + ADDR_BITS;
localparam MR_DEF_VALID    = MR_OVE_NH_LSB + NH_BITS;
localparam MR_DEF_NH_LSB   = MR_DEF_VALID + 1;
localparam MR_DEF_ERR_LSB  = MR_DEF_NH_LSB + NH_BITS;
localparam MR_SETS_LSB     = MR_DEF_ERR_LSB + 2;
localparam MR_AOVF_EXACT    = MR_SETS_LSB + NUM_BANKS * SET_BITS;
localparam MR_AOVF_FREE     = MR_AOVF_EXACT + 1;
localparam MR_AOVF_FIDX_LSB = MR_AOVF_FREE + 1;
localparam MR_AOVF_CNT_LSB  = MR_AOVF_FIDX_LSB + ACL_OVF_IDX_BITS;
localparam MR_AOE_VALID     = MR_AOVF_CNT_LSB + ACL_OVF_CNT_BITS;
localparam MR_AOE_FAMILY    = MR_AOE_VALID + 1;
localparam MR_AOE_LEN_LSB   = MR_AOE_FAMILY + 1;
localparam MR_AOE_ADDR_LSB  = MR_AOE_LEN_LSB + LEN_BITS;
localparam MR_AOE_KEY_LSB   = MR_AOE_ADDR_LSB + ADDR_BITS;
localparam MR_AOE_PRIO_LSB  = MR_AOE_KEY_LSB + ACL_KEY_BITS;
localparam MR_AOE_RES_LSB   = MR_AOE_PRIO_LSB + PRIORITY_BITS;
localparam MR_BITS          = MR_AOE_RES_LSB + NH_BITS;

// ACL overflow entry read by wtn_del for a READ_SLOT completion: the response
// fields from MR_AOE_VALID up, with these offsets
localparam AOR_VALID_BIT  = 0;
localparam AOR_FAMILY_BIT = MR_AOE_FAMILY - MR_AOE_VALID;
localparam AOR_LEN_LSB    = MR_AOE_LEN_LSB - MR_AOE_VALID;
localparam AOR_ADDR_LSB   = MR_AOE_ADDR_LSB - MR_AOE_VALID;
localparam AOR_KEY_LSB    = MR_AOE_KEY_LSB - MR_AOE_VALID;
localparam AOR_PRIO_LSB   = MR_AOE_PRIO_LSB - MR_AOE_VALID;
localparam AOR_RES_LSB    = MR_AOE_RES_LSB - MR_AOE_VALID;
localparam AOR_BITS       = MR_BITS - MR_AOE_VALID;
