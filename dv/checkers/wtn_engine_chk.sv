// Update engine checker: request handshake, command framing, transactions, walks
module wtn_engine_chk #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter AGENT        = 2,
    parameter WALKS        = 0
) (
    clk,
    rst_n,
    start_valid,
    start_ready,
    done_valid,
    mq_valid,
    mq_ready,
    mq_last,
    mq_data,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    walk_depth
);

  `include "wtn_defs.vh"

  localparam DONE_GAP = 4;
  localparam DEPTH_BITS = $clog2(WALK_DEPTH + 2);
  localparam COUNT_BITS = 5;
  localparam COPY_SLOTS = 2 * WALK_DEPTH + 3;

  input logic clk;
  input logic rst_n;
  input logic start_valid;
  input logic start_ready;
  input logic done_valid;
  input logic mq_valid;
  input logic mq_ready;
  input logic mq_last;
  input logic [MQ_BITS-1:0] mq_data;
  input logic mrsp_valid;
  input logic [AGENT_BITS-1:0] mrsp_agent;
  input logic [MOP_BITS-1:0] mrsp_op;
  input logic [DEPTH_BITS-1:0] walk_depth;

  logic busy;
  logic in_transaction;
  logic [2:0] since_issue;
  logic read_out;
  logic [MOP_BITS-1:0] read_op;
  logic [MOP_BITS-1:0] last_op;
  logic [COUNT_BITS-1:0] moves;
  logic [COUNT_BITS-1:0] walk_writes;
  logic [COUNT_BITS-1:0] ops;

  wire start = start_valid && start_ready;
  wire issue = mq_valid && mq_ready;
  wire [MOP_BITS-1:0] op = mq_data[MQ_OP_LSB+:MOP_BITS];
  wire is_read = (op == MOP_READ_KEY) || (op == MOP_READ_MOVE) || (op == MOP_READ_SETS) ||
      (op == MOP_DEF_READ) || (op == MOP_OVF_READ);
  wire own_response = mrsp_valid && (mrsp_agent == AGENT[AGENT_BITS-1:0]) && (mrsp_op == read_op);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      in_transaction <= 1'b0;
      since_issue <= 3'd7;
      read_out <= 1'b0;
      moves <= '0;
      walk_writes <= '0;
      ops <= '0;
    end else begin
      if (start) busy <= 1'b1;
      else if (done_valid) busy <= 1'b0;
      if (issue) in_transaction <= !mq_last;
      if (issue) since_issue <= 3'd1;
      else if (since_issue != 3'd7) since_issue <= since_issue + 3'd1;

      // Reads in flight
      if (issue && is_read) begin
        read_out <= 1'b1;
        read_op  <= op;
      end else if (own_response) begin
        read_out <= 1'b0;
      end

      // Walk shape within one transaction
      if (issue) begin
        last_op <= op;
        if (mq_last) begin
          moves <= '0;
          walk_writes <= '0;
          ops <= '0;
        end else begin
          ops <= ops + 1'b1;
          if (op == MOP_READ_MOVE) moves <= moves + 1'b1;
          if (op == MOP_WRITE_ROW && moves != '0) walk_writes <= walk_writes + 1'b1;
        end
      end
    end
  end

  // Request handshake
  a_mq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_valid && !mq_ready |=> mq_valid && $stable(
      mq_data
  ) && $stable(
      mq_last
  ));

  a_mq_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) mq_valid |-> busy);

  // Command framing
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> busy);

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> since_issue >= DONE_GAP);

  // Transactions never span two commands
  a_done_closed :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !in_transaction && !mq_valid);

  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !in_transaction);

  // One read at a time, and no write while its answer is due
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue && is_read |-> !read_out);

  a_write_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) issue && op == MOP_WRITE_ROW |-> !read_out);

  // Walk: all move reads first, at most WALK_DEPTH of them, then either one
  // write more than the moves with mq_last on the last, or no write at all
  a_move_before_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && op == MOP_READ_MOVE |-> walk_writes == '0 && in_transaction);

  a_move_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) issue && op == MOP_READ_MOVE |-> !mq_last);

  a_move_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && op == MOP_READ_MOVE |-> moves < WALK_DEPTH);

  a_walk_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && op == MOP_WRITE_ROW && moves != '0 |-> mq_last == (walk_writes == moves));

  a_walk_failed_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && mq_last && moves != '0 && op != MOP_WRITE_ROW |-> walk_writes == '0);

  // The pending register is raised only right after copy 0's key read
  a_pending_after_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && op == MOP_PENDING && mq_data[MQ_EVALID_LSB] |->
      in_transaction && last_op == MOP_READ_KEY && ops == 5'd1);

  generate
    if (WALKS != 0) begin : g_walk
      a_copy_slots :
      assert property (@(posedge clk) disable iff (!rst_n) issue |-> ops < COPY_SLOTS);

      a_buffer_depth :
      assert property (@(posedge clk) disable iff (!rst_n) walk_depth <= WALK_DEPTH + 1);
    end
  endgenerate

endmodule
