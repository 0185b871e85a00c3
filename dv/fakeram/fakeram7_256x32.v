// Behavioural model of the ASAP7 fakeram7_256x32 macro

module fakeram7_256x32 (
    output reg [31:0] rd_out,
    input      [ 7:0] addr_in,
    input             we_in,
    input      [31:0] wd_in,
    input             clk,
    input             ce_in
);

  reg     [31:0] mem  [0:255];

  // Random contents at time zero
  integer        word;
  initial begin
    for (word = 0; word < 256; word = word + 1) begin
      mem[word] = $random;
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
