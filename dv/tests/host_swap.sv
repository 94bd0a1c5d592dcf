// =============================================================================
// host_swap.sv : host reads across a record commit and CAM swap
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 44;
  localparam int SPARE = 1;
  localparam int STATE_MAPPED = 1;

  bit write_done;
  bit committed;
  int reads;
  int spare_reads;

  function automatic logic [31:0] line_addr(input int line, input int word);
    return {10'd0, 1'(BANK), 8'(SECTOR), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic logic [31:0] cell_word(input int psect, input logic [31:0] addr);
    cbr_ref_pkg::decode_t line;
    line = cbr_tb.ref_model.decode(
        cbr_tb.u_flash.read_ideal(BANK, psect, int'(addr[12:4]), cbr_tb.ref_model.nominal_ref));
    return line.data[32*addr[3:2]+:32];
  endfunction

  // Host side: every read returns the main sector's word or the spare's. Once
  // a spare word has been seen no main word may follow, and every read issued
  // after the commit was observed must come from the spare.
  task automatic reader();
    logic [31:0] addr;
    logic [31:0] data;
    logic        resp;
    int          cycles;
    bit          switched;
    bit          after_commit;
    int          tail_reads;
    switched   = 1'b0;
    tail_reads = 0;
    while (!write_done || tail_reads < 12) begin
      if (write_done) tail_reads++;
      addr         = line_addr($urandom_range(5), $urandom_range(3));
      after_commit = committed;
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      reads++;
      cbr_tb.check_eq(resp, 1'b0, $sformatf("read %0d OKAY", reads));
      if (data === cell_word(spare_psect(SPARE), addr)) begin
        switched = 1'b1;
        spare_reads++;
      end else begin
        cbr_tb.check_eq(data, cell_word(SECTOR, addr), $sformatf(
                        "read %0d main data @%h", reads, addr));
        cbr_tb.check(!switched, $sformatf("read %0d main data after spare data", reads));
        cbr_tb.check(!after_commit, $sformatf("read %0d main data after the commit", reads));
      end
      if (reads > 20_000) break;
    end
  endtask

  task automatic writer();
    logic        slverr;
    logic [31:0] value;
    int          polls;
    cbr_tb.u_apb.write(TEST_CTRL_OFFSET, TEST_KEY, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "test mode entry");
    for (int spare = 0; spare < SPARES; spare++) begin
      cbr_tb.u_apb.write(REC_TABLE_OFFSET + 12'(128 * BANK + 4 * spare),
                         spare == SPARE ? 32'({2'(STATE_MAPPED), 8'(SECTOR)}) : 32'd0, 4'hF,
                         slverr);
      cbr_tb.check_eq(slverr, 1'b0, "REC_TABLE write");
    end
    cbr_tb.u_apb.write(REC_CTRL_OFFSET + 12'(128 * BANK), 32'd1, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "record write accepted");
    polls = 0;
    do begin
      cbr_tb.u_apb.read(REC_STATUS_OFFSET + 12'(128 * BANK), value, slverr);
      polls++;
    end while (value[1] !== 1'b1 && polls < 200_000);
    committed  = value[2];
    write_done = 1'b1;
    cbr_tb.check_eq(value[3:1], 3'b011, "record committed without error");
  endtask

  initial begin
    int cycles;

    cbr_tb.begin_test("host_swap");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h5A01);
    cbr_tb.preload_sector_random(BANK, spare_psect(SPARE), 32'h5A02);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    fork
      reader();
      writer();
    join
    cbr_tb.note($sformatf("%0d reads, %0d from the spare", reads, spare_reads));
    cbr_tb.check(spare_reads > 0, "reads reached the spare after the swap");

    // the model learns of the commit here
    cbr_tb.ref_model.boot_load(BANK);
    cbr_tb.ref_model.buffer_invalidate(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(SPARE),
                    "model reads the new record");
    cbr_tb.apb_check(REC_STATE_OFFSET + 12'(128 * BANK), {
                     4'd0,
                     1'b1,
                     3'd0,
                     1'b0,
                     7'(cbr_tb.ref_model.highest_nonblank[BANK] + 1),
                     4'd0,
                     12'(cbr_tb.ref_model.boot_seq[BANK])
                     }, "REC_STATE after the write");
    cbr_tb.apb_check(CAM_ENTRY_OFFSET + 12'(4 * (BANK * SPARES + SPARE)), {1'b1, 23'd0, 8'(SECTOR)},
                     "CAM entry after the swap");

    // the mapping survives a reset
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(line_addr(300, 1), "after reset", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cbr_tb.u_flash.last_read_psect[BANK], spare_psect(SPARE),
                    "read strobed the spare");

    cbr_tb.finish();
  end

endmodule
