// =============================================================================
// cbr_ref_disturb.sv : reference model of the read-disturb counters
// =============================================================================

package cbr_ref_disturb_pkg;
  import cbr_pkg::*;

  localparam int          BANKS         = 2;
  localparam int          SECTORS       = 264;
  localparam int          QUEUE_DEPTH   = 4;
  localparam int          LAST_LINE     = 511;
  localparam int          VALID_BOUND   = 16;
  localparam int          DROP_BOUND    = 16;
  localparam int unsigned COUNT_MAX     = 32'h7FFF_FFFF;
  localparam int unsigned THRESHOLD_RST = 32'h0010_0000;

  class cbr_ref_disturb;

    // -------------------------------------------------------------------------
    // State
    // -------------------------------------------------------------------------
    int unsigned threshold = THRESHOLD_RST;
    bit          auto_refresh;
    int unsigned count[BANKS][SECTORS];
    int          queue[BANKS][$];

    // Erase in flight per bank: its sector and whether every verify read
    // since its last pulse read all ones
    int          erase_sector[BANKS];
    bit          erase_clean[BANKS];

    // Events seen, for the tests' own bookkeeping
    int          reads_seen[BANKS];
    int          crossings_refused[BANKS];
    int          erases_ok[BANKS];

    function new();
      reset();
    endfunction

    // -------------------------------------------------------------------------
    // Clears
    // -------------------------------------------------------------------------
    function void reset();
      threshold    = THRESHOLD_RST;
      auto_refresh = 1'b0;
      clear_counts();
    endfunction

    // The boot clear leaves the threshold and AUTO_REFRESH to the register
    // reset, which reset() handles
    function void clear_counts();
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int psect = 0; psect < SECTORS; psect++) count[bank][psect] = 0;
        queue[bank].delete();
        erase_sector[bank]      = -1;
        erase_clean[bank]       = 1'b0;
        reads_seen[bank]        = 0;
        crossings_refused[bank] = 0;
        erases_ok[bank]         = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Queue
    // -------------------------------------------------------------------------
    function int find(input int bank, input int psect);
      for (int index = 0; index < queue[bank].size(); index++) begin
        if (queue[bank][index] == psect) return index;
      end
      return -1;
    endfunction

    function bit pending(input int bank, input int psect);
      return find(bank, psect) >= 0;
    endfunction

    function void remove(input int bank, input int psect);
      int index;
      index = find(bank, psect);
      if (index >= 0) queue[bank].delete(index);
      drop_heads();
    endfunction

    // Heads whose count lies below the threshold leave without a refresh.
    // The design has DROP_BOUND cycles for each, so a check waits that long.
    function void drop_heads();
      for (int bank = 0; bank < BANKS; bank++) begin
        while (queue[bank].size() > 0 && threshold != 0
               && count[bank][queue[bank][0]] < threshold) begin
          void'(queue[bank].pop_front());
        end
      end
    endfunction

    function void try_queue(input int bank, input int psect);
      if (threshold == 0 || count[bank][psect] < threshold || pending(bank, psect)) return;
      if (queue[bank].size() >= QUEUE_DEPTH) begin
        crossings_refused[bank]++;
        return;
      end
      queue[bank].push_back(psect);
    endfunction

    // -------------------------------------------------------------------------
    // Events
    // -------------------------------------------------------------------------
    function void read(input int bank, input int psect);
      if (psect >= SECTORS) return;
      reads_seen[bank]++;
      if (count[bank][psect] < COUNT_MAX) count[bank][psect]++;
      try_queue(bank, psect);
    endfunction

    // Erase ended OK, or the counter cleared at the end of a refresh
    function void clear(input int bank, input int psect);
      if (psect >= SECTORS) return;
      count[bank][psect] = 0;
      remove(bank, psect);
    endfunction

    // A committed record moved a logical sector off the sector, freed it or
    // retired it
    function void release_sector(input int bank, input int psect);
      remove(bank, psect);
    endfunction

    function void set_threshold(input int unsigned value);
      threshold = value & COUNT_MAX;
      drop_heads();
    endfunction

    // -------------------------------------------------------------------------
    // Erase outcome from the macro pins
    // -------------------------------------------------------------------------
    // An erase pulse opens the erase of its sector. The erase ends OK when
    // the verify read of the last line comes after verify reads that all read
    // every cell 1. A program pulse in the bank ends the watch.
    function void pulse(input int bank, input bit erase, input int psect);
      if (erase) begin
        erase_sector[bank] = psect;
        erase_clean[bank]  = 1'b1;
      end else begin
        erase_sector[bank] = -1;
      end
    endfunction

    // Verify reads come below the nominal code. Returns 1 when the read ended
    // the erase with status OK.
    function bit verify_read(input int bank, input int psect, input int line,
                             input bit all_ones);
      if (psect != erase_sector[bank]) return 1'b0;
      erase_clean[bank] &= all_ones;
      if (line != LAST_LINE) return 1'b0;
      erase_sector[bank] = -1;
      if (!erase_clean[bank]) return 1'b0;
      erases_ok[bank]++;
      clear(bank, psect);
      return 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Register views
    // -------------------------------------------------------------------------
    function logic [31:0] count_word(input int bank, input int psect);
      if (psect >= SECTORS) return 32'd0;
      return {pending(bank, psect), 31'(count[bank][psect])};
    endfunction

    function logic [31:0] queue_word();
      return (32'(queue[1].size()) << 4) | 32'(queue[0].size());
    endfunction

    function logic [31:0] entry_word(input int bank, input int index);
      if (index >= queue[bank].size()) return 32'd0;
      return 32'h8000_0000 | 32'(queue[bank][index]);
    endfunction

    function string describe(input int bank);
      string text;
      text = $sformatf("bank %0d queue [", bank);
      for (int index = 0; index < queue[bank].size(); index++) begin
        text = {text, $sformatf(" %0d(%0d)", queue[bank][index], count[bank][queue[bank][index]])};
      end
      return {text, " ]"};
    endfunction

  endclass

endpackage
