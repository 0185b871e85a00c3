// ACL overflow store
//
// ACL_OVF_DEPTH normalized rules in flops, compared in cycle 3 against the
// slot's search key and checker hits, or against its rule identity, and
// written, updated, flushed or cleared at the end of cycle 3. Cycles 4 to 6
// reduce the match vector to the highest priority (lowest entry on a tie)
// four entries at a time, so the result is registered in cycle 7 with the
// identity hit, first free entry, live count and the entry read.
module wtn_acl_ovf #(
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
    s3_valid,
    s3_search,
    s3_op,
    s3_family,
    s3_len,
    s3_addr,
    s3_nh,
    s3_evalid,
    s3_acl_key,
    s3_prio,
    s3_acl_idx,
    s3_sport_hit,
    s3_dport_hit,
    s7_hit,
    s7_prio,
    s7_result,
    s7_exact_hit,
    s7_free_hit,
    s7_free_idx,
    s7_count,
    s7_rd_valid,
    s7_rd_family,
    s7_rd_len,
    s7_rd_addr,
    s7_rd_key,
    s7_rd_prio,
    s7_rd_result,
    count
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = ACL_OVF_DEPTH;
  localparam GROUP = 4;
  localparam LEVEL1 = (DEPTH + GROUP - 1) / GROUP;
  localparam LEVEL2 = (LEVEL1 + GROUP - 1) / GROUP;
  localparam STORED_KEY_BITS = ACL_KEY_BITS - ACLK_SPORT_LSB;
  localparam ENTRY_BITS = 2 + LEN_BITS + ADDR_BITS + STORED_KEY_BITS + PRIORITY_BITS + NH_BITS;
  localparam [ACL_OVF_CNT_BITS-1:0] ONE = 1;

  input clk;
  input rst_n;
  input s3_valid;
  input s3_search;
  input [MOP_BITS-1:0] s3_op;
  input s3_family;
  input [LEN_BITS-1:0] s3_len;
  input [ADDR_BITS-1:0] s3_addr;
  input [NH_BITS-1:0] s3_nh;
  input s3_evalid;
  input [ACL_KEY_BITS-1:0] s3_acl_key;
  input [PRIORITY_BITS-1:0] s3_prio;
  input [ACL_OVF_IDX_BITS-1:0] s3_acl_idx;
  input [RANGE_CHECKERS-1:0] s3_sport_hit;
  input [RANGE_CHECKERS-1:0] s3_dport_hit;
  output reg s7_hit;
  output reg [PRIORITY_BITS-1:0] s7_prio;
  output reg [NH_BITS-1:0] s7_result;
  output reg s7_exact_hit;
  output reg s7_free_hit;
  output reg [ACL_OVF_IDX_BITS-1:0] s7_free_idx;
  output reg [ACL_OVF_CNT_BITS-1:0] s7_count;
  output reg s7_rd_valid;
  output reg s7_rd_family;
  output reg [LEN_BITS-1:0] s7_rd_len;
  output reg [ADDR_BITS-1:0] s7_rd_addr;
  output reg [ACL_KEY_BITS-1:0] s7_rd_key;
  output reg [PRIORITY_BITS-1:0] s7_rd_prio;
  output reg [NH_BITS-1:0] s7_rd_result;
  output [ACL_OVF_CNT_BITS-1:0] count;

  // Cycle 3 decode
  wire maintenance = s3_valid && !s3_search;
  wire search_en = s3_valid && s3_search;
  wire key_en = maintenance && (s3_op == MOP_ACL_KEY);
  wire write_en = maintenance && (s3_op == MOP_ACL_OVF_WRITE);
  wire read_en = maintenance && (s3_op == MOP_ACL_OVF_READ);
  wire update_en = maintenance && (s3_op == MOP_ACL_OVF_UPDATE);
  wire flush_en = maintenance && (s3_op == MOP_ACL_OVF_FLUSH);
  wire clear_en = maintenance && (s3_op == MOP_OVF_CLEAR);

  // Entries
  wire [DEPTH-1:0] entry_match;
  wire [DEPTH-1:0] entry_exact;
  wire [DEPTH-1:0] entry_table;
  wire [DEPTH-1:0] entry_write;
  wire [DEPTH-1:0] entry_update;
  wire [DEPTH-1:0] entry_remove;
  wire [DEPTH-1:0] entry_valid;
  wire [DEPTH*PRIORITY_BITS-1:0] entry_prio;
  wire [DEPTH*NH_BITS-1:0] entry_result;
  wire [DEPTH*ENTRY_BITS-1:0] entry_word;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [ACL_OVF_IDX_BITS-1:0] INDEX = entry;
      wire entry_family;
      wire [LEN_BITS-1:0] entry_len;
      wire [ADDR_BITS-1:0] entry_dst;
      wire [STORED_KEY_BITS-1:0] entry_key;

      // An update either empties the entry or rewrites its priority and
      // result. Both it and a flush only reach valid entries, so the count
      // can drop by the entries they remove.
      assign entry_write[entry] = write_en && (s3_acl_idx == INDEX);
      assign entry_update[entry] = update_en && s3_evalid && entry_exact[entry];
      assign entry_remove[entry] = (update_en && !s3_evalid && entry_exact[entry]) ||
          (flush_en && entry_table[entry]);

      wtn_acl_ovf_entry #(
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
      ) u_entry (
          .clk         (clk),
          .rst_n       (rst_n),
          .write       (entry_write[entry]),
          .update      (entry_update[entry]),
          .clear       (clear_en || entry_remove[entry]),
          .write_valid (s3_evalid),
          .slot_family (s3_family),
          .slot_len    (s3_len),
          .slot_addr   (s3_addr),
          .slot_key    (s3_acl_key),
          .slot_prio   (s3_prio),
          .slot_result (s3_nh),
          .sport_hit   (s3_sport_hit),
          .dport_hit   (s3_dport_hit),
          .match       (entry_match[entry]),
          .exact       (entry_exact[entry]),
          .table_match (entry_table[entry]),
          .entry_valid (entry_valid[entry]),
          .entry_family(entry_family),
          .entry_len   (entry_len),
          .entry_dst   (entry_dst),
          .entry_key   (entry_key),
          .entry_prio  (entry_prio[entry*PRIORITY_BITS+:PRIORITY_BITS]),
          .entry_result(entry_result[entry*NH_BITS+:NH_BITS])
      );

      assign entry_word[entry*ENTRY_BITS+:ENTRY_BITS] = {
        entry_valid[entry],
        entry_family,
        entry_len,
        entry_dst,
        entry_key,
        entry_prio[entry*PRIORITY_BITS+:PRIORITY_BITS],
        entry_result[entry*NH_BITS+:NH_BITS]
      };
    end
  endgenerate

  // Cycle 4 inputs
  reg s4_valid_reg;
  reg s4_read_reg;
  reg [ACL_OVF_IDX_BITS-1:0] s4_read_idx_reg;
  reg [DEPTH-1:0] s4_match_reg;
  reg [DEPTH-1:0] s4_exact_reg;
  reg [DEPTH-1:0] s4_remove_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg  <= 1'b0;
      s4_read_reg   <= 1'b0;
      s4_remove_reg <= {DEPTH{1'b0}};
    end else begin
      s4_valid_reg  <= s3_valid;
      s4_read_reg   <= read_en;
      s4_remove_reg <= entry_remove;
    end
  end

  always @(posedge clk) begin
    s4_read_idx_reg <= s3_acl_idx;
    s4_match_reg    <= search_en ? entry_match : {DEPTH{1'b0}};
    s4_exact_reg    <= key_en ? entry_exact : {DEPTH{1'b0}};
  end

  // Live count
  //
  // Updates and flushes lower the count one cycle late by the entries they
  // emptied, which is still before the next slot samples it in cycle 4.
  reg [ACL_OVF_CNT_BITS-1:0] count_reg;
  wire [ACL_OVF_CNT_BITS-1:0] removed;
  // An index past the last entry writes nothing, so it must not count
  wire old_valid = |(entry_write & entry_valid);
  wire count_up = write_en && s3_evalid && !old_valid && |entry_write;
  wire count_down = write_en && !s3_evalid && old_valid;

  wtn_popcount #(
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
      .WIDTH         (DEPTH),
      .COUNT_BITS    (ACL_OVF_CNT_BITS)
  ) u_removed (
      .bits (s4_remove_reg),
      .count(removed)
  );

  always @(posedge clk) begin
    if (!rst_n || clear_en) count_reg <= {ACL_OVF_CNT_BITS{1'b0}};
    else if (count_up) count_reg <= count_reg - removed + ONE;
    else if (count_down) count_reg <= count_reg - removed - ONE;
    else count_reg <= count_reg - removed;
  end

  assign count = count_reg;

  // Cycle 4: first reduction level, identity and free entry, entry read
  wire [LEVEL1-1:0] level1_hit;
  wire [LEVEL1*PRIORITY_BITS-1:0] level1_prio;
  wire [LEVEL1*NH_BITS-1:0] level1_result;
  wire free_found;
  wire [ACL_OVF_IDX_BITS-1:0] free_index;

  wtn_prio_level #(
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
      .INPUTS        (DEPTH),
      .OUTPUTS       (LEVEL1),
      .GROUP         (GROUP),
      .PRIO_BITS     (PRIORITY_BITS),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_level1 (
      .in_hit     (s4_match_reg),
      .in_prio    (entry_prio),
      .in_payload (entry_result),
      .out_hit    (level1_hit),
      .out_prio   (level1_prio),
      .out_payload(level1_result)
  );

  wtn_first_set #(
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
      .WIDTH         (DEPTH),
      .INDEX_BITS    (ACL_OVF_IDX_BITS)
  ) u_free (
      .bits (~entry_valid),
      .found(free_found),
      .index(free_index)
  );

  wire [ENTRY_BITS-1:0] read_word = entry_word[s4_read_idx_reg*ENTRY_BITS+:ENTRY_BITS];

  reg s5_valid_reg;
  reg [LEVEL1-1:0] s5_hit_reg;
  reg [LEVEL1*PRIORITY_BITS-1:0] s5_prio_reg;
  reg [LEVEL1*NH_BITS-1:0] s5_result_reg;
  reg s5_exact_hit_reg;
  reg s5_free_hit_reg;
  reg [ACL_OVF_IDX_BITS-1:0] s5_free_idx_reg;
  reg [ACL_OVF_CNT_BITS-1:0] s5_count_reg;
  reg [ENTRY_BITS-1:0] s5_read_reg;

  always @(posedge clk) begin
    if (!rst_n) s5_valid_reg <= 1'b0;
    else s5_valid_reg <= s4_valid_reg;
  end

  always @(posedge clk) begin
    s5_hit_reg       <= level1_hit;
    s5_prio_reg      <= level1_prio;
    s5_result_reg    <= level1_result;
    s5_exact_hit_reg <= |s4_exact_reg;
    s5_free_hit_reg  <= free_found;
    s5_free_idx_reg  <= free_index;
    s5_count_reg     <= count_reg;
    if (s4_read_reg) s5_read_reg <= read_word;
  end

  // Cycle 5: second reduction level
  wire [LEVEL2-1:0] level2_hit;
  wire [LEVEL2*PRIORITY_BITS-1:0] level2_prio;
  wire [LEVEL2*NH_BITS-1:0] level2_result;

  wtn_prio_level #(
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
      .INPUTS        (LEVEL1),
      .OUTPUTS       (LEVEL2),
      .GROUP         (GROUP),
      .PRIO_BITS     (PRIORITY_BITS),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_level2 (
      .in_hit     (s5_hit_reg),
      .in_prio    (s5_prio_reg),
      .in_payload (s5_result_reg),
      .out_hit    (level2_hit),
      .out_prio   (level2_prio),
      .out_payload(level2_result)
  );

  reg s6_valid_reg;
  reg [LEVEL2-1:0] s6_hit_reg;
  reg [LEVEL2*PRIORITY_BITS-1:0] s6_prio_reg;
  reg [LEVEL2*NH_BITS-1:0] s6_result_reg;
  reg s6_exact_hit_reg;
  reg s6_free_hit_reg;
  reg [ACL_OVF_IDX_BITS-1:0] s6_free_idx_reg;
  reg [ACL_OVF_CNT_BITS-1:0] s6_count_reg;
  reg [ENTRY_BITS-1:0] s6_read_reg;

  always @(posedge clk) begin
    if (!rst_n) s6_valid_reg <= 1'b0;
    else s6_valid_reg <= s5_valid_reg;
  end

  always @(posedge clk) begin
    s6_hit_reg       <= level2_hit;
    s6_prio_reg      <= level2_prio;
    s6_result_reg    <= level2_result;
    s6_exact_hit_reg <= s5_exact_hit_reg;
    s6_free_hit_reg  <= s5_free_hit_reg;
    s6_free_idx_reg  <= s5_free_idx_reg;
    s6_count_reg     <= s5_count_reg;
    s6_read_reg      <= s5_read_reg;
  end

  // Cycle 6: final pick
  wire final_hit;
  wire [PRIORITY_BITS-1:0] final_prio;
  wire [NH_BITS-1:0] final_result;
  wire [LEVEL2-1:0] unused_select;

  wtn_prio_pick #(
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
      .COUNT         (LEVEL2),
      .PRIO_BITS     (PRIORITY_BITS),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_final (
      .in_hit     (s6_hit_reg),
      .in_prio    (s6_prio_reg),
      .in_payload (s6_result_reg),
      .out_hit    (final_hit),
      .out_prio   (final_prio),
      .out_payload(final_result),
      .out_select (unused_select)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      s7_hit       <= 1'b0;
      s7_exact_hit <= 1'b0;
    end else begin
      s7_hit       <= s6_valid_reg && final_hit;
      s7_exact_hit <= s6_valid_reg && s6_exact_hit_reg;
    end
  end

  // The entry word is {valid, family, len, dst, key, prio, result}; the
  // key read back has l4_valid 0
  always @(posedge clk) begin
    s7_prio <= final_prio;
    s7_result <= final_result;
    s7_free_hit <= s6_free_hit_reg;
    s7_free_idx <= s6_free_idx_reg;
    s7_count <= s6_count_reg;
    {s7_rd_valid, s7_rd_family, s7_rd_len, s7_rd_addr, s7_rd_key, s7_rd_prio, s7_rd_result} <= {
      s6_read_reg[ENTRY_BITS-1:PRIORITY_BITS+NH_BITS],
      {ACLK_SPORT_LSB{1'b0}},
      s6_read_reg[PRIORITY_BITS+NH_BITS-1:0]
    };
  end

endmodule
