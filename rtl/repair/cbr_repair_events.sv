// =============================================================================
// cbr_repair_events.sv : release and clear events of the disturb counters
// =============================================================================

module cbr_repair_events
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bank of the running command
    input logic [BANK_W-1:0] bank,

    // sectors a committed record moved off, freed or retired
    input logic               release_add,
    input logic [ SPARES-1:0] release_spares,
    input logic               release_main,
    input logic [PSECT_W-1:0] main_psect,

    // counter clears at the end of a refresh, the source and the sector L
    // ends on when the refresh wrote it
    input logic               clear_add,
    input logic [PSECT_W-1:0] clear_source,
    input logic               clear_end,
    input logic [PSECT_W-1:0] clear_end_psect,

    output logic idle,

    cbr_disturb_if.engine dist_0,
    cbr_disturb_if.engine dist_1
);

  // ---------------------------------------------------------------------------
  // Pending releases, one sent per cycle
  // ---------------------------------------------------------------------------
  logic [ SPARES-1:0] pending_spares_q;
  logic               pending_main_q;
  logic [PSECT_W-1:0] main_psect_q;
  logic [SPARE_W-1:0] next_spare;
  logic [ SPARES-1:0] next_mask;

  always_comb begin
    next_spare = '0;
    for (int spare = SPARES - 1; spare >= 0; spare--) begin
      if (pending_spares_q[spare]) next_spare = SPARE_W'(spare);
    end
  end

  assign next_mask = SPARES'(1) << next_spare;

  logic               release_valid_q;
  logic [PSECT_W-1:0] release_psect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_spares_q <= '0;
      pending_main_q   <= 1'b0;
      main_psect_q     <= '0;
      release_valid_q  <= 1'b0;
      release_psect_q  <= '0;
    end else begin
      release_valid_q <= 1'b0;

      if (pending_main_q) begin
        release_valid_q <= 1'b1;
        release_psect_q <= main_psect_q;
        pending_main_q  <= 1'b0;
      end else if (pending_spares_q != '0) begin
        release_valid_q  <= 1'b1;
        release_psect_q  <= spare_psect(next_spare);
        pending_spares_q <= pending_spares_q & ~next_mask;
      end

      // The engine starts a record write only once this unit is idle.
      if (release_add) begin
        pending_spares_q <= release_spares;
        pending_main_q   <= release_main;
        main_psect_q     <= main_psect;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending clears, the source first
  // ---------------------------------------------------------------------------
  // The counters take one clear per cycle and bank.
  logic               pending_source_q;
  logic               pending_end_q;
  logic [PSECT_W-1:0] source_psect_q;
  logic [PSECT_W-1:0] end_psect_q;
  logic               clear_valid_q;
  logic [PSECT_W-1:0] clear_psect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_source_q <= 1'b0;
      pending_end_q    <= 1'b0;
      source_psect_q   <= '0;
      end_psect_q      <= '0;
      clear_valid_q    <= 1'b0;
      clear_psect_q    <= '0;
    end else begin
      clear_valid_q <= 1'b0;

      if (pending_source_q) begin
        clear_valid_q    <= 1'b1;
        clear_psect_q    <= source_psect_q;
        pending_source_q <= 1'b0;
      end else if (pending_end_q) begin
        clear_valid_q <= 1'b1;
        clear_psect_q <= end_psect_q;
        pending_end_q <= 1'b0;
      end

      if (clear_add) begin
        pending_source_q <= 1'b1;
        pending_end_q    <= clear_end;
        source_psect_q   <= clear_source;
        end_psect_q      <= clear_end_psect;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // The unit is idle once the counters of both banks report every event sent
  // to them in their queue, so the engine ends a command only when the
  // issuer can no longer see a sector it released or cleared as a queue head.
  assign idle = ~pending_main_q & (pending_spares_q == '0) & ~release_valid_q &
      ~pending_source_q & ~pending_end_q & ~clear_valid_q &
      dist_0.events_settled & dist_1.events_settled;

  // ---------------------------------------------------------------------------
  // Ports of both banks
  // ---------------------------------------------------------------------------
  // The bank stays in place from the accept of a command until after its
  // done cycle.
  assign dist_0.release_valid = release_valid_q & (bank == BANK_W'(0));
  assign dist_0.release_psect = (bank == BANK_W'(0)) ? release_psect_q : '0;
  assign dist_0.clear_valid = clear_valid_q & (bank == BANK_W'(0));
  assign dist_0.clear_psect = (bank == BANK_W'(0)) ? clear_psect_q : '0;
  assign dist_1.release_valid = release_valid_q & (bank == BANK_W'(1));
  assign dist_1.release_psect = (bank == BANK_W'(1)) ? release_psect_q : '0;
  assign dist_1.clear_valid = clear_valid_q & (bank == BANK_W'(1));
  assign dist_1.clear_psect = (bank == BANK_W'(1)) ? clear_psect_q : '0;

endmodule
