// =============================================================================
// bank_strobe_nominal.sv : host reads across a lone settle-done high
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes against the model's own settling state
  // ---------------------------------------------------------------------------
  // Only the sectors of this test are read by the host, so their strobes
  // are host strobes.
  int unsigned strobe_faults;
  int unsigned host_strobes;

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[bank] === 1'b1
          && int'(cbr_tb.fm_addr[bank][MADDR_W-1-:PSECT_W]) == 30 + bank) begin
        host_strobes++;
        if (cbr_tb.u_flash.settling[bank]
            || cbr_tb.fm_ref_code[bank] !== 8'(cbr_tb.ref_model.nominal_ref)) begin
          strobe_faults++;
          cbr_tb.note($sformatf("strobe bank %0d code %0d before the nominal code settled", bank,
                                cbr_tb.fm_ref_code[bank]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  // After each NOMINAL_REF write, settle-done drops at once and is high for
  // one cycle only, in cycle 4 or 5 of the new code, before the real rise.
  // With no minimum settle time, only the blanking and the low-then-high
  // rule keep the lone high from settling the code. A high from cycle 6 on
  // follows a low past the blanking and is a valid settle, so it is not used. Host reads of both banks
  // wait in the meantime and must be strobed only after the real rise.
  initial begin
    int cycles;
    int nominal;

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("bank_strobe_nominal");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, 30 + bank, 32'h8300 + bank);
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");
    reg_write(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, 32'd1, "no minimum settle time");

    nominal = cbr_tb.ref_model.nominal_ref;
    for (int pass = 0; pass < 4; pass++) begin
      int blip;
      blip = 4 + pass % 2;
      cbr_tb.wait_banks_idle();
      for (int bank = 0; bank < NUM_BANKS; bank++) cbr_tb.u_flash.set_settle_blip(bank, blip);
      cbr_tb.ref_model.nominal_ref = nominal + (pass % 2 == 0 ? 1 : 0);
      reg_write(cbr_regs_pkg::CFG_NOMINAL_REF_OFFSET, 32'(cbr_tb.ref_model.nominal_ref),
                $sformatf("nominal with a high in cycle %0d", blip));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cbr_tb.host_read_check(line_addr(bank, 30 + bank, 10 * pass + 1, pass), $sformatf(
                               "pass %0d blip %0d bank %0d", pass, blip, bank), 1'b0, 3'd2, cycles);
      end
    end

    for (int bank = 0; bank < NUM_BANKS; bank++) cbr_tb.u_flash.set_settle_blip(bank, 0);
    cbr_tb.ref_model.nominal_ref = nominal;
    reg_write(cbr_regs_pkg::CFG_NOMINAL_REF_OFFSET, 32'(nominal), "nominal restored");
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(line_addr(0, 30, 99, 1), "after", 1'b1, 3'd2, cycles);

    cbr_tb.check(host_strobes >= 9, $sformatf("%0d host strobes seen", host_strobes));
    cbr_tb.check_eq(strobe_faults, 0, "every strobe at the settled nominal code");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
