// Highest-priority pick among a few candidates, lowest index on a tie
module wtn_prio_pick #(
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
    parameter COUNT          = 4,
    parameter PRIO_BITS      = 16,
    parameter PAYLOAD_BITS   = 20
) (
    in_hit,
    in_prio,
    in_payload,
    out_hit,
    out_prio,
    out_payload,
    out_select
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PAIRS = (COUNT > 1) ? COUNT * (COUNT - 1) / 2 : 1;

  input [COUNT-1:0] in_hit;
  input [COUNT*PRIO_BITS-1:0] in_prio;
  input [COUNT*PAYLOAD_BITS-1:0] in_payload;
  output reg out_hit;
  output reg [PRIO_BITS-1:0] out_prio;
  output reg [PAYLOAD_BITS-1:0] out_payload;
  output [COUNT-1:0] out_select;

  // One comparator per pair. Pair (first, second) with first < second sits
  // at bit first * (2 COUNT - first - 1) / 2 + second - first - 1 and is set
  // when the first candidate's priority is at least the second's.
  genvar first;
  genvar second;
  generate
    if (COUNT == 1) begin : g_single
      assign out_select = in_hit;
    end else begin : g_pairs
      wire [PAIRS-1:0] first_wins;

      for (first = 0; first < COUNT; first = first + 1) begin : g_row
        for (second = first + 1; second < COUNT; second = second + 1) begin : g_column
          localparam PAIR = first * (2 * COUNT - first - 1) / 2 + second - first - 1;
          assign first_wins[PAIR] = in_prio[first*PRIO_BITS+:PRIO_BITS] >=
              in_prio[second*PRIO_BITS+:PRIO_BITS];
        end
      end

      // A candidate loses to an earlier hit of equal or higher priority and
      // to a later hit of higher priority
      for (first = 0; first < COUNT; first = first + 1) begin : g_select
        wire [COUNT-1:0] beaten;

        for (second = 0; second < COUNT; second = second + 1) begin : g_other
          if (second < first) begin : g_earlier
            localparam PAIR = second * (2 * COUNT - second - 1) / 2 + first - second - 1;
            assign beaten[second] = in_hit[second] && first_wins[PAIR];
          end else if (second > first) begin : g_later
            localparam PAIR = first * (2 * COUNT - first - 1) / 2 + second - first - 1;
            assign beaten[second] = in_hit[second] && !first_wins[PAIR];
          end else begin : g_self
            assign beaten[second] = 1'b0;
          end
        end

        assign out_select[first] = in_hit[first] && !(|beaten);
      end
    end
  endgenerate

  // AND-OR over the one-hot select
  integer k;

  always @(*) begin
    out_hit     = |in_hit;
    out_prio    = {PRIO_BITS{1'b0}};
    out_payload = {PAYLOAD_BITS{1'b0}};
    for (k = 0; k < COUNT; k = k + 1) begin
      out_prio = out_prio | ({PRIO_BITS{out_select[k]}} & in_prio[k*PRIO_BITS+:PRIO_BITS]);
      out_payload = out_payload |
          ({PAYLOAD_BITS{out_select[k]}} & in_payload[k*PAYLOAD_BITS+:PAYLOAD_BITS]);
    end
  end

endmodule
