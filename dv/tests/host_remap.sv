// =============================================================================
// host_remap.sv : remapped reads and their latency against plain reads
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int STATE_MAPPED = 1;
  localparam int STATE_RETIRED = 2;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic void flip_cell(input int bank, input int psect, input int line,
                                    input int bit_index);
    real threshold;
    threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
    cbr_tb.u_flash.force_threshold(bank, psect, line, bit_index,
                                   threshold < real'(cbr_tb.ref_model.nominal_ref) ? 170.0 : 90.0);
  endfunction

  // Miss then hit on one line; returns both data-phase lengths.
  task automatic miss_and_hit(input int bank, input int sector, input int line, input string tag,
                              output int miss_cycles, output int hit_cycles);
    cbr_tb.wait_bank_idle(bank);
    cbr_tb.host_read_check(line_addr(bank, sector, line, 1), {tag, " miss"}, 1'b1, 3'd2,
                           miss_cycles);
    cbr_tb.check_eq(cbr_tb.u_flash.last_read_psect[bank], cbr_tb.ref_model.phys_sector(bank, sector
                    ), {tag, " physical sector read"});
    cbr_tb.host_read_check(line_addr(bank, sector, line, 2), {tag, " hit"}, 1'b1, 3'd2, hit_cycles);
  endtask

  initial begin
    logic                 [ 9:0] table0       [SPARES];
    logic                 [ 9:0] table1_old   [SPARES];
    logic                 [ 9:0] table1       [SPARES];
    logic                 [31:0] expected;
    int                          miss_plain;
    int                          hit_plain;
    int                          miss_mapped;
    int                          hit_mapped;
    int                          error_plain;
    int                          error_mapped;
    bit                          rewrite;
    cbr_ref_pkg::decode_t        main_line;

    cbr_tb.begin_test("host_remap");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 18.0);

    // spare tables: bank 0 in slot 0, bank 1 in slots 0 and 1 (slot 1 wins)
    foreach (table0[spare]) begin
      table0[spare]     = '0;
      table1_old[spare] = '0;
      table1[spare]     = '0;
    end
    table0[0]     = {2'(STATE_MAPPED), 8'd5};
    table0[1]     = {2'(STATE_RETIRED), 8'd0};
    table0[3]     = {2'(STATE_MAPPED), 8'd200};
    table1_old[7] = {2'(STATE_MAPPED), 8'd0};
    table1[7]     = {2'(STATE_MAPPED), 8'd0};
    table1[2]     = {2'(STATE_MAPPED), 8'd17};
    cbr_tb.preload_record(0, 0, 1, table0);
    cbr_tb.preload_record(1, 0, 1, table1_old);
    cbr_tb.preload_record(1, 1, 2, table1);

    // main sectors and their spares hold different data
    cbr_tb.preload_sector_random(0, 5, 32'hA001);
    cbr_tb.preload_sector_random(0, 6, 32'hA002);
    cbr_tb.preload_sector_random(0, 200, 32'hA003);
    cbr_tb.preload_sector_random(0, 256, 32'hA004);
    cbr_tb.preload_sector_random(0, 259, 32'hA005);
    cbr_tb.preload_sector_random(1, 0, 32'hA006);
    cbr_tb.preload_sector_random(1, 17, 32'hA007);
    cbr_tb.preload_sector_random(1, 263, 32'hA008);
    cbr_tb.preload_sector_random(1, 258, 32'hA009);

    // uncorrectable lines in a spare and in a plain sector
    flip_cell(0, 256, 9, 3);
    flip_cell(0, 256, 9, 100);
    flip_cell(0, 6, 9, 3);
    flip_cell(0, 6, 9, 100);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // model view of the boot
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(0, 5), 256, "model maps bank 0 sector 5");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(1, 17), 258, "model maps bank 1 sector 17");
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[1], 1, "model takes the highest slot");

    // CAM entries and record state in the registers
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        logic [9:0] entry;
        entry = cbr_tb.ref_model.spare_table[bank][spare];
        cbr_tb.apb_check(cbr_regs_pkg::CAM_ENTRY_OFFSET + 12'(4 * (bank * SPARES + spare)),
                         entry[9:8] == 2'(STATE_MAPPED) ? {1'b1, 23'd0, entry[7:0]} : 32'd0,
                         $sformatf("CAM entry bank %0d spare %0d", bank, spare));
      end
      // a boot rewrite puts the chosen table one slot above the log
      rewrite = cbr_tb.ref_model.boot_rewrite[bank];
      cbr_tb.apb_check(cbr_regs_pkg::REC_STATE_OFFSET + 12'(128 * bank), {
                       4'd0,
                       1'b1,
                       1'b0,
                       1'b0,
                       rewrite,
                       1'b0,
                       7'(cbr_tb.ref_model.highest_nonblank[bank] + 1 + int'(rewrite)),
                       4'd0,
                       12'(cbr_tb.ref_model.boot_seq[bank] + int'(rewrite))
                       }, $sformatf("REC_STATE bank %0d", bank));
      cbr_tb.note($sformatf(
                  "bank %0d boot: slot %0d sequence %0d highest non-blank %0d rewrite %0d",
                  bank,
                  cbr_tb.ref_model.boot_slot[bank],
                  cbr_tb.ref_model.boot_seq[bank],
                  cbr_tb.ref_model.highest_nonblank[bank],
                  rewrite
                  ));
    end

    // the same line offsets in a plain and in a remapped sector
    miss_and_hit(0, 6, 40, "bank 0 plain", miss_plain, hit_plain);
    miss_and_hit(0, 5, 40, "bank 0 remapped", miss_mapped, hit_mapped);
    cbr_tb.check_eq(miss_mapped, miss_plain, "remapped miss equals plain miss");
    cbr_tb.check_eq(hit_mapped, hit_plain, "remapped hit equals plain hit");
    cbr_tb.check_eq(miss_plain, cbr_tb.ref_model.rd_wait + 3, "miss is RD_WAIT + 3");
    cbr_tb.check_eq(hit_plain, 1, "hit is one cycle");
    cbr_tb.measure("host_hit_cycles_plain", hit_plain);
    cbr_tb.measure("host_hit_cycles_remapped", hit_mapped);
    cbr_tb.measure("host_miss_cycles_plain", miss_plain);
    cbr_tb.measure("host_miss_cycles_remapped", miss_mapped);

    // remapped data really comes from the spare
    expected = cbr_tb.ref_model.host_word(line_addr(0, 200, 77, 0));
    miss_and_hit(0, 200, 77, "bank 0 sector 200", miss_mapped, hit_mapped);
    main_line = cbr_tb.ref_model.decode(cbr_tb.u_flash.read_ideal(0, 200, 77, 128));
    cbr_tb.check(main_line.data[31:0] !== expected, "spare and main data differ");
    miss_and_hit(1, 0, 3, "bank 1 sector 0", miss_mapped, hit_mapped);
    miss_and_hit(1, 17, 511, "bank 1 sector 17", miss_mapped, hit_mapped);
    miss_and_hit(1, 18, 511, "bank 1 sector 18 plain", miss_plain, hit_plain);
    miss_and_hit(0, 1, 1, "bank 0 sector 1 unmapped, retired spare", miss_plain, hit_plain);

    // uncorrectable misses, plain and remapped
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(line_addr(0, 6, 9, 0), "plain uncorrectable", 1'b1, 3'd2, error_plain);
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(line_addr(0, 5, 9, 0), "remapped uncorrectable", 1'b1, 3'd2,
                           error_mapped);
    cbr_tb.check_eq(error_mapped, error_plain, "uncorrectable miss equal remapped and plain");
    cbr_tb.measure("host_miss_error_cycles_plain", error_plain);
    cbr_tb.measure("host_miss_error_cycles_remapped", error_mapped);

    // a hit on a remapped line straight after a plain miss, in one pipeline
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(line_addr(0, 5, 40, 0), "remapped line into a buffer", 1'b1, 3'd2,
                           miss_mapped);
    cbr_tb.wait_bank_idle(0);
    begin
      logic [31:0] addrs[$];
      cbr_ref_pkg::host_result_t expected_plain;
      cbr_ref_pkg::host_result_t expected_mapped;
      addrs.push_back(line_addr(0, 6, 300, 0));
      addrs.push_back(line_addr(0, 5, 40, 3));
      expected_plain  = cbr_tb.ref_model.host_read(addrs[0]);
      expected_mapped = cbr_tb.ref_model.host_read(addrs[1]);
      cbr_tb.u_ahb.read_stream(addrs);
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], expected_plain.data, "stream plain data");
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[1], expected_mapped.data, "stream remapped data");
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[0], expected_plain.latency, "stream plain miss");
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[1], expected_mapped.latency, "stream remapped hit");
      cbr_tb.check_eq(expected_mapped.hit, 1'b1, "stream remapped line was buffered");
    end

    cbr_tb.check_ecc_log("remap");
    cbr_tb.finish();
  end

endmodule
