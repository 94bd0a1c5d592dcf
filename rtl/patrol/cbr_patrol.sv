// =============================================================================
// cbr_patrol.sv : idle-time patrol scan scheduler
// =============================================================================

module cbr_patrol
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    // register access, write committed in the request cycle
    input  logic              acc_valid,
    input  logic              acc_write,
    input  logic [ADDR_W-1:2] acc_addr,
    input  logic [      31:0] acc_wdata,
    input  logic [       3:0] acc_strb,
    output logic              acc_hit,
    output logic [      31:0] acc_rdata,
    output logic              acc_error,

    // bank state
    input logic [NUM_BANKS-1:0] host_access,
    input logic [NUM_BANKS-1:0] bank_ready,

    // sectors to skip
    input logic [NUM_BANKS-1:0]              cand_valid,
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    input logic [NUM_BANKS-1:0]              repair_hold,
    input logic [  LSECT_W-1:0]              repair_hold_lsect,

    // scan requests
    cbr_patrol_if.patrol scan,

    // state and events
    output logic active,
    output logic round_done_event
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam logic [5:0] PATROL_WINDOW = 6'b100100;  // 0x900 to 0x93f
  localparam logic [3:0] CTRL_INDEX = 4'd0;
  localparam logic [3:0] IDLE_INDEX = 4'd1;
  localparam logic [3:0] RANGE_INDEX = 4'd2;
  localparam logic [3:0] STATUS_INDEX = 4'd4;
  localparam logic [3:0] ROUNDS_INDEX = 4'd5;
  localparam logic [3:0] WEAK_INDEX = 4'd6;
  localparam logic [3:0] MARGIN_INDEX = 4'd7;
  localparam logic [3:0] SKIP_INDEX = 4'd9;

  // field positions
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_START_NOW_BIT = 1;
  localparam int unsigned CTRL_VOTES_LSB = 4;
  localparam int unsigned CTRL_RETRIES_LSB = 8;
  localparam int unsigned RANGE_LAST_LSB = 16;
  localparam int unsigned STATUS_BANK_BIT = 12;
  localparam int unsigned STATUS_SCANNING_BIT = 16;
  localparam int unsigned STATUS_ACTIVE_BIT = 17;
  localparam int unsigned STATUS_RETRY_LSB = 20;
  localparam int unsigned STATUS_HELD_BIT = 24;
  localparam int unsigned WEAK_BANK_BIT = 12;
  localparam int unsigned WEAK_FOUND_LSB = 16;
  localparam int unsigned WEAK_VALID_BIT = 31;
  localparam int unsigned MARGIN_HIGH_LSB = 16;
  localparam int unsigned SKIP_BANK_BIT = 12;
  localparam int unsigned SKIP_STATUS_LSB = 16;
  localparam int unsigned SKIP_COUNT_LSB = 24;
  localparam int unsigned SKIP_COUNT_W = 8;
  localparam logic [1:0] VOTES_INVALID = 2'd3;
  localparam logic [LSECT_W-1:0] RANGE_LAST_RESET = LSECT_W'(MAIN_SECTORS - 1);

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              acc_store;
  logic              window_hit;
  logic [       3:0] index;
  logic [BANK_W-1:0] range_bank;

  assign window_hit = acc_addr[11:6] == PATROL_WINDOW;
  assign index      = acc_addr[5:2];
  assign range_bank = acc_addr[2];

  // ---------------------------------------------------------------------------
  // Control, idle threshold and ranges
  // ---------------------------------------------------------------------------
  logic                              enable;
  logic                              start_now;
  logic [          1:0]              votes;
  logic [  RETRY_W-1:0]              retries;
  logic [   IDLE_W-1:0]              idle_threshold;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] range_first;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] range_last;

  logic [         31:0]              ctrl_word;
  logic [         31:0]              range_word;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         31:0]              ctrl_merged;  // only the field bits are kept
  logic [         31:0]              idle_merged;
  logic [         31:0]              range_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              ctrl_access;
  logic                              ctrl_write;
  logic                              ctrl_refuse;
  logic                              enable_rise;
  logic                              disable_write;

  always_comb begin
    ctrl_word                            = '0;
    ctrl_word[CTRL_ENABLE_BIT]           = enable;
    ctrl_word[CTRL_START_NOW_BIT]        = start_now;
    ctrl_word[CTRL_VOTES_LSB+:2]         = votes;
    ctrl_word[CTRL_RETRIES_LSB+:RETRY_W] = retries;

    range_word                           = '0;
    range_word[LSECT_W-1:0]              = range_first[range_bank];
    range_word[RANGE_LAST_LSB+:LSECT_W]  = range_last[range_bank];
  end

  assign ctrl_merged = merge(ctrl_word, acc_wdata, acc_strb);
  assign idle_merged = merge(32'(idle_threshold), acc_wdata, acc_strb);
  assign range_merged = merge(range_word, acc_wdata, acc_strb);
  assign ctrl_access = acc_valid && acc_write && window_hit && index == CTRL_INDEX;
  assign ctrl_refuse = ctrl_access && ctrl_merged[CTRL_VOTES_LSB+:2] == VOTES_INVALID;
  // The vote check of PATROL_CTRL is the only refusal of a writable register
  // here, so the stores leave out the rest of the error tree.
  assign acc_store = acc_valid && acc_write && !ctrl_refuse;
  assign ctrl_write = acc_store && window_hit && index == CTRL_INDEX;
  assign enable_rise = ctrl_write && !enable && ctrl_merged[CTRL_ENABLE_BIT];
  assign disable_write = ctrl_write && enable && !ctrl_merged[CTRL_ENABLE_BIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable         <= 1'b0;
      start_now      <= 1'b0;
      votes          <= '0;
      retries        <= PATROL_RETRIES_RESET;
      idle_threshold <= IDLE_THRESHOLD_RESET;
      range_first    <= '0;
      range_last     <= {NUM_BANKS{RANGE_LAST_RESET}};
    end else if (acc_store && window_hit) begin
      if (index == CTRL_INDEX) begin
        enable    <= ctrl_merged[CTRL_ENABLE_BIT];
        start_now <= ctrl_merged[CTRL_START_NOW_BIT];
        votes     <= ctrl_merged[CTRL_VOTES_LSB+:2];
        retries   <= ctrl_merged[CTRL_RETRIES_LSB+:RETRY_W];
      end
      if (index == IDLE_INDEX) begin
        idle_threshold <= idle_merged[IDLE_W-1:0];
      end
      if (index[3:1] == RANGE_INDEX[3:1]) begin
        range_first[range_bank] <= range_merged[LSECT_W-1:0];
        range_last[range_bank]  <= range_merged[RANGE_LAST_LSB+:LSECT_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle counters
  // ---------------------------------------------------------------------------
  // The compare is registered, so a bank counts as idle one cycle after its
  // counter reaches the threshold.
  logic [NUM_BANKS-1:0][IDLE_W-1:0] idle_count;
  logic [NUM_BANKS-1:0]             idle_reached;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_idle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle_count[bank]   <= '0;
        idle_reached[bank] <= 1'b0;
      end else begin
        if (host_access[bank]) begin
          idle_count[bank] <= '0;
        end else if (!(&idle_count[bank])) begin
          idle_count[bank] <= idle_count[bank] + 1'b1;
        end
        idle_reached[bank] <= !host_access[bank] && idle_count[bank] >= idle_threshold;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request state
  // ---------------------------------------------------------------------------
  logic               req_valid;
  logic [ BANK_W-1:0] req_bank;
  logic [LSECT_W-1:0] req_lsect;
  logic [        1:0] req_votes;
  logic               running;
  logic               aborting;
  logic               outstanding;
  logic [ BANK_W-1:0] last_bank;
  logic               issue_ready;
  logic               issue;
  logic [ BANK_W-1:0] issue_bank;

  assign outstanding = req_valid || running;

  // ---------------------------------------------------------------------------
  // Cursors and skips
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][LSECT_W-1:0] round_first;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] round_last;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor;
  logic [NUM_BANKS-1:0]              bank_done;
  logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count;
  logic [NUM_BANKS-1:0]              range_empty;
  logic [NUM_BANKS-1:0]              new_range_empty;
  logic                              round_empty;
  logic [NUM_BANKS-1:0]              requested;
  logic [NUM_BANKS-1:0]              cand_match;
  logic [NUM_BANKS-1:0]              held_match;
  logic [NUM_BANKS-1:0]              skip;
  logic [NUM_BANKS-1:0]              eligible;
  logic                              round_end;
  logic                              round_start;

  // The round that ENABLE starts is loaded one cycle after the write, off the
  // path of the APB select. In that cycle the state below is taken from the
  // ranges as if it had been loaded, so nothing sees the delay. In the same
  // way the outcome of a scan end is kept beside the state without it, and
  // end_take picks one of them in the next cycle (see Scan end).
  logic                              start_pending;
  logic                              end_take;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor_alt;
  logic [NUM_BANKS-1:0]              bank_done_alt;
  logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count_alt;
  logic [NUM_BANKS-1:0]              requested_alt;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] round_first_cur;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] round_last_cur;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor_cur;
  logic [NUM_BANKS-1:0]              bank_done_cur;
  logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count_cur;
  logic [NUM_BANKS-1:0]              requested_cur;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pending <= 1'b0;
    end else begin
      start_pending <= enable_rise;
    end
  end

  assign round_first_cur = start_pending ? range_first : round_first;
  assign round_last_cur = start_pending ? range_last : round_last;
  assign cursor_cur = start_pending ? range_first : end_take ? cursor_alt : cursor;
  assign bank_done_cur = start_pending ? new_range_empty : end_take ? bank_done_alt : bank_done;
  assign retry_count_cur = start_pending ? '0 : end_take ? retry_count_alt : retry_count;
  assign requested_cur = start_pending ? '0 : end_take ? requested_alt : requested;

  // The patrol takes a hold to last one cycle past the release. A refresh
  // that ends UNCORRECTABLE makes its sector the candidate only in the cycle
  // after the engine lets go, and a retry requested in between would scan it.
  logic [NUM_BANKS-1:0] hold_last;
  logic [  LSECT_W-1:0] hold_last_lsect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_last       <= '0;
      hold_last_lsect <= '0;
    end else begin
      hold_last       <= repair_hold;
      hold_last_lsect <= repair_hold_lsect;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign range_empty[bank] = round_first_cur[bank] > round_last_cur[bank];
    assign new_range_empty[bank] = range_first[bank] > range_last[bank];

    assign cand_match[bank] = cand_valid[bank] && cand_lsect[bank] == cursor_cur[bank];
    assign held_match[bank] = (repair_hold[bank] && repair_hold_lsect == cursor_cur[bank]) ||
                              (hold_last[bank] && hold_last_lsect == cursor_cur[bank]);

    // A hold skips the sector only until its first request. After that the
    // request waits for the release, so an aborted scan is retried however
    // long the hold outlasts the swap. A sector with a request in flight is
    // left to the end of its scan.
    assign skip[bank] = enable && !bank_done_cur[bank] &&
                        !(outstanding && req_bank == BANK_W'(bank)) &&
                        (cand_match[bank] || (held_match[bank] && !requested_cur[bank]));

    assign eligible[bank] = enable && !bank_done_cur[bank] && !skip[bank] && !held_match[bank] &&
                            bank_ready[bank] && (start_now || idle_reached[bank]);
  end

  assign round_empty = &range_empty;
  assign round_end   = enable && (&bank_done_cur) && !outstanding;
  assign round_start = round_end;

  // state of the next cycle, for the active flag
  logic enable_next;
  logic round_empty_next;

  assign enable_next      = ctrl_write ? ctrl_merged[CTRL_ENABLE_BIT] : enable;
  assign round_empty_next = enable_rise || round_end ? &new_range_empty : round_empty;

  // ---------------------------------------------------------------------------
  // Scan end
  // ---------------------------------------------------------------------------
  // A preempted end and a write that clears ENABLE arrive late and both
  // cancel the outcome of the end. The state is stored both without and with
  // the outcome, and end_kill is stored to choose between them.
  logic                              end_kill;
  logic                              end_valid;
  logic                              end_retry;
  logic                              end_advance;
  logic                              end_skip_log;
  logic                              end_weak;
  logic                              end_failed;
  logic [NUM_BANKS-1:0]              advance;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor_skip;
  logic [NUM_BANKS-1:0]              bank_done_skip;
  logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count_skip;
  logic [NUM_BANKS-1:0]              requested_skip;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cursor_end;
  logic [NUM_BANKS-1:0]              bank_done_end;
  logic [NUM_BANKS-1:0][RETRY_W-1:0] retry_count_end;
  logic [NUM_BANKS-1:0]              requested_end;
  logic [NUM_BANKS-1:0]              issued;

  assign end_kill = scan.preempted || disable_write;
  assign end_valid = scan.done && !aborting && enable;
  assign end_failed = scan.status == SCAN_ABORTED || scan.status == SCAN_SETTLE_TIMEOUT;
  assign end_retry = end_valid && end_failed && retry_count_cur[req_bank] < retries;
  assign end_skip_log = end_valid && end_failed && !end_retry;
  assign end_advance = end_valid && !end_retry;
  assign end_weak = scan.done && scan.weak_sector;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_advance
    assign advance[bank] = skip[bank] || (end_advance && req_bank == BANK_W'(bank));
    assign issued[bank]  = issue_ready && issue_bank == BANK_W'(bank);
  end

  // cursors after the skips alone, and after the skips and the end
  always_comb begin
    cursor_skip      = cursor_cur;
    bank_done_skip   = bank_done_cur;
    retry_count_skip = retry_count_cur;
    requested_skip   = requested_cur | issued;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (skip[bank]) begin
        retry_count_skip[bank] = '0;
        requested_skip[bank]   = 1'b0;
        if (cursor_cur[bank] == round_last_cur[bank]) begin
          bank_done_skip[bank] = 1'b1;
        end else begin
          cursor_skip[bank] = cursor_cur[bank] + 1'b1;
        end
      end
    end

    cursor_end      = cursor_cur;
    bank_done_end   = bank_done_cur;
    retry_count_end = retry_count_cur;
    requested_end   = requested_cur | issued;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (advance[bank]) begin
        retry_count_end[bank] = '0;
        requested_end[bank]   = 1'b0;
        if (cursor_cur[bank] == round_last_cur[bank]) begin
          bank_done_end[bank] = 1'b1;
        end else begin
          cursor_end[bank] = cursor_cur[bank] + 1'b1;
        end
      end else if (end_retry && req_bank == BANK_W'(bank)) begin
        retry_count_end[bank] = retry_count_cur[bank] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_take        <= 1'b0;
      round_first     <= '0;
      round_last      <= '0;
      cursor          <= '0;
      bank_done       <= '1;
      retry_count     <= '0;
      requested       <= '0;
      cursor_alt      <= '0;
      bank_done_alt   <= '1;
      retry_count_alt <= '0;
      requested_alt   <= '0;
    end else begin
      end_take <= !end_kill;
      if (round_start) begin
        round_first     <= range_first;
        round_last      <= range_last;
        cursor          <= range_first;
        retry_count     <= '0;
        requested       <= '0;
        bank_done       <= new_range_empty;
        cursor_alt      <= range_first;
        retry_count_alt <= '0;
        requested_alt   <= '0;
        bank_done_alt   <= new_range_empty;
      end else begin
        round_first     <= round_first_cur;
        round_last      <= round_last_cur;
        cursor          <= cursor_skip;
        retry_count     <= retry_count_skip;
        requested       <= requested_skip;
        bank_done       <= bank_done_skip;
        cursor_alt      <= cursor_end;
        retry_count_alt <= retry_count_end;
        requested_alt   <= requested_end;
        bank_done_alt   <= bank_done_end;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request issue
  // ---------------------------------------------------------------------------
  // One request at a time, and none in the cycle a scan ends, so the cursor
  // and the skip compare see the outcome first. None either while the
  // results of a register scan are held, but skips go on. With both banks
  // ready the bank that did not have the last request goes first. The
  // request fields and the requested flag are loaded also when a write that
  // clears ENABLE cancels the issue. The fields are used only with a request
  // outstanding, and the flag is cleared when ENABLE is set again.
  assign issue_ready = (|eligible) && !outstanding && !scan.user_busy && !scan.results_held &&
                       !scan.done && !round_start && !aborting;
  assign issue = issue_ready && !disable_write;
  assign issue_bank = (&eligible) ? !last_bank : eligible[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_bank  <= '0;
      req_lsect <= '0;
      req_votes <= '0;
      running   <= 1'b0;
      aborting  <= 1'b0;
      last_bank <= '1;
    end else begin
      if (issue_ready) begin
        req_bank  <= issue_bank;
        req_lsect <= cursor_cur[issue_bank];
        req_votes <= votes;
      end
      if (issue) begin
        req_valid <= 1'b1;
        last_bank <= issue_bank;
      end
      if (scan.req_taken) begin
        req_valid <= 1'b0;
        running   <= 1'b1;
      end
      if (scan.done) begin
        req_valid <= 1'b0;
        running   <= 1'b0;
        aborting  <= 1'b0;
      end else if (disable_write && outstanding) begin
        aborting <= 1'b1;
      end
    end
  end

  assign scan.req_valid = req_valid;
  assign scan.req_bank  = req_bank;
  assign scan.req_lsect = req_lsect;
  assign scan.req_votes = vote_e'(req_votes);
  assign scan.abort     = aborting;

  // ---------------------------------------------------------------------------
  // Rounds, weak sectors and skips
  // ---------------------------------------------------------------------------
  logic                            rounds_clear;
  logic                            weak_clear;
  logic                            skip_clear;
  logic                            round_counted;
  logic         [     ROUND_W-1:0] rounds;
  logic                            weak_valid;
  logic         [      BANK_W-1:0] weak_bank;
  logic         [     LSECT_W-1:0] weak_lsect;
  logic         [  SCAN_EDGES-1:0] weak_found;
  margin_t      [  SCAN_EDGES-1:0] weak_margin;
  logic         [      BANK_W-1:0] skip_bank;
  logic         [     LSECT_W-1:0] skip_lsect;
  scan_status_e                    skip_status;
  logic         [SKIP_COUNT_W-1:0] skip_count;
  logic         [      BANK_W-1:0] skip_bank_alt;
  logic         [     LSECT_W-1:0] skip_lsect_alt;
  scan_status_e                    skip_status_alt;
  logic         [SKIP_COUNT_W-1:0] skip_count_alt;
  logic         [      BANK_W-1:0] skip_bank_cur;
  logic         [     LSECT_W-1:0] skip_lsect_cur;
  scan_status_e                    skip_status_cur;
  logic         [SKIP_COUNT_W-1:0] skip_count_cur;
  logic         [      BANK_W-1:0] skip_bank_hold;
  logic         [     LSECT_W-1:0] skip_lsect_hold;
  scan_status_e                    skip_status_hold;
  logic         [SKIP_COUNT_W-1:0] skip_count_hold;
  logic         [      BANK_W-1:0] skip_bank_log;
  logic         [     LSECT_W-1:0] skip_lsect_log;
  scan_status_e                    skip_status_log;
  logic         [SKIP_COUNT_W-1:0] skip_count_log;

  assign rounds_clear = acc_store && window_hit && index == ROUNDS_INDEX && |acc_strb;
  assign weak_clear    = acc_store && window_hit && index == WEAK_INDEX && acc_strb[3] &&
                         acc_wdata[WEAK_VALID_BIT];
  assign skip_clear = acc_store && window_hit && index == SKIP_INDEX && |acc_strb;
  assign round_counted = round_end && !round_empty;

  assign skip_bank_cur = end_take ? skip_bank_alt : skip_bank;
  assign skip_lsect_cur = end_take ? skip_lsect_alt : skip_lsect;
  assign skip_status_cur = end_take ? skip_status_alt : skip_status;
  assign skip_count_cur = end_take ? skip_count_alt : skip_count;

  // PATROL_SKIP without and with the log of this end
  always_comb begin
    skip_bank_hold   = skip_bank_cur;
    skip_lsect_hold  = skip_lsect_cur;
    skip_status_hold = skip_status_cur;
    skip_count_hold  = skip_count_cur;
    if (skip_clear) begin
      skip_bank_hold   = '0;
      skip_lsect_hold  = '0;
      skip_status_hold = SCAN_OK;
      skip_count_hold  = '0;
    end

    skip_bank_log   = skip_bank_hold;
    skip_lsect_log  = skip_lsect_hold;
    skip_status_log = skip_status_hold;
    skip_count_log  = skip_count_hold;
    if (end_skip_log) begin
      skip_bank_log   = req_bank;
      skip_lsect_log  = req_lsect;
      skip_status_log = scan.status;
      if (skip_clear) begin
        skip_count_log = SKIP_COUNT_W'(1);
      end else if (!(&skip_count_cur)) begin
        skip_count_log = skip_count_cur + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounds           <= '0;
      round_done_event <= 1'b0;
      active           <= 1'b0;
      weak_valid       <= 1'b0;
      weak_bank        <= '0;
      weak_lsect       <= '0;
      weak_found       <= '0;
      weak_margin      <= '0;
      skip_bank        <= '0;
      skip_lsect       <= '0;
      skip_status      <= SCAN_OK;
      skip_count       <= '0;
      skip_bank_alt    <= '0;
      skip_lsect_alt   <= '0;
      skip_status_alt  <= SCAN_OK;
      skip_count_alt   <= '0;
    end else begin
      round_done_event <= round_counted;
      active           <= enable_next && !round_empty_next;

      if (rounds_clear) begin
        rounds <= ROUND_W'(round_counted);
      end else if (round_counted && !(&rounds)) begin
        rounds <= rounds + 1'b1;
      end

      // an event in the cycle of its clear is kept
      if (end_weak) begin
        weak_valid  <= 1'b1;
        weak_bank   <= req_bank;
        weak_lsect  <= req_lsect;
        weak_found  <= scan.edge_found;
        weak_margin <= scan.edge_margin;
      end else if (weak_clear) begin
        weak_valid <= 1'b0;
      end

      skip_bank       <= skip_bank_hold;
      skip_lsect      <= skip_lsect_hold;
      skip_status     <= skip_status_hold;
      skip_count      <= skip_count_hold;
      skip_bank_alt   <= skip_bank_log;
      skip_lsect_alt  <= skip_lsect_log;
      skip_status_alt <= skip_status_log;
      skip_count_alt  <= skip_count_log;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [BANK_W-1:0] status_bank;
  logic              held_flag;
  logic              margin_word;
  logic              read_only;

  assign margin_word = index != MARGIN_INDEX;
  assign held_flag   = active && scan.results_held;

  // the current request, else the bank that would go next
  always_comb begin
    if (outstanding) begin
      status_bank = req_bank;
    end else if (!bank_done_cur[!last_bank]) begin
      status_bank = !last_bank;
    end else if (!bank_done_cur[last_bank]) begin
      status_bank = last_bank;
    end else begin
      status_bank = '0;
    end
  end

  always_comb begin
    acc_hit   = 1'b0;
    acc_rdata = '0;
    read_only = 1'b0;

    if (window_hit) begin
      acc_hit = 1'b1;
      case (index)
        CTRL_INDEX:                      acc_rdata = ctrl_word;
        IDLE_INDEX:                      acc_rdata[IDLE_W-1:0] = idle_threshold;
        RANGE_INDEX, RANGE_INDEX + 4'd1: acc_rdata = range_word;
        STATUS_INDEX: begin
          acc_rdata[LSECT_W-1:0]               = cursor_cur[status_bank];
          acc_rdata[STATUS_BANK_BIT]           = status_bank;
          acc_rdata[STATUS_SCANNING_BIT]       = outstanding;
          acc_rdata[STATUS_ACTIVE_BIT]         = active;
          acc_rdata[STATUS_RETRY_LSB+:RETRY_W] = retry_count_cur[status_bank];
          acc_rdata[STATUS_HELD_BIT]           = held_flag;
          read_only                            = 1'b1;
        end
        ROUNDS_INDEX:                    acc_rdata[ROUND_W-1:0] = rounds;
        WEAK_INDEX: begin
          acc_rdata[LSECT_W-1:0]                = weak_lsect;
          acc_rdata[WEAK_BANK_BIT]              = weak_bank;
          acc_rdata[WEAK_FOUND_LSB+:SCAN_EDGES] = weak_found;
          acc_rdata[WEAK_VALID_BIT]             = weak_valid;
        end
        MARGIN_INDEX, MARGIN_INDEX + 4'd1: begin
          acc_rdata[MARGIN_W-1:0]              = weak_margin[{margin_word, 1'b0}];
          acc_rdata[MARGIN_HIGH_LSB+:MARGIN_W] = weak_margin[{margin_word, 1'b1}];
          read_only                            = 1'b1;
        end
        SKIP_INDEX: begin
          acc_rdata[LSECT_W-1:0]                  = skip_lsect_cur;
          acc_rdata[SKIP_BANK_BIT]                = skip_bank_cur;
          acc_rdata[SKIP_STATUS_LSB+:3]           = skip_status_cur;
          acc_rdata[SKIP_COUNT_LSB+:SKIP_COUNT_W] = skip_count_cur;
        end
        default:                         acc_hit = 1'b0;
      endcase
    end
  end

  // errors are decided before any store, so a refused access changes nothing
  assign acc_error = acc_valid && acc_hit && ((acc_write && read_only) || ctrl_refuse);

endmodule
