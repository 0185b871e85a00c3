// One overflow store entry with its search compare
module wtn_ovf_entry #(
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
    parameter ACL_ID_BITS    = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH  = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    write,
    update,
    clear,
    write_valid,
    write_family,
    write_vrf,
    write_len,
    write_prefix,
    write_nh,
    key_family,
    key_vrf,
    key_len,
    key_addr,
    match,
    exact,
    vrf_match,
    entry_valid,
    entry_family,
    entry_vrf,
    entry_len,
    entry_prefix,
    entry_nh
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input write;
  input update;
  input clear;
  input write_valid;
  input write_family;
  input [VRF_BITS-1:0] write_vrf;
  input [LEN_BITS-1:0] write_len;
  input [ADDR_BITS-1:0] write_prefix;
  input [NH_BITS-1:0] write_nh;
  input key_family;
  input [VRF_BITS-1:0] key_vrf;
  input [LEN_BITS-1:0] key_len;
  input [ADDR_BITS-1:0] key_addr;
  output match;
  output exact;
  output vrf_match;
  output entry_valid;
  output entry_family;
  output [VRF_BITS-1:0] entry_vrf;
  output [LEN_BITS-1:0] entry_len;
  output [ADDR_BITS-1:0] entry_prefix;
  output [NH_BITS-1:0] entry_nh;

  reg valid_reg;
  reg family_reg;
  reg [VRF_BITS-1:0] vrf_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [ADDR_BITS-1:0] prefix_reg;
  reg [NH_BITS-1:0] nh_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else if (clear) valid_reg <= 1'b0;
    else if (write) valid_reg <= write_valid;
  end

  always @(posedge clk) begin
    if (write) begin
      family_reg <= write_family;
      vrf_reg    <= write_vrf;
      len_reg    <= write_len;
      prefix_reg <= write_prefix;
    end
  end

  always @(posedge clk) begin
    if (write || update) nh_reg <= write_nh;
  end

  // Address bit i counts when i < len. We compare the length's high and low
  // parts once against every value they can take, so each bit costs one
  // AND-OR instead of a comparator of its own.
  localparam LOW_BITS = 4;
  localparam LOW_COUNT = 1 << LOW_BITS;
  localparam HIGH_BITS = LEN_BITS - LOW_BITS;
  localparam HIGH_COUNT = (ADDR_BITS + LOW_COUNT - 1) / LOW_COUNT;

  wire [ HIGH_BITS-1:0] len_high = len_reg[LEN_BITS-1:LOW_BITS];
  wire [  LOW_BITS-1:0] len_low = len_reg[LOW_BITS-1:0];
  wire [HIGH_COUNT-1:0] high_greater;
  wire [HIGH_COUNT-1:0] high_equal;
  wire [ LOW_COUNT-1:0] low_greater;
  wire [ ADDR_BITS-1:0] bit_care;

  genvar part;
  genvar position;
  generate
    for (part = 0; part < HIGH_COUNT; part = part + 1) begin : g_high
      localparam [HIGH_BITS-1:0] HIGH_VALUE = part;
      assign high_greater[part] = (len_high > HIGH_VALUE);
      assign high_equal[part]   = (len_high == HIGH_VALUE);
    end

    for (part = 0; part < LOW_COUNT - 1; part = part + 1) begin : g_low
      localparam [LOW_BITS-1:0] LOW_VALUE = part;
      assign low_greater[part] = (len_low > LOW_VALUE);
    end

    assign low_greater[LOW_COUNT-1] = 1'b0;

    for (position = 0; position < ADDR_BITS; position = position + 1) begin : g_care
      assign bit_care[ADDR_BITS-1-position] = high_greater[position/LOW_COUNT] ||
          (high_equal[position/LOW_COUNT] && low_greater[position%LOW_COUNT]);
    end
  endgenerate

  wire vrf_equal = (vrf_reg == key_vrf);

  assign vrf_match = valid_reg && vrf_equal;
  assign match = vrf_match && (family_reg == key_family) &&
      (((prefix_reg ^ key_addr) & bit_care) == {ADDR_BITS{1'b0}});
  assign exact = match && (len_reg == key_len);

  assign entry_valid = valid_reg;
  assign entry_family = family_reg;
  assign entry_vrf = vrf_reg;
  assign entry_len = len_reg;
  assign entry_prefix = prefix_reg;
  assign entry_nh = nh_reg;

endmodule
