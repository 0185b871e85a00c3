// Scheduler checker: grant, budget and reset rules
module wtn_sched_chk #(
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
    input logic       clk,
    input logic       rst_n,
    input logic       init_done,
    input logic       sweeping,
    input logic       credit_ok,
    input logic       s_search_valid,
    input logic       s_search_ready,
    input logic [3:0] mq_valid,
    input logic [3:0] mq_last,
    input logic [3:0] mq_ready,
    input logic       issue_search,
    input logic       issue_maint,
    input logic [1:0] issue_agent
);

  `include "wtn_defs.vh"

  logic search_waiting;
  logic [7:0] since_maint;
  logic locked;
  logic [AGENT_BITS-1:0] locked_agent;

  assign search_waiting = s_search_valid && init_done && !sweeping && credit_ok;

  // Model of the grant and of the gap between maintenance slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_maint  <= 8'hff;
      locked       <= 1'b0;
      locked_agent <= '0;
    end else begin
      if (issue_maint) begin
        since_maint  <= 8'd0;
        locked       <= !mq_last[issue_agent];
        locked_agent <= issue_agent;
      end else if (since_maint != 8'hff) begin
        since_maint <= since_maint + 8'd1;
      end
    end
  end

  // One slot per cycle, one grant at a time
  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_search && issue_maint));

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mq_ready));

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mq_ready & ~mq_valid) == 4'b0);

  a_ready_is_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (|mq_ready) == issue_maint);

  a_agent_matches :
  assert property (@(posedge clk) disable iff (!rst_n) issue_maint |-> mq_ready[issue_agent]);

  // The grant is held until an operation marked last
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n) issue_maint && locked |-> issue_agent == locked_agent);

  a_highest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_maint && !locked |-> (mq_valid & ((4'b1 << issue_agent) - 4'b1)) == 4'b0);

  // At most one maintenance slot in 16 while a search waits
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) issue_maint && search_waiting |-> since_maint >= 8'd15);

  // A waiting search loses its cycle only to maintenance
  a_search_refused_for_maint :
  assert property (@(posedge clk) disable iff (!rst_n) search_waiting && !s_search_ready |-> issue_maint);

  // Idle cycles go to maintenance
  a_idle_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      !search_waiting && (locked ? mq_valid[locked_agent] : |mq_valid) |-> issue_maint);

  // Nothing is accepted in reset, before init or while sweeping
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_search_ready && mq_ready == 4'b0);

  a_search_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_search_ready |-> init_done && !sweeping && credit_ok);

  c_forced_maint :
  cover property (@(posedge clk) disable iff (!rst_n) issue_maint && search_waiting);

endmodule
