// FAULT_POP meeting new faults, on the fault queue behind FAULT_HEAD and FAULT_STAT
module tb_csr_fault;

  `include "wtn_tb_sizes.svh"
  localparam FBANK_BITS = 5;

  `include "wtn_defs.vh"

  localparam CYCLES = 200_000;
  localparam LOC_BITS = FBANK_BITS + WAY_BITS + SET_BITS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic add_valid = 1'b0;
  logic [FBANK_BITS-1:0] add_bank = '0;
  logic [WAY_BITS-1:0] add_way = '0;
  logic [SET_BITS-1:0] add_set = '0;
  logic [FAULT_KIND_BITS-1:0] add_kind = '0;
  logic add_lost;
  logic add_taken;
  logic fault_pop = 1'b0;
  logic head_valid;
  logic [FBANK_BITS-1:0] head_bank;
  logic [WAY_BITS-1:0] head_way;
  logic [SET_BITS-1:0] head_set;
  logic [FAULT_KIND_BITS-1:0] head_kind;
  logic [$clog2(FAULT_DEPTH+1)-1:0] fault_count;
  logic fault_full;
  logic poison_full;
  logic [NUM_BANKS*WAYS-1:0] poison_hit;
  logic [1:0] def_poison_hit;

  always #5 clk = !clk;

  wtn_ecc_fault #(
      .NUM_BANKS(NUM_BANKS),
      .SET_BITS(SET_BITS),
      .WAYS(WAYS),
      .V4_BITS(V4_BITS),
      .V6_BITS(V6_BITS),
      .VRF_BITS(VRF_BITS),
      .NH_BITS(NH_BITS),
      .OVF_DEPTH(OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
      .FBANK_BITS(FBANK_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .poison_clear(1'b0),
      .add_valid(add_valid),
      .add_bank(add_bank),
      .add_way(add_way),
      .add_set(add_set),
      .add_kind(add_kind),
      .add_lost(add_lost),
      .add_taken(add_taken),
      .fault_pop(fault_pop),
      .head_valid(head_valid),
      .head_bank(head_bank),
      .head_way(head_way),
      .head_set(head_set),
      .head_kind(head_kind),
      .fault_count(fault_count),
      .fault_full(fault_full),
      .poison_full(poison_full),
      .rpt_sets('0),
      .poison_hit(poison_hit),
      .def_vrf('0),
      .def_poison_hit(def_poison_hit),
      .s3_valid(1'b0),
      .s3_search(1'b0),
      .s3_op('0),
      .s3_mask('0),
      .s3_set('0),
      .s3_raw('0),
      .s3_family(1'b0),
      .s3_vrf('0)
  );

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  // Reference queue from the register description, each entry with its kind
  logic [LOC_BITS-1:0] queue[$];
  logic [FAULT_KIND_BITS-1:0] queue_kind[$];
  logic [FAULT_KIND_BITS-1:0] kinds[3] = '{2'd0, 2'd1, 2'd2};
  int unsigned lost = 0;

  // Cases of a pop meeting a new fault
  int unsigned met_partial = 0;
  int unsigned met_full = 0;
  int unsigned met_empty = 0;
  int unsigned met_head = 0;
  int unsigned plain_lost = 0;
  int unsigned duplicates = 0;

  function automatic bit waiting(input logic [LOC_BITS-1:0] loc, input bit skip_head);
    foreach (queue[index]) if (queue[index] == loc && !(skip_head && index == 0)) return 1'b1;
    return 1'b0;
  endfunction

  // Inputs change on the falling edge and are judged on the rising one
  int unsigned pop_percent = 30;
  int unsigned add_percent = 30;
  bit stuck_only = 1'b1;

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    // The first stretch enters only stuck slots, which never take room in
    // the known-poison list
    for (int step = 0; step < CYCLES; step++) begin
      stuck_only = step < 2000;
      // Phases that fill the queue, drain it, and hover near both ends
      case ((step / 2000) % 4)
        0: begin
          pop_percent = 20;
          add_percent = 60;
        end
        1: begin
          pop_percent = 50;
          add_percent = 50;
        end
        2: begin
          pop_percent = 60;
          add_percent = 20;
        end
        default: begin
          pop_percent = 40;
          add_percent = 40;
        end
      endcase
      @(negedge clk);
      fault_pop = $urandom_range(99) < pop_percent;
      add_valid = $urandom_range(99) < add_percent;
      add_kind  = stuck_only ? kinds[1] : kinds[$urandom_range(2)];
      if (queue.size() != 0 && $urandom_range(3) == 0) begin
        {add_bank, add_way, add_set} = queue[$urandom_range(queue.size() - 1)];
        if ($urandom_range(1) == 0) {add_bank, add_way, add_set} = queue[0];
      end else begin
        add_bank = FBANK_BITS'($urandom_range(NUM_BANKS + 1));
        add_way  = WAY_BITS'($urandom_range(WAYS - 1));
        add_set  = SET_BITS'($urandom_range(63));
      end
    end
    @(negedge clk);
    fault_pop = 1'b0;
    add_valid = 1'b0;
    repeat (2) @(posedge clk);
    $display("pop beside a fault: %0d partly full, %0d full, %0d empty, %0d same slot as the head",
             met_partial, met_full, met_empty, met_head);
    $display("%0d faults lost on a full queue with no pop", plain_lost);
    $display("%0d faults of a slot already waiting", duplicates);
    if (!poison_full) fail("the known-poison list never filled with nothing to clear it");
    if (met_partial < 100 || met_full < 10 || met_empty < 10 || met_head < 10 || plain_lost < 10 ||
        duplicates < 10)
      fail("a case of a pop meeting a fault was seldom or never reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      logic [LOC_BITS-1:0] loc;
      bit popping;
      bit duplicate;
      bit lose;
      loc = {add_bank, add_way, add_set};

      // Outputs against the queue as it stands before this edge
      if (head_valid !== (queue.size() != 0)) fail("head valid differs from the queue");
      if (queue.size() != 0 && {head_bank, head_way, head_set} !== queue[0])
        fail($sformatf("head %h, expected %h", {head_bank, head_way, head_set}, queue[0]));
      if (queue.size() != 0 && head_kind !== queue_kind[0])
        fail($sformatf("head kind %0d, expected %0d", head_kind, queue_kind[0]));
      if (fault_count !== queue.size())
        fail($sformatf("%0d entries, expected %0d", fault_count, queue.size()));
      if (stuck_only && poison_full) fail("stuck slots filled the known-poison list");

      // A pop and a fault in one cycle both take effect
      popping = fault_pop && queue.size() != 0;
      duplicate = add_valid && waiting(loc, popping);
      lose = add_valid && !duplicate && queue.size() == FAULT_DEPTH && !popping;
      if (add_lost !== lose) fail($sformatf("lost %0d, expected %0d", add_lost, lose));

      // A slot already waiting counts as taken, so that a stuck slot that an
      // update took off its list is listed again by its next repeat
      if (duplicate) duplicates++;
      if (add_taken !== (add_valid && !lose))
        fail($sformatf("taken %0d, expected %0d", add_taken, add_valid && !lose));
      if (fault_pop && add_valid) begin
        if (queue.size() == 0) met_empty++;
        else if (queue[0] == loc) met_head++;
        else if (queue.size() == FAULT_DEPTH) met_full++;
        else met_partial++;
      end
      if (lose) plain_lost++;
      if (popping) begin
        void'(queue.pop_front());
        void'(queue_kind.pop_front());
      end
      if (add_valid && !duplicate && !lose) begin
        queue.push_back(loc);
        queue_kind.push_back(add_kind);
      end
    end
  end

endmodule
