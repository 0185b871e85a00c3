// Result path rules of wtn_arb
module wtn_arb_chk #(
    parameter NUM_BANKS = 16,
    parameter NH_BITS   = 20
) (
    input                         clk,
    input                         rst_n,
    input                         s7_valid,
    input                         s7_search,
    input [                 15:0] s7_tag,
    input                         s7_force_miss,
    input                         s7_family,
    input [        NUM_BANKS-1:0] s7_bank_hit,
    input [      NUM_BANKS*8-1:0] s7_bank_len,
    input [NUM_BANKS*NH_BITS-1:0] s7_bank_nh,
    input                         s7_error,
    input                         s7_ovf_hit,
    input [                  7:0] s7_ovf_len,
    input [          NH_BITS-1:0] s7_ovf_nh,
    input                         s7_acl_force_miss,
    input [        NUM_BANKS-1:0] s7_acl_bank_hit,
    input [     NUM_BANKS*16-1:0] s7_acl_bank_prio,
    input [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result,
    input                         s7_acl_error,
    input                         s7_acl_ovf_hit,
    input [                 15:0] s7_acl_ovf_prio,
    input [          NH_BITS-1:0] s7_acl_ovf_result,
    input [                  1:0] s7_def_hit,
    input [        2*NH_BITS-1:0] s7_def_nh,
    input [                  1:0] s7_def_err,
    input                         s11_valid,
    input [16+1+8+NH_BITS+1+1+NH_BITS+16+1-1:0] s11_result,
    input                         push,
    input                         fifo_ready,
    input                         m_result_valid,
    input                         m_result_ready,
    input                         m_result_hit,
    input [                  7:0] m_result_len,
    input [          NH_BITS-1:0] m_result_nh,
    input                         m_result_acl_hit,
    input [          NH_BITS-1:0] m_result_acl_result,
    input [                 15:0] m_result_acl_priority,
    input                         res_push,
    input                         res_hit,
    input                         res_err,
    input                         res_acl_hit,
    input                         res_acl_err,
    input [                  1:0] s5_table_read,
    input [                  1:0] def_rpt_valid
);

  // The top keeps one FIFO entry per search in flight, so a push never stalls
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready);

  // A miss carries no length or next hop
  a_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_hit |-> m_result_len == 8'd0 && m_result_nh == '0);

  // Longest match in cycle 7: banks in order with the lowest bank on a tie,
  // the overflow store only when strictly longer, then the family's default
  localparam ROUTE_BITS = 16 + 1 + 8 + NH_BITS + 1;
  localparam ACL_BITS = 1 + NH_BITS + 16 + 1;
  localparam RESULT_BITS = ROUTE_BITS + ACL_BITS;

  logic                   best_hit;
  logic [            7:0] best_len;
  logic [    NH_BITS-1:0] best_nh;
  logic [ ROUTE_BITS-1:0] expected;

  always_comb begin
    best_hit = 1'b0;
    best_len = '0;
    best_nh  = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (s7_bank_hit[bank] && (!best_hit || s7_bank_len[bank*8+:8] > best_len)) begin
        best_hit = 1'b1;
        best_len = s7_bank_len[bank*8+:8];
        best_nh  = s7_bank_nh[bank*NH_BITS+:NH_BITS];
      end
    end
    if (s7_ovf_hit && (!best_hit || s7_ovf_len > best_len)) begin
      best_hit = 1'b1;
      best_len = s7_ovf_len;
      best_nh  = s7_ovf_nh;
    end

    if (s7_force_miss) expected = {s7_tag, 1'b0, 8'd0, {NH_BITS{1'b0}}, 1'b0};
    else if (best_hit) expected = {s7_tag, 1'b1, best_len, best_nh, 1'b0};
    else if (s7_def_hit[s7_family])
      expected = {s7_tag, 1'b1, 8'd0, s7_def_nh[s7_family*NH_BITS+:NH_BITS], 1'b0};
    else expected = {s7_tag, 1'b0, 8'd0, {NH_BITS{1'b0}}, 1'b0};
    expected[0] = s7_error || s7_def_err[s7_family];
  end

  // Highest priority in cycle 7: banks in order with the lowest bank on a
  // tie, the ACL overflow store only when strictly higher
  logic                acl_best_hit;
  logic [        15:0] acl_best_prio;
  logic [ NH_BITS-1:0] acl_best_result;
  logic [ACL_BITS-1:0] acl_expected;

  always_comb begin
    acl_best_hit = 1'b0;
    acl_best_prio = '0;
    acl_best_result = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (s7_acl_bank_hit[bank] &&
          (!acl_best_hit || s7_acl_bank_prio[bank*16+:16] > acl_best_prio)) begin
        acl_best_hit = 1'b1;
        acl_best_prio = s7_acl_bank_prio[bank*16+:16];
        acl_best_result = s7_acl_bank_result[bank*NH_BITS+:NH_BITS];
      end
    end
    if (s7_acl_ovf_hit && (!acl_best_hit || s7_acl_ovf_prio > acl_best_prio)) begin
      acl_best_hit = 1'b1;
      acl_best_prio = s7_acl_ovf_prio;
      acl_best_result = s7_acl_ovf_result;
    end
    if (s7_acl_force_miss) acl_expected = {1'b0, {NH_BITS{1'b0}}, 16'd0, s7_acl_error};
    else acl_expected = {acl_best_hit, acl_best_result, acl_best_prio, s7_acl_error};
  end

  // Every search's result enters the FIFO four cycles later, as expected
  a_longest :
  assert property (@(posedge clk) disable iff (!rst_n)
      s7_valid && s7_search |-> ##4 s11_valid && s11_result[RESULT_BITS-1-:ROUTE_BITS] == $past(
      expected, 4
  ));

  a_highest :
  assert property (@(posedge clk) disable iff (!rst_n)
      s7_valid && s7_search |-> ##4 s11_valid && s11_result[ACL_BITS-1:0] == $past(
      acl_expected, 4
  ));

  a_push_searched :
  assert property (@(posedge clk) disable iff (!rst_n) s11_valid |-> $past(
      s7_valid && s7_search, 4
  ));

  // Counter strobes only with a push
  a_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_hit || res_err || res_acl_hit || res_acl_err) |-> res_push);

  // Valid never drops without a handshake
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_ready |=> m_result_valid);

  // No result during reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_result_valid);

  // A default-table error report needs a read in cycle 5 two cycles before,
  // with no reset in between
  for (genvar family = 0; family < 2; family++) begin : g_def_report
    a_def_report_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        def_rpt_valid[family] |-> $past(rst_n, 1) && $past(rst_n, 2) && $past(
        s5_table_read[family], 2
    ));
  end

endmodule

bind wtn_arb wtn_arb_chk #(
    .NUM_BANKS(NUM_BANKS),
    .NH_BITS  (NH_BITS)
) u_arb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .s7_def_hit    (s7_def_hit_reg),
    .s7_def_nh     (s7_def_nh_reg),
    .s7_def_err    (s7_def_err_reg),
    .s11_valid     (s11_valid_reg),
    .s11_result    (s11_result_reg),
    .push          (s11_valid_reg),
    .fifo_ready    (unused_ready),
    .m_result_valid(m_result_valid),
    .m_result_ready(m_result_ready),
    .m_result_hit  (m_result_hit),
    .m_result_len  (m_result_len),
    .m_result_nh   (m_result_nh),
    .m_result_acl_hit(m_result_acl_hit),
    .m_result_acl_result(m_result_acl_result),
    .m_result_acl_priority(m_result_acl_priority),
    .res_push      (res_push),
    .res_hit       (res_hit),
    .res_err       (res_err),
    .res_acl_hit   (res_acl_hit),
    .res_acl_err   (res_acl_err),
    .s5_table_read (s5_read_reg),
    .def_rpt_valid (def_rpt_valid)
);
