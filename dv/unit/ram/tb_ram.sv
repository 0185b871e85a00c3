// RAM wrapper unit test: random traffic against a reference array

module ram_lane #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 27,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_BITS = $clog2(DEPTH);

  logic                 en;
  logic                 we;
  logic [ADDR_BITS-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  wtn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model  [DEPTH];
  bit               written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) value[chunk+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  // Drive one access or one idle cycle
  task automatic access (input bit write, input int unsigned location);
    en    <= 1'b1;
    we    <= write;
    addr  <= ADDR_BITS'(location);
    wdata <= random_word();
    @(posedge clk);
  endtask

  task automatic idle();
    en    <= 1'b0;
    we    <= 1'($urandom_range(1));
    addr  <= ADDR_BITS'($urandom_range(DEPTH - 1));
    wdata <= random_word();
    @(posedge clk);
  endtask

  // Reference model, updated at the clock edge that performs the access
  bit                      read_pending;
  int unsigned             read_location;
  logic        [WIDTH-1:0] read_expected;

  always @(posedge clk) begin
    read_pending <= 1'b0;
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end else if (en && written[addr]) begin
      read_pending  <= 1'b1;
      read_location <= addr;
      read_expected <= model[addr];
    end
  end

  // Check in the second half of the next cycle, after the driver has moved on
  always @(negedge clk) begin
    if (read_pending) begin
      checks++;
      if (rdata !== read_expected) begin
        errors++;
        $error("%m: read of %0d gave %h, expected %h", read_location, rdata, read_expected);
      end
    end
  end

  int window_base;

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
    for (int location = 0; location < DEPTH; location++) written[location] = 1'b0;
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    repeat (2) @(posedge clk);

`ifdef WTN_ASAP7_MACROS
    if ((DEPTH * WIDTH > 4096) != ($size(u_ram.mem) == 1)) begin
      errors++;
      $error("%m: macro tiling not selected as expected");
    end
`else
    // Backdoor both ways through u_ram.mem
    for (int pass = 0; pass < 16; pass++) begin
      int unsigned location;
      logic [WIDTH-1:0] value;
      location            = $urandom_range(DEPTH - 1);
      value               = random_word();
      u_ram.mem[location] = value;
      model[location]     = value;
      written[location]   = 1'b1;
      access (1'b0, location);
      access (1'b1, location);
      idle();
      checks++;
      if (u_ram.mem[location] !== model[location]) begin
        errors++;
        $error("%m: backdoor sees %h at %0d, expected %h", u_ram.mem[location], location,
               model[location]);
      end
    end
`endif

    // Random traffic in a moving window, so reads find written words
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned location;
      if (cycle % 256 == 0) window_base = $urandom_range(DEPTH - 1);
      location = (window_base + $urandom_range(15)) % DEPTH;
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: access (1'b1, location);
        4, 5, 6, 7: access (1'b0, location);
        default: idle();
      endcase
    end

    // Full sweep, then read back everything
    for (int location = 0; location < DEPTH; location++) access (1'b1, location);
    for (int location = 0; location < DEPTH; location++) access (1'b0, location);
    idle();
    idle();
    done = 1'b1;
  end

endmodule

module tb_ram;

  localparam int LANES = 5;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [LANES-1:0] done;
  int errors[LANES];
  int checks[LANES];

  // Full bank row, default table, reduced bank, layout bank, reduced table
  ram_lane #(
      .DEPTH(4096),
      .WIDTH(288)
  ) u_bank_full (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  ram_lane #(
      .DEPTH(1024),
      .WIDTH(27)
  ) u_default_full (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  ram_lane #(
      .DEPTH(8),
      .WIDTH(144)
  ) u_bank_reduced (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  ram_lane #(
      .DEPTH(512),
      .WIDTH(288)
  ) u_bank_layout (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  ram_lane #(
      .DEPTH(4),
      .WIDTH(27)
  ) u_default_reduced (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  initial begin
    automatic int total_errors = 0;
    automatic int total_checks = 0;
    @(posedge clk);
    fork
      wait (&done);
      begin
        repeat (100000) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog expired");
      end
    join_any
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_checks += checks[lane];
      if (checks[lane] < 16) begin
        total_errors++;
        $error("lane %0d made only %0d checks", lane, checks[lane]);
      end
    end
    for (int lane = 0; lane < LANES; lane++) $display("lane %0d: %0d checks", lane, checks[lane]);
    $display("ram: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
