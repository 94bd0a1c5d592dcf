// =============================================================================
// cbr_apb_regs_chk.sv : APB, interrupt and command rules of the registers
// =============================================================================

module cbr_apb_regs_chk
  import cbr_pkg::*;
#(
    parameter int unsigned RESPONSE_W = 8
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,

    // bridge
    input logic                  bridge_req_valid,
    input logic                  bridge_req_ready,
    input logic                  bridge_req_write,
    input logic [REG_WORD_W-1:0] bridge_req_addr,
    input logic [          31:0] bridge_req_wdata,
    input logic                  bridge_rsp_valid,
    input logic [          31:0] bridge_rsp_rdata,
    input logic                  bridge_rsp_error,

    // interrupts
    input logic        irq,
    input logic [15:0] irq_raw,
    input logic [15:0] irq_en,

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
    input logic [NUM_BANKS-1:0] rec_error,
    input logic [NUM_BANKS-1:0] store_start,
    input logic [NUM_BANKS-1:0] trim_table_valid,
    input logic [NUM_BANKS-1:0] trim_rules_ok,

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
    input logic  [       31:0] log_rdata,

    // repair
    input logic                                      repair_start,
    input logic                                      repair_busy,
    input logic         [   BANK_W-1:0]              repair_start_bank,
    input logic         [  PSECT_W-1:0]              repair_start_sect,
    input logic         [          1:0]              repair_start_mode,
    input logic                                      auto_issue,
    input logic         [   BANK_W-1:0]              auto_bank,
    input logic                                      auto_repair,
    input logic         [NUM_BANKS-1:0]              cand_valid,
    input logic                                      repair_cmd_valid,
    input logic                                      repair_cmd_ready,
    input logic         [   BANK_W-1:0]              repair_cmd_bank,
    input logic         [  LSECT_W-1:0]              repair_cmd_lsect,
    input repair_mode_e                              repair_cmd_mode,
    input logic         [   LINE_W-1:0]              repair_cmd_line,
    input line_t                                     repair_cmd_data,
    input logic                                      repair_outstanding,
    input logic                                      repair_done,
    input logic         [NUM_BANKS-1:0]              repair_hold,
    input logic         [  LSECT_W-1:0]              repair_hold_lsect,
    input logic         [NUM_BANKS-1:0]              pe_taken,
    input logic         [NUM_BANKS-1:0]              cmd_lsect_valid,
    input logic         [NUM_BANKS-1:0][LSECT_W-1:0] cmd_lsect,

    // refresh issue and the candidate rule
    input logic                                        start_request,
    input logic                                        auto_refresh,
    input logic                                        refresh_issue,
    input logic           [NUM_BANKS-1:0]              take,
    input logic           [NUM_BANKS-1:0]              queue_head,
    input logic           [NUM_BANKS-1:0]              head_ok,
    input logic           [NUM_BANKS-1:0][PSECT_W-1:0] queue_psect,
    input logic                                        slot_valid,
    input logic                                        slot_queued,
    input logic           [   BANK_W-1:0]              slot_bank,
    input logic           [  PSECT_W-1:0]              slot_sect,
    input logic                                        repair_cmd_queued,
    input logic           [  PSECT_W-1:0]              repair_cmd_psect,
    input logic                                        refresh_end,
    input repair_status_e                              repair_status,
    input logic           [  LSECT_W-1:0]              result_lsect,
    input logic           [NUM_BANKS-1:0]              cand_event,
    input logic           [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    input logic           [NUM_BANKS-1:0][        1:0] cand_kind,

    // response decode, multiplexed and per master
    input logic                                  apb_access,
    input logic                                  bridge_port,
    input logic [RESPONSE_W-1:0]                 muxed_response,
    input logic [           1:0][RESPONSE_W-1:0] master_response
);

  // every check starts one cycle after reset
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // one wait state
  a_pready_first_low :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && psel && penable && $past(
      psel && !penable
  ) |-> !pready)
  else $error("pready high in the first access cycle");

  a_pready_second_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && psel && penable && $past(
      psel && penable
  ) |-> pready)
  else $error("pready low in the second access cycle");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && psel && penable |-> $past(
      psel && !(penable && pready)
  ))
  else $error("APB access phase without a setup phase");

  a_prdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && !(psel && penable) && $past(
      !(psel && penable)
  ) |-> $stable(
      prdata
  ))
  else $error("prdata changed outside an APB access phase");

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && pslverr |-> psel && penable && pready)
  else $error("pslverr outside an access phase");

  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && psel && penable && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("prdata unknown in a read access phase");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !$isunknown(
      {pready, pslverr, irq}
  ))
  else $error("pready, pslverr or irq unknown");

  // ---------------------------------------------------------------------------
  // Bridge
  // ---------------------------------------------------------------------------
  logic bridge_take;

  assign bridge_take = bridge_req_valid && bridge_req_ready;

  a_bridge_ready_with_valid :
  assert property (@(posedge clk) bridge_req_ready |-> bridge_req_valid && rst_n)
  else $error("bridge req_ready without a request or in reset");

  a_bridge_not_in_first_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && bridge_req_ready |-> !(
      psel && penable && $past(psel && !penable)))
  else $error("bridge request taken in the first access cycle of an APB transfer");

  a_bridge_response :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> bridge_rsp_valid == $past(
      bridge_take
  ))
  else $error("bridge response not exactly one cycle after the take");

  a_bridge_taken_soon :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $rose(bridge_req_valid) |->
                   ##[1:2] bridge_req_ready)
  else $error("bridge request not taken within two cycles");

  a_bridge_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) bridge_req_valid && !bridge_req_ready |=>
                   bridge_req_valid && $stable(
      {bridge_req_write, bridge_req_addr, bridge_req_wdata}
  ))
  else $error("bridge request dropped or changed before it was taken");

  a_bridge_off_apb :
  assert property (@(posedge clk) disable iff (!rst_n) bridge_rsp_valid |-> !pready)
  else $error("bridge response in the cycle of an APB response");

  a_bridge_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) bridge_rsp_valid |-> !$isunknown(
      {bridge_rsp_rdata, bridge_rsp_error}
  ))
  else $error("bridge response unknown");

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  a_irq_status :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> irq == |(irq_raw & irq_en))
  else $error("irq differs from the OR of IRQ_STATUS");

  // ---------------------------------------------------------------------------
  // Test mode
  // ---------------------------------------------------------------------------
  a_lock_off :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && test_lock |-> !test_mode)
  else $error("test mode on while locked");

  a_test_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && test_store |-> test_mode && !test_lock)
  else $error("test-mode register written outside test mode");

  a_lock_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $past(
      test_lock
  ) && $past(
      rst_n
  ) |-> test_lock)
  else $error("test lock cleared without reset");

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  a_one_translate :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> $onehot0(pe_translate))
  else $error("two slots use the CAM lookup at once");

  a_raw_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && raw_start |-> !raw_busy)
  else $error("raw read started while busy");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_pe_start :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && pe_start[bank] |->
                     !engine_busy[bank] && bank_ready[bank] && !pe_slot_busy[bank])
    else $error("command issued to busy or not ready bank %0d", bank);

    a_pe_hold :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && cmd_valid[bank] && !cmd_ready[bank] |=>
                     cmd_valid[bank] && $stable(
        cmd_op[bank]
    ) && $stable(
        cmd_addr[bank]
    ) && $stable(
        cmd_data[bank]
    ))
    else $error("command of bank %0d changed before it was taken", bank);

    a_rec_start :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && rec_start[bank] |->
                     !rec_busy[bank] && bank_ready[bank] && !rec_slot_busy[bank])
    else $error("record write issued to busy or not ready bank %0d", bank);

    a_store_start :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && store_start[bank] |->
                     test_mode && trim_table_valid[bank] && trim_rules_ok[bank])
    else $error("store of bank %0d started without a trim table that keeps the rules", bank);
  end

  // ---------------------------------------------------------------------------
  // Margin scan
  // ---------------------------------------------------------------------------
  a_scan_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && scan_start |->
                   !scan_busy && bank_ready[scan_start_bank] && scan_start_votes != 2'd3 &&
                   (scan_start_phys ? test_mode && scan_start_sect < PSECT_W'(PSECT_INFO_BASE) :
                                      scan_start_sect < PSECT_W'(MAIN_SECTORS) &&
                                      !(repair_hold[scan_start_bank] &&
                                        scan_start_sect[LSECT_W-1:0] == repair_hold_lsect)))
  else $error("scan started against a refusal rule");

  a_scan_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && scan_cmd_valid && !scan_cmd_ready |=>
                   scan_cmd_valid && $stable(
      {scan_cmd_bank, scan_cmd_sect, scan_cmd_phys, scan_cmd_votes}
  ))
  else $error("scan command changed before it was taken");

  a_scan_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !(scan_cmd_valid && scan_outstanding))
  else $error("scan command issued while a scan is outstanding");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && scan_abort |=> !scan_abort)
  else $error("scan abort longer than one cycle");

  a_log_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && |log_rdata |->
                   (psel && penable && !pwrite) || bridge_rsp_valid)
  else $error("step log word outside the response to a read");

  // ---------------------------------------------------------------------------
  // Repair
  // ---------------------------------------------------------------------------
  a_repair_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && repair_start |->
                   !repair_busy && bank_ready[repair_start_bank] && !rec_busy[repair_start_bank] &&
                   !rec_error[repair_start_bank] &&
                   repair_start_sect < PSECT_W'(MAIN_SECTORS))
  else $error("repair started against a refusal rule");

  a_auto_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && auto_issue |->
                   auto_repair && cand_valid[auto_bank] && !repair_busy && !repair_start &&
                   bank_ready[auto_bank] && !rec_busy[auto_bank] && !rec_error[auto_bank])
  else $error("candidate issued while automatic repair may not take it");

  a_repair_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && repair_cmd_valid &&
                   !repair_cmd_ready |=> repair_cmd_valid && $stable(
      {repair_cmd_bank, repair_cmd_lsect, repair_cmd_mode, repair_cmd_line, repair_cmd_data}
  ))
  else $error("repair command changed before it was taken");

  a_repair_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |->
                   !(repair_cmd_valid && repair_outstanding))
  else $error("repair command issued while a repair is outstanding");

  a_repair_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && repair_done |->
                   repair_outstanding)
  else $error("repair done without a command taken in an earlier cycle");

  a_repair_cmd_queue_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && repair_cmd_valid &&
                   !repair_cmd_ready |=> $stable(
      {repair_cmd_queued, repair_cmd_psect}
  ))
  else $error("queued refresh command changed before it was taken");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hold
    a_held_command :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && pe_taken[bank] |->
                     !(repair_hold[bank] && cmd_lsect_valid[bank] &&
                       cmd_lsect[bank] == repair_hold_lsect))
    else $error("command of the relocated sector taken by the engine of bank %0d", bank);
  end

  // ---------------------------------------------------------------------------
  // Refresh issue
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] bank_open;
  logic                 cand_issuable;

  assign bank_open     = bank_ready & ~rec_busy & ~rec_error;
  assign cand_issuable = auto_repair && |(cand_valid & bank_open);

  a_refresh_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && refresh_issue |->
                   !start_request && !repair_start && !auto_issue && !cand_issuable &&
                   !repair_busy && auto_refresh)
  else $error("queue head issued before a manual start or an issuable candidate");

  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> $onehot0(take))
  else $error("both queue heads taken in one cycle");

  // the counter unit pops a taken head one cycle late
  a_take_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && (|take) |=> !(|take))
  else $error("queue heads taken in two cycles in a row");

  a_take_issue :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> (|take) == refresh_issue)
  else $error("queue head taken without the slot loading it, or the reverse");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_take
    a_take_head_ok :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && take[bank] |->
                     queue_head[bank] && head_ok[bank])
    else $error("head of bank %0d taken without a checked head", bank);

    a_take_bank_open :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && take[bank] |->
                     bank_ready[bank] && !rec_busy[bank] && !rec_error[bank])
    else $error("refresh issued to bank %0d while it is not open", bank);

    a_take_loads_slot :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && take[bank] |=>
                     slot_valid && slot_queued && slot_bank == BANK_W'(bank) &&
                     slot_sect == $past(
        queue_psect[bank]
    ))
    else $error("head of bank %0d not loaded into the slot at its take", bank);

    // candidate rule of a refresh that ends with a double error
    a_refresh_cand_new :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && refresh_end &&
                     repair_status == REPAIR_UNCORRECTABLE && slot_bank == BANK_W'(bank) &&
                     !cand_valid[bank] && !cand_event[bank] |=>
                     cand_valid[bank] && cand_lsect[bank] == $past(
        result_lsect
    ) && cand_kind[bank] == 2'd2)
    else $error("refresh double error of bank %0d made no candidate", bank);

    a_refresh_cand_kept :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && refresh_end &&
                     slot_bank == BANK_W'(bank) && cand_valid[bank] && !cand_event[bank] |=>
                     $stable(
        cand_lsect[bank]
    ) && $stable(
        cand_kind[bank]
    ))
    else $error("refresh end replaced the valid candidate of bank %0d", bank);
  end

  // ---------------------------------------------------------------------------
  // Response decode
  // ---------------------------------------------------------------------------
  // The hit, error and refusal terms that each unit forms from a master's own
  // request must match the multiplexed decode of the same access.
  a_response_apb :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access |->
                   master_response[0] == muxed_response)
  else $error("APB response decode %b, multiplexed %b", master_response[0], muxed_response);

  a_response_bridge :
  assert property (@(posedge clk) disable iff (!rst_n) bridge_port |->
                   master_response[1] == muxed_response)
  else $error("bridge response decode %b, multiplexed %b", master_response[1], muxed_response);

