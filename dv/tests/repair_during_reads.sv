// =============================================================================
// repair_during_reads.sv : host reads and user programs during a relocation
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 90;
  localparam int OTHER_SECTOR = 91;
  localparam int SECOND_SECTOR = 92;
  localparam int USER_LINE = 400;
  localparam int OTHER_LINE = 7;
  localparam int REPAIR_TIMEOUT = 2_000_000;
  localparam int PE_TIMEOUT = 200_000;

  line_t           source             [LINES];
  line_t           user_data;
  bit              relocating;
  bit              user_done;
  bit              stop_reader;
  int              reader_reads;
  int              reader_errors;
  int              user_line_reads;
  longint unsigned last_record_pulse;
  longint unsigned first_user_pulse;
  int              source_user_pulses;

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

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Program and erase commands
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [31:0] pe_start_word(input bit erase);
    return PE_CTRL_START_MASK | (erase ? PE_CTRL_OP_MASK : 32'd0);
  endfunction

  task automatic load_command(input int bank, input int sector, input int line, input line_t data,
                              input string tag);
    reg_write(pe_reg(PE_ADDR_OFFSET, bank), (32'(sector) << PE_ADDR_SECT_LSB) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(PE_DATA_OFFSET, bank) + 12'(PE_DATA_STEP * word), data[32*word+:32], tag);
    end
  endtask

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, bank), status, tag);
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < timeout);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int pe_code(input logic [31:0] status);
    return field(status, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB);
  endfunction

  // ---------------------------------------------------------------------------
  // Repair command and result
  // ---------------------------------------------------------------------------
  typedef struct {
    bit             busy;
    bit             done;
    repair_status_e status;
    int             retired;
    int             spare;
    int             fail_line;
  } repair_seen_t;

  function automatic logic [31:0] repair_word(input int bank, input int sector,
                                              input repair_mode_e mode, input int line);
    return REPAIR_CTRL_START_MASK | (32'(bank) << REPAIR_CTRL_BANK_LSB)
         | (32'(sector) << REPAIR_CTRL_SECT_LSB) | (32'(mode) << REPAIR_CTRL_MODE_LSB)
         | (32'(line) << REPAIR_CTRL_LINE_LSB);
  endfunction

  task automatic start_repair(input int bank, input int sector, input repair_mode_e mode,
                              input int line, input line_t data, input string tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(REPAIR_DATA_OFFSET + 12'(REPAIR_DATA_STEP * word), data[32*word+:32], tag);
    end
    reg_write(REPAIR_CTRL_OFFSET, repair_word(bank, sector, mode, line), {tag, " start"});
  endtask

  task automatic read_repair(output repair_seen_t seen, input string tag);
    logic [31:0] value;
    reg_read(REPAIR_STATUS_OFFSET, value, tag);
    seen.busy = value[REPAIR_STATUS_BUSY_LSB];
    seen.done = value[REPAIR_STATUS_DONE_LSB];
    seen.status =
        repair_status_e'(field(value, REPAIR_STATUS_STATUS_MASK, REPAIR_STATUS_STATUS_LSB));
    seen.retired = field(value, REPAIR_STATUS_RETIRED_MASK, REPAIR_STATUS_RETIRED_LSB);
    seen.spare = field(value, REPAIR_STATUS_SPARE_MASK, REPAIR_STATUS_SPARE_LSB);
    seen.fail_line = field(value, REPAIR_STATUS_FAIL_LINE_MASK, REPAIR_STATUS_FAIL_LINE_LSB);
  endtask

  task automatic wait_repair(input int timeout, output repair_seen_t seen, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      read_repair(seen, tag);
      if (!seen.done) cbr_tb.wait_cycles(64);
    end while (!seen.done && cbr_tb.cycle - start < timeout);
    cbr_tb.check(seen.done && !seen.busy, $sformatf("%s ended within %0d cycles", tag, timeout));
  endtask

  // ---------------------------------------------------------------------------
  // Spare table, CAM and sector data
  // ---------------------------------------------------------------------------
  // The logical sector of a spare that is not mapped carries no meaning.
  task automatic check_table(input int bank, input logic [9:0] expected[SPARES], input string tag);
    logic [31:0] value;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(REC_SPARE_STEP * spare), value, tag);
      cbr_tb.check_eq(field(value, REC_SPARE_STATE_MASK, REC_SPARE_STATE_LSB), expected[spare][9:8],
                      $sformatf("%s REC_SPARE%0d state", tag, spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, REC_SPARE_LSECT_MASK, REC_SPARE_LSECT_LSB),
                        expected[spare][7:0], $sformatf("%s REC_SPARE%0d sector", tag, spare));
      end
      reg_read(CAM_ENTRY_OFFSET + 12'(CAM_ENTRY_STEP * (SPARES * bank + spare)), value, tag);
      cbr_tb.check_eq(value[CAM_ENTRY_VALID_LSB], expected[spare][9:8] == 2'd1, $sformatf(
                      "%s CAM entry %0d valid", tag, SPARES * bank + spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, CAM_ENTRY_LSECT_MASK, CAM_ENTRY_LSECT_LSB),
                        expected[spare][7:0], $sformatf(
                        "%s CAM entry %0d sector", tag, SPARES * bank + spare));
      end
    end
  endtask

  // Corrected data of every line of a physical sector, read from the cells
  function automatic void take_snapshot(input int bank, input int psect,
                                        output line_t lines[LINES]);
    cbr_ref_pkg::decode_t result;
    for (int line = 0; line < LINES; line++) begin
      result = cbr_tb.ref_model.decode(
          cbr_tb.ref_model.read_cells(bank, psect, line, cbr_tb.ref_model.nominal_ref));
      lines[line] = result.data;
    end
  endfunction

  // One host read of every line, rotating through the words. Each word must
  // equal the expected data and the model's prediction from the sector that
  // its own boot of the record log maps.
  task automatic check_sector(input int bank, input int sector, input line_t expected[LINES],
                              input string tag);
    cbr_ref_pkg::host_result_t        predicted;
    logic                      [31:0] addr;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    int                               wrong;
    wrong = 0;
    for (int line = 0; line < LINES; line++) begin
      addr      = host_addr(bank, sector, line, line % 4);
      predicted = cbr_tb.ref_model.host_read(addr);
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (resp !== 1'b0 || data !== expected[line][32*(line%4)+:32]
          || predicted.resp !== 1'b0 || predicted.data !== data) begin
        wrong++;
        if (wrong <= 4) begin
          cbr_tb.note($sformatf(
                      "%s @%h: resp %b data %h, model resp %b data %h, expected %h",
                      tag,
                      addr,
                      resp,
                      data,
                      predicted.resp,
                      predicted.data,
                      expected[line][32*(line%4)+:32]
                      ));
        end
      end
    end
    cbr_tb.check_eq(wrong, 0, {tag, ": lines that differ"});
  endtask

  // The model learns of a commit by booting the record log from the cells.
  function automatic void model_commit(input int bank);
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
  endfunction

  // ---------------------------------------------------------------------------
  // Program pulses on the user line and on the log
  // ---------------------------------------------------------------------------
  bit user_prog_on;

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    address = maddr_t'(cbr_tb.fm_addr[BANK]);
    if (cbr_tb.fm_prog_en[BANK] === 1'b1 && !user_prog_on) begin
      if (int'(address.psect) == PSECT_INFO_BASE) last_record_pulse = cbr_tb.cycle;
      if (int'(address.psect) == SECTOR && int'(address.line) == USER_LINE) source_user_pulses++;
      if (int'(address.psect) == spare_psect(
              0
          ) && int'(address.line) == USER_LINE && first_user_pulse == 0) begin
        first_user_pulse = cbr_tb.cycle;
      end
    end
    user_prog_on = cbr_tb.fm_prog_en[BANK] === 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Host reader of the relocated sector
  // ---------------------------------------------------------------------------
  // Two of every three reads go to the user line and its neighbour, so both
  // sit in the line buffers and every invalidation meets a read in flight.
  // The user line may read erased or half programmed until its program is
  // seen to end, and must read the program data after that.
  task automatic reader();
    logic [31:0] addr;
    logic [31:0] data;
    logic        resp;
    int          cycles;
    int          line;
    int          word;
    bit          strict;
    while (!stop_reader) begin
      case (reader_reads % 3)
        0: line = USER_LINE;
        1: line = USER_LINE + 1;
        default: line = $urandom_range(LINES - 1);
      endcase
      word   = $urandom_range(3);
      addr   = host_addr(BANK, SECTOR, line, word);
      strict = user_done;
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      reader_reads++;
      if (line == USER_LINE) begin
        user_line_reads++;
        if (strict && (resp !== 1'b0 || data !== user_data[32*word+:32])) begin
          reader_errors++;
          cbr_tb.note($sformatf(
                      "user line @%h after its program: resp %b data %h, expected %h",
                      addr,
                      resp,
                      data,
                      user_data[32*word+:32]
                      ));
        end
      end else if (resp !== 1'b0 || data !== source[line][32*word+:32]) begin
        reader_errors++;
        cbr_tb.note($sformatf(
                    "read @%h during relocation: resp %b data %h, expected %h",
                    addr,
                    resp,
                    data,
                    source[line][32*word+:32]
                    ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic                      [ 9:0] expected       [SPARES];
    line_t                            other_data;
    line_t                            second_source  [ LINES];
    logic                      [31:0] status;
    logic                      [31:0] value;
    logic                             slverr;
    repair_seen_t                     seen;
    repair_status_e                   predicted;
    int                               spare;
    int                               attempts;
    int                               cycles;
    bit                               held;
    bit                               other_during;
    bit                               record_written;
    cbr_ref_pkg::host_result_t        result;

    cbr_tb.begin_test("repair_during_reads");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) begin
      user_data[32*word+:32]  = $urandom();
      other_data[32*word+:32] = $urandom();
    end
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h9001);
    cbr_tb.preload_sector_random(BANK, OTHER_SECTOR, 32'h9101);
    cbr_tb.preload_sector_random(BANK, SECOND_SECTOR, 32'h9201);
    cbr_tb.u_flash.preload_line(BANK, SECTOR, USER_LINE, {CODE_W{1'b1}});
    cbr_tb.u_flash.preload_line(BANK, OTHER_SECTOR, OTHER_LINE, {CODE_W{1'b1}});
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    take_snapshot(BANK, SECTOR, source);
    take_snapshot(BANK, SECOND_SECTOR, second_source);
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(spare, 0, "model: spare 0");

    // Relocation with a user program of the same sector right behind it.
    // A program accepted while the relocation runs must wait for the swap
    // and land on the spare (M1, M3). Reads run throughout (M2).
    user_done   = 1'b0;
    stop_reader = 1'b0;
    fork
      reader();
      begin
        start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
        load_command(BANK, SECTOR, USER_LINE, user_data, "user program");
        held     = 1'b0;
        attempts = 0;
        do begin
          read_repair(seen, "REPAIR_STATUS");
          cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b0), 4'hF, slverr);
          attempts++;
          if (slverr === 1'b0) begin
            read_repair(seen, "REPAIR_STATUS after the user start");
            held = seen.busy;
          end
        end while (slverr !== 1'b0 && attempts < 200_000);
        cbr_tb.check_eq(slverr, 1'b0, "user program accepted");
        cbr_tb.note($sformatf(
                    "user program accepted after %0d attempts, relocation busy %0b", attempts, held
                    ));
        cbr_tb.measure("repair_during_reads_user_held", held);
        if (held) begin
          reg_read(pe_reg(PE_STATUS_OFFSET, BANK), status, "PE_STATUS while held");
          cbr_tb.check_eq(status[PE_STATUS_BUSY_LSB], 1'b1, "held command shows busy");
          cbr_tb.check_eq(status[PE_STATUS_DONE_LSB], 1'b0, "held command not ended");
        end
        wait_repair(REPAIR_TIMEOUT, seen, "repair");
        cbr_tb.check_eq(seen.status, REPAIR_OK, "repair status");
        cbr_tb.check_eq(seen.spare, spare, "repair spare");
        wait_pe_done(BANK, PE_TIMEOUT, status, "user program");
        cbr_tb.check_eq(pe_code(status), PE_OK, "user program status");
        user_done = 1'b1;
        cbr_tb.wait_cycles(2000);
        stop_reader = 1'b1;
      end
    join
    cbr_tb.note($sformatf("%0d host reads, %0d of the user line", reader_reads, user_line_reads));
    cbr_tb.check_eq(reader_errors, 0, "host reads during the relocation");
    if (held) begin
      cbr_tb.check_eq(source_user_pulses, 0, "held program never pulsed the old sector");
      cbr_tb.check(first_user_pulse > last_record_pulse,
                   "held program pulsed the spare after the record commit");
    end

    // Data in the new mapping, now and after a reboot
    source[USER_LINE] = user_data;
    model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(spare),
                    "model boots the new mapping");
    check_table(BANK, expected, "after the repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "after the repair");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    check_table(BANK, expected, "after the reboot");
    check_sector(BANK, SECTOR, source, "after the reboot");

    // A program of another sector during a relocation is not held
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECOND_SECTOR, REPAIR_COPY, '0, 1'b0,
                                                expected, spare, record_written);
    start_repair(BANK, SECOND_SECTOR, REPAIR_COPY, 0, '0, "second repair");
    cbr_tb.wait_cycles(3000);
    load_command(BANK, OTHER_SECTOR, OTHER_LINE, other_data, "other program");
    attempts = 0;
    do begin
      cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b0), 4'hF, slverr);
      attempts++;
    end while (slverr !== 1'b0 && attempts < 200_000);
    cbr_tb.check_eq(slverr, 1'b0, "other program accepted");
    wait_pe_done(BANK, REPAIR_TIMEOUT, status, "other program");
    cbr_tb.check_eq(pe_code(status), PE_OK, "other program status");
    read_repair(seen, "REPAIR_STATUS after the other program");
    other_during = seen.busy;
    cbr_tb.note($sformatf(
                "other program accepted after %0d attempts, ended with the relocation busy %0b",
                attempts,
                other_during
                ));
    cbr_tb.measure("repair_during_reads_other_during", other_during);
    wait_repair(REPAIR_TIMEOUT, seen, "second repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "second repair status");
    model_commit(BANK);
    check_table(BANK, expected, "after the second repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECOND_SECTOR, second_source, "second sector");
    result = cbr_tb.ref_model.host_read(host_addr(BANK, OTHER_SECTOR, OTHER_LINE, 2));
    cbr_tb.check_eq(result.data, other_data[95:64], "model: other line programmed");
    cbr_tb.host_read_check(host_addr(BANK, OTHER_SECTOR, OTHER_LINE, 1), "other line", 1'b0, 3'd2,
                           cycles);

    cbr_tb.finish();
  end

endmodule
