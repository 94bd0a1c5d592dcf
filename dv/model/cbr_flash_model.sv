// =============================================================================
// cbr_flash_model.sv : two-bank flash macro model, pin timing
// =============================================================================

package cbr_flash_dpi_pkg;

  import "DPI-C" function void fm_init(input int seed);
  import "DPI-C" function void fm_config(
    input real erased_mean,
    input real erased_sigma,
    input real prog_mean,
    input real prog_sigma,
    input real tail_fraction,
    input real tail_sigma
  );
  import "DPI-C" function void fm_config_steps(
    input real prog_step_mean,
    input real prog_step_sigma,
    input real erase_step_mean,
    input real erase_step_sigma
  );
  import "DPI-C" function void fm_config_verify(
    input real erased_cap,
    input real prog_floor
  );
  import "DPI-C" function real fm_threshold(
    input int bank,
    input int psect,
    input int line,
    input int bit_index
  );
  import "DPI-C" function void fm_force_threshold(
    input int  bank,
    input int  psect,
    input int  line,
    input int  bit_index,
    input real value,
    input int  stuck
  );
  import "DPI-C" function void fm_preload_line(
    input int bank,
    input int psect,
    input int line,
    input bit [136:0] codeword
  );
  import "DPI-C" function void fm_preload_sector_erased(
    input int bank,
    input int psect
  );
  import "DPI-C" function void fm_read_line(
    input int bank,
    input int psect,
    input int line,
    input int code,
    input real sigma,
    output bit [136:0] data
  );
  import "DPI-C" function int fm_ones_at(
    input int bank,
    input int psect,
    input int line,
    input int code
  );
  import "DPI-C" function void fm_program(
    input int bank,
    input int psect,
    input int line,
    input bit [136:0] mask,
    input real fraction
  );
  import "DPI-C" function void fm_erase(
    input int  bank,
    input int  psect,
    input real fraction
  );
  import "DPI-C" function void fm_config_temperature(
    input real reference_code,
    input real prog_coefficient,
    input real erased_coefficient,
    input real split
  );
  import "DPI-C" function void fm_set_temperature(input int code);
  import "DPI-C" function int fm_touched_lines();
  import "DPI-C" function int fm_random(input int range);

endpackage

