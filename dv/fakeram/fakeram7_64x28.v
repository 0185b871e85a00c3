// Behavioural model of the ASAP7 fakeram7_64x28 macro

module fakeram7_64x28 (
    output reg [27:0] rd_out,
    input      [ 5:0] addr_in,
    input             we_in,
    input      [27:0] wd_in,
    input             clk,
    input             ce_in
);

  reg     [27:0] mem  [0:63];

  // Random contents at time zero, from the low 28 bits of each draw
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [31:0] fill;
  /* verilator lint_on UNUSEDSIGNAL */
  integer        word;
  initial begin
    for (word = 0; word < 64; word = word + 1) begin
      fill = $random;
      mem[word] = fill[27:0];
    end
  end

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
