// =============================================================================
// cbr_repair_plan.sv : command resolution, spare choice and record snapshot
// =============================================================================

module cbr_repair_plan
  import cbr_pkg::*;
(
    // new command and the spare table of its bank
    input  repair_mode_e               cmd_mode,
    input  logic                       cmd_queued,
    input  logic         [PSECT_W-1:0] cmd_psect,
    input  logic         [LSECT_W-1:0] cmd_lsect,
    input  logic                       cand_valid,
    input  logic         [LSECT_W-1:0] cand_lsect,
    input  spare_table_t               cmd_table,
    output logic                       cmd_refresh,
    output logic         [LSECT_W-1:0] cmd_target,
    output logic                       cmd_home_valid,
    output logic         [SPARE_W-1:0] cmd_home,
    output logic                       cmd_drop,
    output logic         [PSECT_W-1:0] cmd_source,

    // free spare of the running command
    input  spare_table_t               table_in,
    input  logic                       refresh,
    input  logic         [SPARE_W-1:0] last_spare,
    output logic                       free_any,
    output logic         [SPARE_W-1:0] free_choice,

    // record of the running command
    input  logic         [LSECT_W-1:0] lsect,
    input  logic         [SPARE_W-1:0] spare_index,
    input  logic         [SPARE_W-1:0] home,
    input  logic                       rec_new,
    input  spare_state_e               rec_new_state,
    input  logic                       rec_old,
    input  spare_state_e               rec_old_state,
    input  spare_table_t               committed,
    input  spare_table_t               recorded,
    output spare_table_t               record_table,
    output logic         [ SPARES-1:0] release_spares,
    output logic                       release_main
);

  // ---------------------------------------------------------------------------
  // Command resolution
  // ---------------------------------------------------------------------------
  logic [LSECT_W-1:0] cmd_key;
  logic [ SPARES-1:0] cmd_match;
  logic [SPARE_W-1:0] cmd_match_index;
  logic [SPARE_W-1:0] cmd_queued_spare;
  logic               cmd_queued_main;
  logic               cmd_queued_in_spares;
  logic               cmd_queue_drop;
  logic               cmd_cand_drop;

  assign cmd_refresh          = cmd_mode == REPAIR_REFRESH;
  assign cmd_queued_main      = ~cmd_psect[PSECT_W-1];
  assign cmd_queued_in_spares = cmd_psect[PSECT_W-1] && cmd_psect[PSECT_W-2:SPARE_W] == '0;
  assign cmd_queued_spare     = cmd_psect[SPARE_W-1:0];
  assign cmd_key              = (cmd_refresh && cmd_queued) ? cmd_psect[LSECT_W-1:0] : cmd_lsect;

  always_comb begin
    for (int spare = 0; spare < SPARES; spare++) begin
      cmd_match[spare] = spare_in_use(cmd_table[spare].state) &&
          (cmd_table[spare].lsect == cmd_key);
    end
  end

  always_comb begin
    cmd_match_index = '0;
    for (int spare = SPARES - 1; spare >= 0; spare--) begin
      if (cmd_match[spare]) cmd_match_index = SPARE_W'(spare);
    end
  end

  // where the logical sector of the command lies, and whether a queue entry
  // still stands
  always_comb begin
    cmd_target     = cmd_key;
    cmd_home_valid = |cmd_match;
    cmd_home       = cmd_match_index;
    cmd_queue_drop = 1'b0;
    if (cmd_refresh && cmd_queued) begin
      if (cmd_queued_main) begin
        cmd_queue_drop = |cmd_match;
      end else if (cmd_queued_in_spares) begin
        cmd_target     = cmd_table[cmd_queued_spare].lsect;
        cmd_home_valid = spare_in_use(cmd_table[cmd_queued_spare].state);
        cmd_home       = cmd_queued_spare;
        cmd_queue_drop = ~cmd_home_valid;
      end else begin
        cmd_home_valid = 1'b0;
        cmd_queue_drop = 1'b1;
      end
    end
  end

  assign cmd_cand_drop = cand_valid && cand_lsect == cmd_target;
  assign cmd_drop      = cmd_refresh & (cmd_queue_drop | cmd_cand_drop);
  assign cmd_source    = cmd_home_valid ? spare_psect(cmd_home) : {1'b0, cmd_target};

  // ---------------------------------------------------------------------------
  // Spare choice
  // ---------------------------------------------------------------------------
  logic [ SPARES-1:0] free_spare;
  logic [SPARE_W-1:0] free_first;
  logic [SPARE_W-1:0] free_next;

  always_comb begin
    for (int spare = 0; spare < SPARES; spare++) begin
      free_spare[spare] = table_in[spare].state == SPARE_FREE;
    end
  end

  // lowest free spare, for relocations
  always_comb begin
    free_first = '0;
    for (int spare = SPARES - 1; spare >= 0; spare--) begin
      if (free_spare[spare]) free_first = SPARE_W'(spare);
    end
  end

  // first free spare after the last one a refresh of the bank took
  always_comb begin
    logic [SPARE_W-1:0] candidate;
    free_next = '0;
    for (int step = SPARES; step >= 1; step--) begin
      candidate = last_spare + SPARE_W'(step);
      if (free_spare[candidate]) free_next = candidate;
    end
  end

  assign free_any    = |free_spare;
  assign free_choice = refresh ? free_next : free_first;

  // ---------------------------------------------------------------------------
  // Record snapshot and the sectors it releases
  // ---------------------------------------------------------------------------
  // A committed record releases every spare it frees or retires, and the main
  // sector when it moves L from there onto a spare.
  logic on_spare_before;
  logic on_spare_after;

  always_comb begin
    record_table = table_in;
    if (rec_old) record_table[home].state = rec_old_state;
    if (rec_new) record_table[spare_index] = '{state: rec_new_state, lsect: lsect};
  end

  always_comb begin
    on_spare_before = 1'b0;
    on_spare_after  = 1'b0;
    for (int spare = 0; spare < SPARES; spare++) begin
      release_spares[spare] = (recorded[spare] != committed[spare]) &&
          !spare_in_use(recorded[spare].state);
      if (spare_in_use(committed[spare].state) && committed[spare].lsect == lsect) begin
        on_spare_before = 1'b1;
      end
      if (spare_in_use(recorded[spare].state) && recorded[spare].lsect == lsect) begin
        on_spare_after = 1'b1;
      end
    end
  end

  assign release_main = on_spare_after & ~on_spare_before;

endmodule
