// =============================================================================
// cbr_repair.sv : sector relocation and refresh engine
// =============================================================================

module cbr_repair
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // registered nominal code of each bank
    input ref_t [NUM_BANKS-1:0] bank_nominal,

    // bank whose codes the running command keeps
    output logic [NUM_BANKS-1:0] bank_hold,

    cbr_repair_if.engine cmd,

    cbr_bank_if.client rd_0,
    cbr_bank_if.client rd_1,
    cbr_pe_if.issuer   pe_0,
    cbr_pe_if.issuer   pe_1,
    cbr_rec_if.issuer  rec_0,
    cbr_rec_if.issuer  rec_1,

    // sector events for the read-disturb counters
    cbr_disturb_if.engine dist_0,
    cbr_disturb_if.engine dist_1
);

  // ---------------------------------------------------------------------------
  // Constants and states
  // ---------------------------------------------------------------------------
  localparam logic [LINE_W-1:0] LAST_LINE = LINE_W'(LINES - 1);
  localparam logic [SPARE_W-1:0] LAST_SPARE = SPARE_W'(SPARES - 1);

  typedef enum logic [3:0] {
    ST_IDLE         = 4'd0,
    ST_ALLOC        = 4'd1,
    ST_ERASE        = 4'd2,
    ST_ERASE_WAIT   = 4'd3,
    ST_COPY         = 4'd4,
    ST_PROGRAM      = 4'd5,
    ST_PROGRAM_WAIT = 4'd6,
    ST_RECORD       = 4'd7,
    ST_RECORD_WAIT  = 4'd8,
    ST_DRAIN        = 4'd9,
    ST_CHECK        = 4'd10,
    ST_CHECK_STOP   = 4'd11
  } state_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                                       state_q;
  state_e                                       after_check_q;
  logic                                         busy_q;
  logic                                         done_q;
  repair_status_e                               status_q;
  repair_status_e                               final_q;
  logic           [   BANK_W-1:0]               bank_q;
  logic           [  LSECT_W-1:0]               lsect_q;
  logic           [  LSECT_W-1:0]               result_lsect_q;
  repair_mode_e                                 mode_q;
  logic                                         refresh_q;
  logic                                         place_main_q;
  logic                                         back_q;
  logic                                         more_q;
  logic           [   LINE_W-1:0]               patch_line_q;
  line_t                                        patch_data_q;
  logic                                         patch_ones_q;
  spare_table_t                                 table_q;
  spare_table_t                                 committed_q;
  logic           [  SPARE_W-1:0]               spare_q;
  logic                                         home_valid_q;
  logic           [  SPARE_W-1:0]               home_q;
  logic           [NUM_BANKS-1:0][SPARE_W-1:0]  last_q;
  logic           [    SPARE_W:0]               retired_q;
  logic           [   LINE_W-1:0]               line_q;
  logic           [   LINE_W-1:0]               fail_line_q;
  logic           [  PSECT_W-1:0]               source_q;
  logic           [  PSECT_W-1:0]               start_source_q;
  logic           [  PSECT_W-1:0]               dest_q;
  logic                                         dest_main_q;
  logic                                         run_q;
  logic                                         check_run_q;
  logic                                         check_port_q;
  logic                                         copy_start_q;
  ref_t                                         copy_nominal_q;

  logic                                         pe_valid_q;
  pe_op_e                                       pe_op_q;
  maddr_t                                       pe_addr_q;
  line_t                                        pe_data_q;

  logic                                         rec_valid_q;
  spare_table_t                                 rec_table_q;
  logic                                         rec_new_q;
  spare_state_e                                 rec_new_state_q;
  logic                                         rec_old_q;
  spare_state_e                                 rec_old_state_q;

  logic                                         release_add_q;
  logic           [   SPARES-1:0]               release_spares_q;
  logic                                         release_main_q;
  logic                                         clear_q;

  // ---------------------------------------------------------------------------
  // Selected bank
  // ---------------------------------------------------------------------------
  logic           [NUM_BANKS-1:0]               port_on;

  logic                                         cmd_rec_ready;
  logic                                         cmd_rec_busy;
  logic                                         cmd_rec_error;
  spare_table_t                                 cmd_rec_table;

  logic                                         rd_req_ready;
  logic                                         rd_rsp_valid;
  bank_rsp_e                                    rd_rsp_status;
  line_t                                        rd_rsp_data;
  logic                                         rd_rsp_double;
  logic                                         pe_ready;
  logic                                         pe_done;
  pe_status_e                                   pe_status;
  logic                                         rec_ready;
  logic                                         rec_done;
  logic                                         rec_committed;

  assign port_on[0] = busy_q & (bank_q == BANK_W'(0));
  assign port_on[1] = busy_q & (bank_q == BANK_W'(1));

  // bank of a new command, for the refusal check and the resolution
  always_comb begin
    if (cmd.cmd_bank == BANK_W'(1)) begin
      cmd_rec_ready = rec_1.ready;
      cmd_rec_busy  = rec_1.busy;
      cmd_rec_error = rec_1.rec_error;
      cmd_rec_table = rec_1.table_;
    end else begin
      cmd_rec_ready = rec_0.ready;
      cmd_rec_busy  = rec_0.busy;
      cmd_rec_error = rec_0.rec_error;
      cmd_rec_table = rec_0.table_;
    end
  end

  // bank of the command in progress
  always_comb begin
    if (bank_q == BANK_W'(1)) begin
      rd_req_ready  = rd_1.req_ready;
      rd_rsp_valid  = rd_1.rsp_valid;
      rd_rsp_status = rd_1.rsp_status;
      rd_rsp_data   = rd_1.rsp_data;
      rd_rsp_double = rd_1.rsp_double;
      pe_ready      = pe_1.cmd_ready;
      pe_done       = pe_1.done;
      pe_status     = pe_1.status;
      rec_ready     = rec_1.cmd_ready;
      rec_done      = rec_1.done;
      rec_committed = rec_1.committed;
    end else begin
      rd_req_ready  = rd_0.req_ready;
      rd_rsp_valid  = rd_0.rsp_valid;
      rd_rsp_status = rd_0.rsp_status;
      rd_rsp_data   = rd_0.rsp_data;
      rd_rsp_double = rd_0.rsp_double;
      pe_ready      = pe_0.cmd_ready;
      pe_done       = pe_0.done;
      pe_status     = pe_0.status;
      rec_ready     = rec_0.cmd_ready;
      rec_done      = rec_0.done;
      rec_committed = rec_0.committed;
    end
  end

  // ---------------------------------------------------------------------------
  // Command resolution
  // ---------------------------------------------------------------------------
  logic                                         cmd_refresh;
  logic           [  LSECT_W-1:0]               cmd_key;
  logic           [   SPARES-1:0]               cmd_match;
  logic           [  SPARE_W-1:0]               cmd_match_index;
  logic           [  SPARE_W-1:0]               cmd_queued_spare;
  logic                                         cmd_queued_main;
  logic                                         cmd_queued_in_spares;
  logic           [  LSECT_W-1:0]               cmd_target;
  logic                                         cmd_home_valid;
  logic           [  SPARE_W-1:0]               cmd_home;
  logic                                         cmd_queue_drop;
  logic                                         cmd_cand_drop;
  logic                                         cmd_drop;
  logic           [  PSECT_W-1:0]               cmd_source;

  assign cmd_refresh          = cmd.cmd_mode == REPAIR_REFRESH;
  assign cmd_queued_main      = ~cmd.cmd_psect[PSECT_W-1];
  assign cmd_queued_in_spares = cmd.cmd_psect[PSECT_W-1] &&
                                cmd.cmd_psect[PSECT_W-2:SPARE_W] == '0;
  assign cmd_queued_spare     = cmd.cmd_psect[SPARE_W-1:0];
  assign cmd_key              = (cmd_refresh && cmd.cmd_queued) ? cmd.cmd_psect[LSECT_W-1:0] :
                                                                  cmd.cmd_lsect;

  always_comb begin
    for (int spare = 0; spare < SPARES; spare++) begin
      cmd_match[spare] = spare_in_use(cmd_rec_table[spare].state) &&
                         (cmd_rec_table[spare].lsect == cmd_key);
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
    if (cmd_refresh && cmd.cmd_queued) begin
      if (cmd_queued_main) begin
        cmd_queue_drop = |cmd_match;
      end else if (cmd_queued_in_spares) begin
        cmd_target     = cmd_rec_table[cmd_queued_spare].lsect;
        cmd_home_valid = spare_in_use(cmd_rec_table[cmd_queued_spare].state);
        cmd_home       = cmd_queued_spare;
        cmd_queue_drop = ~cmd_home_valid;
      end else begin
        cmd_home_valid = 1'b0;
        cmd_queue_drop = 1'b1;
      end
    end
  end

  assign cmd_cand_drop = cmd.cand_valid[cmd.cmd_bank] && cmd.cand_lsect[cmd.cmd_bank] == cmd_target;
  assign cmd_drop      = cmd_refresh & (cmd_queue_drop | cmd_cand_drop);
  assign cmd_source    = cmd_home_valid ? spare_psect(cmd_home) : {1'b0, cmd_target};

  // ---------------------------------------------------------------------------
  // Spare choice
  // ---------------------------------------------------------------------------
  logic           [   SPARES-1:0]               free_spare;
  logic                                         free_any;
  logic           [  SPARE_W-1:0]               free_first;
  logic           [  SPARE_W-1:0]               free_next;
  logic           [  SPARE_W-1:0]               free_choice;
  logic           [  SPARE_W-1:0]               last_spare;

  always_comb begin
    for (int spare = 0; spare < SPARES; spare++) begin
      free_spare[spare] = table_q[spare].state == SPARE_FREE;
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
  assign last_spare = last_q[bank_q];

  always_comb begin
    logic [SPARE_W-1:0] candidate;
    free_next = '0;
    for (int step = SPARES; step >= 1; step--) begin
      candidate = last_spare + SPARE_W'(step);
      if (free_spare[candidate]) free_next = candidate;
    end
  end

  assign free_any    = |free_spare;
  assign free_choice = refresh_q ? free_next : free_first;

  // ---------------------------------------------------------------------------
  // Record snapshot and the sectors it releases
  // ---------------------------------------------------------------------------
  spare_table_t                                 record_table;
  logic           [   SPARES-1:0]               release_spares;
  logic                                         on_spare_before;
  logic                                         on_spare_after;

  always_comb begin
    record_table = table_q;
    if (rec_old_q) record_table[home_q].state = rec_old_state_q;
    if (rec_new_q) record_table[spare_q] = '{state: rec_new_state_q, lsect: lsect_q};
  end

  always_comb begin
    on_spare_before = 1'b0;
    on_spare_after  = 1'b0;
    for (int spare = 0; spare < SPARES; spare++) begin
      release_spares[spare] = (rec_table_q[spare] != committed_q[spare]) &&
                              !spare_in_use(rec_table_q[spare].state);
      if (spare_in_use(committed_q[spare].state) && committed_q[spare].lsect == lsect_q) begin
        on_spare_before = 1'b1;
      end
      if (spare_in_use(rec_table_q[spare].state) && rec_table_q[spare].lsect == lsect_q) begin
        on_spare_after = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source line prefetch and read-back
  // ---------------------------------------------------------------------------
  logic                                         copy_req_valid;
  maddr_t                                       copy_req_addr;
  ref_t                                         copy_req_ref;
  logic                                         head_valid;
  line_t                                        head_data;
  logic                                         head_ones;
  logic                                         head_double;
  logic                                         head_error;
  logic                                         head_pop;
  logic                                         copy_quiet;

  logic                                         check_req_valid;
  maddr_t                                       check_req_addr;
  ref_t                                         check_req_ref;
  logic                                         check_done;
  logic                                         check_dest_bad;
  logic                                         check_source_double;
  logic                                         check_error;
  logic           [   LINE_W-1:0]               check_fail_line;
  logic                                         check_quiet;

  logic                                         port_req_valid;
  maddr_t                                       port_req_addr;
  ref_t                                         port_req_ref;

  cbr_repair_copy u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run_q),
      .source     (source_q),
      .nominal_ref(copy_nominal_q),
      .req_valid  (copy_req_valid),
      .req_ready  (rd_req_ready & ~check_port_q),
      .req_addr   (copy_req_addr),
      .req_ref    (copy_req_ref),
      .rsp_valid  (rd_rsp_valid & ~check_port_q),
      .rsp_status (rd_rsp_status),
      .rsp_data   (rd_rsp_data),
      .rsp_double (rd_rsp_double),
      .head_valid (head_valid),
      .head_data  (head_data),
      .head_ones  (head_ones),
      .head_double(head_double),
      .head_error (head_error),
      .pop        (head_pop),
      .quiet      (copy_quiet)
  );

  cbr_repair_readback u_readback (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (check_run_q),
      .dest         (dest_q),
      .source       (source_q),
      .nominal_ref  (copy_nominal_q),
      .req_valid    (check_req_valid),
      .req_ready    (rd_req_ready & check_port_q),
      .req_addr     (check_req_addr),
      .req_ref      (check_req_ref),
      .rsp_valid    (rd_rsp_valid & check_port_q),
      .rsp_status   (rd_rsp_status),
      .rsp_data     (rd_rsp_data),
      .rsp_double   (rd_rsp_double),
      .done         (check_done),
      .dest_bad     (check_dest_bad),
      .source_double(check_source_double),
      .error        (check_error),
      .fail_line    (check_fail_line),
      .quiet        (check_quiet)
  );

  // The port changes hands only while both units are quiet, so every answer
  // goes to the unit that asked for it.
  assign port_req_valid = check_port_q ? check_req_valid : copy_req_valid;
  assign port_req_addr  = check_port_q ? check_req_addr : copy_req_addr;
  assign port_req_ref   = check_port_q ? check_req_ref : copy_req_ref;

  // ---------------------------------------------------------------------------
  // Disturb events
  // ---------------------------------------------------------------------------
  logic                                         events_idle;

  cbr_repair_events u_events (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank          (bank_q),
      .release_add   (release_add_q),
      .release_spares(release_spares_q),
      .release_main  (release_main_q),
      .main_psect    ({1'b0, lsect_q}),
      .clear         (clear_q),
      .clear_psect   (start_source_q),
      .idle          (events_idle),
      .dist_0        (dist_0),
      .dist_1        (dist_1)
  );

  // ---------------------------------------------------------------------------
  // Line decision
  // ---------------------------------------------------------------------------
  logic                                         patch_now;
  logic                                         line_bad;
  line_t                                        line_data;
  logic                                         line_ones;
  logic                                         pe_retire;

  assign patch_now = (mode_q == REPAIR_PATCH) && (line_q == patch_line_q);
  assign line_bad  = ~patch_now & (head_error | head_double);
  assign line_data = patch_now ? patch_data_q : head_data;
  assign line_ones = patch_now ? patch_ones_q : head_ones;
  assign head_pop  = (state_q == ST_COPY) & head_valid & ~line_bad;

  // A freshly erased sector that refuses a program as not blank is as bad as
  // one that exhausts its pulses.
  assign pe_retire = (pe_status == PE_EXHAUSTED) || (pe_status == PE_NOT_BLANK);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                                         refuse;

  assign refuse = ~cmd_rec_ready | cmd_rec_busy | cmd_rec_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      after_check_q   <= ST_IDLE;
      busy_q          <= 1'b0;
      done_q          <= 1'b0;
      status_q        <= REPAIR_OK;
      final_q         <= REPAIR_OK;
      bank_q          <= '0;
      lsect_q         <= '0;
      result_lsect_q  <= '0;
      mode_q          <= REPAIR_COPY;
      refresh_q       <= 1'b0;
      place_main_q    <= 1'b0;
      back_q          <= 1'b0;
      more_q          <= 1'b0;
      patch_line_q    <= '0;
      patch_ones_q    <= 1'b0;
      table_q         <= '0;
      committed_q     <= '0;
      spare_q         <= '0;
      home_valid_q    <= 1'b0;
      home_q          <= '0;
      last_q          <= {NUM_BANKS{LAST_SPARE}};
      retired_q       <= '0;
      line_q          <= '0;
      fail_line_q     <= '0;
      source_q        <= '0;
      start_source_q  <= '0;
      dest_q          <= '0;
      dest_main_q     <= 1'b0;
      run_q           <= 1'b0;
      check_run_q     <= 1'b0;
      check_port_q    <= 1'b0;
      copy_start_q    <= 1'b0;
      copy_nominal_q  <= NOMINAL_REF_RESET;
      pe_valid_q      <= 1'b0;
      pe_op_q         <= PE_ERASE;
      pe_addr_q       <= '0;
      rec_valid_q     <= 1'b0;
      rec_table_q     <= '0;
      rec_new_q       <= 1'b0;
      rec_new_state_q <= SPARE_MAPPED;
      rec_old_q       <= 1'b0;
      rec_old_state_q <= SPARE_RETIRED;
      release_add_q   <= 1'b0;
      release_spares_q <= '0;
      release_main_q  <= 1'b0;
      clear_q         <= 1'b0;
    end else begin
      done_q        <= 1'b0;
      copy_start_q  <= 1'b0;
      release_add_q <= 1'b0;
      clear_q       <= 1'b0;

      // The nominal code after the start edge is the registered code of the
      // next cycle, and source reads only begin after the erase.
      if (copy_start_q) copy_nominal_q <= bank_nominal[bank_q];

      unique case (state_q)

        // accept, refuse or drop
        ST_IDLE: begin
          if (cmd.cmd_valid) begin
            spare_q        <= '0;
            retired_q      <= '0;
            fail_line_q    <= '0;
            lsect_q        <= cmd_target;
            result_lsect_q <= (cmd_refresh && cmd.cmd_queued && cmd_drop) ? '0 : cmd_target;
            start_source_q <= (cmd_refresh && cmd.cmd_queued && cmd_drop) ? cmd.cmd_psect :
                                                                            cmd_source;
            if (refuse) begin
              status_q <= REPAIR_REFUSED;
              done_q   <= 1'b1;
            end else if (cmd_drop) begin
              status_q <= REPAIR_DROPPED;
              done_q   <= 1'b1;
            end else begin
              busy_q       <= 1'b1;
              copy_start_q <= 1'b1;
              bank_q       <= cmd.cmd_bank;
              mode_q       <= cmd.cmd_mode;
              refresh_q    <= cmd_refresh;
              place_main_q <= ~cmd_home_valid;
              back_q       <= 1'b0;
              more_q       <= 1'b0;
              patch_line_q <= cmd.cmd_line;
              patch_ones_q <= &cmd.cmd_data;
              table_q      <= cmd_rec_table;
              committed_q  <= cmd_rec_table;
              home_valid_q <= cmd_home_valid;
              home_q       <= cmd_home;
              source_q     <= cmd_source;
              final_q      <= REPAIR_OK;

              // relocation record: the new spare maps L and an old one retires
              rec_new_q       <= 1'b1;
              rec_new_state_q <= SPARE_MAPPED;
              rec_old_q       <= cmd_home_valid;
              rec_old_state_q <= SPARE_RETIRED;

              // a sector on a spare in state 3 goes home without a free spare
              if (cmd_refresh && cmd_home_valid &&
                  cmd_rec_table[cmd_home].state == SPARE_HOME) begin
                spare_q     <= cmd_home;
                dest_q      <= {1'b0, cmd_target};
                dest_main_q <= 1'b1;
                pe_valid_q  <= 1'b1;
                pe_op_q     <= PE_ERASE;
                pe_addr_q   <= '{psect: {1'b0, cmd_target}, line: '0};
                state_q     <= ST_ERASE;
              end else begin
                state_q <= ST_ALLOC;
              end
            end
          end
        end

        // free spare, lowest for a relocation and in turn for a refresh;
        // spares retired on the way are still recorded
        ST_ALLOC: begin
          if (free_any) begin
            spare_q     <= free_choice;
            dest_q      <= spare_psect(free_choice);
            dest_main_q <= 1'b0;
            pe_valid_q  <= 1'b1;
            pe_op_q     <= PE_ERASE;
            pe_addr_q   <= '{psect: spare_psect(free_choice), line: '0};
            if (refresh_q) last_q[bank_q] <= free_choice;
            state_q <= ST_ERASE;
          end else if (retired_q != '0) begin
            rec_new_q <= 1'b0;
            rec_old_q <= 1'b0;
            final_q   <= REPAIR_NO_SPARE;
            state_q   <= ST_RECORD;
          end else begin
            final_q <= REPAIR_NO_SPARE;
            state_q <= ST_DRAIN;
          end
        end

        // Source reads start once the engine has taken the erase, so a user
        // command taken just before the hold rose has ended by then.
        ST_ERASE: begin
          if (pe_ready) begin
            pe_valid_q <= 1'b0;
            run_q      <= mode_q != REPAIR_NO_COPY;
            state_q    <= ST_ERASE_WAIT;
          end
        end

        ST_ERASE_WAIT: begin
          if (pe_done) begin
            if (pe_status == PE_OK) begin
              line_q <= '0;
              state_q <= (mode_q == REPAIR_NO_COPY) ? ST_RECORD : ST_COPY;
            end else if (pe_retire && dest_main_q) begin
              rec_new_q       <= 1'b0;
              rec_old_q       <= 1'b1;
              rec_old_state_q <= SPARE_MAPPED;
              final_q         <= REPAIR_KEPT_ON_SPARE;
              run_q           <= 1'b0;
              state_q         <= ST_RECORD;
            end else if (pe_retire) begin
              table_q[spare_q].state <= SPARE_RETIRED;
              retired_q              <= retired_q + 1'b1;
              run_q                  <= 1'b0;
              state_q                <= ST_ALLOC;
            end else begin
              final_q <= REPAIR_FAILED_READ;
              run_q   <= 1'b0;
              state_q <= ST_DRAIN;
            end
          end
        end

        // next source line, or the end of the copy
        ST_COPY: begin
          if (head_valid) begin
            if (line_bad) begin
              final_q     <= head_error ? REPAIR_FAILED_READ : REPAIR_UNCORRECTABLE;
              fail_line_q <= line_q;
              run_q       <= 1'b0;
              state_q     <= ST_DRAIN;
            end else if (!line_ones) begin
              pe_valid_q <= 1'b1;
              pe_op_q    <= PE_PROG;
              pe_addr_q  <= '{psect: dest_q, line: line_q};
              pe_data_q  <= line_data;
              state_q    <= ST_PROGRAM;
            end else if (line_q == LAST_LINE) begin
              run_q   <= 1'b0;
              state_q <= refresh_q ? ST_CHECK : ST_RECORD;
            end else begin
              line_q <= line_q + LINE_W'(1);
            end
          end
        end

        ST_PROGRAM: begin
          if (pe_ready) begin
            pe_valid_q <= 1'b0;
            state_q    <= ST_PROGRAM_WAIT;
          end
        end

        // an exhausted spare retires and the copy starts over on the next one
        ST_PROGRAM_WAIT: begin
          if (pe_done) begin
            if (pe_status == PE_OK) begin
              if (line_q == LAST_LINE) begin
                run_q   <= 1'b0;
                state_q <= refresh_q ? ST_CHECK : ST_RECORD;
              end else begin
                line_q  <= line_q + LINE_W'(1);
                state_q <= ST_COPY;
              end
            end else if (pe_retire && dest_main_q) begin
              rec_new_q       <= 1'b0;
              rec_old_q       <= 1'b1;
              rec_old_state_q <= SPARE_MAPPED;
              final_q         <= REPAIR_KEPT_ON_SPARE;
              run_q           <= 1'b0;
              state_q         <= ST_RECORD;
            end else if (pe_retire) begin
              table_q[spare_q].state <= SPARE_RETIRED;
              retired_q              <= retired_q + 1'b1;
              run_q                  <= 1'b0;
              state_q                <= ST_ALLOC;
            end else begin
              final_q     <= REPAIR_FAILED_READ;
              fail_line_q <= line_q;
              run_q       <= 1'b0;
              state_q     <= ST_DRAIN;
            end
          end
        end

        // read-back, taking the port once the copy reads are all answered
        ST_CHECK: begin
          if (!check_run_q) begin
            if (copy_quiet) begin
              check_port_q <= 1'b1;
              check_run_q  <= 1'b1;
            end
          end else if (check_done) begin
            check_run_q <= 1'b0;
            if (check_error || check_source_double) begin
              final_q       <= check_error ? REPAIR_FAILED_READ : REPAIR_UNCORRECTABLE;
              fail_line_q   <= check_fail_line;
              after_check_q <= ST_DRAIN;
            end else if (check_dest_bad && dest_main_q) begin
              rec_new_q       <= 1'b0;
              rec_old_q       <= 1'b1;
              rec_old_state_q <= SPARE_MAPPED;
              final_q         <= REPAIR_KEPT_ON_SPARE;
              after_check_q   <= ST_RECORD;
            end else if (check_dest_bad) begin
              table_q[spare_q].state <= SPARE_RETIRED;
              retired_q              <= retired_q + 1'b1;
              after_check_q          <= ST_ALLOC;
            end else begin
              // the destination holds L: a spare takes it, a main sector frees
              // the spare L was on
              rec_new_q       <= ~dest_main_q;
              rec_new_state_q <= place_main_q ? SPARE_HOME : SPARE_MAPPED;
              rec_old_q       <= home_valid_q;
              rec_old_state_q <= SPARE_FREE;
              more_q          <= place_main_q & ~back_q;
              after_check_q   <= ST_RECORD;
            end
            state_q <= ST_CHECK_STOP;
          end
        end

        ST_CHECK_STOP: begin
          if (check_quiet && !check_run_q) begin
            check_port_q <= 1'b0;
            state_q      <= after_check_q;
          end
        end

        // snapshot handed to the record store, which commits and swaps
        ST_RECORD: begin
          if (!rec_valid_q) begin
            if (events_idle) begin
              rec_valid_q <= 1'b1;
              rec_table_q <= record_table;
            end
          end else if (rec_ready) begin
            rec_valid_q <= 1'b0;
            state_q     <= ST_RECORD_WAIT;
          end
        end

        // A main-sector refresh goes on with the copy back once its first
        // record holds L on the spare.
        ST_RECORD_WAIT: begin
          if (rec_done) begin
            if (!rec_committed) begin
              final_q <= REPAIR_RECORD_ERROR;
              state_q <= ST_DRAIN;
            end else begin
              release_add_q    <= 1'b1;
              release_spares_q <= release_spares;
              release_main_q   <= on_spare_after & ~on_spare_before;
              committed_q      <= rec_table_q;
              table_q       <= rec_table_q;
              if (more_q) begin
                more_q       <= 1'b0;
                back_q       <= 1'b1;
                home_valid_q <= 1'b1;
                home_q       <= spare_q;
                source_q     <= spare_psect(spare_q);
                dest_q       <= {1'b0, lsect_q};
                dest_main_q  <= 1'b1;
                pe_valid_q   <= 1'b1;
                pe_op_q      <= PE_ERASE;
                pe_addr_q    <= '{psect: {1'b0, lsect_q}, line: '0};
                state_q      <= ST_ERASE;
              end else begin
                state_q <= ST_DRAIN;
              end
            end
          end
        end

        // answers of stopped reads are dropped and releases sent before the
        // command ends
        ST_DRAIN: begin
          if (copy_quiet && check_quiet && events_idle && !release_add_q) begin
            status_q <= final_q;
            done_q   <= 1'b1;
            busy_q   <= 1'b0;
            clear_q  <= refresh_q;
            state_q  <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // data registers, used only under their valid flags
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && cmd.cmd_valid) patch_data_q <= cmd.cmd_data;
  end

  // ---------------------------------------------------------------------------
  // Command port
  // ---------------------------------------------------------------------------
  assign cmd.cmd_ready        = state_q == ST_IDLE;
  assign cmd.busy             = busy_q;
  assign bank_hold            = port_on;
  assign cmd.done             = done_q;
  assign cmd.status           = status_q;
  assign cmd.spare            = spare_q;
  assign cmd.retired          = retired_q;
  assign cmd.fail_line        = fail_line_q;
  assign cmd.hold             = port_on;
  assign cmd.hold_lsect       = lsect_q;
  assign cmd.result_lsect     = result_lsect_q;
  assign cmd.result_source    = start_source_q;

  // ---------------------------------------------------------------------------
  // Bank ports, constant while not in use
  // ---------------------------------------------------------------------------
  assign rd_0.req_valid       = port_on[0] & port_req_valid;
  assign rd_0.req_op          = OP_READ;
  assign rd_0.req_addr        = port_on[0] ? port_req_addr : '0;
  assign rd_0.req_ref         = port_on[0] ? port_req_ref : '0;
  assign rd_0.req_votes       = VOTE_1;
  assign rd_0.req_mask        = '0;

  assign rd_1.req_valid       = port_on[1] & port_req_valid;
  assign rd_1.req_op          = OP_READ;
  assign rd_1.req_addr        = port_on[1] ? port_req_addr : '0;
  assign rd_1.req_ref         = port_on[1] ? port_req_ref : '0;
  assign rd_1.req_votes       = VOTE_1;
  assign rd_1.req_mask        = '0;

  assign pe_0.cmd_valid       = port_on[0] & pe_valid_q;
  assign pe_0.cmd_op          = port_on[0] ? pe_op_q : PE_PROG;
  assign pe_0.cmd_addr        = port_on[0] ? pe_addr_q : '0;
  assign pe_0.cmd_data        = port_on[0] ? pe_data_q : '0;
  assign pe_0.cmd_lsect_valid = 1'b0;
  assign pe_0.cmd_lsect       = '0;

  assign pe_1.cmd_valid       = port_on[1] & pe_valid_q;
  assign pe_1.cmd_op          = port_on[1] ? pe_op_q : PE_PROG;
  assign pe_1.cmd_addr        = port_on[1] ? pe_addr_q : '0;
  assign pe_1.cmd_data        = port_on[1] ? pe_data_q : '0;
  assign pe_1.cmd_lsect_valid = 1'b0;
  assign pe_1.cmd_lsect       = '0;

  assign rec_0.cmd_valid      = port_on[0] & rec_valid_q;
  assign rec_0.cmd_table      = port_on[0] ? rec_table_q : '0;
  assign rec_0.cmd_store      = 1'b0;

  assign rec_1.cmd_valid      = port_on[1] & rec_valid_q;
  assign rec_1.cmd_table      = port_on[1] ? rec_table_q : '0;
  assign rec_1.cmd_store      = 1'b0;

  // responses and state this engine has no use for
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg,
    rd_0.rsp_raw,
    rd_0.rsp_voted,
    rd_0.rsp_single,
    rd_0.rsp_syndrome,
    rd_1.rsp_raw,
    rd_1.rsp_voted,
    rd_1.rsp_single,
    rd_1.rsp_syndrome,
    pe_0.busy,
    pe_0.pulses,
    pe_1.busy,
    pe_1.pulses,
    rec_0.error,
    rec_0.seq,
    rec_0.next_slot,
    rec_0.boot_rewrite,
    rec_1.error,
    rec_1.seq,
    rec_1.next_slot,
    rec_1.boot_rewrite
  };

endmodule
