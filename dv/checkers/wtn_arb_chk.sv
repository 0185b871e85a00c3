// Result path rules of wtn_arb
module wtn_arb_chk #(
    parameter NH_BITS = 20
) (
    input               clk,
    input               rst_n,
    input               push,
    input               fifo_ready,
    input               m_result_valid,
    input               m_result_ready,
    input               m_result_hit,
    input [        7:0] m_result_len,
    input [NH_BITS-1:0] m_result_nh,
    input               res_push,
    input               res_hit,
    input               res_err
);

  // The top keeps one FIFO entry per search in flight, so a push never stalls
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready);

  // A miss carries no length or next hop
  a_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_hit |-> m_result_len == 8'd0 && m_result_nh == '0);

  // Counter strobes only with a push
  a_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) (res_hit || res_err) |-> res_push);

  // Valid never drops without a handshake
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_result_valid && !m_result_ready |=> m_result_valid);

  // No result during reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_result_valid);

endmodule

bind wtn_arb wtn_arb_chk #(
    .NH_BITS(NH_BITS)
) u_arb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (s11_valid_reg),
    .fifo_ready    (unused_ready),
    .m_result_valid(m_result_valid),
    .m_result_ready(m_result_ready),
    .m_result_hit  (m_result_hit),
    .m_result_len  (m_result_len),
    .m_result_nh   (m_result_nh),
    .res_push      (res_push),
    .res_hit       (res_hit),
    .res_err       (res_err)
);
