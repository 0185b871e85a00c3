// Extended Hamming SECDED encoder
//
// Data bit i sits at the i-th code position that is not a power of two,
// counting from 3. Check bit j below the top one is the parity of every
// position with bit j set, and the top check bit makes the code word even.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_secded_enc #(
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
    parameter DATA_BITS      = 64,
    parameter CHECK_BITS     = 8
) (
    input  [ DATA_BITS-1:0] data,
    output [CHECK_BITS-1:0] check
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HAMMING_BITS = CHECK_BITS - 1;

  // Hamming position of each data bit, skipping the powers of two
  function integer data_position;
    input integer index;
    integer position;
    integer count;
    begin
      data_position = 0;
      count = 0;
      for (position = 3; position < (1 << HAMMING_BITS); position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == index) begin
            data_position = position;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  function [DATA_BITS-1:0] check_mask;
    input integer check_index;
    integer index;
    begin
      for (index = 0; index < DATA_BITS; index = index + 1) begin
        check_mask[index] = ((data_position(index) >> check_index) & 1) != 0;
      end
    end
  endfunction

  // Data bits whose position has even weight, so that one XOR tree gives the
  // parity over the data and the Hamming bits together
  function [DATA_BITS-1:0] overall_mask;
    input integer unused;
    integer index;
    integer check_index;
    reg weight;
    begin
      for (index = 0; index < DATA_BITS; index = index + 1) begin
        weight = 1'b1;
        for (check_index = 0; check_index < HAMMING_BITS; check_index = check_index + 1) begin
          weight = weight ^ (((data_position(index) >> check_index) & 1) != 0);
        end
        overall_mask[index] = weight;
      end
    end
  endfunction

  // A missing module stands in for $error, which Verilog-2005 lacks
  generate
    if (DATA_BITS + HAMMING_BITS >= (1 << HAMMING_BITS)) begin : g_bad_size
      wtn_secded_enc_too_few_check_bits u_bad_size ();
    end
  endgenerate

  // An all-zero data word encodes to all-zero check bits, so an empty slot
  // is an all-zero code word.
  genvar parity;
  generate
    for (parity = 0; parity < HAMMING_BITS; parity = parity + 1) begin : g_hamming
      localparam [DATA_BITS-1:0] MASK = check_mask(parity);
      assign check[parity] = ^(data & MASK);
    end
  endgenerate

  localparam [DATA_BITS-1:0] OVERALL_MASK = overall_mask(0);
  assign check[HAMMING_BITS] = ^(data & OVERALL_MASK);

endmodule
