// ACL material of one bank, masked to its owner class's fixed material
//
// The table id is always kept, each address field keeps its first min bits
// and the protocol and ports are kept when the class's flag requires them.
// The enabled and family bits are not looked at, because a bank whose owner
// is not an enabled ACL class of the slot's family never takes the ACL set.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_acl_mask #(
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
    material,
    acl_class,
    masked
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each thermometer is cut into groups of eight positions, so a position
  // is one AND-OR of two small decodes of the minimum
  localparam GROUP_BITS = 3;
  localparam GROUP_SIZE = 1 << GROUP_BITS;
  localparam UPPER_BITS = LEN_BITS - GROUP_BITS;
  localparam GROUPS = (V6_BITS + GROUP_SIZE - 1) / GROUP_SIZE;

  input [ACL_MAT_BITS-1:0] material;
  // The maximums, family and enabled bit do not shape the material
  /* verilator lint_off UNUSEDSIGNAL */
  input [ACC_BITS-1:0] acl_class;
  /* verilator lint_on UNUSEDSIGNAL */
  output [ACL_MAT_BITS-1:0] masked;

  wire [LEN_BITS-1:0] dst_min;
  wire [LEN_BITS-1:0] src_min;
  wire [GROUPS-1:0] dst_group_full;
  wire [GROUPS-1:0] dst_group_partial;
  wire [GROUPS-1:0] src_group_full;
  wire [GROUPS-1:0] src_group_partial;
  wire [GROUP_SIZE-1:0] dst_low_care;
  wire [GROUP_SIZE-1:0] src_low_care;
  wire [V6_BITS-1:0] dst_care;
  wire [V6_BITS-1:0] src_care;
  wire [ACL_MAT_BITS-1:0] care;

  assign dst_min = acl_class[ACC_DMIN_LSB+:LEN_BITS];
  assign src_min = acl_class[ACC_SMIN_LSB+:LEN_BITS];

  // Position p from the top of an address is kept when min > p. A minimum
  // past the last group keeps the whole field.
  genvar group;
  genvar position;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [UPPER_BITS-1:0] GROUP_INDEX = group;
      assign dst_group_full[group] = dst_min[LEN_BITS-1:GROUP_BITS] > GROUP_INDEX;
      assign dst_group_partial[group] = dst_min[LEN_BITS-1:GROUP_BITS] == GROUP_INDEX;
      assign src_group_full[group] = src_min[LEN_BITS-1:GROUP_BITS] > GROUP_INDEX;
      assign src_group_partial[group] = src_min[LEN_BITS-1:GROUP_BITS] == GROUP_INDEX;
    end

    // The last position of a group is kept only by a full group
    for (position = 0; position < GROUP_SIZE - 1; position = position + 1) begin : g_low
      localparam [GROUP_BITS-1:0] LOW_INDEX = position;
      assign dst_low_care[position] = dst_min[GROUP_BITS-1:0] > LOW_INDEX;
      assign src_low_care[position] = src_min[GROUP_BITS-1:0] > LOW_INDEX;
    end
    assign dst_low_care[GROUP_SIZE-1] = 1'b0;
    assign src_low_care[GROUP_SIZE-1] = 1'b0;

    for (position = 0; position < V6_BITS; position = position + 1) begin : g_care
      assign dst_care[V6_BITS-1-position] = dst_group_full[position/GROUP_SIZE] |
          (dst_group_partial[position/GROUP_SIZE] & dst_low_care[position%GROUP_SIZE]);
      assign src_care[V6_BITS-1-position] = src_group_full[position/GROUP_SIZE] |
          (src_group_partial[position/GROUP_SIZE] & src_low_care[position%GROUP_SIZE]);
    end
  endgenerate

  // Field masks in material order
  assign care[ACLM_TABLE_LSB+:ACL_ID_BITS] = {ACL_ID_BITS{1'b1}};
  assign care[ACLM_DST_LSB+:V6_BITS] = dst_care;
  assign care[ACLM_SRC_LSB+:V6_BITS] = src_care;
  assign care[ACLM_PROTO_LSB+:ACL_PROTO_BITS] = {ACL_PROTO_BITS{acl_class[ACC_PROTO_BIT]}};
  assign care[ACLM_DPORT_LSB+:ACL_PORT_BITS] = {ACL_PORT_BITS{acl_class[ACC_DPORT_BIT]}};
  assign care[ACLM_SPORT_LSB+:ACL_PORT_BITS] = {ACL_PORT_BITS{acl_class[ACC_SPORT_BIT]}};

  assign masked = material & care;

endmodule
