// Slot context pipeline, cycles 1 to 11
//
// We register the issued slot (a search or the granted agent's operation) into
// stage 1 and carry only the fields each later stage needs, the ACL key among
// them. Write rows are encoded in cycle 1. The flush, ACL flush and pending
// registers live here because they are written and read at cycle 3, the point
// where searches and maintenance meet, and their verdicts ride along with the
// search to the compare and arbitration stages.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_slot_pipe #(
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
    enabled,
    issue_search,
    issue_maint,
    issue_agent,
    search_vrf,
    search_family,
    search_addr,
    search_tag,
    search_src_addr,
    search_proto,
    search_sport,
    search_dport,
    search_l4_valid,
    search_acl_id,
    mq_data,
    s1_valid,
    s1_search,
    s1_op,
    s1_family,
    s1_vrf,
    s1_addr,
    s1_mask,
    s1_sets,
    s1_enabled,
    s1_acl_key,
    s3_valid,
    s3_search,
    s3_op,
    s3_family,
    s3_vrf,
    s3_len,
    s3_addr,
    s3_mask,
    s3_first_set,
    s3_row,
    s3_raw,
    s3_nh,
    s3_evalid,
    s3_ovf_idx,
    s3_initdef,
    s3_occ_delta,
    s3_written_bank,
    s3_written_set,
    s3_class_tag,
    s3_enabled,
    s3_acl_key,
    s3_prio,
    s3_acl_idx,
    s3_sport_hit,
    s3_dport_hit,
    s5_valid,
    s5_search,
    s5_op,
    s5_family,
    s5_vrf,
    s5_len,
    s5_class_tag,
    s5_hide_valid,
    s5_hide_len,
    s5_addr,
    s5_acl_key,
    s5_sport_hit,
    s5_dport_hit,
    s7_valid,
    s7_search,
    s7_op,
    s7_agent,
    s7_family,
    s7_tag,
    s7_force_miss,
    s7_acl_force_miss,
    pipe_empty
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS_BITS = NUM_BANKS * SET_BITS;
  localparam CLASS_TAG_BITS = FAMILY_CLASSES * TAG_BITS;
  localparam DELTA_BITS = $clog2(WAYS + 1) + 1;
  localparam LAST_STAGE = RESULT_LATENCY - 1;

  input wire clk;
  input wire rst_n;
  input wire enabled;

  // Cycle 0 issue
  input wire issue_search;
  input wire issue_maint;
  input wire [AGENT_BITS-1:0] issue_agent;
  input wire [VRF_BITS-1:0] search_vrf;
  input wire search_family;
  input wire [ADDR_BITS-1:0] search_addr;
  input wire [SEARCH_TAG_BITS-1:0] search_tag;
  input wire [V6_BITS-1:0] search_src_addr;
  input wire [ACL_PROTO_BITS-1:0] search_proto;
  input wire [ACL_PORT_BITS-1:0] search_sport;
  input wire [ACL_PORT_BITS-1:0] search_dport;
  input wire search_l4_valid;
  input wire [ACL_ID_BITS-1:0] search_acl_id;
  input wire [MQ_BITS-1:0] mq_data;

  // Stage 1, to wtn_key
  output reg s1_valid;
  output reg s1_search;
  output reg [MOP_BITS-1:0] s1_op;
  output reg s1_family;
  output reg [VRF_BITS-1:0] s1_vrf;
  output reg [ADDR_BITS-1:0] s1_addr;
  output reg [NUM_BANKS-1:0] s1_mask;
  output reg [SETS_BITS-1:0] s1_sets;
  output reg s1_enabled;
  output reg [ACL_KEY_BITS-1:0] s1_acl_key;

  // Stage 3, the access stage
  output reg s3_valid;
  output reg s3_search;
  output reg [MOP_BITS-1:0] s3_op;
  output reg s3_family;
  output reg [VRF_BITS-1:0] s3_vrf;
  output reg [LEN_BITS-1:0] s3_len;
  output reg [ADDR_BITS-1:0] s3_addr;
  output reg [NUM_BANKS-1:0] s3_mask;
  output reg [SET_BITS-1:0] s3_first_set;
  output reg [ROW_BITS-1:0] s3_row;
  output reg [WAYS-1:0] s3_raw;
  output reg [NH_BITS-1:0] s3_nh;
  output reg s3_evalid;
  output reg [OVF_IDX_BITS-1:0] s3_ovf_idx;
  output reg s3_initdef;
  output reg [DELTA_BITS-1:0] s3_occ_delta;
  output reg [BANK_BITS-1:0] s3_written_bank;
  output reg [SET_BITS-1:0] s3_written_set;
  input wire [CLASS_TAG_BITS-1:0] s3_class_tag;
  output reg s3_enabled;
  output reg [ACL_KEY_BITS-1:0] s3_acl_key;
  output reg [PRIORITY_BITS-1:0] s3_prio;
  output reg [ACL_OVF_IDX_BITS-1:0] s3_acl_idx;
  input wire [RANGE_CHECKERS-1:0] s3_sport_hit;
  input wire [RANGE_CHECKERS-1:0] s3_dport_hit;

  // Stage 5, to wtn_cmp
  output reg s5_valid;
  output reg s5_search;
  output reg [MOP_BITS-1:0] s5_op;
  output reg s5_family;
  output reg [VRF_BITS-1:0] s5_vrf;
  output reg [LEN_BITS-1:0] s5_len;
  output reg [CLASS_TAG_BITS-1:0] s5_class_tag;
  output reg s5_hide_valid;
  output reg [LEN_BITS-1:0] s5_hide_len;
  output reg [ADDR_BITS-1:0] s5_addr;
  output reg [ACL_KEY_BITS-1:0] s5_acl_key;
  output reg [RANGE_CHECKERS-1:0] s5_sport_hit;
  output reg [RANGE_CHECKERS-1:0] s5_dport_hit;

  // Stage 7, to wtn_arb and the response
  output reg s7_valid;
  output reg s7_search;
  output reg [MOP_BITS-1:0] s7_op;
  output reg [AGENT_BITS-1:0] s7_agent;
  output reg s7_family;
  output reg [SEARCH_TAG_BITS-1:0] s7_tag;
  output reg s7_force_miss;
  output reg s7_acl_force_miss;

  output wire pipe_empty;

  // Context registers
  reg [AGENT_BITS-1:0] s1_agent;
  reg [LEN_BITS-1:0] s1_len;
  reg [SEARCH_TAG_BITS-1:0] s1_tag;
  reg [ROW_BITS-1:0] s1_row;
  reg [WAYS-1:0] s1_raw;
  reg [WAYS-1:0] s1_old_valid;
  reg [NH_BITS-1:0] s1_nh;
  reg s1_evalid;
  reg [OVF_IDX_BITS-1:0] s1_ovf_idx;
  reg s1_initdef;
  reg [PRIORITY_BITS-1:0] s1_prio;
  reg [ACL_OVF_IDX_BITS-1:0] s1_acl_idx;

  reg s2_valid;
  reg s2_search;
  reg [MOP_BITS-1:0] s2_op;
  reg [AGENT_BITS-1:0] s2_agent;
  reg s2_family;
  reg [VRF_BITS-1:0] s2_vrf;
  reg [LEN_BITS-1:0] s2_len;
  reg [ADDR_BITS-1:0] s2_addr;
  reg [SEARCH_TAG_BITS-1:0] s2_tag;
  reg [NUM_BANKS-1:0] s2_mask;
  reg [SETS_BITS-1:0] s2_sets;
  reg [ROW_BITS-1:0] s2_row;
  reg [WAYS-1:0] s2_raw;
  reg [NH_BITS-1:0] s2_nh;
  reg s2_evalid;
  reg [OVF_IDX_BITS-1:0] s2_ovf_idx;
  reg s2_initdef;
  reg s2_enabled;
  reg [DELTA_BITS-1:0] s2_occ_delta;
  reg [ACL_KEY_BITS-1:0] s2_acl_key;
  reg [PRIORITY_BITS-1:0] s2_prio;
  reg [ACL_OVF_IDX_BITS-1:0] s2_acl_idx;

  reg [AGENT_BITS-1:0] s3_agent;
  reg [SEARCH_TAG_BITS-1:0] s3_tag;

  reg s4_valid;
  reg s4_search;
  reg [MOP_BITS-1:0] s4_op;
  reg [AGENT_BITS-1:0] s4_agent;
  reg s4_family;
  reg [VRF_BITS-1:0] s4_vrf;
  reg [LEN_BITS-1:0] s4_len;
  reg [SEARCH_TAG_BITS-1:0] s4_tag;
  reg [CLASS_TAG_BITS-1:0] s4_class_tag;
  reg s4_force_miss;
  reg s4_hide_valid;
  reg [LEN_BITS-1:0] s4_hide_len;
  reg [ADDR_BITS-1:0] s4_addr;
  reg [ACL_KEY_BITS-1:0] s4_acl_key;
  reg [RANGE_CHECKERS-1:0] s4_sport_hit;
  reg [RANGE_CHECKERS-1:0] s4_dport_hit;
  reg s4_acl_force_miss;

  reg [AGENT_BITS-1:0] s5_agent;
  reg [SEARCH_TAG_BITS-1:0] s5_tag;
  reg s5_force_miss;
  reg s5_acl_force_miss;

  reg s6_valid;
  reg s6_search;
  reg [MOP_BITS-1:0] s6_op;
  reg [AGENT_BITS-1:0] s6_agent;
  reg s6_family;
  reg [SEARCH_TAG_BITS-1:0] s6_tag;
  reg s6_force_miss;
  reg s6_acl_force_miss;


  // Flush and pending registers
  reg flush_active_reg;
  reg [VRF_BITS-1:0] flush_vrf_reg;
  reg pending_active_reg;
  reg pending_family_reg;
  reg [VRF_BITS-1:0] pending_vrf_reg;
  reg [LEN_BITS-1:0] pending_len_reg;
  reg [ADDR_BITS-1:0] pending_addr_reg;
  reg acl_flush_active_reg;
  reg [ACL_ID_BITS-1:0] acl_flush_table_reg;

  // Issue decode
  wire issue = issue_search || issue_maint;
  wire [MOP_BITS-1:0] mq_op = mq_data[MQ_OP_LSB+:MOP_BITS];
  wire mq_init = mq_op == MOP_INIT_ROW;

  // ACL key of a search; the destination rides in the address field
  reg [ACL_KEY_BITS-1:0] search_acl_key;

  always @(*) begin
    search_acl_key = {ACL_KEY_BITS{1'b0}};
    search_acl_key[ACLK_L4_BIT] = search_l4_valid;
    search_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS] = search_sport;
    search_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS] = search_dport;
    search_acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = search_proto;
    search_acl_key[ACLK_SRC_LSB+:V6_BITS] = search_src_addr;
    search_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS] = search_acl_id;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always @(posedge clk) begin
    s1_search  <= issue_search;
    s1_agent   <= issue_agent;
    s1_enabled <= enabled;
    s1_tag     <= search_tag;
    if (issue_search) begin
      s1_op      <= MOP_NOP;
      s1_family  <= search_family;
      s1_vrf     <= search_vrf;
      s1_len     <= {LEN_BITS{1'b0}};
      s1_addr    <= search_addr;
      s1_acl_key <= search_acl_key;
    end else begin
      s1_op      <= mq_op;
      s1_family  <= mq_data[MQ_FAMILY_LSB];
      s1_vrf     <= mq_data[MQ_VRF_LSB+:VRF_BITS];
      s1_len     <= mq_data[MQ_LEN_LSB+:LEN_BITS];
      s1_addr    <= mq_data[MQ_ADDR_LSB+:ADDR_BITS];
      s1_acl_key <= mq_data[MQ_ACL_KEY_LSB+:ACL_KEY_BITS];
    end
    s1_mask      <= mq_data[MQ_MASK_LSB+:NUM_BANKS];
    s1_sets      <= mq_data[MQ_SETS_LSB+:SETS_BITS];
    s1_raw       <= mq_init ? {WAYS{1'b0}} : mq_data[MQ_RAW_LSB+:WAYS];
    s1_row       <= mq_init ? {ROW_BITS{1'b0}} : mq_data[MQ_ROW_LSB+:ROW_BITS];
    s1_old_valid <= mq_data[MQ_OLDV_LSB+:WAYS];
    s1_nh        <= mq_data[MQ_NH_LSB+:NH_BITS];
    s1_evalid    <= mq_data[MQ_EVALID_LSB];
    s1_ovf_idx   <= mq_data[MQ_OVF_IDX_LSB+:OVF_IDX_BITS];
    s1_initdef   <= mq_data[MQ_INITDEF_LSB];
    s1_prio      <= mq_data[MQ_PRIO_LSB+:PRIORITY_BITS];
    s1_acl_idx   <= mq_data[MQ_ACL_IDX_LSB+:ACL_OVF_IDX_BITS];
  end

  // Write row encoding and occupancy change
  wire [ROW_BITS-1:0] s1_row_enc;
  reg [DELTA_BITS-1:0] s1_occ_delta;
  integer w;

  genvar gw;
  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : g_enc
      wire [ SLOT_DATA_BITS-1:0] data = s1_row[gw*SLOT_BITS+:SLOT_DATA_BITS];
      wire [SLOT_CHECK_BITS-1:0] check;

      wtn_secded_enc #(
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
      ) u_enc (
          .data (data),
          .check(check)
      );

      assign s1_row_enc[gw*SLOT_BITS+:SLOT_BITS] = s1_raw[gw] ? s1_row[gw*SLOT_BITS+:SLOT_BITS] : {check, data};
    end
  endgenerate

  always @(*) begin
    s1_occ_delta = {DELTA_BITS{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      s1_occ_delta = s1_occ_delta + {{(DELTA_BITS - 1) {1'b0}}, s1_row[w*SLOT_BITS+SLOT_VALID_BIT]} - {{(DELTA_BITS - 1) {1'b0}}, s1_old_valid[w]};
    end
  end

  // Stage 2
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s2_search    <= s1_search;
    s2_op        <= s1_op;
    s2_agent     <= s1_agent;
    s2_family    <= s1_family;
    s2_vrf       <= s1_vrf;
    s2_len       <= s1_len;
    s2_addr      <= s1_addr;
    s2_tag       <= s1_tag;
    s2_mask      <= s1_mask;
    s2_sets      <= s1_sets;
    s2_row       <= s1_row_enc;
    s2_raw       <= s1_raw;
    s2_nh        <= s1_nh;
    s2_evalid    <= s1_evalid;
    s2_ovf_idx   <= s1_ovf_idx;
    s2_initdef   <= s1_initdef;
    s2_enabled   <= s1_enabled;
    s2_occ_delta <= s1_occ_delta;
    s2_acl_key   <= s1_acl_key;
    s2_prio      <= s1_prio;
    s2_acl_idx   <= s1_acl_idx;
  end

  // Written bank and its set
  reg [BANK_BITS-1:0] s2_written_bank;
  reg [SET_BITS-1:0] s2_written_set;
  integer b;

  always @(*) begin
    s2_written_bank = {BANK_BITS{1'b0}};
    s2_written_set  = s2_sets[0+:SET_BITS];
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (s2_mask[b] && s2_op == MOP_WRITE_ROW) begin
        s2_written_bank = b[BANK_BITS-1:0];
        s2_written_set  = s2_sets[b*SET_BITS+:SET_BITS];
      end
    end
  end

  // Stage 3
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    s3_search       <= s2_search;
    s3_op           <= s2_op;
    s3_agent        <= s2_agent;
    s3_family       <= s2_family;
    s3_vrf          <= s2_vrf;
    s3_len          <= s2_len;
    s3_addr         <= s2_addr;
    s3_tag          <= s2_tag;
    s3_mask         <= s2_mask;
    s3_first_set    <= s2_sets[0+:SET_BITS];
    s3_row          <= s2_row;
    s3_raw          <= s2_raw;
    s3_nh           <= s2_nh;
    s3_evalid       <= s2_evalid;
    s3_ovf_idx      <= s2_ovf_idx;
    s3_initdef      <= s2_initdef;
    s3_enabled      <= s2_enabled;
    s3_occ_delta    <= s2_occ_delta;
    s3_written_bank <= s2_written_bank;
    s3_written_set  <= s2_written_set;
    s3_acl_key      <= s2_acl_key;
    s3_prio         <= s2_prio;
    s3_acl_idx      <= s2_acl_idx;
  end

  // Flush and pending checks
  reg [ADDR_BITS-1:0] pending_mask;
  integer i;

  always @(*) begin
    for (i = 0; i < ADDR_BITS; i = i + 1) begin
      pending_mask[ADDR_BITS-1-i] = i < pending_len_reg;
    end
  end

  wire [ACL_ID_BITS-1:0] s3_acl_table = s3_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS];
  wire flush_hit = flush_active_reg && (flush_vrf_reg == s3_vrf);
  wire acl_flush_hit = acl_flush_active_reg && (acl_flush_table_reg == s3_acl_table);
  wire s3_force_miss = !s3_enabled || !enabled || flush_hit;
  wire s3_acl_force_miss = !s3_enabled || !enabled || acl_flush_hit;
  wire s3_hide = pending_active_reg && (pending_family_reg == s3_family) &&
      (pending_vrf_reg == s3_vrf) && (((s3_addr ^ pending_addr_reg) & pending_mask) == {ADDR_BITS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_active_reg     <= 1'b0;
      pending_active_reg   <= 1'b0;
      acl_flush_active_reg <= 1'b0;
    end else if (s3_valid && !s3_search) begin
      if (s3_op == MOP_FLUSH) begin
        flush_active_reg <= s3_evalid;
      end
      if (s3_op == MOP_ACL_FLUSH) begin
        acl_flush_active_reg <= s3_evalid;
      end
      if (s3_op == MOP_PENDING) begin
        pending_active_reg <= s3_evalid;
      end
    end
  end

  always @(posedge clk) begin
    if (s3_valid && !s3_search && s3_op == MOP_FLUSH) begin
      flush_vrf_reg <= s3_vrf;
    end
    if (s3_valid && !s3_search && s3_op == MOP_PENDING) begin
      pending_family_reg <= s3_family;
      pending_vrf_reg    <= s3_vrf;
      pending_len_reg    <= s3_len;
      pending_addr_reg   <= s3_addr;
    end
    if (s3_valid && !s3_search && s3_op == MOP_ACL_FLUSH) begin
      acl_flush_table_reg <= s3_acl_table;
    end
  end

  // Stage 4
  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    s4_search         <= s3_search;
    s4_op             <= s3_op;
    s4_agent          <= s3_agent;
    s4_family         <= s3_family;
    s4_vrf            <= s3_vrf;
    s4_len            <= s3_len;
    s4_tag            <= s3_tag;
    s4_class_tag      <= s3_class_tag;
    s4_force_miss     <= s3_search && s3_force_miss;
    s4_hide_valid     <= s3_search && s3_hide;
    s4_hide_len       <= pending_len_reg;
    s4_addr           <= s3_addr;
    s4_acl_key        <= s3_acl_key;
    s4_sport_hit      <= s3_sport_hit;
    s4_dport_hit      <= s3_dport_hit;
    s4_acl_force_miss <= s3_search && s3_acl_force_miss;
  end

  // Stage 5
  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always @(posedge clk) begin
    s5_search         <= s4_search;
    s5_op             <= s4_op;
    s5_agent          <= s4_agent;
    s5_family         <= s4_family;
    s5_vrf            <= s4_vrf;
    s5_len            <= s4_len;
    s5_tag            <= s4_tag;
    s5_class_tag      <= s4_class_tag;
    s5_force_miss     <= s4_force_miss;
    s5_hide_valid     <= s4_hide_valid;
    s5_hide_len       <= s4_hide_len;
    s5_addr           <= s4_addr;
    s5_acl_key        <= s4_acl_key;
    s5_sport_hit      <= s4_sport_hit;
    s5_dport_hit      <= s4_dport_hit;
    s5_acl_force_miss <= s4_acl_force_miss;
  end

  // Stages 6 and 7
  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
      s7_valid <= s6_valid;
    end
  end

  always @(posedge clk) begin
    s6_search         <= s5_search;
    s6_op             <= s5_op;
    s6_agent          <= s5_agent;
    s6_family         <= s5_family;
    s6_tag            <= s5_tag;
    s6_force_miss     <= s5_force_miss;
    s6_acl_force_miss <= s5_acl_force_miss;

    s7_search         <= s6_search;
    s7_op             <= s6_op;
    s7_agent          <= s6_agent;
    s7_family         <= s6_family;
    s7_tag            <= s6_tag;
    s7_force_miss     <= s6_force_miss;
    s7_acl_force_miss <= s6_acl_force_miss;
  end

  // Searches in flight, for STATUS.idle
  // Only searches issued while enabled count. Those taken while disabled read
  // no bank, and a disabled engine under steady traffic must still go idle.
  // Maintenance slots do not count, so a scrub read never refuses a class write.
  reg [LAST_STAGE:1] live_search_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_search_reg <= {LAST_STAGE{1'b0}};
    end else begin
      live_search_reg <= {live_search_reg[LAST_STAGE-1:1], issue_search && enabled};
    end
  end

  assign pipe_empty = !(|live_search_reg);

endmodule
