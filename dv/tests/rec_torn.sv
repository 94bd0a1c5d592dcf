// =============================================================================
// rec_torn.sv : torn log slots booted repeatedly with read noise
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam real NOISE_SIGMA = 0.5;
  localparam int BOOTS = 3;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // REC_STATE, REC_SPARE and the CAM after a boot, from the model's boot load
  task automatic check_boot(input int bank, input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    int          sequence_number;
    int          next_slot;
    bit          rewrite;
    rewrite = cbr_tb.ref_model.boot_rewrite[bank];
    sequence_number = cbr_tb.ref_model.boot_seq[bank] + (rewrite ? 1 : 0);
    next_slot = cbr_tb.ref_model.highest_nonblank[bank] + 1 + (rewrite ? 1 : 0);
    expected = REC_STATE_READY_MASK | (rewrite ? REC_STATE_BOOT_REWRITE_MASK : 32'd0)
             | (32'(next_slot) << REC_STATE_NEXT_SLOT_LSB) | 32'(sequence_number);
    reg_read(rec_reg(REC_STATE_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value, expected, $sformatf("%s REC_STATE bank %0d", tag, bank));
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(4 * spare), value, tag);
      cbr_tb.check_eq(value, 32'(cbr_tb.ref_model.spare_table[bank][spare]), $sformatf(
                      "%s REC_SPARE %0d", tag, spare));
      reg_read(CAM_ENTRY_OFFSET + 12'(4 * (8 * bank + spare)), value, tag);
      expected = cbr_tb.ref_model.spare_table[bank][spare][9:8] == 2'd1
               ? (CAM_ENTRY_VALID_MASK | 32'(cbr_tb.ref_model.spare_table[bank][spare][7:0]))
               : 32'd0;
      cbr_tb.check_eq(value, expected, $sformatf("%s CAM entry %0d", tag, 8 * bank + spare));
    end
  endtask

  // Copy 0 of a slot partly programmed towards a record: some target-0 cells
  // moved well past the blank-check code, some close to it, some short of it.
  function automatic void tear_slot(input int slot, input int sequence_number,
                                    input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    real               levels   [3] = '{123.5, 121.0, 117.0};
    int                zeros;
    codeword = cbr_tb.ref_model.record_codeword(sequence_number, entries);
    zeros    = 0;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      if (codeword[bit_index]) continue;
      cbr_tb.u_flash.force_threshold(0, PSECT_INFO_BASE, slot, bit_index, levels[zeros%3]);
      zeros++;
    end
  endfunction

  function automatic void check_slot(input int slot, input int sequence_number,
                                     input logic [9:0] entries[SPARES], input string tag);
    cbr_ref_pkg::slot_result_t result;
    result = cbr_tb.ref_model.read_slot(0, slot);
    cbr_tb.check(result.accepted && result.clean, $sformatf("%s: slot %0d clean", tag, slot));
    cbr_tb.check_eq(result.voted, cbr_tb.ref_model.make_record(sequence_number, entries), $sformatf(
                    "%s: slot %0d record", tag, slot));
  endfunction

  task automatic boot_with_noise(input int boots, input string tag, input bit first_rewrites,
                                 input logic [31:0] spare_data, input int mapped_sector);
    logic [31:0] word;
    logic        resp;
    int          cycles;
    for (int boot = 0; boot < boots; boot++) begin
      cbr_tb.u_flash.set_noise(NOISE_SIGMA);
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      cbr_tb.u_flash.set_noise(0.0);
      cbr_tb.check_eq(cbr_tb.ref_model.boot_rewrite[0], first_rewrites && boot == 0, $sformatf(
                      "%s boot %0d: model rewrite", tag, boot));
      check_boot(0, $sformatf("%s boot %0d", tag, boot));
      cbr_tb.u_ahb.read(host_addr(0, mapped_sector, 0, 1), 3'd2, word, resp, cycles);
      cbr_tb.check_eq(word, spare_data, $sformatf(
                      "%s boot %0d: sector %0d from its spare", tag, boot, mapped_sector));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [       9:0] entries    [SPARES];
    logic [       9:0] torn       [SPARES];
    logic [DATA_W-1:0] spare_data;
    logic [      31:0] value;
    int                polls;

    cbr_tb.begin_test("rec_torn");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) spare_data[32*word+:32] = $urandom();
    cbr_tb.u_flash.preload_line(0, PSECT_SPARE_BASE + 2, 0, cbr_tb.ref_model.encode(spare_data));
    cbr_tb.u_flash.preload_line(0, PSECT_SPARE_BASE + 3, 0, cbr_tb.ref_model.encode(~spare_data));

    // Slot 0 and slots 2, 3 hold records, slot 1 is torn
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    torn = entries;
    entries[0] = {2'd1, 8'd10};
    cbr_tb.preload_record(0, 0, 1, entries);
    torn[5] = {2'd1, 8'd99};
    tear_slot(1, 2, torn);
    entries[1] = {2'd1, 8'd20};
    cbr_tb.preload_record(0, 2, 2, entries);
    entries[2] = {2'd1, 8'd30};
    cbr_tb.preload_record(0, 3, 3, entries);

    // The torn slot is not blank on any boot and changes nothing
    boot_with_noise(BOOTS, "torn below", 1'b0, spare_data[32+:32], 30);
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[0], 3, "model chose slot 3");
    cbr_tb.check_eq(cbr_tb.ref_model.highest_nonblank[0], 3, "model: slot 3 highest");
    cbr_tb.check(!cbr_tb.ref_model.read_slot(0, 1).blank, "model: torn slot 1 not blank");

    // A record write goes above the highest non-blank slot
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    entries[3] = {2'd1, 8'd40};
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_write(rec_reg(REC_TABLE_OFFSET, 0) + 12'(4 * spare), 32'(entries[spare]), "REC_TABLE");
    end
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(0), 4, "model: next slot 4");
    reg_write(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK, "record write");
    polls = 0;
    do begin
      reg_read(rec_reg(REC_STATUS_OFFSET, 0), value, "REC_STATUS");
      polls++;
    end while (value[REC_STATUS_DONE_LSB] !== 1'b1 && polls < 100_000);
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK, "record committed");
    check_slot(4, 4, entries, "record write");
    cbr_tb.check(cbr_tb.ref_model.read_slot(0, 5).blank, "slot 5 still blank");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value & (REC_STATE_NEXT_SLOT_MASK | REC_STATE_SEQ_MASK),
                    (32'd5 << REC_STATE_NEXT_SLOT_LSB) | 32'd4, "REC_STATE after the write");
    cbr_tb.ref_model.boot_load(0);
    cbr_tb.ref_model.buffer_invalidate(0);
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(host_addr(0, 40, 0, 2), "sector 40 from spare 3", 1'b1, 3'd2, polls);

    // A torn slot above the chosen one is rewritten once, then left alone
    tear_slot(5, 5, torn);
    boot_with_noise(BOOTS, "torn above", 1'b1, ~spare_data[32+:32], 40);
    check_slot(6, 5, entries, "boot rewrite");
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[0], 6, "model chose the rewritten slot 6");
    cbr_tb.check(cbr_tb.ref_model.read_slot(0, 7).blank, "slot 7 still blank");

    cbr_tb.finish();
  end

endmodule
