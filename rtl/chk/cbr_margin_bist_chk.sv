// =============================================================================
// cbr_margin_bist_chk.sv : margin scan engine assertions and bind
// =============================================================================

module cbr_margin_bist_chk
  import cbr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input ref_t      [NUM_BANKS-1:0] bank_nominal,
    input ecc_mode_e [NUM_BANKS-1:0] bank_mode,

    // command and results
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input logic         [    BANK_W-1:0] cmd_bank,
    input logic                          busy,
    input logic                          done,
    input scan_status_e                  status,
    input logic                          weak_sector,
    input logic         [   PSECT_W-1:0] psect,
    input logic         [SCAN_EDGES-1:0] edge_found,
    input logic         [SCAN_EDGES-1:0] edge_at_nominal,
    input edge_t        [SCAN_EDGES-1:0] edge_position,
    input margin_t      [SCAN_EDGES-1:0] edge_margin,
    input margin_t                       limit_program,
    input margin_t                       limit_erase,
    input logic         [  SCAN_LOG_W:0] log_count,

    // bank ports
    input logic      [NUM_BANKS-1:0] req_valid,
    input logic      [NUM_BANKS-1:0] req_ready,
    input bank_op_e  [NUM_BANKS-1:0] req_op,
    input maddr_t    [NUM_BANKS-1:0] req_addr,
    input ref_t      [NUM_BANKS-1:0] req_ref,
    input vote_e     [NUM_BANKS-1:0] req_votes,
    input codeword_t [NUM_BANKS-1:0] req_mask,
    input logic      [NUM_BANKS-1:0] req_pair,
    input logic      [NUM_BANKS-1:0] rsp_valid,

    // search steps
    input logic next_valid,
    input logic next_pass,
    input ref_t next_code
);

  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned PASS_COUNT_W = 6;
  localparam int unsigned LOG_MAX = 1 + 2 * SIDE_PASSES_MAX;

  // ---------------------------------------------------------------------------
  // Scan shadow
  // ---------------------------------------------------------------------------
  logic                                              accept;
  logic                                              accept_q;
  logic        [      BANK_W-1:0]                    bank;
  ref_t                                              nominal;
  margin_t                                           limit_program_q;
  margin_t                                           limit_erase_q;
  logic        [   NUM_BANKS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic        [PASS_COUNT_W-1:0]                    program_passes;
  logic        [PASS_COUNT_W-1:0]                    erase_passes;
  logic                                              search_step;
  logic                                              golden_pass;
  logic                                              pair_sector;
  logic signed [      EDGE_W+1:0]                    nominal_position;

  assign accept      = cmd_valid && cmd_ready;
  assign search_step = next_valid && next_pass;

  // The nominal code after the start edge is the registered code of the
  // following cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) accept_q <= 1'b0;
    else accept_q <= accept;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) nominal <= '0;
    else if (accept_q) nominal <= bank_nominal[bank];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank            <= '0;
      limit_program_q <= '0;
      limit_erase_q   <= '0;
      program_passes  <= '0;
      erase_passes    <= '0;
    end else if (accept) begin
      bank            <= cmd_bank;
      limit_program_q <= limit_program;
      limit_erase_q   <= limit_erase;
      program_passes  <= '0;
      erase_passes    <= '0;
    end else if (search_step) begin
      if (next_code > nominal) program_passes <= program_passes + 1'b1;
      else erase_passes <= erase_passes + 1'b1;
    end
  end

  // The golden pass runs from the start to the first search step.
  always_ff @(posedge clk) begin
    if (!rst_n) golden_pass <= 1'b0;
    else if (accept) golden_pass <= 1'b1;
    else if (search_step) golden_pass <= 1'b0;
  end

  assign pair_sector = (bank_mode[bank] == MODE_BCH) && (psect < PSECT_W'(PSECT_INFO_BASE));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_outstanding
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[b] <= '0;
      end else begin
        outstanding[b] <= outstanding[b] + OUTSTANDING_W'(req_valid[b] && req_ready[b]) -
            OUTSTANDING_W'(rsp_valid[b]);
      end
    end
  end

  assign nominal_position = (EDGE_W + 2)'({nominal, FRAC_W'(0)});

  // Every check also needs rst_n high in the previous cycle, because $past,
  // $fell and |=> would otherwise look at values from before a reset edge.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Command handshake
  // ---------------------------------------------------------------------------
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && cmd_ready |-> !busy)
  else $error("cmd_ready while busy");

  a_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && accept |=> busy)
  else $error("busy not raised after an accepted scan");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |=> !done)
  else $error("done longer than one cycle");

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |-> !busy && $past(busy))
  else $error("done without a scan ending");

  a_busy_falls_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $fell(busy) |-> done)
  else $error("busy dropped without done");

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && !done |-> $stable(status))
  else $error("status changed outside done");

  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> log_count <= (SCAN_LOG_W + 1)'(LOG_MAX))
  else $error("more step log entries than passes allowed");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !$isunknown(
      {
        cmd_ready,
        busy,
        done,
        status,
        weak_sector,
        edge_found,
        edge_at_nominal,
        log_count,
        req_valid
      }
  ))
  else $error("scan control output unknown after reset");

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[b] && !req_ready[b] |=>
        req_valid[b] && $stable(
        req_addr[b]
    ) && $stable(
        req_ref[b]
    ) && $stable(
        req_votes[b]
    ) && $stable(
        req_pair[b]
    ))
    else $error("bank %0d request dropped or changed before it was accepted", b);

    a_req_scanned_bank :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[b] |-> bank == BANK_W'(b))
    else $error("request to bank %0d, which is not scanned", b);

    a_idle_port_constant :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && bank != BANK_W'(b) |-> !req_valid[b] &&
        req_op[b] == OP_READ && req_addr[b] == '0 && req_ref[b] == '0 && req_votes[b] == VOTE_1 &&
        req_mask[b] == '0 && !req_pair[b])
    else $error("port of bank %0d not idle while the other bank is scanned", b);

    a_req_busy :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[b] |-> busy)
    else $error("bank %0d request outside a scan", b);

    a_req_read :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[b] |->
        req_op[b] == OP_READ && req_mask[b] == '0 && req_addr[b].psect == psect)
    else $error("bank %0d request other than a read of the scanned sector", b);

    a_pair_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[b] && req_pair[b] |->
        bank_mode[b] == MODE_BCH && req_addr[b].psect < PSECT_W'(PSECT_INFO_BASE) &&
        !req_addr[b].line[0])
    else $error("bank %0d pair request off an even line of a BCH main or spare sector", b);

    a_pair_golden :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[b] && pair_sector |->
        req_pair[b] == golden_pass)
    else $error("bank %0d BCH sector read as a pair outside the golden pass or as a line in it", b);

    // The engine keeps line 2k + 1 of a pair in its response stage for one
    // more cycle, so it relies on this spacing of the bank.
    a_pair_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && rsp_valid[b] && golden_pass &&
        pair_sector |=> !rsp_valid[b])
    else $error("bank %0d response in the cycle after a pair response", b);

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && rsp_valid[b] |-> outstanding[b] != '0)
    else $error("bank %0d response with no request outstanding", b);

    a_done_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |->
        !req_valid[b] && outstanding[b] == '0)
    else $error("scan ended with a bank %0d request in flight", b);
  end

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------
  a_program_passes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |->
      program_passes <= PASS_COUNT_W'(SIDE_PASSES_MAX))
  else $error("more program-side passes than allowed");

  a_erase_passes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |->
      erase_passes <= PASS_COUNT_W'(SIDE_PASSES_MAX))
  else $error("more erase-side passes than allowed");

  a_sides_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && search_step && erase_passes != '0 |->
      next_code < nominal)
  else $error("program-side pass after the erase side began");

  a_step_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && next_valid |-> busy)
  else $error("search step outside a scan");

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < SCAN_EDGES; e++) begin : g_edge
    localparam bit ERASE_SIDE = (e >= 2);

    logic signed [EDGE_W+1:0] position;
    logic signed [EDGE_W+1:0] expected_margin;

    assign position = (EDGE_W + 2)'({1'b0, edge_position[e]});
    assign expected_margin = ERASE_SIDE ? nominal_position - position : position - nominal_position;

    a_at_nominal :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && edge_at_nominal[e] |->
        edge_found[e] && position == nominal_position && edge_margin[e] == '0)
    else $error("edge %0d at nominal with a position or margin", e);

    a_found_side :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && edge_found[e] |->
        expected_margin >= 0 && (EDGE_W + 2)'(edge_margin[e]) == expected_margin)
    else $error("edge %0d found off its side of nominal or with a wrong margin", e);

    a_not_found_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && !edge_found[e] |->
        !edge_at_nominal[e] && edge_position[e] == '0 && edge_margin[e] == '0)
    else $error("edge %0d not found but carries a result", e);

    a_aborted_empty :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status != SCAN_OK |->
        !edge_found[e])
    else $error("edge %0d reported by a scan that did not finish", e);
  end

  logic weak_expected;

  always_comb begin
    weak_expected = 1'b0;
    for (int e = 0; e < SCAN_EDGES; e++) begin
      if (edge_found[e] && edge_margin[e] < ((e >= 2) ? limit_erase_q : limit_program_q)) begin
        weak_expected = 1'b1;
      end
    end
  end

  a_weak :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |-> weak_sector == weak_expected)
  else $error("weak flag differs from the margins and limits");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_scan_ok :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == SCAN_OK);
  c_scan_weak :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && weak_sector);
  c_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == SCAN_UNCORRECTABLE);
  c_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == SCAN_ABORTED);
  c_settle_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == SCAN_SETTLE_TIMEOUT);
  c_at_nominal :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && edge_at_nominal != '0);
  c_not_found :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == SCAN_OK &&
      edge_found != '1);
  c_pair_read :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid[bank] && req_ready[bank] &&
      req_pair[bank]);
  c_pair_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && pair_sector &&
      status == SCAN_UNCORRECTABLE);
  c_reads_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && outstanding[bank] > OUTSTANDING_W'(1));

