// =============================================================================
// cbr_tb.sv : top-level testbench with macro model and bus masters
// =============================================================================
//
// Writing a test
//
// A test is one file dv/tests/<name>.sv that defines module cbr_test. It is
// instantiated here as u_test and drives the bench only through hierarchical
// calls. It must end by calling cbr_tb.finish(), which prints exactly
// "TEST PASSED <name>" or "TEST FAILED <name> errors=<n>" and stops the
// simulation. A failing test also raises $error, so the simulator exits 1.
//
//   module cbr_test;
//     initial begin
//       logic [31:0] data;
//       logic        resp;
//       int          cycles;
//       cbr_tb.begin_test("host_example");   // always first
//       cbr_tb.reset_dut();
//       cbr_tb.wait_bank_ready();
//       cbr_tb.u_ahb.read(32'h0000_0010, 3'd2, data, resp, cycles);
//       cbr_tb.check_eq(data, cbr_tb.ref_model.host_word(32'h0000_0010), "word 4");
//       cbr_tb.finish();
//     end
//   endmodule
//
// Clock and phase rule. clk runs at 2.353 ns. Every bus master drives in the
// low phase of clk and samples at the rising edge. Every task of this bench
// and of the masters returns in a low phase, so the next call drives at once
// and back-to-back calls cost no extra cycle.
//
// Reset. rst_n is low from time 0 until the test calls reset_dut(). It is
// released at a falling edge, and reset_dut() returns right there, so a bus
// call made next presents its first cycle at the first rising edge with
// rst_n high. At the release the reference model loads the records from the
// cells as they are then and clears its line buffers and ECC log, so every
// backdoor preload must come before reset_dut(). trst_n is low and tck
// stopped from time 0 until a test calls u_jtag.trst_pulse().
//
// Bench handles
//   u_ahb        AHB5 master: read, write, burst_read, idle, other_slave,
//                per-beat results in rd_data, rd_resp, rd_cycles
//   u_apb        APB4 master: write (with pstrb) and read, both return pslverr
//   u_jtag       JTAG master: set_period, set_drift, trst_pulse, reset_tap,
//                goto_state, ir_scan, dr_scan, reg_request, reg_result,
//                reg_write, reg_read, read_idcode, read_status, and its own
//                TAP state checker
//   u_flash      two-bank macro model: preload_line, preload_sector_erased,
//                peek_threshold, force_threshold, stick_cell, set_noise,
//                set_access_time, set_settle_time, set_hv_ramp, set_cells,
//                set_verify_cut, set_steps, set_full_pulses, power_loss,
//                read_ideal, read and pulse counters, a strobe trace
//                (trace_reads) and a protocol error count
//   ref_model    reference model (cbr_ref_pkg::cbr_ref_model), expected values
//   jtag_model   TAP and bridge model (cbr_ref_jtag_pkg::cbr_ref_jtag)
//   reset_dut, power_cycle, wait_cycles, wait_bank_ready, wait_bank_idle,
//   host_read_check (the model's result in host_expected), apb_check,
//   check_ecc_log, preload_sector_random, preload_record, check, check_eq,
//   measure ("MEASURE <name> <value>"), note, finish
//   BCH mode: bch_preload_mode, bch_set_mode, bch_require_mode,
//   bch_check_mode_reg, bch_preload_pair, bch_preload_sector_random,
//   bch_flip_cell, bch_inject
//
// Plusargs: +test=<name> (default name), +seed=<n> (stimulus and model seed),
// +flash_seed=<n> (threshold seed, defaults to +seed), +max_cycles=<n> (cycle
// watchdog, default 5,000,000; an expiry fails the test), +verbose,
// +regress (full length of the long tests, see tb_regress),
// +max_cycles_regress=<n> (the watchdog under +regress, where it is longer).
// =============================================================================

