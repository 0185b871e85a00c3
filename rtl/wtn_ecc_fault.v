// Fault queue and known-poison list
//
// Faulty slots are added one at a time with their kind. The fault queue keeps
// each location once while queued, and an uncorrectable or flush-check slot
// enters the poison list only once the fault queue holds it. Stuck slots are
// listed outside, in wtn_ecc_stuck. Poison entries are looked up for every
// error report and are removed by a write snooped at cycle 3 that re-encodes
// the slot or rewrites the default entry.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ecc_fault #(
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
    parameter FBANK_BITS     = 5
) (
    clk,
    rst_n,
    poison_clear,
    add_valid,
    add_bank,
    add_way,
    add_set,
    add_kind,
    add_lost,
    add_taken,
    fault_pop,
    head_valid,
    head_bank,
    head_way,
    head_set,
    head_kind,
    fault_count,
    fault_full,
    poison_full,
    rpt_sets,
    poison_hit,
    def_vrf,
    def_poison_hit,
    s3_valid,
    s3_search,
    s3_op,
    s3_mask,
    s3_set,
    s3_raw,
    s3_family,
    s3_vrf
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LOC_BITS = FBANK_BITS + WAY_BITS + SET_BITS;
  localparam WAY_LSB = SET_BITS;
  localparam BANK_LSB = SET_BITS + WAY_BITS;
  localparam FAULT_COUNT_BITS = $clog2(FAULT_DEPTH + 1);

  input clk;
  input rst_n;
  input poison_clear;
  input add_valid;
  input [FBANK_BITS-1:0] add_bank;
  input [WAY_BITS-1:0] add_way;
  input [SET_BITS-1:0] add_set;
  input [FAULT_KIND_BITS-1:0] add_kind;
  output add_lost;
  output add_taken;
  input fault_pop;
  output head_valid;
  output [FBANK_BITS-1:0] head_bank;
  output [WAY_BITS-1:0] head_way;
  output [SET_BITS-1:0] head_set;
  output [FAULT_KIND_BITS-1:0] head_kind;
  output [FAULT_COUNT_BITS-1:0] fault_count;
  output fault_full;
  output poison_full;
  input [NUM_BANKS*SET_BITS-1:0] rpt_sets;
  output reg [NUM_BANKS*WAYS-1:0] poison_hit;
  input [VRF_BITS-1:0] def_vrf;
  output reg [1:0] def_poison_hit;
  input s3_valid;
  input s3_search;
  input [MOP_BITS-1:0] s3_op;
  input [NUM_BANKS-1:0] s3_mask;
  input [SET_BITS-1:0] s3_set;
  input [WAYS-1:0] s3_raw;
  input s3_family;
  input [VRF_BITS-1:0] s3_vrf;

  reg [FAULT_DEPTH*LOC_BITS-1:0] fault_reg;
  reg [FAULT_DEPTH*LOC_BITS-1:0] fault_next;
  reg [FAULT_DEPTH*FAULT_KIND_BITS-1:0] kind_reg;
  reg [FAULT_DEPTH*FAULT_KIND_BITS-1:0] kind_next;
  reg [FAULT_COUNT_BITS-1:0] count_reg;
  reg [FAULT_COUNT_BITS-1:0] count_next;
  reg [FAULT_COUNT_BITS-1:0] write_index;
  reg [POISON_DEPTH*LOC_BITS-1:0] poison_reg;
  reg [POISON_DEPTH*LOC_BITS-1:0] poison_next;
  reg [POISON_DEPTH-1:0] poison_valid_reg;
  reg [POISON_DEPTH-1:0] poison_valid_next;
  reg [POISON_DEPTH-1:0] poison_remove;
  reg [POISON_DEPTH-1:0] poison_free_pick;
  reg [SET_BITS-1:0] entry_rpt_set;
  reg entry_mask;
  reg entry_set_match;
  reg fault_dup;
  reg poison_dup;
  wire [LOC_BITS-1:0] add_loc;
  wire fault_push;
  wire fault_taken;
  wire popping;
  wire row_write;
  wire default_write;
  wire [FBANK_BITS-1:0] s3_default_bank;
  wire [SET_BITS-1:0] s3_vrf_set;
  wire [SET_BITS-1:0] def_vrf_set;
  integer entry;
  integer lookup_entry;
  integer remove_entry;
  integer remove_bank;
  integer insert_entry;
  integer hit_entry;
  integer hit_bank;
  integer hit_way;
  integer hit_family;

  assign add_loc         = {add_bank, add_way, add_set};
  assign popping         = fault_pop && head_valid;
  assign head_valid      = (count_reg != {FAULT_COUNT_BITS{1'b0}});
  assign head_bank       = fault_reg[BANK_LSB+:FBANK_BITS];
  assign head_way        = fault_reg[WAY_LSB+:WAY_BITS];
  assign head_set        = fault_reg[0+:SET_BITS];
  assign head_kind       = kind_reg[0+:FAULT_KIND_BITS];
  assign fault_count     = count_reg;
  assign fault_full      = (count_reg == FAULT_DEPTH[FAULT_COUNT_BITS-1:0]);
  assign poison_full     = &poison_valid_reg;
  assign s3_default_bank = NUM_BANKS[FBANK_BITS-1:0] + {{(FBANK_BITS - 1) {1'b0}}, s3_family};

  generate
    if (SET_BITS > VRF_BITS) begin : g_vrf_pad
      assign s3_vrf_set  = {{(SET_BITS - VRF_BITS) {1'b0}}, s3_vrf};
      assign def_vrf_set = {{(SET_BITS - VRF_BITS) {1'b0}}, def_vrf};
    end else begin : g_vrf_same
      assign s3_vrf_set  = s3_vrf;
      assign def_vrf_set = def_vrf;
    end
  endgenerate

  // Fault queue lookup, leaving out a head that leaves in this cycle
  always @* begin
    fault_dup = 1'b0;
    for (lookup_entry = 0; lookup_entry < FAULT_DEPTH; lookup_entry = lookup_entry + 1) begin
      if ((lookup_entry < count_reg) && !(popping && lookup_entry == 0) &&
          (fault_reg[lookup_entry*LOC_BITS+:LOC_BITS] == add_loc)) begin
        fault_dup = 1'b1;
      end
    end
  end

  assign fault_push  = add_valid && !fault_dup && (!fault_full || popping);
  assign add_lost    = add_valid && !fault_dup && fault_full && !popping;
  assign fault_taken = add_valid && (fault_dup || fault_push);
  assign add_taken   = fault_taken;

  // Fault queue shifts towards the head
  always @* begin
    fault_next = fault_reg;
    kind_next  = kind_reg;
    for (entry = 0; entry < FAULT_DEPTH - 1; entry = entry + 1) begin
      if (popping) begin
        fault_next[entry*LOC_BITS+:LOC_BITS] = fault_reg[(entry+1)*LOC_BITS+:LOC_BITS];
        kind_next[entry*FAULT_KIND_BITS+:FAULT_KIND_BITS] =
            kind_reg[(entry+1)*FAULT_KIND_BITS+:FAULT_KIND_BITS];
      end
    end
    write_index = popping ? count_reg - 1'b1 : count_reg;
    for (entry = 0; entry < FAULT_DEPTH; entry = entry + 1) begin
      if (fault_push && entry[FAULT_COUNT_BITS-1:0] == write_index) begin
        fault_next[entry*LOC_BITS+:LOC_BITS] = add_loc;
        kind_next[entry*FAULT_KIND_BITS+:FAULT_KIND_BITS] = add_kind;
      end
    end
    count_next = count_reg;
    if (popping && !fault_push) begin
      count_next = count_reg - 1'b1;
    end else if (fault_push && !popping) begin
      count_next = count_reg + 1'b1;
    end
  end

  // Snooped writes that clear poison
  assign row_write     = s3_valid && !s3_search && (s3_op == MOP_WRITE_ROW);
  assign default_write = s3_valid && !s3_search && (s3_op == MOP_DEF_WRITE);

  always @* begin
    for (remove_entry = 0; remove_entry < POISON_DEPTH; remove_entry = remove_entry + 1) begin
      entry_mask = 1'b0;
      for (remove_bank = 0; remove_bank < NUM_BANKS; remove_bank = remove_bank + 1) begin
        if (poison_reg[remove_entry*LOC_BITS+BANK_LSB+:FBANK_BITS] == remove_bank[FBANK_BITS-1:0]) begin
          entry_mask = s3_mask[remove_bank];
        end
      end
      poison_remove[remove_entry] = 1'b0;
      if (row_write && entry_mask && (poison_reg[remove_entry*LOC_BITS+:SET_BITS] == s3_set) &&
          !s3_raw[poison_reg[remove_entry*LOC_BITS+WAY_LSB+:WAY_BITS]]) begin
        poison_remove[remove_entry] = 1'b1;
      end
      if (default_write && (poison_reg[remove_entry*LOC_BITS+BANK_LSB+:FBANK_BITS] == s3_default_bank) &&
          (poison_reg[remove_entry*LOC_BITS+:SET_BITS] == s3_vrf_set)) begin
        poison_remove[remove_entry] = 1'b1;
      end
    end
  end

  // Poison list insert at the lowest free entry, stuck slots excepted
  always @* begin
    poison_dup = 1'b0;
    for (insert_entry = 0; insert_entry < POISON_DEPTH; insert_entry = insert_entry + 1) begin
      if (poison_valid_reg[insert_entry] && (poison_reg[insert_entry*LOC_BITS+:LOC_BITS] == add_loc)) begin
        poison_dup = 1'b1;
      end
    end
    poison_free_pick = {POISON_DEPTH{1'b0}};
    for (insert_entry = POISON_DEPTH - 1; insert_entry >= 0; insert_entry = insert_entry - 1) begin
      if (!poison_valid_reg[insert_entry]) begin
        poison_free_pick = {POISON_DEPTH{1'b0}};
        poison_free_pick[insert_entry] = 1'b1;
      end
    end
    poison_next = poison_reg;
    poison_valid_next = poison_valid_reg & ~poison_remove;
    for (insert_entry = 0; insert_entry < POISON_DEPTH; insert_entry = insert_entry + 1) begin
      if (fault_taken && add_kind != FAULT_STUCK && !poison_dup &&
          poison_free_pick[insert_entry]) begin
        poison_next[insert_entry*LOC_BITS+:LOC_BITS] = add_loc;
        poison_valid_next[insert_entry] = 1'b1;
      end
    end
  end

  // Report lookup, both default entries of the reported VRF
  always @* begin
    poison_hit = {NUM_BANKS * WAYS{1'b0}};
    def_poison_hit = 2'b00;
    for (hit_entry = 0; hit_entry < POISON_DEPTH; hit_entry = hit_entry + 1) begin
      entry_rpt_set = {SET_BITS{1'b0}};
      for (hit_bank = 0; hit_bank < NUM_BANKS; hit_bank = hit_bank + 1) begin
        if (poison_reg[hit_entry*LOC_BITS+BANK_LSB+:FBANK_BITS] == hit_bank[FBANK_BITS-1:0]) begin
          entry_rpt_set = rpt_sets[hit_bank*SET_BITS+:SET_BITS];
        end
      end
      entry_set_match = poison_valid_reg[hit_entry] &&
                        (poison_reg[hit_entry*LOC_BITS+:SET_BITS] == entry_rpt_set);
      for (hit_bank = 0; hit_bank < NUM_BANKS; hit_bank = hit_bank + 1) begin
        for (hit_way = 0; hit_way < WAYS; hit_way = hit_way + 1) begin
          if (entry_set_match &&
              (poison_reg[hit_entry*LOC_BITS+BANK_LSB+:FBANK_BITS] == hit_bank[FBANK_BITS-1:0]) &&
              (poison_reg[hit_entry*LOC_BITS+WAY_LSB+:WAY_BITS] == hit_way[WAY_BITS-1:0])) begin
            poison_hit[hit_bank*WAYS+hit_way] = 1'b1;
          end
        end
      end
      for (hit_family = 0; hit_family < 2; hit_family = hit_family + 1) begin
        if (poison_valid_reg[hit_entry] &&
            (poison_reg[hit_entry*LOC_BITS+BANK_LSB+:FBANK_BITS] ==
             NUM_BANKS[FBANK_BITS-1:0] + hit_family[FBANK_BITS-1:0]) &&
            (poison_reg[hit_entry*LOC_BITS+:SET_BITS] == def_vrf_set)) begin
          def_poison_hit[hit_family] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {FAULT_COUNT_BITS{1'b0}};
      poison_valid_reg <= {POISON_DEPTH{1'b0}};
    end else begin
      count_reg <= count_next;
      poison_valid_reg <= poison_clear ? {POISON_DEPTH{1'b0}} : poison_valid_next;
    end
  end

  always @(posedge clk) begin
    fault_reg  <= fault_next;
    kind_reg   <= kind_next;
    poison_reg <= poison_next;
  end

endmodule
