// Class lookup for a route key, shared by the insert and delete engines
//
// We find the enabled class of the family whose length range holds the route,
// the banks it owns and its entry width. A route shorter than the index end of
// its family's shortest class is expanded, and copy_bits gives P - len. A
// route no class covers, or one needing more than 256 copies, is spilled to
// the overflow store.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ins_class #(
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
    class_cfg,
    bank_owner,
    family,
    len,
    found,
    kind,
    index_end,
    bank_mask,
    copy_bits,
    spill
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COPY_LOG_BITS = 4;
  localparam [LEN_BITS-1:0] V6_HALF_LEN = V6_HALF[LEN_BITS-1:0];

  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input family;
  input [LEN_BITS-1:0] len;
  output reg found;
  output reg [1:0] kind;
  output reg [LEN_BITS-1:0] index_end;
  output reg [NUM_BANKS-1:0] bank_mask;
  output reg [COPY_LOG_BITS-1:0] copy_bits;
  output reg spill;

  reg [CLASS_BITS-1:0] class_id;
  reg [LEN_BITS-1:0] class_min;
  reg [LEN_BITS-1:0] class_max;
  reg shortest;
  reg [LEN_BITS-1:0] gap;
  reg [CC_BITS-1:0] config_word;
  reg [CC_BITS-1:0] other_word;
  reg [BO_BITS-1:0] owner_word;
  integer class_index;
  integer other_index;
  integer bank;

  always @* begin
    found = 1'b0;
    class_id = {CLASS_BITS{1'b0}};
    class_min = {LEN_BITS{1'b0}};
    class_max = {LEN_BITS{1'b0}};
    index_end = {LEN_BITS{1'b0}};

    // Covering class, lowest first
    for (class_index = FAMILY_CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
      config_word = class_cfg[(family*FAMILY_CLASSES+class_index)*CC_BITS+:CC_BITS];
      if (config_word[CC_VALID_BIT] && (len != {LEN_BITS{1'b0}}) &&
          (len >= config_word[CC_MIN_LSB+:LEN_BITS]) &&
          (len <= config_word[CC_MAX_LSB+:LEN_BITS])) begin
        found = 1'b1;
        class_id = {family, class_index[1:0]};
        class_min = config_word[CC_MIN_LSB+:LEN_BITS];
        class_max = config_word[CC_MAX_LSB+:LEN_BITS];
        index_end = config_word[CC_P_LSB+:LEN_BITS];
      end
    end

    // Only the class with the smallest min_len expands
    shortest = 1'b1;
    for (other_index = 0; other_index < FAMILY_CLASSES; other_index = other_index + 1) begin
      other_word = class_cfg[(family*FAMILY_CLASSES+other_index)*CC_BITS+:CC_BITS];
      if (other_word[CC_VALID_BIT] && (other_word[CC_MIN_LSB+:LEN_BITS] < class_min)) begin
        shortest = 1'b0;
      end
    end

    if (family == FAMILY_V4) begin
      kind = KIND_V4;
    end else if (class_max <= V6_HALF_LEN) begin
      kind = KIND_V6S;
    end else begin
      kind = KIND_V6L;
    end

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owner_word = bank_owner[bank*BO_BITS+:BO_BITS];
      bank_mask[bank] = found && owner_word[BO_BITS-1] && !owner_word[BO_ACL_BIT] &&
          (owner_word[CLASS_BITS-1:0] == class_id);
    end

    gap = index_end - len;
    copy_bits = {COPY_LOG_BITS{1'b0}};
    spill = !found;
    if (found && shortest && (len < index_end)) begin
      if (gap > MAX_EXPAND_LOG) begin
        spill = 1'b1;
      end else begin
        copy_bits = gap[COPY_LOG_BITS-1:0];
      end
    end
  end

endmodule
