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
    check_pass,
    density_warn
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_COUNT_BITS = $clog2(NUM_BANKS + 1);

  input wire clk;
  input wire [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input wire [NUM_BANKS*BO_BITS-1:0] bank_owner;
  output wire check_pass;
  output wire [NUM_CLASSES-1:0] density_warn;

  reg pass_reg;
  reg [NUM_CLASSES-1:0] warn_reg;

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

  // Banks owned per class, and banks owned by a disabled class
  reg [NUM_CLASSES*BANK_COUNT_BITS-1:0] banks_all;
  reg orphan_bank;
  integer bank;
  integer counted;
  always @(*) begin
    banks_all   = {NUM_CLASSES * BANK_COUNT_BITS{1'b0}};
    orphan_bank = 1'b0;
    for (counted = 0; counted < NUM_CLASSES; counted = counted + 1) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (bank_owner[bank*BO_BITS+BO_BITS-1] && !bank_owner[bank*BO_BITS+BO_ACL_BIT] &&
            bank_owner[bank*BO_BITS+:CLASS_BITS] == counted[CLASS_BITS-1:0])
          banks_all[counted*BANK_COUNT_BITS+:BANK_COUNT_BITS] =
              banks_all[counted*BANK_COUNT_BITS+:BANK_COUNT_BITS] + 1'b1;
      end
    end
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (bank_owner[bank*BO_BITS+BO_BITS-1] &&
          (bank_owner[bank*BO_BITS+BO_ACL_BIT] || !class_on[bank_owner[bank*BO_BITS+:CLASS_BITS]]))
        orphan_bank = 1'b1;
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

  always @(posedge clk) begin
    pass_reg <= !(|class_fail) && !orphan_bank;
    warn_reg <= class_warn;
  end

  assign check_pass   = pass_reg;
  assign density_warn = warn_reg;

endmodule
