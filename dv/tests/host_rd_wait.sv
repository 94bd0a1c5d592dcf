// =============================================================================
// host_rd_wait.sv : miss latency follows RD_WAIT, remapped or not
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int STATE_MAPPED = 1;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  initial begin
    logic       [9:0] entries  [SPARES];
    int               plain;
    int               mapped;
    int               hit;
    logic             slverr;
    // RD_WAIT and the macro access time that fits inside it
    static int        waits    [     8] = '{0, 1, 2, 3, 5, 11, 20, 31};
    static real       access_ns[     8] = '{1.0, 1.0, 3.0, 6.0, 10.0, 25.0, 25.0, 25.0};

    cbr_tb.begin_test("host_rd_wait");
    foreach (entries[spare]) entries[spare] = '0;
    entries[2] = {2'(STATE_MAPPED), 8'd70};
    cbr_tb.preload_record(1, 0, 1, entries);
    cbr_tb.preload_sector_random(1, 70, 32'hD001);
    cbr_tb.preload_sector_random(1, 71, 32'hD002);
    cbr_tb.preload_sector_random(1, 258, 32'hD003);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    foreach (waits[index]) begin
      cbr_tb.u_flash.set_access_time(access_ns[index] * 1ns);
      cbr_tb.u_apb.write(CFG_RD_WAIT_OFFSET, 32'(waits[index]), 4'hF, slverr);
      cbr_tb.check_eq(slverr, 1'b0, "RD_WAIT write");
      cbr_tb.apb_check(CFG_RD_WAIT_OFFSET, 32'(waits[index]), "RD_WAIT readback");
      cbr_tb.ref_model.rd_wait = waits[index];

      cbr_tb.wait_bank_idle(1);
      cbr_tb.host_read_check(line_addr(1, 71, 10 + index, 0), "plain miss", 1'b1, 3'd2, plain);
      cbr_tb.wait_bank_idle(1);
      cbr_tb.host_read_check(line_addr(1, 70, 10 + index, 0), "remapped miss", 1'b1, 3'd2, mapped);
      cbr_tb.host_read_check(line_addr(1, 70, 10 + index, 1), "remapped hit", 1'b1, 3'd2, hit);
      cbr_tb.check_eq(mapped, plain, $sformatf("RD_WAIT %0d remapped equals plain", waits[index]));
      cbr_tb.check_eq(plain, ((waits[index] == 0) ? 1 : waits[index]) + 3, $sformatf("RD_WAIT %0d miss", waits[index]));
      cbr_tb.check_eq(hit, 1, $sformatf("RD_WAIT %0d hit", waits[index]));
      cbr_tb.measure($sformatf("host_miss_cycles_rd_wait_%0d", waits[index]), plain);
    end

    cbr_tb.finish();
  end

endmodule
