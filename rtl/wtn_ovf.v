// Overflow store
//
// OVF_DEPTH entries in flops, compared in cycle 3 against the slot's key and
// written at the end of cycle 3. An update rewrites or empties every entry
// that matches its key exactly, so a route held twice changes in one slot.
// Cycles 4 to 6 reduce the match vector to the longest match (lowest entry on
// a tie) four entries at a time, OR the exact-match flags and find the first
// free entry. A slot's lengths and next hops are taken from the entries in its
// cycle 4, which still hold its cycle-3 state because the earliest later write
// lands at the end of that cycle.
module wtn_ovf #(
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
    s3_vrf,
    s3_len,
    s3_addr,
    s3_nh,
    s3_evalid,
    s3_idx,
    s7_hit,
    s7_len,
    s7_nh,
    s7_exact_hit,
    s7_free_hit,
    s7_free_idx,
    s7_count,
    s7_rd_valid,
    s7_rd_family,
    s7_rd_vrf,
    s7_rd_len,
    s7_rd_addr,
    s7_rd_nh,
    count
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP = 4;
  localparam LEVEL1 = (OVF_DEPTH + GROUP - 1) / GROUP;
  localparam LEVEL2 = (LEVEL1 + GROUP - 1) / GROUP;
  localparam [OVF_CNT_BITS-1:0] ONE = 1;

  input clk;
  input rst_n;
  input s3_valid;
  input s3_search;
  input [MOP_BITS-1:0] s3_op;
  input s3_family;
  input [VRF_BITS-1:0] s3_vrf;
  input [LEN_BITS-1:0] s3_len;
  input [ADDR_BITS-1:0] s3_addr;
  input [NH_BITS-1:0] s3_nh;
  input s3_evalid;
  input [OVF_IDX_BITS-1:0] s3_idx;
  output reg s7_hit;
  output reg [LEN_BITS-1:0] s7_len;
  output reg [NH_BITS-1:0] s7_nh;
  output reg s7_exact_hit;
  output reg s7_free_hit;
  output reg [OVF_IDX_BITS-1:0] s7_free_idx;
  output reg [OVF_CNT_BITS-1:0] s7_count;
  output reg s7_rd_valid;
  output reg s7_rd_family;
  output reg [VRF_BITS-1:0] s7_rd_vrf;
  output reg [LEN_BITS-1:0] s7_rd_len;
  output reg [ADDR_BITS-1:0] s7_rd_addr;
  output reg [NH_BITS-1:0] s7_rd_nh;
  output [OVF_CNT_BITS-1:0] count;

  // Cycle 3 decode
  wire maintenance = s3_valid && !s3_search;
  wire search_en = s3_valid && s3_search;
  wire key_en = maintenance && (s3_op == MOP_READ_KEY);
  wire write_en = maintenance && (s3_op == MOP_OVF_WRITE);
  wire update_en = maintenance && (s3_op == MOP_OVF_UPDATE);
  wire clear_en = maintenance && (s3_op == MOP_OVF_CLEAR);
  wire flush_en = maintenance && (s3_op == MOP_OVF_FLUSH);

  // Stored prefixes are kept zero beyond their length
  reg [ADDR_BITS-1:0] write_prefix;
  integer position;

  always @(*) begin
    for (position = 0; position < ADDR_BITS; position = position + 1) begin
      write_prefix[ADDR_BITS-1-position] = s3_addr[ADDR_BITS-1-position] &&
          ({24'd0, s3_len} > position);
    end
  end

  // Entries
  wire [OVF_DEPTH-1:0] entry_match;
  wire [OVF_DEPTH-1:0] entry_exact;
  wire [OVF_DEPTH-1:0] entry_update;
  wire [OVF_DEPTH-1:0] entry_remove;
  wire [OVF_DEPTH-1:0] entry_valid;
  wire [OVF_DEPTH-1:0] entry_family;
  wire [OVF_DEPTH*VRF_BITS-1:0] entry_vrf;
  wire [OVF_DEPTH*LEN_BITS-1:0] entry_len;
  wire [OVF_DEPTH*ADDR_BITS-1:0] entry_prefix;
  wire [OVF_DEPTH*NH_BITS-1:0] entry_nh;

  genvar entry;
  generate
    for (entry = 0; entry < OVF_DEPTH; entry = entry + 1) begin : g_entry
      localparam [OVF_IDX_BITS-1:0] INDEX = entry;
      wire vrf_match;

      // Only valid entries match, so the count can drop by those removed
      assign entry_update[entry] = update_en && s3_evalid && entry_exact[entry];
      assign entry_remove[entry] = (update_en && !s3_evalid && entry_exact[entry]) ||
          (flush_en && vrf_match);

      wtn_ovf_entry #(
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
          .write       (write_en && (s3_idx == INDEX)),
          .update      (entry_update[entry]),
          .clear       (clear_en || entry_remove[entry]),
          .write_valid (s3_evalid),
          .write_family(s3_family),
          .write_vrf   (s3_vrf),
          .write_len   (s3_len),
          .write_prefix(write_prefix),
          .write_nh    (s3_nh),
          .key_family  (s3_family),
          .key_vrf     (s3_vrf),
          .key_len     (s3_len),
          .key_addr    (s3_addr),
          .match       (entry_match[entry]),
          .exact       (entry_exact[entry]),
          .vrf_match   (vrf_match),
          .entry_valid (entry_valid[entry]),
          .entry_family(entry_family[entry]),
          .entry_vrf   (entry_vrf[entry*VRF_BITS+:VRF_BITS]),
          .entry_len   (entry_len[entry*LEN_BITS+:LEN_BITS]),
          .entry_prefix(entry_prefix[entry*ADDR_BITS+:ADDR_BITS]),
          .entry_nh    (entry_nh[entry*NH_BITS+:NH_BITS])
      );
    end
  endgenerate

  // Entry read select, one-hot
  wire read_en = maintenance && (s3_op == MOP_OVF_READ);
  reg [OVF_DEPTH-1:0] read_select;
  integer read_entry;

  always @(*) begin
    for (read_entry = 0; read_entry < OVF_DEPTH; read_entry = read_entry + 1) begin
      read_select[read_entry] = read_en && (s3_idx == read_entry[OVF_IDX_BITS-1:0]);
    end
  end

  // Cycle 4 inputs
  reg s4_valid_reg;
  reg [OVF_DEPTH-1:0] s4_read_select_reg;
  reg [OVF_DEPTH-1:0] s4_match_reg;
  reg [OVF_DEPTH-1:0] s4_exact_reg;
  reg [OVF_DEPTH-1:0] s4_remove_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg  <= 1'b0;
      s4_remove_reg <= {OVF_DEPTH{1'b0}};
    end else begin
      s4_valid_reg  <= s3_valid;
      s4_remove_reg <= entry_remove;
    end
  end

  always @(posedge clk) begin
    s4_read_select_reg <= read_select;
    s4_match_reg <= search_en ? entry_match : {OVF_DEPTH{1'b0}};
    s4_exact_reg <= key_en ? entry_exact : {OVF_DEPTH{1'b0}};
  end

  // Live count
  //
  // Updates and flushes lower the count one cycle late by the entries they
  // emptied, which is still before the next slot samples it in cycle 4.
  reg [OVF_CNT_BITS-1:0] count_reg;
  wire [OVF_CNT_BITS-1:0] removed;
  wire old_valid = entry_valid[s3_idx];
  wire count_up = write_en && s3_evalid && !old_valid;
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
      .WIDTH         (OVF_DEPTH),
      .COUNT_BITS    (OVF_CNT_BITS)
  ) u_removed (
      .bits (s4_remove_reg),
      .count(removed)
  );

  always @(posedge clk) begin
    if (!rst_n || clear_en) count_reg <= {OVF_CNT_BITS{1'b0}};
    else if (count_up) count_reg <= count_reg - removed + ONE;
    else if (count_down) count_reg <= count_reg - removed - ONE;
    else count_reg <= count_reg - removed;
  end

  assign count = count_reg;

  // Cycle 4: first reduction level, exact flag, free search, entry read
  wire [LEVEL1-1:0] level1_hit;
  wire [LEVEL1*LEN_BITS-1:0] level1_len;
  wire [LEVEL1*NH_BITS-1:0] level1_nh;
  wire exact_found = |s4_exact_reg;
  wire free_found;
  wire [OVF_IDX_BITS-1:0] free_index;

  wtn_ovf_level #(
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
      .INPUTS        (OVF_DEPTH),
      .OUTPUTS       (LEVEL1),
      .GROUP         (GROUP)
  ) u_level1 (
      .in_hit (s4_match_reg),
      .in_len (entry_len),
      .in_nh  (entry_nh),
      .out_hit(level1_hit),
      .out_len(level1_len),
      .out_nh (level1_nh)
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
      .WIDTH         (OVF_DEPTH),
      .INDEX_BITS    (OVF_IDX_BITS)
  ) u_free (
      .bits (~entry_valid),
      .found(free_found),
      .index(free_index)
  );

  // Entry read, AND-OR over the one-hot select
  reg read_valid;
  reg read_family;
  reg [VRF_BITS-1:0] read_vrf;
  reg [LEN_BITS-1:0] read_len;
  reg [ADDR_BITS-1:0] read_addr;
  reg [NH_BITS-1:0] read_nh;
  integer read_index;

  always @(*) begin
    read_valid  = 1'b0;
    read_family = 1'b0;
    read_vrf    = {VRF_BITS{1'b0}};
    read_len    = {LEN_BITS{1'b0}};
    read_addr   = {ADDR_BITS{1'b0}};
    read_nh     = {NH_BITS{1'b0}};
    for (read_index = 0; read_index < OVF_DEPTH; read_index = read_index + 1) begin
      read_valid = read_valid | (s4_read_select_reg[read_index] & entry_valid[read_index]);
      read_family = read_family | (s4_read_select_reg[read_index] & entry_family[read_index]);
      read_vrf = read_vrf |
          ({VRF_BITS{s4_read_select_reg[read_index]}} & entry_vrf[read_index*VRF_BITS+:VRF_BITS]);
      read_len = read_len |
          ({LEN_BITS{s4_read_select_reg[read_index]}} & entry_len[read_index*LEN_BITS+:LEN_BITS]);
      read_addr = read_addr | ({ADDR_BITS{s4_read_select_reg[read_index]}} &
          entry_prefix[read_index*ADDR_BITS+:ADDR_BITS]);
      read_nh = read_nh |
          ({NH_BITS{s4_read_select_reg[read_index]}} & entry_nh[read_index*NH_BITS+:NH_BITS]);
    end
  end

  reg s5_valid_reg;
  reg [LEVEL1-1:0] s5_hit_reg;
  reg [LEVEL1*LEN_BITS-1:0] s5_len_reg;
  reg [LEVEL1*NH_BITS-1:0] s5_nh_reg;
  reg s5_exact_hit_reg;
  reg s5_free_hit_reg;
  reg [OVF_IDX_BITS-1:0] s5_free_idx_reg;
  reg [OVF_CNT_BITS-1:0] s5_count_reg;
  reg s5_rd_valid_reg;
  reg s5_rd_family_reg;
  reg [VRF_BITS-1:0] s5_rd_vrf_reg;
  reg [LEN_BITS-1:0] s5_rd_len_reg;
  reg [ADDR_BITS-1:0] s5_rd_addr_reg;
  reg [NH_BITS-1:0] s5_rd_nh_reg;

  always @(posedge clk) begin
    if (!rst_n) s5_valid_reg <= 1'b0;
    else s5_valid_reg <= s4_valid_reg;
  end

  always @(posedge clk) begin
    s5_hit_reg       <= level1_hit;
    s5_len_reg       <= level1_len;
    s5_nh_reg        <= level1_nh;
    s5_exact_hit_reg <= exact_found;
    s5_free_hit_reg  <= free_found;
    s5_free_idx_reg  <= free_index;
    s5_count_reg     <= count_reg;
    if (|s4_read_select_reg) begin
      s5_rd_valid_reg  <= read_valid;
      s5_rd_family_reg <= read_family;
      s5_rd_vrf_reg    <= read_vrf;
      s5_rd_len_reg    <= read_len;
      s5_rd_addr_reg   <= read_addr;
      s5_rd_nh_reg     <= read_nh;
    end
  end

  // Cycle 5: second reduction level
  wire [LEVEL2-1:0] level2_hit;
  wire [LEVEL2*LEN_BITS-1:0] level2_len;
  wire [LEVEL2*NH_BITS-1:0] level2_nh;

  wtn_ovf_level #(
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
      .GROUP         (GROUP)
  ) u_level2 (
      .in_hit (s5_hit_reg),
      .in_len (s5_len_reg),
      .in_nh  (s5_nh_reg),
      .out_hit(level2_hit),
      .out_len(level2_len),
      .out_nh (level2_nh)
  );

  reg s6_valid_reg;
  reg [LEVEL2-1:0] s6_hit_reg;
  reg [LEVEL2*LEN_BITS-1:0] s6_len_reg;
  reg [LEVEL2*NH_BITS-1:0] s6_nh_reg;
  reg s6_exact_hit_reg;
  reg s6_free_hit_reg;
  reg [OVF_IDX_BITS-1:0] s6_free_idx_reg;
  reg [OVF_CNT_BITS-1:0] s6_count_reg;
  reg s6_rd_valid_reg;
  reg s6_rd_family_reg;
  reg [VRF_BITS-1:0] s6_rd_vrf_reg;
  reg [LEN_BITS-1:0] s6_rd_len_reg;
  reg [ADDR_BITS-1:0] s6_rd_addr_reg;
  reg [NH_BITS-1:0] s6_rd_nh_reg;

  always @(posedge clk) begin
    if (!rst_n) s6_valid_reg <= 1'b0;
    else s6_valid_reg <= s5_valid_reg;
  end

  always @(posedge clk) begin
    s6_hit_reg       <= level2_hit;
    s6_len_reg       <= level2_len;
    s6_nh_reg        <= level2_nh;
    s6_exact_hit_reg <= s5_exact_hit_reg;
    s6_free_hit_reg  <= s5_free_hit_reg;
    s6_free_idx_reg  <= s5_free_idx_reg;
    s6_count_reg     <= s5_count_reg;
    s6_rd_valid_reg  <= s5_rd_valid_reg;
    s6_rd_family_reg <= s5_rd_family_reg;
    s6_rd_vrf_reg    <= s5_rd_vrf_reg;
    s6_rd_len_reg    <= s5_rd_len_reg;
    s6_rd_addr_reg   <= s5_rd_addr_reg;
    s6_rd_nh_reg     <= s5_rd_nh_reg;
  end

  // Cycle 6: final pick
  wire final_hit;
  wire [LEN_BITS-1:0] final_len;
  wire [NH_BITS-1:0] final_nh;
  wire [LEVEL2-1:0] unused_select;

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
      .COUNT         (LEVEL2),
      .PAYLOAD_BITS  (NH_BITS)
  ) u_final (
      .in_hit     (s6_hit_reg),
      .in_len     (s6_len_reg),
      .in_payload (s6_nh_reg),
      .out_hit    (final_hit),
      .out_len    (final_len),
      .out_payload(final_nh),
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

  always @(posedge clk) begin
    s7_len       <= final_len;
    s7_nh        <= final_nh;
    s7_free_hit  <= s6_free_hit_reg;
    s7_free_idx  <= s6_free_idx_reg;
    s7_count     <= s6_count_reg;
    s7_rd_valid  <= s6_rd_valid_reg;
    s7_rd_family <= s6_rd_family_reg;
    s7_rd_vrf    <= s6_rd_vrf_reg;
    s7_rd_len    <= s6_rd_len_reg;
    s7_rd_addr   <= s6_rd_addr_reg;
    s7_rd_nh     <= s6_rd_nh_reg;
  end

endmodule
