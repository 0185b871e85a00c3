// Default table, length and priority arbitration, backpressure and latency of wtn_arb
module tb_wtn_arb #(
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
    parameter CYCLES       = 30000
);
  `include "wtn_defs.vh"

  localparam TEST_VRFS = (VRFS < 8) ? VRFS : 8;
  localparam RESET_TRIALS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic s3_valid;
  logic s3_search;
  logic [MOP_BITS-1:0] s3_op;
  logic s3_family;
  logic [VRF_BITS-1:0] s3_vrf;
  logic [NH_BITS-1:0] s3_nh;
  logic s3_evalid;
  logic s3_initdef;
  logic s7_valid;
  logic s7_search;
  logic [SEARCH_TAG_BITS-1:0] s7_tag;
  logic s7_force_miss;
  logic s7_family;
  logic [NUM_BANKS-1:0] s7_bank_hit;
  logic [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  logic [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  logic s7_error;
  logic s7_ovf_hit;
  logic [LEN_BITS-1:0] s7_ovf_len;
  logic [NH_BITS-1:0] s7_ovf_nh;
  logic s7_acl_force_miss;
  logic [NUM_BANKS-1:0] s7_acl_bank_hit;
  logic [NUM_BANKS*PRIORITY_BITS-1:0] s7_acl_bank_prio;
  logic [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result;
  logic s7_acl_error;
  logic s7_acl_ovf_hit;
  logic [PRIORITY_BITS-1:0] s7_acl_ovf_prio;
  logic [NH_BITS-1:0] s7_acl_ovf_result;
  wire def_rsp_valid;
  wire [NH_BITS-1:0] def_rsp_nh;
  wire [1:0] def_rsp_err;
  wire [1:0] def_rpt_valid;
  wire [VRF_BITS-1:0] def_rpt_vrf;
  wire [3:0] def_rpt_err;
  wire [2*DEF_SYN_BITS-1:0] def_rpt_syn;
  wire m_result_valid;
  logic m_result_ready;
  wire [SEARCH_TAG_BITS-1:0] m_result_tag;
  wire m_result_hit;
  wire [LEN_BITS-1:0] m_result_len;
  wire [NH_BITS-1:0] m_result_nh;
  wire m_result_error;
  wire m_result_acl_hit;
  wire [NH_BITS-1:0] m_result_acl_result;
  wire [PRIORITY_BITS-1:0] m_result_acl_priority;
  wire m_result_acl_error;
  wire res_push;
  wire res_hit;
  wire res_err;
  wire res_acl_hit;
  wire res_acl_err;

  wtn_arb #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s3_valid      (s3_valid),
      .s3_search     (s3_search),
      .s3_op         (s3_op),
      .s3_family     (s3_family),
      .s3_vrf        (s3_vrf),
      .s3_nh         (s3_nh),
      .s3_evalid     (s3_evalid),
      .s3_initdef    (s3_initdef),
      .s7_valid      (s7_valid),
      .s7_search     (s7_search),
      .s7_tag        (s7_tag),
      .s7_force_miss (s7_force_miss),
      .s7_family     (s7_family),
      .s7_bank_hit   (s7_bank_hit),
      .s7_bank_len   (s7_bank_len),
      .s7_bank_nh    (s7_bank_nh),
      .s7_error      (s7_error),
      .s7_ovf_hit    (s7_ovf_hit),
      .s7_ovf_len    (s7_ovf_len),
      .s7_ovf_nh     (s7_ovf_nh),
      .s7_acl_force_miss(s7_acl_force_miss),
      .s7_acl_bank_hit(s7_acl_bank_hit),
      .s7_acl_bank_prio(s7_acl_bank_prio),
      .s7_acl_bank_result(s7_acl_bank_result),
      .s7_acl_error  (s7_acl_error),
      .s7_acl_ovf_hit(s7_acl_ovf_hit),
      .s7_acl_ovf_prio(s7_acl_ovf_prio),
      .s7_acl_ovf_result(s7_acl_ovf_result),
      .def_rsp_valid (def_rsp_valid),
      .def_rsp_nh    (def_rsp_nh),
      .def_rsp_err   (def_rsp_err),
      .def_rpt_valid (def_rpt_valid),
      .def_rpt_vrf   (def_rpt_vrf),
      .def_rpt_err   (def_rpt_err),
      .def_rpt_syn   (def_rpt_syn),
      .m_result_valid(m_result_valid),
      .m_result_ready(m_result_ready),
      .m_result_tag  (m_result_tag),
      .m_result_hit  (m_result_hit),
      .m_result_len  (m_result_len),
      .m_result_nh   (m_result_nh),
      .m_result_error(m_result_error),
      .m_result_acl_hit(m_result_acl_hit),
      .m_result_acl_result(m_result_acl_result),
      .m_result_acl_priority(m_result_acl_priority),
      .m_result_acl_error(m_result_acl_error),
      .res_push      (res_push),
      .res_hit       (res_hit),
      .res_err       (res_err),
      .res_acl_hit   (res_acl_hit),
      .res_acl_err   (res_acl_err)
  );

  // One slot as the top would issue it
  typedef struct {
    logic valid;
    logic search;
    logic [MOP_BITS-1:0] op;
    logic family;
    logic [VRF_BITS-1:0] vrf;
    logic [NH_BITS-1:0] nh;
    logic evalid;
    logic initdef;
    logic [SEARCH_TAG_BITS-1:0] tag;
    logic force_miss;
    logic [NUM_BANKS-1:0] bank_hit;
    logic [LEN_BITS-1:0] bank_len[NUM_BANKS];
    logic [NH_BITS-1:0] bank_nh[NUM_BANKS];
    logic error;
    logic ovf_hit;
    logic [LEN_BITS-1:0] ovf_len;
    logic [NH_BITS-1:0] ovf_nh;
    logic acl_force_miss;
    logic [NUM_BANKS-1:0] acl_bank_hit;
    logic [PRIORITY_BITS-1:0] acl_bank_prio[NUM_BANKS];
    logic [NH_BITS-1:0] acl_bank_result[NUM_BANKS];
    logic acl_error;
    logic acl_ovf_hit;
    logic [PRIORITY_BITS-1:0] acl_ovf_prio;
    logic [NH_BITS-1:0] acl_ovf_result;
    int issue;
    // Default table as read in cycle 3
    logic [1:0] def_read;
    logic def_valid[2];
    logic [NH_BITS-1:0] def_nh[2];
    logic [1:0] def_err[2];
  } slot_t;

  typedef struct {
    logic [SEARCH_TAG_BITS-1:0] tag;
    logic hit;
    logic [LEN_BITS-1:0] len;
    logic [NH_BITS-1:0] nh;
    logic error;
    logic acl_hit;
    logic [NH_BITS-1:0] acl_result;
    logic [PRIORITY_BITS-1:0] acl_prio;
    logic acl_error;
    int issue;
  } result_t;

  slot_t slots[int];
  result_t expected[$];

  // Default table model; flips count the bits flipped since the last write
  logic m_valid[2][VRFS];
  logic [NH_BITS-1:0] m_nh[2][VRFS];
  int m_flips[2][VRFS];
  int m_flip_bit[2][VRFS];

  int errors = 0;
  int results = 0;
  int in_flight = 0;
  int pushes = 0;
  int push_hits = 0;
  int push_errs = 0;
  int exp_hits = 0;
  int exp_errs = 0;
  int default_hits = 0;
  int ovf_wins = 0;
  int ties = 0;
  int acl_ties = 0;
  int acl_ovf_ties = 0;
  int acl_ovf_wins = 0;
  int acl_forced = 0;
  int acl_zero_prio = 0;
  int push_acl_hits = 0;
  int push_acl_errs = 0;
  int exp_acl_hits = 0;
  int exp_acl_errs = 0;
  int reports = 0;
  int latency_checked = 0;
  int stalls = 0;
  int results_at_reset = 0;
  int reset_trials = 0;

  task automatic fail(string what, int got, int want);
    errors++;
    $error("%s: got %0h, expected %0h", what, got, want);
  endtask

  function automatic logic [1:0] err_class(int flips);
    return (flips >= 2) ? ERR_UNC : (flips == 1) ? ERR_CORR : ERR_NONE;
  endfunction

  // Backdoor flip of one stored bit
  task automatic flip(int family, int vrf);
    int bit_index = $urandom % DEF_BITS;
    if (m_flips[family][vrf] >= 2) return;
    if (m_flips[family][vrf] == 1 && bit_index == m_flip_bit[family][vrf])
      bit_index = (bit_index + 1) % DEF_BITS;
    if (family == 0) dut.u_def_v4.mem[vrf][bit_index] ^= 1'b1;
    else dut.u_def_v6.mem[vrf][bit_index] ^= 1'b1;
    m_flip_bit[family][vrf] = bit_index;
    m_flips[family][vrf]++;
  endtask

  function automatic slot_t idle_slot(int t);
    slot_t slot;
    slot.valid = 1'b0;
    slot.search = 1'b0;
    slot.op = MOP_NOP;
    slot.family = 1'b0;
    slot.vrf = '0;
    slot.nh = '0;
    slot.evalid = 1'b0;
    slot.initdef = 1'b0;
    slot.tag = '0;
    slot.force_miss = 1'b0;
    slot.bank_hit = '0;
    slot.error = 1'b0;
    slot.ovf_hit = 1'b0;
    slot.ovf_len = '0;
    slot.ovf_nh = '0;
    slot.acl_force_miss = 1'b0;
    slot.acl_bank_hit = '0;
    slot.acl_error = 1'b0;
    slot.acl_ovf_hit = 1'b0;
    slot.acl_ovf_prio = '0;
    slot.acl_ovf_result = '0;
    slot.issue = t;
    slot.def_read = 2'b00;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot.bank_len[b] = '0;
      slot.bank_nh[b]  = '0;
      slot.acl_bank_prio[b] = '0;
      slot.acl_bank_result[b] = '0;
    end
    for (int f = 0; f < 2; f++) begin
      slot.def_valid[f] = 1'b0;
      slot.def_nh[f] = '0;
      slot.def_err[f] = ERR_NONE;
    end
    return slot;
  endfunction

  // Lengths from a short list so that ties are common
  function automatic logic [LEN_BITS-1:0] random_len();
    int choices[6] = '{0, 8, 16, 24, 24, 32};
    if (($urandom % 8) == 0) return LEN_BITS'($urandom);
    return LEN_BITS'(choices[$urandom%6]);
  endfunction

  // Priorities from a short list too, with 0 among them: a rule of priority
  // 0 still hits
  function automatic logic [PRIORITY_BITS-1:0] random_prio();
    int choices[6] = '{0, 5, 100, 100, 65535, 65534};
    if (($urandom % 8) == 0) return PRIORITY_BITS'($urandom);
    return PRIORITY_BITS'(choices[$urandom%6]);
  endfunction

  // ACL inputs of any slot. Maintenance slots get them as well, where they
  // must have no effect.
  function automatic void random_acl(ref slot_t slot);
    slot.acl_force_miss = ($urandom % 16) == 0;
    slot.acl_error = ($urandom % 16) == 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot.acl_bank_hit[b] = ($urandom % 3) == 0;
      slot.acl_bank_prio[b] = random_prio();
      slot.acl_bank_result[b] = NH_BITS'($urandom);
    end
    slot.acl_ovf_hit = ($urandom % 3) == 0;
    slot.acl_ovf_prio = random_prio();
    slot.acl_ovf_result = NH_BITS'($urandom);
    if (($urandom % 4) == 0) begin
      slot.acl_bank_hit = '0;
      slot.acl_ovf_hit  = 1'b0;
    end
  endfunction

  function automatic slot_t random_search(int t);
    slot_t slot = idle_slot(t);
    slot.valid = 1'b1;
    slot.search = 1'b1;
    slot.op = 4'($urandom);
    slot.family = 1'($urandom % 2);
    slot.vrf = VRF_BITS'($urandom % TEST_VRFS);
    slot.tag = SEARCH_TAG_BITS'($urandom);
    slot.force_miss = ($urandom % 16) == 0;
    slot.error = ($urandom % 16) == 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot.bank_hit[b] = ($urandom % 4) == 0;
      slot.bank_len[b] = random_len();
      slot.bank_nh[b]  = NH_BITS'($urandom);
    end
    slot.ovf_hit = ($urandom % 4) == 0;
    slot.ovf_len = random_len();
    slot.ovf_nh  = NH_BITS'($urandom);
    // Sometimes nothing but the default
    if (($urandom % 4) == 0) begin
      slot.bank_hit = '0;
      slot.ovf_hit  = 1'b0;
    end
    random_acl(slot);
    return slot;
  endfunction

  function automatic slot_t random_maintenance(int t);
    slot_t slot = idle_slot(t);
    int pick = $urandom % 10;
    slot.valid = 1'b1;
    slot.family = 1'($urandom % 2);
    slot.vrf = VRF_BITS'($urandom % TEST_VRFS);
    slot.nh = NH_BITS'($urandom);
    slot.evalid = ($urandom % 4) != 0;
    slot.initdef = 1'($urandom % 2);
    if (pick < 4) slot.op = MOP_DEF_WRITE;
    else if (pick < 7) slot.op = MOP_DEF_READ;
    else if (pick < 8) slot.op = MOP_READ_SETS;
    else if (pick < 9) slot.op = MOP_INIT_ROW;
    else slot.op = MOP_READ_KEY;
    random_acl(slot);
    return slot;
  endfunction

  // Cycle 3: the model reads and writes as the RAMs do
  task automatic model_cycle3(inout slot_t slot);
    logic maintenance = slot.valid && !slot.search;
    logic [1:0] read = 2'b00;
    if (slot.valid && slot.search) read[slot.family] = 1'b1;
    if (maintenance && slot.op == MOP_DEF_READ) read[slot.family] = 1'b1;
    if (maintenance && slot.op == MOP_READ_SETS) read = 2'b11;
    slot.def_read = read;
    for (int f = 0; f < 2; f++) begin
      slot.def_valid[f] = m_valid[f][slot.vrf];
      slot.def_nh[f] = m_nh[f][slot.vrf];
      slot.def_err[f] = err_class(m_flips[f][slot.vrf]);
    end
    if (maintenance && slot.op == MOP_DEF_WRITE) begin
      m_valid[slot.family][slot.vrf] = slot.evalid;
      m_nh[slot.family][slot.vrf] = slot.nh;
      m_flips[slot.family][slot.vrf] = 0;
    end
    if (maintenance && slot.op == MOP_INIT_ROW && slot.initdef) begin
      for (int f = 0; f < 2; f++) begin
        m_valid[f][slot.vrf] = 1'b0;
        m_nh[f][slot.vrf] = '0;
        m_flips[f][slot.vrf] = 0;
      end
    end
  endtask

  // Cycle 7: the expected result of a search
  task automatic model_result(slot_t slot);
    result_t result;
    int best = -1;
    logic default_ok = slot.def_valid[slot.family] && slot.def_err[slot.family] != ERR_UNC;
    result.tag = slot.tag;
    result.issue = slot.issue;
    result.hit = 1'b0;
    result.len = '0;
    result.nh = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (slot.bank_hit[b] && result.hit && slot.bank_len[b] == result.len) ties++;
      if (slot.bank_hit[b] && (!result.hit || slot.bank_len[b] > result.len)) begin
        result.hit = 1'b1;
        result.len = slot.bank_len[b];
        result.nh  = slot.bank_nh[b];
      end
    end
    if (slot.ovf_hit && result.hit && slot.ovf_len == result.len) ties++;
    if (slot.ovf_hit && (!result.hit || slot.ovf_len > result.len)) begin
      ovf_wins++;
      result.hit = 1'b1;
      result.len = slot.ovf_len;
      result.nh  = slot.ovf_nh;
    end
    if (!result.hit && default_ok) begin
      default_hits++;
      result.hit = 1'b1;
      result.len = '0;
      result.nh  = slot.def_nh[slot.family];
    end
    if (slot.force_miss) begin
      result.hit = 1'b0;
      result.len = '0;
      result.nh  = '0;
    end
    result.error = slot.error || slot.def_err[slot.family] != ERR_NONE;

    // Highest priority; the lowest bank wins a tie and the ACL overflow
    // store only wins when strictly higher
    result.acl_hit = 1'b0;
    result.acl_prio = '0;
    result.acl_result = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (slot.acl_bank_hit[b] && result.acl_hit && slot.acl_bank_prio[b] == result.acl_prio)
        acl_ties++;
      if (slot.acl_bank_hit[b] && (!result.acl_hit || slot.acl_bank_prio[b] > result.acl_prio)) begin
        result.acl_hit = 1'b1;
        result.acl_prio = slot.acl_bank_prio[b];
        result.acl_result = slot.acl_bank_result[b];
      end
    end
    if (slot.acl_ovf_hit && result.acl_hit && slot.acl_ovf_prio == result.acl_prio)
      acl_ovf_ties++;
    if (slot.acl_ovf_hit && (!result.acl_hit || slot.acl_ovf_prio > result.acl_prio)) begin
      if (result.acl_hit) acl_ovf_wins++;
      result.acl_hit = 1'b1;
      result.acl_prio = slot.acl_ovf_prio;
      result.acl_result = slot.acl_ovf_result;
    end
    if (result.acl_hit && result.acl_prio == 0) acl_zero_prio++;
    if (slot.acl_force_miss) begin
      if (result.acl_hit) acl_forced++;
      result.acl_hit = 1'b0;
      result.acl_prio = '0;
      result.acl_result = '0;
    end
    result.acl_error = slot.acl_error;

    exp_hits += int'(result.hit);
    exp_errs += int'(result.error);
    exp_acl_hits += int'(result.acl_hit);
    exp_acl_errs += int'(result.acl_error);
    expected.push_back(result);
  endtask

  // Cycle 7 outputs of a maintenance read
  task automatic check_cycle7(slot_t slot);
    for (int f = 0; f < 2; f++) begin
      logic want = slot.def_read[f] && slot.def_err[f] != ERR_NONE;
      if (def_rpt_valid[f] !== want) fail("def report valid", int'(def_rpt_valid[f]), int'(want));
      if (want) begin
        reports++;
        if (def_rpt_vrf !== slot.vrf) fail("def report vrf", int'(def_rpt_vrf), int'(slot.vrf));
        if (def_rpt_err[f*2+:2] !== slot.def_err[f])
          fail("def report err", int'(def_rpt_err[f*2+:2]), int'(slot.def_err[f]));
      end
    end
    if (slot.valid && !slot.search && slot.op == MOP_DEF_READ) begin
      if (def_rsp_err !== slot.def_err[slot.family])
        fail("def read err", int'(def_rsp_err), int'(slot.def_err[slot.family]));
      if (slot.def_err[slot.family] != ERR_UNC) begin
        if (def_rsp_valid !== slot.def_valid[slot.family])
          fail("def read valid", int'(def_rsp_valid), int'(slot.def_valid[slot.family]));
        if (def_rsp_valid && def_rsp_nh !== slot.def_nh[slot.family])
          fail("def read nh", int'(def_rsp_nh), int'(slot.def_nh[slot.family]));
      end
    end
  endtask

  task automatic drive(int t);
    slot_t at3 = slots.exists(t - 3) ? slots[t-3] : idle_slot(t - 3);
    slot_t at7 = slots.exists(t - 7) ? slots[t-7] : idle_slot(t - 7);
    s3_valid = at3.valid;
    s3_search = at3.search;
    s3_op = at3.op;
    s3_family = at3.family;
    s3_vrf = at3.vrf;
    s3_nh = at3.nh;
    s3_evalid = at3.evalid;
    s3_initdef = at3.initdef;
    s7_valid = at7.valid;
    s7_search = at7.search;
    s7_tag = at7.tag;
    s7_force_miss = at7.force_miss;
    s7_family = at7.family;
    s7_bank_hit = at7.bank_hit;
    for (int b = 0; b < NUM_BANKS; b++) begin
      s7_bank_len[b*LEN_BITS+:LEN_BITS] = at7.bank_len[b];
      s7_bank_nh[b*NH_BITS+:NH_BITS] = at7.bank_nh[b];
    end
    s7_error   = at7.error;
    s7_ovf_hit = at7.ovf_hit;
    s7_ovf_len = at7.ovf_len;
    s7_ovf_nh  = at7.ovf_nh;
    s7_acl_force_miss = at7.acl_force_miss;
    s7_acl_bank_hit = at7.acl_bank_hit;
    for (int b = 0; b < NUM_BANKS; b++) begin
      s7_acl_bank_prio[b*PRIORITY_BITS+:PRIORITY_BITS] = at7.acl_bank_prio[b];
      s7_acl_bank_result[b*NH_BITS+:NH_BITS] = at7.acl_bank_result[b];
    end
    s7_acl_error = at7.acl_error;
    s7_acl_ovf_hit = at7.acl_ovf_hit;
    s7_acl_ovf_prio = at7.acl_ovf_prio;
    s7_acl_ovf_result = at7.acl_ovf_result;
  endtask

  initial begin
    int t;
    int phase_end;
    fork
      begin
        repeat (CYCLES + VRFS + RESET_TRIALS * 10 + 2000) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    m_result_ready = 1'b1;
    drive(-100);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Initialization sweep of every VRF, then traffic
    phase_end = VRFS + CYCLES;
    for (t = 0; t < phase_end + 40; t++) begin
      slot_t slot;
      @(negedge clk);

      // Reset in mid-traffic drops everything in flight, the tables stay
      if (t == VRFS + CYCLES / 4) begin
        rst_n = 1'b0;
        slots.delete();
        expected.delete();
        in_flight = 0;
        drive(t);
        repeat (3) @(negedge clk);
        if (m_result_valid) fail("result during reset", 1, 0);
        rst_n = 1'b1;
        results_at_reset = results;
        pushes = 0;
        push_hits = 0;
        push_errs = 0;
        exp_hits = 0;
        exp_errs = 0;
        push_acl_hits = 0;
        push_acl_errs = 0;
        exp_acl_hits = 0;
        exp_acl_errs = 0;
      end

      // Result port, ready held high in the first half
      if (t > VRFS + CYCLES / 2) begin
        if (m_result_valid && !m_result_ready) stalls++;
        m_result_ready = ($urandom % 3) != 0;
      end
      if (m_result_valid && m_result_ready) begin
        result_t want;
        #1;
        if (expected.size() == 0) fail("unexpected result", int'(m_result_tag), 0);
        else begin
          want = expected.pop_front();
          results++;
          in_flight--;
          if (m_result_tag !== want.tag) fail("tag", int'(m_result_tag), int'(want.tag));
          if (m_result_hit !== want.hit) fail("hit", int'(m_result_hit), int'(want.hit));
          if (m_result_len !== want.len) fail("len", int'(m_result_len), int'(want.len));
          if (m_result_nh !== want.nh) fail("nh", int'(m_result_nh), int'(want.nh));
          if (m_result_error !== want.error) fail("error", int'(m_result_error), int'(want.error));
          if (m_result_acl_hit !== want.acl_hit)
            fail("acl_hit", int'(m_result_acl_hit), int'(want.acl_hit));
          if (m_result_acl_priority !== want.acl_prio)
            fail("acl_priority", int'(m_result_acl_priority), int'(want.acl_prio));
          if (m_result_acl_result !== want.acl_result)
            fail("acl_result", int'(m_result_acl_result), int'(want.acl_result));
          if (m_result_acl_error !== want.acl_error)
            fail("acl_error", int'(m_result_acl_error), int'(want.acl_error));
          if (t <= VRFS + CYCLES / 2) begin
            latency_checked++;
            if (t - want.issue != RESULT_LATENCY) fail("latency", t - want.issue, RESULT_LATENCY);
          end
        end
      end
      if (res_push) begin
        pushes++;
        push_hits += int'(res_hit);
        push_errs += int'(res_err);
        push_acl_hits += int'(res_acl_hit);
        push_acl_errs += int'(res_acl_err);
      end
      if ((res_acl_hit || res_acl_err) && !res_push) fail("ACL strobe without a push", 1, 0);

      // Cycle 7 outputs of the slot issued seven cycles ago
      if (slots.exists(t - 7)) check_cycle7(slots[t-7]);

      // Issue in cycle 0 while results have room
      if (t < VRFS) begin
        slot = idle_slot(t);
        slot.valid = 1'b1;
        slot.op = MOP_INIT_ROW;
        slot.initdef = 1'b1;
        slot.vrf = VRF_BITS'(t);
      end else if (t < phase_end && ($urandom % 5) == 0) begin
        slot = random_maintenance(t);
      end else if (t < phase_end && in_flight < RESULT_FIFO_DEPTH && ($urandom % 8) != 0) begin
        slot = random_search(t);
        in_flight++;
      end else begin
        slot = idle_slot(t);
      end
      slots[t] = slot;

      // Backdoor flips land before the cycle-3 read
      if (t > VRFS && ($urandom % 50) == 0) flip($urandom % 2, $urandom % TEST_VRFS);
      if (slots.exists(t - 3)) begin
        slot_t reading;
        reading = slots[t-3];
        model_cycle3(reading);
        slots[t-3] = reading;
      end
      if (slots.exists(t - 7) && slots[t-7].valid && slots[t-7].search) model_result(slots[t-7]);
      if (slots.exists(t - 8)) slots.delete(t - 8);
      drive(t);
    end

    if (expected.size() != 0) fail("results left", expected.size(), 0);
    if (pushes != results - results_at_reset)
      fail("push count", pushes, results - results_at_reset);
    if (push_hits != exp_hits) fail("hit strobes", push_hits, exp_hits);
    if (push_errs != exp_errs) fail("error strobes", push_errs, exp_errs);
    if (push_acl_hits != exp_acl_hits) fail("ACL hit strobes", push_acl_hits, exp_acl_hits);
    if (push_acl_errs != exp_acl_errs) fail("ACL error strobes", push_acl_errs, exp_acl_errs);

    // Resets of one edge while scrub reads of an erroring entry fill cycles 3
    // to 6. No default-table report may follow, because nothing was read
    // after the reset.
    for (int trial = 0; trial < RESET_TRIALS; trial++) begin
      automatic int vrf = $urandom % TEST_VRFS;
      @(negedge clk);
      flip(0, vrf);
      flip(1, vrf);
      drive(-100);
      s3_valid = 1'b1;
      s3_op = MOP_READ_SETS;
      s3_vrf = VRF_BITS'(vrf);
      repeat (4) @(negedge clk);
      rst_n = 1'b0;
      s3_valid = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      for (int wait_cycle = 0; wait_cycle < 4; wait_cycle++) begin
        if (def_rpt_valid !== 2'b00)
          fail($sformatf("def report %0d cycles after a reset of one edge", wait_cycle),
               int'(def_rpt_valid), 0);
        @(negedge clk);
      end
      reset_trials++;
    end
    $display(
        "results %0d, default hits %0d, overflow wins %0d, ties %0d, reports %0d, latency %0d, stalls %0d, errors %0d",
        results, default_hits, ovf_wins, ties, reports, latency_checked, stalls, errors);
    $display("one-edge resets %0d", reset_trials);
    $display(
        "ACL: hits %0d, bank ties %0d, overflow ties %0d, overflow wins over a bank %0d, forced misses %0d, priority-0 hits %0d, errors %0d",
        exp_acl_hits, acl_ties, acl_ovf_ties, acl_ovf_wins, acl_forced, acl_zero_prio, exp_acl_errs);
    if (errors == 0 && results > 1000 && default_hits > 50 && ties > 100 && reports > 20 &&
        stalls > 100 && exp_acl_hits > 1000 && acl_ovf_ties > 50 && acl_ovf_wins > 50 &&
        acl_forced > 50 && acl_zero_prio > 10 && exp_acl_errs > 50 &&
        reset_trials == RESET_TRIALS && (NUM_BANKS < 2 || acl_ties > 100))
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
