// Row data of a normalized ACL rule
//
// The shape follows from the family and both lengths, the first that fits,
// and every way carries valid 1 and that type. The payload is the fixed
// fields and then the shape's prefix field, way 0 first. A rule with no
// stored shape gets type 0, and callers never write one.
module wtn_acl_pack #(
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
    family,
    dst,
    dst_len,
    acl_key,
    prio,
    result,
    rule_type,
    data
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TOP = ACL_RULE_BITS - 1;
  localparam PREFIX = TOP - ACLR_PREFIX_OFF;
  localparam [LEN_BITS-1:0] HALF_LEN = V6_HALF[LEN_BITS-1:0];

  input family;
  input [ADDR_BITS-1:0] dst;
  input [LEN_BITS-1:0] dst_len;
  // l4_valid is a search field
  /* verilator lint_off UNUSEDSIGNAL */
  input [ACL_KEY_BITS-1:0] acl_key;
  /* verilator lint_on UNUSEDSIGNAL */
  input [PRIORITY_BITS-1:0] prio;
  input [NH_BITS-1:0] result;
  output reg [2:0] rule_type;
  output [WAYS*SLOT_DATA_BITS-1:0] data;

  // Key fields
  wire [ACL_ID_BITS-1:0] table_id = acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS];
  wire [ADDR_BITS-1:0] src = acl_key[ACLK_SRC_LSB+:ADDR_BITS];
  wire [LEN_BITS-1:0] src_len = acl_key[ACLK_SLEN_LSB+:LEN_BITS];

  // Shape
  always @(*) begin
    if (!family) rule_type = TYPE_ACL_V4;
    else if ((dst_len <= HALF_LEN) && (src_len <= HALF_LEN)) rule_type = TYPE_ACL_V6_SHORT;
    else if (src_len == {LEN_BITS{1'b0}}) rule_type = TYPE_ACL_V6_DST;
    else if (dst_len == {LEN_BITS{1'b0}}) rule_type = TYPE_ACL_V6_SRC;
    else rule_type = TYPE_EMPTY;
  end

  // Payload
  reg [ACL_RULE_BITS-1:0] payload;

  always @(*) begin
    payload = {ACL_RULE_BITS{1'b0}};
    payload[TOP-ACLR_TABLE_OFF-ACL_TABLE_FIELD+1+:ACL_ID_BITS] = table_id;
    payload[TOP-ACLR_DLEN_OFF-:LEN_BITS] = dst_len;
    payload[TOP-ACLR_SLEN_OFF-:LEN_BITS] = src_len;
    payload[TOP-ACLR_PROTO_OFF-:ACL_PROTO_BITS] = acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS];
    payload[TOP-ACLR_PKIND_OFF-:ACL_KIND_BITS] = acl_key[ACLK_PKIND_LSB+:ACL_KIND_BITS];
    payload[TOP-ACLR_DKIND_OFF-:ACL_KIND_BITS] = acl_key[ACLK_DKIND_LSB+:ACL_KIND_BITS];
    payload[TOP-ACLR_SKIND_OFF-:ACL_KIND_BITS] = acl_key[ACLK_SKIND_LSB+:ACL_KIND_BITS];
    payload[TOP-ACLR_DPORT_OFF-:ACL_PORT_BITS] = acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS];
    payload[TOP-ACLR_SPORT_OFF-:ACL_PORT_BITS] = acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS];
    payload[TOP-ACLR_PRIO_OFF-:PRIORITY_BITS] = prio;
    payload[TOP-ACLR_RESULT_OFF-:NH_BITS] = result;
    case (rule_type)
      TYPE_ACL_V4: begin
        payload[PREFIX-:V4_BITS] = dst[ADDR_BITS-1-:V4_BITS];
        payload[PREFIX-V4_BITS-:V4_BITS] = src[ADDR_BITS-1-:V4_BITS];
      end
      TYPE_ACL_V6_SHORT: begin
        payload[PREFIX-:V6_HALF] = dst[ADDR_BITS-1-:V6_HALF];
        payload[PREFIX-V6_HALF-:V6_HALF] = src[ADDR_BITS-1-:V6_HALF];
      end
      TYPE_ACL_V6_DST: payload[PREFIX-:V6_BITS] = dst;
      TYPE_ACL_V6_SRC: payload[PREFIX-:V6_BITS] = src;
      default: ;
    endcase
  end

  // Ways
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      assign data[way*SLOT_DATA_BITS+:SLOT_DATA_BITS] = {
        1'b1, rule_type, payload[TOP-way*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]
      };
    end
  endgenerate

endmodule
