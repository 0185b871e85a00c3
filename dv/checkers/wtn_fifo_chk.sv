// Handshake and occupancy rules of wtn_fifo
module wtn_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter COUNT_BITS = $clog2(DEPTH + 1)
) (
    input                  clk,
    input                  rst_n,
    input                  s_valid,
    input                  s_ready,
    input [     WIDTH-1:0] s_data,
    input                  m_valid,
    input                  m_ready,
    input [     WIDTH-1:0] m_data,
    input [COUNT_BITS-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Ready and valid follow the occupancy
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (count != DEPTH));
  a_valid_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (count != 0));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  // Count moves by pushes and pops only
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count == $past(
      count
  ) + ($past(
      push
  ) ? 1 : 0) - ($past(
      pop
  ) ? 1 : 0) || !$past(
      rst_n
  ));

  // Head holds while stalled
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  // Data into an empty FIFO is the next head
  a_head_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && (count == 0 || (count == 1 && pop)) |=> m_data == $past(
      s_data
  ));

  // Unused input kept for a uniform bind
  wire unused_data = ^s_data;

endmodule

bind wtn_fifo wtn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
