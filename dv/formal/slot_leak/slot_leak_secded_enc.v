// SECDED encoder stand-in for the leak proofs, which flip no bit

// Not every common parameter is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_secded_enc #(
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
    output [CHECK_BITS-1:0] check
);
  /* verilator lint_on UNUSEDPARAM */

  assign check = {CHECK_BITS{1'b0}};

endmodule
