// wtn_ecc checkers: request handshake, repair response, queues and lists
module wtn_ecc_chk #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter MQ_WIDTH     = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ecc_mq_valid,
    input logic                ecc_mq_ready,
    input logic                ecc_mq_last,
    input logic [MQ_WIDTH-1:0] ecc_mq_data,
    input logic                mrsp_valid,
    input logic [         1:0] mrsp_agent,
    input logic [         2:0] state_reg,
    input logic [         2:0] wait_reg,
    input logic                init_done,
    input logic [         4:0] fault_count
);

  `include "wtn_defs.vh"

  localparam logic [2:0] WAIT_STATE = 3'd3;

  // Request handshake
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_mq_valid && !ecc_mq_ready |=> ecc_mq_valid && $stable(
      ecc_mq_data
  ) && $stable(
      ecc_mq_last
  ));

  no_request_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ecc_mq_valid);

  // The repair read is answered exactly when we take the response
  response_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_reg == WAIT_STATE && wait_reg == 3'd0 |-> mrsp_valid && mrsp_agent == AGENT_ECC);

  init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  fault_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fault_count <= FAULT_DEPTH);

endmodule

module wtn_ecc_queue_chk #(
    parameter REPAIR_DEPTH = 4,
    parameter KEY_BITS     = 12
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pop,
    input logic                              head_valid,
    input logic [ REPAIR_DEPTH*KEY_BITS-1:0] entries_reg,
    input logic [$clog2(REPAIR_DEPTH+1)-1:0] count_reg
);

  function automatic bit all_distinct(logic [REPAIR_DEPTH*KEY_BITS-1:0] entries, int count);
    for (int first = 0; first < count; first++) begin
      for (int second = first + 1; second < count; second++) begin
        if (entries[first*KEY_BITS+:KEY_BITS] == entries[second*KEY_BITS+:KEY_BITS]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  queue_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) all_distinct(entries_reg, int'(count_reg)));

  queue_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= REPAIR_DEPTH);

  queue_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

endmodule

module wtn_ecc_fault_chk #(
    parameter LOC_BITS       = 19,
    parameter FAULT_ENTRIES  = 16,
    parameter POISON_ENTRIES = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [ FAULT_ENTRIES*LOC_BITS-1:0] fault_reg,
    input logic [$clog2(FAULT_ENTRIES+1)-1:0] count_reg,
    input logic [POISON_ENTRIES*LOC_BITS-1:0] poison_reg,
    input logic [         POISON_ENTRIES-1:0] poison_valid_reg
);

  function automatic bit faults_distinct(logic [FAULT_ENTRIES*LOC_BITS-1:0] entries, int count);
    for (int first = 0; first < count; first++) begin
      for (int second = first + 1; second < count; second++) begin
        if (entries[first*LOC_BITS+:LOC_BITS] == entries[second*LOC_BITS+:LOC_BITS]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit poison_distinct(logic [POISON_ENTRIES*LOC_BITS-1:0] entries,
                                         logic [POISON_ENTRIES-1:0] valid);
    for (int first = 0; first < POISON_ENTRIES; first++) begin
      for (int second = first + 1; second < POISON_ENTRIES; second++) begin
        if (valid[first] && valid[second] &&
            entries[first*LOC_BITS+:LOC_BITS] == entries[second*LOC_BITS+:LOC_BITS]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  fault_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= FAULT_ENTRIES);

  fault_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) faults_distinct(fault_reg, int'(count_reg)));

  poison_unique :
  assert property (@(posedge clk) disable iff (!rst_n) poison_distinct(
      poison_reg, poison_valid_reg
  ));

endmodule
