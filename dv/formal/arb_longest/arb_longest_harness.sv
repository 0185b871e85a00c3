// Longest-match arbitration over bank slots, overflow store and VRF default
//
// We drive wtn_cmp, wtn_ovf and wtn_arb as the slot pipeline would, with bank
// rows, default words, class setup and every slot field free, and compute the
// expected result of each search here from the rules of the interface
// specification. Results are followed through the result FIFO to m_result.
module arb_longest_harness #(
    parameter NUM_BANKS    = 2,
    parameter SET_BITS     = 3,
    parameter WAYS         = 2,
    parameter V4_BITS      = 8,
    parameter V6_BITS      = 8,
    parameter VRF_BITS     = 2,
    parameter NH_BITS      = 4,
    parameter OVF_DEPTH    = 4,
    parameter REPAIR_DEPTH = 2,
    parameter ACL_ID_BITS = 2,
    parameter RANGE_CHECKERS = 2,
    parameter ACL_OVF_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Slot in cycle 3
    input logic                         slot_valid,
    input logic                         slot_search,
    input logic [                  3:0] slot_op,
    input logic                         slot_family,
    input logic [         VRF_BITS-1:0] slot_vrf,
    input logic [                  7:0] slot_len,
    input logic [          V6_BITS-1:0] slot_addr,
    input logic [          NH_BITS-1:0] slot_nh,
    input logic                         slot_evalid,
    input logic [$clog2(OVF_DEPTH)-1:0] slot_idx,
    input logic                         slot_initdef,
    input logic [                 15:0] slot_tag,

    // Default words in cycle 4, one per family, and bank rows in cycle 5
    input logic [     2*(NH_BITS+7)-1:0] def_words,
    input logic [ NUM_BANKS*WAYS*72-1:0] rows,
    input logic [         NUM_BANKS-1:0] bank_read,
    input logic [NUM_BANKS*SET_BITS-1:0] bank_sets,
    input logic                          hide_valid,
    input logic [                   7:0] hide_len,

    // Cycle 7 and the result port
    input logic force_miss,
    input logic m_result_ready
);

  `include "wtn_defs.vh"

  localparam SLOTS = NUM_BANKS * WAYS;
  localparam STAGES = 11;
  localparam RESULT_BITS = SEARCH_TAG_BITS + 1 + LEN_BITS + NH_BITS + 1;
  localparam ACL_FIELD_BITS = 1 + NH_BITS + PRIORITY_BITS + 1;
  localparam ENTRY_BITS = RESULT_BITS + ACL_FIELD_BITS;
  localparam QUEUE_BITS = $clog2(RESULT_FIFO_DEPTH);
  localparam COUNT_BITS = $clog2(RESULT_FIFO_DEPTH + 1);

  // Class setup of wtn_csr, free but held, since it changes only while the
  // engine is idle. Undriven nets become free inputs of the proof.
  wire  [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  wire  [  NUM_BANKS*BO_BITS-1:0] bank_owner;
  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg_prev;
  logic [  NUM_BANKS*BO_BITS-1:0] bank_owner_prev;

  always_ff @(posedge clk) begin
    class_cfg_prev  <= class_cfg;
    bank_owner_prev <= bank_owner;
  end

  always_comb begin
    assume (class_cfg == class_cfg_prev);
    assume (bank_owner == bank_owner_prev);
  end

  // Enable check of wtn_csr: index end within the entry's address bits, and
  // no four-way IPv6 class at two ways
  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_class
      wire [ CC_BITS-1:0] cfg = class_cfg[c*CC_BITS+:CC_BITS];
      wire [LEN_BITS-1:0] index_end = cfg[CC_P_LSB+:LEN_BITS];
      wire [LEN_BITS-1:0] max_len = cfg[CC_MAX_LSB+:LEN_BITS];
      localparam integer WIDTH = (c < FAMILY_CLASSES) ? V4_BITS : V6_HALF;

      always_comb begin
        if (cfg[CC_VALID_BIT]) begin
          assume (index_end >= SET_BITS && index_end <= WIDTH);
          if (c >= FAMILY_CLASSES) assume (max_len <= V6_HALF);
        end
      end
    end
  endgenerate

  // Slot pipeline stages 4 to 11
  logic [STAGES:4] valid_pipe;
  logic [STAGES:4] search_pipe;
  logic [3:0] op_pipe[STAGES:4];
  logic [STAGES:4] family_pipe;
  logic [VRF_BITS-1:0] vrf_pipe[STAGES:4];
  logic [7:0] len_pipe[STAGES:4];
  logic [V6_BITS-1:0] addr_pipe[STAGES:4];
  logic [15:0] tag_pipe[STAGES:4];

  // Reset first, and no slot in the pipe during reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!slot_valid);
  end

  integer stage;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-1:4], slot_valid};
    end
    search_pipe  <= {search_pipe[STAGES-1:4], slot_search};
    family_pipe  <= {family_pipe[STAGES-1:4], slot_family};
    op_pipe[4]   <= slot_op;
    vrf_pipe[4]  <= slot_vrf;
    len_pipe[4]  <= slot_len;
    addr_pipe[4] <= slot_addr;
    tag_pipe[4]  <= slot_tag;
    for (stage = 5; stage <= STAGES; stage = stage + 1) begin
      op_pipe[stage]   <= op_pipe[stage-1];
      vrf_pipe[stage]  <= vrf_pipe[stage-1];
      len_pipe[stage]  <= len_pipe[stage-1];
      addr_pipe[stage] <= addr_pipe[stage-1];
      tag_pipe[stage]  <= tag_pipe[stage-1];
    end
  end

  // Every word is decoded as the search path decodes it, so the proof takes
  // the SECDED decoder's data and error class as given and covers what the
  // choice does with them
  logic [SLOTS*SLOT_DATA_BITS-1:0] row_data;
  logic [SLOTS-1:0] slot_corrupt;
  logic [SLOTS-1:0] slot_poison;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_word
      wire [1:0] err;

      wtn_secded_dec #(
          .NUM_BANKS   (NUM_BANKS),
          .SET_BITS    (SET_BITS),
          .WAYS        (WAYS),
          .V4_BITS     (V4_BITS),
          .V6_BITS     (V6_BITS),
          .VRF_BITS    (VRF_BITS),
          .NH_BITS     (NH_BITS),
          .OVF_DEPTH   (OVF_DEPTH),
          .REPAIR_DEPTH(REPAIR_DEPTH),
          .ACL_ID_BITS(ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
          .DATA_BITS   (SLOT_DATA_BITS),
          .CHECK_BITS  (SLOT_CHECK_BITS)
      ) u_dec (
          .data    (rows[s*SLOT_BITS+:SLOT_DATA_BITS]),
          .check   (rows[s*SLOT_BITS+SLOT_DATA_BITS+:SLOT_CHECK_BITS]),
          .data_out(row_data[s*SLOT_DATA_BITS+:SLOT_DATA_BITS]),
          .err     (err)
      );

      assign slot_corrupt[s] = err != ERR_NONE;
      assign slot_poison[s]  = err == ERR_UNC;
    end
  endgenerate

  logic [2*DEF_DATA_BITS-1:0] def_data;
  logic [1:0] def_corrupt;
  logic [1:0] def_poison;

  genvar f;
  generate
    for (f = 0; f < 2; f = f + 1) begin : g_def_word
      wire [1:0] err;

      wtn_secded_dec #(
          .NUM_BANKS   (NUM_BANKS),
          .SET_BITS    (SET_BITS),
          .WAYS        (WAYS),
          .V4_BITS     (V4_BITS),
          .V6_BITS     (V6_BITS),
          .VRF_BITS    (VRF_BITS),
          .NH_BITS     (NH_BITS),
          .OVF_DEPTH   (OVF_DEPTH),
          .REPAIR_DEPTH(REPAIR_DEPTH),
          .ACL_ID_BITS(ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
          .DATA_BITS   (DEF_DATA_BITS),
          .CHECK_BITS  (DEF_CHECK_BITS)
      ) u_dec (
          .data    (def_words[f*DEF_BITS+:DEF_DATA_BITS]),
          .check   (def_words[f*DEF_BITS+DEF_DATA_BITS+:DEF_CHECK_BITS]),
          .data_out(def_data[f*DEF_DATA_BITS+:DEF_DATA_BITS]),
          .err     (err)
      );

      assign def_corrupt[f] = err != ERR_NONE;
      assign def_poison[f]  = err == ERR_UNC;
    end
  endgenerate

  // The default table read returns the free word of each family
  always_comb begin
    assume (u_arb.u_def_v4.rdata == def_words[FAMILY_V4*DEF_BITS+:DEF_BITS]);
    assume (u_arb.u_def_v6.rdata == def_words[FAMILY_V6*DEF_BITS+:DEF_BITS]);
  end

  // Compacted search tag of every class of the family in cycle 5: the
  // address with the index field before the index end taken out
  logic [FAMILY_CLASSES*TAG_BITS-1:0] class_tag;

  always_comb begin : compact
    integer slot;
    integer position;
    integer prefix_bit;
    logic [CC_BITS-1:0] cfg;
    integer index_end;
    for (slot = 0; slot < FAMILY_CLASSES; slot = slot + 1) begin
      cfg = class_cfg[(family_pipe[5]*FAMILY_CLASSES+slot)*CC_BITS+:CC_BITS];
      index_end = cfg[CC_P_LSB+:LEN_BITS];
      for (position = 0; position < TAG_BITS; position = position + 1) begin
        prefix_bit = (position < index_end - SET_BITS) ? position : position + SET_BITS;
        class_tag[slot*TAG_BITS+TAG_BITS-1-position] =
            (prefix_bit < V6_BITS) ? addr_pipe[5][V6_BITS-1-prefix_bit] : 1'b0;
      end
    end
  end

  // Units under proof
  wire [NUM_BANKS-1:0] s7_bank_hit;
  wire [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  wire [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  wire s7_error;
  wire s7_ovf_hit;
  wire [LEN_BITS-1:0] s7_ovf_len;
  wire [NH_BITS-1:0] s7_ovf_nh;

  wtn_cmp #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_cfg    (class_cfg),
      .bank_owner   (bank_owner),
      .s5_valid     (valid_pipe[5]),
      .s5_search    (search_pipe[5]),
      .s5_op        (op_pipe[5]),
      .s5_family    (family_pipe[5]),
      .s5_vrf       (vrf_pipe[5]),
      .s5_len       (len_pipe[5]),
      .s5_class_tag (class_tag),
      .s5_hide_valid(hide_valid),
      .s5_hide_len  (hide_len),
      .s5_rows      (rows),
      .s5_read      (bank_read),
      .s5_sets      (bank_sets),
      .s7_bank_hit  (s7_bank_hit),
      .s7_bank_len  (s7_bank_len),
      .s7_bank_nh   (s7_bank_nh),
      .s7_error     (s7_error),
      .s7_rpt_valid (),
      .s7_rpt_corr  (),
      .s7_rpt_unc   (),
      .s7_rpt_sets  (),
      .s7_corr_count(),
      .s7_unc_count (),
      .acl_class_cfg('0),
      .s5_addr      ('0),
      .s5_acl_key   ('0),
      .s5_sport_hit ('0),
      .s5_dport_hit ('0),
      .s7_acl_bank_hit(),
      .s7_acl_bank_prio(),
      .s7_acl_bank_result(),
      .s7_acl_error (),
      .s7_mrsp_rows (),
      .s7_mrsp_read ()
  );

  wtn_ovf #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) u_ovf (
      .clk         (clk),
      .rst_n       (rst_n),
      .s3_valid    (slot_valid),
      .s3_search   (slot_search),
      .s3_op       (slot_op),
      .s3_family   (slot_family),
      .s3_vrf      (slot_vrf),
      .s3_len      (slot_len),
      .s3_addr     (slot_addr),
      .s3_nh       (slot_nh),
      .s3_evalid   (slot_evalid),
      .s3_idx      (slot_idx),
      .s7_hit      (s7_ovf_hit),
      .s7_len      (s7_ovf_len),
      .s7_nh       (s7_ovf_nh),
      .s7_exact_hit(),
      .s7_free_hit (),
      .s7_free_idx (),
      .s7_count    (),
      .s7_rd_valid (),
      .s7_rd_family(),
      .s7_rd_vrf   (),
      .s7_rd_len   (),
      .s7_rd_addr  (),
      .s7_rd_nh    (),
      .count       ()
  );

  wire m_result_valid;
  wire [SEARCH_TAG_BITS-1:0] m_result_tag;
  wire m_result_hit;
  wire [LEN_BITS-1:0] m_result_len;
  wire [NH_BITS-1:0] m_result_nh;
  wire m_result_error;

  wtn_arb #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .s3_valid      (slot_valid),
      .s3_search     (slot_search),
      .s3_op         (slot_op),
      .s3_family     (slot_family),
      .s3_vrf        (slot_vrf),
      .s3_nh         (slot_nh),
      .s3_evalid     (slot_evalid),
      .s3_initdef    (slot_initdef),
      .s7_valid      (valid_pipe[7]),
      .s7_search     (search_pipe[7]),
      .s7_tag        (tag_pipe[7]),
      .s7_force_miss (force_miss),
      .s7_family     (family_pipe[7]),
      .s7_bank_hit   (s7_bank_hit),
      .s7_bank_len   (s7_bank_len),
      .s7_bank_nh    (s7_bank_nh),
      .s7_error      (s7_error),
      .s7_ovf_hit    (s7_ovf_hit),
      .s7_ovf_len    (s7_ovf_len),
      .s7_ovf_nh     (s7_ovf_nh),
      .s7_acl_force_miss(1'b0),
      .s7_acl_bank_hit({NUM_BANKS{1'b0}}),
      .s7_acl_bank_prio({(NUM_BANKS * PRIORITY_BITS) {1'b0}}),
      .s7_acl_bank_result({(NUM_BANKS * NH_BITS) {1'b0}}),
      .s7_acl_error  (1'b0),
      .s7_acl_ovf_hit(1'b0),
      .s7_acl_ovf_prio({PRIORITY_BITS{1'b0}}),
      .s7_acl_ovf_result({NH_BITS{1'b0}}),
      .def_rsp_valid (),
      .def_rsp_nh    (),
      .def_rsp_err   (),
      .def_rpt_valid (),
      .def_rpt_vrf   (),
      .def_rpt_err   (),
      .m_result_valid(m_result_valid),
      .m_result_ready(m_result_ready),
      .m_result_tag  (m_result_tag),
      .m_result_hit  (m_result_hit),
      .m_result_len  (m_result_len),
      .m_result_nh   (m_result_nh),
      .m_result_error(m_result_error),
      .m_result_acl_hit(),
      .m_result_acl_result(),
      .m_result_acl_priority(),
      .m_result_acl_error(),
      .res_push      (),
      .res_hit       (),
      .res_err       (),
      .res_acl_hit   (),
      .res_acl_err   ()
  );

  // Overflow entries as they stand when the slot compares in cycle 3
  logic [OVF_DEPTH-1:0] ovf_valid;
  logic [OVF_DEPTH-1:0] ovf_family;
  logic [VRF_BITS-1:0] ovf_vrf[OVF_DEPTH];
  logic [LEN_BITS-1:0] ovf_len[OVF_DEPTH];
  logic [V6_BITS-1:0] ovf_prefix[OVF_DEPTH];
  logic [NH_BITS-1:0] ovf_nh[OVF_DEPTH];

  genvar e;
  generate
    for (e = 0; e < OVF_DEPTH; e = e + 1) begin : g_ovf
      assign ovf_valid[e]  = u_ovf.g_entry[e].u_entry.valid_reg;
      assign ovf_family[e] = u_ovf.g_entry[e].u_entry.family_reg;
      assign ovf_vrf[e]    = u_ovf.g_entry[e].u_entry.vrf_reg;
      assign ovf_len[e]    = u_ovf.g_entry[e].u_entry.len_reg;
      assign ovf_prefix[e] = u_ovf.g_entry[e].u_entry.prefix_reg;
      assign ovf_nh[e]     = u_ovf.g_entry[e].u_entry.nh_reg;
    end
  endgenerate

  // Expected overflow match, cycle 3: longest covering entry, lowest first
  logic ovf_best_hit;
  logic [LEN_BITS-1:0] ovf_best_len;
  logic [NH_BITS-1:0] ovf_best_nh;

  always_comb begin : ovf_model
    integer entry;
    integer position;
    logic   covers;
    ovf_best_hit = 1'b0;
    ovf_best_len = '0;
    ovf_best_nh  = '0;
    for (entry = 0; entry < OVF_DEPTH; entry = entry + 1) begin
      covers = ovf_valid[entry] && ovf_family[entry] == slot_family && ovf_vrf[entry] == slot_vrf;
      for (position = 0; position < V6_BITS; position = position + 1) begin
        if (position < ovf_len[entry] &&
            ovf_prefix[entry][V6_BITS-1-position] != slot_addr[V6_BITS-1-position])
          covers = 1'b0;
      end
      if (covers && (!ovf_best_hit || ovf_len[entry] > ovf_best_len)) begin
        ovf_best_hit = 1'b1;
        ovf_best_len = ovf_len[entry];
        ovf_best_nh  = ovf_nh[entry];
      end
    end
  end

  // Expected default, cycle 4: valid and not uncorrectable
  wire def_hit = def_data[family_pipe[4]*DEF_DATA_BITS+NH_BITS] && !def_poison[family_pipe[4]];
  wire [NH_BITS-1:0] def_nh = def_data[family_pipe[4]*DEF_DATA_BITS+:NH_BITS];
  wire def_error = def_corrupt[family_pipe[4]];

  // Expected bank match, cycle 5: banks in order, ways in order, strictly
  // longer replaces, so the lowest bank and way win a tie
  logic bank_best_hit;
  logic [LEN_BITS-1:0] bank_best_len;
  logic [NH_BITS-1:0] bank_best_nh;
  logic bank_error;

  always_comb begin : bank_model
    integer bank;
    integer way;
    integer position;
    integer compare_bits;
    logic [BO_BITS-1:0] owner;
    logic [CC_BITS-1:0] cfg;
    logic live;
    logic [LEN_BITS-1:0] base_len;
    logic [TAG_BITS-1:0] search_tag;
    logic [63:0] first;
    logic [63:0] second;
    logic entry_ok;
    logic [VRF_BITS-1:0] entry_vrf;
    logic [LEN_BITS-1:0] entry_len;
    logic [TAG_BITS-1:0] entry_tag;
    integer tag_width;
    logic [NH_BITS-1:0] entry_nh;
    logic match;
    bank_best_hit = 1'b0;
    bank_best_len = '0;
    bank_best_nh  = '0;
    bank_error    = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owner = bank_owner[bank*BO_BITS+:BO_BITS];
      cfg = class_cfg[owner[CLASS_BITS-1:0]*CC_BITS+:CC_BITS];
      live = bank_read[bank] && owner[BO_BITS-1] && !owner[BO_ACL_BIT] && cfg[CC_VALID_BIT] &&
          (owner[CLASS_BITS-1] == family_pipe[5]);
      base_len = (cfg[CC_MIN_LSB+:LEN_BITS] > cfg[CC_P_LSB+:LEN_BITS]) ?
          cfg[CC_MIN_LSB+:LEN_BITS] : cfg[CC_P_LSB+:LEN_BITS];
      search_tag = class_tag[owner[1:0]*TAG_BITS+:TAG_BITS];
      for (way = 0; way < WAYS; way = way + 1) begin
        if (bank_read[bank] && !(owner[BO_BITS-1] && owner[BO_ACL_BIT]) && slot_corrupt[bank*WAYS+way])
          bank_error = 1'b1;
        first = row_data[(bank*WAYS+way)*64+:64];
        second = row_data[(bank*WAYS+(way+1)%WAYS)*64+:64];
        entry_tag = '0;
        if (family_pipe[5] == FAMILY_V4) begin
          // One-way entry
          entry_ok = first[SLOT_VALID_BIT] && first[SLOT_TYPE_LSB+:3] == TYPE_V4 &&
              !slot_poison[bank*WAYS+way];
          entry_vrf = first[59-:VRF_BITS];
          entry_len = {{(LEN_BITS - V4_LEN_BITS) {1'b0}}, first[59-VRF_BITS-:V4_LEN_BITS]};
          entry_tag[TAG_BITS-1-:V4_TAG_BITS] = first[59-VRF_BITS-V4_LEN_BITS-:V4_TAG_BITS];
          entry_nh = first[59-VRF_BITS-V4_LEN_BITS-V4_TAG_BITS-:NH_BITS];
          tag_width = V4_TAG_BITS;
        end else begin
          // Two-way entry on an even way
          entry_ok = (way % 2 == 0) && first[SLOT_VALID_BIT] && second[SLOT_VALID_BIT] &&
              first[SLOT_TYPE_LSB+:3] == TYPE_V6S_0 && second[SLOT_TYPE_LSB+:3] == TYPE_V6S_1 &&
              !slot_poison[bank*WAYS+way] && !slot_poison[bank*WAYS+(way+1)%WAYS];
          entry_vrf = first[59-:VRF_BITS];
          entry_len = {{(LEN_BITS - V6S_LEN_BITS) {1'b0}}, first[59-VRF_BITS-:V6S_LEN_BITS]};
          entry_tag[TAG_BITS-1-:V6S_TAG_BITS] = first[59-VRF_BITS-V6S_LEN_BITS-:V6S_TAG_BITS];
          entry_nh = first[59-VRF_BITS-V6S_LEN_BITS-V6S_TAG_BITS-:NH_BITS];
          tag_width = V6S_TAG_BITS;
        end

        // Tag compare on the first max(L, B) - SET_BITS bits
        compare_bits = ((entry_len > base_len) ? entry_len : base_len) - SET_BITS;
        match = live && entry_ok && entry_vrf == vrf_pipe[5] &&
            !(hide_valid && entry_len == hide_len);
        for (position = 0; position < TAG_BITS; position = position + 1) begin
          if (position < compare_bits && position < tag_width &&
              entry_tag[TAG_BITS-1-position] != search_tag[TAG_BITS-1-position])
            match = 1'b0;
        end

        if (match && (!bank_best_hit || entry_len > bank_best_len)) begin
          bank_best_hit = 1'b1;
          bank_best_len = entry_len;
          bank_best_nh  = entry_nh;
        end
      end
    end
  end

  // Expected results through the stages
  logic exp4_ovf_hit;
  logic [LEN_BITS-1:0] exp4_ovf_len;
  logic [NH_BITS-1:0] exp4_ovf_nh;
  logic exp5_ovf_hit;
  logic [LEN_BITS-1:0] exp5_ovf_len;
  logic [NH_BITS-1:0] exp5_ovf_nh;
  logic exp5_def_hit;
  logic [NH_BITS-1:0] exp5_def_nh;
  logic exp5_def_error;
  logic exp6_hit;
  logic [LEN_BITS-1:0] exp6_len;
  logic [NH_BITS-1:0] exp6_nh;
  logic exp6_def_hit;
  logic [NH_BITS-1:0] exp6_def_nh;
  logic exp6_error;
  logic exp7_hit;
  logic [LEN_BITS-1:0] exp7_len;
  logic [NH_BITS-1:0] exp7_nh;
  logic exp7_def_hit;
  logic [NH_BITS-1:0] exp7_def_nh;
  logic exp7_error;
  logic [RESULT_BITS-1:0] exp_result[STAGES:8];

  // Banks first, the overflow store only when strictly longer
  wire take_ovf = exp5_ovf_hit && (!bank_best_hit || exp5_ovf_len > bank_best_len);

  always_ff @(posedge clk) begin
    exp4_ovf_hit   <= ovf_best_hit;
    exp4_ovf_len   <= ovf_best_len;
    exp4_ovf_nh    <= ovf_best_nh;
    exp5_ovf_hit   <= exp4_ovf_hit;
    exp5_ovf_len   <= exp4_ovf_len;
    exp5_ovf_nh    <= exp4_ovf_nh;
    exp5_def_hit   <= def_hit;
    exp5_def_nh    <= def_nh;
    exp5_def_error <= def_error;
    exp6_hit       <= bank_best_hit || exp5_ovf_hit;
    exp6_len       <= take_ovf ? exp5_ovf_len : bank_best_len;
    exp6_nh        <= take_ovf ? exp5_ovf_nh : bank_best_nh;
    exp6_def_hit   <= exp5_def_hit;
    exp6_def_nh    <= exp5_def_nh;
    exp6_error     <= exp5_def_error || bank_error;
    exp7_hit       <= exp6_hit;
    exp7_len       <= exp6_len;
    exp7_nh        <= exp6_nh;
    exp7_def_hit   <= exp6_def_hit;
    exp7_def_nh    <= exp6_def_nh;
    exp7_error     <= exp6_error;
  end

  // Cycle 7: a forced miss wins, then the longest route, then the default
  logic final_hit;
  logic [LEN_BITS-1:0] final_len;
  logic [NH_BITS-1:0] final_nh;

  always_comb begin
    if (force_miss || (!exp7_hit && !exp7_def_hit)) begin
      final_hit = 1'b0;
      final_len = '0;
      final_nh  = '0;
    end else if (exp7_hit) begin
      final_hit = 1'b1;
      final_len = exp7_len;
      final_nh  = exp7_nh;
    end else begin
      final_hit = 1'b1;
      final_len = '0;
      final_nh  = exp7_def_nh;
    end
  end

  always_ff @(posedge clk) begin
    exp_result[8] <= {tag_pipe[7], final_hit, final_len, final_nh, exp7_error};
    for (stage = 9; stage <= STAGES; stage = stage + 1) exp_result[stage] <= exp_result[stage-1];
  end

  // Expected result queue, in step with the result FIFO
  logic [RESULT_FIFO_DEPTH*RESULT_BITS-1:0] queue;
  logic [QUEUE_BITS-1:0] queue_wr;
  logic [QUEUE_BITS-1:0] queue_rd;
  logic [COUNT_BITS-1:0] queue_count;

  wire queue_push = valid_pipe[STAGES] && search_pipe[STAGES];
  wire queue_pop = m_result_valid && m_result_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr    <= '0;
      queue_rd    <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) queue_wr <= queue_wr + 1'b1;
      if (queue_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + queue_push - queue_pop;
    end
    if (queue_push) queue[queue_wr*RESULT_BITS+:RESULT_BITS] <= exp_result[STAGES];
  end

  // Result credit of wtn_top: a search is issued only when its result has a
  // FIFO entry, counting every search still in the pipeline
  logic [4:0] in_flight;

  always_comb begin : credit
    integer index;
    in_flight = '0;
    for (index = 4; index <= STAGES; index = index + 1)
    in_flight = in_flight + (valid_pipe[index] && search_pipe[index]);
  end

  always_comb begin
    if (slot_valid && slot_search) assume (in_flight + queue_count < RESULT_FIFO_DEPTH);
  end

  // Results at the port
  wire [RESULT_BITS-1:0] head = queue[queue_rd*RESULT_BITS+:RESULT_BITS];
  wire [SEARCH_TAG_BITS-1:0] head_tag = head[RESULT_BITS-1-:SEARCH_TAG_BITS];
  wire head_hit = head[NH_BITS+LEN_BITS+1];
  wire [LEN_BITS-1:0] head_len = head[NH_BITS+1+:LEN_BITS];
  wire [NH_BITS-1:0] head_nh = head[1+:NH_BITS];
  wire head_error = head[0];

  a_valid :
  assert property (@(posedge clk) m_result_valid == (rst_n && queue_count != 0));

  a_hit :
  assert property (@(posedge clk) !m_result_valid || m_result_hit == head_hit);

  a_len :
  assert property (@(posedge clk) !m_result_valid || m_result_len == head_len);

  a_nh :
  assert property (@(posedge clk) !m_result_valid || m_result_nh == head_nh);

  a_error :
  assert property (@(posedge clk) !m_result_valid || m_result_error == head_error);

  a_tag :
  assert property (@(posedge clk) !m_result_valid || m_result_tag == head_tag);

  // Induction strengthening: the FIFO holds what the queue holds, with the
  // ACL fields of a slot whose ACL inputs are all 0, and the credit keeps it
  // from overflowing
  a_queue :
  assert property (@(posedge clk) !rst_n || queue_wr - queue_rd == queue_count[QUEUE_BITS-1:0]);

  a_credit :
  assert property (@(posedge clk) !rst_n || in_flight + queue_count <= RESULT_FIFO_DEPTH);

  a_fifo_count :
  assert property (@(posedge clk) !rst_n || u_arb.u_fifo.count_reg == queue_count);

  a_fifo_read :
  assert property (@(posedge clk) !rst_n || u_arb.u_fifo.rd_ptr_reg == queue_rd);

  a_fifo_write :
  assert property (@(posedge clk) !rst_n || u_arb.u_fifo.wr_ptr_reg == queue_wr);

  genvar q;
  generate
    for (q = 0; q < RESULT_FIFO_DEPTH; q = q + 1) begin : g_queue
      localparam [QUEUE_BITS-1:0] INDEX = q;
      wire [QUEUE_BITS-1:0] offset = INDEX - queue_rd;
      wire held = offset < queue_count;

      a_entry :
      assert property (@(posedge clk) !rst_n || !held ||
          u_arb.u_fifo.entries_reg[q*ENTRY_BITS+:ENTRY_BITS] ==
          {queue[q*RESULT_BITS+:RESULT_BITS], {ACL_FIELD_BITS{1'b0}}});
    end
  endgenerate

endmodule
