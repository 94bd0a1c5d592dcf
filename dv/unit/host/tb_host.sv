// =============================================================================
// tb_host.sv : unit bench of the AHB read port and line buffers
// =============================================================================

module tb_host;
  import cbr_pkg::*;
  import tb_host_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned CLOCK_PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned TRANSFER_TIMEOUT = 2_000;
  localparam int unsigned RANDOM_TRANSFERS = 6_000;

  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_BUSY = 2'b01;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;

  localparam logic [2:0] HBURST_SINGLE = 3'b000;
  localparam logic [2:0] HBURST_INCR = 3'b001;
  localparam logic [2:0] HBURST_WRAP4 = 3'b010;
  localparam logic [2:0] HBURST_INCR4 = 3'b011;
  localparam logic [2:0] HBURST_INCR8 = 3'b101;

  // expected class of a transfer, checked when a directed step names one
  typedef enum int {
    CLASS_ANY,
    CLASS_HIT,
    CLASS_FAST,
    CLASS_HELD,
    CLASS_WRITE,
    CLASS_NONE
  } class_e;

  int unsigned        rd_wait;
  int unsigned        seed;
  int                 errors;

  // ---------------------------------------------------------------------------
  // Clock, reset and bus
  // ---------------------------------------------------------------------------
  logic               clk;
  logic               rst_n;

  logic               hsel;
  logic        [31:0] haddr;
  logic        [ 1:0] htrans;
  logic        [ 2:0] hsize;
  logic        [ 2:0] hburst;
  logic               hwrite;
  logic               hreadyout;
  logic               hresp;
  logic        [31:0] hrdata;
  logic               hexokay;
  logic               hready;
  class_e             expect_class;

  // single slave, so the bus HREADY is its own
  assign hready = hreadyout;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Stubs and DUT
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0]                          bank_ready;
  logic [NUM_BANKS-1:0]                          bank_busy;
  logic [NUM_BANKS-1:0]                          bank_slow;
  logic [NUM_BANKS-1:0]                          bank_settle_fail;
  logic [NUM_BANKS-1:0]                          invalidate;
  logic [NUM_BANKS-1:0][SPARES-1:0]              map_valid;
  logic [NUM_BANKS-1:0][SPARES-1:0][LSECT_W-1:0] map_lsect;

  cbr_cam_if lk_addr ();
  cbr_cam_if lk_held ();
  cbr_host_if host_0 ();
  cbr_host_if host_1 ();
  cbr_hostlog_if hostlog ();

  tb_host_cam u_cam (
      .lk_addr  (lk_addr),
      .lk_held  (lk_held),
      .map_valid(map_valid),
      .map_lsect(map_lsect)
  );

  tb_host_bank #(
      .BANK(0)
  ) u_bank_0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .host       (host_0),
      .rd_wait    (rd_wait),
      .ready      (bank_ready[0]),
      .busy       (bank_busy[0]),
      .slow       (bank_slow[0]),
      .settle_fail(bank_settle_fail[0]),
      .invalidate (invalidate[0])
  );

  tb_host_bank #(
      .BANK(1)
  ) u_bank_1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .host       (host_1),
      .rd_wait    (rd_wait),
      .ready      (bank_ready[1]),
      .busy       (bank_busy[1]),
      .slow       (bank_slow[1]),
      .settle_fail(bank_settle_fail[1]),
      .invalidate (invalidate[1])
  );

  cbr_ahb_port u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .hsel     (hsel),
      .haddr    (haddr),
      .htrans   (htrans),
      .hsize    (hsize),
      .hburst   (hburst),
      .hprot    (7'b0000011),
      .hwrite   (hwrite),
      .hwdata   (32'hdead_beef),
      .hmastlock(1'b0),
      .hnonsec  (1'b1),
      .hexcl    (1'b0),
      .hmaster  (4'd0),
      .hready   (hready),
      .hreadyout(hreadyout),
      .hresp    (hresp),
      .hrdata   (hrdata),
      .hexokay  (hexokay),
      .lk_addr  (lk_addr),
      .lk_held  (lk_held),
      .bank_0   (host_0),
      .bank_1   (host_1),
      .log      (hostlog)
  );

  // ---------------------------------------------------------------------------
  // Bank signals as arrays
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] fast_ok;
  logic [NUM_BANKS-1:0] fast_strobe;
  logic [NUM_BANKS-1:0] req_valid;
  logic [NUM_BANKS-1:0] req_ready;
  logic [NUM_BANKS-1:0] req_error;
  logic [NUM_BANKS-1:0] data_valid;

  assign fast_ok     = {host_1.fast_ok, host_0.fast_ok};
  assign fast_strobe = {host_1.fast_strobe, host_0.fast_strobe};
  assign req_valid   = {host_1.req_valid, host_0.req_valid};
  assign req_ready   = {host_1.req_ready, host_0.req_ready};
  assign req_error   = {host_1.req_error, host_0.req_error};
  assign data_valid  = {host_1.data_valid, host_0.data_valid};

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Line buffers are kept as recency lists of logical lines, most recent
  // first, so the model never depends on which entry the RTL picks.
  typedef struct {
    lline_t line;
    line_t  data;
  } entry_t;

  entry_t buffer[NUM_BANKS][$];

  function automatic logic [PSECT_W-1:0] model_psect(int unsigned bank, logic [LSECT_W-1:0] lsect);
    for (int spare = 0; spare < SPARES; spare++) begin
      if (map_valid[bank][spare] && map_lsect[bank][spare] == lsect) begin
        return PSECT_W'(PSECT_SPARE_BASE + spare);
      end
    end
    return PSECT_W'(lsect);
  endfunction

  function automatic int model_find(int unsigned bank, lline_t line);
    for (int index = 0; index < buffer[bank].size(); index++) begin
      if (buffer[bank][index].line == line) return index;
    end
    return -1;
  endfunction

  function automatic void model_fill(int unsigned bank, lline_t line, line_t data);
    entry_t entry;
    entry.line = line;
    entry.data = data;
    buffer[bank].push_front(entry);
    if (buffer[bank].size() > 2) void'(buffer[bank].pop_back());
  endfunction

  // transfer in its data phase
  typedef struct packed {
    bit                     active;
    class_e                 kind;
    int unsigned            bank;
    lline_t                 line;
    logic [1:0]             word;
    int                     start;
    bit                     issued;
    int                     issue_cycle;
    int                     ready_cycle;
    bit                     killed;
    bit                     settle_error;
    bit                     remapped;
    line_t                  data;
    err_e                   error;
    logic [SYND_W-1:0]      syndrome;
    logic [CORR_BITS_W-1:0] bits;
    logic [SYND_W-1:0]      s3;
  } phase_t;

  phase_t                 phase;
  int                     cycle;
  logic   [NUM_BANKS-1:0] expect_access;

  // statistics for the directed checks and the summary
  int                     count_transfers;
  int                     count_hit;
  int                     count_fast;
  int                     count_held;
  int                     count_write;
  int                     count_idle;
  int                     count_killed;
  int                     count_corr;
  int                     count_uncorr;
  int                     count_fast_remapped;
  int                     count_fast_plain;
  int                     count_redirect;
  int                     count_reset_first;
  int                     count_settle;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void issue_read(int unsigned bank);
    int unsigned key;
    logic [PSECT_W-1:0] psect;
    psect             = model_psect(bank, phase.line.sector);
    key               = line_key(bank, 32'(psect), 32'(phase.line.line));
    phase.issued      = 1'b1;
    phase.issue_cycle = cycle;
    phase.ready_cycle = cycle + int'(rd_wait) + 3;
    phase.killed      = invalidate[bank];
    phase.remapped    = psect >= PSECT_W'(PSECT_SPARE_BASE);
    phase.data        = content(bank, 32'(psect), 32'(phase.line.line));
    phase.error       = error_of(key);
    phase.syndrome    = syndrome_of(key);
    phase.bits        = bits_of(key);
    phase.s3          = s3_of(key);
  endfunction

  function automatic void model_reset();
    for (int bank = 0; bank < NUM_BANKS; bank++) buffer[bank].delete();
    phase.active  = 1'b0;
    expect_access = '0;
  endfunction

  // Every signal is sampled at the falling edge, half a cycle after the
  // bench and the RTL have moved, so the model sees one settled cycle.
  always @(negedge clk) begin
    logic   [NUM_BANKS-1:0] expect_strobe;
    logic                   expect_corr;
    logic                   expect_uncorr;
    logic                   expect_settle;
    haddr_t                 addr;

    cycle++;
    expect_strobe = '0;
    expect_corr   = 1'b0;
    expect_uncorr = 1'b0;
    expect_settle = 1'b0;

    if (!rst_n) begin
      model_reset();
    end else begin
      // invalidation clears the model before this cycle's lookup
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (invalidate[bank]) begin
          buffer[bank].delete();
          if (phase.active && phase.issued && phase.bank == bank) phase.killed = 1'b1;
        end
      end

      // held read: the bank takes it in the cycle it asserts req_ready
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic waiting;
        waiting = phase.active && phase.kind == CLASS_HELD && !phase.issued && phase.bank == bank;
        if (req_valid[bank] != waiting) begin
          fail($sformatf("bank %0d req_valid %0b, expected %0b", bank, req_valid[bank], waiting));
        end
        if (waiting && req_ready[bank]) begin
          issue_read(bank);
        end else if (waiting && req_error[bank]) begin
          phase.issued       = 1'b1;
          phase.settle_error = 1'b1;
          phase.ready_cycle  = cycle + 2;
        end
      end

      // fill at the data cycle unless killed or uncorrectable
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (data_valid[bank]) begin
          if (!(phase.active && phase.issued && phase.bank == bank)) begin
            fail($sformatf("bank %0d data_valid without a read", bank));
          end else if (phase.killed) begin
            count_killed++;
          end else if (phase.error != ERR_DOUBLE) begin
            model_fill(bank, phase.line, phase.data);
          end
        end
      end

      // data phase and response
      if (phase.active) begin
        bit known;
        bit error_response;
        known = phase.kind inside {CLASS_HIT, CLASS_WRITE, CLASS_NONE} || phase.issued;
        error_response = phase.kind == CLASS_WRITE || phase.settle_error
            || (phase.kind inside {CLASS_FAST, CLASS_HELD} && phase.error == ERR_DOUBLE);
        expect_settle = phase.settle_error && cycle == phase.ready_cycle - 1;
        if (expect_settle) count_settle++;
        if (cycle - phase.start > int'(TRANSFER_TIMEOUT)) begin
          fail("transfer timed out");
          phase.active = 1'b0;
        end else if (known && cycle == phase.ready_cycle) begin
          if (!hreadyout)
            fail($sformatf("HREADYOUT low at the end of a %s transfer", phase.kind.name()));
          if (hresp != error_response)
            fail($sformatf("HRESP %0b, expected %0b", hresp, error_response));
          if (!error_response && phase.kind inside {CLASS_HIT, CLASS_FAST, CLASS_HELD}) begin
            logic [31:0] expected;
            expected = phase.data[phase.word*32+:32];
            if (hrdata !== expected) begin
              fail($sformatf(
                   "HRDATA %08h, expected %08h (bank %0d sector %0d line %0d word %0d)",
                   hrdata,
                   expected,
                   phase.bank,
                   phase.line.sector,
                   phase.line.line,
                   phase.word
                   ));
            end
          end
          if (phase.kind inside {CLASS_FAST, CLASS_HELD}) begin
            expect_corr   = phase.error == ERR_SINGLE;
            expect_uncorr = phase.error == ERR_DOUBLE;
            if (expect_corr) count_corr++;
            if (expect_uncorr) count_uncorr++;
          end
          phase.active = 1'b0;
        end else begin
          logic expect_resp;
          expect_resp = error_response && known && cycle == phase.ready_cycle - 1;
          if (hreadyout)
            fail($sformatf("HREADYOUT high early in a %s transfer", phase.kind.name()));
          if (hresp != expect_resp)
            fail($sformatf("HRESP %0b in a wait cycle, expected %0b", hresp, expect_resp));
        end
      end else begin
        if (!hreadyout || hresp) fail("response without a transfer");
      end

      // event log
      if (hostlog.corr_event != expect_corr) fail("corr_event mismatch");
      if (hostlog.uncorr_event != expect_uncorr) fail("uncorr_event mismatch");
      if (expect_corr && hostlog.corr_addr != {phase.line, phase.word, 2'b00}) begin
        fail($sformatf("corr_addr %06h", hostlog.corr_addr));
      end
      if (expect_corr && hostlog.corr_bits != phase.bits) begin
        fail($sformatf("corr_bits %0d, expected %0d", hostlog.corr_bits, phase.bits));
      end
      if (expect_uncorr) begin
        if (hostlog.uncorr_addr != {phase.line, phase.word, 2'b00}) begin
          fail($sformatf("uncorr_addr %06h", hostlog.uncorr_addr));
        end
        if (hostlog.uncorr_syndrome != phase.syndrome) fail("uncorr_syndrome mismatch");
        if (hostlog.uncorr_s3 != phase.s3) fail("uncorr_s3 mismatch");
      end
      if (hostlog.settle_event != expect_settle) fail("settle_event mismatch");
      if (expect_settle && hostlog.settle_addr != {phase.line, phase.word, 2'b00}) begin
        fail($sformatf("settle_addr %06h", hostlog.settle_addr));
      end
      if (hostlog.access != expect_access) begin
        fail($sformatf("access %b, expected %b", hostlog.access, expect_access));
      end
      expect_access = '0;
      if (hexokay) fail("HEXOKAY high");

      // address phase
      if (hsel && hready && htrans[1]) begin
        int index;
        addr                     = haddr_t'(haddr[HADDR_W-1:0]);
        phase                    = '0;
        phase.active             = 1'b1;
        phase.bank               = 32'(addr.bank);
        phase.line               = '{bank: addr.bank, sector: addr.sector, line: addr.line};
        phase.word               = addr.word;
        phase.start              = cycle;
        expect_access[addr.bank] = 1'b1;
        count_transfers++;
        if (hwrite) begin
          phase.kind        = CLASS_WRITE;
          phase.ready_cycle = cycle + 2;
          count_write++;
        end else begin
          index = model_find(32'(addr.bank), phase.line);
          if (index >= 0) begin
            entry_t entry;
            entry             = buffer[addr.bank][index];
            phase.kind        = CLASS_HIT;
            phase.data        = entry.data;
            phase.ready_cycle = cycle + 1;
            buffer[addr.bank].delete(index);
            buffer[addr.bank].push_front(entry);
            count_hit++;
          end else if (fast_ok[addr.bank]) begin
            phase.kind = CLASS_FAST;
            expect_strobe[addr.bank] = 1'b1;
            issue_read(32'(addr.bank));
            count_fast++;
            if (phase.remapped) count_fast_remapped++;
            else count_fast_plain++;
          end else begin
            phase.kind = CLASS_HELD;
            count_held++;
          end
        end
        if (expect_class != CLASS_ANY && expect_class != phase.kind) begin
          fail($sformatf(
               "transfer to %06h was %s, the step expects %s",
               haddr[21:0],
               phase.kind.name(),
               expect_class.name()
               ));
        end
      end else if (hsel && hready) begin
        phase             = '0;
        phase.active      = 1'b1;
        phase.kind        = CLASS_NONE;
        phase.start       = cycle;
        phase.ready_cycle = cycle + 1;
        count_idle++;
      end

      if (fast_strobe != expect_strobe) begin
        fail($sformatf("fast_strobe %b, expected %b", fast_strobe, expect_strobe));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AHB master
  // ---------------------------------------------------------------------------
  logic hready_sampled;

  always @(negedge clk) hready_sampled = hready;

  // Present one address phase and return once it has been taken.
  task automatic bus(logic select, logic [1:0] trans, logic [31:0] address, logic write,
                     logic [2:0] burst, class_e expected);
    hsel         = select;
    htrans       = trans;
    haddr        = address;
    hwrite       = write;
    hburst       = burst;
    hsize        = 3'b010;
    expect_class = expected;
    forever begin
      @(posedge clk);
      if (hready_sampled) break;
    end
    #1;
  endtask

  task automatic idle(int unsigned cycles = 1);
    for (int i = 0; i < int'(cycles); i++) begin
      bus(1'b0, HTRANS_IDLE, $urandom, 1'b0, HBURST_SINGLE, CLASS_ANY);
    end
  endtask

  // stop presenting the next address phase without waiting for it
  task automatic release_bus();
    hsel         = 1'b0;
    htrans       = HTRANS_IDLE;
    expect_class = CLASS_ANY;
  endtask

  task automatic read(logic [31:0] address, class_e expected = CLASS_ANY);
    bus(1'b1, HTRANS_NONSEQ, address, 1'b0, HBURST_SINGLE, expected);
  endtask

  // drain the last data phase
  task automatic finish_transfers();
    idle(1);
    while (!hready_sampled || phase.active) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic logic [31:0] host_address(int unsigned bank, int unsigned sector,
                                               int unsigned line, int unsigned word);
    return 32'h0800_0000 | (bank << 21) | (sector << 13) | (line << 4) | (word << 2);
  endfunction

  // beats of a burst, with an optional BUSY before every later beat
  task automatic burst(logic [31:0] start, logic [2:0] kind, int unsigned beats, bit busy_beats,
                       class_e first_class = CLASS_ANY, class_e later_class = CLASS_ANY);
    logic [31:0] address;
    address = start;
    for (int beat = 0; beat < int'(beats); beat++) begin
      if (beat > 0 && busy_beats && ($urandom % 2 == 0)) begin
        bus(1'b1, HTRANS_BUSY, address, 1'b0, kind, CLASS_NONE);
      end
      bus(1'b1, beat == 0 ? HTRANS_NONSEQ : HTRANS_SEQ, address, 1'b0, kind,
          beat == 0 ? first_class : later_class);
      if (kind == HBURST_WRAP4) begin
        address = {address[31:4], address[3:0] + 4'd4};
      end else begin
        address = address + 4;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bank and CAM events
  // ---------------------------------------------------------------------------
  // All bench-side changes are made one time unit after the rising edge.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic pulse_invalidate(int unsigned bank);
    invalidate[bank] = 1'b1;
    fork
      begin
        step();
        invalidate[bank] = 1'b0;
      end
    join_none
  endtask

  // remap and swap in one cycle, as the CAM does, with the buffer invalidate
  task automatic remap(int unsigned bank, int unsigned spare, bit valid, int unsigned sector);
    map_valid[bank][spare] = valid;
    map_lsect[bank][spare] = LSECT_W'(sector);
    pulse_invalidate(bank);
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n            = 1'b0;
    hsel             = 1'b0;
    htrans           = HTRANS_IDLE;
    bank_ready       = '0;
    bank_busy        = '0;
    bank_slow        = '0;
    bank_settle_fail = '0;
    invalidate       = '0;
    map_valid        = '0;
    repeat (cycles) step();
  endtask

  // bank boot: ready a while after reset
  task automatic boot_banks(int unsigned delay);
    fork
      begin
        repeat (delay) step();
        bank_ready = '1;
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Directed steps
  // ---------------------------------------------------------------------------
  task automatic check_count(string name, int actual, int expected);
    if (actual != expected) fail($sformatf("%s: %0d, expected %0d", name, actual, expected));
  endtask

  task automatic test_first_cycle();
    int held;
    // reset ends with the transfer already on the bus
    apply_reset(4);
    map_valid[0][2] = 1'b1;
    map_lsect[0][2] = 8'd9;
    hsel            = 1'b1;
    htrans          = HTRANS_NONSEQ;
    haddr           = host_address(0, 9, 5, 1);
    hwrite          = 1'b0;
    hburst          = HBURST_SINGLE;
    hsize           = 3'b010;
    expect_class    = CLASS_HELD;
    held            = count_held;
    boot_banks(12);
    rst_n = 1'b1;
    forever begin
      @(posedge clk);
      if (hready_sampled) break;
    end
    #1;
    finish_transfers();
    check_count("held reads after reset", count_held - held, 1);
    count_reset_first++;
  endtask

  task automatic test_hit_and_miss();
    int fast;
    int hit;
    fast = count_fast;
    hit  = count_hit;
    read(host_address(0, 20, 3, 0), CLASS_FAST);
    read(host_address(0, 20, 3, 2), CLASS_HIT);
    read(host_address(0, 20, 3, 3), CLASS_HIT);
    idle(2);
    read(host_address(0, 20, 3, 1), CLASS_HIT);
    read(host_address(1, 20, 3, 1), CLASS_FAST);
    read(host_address(0, 20, 3, 0), CLASS_HIT);
    finish_transfers();
    check_count("fast misses", count_fast - fast, 2);
    check_count("hits", count_hit - hit, 4);
  endtask

  task automatic test_remapped_latency();
    int plain;
    int remapped;
    plain    = count_fast_plain;
    remapped = count_fast_remapped;
    remap(0, 5, 1'b1, 33);
    step();
    read(host_address(0, 33, 7, 2), CLASS_FAST);
    read(host_address(0, 34, 7, 2), CLASS_FAST);
    read(host_address(0, 33, 7, 1), CLASS_HIT);
    read(host_address(0, 34, 7, 3), CLASS_HIT);
    finish_transfers();
    check_count("remapped fast misses", count_fast_remapped - remapped, 1);
    check_count("plain fast misses", count_fast_plain - plain, 1);
  endtask

  task automatic test_lru();
    logic [31:0] line_a;
    logic [31:0] line_b;
    logic [31:0] line_c;
    line_a = host_address(1, 40, 1, 0);
    line_b = host_address(1, 40, 2, 0);
    line_c = host_address(1, 40, 3, 0);
    pulse_invalidate(1);
    step();
    read(line_a, CLASS_FAST);
    read(line_b, CLASS_FAST);
    read(line_a + 4, CLASS_HIT);
    read(line_c, CLASS_FAST);
    read(line_a + 8, CLASS_HIT);
    read(line_c + 12, CLASS_HIT);
    read(line_b, CLASS_FAST);
    read(line_a, CLASS_FAST);
    read(line_b + 4, CLASS_HIT);
    finish_transfers();
  endtask

  task automatic test_bursts();
    pulse_invalidate(0);
    step();
    burst(host_address(0, 50, 8, 0), HBURST_INCR4, 4, 1'b0, CLASS_FAST, CLASS_HIT);
    finish_transfers();
    burst(host_address(0, 50, 10, 0), HBURST_INCR8, 8, 1'b0, CLASS_FAST, CLASS_ANY);
    finish_transfers();
    burst(host_address(0, 50, 12, 2), HBURST_WRAP4, 4, 1'b0, CLASS_FAST, CLASS_HIT);
    finish_transfers();
    burst(host_address(0, 50, 13, 2), HBURST_INCR4, 4, 1'b1, CLASS_FAST, CLASS_ANY);
    finish_transfers();
    burst(host_address(1, 51, 14, 3), HBURST_WRAP4, 4, 1'b1, CLASS_FAST, CLASS_HIT);
    finish_transfers();
    burst(host_address(1, 51, 20, 1), HBURST_INCR, 9, 1'b1, CLASS_ANY, CLASS_ANY);
    finish_transfers();
  endtask

  task automatic test_writes_and_idle();
    int writes;
    writes = count_write;
    bus(1'b1, HTRANS_NONSEQ, host_address(0, 60, 0, 0), 1'b1, HBURST_SINGLE, CLASS_WRITE);
    read(host_address(0, 60, 0, 0), CLASS_FAST);
    bus(1'b1, HTRANS_NONSEQ, host_address(0, 60, 0, 1), 1'b1, HBURST_SINGLE, CLASS_WRITE);
    bus(1'b1, HTRANS_NONSEQ, host_address(0, 60, 0, 2), 1'b1, HBURST_SINGLE, CLASS_WRITE);
    read(host_address(0, 60, 0, 3), CLASS_HIT);
    bus(1'b1, HTRANS_IDLE, host_address(0, 60, 0, 0), 1'b0, HBURST_SINGLE, CLASS_NONE);
    bus(1'b1, HTRANS_BUSY, host_address(0, 60, 0, 0), 1'b0, HBURST_INCR, CLASS_NONE);
    bus(1'b1, HTRANS_IDLE, host_address(0, 60, 0, 0), 1'b1, HBURST_SINGLE, CLASS_NONE);
    burst(host_address(1, 61, 0, 0), HBURST_INCR4, 2, 1'b0, CLASS_FAST, CLASS_HIT);
    bus(1'b1, HTRANS_SEQ, host_address(1, 61, 0, 8), 1'b1, HBURST_INCR4, CLASS_WRITE);
    finish_transfers();
    check_count("writes", count_write - writes, 4);
  endtask

  task automatic test_errors();
    int corr;
    int uncorr;
    corr = count_corr;
    uncorr = count_uncorr;
    error_map[line_key(0, 70, 4)] = ERR_SINGLE;
    error_map[line_key(1, 71, 5)] = ERR_DOUBLE;
    error_map[line_key(0, 256+6, 6)] = ERR_DOUBLE;
    remap(0, 6, 1'b1, 72);
    step();
    read(host_address(0, 70, 4, 3), CLASS_FAST);
    read(host_address(0, 70, 4, 0), CLASS_HIT);
    read(host_address(1, 71, 5, 2), CLASS_FAST);
    read(host_address(1, 71, 5, 2), CLASS_FAST);
    read(host_address(0, 72, 6, 1), CLASS_FAST);
    read(host_address(0, 73, 6, 1), CLASS_FAST);
    read(host_address(0, 72, 6, 1), CLASS_FAST);
    finish_transfers();
    check_count("corrected events", count_corr - corr, 1);
    check_count("uncorrectable events", count_uncorr - uncorr, 4);
  endtask

  task automatic test_held_redirect();
    int redirected;
    bank_busy[1] = 1'b1;
    step();
    read(host_address(1, 80, 9, 2), CLASS_HELD);
    release_bus();
    repeat (5) step();
    // swap while the read waits: it must go to the spare
    remap(1, 4, 1'b1, 80);
    repeat (3) step();
    redirected   = (phase.active && phase.kind == CLASS_HELD && !phase.issued) ? 1 : 0;
    bank_busy[1] = 1'b0;
    finish_transfers();
    check_count("read still waiting at the swap", redirected, 1);
    count_redirect++;
    // the swap came before the strobe, so the line was filled
    read(host_address(1, 80, 9, 3), CLASS_HIT);
    finish_transfers();
  endtask

  task automatic test_slow_bank();
    bank_slow[0] = 1'b1;
    step();
    read(host_address(0, 90, 1, 0), CLASS_HELD);
    read(host_address(0, 90, 1, 1), CLASS_HIT);
    read(host_address(0, 91, 1, 1), CLASS_HELD);
    bank_slow[0] = 1'b0;
    read(host_address(0, 92, 1, 1), CLASS_FAST);
    finish_transfers();
  endtask

  // Held reads that end by settle time-out get the two-cycle ERROR, and the
  // next read is served once the bank settles again.
  task automatic test_settle_error();
    int settle;
    settle = count_settle;
    bank_busy[1] = 1'b1;
    bank_settle_fail[1] = 1'b1;
    step();
    read(host_address(1, 95, 2, 1), CLASS_HELD);
    read(host_address(1, 95, 2, 2), CLASS_HELD);
    read(host_address(0, 95, 2, 2), CLASS_FAST);
    finish_transfers();
    bank_busy[1] = 1'b0;
    bank_settle_fail[1] = 1'b0;
    step();
    read(host_address(1, 95, 2, 3), CLASS_FAST);
    read(host_address(1, 95, 2, 0), CLASS_HIT);
    finish_transfers();
    check_count("settle errors", count_settle - settle, 2);
  endtask

  task automatic test_fill_kill();
    int killed;
    killed = count_killed;
    read(host_address(0, 100, 2, 0), CLASS_FAST);
    release_bus();
    // the read is in flight; program its line and invalidate
    step();
    program_line(0, 100, 2);
    pulse_invalidate(0);
    finish_transfers();
    read(host_address(0, 100, 2, 1), CLASS_FAST);
    read(host_address(0, 100, 2, 2), CLASS_HIT);
    finish_transfers();
    // invalidate in the fill cycle itself
    read(host_address(1, 101, 3, 0), CLASS_FAST);
    release_bus();
    repeat (rd_wait + 1) step();
    pulse_invalidate(1);
    finish_transfers();
    read(host_address(1, 101, 3, 1), CLASS_FAST);
    finish_transfers();
    // invalidate in the address phase of a miss
    pulse_invalidate(0);
    read(host_address(0, 102, 3, 0), CLASS_FAST);
    read(host_address(0, 102, 3, 1), CLASS_FAST);
    finish_transfers();
    check_count("killed fills", count_killed - killed, 3);
  endtask

  task automatic test_hit_on_invalidate();
    read(host_address(1, 110, 0, 0), CLASS_FAST);
    finish_transfers();
    pulse_invalidate(1);
    read(host_address(1, 110, 0, 1), CLASS_FAST);
    finish_transfers();
  endtask

  task automatic test_reset_mid_read();
    read(host_address(0, 120, 0, 0), CLASS_FAST);
    release_bus();
    repeat (4) step();
    test_first_cycle();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int unsigned pool_sector[6] = '{3, 7, 33, 130, 200, 255};

  function automatic logic [31:0] random_address();
    int unsigned bank;
    int unsigned sector;
    int unsigned line;
    bank   = $urandom % NUM_BANKS;
    sector = pool_sector[$urandom%6];
    line   = $urandom % 4;
    return host_address(bank, sector, line, $urandom % 4) | ($urandom % 4);
  endfunction

  // background: busy periods, slow periods, invalidates with programming,
  // remaps; stops when random traffic ends
  bit background_on;

  task automatic background();
    while (background_on) begin
      int unsigned bank;
      step();
      bank = $urandom % NUM_BANKS;
      case ($urandom % 64)
        0, 1, 2: bank_busy[bank] = !bank_busy[bank];
        3: bank_slow[bank] = !bank_slow[bank];
        4: begin
          logic [LSECT_W-1:0] sector;
          sector = LSECT_W'(pool_sector[$urandom%6]);
          program_line(bank, 32'(model_psect(bank, sector)), $urandom % 4);
          pulse_invalidate(bank);
        end
        5:
        if ($urandom % 4 == 0) begin
          remap(bank, $urandom % SPARES, 1'($urandom % 2), pool_sector[$urandom%6]);
        end
        default: ;
      endcase
    end
    bank_busy = '0;
    bank_slow = '0;
  endtask

  task automatic random_traffic(int unsigned transfers);
    int unsigned done;
    // errors on a few physical lines
    for (int i = 0; i < 6; i++) begin
      int unsigned psect;
      psect = ($urandom % 3 == 0) ? PSECT_SPARE_BASE + $urandom % SPARES : pool_sector[$urandom%6];
      error_map[line_key($urandom%NUM_BANKS, psect, $urandom%4)] = err_e'(1 + $urandom % 2);
    end
    background_on = 1'b1;
    fork
      background();
    join_none
    done = 0;
    while (done < transfers) begin
      case ($urandom % 16)
        0: begin
          bus(1'b1, HTRANS_NONSEQ, random_address(), 1'b1, HBURST_SINGLE, CLASS_WRITE);
          done++;
        end
        1: idle(1 + $urandom % 3);
        2: begin
          burst(random_address() & ~32'h3, HBURST_INCR4, 4, 1'b1);
          done += 4;
        end
        3: begin
          burst(random_address() & ~32'h3, HBURST_WRAP4, 4, 1'b1);
          done += 4;
        end
        4: begin
          burst(random_address() & ~32'h3, HBURST_INCR8, 8, 1'b1);
          done += 8;
        end
        default: begin
          read(random_address());
          done++;
        end
      endcase
    end
    finish_transfers();
    background_on = 1'b0;
    repeat (2) step();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("rd_wait=%d", rd_wait)) rd_wait = 32'(RD_WAIT_RESET);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    cycle         = 0;
    background_on = 1'b0;
    expect_class  = CLASS_ANY;
    hwrite        = 1'b0;
    hburst        = HBURST_SINGLE;
    hsize         = 3'b010;
    haddr         = '0;
    map_lsect     = '0;
    clear_contents();

    test_first_cycle();
    test_hit_and_miss();
    test_remapped_latency();
    test_lru();
    test_bursts();
    test_writes_and_idle();
    test_errors();
    test_held_redirect();
    test_slow_bank();
    test_settle_error();
    test_fill_kill();
    test_hit_on_invalidate();
    test_reset_mid_read();
    random_traffic(RANDOM_TRANSFERS / 2);
    test_reset_mid_read();
    random_traffic(RANDOM_TRANSFERS / 2);

    if (count_fast_remapped == 0 || count_fast_plain == 0)
      fail("no remapped or no plain fast miss");
    if (count_held == 0 || count_killed == 0 || count_uncorr == 0 || count_corr == 0) begin
      fail("a transfer class was never seen");
    end

    $display(
        "tb_host: rd_wait %0d seed %0d, %0d transfers (%0d hit, %0d fast, %0d held, %0d write), %0d idle or busy",
        rd_wait, seed, count_transfers, count_hit, count_fast, count_held, count_write, count_idle);
    $display(
        "tb_host: %0d fast remapped, %0d fast plain, %0d killed fills, %0d corrected, %0d uncorrectable, %0d resets",
        count_fast_remapped, count_fast_plain, count_killed, count_corr, count_uncorr,
        count_reset_first);
    if (errors == 0) begin
      $display("PASS tb_host");
    end else begin
      $error("FAIL tb_host: %0d errors", errors);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL tb_host: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
