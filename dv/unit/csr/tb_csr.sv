// Unit testbench for wtn_csr with models of the sweep and the maintenance port
module tb_csr;

  `include "wtn_tb_sizes.svh"
  `include "wtn_defs.vh"

  import "DPI-C" function longint unsigned csr_header_value(
    input string name,
    output int found
  );
  import "DPI-C" function int unsigned csr_header_array(
    input string name,
    input int argument,
    output int found
  );

  localparam WATCHDOG_CYCLES = 2_000_000;
  localparam SWEEP_CYCLES = 64;
  localparam RESPONSE_DELAY = 7;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam [1:0] DECERR = 2'b11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  logic [2*RANGE_CHECKERS*32-1:0] range_cfg;
  logic enabled;
  logic clear_req;
  logic [31:0] scrub_rate;
  logic fault_pop;

  logic init_done = 1'b0;
  logic sweeping = 1'b0;
  logic cmd_busy = 1'b0;
  logic pipe_empty = 1'b1;
  logic [NUM_CLASSES*OCC_BITS-1:0] class_occ = '0;
  logic [OVF_CNT_BITS-1:0] ovf_count = '0;
  logic [NUM_ACL_CLASSES*OCC_BITS-1:0] acl_class_occ = '0;
  logic [ACL_OVF_CNT_BITS-1:0] acl_ovf_count = '0;
  logic fault_valid = 1'b0;
  logic [4:0] fault_bank = '0;
  logic [7:0] fault_way = '0;
  logic [15:0] fault_set = '0;
  logic [FAULT_KIND_BITS-1:0] fault_kind = '0;
  logic [4:0] fault_count = '0;
  logic [15:0] fault_lost = '0;
  logic fault_overflow = 1'b0;
  logic report_dropped = 1'b0;

  logic cnt_search = 1'b0;
  logic cnt_res_push = 1'b0;
  logic cnt_res_hit = 1'b0;
  logic cnt_res_err = 1'b0;
  logic cnt_res_acl_hit = 1'b0;
  logic cnt_res_acl_err = 1'b0;
  logic cpl_count_valid = 1'b0;
  logic [3:0] cpl_count_status = '0;
  logic cnt_maint_cmd = 1'b0;
  logic [7:0] cnt_corr = '0;
  logic [7:0] cnt_unc = '0;
  logic cnt_dropped = 1'b0;
  logic cnt_scrub_pass = 1'b0;
  logic cnt_repair = 1'b0;
  logic cnt_stuck = 1'b0;

  logic csr_mq_valid;
  logic csr_mq_ready = 1'b0;
  logic csr_mq_last;
  logic [MQ_BITS-1:0] csr_mq_data;
  logic mrsp_valid = 1'b0;
  logic [AGENT_BITS-1:0] mrsp_agent = '0;
  logic [MOP_BITS-1:0] mrsp_op = '0;
  logic [MR_BITS-1:0] mrsp_data = '0;

  always #5 clk = !clk;

  wtn_csr #(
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
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .class_cfg(class_cfg),
      .bank_owner(bank_owner),
      .acl_class_cfg(acl_class_cfg),
      .range_cfg(range_cfg),
      .enabled(enabled),
      .clear_req(clear_req),
      .scrub_rate(scrub_rate),
      .fault_pop(fault_pop),
      .init_done(init_done),
      .sweeping(sweeping),
      .cmd_busy(cmd_busy),
      .pipe_empty(pipe_empty),
      .class_occ(class_occ),
      .ovf_count(ovf_count),
      .acl_class_occ(acl_class_occ),
      .acl_ovf_count(acl_ovf_count),
      .fault_valid(fault_valid),
      .fault_bank(fault_bank),
      .fault_way(fault_way),
      .fault_set(fault_set),
      .fault_kind(fault_kind),
      .fault_count(fault_count),
      .fault_lost(fault_lost),
      .fault_overflow(fault_overflow),
      .report_dropped(report_dropped),
      .cnt_search(cnt_search),
      .cnt_res_push(cnt_res_push),
      .cnt_res_hit(cnt_res_hit),
      .cnt_res_err(cnt_res_err),
      .cnt_res_acl_hit(cnt_res_acl_hit),
      .cnt_res_acl_err(cnt_res_acl_err),
      .cpl_count_valid(cpl_count_valid),
      .cpl_count_status(cpl_count_status),
      .cnt_maint_cmd(cnt_maint_cmd),
      .cnt_corr(cnt_corr),
      .cnt_unc(cnt_unc),
      .cnt_dropped(cnt_dropped),
      .cnt_scrub_pass(cnt_scrub_pass),
      .cnt_repair(cnt_repair),
      .cnt_stuck(cnt_stuck),
      .csr_mq_valid(csr_mq_valid),
      .csr_mq_ready(csr_mq_ready),
      .csr_mq_last(csr_mq_last),
      .csr_mq_data(csr_mq_data),
      .mrsp_valid(mrsp_valid),
      .mrsp_agent(mrsp_agent),
      .mrsp_op(mrsp_op),
      .mrsp_data(mrsp_data)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  task automatic expect_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) fail($sformatf("%s is %h, expected %h", what, got, want));
  endtask

  // AXI4-Lite master
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned waited;
    bit aw_done;
    bit w_done;
    aw_delay = ($urandom_range(3) == 0) ? $urandom_range(1, 6) : 0;
    w_delay  = ($urandom_range(3) == 0) ? $urandom_range(1, 6) : 0;
    aw_done  = 1'b0;
    w_done   = 1'b0;
    waited   = 0;
    @(negedge clk);
    while (!(aw_done && w_done)) begin
      s_axil_awvalid = !aw_done && waited >= aw_delay;
      s_axil_awaddr  = addr;
      s_axil_wvalid  = !w_done && waited >= w_delay;
      s_axil_wdata   = data;
      s_axil_wstrb   = strb;
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      @(negedge clk);
      waited++;
      if (waited > 1000) begin
        fail("write address or data never taken");
        break;
      end
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    waited = 0;
    forever begin
      s_axil_bready = $urandom_range(2) != 0;
      @(posedge clk);
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      @(negedge clk);
      if (++waited > 1000) begin
        fail("write response never came");
        resp = 2'bxx;
        break;
      end
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    forever begin
      @(posedge clk);
      if (s_axil_arready) break;
      @(negedge clk);
      if (++waited > 1000) begin
        fail("read address never taken");
        break;
      end
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    waited = 0;
    forever begin
      s_axil_rready = $urandom_range(2) != 0;
      @(posedge clk);
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      @(negedge clk);
      if (++waited > 1000) begin
        fail("read data never came");
        break;
      end
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] want);
    logic [1:0] resp;
    axil_write(addr, data, 4'hf, resp);
    if (resp !== want)
      fail($sformatf("write %h to %h answered %0d, expected %0d", data, addr, resp, want));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
    expect_equal($sformatf("register %h", addr), data, want);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  // Clearing sweep model
  int unsigned clear_requests = 0;
  int unsigned sweep_delay = 4;
  always @(posedge clk) begin
    if (clear_req) clear_requests++;
  end

  initial begin
    forever begin
      @(posedge clk iff clear_req);
      repeat ($urandom_range(1, sweep_delay)) @(posedge clk);
      @(negedge clk);
      sweeping = 1'b1;
      repeat (SWEEP_CYCLES) begin
        @(posedge clk);
        if (enabled) fail("enabled while the clearing sweep runs");
      end
      @(negedge clk);
      sweeping = 1'b0;
    end
  end

  // Maintenance port and default table model
  logic [NH_BITS-1:0] def_nh[2][VRFS];
  logic def_valid[2][VRFS];
  logic [1:0] def_err[2][VRFS];
  logic [MQ_BITS-1:0] issued[$];
  int unsigned issue_time[$];
  int unsigned ready_percent = 60;
  int unsigned noise_percent = 10;
  int unsigned def_reads = 0;
  int unsigned def_writes = 0;

  always @(posedge clk) begin
    if (rst_n && csr_mq_valid && csr_mq_ready) begin
      logic [MQ_BITS-1:0] request;
      logic family;
      logic [VRF_BITS-1:0] vrf;
      request = csr_mq_data;
      family = request[MQ_FAMILY_LSB];
      vrf = request[MQ_VRF_LSB+:VRF_BITS];
      if (!csr_mq_last) fail("default access not marked last");
      if (request[MQ_OP_LSB+:MOP_BITS] == MOP_DEF_WRITE) begin
        def_nh[family][vrf] = request[MQ_NH_LSB+:NH_BITS];
        def_valid[family][vrf] = request[MQ_EVALID_LSB];
        def_err[family][vrf] = ERR_NONE;
        def_writes++;
      end else begin
        def_reads++;
      end
      issued.push_back(request);
      issue_time.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    csr_mq_ready <= $urandom_range(99) < ready_percent;
    mrsp_valid   <= 1'b0;
    if (issue_time.size() != 0 && cycle - issue_time[0] == RESPONSE_DELAY - 1) begin
      logic [MQ_BITS-1:0] request;
      logic [MR_BITS-1:0] response;
      logic family;
      logic [VRF_BITS-1:0] vrf;
      request = issued.pop_front();
      void'(issue_time.pop_front());
      family = request[MQ_FAMILY_LSB];
      vrf = request[MQ_VRF_LSB+:VRF_BITS];
      for (int part = 0; part < MR_BITS; part += 32) response[part+:32] = $urandom();
      response[MR_DEF_VALID] = def_valid[family][vrf];
      response[MR_DEF_NH_LSB+:NH_BITS] = def_nh[family][vrf];
      response[MR_DEF_ERR_LSB+:2] = def_err[family][vrf];
      mrsp_valid <= 1'b1;
      mrsp_agent <= AGENT_CSR;
      mrsp_op <= request[MQ_OP_LSB+:MOP_BITS];
      mrsp_data <= response;
    end else if ($urandom_range(99) < noise_percent) begin
      // Responses meant for other agents or for a write
      logic [MR_BITS-1:0] response;
      for (int part = 0; part < MR_BITS; part += 32) response[part+:32] = $urandom();
      mrsp_valid <= 1'b1;
      mrsp_agent <= ($urandom_range(1) == 0) ? AGENT_INS : AGENT_ECC;
      mrsp_op <= ($urandom_range(1) == 0) ? MOP_DEF_READ : MOP_DEF_WRITE;
      if ($urandom_range(3) == 0) begin
        mrsp_agent <= AGENT_CSR;
        mrsp_op <= MOP_DEF_WRITE;
      end
      mrsp_data <= response;
    end
  end

  // Counter events and their model
  bit events_on = 1'b0;
  bit events_all = 1'b0;
  logic [3:0] events_status = '0;
  longint unsigned counter_model[NUM_COUNTERS_ACL];

  task automatic model_clear();
    for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++) counter_model[counter] = 0;
  endtask

  function automatic void model_add(input int counter, input int unsigned amount);
    counter_model[counter] += amount;
    if (counter_model[counter] > 32'hffff_ffff) counter_model[counter] = 32'hffff_ffff;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      model_add(CNT_SEARCHES, cnt_search);
      model_add(CNT_HITS, cnt_res_push && cnt_res_hit);
      model_add(CNT_ERR_RESULTS, cnt_res_push && cnt_res_err);
      if (cpl_count_valid && cpl_count_status < NUM_STATUS)
        model_add(CNT_CMD_STATUS + cpl_count_status, 1);
      model_add(CNT_MAINT_CMD, cnt_maint_cmd);
      model_add(CNT_CORRECTED, cnt_corr);
      model_add(CNT_UNCORR, cnt_unc);
      model_add(CNT_DROPPED, cnt_dropped);
      model_add(CNT_SCRUB_PASS, cnt_scrub_pass);
      model_add(CNT_REPAIRS, cnt_repair);
      model_add(CNT_STUCK, cnt_stuck);
      model_add(CNT_ACL_HITS, cnt_res_push && cnt_res_acl_hit);
      model_add(CNT_ACL_ERR_RESULTS, cnt_res_push && cnt_res_acl_err);
    end
    if (events_all) begin
      cnt_search <= 1'b1;
      cnt_res_push <= 1'b1;
      cnt_res_hit <= 1'b1;
      cnt_res_err <= 1'b1;
      cnt_res_acl_hit <= 1'b1;
      cnt_res_acl_err <= 1'b1;
      cpl_count_valid <= 1'b1;
      cpl_count_status <= events_status;
      cnt_maint_cmd <= 1'b1;
      cnt_corr <= 8'd3;
      cnt_unc <= 8'd2;
      cnt_dropped <= 1'b1;
      cnt_scrub_pass <= 1'b1;
      cnt_repair <= 1'b1;
      cnt_stuck <= 1'b1;
    end else if (events_on) begin
      cnt_search <= $urandom_range(1);
      cnt_res_push <= $urandom_range(1);
      cnt_res_hit <= $urandom_range(1);
      cnt_res_err <= $urandom_range(1);
      cnt_res_acl_hit <= $urandom_range(1);
      cnt_res_acl_err <= $urandom_range(1);
      cpl_count_valid <= $urandom_range(1);
      cpl_count_status <= 4'($urandom_range(NUM_STATUS - 1));
      cnt_maint_cmd <= $urandom_range(1);
      cnt_corr <= ($urandom_range(3) == 0) ? 8'($urandom()) : 8'd0;
      cnt_unc <= ($urandom_range(3) == 0) ? 8'($urandom()) : 8'd0;
      cnt_dropped <= $urandom_range(1);
      cnt_scrub_pass <= $urandom_range(1);
      cnt_repair <= $urandom_range(1);
      cnt_stuck <= $urandom_range(1);
    end else begin
      cnt_search <= 1'b0;
      cnt_res_push <= 1'b0;
      cnt_res_hit <= 1'b0;
      cnt_res_err <= 1'b0;
      cnt_res_acl_hit <= 1'b0;
      cnt_res_acl_err <= 1'b0;
      cpl_count_valid <= 1'b0;
      cnt_maint_cmd <= 1'b0;
      cnt_corr <= 8'd0;
      cnt_unc <= 8'd0;
      cnt_dropped <= 1'b0;
      cnt_scrub_pass <= 1'b0;
      cnt_repair <= 1'b0;
      cnt_stuck <= 1'b0;
    end
  end

  int unsigned pops = 0;
  always @(posedge clk) if (fault_pop) pops++;

  // Cycle stamps for the same-cycle checks. The count moves by nonblocking
  // assignment, so a process woken by a rising edge reads the number of the
  // cycle that edge ends, and one woken by a falling edge the current cycle.
  int unsigned tick = 0;
  always @(posedge clk) tick <= tick + 1;

  // range_cfg per cycle
  bit range_log_on = 1'b0;
  logic [2*RANGE_CHECKERS*32-1:0] range_log[int unsigned];
  always @(posedge clk) if (range_log_on) range_log[tick] = range_cfg;

  // Counter inputs per cycle, for sums over a stretch of cycles
  int unsigned amount_log[int unsigned][NUM_COUNTERS_ACL];

  function automatic int unsigned event_amount(input int counter);
    if (counter == CNT_SEARCHES) return cnt_search;
    if (counter == CNT_HITS) return cnt_res_push && cnt_res_hit;
    if (counter == CNT_ERR_RESULTS) return cnt_res_push && cnt_res_err;
    if (counter >= CNT_CMD_STATUS && counter < CNT_CMD_STATUS + NUM_STATUS)
      return cpl_count_valid && cpl_count_status == 4'(counter - CNT_CMD_STATUS);
    if (counter == CNT_MAINT_CMD) return cnt_maint_cmd;
    if (counter == CNT_CORRECTED) return cnt_corr;
    if (counter == CNT_UNCORR) return cnt_unc;
    if (counter == CNT_DROPPED) return cnt_dropped;
    if (counter == CNT_SCRUB_PASS) return cnt_scrub_pass;
    if (counter == CNT_REPAIRS) return cnt_repair;
    if (counter == CNT_STUCK) return cnt_stuck;
    if (counter == CNT_ACL_HITS) return cnt_res_push && cnt_res_acl_hit;
    if (counter == CNT_ACL_ERR_RESULTS) return cnt_res_push && cnt_res_acl_err;
    return 0;
  endfunction

  bit amount_log_on = 1'b0;
  always @(posedge clk) begin
    if (rst_n && amount_log_on)
      for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++)
        amount_log[tick][counter] = event_amount(counter);
  end

  function automatic longint unsigned amount_sum(input int counter, input int unsigned first,
                                                 input int unsigned last);
    longint unsigned sum = 0;
    for (int unsigned stamp = first; stamp <= last; stamp++)
      if (amount_log.exists(stamp)) sum += amount_log[stamp][counter];
    return sum > 32'hffff_ffff ? 32'hffff_ffff : sum;
  endfunction

  // A write with its address and data offered together, and a read whose
  // address is offered a given number of cycles later. Both channels are
  // idle on entry, so the write is taken in the first cycle and the read in
  // the cycle asked for.
  task automatic collide(input logic [11:0] write_addr, input logic [31:0] write_data,
                         input logic [11:0] read_addr, input int unsigned offset,
                         output logic [31:0] read_data, output int unsigned response_cycle,
                         output int unsigned read_cycle);
    bit aw_done, w_done, ar_done, b_done, r_done;
    int unsigned start;
    int unsigned guard;
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    b_done = 0;
    r_done = 0;
    guard = 0;
    @(negedge clk);
    start = tick;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    while (!(b_done && r_done)) begin
      s_axil_awvalid = !aw_done;
      s_axil_awaddr  = write_addr;
      s_axil_wvalid  = !w_done;
      s_axil_wdata   = write_data;
      s_axil_wstrb   = 4'hf;
      s_axil_arvalid = !ar_done && tick >= start + offset;
      s_axil_araddr  = read_addr;
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      if (s_axil_arvalid && s_axil_arready) begin
        ar_done = 1'b1;
        read_cycle = tick;
      end
      if (s_axil_bvalid && !b_done) begin
        b_done = 1'b1;
        response_cycle = tick;
        if (s_axil_bresp !== OKAY) fail($sformatf("write to %h answered %0d", write_addr,
                                                  s_axil_bresp));
      end
      if (s_axil_rvalid && !r_done) begin
        r_done = 1'b1;
        read_data = s_axil_rdata;
      end
      @(negedge clk);
      if (++guard > 300) begin
        fail("write and read side by side never finished");
        break;
      end
    end
    if (!(aw_done && w_done) || start + offset != read_cycle)
      fail($sformatf("side by side: write taken late or read taken in cycle %0d, not %0d",
                     read_cycle, start + offset));
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
  endtask

  // A read whose address cycle is returned
  task automatic read_stamped(input logic [11:0] addr, output logic [31:0] data,
                              output int unsigned read_cycle);
    int unsigned guard = 0;
    bit taken = 1'b0;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_rready  = 1'b1;
    forever begin
      @(posedge clk);
      if (s_axil_arvalid && s_axil_arready) begin
        read_cycle = tick;
        taken = 1'b1;
      end
      if (s_axil_rvalid) begin
        data = s_axil_rdata;
        if (s_axil_rresp !== OKAY) fail($sformatf("read of %h answered %0d", addr, s_axil_rresp));
        break;
      end
      @(negedge clk);
      if (taken) s_axil_arvalid = 1'b0;
      if (++guard > 100) begin
        fail("stamped read never answered");
        break;
      end
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  endtask

  // What a read in cycle read_cycle returns, from the access timing rule
  function automatic bit sees_write(input int unsigned read_cycle, input int unsigned response_cycle,
                                    input bit late);
    return late ? read_cycle >= response_cycle : read_cycle + 1 >= response_cycle;
  endfunction

  // Fault queue model behind FAULT_HEAD, FAULT_STAT and fault_pop
  bit fault_model_on = 1'b0;
  logic [FAULT_KIND_BITS-1:0] fault_kinds[3] = '{2'd0, 2'd1, 2'd2};
  logic [30:0] fault_model[$];

  always @(posedge clk) begin
    if (fault_model_on) begin
      if (fault_pop && fault_model.size() != 0) void'(fault_model.pop_front());
      fault_valid <= fault_model.size() != 0;
      fault_count <= 5'(fault_model.size());
      {fault_kind, fault_bank, fault_way, fault_set} <= fault_model.size() != 0 ?
          fault_model[0] : '0;
    end
  end

  function automatic logic [31:0] head_word(input int unsigned index);
    if (index >= fault_model.size()) return 32'd0;
    return {1'b1, fault_model[index]};
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Class layouts and the reference enable check
  // Owner numbers 8 to 11 are ACL classes 0 to 3, and 12 to 15 name no class
  localparam ACL_FIRST_OWNER = 8;

  typedef struct {
    int unsigned min_len[NUM_CLASSES];
    int unsigned max_len[NUM_CLASSES];
    int unsigned index_end[NUM_CLASSES];
    bit on[NUM_CLASSES];
    bit acl_on[NUM_ACL_CLASSES];
    bit acl_family[NUM_ACL_CLASSES];
    bit acl_proto[NUM_ACL_CLASSES];
    bit acl_dport[NUM_ACL_CLASSES];
    bit acl_sport[NUM_ACL_CLASSES];
    int unsigned dst_min[NUM_ACL_CLASSES];
    int unsigned dst_max[NUM_ACL_CLASSES];
    int unsigned src_min[NUM_ACL_CLASSES];
    int unsigned src_max[NUM_ACL_CLASSES];
    bit owned[NUM_BANKS];
    int unsigned owner[NUM_BANKS];
  } layout_t;

  function automatic int unsigned banks_of(input layout_t layout, input int unsigned class_id);
    int unsigned count = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++)
    if (layout.owned[bank] && layout.owner[bank] == class_id) count++;
    return count;
  endfunction

  function automatic bit reference_pass(input layout_t layout);
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      bit v6;
      int unsigned width;
      int unsigned entry;
      int unsigned lo;
      int unsigned hi;
      bit shortest;
      if (!layout.on[class_id]) continue;
      v6 = class_id >= 4;
      lo = layout.min_len[class_id];
      hi = layout.max_len[class_id];
      width = v6 ? V6_BITS : V4_BITS;
      entry = !v6 ? V4_BITS : (hi <= V6_BITS / 2 ? V6_BITS / 2 : V6_BITS);
      if (lo == 0 || lo > hi || hi > width) return 1'b0;
      if (layout.index_end[class_id] < SET_BITS || layout.index_end[class_id] > entry) return 1'b0;
      shortest = 1'b1;
      for (int other = 0; other < NUM_CLASSES; other++) begin
        if (other == class_id || !layout.on[other] || (other >= 4) != v6) continue;
        if (layout.min_len[other] < lo) shortest = 1'b0;
        if (layout.min_len[other] <= hi && lo <= layout.max_len[other]) return 1'b0;
      end
      if (!shortest && layout.index_end[class_id] > lo) return 1'b0;
      if (v6 && lo <= V6_BITS / 2 && hi > V6_BITS / 2) return 1'b0;
      if (v6 && hi > V6_BITS / 2 && WAYS < 4) return 1'b0;
      if (banks_of(layout, class_id) == 0) return 1'b0;
    end
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++) begin
      int unsigned width;
      int unsigned banks;
      if (!layout.acl_on[acl]) continue;
      width = layout.acl_family[acl] ? V6_BITS : V4_BITS;
      banks = banks_of(layout, ACL_FIRST_OWNER + acl);
      if (layout.dst_min[acl] > layout.dst_max[acl] || layout.src_min[acl] > layout.src_max[acl])
        return 1'b0;
      if (layout.dst_max[acl] > width || layout.src_max[acl] > width) return 1'b0;
      if (banks == 0 || banks > 4) return 1'b0;
      if (layout.acl_family[acl] && layout.dst_min[acl] > 0 && layout.src_min[acl] > 0 &&
          (layout.dst_min[acl] > V6_BITS / 2 || layout.src_min[acl] > V6_BITS / 2))
        return 1'b0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int unsigned owner;
      if (!layout.owned[bank]) continue;
      owner = layout.owner[bank];
      if (owner < NUM_CLASSES && !layout.on[owner]) return 1'b0;
      if (owner >= ACL_FIRST_OWNER + NUM_ACL_CLASSES) return 1'b0;
      if (owner >= ACL_FIRST_OWNER && !layout.acl_on[owner-ACL_FIRST_OWNER]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [3:0] reference_acl_warn(input layout_t layout);
    logic [3:0] warn = 4'd0;
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++)
    warn[acl] = layout.acl_on[acl] && banks_of(layout, ACL_FIRST_OWNER + acl) < 4;
    return warn;
  endfunction

  function automatic logic [7:0] reference_density(input layout_t layout);
    logic [7:0] warn = 8'd0;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      int unsigned banks;
      int unsigned need;
      int unsigned base;
      int unsigned fixed_bits;
      bit v6;
      if (!layout.on[class_id]) continue;
      v6 = class_id >= 4;
      banks = banks_of(layout, class_id);
      need = !v6 ? 2 : (layout.max_len[class_id] <= V6_BITS / 2 ? 3 : 4);
      base = layout.min_len[class_id] > layout.index_end[class_id] ?
          layout.min_len[class_id] : layout.index_end[class_id];
      fixed_bits = base >= SET_BITS ? base - SET_BITS : 0;
      if (banks < need) warn[class_id] = 1'b1;
      if (!((banks >= 3 && fixed_bits >= 3) || (banks == 2 && fixed_bits >= 7)))
        warn[class_id] = 1'b1;
    end
    return warn;
  endfunction

  function automatic layout_t empty_layout();
    layout_t layout;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      layout.min_len[class_id] = 0;
      layout.max_len[class_id] = 0;
      layout.index_end[class_id] = 0;
      layout.on[class_id] = 1'b0;
    end
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++) begin
      layout.acl_on[acl] = 1'b0;
      layout.acl_family[acl] = 1'b0;
      layout.acl_proto[acl] = 1'b0;
      layout.acl_dport[acl] = 1'b0;
      layout.acl_sport[acl] = 1'b0;
      layout.dst_min[acl] = 0;
      layout.dst_max[acl] = 0;
      layout.src_min[acl] = 0;
      layout.src_max[acl] = 0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      layout.owned[bank] = 1'b0;
      layout.owner[bank] = 0;
    end
    return layout;
  endfunction

  function automatic void set_acl(inout layout_t layout, input int unsigned acl, input bit family,
                                  input int unsigned dst_min, input int unsigned dst_max,
                                  input int unsigned src_min, input int unsigned src_max);
    layout.acl_on[acl] = 1'b1;
    layout.acl_family[acl] = family;
    layout.dst_min[acl] = dst_min;
    layout.dst_max[acl] = dst_max;
    layout.src_min[acl] = src_min;
    layout.src_max[acl] = src_max;
    layout.acl_proto[acl] = $urandom_range(1);
    layout.acl_dport[acl] = $urandom_range(1);
    layout.acl_sport[acl] = $urandom_range(1);
  endfunction

  // A valid ACL class of a random family and ranges
  function automatic void random_acl(inout layout_t layout, input int unsigned acl);
    bit family;
    int unsigned width;
    int unsigned dst_min;
    int unsigned src_min;
    family = $urandom_range(1);
    width = family ? V6_BITS : V4_BITS;
    dst_min = $urandom_range(width);
    src_min = $urandom_range(width);
    if (family && dst_min > 0 && src_min > 0 && (dst_min > V6_BITS / 2 || src_min > V6_BITS / 2))
      case ($urandom_range(2))
        0: dst_min = 0;
        1: src_min = 0;
        default: begin
          dst_min = $urandom_range(V6_BITS / 2);
          src_min = $urandom_range(V6_BITS / 2);
        end
      endcase
    set_acl(layout, acl, family, dst_min, $urandom_range(dst_min, width), src_min,
            $urandom_range(src_min, width));
  endfunction

  function automatic void set_class(inout layout_t layout, input int unsigned class_id,
                                    input int unsigned lo, input int unsigned hi,
                                    input int unsigned index_end);
    layout.on[class_id] = 1'b1;
    layout.min_len[class_id] = lo;
    layout.max_len[class_id] = hi;
    layout.index_end[class_id] = index_end;
  endfunction

  function automatic void own(inout layout_t layout, input int unsigned bank,
                              input int unsigned class_id);
    layout.owned[bank] = 1'b1;
    layout.owner[bank] = class_id;
  endfunction

  // A layout that passes: two IPv4 classes, and two IPv6 classes where banks allow
  function automatic layout_t good_layout();
    layout_t layout = empty_layout();
