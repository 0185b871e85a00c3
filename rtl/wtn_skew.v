// Per-bank skew hash H_b(VRF, fixed tag)
//
// The VRF and the fixed tag are folded to SET_BITS bits by XORing SET_BITS
// chunks from the least significant end, at the tag width of the class kind.
// Bank b then rotates the fold left by b, or for b of SET_BITS and above
// bit-reverses it first and rotates by b - SET_BITS. The hash only depends on
// stored fields, so we also use it to recover a resident entry's index.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_skew #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4
) (
    bank,
    kind,
    vrf,
    fixed_tag,
    hash
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input [BANK_BITS-1:0] bank;
  input [1:0] kind;
  input [VRF_BITS-1:0] vrf;
  input [TAG_BITS-1:0] fixed_tag;
  output [SET_BITS-1:0] hash;

  generate
    if (NUM_BANKS > 2 * SET_BITS) begin : g_too_many_banks
      $error("wtn_skew: %0d banks need more than 2 x %0d distinct rotations", NUM_BANKS, SET_BITS);
    end
  endgenerate

  // Fold at each tag width
  wire [3*SET_BITS-1:0] folds;

  genvar width_index;
  genvar column;
  genvar chunk;
  generate
    for (width_index = 0; width_index < 3; width_index = width_index + 1) begin : g_fold
      localparam KEY_TAG_BITS = (width_index == 0) ? V4_TAG_BITS :
                                (width_index == 1) ? V6S_TAG_BITS : V6L_TAG_BITS;
      localparam KEY_BITS = VRF_BITS + KEY_TAG_BITS;
      localparam CHUNKS = (KEY_BITS + SET_BITS - 1) / SET_BITS;

      wire [KEY_BITS-1:0] key = {vrf, fixed_tag[TAG_BITS-1-:KEY_TAG_BITS]};

      for (column = 0; column < SET_BITS; column = column + 1) begin : g_column
        wire [CHUNKS-1:0] bits;
        for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
          if (chunk * SET_BITS + column < KEY_BITS) begin : g_key
            assign bits[chunk] = key[chunk*SET_BITS+column];
          end else begin : g_pad
            assign bits[chunk] = 1'b0;
          end
        end
        assign folds[width_index*SET_BITS+column] = ^bits;
      end
    end
  endgenerate

  reg [SET_BITS-1:0] fold;
  always @(*) begin
    case (kind)
      KIND_V4:  fold = folds[0+:SET_BITS];
      KIND_V6S: fold = folds[SET_BITS+:SET_BITS];
      default:  fold = folds[2*SET_BITS+:SET_BITS];
    endcase
  end

  // Bank rotation
  wire [          31:0] bank_value = {{(32 - BANK_BITS) {1'b0}}, bank};
  wire                  reversed = (bank_value >= SET_BITS);
  wire [          31:0] amount = reversed ? bank_value - SET_BITS : bank_value;
  wire [  SET_BITS-1:0] source;

  // Only the upper half of the shifted pair is the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*SET_BITS-1:0] doubled = {source, source} << amount;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (column = 0; column < SET_BITS; column = column + 1) begin : g_source
      assign source[column] = reversed ? fold[SET_BITS-1-column] : fold[column];
    end
  endgenerate

  assign hash = doubled[2*SET_BITS-1:SET_BITS];

endmodule
