// Extended Hamming SECDED decoder
//
// We recompute the Hamming bits from the received data with the encoder and
// XOR them with the received ones to get the syndrome, which for a single
// error is the code position of the flipped bit. A one-hot match of the
// syndrome against every data position gives the bit to flip. The overall
// parity over all received bits tells a single error (odd) from a double one.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_secded_dec #(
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
    input      [ DATA_BITS-1:0] data,
    input      [CHECK_BITS-1:0] check,
    output     [ DATA_BITS-1:0] data_out,
    output reg [           1:0] err,
    output     [CHECK_BITS-2:0] syndrome
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HAMMING_BITS = CHECK_BITS - 1;
  localparam LAST_POSITION = DATA_BITS + HAMMING_BITS;
  localparam [HAMMING_BITS:0] LAST_SYNDROME = LAST_POSITION[HAMMING_BITS:0];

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

  // Syndrome
  wire [CHECK_BITS-1:0] expected;
  wire                  parity_error;
  wire                  syndrome_valid;

  wtn_secded_enc #(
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
      .DATA_BITS     (DATA_BITS),
      .CHECK_BITS    (CHECK_BITS)
  ) u_enc (
      .data (data),
      .check(expected)
  );

  assign syndrome = expected[HAMMING_BITS-1:0] ^ check[HAMMING_BITS-1:0];
  assign parity_error = ^{data, check};

  // Syndromes past the last code position come from three or more errors,
  // except a check bit's own position, which lies past it when the code has
  // more check bits than its data needs (the reduced default table)
  assign syndrome_valid = ({1'b0, syndrome} <= LAST_SYNDROME) ||
      ((syndrome & (syndrome - 1'b1)) == {HAMMING_BITS{1'b0}});

  // One-hot correction
  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DATA_BITS; data_bit = data_bit + 1) begin : g_flip
      localparam integer POSITION_VALUE = data_position(data_bit);
      localparam [HAMMING_BITS-1:0] POSITION = POSITION_VALUE[HAMMING_BITS-1:0];
      assign data_out[data_bit] = data[data_bit] ^ (parity_error && (syndrome == POSITION));
    end
  endgenerate

  // Error class
  always @(*) begin
    if (parity_error) begin
      err = syndrome_valid ? ERR_CORR : ERR_UNC;
    end else begin
      err = (|syndrome) ? ERR_UNC : ERR_NONE;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The encoder's overall bit is not needed, parity is taken over the word
  wire unused_overall = expected[HAMMING_BITS];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