endmodule

bind cbr_apb_regs cbr_apb_regs_chk u_cbr_apb_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .bridge_req_valid(bridge.req_valid),
    .bridge_req_ready(bridge.req_ready),
    .bridge_req_write(bridge.req_write),
    .bridge_req_addr(bridge.req_addr),
    .bridge_req_wdata(bridge.req_wdata),
    .bridge_rsp_valid(bridge.rsp_valid),
    .bridge_rsp_rdata(bridge.rsp_rdata),
    .bridge_rsp_error(bridge.rsp_error),
    .irq(irq),
    .irq_raw(u_irq.irq_raw),
    .irq_en(u_irq.irq_en),
    .test_mode(test_mode),
    .test_lock(test_lock),
    .test_store        ((u_cmd.u_raw.acc_store && u_cmd.u_raw.acc_hit) ||
                        (|u_cmd.u_rec.rec_start) || u_cmd.u_rec.g_rec[0].table_write ||
                        u_cmd.u_rec.g_rec[1].table_write),
    .pe_start(u_cmd.u_pe.pe_start),
    .pe_slot_busy(u_cmd.u_pe.pe_slot_busy),
    .pe_translate(u_cmd.u_pe.pe_translate),
    .engine_busy(engine_busy),
    .bank_ready(bank_ready),
    .cmd_valid(u_cmd.u_pe.cmd_valid),
    .cmd_ready(u_cmd.u_pe.pe_cmd_ready),
    .cmd_op(u_cmd.u_pe.cmd_op),
    .cmd_addr(u_cmd.u_pe.cmd_addr),
    .cmd_data(u_cmd.u_pe.cmd_data),
    .raw_start(u_cmd.u_raw.raw_start),
    .raw_busy(raw_busy),
    .rec_start(u_cmd.u_rec.rec_start),
    .rec_slot_busy(u_cmd.u_rec.rec_slot_busy),
    .rec_busy(rec_busy),
    .rec_error(rec_flag_error),
    .store_start(u_cmd.u_rec.store_start),
    .trim_table_valid(trim.table_valid),
    .trim_rules_ok(trim.table_ok),
    .scan_start(u_scan.start),
    .scan_busy(u_scan.scan_busy),
    .scan_start_bank(u_scan.next_bank),
    .scan_start_sect(u_scan.next_sect),
    .scan_start_phys(u_scan.next_phys),
    .scan_start_votes(u_scan.next_votes),
    .scan_cmd_valid(bist.cmd_valid),
    .scan_cmd_ready(bist.cmd_ready),
    .scan_cmd_bank(bist.cmd_bank),
    .scan_cmd_sect(bist.cmd_sect),
    .scan_cmd_phys(bist.cmd_phys),
    .scan_cmd_votes(bist.cmd_votes),
    .scan_outstanding(u_scan.outstanding),
    .scan_abort(bist.abort),
    .log_rdata(log_rdata),
    .repair_start(u_repair.start),
    .repair_busy(repair_busy),
    .repair_start_bank(u_repair.next_bank),
    .repair_start_sect(u_repair.next_sect),
    .repair_start_mode(u_repair.next_mode),
    .auto_issue(u_repair.auto_issue),
    .auto_bank(u_repair.auto_bank),
    .auto_repair(u_repair.auto_repair),
    .cand_valid(u_repair.cand_valid),
    .repair_cmd_valid(repair.cmd_valid),
    .repair_cmd_ready(repair.cmd_ready),
    .repair_cmd_bank(repair.cmd_bank),
    .repair_cmd_lsect(repair.cmd_lsect),
    .repair_cmd_mode(repair.cmd_mode),
    .repair_cmd_line(repair.cmd_line),
    .repair_cmd_data(repair.cmd_data),
    .repair_outstanding(u_repair.slot_outstanding),
    .repair_done(repair.done),
    .repair_hold(repair_hold),
    .repair_hold_lsect(repair_hold_lsect),
    .pe_taken(u_cmd.u_pe.pe_taken),
    .cmd_lsect_valid(u_cmd.u_pe.cmd_lsect_valid),
    .cmd_lsect(u_cmd.u_pe.cmd_lsect),
    .start_request(u_repair.start_request),
    .auto_refresh(auto_refresh),
    .refresh_issue(u_repair.refresh_issue),
    .take({refresh_1.take, refresh_0.take}),
    .queue_head(u_repair.queue_head),
    .head_ok(u_repair.queue_ok),
    .queue_psect(u_repair.queue_psect),
    .slot_valid(u_repair.slot_valid),
    .slot_queued(u_repair.slot_queued),
    .slot_bank(u_repair.slot_bank),
    .slot_sect(u_repair.slot_sect),
    .repair_cmd_queued(repair.cmd_queued),
    .repair_cmd_psect(repair.cmd_psect),
    .refresh_end(refresh_end),
    .repair_status(repair.status),
    .result_lsect(repair.result_lsect),
    .cand_event(u_repair.pe_cand_event |
                (u_repair.scan_cand_event & {NUM_BANKS{!u_repair.scan_cand_weak || u_repair.auto_repair}})),
    .cand_lsect(u_repair.cand_lsect),
    .cand_kind(u_repair.cand_kind),
    .apb_access(apb_access),
    .bridge_port(u_port.bridge_take),
    .muxed_response({
      u_cmd.u_raw.acc_hit,
      u_cmd.u_raw.acc_error,
      u_cmd.u_rec.acc_hit,
      u_cmd.u_rec.acc_error,
      u_repair.acc_hit,
      u_repair.acc_error,
      u_cmd.u_pe.pe_refuse,
      u_scan.start_refuse
    }),
    .master_response({
      {
        u_cmd.u_raw.master_hit[1],
        u_cmd.u_raw.master_error[1],
        u_cmd.u_rec.master_hit[1],
        u_cmd.u_rec.master_error[1],
        u_repair.master_hit[1],
        u_repair.master_error[1],
        u_cmd.u_pe.g_response[1].refuse,
        u_scan.master_refuse[1]
      },
      {
        u_cmd.u_raw.master_hit[0],
        u_cmd.u_raw.master_error[0],
        u_cmd.u_rec.master_hit[0],
        u_cmd.u_rec.master_error[0],
        u_repair.master_hit[0],
        u_repair.master_error[0],
        u_cmd.u_pe.g_response[0].refuse,
        u_scan.master_refuse[0]
      }
    })
);
