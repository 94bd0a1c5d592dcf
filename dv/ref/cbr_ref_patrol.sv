// =============================================================================
// cbr_ref_patrol.sv : reference model of the patrol scheduler
// =============================================================================

package cbr_ref_patrol_pkg;
  import cbr_pkg::*;
  import cbr_ref_scan_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants and records
  // ---------------------------------------------------------------------------
  localparam int ROUNDS_MAX = 16'hFFFF;
  localparam int SKIPS_MAX = 8'hFF;
  localparam int NO_BANK = -1;

  // One scan the patrol must run, with its outcome when nothing disturbs it.
  typedef struct {
    int           bank;
    int           lsect;
    int           psect;
    scan_status_e status;
    bit           weak_sector;
    int           log_count;
    int           strobes;
    bit           found[SCAN_EDGES];
    int           margin[SCAN_EDGES];
  } patrol_scan_t;

  // ---------------------------------------------------------------------------
  // Patrol prediction
  // ---------------------------------------------------------------------------
  class cbr_patrol_ref;

    cbr_ref_pkg::cbr_ref_model model;
    cbr_scan_ref               scan;

    // configuration mirrored from the registers
    int                        first             [NUM_BANKS];
    int                        last              [NUM_BANKS];
    int                        retries;
    int                        votes;
    int                        limit_program;
    int                        limit_erase;
    bit                        auto_repair;

    // cursor state
    bit                        enabled;
    int                        cursor            [NUM_BANKS];
    bit                        passed            [NUM_BANKS];
    int                        last_bank;
    int                        retry_count       [NUM_BANKS];
    bit                        requested         [NUM_BANKS];

    // sectors the patrol must pass over
    bit                        candidate_valid   [NUM_BANKS];
    int                        candidate_sector  [NUM_BANKS];
    bit                        held              [NUM_BANKS]     [MAIN_SECTORS];

    // register views
    int                        rounds;
    bit                        round_irq;
    bit                        weak_irq;
    bit                        weak_valid;
    int                        weak_bank;
    int                        weak_sect;
    logic      [SCAN_EDGES-1:0] weak_found;
    int                        weak_margin       [SCAN_EDGES];
    int                        skip_count;
    int                        skip_status;
    int                        skip_bank;
    int                        skip_sect;

    // sectors passed over, in order, as bank * 256 + sector
    int                        skipped           [$];

    // weak candidate that AUTO_REPAIR relocates next
    bit                        repair_pending;
    int                        repair_bank;
    int                        repair_sector;

    function new(input cbr_ref_pkg::cbr_ref_model model_handle);
      model          = model_handle;
      scan           = new(model_handle);
      retries        = int'(PATROL_RETRIES_RESET);
      votes          = 1;
      limit_program  = 128;
      limit_erase    = 128;
      auto_repair    = 1'b0;
      enabled        = 1'b0;
      repair_pending = 1'b0;
      last_bank      = NO_BANK;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        first[bank]            = 0;
        last[bank]             = MAIN_SECTORS - 1;
        candidate_valid[bank]  = 1'b0;
        candidate_sector[bank] = 0;
        for (int sector = 0; sector < MAIN_SECTORS; sector++) held[bank][sector] = 1'b0;
      end
      clear_registers();
    endfunction

    function void clear_registers();
      rounds      = 0;
      round_irq   = 1'b0;
      weak_irq    = 1'b0;
      weak_valid  = 1'b0;
      weak_bank   = 0;
      weak_sect   = 0;
      weak_found  = '0;
      skip_count  = 0;
      skip_status = 0;
      skip_bank   = 0;
      skip_sect   = 0;
      for (int index = 0; index < SCAN_EDGES; index++) weak_margin[index] = 0;
    endfunction

    // =========================================================================
    // Cursors and rounds
    // =========================================================================
    function void set_range(input int bank, input int first_sector, input int last_sector);
      first[bank] = first_sector;
      last[bank]  = last_sector;
    endfunction

    function void restart_cursors();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cursor[bank]      = first[bank];
        passed[bank]      = first[bank] > last[bank];
        retry_count[bank] = 0;
        requested[bank]   = 1'b0;
      end
    endfunction

    function void enable();
      enabled = 1'b1;
      restart_cursors();
    endfunction

    // The sector of a running scan is not retried, and the retry counts go.
    function void disable_patrol();
      enabled = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) retry_count[bank] = 0;
    endfunction

    // Returns 1 when the step ended a round.
    function bit advance(input int bank);
      retry_count[bank] = 0;
      requested[bank]   = 1'b0;
      if (cursor[bank] >= last[bank]) passed[bank] = 1'b1;
      else cursor[bank]++;
      if (passed[0] && passed[1]) begin
        if (rounds < ROUNDS_MAX) rounds++;
        round_irq = 1'b1;
        restart_cursors();
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // A hold skips the cursor's sector only until its first scan request.
    // Later holds delay the request, and a candidate is skipped at any time.
    function bit passed_over(input int bank, input int sector);
      if (candidate_valid[bank] && candidate_sector[bank] == sector) return 1'b1;
      return held[bank][sector] && !requested[bank];
    endfunction

    // Requested sector under a hold, which waits for the hold to end
    function bit hold_waits(input int bank);
      return requested[bank] && held[bank][cursor[bank]];
    endfunction

    // Passes over candidates and held sectors at the cursor of one bank. It
    // stops at a round end, so a range made only of such sectors cannot spin.
    function void skip_passed_over(input int bank);
      while (!passed[bank] && passed_over(bank, cursor[bank])) begin
        skipped.push_back(MAIN_SECTORS * bank + cursor[bank]);
        if (advance(bank)) return;
      end
    endfunction

    function int mark_requested(input int bank);
      requested[bank] = 1'b1;
      return bank;
    endfunction

    // Bank whose cursor sector is scanned next, given which banks may start
    // (ready, idle long enough or START_NOW). NO_BANK when none. After reset
    // bank 0 goes first.
    function int next_bank(input bit can_start[NUM_BANKS]);
      bit ready[NUM_BANKS];
      if (!enabled) return NO_BANK;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        skip_passed_over(bank);
        ready[bank] = can_start[bank] && !passed[bank] && !hold_waits(bank);
      end
      if (ready[0] && ready[1]) return mark_requested(last_bank == 0 ? 1 : 0);
      if (ready[0]) return mark_requested(0);
      if (ready[1]) return mark_requested(1);
      return NO_BANK;
    endfunction

    // =========================================================================
    // Scans
    // =========================================================================
    // Undisturbed outcome of a patrol scan of the cursor sector of a bank.
    function patrol_scan_t predict(input int bank);
      patrol_scan_t result;
      result.bank  = bank;
      result.lsect = cursor[bank];
      result.psect = model.phys_sector(bank, cursor[bank]);
      scan.predict(bank, result.psect, model.nominal_ref, limit_program, limit_erase);
      result.status      = scan.uncorrectable ? SCAN_UNCORRECTABLE : SCAN_OK;
      result.weak_sector = scan.weak_sector;
      result.log_count   = scan.log_count();
      result.strobes     = scan.uncorrectable ? -1 : votes * LINES * scan.log_count();
      for (int index = 0; index < SCAN_EDGES; index++) begin
        result.found[index]  = scan.edges[index].found;
        result.margin[index] = scan.edges[index].margin;
      end
      return result;
    endfunction

    // End of a patrol scan of the cursor sector of a bank. preempted marks
    // the end caused by a register scan start.
    function void scan_ended(input int bank, input patrol_scan_t outcome, input bit preempted);
      last_bank = bank;
      if (preempted) return;
      case (outcome.status)
        SCAN_OK: begin
          if (outcome.weak_sector) begin
            weak_irq   = 1'b1;
            weak_valid = 1'b1;
            weak_bank  = bank;
            weak_sect  = outcome.lsect;
            for (int index = 0; index < SCAN_EDGES; index++) begin
              weak_found[index]  = outcome.found[index];
              weak_margin[index] = outcome.margin[index];
            end
            if (auto_repair) begin
              make_candidate(bank, outcome.lsect);
              repair_pending = 1'b1;
              repair_bank    = bank;
              repair_sector  = outcome.lsect;
            end
          end
          void'(advance(bank));
        end
        SCAN_UNCORRECTABLE: begin
          make_candidate(bank, outcome.lsect);
          void'(advance(bank));
        end
        default: begin
          if (retry_count[bank] < retries) begin
            retry_count[bank]++;
          end else begin
            if (skip_count < SKIPS_MAX) skip_count++;
            skip_status = int'(outcome.status);
            skip_bank   = bank;
            skip_sect   = outcome.lsect;
            void'(advance(bank));
          end
        end
      endcase
    endfunction

    // End of a patrol scan of the cursor sector by the swap of a relocation
    // or a refresh of that sector. The retry is counted, and it waits for
    // the hold, which the test marks in held, to end.
    function void swap_aborted(input int bank, input patrol_scan_t outcome);
      patrol_scan_t aborted;
      aborted        = outcome;
      aborted.status = SCAN_ABORTED;
      scan_ended(bank, aborted, 1'b0);
      if (!passed[bank] && cursor[bank] == outcome.lsect) requested[bank] = 1'b1;
    endfunction

    // End of a hold. A refresh that ends UNCORRECTABLE makes the sector the
    // candidate by the cycle in which the patrol sees the release, so the
    // candidate is in place before the hold goes.
    function void hold_ended(input int bank, input int sector, input bit candidate);
      if (candidate) make_candidate(bank, sector);
      held[bank][sector] = 1'b0;
    endfunction

    function void make_candidate(input int bank, input int sector);
      candidate_valid[bank]  = 1'b1;
      candidate_sector[bank] = sector;
    endfunction

    // Relocation of the weak candidate with every spare healthy: status,
    // spare table after it and the spare mapped.
    function repair_status_e predict_repair(output logic [9:0] entries[SPARES], output int spare);
      bit record_written;
      return model.repair_predict(repair_bank, repair_sector, REPAIR_COPY, '0, 1'b0, entries, spare,
                                  record_written);
    endfunction

    // =========================================================================
    // Whole round
    // =========================================================================
    // Scans of one round from the present cursors, with both banks free to
    // start and every scan running to its end. The state moves on as the
    // design's must.
    function void predict_round(output patrol_scan_t order[$]);
      bit           can_start[NUM_BANKS];
      int           bank;
      int           start_rounds;
      patrol_scan_t outcome;
      order.delete();
      can_start[0] = 1'b1;
      can_start[1] = 1'b1;
      start_rounds = rounds;
      while (rounds == start_rounds) begin
        bank = next_bank(can_start);
        if (bank == NO_BANK || rounds != start_rounds) break;
        outcome = predict(bank);
        order.push_back(outcome);
        scan_ended(bank, outcome, 1'b0);
      end
    endfunction

    function string describe(input patrol_scan_t outcome);
      return $sformatf(
          "bank %0d sector %0d (physical %0d) status %0d weak %0d passes %0d strobes %0d",
          outcome.bank,
          outcome.lsect,
          outcome.psect,
          outcome.status,
          outcome.weak_sector,
          outcome.log_count,
          outcome.strobes
      );
    endfunction

  endclass

endpackage
