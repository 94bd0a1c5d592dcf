// =============================================================================
// jtag_reset_tck.sv : trst_n alone in the middle of bridge accesses
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int unsigned OFFSETS = 20;
  localparam int unsigned OFFSET_STEP = 2;
  localparam int unsigned ERROR_SECTOR = 9;
  localparam int unsigned ERROR_LINES = 6;
  localparam int unsigned TRAFFIC_SECTOR = 33;
  localparam int unsigned TRAFFIC_READS = 24;
  localparam int unsigned QUIET_TCK = 200;
  localparam realtime TRST_WIDTH = 25ns;

  // ---------------------------------------------------------------------------
  // Register bus monitor
  // ---------------------------------------------------------------------------
  int unsigned takes;
  int unsigned carried_count;

  initial begin
    takes         = 0;
    carried_count = 0;
  end

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.dut.regbus.req_valid === 1'b1 && cbr_tb.dut.regbus.req_ready === 1'b1) takes++;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Corrected misses of bank 0, each one counted by ECC_CORR_COUNT
  task automatic corrected_misses(input int count, input string tag);
    int cycles;
    cbr_tb.wait_bank_idle(0);
    for (int read = 0; read < count; read++) begin
      cbr_tb.host_read_check(host_addr(0, ERROR_SECTOR, read % ERROR_LINES, 1), tag, 1'b1, 3'd2,
                             cycles);
    end
  endtask

  // Clean host reads of bank 1 with exact latency, so a TCK reset must not
  // move a single cycle of them
  task automatic bank1_traffic(input string tag);
    int cycles;
    for (int read = 0; read < TRAFFIC_READS; read++) begin
      cbr_tb.host_read_check(host_addr(1, TRAFFIC_SECTOR, read % 5, read % 4), tag, 1'b1, 3'd2,
                             cycles);
    end
  endtask

  // ---------------------------------------------------------------------------
  // One trial
  // ---------------------------------------------------------------------------
  // The request is a clear of ECC_CORR_COUNT or a read of ECC_CORR_ADDR.
  // trst_n falls a given number of clk cycles after its Update-DR.
  task automatic trial(input bit write, input int offset, input string tag);
    logic           [31:0] count_before;
    logic           [31:0] count_after;
    logic           [31:0] data;
    logic           [31:0] expected_read;
    logic                  slverr;
    bridge_status_e        status;
    bit                    carried;
    int unsigned           takes_before;

    corrected_misses(3, {tag, " misses before"});
    count_before  = 32'(cbr_tb.ref_model.corr_count);
    expected_read = 32'(cbr_tb.ref_model.corr_addr);
    cbr_tb.apb_check(ECC_CORR_COUNT_OFFSET, count_before, {tag, " count before"});
    cbr_tb.wait_bank_idle(1);
    takes_before = takes;

    fork
      cbr_tb.u_jtag.reg_request(write, write ? ECC_CORR_COUNT_OFFSET : ECC_CORR_ADDR_OFFSET,
                                32'hFFFF_FFFF);
      begin
        wait (cbr_tb.u_jtag.state == UPDATE_DR);
        @(negedge cbr_tb.tck);
        repeat (offset) @(posedge cbr_tb.clk);
        cbr_tb.u_jtag.trst_assert();
        #(TRST_WIDTH);
      end
      bank1_traffic({tag, " bank 1 traffic"});
    join
    cbr_tb.u_jtag.trst_release();
    cbr_tb.jtag_model.tck_reset();

    // first capture after the reset, REG_ACCESS loaded again after the reset
    cbr_tb.u_jtag.idle(8);
    cbr_tb.check(takes - takes_before <= 1, $sformatf(
                 "%s request taken %0d times", tag, takes - takes_before));
    cbr_tb.u_jtag.reg_result(data, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, {tag, " first capture DONE"});
    if (write) cbr_tb.check_eq(data, 32'd0, {tag, " first capture data"});
    else
      cbr_tb.check(data == 32'd0 || data == expected_read, $sformatf(
                   "%s first capture data %h is 0 or the read", tag, data));
    cbr_tb.u_jtag.settle();

    // carried out at most once: the count is either kept or cleared, and
    // later misses add to it with no second clear
    cbr_tb.u_apb.read(ECC_CORR_COUNT_OFFSET, count_after, slverr);
    carried = write && count_after == 32'd0;
    if (write) begin
      cbr_tb.check(count_after == count_before || count_after == 32'd0, $sformatf(
                   "%s count %0d is %0d or 0", tag, count_after, count_before));
    end else begin
      cbr_tb.check_eq(count_after, count_before, {tag, " a read changes no count"});
    end
    if (carried) begin
      cbr_tb.ref_model.corr_count = 0;
      carried_count++;
    end
    corrected_misses(2, {tag, " misses after"});
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.apb_check(ECC_CORR_COUNT_OFFSET, 32'(cbr_tb.ref_model.corr_count), {
                     tag, " count after more misses, no replay"});
    cbr_tb.measure($sformatf("jtag_reset_tck_carried_%0d", offset), real'(carried));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic           [DATA_W-1:0] data;
    logic           [CODE_W-1:0] codeword;
    logic           [      31:0] value;
    bridge_status_e              status;

    cbr_tb.begin_test("jtag_reset_tck");
    for (int line = 0; line < ERROR_LINES; line++) begin
      for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
      codeword = cbr_tb.ref_model.encode(data);
      codeword[11*line+5] = ~codeword[11*line+5];
      cbr_tb.u_flash.preload_line(0, ERROR_SECTOR, line, codeword);
    end
    cbr_tb.preload_sector_random(1, TRAFFIC_SECTOR, 32'hB311);
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();

    for (int offset = 0; offset < OFFSETS; offset++) begin
      if (offset % 2 == 1) cbr_tb.u_jtag.set_drift(0.5ns);
      else cbr_tb.u_jtag.set_drift(0ns);
      trial(offset % 4 != 3, OFFSET_STEP * offset, $sformatf("offset %0d", OFFSET_STEP * offset));
    end

    cbr_tb.check(carried_count > 0, $sformatf(
                 "%0d clears carried out before the TCK reset", carried_count));

    // a TCK reset with no request in flight makes none
    cbr_tb.u_jtag.settle();
    value = takes;
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.check_eq(takes, value, "no request from a TCK reset alone");
    cbr_tb.u_jtag.reg_read(ID_OFFSET, value, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, "read after the resets DONE");
    cbr_tb.check_eq(value, ID_RESET, "read after the resets");
    cbr_tb.finish();
  end

endmodule
