// =============================================================================
// cbr_patrol_chk.sv : request, cursor and skip rules of the patrol
// =============================================================================

module cbr_patrol_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration
    input logic               enable,
    input logic               start_now,
    input logic [ IDLE_W-1:0] idle_threshold,
    input logic [RETRY_W-1:0] retries,

    // bank state and sectors to skip
    input logic [NUM_BANKS-1:0]              host_access,
    input logic [NUM_BANKS-1:0]              bank_ready,
    input logic [NUM_BANKS-1:0]              cand_valid,
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    input logic [NUM_BANKS-1:0]              repair_hold,
    input logic [  LSECT_W-1:0]              repair_hold_lsect,

    // scan port
    input logic                       req_valid,
    input logic                       req_taken,
    input logic         [ BANK_W-1:0] req_bank,
    input logic         [LSECT_W-1:0] req_lsect,
    input vote_e                      req_votes,
    input logic                       abort,
    input logic                       user_busy,
    input logic                       results_held,
    input logic                       done,
    input scan_status_e               status,
    input logic                       preempted,
    input logic                       running,

    // cursors
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] round_first,
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] round_last,
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor,
    input logic [NUM_BANKS-1:0]              bank_done,
    input logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count,

    // events and state
    input logic               round_done_event,
    input logic [ROUND_W-1:0] rounds,
    input logic               active,
    input logic               held_flag
);

  // every check starts one cycle after reset
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Inputs of the issue cycle
  // ---------------------------------------------------------------------------
  // A request rises one cycle after its decision, so the rules below compare
  // it with the inputs of the cycle before.
  logic [NUM_BANKS-1:0]              cand_valid_q;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect_q;
  logic [NUM_BANKS-1:0]              repair_hold_q;
  logic [  LSECT_W-1:0]              repair_hold_lsect_q;
  logic [NUM_BANKS-1:0]              repair_hold_qq;
  logic [  LSECT_W-1:0]              repair_hold_lsect_qq;
  logic [NUM_BANKS-1:0]              bank_ready_q;
  logic                              enable_q;
  logic                              start_now_q;
  logic                              user_busy_q;
  logic                              outstanding_q;
  logic [   IDLE_W-1:0]              threshold_q;
  logic [   IDLE_W-1:0]              threshold_qq;

  always_ff @(posedge clk) begin
    cand_valid_q         <= cand_valid;
    cand_lsect_q         <= cand_lsect;
    repair_hold_q        <= repair_hold;
    repair_hold_lsect_q  <= repair_hold_lsect;
    repair_hold_qq       <= repair_hold_q;
    repair_hold_lsect_qq <= repair_hold_lsect_q;
    bank_ready_q         <= bank_ready;
    enable_q             <= enable;
    start_now_q          <= start_now;
    user_busy_q          <= user_busy;
    outstanding_q        <= req_valid || running;
    threshold_q          <= idle_threshold;
    threshold_qq         <= threshold_q;
  end

  // Cycles since the last host access strobe of each bank, counted apart
  // from the design.
  logic [NUM_BANKS-1:0][IDLE_W-1:0] quiet;
  logic [NUM_BANKS-1:0][IDLE_W-1:0] quiet_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_quiet
    always_ff @(posedge clk) begin
      if (!rst_n || host_access[bank]) begin
        quiet[bank] <= '0;
      end else if (!(&quiet[bank])) begin
        quiet[bank] <= quiet[bank] + 1'b1;
      end
      quiet_q[bank] <= quiet[bank];
    end
  end

  logic req_valid_q;
  logic request_rise;

  always_ff @(posedge clk) req_valid_q <= req_valid;

  assign request_rise = req_valid && !req_valid_q;

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && !req_taken && !done |=>
                   req_valid && $stable(
      {req_bank, req_lsect, req_votes}
  ))
  else $error("patrol request changed or dropped before it was taken or ended");

  a_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !(req_valid && running))
  else $error("patrol request while a patrol scan runs");

  a_fresh_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && request_rise |->
                   !outstanding_q && !user_busy_q && enable_q && bank_ready_q[req_bank])
  else $error("patrol request while busy, disabled or with the bank not ready");

  a_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_taken |-> req_valid && !done)
  else $error("patrol request taken while not valid or in the cycle it ended");

  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |-> req_valid || running)
  else $error("patrol scan ended with none outstanding");

  a_votes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid |-> req_votes != 2'd3)
  else $error("patrol request with an invalid vote count");

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && abort && !done |=> abort)
  else $error("patrol abort dropped before the scan ended");

  a_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && (req_valid || running) && !enable |->
                   abort)
  else $error("patrol scan outstanding while disabled and not aborted");

  a_abort_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && abort |-> req_valid || running)
  else $error("patrol abort with no scan outstanding");

  // ---------------------------------------------------------------------------
  // Held register scan results
  // ---------------------------------------------------------------------------
  a_held_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && results_held |->
                   !req_valid && !running)
  else $error("patrol scan outstanding while register scan results are held");

  a_held_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |->
                   held_flag == (active && results_held))
  else $error("PATROL_STATUS.HELD differs from the hold of an active patrol");

  // ---------------------------------------------------------------------------
  // Idle wait and skips
  // ---------------------------------------------------------------------------
  a_idle_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $past(
      rst_n_q
  ) && request_rise && !start_now_q |-> quiet_q[req_bank] >= threshold_qq)
  else $error("patrol request before the idle threshold of bank %0d", req_bank);

  // The patrol sees a hold one cycle past its release, so a request rises
  // at the earliest two cycles after the last held cycle.
  logic request_held;
  logic request_candidate;

  assign request_held = (repair_hold_q[req_bank] && repair_hold_lsect_q == req_lsect) ||
                        (repair_hold_qq[req_bank] && repair_hold_lsect_qq == req_lsect);
  assign request_candidate = cand_valid[req_bank] && cand_lsect[req_bank] == req_lsect;

  a_no_skipped_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $past(
      rst_n_q
  ) && request_rise |-> !(cand_valid_q[req_bank] && cand_lsect_q[req_bank] == req_lsect) &&
      !request_held)
  else $error("patrol request of a candidate or a held sector");

  // A refresh that ends UNCORRECTABLE makes its sector the candidate in the
  // cycle after the release, and no scan may start on it then.
  a_candidate_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $past(
      rst_n_q
  ) && request_rise && request_candidate |-> !request_held)
  else $error("patrol request of a sector that became the candidate as its hold ended");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_cursor
    a_cursor_range :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && enable && !bank_done[bank] |->
                     round_first[bank] <= cursor[bank] && cursor[bank] <= round_last[bank])
    else $error("patrol cursor of bank %0d outside its range", bank);
  end

  // ---------------------------------------------------------------------------
  // Holds after the first request
  // ---------------------------------------------------------------------------
  // A hold skips the cursor's sector only until its first request, and a
  // candidate skips it whenever no scan of the bank is outstanding. The
  // requests are tracked here from the port, apart from the design.
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor_q;
  logic [NUM_BANKS-1:0]              bank_done_q;
  logic [NUM_BANKS-1:0]              seen_q;
  logic [NUM_BANKS-1:0]              moved;
  logic [NUM_BANKS-1:0]              seen;
  logic [NUM_BANKS-1:0]              own_outstanding;
  logic [NUM_BANKS-1:0]              cand_match;
  logic [NUM_BANKS-1:0]              held_match;
  logic [NUM_BANKS-1:0]              resting;
  logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count_q;
  logic [NUM_BANKS-1:0]              own_done_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hold
    assign moved[bank] = cursor[bank] != cursor_q[bank] || bank_done[bank] != bank_done_q[bank];
    assign seen[bank] = seen_q[bank] && !moved[bank];
    assign own_outstanding[bank] = (req_valid || running) && req_bank == BANK_W'(bank);
    assign cand_match[bank] = cand_valid[bank] && cand_lsect[bank] == cursor[bank];
    assign held_match[bank] = (repair_hold[bank] && repair_hold_lsect == cursor[bank]) ||
                              (repair_hold_q[bank] && repair_hold_lsect_q == cursor[bank]);
    assign resting[bank] = rst_n_q && enable && !bank_done[bank] && !own_outstanding[bank];

    always_ff @(posedge clk) begin
      cursor_q[bank]      <= cursor[bank];
      bank_done_q[bank]   <= bank_done[bank];
      retry_count_q[bank] <= retry_count[bank];
      own_done_q[bank]    <= done && req_bank == BANK_W'(bank);
      if (!rst_n || !enable) begin
        seen_q[bank] <= 1'b0;
      end else begin
        seen_q[bank] <= seen[bank] || (request_rise && req_bank == BANK_W'(bank));
      end
    end

    a_candidate_skip :
    assert property (@(posedge clk) disable iff (!rst_n) resting[bank] && cand_match[bank] |=>
                     cursor[bank] != $past(
        cursor[bank]
    ) || bank_done[bank])
    else $error("patrol cursor of bank %0d stayed on a candidate", bank);

    a_first_hold_skip :
    assert property (@(posedge clk) disable iff (!rst_n) resting[bank] && held_match[bank] &&
                     !seen[bank] |=> cursor[bank] != $past(
        cursor[bank]
    ) || bank_done[bank])
    else $error("patrol cursor of bank %0d stayed on a sector held before its request", bank);

    a_hold_wait :
    assert property (@(posedge clk) disable iff (!rst_n) resting[bank] && held_match[bank] &&
                     seen[bank] && !cand_match[bank] |=>
                     cursor[bank] == $past(
        cursor[bank]
    ) && !bank_done[bank])
    else $error("patrol skipped a held sector of bank %0d after its request", bank);

    // the count changes only at an end of the bank's scan or a cursor move
    a_retry_kept :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && enable_q && !own_done_q[bank] &&
                     !moved[bank] |-> retry_count[bank] == retry_count_q[bank])
    else $error("patrol retry count of bank %0d changed while the cursor rested", bank);

    // a swap abort ends while the sector is still held
    a_swap_retry :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && !preempted && !abort &&
                     enable && req_bank == BANK_W'(bank) && status == SCAN_ABORTED &&
                     repair_hold[bank] && repair_hold_lsect == req_lsect &&
                     retry_count[bank] < retries |=>
                     !enable || (cursor[bank] == $past(
        cursor[bank]
    ) && !bank_done[bank] && retry_count[bank] == $past(
        retry_count[bank]
    ) + 1'b1))
    else $error("patrol scan of bank %0d aborted by a swap was not a counted retry", bank);
  end

  a_request_cursor :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && request_rise |->
                   !bank_done[req_bank] && cursor[req_bank] == req_lsect)
  else $error("patrol request of a sector other than the cursor's");

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------
  a_round_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && round_done_event |-> rounds != '0)
  else $error("round ended without a count");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !$isunknown(
      {req_valid, abort, round_done_event}
  ))
  else $error("patrol request, abort or round event unknown");

endmodule

bind cbr_patrol cbr_patrol_chk u_cbr_patrol_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable           (enable),
    .start_now        (start_now),
    .idle_threshold   (idle_threshold),
    .retries          (retries),
    .host_access      (host_access),
    .bank_ready       (bank_ready),
    .cand_valid       (cand_valid),
    .cand_lsect       (cand_lsect),
    .repair_hold      (repair_hold),
    .repair_hold_lsect(repair_hold_lsect),
    .req_valid        (scan.req_valid),
    .req_taken        (scan.req_taken),
    .req_bank         (scan.req_bank),
    .req_lsect        (scan.req_lsect),
    .req_votes        (scan.req_votes),
    .abort            (scan.abort),
    .user_busy        (scan.user_busy),
    .results_held     (scan.results_held),
    .done             (scan.done),
    .status           (scan.status),
    .preempted        (scan.preempted),
    .running          (running),
    .round_first      (round_first_cur),
    .round_last       (round_last_cur),
    .cursor           (cursor_cur),
    .bank_done        (bank_done_cur),
    .retry_count      (retry_count_cur),
    .round_done_event (round_done_event),
    .rounds           (rounds),
    .active           (active),
    .held_flag        (held_flag)
);
