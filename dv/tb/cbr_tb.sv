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
//   host_read_check, apb_check, check_ecc_log, preload_sector_random,
//   preload_record, check, check_eq, measure ("MEASURE <name> <value>"),
//   note, finish
//
// Plusargs: +test=<name> (default name), +seed=<n> (stimulus and model seed),
// +flash_seed=<n> (threshold seed, defaults to +seed), +max_cycles=<n> (cycle
// watchdog, default 5,000,000; an expiry fails the test), +verbose.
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
  // data-phase length with the model. Returns the measured length.
  task automatic host_read_check(input logic [31:0] addr, input string tag,
                                 input bit check_latency = 1'b1, input logic [2:0] size = 3'd2,
                                 output int cycles);
    cbr_ref_pkg::host_result_t        expected;
    logic                      [31:0] data;
    logic                             resp;
    expected = ref_model.host_read(addr);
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

  // Host ECC log registers against the model
  task automatic check_ecc_log(input string tag);
    int corr;
    int uncorr;
    corr   = ref_model.corr_count > 32'hFFFF ? 32'hFFFF : ref_model.corr_count;
    uncorr = ref_model.uncorr_count > 32'hFFFF ? 32'hFFFF : ref_model.uncorr_count;
    apb_check(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, 32'(corr), {tag, " ECC_CORR_COUNT"});
    apb_check(cbr_regs_pkg::ECC_UNCORR_COUNT_OFFSET, 32'(uncorr), {tag, " ECC_UNCORR_COUNT"});
    if (corr != 0) begin
      apb_check(cbr_regs_pkg::ECC_CORR_ADDR_OFFSET, 32'(ref_model.corr_addr), {tag, " ECC_CORR_ADDR"
                });
    end
    if (uncorr != 0) begin
      apb_check(cbr_regs_pkg::ECC_UNCORR_ADDR_OFFSET, 32'(ref_model.uncorr_addr), {
                tag, " ECC_UNCORR_ADDR"});
      apb_check(cbr_regs_pkg::ECC_UNCORR_SYND_OFFSET, 32'(ref_model.uncorr_syndrome), {
                tag, " ECC_UNCORR_SYND"});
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
                                         input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    codeword = ref_model.record_codeword(sequence_number, entries);
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      u_flash.preload_line(bank, PSECT_INFO_BASE, LOG_SLOTS * copy + slot, codeword);
    end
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
