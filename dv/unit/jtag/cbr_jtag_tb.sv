// =============================================================================
// cbr_jtag_tb.sv : TAP and register bridge crossing testbench
// =============================================================================

module cbr_jtag_tb;
  import cbr_pkg::*;

  localparam real CLK_HALF = 1.1765;
  localparam real CLK_PERIOD = 2.0 * CLK_HALF;
  localparam real FAST_TCK = 20.0;
  localparam real SLOW_TCK = 173.0;
  localparam real DRIFT_MAX = 0.03;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned MAX_REPORTS = 30;

  // REG_ACCESS fields
  localparam int unsigned DATA_LSB = 0;
  localparam int unsigned ADDR_LSB = 32;
  localparam int unsigned WRITE_BIT = 42;
  localparam int unsigned STATUS_LSB = 32;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  logic clk;
  logic tck;
  bit   tck_run;
  real  tck_base;
  real  tck_drift;
  real  tck_longest;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // The period walks within DRIFT_MAX of its base, so the phase against clk
  // keeps moving.
  initial begin
    tck = 1'b0;
    tck_drift = 0.0;
    tck_longest = 0.0;
    forever begin
      real half;
      if (!tck_run) wait (tck_run);
      tck_drift = tck_drift + (real'($urandom_range(200)) - 100.0) * 0.0002;
      if (tck_drift > DRIFT_MAX) tck_drift = DRIFT_MAX;
      if (tck_drift < -DRIFT_MAX) tck_drift = -DRIFT_MAX;
      half = 0.5 * tck_base * (1.0 + tck_drift);
      if (2.0 * half > tck_longest) tck_longest = 2.0 * half;
      #(half) tck = 1'b1;
      #(half) tck = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                 rst_n;
  logic                 trst_n;
  logic                 tck_rst_n;
  logic                 tms;
  logic                 tdi;
  logic                 tdo;
  logic                 tdo_en;
  logic [NUM_BANKS-1:0] bank_ready;

  cbr_tdr_if tdr ();
  cbr_regbus_if regbus ();

  cbr_reset_sync u_tck_reset_sync (
      .clk   (tck),
      .arst_n(trst_n),
      .rst_n (tck_rst_n)
  );

  cbr_tap u_tap (
      .tck      (tck),
      .trst_n   (trst_n),
      .tck_rst_n(tck_rst_n),
      .tms      (tms),
      .tdi      (tdi),
      .tdo      (tdo),
      .tdo_en   (tdo_en),
      .tdr      (tdr)
  );

  cbr_jtag_bridge u_bridge (
      .clk       (clk),
      .rst_n     (rst_n),
      .tck       (tck),
      .tck_rst_n (tck_rst_n),
      .bank_ready(bank_ready),
      .tdr       (tdr),
      .regbus    (regbus)
  );

  // ---------------------------------------------------------------------------
  // Error reporting
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %0t: %s", $realtime, message);
  endfunction

  function automatic void check(input logic condition, input string message);
    checks++;
    if (condition !== 1'b1) fail(message);
  endfunction

  int unsigned cycles;

  always @(posedge clk) begin
    cycles++;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("FAIL cbr_jtag_tb watchdog: bench ran past %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // System history, one sample per clk cycle
  // ---------------------------------------------------------------------------
  // Sampled at the falling edge, so each entry holds what the next rising
  // edge sees.
  real                      hist_time   [$];
  bit                       hist_reset  [$];
  bit                       hist_loading[$];
  bit                       hist_recent [$];
  logic        [SNAP_W-1:0] hist_status [$];
  int unsigned              since_reset;

  always @(negedge clk) begin
    if (!rst_n) since_reset = 0;
    else if (since_reset < 1000) since_reset++;
    hist_time.push_back($realtime);
    hist_reset.push_back(!rst_n);
    hist_loading.push_back(bank_ready != '1);
    hist_recent.push_back(since_reset <= 5);
    hist_status.push_back({!rst_n || bank_ready != '1, regbus.status[SNAP_W-2:0]});
  end

  // last falling edge at or before t
  function automatic int cycle_at(input real t);
    int low;
    int high;
    low  = 0;
    high = hist_time.size() - 1;
    if (high < 0 || t < hist_time[0]) return 0;
    while (low < high) begin
      int middle;
      middle = (low + high + 1) / 2;
      if (hist_time[middle] <= t) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  function automatic bit reset_within(input real t0, input real t1);
    for (int k = cycle_at(t0); k <= cycle_at(t1); k++) if (hist_reset[k]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit blocked_at(input int k);
    return hist_reset[k] || hist_loading[k] || hist_recent[k];
  endfunction

  function automatic bit blocked_all(input real t0, input real t1);
    for (int k = cycle_at(t0); k <= cycle_at(t1); k++) if (!blocked_at(k)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit blocked_any(input real t0, input real t1);
    for (int k = cycle_at(t0); k <= cycle_at(t1); k++) if (blocked_at(k)) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Register side model
  // ---------------------------------------------------------------------------
  typedef enum int {
    READY_BUS,
    READY_SLOW,
    READY_NEVER
  } ready_mode_e;

  ready_mode_e                       ready_mode;
  logic        [               31:0] reg_file    [1 << REG_WORD_W];
  logic        [   REG_ACCESS_W-1:0] taken_data  [              $];
  real                               taken_time  [              $];
  logic        [BRIDGE_RESULT_W-1:0] taken_result[              $];
  int unsigned                       status_hold;

  function automatic logic refused_addr(input logic [REG_WORD_W-1:0] addr);
    return addr[REG_WORD_W-1:REG_WORD_W-4] == 4'hF;
  endfunction

  initial begin
    for (int a = 0; a < (1 << REG_WORD_W); a++) reg_file[a] = $urandom;
  end

  always @(posedge clk) begin
    logic take;
    logic [REG_ACCESS_W-1:0] request;
    logic [BRIDGE_RESULT_W-1:0] answer;

    take = rst_n && regbus.req_valid && regbus.req_ready;
    request = {regbus.req_write, regbus.req_addr, regbus.req_wdata};
    if (!rst_n) begin
      regbus.rsp_valid <= 1'b0;
      regbus.rsp_rdata <= '0;
      regbus.rsp_error <= 1'b0;
    end else begin
      regbus.rsp_valid <= take;
      regbus.rsp_rdata <= $urandom;
      regbus.rsp_error <= 1'($urandom);
      if (take) begin
        if (refused_addr(regbus.req_addr)) begin
          answer = {BRIDGE_REFUSED, 32'd0};
          regbus.rsp_error <= 1'b1;
        end else if (regbus.req_write) begin
          answer = {BRIDGE_DONE, 32'd0};
          regbus.rsp_error <= 1'b0;
          reg_file[regbus.req_addr] = regbus.req_wdata;
        end else begin
          answer = {BRIDGE_DONE, reg_file[regbus.req_addr]};
          regbus.rsp_error <= 1'b0;
          regbus.rsp_rdata <= reg_file[regbus.req_addr];
        end
        taken_data.push_back(request);
        taken_time.push_back($realtime);
        taken_result.push_back(answer);
      end
    end

    // ready, at most one idle cycle in a row as with APB setup phases
    unique case (ready_mode)
      READY_BUS:  regbus.req_ready <= !regbus.req_ready || ($urandom_range(9) >= 3);
      READY_SLOW: regbus.req_ready <= ($urandom_range(9) == 0);
      default:    regbus.req_ready <= 1'b0;
    endcase

    // live STATUS word, reserved bits random
    if (status_hold == 0) begin
      regbus.status <= $urandom;
      status_hold = $urandom_range(4, 30);
    end else begin
      status_hold--;
    end
  end

  // ---------------------------------------------------------------------------
  // System reset and bank loading
  // ---------------------------------------------------------------------------
  int unsigned load_cycles  [NUM_BANKS];
  real         release_time;
  int unsigned load_min;
  int unsigned load_max;

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n) begin
        bank_ready[b] <= 1'b0;
        load_cycles[b] = $urandom_range(load_max, load_min);
      end else if (load_cycles[b] != 0) begin
        load_cycles[b]--;
      end else begin
        bank_ready[b] <= 1'b1;
      end
    end
  end

  task automatic system_reset(input int unsigned length);
    @(posedge clk);
    #0.2 rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #0.2 rst_n = 1'b1;
    release_time = $realtime;
  endtask

  // ---------------------------------------------------------------------------
  // TAP model and pin checks
  // ---------------------------------------------------------------------------
  tap_state_e  model_state;
  int unsigned model_hold;

  function automatic tap_state_e tap_next(input tap_state_e state, input logic mode);
    unique case (state)
      TAP_RESET:      return mode ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  return mode ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return mode ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return mode ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return mode ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  return mode ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return mode ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return mode ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return mode ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return mode ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  endfunction

  function automatic bit is_shift(input tap_state_e state);
    return state == TAP_SHIFT_DR || state == TAP_SHIFT_IR;
  endfunction

  // The TAP is held in Test-Logic-Reset until the second rising edge after
  // trst_n rises.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      model_state <= TAP_RESET;
      model_hold  <= 0;
    end else if (model_hold < 2) begin
      model_hold <= model_hold + 1;
    end else begin
      check(tdo_en === is_shift(model_state), "tdo_en differs from the shift states");
      check(tdo_en || tdo === 1'b0, "tdo not low while tdo_en is low");
      model_state <= tap_next(model_state, tms);
    end
  end

  always @(negedge trst_n) begin
    #0.01;
    check(tdo_en === 1'b0, "tdo_en not released at once by trst_n");
  end

  // ---------------------------------------------------------------------------
  // JTAG driver
  // ---------------------------------------------------------------------------
  real last_update;
  real last_capture;
  bit  pause_enable;

  task automatic step(input logic mode, input logic data, output logic out);
    @(negedge tck);
    if (model_state == TAP_UPDATE_DR) last_update = $realtime;
    #0.5;
    tms = mode;
    tdi = data;
    @(posedge tck);
    if (model_state == TAP_CAPTURE_DR) last_capture = $realtime;
    out = tdo;
    #0.1;
  endtask

  task automatic steps(input logic mode, input int unsigned count);
    logic unused;
    repeat (count) step(mode, 1'b0, unused);
  endtask

  task automatic tap_reset();
    steps(1'b1, 5);
    steps(1'b0, 1);
    check(model_state == TAP_IDLE, "driver lost the TAP state");
  endtask

  // from Run-Test/Idle back to Run-Test/Idle
  task automatic ir_scan(input logic [IR_W-1:0] code, output logic [IR_W-1:0] out);
    logic bit_out;
    steps(1'b1, 2);
    steps(1'b0, 2);
    for (int i = 0; i < IR_W; i++) begin
      step(i == IR_W - 1, code[i], bit_out);
      out[i] = bit_out;
    end
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  // with Pause-DR now and then, leaving in Run-Test/Idle
  task automatic dr_scan(input int unsigned length, input logic [63:0] data,
                         output logic [63:0] out);
    logic bit_out;
    out = '0;
    steps(1'b1, 1);
    steps(1'b0, 2);
    for (int i = 0; i < length; i++) begin
      bit pause;
      pause = pause_enable && (i != length - 1) && ($urandom_range(40) == 0);
      step(i == length - 1 || pause, data[i], bit_out);
      out[i] = bit_out;
      if (pause) begin
        steps(1'b0, $urandom_range(3, 1));
        steps(1'b1, 1);
        steps(1'b0, 1);
        check(model_state == TAP_SHIFT_DR, "pause did not return to Shift-DR");
      end
    end
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Request bookkeeping
  // ---------------------------------------------------------------------------
  // Every shifted request carries a new serial number in its data, so a
  // replayed or invented access shows at the register side.
  typedef struct {
    logic [REG_ACCESS_W-1:0] data;
    real                     update;
    bit                      certain;
    bit                      tck_reset_after;
    bit                      slow_side;
  } request_t;

  request_t    requests          [$];
  int          last_accepted;
  int unsigned serial;
  int unsigned strict_checks;
  int unsigned sys_reset_results;
  int unsigned ignored_checks;
  int unsigned status_checks;
  int unsigned polls;

  function automatic logic [REG_ACCESS_W-1:0] new_request(input bit write);
    logic [REG_WORD_W-1:0] addr;
    serial++;
    addr = REG_WORD_W'($urandom);
    if ($urandom_range(7) == 0) addr[REG_WORD_W-1:REG_WORD_W-4] = 4'hF;
    else if ($urandom_range(2) == 0) addr = REG_WORD_W'($urandom_range(15));
    if (!write && addr == '1) addr = '0;
    return {write, addr, serial[15:0], 16'($urandom)};
  endfunction

  // a read of the last word is never handed over
  function automatic logic [REG_ACCESS_W-1:0] poll_request();
    serial++;
    return {1'b0, {REG_WORD_W{1'b1}}, serial[15:0], 16'($urandom)};
  endfunction

  function automatic int taken_index(input logic [REG_ACCESS_W-1:0] data);
    int found;
    found = -1;
    for (int k = 0; k < taken_data.size(); k++) begin
      if (taken_data[k] == data) begin
        if (found >= 0) fail($sformatf("request %h taken twice", data));
        found = k;
      end
    end
    return found;
  endfunction

  // Outcome of the newest accepted request, seen at a capture.
  task automatic check_result(input logic [63:0] captured, input real capture_start);
    request_t                       request;
    int                             index;
    logic     [BRIDGE_STATUS_W-1:0] status;
    logic     [               31:0] data;
    real                            judged;
    bit                             strict;

    status = captured[STATUS_LSB+:BRIDGE_STATUS_W];
    data   = captured[31:0];
    check(captured[REG_ACCESS_W-1:STATUS_LSB+BRIDGE_STATUS_W] == '0,
          "REG_ACCESS upper capture bits not 0");

    if (last_accepted < 0) begin
      check(status == BRIDGE_DONE && data == 0, "capture before any request not DONE with 0");
      return;
    end
    request = requests[last_accepted];
    index   = taken_index(request.data);

    // not BUSY once four tck periods and 12 clk periods have passed
    if (status == BRIDGE_BUSY) begin
      check(data == 0, "BUSY capture with data");
      check(
          request.slow_side || ready_mode != READY_BUS
            || capture_start - request.update < 4.0 * tck_longest
            || capture_start - request.update < 12.0 * CLK_PERIOD,
          $sformatf("BUSY %0.1f ns after the update", capture_start - request.update));
      return;
    end

    if (request.tck_reset_after) begin
      check(
          (status == BRIDGE_DONE && data == 0) || (index >= 0 && {status, data} == taken_result[index]),
          "first capture after a TCK reset not DONE 0 nor the result");
      return;
    end

    // judged when the toggle arrives, within five clk periods
    judged = request.update + 5.0 * CLK_PERIOD;
    if (index >= 0) begin
      check(!reset_within(request.update, taken_time[index]),
            "request carried out after a system reset");
      check(!blocked_all(request.update, judged), "request carried out while blocked");
    end
    strict = !blocked_any(request.update - CLK_PERIOD, judged) &&
        !reset_within(request.update, capture_start);
    if (index >= 0 && !reset_within(request.update, taken_time[index] + 2.0 * CLK_PERIOD)) begin
      strict = 1'b1;
    end

    if (status == BRIDGE_SYS_RESET) begin
      sys_reset_results++;
      check(data == 0, "SYS_RESET capture with data");
      check(!strict, $sformatf("SYS_RESET for request %h without a reset or loading", request.data
            ));
    end else if (index < 0) begin
      fail($sformatf("status %0d for request %h that was never carried out", status, request.data));
    end else begin
      if (strict) strict_checks++;
      check(
          {status, data} == taken_result[index], $sformatf(
          "result %h of request %h, expected %h", {status, data}, request.data, taken_result[index]
          ));
    end
  endtask

  // One REG_ACCESS scan: capture the newest result, shift and update a new
  // request. The update is accepted exactly when the capture was not BUSY.
  task automatic access (input logic [REG_ACCESS_W-1:0] data, output logic [63:0] captured);
    request_t request;
    dr_scan(REG_ACCESS_W, 64'(data), captured);
    check_result(captured, last_capture - tck_base);
    request.data            = data;
    request.update          = last_update;
    request.certain         = captured[STATUS_LSB+:BRIDGE_STATUS_W] != BRIDGE_BUSY;
    request.tck_reset_after = 1'b0;
    request.slow_side       = ready_mode != READY_BUS;
    if (request.certain) begin
      requests.push_back(request);
      last_accepted = requests.size() - 1;
    end else begin
      ignored_checks++;
    end
  endtask

  task automatic access_random(input int unsigned idle);
    logic [63:0] captured;
    access (new_request(1'($urandom)), captured);
    steps(1'b0, idle);
  endtask

  // A poll captures the newest result again and hands nothing over.
  task automatic poll(input int unsigned idle);
    logic [63:0] captured;
    dr_scan(REG_ACCESS_W, 64'(poll_request()), captured);
    check_result(captured, last_capture - tck_base);
    polls++;
    steps(1'b0, idle);
  endtask

  task automatic tap_after_reset();
    logic [IR_W-1:0] ir_out;
    tap_reset();
    ir_scan(IR_REG_ACCESS, ir_out);
    check(ir_out == IR_CAPTURE, "IR capture not 0001");
  endtask

  // ---------------------------------------------------------------------------
  // STATUS snapshot
  // ---------------------------------------------------------------------------
  task automatic status_scan(input int unsigned idle);
    logic [63:0] captured;
    int          first;
    int          last;
    bit          found;
    real         bound;
    dr_scan(JTAG_STATUS_W, 64'($urandom), captured);
    status_checks++;
    check(captured[JTAG_STATUS_W-1:SNAP_W] == '0, "STATUS upper bits not 0");

    // at most seven tck periods plus four clk periods old
    bound = 7.0 * tck_longest + 4.0 * CLK_PERIOD;
    first = cycle_at(last_capture - bound);
    last  = cycle_at(last_capture);
    found = 1'b0;
    for (int k = first; k <= last; k++) begin
      if (hist_status[k] == captured[SNAP_W-1:0]) found = 1'b1;
    end
    check(found, $sformatf("STATUS %h not seen in the last %0.1f ns", captured[SNAP_W-1:0], bound));
    steps(1'b0, idle);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic check_ids();
    logic [IR_W-1:0] ir_out;
    logic [    63:0] captured;
    logic [    63:0] pattern;

    // IDCODE selected by Test-Logic-Reset
    tap_reset();
    dr_scan(32, 64'hFFFF_FFFF, captured);
    check(captured[31:0] == IDCODE_DEFAULT, $sformatf("IDCODE %h", captured[31:0]));
    check(captured[0] == 1'b1, "IDCODE bit 0 not 1");

    // BYPASS for all ones and every unused code
    for (int code = 0; code < (1 << IR_W); code++) begin
      if (code inside {IR_IDCODE, IR_REG_ACCESS, IR_STATUS}) continue;
      ir_scan(IR_W'(code), ir_out);
      check(ir_out == IR_CAPTURE, "IR capture not 0001");
      pattern = {$urandom, $urandom};
      dr_scan(24, pattern, captured);
      check(captured[23:0] == {pattern[22:0], 1'b0}, $sformatf(
            "code %h: bypass shifted %h from %h", code, captured[23:0], pattern[23:0]));
    end

    // IDCODE again through the instruction register
    ir_scan(IR_IDCODE, ir_out);
    dr_scan(32, '0, captured);
    check(captured[31:0] == IDCODE_DEFAULT, "IDCODE through the IR");
    ir_scan(IR_REG_ACCESS, ir_out);
  endtask

  // Fast traffic at the minimum idle of the latency bound.
  task automatic traffic(input int unsigned count);
    for (int n = 0; n < count; n++) begin
      access_random(($urandom_range(3) == 0) ? $urandom_range(8, 2) : 2);
      if ($urandom_range(3) == 0) poll($urandom_range(4, 2));
    end
  endtask

  // An update while the register side cannot take is ignored.
  task automatic update_in_flight();
    logic [63:0] captured;
    ready_mode = READY_NEVER;
    access (new_request(1'b1), captured);
    steps(1'b0, 2);
    access (new_request(1'b0), captured);
    check(captured[STATUS_LSB+:BRIDGE_STATUS_W] == BRIDGE_BUSY, "capture not BUSY while stalled");
    repeat (50) @(posedge clk);
    ready_mode = READY_BUS;
    steps(1'b0, 4);
    access_random(2);
  endtask

  // System reset at a sweep of delays after an update.
  task automatic system_reset_sweep(input int unsigned count);
    logic [63:0] captured;
    for (int n = 0; n < count; n++) begin
      int unsigned delay;
      ready_mode = ($urandom_range(3) == 0) ? READY_SLOW : READY_BUS;
      access (new_request(1'($urandom)), captured);
      delay = n % 24;
      fork
        begin
          repeat (delay) @(posedge clk);
          system_reset($urandom_range(1, 12));
        end
        steps(1'b0, $urandom_range(12, 2));
      join
      ready_mode = READY_BUS;
      wait (bank_ready == '1);
      steps(1'b0, 2);
      if (n % 2 == 0) poll(2);
      access_random(2);
    end
  endtask

  // A system reset that ends close to the update, so the toggle meets the
  // end of the reset.
  task automatic reset_end_at_update(input int unsigned count);
    logic [63:0] captured;
    real centre;
    load_min = 0;
    load_max = 0;
    centre = 47.5 * tck_base / CLK_PERIOD;
    pause_enable = 1'b0;
    for (int n = 0; n < count; n++) begin
      int length;
      length = int'(centre) + int'($urandom_range(12)) - 6;
      fork
        system_reset(length);
        access (new_request(1'($urandom)), captured);
      join

      // follow the length of the scan, which pauses and drift change
      centre = centre + 0.5 * (last_update - release_time) / CLK_PERIOD;
      steps(1'b0, 3);
      access_random(2);
    end
    pause_enable = 1'b1;
    load_max = 40;
  endtask

  // Both resets overlap in mid-traffic with the toggles at either value.
  task automatic both_resets(input int unsigned count);
    logic [63:0] captured;
    load_max = 0;
    for (int n = 0; n < count; n++) begin
      // one or two requests, so the toggles meet the resets at either value
      repeat (1 + n % 2) begin
        access (new_request(1'($urandom)), captured);
        steps(1'b0, 2);
      end
      repeat ($urandom_range(20)) @(posedge clk);
      requests[last_accepted].tck_reset_after = 1'b1;
      fork
        system_reset($urandom_range(1, int'(3.0 * tck_base / CLK_PERIOD)));
        begin
          #(real'($urandom_range(1000)) * 0.002 * tck_base) trst_n = 1'b0;
          #(real'($urandom_range(1000)) * 0.004 * tck_base) trst_n = 1'b1;
        end
      join
      wait (bank_ready == '1);
      steps(1'b1, 2);
      tap_after_reset();
      access_random(2);
    end
    load_max = 40;
  endtask

  // Requests shifted while the system side is in reset or loading.
  task automatic requests_blocked(input int unsigned count);
    int unsigned span;
    span     = int'(real'(count) * 60.0 * tck_base / CLK_PERIOD);
    load_min = span;
    load_max = span + span / 2;
    system_reset(3);
    for (int n = 0; n < count; n++) access_random(2);
    fork
      system_reset(span);
      for (int n = 0; n < count; n++) access_random(1);
    join
    load_min = 0;
    load_max = 40;
    wait (bank_ready == '1);
    steps(1'b0, 3);
    access_random(2);
    access_random(2);
  endtask

  // TCK reset at a sweep of delays, with tck running or stopped.
  task automatic tck_reset_sweep(input int unsigned count);
    logic [63:0] captured;
    for (int n = 0; n < count; n++) begin
      int unsigned delay;
      bit          stop;
      ready_mode = ($urandom_range(3) == 0) ? READY_SLOW : READY_BUS;
      access (new_request(1'($urandom)), captured);
      delay = n % 30;
      stop  = (n % 3 == 2);
      repeat (delay) @(posedge clk);
      if (stop) begin
        tck_run = 1'b0;
        #(tck_base);
      end
      #($urandom_range(1000) * 0.013) trst_n = 1'b0;
      requests[last_accepted].tck_reset_after = 1'b1;
      if (stop) begin
        repeat ($urandom_range(40, 1)) @(posedge clk);
        #0.3 trst_n = 1'b1;
        tck_run = 1'b1;
        steps(1'b1, 1);
      end else begin
        steps(1'b1, $urandom_range(4, 1));
        #0.3 trst_n = 1'b1;
      end
      ready_mode = READY_BUS;
      steps(1'b1, $urandom_range(3));
      tap_after_reset();
      access_random(2);
    end
  endtask

  // A TCK reset while the register side stalls an old request, and the next
  // update while the old request still runs on the system side (section 13.4,
  // a register side that waits longer). Each round starts from a TCK reset
  // with nothing in flight, so the bench knows the request toggle from the
  // number of requests handed over since: the old request is the first of the
  // round (toggle at 1, the reset moves it and the new update is handed over)
  // or the second (toggle at 0, the new update is ignored).
  int unsigned stalled_new_taken;
  int unsigned stalled_new_ignored;

  function automatic logic [REG_WORD_W-1:0] plain_addr();
    // below the refused block and never the result-only word
    return REG_WORD_W'($urandom_range(11'h3BF));
  endfunction

  task automatic tck_reset_stalled(input int unsigned count);
    logic [63:0] captured;
    for (int n = 0; n < count; n++) begin
      logic        [   REG_ACCESS_W-1:0] old_data;
      logic        [   REG_ACCESS_W-1:0] new_data;
      logic        [     REG_WORD_W-1:0] addr;
      logic        [BRIDGE_RESULT_W-1:0] expected;
      bit                                moved;
      bit                                new_read;
      int unsigned                       taken_before;
      int                                old_at;
      int                                new_at;
      int unsigned                       old_count;
      int unsigned                       new_count;
      int                                old_index;

      moved    = (n % 2 == 0);
      new_read = (n % 4 < 2);

      // settle, then a TCK reset with nothing in flight clears both toggles
      ready_mode = READY_BUS;
      wait (bank_ready == '1);
      repeat (30) @(posedge clk);
      steps(1'b0, 2);
      if (last_accepted >= 0) requests[last_accepted].tck_reset_after = 1'b1;
      #($urandom_range(1000) * 0.013) trst_n = 1'b0;
      steps(1'b1, $urandom_range(4, 1));
      #0.3 trst_n = 1'b1;
      steps(1'b1, $urandom_range(3));
      tap_after_reset();
      repeat (30) @(posedge clk);
      steps(1'b0, 2);
      if (!moved) begin
        // one request that completes, so the old one sets the toggle back to 0
        access (new_request(1'($urandom)), captured);
        repeat (30) @(posedge clk);
        steps(1'b0, 2);
      end

      // the old request: a write, stalled by the register side
      serial++;
      addr       = plain_addr();
      old_data   = {1'b1, addr, serial[15:0], 16'($urandom)};
      ready_mode = READY_NEVER;
      access (old_data, captured);
      check(captured[STATUS_LSB+:BRIDGE_STATUS_W] != BRIDGE_BUSY,
            "stalled case: capture before the old request BUSY");
      old_index = last_accepted;
      taken_before = taken_data.size();
      repeat (8) @(posedge clk);
      check(
          regbus.req_valid === 1'b1 && {regbus.req_write, regbus.req_addr, regbus.req_wdata}
            === old_data,
          "stalled case: old request not offered to the register side");

      // TCK reset with the old request running, then the next update
      requests[old_index].tck_reset_after = 1'b1;
      #($urandom_range(1000) * 0.013) trst_n = 1'b0;
      steps(1'b1, $urandom_range(4, 1));
      #0.3 trst_n = 1'b1;
      steps(1'b1, $urandom_range(3));
      tap_after_reset();
      serial++;
      if (new_read) new_data = {1'b0, addr, serial[15:0], 16'($urandom)};
      else new_data = {1'b1, plain_addr(), serial[15:0], 16'($urandom)};
      access (new_data, captured);
      check({captured[STATUS_LSB+:BRIDGE_STATUS_W], captured[31:0]} == {BRIDGE_DONE, 32'd0},
            "stalled case: first capture after the TCK reset not DONE with 0");
      check(
          regbus.req_valid === 1'b1 && {regbus.req_write, regbus.req_addr, regbus.req_wdata}
            === old_data,
          "stalled case: old request no longer in flight at the new update");
      if (!moved) begin
        // the ignored update leaves the old request as the newest
        requests.pop_back();
        last_accepted = old_index;
        ignored_checks++;
      end

      // the new toggle has arrived while the old request still waits
      repeat ($urandom_range(30, 8)) @(posedge clk);
      ready_mode = READY_BUS;
      repeat (40) @(posedge clk);
      steps(1'b0, 2);

      // carried out: the old one at most once, the new one exactly once after
      // it when handed over, nothing else
      old_count = 0;
      new_count = 0;
      old_at    = -1;
      new_at    = -1;
      for (int k = taken_before; k < taken_data.size(); k++) begin
        if (taken_data[k] == old_data) begin
          old_count++;
          old_at = k;
        end else if (taken_data[k] == new_data) begin
          new_count++;
          new_at = k;
        end else begin
          fail($sformatf("stalled case: access %h invented", taken_data[k]));
        end
      end
      check(old_count <= 1, $sformatf("stalled case: old request carried out %0d times", old_count
            ));
      if (moved) begin
        check(
            new_count == 1, $sformatf(
            "stalled case: new request %h carried out %0d times, expected once", new_data, new_count
            ));
        check(new_count == 0 || old_count == 0 || old_at < new_at,
              "stalled case: new request carried out before the old one");
        if (new_read) begin
          expected = (old_count == 1) ? {BRIDGE_DONE, old_data[31:0]} : {BRIDGE_DONE, 32'(0)};
        end else begin
          expected = {BRIDGE_DONE, 32'd0};
        end
        stalled_new_taken++;
      end else begin
        check(new_count == 0, "stalled case: ignored update carried out");
        expected = {BRIDGE_DONE, 32'd0};
        stalled_new_ignored++;
      end

      // the next capture returns the result of the new request
      dr_scan(REG_ACCESS_W, 64'(poll_request()), captured);
      if (moved && new_read && old_count == 0) begin
        check(captured[STATUS_LSB+:BRIDGE_STATUS_W] == BRIDGE_DONE,
              "stalled case: new read not DONE");
      end else begin
        check({captured[STATUS_LSB+:BRIDGE_STATUS_W], captured[31:0]} == expected, $sformatf(
              "stalled case: capture %h after the new request %h, expected %h",
              {
                captured[STATUS_LSB+:BRIDGE_STATUS_W], captured[31:0]
              },
              new_data,
              expected
              ));
      end
      check_result(captured, last_capture - tck_base);
      polls++;
      steps(1'b0, 2);
      access_random(2);
    end
  endtask

  // A system reset while tck is stopped never waits for the TCK side.
  task automatic stopped_tck_reset();
    logic [63:0] captured;
    ready_mode = READY_SLOW;
    access (new_request(1'b0), captured);
    tck_run = 1'b0;
    #(tck_base);
    repeat ($urandom_range(6)) @(posedge clk);
    system_reset(5);
    repeat (4) @(posedge clk);
    check(regbus.req_valid === 1'b0, "request still offered after a reset with tck stopped");
    ready_mode = READY_BUS;
    wait (bank_ready == '1);
    repeat (20) @(posedge clk);
    check(regbus.req_valid === 1'b0, "request carried out after a reset with tck stopped");
    tck_run = 1'b1;
    steps(1'b0, 2);
    access_random(2);
  endtask

  task automatic status_phase(input int unsigned count);
    logic [IR_W-1:0] ir_out;
    ir_scan(IR_STATUS, ir_out);
    for (int n = 0; n < count; n++) begin
      if (n % 8 == 5) begin
        fork
          system_reset($urandom_range(30, 1));
          status_scan($urandom_range(6));
        join
      end else begin
        status_scan($urandom_range(6));
      end
    end
    wait (bank_ready == '1);
    ir_scan(IR_REG_ACCESS, ir_out);
  endtask

  task automatic run_rate(input real period, input int unsigned scale);
    tck_base = period;
    tck_longest = 0.0;
    traffic(40 * scale);
    update_in_flight();
    system_reset_sweep(24 * scale);
    tck_reset_sweep(30 * scale);
    tck_reset_stalled(8 * scale);
    requests_blocked(4 * scale);
    reset_end_at_update(20 * scale);
    both_resets(20 * scale);
    stopped_tck_reset();
    status_phase(20 * scale);
    traffic(10 * scale);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    checks = 0;
    serial = 0;
    last_accepted = -1;
    ready_mode = READY_BUS;
    load_min = 0;
    load_max = 40;
    status_hold = 0;
    polls = 0;
    stalled_new_taken = 0;
    stalled_new_ignored = 0;
    tms = 1'b1;
    tdi = 1'b0;
    tck_base = FAST_TCK;
    pause_enable = 1'b1;

    // power-up: both resets together, both clocks running
    rst_n = 1'b0;
    trst_n = 1'b0;
    tck_run = 1'b1;
    regbus.req_ready = 1'b0;
    regbus.status = '0;
    repeat (12) @(posedge tck);
    fork
      #($urandom_range(1000) * 0.02) trst_n = 1'b1;
      system_reset(2);
    join
    steps(1'b1, 3);

    check_ids();
    access_random(2);
    check(taken_data.size() == 0 || last_accepted == 0, "request before the first update");

    run_rate(FAST_TCK, 3);
    run_rate(SLOW_TCK, 1);

    // every certain request was seen by a later capture
    steps(1'b0, 6);
    access_random(2);
    for (int k = 0; k < taken_data.size(); k++) begin
      for (int j = k + 1; j < taken_data.size(); j++) begin
        check(taken_data[k] != taken_data[j], $sformatf("register access %h replayed", taken_data[k]
              ));
      end
    end
    foreach (taken_data[k]) begin
      bit issued;
      issued = 1'b0;
      foreach (requests[j]) if (requests[j].data == taken_data[k]) issued = 1'b1;
      check(issued, $sformatf("register access %h was never accepted", taken_data[k]));
    end

    if (strict_checks < 100) fail($sformatf("only %0d strict results", strict_checks));
    if (sys_reset_results < 20) fail($sformatf("only %0d SYS_RESET results", sys_reset_results));
    if (stalled_new_taken < 8 || stalled_new_ignored < 8) begin
      fail($sformatf(
           "stalled TCK reset case ran %0d handed-over and %0d ignored rounds",
           stalled_new_taken,
           stalled_new_ignored
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS cbr_jtag_tb: %0d checks, %0d requests, %0d taken, %0d strict, %0d SYS_RESET, %0d ignored, %0d polls, %0d STATUS, %0d+%0d stalled TCK resets",
          checks, requests.size(), taken_data.size(), strict_checks, sys_reset_results,
          ignored_checks, polls, status_checks, stalled_new_taken, stalled_new_ignored);
    end else begin
      $display("FAIL cbr_jtag_tb: %0d errors in %0d checks", errors, checks);
      $fatal(1, "bench failed");
    end
    $finish;
  end

endmodule
