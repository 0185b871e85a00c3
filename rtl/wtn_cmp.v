// Search-path SECDED decode, slot compare and rule compare
//
// Cycle 5 decodes every slot of every bank and registers the corrected data,
// the stored check bits, the error class and the syndrome. In cycle 6 a route
// bank assembles entries of its class's width and compares them against the
// class's compacted tag, while a bank of an enabled ACL class compares its
// set as one rule against the ACL key. Both results, the exact and identity
// flags, the split error flags and the maintenance response rows are
// registered into cycle 7.
module wtn_cmp #(
    parameter NUM_BANKS      = 16,
    parameter SET_BITS       = 12,
    parameter WAYS           = 4,
    parameter V4_BITS        = 32,
    parameter V6_BITS        = 128,
    parameter VRF_BITS       = 10,
    parameter NH_BITS        = 20,
    parameter OVF_DEPTH      = 128,
    parameter REPAIR_DEPTH   = 4,
    parameter ACL_ID_BITS    = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH  = 32
) (
    clk,
    rst_n,
    class_cfg,
    acl_class_cfg,
    bank_owner,
    s5_valid,
    s5_search,
    s5_op,
    s5_family,
    s5_vrf,
    s5_len,
    s5_class_tag,
    s5_hide_valid,
    s5_hide_len,
    s5_rows,
    s5_read,
    s5_sets,
    s5_addr,
    s5_acl_key,
    s5_sport_hit,
    s5_dport_hit,
    s7_bank_hit,
    s7_bank_len,
    s7_bank_nh,
    s7_error,
    s7_acl_bank_hit,
    s7_acl_bank_prio,
    s7_acl_bank_result,
    s7_acl_error,
    s7_rpt_valid,
    s7_rpt_corr,
    s7_rpt_unc,
    s7_rpt_sets,
    s7_rpt_syn,
    s7_corr_count,
    s7_unc_count,
    s7_mrsp_rows,
    s7_mrsp_read
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = NUM_BANKS * WAYS;
  localparam COUNT_BITS = 8;
  localparam [LEN_BITS-1:0] HALF_LEN = V6_HALF[LEN_BITS-1:0];
  localparam ACL_CLASS_BITS = $clog2(NUM_ACL_CLASSES);
  localparam [OWNER_CLASS_BITS-1:0] ACL_FIRST = ACL_OWNER_BASE[OWNER_CLASS_BITS-1:0];
  localparam [OWNER_CLASS_BITS-1:0] ACL_LAST = ACL_FIRST + NUM_ACL_CLASSES[OWNER_CLASS_BITS-1:0] - 1;

  input clk;
  input rst_n;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input s5_valid;
  input s5_search;
  input [MOP_BITS-1:0] s5_op;
  input s5_family;
  input [VRF_BITS-1:0] s5_vrf;
  input [LEN_BITS-1:0] s5_len;
  input [FAMILY_CLASSES*TAG_BITS-1:0] s5_class_tag;
  input s5_hide_valid;
  input [LEN_BITS-1:0] s5_hide_len;
  input [NUM_BANKS*ROW_BITS-1:0] s5_rows;
  input [NUM_BANKS-1:0] s5_read;
  input [NUM_BANKS*SET_BITS-1:0] s5_sets;
  input [ADDR_BITS-1:0] s5_addr;
  input [ACL_KEY_BITS-1:0] s5_acl_key;
  input [RANGE_CHECKERS-1:0] s5_sport_hit;
  input [RANGE_CHECKERS-1:0] s5_dport_hit;
  output reg [NUM_BANKS-1:0] s7_bank_hit;
  output reg [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  output reg [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  output reg s7_error;
  output reg [NUM_BANKS-1:0] s7_acl_bank_hit;
  output reg [NUM_BANKS*PRIORITY_BITS-1:0] s7_acl_bank_prio;
  output reg [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result;
  output reg s7_acl_error;
  output reg [NUM_BANKS-1:0] s7_rpt_valid;
  output reg [SLOTS-1:0] s7_rpt_corr;
  output reg [SLOTS-1:0] s7_rpt_unc;
  output reg [NUM_BANKS*SET_BITS-1:0] s7_rpt_sets;
  output reg [SLOTS*SYN_BITS-1:0] s7_rpt_syn;
  output reg [COUNT_BITS-1:0] s7_corr_count;
  output reg [COUNT_BITS-1:0] s7_unc_count;
  output reg [MR_ROWS_BITS-1:0] s7_mrsp_rows;
  output reg [NUM_BANKS-1:0] s7_mrsp_read;

  // Bank configuration, registered
  //
  // Class and ownership registers only change while the engine is disabled
  // and idle, so the extra cycle here is never seen by a slot.
  reg     [              NUM_BANKS-1:0] bank_enabled_reg;
  reg     [              NUM_BANKS-1:0] bank_family_reg;
  reg     [            NUM_BANKS*2-1:0] bank_kind_reg;
  reg     [            NUM_BANKS*2-1:0] bank_slot_reg;
  reg     [     NUM_BANKS*TAG_BITS-1:0] bank_mask_reg;
  reg     [              NUM_BANKS-1:0] bank_acl_reg;
  reg     [              NUM_BANKS-1:0] bank_acl_family_reg;
  reg     [              NUM_BANKS-1:0] bank_acl_flag_reg;

  // Cycle 6 context
  reg                                   s6_valid_reg;
  reg                                   s6_search_reg;
  reg     [               MOP_BITS-1:0] s6_op_reg;
  reg                                   s6_family_reg;
  reg     [               VRF_BITS-1:0] s6_vrf_reg;
  reg     [               LEN_BITS-1:0] s6_len_reg;
  reg     [FAMILY_CLASSES*TAG_BITS-1:0] s6_class_tag_reg;
  reg                                   s6_hide_valid_reg;
  reg     [               LEN_BITS-1:0] s6_hide_len_reg;
  reg     [              NUM_BANKS-1:0] s6_read_reg;
  reg     [     NUM_BANKS*SET_BITS-1:0] s6_sets_reg;
  reg     [   SLOTS*SLOT_DATA_BITS-1:0] s6_data_reg;
  reg     [  SLOTS*SLOT_CHECK_BITS-1:0] s6_check_reg;
  reg     [                SLOTS*2-1:0] s6_err_reg;
  reg     [         SLOTS*SYN_BITS-1:0] s6_syn_reg;
  reg     [              ADDR_BITS-1:0] s6_addr_reg;
  reg     [           ACL_KEY_BITS-1:0] s6_acl_key_reg;
  reg     [         RANGE_CHECKERS-1:0] s6_sport_hit_reg;
  reg     [         RANGE_CHECKERS-1:0] s6_dport_hit_reg;
  reg     [                        2:0] s6_exact_type_reg;

  wire    [   SLOTS*SLOT_DATA_BITS-1:0] decoded_data;
  wire    [                SLOTS*2-1:0] decoded_err;
  wire    [         SLOTS*SYN_BITS-1:0] decoded_syn;

  integer                               bank;
  integer                               slot;

  always @(posedge clk) begin : config_regs
    reg [BO_BITS-1:0] owner;
    reg [CC_BITS-1:0] cfg;
    reg [ACC_BITS-1:0] acl_cfg;
    reg acl_owner;
    reg [LEN_BITS-1:0] min_len;
    reg [LEN_BITS-1:0] index_end;
    integer base_len;
    integer position;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owner = bank_owner[bank*BO_BITS+:BO_BITS];
      cfg = class_cfg[owner[CLASS_BITS-1:0]*CC_BITS+:CC_BITS];
      min_len = cfg[CC_MIN_LSB+:LEN_BITS];
      index_end = cfg[CC_P_LSB+:LEN_BITS];
      base_len = (min_len > index_end) ? {24'd0, min_len} : {24'd0, index_end};
      bank_enabled_reg[bank] <= owner[BO_BITS-1] && !owner[BO_ACL_BIT] && cfg[CC_VALID_BIT];
      bank_family_reg[bank] <= owner[CLASS_BITS-1];
      bank_slot_reg[bank*2+:2] <= owner[1:0];
      if (owner[CLASS_BITS-1] == FAMILY_V4) bank_kind_reg[bank*2+:2] <= KIND_V4;
      else if (cfg[CC_MAX_LSB+:LEN_BITS] > HALF_LEN) bank_kind_reg[bank*2+:2] <= KIND_V6L;
      else bank_kind_reg[bank*2+:2] <= KIND_V6S;
      for (position = 0; position < TAG_BITS; position = position + 1) begin
        bank_mask_reg[bank*TAG_BITS+TAG_BITS-1-position] <= (base_len > position + SET_BITS);
      end

      // ACL owner; the flag alone decides which error flag a bank feeds
      acl_cfg = acl_class_cfg[owner[ACL_CLASS_BITS-1:0]*ACC_BITS+:ACC_BITS];
      acl_owner = owner[BO_BITS-1] && (owner[OWNER_CLASS_BITS-1:0] >= ACL_FIRST) &&
          (owner[OWNER_CLASS_BITS-1:0] <= ACL_LAST);
      bank_acl_reg[bank] <= acl_owner && acl_cfg[ACC_ENABLED_BIT];
      bank_acl_family_reg[bank] <= acl_cfg[ACC_FAMILY_BIT];
      bank_acl_flag_reg[bank] <= owner[BO_BITS-1] && owner[BO_ACL_BIT];
    end
  end

  // Cycle 5: SECDED decode
  genvar way_slot;
  generate
    for (way_slot = 0; way_slot < SLOTS; way_slot = way_slot + 1) begin : g_dec
      wtn_secded_dec #(
          .NUM_BANKS     (NUM_BANKS),
          .SET_BITS      (SET_BITS),
          .WAYS          (WAYS),
          .V4_BITS       (V4_BITS),
          .V6_BITS       (V6_BITS),
          .VRF_BITS      (VRF_BITS),
          .NH_BITS       (NH_BITS),
          .OVF_DEPTH     (OVF_DEPTH),
          .REPAIR_DEPTH  (REPAIR_DEPTH),
          .ACL_ID_BITS   (ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
          .DATA_BITS     (SLOT_DATA_BITS),
          .CHECK_BITS    (SLOT_CHECK_BITS)
      ) u_dec (
          .data    (s5_rows[way_slot*SLOT_BITS+:SLOT_DATA_BITS]),
          .check   (s5_rows[way_slot*SLOT_BITS+SLOT_DATA_BITS+:SLOT_CHECK_BITS]),
          .data_out(decoded_data[way_slot*SLOT_DATA_BITS+:SLOT_DATA_BITS]),
          .err     (decoded_err[way_slot*2+:2]),
          .syndrome(decoded_syn[way_slot*SYN_BITS+:SYN_BITS])
      );
    end
  endgenerate

  // Cycle 5: the shape ACL_INSERT would give the key, once for every bank
  wire [LEN_BITS-1:0] key_src_len = s5_acl_key[ACLK_SLEN_LSB+:LEN_BITS];
  reg [2:0] exact_type;

  always @(*) begin
    if (s5_family == FAMILY_V4) exact_type = TYPE_ACL_V4;
    else if ((s5_len <= HALF_LEN) && (key_src_len <= HALF_LEN)) exact_type = TYPE_ACL_V6_SHORT;
    else if (key_src_len == {LEN_BITS{1'b0}}) exact_type = TYPE_ACL_V6_DST;
    else if (s5_len == {LEN_BITS{1'b0}}) exact_type = TYPE_ACL_V6_SRC;
    else exact_type = TYPE_EMPTY;
  end

  always @(posedge clk) begin
    if (!rst_n) s6_valid_reg <= 1'b0;
    else s6_valid_reg <= s5_valid;
  end

  // An uncorrectable word leaves the decoder unchanged, because its syndrome
  // never names a data position, so the response shows the poison as read.
  always @(posedge clk) begin
    s6_search_reg     <= s5_search;
    s6_op_reg         <= s5_op;
    s6_family_reg     <= s5_family;
    s6_vrf_reg        <= s5_vrf;
    s6_len_reg        <= s5_len;
    s6_class_tag_reg  <= s5_class_tag;
    s6_hide_valid_reg <= s5_hide_valid;
    s6_hide_len_reg   <= s5_hide_len;
    s6_read_reg       <= s5_read;
    s6_sets_reg       <= s5_sets;
    s6_addr_reg       <= s5_addr;
    s6_acl_key_reg    <= s5_acl_key;
    s6_sport_hit_reg  <= s5_sport_hit;
    s6_dport_hit_reg  <= s5_dport_hit;
    s6_exact_type_reg <= exact_type;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      s6_check_reg[slot*SLOT_CHECK_BITS+:SLOT_CHECK_BITS] <=
          s5_rows[slot*SLOT_BITS+SLOT_DATA_BITS+:SLOT_CHECK_BITS];
      s6_err_reg[slot*2+:2] <= decoded_err[slot*2+:2];
      s6_syn_reg[slot*SYN_BITS+:SYN_BITS] <= decoded_syn[slot*SYN_BITS+:SYN_BITS];
      s6_data_reg[slot*SLOT_DATA_BITS+:SLOT_DATA_BITS] <=
          decoded_data[slot*SLOT_DATA_BITS+:SLOT_DATA_BITS];
    end
  end

  // Cycle 6: error flags of the banks read
  wire [SLOTS-1:0] slot_read;
  wire [SLOTS-1:0] slot_corr;
  wire [SLOTS-1:0] slot_unc;
  wire [NUM_BANKS-1:0] bank_errored;
  wire [COUNT_BITS-1:0] corr_count;
  wire [COUNT_BITS-1:0] unc_count;
  wire exact_enable = s6_valid_reg && !s6_search_reg && ((s6_op_reg == MOP_READ_KEY) || (s6_op_reg == MOP_READ_MOVE));
  wire compare_enable = s6_valid_reg;

  genvar bank_index;
  genvar way_index;
  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : g_read
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_way
        localparam SLOT = bank_index * WAYS + way_index;
        assign slot_read[SLOT] = s6_valid_reg && s6_read_reg[bank_index];
        assign slot_corr[SLOT] = slot_read[SLOT] && (s6_err_reg[SLOT*2+:2] == ERR_CORR);
        assign slot_unc[SLOT]  = slot_read[SLOT] && (s6_err_reg[SLOT*2+:2] == ERR_UNC);
      end

      assign bank_errored[bank_index] = |(slot_corr[bank_index*WAYS+:WAYS] |
          slot_unc[bank_index*WAYS+:WAYS]);
    end
  endgenerate

  wtn_popcount #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .WIDTH         (SLOTS),
      .COUNT_BITS    (COUNT_BITS)
  ) u_corr_count (
      .bits (slot_corr),
      .count(corr_count)
  );

  wtn_popcount #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
      .WIDTH         (SLOTS),
      .COUNT_BITS    (COUNT_BITS)
  ) u_unc_count (
      .bits (slot_unc),
      .count(unc_count)
  );

  // Cycle 6: per-bank compare
  wire [NUM_BANKS-1:0] bank_hit;
  wire [NUM_BANKS*LEN_BITS-1:0] bank_len;
  wire [NUM_BANKS*NH_BITS-1:0] bank_nh;
  wire [SLOTS-1:0] bank_exact;

  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : g_bank
      wire [1:0] tag_slot = bank_slot_reg[bank_index*2+:2];

      wtn_cmp_bank #(
          .NUM_BANKS     (NUM_BANKS),
          .SET_BITS      (SET_BITS),
          .WAYS          (WAYS),
          .V4_BITS       (V4_BITS),
          .V6_BITS       (V6_BITS),
          .VRF_BITS      (VRF_BITS),
          .NH_BITS       (NH_BITS),
          .OVF_DEPTH     (OVF_DEPTH),
          .REPAIR_DEPTH  (REPAIR_DEPTH),
          .ACL_ID_BITS   (ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
      ) u_bank (
          .bank_read   (compare_enable && s6_read_reg[bank_index]),
          .bank_enabled(bank_enabled_reg[bank_index]),
          .bank_family (bank_family_reg[bank_index]),
          .bank_kind   (bank_kind_reg[bank_index*2+:2]),
          .base_mask   (bank_mask_reg[bank_index*TAG_BITS+:TAG_BITS]),
          .class_tag   (s6_class_tag_reg[tag_slot*TAG_BITS+:TAG_BITS]),
          .family      (s6_family_reg),
          .vrf         (s6_vrf_reg),
          .len         (s6_len_reg),
          .hide_valid  (s6_hide_valid_reg),
          .hide_len    (s6_hide_len_reg),
          .exact_enable(exact_enable),
          .data        (s6_data_reg[bank_index*WAYS*SLOT_DATA_BITS+:WAYS*SLOT_DATA_BITS]),
          .err         (s6_err_reg[bank_index*WAYS*2+:WAYS*2]),
          .best_hit    (bank_hit[bank_index]),
          .best_len    (bank_len[bank_index*LEN_BITS+:LEN_BITS]),
          .best_nh     (bank_nh[bank_index*NH_BITS+:NH_BITS]),
          .exact       (bank_exact[bank_index*WAYS+:WAYS])
      );
    end
  endgenerate

  // Cycle 6: rule compare of the ACL banks
  wire acl_search = s6_valid_reg && s6_search_reg;
  wire acl_exact_enable = s6_valid_reg && !s6_search_reg && (s6_op_reg == MOP_ACL_KEY);
  wire [NUM_BANKS-1:0] acl_hit;
  wire [NUM_BANKS*PRIORITY_BITS-1:0] acl_prio;
  wire [NUM_BANKS*NH_BITS-1:0] acl_result;
  wire [NUM_BANKS-1:0] acl_exact;

  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : g_acl
      wire rule_hit;
      wire [PRIORITY_BITS-1:0] rule_prio;
      wire [NH_BITS-1:0] rule_result;

      wtn_cmp_acl #(
          .NUM_BANKS     (NUM_BANKS),
          .SET_BITS      (SET_BITS),
          .WAYS          (WAYS),
          .V4_BITS       (V4_BITS),
          .V6_BITS       (V6_BITS),
          .VRF_BITS      (VRF_BITS),
          .NH_BITS       (NH_BITS),
          .OVF_DEPTH     (OVF_DEPTH),
          .REPAIR_DEPTH  (REPAIR_DEPTH),
          .ACL_ID_BITS   (ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
      ) u_acl (
          .bank_read   (compare_enable && s6_read_reg[bank_index]),
          .bank_acl    (bank_acl_reg[bank_index]),
          .family      (s6_family_reg),
          .addr        (s6_addr_reg),
          .len         (s6_len_reg),
          .acl_key     (s6_acl_key_reg),
          .sport_hit   (s6_sport_hit_reg),
          .dport_hit   (s6_dport_hit_reg),
          .exact_enable(acl_exact_enable),
          .exact_type  (s6_exact_type_reg),
          .data        (s6_data_reg[bank_index*WAYS*SLOT_DATA_BITS+:WAYS*SLOT_DATA_BITS]),
          .err         (s6_err_reg[bank_index*WAYS*2+:WAYS*2]),
          .hit         (rule_hit),
          .prio        (rule_prio),
          .result      (rule_result),
          .exact       (acl_exact[bank_index])
      );

      // wtn_cmp_acl compares on every slot, so we take its hit only for a
      // search, and only from a bank whose class serves the search's family.
      assign acl_hit[bank_index] = rule_hit && acl_search &&
          (bank_acl_family_reg[bank_index] == s6_family_reg);
      assign acl_prio[bank_index*PRIORITY_BITS+:PRIORITY_BITS] =
          {PRIORITY_BITS{acl_hit[bank_index]}} & rule_prio;
      assign acl_result[bank_index*NH_BITS+:NH_BITS] = {NH_BITS{acl_hit[bank_index]}} & rule_result;
    end
  endgenerate

  // Exact flags of the response; a rule's identity sits on way 0
  wire [SLOTS-1:0] slot_exact;

  generate
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin : g_exact
      assign slot_exact[bank_index*WAYS] = bank_exact[bank_index*WAYS] | acl_exact[bank_index];
      if (WAYS > 1) begin : g_rest
        assign slot_exact[bank_index*WAYS+1+:WAYS-1] = bank_exact[bank_index*WAYS+1+:WAYS-1];
      end
    end
  endgenerate

  // Cycle 6 results into cycle 7
  always @(posedge clk) begin
    if (!rst_n) begin
      s7_bank_hit     <= {NUM_BANKS{1'b0}};
      s7_error        <= 1'b0;
      s7_acl_bank_hit <= {NUM_BANKS{1'b0}};
      s7_acl_error    <= 1'b0;
      s7_rpt_valid    <= {NUM_BANKS{1'b0}};
      s7_corr_count   <= {COUNT_BITS{1'b0}};
      s7_unc_count    <= {COUNT_BITS{1'b0}};
      s7_mrsp_read    <= {NUM_BANKS{1'b0}};
    end else begin
      s7_bank_hit <= bank_hit;
      s7_error <= |(bank_errored & ~bank_acl_flag_reg);
      s7_acl_bank_hit <= acl_hit;
      s7_acl_error <= |(bank_errored & bank_acl_flag_reg);
      s7_rpt_valid <= bank_errored;
      s7_corr_count <= corr_count;
      s7_unc_count <= unc_count;
      s7_mrsp_read <= s6_valid_reg ? s6_read_reg : {NUM_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    s7_bank_len   <= bank_len;
    s7_bank_nh    <= bank_nh;
    s7_acl_bank_prio <= acl_prio;
    s7_acl_bank_result <= acl_result;
    s7_rpt_corr   <= slot_corr;
    s7_rpt_unc    <= slot_unc;
    s7_rpt_sets   <= s6_sets_reg;
    s7_rpt_syn    <= s6_syn_reg;
  end

  // Response rows are only loaded by maintenance reads, to save power
  generate
    for (way_slot = 0; way_slot < SLOTS; way_slot = way_slot + 1) begin : g_rows
      always @(posedge clk) begin
        if (s6_valid_reg && !s6_search_reg) begin
          s7_mrsp_rows[way_slot*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS] <=
              s6_data_reg[way_slot*SLOT_DATA_BITS+:SLOT_DATA_BITS];
          s7_mrsp_rows[way_slot*MR_WAY_BITS+MR_WAY_CHK_LSB+:SLOT_CHECK_BITS] <=
              s6_check_reg[way_slot*SLOT_CHECK_BITS+:SLOT_CHECK_BITS];
          s7_mrsp_rows[way_slot*MR_WAY_BITS+MR_WAY_ERR_LSB+:2] <= s6_err_reg[way_slot*2+:2];
          s7_mrsp_rows[way_slot*MR_WAY_BITS+MR_WAY_EXACT] <= slot_exact[way_slot];
        end
      end
    end
  endgenerate

endmodule
