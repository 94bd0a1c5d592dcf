// =============================================================================
// bch_host_other_pair.sv : host pair misses against golden pass pairs
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SCAN_SECTOR = 60;
  localparam int READ_SECTOR = 61;
  localparam int VOTE_SETTINGS = 2;

  int vote_counts[VOTE_SETTINGS] = '{1, 3};
  int vote_codes [VOTE_SETTINGS] = '{BIST_CTRL_VOTES_ONE, BIST_CTRL_VOTES_THREE};

  function automatic logic [31:0] line_addr(input int sector, input int line, input int word);
    return {10'd0, 1'(BANK), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes of the golden pass
  // ---------------------------------------------------------------------------
  // The golden pass reads the scan sector at the nominal code, pair by pair,
  // V strobes of line 2k and then V of line 2k + 1. Host pairs are two
  // strobes of the read sector. Any other strobe, or a host strobe inside a
  // scan pair, breaks a pair. The first strobe of a scan pair raises
  // pair_start for the stimulus.
  bit   golden;
  int   votes;
  int   scan_position;
  int   scan_base;
  int   host_position;
  int   host_base;
  int   pair_faults;
  int   golden_pairs;
  int   host_pairs;
  event pair_start;
  logic strobe_before;

  function automatic void note_fault(input string message);
    pair_faults++;
    if (pair_faults <= 20) cbr_tb.note({"pair fault: ", message});
  endfunction

  always @(posedge cbr_tb.clk) begin
    int psect;
    int line;
    int code;
    if (golden && cbr_tb.fm_rd_strobe[BANK] === 1'b1 && strobe_before !== 1'b1) begin
      psect = int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]);
      line  = int'(cbr_tb.fm_addr[BANK][LINE_W-1:0]);
      code  = int'(cbr_tb.fm_ref_code[BANK]);
      if (psect == SCAN_SECTOR && code != cbr_tb.ref_model.nominal_code(BANK)) begin
        golden = 1'b0;
        if (scan_position != 0) note_fault("golden pass ended inside a pair");
      end else if (psect == SCAN_SECTOR) begin
        if (host_position != 0) note_fault($sformatf("scan line %0d inside a host pair", line));
        host_position = 0;
        if (scan_position == 0) begin
          scan_base = line;
          if (line % 2 != 0) note_fault($sformatf("scan pair starts on odd line %0d", line));
          golden_pairs++;
          ->pair_start;
        end
        if (line != scan_base + (scan_position >= votes ? 1 : 0)) begin
          note_fault($sformatf("scan strobe %0d of a pair at line %0d, base %0d", scan_position,
                               line, scan_base));
        end
        scan_position = (scan_position + 1) % (2 * votes);
      end else if (psect == READ_SECTOR) begin
        if (scan_position != 0) begin
          note_fault($sformatf("host line %0d after scan strobe %0d of a pair", line,
                               scan_position));
        end
        if (host_position == 0) begin
          host_base = line;
          if (line % 2 != 0) note_fault($sformatf("host pair starts on odd line %0d", line));
          host_position = 1;
        end else begin
          if (line != host_base + 1) note_fault($sformatf("host second line %0d", line));
          host_position = 0;
          host_pairs++;
        end
      end else begin
        note_fault($sformatf("strobe of sector %0d line %0d in the golden pass", psect, line));
      end
    end
    strobe_before = cbr_tb.fm_rd_strobe[BANK];
  end

  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] value;
    logic        slverr;
    int          read_wait;
    int          bound;
    int          cycles;
    int          line;
    int          longest;
    int          offset;
    int          scans;

    cbr_tb.begin_test("bch_host_other_pair");
    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 12.0);
    foreach (entries[spare]) entries[spare] = '0;
    cbr_tb.bch_preload_mode(BANK, 1'b1, entries);
    cbr_tb.bch_preload_sector_random(BANK, SCAN_SECTOR, 32'h0B01);
    cbr_tb.bch_preload_sector_random(BANK, READ_SECTOR, 32'h0B02);
    for (int pair = 0; pair < LINES / 2; pair += 2) begin
      void'(cbr_tb.bch_inject(BANK, SCAN_SECTOR, pair, 1 + (pair / 2) % 2, 2'b11, 2'b11));
      void'(cbr_tb.bch_inject(BANK, READ_SECTOR, pair, 1 + (pair / 2) % 2, 2'b11, 2'b11));
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BANK, 1'b1, "bch_host_other_pair");
    cbr_tb.wait_banks_idle();
    read_wait = cbr_tb.ref_model.rd_wait == 0 ? 1 : cbr_tb.ref_model.rd_wait;
    line      = 0;

    for (int setting = 0; setting < VOTE_SETTINGS; setting++) begin
      votes   = vote_counts[setting];
      // another client's pair in flight or issued in the address phase,
      // strobes RD_WAIT apart (2 below RD_WAIT 2), section 17.4
      bound   = cbr_tb.ref_model.miss_latency(BANK) + 2 * votes * (read_wait < 2 ? 2 : read_wait) + 1;
      longest = 0;
      offset  = 0;
      scans   = 0;

      // a host miss started in every cycle of a scan pair, and one cycle on
      while (offset <= 2 * votes * (read_wait + 1) && scans < 8) begin
        scan_position = 0;
        host_position = 0;
        golden        = 1'b1;
        cbr_tb.wait_bank_idle(BANK);
        cbr_tb.u_apb.write(BIST_CTRL_OFFSET, BIST_CTRL_START_MASK
                           | (32'(BANK) << BIST_CTRL_BANK_LSB) | (32'(SCAN_SECTOR) << BIST_CTRL_SECT_LSB)
                           | (32'(vote_codes[setting]) << BIST_CTRL_VOTES_LSB), 4'hF, slverr);
        cbr_tb.check_eq(slverr, 1'b0, $sformatf("scan start with %0d votes", votes));
        scans++;
        while (golden && offset <= 2 * votes * (read_wait + 1)) begin
          string tag;
          bit    started;
          started = 1'b0;
          fork
            begin
              @(pair_start);
              started = 1'b1;
            end
            begin
              cbr_tb.wait_cycles(2_000);
            end
          join_any
          disable fork;
          if (!golden) break;
          if (!started) begin
            cbr_tb.check(1'b0, $sformatf("%0d votes: golden pass stopped without a search pass",
                                         votes));
            golden = 1'b0;
            break;
          end
          @(negedge cbr_tb.clk);
          if (offset > 0) cbr_tb.wait_cycles(offset);
          tag = $sformatf("%0d votes, host miss %0d cycles into a scan pair, line %0d", votes,
                          offset, line);
          cbr_tb.host_read_check(line_addr(READ_SECTOR, line, offset % 4), tag, 1'b0, 3'd2,
                                 cycles);
          cbr_tb.check(cycles <= bound, $sformatf("%s: data phase %0d cycles, bound %0d", tag,
                                                  cycles, bound));
          if (cycles > longest) longest = cycles;
          line = (line + 3) % LINES;
          if (golden) offset++;
        end
        golden = 1'b0;

        // the scan still ends
        cbr_tb.rf_wait_scan(4_000_000, value, $sformatf("scan with %0d votes", votes));
      end
      cbr_tb.check(offset > 2 * votes * (read_wait + 1), $sformatf(
                   "%0d votes: host misses at every offset of a scan pair", votes));
      cbr_tb.measure($sformatf("bch_host_behind_pair_longest_data_phase_votes_%0d", votes),
                     longest);
    end

    cbr_tb.check_eq(pair_faults, 0, "no pair broken in the golden passes");
    cbr_tb.check(golden_pairs > 0 && host_pairs > 0, $sformatf(
                 "golden pairs %0d and host pairs %0d seen", golden_pairs, host_pairs));
    cbr_tb.check_ecc_log("bch_host_other_pair", 1'b1);
    cbr_tb.finish();
  end

endmodule
