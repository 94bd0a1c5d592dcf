// =============================================================================
// scan_noise_top.sv : majority-of-five scan under read noise
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_scan_pkg::*;

  localparam int SCAN_TIMEOUT = 400_000;
  localparam real NOISE_SIGMA = 0.5;
  localparam int TOLERANCE = 16;

  // ---------------------------------------------------------------------------
  // Scan registers
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           done;
    scan_status_e status;
    bit           weak_sector;
    int           psect;
    int           log_count;
    int           nominal_fp;
    int           nominal_fe;
    bit           found[SCAN_EDGES];
    bit           at_nominal[SCAN_EDGES];
    int           position[SCAN_EDGES];
    int           margin[SCAN_EDGES];
    int           log_code[$];
    int           log_fp[$];
    int           log_fe[$];
    int           cycles;
  } scan_seen_t;

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic int signed_field(input logic [31:0] value, input logic [31:0] mask,
                                      input int lsb, input int width);
    int raw;
    raw = field(value, mask, lsb);
    return raw >= (1 << (width - 1)) ? raw - (1 << width) : raw;
  endfunction

  function automatic int vote_count(input vote_e votes);
    return votes == VOTE_5 ? 5 : votes == VOTE_3 ? 3 : 1;
  endfunction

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

  function automatic logic [31:0] ctrl_word(input int bank, input int sector, input bit phys,
                                            input vote_e votes);
    return cbr_regs_pkg::BIST_CTRL_START_MASK
         | (32'(bank) << cbr_regs_pkg::BIST_CTRL_BANK_LSB)
         | (32'(sector) << cbr_regs_pkg::BIST_CTRL_SECT_LSB)
         | (32'(phys) << cbr_regs_pkg::BIST_CTRL_PHYS_LSB)
         | (32'(votes) << cbr_regs_pkg::BIST_CTRL_VOTES_LSB);
  endfunction

  task automatic set_limits(input int limit_program, input int limit_erase);
    reg_write(cbr_regs_pkg::BIST_LIMIT_OFFSET,
              ((32'(limit_program) << cbr_regs_pkg::BIST_LIMIT_PROGRAM_LSB)
               & cbr_regs_pkg::BIST_LIMIT_PROGRAM_MASK)
              | ((32'(limit_erase) << cbr_regs_pkg::BIST_LIMIT_ERASE_LSB)
                 & cbr_regs_pkg::BIST_LIMIT_ERASE_MASK),
              "BIST_LIMIT");
  endtask

  // Starts a scan with SCAN_DONE the only enabled interrupt and waits for
  // irq. The cycle count runs from the setup phase of the start write.
  task automatic run_scan(input int bank, input int sector, input bit phys, input vote_e votes,
                          output scan_seen_t seen);
    longint unsigned start;
    logic            slverr;
    reg_write(cbr_regs_pkg::IRQ_EN_OFFSET, cbr_regs_pkg::IRQ_EN_SCAN_DONE_MASK, "IRQ_EN");
    reg_write(cbr_regs_pkg::IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    cbr_tb.wait_cycles(2);
    cbr_tb.check(cbr_tb.irq === 1'b0, "irq low before the scan starts");
    start = cbr_tb.cycle;
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(bank, sector, phys, votes), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b0, $sformatf("scan start %0d/%0d accepted", bank, sector));
    seen.done = 1'b0;
    while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT * vote_count(
        votes
    )) begin
      @(posedge cbr_tb.clk);
    end
    seen.cycles = int'(cbr_tb.cycle - start);
    cbr_tb.to_low_phase();
    cbr_tb.check(
        cbr_tb.irq === 1'b1, $sformatf(
        "scan %0d/%0d ended within %0d cycles", bank, sector, SCAN_TIMEOUT * vote_count(votes)));
    if (cbr_tb.irq !== 1'b1) return;
    read_scan(seen);
  endtask

  task automatic read_scan(inout scan_seen_t seen);
    logic [31:0] value;
    logic [31:0] code_word;
    logic [31:0] erase_word;
    reg_read(cbr_regs_pkg::BIST_STATUS_OFFSET, value, "BIST_STATUS");
    seen.done = value[cbr_regs_pkg::BIST_STATUS_DONE_LSB];
    seen.status = scan_status_e'(
        field(value, cbr_regs_pkg::BIST_STATUS_STATUS_MASK, cbr_regs_pkg::BIST_STATUS_STATUS_LSB));
    seen.weak_sector = value[cbr_regs_pkg::BIST_STATUS_WEAK_LSB];
    seen.log_count = field(value, cbr_regs_pkg::BIST_STATUS_LOG_COUNT_MASK,
                           cbr_regs_pkg::BIST_STATUS_LOG_COUNT_LSB);
    seen.psect =
        field(value, cbr_regs_pkg::BIST_STATUS_PSECT_MASK, cbr_regs_pkg::BIST_STATUS_PSECT_LSB);
    cbr_tb.check_eq(value[cbr_regs_pkg::BIST_STATUS_BUSY_LSB], 1'b0, "BIST_STATUS busy after done");
    reg_read(cbr_regs_pkg::BIST_NOMINAL_FP_OFFSET, value, "BIST_NOMINAL_FP");
    seen.nominal_fp = field(value, cbr_regs_pkg::BIST_NOMINAL_FP_COUNT_MASK,
                            cbr_regs_pkg::BIST_NOMINAL_FP_COUNT_LSB);
    reg_read(cbr_regs_pkg::BIST_NOMINAL_FE_OFFSET, value, "BIST_NOMINAL_FE");
    seen.nominal_fe = field(value, cbr_regs_pkg::BIST_NOMINAL_FE_COUNT_MASK,
                            cbr_regs_pkg::BIST_NOMINAL_FE_COUNT_LSB);
    for (int index = 0; index < SCAN_EDGES; index++) begin
      reg_read(cbr_regs_pkg::BIST_EDGE_OFFSET + 12'(cbr_regs_pkg::BIST_EDGE_STEP * index), value,
               "BIST_EDGE");
      seen.position[index] =
          field(value, cbr_regs_pkg::BIST_EDGE_POSITION_MASK, cbr_regs_pkg::BIST_EDGE_POSITION_LSB);
      seen.margin[index] = signed_field(value, cbr_regs_pkg::BIST_EDGE_MARGIN_MASK,
                                        cbr_regs_pkg::BIST_EDGE_MARGIN_LSB, MARGIN_W);
      seen.found[index] = value[cbr_regs_pkg::BIST_EDGE_FOUND_LSB];
      seen.at_nominal[index] = value[cbr_regs_pkg::BIST_EDGE_AT_NOMINAL_LSB];
    end
    seen.log_code.delete();
    seen.log_fp.delete();
    seen.log_fe.delete();
    for (int index = 0; index < seen.log_count && index < SCAN_LOG; index++) begin
      reg_read(cbr_regs_pkg::BIST_LOG_P_OFFSET + 12'(cbr_regs_pkg::BIST_LOG_P_STEP * index),
               code_word, "BIST_LOG_P");
      reg_read(cbr_regs_pkg::BIST_LOG_E_OFFSET + 12'(cbr_regs_pkg::BIST_LOG_E_STEP * index),
               erase_word, "BIST_LOG_E");
      seen.log_code.push_back(
          field(code_word, cbr_regs_pkg::BIST_LOG_P_CODE_MASK, cbr_regs_pkg::BIST_LOG_P_CODE_LSB));
      seen.log_fp.push_back(
          field(code_word, cbr_regs_pkg::BIST_LOG_P_FAIL_MASK, cbr_regs_pkg::BIST_LOG_P_FAIL_LSB));
      seen.log_fe.push_back(
          field(erase_word, cbr_regs_pkg::BIST_LOG_E_FAIL_MASK, cbr_regs_pkg::BIST_LOG_E_FAIL_LSB));
    end
    if (seen.log_count < SCAN_LOG) begin
      reg_read(
          cbr_regs_pkg::BIST_LOG_P_OFFSET + 12'(cbr_regs_pkg::BIST_LOG_P_STEP * seen.log_count),
          code_word, "BIST_LOG_P past the count");
      cbr_tb.check_eq(code_word, 32'd0, "log entry past the count reads 0");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    scan_seen_t  seen;
    cbr_scan_ref expected;
    int          distance;

    cbr_tb.begin_test("scan_noise_top");
    cbr_tb.preload_sector_random(1, 60, 32'h5E01);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    expected = new(cbr_tb.ref_model);
    expected.predict(1, 60, cbr_tb.ref_model.nominal_ref);
    cbr_tb.note({"noise-free: ", expected.summary()});

    cbr_tb.u_flash.set_noise(NOISE_SIGMA);
    run_scan(1, 60, 1'b0, VOTE_5, seen);
    cbr_tb.check_eq(seen.done, 1'b1, "scan done");
    cbr_tb.check_eq(seen.status, SCAN_OK, "scan status");
    cbr_tb.check_eq(seen.psect, 60, "scanned physical sector");
    for (int index = 0; index < SCAN_EDGES; index++) begin
      cbr_tb.check(edge_within(
                   seen.found[index], seen.position[index], expected.edges[index], TOLERANCE),
                   $sformatf(
                   "%s found %0d at %0d/16, noise-free found %0d at %0d/16",
                   edge_name(
                       index
                   ),
                   seen.found[index],
                   seen.position[index],
                   expected.edges[index].found,
                   expected.edges[index].position
                   ));
      distance = seen.position[index] - expected.edges[index].position;
      cbr_tb.measure($sformatf("scan_noise_top_%s_offset_sixteenths", edge_name(index)), distance);
    end
    cbr_tb.measure("scan_noise_top_cycles", seen.cycles);
    cbr_tb.finish();
  end

endmodule