`ifdef WTN_REDUCED
    set_class(layout, 0, 1, 5, 4);
    set_class(layout, 1, 6, 8, 6);
    set_class(layout, 4, 1, 4, 4);
    own(layout, 0, 0);
    own(layout, 1, 4);
    // Class 1 borrows nothing, so it needs a bank of its own
    layout.on[1] = 1'b0;
`else
    set_class(layout, 0, 1, 24, 24);
    set_class(layout, 1, 25, 32, 25);
    set_class(layout, 4, 1, 64, 48);
    set_class(layout, 5, 65, 128, 65);
    for (int bank = 0; bank < 3; bank++) own(layout, bank, 0);
    for (int bank = 3; bank < 5; bank++) own(layout, bank, 1);
    for (int bank = 5; bank < 8; bank++) own(layout, bank, 4);
    for (int bank = 8; bank < 12; bank++) own(layout, bank, 5);
`endif
    return layout;
  endfunction

  // Split [first, last] into parts ranges and place them in the given classes
  function automatic void split_range(inout layout_t layout, input int unsigned first,
                                      input int unsigned last, input int unsigned parts,
                                      input int unsigned class_ids[$], input int unsigned entry,
                                      input bit family_shortest);
    int unsigned cuts[$];
    int unsigned lo;
    int unsigned hi;
    while (cuts.size() < parts - 1) begin
      int unsigned cut;
      cut = $urandom_range(first, last - 1);
      if (!(cut inside {cuts})) cuts.push_back(cut);
    end
    cuts.sort();
    lo = first;
    for (int part = 0; part < parts; part++) begin
      int unsigned index_end;
      hi = (part == parts - 1) ? last : cuts[part];
      if (part == 0 && family_shortest) index_end = $urandom_range(SET_BITS, entry);
      else if (lo >= SET_BITS) index_end = $urandom_range(SET_BITS, lo);
      else index_end = SET_BITS;
      set_class(layout, class_ids[part], lo, hi, index_end);
      lo = hi + 1;
    end
  endfunction

  // Mostly well-formed layout, sometimes with one field disturbed
  function automatic layout_t random_layout();
    layout_t layout = empty_layout();
    int unsigned budget;
    int unsigned v4_classes;
    int unsigned v6_low;
    int unsigned v6_high;
    int unsigned ids[$];
    int unsigned enabled_ids[$];
    int unsigned free_banks[$];
    budget = NUM_BANKS < 6 ? NUM_BANKS : 6;
    v4_classes = $urandom_range(budget < 3 ? budget : 3);
    budget -= v4_classes;
    v6_low = $urandom_range(budget < 2 ? budget : 2);
    budget -= v6_low;
    v6_high = (WAYS < 4) ? 0 : $urandom_range(budget < 2 ? budget : 2);
    if (v4_classes != 0) begin
      ids = {0, 1, 2, 3};
      ids.shuffle();
      split_range(layout, 1, V4_BITS, v4_classes, ids, V4_BITS, 1'b1);
    end
    ids = {4, 5, 6, 7};
    ids.shuffle();
    if (v6_low != 0) split_range(layout, 1, V6_BITS / 2, v6_low, ids, V6_BITS / 2, 1'b1);
    if (v6_high != 0) begin
      int unsigned high_ids[$];
      for (int index = v6_low; index < 4; index++) high_ids.push_back(ids[index]);
      split_range(layout, V6_BITS / 2 + 1, V6_BITS, v6_high, high_ids, V6_BITS, v6_low == 0);
    end
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++)
    if (layout.on[class_id]) enabled_ids.push_back(class_id);
    for (int bank = 0; bank < NUM_BANKS; bank++) free_banks.push_back(bank);
    free_banks.shuffle();
    foreach (enabled_ids[index]) own(layout, free_banks.pop_front(), enabled_ids[index]);
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++) begin
      if (free_banks.size() == 0 || $urandom_range(2) != 0) continue;
      random_acl(layout, acl);
      own(layout, free_banks.pop_front(), ACL_FIRST_OWNER + acl);
      enabled_ids.push_back(ACL_FIRST_OWNER + acl);
    end
    while (free_banks.size() != 0) begin
      int unsigned bank;
      bank = free_banks.pop_front();
      if (enabled_ids.size() != 0 && $urandom_range(2) != 0)
        own(layout, bank, enabled_ids[$urandom_range(enabled_ids.size()-1)]);
    end
    if ($urandom_range(2) == 0) begin
      int unsigned class_id;
      int unsigned acl;
      class_id = $urandom_range(NUM_CLASSES - 1);
      acl = $urandom_range(NUM_ACL_CLASSES - 1);
      case ($urandom_range(
          10
      ))
        0: layout.min_len[class_id] = $urandom_range(V6_BITS);
        1: layout.max_len[class_id] = $urandom_range(V6_BITS + 1);
        2: layout.index_end[class_id] = $urandom_range(V6_BITS + 1);
        3: layout.on[class_id] = !layout.on[class_id];
        4: own(layout, $urandom_range(NUM_BANKS - 1), class_id);
        5: layout.dst_min[acl] = $urandom_range(V6_BITS + 1);
        6: layout.src_max[acl] = $urandom_range(V6_BITS + 1);
        7: layout.acl_on[acl] = !layout.acl_on[acl];
        8: layout.acl_family[acl] = !layout.acl_family[acl];
        9: own(layout, $urandom_range(NUM_BANKS - 1), ACL_FIRST_OWNER + $urandom_range(7));
        default: layout.src_min[acl] = $urandom_range(V6_BITS + 1);
      endcase
    end
    return layout;
  endfunction

  task automatic write_layout(input layout_t layout);
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++)
      write_expect(REG_CLASS_BASE + 12'(class_id * REG_CLASS_STRIDE), {
                   layout.on[class_id],
                   7'd0,
                   8'(layout.index_end[class_id]),
                   8'(layout.max_len[class_id]),
                   8'(layout.min_len[class_id])
                   }, OKAY);
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++) begin
      write_expect(12'h180 + 12'(16 * acl), {
                   layout.acl_on[acl],
                   27'd0,
                   layout.acl_sport[acl],
                   layout.acl_dport[acl],
                   layout.acl_proto[acl],
                   layout.acl_family[acl]
                   }, OKAY);
      write_expect(12'h188 + 12'(16 * acl), {
                   8'(layout.src_max[acl]),
                   8'(layout.src_min[acl]),
                   8'(layout.dst_max[acl]),
                   8'(layout.dst_min[acl])
                   }, OKAY);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++)
      write_expect(REG_OWNER_BASE + 12'(bank * 4), {
                   layout.owned[bank], 27'd0, 4'(layout.owner[bank])}, OKAY);
  endtask

  // The ACL class bus as the ACC fields of each class
  function automatic logic [ACC_BITS-1:0] acl_bus_word(input layout_t layout,
                                                       input int unsigned acl);
    logic [ACC_BITS-1:0] word = '0;
    word[ACC_ENABLED_BIT] = layout.acl_on[acl];
    word[ACC_FAMILY_BIT] = layout.acl_family[acl];
    word[ACC_PROTO_BIT] = layout.acl_proto[acl];
    word[ACC_DPORT_BIT] = layout.acl_dport[acl];
    word[ACC_SPORT_BIT] = layout.acl_sport[acl];
    word[ACC_DMIN_LSB+:8] = 8'(layout.dst_min[acl]);
    word[ACC_DMAX_LSB+:8] = 8'(layout.dst_max[acl]);
    word[ACC_SMIN_LSB+:8] = 8'(layout.src_min[acl]);
    word[ACC_SMAX_LSB+:8] = 8'(layout.src_max[acl]);
    return word;
  endfunction

  int unsigned layouts_passed = 0;
  int unsigned layouts_failed = 0;
  int unsigned layouts_warned = 0;
  int unsigned layouts_acl = 0;
  int unsigned layouts_acl_failed = 0;

  // Write a layout, enable, and compare with the reference
  task automatic try_layout(input layout_t layout, input string label);
    logic [31:0] value;
    bit pass;
    logic [7:0] density;
    logic [3:0] acl_warn;
    int unsigned clears_before;
    bit any_acl;
    pass = reference_pass(layout);
    density = reference_density(layout);
    acl_warn = reference_acl_warn(layout);
    any_acl = 1'b0;
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++) any_acl |= layout.acl_on[acl];
    if (pass) layouts_passed++;
    else layouts_failed++;
    if (density != 0 || acl_warn != 0) layouts_warned++;
    if (any_acl) layouts_acl++;
    if (any_acl && !pass) layouts_acl_failed++;
    write_expect(REG_CTRL, 32'd0, OKAY);
    write_layout(layout);
    clears_before = clear_requests;
    write_expect(REG_CTRL, 32'd1, OKAY);
    read_reg(REG_CTRL, value);
    if (value[0] != pass)
      fail($sformatf(
           "%s: CTRL.enable %0d after enable, check should give %0d", label, value[0], pass));
    read_reg(REG_STATUS, value);
    if (value[2] != !pass) fail($sformatf("%s: config_error %0d", label, value[2]));
    if (value[15:8] != density)
      fail($sformatf("%s: density_warn %h, expected %h", label, value[15:8], density));
    if (value[19:16] != acl_warn)
      fail($sformatf("%s: acl_density_warn %h, expected %h", label, value[19:16], acl_warn));
    if (value[31:20] != 0) fail($sformatf("%s: STATUS %h has reserved bits set", label, value));
    for (int acl = 0; acl < NUM_ACL_CLASSES; acl++)
    if (acl_class_cfg[acl*ACC_BITS+:ACC_BITS] !== acl_bus_word(layout, acl))
      fail($sformatf("%s: acl_class_cfg of class %0d is %h, expected %h", label, acl,
                     acl_class_cfg[acl*ACC_BITS+:ACC_BITS], acl_bus_word(layout, acl)));
    for (int bank = 0; bank < NUM_BANKS; bank++)
    if (bank_owner[bank*BO_BITS+:BO_BITS] !== {layout.owned[bank], 4'(layout.owner[bank])})
      fail($sformatf("%s: bank_owner of bank %0d is %h", label, bank,
                     bank_owner[bank*BO_BITS+:BO_BITS]));
    if (pass) begin
      wait_enabled();
      if (clear_requests != clears_before + 1)
        fail($sformatf("%s: %0d clear requests", label, clear_requests - clears_before));
      if (class_cfg[0*CC_BITS+:CC_BITS] !== {layout.on[0], 8'(layout.index_end[0]), 8'(layout.max_len[0]), 8'(layout.min_len[0])})
        fail("class_cfg bus differs from the register");
    end else begin
      repeat (10) @(posedge clk);
      if (enabled) fail($sformatf("%s: enabled after a failed check", label));
      if (clear_requests != clears_before)
        fail($sformatf("%s: clear request after a failed check", label));
    end
  endtask

  task automatic wait_enabled();
    int unsigned waited = 0;
    while (!enabled) begin
      @(posedge clk);
      if (++waited > 10 * SWEEP_CYCLES + 100) begin
        fail("enabled never rose");
        return;
      end
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        fail("ready or valid during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_clear();
  endtask

  // Register table for the generic checks
  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_MIXED
  } access_t;
  typedef struct {
    logic [11:0] addr;
    access_t access;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } reg_t;
  reg_t reg_table[$];

  function automatic void add_reg(input logic [11:0] addr, input access_t access,
                                  input logic [31:0] reset_value, input logic [31:0] mask);
    reg_t entry;
    entry.addr = addr;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.mask = mask;
    reg_table.push_back(entry);
  endfunction

  function automatic void build_table();
    logic [31:0] nh_mask;
    nh_mask = (32'd1 << NH_BITS) - 1;
    add_reg(REG_ID, ACC_RO, 32'h5754_4E01, 0);
    add_reg(REG_CTRL, ACC_RW, 0, 0);
    add_reg(REG_STATUS, ACC_RO, 32'h2, 0);
    add_reg(REG_PARAM0, ACC_RO, {8'(VRF_BITS), 8'(WAYS), 8'(SET_BITS), 8'(NUM_BANKS)}, 0);
    add_reg(REG_PARAM1, ACC_RO, {8'd12, 8'(NH_BITS), 16'(OVF_DEPTH)}, 0);
    add_reg(REG_IRQ_STATUS, ACC_MIXED, 0, 0);
    add_reg(REG_IRQ_ENABLE, ACC_RW, 0, 32'h7);
    add_reg(REG_SCRUB_RATE, ACC_RW, 256, 32'hffff_ffff);
    add_reg(REG_FAULT_STAT, ACC_RO, 0, 0);
    add_reg(REG_FAULT_HEAD, ACC_RO, 0, 0);
    add_reg(REG_FAULT_POP, ACC_WO, 0, 0);
    add_reg(REG_DEF_ADDR, ACC_RW, 0, 32'h1_ffff);
    add_reg(REG_DEF_DATA, ACC_RW, 0, 32'h8000_0000 | nh_mask);
    add_reg(REG_DEF_CMD, ACC_WO, 0, 0);
    add_reg(REG_DEF_STATUS, ACC_RO, 0, 0);
    add_reg(REG_CNT_CLEAR, ACC_WO, 0, 0);
    add_reg(REG_OVF_COUNT, ACC_RO, 0, 0);
    add_reg(REG_VERSION, ACC_RO, 32'h0001_0000, 0);
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      add_reg(REG_CLASS_BASE + 12'(16 * class_id), ACC_RW, 0, 32'h80ff_ffff);
      add_reg(REG_CLASS_BASE + 12'(16 * class_id + 4), ACC_RO, 0, 0);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++)
    add_reg(REG_OWNER_BASE + 12'(4 * bank), ACC_RW, 0, 32'h8000_000f);
    for (int counter = 0; counter < 18; counter++)
    add_reg(REG_CNT_BASE + 12'(4 * counter), ACC_RO, 0, 0);

    // ACL registers
    add_reg(12'h04C, ACC_RO, 0, 0);
    add_reg(12'h050, ACC_RO, {16'(ACL_OVF_DEPTH), 8'(RANGE_CHECKERS), 8'(ACL_ID_BITS)}, 0);
    for (int acl = 0; acl < 4; acl++) begin
      add_reg(12'h180 + 12'(16 * acl), ACC_RW, 0, 32'h8000_000f);
      add_reg(12'h184 + 12'(16 * acl), ACC_RO, 0, 0);
      add_reg(12'h188 + 12'(16 * acl), ACC_RW, 0, 32'hffff_ffff);
    end
    for (int number = 0; number < RANGE_CHECKERS; number++) begin
      add_reg(12'h400 + 12'(4 * number), ACC_RW, 32'h0000_ffff, 32'hffff_ffff);
      add_reg(12'h480 + 12'(4 * number), ACC_RW, 32'h0000_ffff, 32'hffff_ffff);
    end
  endfunction

  // C register header, looked up by macro name
  function automatic longint unsigned hdr(input string name);
    int found;
    longint unsigned value;
    value = csr_header_value(name, found);
    if (found == 0) fail($sformatf("sw/wtn_regs.h has no %s", name));
    return value;
  endfunction

  function automatic logic [11:0] hdr_reg(input string name, input int argument);
    int found;
    int unsigned value;
    value = csr_header_array(name, argument, found);
    if (found == 0) fail($sformatf("sw/wtn_regs.h has no %s(n)", name));
    return 12'(value);
  endfunction

  function automatic void check_value(input string name, input longint unsigned want);
    longint unsigned value;
    value = hdr(name);
    if (value != want) fail($sformatf("%s is 0x%0h, expected 0x%0h", name, value, want));
  endfunction

  // A field as its mask macro, and its shift macro when wider than a bit
  function automatic void check_field(input string mask_name, input string shift_name,
                                      input int lsb, input int width);
    longint unsigned mask;
    mask = ((64'd1 << width) - 1) << lsb;
    check_value(mask_name, mask);
    if (shift_name != "") check_value(shift_name, lsb);
  endfunction

  function automatic void check_array(input string name, input int argument,
                                      input int unsigned want);
    logic [11:0] value;
    value = hdr_reg(name, argument);
    if (value != 12'(want))
      fail($sformatf("%s(%0d) is 0x%03h, expected 0x%03h", name, argument, value, want));
  endfunction

  string plain_registers[] = '{
      "WTN_REG_ID",
      "WTN_REG_CTRL",
      "WTN_REG_STATUS",
      "WTN_REG_PARAM0",
      "WTN_REG_PARAM1",
      "WTN_REG_IRQ_STATUS",
      "WTN_REG_IRQ_ENABLE",
      "WTN_REG_SCRUB_RATE",
      "WTN_REG_FAULT_STAT",
      "WTN_REG_FAULT_HEAD",
      "WTN_REG_FAULT_POP",
      "WTN_REG_DEF_ADDR",
      "WTN_REG_DEF_DATA",
      "WTN_REG_DEF_CMD",
      "WTN_REG_DEF_STATUS",
      "WTN_REG_CNT_CLEAR",
      "WTN_REG_OVF_COUNT",
      "WTN_REG_VERSION",
      "WTN_REG_ACL_OVF_COUNT",
      "WTN_REG_PARAM2"
  };

  // The header against the register tables of the specification
  task automatic check_header();
    check_value("WTN_REG_ACL_OVF_COUNT", 'h04C);
    check_value("WTN_REG_PARAM2", 'h050);
    check_value("WTN_REG_VERSION", 'h048);
    check_value("WTN_VERSION_VALUE", 'h0001_0000);
    check_value("WTN_NUM_ACL_CLASSES", 4);
    check_value("WTN_ACL_OWNER_BASE", 8);
    check_value("WTN_ACL_MIN_BANKS", 4);
    check_value("WTN_ACL_MAX_BANKS", 4);
    check_value("WTN_RANGE_RESET", 'h0000_ffff);
    check_value("WTN_NUM_COUNTERS", 16);
    check_value("WTN_CNT_ACL_HITS", 16);
    check_value("WTN_CNT_ACL_ERR_RESULTS", 17);
    check_value("WTN_NUM_COUNTERS_ACL", 18);
    check_value("WTN_OP_ACL_INSERT", 7);
    check_value("WTN_OP_ACL_DELETE", 8);
    check_value("WTN_OP_ACL_MODIFY", 9);
    check_value("WTN_OP_FLUSH_ACL", 10);
    check_value("WTN_SPEC_ANY", 0);
    check_value("WTN_SPEC_EXACT", 1);
    check_value("WTN_SPEC_RANGE", 2);
    check_value("WTN_AOE_BEATS", 7);
    check_value("WTN_SLOT_TYPE_ACL_V4", 1);
    check_value("WTN_SLOT_TYPE_ACL_V6_SHORT", 2);
    check_value("WTN_SLOT_TYPE_ACL_V6_DST", 3);
    check_value("WTN_SLOT_TYPE_ACL_V6_SRC", 4);
    check_value("WTN_ADATA_RESULT_SHIFT", 0);

    check_field("WTN_STATUS_DENSITY_MASK", "WTN_STATUS_DENSITY_SHIFT", 8, 8);
    check_field("WTN_STATUS_ACL_DENSITY_MASK", "WTN_STATUS_ACL_DENSITY_SHIFT", 16, 4);
    check_field("WTN_PARAM2_ACL_ID_BITS_MASK", "WTN_PARAM2_ACL_ID_BITS_SHIFT", 0, 8);
    check_field("WTN_PARAM2_RANGE_CHECKERS_MASK", "WTN_PARAM2_RANGE_CHECKERS_SHIFT", 8, 8);
    check_field("WTN_PARAM2_ACL_OVF_DEPTH_MASK", "WTN_PARAM2_ACL_OVF_DEPTH_SHIFT", 16, 16);
    check_field("WTN_ACL_CFG_FAMILY", "", 0, 1);
    check_field("WTN_ACL_CFG_EXACT_PROTO", "", 1, 1);
    check_field("WTN_ACL_CFG_EXACT_DPORT", "", 2, 1);
    check_field("WTN_ACL_CFG_EXACT_SPORT", "", 3, 1);
    check_field("WTN_ACL_CFG_ENABLED", "", 31, 1);
    check_field("WTN_ACL_LEN_DST_MIN_MASK", "WTN_ACL_LEN_DST_MIN_SHIFT", 0, 8);
    check_field("WTN_ACL_LEN_DST_MAX_MASK", "WTN_ACL_LEN_DST_MAX_SHIFT", 8, 8);
    check_field("WTN_ACL_LEN_SRC_MIN_MASK", "WTN_ACL_LEN_SRC_MIN_SHIFT", 16, 8);
    check_field("WTN_ACL_LEN_SRC_MAX_MASK", "WTN_ACL_LEN_SRC_MAX_SHIFT", 24, 8);
    check_field("WTN_OWNER_CLASS_MASK", "WTN_OWNER_CLASS_SHIFT", 0, 4);
    check_field("WTN_OWNER_OWNED", "", 31, 1);
    check_field("WTN_RANGE_LO_MASK", "WTN_RANGE_LO_SHIFT", 0, 16);
    check_field("WTN_RANGE_HI_MASK", "WTN_RANGE_HI_SHIFT", 16, 16);
    check_field("WTN_HDR_TABLE_MASK", "WTN_HDR_TABLE_SHIFT", 32, 16);
    check_field("WTN_ARULE_DST_LEN_MASK", "WTN_ARULE_DST_LEN_SHIFT", 56, 8);
    check_field("WTN_ARULE_SRC_LEN_MASK", "WTN_ARULE_SRC_LEN_SHIFT", 48, 8);
    check_field("WTN_ARULE_PROTO_MASK", "WTN_ARULE_PROTO_SHIFT", 40, 8);
    check_field("WTN_ARULE_PROTO_KIND_MASK", "WTN_ARULE_PROTO_KIND_SHIFT", 36, 2);
    check_field("WTN_ARULE_DPORT_KIND_MASK", "WTN_ARULE_DPORT_KIND_SHIFT", 34, 2);
    check_field("WTN_ARULE_SPORT_KIND_MASK", "WTN_ARULE_SPORT_KIND_SHIFT", 32, 2);
    check_field("WTN_ARULE_DPORT_MASK", "WTN_ARULE_DPORT_SHIFT", 16, 16);
    check_field("WTN_ARULE_SPORT_MASK", "WTN_ARULE_SPORT_SHIFT", 0, 16);
    check_field("WTN_ADATA_PRIO_MASK", "WTN_ADATA_PRIO_SHIFT", 48, 16);
    check_field("WTN_LOC_OVERFLOW", "", 63, 1);
    check_field("WTN_LOC_ACL", "", 62, 1);
    check_field("WTN_AOE_VALID", "", 63, 1);
    check_field("WTN_AOE_FAMILY", "", 62, 1);
    check_field("WTN_AOE_TABLE_MASK", "WTN_AOE_TABLE_SHIFT", 32, 16);

    for (int acl = 0; acl < 4; acl++) begin
      check_array("WTN_REG_ACL_CFG", acl, 'h180 + 16 * acl);
      check_array("WTN_REG_ACL_OCC", acl, 'h184 + 16 * acl);
      check_array("WTN_REG_ACL_LEN", acl, 'h188 + 16 * acl);
      check_array("WTN_OWNER_ACL_CLASS", acl, 8 + acl);
    end
    for (int number = 0; number < 32; number++) begin
      check_array("WTN_REG_SRC_RANGE", number, 'h400 + 4 * number);
      check_array("WTN_REG_DST_RANGE", number, 'h480 + 4 * number);
    end
    for (int counter = 0; counter < 18; counter++)
    check_array("WTN_REG_COUNTER", counter, 'h300 + 4 * counter);
    for (int bank = 0; bank < 16; bank++) check_array("WTN_REG_BANK_OWNER", bank, 'h200 + 4 * bank);

    // Every register of the table is named by the header
    foreach (reg_table[index]) begin
      logic [11:0] addr;
      bit named;
      addr = reg_table[index].addr;
      named = 1'b0;
      for (int item = 0; item < 32 && !named; item++)
      named = addr == hdr_reg("WTN_REG_CLASS_CFG", item % 8) ||
          addr == hdr_reg("WTN_REG_CLASS_OCC", item % 8) ||
          addr == hdr_reg("WTN_REG_ACL_CFG", item % 4) ||
          addr == hdr_reg("WTN_REG_ACL_OCC", item % 4) ||
          addr == hdr_reg("WTN_REG_ACL_LEN", item % 4) ||
          addr == hdr_reg("WTN_REG_BANK_OWNER", item % 16) ||
          addr == hdr_reg("WTN_REG_COUNTER", item % 18) ||
          addr == hdr_reg("WTN_REG_SRC_RANGE", item) || addr == hdr_reg("WTN_REG_DST_RANGE", item);
      foreach (plain_registers[item]) if (addr == 12'(hdr(plain_registers[item]))) named = 1'b1;
      if (!named) fail($sformatf("register %03h has no offset macro in sw/wtn_regs.h", addr));
    end
  endtask


  // Decoded through the header fields
  function automatic int unsigned field_of(input logic [31:0] data, input string field);
    return 32'((64'(data) & hdr({field, "_MASK"})) >> hdr({field, "_SHIFT"}));
  endfunction

  // ACL layouts that pass, for the cases below to break one rule at a time
  localparam SPARE_BANK = NUM_BANKS - 1;

  function automatic layout_t acl_base();
    layout_t layout;
`ifdef WTN_REDUCED
    layout = empty_layout();
    set_acl(layout, 0, 1'b0, 0, V4_BITS, 0, V4_BITS);
    own(layout, 0, ACL_FIRST_OWNER);
    own(layout, 1, ACL_FIRST_OWNER);
`else
    layout = good_layout();
    set_acl(layout, 0, 1'b0, 24, 32, 0, 32);
    for (int bank = 12; bank < 16; bank++) own(layout, bank, ACL_FIRST_OWNER);
`endif
    return layout;
  endfunction

  // The banks of ACL class 0 in acl_base
  function automatic int unsigned acl_base_first();
    return NUM_BANKS > 4 ? NUM_BANKS - 4 : 0;
  endfunction

  task automatic acl_case(input layout_t layout, input string label, input bit want_pass,
                          input logic [3:0] want_warn);
    if (reference_pass(layout) != want_pass)
      fail($sformatf("%s: reference check gives %0d, the case needs %0d", label,
                     reference_pass(layout), want_pass));
    if (reference_acl_warn(layout) != want_warn)
      fail($sformatf("%s: reference warn %h, the case needs %h", label, reference_acl_warn(layout),
                     want_warn));
    try_layout(layout, label);
  endtask

  task automatic acl_enable_cases();
    layout_t layout;
    logic [3:0] base_warn;
    int unsigned first;
    first = acl_base_first();
    base_warn = NUM_BANKS >= 16 ? 4'b0000 : 4'b0001;

    layout = acl_base();
    acl_case(layout, "ACL class on its banks", 1'b1, base_warn);

    // Ranges
    layout = acl_base();
    layout.dst_min[0] = V4_BITS / 2 + 1;
    layout.dst_max[0] = V4_BITS / 2;
    acl_case(layout, "ACL dst_min above dst_max", 1'b0, base_warn);
    layout = acl_base();
    layout.src_min[0] = V4_BITS / 2 + 1;
    layout.src_max[0] = V4_BITS / 2;
    acl_case(layout, "ACL src_min above src_max", 1'b0, base_warn);
    layout = acl_base();
    layout.dst_min[0] = V4_BITS + 1;
    layout.dst_max[0] = V4_BITS + 1;
    acl_case(layout, "IPv4 ACL destination above V4_BITS", 1'b0, base_warn);
    layout = acl_base();
    layout.src_min[0] = V4_BITS + 1;
    layout.src_max[0] = V4_BITS + 1;
    acl_case(layout, "IPv4 ACL source above V4_BITS", 1'b0, base_warn);
    layout = acl_base();
    layout.dst_max[0] = V4_BITS + 1;
    acl_case(layout, "IPv4 ACL dst_max above V4_BITS", 1'b0, base_warn);
    layout = acl_base();
    set_acl(layout, 0, 1'b0, V4_BITS, V4_BITS, V4_BITS, V4_BITS);
    acl_case(layout, "IPv4 ACL class of host rules only", 1'b1, base_warn);

    // IPv6 ranges and stored shapes
    layout = acl_base();
    set_acl(layout, 0, 1'b1, 0, V6_BITS, 0, V6_BITS);
    acl_case(layout, "IPv6 ACL class of every length", 1'b1, base_warn);
    layout.dst_max[0] = V6_BITS + 1;
    acl_case(layout, "IPv6 ACL dst_max above V6_BITS", 1'b0, base_warn);
    layout.dst_max[0] = V6_BITS;
    layout.src_max[0] = V6_BITS + 1;
    acl_case(layout, "IPv6 ACL src_max above V6_BITS", 1'b0, base_warn);
    layout = acl_base();
    set_acl(layout, 0, 1'b1, 1, V6_BITS, V6_BITS / 2 + 1, V6_BITS);
    acl_case(layout, "IPv6 ACL class with no shape (source long)", 1'b0, base_warn);
    set_acl(layout, 0, 1'b1, V6_BITS / 2 + 1, V6_BITS, 1, V6_BITS);
    acl_case(layout, "IPv6 ACL class with no shape (destination long)", 1'b0, base_warn);
    set_acl(layout, 0, 1'b1, V6_BITS / 2, V6_BITS, V6_BITS / 2, V6_BITS);
    acl_case(layout, "IPv6 ACL class of short shapes", 1'b1, base_warn);
    set_acl(layout, 0, 1'b1, 0, V6_BITS, V6_BITS, V6_BITS);
    acl_case(layout, "IPv6 ACL class of source hosts", 1'b1, base_warn);
    set_acl(layout, 0, 1'b1, V6_BITS, V6_BITS, 0, 0);
    acl_case(layout, "IPv6 ACL class of destination hosts", 1'b1, base_warn);
    set_acl(layout, 0, 1'b0, V4_BITS / 2 + 1, V4_BITS, V4_BITS / 2 + 1, V4_BITS);
    acl_case(layout, "IPv4 ACL class with both minimums past the half", 1'b1, base_warn);

    // Banks
    layout = acl_base();
    for (int bank = first; bank < NUM_BANKS; bank++) layout.owned[bank] = 1'b0;
    acl_case(layout, "ACL class without a bank", 1'b0, 4'b0001);
    layout = acl_base();
    for (int count = 1; count < 4 && count < NUM_BANKS; count++) begin
      for (int bank = first + count; bank < NUM_BANKS; bank++) layout.owned[bank] = 1'b0;
      acl_case(layout, $sformatf("ACL class on %0d banks", count), 1'b1, 4'b0001);
      layout = acl_base();
    end
`ifndef WTN_REDUCED
    own(layout, first - 1, ACL_FIRST_OWNER);
    acl_case(layout, "ACL class on five banks", 1'b0, 4'b0000);
    layout = acl_base();
    own(layout, 3, ACL_FIRST_OWNER + 1);
    own(layout, 4, ACL_FIRST_OWNER + 1);
    set_acl(layout, 1, 1'b1, 0, 0, 0, 0);
    acl_case(layout, "route class whose banks went to an ACL class", 1'b0, 4'b0010);
`endif
    for (int owner = 12; owner < 16; owner++) begin
      layout = acl_base();
      own(layout, SPARE_BANK, owner);
      acl_case(layout, $sformatf("bank owned by class %0d", owner), 1'b0, 4'b0001);
      layout.owned[SPARE_BANK] = 1'b0;
      acl_case(layout, $sformatf("unowned bank naming class %0d", owner), 1'b1, 4'b0001);
    end
    layout = acl_base();
    own(layout, SPARE_BANK, ACL_FIRST_OWNER + 2);
    layout.dst_min[2] = 1;
    layout.dst_max[2] = 2;
    acl_case(layout, "bank owned by a disabled ACL class", 1'b0, 4'b0001);

    // Disabled classes are not checked, and ACL classes may overlap
    layout = acl_base();
    layout.dst_min[3] = 200;
    layout.dst_max[3] = 3;
    layout.acl_family[3] = 1'b1;
    acl_case(layout, "disabled ACL class with bad fields", 1'b1, base_warn);
    layout = acl_base();
    set_acl(layout, 1, 1'b0, layout.dst_min[0], layout.dst_max[0], layout.src_min[0],
            layout.src_max[0]);
    own(layout, SPARE_BANK, ACL_FIRST_OWNER + 1);
    acl_case(layout, "two ACL classes with one range", 1'b1, 4'b0011);
    for (int acl = 0; acl < 4; acl++) begin
      layout = acl_base();
      for (int bank = first; bank < NUM_BANKS; bank++) layout.owner[bank] = ACL_FIRST_OWNER + acl;
      layout.acl_on[0] = 1'b0;
      set_acl(layout, acl, 1'b1, 0, V6_BITS, 0, V6_BITS / 2);
      acl_case(layout, $sformatf("IPv6 ACL class %0d alone", acl), 1'b1,
               NUM_BANKS >= 16 ? 4'b0000 : 4'(1 << acl));
    end
  endtask

  function automatic bit is_mapped(input logic [11:0] addr);
    foreach (reg_table[index]) if (reg_table[index].addr == {addr[11:2], 2'b00}) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_default_idle();
    logic [31:0] value;
    int unsigned waited = 0;
    forever begin
      read_reg(REG_DEF_STATUS, value);
      if (!value[0]) break;
      if (++waited > 200) begin
        fail("default access stays busy");
        break;
      end
    end
  endtask

  task automatic default_access(input bit write, input bit family, input int unsigned vrf,
                                input logic [NH_BITS-1:0] nh, input bit valid);
    write_expect(REG_DEF_ADDR, {15'd0, family, 16'(vrf)}, OKAY);
    if (write) write_expect(REG_DEF_DATA, {valid, 31'(nh)}, OKAY);
    write_expect(REG_DEF_CMD, write ? 32'd2 : 32'd1, OKAY);
    wait_default_idle();
  endtask

  initial begin
    logic [31:0] value;
    logic [1:0] resp;
    layout_t layout;
    build_table();
    check_header();
    if (FAULT_UNCORR !== fault_kinds[0] || FAULT_STUCK !== fault_kinds[1] ||
        FAULT_FLUSH !== fault_kinds[2] || CNT_STUCK != 15 || NUM_COUNTERS != 16 ||
        CNT_ACL_HITS != 16 || CNT_ACL_ERR_RESULTS != 17 || NUM_COUNTERS_ACL != 18)
      fail("fault kinds or counter numbers differ from the register tables");
    for (int family = 0; family < 2; family++)
    for (int vrf = 0; vrf < VRFS; vrf++) begin
      def_nh[family][vrf] = '0;
      def_valid[family][vrf] = 1'b0;
      def_err[family][vrf] = ERR_NONE;
    end

    // Reset, then a read in the first cycle after it
    do_reset();
    axil_read(REG_ID, value, resp);
    expect_equal("ID right after reset", value, ID_VALUE);
    if (range_cfg !== {2 * RANGE_CHECKERS{32'h0000_ffff}})
      fail($sformatf("range_cfg %h after reset", range_cfg));
    if (acl_class_cfg !== '0) fail("acl_class_cfg not zero after reset");

    // Reset values and access types, with the init sweep still running
    foreach (reg_table[index]) begin
      axil_read(reg_table[index].addr, value, resp);
      if (resp !== OKAY) fail($sformatf("read of %h answered %0d", reg_table[index].addr, resp));
      expect_equal($sformatf("reset value of %h", reg_table[index].addr), value,
                   reg_table[index].reset_value);
    end
    foreach (reg_table[index]) begin
      logic [31:0] random_value;
      logic [11:0] addr;
      addr = reg_table[index].addr;
      random_value = $urandom();
      case (reg_table[index].access)
        ACC_RO: begin
          write_expect(addr, random_value, SLVERR);
          if (addr != REG_STATUS) read_expect(addr, reg_table[index].reset_value);
          else begin
            // The other STATUS bits follow the inputs; these two are reset state
            read_reg(addr, random_value);
            if (random_value[2] || random_value[4])
              fail($sformatf("STATUS %08h after reset, config_error and enabled must be 0",
                             random_value));
          end
        end
        ACC_RW: begin
          if (addr == REG_CTRL) continue;
          write_expect(addr, random_value, OKAY);
          read_expect(addr, random_value & reg_table[index].mask);
          write_expect(addr, ~random_value, OKAY);
          read_expect(addr, ~random_value & reg_table[index].mask);
          // A strobe low refuses the whole write
          axil_write(addr, random_value, 4'($urandom_range(14)), resp);
          if (resp !== SLVERR)
            fail($sformatf("partial strobe write to %h answered %0d", addr, resp));
          read_expect(addr, ~random_value & reg_table[index].mask);
          write_expect(addr, reg_table[index].reset_value, OKAY);
        end
        ACC_WO: begin
          if (addr == REG_DEF_CMD) continue;
          write_expect(addr, 32'd0, OKAY);
          read_expect(addr, 32'd0);
        end
        default: ;
      endcase
    end
    if (scrub_rate != 32'd256) fail("scrub_rate output lost its reset value");

    // Unmapped addresses
    for (int probe = 0; probe < 1100; probe++) begin
      logic [11:0] addr;
      addr = (probe < 1024) ? 12'(probe * 4) : 12'($urandom());
      if (is_mapped(addr)) continue;
      axil_read(addr, value, resp);
      if (resp !== DECERR || value !== 32'd0)
        fail($sformatf("read of unmapped %h answered %0d", addr, resp));
      axil_write(addr, $urandom(), 4'hf, resp);
      if (resp !== DECERR) fail($sformatf("write to unmapped %h answered %0d", addr, resp));
    end

    // Default window waits for the init sweep
    write_expect(REG_DEF_ADDR, 32'd1, OKAY);
    write_expect(REG_DEF_CMD, 32'd1, OKAY);
    repeat (40) begin
      @(posedge clk);
      if (csr_mq_valid) fail("default access issued before init_done");
    end
    read_expect(REG_DEF_STATUS, 32'd1);
    write_expect(REG_DEF_CMD, 32'd1, SLVERR);
    @(negedge clk);
    init_done = 1'b1;
    wait_default_idle();
    if (def_reads != 1) fail("the default read before init was not issued once");
    read_expect(REG_STATUS, 32'h3);

    // Default writes and reads through the maintenance model
    for (int trial = 0; trial < 60; trial++) begin
      bit family;
      int unsigned vrf;
      logic [NH_BITS-1:0] nh;
      bit valid;
      family = $urandom_range(1);
      vrf = $urandom_range(VRFS - 1);
      nh = NH_BITS'($urandom());
      valid = $urandom_range(1);
      if ($urandom_range(1) == 0) begin
        default_access(1'b1, family, vrf, nh, valid);
      end else begin
        def_err[family][vrf] = 2'($urandom_range(2));
        default_access(1'b0, family, vrf, '0, 1'b0);
        read_expect(REG_DEF_DATA, {def_valid[family][vrf], 31'(def_nh[family][vrf])});
        read_expect(REG_DEF_STATUS, {29'd0, def_err[family][vrf], 1'b0});
      end
    end
    if (def_reads < 10 || def_writes < 10) fail("too few default accesses");

    // Default command refusals
    write_expect(REG_DEF_ADDR, 32'(VRFS), OKAY);
    write_expect(REG_DEF_CMD, 32'd1, SLVERR);
    write_expect(REG_DEF_ADDR, 32'hffff, OKAY);
    write_expect(REG_DEF_CMD, 32'd2, SLVERR);
    write_expect(REG_DEF_ADDR, 32'd0, OKAY);
    write_expect(REG_DEF_CMD, 32'd0, SLVERR);
    write_expect(REG_DEF_CMD, 32'd3, SLVERR);
    ready_percent = 0;
    write_expect(REG_DEF_CMD, 32'd1, OKAY);
    write_expect(REG_DEF_CMD, 32'd2, SLVERR);
    read_reg(REG_DEF_STATUS, value);
    if (!value[0]) fail("DEF_STATUS.busy low while the request waits");

    // The window is held while the access waits
    write_expect(REG_DEF_ADDR, 32'(VRFS + 1), SLVERR);
    write_expect(REG_DEF_DATA, 32'h8000_0123, SLVERR);
    read_expect(REG_DEF_ADDR, 32'd0);
    ready_percent = 60;
    wait_default_idle();
    read_expect(REG_DEF_DATA, {def_valid[0][0], 31'(def_nh[0][0])});

    // Enable with the reset layout, which the register checks above changed
    write_expect(REG_CTRL, 32'd1, OKAY);
    wait_enabled();
    if (clear_requests != 1) fail("no clear request after a layout change");
    read_expect(REG_STATUS, 32'h11);
    write_expect(REG_CLASS_BASE, 32'h8000_0101, SLVERR);
    write_expect(REG_OWNER_BASE, 32'h8000_0000, SLVERR);
    try_layout(good_layout(), "good layout");
    read_expect(REG_STATUS, {16'd0, reference_density(good_layout()), 8'h11});

    // A second enable without a layout change clears nothing
    write_expect(REG_CTRL, 32'd0, OKAY);
    if (enabled) fail("enabled stayed up after CTRL.enable was cleared");
    write_expect(REG_CTRL, 32'd1, OKAY);
    wait_enabled();
    if (clear_requests != 2) fail("second enable cleared the table again");

    // Disable and enable again before the requested sweep has started
    write_expect(REG_CTRL, 32'd0, OKAY);
    write_expect(REG_CLASS_BASE + 12'h30, 32'd0, OKAY);
    sweep_delay = 40;
    write_expect(REG_CTRL, 32'd1, OKAY);
    write_expect(REG_CTRL, 32'd0, OKAY);
    write_expect(REG_CTRL, 32'd1, OKAY);
    if (!sweeping && enabled) fail("enabled ahead of the pending sweep");
    wait_enabled();
    sweep_delay = 4;
    if (clear_requests != 3) fail("the pending clear was requested again or lost");

    // An ACL class write marks the layout changed, and a range number write does not
    for (int trial = 0; trial < 3; trial++) begin
      int unsigned clears;
      write_expect(REG_CTRL, 32'd0, OKAY);
      case (trial)
        0: write_expect(hdr_reg("WTN_REG_ACL_CFG", 3), 32'd0, OKAY);
        1: write_expect(hdr_reg("WTN_REG_ACL_LEN", 1), 32'd0, OKAY);
        default: begin
          write_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0400_07ff, OKAY);
          write_expect(hdr_reg("WTN_REG_DST_RANGE", 0), 32'h17d4_1770, OKAY);
        end
      endcase
      clears = clear_requests;
      write_expect(REG_CTRL, 32'd1, OKAY);
      wait_enabled();
      if (clear_requests != clears + (trial < 2))
        fail($sformatf("%0d clears after an enable following write %0d", clear_requests - clears,
                       trial));
    end
    write_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0000_ffff, OKAY);
    write_expect(hdr_reg("WTN_REG_DST_RANGE", 0), 32'h0000_ffff, OKAY);

    // Class writes refused while enabled, busy or with the pipe in use; the range
    // checkers are taken in every one of these states
    write_expect(REG_CLASS_BASE + 12'h10, 32'd0, SLVERR);
    for (int acl = 0; acl < 4; acl++) begin
      write_expect(hdr_reg("WTN_REG_ACL_CFG", acl), 32'h8000_000f, SLVERR);
      write_expect(hdr_reg("WTN_REG_ACL_LEN", acl), 32'h2020_1810, SLVERR);
    end
    write_expect(hdr_reg("WTN_REG_BANK_OWNER", 0), {1'b1, 27'd0, 4'd8}, SLVERR);
    write_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0050_0010, OKAY);
    read_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0050_0010);
    write_expect(REG_CTRL, 32'd0, OKAY);
    @(negedge clk);
    cmd_busy = 1'b1;
    read_expect(REG_STATUS, {16'd0, reference_density(good_layout()), 8'h01});
    write_expect(REG_CLASS_BASE + 12'h10, 32'd0, SLVERR);
    write_expect(REG_OWNER_BASE, 32'd0, SLVERR);
    write_expect(hdr_reg("WTN_REG_ACL_CFG", 1), 32'h8000_0001, SLVERR);
    write_expect(hdr_reg("WTN_REG_ACL_LEN", 3), 32'h0808_0808, SLVERR);
    write_expect(hdr_reg("WTN_REG_DST_RANGE", RANGE_CHECKERS - 1), 32'h1770_17d4, OKAY);
    @(negedge clk);
    cmd_busy   = 1'b0;
    pipe_empty = 1'b0;
    write_expect(REG_OWNER_BASE, 32'd0, SLVERR);
    write_expect(hdr_reg("WTN_REG_ACL_LEN", 2), 32'h0000_0100, SLVERR);
    write_expect(hdr_reg("WTN_REG_SRC_RANGE", RANGE_CHECKERS - 1), 32'h0000_0000, OKAY);
    @(negedge clk);
    pipe_empty = 1'b1;
    for (int acl = 0; acl < 4; acl++) begin
      read_expect(hdr_reg("WTN_REG_ACL_CFG", acl), 32'd0);
      read_expect(hdr_reg("WTN_REG_ACL_LEN", acl), 32'd0);
    end
    if (acl_class_cfg !== '0) fail("a refused ACL class write reached acl_class_cfg");
    read_expect(hdr_reg("WTN_REG_DST_RANGE", RANGE_CHECKERS - 1), 32'h1770_17d4);
    read_expect(hdr_reg("WTN_REG_SRC_RANGE", RANGE_CHECKERS - 1), 32'h0000_0000);
    if (range_cfg[(2*RANGE_CHECKERS-1)*32+:32] !== 32'h1770_17d4 ||
        range_cfg[(RANGE_CHECKERS-1)*32+:32] !== 32'h0000_0000 || range_cfg[0+:32] !== 32'h0050_0010)
      fail("range_cfg does not hold the number writes made while enabled or busy");
    write_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0000_ffff, OKAY);
    write_expect(hdr_reg("WTN_REG_SRC_RANGE", RANGE_CHECKERS - 1), 32'h0000_ffff, OKAY);
    write_expect(hdr_reg("WTN_REG_DST_RANGE", RANGE_CHECKERS - 1), 32'h0000_ffff, OKAY);
    layout = good_layout();
    read_expect(
        REG_CLASS_BASE, {
        layout.on[0], 7'd0, 8'(layout.index_end[0]), 8'(layout.max_len[0]), 8'(layout.min_len[0])});

    // Each rule of the enable check failing alone
    layout = good_layout();
    layout.min_len[0] = 0;
    try_layout(layout, "min_len 0");
    layout = good_layout();
`ifdef WTN_REDUCED
    layout.min_len[4]   = 5;
    layout.index_end[4] = 4;
    layout.max_len[4]   = 4;
`else
    layout.min_len[1] = 33;
`endif
    try_layout(layout, "min_len above max_len");
    layout = good_layout();
    layout.max_len[0] = V4_BITS + 1;
`ifndef WTN_REDUCED
    layout.max_len[1] = V4_BITS + 1;
    layout.max_len[0] = 24;
`endif
    try_layout(layout, "max_len above the family width");
    layout = good_layout();
    layout.index_end[0] = SET_BITS - 1;
    try_layout(layout, "P below SET_BITS");
    layout = good_layout();
    layout.index_end[0] = V4_BITS + 1;
    try_layout(layout, "P above the entry width");
    layout = good_layout();
`ifdef WTN_REDUCED
    layout.index_end[4] = V6_BITS / 2 + 1;
    try_layout(layout, "P above the two-way entry width");
    layout = empty_layout();
    set_class(layout, 0, 1, 5, 4);
    set_class(layout, 1, 6, 8, 7);
    own(layout, 0, 0);
    own(layout, 1, 1);
    try_layout(layout, "P above min_len outside the shortest class");
    layout.index_end[1] = 6;
    try_layout(layout, "two IPv4 classes");
    layout.min_len[1]   = 5;
    layout.index_end[1] = 5;
    try_layout(layout, "overlapping classes");
    layout = empty_layout();
    set_class(layout, 4, 3, 6, 3);
    own(layout, 0, 4);
    try_layout(layout, "IPv6 class across the half");
    layout = empty_layout();
    set_class(layout, 4, 5, 8, 5);
    own(layout, 0, 4);
    try_layout(layout, "four-way class with two ways");
    layout = good_layout();
    layout.owner[1] = 0;
    try_layout(layout, "class without a bank");
    layout = empty_layout();
    set_class(layout, 0, 1, 8, 8);
    own(layout, 0, 0);
    own(layout, 1, 2);
    try_layout(layout, "bank owned by a disabled class");
`else
    layout.index_end[1] = 26;
    try_layout(layout, "P above min_len outside the shortest class");
    layout = good_layout();
    layout.max_len[4] = 62;
    layout.min_len[5] = 63;
    layout.index_end[5] = 63;
    try_layout(layout, "IPv6 class across the half");
    layout = good_layout();
    layout.min_len[1] = 24;
    layout.index_end[1] = 24;
    try_layout(layout, "overlapping classes");
    layout = good_layout();
    layout.owner[3] = 0;
    layout.owner[4] = 0;
    try_layout(layout, "class without a bank");
    layout = good_layout();
    own(layout, 15, 3);
    try_layout(layout, "bank owned by a disabled class");
    layout = good_layout();
    layout.index_end[4] = 65;
    try_layout(layout, "P above the two-way entry width");
`endif

    acl_enable_cases();

    // Random layouts against the reference check and density rule
    for (int trial = 0; trial < 150; trial++)
    try_layout(random_layout(), $sformatf("random layout %0d", trial));
    write_expect(REG_CTRL, 32'd0, OKAY);

    // Counters, saturation and clear
    write_expect(REG_CNT_CLEAR, 32'd1, OKAY);
    model_clear();
    events_on = 1'b1;
    repeat (3000) @(posedge clk);
    events_on = 1'b0;
    repeat (3) @(posedge clk);
    for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++)
    read_expect(REG_CNT_BASE + 12'(4 * counter), 32'(counter_model[counter]));
    @(negedge clk);
    for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++) begin
      dut.counters_reg[counter*COUNTER_BITS+:COUNTER_BITS] = 32'hffff_fff0;
      counter_model[counter] = 32'hffff_fff0;
    end
    events_on = 1'b1;
    repeat (600) @(posedge clk);
    events_on = 1'b0;
    repeat (3) @(posedge clk);
    for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++) begin
      if (counter_model[counter] != 32'hffff_ffff) fail("saturation never reached in the model");
      read_expect(REG_CNT_BASE + 12'(4 * counter), 32'hffff_ffff);
    end
    write_expect(REG_CNT_CLEAR, 32'd0, OKAY);
    read_expect(REG_CNT_BASE, 32'hffff_ffff);
    write_expect(REG_CNT_CLEAR, 32'd1, OKAY);
    model_clear();
    for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++)
    read_expect(REG_CNT_BASE + 12'(4 * counter), 32'd0);

    // Occupancy and overflow count follow their inputs
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++)
    class_occ[class_id*OCC_BITS+:OCC_BITS] = $urandom();
    ovf_count = OVF_CNT_BITS'($urandom_range(OVF_DEPTH));
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++)
    read_expect(REG_CLASS_BASE + 12'(16 * class_id + 4), class_occ[class_id*OCC_BITS+:OCC_BITS]);
    read_expect(REG_OVF_COUNT, 32'(ovf_count));
    for (int trial = 0; trial < 3; trial++) begin
      for (int acl = 0; acl < NUM_ACL_CLASSES; acl++)
      acl_class_occ[acl*OCC_BITS+:OCC_BITS] = (trial == 0) ? 32'hffff_ffff : $urandom();
      acl_ovf_count = ACL_OVF_CNT_BITS'((trial == 0) ? ACL_OVF_DEPTH : $urandom_range(ACL_OVF_DEPTH));
      for (int acl = 0; acl < NUM_ACL_CLASSES; acl++)
      read_expect(hdr_reg("WTN_REG_ACL_OCC", acl), acl_class_occ[acl*OCC_BITS+:OCC_BITS]);
      read_expect(12'(hdr("WTN_REG_ACL_OVF_COUNT")), 32'(acl_ovf_count));
    end
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++)
    read_expect(REG_CLASS_BASE + 12'(16 * class_id + 4), class_occ[class_id*OCC_BITS+:OCC_BITS]);

    // PARAM2 through the header fields
    read_reg(12'(hdr("WTN_REG_PARAM2")), value);
    expect_equal("PARAM2 ACL_ID_BITS", field_of(value, "WTN_PARAM2_ACL_ID_BITS"), ACL_ID_BITS);
    expect_equal("PARAM2 RANGE_CHECKERS", field_of(value, "WTN_PARAM2_RANGE_CHECKERS"),
                 RANGE_CHECKERS);
    expect_equal("PARAM2 ACL_OVF_DEPTH", field_of(value, "WTN_PARAM2_ACL_OVF_DEPTH"), ACL_OVF_DEPTH);

    // Range checkers: one register each on the bus, source pool first
    begin
      logic [31:0] bounds[2][RANGE_CHECKERS];
      logic [2*RANGE_CHECKERS*32-1:0] want_bus;
      for (int pool = 0; pool < 2; pool++)
      for (int number = 0; number < RANGE_CHECKERS; number++) begin
        bounds[pool][number] = $urandom();
        write_expect(hdr_reg(pool ? "WTN_REG_DST_RANGE" : "WTN_REG_SRC_RANGE", number),
                     bounds[pool][number], OKAY);
      end
      for (int pool = 0; pool < 2; pool++)
      for (int number = 0; number < RANGE_CHECKERS; number++) begin
        read_expect(hdr_reg(pool ? "WTN_REG_DST_RANGE" : "WTN_REG_SRC_RANGE", number),
                    bounds[pool][number]);
        want_bus[(pool*RANGE_CHECKERS+number)*32+:32] = bounds[pool][number];
      end
      if (range_cfg !== want_bus) fail($sformatf("range_cfg %h, expected %h", range_cfg, want_bus));
    end

    // A number write reaches range_cfg at the end of cycle B - 1, whole, enabled or not
    begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] seen;
      logic [2*RANGE_CHECKERS*32-1:0] old_bus;
      logic [2*RANGE_CHECKERS*32-1:0] new_bus;
      int unsigned response;
      int unsigned read_at;
      int unsigned word;
      logic [11:0] addr;
      for (int trial = 0; trial < 16; trial++) begin
        if (trial == 8) try_layout(good_layout(), "layout for the number writes");
        word = $urandom_range(2 * RANGE_CHECKERS - 1);
        addr = hdr_reg(word >= RANGE_CHECKERS ? "WTN_REG_DST_RANGE" : "WTN_REG_SRC_RANGE",
                       word % RANGE_CHECKERS);
        old_bus = range_cfg;
        old_value = old_bus[word*32+:32];
        new_value = $urandom();
        new_bus = old_bus;
        new_bus[word*32+:32] = new_value;
        range_log.delete();
        range_log_on = 1'b1;
        collide(addr, new_value, addr, trial % 4, seen, response, read_at);
        repeat (2) @(posedge clk);
        range_log_on = 1'b0;
        if (trial >= 8 && !enabled) fail("number trials meant for an enabled engine ran disabled");
        expect_equal($sformatf("number read %0d cycles into its write", trial % 4), seen,
                     sees_write(read_at, response, 1'b0) ? new_value : old_value);
        if (!range_log.exists(response - 1) || !range_log.exists(response))
          fail("range_cfg log misses the cycles around the write response");
        else if (range_log[response-1] !== old_bus || range_log[response] !== new_bus)
          fail($sformatf("range_cfg word %0d is %h in cycle B - 1 and %h in B, expected %h then %h",
                         word, range_log[response-1][word*32+:32], range_log[response][word*32+:32],
                         old_value, new_value));
        foreach (range_log[stamp])
        if (range_log[stamp] !== old_bus && range_log[stamp] !== new_bus)
          fail($sformatf("range_cfg in cycle %0d is neither before nor after the write", stamp));
      end
      write_expect(REG_CTRL, 32'd0, OKAY);
    end

    // Fault queue registers and pop
    @(negedge clk);
    fault_valid = 1'b1;
    fault_bank  = 5'(NUM_BANKS + 1);
    fault_way   = 8'd3;
    fault_set   = 16'h0a5c;
    fault_count = 5'd7;
    fault_lost  = 16'h1234;
    read_expect(REG_FAULT_HEAD, {1'b1, 2'd0, 5'(NUM_BANKS + 1), 8'd3, 16'h0a5c});
    read_expect(REG_FAULT_STAT, {16'h1234, 11'd0, 5'd7});

    // Every fault kind in FAULT_HEAD
    foreach (fault_kinds[index]) begin
      logic [ 4:0] bank;
      logic [ 7:0] way;
      logic [15:0] set;
      bank = 5'($urandom_range(NUM_BANKS + 1));
      way  = 8'($urandom_range(WAYS - 1));
      set  = 16'($urandom());
      @(negedge clk);
      fault_kind = fault_kinds[index];
      fault_bank = bank;
      fault_way  = way;
      fault_set  = set;
      read_expect(REG_FAULT_HEAD, {1'b1, fault_kinds[index], bank, way, set});
    end

    // An empty queue reads 0 whatever the head fields hold
    @(negedge clk);
    fault_valid = 1'b0;
    fault_count = 5'd0;
    read_expect(REG_FAULT_HEAD, 32'd0);
    read_expect(REG_FAULT_STAT, {16'h1234, 16'd0});
    @(negedge clk);
    fault_valid = 1'b1;
    fault_kind  = '0;
    fault_bank  = 5'(NUM_BANKS + 1);
    fault_way   = 8'd3;
    fault_set   = 16'h0a5c;
    fault_count = 5'd7;
    read_expect(REG_FAULT_HEAD, {1'b1, 2'd0, 5'(NUM_BANKS + 1), 8'd3, 16'h0a5c});
    pops = 0;
    write_expect(REG_FAULT_POP, 32'hdead_beef, OKAY);
    repeat (3) @(posedge clk);
    if (pops != 1) fail($sformatf("FAULT_POP gave %0d pulses", pops));

    // Interrupts
    read_expect(REG_IRQ_STATUS, 32'h1);
    if (irq) fail("irq with no enable");
    write_expect(REG_IRQ_ENABLE, 32'h1, OKAY);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq missing for a pending fault");
    @(negedge clk);
    fault_valid = 1'b0;
    repeat (2) @(posedge clk);
    if (irq) fail("irq stayed after the fault queue emptied");
    @(negedge clk);
    fault_overflow = 1'b1;
    @(negedge clk);
    fault_overflow = 1'b0;
    report_dropped = 1'b1;
    @(negedge clk);
    report_dropped = 1'b0;
    read_expect(REG_IRQ_STATUS, 32'h6);
    if (irq) fail("irq for a disabled source");
    write_expect(REG_IRQ_ENABLE, 32'h4, OKAY);
    repeat (2) @(posedge clk);
    if (!irq) fail("irq missing for report_dropped");
    write_expect(REG_IRQ_STATUS, 32'h4, OKAY);
    read_expect(REG_IRQ_STATUS, 32'h2);
    repeat (2) @(posedge clk);
    if (irq) fail("irq stayed after W1C");
    write_expect(REG_IRQ_STATUS, 32'h3, OKAY);
    read_expect(REG_IRQ_STATUS, 32'h0);

    // Reads side by side with writes, each against the access timing rule
    begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] seen;
      int unsigned response;
      int unsigned read_at;
      int unsigned clears;
      int unsigned early_reads;
      int unsigned between_reads;
      logic [7:0] density_before;
      logic [7:0] density_after;
      logic [31:0] class_word;
      layout_t changed;

      // Plain registers, read from the write's own cycle to two cycles after it
      early_reads = 0;
      between_reads = 0;
      for (int offset = 0; offset < 4; offset++) begin
        read_reg(REG_SCRUB_RATE, old_value);
        new_value = $urandom();
        collide(REG_SCRUB_RATE, new_value, REG_SCRUB_RATE, offset, seen, response, read_at);
        if (response != read_at - offset + 2) fail("SCRUB_RATE response not two cycles after");
        expect_equal($sformatf("SCRUB_RATE read %0d cycles into its write", offset), seen,
                     sees_write(read_at, response, 1'b0) ? new_value : old_value);
        if (read_at + 2 <= response) early_reads++;
        if (read_at + 1 == response) between_reads++;
        read_reg(REG_IRQ_ENABLE, old_value);
        new_value = 32'($urandom_range(7));
        collide(REG_IRQ_ENABLE, new_value, REG_IRQ_ENABLE, offset, seen, response, read_at);
        expect_equal($sformatf("IRQ_ENABLE read %0d cycles into its write", offset), seen,
                     sees_write(read_at, response, 1'b0) ? new_value : old_value);
      end
      if (early_reads == 0 || between_reads == 0) fail("side-by-side reads missed a case");
      write_expect(REG_SCRUB_RATE, 32'd256, OKAY);
      write_expect(REG_IRQ_ENABLE, 32'd0, OKAY);

      // CTRL and STATUS: enabled drops with the write and rises one cycle later
      try_layout(good_layout(), "layout for the side-by-side enables");
      clears = clear_requests;
      for (int offset = 0; offset < 5; offset++) begin
        collide(REG_CTRL, 32'd0, REG_STATUS, offset, seen, response, read_at);
        if (seen[4] !== !sees_write(read_at, response, 1'b0))
          fail($sformatf("STATUS.enabled %0d read %0d cycles into a disable", seen[4], offset));
        repeat (2) @(posedge clk);
        collide(REG_CTRL, 32'd1, REG_STATUS, offset, seen, response, read_at);
        if (response != read_at - offset + 3) fail("enable response not three cycles after");
        if (seen[4] !== sees_write(read_at, response, 1'b1))
          fail($sformatf("STATUS.enabled %0d read %0d cycles into an enable", seen[4], offset));
        collide(REG_CTRL, 32'd0, REG_CTRL, offset, seen, response, read_at);
        if (seen[0] !== !sees_write(read_at, response, 1'b0))
          fail($sformatf("CTRL %0d read %0d cycles into a disable", seen[0], offset));
        collide(REG_CTRL, 32'd1, REG_CTRL, offset, seen, response, read_at);
        if (seen[0] !== sees_write(read_at, response, 1'b0))
          fail($sformatf("CTRL %0d read %0d cycles into an enable", seen[0], offset));
      end
      if (clear_requests != clears) fail("an enable with an unchanged layout cleared the banks");

      // Enable again while a command from old_value the disable still runs
      write_expect(REG_CTRL, 32'd0, OKAY);
      @(negedge clk);
      cmd_busy = 1'b1;
      read_reg(REG_STATUS, seen);
      if (seen[4] || seen[1]) fail($sformatf("STATUS %h while disabled and busy", seen));
      write_expect(REG_CTRL, 32'd1, OKAY);
      read_reg(REG_STATUS, seen);
      if (!seen[4] || seen[1] || seen[2] || !enabled)
        fail($sformatf("STATUS %h new_value enabling beside a running command", seen));
      read_expect(REG_CTRL, 32'd1);
      if (clear_requests != clears) fail("enabling beside a running command cleared the banks");
      @(negedge clk);
      cmd_busy = 1'b0;

      // A class write during a sweep left running by a disable is kept
      layout = good_layout();
      class_word = {layout.on[0], 7'd0, 8'(layout.index_end[0]), 8'(layout.max_len[0]),
                    8'(layout.min_len[0])};
      write_expect(REG_CTRL, 32'd0, OKAY);
      write_expect(REG_CLASS_BASE, class_word, OKAY);
      sweep_delay = 2;
      write_expect(REG_CTRL, 32'd1, OKAY);
      while (!sweeping) @(posedge clk);
      write_expect(REG_CTRL, 32'd0, OKAY);
      write_expect(REG_CLASS_BASE, class_word, OKAY);
      if (!sweeping) fail("the sweep ended old_value the class write; the case was not reached");
      write_expect(REG_CTRL, 32'd1, OKAY);
      while (sweeping) begin
        @(posedge clk);
        if (clear_requests != clears + 1) fail("second clear requested during the first sweep");
      end
      wait_enabled();
      if (clear_requests != clears + 2)
        fail($sformatf("%0d clears for a class write during a sweep, expected 2",
                       clear_requests - clears));
      sweep_delay = 4;

      // density_warn follows a class write one cycle new_value the rest
      write_expect(REG_CTRL, 32'd0, OKAY);
      changed = good_layout();
      changed.on[2] = 1'b1;
      changed.min_len[2] = 1;
      changed.max_len[2] = 2;
      changed.index_end[2] = SET_BITS;
      density_before = reference_density(good_layout());
      density_after = reference_density(changed);
      if (density_before == density_after) fail("class 2 write leaves density_warn alone");
      for (int offset = 0; offset < 4; offset++) begin
        collide(REG_CLASS_BASE + 12'(2 * REG_CLASS_STRIDE), {1'b1, 7'd0, 8'(SET_BITS), 8'd2, 8'd1},
                REG_STATUS, offset, seen, response, read_at);
        expect_equal($sformatf("density_warn read %0d cycles into a class write", offset),
                     32'(seen[15:8]),
                     32'(sees_write(read_at, response, 1'b1) ? density_after : density_before));
        write_expect(REG_CLASS_BASE + 12'(2 * REG_CLASS_STRIDE), 32'd0, OKAY);
        repeat (2) @(posedge clk);
      end

      // acl_density_warn has the same timing, after an ACL_CFG and a BANK_OWNER write
      for (int offset = 0; offset < 4; offset++) begin
        collide(hdr_reg("WTN_REG_ACL_CFG", 2), 32'h8000_0000, REG_STATUS, offset, seen, response,
                read_at);
        expect_equal($sformatf("STATUS read %0d cycles into an ACL_CFG write", offset),
                     32'(seen[31:8]),
                     {20'd0, sees_write(read_at, response, 1'b1) ? 4'b0100 : 4'b0000,
                      density_before});
        write_expect(hdr_reg("WTN_REG_ACL_CFG", 2), 32'd0, OKAY);
        repeat (2) @(posedge clk);
      end
`ifndef WTN_REDUCED
      write_expect(hdr_reg("WTN_REG_ACL_CFG", 2), 32'h8000_0000, OKAY);
      for (int offset = 0; offset < 4; offset++) begin
        for (int bank = 12; bank < 15; bank++)
        write_expect(hdr_reg("WTN_REG_BANK_OWNER", bank), {1'b1, 27'd0, 4'd10}, OKAY);
        write_expect(hdr_reg("WTN_REG_BANK_OWNER", 15), 32'd0, OKAY);
        repeat (2) @(posedge clk);
        collide(hdr_reg("WTN_REG_BANK_OWNER", 15), {1'b1, 27'd0, 4'd10}, REG_STATUS, offset, seen,
                response, read_at);
        expect_equal($sformatf("acl_density_warn read %0d cycles into a BANK_OWNER write", offset),
                     32'(field_of(seen, "WTN_STATUS_ACL_DENSITY")),
                     sees_write(read_at, response, 1'b1) ? 32'd0 : 32'd4);
      end
      write_expect(hdr_reg("WTN_REG_ACL_CFG", 2), 32'd0, OKAY);
      for (int bank = 12; bank < 16; bank++)
      write_expect(hdr_reg("WTN_REG_BANK_OWNER", bank), 32'd0, OKAY);
`endif

      // DEF_STATUS.busy follows DEF_CMD like any register
      write_expect(REG_DEF_ADDR, 32'd0, OKAY);
      for (int offset = 0; offset < 4; offset++) begin
        ready_percent = 0;
        repeat (2) @(posedge clk);
        collide(REG_DEF_CMD, 32'd1, REG_DEF_STATUS, offset, seen, response, read_at);
        if (seen[0] !== sees_write(read_at, response, 1'b0))
          fail($sformatf("DEF_STATUS.busy %0d read %0d cycles into DEF_CMD", seen[0], offset));
        ready_percent = 60;
        wait_default_idle();
      end
    end

    // Fault queue: a pop beside reads of FAULT_HEAD and FAULT_STAT
    begin
      logic [31:0] seen;
      int unsigned response;
      int unsigned read_at;
      logic [31:0] head_before;
      logic [31:0] head_after;
      int unsigned count_before;
      @(negedge clk);
      fault_model.delete();
      for (int entry = 0; entry < 10; entry++)
        fault_model.push_back(
            {fault_kinds[entry%3], 5'(entry % (NUM_BANKS + 2)), 8'(entry), 16'($urandom())});
      fault_lost = 16'h0042;
      fault_model_on = 1'b1;
      repeat (2) @(posedge clk);
      for (int offset = 0; offset < 4; offset++) begin
        for (int which = 0; which < 2; which++) begin
          head_before = head_word(0);
          head_after = head_word(1);
          count_before = fault_model.size();
          collide(REG_FAULT_POP, $urandom(), which ? REG_FAULT_STAT : REG_FAULT_HEAD, offset, seen,
                  response, read_at);
          if (which == 0)
            expect_equal($sformatf("FAULT_HEAD read %0d cycles into a pop", offset), seen,
                         sees_write(read_at, response, 1'b1) ? head_after : head_before);
          else
            expect_equal($sformatf("FAULT_STAT read %0d cycles into a pop", offset), seen, {
                         16'h0042, 11'd0,
                         5'(sees_write(read_at, response, 1'b1) ? count_before - 1 : count_before)});
          if (fault_model.size() != count_before - 1) fail("a pop beside a read was lost");
        end
      end
      @(negedge clk);
      fault_model_on = 1'b0;
      fault_valid = 1'b0;
      fault_kind = '0;
      fault_count = '0;
      fault_lost = '0;
    end

    // Counters: a clear beside increments of every counter and a read
    begin
      logic [31:0] seen;
      int unsigned response;
      int unsigned read_at;
      int unsigned first;
      int read_counter;
      int unsigned offset;
      bit saturated;
      events_on = 1'b0;
      write_expect(REG_CNT_CLEAR, 32'd1, OKAY);

      // After one trial per completion status, STUCK is read beside the clear
      // at every offset, then twice more from saturation
      for (int trial = 0; trial <= NUM_STATUS + 6; trial++) begin
        offset = (trial <= NUM_STATUS) ? trial % 4 : (trial - NUM_STATUS - 1) % 4;
        saturated = trial == NUM_STATUS || trial > NUM_STATUS + 4;
        amount_log.delete();
        @(negedge clk);
        events_status = 4'(trial % NUM_STATUS);
        first = tick;
        amount_log_on = 1'b1;
        events_all = 1'b1;
        repeat ($urandom_range(3, 20)) @(posedge clk);

        if (saturated) begin
          @(negedge clk);
          for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++)
            dut.counters_reg[counter*COUNTER_BITS+:COUNTER_BITS] = 32'hffff_ffff;
        end
        read_counter = (trial <= NUM_STATUS) ? $urandom_range(NUM_COUNTERS_ACL - 1) : CNT_STUCK;
        collide(REG_CNT_CLEAR, 32'd1, REG_CNT_BASE + 12'(4 * read_counter), offset, seen, response,
                read_at);
        if (saturated)
          expect_equal($sformatf("saturated counter %0d read %0d cycles into a clear",
                                 read_counter, offset), seen,
                       sees_write(read_at, response, 1'b0) ?
                       32'(amount_sum(read_counter, response, read_at)) : 32'hffff_ffff);
        else
          expect_equal($sformatf("counter %0d read %0d cycles into a clear", read_counter,
                                 offset), seen,
                       32'(amount_sum(read_counter,
                                      sees_write(read_at, response, 1'b0) ? response : first,
                                      read_at)));
        for (int counter = 0; counter < NUM_COUNTERS_ACL; counter++) begin
          begin
            bit other_status;
            other_status = counter >= CNT_CMD_STATUS && counter < CNT_CMD_STATUS + NUM_STATUS &&
                counter - CNT_CMD_STATUS != trial % NUM_STATUS;
            if (!other_status && amount_log[response-1][counter] == 0)
              fail($sformatf("counter %0d had no count in the clear cycle", counter));
          end
          read_stamped(REG_CNT_BASE + 12'(4 * counter), seen, read_at);
          expect_equal($sformatf("counter %0d after a clear beside its count", counter), seen,
                       32'(amount_sum(counter, response, read_at)));
        end
        @(negedge clk);
        events_all = 1'b0;
        repeat (2) @(posedge clk);
        amount_log_on = 1'b0;
        write_expect(REG_CNT_CLEAR, 32'd1, OKAY);
      end
      amount_log.delete();
    end

    // Interrupts: a write-1-to-clear beside a new event of the same bit
    begin
      logic [31:0] seen;
      int unsigned response;
      int unsigned read_at;
      bit irq_low;
      bit irq_log[int unsigned];
      write_expect(REG_IRQ_STATUS, 32'h6, OKAY);
      for (int trial = 0; trial < 2; trial++) begin
        // trial 0 keeps fault_overflow, trial 1 keeps report_dropped
        write_expect(REG_IRQ_ENABLE, trial ? 32'h4 : 32'h2, OKAY);
        @(negedge clk);
        fault_overflow = 1'b1;
        report_dropped = 1'b1;
        @(negedge clk);
        fault_overflow = 1'b0;
        report_dropped = 1'b0;
        repeat (3) @(posedge clk);
        if (!irq) fail("irq low with an enabled event");
        irq_low = 1'b0;
        fork
          collide(REG_IRQ_STATUS, 32'h6, REG_IRQ_STATUS, 3, seen, response, read_at);
          begin
            // The other bit's event comes in the write's own cycle, this one's a cycle later
            wait (s_axil_awvalid);
            if (trial) fault_overflow = 1'b1;
            else report_dropped = 1'b1;
            @(negedge clk);
            fault_overflow = !trial;
            report_dropped = trial;
            @(negedge clk);
            fault_overflow = 1'b0;
            report_dropped = 1'b0;
          end
          repeat (12) begin
            @(posedge clk);
            if (!irq) irq_low = 1'b1;
          end
        join
        if (response != read_at - 3 + 2) fail("IRQ_STATUS response not two cycles after");
        expect_equal($sformatf("IRQ_STATUS after a clear beside event %0d", trial), seen,
                     trial ? 32'h4 : 32'h2);
        if (irq_low) fail("irq dropped for an event beside its clear");
        write_expect(REG_IRQ_STATUS, 32'h6, OKAY);
        read_expect(REG_IRQ_STATUS, 32'h0);
      end

      // An enable written beside an event: irq rises the cycle after both are set
      write_expect(REG_IRQ_ENABLE, 32'h0, OKAY);
      repeat (2) @(posedge clk);
      irq_log.delete();
      fork
        collide(REG_IRQ_ENABLE, 32'h2, REG_IRQ_STATUS, 3, seen, response, read_at);
        begin
          wait (s_axil_awvalid);
          @(negedge clk);
          fault_overflow = 1'b1;
          @(negedge clk);
          fault_overflow = 1'b0;
        end
        repeat (10) begin
          @(posedge clk);
          irq_log[tick] = irq;
        end
      join
      expect_equal("IRQ_STATUS after an event beside its enable", seen, 32'h2);
      if (irq_log[response] !== 1'b0 || irq_log[response+1] !== 1'b1)
        fail($sformatf("irq %0d then %0d around an enable beside its event", irq_log[response],
                       irq_log[response+1]));
      write_expect(REG_IRQ_STATUS, 32'h6, OKAY);
      write_expect(REG_IRQ_ENABLE, 32'h0, OKAY);
    end

    // ACL state to be cleared by the reset below
    write_expect(hdr_reg("WTN_REG_ACL_CFG", 0), 32'h8000_0003, OKAY);
    write_expect(hdr_reg("WTN_REG_ACL_LEN", 3), 32'h2020_0810, OKAY);
    write_expect(hdr_reg("WTN_REG_BANK_OWNER", 0), {1'b1, 27'd0, 4'd9}, OKAY);
    write_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0035_0035, OKAY);
    write_expect(hdr_reg("WTN_REG_DST_RANGE", RANGE_CHECKERS - 1), 32'h0000_0000, OKAY);
    if (acl_class_cfg === '0 || range_cfg === {2 * RANGE_CHECKERS{32'h0000_ffff}})
      fail("ACL registers written before the reset are not on the buses");

    // Reset in the middle of a default access and an enable
    write_expect(REG_SCRUB_RATE, 32'd5, OKAY);
    ready_percent = 0;
    write_expect(REG_DEF_CMD, 32'd1, OKAY);
    fork
      begin
        logic [1:0] lost;
        axil_write(REG_CTRL, 32'd1, 4'hf, lost);
      end
      begin
        repeat (2) @(posedge clk);
      end
    join_any
    disable fork;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    do_reset();
    ready_percent = 60;
    read_expect(REG_DEF_STATUS, 32'd0);
    read_expect(REG_CTRL, 32'd0);
    read_expect(REG_SCRUB_RATE, 32'd256);
    read_expect(REG_CLASS_BASE, 32'd0);
    read_expect(REG_CNT_BASE, 32'd0);
    read_expect(hdr_reg("WTN_REG_ACL_CFG", 0), 32'd0);
    read_expect(hdr_reg("WTN_REG_ACL_LEN", 3), 32'd0);
    read_expect(hdr_reg("WTN_REG_BANK_OWNER", 0), 32'd0);
    read_expect(hdr_reg("WTN_REG_SRC_RANGE", 0), 32'h0000_ffff);
    read_expect(hdr_reg("WTN_REG_DST_RANGE", RANGE_CHECKERS - 1), 32'h0000_ffff);
    if (acl_class_cfg !== '0) fail("acl_class_cfg survived reset");
    if (range_cfg !== {2 * RANGE_CHECKERS{32'h0000_ffff}}) fail("range_cfg not at its reset value");
    if (enabled || csr_mq_valid) fail("enable or request survived reset");

    $display("%0d layouts passed the check, %0d failed, %0d with density warnings", layouts_passed,
             layouts_failed, layouts_warned);
    $display("%0d default reads, %0d default writes, %0d clear requests", def_reads, def_writes,
             clear_requests);
    $display("%0d layouts with ACL classes, %0d of them failed", layouts_acl, layouts_acl_failed);
    if (layouts_passed < 10 || layouts_failed < 10 || layouts_warned < 10)
      fail("random layouts did not reach both outcomes");
    if (layouts_acl < 20 || layouts_acl_failed < 10 || layouts_acl - layouts_acl_failed < 10)
      fail("layouts with ACL classes did not reach both outcomes");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

bind wtn_csr wtn_csr_chk #(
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
    .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
) u_csr_chk (.*);
