// Variable-length compare of one assembled entry
module wtn_cmp_entry #(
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
    parameter PAYLOAD_BITS   = 60,
    parameter ENTRY_LEN_BITS = 6,
    parameter ENTRY_TAG_BITS = 20
) (
    entry_ok,
    payload,
    base_mask,
    class_tag,
    vrf,
    len,
    hide_valid,
    hide_len,
    exact_enable,
    hit,
    exact,
    entry_len,
    entry_nh
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VRF_MSB = PAYLOAD_BITS - 1;
  localparam LEN_MSB = VRF_MSB - VRF_BITS;
  localparam TAG_MSB = LEN_MSB - ENTRY_LEN_BITS;
  localparam NH_MSB = TAG_MSB - ENTRY_TAG_BITS;

  input entry_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Narrow entries leave the payload tail and the tag tail unused
  input [PAYLOAD_BITS-1:0] payload;
  input [TAG_BITS-1:0] base_mask;
  input [TAG_BITS-1:0] class_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input [VRF_BITS-1:0] vrf;
  input [LEN_BITS-1:0] len;
  input hide_valid;
  input [LEN_BITS-1:0] hide_len;
  input exact_enable;
  output hit;
  output exact;
  output [LEN_BITS-1:0] entry_len;
  output [NH_BITS-1:0] entry_nh;

  // Fields from the top of the payload
  wire [VRF_BITS-1:0] stored_vrf = payload[VRF_MSB-:VRF_BITS];
  wire [ENTRY_LEN_BITS-1:0] stored_len = payload[LEN_MSB-:ENTRY_LEN_BITS];
  wire [ENTRY_TAG_BITS-1:0] stored_tag = payload[TAG_MSB-:ENTRY_TAG_BITS];
  wire [NH_BITS-1:0] stored_nh = payload[NH_MSB-:NH_BITS];
  wire [LEN_BITS-1:0] stored_len_ext;

  generate
    if (ENTRY_LEN_BITS < LEN_BITS) begin : g_len_pad
      assign stored_len_ext = {{(LEN_BITS - ENTRY_LEN_BITS) {1'b0}}, stored_len};
    end else begin : g_len_full
      assign stored_len_ext = stored_len;
    end
  endgenerate

  // Tag bit i is compared when i + SET_BITS < max(L, B)
  wire [ENTRY_TAG_BITS-1:0] search_tag = class_tag[TAG_BITS-1-:ENTRY_TAG_BITS];
  wire [ENTRY_TAG_BITS-1:0] tag_equal = ~(stored_tag ^ search_tag);
  wire [ENTRY_TAG_BITS-1:0] tag_care;

  genvar position;
  generate
    for (position = 0; position < ENTRY_TAG_BITS; position = position + 1) begin : g_care
      localparam integer PREFIX_VALUE = position + SET_BITS;
      localparam [LEN_BITS-1:0] PREFIX_BIT = PREFIX_VALUE[LEN_BITS-1:0];
      assign tag_care[ENTRY_TAG_BITS-1-position] = base_mask[TAG_BITS-1-position] ||
          (stored_len_ext > PREFIX_BIT);
    end
  endgenerate

  wire vrf_equal = (stored_vrf == vrf);
  wire prefix_equal = &(tag_equal | ~tag_care);
  wire hidden = hide_valid && (stored_len_ext == hide_len);

  assign hit = entry_ok && vrf_equal && prefix_equal && !hidden;
  assign exact = exact_enable && entry_ok && vrf_equal && (stored_len_ext == len) && (&tag_equal);
  assign entry_len = {LEN_BITS{hit}} & stored_len_ext;
  assign entry_nh = {NH_BITS{hit}} & stored_nh;

endmodule
