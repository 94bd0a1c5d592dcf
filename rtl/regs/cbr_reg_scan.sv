// =============================================================================
// cbr_reg_scan.sv : margin scan command, results and step log registers
// =============================================================================

module cbr_reg_scan
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // request, with each master's own address and data
    input logic                           apb_write_access,
    input logic                           bridge_write_access,
    input logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input logic [MASTERS-1:0]             master_write,
    input logic [MASTERS-1:0][      31:0] master_wdata,
    input logic [MASTERS-1:0][       3:0] master_strb,

    // register access, write committed in the request cycle
    input  logic                 acc_valid,
    input  logic                 acc_write,
    input  logic [   ADDR_W-1:2] acc_addr,
    input  logic [         31:0] acc_wdata,
    input  logic [          3:0] acc_strb,
    input  logic                 test_mode,
    input  logic [NUM_BANKS-1:0] bank_ready,
    input  logic [NUM_BANKS-1:0] repair_hold,
    input  logic [  LSECT_W-1:0] repair_hold_lsect,
    output logic [         31:0] acc_rdata,

    // response of each master's own access
    output logic [MASTERS-1:0] master_hit,
    output logic [MASTERS-1:0] master_error,

    // step log word, for the cycle after its request
    output logic [31:0] log_rdata,

    // scan engine
    cbr_bist_if.issuer bist,

    // patrol scan requests
    cbr_patrol_if.scan patrol,

    // IRQ_RAW.SCAN_DONE written with 1
    input logic scan_done_clear,

    // events
    output logic                 scan_done_event,
    output logic                 scan_weak_event,
    output logic [NUM_BANKS-1:0] cand_event,
    output logic                 cand_weak,
    output logic [  LSECT_W-1:0] cand_lsect
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;

  localparam logic [5:0] BIST_WINDOW = 6'b010100;  // 0x500 to 0x53f
  localparam logic [3:0] BIST_CTRL_INDEX = 4'd0;
  localparam logic [3:0] BIST_STATUS_INDEX = 4'd1;
  localparam logic [3:0] BIST_LIMIT_INDEX = 4'd2;
  localparam logic [3:0] BIST_NOMINAL_FP_INDEX = 4'd3;
  localparam logic [3:0] BIST_NOMINAL_FE_INDEX = 4'd4;
  localparam logic [3:0] BIST_EDGE_INDEX = 4'd8;

  localparam logic [2:0] LOG_WINDOW = 3'b011;  // 0x600 to 0x7ff, two words an entry

  // field positions
  localparam int unsigned CTRL_BANK_BIT = 12;
  localparam int unsigned CTRL_PHYS_BIT = 15;
  localparam int unsigned CTRL_VOTES_LSB = 16;
  localparam int unsigned CTRL_START_BIT = 24;
  localparam int unsigned CTRL_ABORT_BIT = 25;
  localparam int unsigned STATUS_DONE_BIT = 1;
  localparam int unsigned STATUS_WEAK_BIT = 2;
  localparam int unsigned STATUS_PATROL_BIT = 3;
  localparam int unsigned STATUS_CODE_LSB = 4;
  localparam int unsigned STATUS_COUNT_LSB = 8;
  localparam int unsigned STATUS_PSECT_LSB = 16;
  localparam int unsigned LIMIT_ERASE_LSB = 16;
  localparam int unsigned EDGE_MARGIN_LSB = 16;
  localparam int unsigned EDGE_FOUND_BIT = 30;
  localparam int unsigned EDGE_AT_NOMINAL_BIT = 31;
  localparam int unsigned LOG_CODE_LSB = 24;
  localparam logic [1:0] VOTES_INVALID = 2'd3;
  localparam logic [PSECT_W-1:0] SCAN_PSECT_LAST = PSECT_W'(PSECT_INFO_BASE - 1);
  localparam margin_t LIMIT_RESET = MARGIN_W'(128);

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
  logic                  start_refuse;
  logic                  ctrl_access;
  logic                  bist_window_hit;
  logic [           3:0] bist_index;
  logic                  log_window_hit;
  logic [SCAN_LOG_W-1:0] log_entry_index;
  logic                  log_word;

  assign bist_window_hit = acc_addr[11:6] == BIST_WINDOW;
  assign bist_index      = acc_addr[5:2];
  assign log_window_hit  = acc_addr[11:9] == LOG_WINDOW;
  assign log_entry_index = acc_addr[8:3];
  assign log_word        = acc_addr[2];

  // ---------------------------------------------------------------------------
  // Control and limits
  // ---------------------------------------------------------------------------
  logic    [PSECT_W-1:0] ctrl_sect;
  logic    [ BANK_W-1:0] ctrl_bank;
  logic                  ctrl_phys;
  logic    [        1:0] ctrl_votes;
  logic    [PSECT_W-1:0] ctrl_sect_q;
  logic    [ BANK_W-1:0] ctrl_bank_q;
  logic                  ctrl_phys_q;
  logic    [        1:0] ctrl_votes_q;
  logic    [PSECT_W-1:0] ctrl_sect_old;
  logic    [ BANK_W-1:0] ctrl_bank_old;
  logic                  ctrl_phys_old;
  logic    [        1:0] ctrl_votes_old;
  logic                  ctrl_undo;
  logic                  limit_write;
  margin_t               limit_program;
  margin_t               limit_erase;

  logic    [       31:0] ctrl_word;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [       31:0] ctrl_merged;  // only the field bits are kept
  logic    [       31:0] limit_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [       31:0] limit_word;
  logic    [PSECT_W-1:0] next_sect;
  logic    [ BANK_W-1:0] next_bank;
  logic                  next_phys;
  logic    [        1:0] next_votes;

  always_comb begin
    ctrl_word                             = '0;
    ctrl_word[PSECT_W-1:0]                = ctrl_sect;
    ctrl_word[CTRL_BANK_BIT]              = ctrl_bank;
    ctrl_word[CTRL_PHYS_BIT]              = ctrl_phys;
    ctrl_word[CTRL_VOTES_LSB+:2]          = ctrl_votes;

    limit_word                            = '0;
    limit_word[MARGIN_W-1:0]              = limit_program;
    limit_word[LIMIT_ERASE_LSB+:MARGIN_W] = limit_erase;
  end

  assign ctrl_merged  = merge(ctrl_word, acc_wdata, acc_strb);
  assign limit_merged = merge(limit_word, acc_wdata, acc_strb);
  assign next_sect    = ctrl_merged[PSECT_W-1:0];
  assign next_bank    = ctrl_merged[CTRL_BANK_BIT];
  assign next_phys    = ctrl_merged[CTRL_PHYS_BIT];
  assign next_votes   = ctrl_merged[CTRL_VOTES_LSB+:2];

  // A BIST_CTRL write is stored before its start checks are known, with the
  // old fields kept beside it. A refused write takes them back in the next
  // cycle, in which the fields already read as the old ones.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_sect_q    <= '0;
      ctrl_bank_q    <= '0;
      ctrl_phys_q    <= 1'b0;
      ctrl_votes_q   <= '0;
      ctrl_sect_old  <= '0;
      ctrl_bank_old  <= '0;
      ctrl_phys_old  <= 1'b0;
      ctrl_votes_old <= '0;
      ctrl_undo      <= 1'b0;
    end else begin
      ctrl_undo      <= start_refuse;
      ctrl_sect_old  <= ctrl_sect;
      ctrl_bank_old  <= ctrl_bank;
      ctrl_phys_old  <= ctrl_phys;
      ctrl_votes_old <= ctrl_votes;
      ctrl_sect_q    <= ctrl_access ? next_sect : ctrl_sect;
      ctrl_bank_q    <= ctrl_access ? next_bank : ctrl_bank;
      ctrl_phys_q    <= ctrl_access ? next_phys : ctrl_phys;
      ctrl_votes_q   <= ctrl_access ? next_votes : ctrl_votes;
    end
  end

  assign ctrl_sect   = ctrl_undo ? ctrl_sect_old : ctrl_sect_q;
  assign ctrl_bank   = ctrl_undo ? ctrl_bank_old : ctrl_bank_q;
  assign ctrl_phys   = ctrl_undo ? ctrl_phys_old : ctrl_phys_q;
  assign ctrl_votes  = ctrl_undo ? ctrl_votes_old : ctrl_votes_q;

  // BIST_LIMIT has no refusal
  assign limit_write = acc_valid && acc_write && bist_window_hit && bist_index == BIST_LIMIT_INDEX;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_program <= LIMIT_RESET;
      limit_erase   <= LIMIT_RESET;
    end else if (limit_write) begin
      limit_program <= limit_merged[MARGIN_W-1:0];
      limit_erase   <= limit_merged[LIMIT_ERASE_LSB+:MARGIN_W];
    end
  end

  assign bist.limit_program = limit_program;
  assign bist.limit_erase   = limit_erase;

  // ---------------------------------------------------------------------------
  // Command slot
  // ---------------------------------------------------------------------------
  // The slot holds one command, from the registers or from the patrol. A
  // register start that meets a patrol scan waits in user_wait and goes to
  // the engine when the patrol scan has ended. The end of a register scan
  // holds its results against patrol scans until software releases them,
  // and a scan end in the cycle of a release keeps them held.
  logic                start_request;
  logic                abort_request;
  logic                start;
  logic                scan_busy;
  logic                cmd_valid;
  logic                outstanding;
  logic                slot_patrol;
  logic                patrol_owns;
  logic                patrol_live;
  logic                user_wait;
  logic                scan_done;
  logic                scan_ended;
  logic                accept;
  logic                abort;
  logic                abort_sent;
  logic                user_abort;
  logic                patrol_abort;
  logic                result_patrol;
  logic  [ BANK_W-1:0] scan_bank;
  logic                done_clear;
  logic                results_held;
  logic                results_release;

  // Register command, waiting behind a patrol scan or in the slot. It is
  // loaded by every BIST_CTRL write while no register scan is pending, so
  // the refusal checks stay off its load path.
  logic  [ BANK_W-1:0] wait_bank;
  logic  [PSECT_W-1:0] wait_sect;
  logic                wait_phys;
  vote_e               wait_votes;

  assign ctrl_access = acc_valid && acc_write && bist_window_hit && bist_index == BIST_CTRL_INDEX;
  assign start_request = ctrl_access && acc_strb[3] && acc_wdata[CTRL_START_BIT];
  assign abort_request = ctrl_access && acc_strb[3] && acc_wdata[CTRL_ABORT_BIT];
  assign patrol_owns = (cmd_valid || outstanding) && slot_patrol;
  assign scan_busy = ((cmd_valid || outstanding) && !slot_patrol) || user_wait;
  assign start_refuse = start_request &&
                        (scan_busy || !bank_ready[next_bank] || next_votes == VOTES_INVALID ||
                         (next_phys && (!test_mode || next_sect > SCAN_PSECT_LAST)) ||
                         (!next_phys && next_sect[PSECT_W-1]) || abort_request ||
                         (!next_phys && repair_hold[next_bank] &&
                          next_sect[LSECT_W-1:0] == repair_hold_lsect));

  // ---------------------------------------------------------------------------
  // Start and abort per master
  // ---------------------------------------------------------------------------
  // Each master checks its own BIST_CTRL write against the start rules that
  // depend on the written fields, and the APB select meets only the last
  // gates of start and user_abort. A write with both START and ABORT is
  // refused and aborts nothing. The refusal of each master gives its
  // response, and the multiplexed decode above gives the undo of the fields.
  logic [MASTERS-1:0] master_start;
  logic [MASTERS-1:0] master_abort;
  logic [MASTERS-1:0] master_refuse;

  for (genvar master = 0; master < MASTERS; master++) begin : g_start
    logic [ ADDR_W-1:2] addr;
    logic               ctrl_write;
    logic               start_bit;
    logic               abort_bit;
    logic               field_refuse;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       31:0] merged;  // only the field bits are kept
    /* verilator lint_on UNUSEDSIGNAL */
    logic [PSECT_W-1:0] sect;
    logic [ BANK_W-1:0] bank;
    logic               phys;
    logic [        1:0] votes;

    assign addr = master_addr[master];
    assign ctrl_write = master_write[master] && addr[11:6] == BIST_WINDOW &&
                        addr[5:2] == BIST_CTRL_INDEX && master_strb[master][3];
    assign start_bit = master_wdata[master][CTRL_START_BIT];
    assign abort_bit = master_wdata[master][CTRL_ABORT_BIT];

    assign merged = merge(ctrl_word, master_wdata[master], master_strb[master]);
    assign sect = merged[PSECT_W-1:0];
    assign bank = merged[CTRL_BANK_BIT];
    assign phys = merged[CTRL_PHYS_BIT];
    assign votes = merged[CTRL_VOTES_LSB+:2];

    assign field_refuse = !bank_ready[bank] || votes == VOTES_INVALID ||
                          (phys && (!test_mode || sect > SCAN_PSECT_LAST)) ||
                          (!phys && sect[PSECT_W-1]) || abort_bit ||
                          (!phys && repair_hold[bank] && sect[LSECT_W-1:0] == repair_hold_lsect);

    assign master_start[master] = ctrl_write && start_bit && !field_refuse;
    assign master_abort[master] = ctrl_write && abort_bit && !start_bit;
    assign master_refuse[master] = ctrl_write && start_bit && (scan_busy || field_refuse);
  end

  logic start_selected;
  logic abort_selected;

  assign start_selected = apb_write_access ? master_start[APB_MASTER] :
                                       bridge_write_access && master_start[BRIDGE_MASTER];
  assign abort_selected = apb_write_access ? master_abort[APB_MASTER] :
                                       bridge_write_access && master_abort[BRIDGE_MASTER];

  assign start = start_selected && !scan_busy;
  assign scan_ended = outstanding && bist.done;
  assign accept = cmd_valid && bist.cmd_ready;

  // BIST_STATUS has no refusal, so its clear leaves out the error tree
  assign done_clear = acc_valid && acc_write && bist_window_hit &&
                      bist_index == BIST_STATUS_INDEX && acc_strb[0] && acc_wdata[STATUS_DONE_BIT];
  assign results_release = done_clear || scan_done_clear || start;

  // The register ABORT reaches only a register scan. A patrol scan gets one
  // abort pulse, for a register start or for the patrol's own abort, once the
  // engine has taken it. The pulse waits a cycle when it would directly
  // follow another one.
  assign user_abort = abort_selected && !patrol_owns;
  assign patrol_live = slot_patrol && (outstanding || accept);
  assign patrol_abort = patrol_live && !scan_ended && !abort_sent && !abort &&
                        (start || user_wait || patrol.abort);

  // patrol requests, taken only into an empty slot
  logic patrol_take;
  logic patrol_held;
  logic patrol_drop;

  assign patrol_held = repair_hold[patrol.req_bank] && patrol.req_lsect == repair_hold_lsect;
  assign patrol_take = patrol.req_valid && !patrol.abort && !patrol_held && !scan_busy && !start &&
                       !cmd_valid && !outstanding;
  assign patrol_drop = patrol.req_valid && (patrol.abort || patrol_held || scan_busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid     <= 1'b0;
      outstanding   <= 1'b0;
      slot_patrol   <= 1'b0;
      user_wait     <= 1'b0;
      scan_done     <= 1'b0;
      abort         <= 1'b0;
      abort_sent    <= 1'b0;
      result_patrol <= 1'b0;
      results_held  <= 1'b0;
      scan_bank     <= '0;
      wait_bank     <= '0;
      wait_sect     <= '0;
      wait_phys     <= 1'b0;
      wait_votes    <= VOTE_1;
    end else begin
      abort <= user_abort || patrol_abort;
      if (patrol_abort) abort_sent <= 1'b1;

      if (ctrl_access && !scan_busy) begin
        wait_bank  <= next_bank;
        wait_sect  <= next_sect;
        wait_phys  <= next_phys;
        wait_votes <= vote_e'(next_votes);
      end

      if (done_clear) scan_done <= 1'b0;
      if (results_release) results_held <= 1'b0;

      if (start) begin
        scan_done <= 1'b0;
        if (patrol_owns) begin
          user_wait <= 1'b1;
        end else begin
          cmd_valid   <= 1'b1;
          slot_patrol <= 1'b0;
        end
      end

      if (patrol_take) begin
        cmd_valid   <= 1'b1;
        slot_patrol <= 1'b1;
        abort_sent  <= 1'b0;
      end

      if (accept) begin
        cmd_valid     <= 1'b0;
        outstanding   <= 1'b1;
        scan_bank     <= bist.cmd_bank;
        result_patrol <= slot_patrol;
      end

      if (scan_ended) begin
        outstanding <= 1'b0;
        if (slot_patrol) begin
          cmd_valid   <= user_wait || start;
          slot_patrol <= 1'b0;
          user_wait   <= 1'b0;
        end else begin
          scan_done    <= 1'b1;
          results_held <= 1'b1;
        end
      end
    end
  end

  // The patrol holds its request until the scan ends.
  assign bist.cmd_valid = cmd_valid;
  assign bist.cmd_bank  = slot_patrol ? patrol.req_bank : wait_bank;
  assign bist.cmd_sect  = slot_patrol ? PSECT_W'(patrol.req_lsect) : wait_sect;
  assign bist.cmd_phys  = slot_patrol ? 1'b0 : wait_phys;
  assign bist.cmd_votes = slot_patrol ? patrol.req_votes : wait_votes;
  assign bist.abort     = abort;

  // ---------------------------------------------------------------------------
  // Patrol port
  // ---------------------------------------------------------------------------
  // A request that is dropped before the engine took it ends at once as
  // ABORTED. A register start makes the end preempted unless the scan ended
  // with another status before the abort reached the engine.
  logic patrol_end;

  assign patrol_end = scan_ended && slot_patrol;
  assign patrol.req_taken = patrol_take;
  assign patrol.user_busy = scan_busy;
  assign patrol.results_held = results_held;
  assign patrol.done = patrol_end || patrol_drop;
  assign patrol.status = patrol_end ? bist.status : SCAN_ABORTED;
  assign patrol.preempted    = patrol_end ? (user_wait || start) && bist.status == SCAN_ABORTED :
                               (scan_busy || patrol_held) && !patrol.abort;
  assign patrol.weak_sector = patrol_end && bist.weak_sector;
  assign patrol.edge_found = patrol_end ? bist.edge_found : '0;
  assign patrol.edge_margin = patrol_end ? bist.edge_margin : '0;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Patrol scans are logical, so they raise WEAK_SECTOR and candidates too.
  assign scan_done_event = scan_ended && !slot_patrol;
  assign scan_weak_event = scan_ended && bist.weak_sector;
  assign cand_lsect = bist.lsect;
  assign cand_weak = bist.status != SCAN_UNCORRECTABLE;

  // the receiver drops a weak result unless automatic repair is on
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_cand
    assign cand_event[bank] = scan_ended && bist.lsect_valid && scan_bank == BANK_W'(bank) &&
                              (bist.status == SCAN_UNCORRECTABLE || bist.weak_sector);
  end

  // ---------------------------------------------------------------------------
  // Step log
  // ---------------------------------------------------------------------------
  // The engine answers a log index one cycle later, too late for the response
  // register. The index is taken from the request cycle and the entry goes
  // straight from the engine's output register to PRDATA in the access phase.
  logic log_read;
  logic log_read_valid;
  logic log_read_word;

  assign bist.log_index = log_entry_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_read       <= 1'b0;
      log_read_valid <= 1'b0;
      log_read_word  <= 1'b0;
    end else begin
      log_read       <= acc_valid && !acc_write && log_window_hit;
      log_read_valid <= {1'b0, log_entry_index} < bist.log_count;
      log_read_word  <= log_word;
    end
  end

  always_comb begin
    log_rdata = '0;
    if (log_read && log_read_valid) begin
      if (log_read_word) begin
        log_rdata[FAIL_W-1:0] = bist.log_entry.fail_erase;
      end else begin
        log_rdata[FAIL_W-1:0]          = bist.log_entry.fail_program;
        log_rdata[LOG_CODE_LSB+:REF_W] = bist.log_entry.code;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [1:0] edge_index;

  assign edge_index = acc_addr[3:2];

  always_comb begin
    acc_rdata = '0;
    if (bist_window_hit) begin
      case (bist_index)
        BIST_CTRL_INDEX:       acc_rdata = ctrl_word;
        BIST_STATUS_INDEX: begin
          acc_rdata[0]                              = scan_busy;
          acc_rdata[STATUS_DONE_BIT]                = scan_done;
          acc_rdata[STATUS_PATROL_BIT]              = result_patrol;
          acc_rdata[STATUS_WEAK_BIT]                = bist.weak_sector;
          acc_rdata[STATUS_CODE_LSB+:3]             = bist.status;
          acc_rdata[STATUS_COUNT_LSB+:SCAN_LOG_W+1] = bist.log_count;
          acc_rdata[STATUS_PSECT_LSB+:PSECT_W]      = bist.psect;
        end
        BIST_LIMIT_INDEX:      acc_rdata = limit_word;
        BIST_NOMINAL_FP_INDEX: acc_rdata[FAIL_W-1:0] = bist.nominal_fp;
        BIST_NOMINAL_FE_INDEX: acc_rdata[FAIL_W-1:0] = bist.nominal_fe;
        BIST_EDGE_INDEX, BIST_EDGE_INDEX + 4'd1, BIST_EDGE_INDEX + 4'd2, BIST_EDGE_INDEX + 4'd3: begin
          acc_rdata[EDGE_W-1:0]                = bist.edge_position[edge_index];
          acc_rdata[EDGE_MARGIN_LSB+:MARGIN_W] = bist.edge_margin[edge_index];
          acc_rdata[EDGE_FOUND_BIT]            = bist.edge_found[edge_index];
          acc_rdata[EDGE_AT_NOMINAL_BIT]       = bist.edge_at_nominal[edge_index];
        end
        default:               ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Response per master
  // ---------------------------------------------------------------------------
  // Each master's hit and error come from its own address and data, so the
  // APB select meets only the response flops of the port.
  for (genvar master = 0; master < MASTERS; master++) begin : g_response
    logic [ADDR_W-1:2] addr;
    logic [       3:0] index;
    logic              bist_hit;
    logic              read_only;

    assign addr = master_addr[master];
    assign index = addr[5:2];
    assign bist_hit  = addr[11:6] == BIST_WINDOW &&
                       (index <= BIST_NOMINAL_FE_INDEX ||
                        (index >= BIST_EDGE_INDEX && index <= BIST_EDGE_INDEX + 4'd3));
    assign read_only = !(bist_hit && index <= BIST_LIMIT_INDEX);

    // errors are decided before any store, so a refused access changes nothing
    assign master_hit[master] = bist_hit || addr[11:9] == LOG_WINDOW;
    assign master_error[master] = master_hit[master] &&
                                  ((master_write[master] && read_only) || master_refuse[master]);
  end

endmodule
