// Update engine checker: request handshake, command framing, transactions
module wtn_engine_chk #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4
) (
    clk,
    rst_n,
    start_valid,
    start_ready,
    done_valid,
    mq_valid,
    mq_ready,
    mq_last,
    mq_data
);

  `include "wtn_defs.vh"

  localparam DONE_GAP = 4;

  input logic clk;
  input logic rst_n;
  input logic start_valid;
  input logic start_ready;
  input logic done_valid;
  input logic mq_valid;
  input logic mq_ready;
  input logic mq_last;
  input logic [MQ_BITS-1:0] mq_data;

  logic busy;
  logic in_transaction;
  logic [2:0] since_issue;

  wire start = start_valid && start_ready;
  wire issue = mq_valid && mq_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      in_transaction <= 1'b0;
      since_issue <= 3'd7;
    end else begin
      if (start) busy <= 1'b1;
      else if (done_valid) busy <= 1'b0;
      if (issue) in_transaction <= !mq_last;
      if (issue) since_issue <= 3'd1;
      else if (since_issue != 3'd7) since_issue <= since_issue + 3'd1;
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

endmodule
