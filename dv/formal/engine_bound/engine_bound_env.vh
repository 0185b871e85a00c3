// Reset, scheduler, responses and progress checks shared by the engine bound proofs
//
// The including harness declares clk, start_valid, AGENT, the proven limits
// and the property groups first, then places its engine on the wires declared
// here and assigns is_read and txn_open.

  input grant;
  input other_valid;
  input [AGENT_BITS-1:0] other_agent;
  input [MOP_BITS-1:0] other_op;
  input [MR_BITS-1:0] mrsp_data;

  localparam RSP_LATENCY = 7;
  localparam WAIT_BITS = $clog2(GRANT_WAIT + 2);
  localparam GAP_BITS = $clog2(NEXT_OFFER + 2);

  // Reset in the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Engine handshakes
  wire start_ready;
  wire done_valid;
  wire [3:0] done_status;
  wire mq_valid;
  wire mq_ready;
  wire mq_last;
  wire [MQ_BITS-1:0] mq_data;
  wire mrsp_valid;
  wire [AGENT_BITS-1:0] mrsp_agent;
  wire [MOP_BITS-1:0] mrsp_op;

  wire start = start_valid && start_ready;
  wire issue = mq_valid && mq_ready;
  wire [MOP_BITS-1:0] op = mq_data[MQ_OP_LSB+:MOP_BITS];
  wire is_read;
  wire txn_open;

  // Scheduler: grants only an offered operation, at the latest GRANT_WAIT
  // cycles after the offer was raised
  reg [WAIT_BITS-1:0] wait_reg;

  assign mq_ready = grant && mq_valid;

  always @(posedge clk) begin
    if (!rst_n || !mq_valid || mq_ready) begin
      wait_reg <= {WAIT_BITS{1'b0}};
    end else begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  always @* begin
    if (rst_n && mq_valid && (wait_reg >= GRANT_WAIT)) begin
      assume (grant);
    end
  end

  // Responses: our own exactly RSP_LATENCY cycles after each issue, other
  // agents' in any other cycle, data free
  reg [RSP_LATENCY-1:0] rsp_pipe_reg;
  reg [RSP_LATENCY-1:0] read_pipe_reg;
  reg [RSP_LATENCY*MOP_BITS-1:0] op_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_pipe_reg  <= {RSP_LATENCY{1'b0}};
      read_pipe_reg <= {RSP_LATENCY{1'b0}};
    end else begin
      rsp_pipe_reg  <= {rsp_pipe_reg[RSP_LATENCY-2:0], issue};
      read_pipe_reg <= {read_pipe_reg[RSP_LATENCY-2:0], issue && is_read};
    end
    op_pipe_reg <= {op_pipe_reg[(RSP_LATENCY-1)*MOP_BITS-1:0], op};
  end

  wire own_response = rsp_pipe_reg[RSP_LATENCY-1];
  wire read_due = |read_pipe_reg;

  assign mrsp_valid = own_response || other_valid;
  assign mrsp_agent = own_response ? AGENT : other_agent;
  assign mrsp_op = own_response ? op_pipe_reg[(RSP_LATENCY-1)*MOP_BITS+:MOP_BITS] : other_op;

  always @* begin
    if (other_valid && !own_response) begin
      assume (other_agent != AGENT);
    end
  end

  // Progress watchdog
  reg active_reg;
  reg [2:0] quiet_reg;
  reg [GAP_BITS-1:0] since_issue_reg;
  reg offer_held_reg;
  reg [1:0] event_reg;
  reg [MOP_BITS-1:0] offer_op_reg;
  reg offer_last_reg;

  wire quiet_now = active_reg && !mq_valid && !read_due && !done_valid;
  wire offer_new = mq_valid && !offer_held_reg;

  // What the engine last did: started, issued a write, or took a response
  localparam [1:0] EVENT_START = 2'd0;
  localparam [1:0] EVENT_WRITE = 2'd1;
  localparam [1:0] EVENT_RESPONSE = 2'd2;
  wire [1:0] offer_quiet = (event_reg == EVENT_START) ? START_QUIET[1:0] :
      (event_reg == EVENT_WRITE) ? WRITE_QUIET[1:0] : RESPONSE_QUIET[1:0];
  wire [2:0] quiet_count = quiet_now ? quiet_reg + 1'b1 : 3'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      quiet_reg <= 3'd0;
      since_issue_reg <= {GAP_BITS{1'b0}};
      offer_held_reg <= 1'b0;
      event_reg <= EVENT_START;
    end else begin
      quiet_reg <= quiet_count;
      offer_held_reg <= mq_valid && !mq_ready;
      if (start) begin
        event_reg <= EVENT_START;
      end else if (issue) begin
        event_reg <= is_read ? EVENT_RESPONSE : EVENT_WRITE;
      end
      offer_op_reg   <= op;
      offer_last_reg <= mq_last;

      if (start) begin
        active_reg <= 1'b1;
      end else if (done_valid) begin
        active_reg <= 1'b0;
      end

      if (issue) begin
        since_issue_reg <= {{(GAP_BITS - 1) {1'b0}}, 1'b1};
      end else if (since_issue_reg <= NEXT_OFFER) begin
        since_issue_reg <= since_issue_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && CHECK_PROGRESS) begin
      // The next operation or the completion follows every start, issue and
      // response within QUIET_MAX cycles, and an offer comes sooner
      assert (quiet_count <= QUIET_MAX);
      if (offer_new) begin
        assert (quiet_reg <= {1'b0, offer_quiet});
      end

      // Operations belong to a command and the offer is held until issued
      assert (!mq_valid || active_reg);
      if (offer_held_reg) begin
        assert (mq_valid && (op == offer_op_reg) && (mq_last == offer_last_reg));
      end

      // One read at a time
      if (issue) begin
        assert (!read_due);
      end
    end

    if (rst_n && CHECK_TRANSACTIONS) begin
      // No transaction is open at a start or a completion, and the next
      // operation of an open one is offered within NEXT_OFFER cycles of the
      // previous issue
      if (done_valid || start) begin
        assert (!txn_open && !mq_valid);
      end
      if (offer_new && txn_open) begin
        assert (since_issue_reg <= NEXT_OFFER);
      end
    end

    if (rst_n && CHECK_REACH) begin
      cover (offer_new && (event_reg == EVENT_RESPONSE) && (quiet_reg == RESPONSE_QUIET));
      cover (done_valid && (quiet_reg == QUIET_MAX));
      cover (offer_new && txn_open && (since_issue_reg == NEXT_OFFER));
    end
  end
