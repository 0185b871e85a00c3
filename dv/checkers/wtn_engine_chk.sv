// Update engine checker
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
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32,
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
    walk_depth,
    class_cfg,
    cmd_op,
    cmd_family,
    cmd_len
);

  `include "wtn_defs.vh"

  localparam INSERT_ENGINE = (WALKS != 0);
  localparam DONE_GAP = 4;
  localparam DEPTH_BITS = $clog2(WALK_DEPTH + 2);
  localparam COUNT_BITS = 5;
  localparam COPY_SLOTS = 2 * WALK_DEPTH + 3;
  localparam QUIET_MAX = 4;
  localparam START_QUIET = 2;
  localparam WRITE_QUIET = 1;
  localparam RESPONSE_QUIET = INSERT_ENGINE ? 3 : 1;
  localparam NEXT_OFFER = INSERT_ENGINE ? 11 : 9;
  localparam TXN_OPS = INSERT_ENGINE ? COPY_SLOTS : 2 * NUM_BANKS + 1;
  localparam FAILED_OPS = WALK_DEPTH + 2;
  localparam PHASE_READS = WALK_DEPTH + 1;
  localparam TXN_READS = INSERT_ENGINE ? WALK_DEPTH + 1 : NUM_BANKS;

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
  input logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input logic [3:0] cmd_op;
  input logic cmd_family;
  input logic [LEN_BITS-1:0] cmd_len;

  localparam COPY_COUNT_BITS = MAX_EXPAND_LOG + 1;

  // Copy count of a route. The covering class of lowest index expands it to
  // 2^(P - len) copies only when no enabled class of the family starts
  // shorter. A route that would need more than 2^MAX_EXPAND_LOG copies keeps one.
  function automatic logic [COPY_COUNT_BITS-1:0] route_copies(
      input logic [NUM_CLASSES*CC_BITS-1:0] cfg, input logic family,
      input logic [LEN_BITS-1:0] len);
    logic [CC_BITS-1:0] word;
    int covering = -1;
    int index_end = 0;
    int min_len = 0;
    for (int c = FAMILY_CLASSES - 1; c >= 0; c--) begin
      word = cfg[(int'(family)*FAMILY_CLASSES+c)*CC_BITS+:CC_BITS];
      if (word[CC_VALID_BIT] && len != '0 && len >= word[CC_MIN_LSB+:LEN_BITS] &&
          len <= word[CC_MAX_LSB+:LEN_BITS]) begin
        covering  = c;
        index_end = int'(word[CC_P_LSB+:LEN_BITS]);
        min_len   = int'(word[CC_MIN_LSB+:LEN_BITS]);
      end
    end
    if (covering < 0 || int'(len) >= index_end || index_end - int'(len) > MAX_EXPAND_LOG) return 1;
    for (int c = 0; c < FAMILY_CLASSES; c++) begin
      word = cfg[(int'(family)*FAMILY_CLASSES+c)*CC_BITS+:CC_BITS];
      if (word[CC_VALID_BIT] && int'(word[CC_MIN_LSB+:LEN_BITS]) < min_len) return 1;
    end
    return COPY_COUNT_BITS'(1) << (index_end - int'(len));
  endfunction

  logic busy;
  logic in_transaction;
  logic [2:0] since_issue;
  logic read_out;
  logic [MOP_BITS-1:0] read_op;
  logic [MOP_BITS-1:0] last_op;
  logic [COUNT_BITS-1:0] moves;
  logic [COUNT_BITS-1:0] walk_writes;
  logic [COUNT_BITS-1:0] ops;
  logic [2:0] quiet;
  logic offer_held;
  logic after_read;
  logic after_start;
  logic [5:0] txn_ops;
  logic [5:0] txn_reads;
  logic txn_pending;
  logic txn_by_pending;
  logic [2:0] cmd_ops;
  logic slot_cmd;
  logic first_seen;
  logic route;
  logic [ADDR_BITS-1:0] base_addr;
  logic [ADDR_BITS-1:0] copy_step;
  logic [ADDR_BITS-1:0] txn_offset;
  logic phase_open;
  logic phase_down;
  logic [ADDR_BITS-1:0] phase_offset;
  logic [5:0] phase_ops;
  logic [3:0] phase_reads;
  logic [2:0] phase_txns;
  logic checking;
  logic [COPY_COUNT_BITS-1:0] check_reads;
  logic [COPY_COUNT_BITS-1:0] checked;
  logic [COPY_COUNT_BITS-1:0] copies;

  wire start = start_valid && start_ready;
  wire issue = mq_valid && mq_ready;
  wire [MOP_BITS-1:0] op = mq_data[MQ_OP_LSB+:MOP_BITS];
  wire is_read = (op == MOP_READ_KEY) || (op == MOP_READ_MOVE) || (op == MOP_READ_SETS) ||
      (op == MOP_DEF_READ) || (op == MOP_OVF_READ) || (op == MOP_ACL_KEY) || (op == MOP_ACL_OVF_READ);
  wire own_response = mrsp_valid && (mrsp_agent == AGENT[AGENT_BITS-1:0]) && (mrsp_op == read_op);

  // Copies are told apart by their key read address: copy k of a route is
  // read at the route address plus k steps of one index bit
  wire [ADDR_BITS-1:0] addr = mq_data[MQ_ADDR_LSB+:ADDR_BITS];
  wire is_key = (op == MOP_READ_KEY) || (op == MOP_DEF_READ);
  wire key_issue = issue && is_key;
  wire [ADDR_BITS-1:0] offset = first_seen ? addr ^ base_addr : '0;
  wire step_known = (copy_step != '0);
  wire going_up = !phase_down && (step_known ? (offset == phase_offset + copy_step) : $onehot(
      offset
  ));
  wire going_down = step_known && (phase_offset == offset + copy_step);
  wire phase_end = (key_issue || done_valid) && phase_open;
  wire check_end = key_issue && checking && phase_open && (offset == '0);
  wire phase_first = (phase_offset == '0);
  wire quiet_now = busy && !mq_valid && !read_out && !done_valid;
  wire txn_first = issue && (txn_ops == '0);
  wire txn_open = (txn_ops != '0);
  wire pending_set = (op == MOP_PENDING) && mq_data[MQ_EVALID_LSB];
  wire offer_new = mq_valid && !offer_held;
  wire [2:0] offer_quiet = after_start ? 3'(START_QUIET) :
      after_read ? 3'(RESPONSE_QUIET) : 3'(WRITE_QUIET);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      in_transaction <= 1'b0;
      since_issue <= 3'd7;
      read_out <= 1'b0;
      moves <= '0;
      walk_writes <= '0;
      ops <= '0;
      quiet <= '0;
      offer_held <= 1'b0;
      after_start <= 1'b1;
      after_read <= 1'b0;
      txn_ops <= '0;
      txn_reads <= '0;
      txn_pending <= 1'b0;
      txn_by_pending <= 1'b0;
      cmd_ops <= '0;
      slot_cmd <= 1'b0;
      first_seen <= 1'b0;
      route <= 1'b0;
      copy_step <= '0;
      phase_open <= 1'b0;
      phase_down <= 1'b0;
      checking <= 1'b0;
      check_reads <= '0;
      checked <= '0;
      copies <= '0;
    end else begin
      quiet <= quiet_now ? quiet + 3'd1 : 3'd0;
      offer_held <= mq_valid && !mq_ready;
      if (start) begin
        after_start <= 1'b1;
      end else if (issue) begin
        after_start <= 1'b0;
        after_read  <= is_read;
      end
      if (issue) txn_ops <= mq_last ? '0 : txn_ops + 6'd1;
      if (issue && mq_last) begin
        txn_reads   <= '0;
        txn_pending <= 1'b0;
      end else if (issue) begin
        txn_reads <= txn_reads + 6'(is_read);
        if (pending_set) txn_pending <= 1'b1;
        if (!txn_open) txn_by_pending <= (op == MOP_PENDING);
      end
      if (start) cmd_ops <= '0;
      else if (issue && cmd_ops != 3'd7) cmd_ops <= cmd_ops + 3'd1;
      if (issue && !first_seen)
        slot_cmd <= (op == MOP_READ_SETS) || (op == MOP_OVF_READ) || (op == MOP_OVF_WRITE);

      // Copy steps of a route command
      if (start) begin
        first_seen <= 1'b0;
        route <= 1'b0;
        copy_step <= '0;
      end else if (issue && !first_seen) begin
        first_seen <= 1'b1;
        route <= is_key;
        base_addr <= addr;
      end
      if (key_issue && first_seen && !step_known && offset != '0) copy_step <= offset;
      if (txn_first) txn_offset <= offset;

      // Insert phases, one per key read
      if (done_valid) begin
        phase_open <= 1'b0;
        phase_down <= 1'b0;
      end else if (key_issue) begin
        phase_open   <= 1'b1;
        phase_down   <= !check_end && (phase_down || (phase_open && going_down));
        phase_offset <= offset;
      end

      // Check phase of an insert: key reads up from copy 0, then copy 0
      // again. Any other operation but a closing NOP ends it.
      if (start) begin
        checking <= INSERT_ENGINE;
        check_reads <= '0;
        checked <= '0;
        copies <= (cmd_op == OP_INSERT) ? route_copies(class_cfg, cmd_family, cmd_len) : 1;
      end else if (check_end) begin
        checking <= 1'b0;
        checked  <= check_reads;
      end else if (issue && checking) begin
        if (op == MOP_READ_KEY) check_reads <= check_reads + 1'b1;
        else if (op != MOP_NOP) checking <= 1'b0;
      end
      if (key_issue) begin
        phase_ops   <= 6'd1;
        phase_reads <= 4'd1;
        phase_txns  <= {2'd0, mq_last};
      end else if (issue) begin
        phase_ops   <= phase_ops + 6'd1;
        phase_reads <= phase_reads + {3'd0, is_read};
        phase_txns  <= phase_txns + {2'd0, mq_last};
      end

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

  // Progress: the next operation or the completion follows every start,
  // issue and response within QUIET_MAX cycles
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_now |-> quiet < QUIET_MAX);

  a_offer_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ##[1:QUIET_MAX] (mq_valid || done_valid));

  a_offer_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !is_read |-> ##[1:QUIET_MAX+1] (mq_valid || done_valid));

  a_offer_after_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_response && read_out |-> ##[1:QUIET_MAX+1] (mq_valid || done_valid));

  // An offer comes sooner than the completion would: START_QUIET quiet cycles
  // after the start, WRITE_QUIET after a write, RESPONSE_QUIET after a response
  a_offer_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) offer_new |-> quiet <= offer_quiet);

  // Inside a transaction the next operation is offered within NEXT_OFFER
  // cycles of the previous issue, well inside the 16 of the scheduler
  a_next_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !mq_last |-> ##[1:NEXT_OFFER] mq_valid);

  // Transaction length: at most TXN_OPS operations and TXN_READS reads
  a_transaction_ops :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> txn_ops < TXN_OPS);

  a_transaction_reads :
  assert property (@(posedge clk) disable iff (!rst_n) issue && is_read |-> txn_reads < TXN_READS);

  generate
    if (INSERT_ENGINE) begin : g_phase
      // Insert copies: up one step per phase, then down one step per phase
      // after a failure, ending at copy 0
      a_copy_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          key_issue && phase_open && !check_end |-> going_up || going_down);

      a_rollback_ends_at_copy0 :
      assert property (@(posedge clk) disable iff (!rst_n)
          done_valid && phase_down |-> phase_first);

      // Operations, reads and transactions per phase
      a_phase_reads :
      assert property (@(posedge clk) disable iff (!rst_n) phase_end |-> phase_reads <= PHASE_READS);

      a_phase_up :
      assert property (@(posedge clk) disable iff (!rst_n)
          phase_end && !phase_down |->
          phase_ops <= 6'd19 + 6'(phase_first) && phase_txns <= 3'd2);

      a_phase_down :
      assert property (@(posedge clk) disable iff (!rst_n)
          phase_end && phase_down |->
          phase_reads == 4'd1 && phase_ops <= 6'd2 + 6'(2 * phase_first) &&
          phase_txns <= 3'd1 + 3'(phase_first));

      // Finer transaction limits: one operation less without the raise of
      // the pending register, which only copy 0 raises; FAILED_OPS for a copy
      // that ends in a NOP, which every failed copy does; for a transaction
      // opened by PENDING, which the second one of a placing phase is, only
      // an overflow write after it
      a_no_raise_ops :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && !txn_pending && !pending_set |-> txn_ops < TXN_OPS - 1);

      a_raise_copy0 :
      assert property (@(posedge clk) disable iff (!rst_n) issue && pending_set |-> phase_first);

      a_nop_ops :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && mq_last && op == MOP_NOP |-> txn_ops < FAILED_OPS);

      a_pending_ops :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && txn_open && txn_by_pending |-> txn_ops < 2 && op == MOP_OVF_WRITE);

      a_failed_nop :
      assert property (@(posedge clk) disable iff (!rst_n)
          key_issue && phase_open && !phase_down && going_down && !check_end |->
          last_op == MOP_NOP);

      // A route of several copies is hidden only after a key read of every
      // copy, at most CHECK_GROUP of them to a transaction
      a_pending_after_check :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && pending_set |-> !checking && checked == copies);

      a_check_group :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && checking && op == MOP_READ_KEY |-> txn_reads < CHECK_GROUP);

      a_clear_transaction :
      assert property (@(posedge clk) disable iff (!rst_n)
          txn_first && !key_issue && phase_open && !phase_down && phase_txns != '0 |->
          op == MOP_PENDING);

      a_phase_failed :
      assert property (@(posedge clk) disable iff (!rst_n)
          key_issue && phase_open && !phase_down && going_down && !check_end |->
          phase_ops <= FAILED_OPS);
    end else begin : g_copy
      // Delete and modify: one transaction per copy, copy 0 first, each
      // opened by its key read; slot commands take at most two operations
      a_copy_transaction :
      assert property (@(posedge clk) disable iff (!rst_n)
          txn_first && first_seen && route |->
          is_key && (step_known ? offset == txn_offset + copy_step : $onehot(
          offset
      )));

      a_copy_rereads :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && route && !txn_first && is_key |-> offset == txn_offset);

      a_route_opens_with_key :
      assert property (@(posedge clk) disable iff (!rst_n) issue && route && txn_first |-> is_key);

      a_slot_ops :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue && first_seen && slot_cmd |-> cmd_ops < 3'd2);
    end
  endgenerate

  generate
    if (INSERT_ENGINE) begin : g_walk
      a_copy_slots :
      assert property (@(posedge clk) disable iff (!rst_n) issue |-> ops < COPY_SLOTS);

      a_buffer_depth :
      assert property (@(posedge clk) disable iff (!rst_n) walk_depth <= WALK_DEPTH + 1);
    end
  endgenerate

endmodule
