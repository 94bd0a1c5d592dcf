// =============================================================================
// rec_power_loss.sv : power loss at each pulse of a record write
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

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic start_program(input int bank, input int sector, input int line,
                               input logic [DATA_W-1:0] data, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
    end
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank), cbr_regs_pkg::PE_CTRL_START_MASK, tag);
  endtask

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
      waited += 34;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int status_code(input logic [31:0] status);
    return int'((status & cbr_regs_pkg::PE_STATUS_STATUS_MASK) >> cbr_regs_pkg::PE_STATUS_STATUS_LSB);
  endfunction

  function automatic int pulse_field(input logic [31:0] status);
    return int'((status & cbr_regs_pkg::PE_STATUS_PULSES_MASK) >> cbr_regs_pkg::PE_STATUS_PULSES_LSB);
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::REC_STRIDE;
  endfunction

  // ---------------------------------------------------------------------------
  // Program pulses of bank 0 with the copy they write
  // ---------------------------------------------------------------------------
  int pulse_count;
  int pulse_copy;
  bit pulse_on;

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.fm_prog_en[0] === 1'b1 && !pulse_on) begin
      pulse_count++;
      pulse_copy = int'(cbr_tb.fm_addr[0][LINE_W-1:0]) / LOG_SLOTS;
    end
    pulse_on = cbr_tb.fm_prog_en[0] === 1'b1;
  end

  task automatic read_mapping(output logic [31:0] spare_entry, output logic [31:0] cam_entry,
                              input string tag);
    reg_read(rec_reg(cbr_regs_pkg::REC_SPARE_OFFSET, 0), spare_entry, tag);
    reg_read(cbr_regs_pkg::CAM_ENTRY_OFFSET, cam_entry, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    localparam logic [31:0] NEW_ENTRY = 32'h0000_0105;
    logic [31:0] value;
    logic [31:0] first_spare;
    logic [31:0] first_cam;
    logic [31:0] spare_entry;
    logic [31:0] cam_entry;
    int          cut;
    int          late_rewrites;
    int          copy;
    int          waited;
    bit          completed;

    cbr_tb.begin_test("rec_power_loss");
    completed = 1'b0;
    cut       = 1;
    while (!completed && cut <= 40) begin
      cbr_tb.u_flash.set_noise(0.0);
      cbr_tb.u_flash.preload_sector_erased(0, PSECT_INFO_BASE);
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");
      reg_write(rec_reg(cbr_regs_pkg::REC_TABLE_OFFSET, 0), NEW_ENTRY, "REC_TABLE0");
      pulse_count = 0;
      reg_write(rec_reg(cbr_regs_pkg::REC_CTRL_OFFSET, 0), cbr_regs_pkg::REC_CTRL_START_MASK,
                "REC_CTRL");

      // Cut power 20 cycles into pulse number cut
      waited = 0;
      while (pulse_count < cut && waited < 200_000) begin
        reg_read(rec_reg(cbr_regs_pkg::REC_STATUS_OFFSET, 0), value, "REC_STATUS");
        if (value[cbr_regs_pkg::REC_STATUS_DONE_LSB] === 1'b1) break;
        waited += 2;
      end
      if (pulse_count < cut) begin
        cbr_tb.check_eq(
            value & 32'hF,
            cbr_regs_pkg::REC_STATUS_DONE_MASK | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK,
            "uncut write committed");
        cbr_tb.note($sformatf("record write took %0d pulses", pulse_count));
        completed = 1'b1;
        break;
      end
      copy = pulse_copy;
      cbr_tb.wait_cycles(20);
      cbr_tb.note($sformatf("power cut in pulse %0d (copy %0d)", cut, copy));
      cbr_tb.power_cycle();

      // First boot with read noise
      cbr_tb.u_flash.set_noise(0.5);
      cbr_tb.wait_bank_ready();
      read_mapping(first_spare, first_cam, "boot 1");
      cbr_tb.check(first_spare == 32'd0 || first_spare == NEW_ENTRY, $sformatf(
                   "cut %0d: boot 1 old or new mapping (seen %h)", cut, first_spare));
      if (copy == 0) begin
        cbr_tb.check_eq(first_spare, 32'd0, $sformatf("cut %0d in copy 0 keeps the old mapping", cut
                        ));
      end
      cbr_tb.check_eq(first_cam, first_spare == NEW_ENTRY ? 32'h8000_0005 : 32'd0, $sformatf(
                      "cut %0d: CAM matches the table", cut));

      // Later boots give the same mapping. A torn last copy may read clean on
      // the first boot and unclean later, so one late rewrite is allowed.
      late_rewrites = 0;
      for (int boot = 2; boot <= 4; boot++) begin
        cbr_tb.power_cycle();
        cbr_tb.wait_bank_ready();
        read_mapping(spare_entry, cam_entry, $sformatf("boot %0d", boot));
        cbr_tb.check_eq(spare_entry, first_spare, $sformatf("cut %0d: boot %0d mapping", cut, boot
                        ));
        cbr_tb.check_eq(cam_entry, first_cam, $sformatf("cut %0d: boot %0d CAM", cut, boot));
        reg_read(rec_reg(cbr_regs_pkg::REC_STATE_OFFSET, 0), value, "REC_STATE");
        cbr_tb.note($sformatf("cut %0d boot %0d REC_STATE %h", cut, boot, value));
        if (value[cbr_regs_pkg::REC_STATE_BOOT_REWRITE_LSB]) late_rewrites++;
        cbr_tb.check(late_rewrites <= ((copy == 2) ? 1 : 0), $sformatf(
                     "cut %0d: boot %0d rewrites at most once, only after a cut in the last copy",
                     cut, boot));
      end
      cut++;
    end
    cbr_tb.check(completed, "every pulse of the record write was cut once");
    cbr_tb.measure("rec_power_loss_cuts", cut - 1);
    cbr_tb.finish();
  end

endmodule
