// Compare of one normalized ACL rule against a search
module wtn_acl_match #(
    parameter NUM_BANKS      = 16,
    parameter SET_BITS       = 12,
    parameter WAYS           = 4,
    parameter V4_BITS        = 32,
    parameter V6_BITS        = 128,
    parameter VRF_BITS       = 10,
    parameter NH_BITS        = 20,
    parameter OVF_DEPTH      = 128,
    // Taken with the common set to keep instances uniform
    /* verilator lint_off UNUSEDPARAM */
    parameter REPAIR_DEPTH   = 4,
    /* verilator lint_on UNUSEDPARAM */
    parameter ACL_ID_BITS    = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH  = 32
) (
    search_family,
    search_key,
    search_dst,
    sport_hit,
    dport_hit,
    rule_family,
    rule_table,
    rule_dst,
    rule_dst_care,
    rule_src,
    rule_src_care,
    rule_proto,
    rule_proto_kind,
    rule_dport,
    rule_dport_kind,
    rule_sport,
    rule_sport_kind,
    hit
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [ACL_PORT_BITS-1:0] CHECKER_COUNT = RANGE_CHECKERS[ACL_PORT_BITS-1:0];

  input search_family;
  // The kinds and src_len of a search key are 0 and not compared
  /* verilator lint_off UNUSEDSIGNAL */
  input [ACL_KEY_BITS-1:0] search_key;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ADDR_BITS-1:0] search_dst;
  input [RANGE_CHECKERS-1:0] sport_hit;
  input [RANGE_CHECKERS-1:0] dport_hit;
  input rule_family;
  input [ACL_TABLE_FIELD-1:0] rule_table;
  input [ADDR_BITS-1:0] rule_dst;
  input [ADDR_BITS-1:0] rule_dst_care;
  input [ADDR_BITS-1:0] rule_src;
  input [ADDR_BITS-1:0] rule_src_care;
  input [ACL_PROTO_BITS-1:0] rule_proto;
  input [ACL_KIND_BITS-1:0] rule_proto_kind;
  input [ACL_PORT_BITS-1:0] rule_dport;
  input [ACL_KIND_BITS-1:0] rule_dport_kind;
  input [ACL_PORT_BITS-1:0] rule_sport;
  input [ACL_KIND_BITS-1:0] rule_sport_kind;
  output hit;

  // Search fields
  wire [ACL_ID_BITS-1:0] search_table = search_key[ACLK_TABLE_LSB+:ACL_ID_BITS];
  wire [ADDR_BITS-1:0] search_src = search_key[ACLK_SRC_LSB+:ADDR_BITS];
  wire [ACL_PROTO_BITS-1:0] search_proto = search_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS];
  wire [ACL_PORT_BITS-1:0] search_dport = search_key[ACLK_DPORT_LSB+:ACL_PORT_BITS];
  wire [ACL_PORT_BITS-1:0] search_sport = search_key[ACLK_SPORT_LSB+:ACL_PORT_BITS];
  wire search_l4_valid = search_key[ACLK_L4_BIT];

  // Family and table; the stored field is 8 bits whatever ACL_ID_BITS
  wire [ACL_TABLE_FIELD-1:0] search_table_field;

  generate
    if (ACL_ID_BITS < ACL_TABLE_FIELD) begin : g_table_pad
      assign search_table_field = {{(ACL_TABLE_FIELD - ACL_ID_BITS) {1'b0}}, search_table};
    end else begin : g_table_full
      assign search_table_field = search_table;
    end
  endgenerate

  wire family_equal = (rule_family == search_family);
  wire table_equal = (rule_table == search_table_field);

  // Prefixes on their care bits
  wire dst_equal = ~|((search_dst ^ rule_dst) & rule_dst_care);
  wire src_equal = ~|((search_src ^ rule_src) & rule_src_care);

  // Protocol
  wire proto_match = (rule_proto_kind == SPEC_ANY) ||
      ((rule_proto_kind == SPEC_EXACT) && (rule_proto == search_proto));

  // Ports; a checker number past the pool selects nothing
  wire dport_number_ok = (rule_dport < CHECKER_COUNT);
  wire sport_number_ok = (rule_sport < CHECKER_COUNT);
  wire dport_checker = dport_hit[rule_dport[CHECKER_BITS-1:0]];
  wire sport_checker = sport_hit[rule_sport[CHECKER_BITS-1:0]];

  wire dport_match = (rule_dport_kind == SPEC_ANY) ||
      (search_l4_valid && (rule_dport_kind == SPEC_EXACT) && (rule_dport == search_dport)) ||
      (search_l4_valid && (rule_dport_kind == SPEC_RANGE) && dport_number_ok &&
       dport_checker);
  wire sport_match = (rule_sport_kind == SPEC_ANY) ||
      (search_l4_valid && (rule_sport_kind == SPEC_EXACT) && (rule_sport == search_sport)) ||
      (search_l4_valid && (rule_sport_kind == SPEC_RANGE) && sport_number_ok &&
       sport_checker);

  assign hit = family_equal && table_equal && dst_equal && src_equal && proto_match &&
      dport_match && sport_match;

endmodule
