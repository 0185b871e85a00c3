// One level of a priority tree, GROUP candidates to one
module wtn_prio_level #(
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
    parameter INPUTS         = 32,
    parameter OUTPUTS        = 8,
    parameter GROUP          = 4,
    parameter PRIO_BITS      = 16,
    parameter PAYLOAD_BITS   = 20
) (
    in_hit,
    in_prio,
    in_payload,
    out_hit,
    out_prio,
    out_payload
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PADDED = OUTPUTS * GROUP;

  input [INPUTS-1:0] in_hit;
  input [INPUTS*PRIO_BITS-1:0] in_prio;
  input [INPUTS*PAYLOAD_BITS-1:0] in_payload;
  output [OUTPUTS-1:0] out_hit;
  output [OUTPUTS*PRIO_BITS-1:0] out_prio;
  output [OUTPUTS*PAYLOAD_BITS-1:0] out_payload;

  // Missing candidates of the last group never hit
  wire [PADDED-1:0] padded_hit;
  wire [PADDED*PRIO_BITS-1:0] padded_prio;
  wire [PADDED*PAYLOAD_BITS-1:0] padded_payload;

  generate
    if (PADDED > INPUTS) begin : g_pad
      assign padded_hit = {{(PADDED - INPUTS) {1'b0}}, in_hit};
      assign padded_prio = {{((PADDED - INPUTS) * PRIO_BITS) {1'b0}}, in_prio};
      assign padded_payload = {{((PADDED - INPUTS) * PAYLOAD_BITS) {1'b0}}, in_payload};
    end else begin : g_exact
      assign padded_hit = in_hit;
      assign padded_prio = in_prio;
      assign padded_payload = in_payload;
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < OUTPUTS; group = group + 1) begin : g_group
      wire [GROUP-1:0] unused_select;

      wtn_prio_pick #(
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
          .COUNT         (GROUP),
          .PRIO_BITS     (PRIO_BITS),
          .PAYLOAD_BITS  (PAYLOAD_BITS)
      ) u_pick (
          .in_hit     (padded_hit[group*GROUP+:GROUP]),
          .in_prio    (padded_prio[group*GROUP*PRIO_BITS+:GROUP*PRIO_BITS]),
          .in_payload (padded_payload[group*GROUP*PAYLOAD_BITS+:GROUP*PAYLOAD_BITS]),
          .out_hit    (out_hit[group]),
          .out_prio   (out_prio[group*PRIO_BITS+:PRIO_BITS]),
          .out_payload(out_payload[group*PAYLOAD_BITS+:PAYLOAD_BITS]),
          .out_select (unused_select)
      );
    end
  endgenerate

endmodule
