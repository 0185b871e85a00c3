// Enable check and density warnings over the class and ownership registers
/* verilator lint_off UNUSEDPARAM */
module wtn_csr_check #(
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
    class_cfg,
    bank_owner,
    acl_class_cfg,
    check_pass,
    density_warn,
    acl_density_warn
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_COUNT_BITS = $clog2(NUM_BANKS + 1);
  localparam ACL_CLASS_BITS = $clog2(NUM_ACL_CLASSES);
  localparam ACL_MAX_BANKS = 4;

  input wire clk;
  input wire [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input wire [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input wire [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  output wire check_pass;
  output wire [NUM_CLASSES-1:0] density_warn;
  output wire [NUM_ACL_CLASSES-1:0] acl_density_warn;

  reg pass_reg;
  reg [NUM_CLASSES-1:0] warn_reg;
  reg [NUM_ACL_CLASSES-1:0] acl_warn_reg;

  // Class fields, widened for comparison against the parameters
  wire [NUM_CLASSES-1:0] class_on;
  wire [NUM_CLASSES*32-1:0] min_all;
  wire [NUM_CLASSES*32-1:0] max_all;
  wire [NUM_CLASSES*32-1:0] end_all;

  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_field
      wire [CC_BITS-1:0] cfg = class_cfg[class_index*CC_BITS+:CC_BITS];
      assign class_on[class_index] = cfg[CC_VALID_BIT];
      assign min_all[class_index*32+:32] = {24'd0, cfg[CC_MIN_LSB+:8]};
      assign max_all[class_index*32+:32] = {24'd0, cfg[CC_MAX_LSB+:8]};
      assign end_all[class_index*32+:32] = {24'd0, cfg[CC_P_LSB+:8]};
    end
  endgenerate

  // ACL class fields
  wire [NUM_ACL_CLASSES-1:0] acl_on;

  generate
    for (
        class_index = 0; class_index < NUM_ACL_CLASSES; class_index = class_index + 1
    ) begin : g_acl_field
      assign acl_on[class_index] = acl_class_cfg[class_index*ACC_BITS+ACC_ENABLED_BIT];
    end
  endgenerate

  // Banks owned per class, and banks owned by a disabled or unknown class
  reg [NUM_CLASSES*BANK_COUNT_BITS-1:0] banks_all;
  reg [NUM_ACL_CLASSES*BANK_COUNT_BITS-1:0] acl_banks_all;
  reg orphan_bank;
  reg [BO_BITS-1:0] owner;
  integer bank;
  integer counted;
  always @(*) begin
    banks_all = {NUM_CLASSES * BANK_COUNT_BITS{1'b0}};
    acl_banks_all = {NUM_ACL_CLASSES * BANK_COUNT_BITS{1'b0}};
    orphan_bank = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owner = bank_owner[bank*BO_BITS+:BO_BITS];
      for (counted = 0; counted < NUM_CLASSES; counted = counted + 1) begin
        if (owner[BO_BITS-1] && !owner[BO_ACL_BIT] &&
            owner[CLASS_BITS-1:0] == counted[CLASS_BITS-1:0])
          banks_all[counted*BANK_COUNT_BITS+:BANK_COUNT_BITS] =
              banks_all[counted*BANK_COUNT_BITS+:BANK_COUNT_BITS] + 1'b1;
      end
      for (counted = 0; counted < NUM_ACL_CLASSES; counted = counted + 1) begin
        if (owner[BO_BITS-1] && owner[BO_ACL_BIT] && !owner[BO_ACL_BIT-1] &&
            owner[ACL_CLASS_BITS-1:0] == counted[ACL_CLASS_BITS-1:0])
          acl_banks_all[counted*BANK_COUNT_BITS+:BANK_COUNT_BITS] =
              acl_banks_all[counted*BANK_COUNT_BITS+:BANK_COUNT_BITS] + 1'b1;
      end

      // Classes 12 to 15 do not exist
      if (owner[BO_BITS-1]) begin
        if (!owner[BO_ACL_BIT]) begin
          if (!class_on[owner[CLASS_BITS-1:0]]) orphan_bank = 1'b1;
        end else if (owner[BO_ACL_BIT-1] || !acl_on[owner[ACL_CLASS_BITS-1:0]]) begin
          orphan_bank = 1'b1;
        end
      end
    end
  end

  // Per-class rules
  wire [NUM_CLASSES-1:0] class_fail;
  wire [NUM_CLASSES-1:0] class_warn;

  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_rule
      localparam IS_V6 = class_index >= FAMILY_CLASSES;
      localparam FAMILY_BASE = IS_V6 ? FAMILY_CLASSES : 0;
      localparam FAMILY_WIDTH = IS_V6 ? V6_BITS : V4_BITS;

      wire [31:0] min_len = min_all[class_index*32+:32];
      wire [31:0] max_len = max_all[class_index*32+:32];
      wire [31:0] index_end = end_all[class_index*32+:32];
      wire [31:0] banks = {
        {(32 - BANK_COUNT_BITS) {1'b0}}, banks_all[class_index*BANK_COUNT_BITS+:BANK_COUNT_BITS]
      };

      wire low_half = max_len <= V6_HALF;
      wire crosses = IS_V6 && min_len <= V6_HALF && !low_half;
      wire four_way = IS_V6 && !low_half;
      wire [31:0] entry_bits = !IS_V6 ? V4_BITS : (low_half ? V6_HALF : V6_BITS);
      wire [31:0] min_banks = !IS_V6 ? 2 : (low_half ? 3 : 4);
      wire [31:0] base_len = (index_end > min_len) ? index_end : min_len;

      reg shortest;
      reg overlap;
      integer other;
      always @(*) begin
        shortest = 1'b1;
        overlap  = 1'b0;
        for (other = FAMILY_BASE; other < FAMILY_BASE + FAMILY_CLASSES; other = other + 1) begin
          if (other != class_index && class_on[other]) begin
            if (min_all[other*32+:32] < min_len) shortest = 1'b0;
            if (!(max_all[other*32+:32] < min_len || max_len < min_all[other*32+:32]))
              overlap = 1'b1;
          end
        end
      end

      assign class_fail[class_index] = class_on[class_index] && (
          min_len == 0 || min_len > max_len || max_len > FAMILY_WIDTH ||
          index_end < SET_BITS || index_end > entry_bits ||
          (!shortest && index_end > min_len) || crosses || (four_way && WAYS < 4) ||
          overlap || banks == 0);

      wire tag_ok = (banks >= 3 && base_len >= SET_BITS + 3) ||
          (banks == 2 && base_len >= SET_BITS + 7);
      assign class_warn[class_index] = class_on[class_index] && (banks < min_banks || !tag_ok);
    end
  endgenerate

  // Per-ACL-class rules
  wire [NUM_ACL_CLASSES-1:0] acl_fail;
  wire [NUM_ACL_CLASSES-1:0] acl_warn;

  generate
    for (
        class_index = 0; class_index < NUM_ACL_CLASSES; class_index = class_index + 1
    ) begin : g_acl_rule
      wire [ACC_BITS-1:0] cfg = acl_class_cfg[class_index*ACC_BITS+:ACC_BITS];
      wire is_v6 = cfg[ACC_FAMILY_BIT] == FAMILY_V6;
      wire [31:0] dst_min = {24'd0, cfg[ACC_DMIN_LSB+:LEN_BITS]};
      wire [31:0] dst_max = {24'd0, cfg[ACC_DMAX_LSB+:LEN_BITS]};
      wire [31:0] src_min = {24'd0, cfg[ACC_SMIN_LSB+:LEN_BITS]};
      wire [31:0] src_max = {24'd0, cfg[ACC_SMAX_LSB+:LEN_BITS]};
      wire [31:0] family_width = is_v6 ? V6_BITS : V4_BITS;
      wire [31:0] banks = {
        {(32 - BANK_COUNT_BITS) {1'b0}}, acl_banks_all[class_index*BANK_COUNT_BITS+:BANK_COUNT_BITS]
      };

      // An IPv6 rule needs a stored shape: both lengths in the short half, or one side any
      wire no_shape = is_v6 && dst_min != 0 && src_min != 0 &&
          (dst_min > V6_HALF || src_min > V6_HALF);

      // The insert keeps the rows of at most four candidate banks
      assign acl_fail[class_index] = cfg[ACC_ENABLED_BIT] && (
          dst_min > dst_max || src_min > src_max ||
          dst_max > family_width || src_max > family_width ||
          banks == 0 || banks > ACL_MAX_BANKS || no_shape);

      assign acl_warn[class_index] = cfg[ACC_ENABLED_BIT] && banks < ACL_MIN_BANKS;
    end
  endgenerate

  always @(posedge clk) begin
    pass_reg <= !(|class_fail) && !(|acl_fail) && !orphan_bank;
    warn_reg <= class_warn;
    acl_warn_reg <= acl_warn;
  end

  assign check_pass = pass_reg;
  assign density_warn = warn_reg;
  assign acl_density_warn = acl_warn_reg;

endmodule
