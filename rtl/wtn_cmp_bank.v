// Slot compare and per-bank best for one bank
//
// We assemble every entry width the row could hold, keep the one that fits
// the owning class, and pick the longest match, lowest way first. The exact
// flag sits on the first way of an entry and serves READ_KEY.
module wtn_cmp_bank #(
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
    bank_read,
    bank_enabled,
    bank_family,
    bank_kind,
    base_mask,
    class_tag,
    family,
    vrf,
    len,
    hide_valid,
    hide_len,
    exact_enable,
    data,
    err,
    best_hit,
    best_len,
    best_nh,
    exact
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input bank_read;
  input bank_enabled;
  input bank_family;
  input [1:0] bank_kind;
  input [TAG_BITS-1:0] base_mask;
  input [TAG_BITS-1:0] class_tag;
  input family;
  input [VRF_BITS-1:0] vrf;
  input [LEN_BITS-1:0] len;
  input hide_valid;
  input [LEN_BITS-1:0] hide_len;
  input exact_enable;
  input [WAYS*SLOT_DATA_BITS-1:0] data;
  input [WAYS*2-1:0] err;
  output best_hit;
  output [LEN_BITS-1:0] best_len;
  output [NH_BITS-1:0] best_nh;
  output [WAYS-1:0] exact;

  wire bank_live = bank_read && bank_enabled && (bank_family == family);

  // Slot header fields
  wire [WAYS-1:0] slot_valid;
  wire [WAYS*3-1:0] slot_type;
  wire [WAYS-1:0] slot_poisoned;
  wire [WAYS*SLOT_PAYLOAD_BITS-1:0] slot_payload;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_slot
      assign slot_valid[way] = data[way*SLOT_DATA_BITS+SLOT_VALID_BIT];
      assign slot_type[way*3+:3] = data[way*SLOT_DATA_BITS+SLOT_TYPE_LSB+:3];
      assign slot_poisoned[way] = (err[way*2+:2] == ERR_UNC);
      assign slot_payload[(WAYS-1-way)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS] =
          data[way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
    end
  endgenerate

  // One candidate per way, on the first way of its entry
  wire [         WAYS-1:0] v4_hit;
  wire [         WAYS-1:0] v4_exact;
  wire [WAYS*LEN_BITS-1:0] v4_len;
  wire [ WAYS*NH_BITS-1:0] v4_nh;
  wire [         WAYS-1:0] v6s_hit;
  wire [         WAYS-1:0] v6s_exact;
  wire [WAYS*LEN_BITS-1:0] v6s_len;
  wire [ WAYS*NH_BITS-1:0] v6s_nh;
  wire [         WAYS-1:0] v6l_hit;
  wire [         WAYS-1:0] v6l_exact;
  wire [WAYS*LEN_BITS-1:0] v6l_len;
  wire [ WAYS*NH_BITS-1:0] v6l_nh;

  // IPv4, one way
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_v4
      wire entry_ok = slot_valid[way] && (slot_type[way*3+:3] == TYPE_V4) && !slot_poisoned[way];

      wtn_cmp_entry #(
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
          .PAYLOAD_BITS  (V4_PAYLOAD_BITS),
          .ENTRY_LEN_BITS(V4_LEN_BITS),
          .ENTRY_TAG_BITS(V4_TAG_BITS)
      ) u_entry (
          .entry_ok    (entry_ok && bank_live && (bank_kind == KIND_V4)),
          .payload     (slot_payload[(WAYS-1-way)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS]),
          .base_mask   (base_mask),
          .class_tag   (class_tag),
          .vrf         (vrf),
          .len         (len),
          .hide_valid  (hide_valid),
          .hide_len    (hide_len),
          .exact_enable(exact_enable),
          .hit         (v4_hit[way]),
          .exact       (v4_exact[way]),
          .entry_len   (v4_len[way*LEN_BITS+:LEN_BITS]),
          .entry_nh    (v4_nh[way*NH_BITS+:NH_BITS])
      );
    end
  endgenerate

  // IPv6 to /64, ways 2k and 2k+1
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_v6s
      if (way % 2 == 0) begin : g_first
        wire entry_ok = slot_valid[way] && slot_valid[way+1] &&
            (slot_type[way*3+:3] == TYPE_V6S_0) && (slot_type[(way+1)*3+:3] == TYPE_V6S_1) &&
            !slot_poisoned[way] && !slot_poisoned[way+1];

        wtn_cmp_entry #(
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
            .PAYLOAD_BITS  (V6S_PAYLOAD_BITS),
            .ENTRY_LEN_BITS(V6S_LEN_BITS),
            .ENTRY_TAG_BITS(V6S_TAG_BITS)
        ) u_entry (
            .entry_ok    (entry_ok && bank_live && (bank_kind == KIND_V6S)),
            .payload     (slot_payload[(WAYS-2-way)*SLOT_PAYLOAD_BITS+:V6S_PAYLOAD_BITS]),
            .base_mask   (base_mask),
            .class_tag   (class_tag),
            .vrf         (vrf),
            .len         (len),
            .hide_valid  (hide_valid),
            .hide_len    (hide_len),
            .exact_enable(exact_enable),
            .hit         (v6s_hit[way]),
            .exact       (v6s_exact[way]),
            .entry_len   (v6s_len[way*LEN_BITS+:LEN_BITS]),
            .entry_nh    (v6s_nh[way*NH_BITS+:NH_BITS])
        );
      end else begin : g_second
        assign v6s_hit[way] = 1'b0;
        assign v6s_exact[way] = 1'b0;
        assign v6s_len[way*LEN_BITS+:LEN_BITS] = {LEN_BITS{1'b0}};
        assign v6s_nh[way*NH_BITS+:NH_BITS] = {NH_BITS{1'b0}};
      end
    end
  endgenerate

  // IPv6 above /64, four ways; absent when WAYS is below 4
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_v6l
      if (way % 4 == 0 && way + 4 <= WAYS) begin : g_first
        reg entry_ok;
        integer part;

        always @(*) begin
          entry_ok = 1'b1;
          for (part = 0; part < 4; part = part + 1) begin
            if (!slot_valid[way+part] || slot_poisoned[way+part] ||
                slot_type[(way+part)*3+:3] != TYPE_V6L_0 + part[2:0])
              entry_ok = 1'b0;
          end
        end

        wtn_cmp_entry #(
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
            .PAYLOAD_BITS  (V6L_PAYLOAD_BITS),
            .ENTRY_LEN_BITS(V6L_LEN_BITS),
            .ENTRY_TAG_BITS(V6L_TAG_BITS)
        ) u_entry (
            .entry_ok    (entry_ok && bank_live && (bank_kind == KIND_V6L)),
            .payload     (slot_payload[(WAYS-4-way)*SLOT_PAYLOAD_BITS+:V6L_PAYLOAD_BITS]),
            .base_mask   (base_mask),
            .class_tag   (class_tag),
            .vrf         (vrf),
            .len         (len),
            .hide_valid  (hide_valid),
            .hide_len    (hide_len),
            .exact_enable(exact_enable),
            .hit         (v6l_hit[way]),
            .exact       (v6l_exact[way]),
            .entry_len   (v6l_len[way*LEN_BITS+:LEN_BITS]),
            .entry_nh    (v6l_nh[way*NH_BITS+:NH_BITS])
        );
      end else begin : g_other
        assign v6l_hit[way] = 1'b0;
        assign v6l_exact[way] = 1'b0;
        assign v6l_len[way*LEN_BITS+:LEN_BITS] = {LEN_BITS{1'b0}};
        assign v6l_nh[way*NH_BITS+:NH_BITS] = {NH_BITS{1'b0}};
      end
    end
  endgenerate

  // Merge widths; entry_ok already carries the bank's kind
  wire [WAYS-1:0] way_hit = v4_hit | v6s_hit | v6l_hit;
  wire [WAYS*LEN_BITS-1:0] way_len = v4_len | v6s_len | v6l_len;
  wire [WAYS*NH_BITS-1:0] way_nh = v4_nh | v6s_nh | v6l_nh;

  assign exact = v4_exact | v6s_exact | v6l_exact;

  // Longest match in the bank
  wire [WAYS-1:0] unused_select;

  wtn_len_pick #(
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
      .COUNT         (WAYS),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_pick (
      .in_hit     (way_hit),
      .in_len     (way_len),
      .in_payload (way_nh),
      .out_hit    (best_hit),
      .out_len    (best_len),
      .out_payload(best_nh),
      .out_select (unused_select)
  );

endmodule
