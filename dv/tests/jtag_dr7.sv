// =============================================================================
// jtag_dr7.sv : no repeated or invented access after a one-domain reset
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int unsigned OFFSETS = 12;
  localparam int unsigned OFFSET_STEP = 3;
  localparam int unsigned RAW_SECTOR = 3;
  localparam int unsigned RAW_LINE = 2;
  localparam int unsigned ERROR_SECTOR = 9;
  localparam int unsigned ERROR_LINES = 6;
  localparam int unsigned PROGRAM_SECTOR = 50;
  localparam int unsigned PULSE_FIRST_LINE = 16;
  localparam int unsigned PULSE_WAIT = 20_000;
  localparam int unsigned QUIET_TCK = 300;
  localparam realtime TRST_WIDTH = 25ns;

  int unsigned raw_reads_seen;
  int unsigned clears_seen;
  int unsigned programs_cut;
  int unsigned pulses_at_release;
  int unsigned programs_cut_in_pulse;
  int unsigned programs_cut_between;
  int unsigned lines_partly_programmed;
  int unsigned early_done;
  int unsigned early_sys_reset;

  // Delays of the system reset after the first program pulse begins, in
  // clk cycles. The pulse lasts PROG_PULSE (64) cycles at reset, and the
  // later delays reach its verify read and the second pulse.
  localparam int PULSE_DELAYS[16] = '{
      0,
      1,
      3,
      16,
      32,
      48,
      62,
      63,
      64,
      65,
      67,
      80,
      120,
      160,
      200,
      240
  };

  // Raw read codes of a cut line, from nominal down into the erased cells
  // that one pulse moves
  localparam int RAW_CODES[4] = '{128, 112, 100, 92};

  always @(posedge cbr_tb.rst_n) pulses_at_release = cbr_tb.u_flash.prog_pulses[1];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " accepted"});
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " accepted"});
  endtask

  // A request whose Update-DR is followed, a given number of clk cycles
  // later, by trst_n alone
  task automatic request_then_trst(input logic [11:0] addr, input logic [31:0] data,
                                   input int offset);
    fork
      cbr_tb.u_jtag.reg_request(1'b1, addr, data);
      begin
        wait (cbr_tb.u_jtag.state == UPDATE_DR);
        @(negedge cbr_tb.tck);
        repeat (offset) @(posedge cbr_tb.clk);
        cbr_tb.u_jtag.trst_assert();
        #(TRST_WIDTH);
      end
    join
    cbr_tb.u_jtag.trst_release();
    cbr_tb.jtag_model.tck_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Command start and TCK reset
  // ---------------------------------------------------------------------------
  // A raw read of one vote strobes the macro once, so the read count of
  // bank 0 counts the starts.
  task automatic raw_start_trial(input int offset, input string tag);
    logic [31:0] status;
    int          reads_before;
    int          reads_after;

    cbr_tb.wait_bank_idle(0);
    reads_before = cbr_tb.u_flash.reads[0];
    request_then_trst(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'(cbr_tb.ref_model.nominal_ref),
                      offset);
    cbr_tb.u_jtag.idle(QUIET_TCK / 3);
    reads_after = cbr_tb.u_flash.reads[0];
    cbr_tb.check(reads_after - reads_before <= 1, $sformatf(
                 "%s %0d raw reads for one start", tag, reads_after - reads_before));
    apb_read(RAW_STATUS_OFFSET, status, {tag, " RAW_STATUS"});
    if (reads_after != reads_before) begin
      cbr_tb.check_eq(status[RAW_STATUS_DONE_LSB], 1'b1, {tag, " RAW_STATUS DONE after the read"});
    end
    raw_reads_seen += reads_after - reads_before;

    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.check_eq(cbr_tb.u_flash.reads[0], reads_after, {tag, " no repeated start"});
  endtask

  // ---------------------------------------------------------------------------
  // W1C and TCK reset
  // ---------------------------------------------------------------------------
  int error_line;

  task automatic corrected_miss(input string tag);
    int cycles;
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(host_addr(0, ERROR_SECTOR, error_line, 0), tag, 1'b1, 3'd2, cycles);
    error_line = (error_line + 1) % ERROR_LINES;
  endtask

  task automatic clear_trial(input int offset, input string tag);
    logic [31:0] value;

    corrected_miss({tag, " event"});
    apb_read(IRQ_RAW_OFFSET, value, {tag, " IRQ_RAW"});
    cbr_tb.check_eq(value & IRQ_RAW_ECC_CORR_MASK, IRQ_RAW_ECC_CORR_MASK, {tag, " event set"});
    request_then_trst(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK, offset);
    cbr_tb.u_jtag.idle(QUIET_TCK / 3);
    apb_read(IRQ_RAW_OFFSET, value, {tag, " IRQ_RAW after the reset"});
    if ((value & IRQ_RAW_ECC_CORR_MASK) == 0) clears_seen++;

    // a replayed clear would remove this new event
    corrected_miss({tag, " second event"});
    cbr_tb.u_jtag.idle(QUIET_TCK);
    apb_read(IRQ_RAW_OFFSET, value, {tag, " IRQ_RAW at the end"});
    cbr_tb.check_eq(value & IRQ_RAW_ECC_CORR_MASK, IRQ_RAW_ECC_CORR_MASK, {
                    tag, " second event kept, no repeated clear"});
    apb_write(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK, {tag, " clear over APB"});
  endtask

  // ---------------------------------------------------------------------------
  // Command start and system reset
  // ---------------------------------------------------------------------------
  // A program of bank 1 is started over the bridge and cut by a system reset
  // at a given offset. PE_ADDR and PE_DATA reset to line 0 of sector 0, so a
  // start carried out after the reset would pulse there.
  task automatic program_trial(input int offset, input int line, input string tag);
    logic           [31:0] value;
    logic           [31:0] data;
    bridge_status_e        status;
    int                    pulses_before;

    apb_write(PE_ADDR_OFFSET + PE_STRIDE, (32'(PROGRAM_SECTOR) << PE_ADDR_SECT_LSB) | 32'(line), {
              tag, " PE_ADDR"});
    for (int word = 0; word < 4; word++) begin
      apb_write(PE_DATA_OFFSET + PE_STRIDE + 12'(4 * word), $urandom(), {tag, " PE_DATA"});
    end
    pulses_before = cbr_tb.u_flash.prog_pulses[1];
    fork
      cbr_tb.u_jtag.reg_request(1'b1, PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK);
      begin
        wait (cbr_tb.u_jtag.state == UPDATE_DR);
        @(negedge cbr_tb.tck);
        repeat (offset) @(posedge cbr_tb.clk);
        cbr_tb.reset_dut();
      end
    join
    if (cbr_tb.u_flash.prog_pulses[1] != pulses_before) programs_cut++;
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[1], pulses_at_release, {
                    tag, " no program pulse after the reset"});
    apb_read(PE_STATUS_OFFSET + PE_STRIDE, value, {tag, " PE_STATUS"});
    cbr_tb.check_eq(value, 32'd0, {tag, " no command after the reset"});
    apb_read(IRQ_RAW_OFFSET, value, {tag, " IRQ_RAW"});
    cbr_tb.check_eq(value, 32'd0, {tag, " no event after the reset"});

    // A request that the system side answered before the reset may return
    // DONE, although tck stood still from the Update-DR to the reset. At
    // offset 0 the request cannot have passed its synchronizer.
    cbr_tb.u_jtag.reg_result(data, status);
    cbr_tb.check(status == BRIDGE_SYS_RESET || (offset > 0 && status == BRIDGE_DONE), $sformatf(
                 "%s bridge status %s after the reset", tag, status.name()));
    cbr_tb.check_eq(data, 32'd0, {tag, " bridge data after the reset"});
    if (status == BRIDGE_DONE) early_done++;
    else early_sys_reset++;
  endtask

  task automatic check_bridge(input bridge_status_e expected, input string tag);
    logic           [31:0] data;
    bridge_status_e        status;
    cbr_tb.u_jtag.reg_result(data, status);
    cbr_tb.check_eq(status, expected, {tag, " bridge status after the reset"});
    cbr_tb.check_eq(data, 32'd0, {tag, " bridge data after the reset"});
  endtask

  // ---------------------------------------------------------------------------
  // Program cut by a system reset after its first pulse
  // ---------------------------------------------------------------------------
  task automatic enter_test_mode(input string tag);
    apb_write(TEST_CTRL_OFFSET, TEST_KEY, {tag, " test key"});
  endtask

  // Test-mode raw read of one vote at a code, compared with the cells of the
  // macro model at that code
  task automatic raw_compare(input int bank, input int psect, input int line, input int code,
                             input string tag);
    logic [32*RAW_DATA_COUNT-1:0] words;
    logic [           CODE_W-1:0] cells;
    logic [                 31:0] value;
    int                           polls;
    apb_write(RAW_ADDR_OFFSET,
              (32'(bank) << RAW_ADDR_BANK_LSB) | (32'(psect) << RAW_ADDR_SECT_LSB) | 32'(line), {
              tag, " RAW_ADDR"});
    apb_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'(code), {tag, " RAW_CTRL"});
    polls = 0;
    do begin
      cbr_tb.wait_cycles(8);
      apb_read(RAW_STATUS_OFFSET, value, {tag, " RAW_STATUS"});
      polls++;
    end while (value[RAW_STATUS_DONE_LSB] !== 1'b1 && polls < 2000);
    cbr_tb.check_eq(value[RAW_STATUS_DONE_LSB], 1'b1, {tag, " raw read ended"});
    for (int word = 0; word < RAW_DATA_COUNT; word++) begin
      apb_read(RAW_DATA_OFFSET + 12'(RAW_DATA_STEP * word), value, {tag, " RAW_DATA"});
      words[32*word+:32] = value;
    end
    cells = words[CODE_W-1:0];
    cbr_tb.check_eq(cells, cbr_tb.ref_model.read_cells(bank, psect, line, code), $sformatf(
                    "%s raw cells at code %0d", tag, code));
  endtask

  // The system reset comes a given number of clk cycles after the first
  // program pulse begins at the pins. The request had settled before it,
  // so its result had crossed back and the capture after the reset returns
  // DONE with data 0.
  task automatic pulse_trial(input int delay, input int line, input string tag);
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] target;
    logic [CODE_W-1:0] before_low;
    logic [CODE_W-1:0] after_low;
    real               threshold_before[CODE_W];
    logic [CODE_W-1:0] moved;
    logic [      31:0] value;
    int                pulses_before;
    int                waited;
    bit                pulsed;
    bit                in_pulse;
    int                cycles;

    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    target = cbr_tb.ref_model.encode(data);
    apb_write(PE_ADDR_OFFSET + PE_STRIDE, (32'(PROGRAM_SECTOR) << PE_ADDR_SECT_LSB) | 32'(line), {
              tag, " PE_ADDR"});
    for (int word = 0; word < 4; word++) begin
      apb_write(PE_DATA_OFFSET + PE_STRIDE + 12'(4 * word), data[32*word+:32], {tag, " PE_DATA"});
    end
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      threshold_before[bit_index] =
          cbr_tb.u_flash.peek_threshold(1, PROGRAM_SECTOR, line, bit_index);
    end
    before_low    = cbr_tb.ref_model.read_cells(1, PROGRAM_SECTOR, line, 100);
    pulses_before = cbr_tb.u_flash.prog_pulses[1];
    pulsed        = 1'b0;
    in_pulse      = 1'b0;
    fork
      begin
        cbr_tb.u_jtag.reg_request(1'b1, PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK);
        cbr_tb.u_jtag.settle();
      end
      begin
        waited = 0;
        while (cbr_tb.fm_prog_en[1] !== 1'b1 && waited < PULSE_WAIT) begin
          @(posedge cbr_tb.clk);
          waited++;
        end
        pulsed = cbr_tb.fm_prog_en[1] === 1'b1;
        repeat (delay) @(posedge cbr_tb.clk);
        cbr_tb.to_low_phase();
        in_pulse = cbr_tb.fm_prog_en[1] === 1'b1;
        cbr_tb.reset_dut();
      end
    join
    cbr_tb.check(pulsed, $sformatf("%s first pulse within %0d cycles", tag, PULSE_WAIT));
    if (in_pulse) programs_cut_in_pulse++;
    else if (pulsed) programs_cut_between++;
    cbr_tb.note($sformatf(
                "%s: %0d pulses before the reset, reset %s a pulse",
                tag,
                cbr_tb.u_flash.prog_pulses[1] - pulses_before,
                in_pulse ? "inside" : "outside"
                ));

    // the checks of the earlier trials
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[1], pulses_at_release, {
                    tag, " no program pulse after the reset"});
    apb_read(PE_STATUS_OFFSET + PE_STRIDE, value, {tag, " PE_STATUS"});
    cbr_tb.check_eq(value, 32'd0, {tag, " no command after the reset"});
    apb_read(IRQ_RAW_OFFSET, value, {tag, " IRQ_RAW"});
    cbr_tb.check_eq(value, 32'd0, {tag, " no event after the reset"});
    check_bridge(BRIDGE_DONE, tag);

    // only cells that the data programs may move, and a pulse moves some
    moved = '0;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      moved[bit_index] = cbr_tb.u_flash.peek_threshold(1, PROGRAM_SECTOR, line, bit_index) !=
          threshold_before[bit_index];
    end
    cbr_tb.check_eq(moved & target, '0, {tag, " no cell moved that stays erased"});
    if (pulsed) cbr_tb.check(moved != '0, {tag, " the pulse moved cells"});
    after_low = cbr_tb.ref_model.read_cells(1, PROGRAM_SECTOR, line, 100);
    if (after_low != before_low && after_low != (before_low & target)) lines_partly_programmed++;

    // the line as the design reads it after the reset
    enter_test_mode(tag);
    foreach (RAW_CODES[index]) raw_compare(1, PROGRAM_SECTOR, line, RAW_CODES[index], tag);
    cbr_tb.wait_bank_idle(1);
    for (int word = 0; word < 4; word++) begin
      cbr_tb.host_read_check(host_addr(1, PROGRAM_SECTOR, line, word), {tag, " host read"}, 1'b0,
                             3'd2, cycles);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;

    cbr_tb.begin_test("jtag_dr7");
    for (int line = 0; line < ERROR_LINES; line++) begin
      for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
      codeword = cbr_tb.ref_model.encode(data);
      codeword[13*line+2] = ~codeword[13*line+2];
      cbr_tb.u_flash.preload_line(0, ERROR_SECTOR, line, codeword);
    end
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();
    raw_reads_seen          = 0;
    clears_seen             = 0;
    programs_cut            = 0;
    error_line              = 0;
    programs_cut_in_pulse   = 0;
    programs_cut_between    = 0;
    lines_partly_programmed = 0;
    early_done              = 0;
    early_sys_reset         = 0;

    apb_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    apb_write(RAW_ADDR_OFFSET, (32'(RAW_SECTOR) << RAW_ADDR_SECT_LSB) | 32'(RAW_LINE), "RAW_ADDR");
    for (int offset = 0; offset < OFFSETS; offset++) begin
      raw_start_trial(OFFSET_STEP * offset, $sformatf("raw start offset %0d", OFFSET_STEP * offset
                      ));
    end
    for (int offset = 0; offset < OFFSETS; offset++) begin
      clear_trial(OFFSET_STEP * offset, $sformatf("clear offset %0d", OFFSET_STEP * offset));
    end
    for (int offset = 0; offset < OFFSETS; offset++) begin
      program_trial(OFFSET_STEP * offset, offset, $sformatf(
                    "program offset %0d", OFFSET_STEP * offset));
    end

    foreach (PULSE_DELAYS[index]) begin
      pulse_trial(PULSE_DELAYS[index], PULSE_FIRST_LINE + index, $sformatf(
                  "pulse delay %0d", PULSE_DELAYS[index]));
    end

    // the sweep must reach accesses that were carried out, or it proves nothing
    cbr_tb.check(raw_reads_seen > 0, "some raw starts carried out before the TCK reset");
    cbr_tb.check(clears_seen > 0, "some clears carried out before the TCK reset");
    cbr_tb.measure("jtag_dr7_raw_starts_carried", real'(raw_reads_seen));
    cbr_tb.measure("jtag_dr7_clears_carried", real'(clears_seen));
    cbr_tb.check(programs_cut_in_pulse > 0, "some programs cut inside a pulse");
    cbr_tb.check(programs_cut_between > 0, "some programs cut after a pulse ended");
    cbr_tb.check(lines_partly_programmed > 0, "some lines left partly programmed");
    cbr_tb.measure("jtag_dr7_programs_cut", real'(programs_cut));
    cbr_tb.measure("jtag_dr7_early_programs_done", real'(early_done));
    cbr_tb.measure("jtag_dr7_early_programs_sys_reset", real'(early_sys_reset));
    cbr_tb.measure("jtag_dr7_programs_cut_in_pulse", real'(programs_cut_in_pulse));
    cbr_tb.measure("jtag_dr7_programs_cut_between_pulses", real'(programs_cut_between));
    cbr_tb.measure("jtag_dr7_lines_partly_programmed", real'(lines_partly_programmed));
    cbr_tb.finish();
  end

endmodule
