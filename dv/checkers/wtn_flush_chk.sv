// FLUSH_VRF sweep checker: progress and time per set, check faults
module wtn_flush_chk #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_BANKS*5-1:0] bank_owner,
    input logic                del_start_valid,
    input logic                del_start_ready,
    input logic [         3:0] op_reg,
    input logic [SET_BITS-1:0] sweep_set_reg,
    input logic                del_mq_valid,
    input logic                del_mq_ready,
    input logic [         4:0] mq_op_reg,
    input logic [NUM_BANKS-1:0] mq_mask_reg,
    input logic                del_fault_valid,
    input logic [    WAYS-1:0] del_fault_ways
);

  `include "wtn_defs.vh"

  // Delete-engine transaction bound of the interface specification, built
  // from the scheduler's turn rule as in wtn_sched_chk
  localparam int ECC_TURN = 2 * (NUM_BANKS + 1) * REPAIR_DEPTH;
  localparam int TURN_SUM = 2 * ECC_TURN + 1 + (2 * WALK_DEPTH + 3) + (2 * NUM_BANKS + 1);
  localparam int WAIT_DEL = MAINT_PERIOD * (TURN_SUM - (2 * NUM_BANKS + 1)) + MAINT_PERIOD - 1;
  localparam int TXN_BOUND = WAIT_DEL + 2 * MAINT_PERIOD + 9;
  localparam int SET_TXNS = NUM_BANKS + 1;
  localparam int SET_BOUND = SET_TXNS * TXN_BOUND;

  wire start = del_start_valid && del_start_ready;
  wire issue = del_mq_valid && del_mq_ready;
  wire flushing = (op_reg == OP_FLUSH_VRF);
  wire set_read = issue && (mq_op_reg == MOP_READ_SETS);
  wire set_write = issue && (mq_op_reg == MOP_WRITE_ROW);

  logic [NUM_BANKS-1:0] acl_banks;
  always_comb
    for (int b = 0; b < NUM_BANKS; b++)
      acl_banks[b] = bank_owner[b*BO_BITS+BO_BITS-1] && bank_owner[b*BO_BITS+BO_ACL_BIT];

  logic in_sweep;
  logic [SET_BITS-1:0] set_now;
  logic [NUM_BANKS-1:0] written;
  int reads;
  int writes;
  int cycles;

  // Per-set bookkeeping, opened by the first read of each set
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      in_sweep <= 1'b0;
      reads <= 0;
      writes <= 0;
      written <= '0;
      cycles <= 0;
    end else if (flushing) begin
      if (in_sweep) cycles <= cycles + 1;
      if (set_read && (!in_sweep || sweep_set_reg != set_now)) begin
        in_sweep <= 1'b1;
        set_now <= sweep_set_reg;
        reads <= 1;
        writes <= 0;
        written <= '0;
        cycles <= 0;
      end else if (set_read) begin
        reads <= reads + 1;
      end
      if (set_write) begin
        writes <= writes + 1;
        written <= written | mq_mask_reg;
      end
      if (issue && (mq_op_reg == MOP_OVF_FLUSH)) in_sweep <= 1'b0;
    end
  end

  // At most NUM_BANKS + 1 transactions in one set, each bank written once
  flush_set_reads :
  assert property (@(posedge clk) disable iff (!rst_n) flushing && in_sweep |-> reads <= SET_TXNS);

  flush_bank_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushing && in_sweep && set_write && sweep_set_reg == set_now |-> !(|(written & mq_mask_reg)));

  // Every write is followed by a check read of the same set
  flush_write_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushing && in_sweep && ((set_read && sweep_set_reg != set_now) ||
      (issue && mq_op_reg == MOP_OVF_FLUSH)) |-> reads == writes + 1);

  // ACL banks are neither read nor written by the sweep
  flush_route_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushing && (set_read || set_write) |-> !(|(mq_mask_reg & acl_banks)));

  flush_set_time :
  assert property (@(posedge clk) disable iff (!rst_n) flushing && in_sweep |-> cycles <= SET_BOUND);

  // Check faults come from a flush and name at least one way
  flush_fault_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    del_fault_valid |-> flushing && (|del_fault_ways));

  flush_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) del_fault_valid |=> !del_fault_valid);

  flush_set_reached : cover property (@(posedge clk) disable iff (!rst_n)
    flushing && in_sweep && set_read && reads >= 2);

  flush_fault_seen : cover property (@(posedge clk) disable iff (!rst_n) del_fault_valid);

endmodule
