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

  assign acc_store  = acc_valid && acc_write && !acc_error;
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
  assign ctrl_refuse   = acc_valid && acc_write && window_hit && index == CTRL_INDEX &&
                         ctrl_merged[CTRL_VOTES_LSB+:2] == VOTES_INVALID;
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
  logic [NUM_BANKS-1:0]              skip;
  logic [NUM_BANKS-1:0]              eligible;
  logic                              round_end;
  logic                              round_start;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign range_empty[bank] = round_first[bank] > round_last[bank];
    assign new_range_empty[bank] = range_first[bank] > range_last[bank];

    // a sector with a request in flight is left to the end of its scan
    assign skip[bank] = enable && !bank_done[bank] &&
                        !(outstanding && req_bank == BANK_W'(bank)) &&
                        ((cand_valid[bank] && cand_lsect[bank] == cursor[bank]) ||
                         (repair_hold[bank] && repair_hold_lsect == cursor[bank]));

    assign eligible[bank] = enable && !bank_done[bank] && !skip[bank] && bank_ready[bank] &&
                            (start_now || idle_reached[bank]);
  end

  assign round_empty = &range_empty;
  assign round_end   = enable && (&bank_done) && !outstanding;
  assign round_start = enable_rise || round_end;

  // state of the next cycle, for the active flag
  logic enable_next;
  logic round_empty_next;

  assign enable_next      = ctrl_write ? ctrl_merged[CTRL_ENABLE_BIT] : enable;
  assign round_empty_next = round_start ? &new_range_empty : round_empty;

  // ---------------------------------------------------------------------------
  // Scan end
  // ---------------------------------------------------------------------------
  logic                 end_valid;
  logic                 end_retry;
  logic                 end_advance;
  logic                 end_skip_log;
  logic                 end_weak;
  logic                 end_failed;
  logic [NUM_BANKS-1:0] advance;

  assign end_valid = scan.done && !aborting && enable && !disable_write;
  assign end_failed = scan.status == SCAN_ABORTED || scan.status == SCAN_SETTLE_TIMEOUT;
  assign end_retry = end_valid && !scan.preempted && end_failed && retry_count[req_bank] < retries;
  assign end_skip_log = end_valid && !scan.preempted && end_failed && !end_retry;
  assign end_advance = end_valid && !scan.preempted && !end_retry;
  assign end_weak = scan.done && scan.weak_sector;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_advance
    assign advance[bank] = skip[bank] || (end_advance && req_bank == BANK_W'(bank));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_first <= '0;
      round_last  <= '0;
      cursor      <= '0;
      bank_done   <= '1;
      retry_count <= '0;
    end else if (round_start) begin
      round_first <= range_first;
      round_last  <= range_last;
      cursor      <= range_first;
      retry_count <= '0;
      bank_done   <= new_range_empty;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (advance[bank]) begin
          retry_count[bank] <= '0;
          if (cursor[bank] == round_last[bank]) begin
            bank_done[bank] <= 1'b1;
          end else begin
            cursor[bank] <= cursor[bank] + 1'b1;
          end
        end else if (end_retry && req_bank == BANK_W'(bank)) begin
          retry_count[bank] <= retry_count[bank] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request issue
  // ---------------------------------------------------------------------------
  // One request at a time, and none in the cycle a scan ends, so the cursor
  // and the skip compare see the outcome first. With both banks ready the
  // bank that did not have the last request goes first.
  logic              issue;
  logic [BANK_W-1:0] issue_bank;

  assign issue = (|eligible) && !outstanding && !scan.user_busy && !scan.done && !round_start &&
                 !aborting && !disable_write;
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
      if (issue) begin
        req_valid <= 1'b1;
        req_bank  <= issue_bank;
        req_lsect <= cursor[issue_bank];
        req_votes <= votes;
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

  assign rounds_clear = acc_store && window_hit && index == ROUNDS_INDEX && |acc_strb;
  assign weak_clear    = acc_store && window_hit && index == WEAK_INDEX && acc_strb[3] &&
                         acc_wdata[WEAK_VALID_BIT];
  assign skip_clear = acc_store && window_hit && index == SKIP_INDEX && |acc_strb;
  assign round_counted = round_end && !round_empty;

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

      if (end_skip_log) begin
        skip_bank   <= req_bank;
        skip_lsect  <= req_lsect;
        skip_status <= scan.status;
        if (skip_clear) begin
          skip_count <= SKIP_COUNT_W'(1);
        end else if (!(&skip_count)) begin
          skip_count <= skip_count + 1'b1;
        end
      end else if (skip_clear) begin
        skip_bank   <= '0;
        skip_lsect  <= '0;
        skip_status <= SCAN_OK;
        skip_count  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [BANK_W-1:0] status_bank;
  logic              margin_word;
  logic              read_only;

  assign margin_word = index != MARGIN_INDEX;

  // the current request, else the bank that would go next
  always_comb begin
    if (outstanding) begin
      status_bank = req_bank;
    end else if (!bank_done[!last_bank]) begin
      status_bank = !last_bank;
    end else if (!bank_done[last_bank]) begin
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
          acc_rdata[LSECT_W-1:0]               = cursor[status_bank];
          acc_rdata[STATUS_BANK_BIT]           = status_bank;
          acc_rdata[STATUS_SCANNING_BIT]       = outstanding;
          acc_rdata[STATUS_ACTIVE_BIT]         = active;
          acc_rdata[STATUS_RETRY_LSB+:RETRY_W] = retry_count[status_bank];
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
          acc_rdata[LSECT_W-1:0]                  = skip_lsect;
          acc_rdata[SKIP_BANK_BIT]                = skip_bank;
          acc_rdata[SKIP_STATUS_LSB+:3]           = skip_status;
          acc_rdata[SKIP_COUNT_LSB+:SKIP_COUNT_W] = skip_count;
        end
        default:                         acc_hit = 1'b0;
      endcase
    end
  end

  // errors are decided before any store, so a refused access changes nothing
  assign acc_error = acc_valid && acc_hit && ((acc_write && read_only) || ctrl_refuse);

endmodule
