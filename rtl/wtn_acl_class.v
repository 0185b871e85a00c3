// ACL class of a rule, shared by the insert and delete engines
//
// A rule belongs to the lowest-numbered enabled ACL class of its family whose
// length ranges hold both of its lengths and whose exact flags its specs meet.
// An IPv6 rule with no stored shape has no class whatever the classes say.
// bank_mask gives the banks owned by the chosen class, and is zero when the
// rule has none.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_acl_class #(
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
    acl_class_cfg,
    bank_owner,
    family,
    dst_len,
    src_len,
    proto_kind,
    dport_kind,
    sport_kind,
    found,
    acl_class,
    bank_mask
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bank ownership as {owned, class[3:0]}. Local until the shared BO_BITS
  // grows to this width.
  localparam OWNER_BITS = OWNER_CLASS_BITS + 1;
  localparam ACL_CLASS_BITS = $clog2(NUM_ACL_CLASSES);
  localparam OWNER_PAD = OWNER_CLASS_BITS - ACL_CLASS_BITS;
  localparam [OWNER_CLASS_BITS-1:0] ACL_OWNER_FIRST = ACL_OWNER_BASE[OWNER_CLASS_BITS-1:0];
  localparam [LEN_BITS-1:0] V6_HALF_LEN = V6_HALF[LEN_BITS-1:0];

  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input [NUM_BANKS*OWNER_BITS-1:0] bank_owner;
  input family;
  input [LEN_BITS-1:0] dst_len;
  input [LEN_BITS-1:0] src_len;
  input [ACL_KIND_BITS-1:0] proto_kind;
  input [ACL_KIND_BITS-1:0] dport_kind;
  input [ACL_KIND_BITS-1:0] sport_kind;
  output reg found;
  output reg [ACL_CLASS_BITS-1:0] acl_class;
  output reg [NUM_BANKS-1:0] bank_mask;

  wire stored_shape;
  wire proto_exact;
  wire dport_exact;
  wire sport_exact;
  reg [NUM_ACL_CLASSES-1:0] class_takes;
  reg [ACC_BITS-1:0] config_word;
  wire [OWNER_CLASS_BITS-1:0] owner_class;
  reg [OWNER_BITS-1:0] owner_word;
  integer class_index;
  integer pick_index;
  integer bank;

  // Shapes: IPv4, IPv6 short, IPv6 with one side any
  assign stored_shape = (family == FAMILY_V4) ||
      ((dst_len <= V6_HALF_LEN) && (src_len <= V6_HALF_LEN)) ||
      (dst_len == {LEN_BITS{1'b0}}) || (src_len == {LEN_BITS{1'b0}});

  assign proto_exact = proto_kind == SPEC_EXACT;
  assign dport_exact = dport_kind == SPEC_EXACT;
  assign sport_exact = sport_kind == SPEC_EXACT;

  // Classes that would take the rule
  always @* begin
    for (class_index = 0; class_index < NUM_ACL_CLASSES; class_index = class_index + 1) begin
      config_word = acl_class_cfg[class_index*ACC_BITS+:ACC_BITS];
      class_takes[class_index] = config_word[ACC_ENABLED_BIT] &&
          (config_word[ACC_FAMILY_BIT] == family) &&
          (dst_len >= config_word[ACC_DMIN_LSB+:LEN_BITS]) &&
          (dst_len <= config_word[ACC_DMAX_LSB+:LEN_BITS]) &&
          (src_len >= config_word[ACC_SMIN_LSB+:LEN_BITS]) &&
          (src_len <= config_word[ACC_SMAX_LSB+:LEN_BITS]) &&
          (proto_exact || !config_word[ACC_PROTO_BIT]) &&
          (dport_exact || !config_word[ACC_DPORT_BIT]) &&
          (sport_exact || !config_word[ACC_SPORT_BIT]);
    end
  end

  // Lowest class wins
  always @* begin
    found = 1'b0;
    acl_class = {ACL_CLASS_BITS{1'b0}};
    for (pick_index = NUM_ACL_CLASSES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (stored_shape && class_takes[pick_index]) begin
        found = 1'b1;
        acl_class = pick_index[ACL_CLASS_BITS-1:0];
      end
    end
  end

  // Banks of the chosen class
  assign owner_class = ACL_OWNER_FIRST + {{OWNER_PAD{1'b0}}, acl_class};

  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owner_word = bank_owner[bank*OWNER_BITS+:OWNER_BITS];
      bank_mask[bank] = found && owner_word[OWNER_BITS-1] &&
          (owner_word[OWNER_CLASS_BITS-1:0] == owner_class);
    end
  end

endmodule
