// SECDED decoder stand-in for the leak proofs: with no bit ever flipped,
// every word decodes clean and unchanged

// Not every common parameter is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_secded_dec #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32,
    parameter DATA_BITS    = 64,
    parameter CHECK_BITS   = 8
) (
    input  [ DATA_BITS-1:0] data,
    input  [CHECK_BITS-1:0] check,
    output [ DATA_BITS-1:0] data_out,
    output [           1:0] err,
    output [CHECK_BITS-2:0] syndrome
);
  /* verilator lint_on UNUSEDPARAM */

  assign data_out = data;
  assign err = 2'd0;

  // Clean words only, so a zero syndrome
  assign syndrome = {(CHECK_BITS - 1) {1'b0}};

endmodule
