// Lowest set bit and its index, as a log-depth tree
module wtn_first_set #(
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
    parameter ACL_OVF_DEPTH  = 32,
    parameter WIDTH          = 8,
    parameter INDEX_BITS     = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    bits,
    found,
    index
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input [WIDTH-1:0] bits;
  output found;
  output [INDEX_BITS-1:0] index;

  generate
    if (WIDTH == 1) begin : g_one
      assign found = bits[0];
      assign index = {INDEX_BITS{1'b0}};
    end else if (WIDTH == 2) begin : g_two
      assign found = |bits;
      if (INDEX_BITS > 1) begin : g_pad
        assign index = {{(INDEX_BITS - 1) {1'b0}}, ~bits[0]};
      end else begin : g_bare
        assign index = ~bits[0];
      end
    end else begin : g_split
      // The low half is a power of two, so the high half's index needs no add
      localparam LOW_WIDTH = 1 << ($clog2(WIDTH) - 1);
      localparam HIGH_WIDTH = WIDTH - LOW_WIDTH;
      localparam [INDEX_BITS-1:0] LOW_OFFSET = LOW_WIDTH;

      wire low_found;
      wire high_found;
      wire [INDEX_BITS-2:0] low_index;
      wire [INDEX_BITS-2:0] high_index;

      wtn_first_set #(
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
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
          .WIDTH         (LOW_WIDTH),
          .INDEX_BITS    (INDEX_BITS - 1)
      ) u_low (
          .bits (bits[LOW_WIDTH-1:0]),
          .found(low_found),
          .index(low_index)
      );

      wtn_first_set #(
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
          .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
          .WIDTH         (HIGH_WIDTH),
          .INDEX_BITS    (INDEX_BITS - 1)
      ) u_high (
          .bits (bits[WIDTH-1:LOW_WIDTH]),
          .found(high_found),
          .index(high_index)
      );

      assign found = low_found || high_found;
      assign index = low_found ? {1'b0, low_index} : ({1'b0, high_index} | LOW_OFFSET);
    end
  endgenerate

endmodule
