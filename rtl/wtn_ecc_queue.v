// Repair queue of one bank or of the default table, holding each row once
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ecc_queue #(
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
    parameter KEY_BITS       = 12,
    parameter PUSHES         = 1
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
  localparam LEVEL_BITS = $clog2(REPAIR_DEPTH + PUSHES + 1);

  input clk;
  input rst_n;
  input flush;
  input [PUSHES-1:0] push_valid;
  input [PUSHES*KEY_BITS-1:0] push_key;
  output reg [PUSHES-1:0] push_dup;
  output reg [PUSHES-1:0] push_drop;
  input pop;
  output head_valid;
  output [KEY_BITS-1:0] head_key;

  reg [REPAIR_DEPTH*KEY_BITS-1:0] entries_reg;
  reg [REPAIR_DEPTH*KEY_BITS-1:0] entries_next;
  reg [COUNT_BITS-1:0] count_reg;
  reg [COUNT_BITS-1:0] count_next;
  reg [LEVEL_BITS-1:0] level;
  reg [PUSHES-1:0] push;
  reg [PUSHES*LEVEL_BITS-1:0] write_index;
  integer index;
  integer dup_index;
  integer port;
  integer earlier;

  assign head_valid = (count_reg != {COUNT_BITS{1'b0}});
  assign head_key   = entries_reg[KEY_BITS-1:0];

  // Duplicate check against the queued rows and earlier pushes
  always @* begin
    for (port = 0; port < PUSHES; port = port + 1) begin
      push_dup[port] = 1'b0;
      for (dup_index = 0; dup_index < REPAIR_DEPTH; dup_index = dup_index + 1) begin
        if ((dup_index < count_reg) &&
            (entries_reg[dup_index*KEY_BITS+:KEY_BITS] == push_key[port*KEY_BITS+:KEY_BITS])) begin
          push_dup[port] = 1'b1;
        end
      end
      for (earlier = 0; earlier < port; earlier = earlier + 1) begin
        if (push_valid[earlier] &&
            (push_key[earlier*KEY_BITS+:KEY_BITS] == push_key[port*KEY_BITS+:KEY_BITS])) begin
          push_dup[port] = 1'b1;
        end
      end
    end
  end

  // Pushes fill in port order. A pop in the same cycle makes room.
  always @* begin
    level = {{(LEVEL_BITS - COUNT_BITS) {1'b0}}, count_reg} - {{(LEVEL_BITS - 1) {1'b0}}, pop};
    for (port = 0; port < PUSHES; port = port + 1) begin
      write_index[port*LEVEL_BITS+:LEVEL_BITS] = level;
      push[port] = push_valid[port] && !push_dup[port] && (level < REPAIR_DEPTH[LEVEL_BITS-1:0]);
      push_drop[port] = push_valid[port] && !push_dup[port] && !push[port];
      level = level + {{(LEVEL_BITS - 1) {1'b0}}, push[port]};
    end
  end

  // Shift towards the head on a pop, append at the tail
  always @* begin
    entries_next = entries_reg;
    for (index = 0; index < REPAIR_DEPTH - 1; index = index + 1) begin
      if (pop) begin
        entries_next[index*KEY_BITS+:KEY_BITS] = entries_reg[(index+1)*KEY_BITS+:KEY_BITS];
      end
    end
    for (port = 0; port < PUSHES; port = port + 1) begin
      for (index = 0; index < REPAIR_DEPTH; index = index + 1) begin
        if (push[port] && index[LEVEL_BITS-1:0] == write_index[port*LEVEL_BITS+:LEVEL_BITS]) begin
          entries_next[index*KEY_BITS+:KEY_BITS] = push_key[port*KEY_BITS+:KEY_BITS];
        end
      end
    end
    count_next = level[COUNT_BITS-1:0];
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
