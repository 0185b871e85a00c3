// Longest-length pick among a few candidates, lowest index on a tie
module wtn_len_pick #(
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
    parameter PAYLOAD_BITS   = 20
) (
    in_hit,
    in_len,
    in_payload,
    out_hit,
    out_len,
    out_payload,
    out_select
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input [COUNT-1:0] in_hit;
  input [COUNT*LEN_BITS-1:0] in_len;
  input [COUNT*PAYLOAD_BITS-1:0] in_payload;
  output reg out_hit;
  output reg [LEN_BITS-1:0] out_len;
  output reg [PAYLOAD_BITS-1:0] out_payload;
  output reg [COUNT-1:0] out_select;

  integer i;
  integer j;
  integer k;

  // Every pair is compared at once, so the depth is one comparator and an
  // AND-OR mux whatever COUNT is.
  always @(*) begin
    for (i = 0; i < COUNT; i = i + 1) begin
      out_select[i] = in_hit[i];
      for (j = 0; j < COUNT; j = j + 1) begin
        if (j < i && in_hit[j] && in_len[j*LEN_BITS+:LEN_BITS] >= in_len[i*LEN_BITS+:LEN_BITS])
          out_select[i] = 1'b0;
        if (j > i && in_hit[j] && in_len[j*LEN_BITS+:LEN_BITS] > in_len[i*LEN_BITS+:LEN_BITS])
          out_select[i] = 1'b0;
      end
    end
  end

  always @(*) begin
    out_hit     = |in_hit;
    out_len     = {LEN_BITS{1'b0}};
    out_payload = {PAYLOAD_BITS{1'b0}};
    for (k = 0; k < COUNT; k = k + 1) begin
      out_len = out_len | ({LEN_BITS{out_select[k]}} & in_len[k*LEN_BITS+:LEN_BITS]);
      out_payload = out_payload | ({PAYLOAD_BITS{out_select[k]}} & in_payload[k*PAYLOAD_BITS+:PAYLOAD_BITS]);
    end
  end

endmodule
