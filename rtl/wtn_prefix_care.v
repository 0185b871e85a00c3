// Left-aligned care mask of a prefix length, held to NARROW_BITS when narrow
module wtn_prefix_care #(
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
    parameter ACL_OVF_DEPTH  = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter NARROW_BITS    = 32
) (
    len,
    narrow,
    care
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bit i counts when i < len. The length's high and low parts are compared
  // once against every value they can take, so each bit costs one AND-OR.
  localparam LOW_BITS = 4;
  localparam LOW_VALUES = 1 << LOW_BITS;
  localparam LOW_COUNT = (ADDR_BITS < LOW_VALUES) ? ADDR_BITS : LOW_VALUES;
  localparam HIGH_BITS = LEN_BITS - LOW_BITS;
  localparam HIGH_COUNT = (ADDR_BITS + LOW_VALUES - 1) / LOW_VALUES;

  input [LEN_BITS-1:0] len;
  // Unread when NARROW_BITS covers the whole address, as at the reduced size
  /* verilator lint_off UNUSEDSIGNAL */
  input narrow;
  /* verilator lint_on UNUSEDSIGNAL */
  output [ADDR_BITS-1:0] care;

  wire [HIGH_BITS-1:0] len_high = len[LEN_BITS-1:LOW_BITS];
  wire [ LOW_BITS-1:0] len_low = len[LOW_BITS-1:0];
  wire [LOW_COUNT-1:0] low_greater;

  // low_greater is kept most significant first, so its bit for value k
  // lines up with bit k of a part counted from the part's top
  genvar part;
  genvar position;
  generate
    for (position = 0; position < LOW_COUNT; position = position + 1) begin : g_low
      localparam [LOW_BITS-1:0] LOW_VALUE = position;

      if (position == LOW_VALUES - 1) begin : g_top
        assign low_greater[LOW_COUNT-1-position] = 1'b0;
      end else begin : g_compare
        assign low_greater[LOW_COUNT-1-position] = (len_low > LOW_VALUE);
      end
    end

    // A part wholly at or past NARROW_BITS is cut off through its two
    // compares, and only the part holding the boundary is gated bit by bit
    for (part = 0; part < HIGH_COUNT; part = part + 1) begin : g_part
      localparam [HIGH_BITS-1:0] HIGH_VALUE = part;
      localparam FIRST = part * LOW_VALUES;
      localparam WIDTH = (ADDR_BITS - FIRST < LOW_COUNT) ? ADDR_BITS - FIRST : LOW_COUNT;
      localparam CUT = (NARROW_BITS > FIRST) ? NARROW_BITS - FIRST : 0;
      localparam [WIDTH-1:0] ALL = {WIDTH{1'b1}};

      wire greater;
      wire equal;

      if (CUT == 0) begin : g_past
        assign greater = !narrow && (len_high > HIGH_VALUE);
        assign equal   = !narrow && (len_high == HIGH_VALUE);
      end else begin : g_within
        assign greater = (len_high > HIGH_VALUE);
        assign equal   = (len_high == HIGH_VALUE);
      end

      wire [WIDTH-1:0] below = {WIDTH{greater}} |
          ({WIDTH{equal}} & low_greater[LOW_COUNT-1-:WIDTH]);

      if (CUT > 0 && CUT < WIDTH) begin : g_boundary
        assign care[ADDR_BITS-1-FIRST-:WIDTH] = below & ~({WIDTH{narrow}} & (ALL >> CUT));
      end else begin : g_whole
        assign care[ADDR_BITS-1-FIRST-:WIDTH] = below;
      end
    end
  endgenerate

endmodule
