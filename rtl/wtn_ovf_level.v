// One level of the overflow length tree, GROUP candidates to one
module wtn_ovf_level #(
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
    parameter INPUTS         = 128,
    parameter OUTPUTS        = 32,
    parameter GROUP          = 4
) (
    in_hit,
    in_len,
    in_nh,
    out_hit,
    out_len,
    out_nh
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PADDED = OUTPUTS * GROUP;

  input [INPUTS-1:0] in_hit;
  input [INPUTS*LEN_BITS-1:0] in_len;
  input [INPUTS*NH_BITS-1:0] in_nh;
  output [OUTPUTS-1:0] out_hit;
  output [OUTPUTS*LEN_BITS-1:0] out_len;
  output [OUTPUTS*NH_BITS-1:0] out_nh;

  // Missing candidates of the last group never hit
  wire [PADDED-1:0] padded_hit;
  wire [PADDED*LEN_BITS-1:0] padded_len;
  wire [PADDED*NH_BITS-1:0] padded_nh;

  generate
    if (PADDED > INPUTS) begin : g_pad
      assign padded_hit = {{(PADDED - INPUTS) {1'b0}}, in_hit};
      assign padded_len = {{((PADDED - INPUTS) * LEN_BITS) {1'b0}}, in_len};
      assign padded_nh  = {{((PADDED - INPUTS) * NH_BITS) {1'b0}}, in_nh};
    end else begin : g_exact
      assign padded_hit = in_hit;
      assign padded_len = in_len;
      assign padded_nh  = in_nh;
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < OUTPUTS; group = group + 1) begin : g_group
      wire [GROUP-1:0] unused_select;

      wtn_len_pick #(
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
          .PAYLOAD_BITS  (NH_BITS)
      ) u_pick (
          .in_hit     (padded_hit[group*GROUP+:GROUP]),
          .in_len     (padded_len[group*GROUP*LEN_BITS+:GROUP*LEN_BITS]),
          .in_payload (padded_nh[group*GROUP*NH_BITS+:GROUP*NH_BITS]),
          .out_hit    (out_hit[group]),
          .out_len    (out_len[group*LEN_BITS+:LEN_BITS]),
          .out_payload(out_nh[group*NH_BITS+:NH_BITS]),
          .out_select (unused_select)
      );
    end
  endgenerate

endmodule