module cbr_flash_model
  import cbr_pkg::*;
  import cbr_flash_dpi_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [NUM_BANKS-1:0]              fm_rd_strobe,
    input  logic [NUM_BANKS-1:0][MADDR_W-1:0] fm_addr,
    output logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_rdata,
    input  logic [NUM_BANKS-1:0][  REF_W-1:0] fm_ref_code,
    output logic [NUM_BANKS-1:0]              fm_settle_done,
    input  logic [NUM_BANKS-1:0]              fm_hv_req,
    input  logic [NUM_BANKS-1:0]              fm_hv_mode,
    output logic [NUM_BANKS-1:0]              fm_hv_ready,
    input  logic [NUM_BANKS-1:0]              fm_prog_en,
    input  logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_prog_mask,
    input  logic [NUM_BANKS-1:0]              fm_erase_en
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  realtime                         access_time = 25ns;
  realtime                         settle_time = 200ns;
  realtime                         hv_ramp = 1000ns;
  real                             noise_sigma = 0.0;
  int                              prog_full_cycles = 64;
  int                              erase_full_cycles = 4096;

  // temperature term, off by default
  real                             temp_reference = 100.0;
  real                             temp_prog_coefficient = 0.0;
  real                             temp_erased_coefficient = 0.0;
  real                             temp_split = 128.0;
  int                              temp_code = 100;

  // ---------------------------------------------------------------------------
  // State and counters
  // ---------------------------------------------------------------------------
  bit                              powered = 1'b1;
  bit                              started = 1'b0;
  longint unsigned                 cycle = 0;
  realtime                         last_edge = 0;
  int                              protocol_errors = 0;

  int                              reads                    [NUM_BANKS];
  int                              prog_pulses              [NUM_BANKS];
  int                              erase_pulses             [NUM_BANKS];
  longint unsigned                 last_read_cycle          [NUM_BANKS];
  int                              last_read_psect          [NUM_BANKS];
  int                              last_read_line           [NUM_BANKS];
  int                              last_read_code           [NUM_BANKS];

  logic            [NUM_BANKS-1:0] pulse_start;

  // drift after program, keyed by line_key
  typedef struct {
    logic [CODE_W-1:0] cells;
    real               value;
    int                code;
    bit                programmed;
  } drift_t;

  drift_t                          drift                    [int];
  int                              drift_fired              [NUM_BANKS];

  logic                            strobe_prev              [NUM_BANKS];

  // optional trace of every strobe, for tests that check the read order
  bit                              trace_reads = 1'b0;
  longint unsigned                 trace_cycle              [        $];
  int                              trace_bank               [        $];
  int                              trace_psect              [        $];
  int                              trace_line               [        $];
  int                              trace_code               [        $];

  // access pipeline
  realtime                         strobe_rise              [NUM_BANKS];
  realtime                         valid_at                 [NUM_BANKS];
  int                              read_gen                 [NUM_BANKS];
  bit                              access_open              [NUM_BANKS];
  logic            [    REF_W-1:0] access_code              [NUM_BANKS];
  logic            [  MADDR_W-1:0] access_addr              [NUM_BANKS];
  logic            [   CODE_W-1:0] rdata_q                  [NUM_BANKS];

  // settling
  logic            [    REF_W-1:0] last_code                [NUM_BANKS];
  bit                              code_known               [NUM_BANKS];
  longint unsigned                 drop_cycle               [NUM_BANKS];
  realtime                         rise_at                  [NUM_BANKS];
  bit                              settling                 [NUM_BANKS];
  bit                              dropped                  [NUM_BANKS];
  logic                            settle_q                 [NUM_BANKS];
  longint unsigned                 change_cycle             [NUM_BANKS];

  // settle faults: a code that never settles, and a one-cycle high of
  // settle-done in a given cycle of a new code (1 is its first cycle)
  bit                              settle_stuck             [NUM_BANKS];
  int                              settle_blip              [NUM_BANKS];

  // high voltage and pulses
  logic                            hv_q                     [NUM_BANKS];
  realtime                         hv_on_at                 [NUM_BANKS];
  bit                              hv_pending               [NUM_BANKS];
  logic                            hv_mode_q                [NUM_BANKS];
  logic                            prog_prev                [NUM_BANKS];
  logic                            erase_prev               [NUM_BANKS];
  int                              pulse_cycles             [NUM_BANKS];
  logic            [  MADDR_W-1:0] pulse_addr               [NUM_BANKS];
  logic            [   CODE_W-1:0] pulse_mask               [NUM_BANKS];

  initial begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      reads[bank]           = 0;
      prog_pulses[bank]     = 0;
      erase_pulses[bank]    = 0;
      last_read_cycle[bank] = 0;
      last_read_psect[bank] = -1;
      last_read_line[bank]  = -1;
      last_read_code[bank]  = -1;
      strobe_rise[bank]     = 0;
      valid_at[bank]        = 0;
      read_gen[bank]        = 0;
      access_open[bank]     = 1'b0;
      access_code[bank]     = '0;
      access_addr[bank]     = '0;
      rdata_q[bank]         = 'x;
      last_code[bank]       = '0;
      code_known[bank]      = 1'b0;
      drop_cycle[bank]      = 0;
      rise_at[bank]         = 0;
      settling[bank]        = 1'b0;
      dropped[bank]         = 1'b0;
      settle_q[bank]        = 1'b1;
      change_cycle[bank]    = 0;
      settle_stuck[bank]    = 1'b0;
      settle_blip[bank]     = 0;
      hv_q[bank]            = 1'b0;
      hv_on_at[bank]        = 0;
      hv_pending[bank]      = 1'b0;
      hv_mode_q[bank]       = 1'b0;
      prog_prev[bank]       = 1'b0;
      erase_prev[bank]      = 1'b0;
      pulse_cycles[bank]    = 0;
      pulse_addr[bank]      = '0;
      pulse_mask[bank]      = '0;
      strobe_prev[bank]     = 1'b0;
      drift_fired[bank]     = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Backdoor
  // ---------------------------------------------------------------------------
  function automatic void init(input int unsigned seed);
    fm_init(int'(seed));
    void'($value$plusargs("temp_ref=%f", temp_reference));
    void'($value$plusargs("temp_prog_coef=%f", temp_prog_coefficient));
    void'($value$plusargs("temp_erased_coef=%f", temp_erased_coefficient));
    void'($value$plusargs("temp_split=%f", temp_split));
    fm_config_temperature(temp_reference, temp_prog_coefficient, temp_erased_coefficient,
                          temp_split);
    fm_set_temperature(temp_code);
  endfunction

  // Every threshold moves by coefficient x (sensor code - reference code),
  // with the programmed coefficient for cells at or above the split level.
  function automatic void set_temperature_model(input real prog_coefficient,
                                                input real erased_coefficient,
                                                input real reference_code = 100.0,
                                                input real split = 128.0);
    temp_prog_coefficient   = prog_coefficient;
    temp_erased_coefficient = erased_coefficient;
    temp_reference          = reference_code;
    temp_split              = split;
    fm_config_temperature(temp_reference, temp_prog_coefficient, temp_erased_coefficient,
                          temp_split);
  endfunction

  function automatic void set_temperature(input int code);
    temp_code = code;
    fm_set_temperature(code);
  endfunction

  function automatic void preload_line(input int bank, input int psect, input int line,
                                       input logic [CODE_W-1:0] codeword);
    fm_preload_line(bank, psect, line, codeword);
  endfunction

  function automatic void preload_sector_erased(input int bank, input int psect);
    fm_preload_sector_erased(bank, psect);
  endfunction

  function automatic real peek_threshold(input int bank, input int psect, input int line,
                                         input int bit_index);
    return fm_threshold(bank, psect, line, bit_index);
  endfunction

  function automatic void force_threshold(input int bank, input int psect, input int line,
                                          input int bit_index, input real value);
    fm_force_threshold(bank, psect, line, bit_index, value, 0);
  endfunction

  // A stuck cell keeps its threshold through every pulse.
  function automatic void stick_cell(input int bank, input int psect, input int line,
                                     input int bit_index, input real value);
    fm_force_threshold(bank, psect, line, bit_index, value, 1);
  endfunction

  function automatic int line_key(input int bank, input int psect, input int line);
    return (bank << 20) | (psect << 10) | line;
  endfunction

  // Charge loss after a program. Once a program pulse has reached the line,
  // the first strobe of it at a code at or below trigger_code moves the given
  // cells to value before the read, so the program verify passes and a later
  // read at the nominal code sees the drift. It fires once.
  function automatic void set_drift(input int bank, input int psect, input int line,
                                    input logic [CODE_W-1:0] cells, input real value,
                                    input int trigger_code);
    drift_t entry;
    entry.cells      = cells;
    entry.value      = value;
    entry.code       = trigger_code;
    entry.programmed = 1'b0;
    drift[line_key(bank, psect, line)] = entry;
  endfunction

  function automatic void clear_drift();
    drift.delete();
  endfunction

  function automatic logic [CODE_W-1:0] read_ideal(input int bank, input int psect, input int line,
                                                   input int code);
    bit [CODE_W-1:0] data;
    fm_read_line(bank, psect, line, code, 0.0, data);
    return data;
  endfunction

  function automatic void set_noise(input real sigma);
    noise_sigma = sigma;
  endfunction

  function automatic void set_access_time(input realtime value);
    access_time = value;
  endfunction

  function automatic void set_settle_time(input realtime value);
    settle_time = value;
  endfunction

  // Every later code change of the bank leaves settle-done low while set.
  function automatic void set_settle_stuck(input int bank, input bit value);
    settle_stuck[bank] = value;
  endfunction

  // Settle-done drops at once after each later code change and is high for
  // one cycle in the given cycle of the new code; 0 turns it off.
  function automatic void set_settle_blip(input int bank, input int code_cycle);
    settle_blip[bank] = code_cycle;
  endfunction

  function automatic void set_hv_ramp(input realtime value);
    hv_ramp = value;
  endfunction

  function automatic void set_full_pulses(input int prog_cycles, input int erase_cycles);
    prog_full_cycles  = prog_cycles;
    erase_full_cycles = erase_cycles;
  endfunction

  function automatic void set_cells(input real erased_mean, input real erased_sigma,
                                    input real prog_mean, input real prog_sigma,
                                    input real tail_fraction, input real tail_sigma);
    fm_config(erased_mean, erased_sigma, prog_mean, prog_sigma, tail_fraction, tail_sigma);
  endfunction

  // Verify cut of the distribution bodies; a wide value turns it off.
  function automatic void set_verify_cut(input real erased_cap, input real prog_floor);
    fm_config_verify(erased_cap, prog_floor);
  endfunction

  function automatic void set_steps(input real prog_step_mean, input real prog_step_sigma,
                                    input real erase_step_mean, input real erase_step_sigma);
    fm_config_steps(prog_step_mean, prog_step_sigma, erase_step_mean, erase_step_sigma);
  endfunction

  function automatic void protocol_error(input int bank, input string message);
    protocol_errors++;
    $display("[%0t] MACRO PROTOCOL ERROR bank %0d: %s", $time, bank, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Power loss
  // ---------------------------------------------------------------------------
  function automatic void end_pulse(input int bank);
    maddr_t address;
    address = maddr_t'(pulse_addr[bank]);
    if (prog_prev[bank]) begin
      fm_program(bank, int'(address.psect), int'(address.line), pulse_mask[bank],
                 real'(pulse_cycles[bank]) / real'(prog_full_cycles));
      if (drift.exists(line_key(bank, int'(address.psect), int'(address.line)))) begin
        drift[line_key(bank, int'(address.psect), int'(address.line))].programmed = 1'b1;
      end
    end
    if (erase_prev[bank]) begin
      fm_erase(bank, int'(address.psect), real'(pulse_cycles[bank]) / real'(erase_full_cycles));
    end
    prog_prev[bank]    = 1'b0;
    erase_prev[bank]   = 1'b0;
    pulse_cycles[bank] = 0;
  endfunction

  // Cuts power now. A pulse in progress gets the shift of the cycles it had,
  // and every pin is ignored until rst_n is seen low.
  function automatic void power_loss();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      end_pulse(bank);
      read_gen[bank]++;
      access_open[bank] = 1'b0;
      rdata_q[bank]     = 'x;
      settle_q[bank]    = 1'b0;
      hv_q[bank]        = 1'b0;
      hv_pending[bank]  = 1'b0;
      settling[bank]    = 1'b0;
    end
    powered = 1'b0;
    $display("[%0t] MACRO power lost", $time);
  endfunction

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fm_rdata[bank] = rdata_q[bank];
      fm_settle_done[bank] = settle_q[bank];
      fm_hv_ready[bank] = hv_q[bank];
      pulse_start[bank]    = powered && ((fm_prog_en[bank] === 1'b1 && !prog_prev[bank])
                                      || (fm_erase_en[bank] === 1'b1 && !erase_prev[bank]));
    end
  end

  // rdata is unknown from the strobe edge itself, so a capture one cycle
  // early sees X rather than the previous line.
  // The access starts at the strobe edge itself: rdata turns unknown at once,
  // so a capture one cycle early sees X rather than the previous line. The
  // address and code are taken 1 ps later, because they come from flops of
  // the same clock edge as the strobe.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_strobe
    always @(posedge fm_rd_strobe[bank]) begin
      if (powered && started) begin
        if (access_open[bank] && $realtime < valid_at[bank]) begin
          protocol_error(bank, "strobe during access");
        end
        strobe_rise[bank] = $realtime;
        read_gen[bank]++;
        rdata_q[bank]     = 'x;
        access_open[bank] = 1'b0;
        #1ps;
        start_access(bank);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-cycle behaviour, on values sampled at the rising edge
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit restored;
    cycle++;
    restored = 1'b0;

    if (!powered && rst_n === 1'b0) begin
      powered  = 1'b1;
      restored = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        settle_q[bank]   = 1'b1;
        code_known[bank] = 1'b0;
      end
      $display("[%0t] MACRO power restored", $time);
    end

    // Pins are not looked at until a rising edge with rst_n low has passed,
    // because before it the flops of the design hold their power-up values.
    // The edge that restores power still shows the pins from before the cut.
    if (powered && started && !restored) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sample_bank(bank);
      end
    end
    if (rst_n === 1'b0) started = 1'b1;

    last_edge = $realtime;
  end

  task automatic sample_bank(input int bank);
    logic   strobe;
    logic   prog;
    logic   erase;
    maddr_t address;

    strobe  = fm_rd_strobe[bank];
    prog    = fm_prog_en[bank];
    erase   = fm_erase_en[bank];
    address = maddr_t'(fm_addr[bank]);

    // access window; a system reset may move the pins of an access, which
    // then never delivers its data
    if (access_open[bank] && $realtime >= valid_at[bank]) access_open[bank] = 1'b0;
    if (access_open[bank] && rst_n !== 1'b1) begin
      access_open[bank] = 1'b0;
      read_gen[bank]++;
      rdata_q[bank] = 'x;
    end
    if (access_open[bank]) begin
      if (fm_ref_code[bank] !== access_code[bank])
        protocol_error(bank, "code change during access");
      if (fm_addr[bank] !== access_addr[bank]) protocol_error(bank, "address change during access");
    end

    // reference code and settling; the first known code after power-up is
    // taken as settled
    if (!$isunknown(fm_ref_code[bank])) begin
      if (code_known[bank] && fm_ref_code[bank] != last_code[bank]) begin
        settling[bank]   = 1'b1;
        dropped[bank]    = 1'b0;
        drop_cycle[bank] = cycle + longint'(fm_random(3));
        rise_at[bank]    = last_edge + settle_time;
        change_cycle[bank] = cycle;
        if (settle_blip[bank] > 0) drop_cycle[bank] = cycle;
      end
      last_code[bank]  = fm_ref_code[bank];
      code_known[bank] = 1'b1;
    end
    if (settling[bank]) begin
      if (!dropped[bank] && cycle >= drop_cycle[bank]) begin
        settle_q[bank] <= 1'b0;
        dropped[bank] = 1'b1;
      end else if (dropped[bank] && $realtime >= rise_at[bank] && !settle_stuck[bank]) begin
        settle_q[bank] <= 1'b1;
        settling[bank] = 1'b0;
      end else if (dropped[bank] && settle_blip[bank] > 0) begin
        // the value set at this edge is seen in code cycle (cycle - change) + 2
        settle_q[bank] <= (cycle - change_cycle[bank] + 2 == longint'(settle_blip[bank]));
      end
    end

    // high voltage
    if (fm_hv_req[bank] === 1'b1) begin
      if (!hv_q[bank] && !hv_pending[bank]) begin
        hv_pending[bank] = 1'b1;
        hv_on_at[bank]   = last_edge + hv_ramp;
        hv_mode_q[bank]  = fm_hv_mode[bank];
      end else if (fm_hv_mode[bank] !== hv_mode_q[bank]) begin
        protocol_error(bank, "HV mode change while HV requested");
        hv_mode_q[bank] = fm_hv_mode[bank];
      end
      if (hv_pending[bank] && $realtime >= hv_on_at[bank]) begin
        hv_q[bank] <= 1'b1;
        hv_pending[bank] = 1'b0;
      end
    end else begin
      hv_q[bank] <= 1'b0;
      hv_pending[bank] = 1'b0;
    end

    // pulses
    if (prog === 1'b1 && erase === 1'b1) protocol_error(bank, "program and erase enables together");
    if ((prog === 1'b1 || erase === 1'b1) && hv_q[bank] !== 1'b1) begin
      protocol_error(bank, "pulse without HV ready");
    end
    if (prog === 1'b1 && fm_hv_mode[bank] !== 1'b0)
      protocol_error(bank, "program pulse in erase mode");
    if (erase === 1'b1 && fm_hv_mode[bank] !== 1'b1)
      protocol_error(bank, "erase pulse in program mode");
    if ((prog_prev[bank] && prog !== 1'b1) || (erase_prev[bank] && erase !== 1'b1)) begin
      end_pulse(bank);
    end
    if (prog === 1'b1 && erase !== 1'b1) begin
      if (!prog_prev[bank]) begin
        prog_prev[bank]    = 1'b1;
        pulse_cycles[bank] = 0;
        pulse_addr[bank]   = fm_addr[bank];
        pulse_mask[bank]   = fm_prog_mask[bank];
        prog_pulses[bank]++;
      end else if (fm_addr[bank] !== pulse_addr[bank] || fm_prog_mask[bank] !== pulse_mask[bank]) begin
        protocol_error(bank, "address or mask change during program pulse");
      end
      pulse_cycles[bank]++;
    end else if (erase === 1'b1 && prog !== 1'b1) begin
      if (!erase_prev[bank]) begin
        erase_prev[bank]   = 1'b1;
        pulse_cycles[bank] = 0;
        pulse_addr[bank]   = fm_addr[bank];
        erase_pulses[bank]++;
      end else if (fm_addr[bank][MADDR_W-1-:PSECT_W] !== pulse_addr[bank][MADDR_W-1-:PSECT_W]) begin
        protocol_error(bank, "sector change during erase pulse");
      end
      pulse_cycles[bank]++;
    end

    // read strobe
    if (strobe === 1'b1) begin
      if (settle_q[bank] !== 1'b1) protocol_error(bank, "strobe while settle-done low");
      if (prog_prev[bank] || erase_prev[bank]) protocol_error(bank, "strobe during a pulse");
      if (strobe_prev[bank] === 1'b1) protocol_error(bank, "strobe longer than one cycle");
    end
    strobe_prev[bank] = strobe;
  endtask

  task automatic start_access(input int bank);
    maddr_t               address;
    bit      [CODE_W-1:0] data;
    realtime              delay;
    if ($isunknown(fm_addr[bank]) || $isunknown(fm_ref_code[bank])) begin
      protocol_error(bank, "strobe with unknown address or code");
      return;
    end
    address = maddr_t'(fm_addr[bank]);
    apply_drift(bank, int'(address.psect), int'(address.line), int'(fm_ref_code[bank]));
    fm_read_line(bank, int'(address.psect), int'(address.line), int'(fm_ref_code[bank]),
                 noise_sigma, data);
    reads[bank]++;
    last_read_cycle[bank] = cycle;
    last_read_psect[bank] = int'(address.psect);
    last_read_line[bank]  = int'(address.line);
    last_read_code[bank]  = int'(fm_ref_code[bank]);
    if (trace_reads) begin
      trace_cycle.push_back(cycle);
      trace_bank.push_back(bank);
      trace_psect.push_back(int'(address.psect));
      trace_line.push_back(int'(address.line));
      trace_code.push_back(int'(fm_ref_code[bank]));
    end
    access_open[bank] = 1'b1;
    access_code[bank] = fm_ref_code[bank];
    access_addr[bank] = fm_addr[bank];
    valid_at[bank]    = strobe_rise[bank] + access_time;
    delay             = valid_at[bank] - $realtime;
    if (delay < 0) delay = 0;
    fork
      deliver(bank, read_gen[bank], delay, data);
    join_none
  endtask

  function automatic void apply_drift(input int bank, input int psect, input int line,
                                      input int code);
    int key;
    key = line_key(bank, psect, line);
    if (!drift.exists(key) || !drift[key].programmed || code > drift[key].code) return;
    for (int index = 0; index < CODE_W; index++) begin
      if (drift[key].cells[index]) fm_force_threshold(bank, psect, line, index, drift[key].value, 0);
    end
    drift.delete(key);
    drift_fired[bank]++;
    $display("[%0t] MACRO drift of bank %0d sector %0d line %0d", $time, bank, psect, line);
  endfunction

  task automatic deliver(input int bank, input int gen, input realtime delay,
                         input bit [CODE_W-1:0] data);
    #(delay);
    if (powered && gen == read_gen[bank]) rdata_q[bank] = data;
  endtask

endmodule
