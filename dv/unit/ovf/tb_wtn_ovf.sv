// Random overflow store traffic against a list model
module tb_wtn_ovf #(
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
    parameter VECTORS      = 40000
);
  `include "wtn_defs.vh"

  localparam POOL = 8;
  localparam LATENCY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic s3_valid;
  logic s3_search;
  logic [MOP_BITS-1:0] s3_op;
  logic s3_family;
  logic [VRF_BITS-1:0] s3_vrf;
  logic [LEN_BITS-1:0] s3_len;
  logic [ADDR_BITS-1:0] s3_addr;
  logic [NH_BITS-1:0] s3_nh;
  logic s3_evalid;
  logic [OVF_IDX_BITS-1:0] s3_idx;
  wire s7_hit;
  wire [LEN_BITS-1:0] s7_len;
  wire [NH_BITS-1:0] s7_nh;
  wire s7_exact_hit;
  wire s7_free_hit;
  wire [OVF_IDX_BITS-1:0] s7_free_idx;
  wire [OVF_CNT_BITS-1:0] s7_count;
  wire s7_rd_valid;
  wire s7_rd_family;
  wire [VRF_BITS-1:0] s7_rd_vrf;
  wire [LEN_BITS-1:0] s7_rd_len;
  wire [ADDR_BITS-1:0] s7_rd_addr;
  wire [NH_BITS-1:0] s7_rd_nh;
  wire [OVF_CNT_BITS-1:0] count;

  wtn_ovf #(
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
      .clk         (clk),
      .rst_n       (rst_n),
      .s3_valid    (s3_valid),
      .s3_search   (s3_search),
      .s3_op       (s3_op),
      .s3_family   (s3_family),
      .s3_vrf      (s3_vrf),
      .s3_len      (s3_len),
      .s3_addr     (s3_addr),
      .s3_nh       (s3_nh),
      .s3_evalid   (s3_evalid),
      .s3_idx      (s3_idx),
      .s7_hit      (s7_hit),
      .s7_len      (s7_len),
      .s7_nh       (s7_nh),
      .s7_exact_hit(s7_exact_hit),
      .s7_free_hit (s7_free_hit),
      .s7_free_idx (s7_free_idx),
      .s7_count    (s7_count),
      .s7_rd_valid (s7_rd_valid),
      .s7_rd_family(s7_rd_family),
      .s7_rd_vrf   (s7_rd_vrf),
      .s7_rd_len   (s7_rd_len),
      .s7_rd_addr  (s7_rd_addr),
      .s7_rd_nh    (s7_rd_nh),
      .count       (count)
  );

  // Model entries
  logic m_valid[OVF_DEPTH];
  logic m_family[OVF_DEPTH];
  logic [VRF_BITS-1:0] m_vrf[OVF_DEPTH];
  int m_len[OVF_DEPTH];
  logic [ADDR_BITS-1:0] m_prefix[OVF_DEPTH];
  logic [NH_BITS-1:0] m_nh[OVF_DEPTH];
  logic [ADDR_BITS-1:0] pool[POOL];

  typedef struct {
    logic valid;
    logic search;
    logic [MOP_BITS-1:0] op;
    logic hit;
    int len;
    logic [NH_BITS-1:0] nh;
    logic exact_hit;
    logic free_hit;
    int free_idx;
    int count;
    logic rd_valid;
    logic rd_family;
    logic [VRF_BITS-1:0] rd_vrf;
    int rd_len;
    logic [ADDR_BITS-1:0] rd_addr;
    logic [NH_BITS-1:0] rd_nh;
  } expect_t;

  expect_t pending[$];
  int errors = 0;
  int searches = 0;
  int hits = 0;
  int ties = 0;
  int exacts = 0;
  int full_seen = 0;
  int flushes = 0;
  int updates = 0;
  int double_updates = 0;

  function automatic logic [ADDR_BITS-1:0] prefix_mask(int len);
    logic [ADDR_BITS-1:0] mask = '0;
    for (int i = 0; i < ADDR_BITS; i++) if (i < len) mask[ADDR_BITS-1-i] = 1'b1;
    return mask;
  endfunction

  function automatic int model_count();
    int total = 0;
    for (int e = 0; e < OVF_DEPTH; e++) total += int'(m_valid[e]);
    return total;
  endfunction

  function automatic logic [ADDR_BITS-1:0] random_addr();
    logic [ADDR_BITS-1:0] addr = {$urandom, $urandom, $urandom, $urandom};
    logic [ADDR_BITS-1:0] base = pool[$urandom%POOL];
    int keep = $urandom % (ADDR_BITS + 1);
    return (base & prefix_mask(keep)) | (addr & ~prefix_mask(keep));
  endfunction

  function automatic int family_max(logic family);
    return family ? V6_BITS : V4_BITS;
  endfunction

  task automatic fail(string what, int got, int want);
    errors++;
    $error("%s: got %0h, expected %0h", what, got, want);
  endtask

  task automatic check(expect_t exp);
    if (!exp.valid) return;
    if (exp.search) begin
      if (s7_hit !== exp.hit) fail("hit", int'(s7_hit), int'(exp.hit));
      else if (exp.hit) begin
        if (int'(s7_len) != exp.len) fail("len", int'(s7_len), exp.len);
        if (s7_nh !== exp.nh) fail("nh", int'(s7_nh), int'(exp.nh));
      end
    end else if (exp.op == MOP_READ_KEY) begin
      if (s7_exact_hit !== exp.exact_hit)
        fail("exact hit", int'(s7_exact_hit), int'(exp.exact_hit));
      if (s7_free_hit !== exp.free_hit) fail("free hit", int'(s7_free_hit), int'(exp.free_hit));
      else if (exp.free_hit && int'(s7_free_idx) != exp.free_idx)
        fail("free idx", int'(s7_free_idx), exp.free_idx);
      if (int'(s7_count) != exp.count) fail("count", int'(s7_count), exp.count);
    end else if (exp.op == MOP_OVF_READ) begin
      if (s7_rd_valid !== exp.rd_valid) fail("rd valid", int'(s7_rd_valid), int'(exp.rd_valid));
      else if (exp.rd_valid) begin
        if (s7_rd_family !== exp.rd_family)
          fail("rd family", int'(s7_rd_family), int'(exp.rd_family));
        if (s7_rd_vrf !== exp.rd_vrf) fail("rd vrf", int'(s7_rd_vrf), int'(exp.rd_vrf));
        if (int'(s7_rd_len) != exp.rd_len) fail("rd len", int'(s7_rd_len), exp.rd_len);
        if (s7_rd_addr !== exp.rd_addr) fail("rd addr", int'(s7_rd_addr), int'(exp.rd_addr));
        if (s7_rd_nh !== exp.rd_nh) fail("rd nh", int'(s7_rd_nh), int'(exp.rd_nh));
      end
    end
  endtask

  // One slot: drive it, predict from the state it sees, then apply its write
  task automatic random_slot(output expect_t exp, input bit filling);
    int pick = $urandom % 100;
    int key = $urandom % OVF_DEPTH;
    exp.valid  = ($urandom % 10) != 0;
    exp.search = pick < 55;
    if (pick < 55) exp.op = 4'($urandom);
    else if (pick < 70) exp.op = MOP_READ_KEY;
    else if (pick < 82) exp.op = MOP_OVF_WRITE;
    else if (pick < 88) exp.op = MOP_OVF_UPDATE;
    else if (pick < 94 || filling) exp.op = MOP_OVF_READ;
    else if (pick < 97) exp.op = MOP_OVF_FLUSH;
    else if (pick < 98) exp.op = (($urandom % 4) == 0) ? MOP_OVF_CLEAR : MOP_NOP;
    else exp.op = MOP_DEF_WRITE;
    s3_valid  = exp.valid;
    s3_search = exp.search;
    s3_op     = exp.op;
    s3_family = $urandom % 2;
    s3_vrf    = VRF_BITS'($urandom % 3);
    s3_len    = LEN_BITS'($urandom % (family_max(s3_family) + 1));
    s3_addr   = random_addr();
    s3_nh     = NH_BITS'($urandom);
    s3_evalid = filling || ($urandom % 8) != 0;
    s3_idx    = OVF_IDX_BITS'($urandom % OVF_DEPTH);
    // Keys and some writes reuse a resident entry
    if (m_valid[key] && ($urandom % 2) && !exp.search) begin
      s3_family = m_family[key];
      s3_vrf    = m_vrf[key];
      s3_len    = LEN_BITS'(m_len[key]);
      s3_addr   = m_prefix[key];
      if (exp.op == MOP_OVF_WRITE) s3_nh = ($urandom % 2) ? m_nh[key] : s3_nh;
    end
    if (exp.op == MOP_READ_KEY && ($urandom % 3) != 0)
      s3_addr = s3_addr & prefix_mask(int'(s3_len));
    predict(exp);
  endtask

  // A search or key read of a resident entry, so that a reset right after it
  // catches a hit in the pipeline
  task automatic resident_slot(output expect_t exp, input bit search);
    int start = $urandom % OVF_DEPTH;
    int key = -1;
    for (int i = 0; i < OVF_DEPTH && key < 0; i++)
      if (m_valid[(start+i)%OVF_DEPTH]) key = (start + i) % OVF_DEPTH;
    if (key < 0) $fatal(1, "TEST FAILED: no resident entry before the mid-traffic reset");
    exp.valid = 1'b1;
    exp.search = search;
    exp.op = MOP_READ_KEY;
    s3_valid = 1'b1;
    s3_search = search;
    s3_op = MOP_READ_KEY;
    s3_family = m_family[key];
    s3_vrf = m_vrf[key];
    s3_len = LEN_BITS'(m_len[key]);
    s3_addr = m_prefix[key];
    s3_nh = NH_BITS'($urandom);
    s3_evalid = 1'b0;
    s3_idx = OVF_IDX_BITS'($urandom % OVF_DEPTH);
    predict(exp);
  endtask

  // Expected result of the slot driven now, from the state it sees, then its
  // write applied to the model
  task automatic predict(inout expect_t exp);
    int tie_count = 0;
    int exact_count = 0;
    exp.hit = 1'b0;
    exp.len = 0;
    exp.nh = '0;
    exp.exact_hit = 1'b0;
    exp.free_hit = 1'b0;
    exp.free_idx = 0;
    exp.count = model_count();
    for (int e = OVF_DEPTH - 1; e >= 0; e--) begin
      bit match = m_valid[e] && m_family[e] == s3_family && m_vrf[e] == s3_vrf &&
          ((m_prefix[e] ^ s3_addr) & prefix_mask(
          m_len[e]
      )) == '0;
      if (match && (!exp.hit || m_len[e] >= exp.len)) begin
        if (exp.hit && m_len[e] == exp.len) tie_count++;
        exp.hit = 1'b1;
        exp.len = m_len[e];
        exp.nh  = m_nh[e];
      end
      if (match && m_len[e] == int'(s3_len)) begin
        exp.exact_hit = 1'b1;
        exact_count++;
      end
      if (!m_valid[e]) begin
        exp.free_hit = 1'b1;
        exp.free_idx = e;
      end
    end
    exp.rd_valid  = m_valid[s3_idx];
    exp.rd_family = m_family[s3_idx];
    exp.rd_vrf    = m_vrf[s3_idx];
    exp.rd_len    = m_len[s3_idx];
    exp.rd_addr   = m_prefix[s3_idx];
    exp.rd_nh     = m_nh[s3_idx];

    if (exp.valid && exp.search) begin
      searches++;
      hits += int'(exp.hit);
      ties += tie_count;
    end
    if (exp.valid && !exp.search && exp.op == MOP_READ_KEY) begin
      exacts += int'(exp.exact_hit);
      full_seen += int'(!exp.free_hit);
    end

    // Writes at the end of cycle 3
    if (exp.valid && !exp.search) begin
      case (exp.op)
        MOP_OVF_WRITE: begin
          m_valid[s3_idx]  = s3_evalid;
          m_family[s3_idx] = s3_family;
          m_vrf[s3_idx]    = s3_vrf;
          m_len[s3_idx]    = int'(s3_len);
          m_prefix[s3_idx] = s3_addr & prefix_mask(int'(s3_len));
          m_nh[s3_idx]     = s3_nh;
        end
        MOP_OVF_UPDATE: begin
          updates++;
          double_updates += int'(exact_count > 1);
          for (int e = 0; e < OVF_DEPTH; e++) begin
            if (m_valid[e] && m_family[e] == s3_family && m_vrf[e] == s3_vrf &&
                m_len[e] == int'(s3_len) &&
                ((m_prefix[e] ^ s3_addr) & prefix_mask(m_len[e])) == '0) begin
              if (s3_evalid) m_nh[e] = s3_nh;
              else m_valid[e] = 1'b0;
            end
          end
        end
        MOP_OVF_CLEAR: for (int e = 0; e < OVF_DEPTH; e++) m_valid[e] = 1'b0;
        MOP_OVF_FLUSH: begin
          flushes++;
          for (int e = 0; e < OVF_DEPTH; e++) if (m_vrf[e] == s3_vrf) m_valid[e] = 1'b0;
        end
        default: ;
      endcase
    end
  endtask

  // One slot of the directed cases, on the IPv4 family
  task automatic directed_slot(input logic [MOP_BITS-1:0] op, input logic search,
                               input logic [VRF_BITS-1:0] vrf, input int len,
                               input logic [ADDR_BITS-1:0] addr, input logic [NH_BITS-1:0] nh,
                               input logic evalid, input int index);
    expect_t exp;
    @(negedge clk);
    if (pending.size() == LATENCY) check(pending.pop_front());
    exp.valid = 1'b1;
    exp.search = search;
    exp.op = op;
    s3_valid = 1'b1;
    s3_search = search;
    s3_op = op;
    s3_family = FAMILY_V4;
    s3_vrf = vrf;
    s3_len = LEN_BITS'(len);
    s3_addr = addr;
    s3_nh = nh;
    s3_evalid = evalid;
    s3_idx = OVF_IDX_BITS'(index);
    predict(exp);
    pending.push_back(exp);
  endtask

  task automatic idle_slots(int slots);
    expect_t exp;
    exp.valid = 1'b0;
    repeat (slots) begin
      @(negedge clk);
      if (pending.size() == LATENCY) check(pending.pop_front());
      s3_valid = 1'b0;
      pending.push_back(exp);
    end
  endtask

  // A route held in two entries, beside a shorter route of the same prefix
  // and the same route in another VRF. One update rewrites both copies, and
  // one more empties both and lowers the count by two.
  task automatic update_two_copies();
    localparam int LEN = 3;
    localparam int LAST = OVF_DEPTH - 1;
    logic [ADDR_BITS-1:0] prefix = ADDR_BITS'(5) << (ADDR_BITS - LEN);
    logic [ADDR_BITS-1:0] probe = prefix | ADDR_BITS'(1);
    logic [NH_BITS-1:0] nh_new = NH_BITS'(9);

    directed_slot(MOP_OVF_CLEAR, 1'b0, 1, LEN, prefix, 0, 1'b0, 0);
    directed_slot(MOP_OVF_WRITE, 1'b0, 1, LEN, prefix, NH_BITS'(1), 1'b1, 1);
    directed_slot(MOP_OVF_WRITE, 1'b0, 1, LEN, prefix, NH_BITS'(2), 1'b1, LAST);
    directed_slot(MOP_OVF_WRITE, 1'b0, 1, LEN - 1, prefix, NH_BITS'(3), 1'b1, 0);
    directed_slot(MOP_OVF_WRITE, 1'b0, 2, LEN, prefix, NH_BITS'(4), 1'b1, 2);
    directed_slot(MOP_READ_KEY, 1'b0, 1, LEN, prefix, 0, 1'b0, 0);

    // Rewrite both copies
    directed_slot(MOP_OVF_UPDATE, 1'b0, 1, LEN, prefix, nh_new, 1'b1, 0);
    if (m_nh[1] != nh_new || m_nh[LAST] != nh_new || m_nh[0] != NH_BITS'(3) ||
        m_nh[2] != NH_BITS'(4))
      fail("model after the rewriting update", int'(m_nh[1]), int'(nh_new));
    for (int e = 0; e < 4; e++) directed_slot(MOP_OVF_READ, 1'b0, 1, LEN, prefix, 0, 1'b0, e);
    directed_slot(MOP_OVF_READ, 1'b0, 1, LEN, prefix, 0, 1'b0, LAST);
    directed_slot(MOP_READ_KEY, 1'b0, 1, LEN, prefix, 0, 1'b0, 0);
    directed_slot(MOP_NOP, 1'b1, 1, 0, probe, 0, 1'b0, 0);
    idle_slots(2);
    if (int'(count) != 4) fail("count after the rewriting update", int'(count), 4);

    // Empty both copies
    directed_slot(MOP_OVF_UPDATE, 1'b0, 1, LEN, prefix, 0, 1'b0, 0);
    if (m_valid[1] || m_valid[LAST] || !m_valid[0] || !m_valid[2])
      fail("model after the emptying update", int'(m_valid[1]), 0);
    directed_slot(MOP_READ_KEY, 1'b0, 1, LEN, prefix, 0, 1'b0, 0);
    directed_slot(MOP_NOP, 1'b1, 1, 0, probe, 0, 1'b0, 0);
    directed_slot(MOP_OVF_READ, 1'b0, 1, LEN, prefix, 0, 1'b0, 1);
    directed_slot(MOP_OVF_READ, 1'b0, 1, LEN, prefix, 0, 1'b0, LAST);
    idle_slots(LATENCY + 1);
    if (int'(count) != 2) fail("count after the emptying update", int'(count), 2);
  endtask

  initial begin
    static int   cycle = 0;
    static logic last_removal = 1'b0;
    fork
      begin
        repeat (VECTORS * 2 + 1000) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    for (int p = 0; p < POOL; p++) pool[p] = {$urandom, $urandom, $urandom, $urandom};
    for (int e = 0; e < OVF_DEPTH; e++) m_valid[e] = 1'b0;
    s3_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // No slot was issued, so nothing may hit while the pipeline fills
    repeat (6) begin
      @(negedge clk);
      if (s7_hit || s7_exact_hit) fail("hit with no slot after reset", int'(s7_hit), 0);
    end

    for (int v = 0; v < VECTORS + LATENCY; v++) begin
      expect_t exp;
      @(negedge clk);
      if (pending.size() == LATENCY) check(pending.pop_front());

      // Live count, except just after a flush or an emptying update, which
      // lands a cycle late
      if (!last_removal && int'(count) != model_count())
        fail("live count", int'(count), model_count());

      // Reset in mid-traffic empties the store
      if (v == VECTORS / 2) begin
        rst_n = 1'b0;
        s3_valid = 1'b0;
        pending.delete();
        for (int e = 0; e < OVF_DEPTH; e++) m_valid[e] = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        if (count != '0) fail("count after reset", int'(count), 0);

        // Slots caught in the pipeline by the reset must not come out
        repeat (4) begin
          @(negedge clk);
          if (s7_hit || s7_exact_hit)
            fail("hit or exact hit after a reset in mid-traffic", int'({s7_hit, s7_exact_hit}), 0);
        end
      end

      // The second quarter fills the store, and the slots just before the
      // reset hit resident entries
      if (v == VECTORS / 2 - 2 || v == VECTORS / 2 - 1) resident_slot(exp, v == VECTORS / 2 - 2);
      else random_slot(exp, v >= VECTORS / 4 && v < VECTORS / 2);
      if (v >= VECTORS) begin
        exp.valid = 1'b0;
        s3_valid  = 1'b0;
      end
      last_removal = exp.valid && !exp.search &&
          (exp.op == MOP_OVF_FLUSH || (exp.op == MOP_OVF_UPDATE && !s3_evalid));
      pending.push_back(exp);
    end

    update_two_copies();

    $display("searches %0d, hits %0d, ties %0d, exact %0d, full %0d, flushes %0d, updates %0d",
             searches, hits, ties, exacts, full_seen, flushes, updates);
    $display("updates of two or more entries %0d, errors %0d", double_updates, errors);
    if (errors == 0 && hits > 100 && exacts > 100 && ties > 10 && full_seen > 10 &&
        updates > 100 && double_updates > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule

bind wtn_ovf wtn_ovf_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .SET_BITS      (SET_BITS),
    .WAYS          (WAYS),
    .V4_BITS       (V4_BITS),
    .V6_BITS       (V6_BITS),
    .VRF_BITS      (VRF_BITS),
    .NH_BITS       (NH_BITS),
    .OVF_DEPTH     (OVF_DEPTH),
    .REPAIR_DEPTH  (REPAIR_DEPTH),
    .ACL_ID_BITS   (ACL_ID_BITS),
    .RANGE_CHECKERS(RANGE_CHECKERS),
    .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
) u_ovf_chk (.*);
