// Operation sequencer of the update engines
//
// An engine plans one maintenance operation at a time while the sequencer is
// in its step state and plan_ready is high. The sequencer offers the operation,
// waits for its response when it is a read, and returns to the step state. The
// done pulse is held back until four cycles after the last issue, so every
// write of the command has passed cycle 3 when the completion goes out.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_eng_seq #(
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
    parameter AGENT          = 2
) (
    clk,
    rst_n,
    start_valid,
    start_ready,
    plan_ready,
    plan_valid,
    op,
    op_read,
    op_final,
    mq_valid,
    mq_ready,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    start,
    decode,
    step,
    issue,
    response,
    done_valid
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DONE_GAP = 4;
  localparam GAP_BITS = 3;
  localparam [AGENT_BITS-1:0] AGENT_ID = AGENT[AGENT_BITS-1:0];

  // Sequencer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECODE = 3'd1;
  localparam [2:0] ST_STEP = 3'd2;
  localparam [2:0] ST_ISSUE = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  input clk;
  input rst_n;
  input start_valid;
  output start_ready;
  input plan_ready;
  input plan_valid;
  input [MOP_BITS-1:0] op;
  input op_read;
  input op_final;
  output mq_valid;
  input mq_ready;
  input mrsp_valid;
  input [AGENT_BITS-1:0] mrsp_agent;
  input [MOP_BITS-1:0] mrsp_op;
  output start;
  output decode;
  output step;
  output issue;
  output response;
  output reg done_valid;

  reg [2:0] state_reg;
  reg mq_valid_reg;
  reg [GAP_BITS-1:0] gap_reg;

  assign start_ready = (state_reg == ST_IDLE);
  assign start = start_ready && start_valid;
  assign decode = (state_reg == ST_DECODE);
  assign step = (state_reg == ST_STEP) && plan_ready;
  assign issue = mq_valid_reg && mq_ready;
  assign response = (state_reg == ST_WAIT) && mrsp_valid && (mrsp_agent == AGENT_ID) &&
      (mrsp_op == op);
  assign mq_valid = mq_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      mq_valid_reg <= 1'b0;
      done_valid <= 1'b0;
      gap_reg <= {GAP_BITS{1'b0}};
    end else begin
      done_valid <= 1'b0;

      // Cycles since the last issue
      if (issue) begin
        gap_reg <= 1;
      end else if (gap_reg < DONE_GAP) begin
        gap_reg <= gap_reg + 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (start_valid) begin
            state_reg <= ST_DECODE;
          end
        end

        ST_DECODE: begin
          state_reg <= ST_STEP;
        end

        ST_STEP: begin
          if (plan_ready) begin
            if (plan_valid) begin
              mq_valid_reg <= 1'b1;
              state_reg <= ST_ISSUE;
            end else begin
              state_reg <= ST_DONE;
            end
          end
        end

        ST_ISSUE: begin
          if (issue) begin
            mq_valid_reg <= 1'b0;
            if (op_read) begin
              state_reg <= ST_WAIT;
            end else if (op_final) begin
              state_reg <= ST_DONE;
            end else begin
              state_reg <= ST_STEP;
            end
          end
        end

        ST_WAIT: begin
          if (response) begin
            state_reg <= ST_STEP;
          end
        end

        ST_DONE: begin
          if (gap_reg >= DONE_GAP) begin
            done_valid <= 1'b1;
            state_reg  <= ST_IDLE;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
