// Balanced adder-tree population count
module wtn_popcount #(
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
    parameter WIDTH          = 64,
    parameter COUNT_BITS     = $clog2(WIDTH + 1)
) (
    bits,
    count
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LOW_WIDTH = WIDTH / 2;
  localparam HIGH_WIDTH = WIDTH - LOW_WIDTH;

  input [WIDTH-1:0] bits;
  output [COUNT_BITS-1:0] count;

  generate
    if (WIDTH == 1) begin : g_leaf
      assign count = {{(COUNT_BITS - 1) {1'b0}}, bits};
    end else begin : g_split
      wire [COUNT_BITS-1:0] low_count;
      wire [COUNT_BITS-1:0] high_count;

      wtn_popcount #(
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
          .COUNT_BITS    (COUNT_BITS)
      ) u_low (
          .bits (bits[LOW_WIDTH-1:0]),
          .count(low_count)
      );

      wtn_popcount #(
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
          .COUNT_BITS    (COUNT_BITS)
      ) u_high (
          .bits (bits[WIDTH-1:LOW_WIDTH]),
          .count(high_count)
      );

      assign count = low_count + high_count;
    end
  endgenerate

endmodule
