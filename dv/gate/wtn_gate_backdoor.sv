// Backdoor row writes of tb_top_smoke into the macro models of the netlist
module wtn_gate_backdoor;

  localparam ROW_ADDR_BITS = 8;

  // The pnr size has two banks of two macro pairs each, and the flattened
  // netlist names every macro with one escaped identifier
  logic [ROW_ADDR_BITS-1:0] row;
  logic [1:0] place;

  always @(tb_top_smoke.bd_write) begin
    row   = tb_top_smoke.bd_set[ROW_ADDR_BITS-1:0];
    place = {tb_top_smoke.bd_bank[0], tb_top_smoke.bd_set[ROW_ADDR_BITS]};
    if (tb_top_smoke.bd_bank > 1 || tb_top_smoke.bd_set > 511) begin
      $fatal(1, "wtn_gate_backdoor: bank %0d set %0d is outside the pnr size",
             tb_top_smoke.bd_bank, tb_top_smoke.bd_set);
    end
    case (place)
      2'd0: begin
        tb_top_smoke.dut.\g_bank[0].u_bank.u_ram.genblk1.g_bank_row.g_group[0].u_low .mem[row] =
            tb_top_smoke.bd_row[255:0];
        tb_top_smoke.dut.\g_bank[0].u_bank.u_ram.genblk1.g_bank_row.g_group[0].u_high .mem[row] =
            tb_top_smoke.bd_row[287:256];
      end
      2'd1: begin
        tb_top_smoke.dut.\g_bank[0].u_bank.u_ram.genblk1.g_bank_row.g_group[1].u_low .mem[row] =
            tb_top_smoke.bd_row[255:0];
        tb_top_smoke.dut.\g_bank[0].u_bank.u_ram.genblk1.g_bank_row.g_group[1].u_high .mem[row] =
            tb_top_smoke.bd_row[287:256];
      end
      2'd2: begin
        tb_top_smoke.dut.\g_bank[1].u_bank.u_ram.genblk1.g_bank_row.g_group[0].u_low .mem[row] =
            tb_top_smoke.bd_row[255:0];
        tb_top_smoke.dut.\g_bank[1].u_bank.u_ram.genblk1.g_bank_row.g_group[0].u_high .mem[row] =
            tb_top_smoke.bd_row[287:256];
      end
      default: begin
        tb_top_smoke.dut.\g_bank[1].u_bank.u_ram.genblk1.g_bank_row.g_group[1].u_low .mem[row] =
            tb_top_smoke.bd_row[255:0];
        tb_top_smoke.dut.\g_bank[1].u_bank.u_ram.genblk1.g_bank_row.g_group[1].u_high .mem[row] =
            tb_top_smoke.bd_row[287:256];
      end
    endcase
  end

endmodule

bind tb_top_smoke wtn_gate_backdoor u_gate_backdoor ();
