// Rule compare and identity flag of one ACL bank
//
// The decoded row is unpacked into one rule, and a search hits it when the
// row holds a rule of the search's family and every field passes. Each
// prefix is compared on the thermometer of its stored length cut to the
// width its shape stores. An ACL_KEY slot instead asks whether the row holds
// exactly what ACL_INSERT would store for the key.
module wtn_cmp_acl #(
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
    bank_read,
    bank_acl,
    family,
    addr,
    len,
    acl_key,
    sport_hit,
    dport_hit,
    exact_enable,
    exact_type,
    data,
    err,
    hit,
    prio,
    result,
    exact
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input bank_read;
  input bank_acl;
  input family;
  input [ADDR_BITS-1:0] addr;
  input [LEN_BITS-1:0] len;
  input [ACL_KEY_BITS-1:0] acl_key;
  input [RANGE_CHECKERS-1:0] sport_hit;
  input [RANGE_CHECKERS-1:0] dport_hit;
  input exact_enable;
  input [2:0] exact_type;
  input [WAYS*SLOT_DATA_BITS-1:0] data;
  input [WAYS*2-1:0] err;
  output hit;
  output [PRIORITY_BITS-1:0] prio;
  output [NH_BITS-1:0] result;
  output exact;

  // Stored rule
  wire stored_rule;
  wire [2:0] stored_type;
  wire stored_family;
  wire [ADDR_BITS-1:0] stored_dst;
  wire [ADDR_BITS-1:0] dst_store_mask;
  wire [ADDR_BITS-1:0] src_store_mask;
  wire [LEN_BITS-1:0] stored_dst_len;
  wire [ACL_TABLE_FIELD-1:0] stored_table;
  // The stored key's table is the cut field and its l4_valid is 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACL_KEY_BITS-1:0] stored_key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRIORITY_BITS-1:0] stored_prio;
  wire [NH_BITS-1:0] stored_result;

  wtn_acl_unpack #(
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
  ) u_unpack (
      .data          (data),
      .err           (err),
      .rule          (stored_rule),
      .rule_type     (stored_type),
      .family        (stored_family),
      .dst           (stored_dst),
      .dst_store_mask(dst_store_mask),
      .src_store_mask(src_store_mask),
      .dst_len       (stored_dst_len),
      .table_field   (stored_table),
      .acl_key       (stored_key),
      .prio          (stored_prio),
      .result        (stored_result)
  );

  wire [ADDR_BITS-1:0] stored_src = stored_key[ACLK_SRC_LSB+:ADDR_BITS];
  wire [LEN_BITS-1:0] stored_src_len = stored_key[ACLK_SLEN_LSB+:LEN_BITS];

  wire live = bank_read && bank_acl && stored_rule;

  // Care bits: the length thermometer cut to the stored width
  wire [ADDR_BITS-1:0] dst_len_mask;
  wire [ADDR_BITS-1:0] src_len_mask;

  genvar position;
  generate
    for (position = 0; position < ADDR_BITS; position = position + 1) begin : g_care
      localparam [LEN_BITS-1:0] PREFIX_BIT = position[LEN_BITS-1:0];
      assign dst_len_mask[ADDR_BITS-1-position] = (stored_dst_len > PREFIX_BIT);
      assign src_len_mask[ADDR_BITS-1-position] = (stored_src_len > PREFIX_BIT);
    end
  endgenerate

  // Search match
  wire search_match;

  wtn_acl_match #(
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
  ) u_match (
      .search_family  (family),
      .search_key     (acl_key),
      .search_dst     (addr),
      .sport_hit      (sport_hit),
      .dport_hit      (dport_hit),
      .rule_family    (stored_family),
      .rule_table     (stored_table),
      .rule_dst       (stored_dst),
      .rule_dst_care  (dst_len_mask & dst_store_mask),
      .rule_src       (stored_src),
      .rule_src_care  (src_len_mask & src_store_mask),
      .rule_proto     (stored_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS]),
      .rule_proto_kind(stored_key[ACLK_PKIND_LSB+:ACL_KIND_BITS]),
      .rule_dport     (stored_key[ACLK_DPORT_LSB+:ACL_PORT_BITS]),
      .rule_dport_kind(stored_key[ACLK_DKIND_LSB+:ACL_KIND_BITS]),
      .rule_sport     (stored_key[ACLK_SPORT_LSB+:ACL_PORT_BITS]),
      .rule_sport_kind(stored_key[ACLK_SKIND_LSB+:ACL_KIND_BITS]),
      .hit            (search_match)
  );

  assign hit = live && search_match;
  assign prio = {PRIORITY_BITS{hit}} & stored_prio;
  assign result = {NH_BITS{hit}} & stored_result;

  // Identity: the fields from table to sport and the stored prefix bits
  wire [ACL_TABLE_FIELD-1:0] key_table_field;

  generate
    if (ACL_ID_BITS < ACL_TABLE_FIELD) begin : g_table_pad
      assign key_table_field = {
        {(ACL_TABLE_FIELD - ACL_ID_BITS) {1'b0}}, acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS]
      };
    end else begin : g_table_full
      assign key_table_field = acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS];
    end
  endgenerate

  wire fields_equal = (stored_table == key_table_field) && (stored_dst_len == len) &&
      (stored_key[ACLK_SRC_LSB-1:ACLK_SPORT_LSB] == acl_key[ACLK_SRC_LSB-1:ACLK_SPORT_LSB]);
  wire prefixes_equal = ~|((stored_dst ^ addr) & dst_store_mask) &&
      ~|((stored_src ^ acl_key[ACLK_SRC_LSB+:ADDR_BITS]) & src_store_mask);

  assign exact = exact_enable && live && (stored_type == exact_type) && fields_equal &&
      prefixes_equal;

endmodule
