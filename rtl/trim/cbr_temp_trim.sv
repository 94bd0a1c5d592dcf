// =============================================================================
// cbr_temp_trim.sv : temperature bands and effective reference codes
// =============================================================================

module cbr_temp_trim
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sensor
    input logic [TEMP_W-1:0] temp_code,
    input logic              temp_valid,

    cbr_trim_reg_if.trim regs,
    cbr_trim_if.trim     store_0,
    cbr_trim_if.trim     store_1
);

  // ---------------------------------------------------------------------------
  // Sample and age
  // ---------------------------------------------------------------------------
  logic [ TEMP_W-1:0] sample_q;
  logic               seen_q;
  logic [STALE_W-1:0] age_q;
  logic               stale_q;
  logic               stale_event_q;
  logic               stale_next;

  // The age counts cycles from the last temp_valid, or from reset, and the
  // flag is high while it exceeds TRIM_STALE.
  assign stale_next = ~temp_valid & (age_q >= regs.stale_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q      <= '0;
      seen_q        <= 1'b0;
      age_q         <= '0;
      stale_q       <= 1'b0;
      stale_event_q <= 1'b0;
    end else begin
      if (temp_valid) begin
        sample_q <= temp_code;
        seen_q   <= 1'b1;
        age_q    <= STALE_W'(1);
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      stale_q       <= stale_next;
      stale_event_q <= stale_next & ~stale_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic        [NUM_BANKS-1:0] load_valid;
  logic        [NUM_BANKS-1:0] load_found;
  trim_table_t [NUM_BANKS-1:0] load_table;
  logic        [NUM_BANKS-1:0] clamp_event;
  logic        [NUM_BANKS-1:0] boot_go;

  assign load_valid = {store_1.load_valid, store_0.load_valid};
  assign load_found = {store_1.load_found, store_0.load_found};
  assign load_table = {store_1.load_table, store_0.load_table};

  localparam int unsigned MASTERS = 2;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [MASTERS-1:0] table_store;

    for (genvar master = 0; master < MASTERS; master++) begin : g_master
      assign table_store[master] = regs.table_store[master] &&
                                   regs.table_bank[master] == BANK_W'(b);
    end

    cbr_trim_bank #(
        .MASTERS(MASTERS)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .sample       (sample_q),
        .take         (temp_valid),
        .fresh        (seen_q & ~stale_q),
        .stale        (stale_q),
        .hyst         (regs.hyst),
        .dwell_limit  (regs.dwell),
        .enable       (regs.enable),
        .nominal_ref  (regs.nominal_ref),
        .pv_offset    (regs.pv_offset),
        .ev_offset    (regs.ev_offset),
        .wdata        (regs.wdata),
        .wstrb        (regs.wstrb),
        .write_select (regs.write_select),
        .enable_store (regs.enable_store),
        .nominal_store(regs.nominal_store),
        .pv_store     (regs.pv_offset_store),
        .ev_store     (regs.ev_offset_store),
        .load_valid   (load_valid[b]),
        .load_found   (load_found[b]),
        .load_table   (load_table[b]),
        .table_store  (table_store),
        .table_band   (regs.table_band),
        .wr_entry     (regs.wr_entry),
        .clamp_clear  (regs.clamp_clear[b]),
        .band         (regs.band[b]),
        .table_valid  (regs.table_valid[b]),
        .table_test   (regs.table_test[b]),
        .table_ok     (regs.table_ok[b]),
        .active       (regs.active[b]),
        .clamp        (regs.clamp[b]),
        .clamp_event  (clamp_event[b]),
        .codes        (regs.codes[b]),
        .table_out    (regs.table_[b]),
        .boot_go      (boot_go[b]),
        .code_pending (regs.code_pending[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign regs.stale        = stale_q;
  assign regs.seen         = seen_q;
  assign regs.sample       = sample_q;
  assign regs.stale_event  = stale_event_q;
  assign regs.clamp_event  = |clamp_event;

  // compactions write the table in use
  assign store_0.boot_go   = boot_go[0];
  assign store_0.use_valid = regs.table_valid[0];
  assign store_0.use_table = regs.table_[0];
  assign store_1.boot_go   = boot_go[1];
  assign store_1.use_valid = regs.table_valid[1];
  assign store_1.use_table = regs.table_[1];

endmodule