module cbr_tb;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  localparam realtime CLK_HIGH = 1.176ns;
  localparam realtime CLK_LOW = 1.177ns;
  localparam longint unsigned MAX_CYCLES_DEFAULT = 64'd5_000_000;

  logic clk;
  logic rst_n;

  longint unsigned cycle;
  longint unsigned max_cycles;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever begin
      #(CLK_LOW);
      clk = 1'b1;
      #(CLK_HIGH);
      clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  logic                              hsel;
  logic [         31:0]              haddr;
  logic [          1:0]              htrans;
  logic [          2:0]              hsize;
  logic [          2:0]              hburst;
  logic [          6:0]              hprot;
  logic                              hwrite;
  logic [         31:0]              hwdata;
  logic                              hmastlock;
  logic                              hnonsec;
  logic                              hexcl;
  logic [          3:0]              hmaster;
  logic                              hready;
  logic                              hreadyout;
  logic                              hresp;
  logic [         31:0]              hrdata;
  logic                              hexokay;

  logic                              psel;
  logic                              penable;
  logic [         11:0]              paddr;
  logic                              pwrite;
  logic [         31:0]              pwdata;
  logic [          3:0]              pstrb;
  logic [          2:0]              pprot;
  logic                              pready;
  logic [         31:0]              prdata;
  logic                              pslverr;

  logic                              tck;
  logic                              trst_n;
  logic                              tms;
  logic                              tdi;
  logic                              tdo;
  logic                              tdo_en;

  logic [NUM_BANKS-1:0]              fm_rd_strobe;
  logic [NUM_BANKS-1:0][MADDR_W-1:0] fm_addr;
  logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_rdata;
  logic [NUM_BANKS-1:0][  REF_W-1:0] fm_ref_code;
  logic [NUM_BANKS-1:0]              fm_settle_done;
  logic [NUM_BANKS-1:0]              fm_hv_req;
  logic [NUM_BANKS-1:0]              fm_hv_mode;
  logic [NUM_BANKS-1:0]              fm_hv_ready;
  logic [NUM_BANKS-1:0]              fm_prog_en;
  logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_prog_mask;
  logic [NUM_BANKS-1:0]              fm_erase_en;

  logic [       TEMP_W-1:0]           temp_code;
  logic                              temp_valid;

  logic                              irq;
  logic [NUM_BANKS-1:0]              bank_ready;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  cbr_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hsel          (hsel),
      .haddr         (haddr),
      .htrans        (htrans),
      .hsize         (hsize),
      .hburst        (hburst),
      .hprot         (hprot),
      .hwrite        (hwrite),
      .hwdata        (hwdata),
      .hmastlock     (hmastlock),
      .hnonsec       (hnonsec),
      .hexcl         (hexcl),
      .hmaster       (hmaster),
      .hready        (hready),
      .hreadyout     (hreadyout),
      .hresp         (hresp),
      .hrdata        (hrdata),
      .hexokay       (hexokay),
      .psel          (psel),
      .penable       (penable),
      .paddr         (paddr),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .fm_rd_strobe  (fm_rd_strobe),
      .fm_addr       (fm_addr),
      .fm_rdata      (fm_rdata),
      .fm_ref_code   (fm_ref_code),
      .fm_settle_done(fm_settle_done),
      .fm_hv_req     (fm_hv_req),
      .fm_hv_mode    (fm_hv_mode),
      .fm_hv_ready   (fm_hv_ready),
      .fm_prog_en    (fm_prog_en),
      .fm_prog_mask  (fm_prog_mask),
      .fm_erase_en   (fm_erase_en),
      .temp_code     (temp_code),
      .temp_valid    (temp_valid),
      .irq           (irq),
      .bank_ready    (bank_ready)
  );

  // ---------------------------------------------------------------------------
  // Macro model and bus masters
  // ---------------------------------------------------------------------------
  cbr_flash_model u_flash (
      .clk           (clk),
      .rst_n         (rst_n),
      .fm_rd_strobe  (fm_rd_strobe),
      .fm_addr       (fm_addr),
      .fm_rdata      (fm_rdata),
      .fm_ref_code   (fm_ref_code),
      .fm_settle_done(fm_settle_done),
      .fm_hv_req     (fm_hv_req),
      .fm_hv_mode    (fm_hv_mode),
      .fm_hv_ready   (fm_hv_ready),
      .fm_prog_en    (fm_prog_en),
      .fm_prog_mask  (fm_prog_mask),
      .fm_erase_en   (fm_erase_en)
  );

  cbr_ahb_bfm u_ahb (
      .clk      (clk),
      .rst_n    (rst_n),
      .hsel     (hsel),
      .haddr    (haddr),
      .htrans   (htrans),
      .hsize    (hsize),
      .hburst   (hburst),
      .hprot    (hprot),
      .hwrite   (hwrite),
      .hwdata   (hwdata),
      .hmastlock(hmastlock),
      .hnonsec  (hnonsec),
      .hexcl    (hexcl),
      .hmaster  (hmaster),
      .hready   (hready),
      .hreadyout(hreadyout),
      .hresp    (hresp),
      .hrdata   (hrdata),
      .hexokay  (hexokay)
  );

  cbr_apb_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .paddr  (paddr),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  cbr_jtag_bfm u_jtag (
      .clk   (clk),
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .tdo_en(tdo_en)
  );

  // ---------------------------------------------------------------------------
  // Temperature sensor
  // ---------------------------------------------------------------------------
  // The sensor is silent unless a test starts it. The code is driven in every
  // cycle, and temp_valid pulses once every sensor_period cycles.
  logic [TEMP_W-1:0] sensor_code;
  bit                sensor_on;
  int unsigned       sensor_period;
  int unsigned       sensor_count;

  initial begin
    sensor_code   = 8'd100;
    sensor_on     = 1'b0;
    sensor_period = 1000;
    sensor_count  = 0;
  end

  always @(posedge clk) begin
    temp_code <= sensor_code;
    if (sensor_on && sensor_count + 1 >= sensor_period) begin
      temp_valid   <= 1'b1;
      sensor_count <= 0;
    end else begin
      temp_valid   <= 1'b0;
      sensor_count <= sensor_on ? sensor_count + 1 : 0;
    end
  end

  initial temp_valid = 1'b0;

  // ---------------------------------------------------------------------------
  // Reference model and run settings
  // ---------------------------------------------------------------------------
  cbr_ref_pkg::cbr_ref_model ref_model;
  cbr_ref_jtag_pkg::cbr_ref_jtag jtag_model;

  string                     test_name;
  int unsigned               seed;
  int unsigned               flash_seed;
  bit                        verbose;
  int                        errors;
  bit                        finished;
  bit                        bench_ready;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flash_seed=%d", flash_seed)) flash_seed = seed;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES_DEFAULT;
    if (tb_regress()) void'($value$plusargs("max_cycles_regress=%d", max_cycles));
    verbose = $test$plusargs("verbose");
    u_flash.init(flash_seed);
    ref_model   = new(flash_seed);
    jtag_model  = new(ref_model);
    bench_ready = 1'b1;
    $display("BENCH test=%s seed=%0d flash_seed=%0d max_cycles=%0d", test_name, seed, flash_seed,
             max_cycles);
  end

  // A pulse start clears the line buffers of its bank, so the model hears of
  // each one from the pins. A CAM swap after a record write is not seen here:
  // a test that commits a record calls ref_model.boot_load and
  // buffer_invalidate itself.
  // Sampled at the falling edge, because the model updates pulse_start on the
  // rising edge itself and a read there races it.
  always @(negedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (u_flash.pulse_start[bank]) ref_model.buffer_invalidate(bank);
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles && !finished) begin
      $display("[%0t] WATCHDOG expired after %0d cycles", $time, cycle);
      errors++;
      finish();
    end
  end

  initial cycle = 0;

  // ---------------------------------------------------------------------------
  // Test module
  // ---------------------------------------------------------------------------
  cbr_test u_test ();

  // ---------------------------------------------------------------------------
  // Bench tasks
  // ---------------------------------------------------------------------------
  task automatic to_low_phase();
    if (clk !== 1'b0) @(negedge clk);
  endtask

  // Every test calls this first. It waits for the bench's own start-up, so
  // no preload can come before the model is seeded.
  task automatic begin_test(input string name);
    wait (bench_ready);
    test_name = name;
    void'($urandom(seed));
    $display("[%0t] TEST START %s", $time, name);
  endtask

  // Holds rst_n low for the given number of rising edges and releases it at
  // a falling edge.
  task automatic reset_dut(input int cycles = 8);
    to_low_phase();
    rst_n = 1'b0;
    note($sformatf("reset asserted for %0d rising edges", cycles));
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    ref_model.on_reset();
    jtag_model.system_reset();
  endtask

  // Power loss at the current cycle. The macro applies the partial pulse,
  // ignores its pins until rst_n is low, and the design is held in reset.
  task automatic power_cycle(input int off_cycles = 8);
    u_flash.power_loss();
    reset_dut(off_cycles);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
    to_low_phase();
  endtask

  // Long tests take their loop counts from this: the full length under
  // +regress, a shorter CI length with the same steps and checks otherwise.
  function automatic bit tb_regress();
    return $test$plusargs("regress");
  endfunction

  function automatic int tb_length(input int ci_count, input int regress_count);
    return tb_regress() ? regress_count : ci_count;
  endfunction

  // At CI length the lines of a preloaded sector from first on are erased
  // again, so that a refresh or repair of it programs few lines
  function automatic void ci_erase_tail(input int bank, input int psect, input int first);
    if (tb_regress()) return;
    for (int line = first; line < LINES; line++) begin
      u_flash.preload_line(bank, psect, line, {CODE_W{1'b1}});
    end
  endfunction

  task automatic wait_bank_ready(input int timeout = 2_000_000);
    int waited;
    waited = 0;
    to_low_phase();
    while (bank_ready !== {NUM_BANKS{1'b1}} && waited < timeout) begin
      @(posedge clk);
      waited++;
      to_low_phase();
    end
    check(bank_ready === {NUM_BANKS{1'b1}}, $sformatf("banks ready within %0d cycles", timeout));
    if (verbose) $display("[%0t] banks ready after %0d cycles", $time, waited);
  endtask

  // Waits until the bank shows the nominal code settled, no high voltage and
  // no access on its pins for eight cycles in a row. A miss issued next then
  // meets an idle bank.
  task automatic wait_bank_idle(input int bank, input int timeout = 200_000);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 8 && waited < timeout) begin
      @(posedge clk);
      waited++;
      if (fm_ref_code[bank] === 8'(ref_model.nominal_ref) && fm_settle_done[bank] === 1'b1
          && fm_hv_req[bank] === 1'b0 && fm_rd_strobe[bank] === 1'b0
          && !u_flash.access_open[bank]) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    check(quiet >= 8, $sformatf("bank %0d idle within %0d cycles", bank, timeout));
    to_low_phase();
  endtask

  task automatic wait_banks_idle();
    for (int bank = 0; bank < NUM_BANKS; bank++) wait_bank_idle(bank);
  endtask

  // ---------------------------------------------------------------------------
  // Host reads against the reference model
  // ---------------------------------------------------------------------------
  // Reads one address, compares data, response and, when asked, the
  // data-phase length with the model. Returns the measured length, and the
  // model's result stays in host_expected for a test that checks the length
  // under a name of its own.
  cbr_ref_pkg::host_result_t host_expected;

  task automatic host_read_check(input logic [31:0] addr, input string tag,
                                 input bit check_latency = 1'b1, input logic [2:0] size = 3'd2,
                                 output int cycles);
    cbr_ref_pkg::host_result_t        expected;
    logic                      [31:0] data;
    logic                             resp;
    expected      = ref_model.host_read(addr);
    host_expected = expected;
    u_ahb.read(addr, size, data, resp, cycles);
    check_eq(resp, expected.resp, $sformatf("%s resp @%h", tag, addr));
    if (expected.resp === 1'b0) begin
      check_eq(data, expected.data, $sformatf("%s data @%h", tag, addr));
    end else begin
      check(u_ahb.item_error_ok[0], $sformatf("%s two-cycle ERROR @%h", tag, addr));
    end
    if (check_latency) begin
      check_eq(cycles, expected.latency, $sformatf(
               "%s cycles @%h (hit=%0d)", tag, addr, expected.hit));
    end
  endtask

  task automatic apb_check(input logic [11:0] addr, input logic [31:0] expected, input string tag);
    logic [31:0] data;
    logic        slverr;
    u_apb.read(addr, data, slverr);
    check_eq(slverr, 1'b0, $sformatf("%s pslverr", tag));
    check_eq(data, expected, tag);
  endtask

  // Host ECC log registers against the model. Without every_field only the
  // address and S1 fields are compared, as before the BCH fields BITS and S3.
  task automatic check_ecc_log(input string tag, input bit every_field = 1'b0);
    int          corr;
    int          uncorr;
    logic [31:0] data;
    logic        slverr;
    logic [31:0] addr_mask;
    logic [31:0] synd_mask;
    corr      = ref_model.corr_count > 32'hFFFF ? 32'hFFFF : ref_model.corr_count;
    uncorr    = ref_model.uncorr_count > 32'hFFFF ? 32'hFFFF : ref_model.uncorr_count;
    addr_mask = every_field ? 32'hFFFF_FFFF : cbr_regs_pkg::ECC_CORR_ADDR_ADDR_MASK;
    synd_mask = every_field ? 32'hFFFF_FFFF : cbr_regs_pkg::ECC_UNCORR_SYND_SYNDROME_MASK;
    apb_check(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, 32'(corr), {tag, " ECC_CORR_COUNT"});
    apb_check(cbr_regs_pkg::ECC_UNCORR_COUNT_OFFSET, 32'(uncorr), {tag, " ECC_UNCORR_COUNT"});
    if (corr != 0) begin
      apb_check(cbr_regs_pkg::ECC_CORR_ADDR_OFFSET,
                32'(ref_model.corr_addr) |
                    (32'(ref_model.corr_bits) << cbr_regs_pkg::ECC_CORR_ADDR_BITS_LSB),
                {tag, " ECC_CORR_ADDR"});
    end
    if (uncorr != 0) begin
      apb_check(cbr_regs_pkg::ECC_UNCORR_ADDR_OFFSET, 32'(ref_model.uncorr_addr), {
                tag, " ECC_UNCORR_ADDR"});
      apb_check(cbr_regs_pkg::ECC_UNCORR_SYND_OFFSET,
                32'(ref_model.uncorr_syndrome) |
                    (32'(ref_model.uncorr_s3) << cbr_regs_pkg::ECC_UNCORR_SYND_S3_LSB),
                {tag, " ECC_UNCORR_SYND"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Backdoor helpers
  // ---------------------------------------------------------------------------
  // Fills a whole sector with seeded random data, encoded by the model.
  function automatic void preload_sector_random(input int bank, input int psect,
                                                input int unsigned pattern_seed);
    logic        [DATA_W-1:0] data;
    int unsigned              state;
    state = pattern_seed ^ (32'(bank) << 20) ^ (32'(psect) << 8) ^ 32'h5bd1e995;
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        state             = state * 32'd1664525 + 32'd1013904223;
        data[32*word+:32] = state ^ (state >> 13);
      end
      u_flash.preload_line(bank, psect, line, ref_model.encode(data));
    end
  endfunction

  // Writes the three copies of a record into a log slot of the information
  // block, as a committed record write would leave them.
  function automatic void preload_record(input int bank, input int slot, input int sequence_number,
                                         input logic [9:0] entries[SPARES], input bit bch = 1'b0);
    logic [CODE_W-1:0] codeword;
    codeword = ref_model.record_codeword(sequence_number, entries, bch ? MODE_BCH : MODE_SECDED);
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      u_flash.preload_line(bank, PSECT_INFO_BASE, LOG_SLOTS * copy + slot, codeword);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh
  // ---------------------------------------------------------------------------
  // Macro activity by physical sector, from the pins
  int  refresh_erase_starts[NUM_BANKS][PSECT_LAST+1];
  int  refresh_prog_starts [NUM_BANKS][PSECT_LAST+1];
  int  refresh_strobes     [NUM_BANKS][PSECT_LAST+1];
  int  refresh_erase_cycles[NUM_BANKS][PSECT_LAST+1];
  bit  refresh_prog_on     [NUM_BANKS];
  bit  refresh_erase_on    [NUM_BANKS];
  int  refresh_mark_before [NUM_BANKS][PSECT_LAST+1];
  int  refresh_mark_after  [NUM_BANKS][PSECT_LAST+1];
  int  refresh_ok_count = 0;
  bit  refresh_traffic_stop;
  int  refresh_traffic_skip_line = -1;
  int  refresh_traffic_reads;
  int  refresh_traffic_wrong;

  always @(posedge clk) begin
    maddr_t address;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      address = maddr_t'(fm_addr[bank]);
      if (rst_n === 1'b1 && !$isunknown(address) && int'(address.psect) <= PSECT_LAST) begin
        if (fm_prog_en[bank] === 1'b1 && !refresh_prog_on[bank]) begin
          refresh_prog_starts[bank][address.psect]++;
        end
        if (fm_erase_en[bank] === 1'b1 && !refresh_erase_on[bank]) begin
          refresh_erase_starts[bank][address.psect]++;
        end
        if (fm_rd_strobe[bank] === 1'b1) refresh_strobes[bank][address.psect]++;
        if (fm_erase_en[bank] === 1'b1) refresh_erase_cycles[bank][address.psect]++;
      end
      refresh_prog_on[bank]  = fm_prog_en[bank] === 1'b1;
      refresh_erase_on[bank] = fm_erase_en[bank] === 1'b1;
    end
  end

  always @(posedge rst_n) refresh_ok_count = 0;

  task automatic refresh_reg_write(input logic [11:0] addr, input logic [31:0] data,
                                   input bit expect_refused, input string tag);
    logic slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    check_eq(slverr, expect_refused, {tag, expect_refused ? " refused" : " accepted"});
  endtask

  task automatic refresh_reg_poll(input logic [11:0] addr, output logic [31:0] data,
                                  input string tag, output logic slverr);
    u_apb.read(addr, data, slverr);
    check_eq(slverr, 1'b0, $sformatf("%s read of %h accepted", tag, addr));
  endtask

  task automatic refresh_reg_read(input logic [11:0] addr, output logic [31:0] data,
                                  input string tag);
    logic slverr;
    refresh_reg_poll(addr, data, tag, slverr);
  endtask

  // Threshold, AUTO_REFRESH, erase limit and cleared interrupt bits. A whole
  // sector of random data can take 15 erase pulses in the macro model, one
  // below the reset limit, so the limit is raised and only the stuck cells
  // that a test plants exhaust an erase.
  localparam int REFRESH_ERASE_LIMIT = 32;

  task automatic refresh_setup(input int threshold, input bit auto_refresh);
    refresh_reg_write(cbr_regs_pkg::CFG_ERASE_MAX_PULSES_OFFSET, REFRESH_ERASE_LIMIT, 1'b0,
                      "CFG_ERASE_MAX_PULSES");
    refresh_reg_write(cbr_regs_pkg::DISTURB_THRESHOLD_OFFSET, 32'(threshold), 1'b0,
                      "DISTURB_THRESHOLD");
    refresh_reg_write(cbr_regs_pkg::DISTURB_CTRL_OFFSET, 32'(auto_refresh), 1'b0, "DISTURB_CTRL");
    refresh_reg_write(cbr_regs_pkg::IRQ_RAW_OFFSET, '1, 1'b0, "IRQ_RAW clear");
  endtask

  // Manual refresh through REPAIR_CTRL with MODE REFRESH
  task automatic refresh_start(input int bank, input int lsect, input bit expect_refused = 1'b0);
    logic [31:0] value;
    value = cbr_regs_pkg::REPAIR_CTRL_START_MASK
          | (32'(bank) << cbr_regs_pkg::REPAIR_CTRL_BANK_LSB)
          | (32'(lsect) << cbr_regs_pkg::REPAIR_CTRL_SECT_LSB)
          | (32'(cbr_regs_pkg::REPAIR_CTRL_MODE_REFRESH) << cbr_regs_pkg::REPAIR_CTRL_MODE_LSB);
    refresh_reg_write(cbr_regs_pkg::REPAIR_CTRL_OFFSET, value, expect_refused, $sformatf(
                      "refresh start bank %0d sector %0d", bank, lsect));
  endtask

  // Polls REFRESH_STATUS until DONE with BUSY low. The strobe counts taken
  // before the last poll that saw no end and after the one that saw it
  // bracket the counts at the end, for disturb_check_cleared.
  task automatic refresh_wait(output logic [31:0] status, input string tag,
                              input int timeout = 5_000_000);
    longint unsigned start;
    logic            slverr;
    int              prior[NUM_BANKS][PSECT_LAST+1];
    start = cycle;
    refresh_mark_before = refresh_strobes;
    do begin
      prior = refresh_strobes;
      refresh_reg_poll(cbr_regs_pkg::REFRESH_STATUS_OFFSET, status, tag, slverr);
      if (slverr !== 1'b0) break;
      if (status[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB] !== 1'b1) begin
        refresh_mark_before = prior;
        wait_cycles(64);
      end
    end while (status[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB] !== 1'b1 && cycle - start < timeout);
    refresh_mark_after = refresh_strobes;
    check(status[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB] === 1'b1
          && status[cbr_regs_pkg::REFRESH_STATUS_BUSY_LSB] === 1'b0, $sformatf(
          "%s refresh ended within %0d cycles", tag, timeout));
  endtask

  // Waits until REFRESH_STATUS shows a refresh pending or running
  task automatic refresh_wait_busy(input string tag, input int timeout = 200_000);
    logic [31:0]     status;
    logic            slverr;
    longint unsigned start;
    start = cycle;
    do begin
      refresh_reg_poll(cbr_regs_pkg::REFRESH_STATUS_OFFSET, status, tag, slverr);
      if (slverr !== 1'b0) break;
      if (status[cbr_regs_pkg::REFRESH_STATUS_BUSY_LSB] !== 1'b1) wait_cycles(16);
    end while (status[cbr_regs_pkg::REFRESH_STATUS_BUSY_LSB] !== 1'b1 && cycle - start < timeout);
    check(status[cbr_regs_pkg::REFRESH_STATUS_BUSY_LSB] === 1'b1, $sformatf(
          "%s refresh busy within %0d cycles", tag, timeout));
  endtask

  // REFRESH_STATUS and REPAIR_STATUS against a prediction. SPARE is compared
  // after OK and FAIL_LINE after UNCORRECTABLE only.
  task automatic refresh_check_status(input cbr_ref_pkg::refresh_predict_t expected,
                                      input string tag);
    logic [31:0] value;
    int          status_seen;
    refresh_reg_read(cbr_regs_pkg::REFRESH_STATUS_OFFSET, value, tag);
    check_eq(value[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB], 1'b1, {tag, " REFRESH_STATUS.DONE"});
    check_eq(value[cbr_regs_pkg::REFRESH_STATUS_BUSY_LSB], 1'b0, {tag, " REFRESH_STATUS.BUSY"});
    status_seen = int'((value & cbr_regs_pkg::REFRESH_STATUS_STATUS_MASK)
                       >> cbr_regs_pkg::REFRESH_STATUS_STATUS_LSB);
    check_eq(status_seen, int'(expected.status), $sformatf(
             "%s REFRESH_STATUS.STATUS (expected %s)", tag, expected.status.name()));
    check_eq((value & cbr_regs_pkg::REFRESH_STATUS_RETIRED_MASK)
             >> cbr_regs_pkg::REFRESH_STATUS_RETIRED_LSB, expected.retired, {
             tag, " REFRESH_STATUS.RETIRED"});
    if (expected.status == cbr_ref_pkg::REFRESH_OK) begin
      check_eq((value & cbr_regs_pkg::REFRESH_STATUS_SPARE_MASK)
               >> cbr_regs_pkg::REFRESH_STATUS_SPARE_LSB, expected.spare, {
               tag, " REFRESH_STATUS.SPARE"});
    end
    if (expected.status == cbr_ref_pkg::REFRESH_UNCORRECTABLE) begin
      check_eq((value & cbr_regs_pkg::REFRESH_STATUS_FAIL_LINE_MASK)
               >> cbr_regs_pkg::REFRESH_STATUS_FAIL_LINE_LSB, expected.fail_line, {
               tag, " REFRESH_STATUS.FAIL_LINE"});
    end
    refresh_reg_read(cbr_regs_pkg::REPAIR_STATUS_OFFSET, value, tag);
    check_eq(value[cbr_regs_pkg::REPAIR_STATUS_DONE_LSB], 1'b1, {tag, " REPAIR_STATUS.DONE"});
    check_eq((value & cbr_regs_pkg::REPAIR_STATUS_STATUS_MASK)
             >> cbr_regs_pkg::REPAIR_STATUS_STATUS_LSB, int'(expected.status), {
             tag, " REPAIR_STATUS.STATUS"});
  endtask

  // REFRESH_LAST, REFRESH_COUNT and REPAIR_CMD of the refresh that ended
  task automatic refresh_check_last(input int bank, input int id, input bit queued,
                                    input cbr_ref_pkg::refresh_predict_t expected,
                                    input string tag);
    logic [31:0] value;
    logic [31:0] word;
    word = (32'(queued) << cbr_regs_pkg::REFRESH_LAST_AUTO_LSB)
         | (32'(bank) << cbr_regs_pkg::REFRESH_LAST_BANK_LSB)
         | (32'(expected.source) << cbr_regs_pkg::REFRESH_LAST_SOURCE_LSB)
         | 32'(expected.lsect < 0 ? 0 : expected.lsect);
    refresh_reg_read(cbr_regs_pkg::REFRESH_LAST_OFFSET, value, tag);
    check_eq(value, word, {tag, " REFRESH_LAST"});
    refresh_reg_read(cbr_regs_pkg::REFRESH_COUNT_OFFSET, value, tag);
    check_eq(value, 32'(refresh_ok_count), {tag, " REFRESH_COUNT"});
    word = (32'(queued) << cbr_regs_pkg::REPAIR_CMD_AUTO_LSB)
         | (32'(queued) << cbr_regs_pkg::REPAIR_CMD_QUEUED_LSB)
         | (32'(bank) << cbr_regs_pkg::REPAIR_CMD_BANK_LSB)
         | (32'(id) << cbr_regs_pkg::REPAIR_CMD_SECT_LSB)
         | (32'(cbr_regs_pkg::REPAIR_CMD_MODE_REFRESH) << cbr_regs_pkg::REPAIR_CMD_MODE_LSB);
    refresh_reg_read(cbr_regs_pkg::REPAIR_CMD_OFFSET, value, tag);
    check_eq(value & ~cbr_regs_pkg::REPAIR_CMD_LINE_MASK, word, {tag, " REPAIR_CMD"});
  endtask

  // Refresh interrupt bits, which relocation bits must not join, then cleared
  task automatic refresh_check_irq(input bit expect_done, input bit expect_failed,
                                   input string tag);
    logic [31:0] value;
    refresh_reg_read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, tag);
    check_eq(value[cbr_regs_pkg::IRQ_RAW_REFRESH_DONE_LSB], expect_done, {
             tag, " IRQ_RAW.REFRESH_DONE"});
    check_eq(value[cbr_regs_pkg::IRQ_RAW_REFRESH_FAILED_LSB], expect_failed, {
             tag, " IRQ_RAW.REFRESH_FAILED"});
    check_eq(value[cbr_regs_pkg::IRQ_RAW_REPAIR_DONE_LSB], 1'b0, {tag, " IRQ_RAW.REPAIR_DONE"});
    check_eq(value[cbr_regs_pkg::IRQ_RAW_REPAIR_FAILED_LSB], 1'b0, {
             tag, " IRQ_RAW.REPAIR_FAILED"});
    refresh_reg_write(cbr_regs_pkg::IRQ_RAW_OFFSET, cbr_regs_pkg::IRQ_RAW_REFRESH_DONE_MASK
                      | cbr_regs_pkg::IRQ_RAW_REFRESH_FAILED_MASK, 1'b0, {tag, " IRQ_RAW clear"});
  endtask

  // Spare table through REC_SPARE
  task automatic refresh_read_table(input int bank, output logic [9:0] entries[SPARES],
                                    input string tag);
    logic [31:0] value;
    for (int spare = 0; spare < SPARES; spare++) begin
      refresh_reg_read(rec_register(cbr_regs_pkg::REC_SPARE_OFFSET, bank)
                       + 12'(cbr_regs_pkg::REC_SPARE_STEP * spare), value, tag);
      entries[spare] = value[9:0];
    end
  endtask

  // REC_SPARE and the CAM against a table. The sector of a free or retired
  // spare carries no meaning, and the CAM maps states 1 and 3.
  task automatic refresh_check_table(input int bank, input logic [9:0] expected[SPARES],
                                     input string tag);
    logic [ 9:0] seen  [SPARES];
    logic [31:0] value;
    bit          in_use;
    refresh_read_table(bank, seen, tag);
    for (int spare = 0; spare < SPARES; spare++) begin
      in_use = ref_model.state_in_use(expected[spare][9:8]);
      check_eq(seen[spare][9:8], expected[spare][9:8], $sformatf("%s REC_SPARE%0d state", tag,
                                                                 spare));
      if (in_use) begin
        check_eq(seen[spare][7:0], expected[spare][7:0], $sformatf("%s REC_SPARE%0d sector", tag,
                                                                   spare));
      end
      refresh_reg_read(cbr_regs_pkg::CAM_ENTRY_OFFSET
                       + 12'(cbr_regs_pkg::CAM_ENTRY_STEP * (SPARES * bank + spare)), value, tag);
      check_eq(value[cbr_regs_pkg::CAM_ENTRY_VALID_LSB], in_use, $sformatf(
               "%s CAM entry %0d valid", tag, SPARES * bank + spare));
      if (in_use) begin
        check_eq(value[7:0], expected[spare][7:0], $sformatf("%s CAM entry %0d sector", tag,
                                                             SPARES * bank + spare));
      end
    end
  endtask

  // Counter read through DISTURB_SEL. VALID must rise within 16 cycles.
  task automatic disturb_read(input int bank, input int psect, output int count, output bit pending,
                              input string tag);
    logic [31:0]     value;
    logic            slverr;
    longint unsigned start;
    refresh_reg_write(cbr_regs_pkg::DISTURB_SEL_OFFSET, (32'(bank) << cbr_regs_pkg::DISTURB_SEL_BANK_LSB)
                      | 32'(psect), 1'b0, {tag, " DISTURB_SEL"});
    start = cycle;
    do begin
      refresh_reg_poll(cbr_regs_pkg::DISTURB_SEL_OFFSET, value, tag, slverr);
      if (slverr !== 1'b0) break;
    end while (value[cbr_regs_pkg::DISTURB_SEL_VALID_LSB] !== 1'b1 && cycle - start < 64);
    check(value[cbr_regs_pkg::DISTURB_SEL_VALID_LSB] === 1'b1 && cycle - start <= 20, $sformatf(
          "%s DISTURB_SEL.VALID of bank %0d sector %0d within 16 cycles", tag, bank, psect));
    refresh_reg_read(cbr_regs_pkg::DISTURB_COUNT_OFFSET, value, tag);
    count   = int'(value & cbr_regs_pkg::DISTURB_COUNT_COUNT_MASK);
    pending = value[cbr_regs_pkg::DISTURB_COUNT_PENDING_LSB];
  endtask

  task automatic disturb_check(input int bank, input int psect, input int count,
                               input bit pending, input string tag);
    int count_seen;
    bit pending_seen;
    disturb_read(bank, psect, count_seen, pending_seen, tag);
    check_eq(count_seen, count, $sformatf("%s count of bank %0d sector %0d", tag, bank, psect));
    check_eq(pending_seen, pending, $sformatf("%s pending of bank %0d sector %0d", tag, bank,
                                              psect));
  endtask

  // DISTURB_QUEUE and the entries of one bank, head first
  task automatic refresh_check_queue(input int bank, input int entries[$], input string tag);
    logic [31:0] value;
    refresh_reg_read(cbr_regs_pkg::DISTURB_QUEUE_OFFSET, value, tag);
    check_eq((value >> (4 * bank)) & 32'h7, entries.size(), $sformatf(
             "%s DISTURB_QUEUE count of bank %0d", tag, bank));
    for (int entry = 0; entry < 4; entry++) begin
      refresh_reg_read(cbr_regs_pkg::DISTURB_QUEUE_ENTRY_OFFSET
                       + 12'(cbr_regs_pkg::DISTURB_QUEUE_ENTRY_STEP * (4 * bank + entry)), value,
                       tag);
      check_eq(value[31], entry < entries.size(), $sformatf(
               "%s DISTURB_QUEUE_ENTRY bank %0d entry %0d valid", tag, bank, entry));
      if (entry < entries.size()) begin
        check_eq(value[8:0], entries[entry], $sformatf(
                 "%s DISTURB_QUEUE_ENTRY bank %0d entry %0d sector", tag, bank, entry));
      end
    end
  endtask

  task automatic refresh_set_auto(input bit auto_refresh);
    refresh_reg_write(cbr_regs_pkg::DISTURB_CTRL_OFFSET, 32'(auto_refresh), 1'b0, "DISTURB_CTRL");
  endtask

  // Host reads of count lines of a sector from first, each a miss
  task automatic refresh_host_lines(input int bank, input int lsect, input int first,
                                    input int count, input line_t lines[LINES], input string tag);
    logic [31:0] addr;
    logic [31:0] data;
    logic        resp;
    int          cycles;
    int          wrong;
    int          line;
    wrong = 0;
    for (int index = 0; index < count; index++) begin
      line = (first + index) % LINES;
      addr = {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(line % 4), 2'b00};
      u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (refresh_word_wrong(lines[line], addr, data, resp)) wrong++;
    end
    check_eq(wrong, 0, {tag, ": host reads that differ"});
  endtask

  // Two reads of another sector, so the next reads of a sector all miss
  task automatic refresh_flush_buffers(input int bank, input int other_lsect = 255);
    int cycles;
    for (int line = 0; line < 2; line++) begin
      host_read_check({10'd0, 1'(bank), 8'(other_lsect), 9'(line), 4'd0}, "buffer flush", 1'b0,
                      3'd2, cycles);
    end
  endtask

  // Waits until REPAIR_CMD shows a refresh taken from a queue
  task automatic refresh_wait_queued_issue(input string tag, input int timeout = 200_000);
    logic [31:0]     value;
    longint unsigned start;
    start = cycle;
    do begin
      refresh_reg_read(cbr_regs_pkg::REPAIR_CMD_OFFSET, value, tag);
      if (value[cbr_regs_pkg::REPAIR_CMD_QUEUED_LSB] !== 1'b1) wait_cycles(16);
    end while (value[cbr_regs_pkg::REPAIR_CMD_QUEUED_LSB] !== 1'b1 && cycle - start < timeout);
    check(value[cbr_regs_pkg::REPAIR_CMD_QUEUED_LSB] === 1'b1, $sformatf(
          "%s queue head taken within %0d cycles", tag, timeout));
  endtask

  // Count of a sector cleared at the end of the last refresh and counting
  // again since. The reads after the end lie between the two marks.
  task automatic disturb_check_cleared(input int bank, input int psect, input string tag);
    int count_seen;
    bit pending_seen;
    int lowest;
    int highest;
    disturb_read(bank, psect, count_seen, pending_seen, tag);
    lowest  = refresh_strobes[bank][psect] - refresh_mark_after[bank][psect];
    highest = refresh_strobes[bank][psect] - refresh_mark_before[bank][psect];
    check(count_seen >= lowest && count_seen <= highest, $sformatf(
          "%s count of bank %0d sector %0d cleared at the end: %0d, expected %0d to %0d", tag,
          bank, psect, count_seen, lowest, highest));
    check_eq(pending_seen, 1'b0, $sformatf("%s pending of bank %0d sector %0d", tag, bank, psect));
  endtask

  // The records a refresh committed, read from the log by the model. first
  // is the slot the first of them must take.
  function automatic void refresh_check_records(input int bank, input int first,
                                                input cbr_ref_pkg::refresh_predict_t expected,
                                                input string tag);
    cbr_ref_pkg::slot_result_t slot;
    logic [9:0]                entry;
    for (int index = 0; index < expected.records; index++) begin
      slot = ref_model.read_slot(bank, first + index, ref_model.active_sector[bank]);
      check(slot.accepted, $sformatf("%s record %0d in slot %0d", tag, index, first + index));
      if (!slot.accepted) continue;
      for (int spare = 0; spare < SPARES; spare++) begin
        entry = slot.voted[32+10*spare+:10];
        check_eq(entry[9:8], expected.record_table[index][spare][9:8], $sformatf(
                 "%s record %0d spare %0d state", tag, index, spare));
        if (ref_model.state_in_use(entry[9:8])) begin
          check_eq(entry[7:0], expected.record_table[index][spare][7:0], $sformatf(
                   "%s record %0d spare %0d sector", tag, index, spare));
        end
      end
    end
    check_eq(ref_model.next_record_slot(bank), first + expected.records, {
             tag, " next record slot"});
  endfunction

  // A line with a double error holds this mark, and a host read of it must
  // end with ERROR. The mark is a value, not an unknown, because the
  // coverage simulator has two states only.
  localparam line_t REFRESH_DOUBLE_MARK = 128'hDB1E_E440_5EED_DB1E_E440_5EED_DB1E_E440;

  function automatic bit refresh_line_double(input line_t line_value);
    return $isunknown(line_value) || line_value === REFRESH_DOUBLE_MARK;
  endfunction

  // Corrected data of every line of a logical sector, read by the model
  // from the physical sector it maps now, with the mark on double errors.
  function automatic void refresh_snapshot(input int bank, input int lsect,
                                           output line_t lines[LINES]);
    cbr_ref_pkg::decode_t result;
    int                   psect;
    psect = ref_model.phys_sector(bank, lsect);
    for (int line = 0; line < LINES; line++) begin
      result = ref_model.decode(ref_model.read_cells(bank, psect, line,
                                                     ref_model.nominal_code(bank)));
      lines[line] = result.double_error ? REFRESH_DOUBLE_MARK : result.data;
    end
  endfunction

  function automatic bit refresh_word_wrong(input line_t expected, input logic [31:0] addr,
                                            input logic [31:0] data, input logic resp);
    if (refresh_line_double(expected)) return resp !== 1'b1;
    return resp !== 1'b0 || data !== expected[32*addr[3:2]+:32];
  endfunction

  task automatic refresh_check_candidate(input int bank, input bit valid, input int lsect,
                                         input int kind, input int line, input string tag);
    logic [31:0] value;
    refresh_reg_read(cbr_regs_pkg::PE_CAND_OFFSET + 12'(bank) * cbr_regs_pkg::PE_STRIDE, value,
                     tag);
    check_eq(value[cbr_regs_pkg::PE_CAND_VALID_LSB], valid, {tag, " PE_CAND.VALID"});
    if (valid) begin
      check_eq((value & cbr_regs_pkg::PE_CAND_LSECT_MASK) >> cbr_regs_pkg::PE_CAND_LSECT_LSB,
               lsect, {tag, " PE_CAND.LSECT"});
      check_eq((value & cbr_regs_pkg::PE_CAND_KIND_MASK) >> cbr_regs_pkg::PE_CAND_KIND_LSB, kind,
               {tag, " PE_CAND.KIND"});
      check_eq((value & cbr_regs_pkg::PE_CAND_LINE_MASK) >> cbr_regs_pkg::PE_CAND_LINE_LSB, line,
               {tag, " PE_CAND.LINE"});
    end
  endtask

  // One host read of every line, rotating through the words, against the
  // snapshot and, when the model's mapping is current, its own prediction
  task automatic refresh_check_sector(input int bank, input int lsect, input line_t lines[LINES],
                                      input bit use_model, input string tag);
    cbr_ref_pkg::host_result_t        predicted;
    logic                      [31:0] addr;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    int                               wrong;
    wrong = 0;
    for (int line = 0; line < LINES; line++) begin
      addr = {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(line % 4), 2'b00};
      if (use_model) predicted = ref_model.host_read(addr);
      u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (refresh_word_wrong(lines[line], addr, data, resp)
          || (use_model && (predicted.resp !== resp
                            || (resp === 1'b0 && predicted.data !== data)))) begin
        wrong++;
        if (wrong <= 4) begin
          note($sformatf("%s @%h: resp %b data %h, expected %h", tag, addr, resp, data,
                         lines[line][32*(line%4)+:32]));
        end
      end
    end
    check_eq(wrong, 0, {tag, ": lines that differ"});
  endtask

  // Host reads of a sector until refresh_traffic_stop, each word against the
  // snapshot. The mapping moves under these reads, so the model's own
  // buffers are not used.
  task automatic refresh_traffic(input int bank, input int lsect, input line_t lines[LINES],
                                 input int unsigned pattern_seed);
    logic [31:0] addr;
    logic [31:0] data;
    logic        resp;
    int          cycles;
    int          line;
    int unsigned state;
    state = pattern_seed | 1;
    refresh_traffic_reads = 0;
    refresh_traffic_wrong = 0;
    while (!refresh_traffic_stop) begin
      state = state * 32'd1664525 + 32'd1013904223;
      line  = int'(state >> 8) % LINES;
      if (line == refresh_traffic_skip_line) line = (line + 1) % LINES;
      addr  = {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(state >> 20), 2'b00};
      u_ahb.read(addr, 3'd2, data, resp, cycles);
      refresh_traffic_reads++;
      if (refresh_word_wrong(lines[line], addr, data, resp)) begin
        refresh_traffic_wrong++;
        if (refresh_traffic_wrong <= 4) begin
          note($sformatf("host read during the refresh @%h: resp %b data %h, expected %h", addr,
                         resp, data, lines[line][32*addr[3:2]+:32]));
        end
      end
      // A read every 14 cycles or so starves the verify code changes of the
      // engine for a long time, so the reads are spread out.
      wait_cycles(64 + int'(state[9:2]));
    end
  endtask

  // Runs a refresh to its end with host reads of the sector alongside
  task automatic refresh_run_with_reads(input int bank, input int lsect, input line_t lines[LINES],
                                        output logic [31:0] status, input string tag,
                                        input int unsigned pattern_seed = 1);
    refresh_traffic_stop = 1'b0;
    fork
      refresh_traffic(bank, lsect, lines, pattern_seed);
      begin
        refresh_wait(status, tag);
        refresh_traffic_stop = 1'b1;
      end
    join
    check(refresh_traffic_reads > 0, {tag, ": host reads ran during the refresh"});
    check_eq(refresh_traffic_wrong, 0, {tag, ": host reads during the refresh that differ"});
    if (verbose) note($sformatf("%s: %0d host reads during the refresh", tag,
                                refresh_traffic_reads));
  endtask

  // The model learns of the commits from the cells, and of the refresh turn
  // and REFRESH_COUNT from the prediction.
  function automatic void refresh_model_commit(input int bank,
                                               input cbr_ref_pkg::refresh_predict_t expected);
    ref_model.boot_load(bank);
    ref_model.buffer_invalidate(bank);
    ref_model.refresh_commit(bank, expected);
    if (expected.status == cbr_ref_pkg::REFRESH_OK) refresh_ok_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Temperature trim
  // ---------------------------------------------------------------------------
  // The trim model follows the sensor from the pins and the registers from
  // the tasks below, so tests change trim registers only through them.
  cbr_ref_trim_pkg::cbr_ref_trim trim_model = new();

  // Host strobe check: every strobe of the given physical sector of a bank
  // must come at the effective nominal code in force, after it settled. An
  // old code is allowed for a window after a change of the model's nominal.
  int                            host_sector        [NUM_BANKS] = '{-1, -1};
  int                            host_strobes       [NUM_BANKS] = '{0, 0};
  int                            host_strobe_faults = 0;
  int                            nominal_before     [NUM_BANKS] = '{128, 128};
  longint                        nominal_event      [NUM_BANKS] = '{0, 0};
  int                            nominal_window     [NUM_BANKS] = '{0, 0};
  int                            band_changes       [NUM_BANKS] = '{0, 0};
  longint                        band_change_cycle  [NUM_BANKS] = '{0, 0};

  always @(sensor_code) begin
    u_flash.set_temperature(int'(sensor_code));
    if (ref_model != null) ref_model.set_temperature(int'(sensor_code));
  end

  always @(posedge rst_n) begin
    trim_model.power_on(longint'(cycle));
    if (ref_model != null) begin
      trim_model.boot_tables(ref_model);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        ref_model.apply_trim_sector(bank, trim_model.boot_sector[bank]);
      end
    end
    trim_sync(0);
  end

  always @(posedge clk) begin
    bit [NUM_BANKS-1:0] waiting;
    bit [NUM_BANKS-1:0] changed;
    bit [NUM_BANKS-1:0] held;
    if (rst_n === 1'b1 && bench_ready) begin
      held = trim_model.advance(longint'(cycle));

      // change released at the end of the dwell
      if (held != '0) begin
        trim_sync(cbr_ref_trim_pkg::LATENCY + 1);
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (held[bank]) begin
            band_changes[bank]++;
            band_change_cycle[bank] = longint'(cycle);
            if (verbose) note($sformatf("model band %0d of bank %0d", trim_model.band[bank], bank));
          end
        end
      end

      if (temp_valid === 1'b1) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) waiting[bank] = trim_model.boot_waiting[bank];
        changed = trim_model.sample(int'(temp_code), longint'(cycle));
        trim_sync(cbr_ref_trim_pkg::LATENCY + 1);
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (waiting[bank]) begin
            ref_model.boot_load(bank);
            trim_model.boot_waiting[bank] = 1'b0;
          end
          if (changed[bank]) begin
            band_changes[bank]++;
            band_change_cycle[bank] = longint'(cycle);
            if (verbose) note($sformatf("model band %0d of bank %0d", trim_model.band[bank], bank));
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    bit ok;
    int code;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (rst_n === 1'b1 && host_sector[bank] >= 0 && fm_rd_strobe[bank] === 1'b1
          && int'(fm_addr[bank][MADDR_W-1-:PSECT_W]) == host_sector[bank]) begin
        host_strobes[bank]++;
        code = int'(fm_ref_code[bank]);
        ok = !u_flash.settling[bank] && (code == ref_model.nominal_code(bank)
            || (longint'(cycle) - nominal_event[bank] <= longint'(nominal_window[bank])
                && code == nominal_before[bank]));
        if (!ok) begin
          host_strobe_faults++;
          note($sformatf("host strobe bank %0d at code %0d, nominal in force %0d%s", bank, code,
                         ref_model.nominal_code(bank), u_flash.settling[bank] ? ", settling" : ""));
        end
      end
    end
  end

  // Hands the model's effective codes to the reference model and notes a
  // nominal change for the strobe check.
  function automatic void trim_sync(input int window);
    cbr_ref_trim_pkg::codes_t codes;
    int                       previous;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      previous = ref_model == null ? 128 : ref_model.nominal_code(bank);
      codes  = trim_model.effective(bank);
      if (ref_model != null) begin
        ref_model.set_trimmed_codes(bank, trim_model.applied(bank), codes.nominal, codes.pv,
                                    codes.ev, codes.blank);
      end
      if (codes.nominal != previous) begin
        nominal_before[bank] = previous;
        nominal_event[bank]  = longint'(cycle);
        nominal_window[bank] = window;
      end
    end
  endfunction

  function automatic void temperature_model(input real prog_coefficient,
                                            input real erased_coefficient,
                                            input real reference_code = 100.0);
    u_flash.set_temperature_model(prog_coefficient, erased_coefficient, reference_code);
    ref_model.set_temperature_model(prog_coefficient, erased_coefficient, reference_code, 128.0);
  endfunction

  // Sensor stimulus
  task automatic sensor_set(input int code);
    sensor_code = 8'(code);
  endtask

  task automatic sensor_start(input int period);
    to_low_phase();
    sensor_period = period;
    sensor_count  = 0;
    sensor_on     = 1'b1;
  endtask

  task automatic sensor_stop();
    to_low_phase();
    sensor_on = 1'b0;
  endtask

  // One sample of the given code at the next rising edge
  task automatic sensor_sample(input int code);
    bit          was_on;
    int unsigned was_period;
    to_low_phase();
    was_on        = sensor_on;
    was_period    = sensor_period;
    sensor_code   = 8'(code);
    sensor_period = 1;
    sensor_on     = 1'b1;
    @(posedge clk);
    @(negedge clk);
    sensor_on     = was_on;
    sensor_period = was_period;
    sensor_count  = 0;
  endtask

  // Register access of the trim
  task automatic trim_write(input logic [11:0] addr, input logic [31:0] data,
                            input bit expect_refused, input string tag);
    logic slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    check_eq(slverr, expect_refused, {tag, expect_refused ? " refused" : " accepted"});
  endtask

  task automatic trim_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    u_apb.read(addr, data, slverr);
    check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  task automatic test_mode_on();
    trim_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, 1'b0, "test mode");
  endtask

  task automatic test_mode_off();
    trim_write(cbr_regs_pkg::TEST_CTRL_OFFSET, 32'd0, 1'b0, "test mode off");
  endtask

  task automatic trim_write_entry(input int bank, input int index,
                                  input cbr_ref_trim_pkg::entry_t entry,
                                  input bit expect_refused = 1'b0);
    cbr_ref_trim_pkg::table_t table_value;
    logic [31:0]              word;
    logic                     slverr;
    table_value[index] = entry;
    word = {3'd0, 5'(entry.ev), 3'd0, 5'(entry.pv), 3'd0, 5'(entry.read), 8'(entry.bound)};
    u_apb.write(cbr_ref_trim_pkg::TRIM_TABLE_OFFSET + cbr_ref_trim_pkg::TRIM_TABLE_STRIDE * 12'(bank)
                + 12'(4 * index), word, 4'hF, slverr);
    check_eq(slverr, expect_refused, $sformatf("TRIM_TABLE bank %0d band %0d write %s", bank,
                                               index, expect_refused ? "refused" : "accepted"));
    if (!slverr && !expect_refused) begin
      trim_model.write_entry(bank, index, entry);
      trim_sync(0);
    end
  endtask

  task automatic trim_write_table(input int bank, input cbr_ref_trim_pkg::table_t table_value);
    for (int index = 0; index < cbr_ref_trim_pkg::BAND_COUNT; index++) begin
      trim_write_entry(bank, index, table_value[index]);
    end
  endtask

  task automatic trim_set_enable(input bit value);
    trim_write(cbr_ref_trim_pkg::TRIM_CTRL_OFFSET, 32'(value), 1'b0, "TRIM_CTRL");
    trim_model.write_enable(value);
    trim_sync(0);
  endtask

  task automatic trim_set_nominal(input int value);
    trim_write(cbr_regs_pkg::CFG_NOMINAL_REF_OFFSET, 32'(value), 1'b0, "NOMINAL_REF");
    ref_model.nominal_ref = value;
    trim_model.write_codes(value, trim_model.pv_offset, trim_model.ev_offset);
    trim_sync(0);
  endtask

  task automatic trim_set_offsets(input int pv_value, input int ev_value);
    trim_write(cbr_regs_pkg::CFG_PV_OFFSET_OFFSET, 32'(pv_value), 1'b0, "PV_OFFSET");
    trim_write(cbr_regs_pkg::CFG_EV_OFFSET_OFFSET, 32'(ev_value), 1'b0, "EV_OFFSET");
    ref_model.pv_offset = pv_value;
    ref_model.ev_offset = ev_value;
    trim_model.write_codes(trim_model.nominal_ref, pv_value, ev_value);
    trim_sync(0);
  endtask

  // Hysteresis, dwell and stale limit; a refused write leaves the model as it is
  task automatic trim_set_timing(input int hyst_value, input int dwell_value,
                                 input int stale_value);
    bit dwell_refused;
    bit stale_refused;
    dwell_refused = dwell_value < 256;
    stale_refused = stale_value < 256;
    trim_write(cbr_ref_trim_pkg::TRIM_HYST_OFFSET, 32'(hyst_value), 1'b0, "TRIM_HYST");
    trim_write(cbr_ref_trim_pkg::TRIM_DWELL_OFFSET, 32'(dwell_value), dwell_refused, "TRIM_DWELL");
    trim_write(cbr_ref_trim_pkg::TRIM_STALE_OFFSET, 32'(stale_value), stale_refused, "TRIM_STALE");
    trim_model.hyst = hyst_value;
    if (!dwell_refused) trim_model.dwell = dwell_value;
    if (!stale_refused) trim_model.stale_limit = stale_value;
  endtask

  // Register views against the model
  task automatic trim_check_status(input string tag);
    logic [31:0] value;
    logic [31:0] mask;
    trim_read(cbr_ref_trim_pkg::TRIM_STATUS_OFFSET, value, tag);
    mask = trim_model.status_mask();
    check_eq(value & mask, trim_model.status_word() & mask, {tag, " TRIM_STATUS"});
  endtask

  task automatic trim_check_sample(input string tag);
    logic [31:0] value;
    trim_read(cbr_ref_trim_pkg::TRIM_SAMPLE_OFFSET, value, tag);
    check_eq(value & 32'hFF, 32'(trim_model.last_code), {tag, " TRIM_SAMPLE"});
  endtask

  task automatic trim_check_eff(input string tag);
    logic [31:0] value;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      trim_read(cbr_ref_trim_pkg::TRIM_EFF_OFFSET + cbr_ref_trim_pkg::TRIM_EFF_STRIDE * 12'(bank),
                value, tag);
      check_eq(value, trim_model.eff_word(bank), $sformatf("%s TRIM_EFF bank %0d", tag, bank));
    end
  endtask

  task automatic trim_check_table(input int bank, input string tag);
    logic [31:0] value;
    for (int index = 0; index < cbr_ref_trim_pkg::BAND_COUNT; index++) begin
      trim_read(cbr_ref_trim_pkg::TRIM_TABLE_OFFSET + cbr_ref_trim_pkg::TRIM_TABLE_STRIDE * 12'(bank)
                + 12'(4 * index), value, tag);
      check_eq(value, trim_model.table_word(bank, index), $sformatf(
               "%s TRIM_TABLE bank %0d band %0d", tag, bank, index));
    end
  endtask

  task automatic trim_check_flags(input string tag);
    logic [31:0] value;
    trim_read(cbr_ref_trim_pkg::TRIM_FLAGS_OFFSET, value, tag);
    check_eq(value & 32'h3, trim_model.flags_word(), {tag, " TRIM_FLAGS"});
    trim_read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, tag);
    check_eq(value[cbr_ref_trim_pkg::IRQ_TRIM_STALE_LSB], trim_model.irq_stale, {
             tag, " IRQ_RAW.TRIM_STALE"});
    check_eq(value[cbr_ref_trim_pkg::IRQ_TRIM_CLAMP_LSB], trim_model.irq_clamp, {
             tag, " IRQ_RAW.TRIM_CLAMP"});
  endtask

  // Clears both trim interrupt bits and the clamp flags of the given banks
  task automatic trim_clear_flags(input bit [NUM_BANKS-1:0] banks);
    trim_write(cbr_ref_trim_pkg::TRIM_FLAGS_OFFSET, 32'(banks), 1'b0, "TRIM_FLAGS clear");
    trim_model.clear_flags(banks);
    trim_write(cbr_regs_pkg::IRQ_RAW_OFFSET, (32'd1 << cbr_ref_trim_pkg::IRQ_TRIM_STALE_LSB)
               | (32'd1 << cbr_ref_trim_pkg::IRQ_TRIM_CLAMP_LSB), 1'b0, "IRQ_RAW clear");
    trim_model.irq_stale = 1'b0;
    trim_model.irq_clamp = 1'b0;
  endtask

  // Waits until the bank shows its effective nominal settled and quiet
  task automatic wait_trim_idle(input int bank, input int timeout = 200_000);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 8 && waited < timeout) begin
      @(posedge clk);
      waited++;
      if (fm_ref_code[bank] === 8'(ref_model.nominal_code(bank)) && fm_settle_done[bank] === 1'b1
          && fm_hv_req[bank] === 1'b0 && fm_rd_strobe[bank] === 1'b0
          && !u_flash.access_open[bank]) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    check(quiet >= 8, $sformatf("bank %0d idle at code %0d within %0d cycles", bank,
                                ref_model.nominal_code(bank), timeout));
    to_low_phase();
  endtask

  // Information block backdoor. A bad copy holds the inverted word.
  function automatic void preload_trim_area(input int bank, input int psect, input int seq_number,
                                            input cbr_ref_trim_pkg::table_t table_value,
                                            input bit [2:0] bad_copies = 3'b000);
    logic [255:0] word;
    word = trim_model.make_word(seq_number, table_value);
    for (int copy = 0; copy < 3; copy++) begin
      u_flash.preload_line(bank, psect, cbr_ref_trim_pkg::AREA_LINE + 2 * copy,
                           ref_model.encode(bad_copies[copy] ? ~word[255:128] : word[255:128]));
      u_flash.preload_line(bank, psect, cbr_ref_trim_pkg::AREA_LINE + 2 * copy + 1,
                           ref_model.encode(bad_copies[copy] ? ~word[127:0] : word[127:0]));
    end
  endfunction

  function automatic void preload_log_record(input int bank, input int psect, input int slot,
                                             input int sequence_number,
                                             input logic [9:0] entries[SPARES],
                                             input bit bch = 1'b0);
    logic [CODE_W-1:0] codeword;
    codeword = ref_model.record_codeword(sequence_number, entries, bch ? MODE_BCH : MODE_SECDED);
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      u_flash.preload_line(bank, psect, LOG_SLOTS * copy + slot, codeword);
    end
  endfunction

  // Slots first to first + count - 1 with sequence numbers from sequence_number
  function automatic void preload_log(input int bank, input int psect, input int first, input int count,
                                      input int sequence_number, input logic [9:0] entries[SPARES]);
    for (int slot = first; slot < first + count; slot++) begin
      preload_log_record(bank, psect, slot, sequence_number + slot - first, entries);
    end
  endfunction

  // Power-on at a sensor code: the sensor starts after the reset release, so
  // its first sample comes after the trim areas are read.
  task automatic trim_power_on(input int code, input int period = 1000);
    int waited;
    sensor_stop();
    sensor_set(code);
    reset_dut();
    sensor_start(period);
    wait_bank_ready();
    waited = 0;
    while (!trim_model.seen && waited < period + 8) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(cbr_ref_trim_pkg::LATENCY + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Record store commands and checks
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] rec_register(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::REC_STRIDE;
  endfunction

  task automatic rec_write_start(input int bank, input logic [9:0] entries[SPARES],
                                 input bit expect_refused = 1'b0);
    for (int spare = 0; spare < SPARES; spare++) begin
      trim_write(rec_register(cbr_regs_pkg::REC_TABLE_OFFSET, bank) + 12'(4 * spare),
                 32'(entries[spare]), 1'b0, "REC_TABLE");
    end
    trim_write(rec_register(cbr_regs_pkg::REC_CTRL_OFFSET, bank),
               cbr_regs_pkg::REC_CTRL_START_MASK, expect_refused, "REC_CTRL.START");
  endtask

  task automatic rec_store_start(input int bank, input bit expect_refused = 1'b0);
    trim_write(rec_register(cbr_regs_pkg::REC_CTRL_OFFSET, bank),
               cbr_ref_trim_pkg::REC_CTRL_STORE_MASK, expect_refused, "REC_CTRL.STORE");
  endtask

  task automatic rec_wait_done(input int bank, output logic [31:0] status,
                               input int timeout = 2_000_000);
    int waited;
    waited = 0;
    do begin
      trim_read(rec_register(cbr_regs_pkg::REC_STATUS_OFFSET, bank), status, "REC_STATUS");
      if (status[cbr_regs_pkg::REC_STATUS_DONE_LSB] !== 1'b1) wait_cycles(64);
      waited += 66;
    end while (status[cbr_regs_pkg::REC_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    check(status[cbr_regs_pkg::REC_STATUS_DONE_LSB] === 1'b1, $sformatf(
          "record write of bank %0d ended within %0d cycles", bank, timeout));
  endtask

  // REC_STATE with its active sector, and the spare table in REC_SPARE and
  // the CAM, against what the test expects
  task automatic check_log_state(input int bank, input int psect, input int seq_number,
                                 input int next_slot, input bit rewrite,
                                 input logic [9:0] entries[SPARES], input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    expected = cbr_regs_pkg::REC_STATE_READY_MASK
             | (rewrite ? cbr_regs_pkg::REC_STATE_BOOT_REWRITE_MASK : 32'd0)
             | (32'(psect - cbr_ref_trim_pkg::INFO_SECTOR_0) << cbr_ref_trim_pkg::REC_STATE_ACTIVE_LSB)
             | (32'(next_slot) << cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB) | 32'(seq_number & 12'hFFF);
    trim_read(rec_register(cbr_regs_pkg::REC_STATE_OFFSET, bank), value, tag);
    check_eq(value, expected, $sformatf("%s REC_STATE bank %0d", tag, bank));
    for (int spare = 0; spare < SPARES; spare++) begin
      trim_read(rec_register(cbr_regs_pkg::REC_SPARE_OFFSET, bank) + 12'(4 * spare), value, tag);
      check_eq(value, 32'(entries[spare]), $sformatf("%s REC_SPARE bank %0d spare %0d", tag, bank,
                                                     spare));
      trim_read(cbr_regs_pkg::CAM_ENTRY_OFFSET + 12'(4 * (8 * bank + spare)), value, tag);
      expected = entries[spare][9:8] == 2'd1 ? (cbr_regs_pkg::CAM_ENTRY_VALID_MASK
                                               | 32'(entries[spare][7:0])) : 32'd0;
      check_eq(value, expected, $sformatf("%s CAM bank %0d spare %0d", tag, bank, spare));
    end
  endtask

  // Host reads of word 0 of lines first to first + count - 1 of a logical
  // sector against the reference model. Returns the lines the model reads
  // with a corrected or an uncorrectable error.
  task automatic host_sweep(input int bank, input int lsect, input int first, input int count,
                            output int corrected, output int uncorrectable, input string tag);
    cbr_ref_pkg::decode_t line;
    logic [31:0]          addr;
    int                   cycles;
    corrected     = 0;
    uncorrectable = 0;
    for (int index = first; index < first + count; index++) begin
      addr = {10'd0, 1'(bank), 8'(lsect), 9'(index), 4'd0};
      line = ref_model.host_line(addr);
      if (line.single) corrected++;
      if (line.double_error) uncorrectable++;
      host_read_check(addr, tag, 1'b0, 3'd2, cycles);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Refresh under resets, errors and meetings
  // ---------------------------------------------------------------------------
  // Macro activity by physical sector, sampled at the falling edge. A copy 2
  // write counts once however many pulses it takes.
  int     rf_erase_rises [NUM_BANKS][PSECT_LAST+1];
  int     rf_prog_starts [NUM_BANKS][PSECT_LAST+1];
  int     rf_strobes     [NUM_BANKS][PSECT_LAST+1];
  int     rf_since_prog  [NUM_BANKS][PSECT_LAST+1];
  int     rf_info_pulses [NUM_BANKS];
  int     rf_info_line   [NUM_BANKS];
  int     rf_info_psect  [NUM_BANKS];
  int     rf_copy2_writes[NUM_BANKS];
  int     rf_copy2_line  [NUM_BANKS] = '{-1, -1};
  int     rf_hv_erase    [NUM_BANKS];
  bit     rf_prog_on     [NUM_BANKS];
  bit     rf_erase_on    [NUM_BANKS];
  bit     rf_hv_on       [NUM_BANKS];

  always @(negedge clk) begin
    maddr_t address;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      address = maddr_t'(fm_addr[bank]);
      if (!$isunknown(address) && int'(address.psect) <= PSECT_LAST) begin
        if (fm_prog_en[bank] === 1'b1 && !rf_prog_on[bank]) begin
          rf_prog_starts[bank][address.psect]++;
          rf_since_prog[bank][address.psect] = 0;
          if (int'(address.psect) >= PSECT_INFO_BASE) begin
            rf_info_pulses[bank]++;
            rf_info_line[bank]  = int'(address.line);
            rf_info_psect[bank] = int'(address.psect);
            if (int'(address.line) >= 2 * LOG_SLOTS && int'(address.line) < 3 * LOG_SLOTS
                && int'(address) != rf_copy2_line[bank]) begin
              rf_copy2_writes[bank]++;
              rf_copy2_line[bank] = int'(address);
            end
          end
        end
        if (fm_erase_en[bank] === 1'b1 && !rf_erase_on[bank]) rf_erase_rises[bank][address.psect]++;
        if (fm_rd_strobe[bank] === 1'b1) begin
          rf_strobes[bank][address.psect]++;
          rf_since_prog[bank][address.psect]++;
        end
      end
      if (fm_hv_req[bank] === 1'b1 && fm_hv_mode[bank] === 1'b1 && !rf_hv_on[bank]) begin
        rf_hv_erase[bank]++;
      end
      rf_prog_on[bank]  = fm_prog_en[bank] === 1'b1;
      rf_erase_on[bank] = fm_erase_en[bank] === 1'b1;
      rf_hv_on[bank]    = fm_hv_req[bank] === 1'b1;
    end
  end

  function automatic int rf_spare_erases(input int bank);
    int total;
    total = 0;
    for (int spare = 0; spare < SPARES; spare++) total += rf_erase_rises[bank][spare_psect(spare)];
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Record log faults
  // ---------------------------------------------------------------------------
  // One cell of a line flipped as if programmed or erased
  function automatic void rec_flip_cell(input int bank, input int psect, input int line,
                                        input int index);
    logic [CODE_W-1:0] codeword;
    codeword        = u_flash.read_ideal(bank, psect, line, int'(NOMINAL_REF_RESET));
    codeword[index] = ~codeword[index];
    u_flash.preload_line(bank, psect, line, codeword);
  endfunction

  // Waits for a program pulse of a bank on an information-sector line from
  // first to last, then holds for into cycles so that the caller can cut
  // it. Copy c of slot k is line 64c + k, trim copy c lines 192 + 2c and
  // 193 + 2c.
  task automatic rec_wait_info_pulse(input int bank, input int first, input int last,
                                     input int timeout, output bit reached, input int into = 20);
    int pulses;
    int waited;
    pulses  = rf_info_pulses[bank];
    waited  = 0;
    reached = 1'b0;
    while (!reached && waited < timeout) begin
      wait_cycles(1);
      waited++;
      reached = rf_info_pulses[bank] > pulses && rf_info_line[bank] >= first
             && rf_info_line[bank] <= last;
    end
    if (reached) wait_cycles(into);
    check(reached, $sformatf("program pulse on information lines %0d to %0d within %0d cycles",
                             first, last, timeout));
  endtask

  // REC_STATE as the model's last boot_load gives it: active sector, next
  // slot and sequence number after any rewrite, and the record error of a
  // refused compaction
  task automatic rec_check_boot_state(input int bank, input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    int          psect;
    int          next_slot;
    int          seq_number;
    bit          rewrite;
    rewrite    = ref_model.boot_rewrite[bank];
    psect      = ref_model.active_sector[bank];
    next_slot  = ref_model.highest_nonblank[bank] + 1 + (rewrite ? 1 : 0);
    seq_number = rewrite ? ref_model.boot_rewrite_seq[bank] : ref_model.boot_seq[bank];
    if (ref_model.boot_compact_refused[bank]) begin
      next_slot  = LOG_SLOTS;
      seq_number = ref_model.boot_seq[bank];
    end else if (ref_model.boot_compact[bank]) begin
      psect     = psect == int'(PSECT_INFO_BASE) ? int'(PSECT_INFO_BASE) + 1 : int'(PSECT_INFO_BASE);
      next_slot = 1;
    end
    expected = cbr_regs_pkg::REC_STATE_READY_MASK
             | (rewrite ? cbr_regs_pkg::REC_STATE_BOOT_REWRITE_MASK : 32'd0)
             | (ref_model.boot_compact_refused[bank] ? cbr_regs_pkg::REC_STATE_REC_ERROR_MASK : 32'd0)
             | (32'(psect - int'(PSECT_INFO_BASE)) << cbr_ref_trim_pkg::REC_STATE_ACTIVE_LSB)
             | (32'(next_slot) << cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB)
             | 32'(seq_number & 12'hFFF);
    trim_read(rec_register(cbr_regs_pkg::REC_STATE_OFFSET, bank), value, tag);
    check_eq(value, expected, $sformatf("%s REC_STATE bank %0d", tag, bank));
  endtask

  // Boots with read noise, each checked against the models' noise-free view
  // of the cells, and the trim table and mapping the same on every boot.
  // A third trim copy within six sigma of the blank-check code may read
  // either way on the first boot, which then settles it, so that boot may
  // show the model's other outcome and no later boot may find such a copy.
  task automatic rec_boots_with_noise(input int bank, input int boots, input real sigma,
                                      input int code, input string tag);
    logic [31:0] first_table[cbr_ref_trim_pkg::BAND_COUNT];
    logic [ 9:0] first_map  [SPARES];
    logic [31:0] value;
    bit          other;
    u_flash.set_noise(sigma);
    trim_model.noise_margin = 6.0 * sigma;
    for (int boot = 0; boot < boots; boot++) begin
      trim_power_on(code);
      if (boot == 0 && trim_model.alt_valid[bank]) begin
        other = 1'b1;
        for (int index = 0; index < cbr_ref_trim_pkg::BAND_COUNT; index++) begin
          trim_read(cbr_ref_trim_pkg::TRIM_TABLE_OFFSET + cbr_ref_trim_pkg::TRIM_TABLE_STRIDE
                    * 12'(bank) + 12'(4 * index), value, tag);
          if (value != trim_model.alt_table_word(bank, index)) other = 1'b0;
        end
        if (other) begin
          trim_model.take_alternative(bank);
          trim_sync(0);
          ref_model.apply_trim_sector(bank, trim_model.boot_sector[bank]);
        end
        note($sformatf("%s boot 0: third trim copy within read noise, %s outcome taken", tag,
                       other ? "other" : "noise-free"));
      end else if (boot > 0) begin
        check(!trim_model.alt_valid[bank], $sformatf(
              "%s boot %0d: no third trim copy within read noise after the first boot", tag, boot));
      end
      trim_check_table(bank, $sformatf("%s boot %0d", tag, boot));
      rec_check_boot_state(bank, $sformatf("%s boot %0d", tag, boot));
      refresh_check_table(bank, ref_model.spare_table[bank], $sformatf("%s boot %0d", tag, boot));
      for (int index = 0; index < cbr_ref_trim_pkg::BAND_COUNT; index++) begin
        trim_read(cbr_ref_trim_pkg::TRIM_TABLE_OFFSET + cbr_ref_trim_pkg::TRIM_TABLE_STRIDE
                  * 12'(bank) + 12'(4 * index), value, tag);
        if (boot == 0) first_table[index] = value;
        else check_eq(value, first_table[index], $sformatf(
                      "%s boot %0d band %0d as on the first boot", tag, boot, index));
      end
      if (boot == 0) first_map = ref_model.spare_table[bank];
      else check(rf_same_table(ref_model.spare_table[bank], first_map), $sformatf(
                 "%s boot %0d mapping as on the first boot", tag, boot));
    end
    u_flash.set_noise(0.0);
    trim_model.noise_margin = 0.0;
  endtask

  // Both logs by the rules of the boot load, through the reference model.
  // Read after a boot has ended, the cells hold any rewrite it made, so this
  // is the state the design must show.
  function automatic void rf_read_log(input int bank, output int active, output int seq,
                                      output int next_slot, output logic [9:0] table_out[SPARES]);
    ref_model.boot_load(bank);
    ref_model.buffer_invalidate(bank);
    active    = ref_model.active_sector[bank];
    seq       = ref_model.boot_seq[bank];
    next_slot = ref_model.highest_nonblank[bank] + 1;
    table_out = ref_model.spare_table[bank];
  endfunction

  function automatic bit rf_same_table(input logic [9:0] seen[SPARES],
                                       input logic [9:0] expected[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) begin
      if (seen[spare][9:8] != expected[spare][9:8]) return 1'b0;
      if (expected[spare][9:8] == 2'd1 || expected[spare][9:8] == 2'd3) begin
        if (seen[spare][7:0] != expected[spare][7:0]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic string rf_table_text(input logic [9:0] entries[SPARES]);
    string text;
    text = "";
    for (int spare = 0; spare < SPARES; spare++) begin
      text = {text, $sformatf(" %0d:%0d/%0d", spare, entries[spare][9:8], entries[spare][7:0])};
    end
    return text;
  endfunction

  // Physical sector of a logical sector under a spare table
  function automatic int rf_psect_of(input logic [9:0] entries[SPARES], input int lsect);
    for (int spare = 0; spare < SPARES; spare++) begin
      if ((entries[spare][9:8] == 2'd1 || entries[spare][9:8] == 2'd3)
          && int'(entries[spare][7:0]) == lsect) begin
        return spare_psect(spare);
      end
    end
    return lsect;
  endfunction

  // REC_SPARE and the CAM against a table; only mapped and home spares carry a sector
  task automatic rf_check_table(input int bank, input logic [9:0] entries[SPARES],
                                input string tag);
    logic [31:0] value;
    bit          mapped;
    for (int spare = 0; spare < SPARES; spare++) begin
      mapped = entries[spare][9:8] == 2'd1 || entries[spare][9:8] == 2'd3;
      trim_read(rec_register(cbr_regs_pkg::REC_SPARE_OFFSET, bank) + 12'(4 * spare), value, tag);
      check_eq(value[9:8], entries[spare][9:8], $sformatf("%s REC_SPARE bank %0d spare %0d state",
                                                          tag, bank, spare));
      if (mapped) begin
        check_eq(value[7:0], entries[spare][7:0], $sformatf(
                 "%s REC_SPARE bank %0d spare %0d sector", tag, bank, spare));
      end
      trim_read(cbr_regs_pkg::CAM_ENTRY_OFFSET + 12'(4 * (SPARES * bank + spare)), value, tag);
      check_eq(value[cbr_regs_pkg::CAM_ENTRY_VALID_LSB], mapped, $sformatf(
               "%s CAM bank %0d spare %0d valid", tag, bank, spare));
      if (mapped) begin
        check_eq(value[7:0], entries[spare][7:0], $sformatf("%s CAM bank %0d spare %0d sector",
                                                            tag, bank, spare));
      end
    end
  endtask

  // REC_STATE against the log in the cells
  task automatic rf_check_state(input int bank, input int active, input int seq,
                                input int next_slot, input string tag);
    logic [31:0] value;
    trim_read(rec_register(cbr_regs_pkg::REC_STATE_OFFSET, bank), value, tag);
    check_eq(value[cbr_regs_pkg::REC_STATE_ACTIVE_LSB], active != PSECT_INFO_BASE,
             $sformatf("%s REC_STATE bank %0d ACTIVE", tag, bank));
    check_eq((value & cbr_regs_pkg::REC_STATE_NEXT_SLOT_MASK) >> cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB,
             32'(next_slot), $sformatf("%s REC_STATE bank %0d NEXT_SLOT", tag, bank));
    check_eq(value & cbr_regs_pkg::REC_STATE_SEQ_MASK, 32'(seq & 12'hFFF), $sformatf(
             "%s REC_STATE bank %0d SEQ", tag, bank));
    check_eq(value[cbr_regs_pkg::REC_STATE_READY_LSB], 1'b1, $sformatf("%s bank %0d ready", tag,
                                                                      bank));
  endtask

  // Corrected data of every line of a physical sector, from the cells
  function automatic void rf_snapshot(input int bank, input int psect, output line_t lines[LINES]);
    cbr_ref_pkg::decode_t result;
    for (int line = 0; line < LINES; line++) begin
      result = ref_model.decode(ref_model.read_cells(bank, psect, line,
                                                     ref_model.nominal_code(bank)));
      lines[line] = result.data;
    end
  endfunction

  // One host read of every line, the word rotating with the line. Every word
  // must be whole and equal the expected data.
  task automatic rf_check_sector(input int bank, input int lsect, input line_t expected[LINES],
                                 input string tag);
    logic [31:0] addr;
    logic [31:0] data;
    logic        resp;
    int          cycles;
    int          wrong;
    wrong = 0;
    for (int line = 0; line < LINES; line++) begin
      addr = {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(line % 4), 2'b00};
      u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (resp !== 1'b0 || data !== expected[line][32*(line%4)+:32]) begin
        wrong++;
        if (wrong <= 4) begin
          note($sformatf("%s @%h: resp %b data %h, expected %h", tag, addr, resp, data,
                         expected[line][32*(line%4)+:32]));
        end
      end
    end
    check_eq(wrong, 0, {tag, ": lines that differ"});
  endtask

  // Refresh commands and results
  function automatic int rf_field(input logic [31:0] value, input logic [31:0] mask,
                                  input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic int rf_status(input logic [31:0] value);
    return rf_field(value, cbr_regs_pkg::REFRESH_STATUS_STATUS_MASK,
                    cbr_regs_pkg::REFRESH_STATUS_STATUS_LSB);
  endfunction

  function automatic logic [31:0] rf_refresh_word(input int bank, input int lsect);
    return cbr_regs_pkg::REPAIR_CTRL_START_MASK | (32'(bank) << cbr_regs_pkg::REPAIR_CTRL_BANK_LSB)
         | (32'(lsect) << cbr_regs_pkg::REPAIR_CTRL_SECT_LSB)
         | (32'(cbr_regs_pkg::REPAIR_CTRL_MODE_REFRESH) << cbr_regs_pkg::REPAIR_CTRL_MODE_LSB);
  endfunction

  task automatic rf_start_refresh(input int bank, input int lsect, input bit expect_refused,
                                  input string tag);
    trim_write(cbr_regs_pkg::REPAIR_CTRL_OFFSET, rf_refresh_word(bank, lsect), expect_refused,
               {tag, " refresh start"});
  endtask

  task automatic rf_wait_refresh(input int timeout, output logic [31:0] value,
                                 input string tag);
    longint unsigned start;
    start = cycle;
    do begin
      trim_read(cbr_regs_pkg::REFRESH_STATUS_OFFSET, value, tag);
      if (!value[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB]) wait_cycles(64);
    end while (!value[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB] && cycle - start < longint'(timeout));
    check(value[cbr_regs_pkg::REFRESH_STATUS_DONE_LSB] && !value[cbr_regs_pkg::REFRESH_STATUS_BUSY_LSB],
          $sformatf("%s: refresh ended within %0d cycles", tag, timeout));
  endtask

  // Plan of one manual refresh from the reference model's prediction, for
  // a table and refresh turn that the test keeps. last is the spare the
  // previous refresh took (7 after reset), failing the spares whose erase or
  // copy fails. middle is the table of the first record.
  localparam int RF_MAIN = 0;
  localparam int RF_HOME = 1;
  localparam int RF_MAPPED = 2;

  function automatic void rf_plan(input logic [9:0] entries[SPARES], input int lsect,
                                  input int last, input bit [SPARES-1:0] failing, output int status,
                                  output int place, output int source, output int spare,
                                  output int retired, output int records, output int last_after,
                                  output logic [9:0] middle[SPARES],
                                  output logic [9:0] final_entries[SPARES]);
    cbr_ref_pkg::refresh_faults_t  faults;
    cbr_ref_pkg::refresh_predict_t result;
    logic                    [9:0] saved_table[SPARES];
    int                            saved_last;
    int                            holder;
    saved_table = ref_model.spare_table[0];
    saved_last  = ref_model.refresh_last_spare[0];
    ref_model.spare_table[0]        = entries;
    ref_model.refresh_last_spare[0] = last;
    faults                          = ref_model.no_faults();
    faults.failing_spares           = failing;
    result                          = ref_model.refresh_predict(0, lsect, 1'b0, faults);
    ref_model.spare_table[0]        = saved_table;
    ref_model.refresh_last_spare[0] = saved_last;
    holder        = ref_model.spare_holding(entries, lsect);
    place         = holder < 0 ? RF_MAIN : (entries[holder][9:8] == 2'd3 ? RF_HOME : RF_MAPPED);
    status        = int'(result.status);
    source        = result.source;
    spare         = result.spare;
    retired       = result.retired;
    records       = result.records;
    last_after    = result.last_spare;
    middle        = result.records > 0 ? result.record_table[0] : entries;
    final_entries = result.final_table;
  endfunction

  // REFRESH_STATUS, REFRESH_LAST and REFRESH_COUNT after a refresh
  task automatic rf_check_result(input logic [31:0] result, input int status, input int spare,
                                 input int retired, input int source, input int bank,
                                 input int lsect, input bit queued, input int count,
                                 input string tag);
    logic [31:0] value;
    check_eq(rf_status(result), status, {tag, " REFRESH_STATUS.STATUS"});
    check_eq(rf_field(result, cbr_regs_pkg::REFRESH_STATUS_RETIRED_MASK,
                      cbr_regs_pkg::REFRESH_STATUS_RETIRED_LSB), retired, {
             tag, " REFRESH_STATUS.RETIRED"});
    if (status == cbr_regs_pkg::REFRESH_STATUS_STATUS_OK) begin
      check_eq(rf_field(result, cbr_regs_pkg::REFRESH_STATUS_SPARE_MASK,
                        cbr_regs_pkg::REFRESH_STATUS_SPARE_LSB), spare, {
               tag, " REFRESH_STATUS.SPARE"});
    end
    trim_read(cbr_regs_pkg::REFRESH_LAST_OFFSET, value, tag);
    check_eq(value[cbr_regs_pkg::REFRESH_LAST_AUTO_LSB], queued, {tag, " REFRESH_LAST.AUTO"});
    check_eq(value[cbr_regs_pkg::REFRESH_LAST_BANK_LSB], bank != 0, {tag, " REFRESH_LAST.BANK"});
    check_eq(rf_field(value, cbr_regs_pkg::REFRESH_LAST_SOURCE_MASK,
                      cbr_regs_pkg::REFRESH_LAST_SOURCE_LSB), source, {tag, " REFRESH_LAST.SOURCE"});
    check_eq(value & cbr_regs_pkg::REFRESH_LAST_SECT_MASK, 32'(lsect), {tag, " REFRESH_LAST.SECT"});
    if (count >= 0) begin
      trim_read(cbr_regs_pkg::REFRESH_COUNT_OFFSET, value, tag);
      check_eq(value, 32'(count), {tag, " REFRESH_COUNT"});
    end
  endtask

  // Counter read through DISTURB_SEL and DISTURB_COUNT
  task automatic rf_read_counter(input int bank, input int psect, output logic [31:0] value,
                                 input string tag);
    logic [31:0] select;
    int          waited;
    trim_write(cbr_regs_pkg::DISTURB_SEL_OFFSET, (32'(bank) << cbr_regs_pkg::DISTURB_SEL_BANK_LSB)
               | 32'(psect), 1'b0, {tag, " DISTURB_SEL"});
    waited = 0;
    do begin
      trim_read(cbr_regs_pkg::DISTURB_SEL_OFFSET, select, tag);
      waited += 2;
    end while (!select[cbr_regs_pkg::DISTURB_SEL_VALID_LSB] && waited < 40);
    check(select[cbr_regs_pkg::DISTURB_SEL_VALID_LSB], {tag, " DISTURB_SEL.VALID within 16 cycles"});
    trim_read(cbr_regs_pkg::DISTURB_COUNT_OFFSET, value, tag);
  endtask

  // Entries of the refresh queue of a bank, head first
  task automatic rf_read_queue(input int bank, output int entries[$], input string tag);
    logic [31:0] value;
    entries.delete();
    for (int index = 0; index < 4; index++) begin
      trim_read(cbr_regs_pkg::DISTURB_QUEUE_ENTRY_OFFSET + 12'(4 * (4 * bank + index)), value, tag);
      if (value[cbr_regs_pkg::DISTURB_QUEUE_ENTRY_VALID_LSB]) begin
        entries.push_back(int'(value & cbr_regs_pkg::DISTURB_QUEUE_ENTRY_SECT_MASK));
      end
    end
  endtask

  // Backdoor log: a committed record in each slot from first to last
  function automatic void rf_preload_log(input int bank, input int psect, input int first,
                                         input int last, input int sequence_number,
                                         input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    for (int slot = first; slot <= last; slot++) begin
      codeword = ref_model.encode(ref_model.make_record(sequence_number + slot - first, entries));
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        u_flash.preload_line(bank, psect, LOG_SLOTS * copy + slot, codeword);
      end
    end
  endfunction

  // Host reads of word 0 of lines first to first + count - 1, each compared
  // with the cells of the physical sector that holds the logical sector
  task automatic rf_read_lines(input int bank, input int lsect, input int psect, input int first,
                               input int count, input string tag);
    cbr_ref_pkg::decode_t line;
    logic          [31:0] addr;
    logic          [31:0] data;
    logic                 resp;
    int                   cycles;
    int                   wrong;
    wrong = 0;
    for (int index = first; index < first + count; index++) begin
      addr = {10'd0, 1'(bank), 8'(lsect), 9'(index % LINES), 4'd0};
      line = ref_model.decode(ref_model.read_cells(bank, psect, index % LINES,
                                                   ref_model.nominal_code(bank)));
      u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (resp !== line.double_error || (!line.double_error && data !== line.data[31:0])) begin
        wrong++;
        if (wrong <= 4) begin
          note($sformatf("%s @%h: resp %b data %h, expected resp %b data %h", tag, addr, resp,
                         data, line.double_error, line.data[31:0]));
        end
      end
    end
    check_eq(wrong, 0, {tag, ": reads that differ"});
  endtask

  // Register scan of a logical sector with single votes
  task automatic rf_start_scan(input int bank, input int lsect, input bit expect_refused,
                               input string tag);
    trim_write(cbr_regs_pkg::BIST_CTRL_OFFSET, cbr_regs_pkg::BIST_CTRL_START_MASK
               | (32'(bank) << cbr_regs_pkg::BIST_CTRL_BANK_LSB) | 32'(lsect), expect_refused,
               {tag, " scan start"});
  endtask

  task automatic rf_wait_scan(input int timeout, output logic [31:0] value, input string tag);
    longint unsigned start;
    start = cycle;
    do begin
      trim_read(cbr_regs_pkg::BIST_STATUS_OFFSET, value, tag);
      if (!value[cbr_regs_pkg::BIST_STATUS_DONE_LSB]) wait_cycles(64);
    end while (!value[cbr_regs_pkg::BIST_STATUS_DONE_LSB] && cycle - start < longint'(timeout));
    check(value[cbr_regs_pkg::BIST_STATUS_DONE_LSB] === 1'b1, $sformatf(
          "%s: scan ended within %0d cycles", tag, timeout));
  endtask

  // ---------------------------------------------------------------------------
  // Read-disturb counters and refresh queue
  // ---------------------------------------------------------------------------
  // The model counts every strobe of the macro pins and finds erase ends from
  // the verify reads, whose cells it reads noise-free, so tests that use it
  // keep the macro noise at 0. Tests report refresh ends and the sectors that
  // a committed record released through the tasks below.
  cbr_ref_disturb_pkg::cbr_ref_disturb disturb_model = new();

  bit                                  disturb_watch;
  int                                  disturb_watch_bank;
  int                                  disturb_watch_sect;
  logic [31:0]                         disturb_window[$];
  longint unsigned                     disturb_valid_cycles;
  int                                  disturb_resets;

  always @(negedge rst_n) disturb_resets++;

  always @(negedge clk) begin
    maddr_t address;
    int     code;
    bit     all_ones;
    if (rst_n !== 1'b1) begin
      disturb_model.reset();
    end else if (bench_ready) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        address = maddr_t'(fm_addr[bank]);
        if (u_flash.pulse_start[bank] === 1'b1) begin
          disturb_model.pulse(bank, fm_erase_en[bank] === 1'b1, int'(address.psect));
        end
        if (fm_rd_strobe[bank] === 1'b1 && !$isunknown(address)) begin
          code = int'(fm_ref_code[bank]);
          disturb_model.read(bank, int'(address.psect));
          if (code < ref_model.nominal_code(bank)) begin
            all_ones = u_flash.read_ideal(bank, int'(address.psect), int'(address.line), code)
                       === {CODE_W{1'b1}};
            if (disturb_model.verify_read(bank, int'(address.psect), int'(address.line), all_ones)
                && verbose) begin
              note($sformatf("erase of bank %0d sector %0d ended OK", bank, address.psect));
            end
          end
        end
      end
    end
    if (disturb_watch) begin
      disturb_window.push_back(disturb_model.count_word(disturb_watch_bank, disturb_watch_sect));
    end
  end

  function automatic logic [31:0] disturb_sel_word(input int bank, input int psect);
    return (32'(bank) << cbr_regs_pkg::DISTURB_SEL_BANK_LSB)
         | (32'(psect) & cbr_regs_pkg::DISTURB_SEL_SECT_MASK);
  endfunction

  function automatic logic [11:0] disturb_entry_addr(input int bank, input int index);
    return cbr_regs_pkg::DISTURB_QUEUE_ENTRY_OFFSET
         + 12'(cbr_regs_pkg::DISTURB_QUEUE_ENTRY_STEP * (4 * bank + index));
  endfunction

  // The count and the pending flag of the result must each be a value that
  // the model held at some cycle of the window.
  function automatic void disturb_check_window(input logic [31:0] word, input string tag);
    bit          count_found;
    bit          pending_found;
    logic [31:0] values[$];
    count_found   = 1'b0;
    pending_found = 1'b0;
    foreach (disturb_window[index]) begin
      if (disturb_window[index][30:0] === word[30:0]) count_found = 1'b1;
      if (disturb_window[index][31] === word[31]) pending_found = 1'b1;
      if (values.size() == 0 || values[$] !== disturb_window[index]) begin
        values.push_back(disturb_window[index]);
      end
    end
    if (!count_found || !pending_found) begin
      errors++;
      $display("[%0t] ERROR %s: DISTURB_COUNT %0h (pending %0b count %0d) outside the model's window %p",
               $time, tag, word, word[31], word[30:0], values);
    end else if (verbose) begin
      note($sformatf("ok: %s DISTURB_COUNT %0h", tag, word));
    end
  endfunction

  // Counter read over APB. The write of DISTURB_SEL takes effect at its setup
  // edge, and a read samples the state before its own setup edge, so VALID
  // must be seen by a read whose setup edge is 17 edges after that of the
  // write. One idle cycle after the write puts the polls on odd offsets, so
  // one of them lands exactly on 17.
  task automatic disturb_read_count(input int bank, input int psect, output logic [31:0] word,
                                    input string tag, input bit idle_first = 1'b1);
    logic            [31:0] sel;
    logic                   write_error;
    logic                   sel_error;
    logic                   count_error;
    longint unsigned        write_edge;
    longint unsigned        offset;
    longint unsigned        late;
    int                     resets;
    bit                     valid;
    to_low_phase();
    resets = disturb_resets;
    disturb_window.delete();
    disturb_watch_bank = bank;
    disturb_watch_sect = psect;
    disturb_window.push_back(disturb_model.count_word(bank, psect));
    disturb_watch = 1'b1;
    write_edge    = cycle + 1;
    u_apb.write(cbr_regs_pkg::DISTURB_SEL_OFFSET, disturb_sel_word(bank, psect), 4'hF, write_error);
    if (idle_first) @(negedge clk);
    valid = 1'b0;
    late  = 0;
    do begin
      offset = cycle + 1 - write_edge;
      u_apb.read(cbr_regs_pkg::DISTURB_SEL_OFFSET, sel, sel_error);
      valid = sel[cbr_regs_pkg::DISTURB_SEL_VALID_LSB] === 1'b1;
      if (!valid && offset >= cbr_ref_disturb_pkg::VALID_BOUND + 1 && late == 0) late = offset;
    end while (!valid && offset < 4 * cbr_ref_disturb_pkg::VALID_BOUND && resets == disturb_resets);
    disturb_watch = 1'b0;
    disturb_valid_cycles = offset;
    u_apb.read(cbr_regs_pkg::DISTURB_COUNT_OFFSET, word, count_error);

    // A read that a system reset cut proves nothing
    if (resets != disturb_resets) return;
    check_eq(write_error, 1'b0, {tag, " DISTURB_SEL write accepted"});
    check_eq(sel_error, 1'b0, {tag, " DISTURB_SEL read accepted"});
    check_eq(count_error, 1'b0, {tag, " DISTURB_COUNT read accepted"});
    if (late != 0) begin
      errors++;
      $display("[%0t] ERROR %s: DISTURB_SEL.VALID still clear %0d cycles after the write", $time,
               tag, late - 1);
    end
    check(valid, {tag, " DISTURB_SEL.VALID rose"});
    check_eq(sel & ~cbr_regs_pkg::DISTURB_SEL_VALID_MASK, disturb_sel_word(bank, psect), {
             tag, " DISTURB_SEL fields"});
    if (valid) disturb_check_window(word, tag);
  endtask

  task automatic disturb_check_count(input int bank, input int psect, input string tag);
    logic [31:0] word;
    disturb_read_count(bank, psect, word, $sformatf("%s bank %0d sector %0d", tag, bank, psect));
  endtask

  // Every counter of a range, for a quiet bank the model's exact values
  task automatic disturb_check_range(input int bank, input int first, input int last,
                                     input string tag);
    for (int psect = first; psect <= last; psect++) disturb_check_count(bank, psect, tag);
  endtask

  // Counter read through the register bridge. The bridge round trip is far
  // longer than the VALID bound, so the first capture of DISTURB_SEL must
  // show VALID.
  task automatic disturb_read_count_jtag(input int bank, input int psect, output logic [31:0] word,
                                         input string tag);
    bridge_status_e        status;
    logic           [31:0] sel;
    to_low_phase();
    disturb_window.delete();
    disturb_watch_bank = bank;
    disturb_watch_sect = psect;
    disturb_window.push_back(disturb_model.count_word(bank, psect));
    disturb_watch = 1'b1;
    u_jtag.reg_write(cbr_regs_pkg::DISTURB_SEL_OFFSET, disturb_sel_word(bank, psect), status);
    check_eq(status, BRIDGE_DONE, {tag, " bridge DISTURB_SEL write"});
    u_jtag.reg_read(cbr_regs_pkg::DISTURB_SEL_OFFSET, sel, status);
    check_eq(status, BRIDGE_DONE, {tag, " bridge DISTURB_SEL read"});
    check_eq(sel, cbr_regs_pkg::DISTURB_SEL_VALID_MASK | disturb_sel_word(bank, psect), {
             tag, " bridge DISTURB_SEL"});
    u_jtag.reg_read(cbr_regs_pkg::DISTURB_COUNT_OFFSET, word, status);
    check_eq(status, BRIDGE_DONE, {tag, " bridge DISTURB_COUNT read"});
    disturb_watch = 1'b0;
    disturb_check_window(word, {tag, " bridge"});
  endtask

  // DISTURB_QUEUE and the eight entries against the model
  task automatic disturb_check_queue(input string tag);
    logic [31:0] value;
    logic        slverr;
    u_apb.read(cbr_regs_pkg::DISTURB_QUEUE_OFFSET, value, slverr);
    check_eq(slverr, 1'b0, {tag, " DISTURB_QUEUE read accepted"});
    check_eq(value, disturb_model.queue_word(), {tag, " DISTURB_QUEUE"});
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < cbr_ref_disturb_pkg::QUEUE_DEPTH; index++) begin
        u_apb.read(disturb_entry_addr(bank, index), value, slverr);
        check_eq(slverr, 1'b0, {tag, " DISTURB_QUEUE_ENTRY read accepted"});
        check_eq(value, disturb_model.entry_word(bank, index), $sformatf(
                 "%s DISTURB_QUEUE_ENTRY bank %0d entry %0d (model %s)", tag, bank, index,
                 disturb_model.describe(bank)));
      end
    end
  endtask

  task automatic disturb_set_threshold(input int unsigned value);
    logic slverr;
    u_apb.write(cbr_regs_pkg::DISTURB_THRESHOLD_OFFSET, 32'(value), 4'hF, slverr);
    check_eq(slverr, 1'b0, "DISTURB_THRESHOLD write accepted");
    disturb_model.set_threshold(value);
  endtask

  task automatic disturb_set_auto(input bit value);
    logic slverr;
    u_apb.write(cbr_regs_pkg::DISTURB_CTRL_OFFSET, 32'(value), 4'hF, slverr);
    check_eq(slverr, 1'b0, "DISTURB_CTRL write accepted");
    disturb_model.auto_refresh = value;
  endtask

  // Events that only the test sees. A take of a queue head needs no report
  // of its own, because the refresh that follows erases or releases the
  // sector before it ends.
  function automatic void disturb_refresh_end(input int bank, input int psect);
    disturb_model.clear(bank, psect);
  endfunction

  function automatic void disturb_release(input int bank, input int psect);
    disturb_model.release_sector(bank, psect);
  endfunction

  // Short macro timing for the counter tests: RD_WAIT 1 with an access time
  // that fits inside it
  task automatic disturb_fast_reads();
    logic slverr;
    u_flash.set_access_time(1ns);
    u_apb.write(cbr_regs_pkg::CFG_RD_WAIT_OFFSET, 32'd1, 4'hF, slverr);
    check_eq(slverr, 1'b0, "RD_WAIT write accepted");
    ref_model.rd_wait = 1;
  endtask

  // User erase of a logical sector
  task automatic disturb_erase_start(input int bank, input int lsect, input string tag);
    logic slverr;
    u_apb.write(cbr_regs_pkg::PE_ADDR_OFFSET + 12'(bank) * cbr_regs_pkg::PE_STRIDE,
                32'(lsect) << cbr_regs_pkg::PE_ADDR_SECT_LSB, 4'hF, slverr);
    check_eq(slverr, 1'b0, {tag, " PE_ADDR"});
    u_apb.write(cbr_regs_pkg::PE_CTRL_OFFSET + 12'(bank) * cbr_regs_pkg::PE_STRIDE,
                cbr_regs_pkg::PE_CTRL_START_MASK | cbr_regs_pkg::PE_CTRL_OP_MASK, 4'hF, slverr);
    check_eq(slverr, 1'b0, {tag, " erase start"});
  endtask

  // Returns PE_STATUS once DONE is set
  task automatic disturb_pe_wait(input int bank, output logic [31:0] status, input string tag,
                                 input int timeout = 400_000);
    logic slverr;
    int   waited;
    waited = 0;
    do begin
      u_apb.read(cbr_regs_pkg::PE_STATUS_OFFSET + 12'(bank) * cbr_regs_pkg::PE_STRIDE, status,
                 slverr);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) wait_cycles(32);
      waited += 34;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " erase ended"});
  endtask

  task automatic disturb_erase(input int bank, input int lsect, output logic [31:0] status,
                               input string tag);
    disturb_erase_start(bank, lsect, tag);
    disturb_pe_wait(bank, status, tag);
  endtask

  // Manual repair command
  task automatic disturb_repair_start(input int bank, input int lsect, input int mode,
                                      input string tag, input bit expect_refused = 1'b0,
                                      output logic slverr);
    u_apb.write(cbr_regs_pkg::REPAIR_CTRL_OFFSET, cbr_regs_pkg::REPAIR_CTRL_START_MASK
                | (32'(bank) << cbr_regs_pkg::REPAIR_CTRL_BANK_LSB)
                | (32'(lsect) << cbr_regs_pkg::REPAIR_CTRL_SECT_LSB)
                | (32'(mode) << cbr_regs_pkg::REPAIR_CTRL_MODE_LSB), 4'hF, slverr);
    check_eq(slverr, expect_refused, {tag, expect_refused ? " start refused" : " start"});
  endtask

  // Returns REPAIR_STATUS once DONE is set
  task automatic disturb_repair_wait(output logic [31:0] status, input string tag,
                                     input int timeout = 2_000_000);
    logic slverr;
    int   waited;
    waited = 0;
    do begin
      u_apb.read(cbr_regs_pkg::REPAIR_STATUS_OFFSET, status, slverr);
      if (status[cbr_regs_pkg::REPAIR_STATUS_DONE_LSB] !== 1'b1) wait_cycles(64);
      waited += 66;
    end while (status[cbr_regs_pkg::REPAIR_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    check(status[cbr_regs_pkg::REPAIR_STATUS_DONE_LSB] === 1'b1, {tag, " repair ended"});
  endtask

  // A refused start leaves DONE of the previous command, so it is not
  // waited for and its status reads REFUSED
  task automatic disturb_repair(input int bank, input int lsect, input int mode,
                                output logic [31:0] status, input string tag);
    logic slverr;
    disturb_repair_start(bank, lsect, mode, tag, 1'b0, slverr);
    if (slverr === 1'b0) begin
      disturb_repair_wait(status, tag);
    end else begin
      status = 32'(cbr_regs_pkg::REPAIR_STATUS_STATUS_REFUSED) << cbr_regs_pkg::REPAIR_STATUS_STATUS_LSB;
    end
  endtask

  // Host reads of word 0 of lines first to first + count - 1 against the
  // reference model, latency not checked
  task automatic disturb_host_lines(input int bank, input int lsect, input int first,
                                    input int count, input string tag);
    int cycles;
    for (int line = first; line < first + count; line++) begin
      host_read_check({10'd0, 1'(bank), 8'(lsect), 9'(line), 4'd0}, tag, 1'b0, 3'd2, cycles);
    end
  endtask

  // ---------------------------------------------------------------------------
  // BCH mode
  // ---------------------------------------------------------------------------
  // REC_MODE is not yet in the generated register package, so its place and
  // fields are set here from the register table of the BCH mode.
  localparam logic [11:0] BCH_REC_MODE_OFFSET = 12'h368;
  localparam int unsigned BCH_REC_MODE_USE_LSB = 8;
  localparam int unsigned BCH_REC_MODE_STORE_LSB = 0;

  function automatic logic [11:0] bch_rec_mode_addr(input int bank);
    return BCH_REC_MODE_OFFSET + 12'(bank) * cbr_regs_pkg::REC_STRIDE;
  endfunction

  function automatic logic [31:0] bch_rec_mode_word(input bit use_bch, input bit store_bch);
    return (32'(use_bch) << BCH_REC_MODE_USE_LSB) | (32'(store_bch) << BCH_REC_MODE_STORE_LSB);
  endfunction

  task automatic bch_check_mode_reg(input int bank, input bit use_bch, input bit store_bch,
                                    input string tag);
    logic [31:0] data;
    logic        slverr;
    u_apb.read(bch_rec_mode_addr(bank), data, slverr);
    check_eq(slverr, 1'b0, $sformatf("%s REC_MODE bank %0d read accepted", tag, bank));
    check_eq(data, bch_rec_mode_word(use_bch, store_bch), $sformatf(
             "%s REC_MODE bank %0d", tag, bank));
  endtask

  // Stops the test at once when a bank does not run the mode it needs, so
  // that no later check passes against the other code
  task automatic bch_require_mode(input int bank, input bit bch, input string tag);
    logic [31:0] data;
    logic        slverr;
    u_apb.read(bch_rec_mode_addr(bank), data, slverr);
    if (ref_model.bch_mode[bank] !== bch || slverr !== 1'b0
        || data[BCH_REC_MODE_USE_LSB] !== bch) begin
      check(1'b0, $sformatf(
            "%s: bank %0d must run %s, model reads %s from the cells, REC_MODE %h pslverr %b",
            tag, bank, bch ? "BCH" : "SECDED", ref_model.bch_mode[bank] ? "BCH" : "SECDED",
            data, slverr));
      finish();
    end
  endtask

  // Fast path: a record of the given type in slot 0 of sector 264, written
  // before reset as a committed record write leaves it
  function automatic void bch_preload_mode(input int bank, input bit bch,
                                           input logic [9:0] entries[SPARES]);
    preload_record(bank, 0, 1, entries, bch);
  endfunction

  // Real path: REC_MODE.STORE in test mode, a record write of the table in
  // use, then reset. The model takes the mode from the record in the cells.
  task automatic bch_set_mode(input int bank, input bit bch, input string tag,
                              input bit reset_after = 1'b1);
    logic [31:0] status;
    logic [ 9:0] entries[SPARES];
    test_mode_on();
    trim_write(bch_rec_mode_addr(bank), 32'(bch), 1'b0, {tag, " REC_MODE.STORE"});
    ref_model.mode_store[bank] = bch ? MODE_BCH : MODE_SECDED;
    bch_check_mode_reg(bank, ref_model.bch_mode[bank], ref_model.mode_store[bank], {
                       tag, " stored"});
    entries = ref_model.spare_table[bank];
    rec_write_start(bank, entries);
    rec_wait_done(bank, status);
    check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
             | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " record committed"});
    ref_model.buffer_invalidate(bank);
    test_mode_off();
    if (!reset_after) return;
    reset_dut();
    wait_bank_ready();
    check_eq(ref_model.bch_mode[bank], bch, $sformatf(
             "%s: type of the record committed in bank %0d", tag, bank));
    bch_check_mode_reg(bank, bch, bch, {tag, " after reset"});
  endtask

  // Pair backdoor: both lines of pair p (lines 2p and 2p + 1) as the pair
  // code of the reference encodes the 256 data bits
  function automatic void bch_preload_pair(input int bank, input int psect, input int pair,
                                           input cbr_bch_pkg::pair_data_t data);
    cbr_ref_bch_pkg::ref_pair_t code;
    code = cbr_ref_bch_pkg::ref_bch_encode(data);
    u_flash.preload_line(bank, psect, 2 * pair, code[0]);
    u_flash.preload_line(bank, psect, 2 * pair + 1, code[1]);
  endfunction

  function automatic cbr_bch_pkg::pair_data_t bch_random_data(inout int unsigned state);
    cbr_bch_pkg::pair_data_t data;
    for (int word = 0; word < 2 * DATA_W / 32; word++) begin
      state             = state * 32'd1664525 + 32'd1013904223;
      data[32*word+:32] = state ^ (state >> 13);
    end
    return data;
  endfunction

  // Every pair of a sector with seeded random data
  function automatic void bch_preload_sector_random(input int bank, input int psect,
                                                    input int unsigned pattern_seed);
    int unsigned state;
    state = pattern_seed ^ (32'(bank) << 20) ^ (32'(psect) << 8) ^ 32'h2545f491;
    for (int pair = 0; pair < LINES / 2; pair++) begin
      bch_preload_pair(bank, psect, pair, bch_random_data(state));
    end
  endfunction

  // Moves one cell across the nominal code, so it reads the other value.
  // The new thresholds lie 42 codes from the reset nominal, clear of a
  // nominal that a test moves by a few codes.
  function automatic void bch_flip_cell(input int bank, input int psect, input int line,
                                        input int bit_index);
    real threshold;
    threshold = u_flash.peek_threshold(bank, psect, line, bit_index);
    u_flash.force_threshold(bank, psect, line, bit_index,
                            threshold < real'(ref_model.nominal_code(bank)) ? 170.0 : 86.0);
  endfunction

  // Errors in count distinct cells of a pair. lines[0] allows line 2p and
  // lines[1] line 2p + 1; kinds[0] allows data cells and kinds[1] check
  // cells. Returns the cells as "line.cell" for messages.
  function automatic string bch_inject(input int bank, input int psect, input int pair,
                                       input int count, input bit [1:0] lines,
                                       input bit [1:0] kinds);
    bit    taken[2][CODE_W];
    int    line;
    int    index;
    string text;
    text = "";
    for (int error = 0; error < count; error++) begin
      do begin
        line = lines == 2'b11 ? int'($urandom_range(1, 0)) : (lines[1] ? 1 : 0);
        if (kinds == 2'b11) index = int'($urandom_range(CODE_W - 1, 0));
        else if (kinds[1]) index = DATA_W + int'($urandom_range(CHECK_W - 1, 0));
        else index = int'($urandom_range(DATA_W - 1, 0));
      end while (taken[line][index]);
      taken[line][index] = 1'b1;
      bch_flip_cell(bank, psect, 2 * pair + line, index);
      text = {text, $sformatf(" %0d.%0d", line, index)};
    end
    return text;
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("[%0t] ERROR check failed: %s", $time, message);
    end else if (verbose) begin
      $display("[%0t] ok: %s", $time, message);
    end
  endfunction

  function automatic void check_eq(input logic [255:0] seen, input logic [255:0] expected,
                                   input string message);
    if (seen !== expected) begin
      errors++;
      $display("[%0t] ERROR %s: expected %0h seen %0h", $time, message, expected, seen);
    end else if (verbose) begin
      $display("[%0t] ok: %s = %0h", $time, message, seen);
    end
  endfunction

  function automatic void measure(input string name, input real value);
    $display("MEASURE %s %0g", name, value);
  endfunction

  function automatic void note(input string message);
    $display("[%0t] %s", $time, message);
  endfunction

  task automatic finish();
    int total;
    if (finished) return;
    finished = 1'b1;
    total = errors + u_flash.protocol_errors + u_ahb.protocol_errors + u_apb.protocol_errors
          + u_jtag.protocol_errors;
    if (total != errors) begin
      $display("[%0t] protocol errors: macro %0d, AHB %0d, APB %0d, JTAG %0d", $time,
               u_flash.protocol_errors, u_ahb.protocol_errors, u_apb.protocol_errors,
               u_jtag.protocol_errors);
    end
    $display("cycles=%0d macro reads=%0d/%0d", cycle, u_flash.reads[0], u_flash.reads[1]);
    if (total == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s errors=%0d", test_name, total);
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

  final begin
    if (!finished)
      $display("TEST FAILED %s errors=%0d (ended without finish)", test_name, errors + 1);
  end

endmodule
