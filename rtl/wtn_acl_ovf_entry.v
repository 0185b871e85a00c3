// One ACL overflow entry with its search, identity and table compares
module wtn_acl_ovf_entry #(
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
    parameter ACL_OVF_DEPTH  = 32
) (
    clk,
    rst_n,
    write,
    update,
    clear,
    write_valid,
    slot_family,
    slot_len,
    slot_addr,
    slot_key,
    slot_prio,
    slot_result,
    sport_hit,
    dport_hit,
    match,
    exact,
    table_match,
    entry_valid,
    entry_family,
    entry_len,
    entry_dst,
    entry_key,
    entry_prio,
    entry_result
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The stored key leaves out l4_valid, the lowest key bit
  localparam STORED_KEY_BITS = ACL_KEY_BITS - ACLK_SPORT_LSB;

  input clk;
  input rst_n;
  input write;
  input update;
  input clear;
  input write_valid;
  input slot_family;
  input [LEN_BITS-1:0] slot_len;
  input [ADDR_BITS-1:0] slot_addr;
  input [ACL_KEY_BITS-1:0] slot_key;
  input [PRIORITY_BITS-1:0] slot_prio;
  input [NH_BITS-1:0] slot_result;
  input [RANGE_CHECKERS-1:0] sport_hit;
  input [RANGE_CHECKERS-1:0] dport_hit;
  output match;
  output exact;
  output table_match;
  output entry_valid;
  output entry_family;
  output [LEN_BITS-1:0] entry_len;
  output [ADDR_BITS-1:0] entry_dst;
  output [STORED_KEY_BITS-1:0] entry_key;
  output [PRIORITY_BITS-1:0] entry_prio;
  output [NH_BITS-1:0] entry_result;

  reg valid_reg;
  reg family_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [ADDR_BITS-1:0] dst_reg;
  reg [ACL_KEY_BITS-1:ACLK_SPORT_LSB] key_reg;
  reg [PRIORITY_BITS-1:0] prio_reg;
  reg [NH_BITS-1:0] result_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else if (write) valid_reg <= write_valid;
    else if (clear) valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (write) begin
      family_reg <= slot_family;
      len_reg    <= slot_len;
      dst_reg    <= slot_addr;
      key_reg    <= slot_key[ACL_KEY_BITS-1:ACLK_SPORT_LSB];
    end
  end

  always @(posedge clk) begin
    if (write || update) begin
      prio_reg   <= slot_prio;
      result_reg <= slot_result;
    end
  end

  // Stored fields
  wire [ACL_ID_BITS-1:0] table_id = key_reg[ACLK_TABLE_LSB+:ACL_ID_BITS];
  wire [LEN_BITS-1:0] src_len = key_reg[ACLK_SLEN_LSB+:LEN_BITS];
  wire [ACL_TABLE_FIELD-1:0] table_field;

  generate
    if (ACL_ID_BITS < ACL_TABLE_FIELD) begin : g_table_pad
      assign table_field = {{(ACL_TABLE_FIELD - ACL_ID_BITS) {1'b0}}, table_id};
    end else begin : g_table_full
      assign table_field = table_id;
    end
  endgenerate

  // Care masks; an IPv4 entry compares at most V4_BITS of each prefix
  wire narrow = (family_reg == FAMILY_V4);
  wire [ADDR_BITS-1:0] dst_care;
  wire [ADDR_BITS-1:0] src_care;

  wtn_prefix_care #(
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
      .NARROW_BITS   (V4_BITS)
  ) u_dst_care (
      .len   (len_reg),
      .narrow(narrow),
      .care  (dst_care)
  );

  wtn_prefix_care #(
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
      .NARROW_BITS   (V4_BITS)
  ) u_src_care (
      .len   (src_len),
      .narrow(narrow),
      .care  (src_care)
  );

  // Search compare
  wire rule_hit;

  wtn_acl_match #(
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
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) u_match (
      .search_family  (slot_family),
      .search_key     (slot_key),
      .search_dst     (slot_addr),
      .sport_hit      (sport_hit),
      .dport_hit      (dport_hit),
      .rule_family    (family_reg),
      .rule_table     (table_field),
      .rule_dst       (dst_reg),
      .rule_dst_care  (dst_care),
      .rule_src       (key_reg[ACLK_SRC_LSB+:ADDR_BITS]),
      .rule_src_care  (src_care),
      .rule_proto     (key_reg[ACLK_PROTO_LSB+:ACL_PROTO_BITS]),
      .rule_proto_kind(key_reg[ACLK_PKIND_LSB+:ACL_KIND_BITS]),
      .rule_dport     (key_reg[ACLK_DPORT_LSB+:ACL_PORT_BITS]),
      .rule_dport_kind(key_reg[ACLK_DKIND_LSB+:ACL_KIND_BITS]),
      .rule_sport     (key_reg[ACLK_SPORT_LSB+:ACL_PORT_BITS]),
      .rule_sport_kind(key_reg[ACLK_SKIND_LSB+:ACL_KIND_BITS]),
      .hit            (rule_hit)
  );

  assign match = valid_reg && rule_hit;

  // Identity: rules arrive normalized, so equal identities have equal bits
  assign exact = valid_reg && (family_reg == slot_family) && (len_reg == slot_len) &&
      (dst_reg == slot_addr) && (key_reg == slot_key[ACL_KEY_BITS-1:ACLK_SPORT_LSB]);

  assign table_match = valid_reg && (table_id == slot_key[ACLK_TABLE_LSB+:ACL_ID_BITS]);

  assign entry_valid = valid_reg;
  assign entry_family = family_reg;
  assign entry_len = len_reg;
  assign entry_dst = dst_reg;
  assign entry_key = key_reg;
  assign entry_prio = prio_reg;
  assign entry_result = result_reg;

endmodule
