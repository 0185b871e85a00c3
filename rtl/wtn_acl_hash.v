// ACL set function of one bank, its own GF(2) matrix times the masked material
//
// Row j of bank b's matrix has bit k set when bit 0 of
// mix32(ACL_MIX_BASE + ACL_MIX_BANK_STEP b + ACL_MIX_ROW_STEP j + k) is 1.
// The rows are worked out at elaboration, so every set bit is a fixed XOR of
// material bits.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_acl_hash #(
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
    parameter BANK           = 0
) (
    material,
    hash
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] MIX_MULTIPLY_1 = 32'h85EB_CA6B;
  localparam [31:0] MIX_MULTIPLY_2 = 32'hC2B2_AE35;

  input [ACL_MAT_BITS-1:0] material;
  output [SET_BITS-1:0] hash;

  // 32-bit finalizer, products modulo 2^32
  function [31:0] mix32;
    input [31:0] value;
    reg [31:0] mixed;
    begin
      mixed = value ^ (value >> 16);
      mixed = mixed * MIX_MULTIPLY_1;
      mixed = mixed ^ (mixed >> 13);
      mixed = mixed * MIX_MULTIPLY_2;
      mix32 = mixed ^ (mixed >> 16);
    end
  endfunction

  function [ACL_MAT_BITS-1:0] matrix_row;
    input integer bank_number;
    input integer row_number;
    integer column;
    reg [31:0] seed;
    begin
      matrix_row = {ACL_MAT_BITS{1'b0}};
      for (column = 0; column < ACL_MAT_BITS; column = column + 1) begin
        seed = ACL_MIX_BASE + ACL_MIX_BANK_STEP * bank_number + ACL_MIX_ROW_STEP * row_number +
            column;
        matrix_row[column] = |(mix32(seed) & 32'd1);
      end
    end
  endfunction

  // Verilog-2005 has no elaboration-time $error, so a bank number outside the
  // array instantiates a module that does not exist and every tool stops on
  // its name.
  generate
    if (BANK < 0 || BANK >= NUM_BANKS) begin : g_bad_bank
      wtn_acl_hash_bank_outside_array u_bad_bank ();
    end
  endgenerate

  genvar row;
  generate
    for (row = 0; row < SET_BITS; row = row + 1) begin : g_row
      localparam [ACL_MAT_BITS-1:0] TAPS = matrix_row(BANK, row);
      assign hash[row] = ^(material & TAPS);
    end
  endgenerate

endmodule
