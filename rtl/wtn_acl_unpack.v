// Rule fields of a decoded ACL bank row
//
// A row holds a rule when every way is valid, none is uncorrectable, and all
// ways carry one type from 1 to 4. We cut the fixed fields from the payload,
// which is way 0 first, and place the shape's prefix field into left-aligned
// destination and source words, with masks of the bits the shape stores.
module wtn_acl_unpack #(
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
    data,
    err,
    rule,
    rule_type,
    family,
    dst,
    dst_store_mask,
    src_store_mask,
    dst_len,
    table_field,
    acl_key,
    prio,
    result
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TOP = ACL_RULE_BITS - 1;
  localparam PREFIX = TOP - ACLR_PREFIX_OFF;

  input [WAYS*SLOT_DATA_BITS-1:0] data;
  input [WAYS*2-1:0] err;
  output rule;
  output [2:0] rule_type;
  output family;
  output reg [ADDR_BITS-1:0] dst;
  output reg [ADDR_BITS-1:0] dst_store_mask;
  output reg [ADDR_BITS-1:0] src_store_mask;
  output [LEN_BITS-1:0] dst_len;
  output [ACL_TABLE_FIELD-1:0] table_field;
  output [ACL_KEY_BITS-1:0] acl_key;
  output [PRIORITY_BITS-1:0] prio;
  output [NH_BITS-1:0] result;

  // Slot headers and payload
  wire [WAYS-1:0] way_valid;
  wire [WAYS-1:0] way_same_type;
  wire [WAYS-1:0] way_poisoned;
  // No shape reads the payload past its prefix field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACL_RULE_BITS-1:0] payload;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rule_type = data[SLOT_TYPE_MSB:SLOT_TYPE_LSB];

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      assign way_valid[way] = data[way*SLOT_DATA_BITS+SLOT_VALID_BIT];
      assign way_same_type[way] = (data[way*SLOT_DATA_BITS+SLOT_TYPE_LSB+:3] == rule_type);
      assign way_poisoned[way] = (err[way*2+:2] == ERR_UNC);
      assign payload[TOP-way*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
          data[way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
    end
  endgenerate

  // Whole-set rule test
  wire type_ok = (rule_type >= TYPE_ACL_V4) && (rule_type <= TYPE_ACL_V6_SRC);

  assign rule = (&way_valid) && (&way_same_type) && !(|way_poisoned) && type_ok;
  assign family = (rule_type != TYPE_ACL_V4);

  // Fixed fields
  assign table_field = payload[TOP-ACLR_TABLE_OFF-:ACL_TABLE_FIELD];
  assign dst_len = payload[TOP-ACLR_DLEN_OFF-:LEN_BITS];
  assign prio = payload[TOP-ACLR_PRIO_OFF-:PRIORITY_BITS];
  assign result = payload[TOP-ACLR_RESULT_OFF-:NH_BITS];

  // Prefix field by shape
  reg [ADDR_BITS-1:0] src;

  always @(*) begin
    dst = {ADDR_BITS{1'b0}};
    src = {ADDR_BITS{1'b0}};
    dst_store_mask = {ADDR_BITS{1'b0}};
    src_store_mask = {ADDR_BITS{1'b0}};
    case (rule_type)
      TYPE_ACL_V4: begin
        dst[ADDR_BITS-1-:V4_BITS] = payload[PREFIX-:V4_BITS];
        src[ADDR_BITS-1-:V4_BITS] = payload[PREFIX-V4_BITS-:V4_BITS];
        dst_store_mask[ADDR_BITS-1-:V4_BITS] = {V4_BITS{1'b1}};
        src_store_mask[ADDR_BITS-1-:V4_BITS] = {V4_BITS{1'b1}};
      end
      TYPE_ACL_V6_SHORT: begin
        dst[ADDR_BITS-1-:V6_HALF] = payload[PREFIX-:V6_HALF];
        src[ADDR_BITS-1-:V6_HALF] = payload[PREFIX-V6_HALF-:V6_HALF];
        dst_store_mask[ADDR_BITS-1-:V6_HALF] = {V6_HALF{1'b1}};
        src_store_mask[ADDR_BITS-1-:V6_HALF] = {V6_HALF{1'b1}};
      end
      TYPE_ACL_V6_DST: begin
        dst = payload[PREFIX-:V6_BITS];
        dst_store_mask = {ADDR_BITS{1'b1}};
      end
      TYPE_ACL_V6_SRC: begin
        src = payload[PREFIX-:V6_BITS];
        src_store_mask = {ADDR_BITS{1'b1}};
      end
      default: ;
    endcase
  end

  // ACL key of the rule, as a maintenance request carries it
  wire [ACL_ID_BITS-1:0] table_id = table_field[ACL_ID_BITS-1:0];

  assign acl_key = {
    table_id,
    src,
    payload[TOP-ACLR_SLEN_OFF-:LEN_BITS],
    payload[TOP-ACLR_PROTO_OFF-:ACL_PROTO_BITS],
    payload[TOP-ACLR_PKIND_OFF-:ACL_KIND_BITS],
    payload[TOP-ACLR_DKIND_OFF-:ACL_KIND_BITS],
    payload[TOP-ACLR_SKIND_OFF-:ACL_KIND_BITS],
    payload[TOP-ACLR_DPORT_OFF-:ACL_PORT_BITS],
    payload[TOP-ACLR_SPORT_OFF-:ACL_PORT_BITS],
    1'b0
  };

endmodule
