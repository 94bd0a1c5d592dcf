// =============================================================================
// refresh_random.sv : random traffic with automatic refresh and repair
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int FIRST = 10;
  localparam int COUNT = 6;
  localparam int HOST_ONLY = 255;
  localparam int BLANK_FROM = 480;
  localparam int THRESHOLD = 4096;
  localparam int HOST_ONLY_READS = THRESHOLD - 256;
  localparam longint RUN_CYCLES = 4_000_000;
  localparam longint CI_RUN_CYCLES = 2_500_000;
  localparam int RESETS = 3;
  localparam int PE_TIMEOUT = 2_000_000;
  localparam int QUIET_TIMEOUT = 4_000_000;

  // ---------------------------------------------------------------------------
  // Expected data of every logical sector in play, whatever its place
  // ---------------------------------------------------------------------------
  line_t image     [NUM_BANKS][COUNT][LINES];
  int    host_only_reads[NUM_BANKS];
  int    reads = 0;
  int    wrong = 0;
  int    refreshes = 0;

  function automatic logic [31:0] word_addr(input int bank, input int lsect, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic logic [31:0] expected_word(input int bank, input int lsect, input int line,
                                                input int word);
    cbr_ref_pkg::decode_t decoded;
    if (lsect == HOST_ONLY) begin
      decoded = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(bank, HOST_ONLY, line,
                                        cbr_tb.ref_model.nominal_code(bank)));
      return decoded.data[32*word+:32];
    end
    return image[bank][lsect-FIRST][line][32*word+:32];
  endfunction

  task automatic host_read(input int bank, input int lsect, input int line, input int word);
    logic [31:0] data;
    logic        resp;
    int          cycles;
    cbr_tb.u_ahb.read(word_addr(bank, lsect, line, word), 3'd2, data, resp, cycles);
    reads++;
    if (resp !== 1'b0 || data !== expected_word(bank, lsect, line, word)) begin
      wrong++;
      if (wrong <= 8) begin
        cbr_tb.note($sformatf("read %0d/%0d line %0d word %0d: resp %b data %h, expected %h",
                              bank, lsect, line, word, resp, data,
                              expected_word(bank, lsect, line, word)));
      end
    end
  endtask

  task automatic host_stream(input int bank, input int lsect, input int line, input int beats);
    logic [31:0] addrs[$];
    int          item_line;
    int          item_word;
    for (int beat = 0; beat < beats; beat++) begin
      addrs.push_back(word_addr(bank, lsect, (line + beat / 4) % LINES, beat % 4));
    end
    cbr_tb.u_ahb.read_stream(addrs);
    foreach (addrs[index]) begin
      item_line = (line + index / 4) % LINES;
      item_word = index % 4;
      reads++;
      if (cbr_tb.u_ahb.rd_resp[index] !== 1'b0
          || cbr_tb.u_ahb.rd_data[index] !== expected_word(bank, lsect, item_line, item_word)) begin
        wrong++;
        if (wrong <= 8) begin
          cbr_tb.note($sformatf("stream %0d/%0d line %0d word %0d: data %h, expected %h", bank,
                                lsect, item_line, item_word, cbr_tb.u_ahb.rd_data[index],
                                expected_word(bank, lsect, item_line, item_word)));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Invariants on the CAM
  // ---------------------------------------------------------------------------
  logic [31:0] cam_seen   [NUM_BANKS][SPARES];
  int          commit_base[NUM_BANKS];
  int          bank_changes[NUM_BANKS];
  int          cam_changes = 0;

  task automatic read_cam(output logic [31:0] cam[NUM_BANKS][SPARES]);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        cbr_tb.trim_read(CAM_ENTRY_OFFSET + 12'(4 * (SPARES * bank + spare)), cam[bank][spare],
                         "CAM_ENTRY");
      end
    end
  endtask

  // A swap can fall between the reads of one look, so the CAM is read until
  // two looks in a row agree.
  task automatic read_cam_stable(output logic [31:0] cam[NUM_BANKS][SPARES]);
    logic [31:0] again[NUM_BANKS][SPARES];
    read_cam(cam);
    for (int tries = 0; tries < 4; tries++) begin
      read_cam(again);
      if (again == cam) break;
      cam = again;
    end
  endtask

  // One place per logical sector, and no more CAM changes in a bank than
  // record commits seen at the pins of its information sectors since boot
  task automatic check_cam(input string tag);
    logic [31:0] cam[NUM_BANKS][SPARES];
    bit          changed;
    read_cam_stable(cam);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      changed = 1'b0;
      for (int spare = 0; spare < SPARES; spare++) begin
        if (cam[bank][spare] != cam_seen[bank][spare]) changed = 1'b1;
        for (int other = spare + 1; other < SPARES; other++) begin
          if (cam[bank][spare][CAM_ENTRY_VALID_LSB] && cam[bank][other][CAM_ENTRY_VALID_LSB]
              && cam[bank][spare][7:0] == cam[bank][other][7:0]) begin
            cbr_tb.check(1'b0, $sformatf("%s: bank %0d sector %0d on spares %0d and %0d", tag,
                                         bank, cam[bank][spare][7:0], spare, other));
          end
        end
      end
      if (changed) begin
        cam_changes++;
        bank_changes[bank]++;
        cbr_tb.check(bank_changes[bank] <= cbr_tb.rf_copy2_writes[bank] - commit_base[bank],
                     $sformatf("%s: CAM change %0d of bank %0d follows a record commit", tag,
                               bank_changes[bank], bank));
      end
      cam_seen[bank] = cam[bank];
    end
  endtask

  task automatic take_cam();
    read_cam_stable(cam_seen);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      commit_base[bank]  = cbr_tb.rf_copy2_writes[bank];
      bank_changes[bank] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task automatic user_command(input int bank, input int index, input bit erase);
    logic [31:0] value;
    line_t       data;
    int          line;
    longint      start;
    line = -1;
    if (!erase) begin
      for (int tries = 0; tries < 16 && line < 0; tries++) begin
        line = BLANK_FROM + $urandom_range(0, LINES - BLANK_FROM - 1);
        if (image[bank][index][line] != '1) line = -1;
      end
      if (line < 0) return;
      for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    end
    cbr_tb.trim_write(PE_ADDR_OFFSET + PE_STRIDE * bank, (32'(FIRST + index) << PE_ADDR_SECT_LSB)
                      | 32'(line < 0 ? 0 : line), 1'b0, "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      cbr_tb.trim_write(PE_DATA_OFFSET + PE_STRIDE * bank + 12'(4 * word), data[32*word+:32], 1'b0,
                        "PE_DATA");
    end
    cbr_tb.trim_write(PE_CTRL_OFFSET + PE_STRIDE * bank, PE_CTRL_START_MASK
                      | (erase ? PE_CTRL_OP_MASK : 32'd0), 1'b0, erase ? "user erase" : "user program");
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(64);
      cbr_tb.trim_read(PE_STATUS_OFFSET + PE_STRIDE * bank, value, "PE_STATUS");
    end while (!value[PE_STATUS_DONE_LSB] && cbr_tb.cycle - start < PE_TIMEOUT);
    cbr_tb.check(value[PE_STATUS_DONE_LSB], "user command ended");
    cbr_tb.check_eq(cbr_tb.rf_field(value, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB),
                    PE_STATUS_STATUS_OK, $sformatf("user %s of %0d/%0d", erase ? "erase" : "program",
                                                   bank, FIRST + index));
    if (erase) begin
      for (int each = 0; each < LINES; each++) image[bank][index][each] = '1;
    end else begin
      image[bank][index][line] = data;
    end
  endtask

  task automatic patrol_toggle();
    logic [31:0] value;
    cbr_tb.trim_read(PATROL_CTRL_OFFSET, value, "PATROL_CTRL");
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, value[PATROL_CTRL_ENABLE_LSB] ? 32'd0
                      : (PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK), 1'b0, "PATROL_CTRL");
  endtask

  // Starts that may meet a busy engine or a held sector are refused then
  task automatic try_start(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
  endtask

  task automatic settings();
    cbr_tb.trim_write(DISTURB_THRESHOLD_OFFSET, THRESHOLD, 1'b0, "DISTURB_THRESHOLD");
    cbr_tb.trim_write(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK, 1'b0, "AUTO_REFRESH");
    cbr_tb.trim_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, 1'b0, "AUTO_REPAIR");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.trim_write(PATROL_RANGE_OFFSET + 12'(4 * bank), (32'(FIRST + COUNT - 1) << 16)
                        | 32'(FIRST), 1'b0, "PATROL_RANGE");
    end
  endtask

  task automatic boot(input string tag);
    logic [9:0] entries[SPARES];
    int         active;
    int         seq;
    int         next_slot;
    cbr_tb.wait_bank_ready();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.rf_read_log(bank, active, seq, next_slot, entries);
      cbr_tb.rf_check_table(bank, entries, $sformatf("%s bank %0d", tag, bank));
    end
    settings();
    take_cam();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic   [ 9:0] empty[SPARES];
    logic   [31:0] value;
    longint        start;
    longint        reset_at [RESETS];
    longint        run_cycles;
    int            resets_done;
    int            choice;
    int            bank;
    int            index;
    bit            quiet;

    cbr_tb.begin_test("refresh_random");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) empty[spare] = '0;
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.rf_preload_log(bank, PSECT_INFO_BASE, 0, 0, 1, empty);
      cbr_tb.preload_sector_random(bank, HOST_ONLY, 32'hA0FF);
      for (index = 0; index < COUNT; index++) begin
        cbr_tb.preload_sector_random(bank, FIRST + index, 32'hA000 + 32'(index));
        for (int line = BLANK_FROM; line < LINES; line++) begin
          cbr_tb.u_flash.preload_line(bank, FIRST + index, line, {CODE_W{1'b1}});
        end
        cbr_tb.rf_snapshot(bank, FIRST + index, image[bank][index]);
      end
      cbr_tb.host_sector[bank] = HOST_ONLY;
    end
    run_cycles = cbr_tb.tb_regress() ? RUN_CYCLES : CI_RUN_CYCLES;
    for (int cut = 0; cut < RESETS; cut++) begin
      reset_at[cut] = longint'((cut + 1) * (run_cycles / (RESETS + 1)))
                    + longint'($urandom_range(0, 200_000));
    end
    cbr_tb.reset_dut();
    boot("first boot");

    // Traffic for a bounded number of cycles
    resets_done = 0;
    start = cbr_tb.cycle;
    while (cbr_tb.cycle - start < run_cycles) begin
      bank   = $urandom_range(0, NUM_BANKS - 1);
      index  = $urandom_range(0, COUNT - 1);
      choice = $urandom_range(0, 99);
      if (choice < 45) begin
        for (int step = 0; step < 8; step++) begin
          host_read(bank, FIRST + index, $urandom_range(0, LINES - 1), $urandom_range(0, 3));
        end
      end else if (choice < 60) begin
        host_stream(bank, FIRST + index, $urandom_range(0, LINES - 1), $urandom_range(2, 12));
      end else if (choice < 66) begin
        if (host_only_reads[bank] < HOST_ONLY_READS) begin
          host_read(bank, HOST_ONLY, $urandom_range(0, LINES - 1), $urandom_range(0, 3));
          host_only_reads[bank]++;
        end
      end else if (choice < 76) begin
        user_command(bank, index, 1'b0);
      end else if (choice < 78) begin
        user_command(bank, index, 1'b1);
      end else if (choice < 83) begin
        patrol_toggle();
      end else if (choice < 88) begin
        try_start(BIST_CTRL_OFFSET, BIST_CTRL_START_MASK | (32'(bank) << BIST_CTRL_BANK_LSB)
                  | 32'(FIRST + index));
      end else if (choice < 91) begin
        try_start(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK);
      end else if (choice < 94) begin
        try_start(REPAIR_CTRL_OFFSET, cbr_tb.rf_refresh_word(bank, FIRST + index));
      end else begin
        cbr_tb.wait_cycles($urandom_range(100, 5000));
      end
      check_cam("traffic");

      if (resets_done < RESETS && cbr_tb.cycle >= start + reset_at[resets_done]) begin
        cbr_tb.trim_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
        refreshes += int'(value);
        cbr_tb.note($sformatf("system reset %0d", resets_done + 1));
        cbr_tb.reset_dut();
        boot($sformatf("boot after reset %0d", resets_done + 1));
        resets_done++;
      end
    end
    cbr_tb.check_eq(resets_done, RESETS, "resets made");

    // Quiet end: every sector whole where the CAM places it
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, 32'd0, 1'b0, "patrol off");
    cbr_tb.trim_write(DISTURB_CTRL_OFFSET, 32'd0, 1'b0, "AUTO_REFRESH off");
    cbr_tb.trim_write(REPAIR_CFG_OFFSET, 32'd0, 1'b0, "AUTO_REPAIR off");
    quiet = 1'b0;
    start = cbr_tb.cycle;
    while (!quiet && cbr_tb.cycle - start < QUIET_TIMEOUT) begin
      cbr_tb.wait_cycles(1000);
      cbr_tb.trim_read(STATUS_OFFSET, value, "STATUS");
      quiet = !value[STATUS_REPAIR_BUSY_LSB] && !value[STATUS_SCAN_BUSY_LSB]
           && (value & STATUS_REC_BUSY_MASK) == 0;
      check_cam("drain");
    end
    cbr_tb.check(quiet, "engines idle at the end");
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      for (index = 0; index < COUNT; index++) begin
        cbr_tb.rf_check_sector(bank, FIRST + index, image[bank][index], $sformatf(
                               "final %0d/%0d", bank, FIRST + index));
      end
    end
    check_cam("final");
    cbr_tb.check_eq(wrong, 0, "reads that differ from the latest programmed data");
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the nominal code");
    cbr_tb.trim_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
    refreshes += int'(value);
    cbr_tb.check(refreshes > 0, "refreshes ended OK during the run");
    cbr_tb.check(cam_changes > 0, "CAM changes seen, so the commit order was checked");
    cbr_tb.measure("refresh_random_reads", reads);
    cbr_tb.measure("refresh_random_cam_changes", cam_changes);
    cbr_tb.measure("refresh_random_refreshes", refreshes);
    cbr_tb.finish();
  end

endmodule
