// Synthesized netlist from unknown state: every control output known after reset
`timescale 1ns / 1ps

module tb_gate_reset #(
    parameter VRF_BITS     = 10,
    parameter V6_BITS      = 128,
    parameter NH_BITS      = 20,
    parameter RESET_CYCLES = 4,
    parameter CHECK_CYCLES = 1200
);

  localparam [11:0] ID_OFFSET = 12'h000;
  localparam [11:0] STATUS_OFFSET = 12'h008;
  localparam [31:0] ID_VALUE = 32'h57544E01;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  // Handshake inputs are driven, payloads are left unknown
  reg s_search_valid = 1'b0;
  reg m_result_ready = 1'b0;
  reg s_cmd_tvalid = 1'b0;
  reg m_cpl_tready = 1'b0;
  reg s_axil_awvalid = 1'b0;
  reg s_axil_wvalid = 1'b0;
  reg s_axil_bready = 1'b0;
  reg s_axil_arvalid = 1'b0;
  reg [11:0] s_axil_araddr = 12'bx;
  reg s_axil_rready = 1'b0;

  wire s_search_ready;
  wire m_result_valid;
  wire [15:0] m_result_tag;
  wire m_result_hit;
  wire [7:0] m_result_len;
  wire [NH_BITS-1:0] m_result_nh;
  wire m_result_error;
  wire m_result_acl_hit;
  wire [NH_BITS-1:0] m_result_acl_result;
  wire [15:0] m_result_acl_priority;
  wire m_result_acl_error;
  wire s_cmd_tready;
  wire m_cpl_tvalid;
  wire [63:0] m_cpl_tdata;
  wire m_cpl_tlast;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire irq;

  wtn_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_search_valid (s_search_valid),
      .s_search_ready (s_search_ready),
      .s_search_vrf   ({VRF_BITS{1'bx}}),
      .s_search_family(1'bx),
      .s_search_addr  ({V6_BITS{1'bx}}),
      .s_search_tag   (16'bx),
      .s_search_src_addr('x),
      .s_search_proto('x),
      .s_search_sport('x),
      .s_search_dport('x),
      .s_search_l4_valid('x),
      .s_search_acl_id('x),
      .m_result_valid (m_result_valid),
      .m_result_ready (m_result_ready),
      .m_result_tag   (m_result_tag),
      .m_result_hit   (m_result_hit),
      .m_result_len   (m_result_len),
      .m_result_nh    (m_result_nh),
      .m_result_error (m_result_error),
      .m_result_acl_hit(m_result_acl_hit),
      .m_result_acl_result(m_result_acl_result),
      .m_result_acl_priority(m_result_acl_priority),
      .m_result_acl_error(m_result_acl_error),
      .s_cmd_tvalid   (s_cmd_tvalid),
      .s_cmd_tready   (s_cmd_tready),
      .s_cmd_tdata    (64'bx),
      .s_cmd_tlast    (1'bx),
      .m_cpl_tvalid   (m_cpl_tvalid),
      .m_cpl_tready   (m_cpl_tready),
      .m_cpl_tdata    (m_cpl_tdata),
      .m_cpl_tlast    (m_cpl_tlast),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (12'bx),
      .s_axil_awprot  (3'bx),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (32'bx),
      .s_axil_wstrb   (4'bx),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (3'bx),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq)
  );

  // Every ready and valid, then irq
  wire [9:0] handshakes = {
    s_search_ready,
    m_result_valid,
    s_cmd_tready,
    m_cpl_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };
  wire [3:0] responses = {s_axil_bresp, s_axil_rresp};

  integer errors = 0;
  integer cycle;
  integer init_cycles;
  reg [31:0] read_data;

  task automatic check_known(input [8*24-1:0] phase);
    begin
      if ((^handshakes === 1'bx) || (^responses === 1'bx)) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("ERROR %0s, cycle %0d: handshakes %b, bresp %b, rresp %b", phase, cycle,
                   handshakes, s_axil_bresp, s_axil_rresp);
        end
      end
    end
  endtask

  task automatic axil_read(input [11:0] address, output [31:0] data);
    integer wait_cycles;
    begin
      @(negedge clk);
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = address;
      s_axil_rready  = 1'b1;
      wait_cycles    = 0;
      @(posedge clk);
      while (s_axil_arready !== 1'b1 && wait_cycles < 100) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_araddr  = 12'bx;
      while (s_axil_rvalid !== 1'b1 && wait_cycles < 100) begin
        wait_cycles = wait_cycles + 1;
        @(negedge clk);
      end
      data = s_axil_rdata;
      if (wait_cycles >= 100 || s_axil_rresp !== 2'b00) begin
        errors = errors + 1;
        $display("ERROR read of 0x%03h: rvalid %b, rresp %b after %0d cycles", address,
                 s_axil_rvalid, s_axil_rresp, wait_cycles);
      end
      @(posedge clk);
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
  endtask

  initial begin
    // Reset from unknown state, outputs low from the second edge on
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= 1) begin
        check_known("in reset");
        if (handshakes[9:1] !== 9'd0) begin
          errors = errors + 1;
          $display("ERROR in reset, cycle %0d: a ready or valid is high (%b)", cycle,
                   handshakes);
        end
      end
    end
    rst_n = 1'b1;

    // Through the init sweep and beyond, with every sink ready
    m_result_ready = 1'b1;
    m_cpl_tready   = 1'b1;
    s_axil_bready  = 1'b1;
    init_cycles    = -1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
      if (init_cycles < 0 && s_search_ready === 1'b1) init_cycles = cycle;
    end

    if (init_cycles < 0) begin
      errors = errors + 1;
      $display("ERROR s_search_ready never rose after reset");
    end

    // Two register reads, then a last look
    axil_read(ID_OFFSET, read_data);
    if (read_data !== ID_VALUE) begin
      errors = errors + 1;
      $display("ERROR ID reads %h", read_data);
    end
    axil_read(STATUS_OFFSET, read_data);
    if (read_data[0] !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR STATUS reads %h, init_done is not set", read_data);
    end
    for (cycle = 0; cycle < 16; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after the reads");
    end

    $display("reset %0d cycles, %0d cycles checked, search ready %0d cycles after reset",
             RESET_CYCLES, CHECK_CYCLES, init_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
