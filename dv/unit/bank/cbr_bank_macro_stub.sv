// =============================================================================
// cbr_bank_macro_stub.sv : behavioral flash macro of one bank for the bench
// =============================================================================

module cbr_bank_macro_stub
  import cbr_pkg::*;
  import cbr_ecc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    cbr_macro_if.macro pins
);

  // ---------------------------------------------------------------------------
  // Bench controls
  // ---------------------------------------------------------------------------
  int unsigned     settle_cycles = 85;
  int unsigned     hv_ramp = 20;
  int unsigned     drop_delay = 0;  // 0 draws one to three cycles
  bit              hv_never = 0;
  bit              hv_lost = 0;  // ready falls while the request stays high
  int              stuck_code = -1;  // this code never settles
  int unsigned     blip_cycle = 0;  // one high in this cycle of a new code
  maddr_t          noise_addr = '0;
  codeword_t       noise_masks                                              [$];
  maddr_t          noise_addr_hi = '0;
  codeword_t       noise_masks_hi                                           [$];

  // ---------------------------------------------------------------------------
  // State seen by the bench
  // ---------------------------------------------------------------------------
  longint unsigned cycle = 0;
  longint unsigned change_cycle = 0;
  longint unsigned rise_cycle = 0;
  longint unsigned strobe_cycle = 0;
  int unsigned     strobes = 0;
  int unsigned     changes = 0;
  int unsigned     stale_changes = 0;
  int unsigned     stale_rises = 0;
  int unsigned     errors = 0;
  bit              code_settled = 0;
  maddr_t          strobe_addr;
  ref_t            strobe_code;
  codeword_t       strobe_value;

  // cells
  bit              erased                                                   [int];
  codeword_t       programmed                                               [int];
  longint unsigned erase_run                                                [int];
  int unsigned     prog_run = 0;
  int unsigned     prog_runs = 0;
  maddr_t          prog_addr;
  codeword_t       prog_mask;
  int              erase_sector = -1;

  // ---------------------------------------------------------------------------
  // Cell contents
  // ---------------------------------------------------------------------------
  function automatic line_t base_data(input maddr_t addr);
    logic [31:0] word;
    word = 32'(addr) * 32'h9E37_79B1 ^ 32'h5A5A_0F0F;
    return {word, ~word, word ^ 32'h1234_5678, {word[15:0], word[31:16]}};
  endfunction

  function automatic codeword_t cells(input maddr_t addr);
    if (programmed.exists(int'(addr))) begin
      return programmed[int'(addr)];
    end
    if (erased.exists(int'(addr.psect))) begin
      return '1;
    end
    return ecc_encode(base_data(addr));
  endfunction

  // A base line read away from nominal loses one data bit, so a wrong code
  // shows up as a corrected single error.
  function automatic codeword_t code_flip(input maddr_t addr, input ref_t code);
    if (programmed.exists(int'(addr)) || erased.exists(int'(addr.psect))) begin
      return '0;
    end
    if (code == cfg.nominal_ref) begin
      return '0;
    end
    return codeword_t'(1) << (int'(code) % DATA_W);
  endfunction

  function automatic codeword_t read_value(input maddr_t addr, input ref_t code);
    return cells(addr) ^ code_flip(addr, code);
  endfunction

  // ---------------------------------------------------------------------------
  // Pin model, sampled just after each edge
  // ---------------------------------------------------------------------------
  ref_t            code_q = '0;
  longint unsigned drop_cycle = 0;
  longint unsigned old_drop = 0;
  longint unsigned old_rise = 0;
  bit              reading = 0;
  int unsigned     read_count = 0;
  ref_t            read_code;
  int unsigned     hv_count = 0;
  bit              hv_ready_q = 0;
  bit              hv_ready_prev = 0;
  bit              settle_q = 1;

  initial begin
    pins.settle_done = 1'b1;
    pins.hv_ready    = 1'b0;
    pins.rdata       = 'x;
  end

  always @(posedge clk) begin
    #0.1;
    cycle++;

    // a reset of the bank abandons its read
    if (!rst_n) begin
      reading = 0;
    end

    // Reference code and settle-done. The macro notices a change only at
    // its drop, so until then the old code's own schedule still applies and
    // its rise can land after the change.
    if (pins.ref_code !== code_q) begin
      if (settle_q && cycle < rise_cycle + 3 && strobe_cycle < change_cycle) begin
        stale_changes++;
      end
      code_q       = pins.ref_code;
      old_drop     = drop_cycle;
      old_rise     = rise_cycle;
      change_cycle = cycle;
      drop_cycle   = cycle + ((drop_delay != 0) ? drop_delay : $urandom_range(3, 1));
      rise_cycle   = (int'(code_q) == stuck_code) ? 64'hFFFF_FFFF_FFFF : cycle + settle_cycles;
      code_settled = 0;
      changes++;
      if (reading) begin
        $error("macro stub: reference code changed during a read");
        errors++;
      end
    end
    if (cycle < drop_cycle) begin
      if (cycle >= old_rise) begin
        if (!settle_q && old_rise >= change_cycle) begin
          stale_rises++;
        end
        settle_q = 1;
      end else if (cycle >= old_drop) begin
        settle_q = 0;
      end
    end else if (cycle >= rise_cycle) begin
      settle_q     = 1;
      code_settled = 1;
    end else begin
      settle_q = 0;
    end
    if (blip_cycle != 0 && !code_settled && cycle - change_cycle + 1 == longint'(blip_cycle)) begin
      settle_q = 1;
    end
    pins.settle_done = settle_q;

    // HV ramp. The enables follow HV ready through the design, so they are
    // looked at only after the new value has propagated.
    hv_ready_prev = hv_ready_q;
    if (!pins.hv_req) begin
      hv_count   = 0;
      hv_ready_q = 0;
    end else begin
      hv_count++;
      hv_ready_q = !hv_never && !hv_lost && (hv_count >= hv_ramp);
    end
    pins.hv_ready = hv_ready_q;
    #0.1;

    // enables, checked against HV ready of this cycle and the one before
    if (pins.prog_en && pins.erase_en) begin
      $error("macro stub: program and erase enabled together");
      errors++;
    end
    if ((pins.prog_en || pins.erase_en) && !(hv_ready_q && hv_ready_prev)) begin
      $error("macro stub: pulse enable without HV ready");
      errors++;
    end

    if (pins.prog_en) begin
      prog_run++;
      prog_addr = pins.addr;
      prog_mask = pins.prog_mask;
    end else if (prog_run != 0) begin
      if (prog_run >= cfg.prog_pulse) begin
        programmed[int'(prog_addr)] = cells(prog_addr) & ~prog_mask;
      end
      prog_runs++;
      prog_run = 0;
    end

    if (pins.erase_en) begin
      erase_sector = int'(pins.addr.psect);
      if (!erase_run.exists(erase_sector)) begin
        erase_run[erase_sector] = 0;
      end
      erase_run[erase_sector]++;
      if (erase_run[erase_sector] >= cfg.erase_pulse) begin
        erased[erase_sector] = 1;
        foreach (programmed[key]) begin
          if ((key >> LINE_W) == erase_sector) begin
            programmed.delete(key);
          end
        end
      end
    end

    // read access, X until the data is valid
    if (reading) begin
      read_count++;
      if (read_count >= cfg.rd_wait) begin
        pins.rdata = strobe_value;
        reading    = 0;
      end
    end
    if (pins.rd_strobe) begin
      if (pins.prog_en || pins.erase_en) begin
        $error("macro stub: read strobe during a pulse");
        errors++;
      end
      if (!code_settled) begin
        $error("macro stub: read strobe before the reference settled");
        errors++;
      end
      strobe_addr  = pins.addr;
      strobe_code  = pins.ref_code;
      strobe_cycle = cycle;
      strobe_value = read_value(pins.addr, pins.ref_code);
      if (pins.addr == noise_addr && noise_masks.size() != 0) begin
        strobe_value ^= noise_masks.pop_front();
      end else if (pins.addr == noise_addr_hi && noise_masks_hi.size() != 0) begin
        strobe_value ^= noise_masks_hi.pop_front();
      end
      strobes++;
      read_count = 1;
      read_code  = pins.ref_code;
      if (cfg.rd_wait <= 1) begin
        pins.rdata = strobe_value;
        reading    = 0;
      end else begin
        pins.rdata = 'x;
        reading    = 1;
      end
    end
  end

endmodule
