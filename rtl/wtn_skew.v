// Skew hash of one bank, its own GF(2) matrix times the lane's fold
//
// Row j of the matrix has bit k set when bit 0 of mix32(65536 b + 256 j + k)
// is 1. The rows are worked out at elaboration, so every hash bit is a fixed
// XOR of fold bits.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_skew #(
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
    fold,
    hash
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] MIX_MULTIPLY_1 = 32'h85EB_CA6B;
  localparam [31:0] MIX_MULTIPLY_2 = 32'hC2B2_AE35;

  input [SET_BITS-1:0] fold;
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

  function [SET_BITS-1:0] matrix_row;
    input integer bank_number;
    input integer row_number;
    integer column;
    begin
      matrix_row = {SET_BITS{1'b0}};
      for (column = 0; column < SET_BITS; column = column + 1) begin
        matrix_row[column] = |(mix32(bank_number * 65536 + row_number * 256 + column) & 32'd1);
      end
    end
  endfunction

  // Verilog-2005 has no elaboration-time $error, so a bad parameter set
  // instantiates a module that does not exist and every tool stops on its name.
  generate
    if (BANK < 0 || BANK >= NUM_BANKS || SET_BITS > 256) begin : g_bad_bank
      wtn_skew_bank_outside_matrix_rule u_bad_bank ();
    end
  endgenerate

  genvar row;
  generate
    for (row = 0; row < SET_BITS; row = row + 1) begin : g_row
      localparam [SET_BITS-1:0] TAPS = matrix_row(BANK, row);
      assign hash[row] = ^(fold & TAPS);
    end
  endgenerate

endmodule
