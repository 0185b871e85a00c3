// Repair queue of one bank or of the default table, holding each row once
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ecc_queue #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter KEY_BITS     = 12
) (
    clk,
    rst_n,
    flush,
    push_valid,
    push_key,
    push_dup,
    push_drop,
    pop,
    head_valid,
    head_key
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNT_BITS = $clog2(REPAIR_DEPTH + 1);

  input clk;
  input rst_n;
  input flush;
  input push_valid;
  input [KEY_BITS-1:0] push_key;
  output reg push_dup;
  output push_drop;
  input pop;
  output head_valid;
  output [KEY_BITS-1:0] head_key;

  reg [REPAIR_DEPTH*KEY_BITS-1:0] entries_reg;
  reg [REPAIR_DEPTH*KEY_BITS-1:0] entries_next;
  reg [COUNT_BITS-1:0] count_reg;
  reg [COUNT_BITS-1:0] count_next;
  reg [COUNT_BITS-1:0] write_index;
  wire full;
  wire push;
  integer index;
  integer dup_index;

  assign full       = (count_reg == REPAIR_DEPTH[COUNT_BITS-1:0]);
  assign head_valid = (count_reg != {COUNT_BITS{1'b0}});
  assign head_key   = entries_reg[KEY_BITS-1:0];

  // Duplicate check against the queued rows
  always @* begin
    push_dup = 1'b0;
    for (dup_index = 0; dup_index < REPAIR_DEPTH; dup_index = dup_index + 1) begin
      if ((dup_index < count_reg) && (entries_reg[dup_index*KEY_BITS+:KEY_BITS] == push_key)) begin
        push_dup = 1'b1;
      end
    end
  end

  // A pop in the same cycle makes room for the push
  assign push      = push_valid && !push_dup && (!full || pop);
  assign push_drop = push_valid && !push_dup && full && !pop;

  // Shift towards the head on a pop, append at the tail
  always @* begin
    entries_next = entries_reg;
    for (index = 0; index < REPAIR_DEPTH - 1; index = index + 1) begin
      if (pop) begin
        entries_next[index*KEY_BITS+:KEY_BITS] = entries_reg[(index+1)*KEY_BITS+:KEY_BITS];
      end
    end
    write_index = pop ? count_reg - 1'b1 : count_reg;
    for (index = 0; index < REPAIR_DEPTH; index = index + 1) begin
      if (push && index[COUNT_BITS-1:0] == write_index) begin
        entries_next[index*KEY_BITS+:KEY_BITS] = push_key;
      end
    end
    count_next = count_reg;
    if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end else if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      count_reg <= {COUNT_BITS{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    entries_reg <= entries_next;
  end

endmodule
