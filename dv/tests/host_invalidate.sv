// =============================================================================
// host_invalidate.sv : program and erase pulses clear that bank's buffers
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int OTHER = 1;

  // Settle at nominal after the command, a few cycles of arbitration and one
  // miss: the wait bound of a read issued as soon as the command is seen done.
  localparam int SETTLE_BOUND = 100;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(64 * bank);
  endfunction

  // Issues a command through the registers and polls until it ends.
  task automatic pe_command(input int bank, input int op, input int sector, input int line,
                            input logic [DATA_W-1:0] data, output int status);
    logic        slverr;
    logic [31:0] value;
    int          polls;
    cbr_tb.u_apb.write(pe_reg(PE_ADDR_OFFSET, bank), {7'd0, 9'(sector), 7'd0, 9'(line)}, 4'hF,
                       slverr);
    for (int word = 0; word < 4; word++) begin
      cbr_tb.u_apb.write(pe_reg(PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], 4'hF,
                         slverr);
    end
    cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, bank), 32'h100 | 32'(op), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "command accepted");
    polls = 0;
    do begin
      cbr_tb.u_apb.read(pe_reg(PE_STATUS_OFFSET, bank), value, slverr);
      polls++;
    end while (value[1] !== 1'b1 && polls < 100_000);
    cbr_tb.check(value[1] === 1'b1, "command done");
    status = int'(value[6:4]);
    cbr_tb.note($sformatf(
                "command op %0d on %0d/%0d ended with status %0d after %0d pulses",
                op,
                sector,
                line,
                status,
                value[23:16]
                ));
  endtask

  initial begin
    int           cycles;
    int           status;
    logic [127:0] data;

    cbr_tb.begin_test("host_invalidate");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, 50, 32'hC001);
    cbr_tb.preload_sector_random(OTHER, 50, 32'hC002);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    // two buffered lines in the bank and one in the other bank
    cbr_tb.host_read_check(line_addr(BANK, 50, 10, 0), "fill A", 1'b1, 3'd2, cycles);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(BANK, 50, 11, 0), "fill B", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(line_addr(OTHER, 50, 12, 0), "fill other bank", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(line_addr(BANK, 50, 10, 1), "A hits", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, 1, "A buffered");

    // program a blank line elsewhere in the bank
    data = 128'hF0E1_D2C3_B4A5_9687_7869_5A4B_3C2D_1E0F;
    cbr_tb.check(cbr_tb.ref_model.program_blank_ok(BANK, 51, 7, data), "target line is blank");
    pe_command(BANK, 0, 51, 7, data, status);
    cbr_tb.check_eq(status, 0, "program OK");
    cbr_tb.check(cbr_tb.ref_model.program_verified(BANK, 51, 7, data),
                 "every programmed cell above the program-verify code");

    // read at once: bounded wait, then every buffered line of the bank misses
    cbr_tb.host_read_check(line_addr(BANK, 50, 10, 2), "A after program", 1'b0, 3'd2, cycles);
    cbr_tb.check(cycles > 1 && cycles <= cbr_tb.ref_model.rd_wait + 3 + SETTLE_BOUND, $sformatf(
                 "first read after the program missed within the bound (%0d cycles)", cycles));
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(BANK, 50, 11, 2), "B after program", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, cbr_tb.ref_model.rd_wait + 3, "B was invalidated");
    cbr_tb.host_read_check(line_addr(OTHER, 50, 12, 3), "other bank after program", 1'b1, 3'd2,
                           cycles);
    cbr_tb.check_eq(cycles, 1, "other bank kept its line");

    // the programmed line reads back the commanded data
    cbr_tb.wait_bank_idle(BANK);
    for (int word = 0; word < 4; word++) begin
      logic [31:0] value;
      logic        resp;
      void'(cbr_tb.ref_model.host_read(line_addr(BANK, 51, 7, word)));
      cbr_tb.u_ahb.read(line_addr(BANK, 51, 7, word), 3'd2, value, resp, cycles);
      cbr_tb.check_eq(value, data[32*word+:32], $sformatf("programmed word %0d", word));
      cbr_tb.check_eq(resp, 1'b0, "programmed word OKAY");
    end

    // erase the sector: the line reads erased and the buffers are cleared
    cbr_tb.host_read_check(line_addr(BANK, 50, 20, 0), "fill C", 1'b1, 3'd2, cycles);
    pe_command(BANK, 1, 51, 0, '0, status);
    cbr_tb.check_eq(status, 0, "erase OK");
    cbr_tb.check(cbr_tb.ref_model.erase_verified(BANK, 51),
                 "every cell of the sector below the erase-verify code");

    // programming over data that is not erased is refused without a pulse
    cbr_tb.check(!cbr_tb.ref_model.program_blank_ok(BANK, 50, 3, '1 ^ 128'h1),
                 "line 50/3 not blank");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(BANK, 50, 20, 1), "C after erase", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, cbr_tb.ref_model.rd_wait + 3, "C was invalidated");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(BANK, 51, 7, 0), "erased line", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], 32'hFFFF_FFFF, "erased line reads ones");

    begin
      int pulses;
      pulses = cbr_tb.u_flash.prog_pulses[BANK];
      pe_command(BANK, 0, 50, 3, '1 ^ 128'h1, status);
      cbr_tb.check_eq(status, 1, "program of a line that is not blank is NOT_BLANK");
      cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[BANK], pulses, "no pulse for a refused program");
    end

    cbr_tb.finish();
  end

endmodule
