// =============================================================================
// cbr_apb_regs_chk.sv : APB, interrupt and command rules of the registers
// =============================================================================

module cbr_apb_regs_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,

    // interrupts
    input logic        irq,
    input logic [10:0] irq_raw,
    input logic [10:0] irq_en,

    // test mode
    input logic test_mode,
    input logic test_lock,
    input logic test_store,

    // program and erase slots
    input logic   [NUM_BANKS-1:0] pe_start,
    input logic   [NUM_BANKS-1:0] pe_slot_busy,
    input logic   [NUM_BANKS-1:0] pe_translate,
    input logic   [NUM_BANKS-1:0] engine_busy,
    input logic   [NUM_BANKS-1:0] bank_ready,
    input logic   [NUM_BANKS-1:0] cmd_valid,
    input logic   [NUM_BANKS-1:0] cmd_ready,
    input pe_op_e [NUM_BANKS-1:0] cmd_op,
    input maddr_t [NUM_BANKS-1:0] cmd_addr,
    input line_t  [NUM_BANKS-1:0] cmd_data,

    // raw read and record write
    input logic                 raw_start,
    input logic                 raw_busy,
    input logic [NUM_BANKS-1:0] rec_start,
    input logic [NUM_BANKS-1:0] rec_slot_busy,
    input logic [NUM_BANKS-1:0] rec_busy,

    // margin scan
    input logic                scan_start,
    input logic                scan_busy,
    input logic  [ BANK_W-1:0] scan_start_bank,
    input logic  [PSECT_W-1:0] scan_start_sect,
    input logic                scan_start_phys,
    input logic  [        1:0] scan_start_votes,
    input logic                scan_cmd_valid,
    input logic                scan_cmd_ready,
    input logic  [ BANK_W-1:0] scan_cmd_bank,
    input logic  [PSECT_W-1:0] scan_cmd_sect,
    input logic                scan_cmd_phys,
    input vote_e               scan_cmd_votes,
    input logic                scan_outstanding,
    input logic                scan_abort,
    input logic  [       31:0] log_rdata
);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_pready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pready)
  else $error("pready low out of reset");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(psel && !penable))
  else $error("APB access phase without a setup phase");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("pslverr outside an access phase");

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("prdata unknown in a read access phase");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}))
  else $error("pready, pslverr or irq unknown");

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  a_irq_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_raw & irq_en))
  else $error("irq differs from the OR of IRQ_STATUS");

  // ---------------------------------------------------------------------------
  // Test mode
  // ---------------------------------------------------------------------------
  a_lock_off :
  assert property (@(posedge clk) disable iff (!rst_n) test_lock |-> !test_mode)
  else $error("test mode on while locked");

  a_test_write :
  assert property (@(posedge clk) disable iff (!rst_n) test_store |-> test_mode && !test_lock)
  else $error("test-mode register written outside test mode");

  a_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      test_lock
  ) && $past(
      rst_n
  ) |-> test_lock)
  else $error("test lock cleared without reset");

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  a_one_translate :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pe_translate))
  else $error("two slots use the CAM lookup at once");

  a_raw_start :
  assert property (@(posedge clk) disable iff (!rst_n) raw_start |-> !raw_busy)
  else $error("raw read started while busy");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_pe_start :
    assert property (@(posedge clk) disable iff (!rst_n) pe_start[bank] |->
                     !engine_busy[bank] && bank_ready[bank] && !pe_slot_busy[bank])
    else $error("command issued to busy or not ready bank %0d", bank);

    a_pe_hold :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_valid[bank] && !cmd_ready[bank] |=>
                     cmd_valid[bank] && $stable(
        cmd_op[bank]
    ) && $stable(
        cmd_addr[bank]
    ) && $stable(
        cmd_data[bank]
    ))
    else $error("command of bank %0d changed before it was taken", bank);

    a_rec_start :
    assert property (@(posedge clk) disable iff (!rst_n) rec_start[bank] |->
                     !rec_busy[bank] && bank_ready[bank] && !rec_slot_busy[bank])
    else $error("record write issued to busy or not ready bank %0d", bank);
  end

  // ---------------------------------------------------------------------------
  // Margin scan
  // ---------------------------------------------------------------------------
  a_scan_start :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |->
                   !scan_busy && bank_ready[scan_start_bank] && scan_start_votes != 2'd3 &&
                   (scan_start_phys ? test_mode && scan_start_sect < PSECT_W'(PSECT_INFO_BASE) :
                                      scan_start_sect < PSECT_W'(MAIN_SECTORS)))
  else $error("scan started against a refusal rule");

  a_scan_hold :
  assert property (@(posedge clk) disable iff (!rst_n) scan_cmd_valid && !scan_cmd_ready |=>
                   scan_cmd_valid && $stable(
      {scan_cmd_bank, scan_cmd_sect, scan_cmd_phys, scan_cmd_votes}
  ))
  else $error("scan command changed before it was taken");

  a_scan_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_cmd_valid && scan_outstanding))
  else $error("scan command issued while a scan is outstanding");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) scan_abort |=> !scan_abort)
  else $error("scan abort longer than one cycle");

  a_log_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) |log_rdata |-> psel && penable && !pwrite)
  else $error("step log word on prdata outside a read access phase");

endmodule

bind cbr_apb_regs cbr_apb_regs_chk u_cbr_apb_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pready          (pready),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .irq             (irq),
    .irq_raw         (irq_raw),
    .irq_en          (irq_en),
    .test_mode       (test_mode),
    .test_lock       (test_lock),
    .test_store      (u_cmd.acc_store && u_cmd.acc_hit && u_cmd.test_only),
    .pe_start        (u_cmd.pe_start),
    .pe_slot_busy    (u_cmd.pe_slot_busy),
    .pe_translate    (u_cmd.pe_translate),
    .engine_busy     (engine_busy),
    .bank_ready      (bank_ready),
    .cmd_valid       (u_cmd.cmd_valid),
    .cmd_ready       (u_cmd.pe_cmd_ready),
    .cmd_op          (u_cmd.cmd_op),
    .cmd_addr        (u_cmd.cmd_addr),
    .cmd_data        (u_cmd.cmd_data),
    .raw_start       (u_cmd.raw_start),
    .raw_busy        (raw_busy),
    .rec_start       (u_cmd.rec_start),
    .rec_slot_busy   (u_cmd.rec_slot_busy),
    .rec_busy        (rec_busy),
    .scan_start      (u_scan.start),
    .scan_busy       (u_scan.scan_busy),
    .scan_start_bank (u_scan.next_bank),
    .scan_start_sect (u_scan.next_sect),
    .scan_start_phys (u_scan.next_phys),
    .scan_start_votes(u_scan.next_votes),
    .scan_cmd_valid  (bist.cmd_valid),
    .scan_cmd_ready  (bist.cmd_ready),
    .scan_cmd_bank   (bist.cmd_bank),
    .scan_cmd_sect   (bist.cmd_sect),
    .scan_cmd_phys   (bist.cmd_phys),
    .scan_cmd_votes  (bist.cmd_votes),
    .scan_outstanding(u_scan.outstanding),
    .scan_abort      (bist.abort),
    .log_rdata       (log_rdata)
);