endmodule

bind cbr_margin_bist cbr_margin_bist_chk u_margin_bist_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bank_nominal   (bank_nominal),
    .bank_mode      (bank_mode),
    .cmd_valid      (cmd.cmd_valid),
    .cmd_ready      (cmd.cmd_ready),
    .cmd_bank       (cmd.cmd_bank),
    .busy           (cmd.busy),
    .done           (cmd.done),
    .status         (cmd.status),
    .weak_sector    (cmd.weak_sector),
    .psect          (cmd.psect),
    .edge_found     (cmd.edge_found),
    .edge_at_nominal(cmd.edge_at_nominal),
    .edge_position  (cmd.edge_position),
    .edge_margin    (cmd.edge_margin),
    .limit_program  (cmd.limit_program),
    .limit_erase    (cmd.limit_erase),
    .log_count      (cmd.log_count),
    .req_valid      ({rd_1.req_valid, rd_0.req_valid}),
    .req_ready      ({rd_1.req_ready, rd_0.req_ready}),
    .req_op         ({rd_1.req_op, rd_0.req_op}),
    .req_addr       ({rd_1.req_addr, rd_0.req_addr}),
    .req_ref        ({rd_1.req_ref, rd_0.req_ref}),
    .req_votes      ({rd_1.req_votes, rd_0.req_votes}),
    .req_mask       ({rd_1.req_mask, rd_0.req_mask}),
    .req_pair       ({rd_1.req_pair, rd_0.req_pair}),
    .rsp_valid      ({rd_1.rsp_valid, rd_0.rsp_valid}),
    .next_valid     (next_valid),
    .next_pass      (next_pass),
    .next_code      (next_code)
);
