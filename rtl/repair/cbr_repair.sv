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
    input ecc_mode_e [NUM_BANKS-1:0] bank_mode,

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
  localparam logic [LINE_W-1:0] LAST_PAIR = LINE_W'(LINES - 2);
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
  state_e                                      state_q;
  state_e                                      after_check_q;
  logic                                        busy_q;
  logic                                        done_q;
  repair_status_e                              status_q;
  repair_status_e                              final_q;
  logic           [   BANK_W-1:0]              bank_q;
  logic           [  LSECT_W-1:0]              lsect_q;
  logic           [  LSECT_W-1:0]              result_lsect_q;
  repair_mode_e                                mode_q;
  logic                                        refresh_q;
  logic                                        place_main_q;
  logic                                        back_q;
  logic                                        more_q;
  logic                                        pair_mode_q;
  logic           [   LINE_W-1:0]              patch_line_q;
  line_t                                       patch_data_q;
  line_t                                       patch_data_hi_q;
  logic                                        patch_ones_q;
  spare_table_t                                table_q;
  spare_table_t                                committed_q;
  logic           [  SPARE_W-1:0]              spare_q;
  logic                                        home_valid_q;
  logic           [  SPARE_W-1:0]              home_q;
  logic           [NUM_BANKS-1:0][SPARE_W-1:0] last_q;
  logic           [    SPARE_W:0]              retired_q;
  logic           [   LINE_W-1:0]              line_q;
  logic           [   LINE_W-1:0]              fail_line_q;
  logic           [  PSECT_W-1:0]              source_q;
  logic           [  PSECT_W-1:0]              start_source_q;
  logic           [  PSECT_W-1:0]              dest_q;
  logic                                        dest_main_q;
  logic                                        run_q;
  logic                                        check_run_q;
  logic                                        check_port_q;
  logic                                        copy_start_q;
  ref_t                                        copy_nominal_q;

  logic                                        pe_valid_q;
  pe_op_e                                      pe_op_q;
  maddr_t                                      pe_addr_q;
  line_t                                       pe_data_q;
  line_t                                       pe_data_hi_q;

  logic                                        rec_valid_q;
  spare_table_t                                rec_table_q;
  logic                                        rec_new_q;
  spare_state_e                                rec_new_state_q;
  logic                                        rec_old_q;
  spare_state_e                                rec_old_state_q;

  logic                                        commit_q;
  logic           [   SPARES-1:0]              release_spares_q;
  logic                                        release_main_q;
  logic                                        clear_q;
  logic                                        clears_sent_q;
  logic                                        end_clear_q;
  logic           [  PSECT_W-1:0]              end_psect_q;

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  logic           [NUM_BANKS-1:0]              port_on;
  logic                                        cmd_rec_ready;
  logic                                        cmd_rec_busy;
  logic                                        cmd_rec_error;
  spare_table_t                                cmd_rec_table;
  logic                                        rd_req_ready;
  logic                                        rd_rsp_valid;
  bank_rsp_e                                   rd_rsp_status;
  line_t                                       rd_rsp_data;
  line_t                                       rd_rsp_data_hi;
  logic                                        rd_rsp_double;
  logic                                        pe_ready;
  logic                                        pe_done;
  pe_status_e                                  pe_status;
  logic                                        rec_ready;
  logic                                        rec_done;
  logic                                        rec_committed;
  logic                                        port_req_valid;
  maddr_t                                      port_req_addr;
  ref_t                                        port_req_ref;
  logic                                        port_req_pair;

  cbr_repair_ports u_ports (
      .busy         (busy_q),
      .bank         (bank_q),
      .cmd_bank     (cmd.cmd_bank),
      .port_on      (port_on),
      .cmd_rec_ready(cmd_rec_ready),
      .cmd_rec_busy (cmd_rec_busy),
      .cmd_rec_error(cmd_rec_error),
      .cmd_rec_table(cmd_rec_table),
      .req_valid    (port_req_valid),
      .req_addr     (port_req_addr),
      .req_ref      (port_req_ref),
      .req_pair     (port_req_pair),
      .req_ready    (rd_req_ready),
      .rsp_valid    (rd_rsp_valid),
      .rsp_status   (rd_rsp_status),
      .rsp_data     (rd_rsp_data),
      .rsp_data_hi  (rd_rsp_data_hi),
      .rsp_double   (rd_rsp_double),
      .pe_valid     (pe_valid_q),
      .pe_op        (pe_op_q),
      .pe_addr      (pe_addr_q),
      .pe_data      (pe_data_q),
      .pe_data_hi   (pe_data_hi_q),
      .pe_ready     (pe_ready),
      .pe_done      (pe_done),
      .pe_status    (pe_status),
      .rec_valid    (rec_valid_q),
      .rec_table    (rec_table_q),
      .rec_ready    (rec_ready),
      .rec_done     (rec_done),
      .rec_committed(rec_committed),
      .rd_0         (rd_0),
      .rd_1         (rd_1),
      .pe_0         (pe_0),
      .pe_1         (pe_1),
      .rec_0        (rec_0),
      .rec_1        (rec_1)
  );

  // ---------------------------------------------------------------------------
  // Resolution, spare choice and record snapshot
  // ---------------------------------------------------------------------------
  logic                       cmd_refresh;
  logic         [LSECT_W-1:0] cmd_target;
  logic                       cmd_home_valid;
  logic         [SPARE_W-1:0] cmd_home;
  logic                       cmd_drop;
  logic         [PSECT_W-1:0] cmd_source;
  logic                       free_any;
  logic         [SPARE_W-1:0] free_choice;
  spare_table_t               record_table;
  logic         [ SPARES-1:0] release_spares;
  logic                       release_main;
  logic         [PSECT_W-1:0] placed_psect;

  cbr_repair_plan u_plan (
      .cmd_mode      (cmd.cmd_mode),
      .cmd_queued    (cmd.cmd_queued),
      .cmd_psect     (cmd.cmd_psect),
      .cmd_lsect     (cmd.cmd_lsect),
      .cand_valid    (cmd.cand_valid[cmd.cmd_bank]),
      .cand_lsect    (cmd.cand_lsect[cmd.cmd_bank]),
      .cmd_table     (cmd_rec_table),
      .cmd_refresh   (cmd_refresh),
      .cmd_target    (cmd_target),
      .cmd_home_valid(cmd_home_valid),
      .cmd_home      (cmd_home),
      .cmd_drop      (cmd_drop),
      .cmd_source    (cmd_source),
      .table_in      (table_q),
      .refresh       (refresh_q),
      .last_spare    (last_q[bank_q]),
      .free_any      (free_any),
      .free_choice   (free_choice),
      .lsect         (lsect_q),
      .spare_index   (spare_q),
      .home          (home_q),
      .rec_new       (rec_new_q),
      .rec_new_state (rec_new_state_q),
      .rec_old       (rec_old_q),
      .rec_old_state (rec_old_state_q),
      .committed     (committed_q),
      .recorded      (rec_table_q),
      .record_table  (record_table),
      .release_spares(release_spares),
      .release_main  (release_main),
      .placed_psect  (placed_psect)
  );

  // ---------------------------------------------------------------------------
  // Source line prefetch and read-back
  // ---------------------------------------------------------------------------
  logic                copy_req_valid;
  maddr_t              copy_req_addr;
  ref_t                copy_req_ref;
  logic                copy_req_pair;
  logic                head_valid;
  line_t               head_data;
  line_t               head_data_hi;
  logic                head_ones;
  logic                head_double;
  logic                head_error;
  logic                head_pop;
  logic                copy_quiet;

  logic                check_req_valid;
  maddr_t              check_req_addr;
  ref_t                check_req_ref;
  logic                check_req_pair;
  logic                check_done;
  logic                check_dest_bad;
  logic                check_source_double;
  logic                check_error;
  logic   [LINE_W-1:0] check_fail_line;
  logic                check_quiet;


  cbr_repair_copy u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run_q),
      .pair_mode   (pair_mode_q),
      .source      (source_q),
      .nominal_ref (copy_nominal_q),
      .req_valid   (copy_req_valid),
      .req_ready   (rd_req_ready & ~check_port_q),
      .req_addr    (copy_req_addr),
      .req_ref     (copy_req_ref),
      .req_pair    (copy_req_pair),
      .rsp_valid   (rd_rsp_valid & ~check_port_q),
      .rsp_status  (rd_rsp_status),
      .rsp_data    (rd_rsp_data),
      .rsp_data_hi (rd_rsp_data_hi),
      .rsp_double  (rd_rsp_double),
      .head_valid  (head_valid),
      .head_data   (head_data),
      .head_data_hi(head_data_hi),
      .head_ones   (head_ones),
      .head_double (head_double),
      .head_error  (head_error),
      .pop         (head_pop),
      .quiet       (copy_quiet)
  );

  cbr_repair_readback u_readback (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (check_run_q),
      .pair_mode    (pair_mode_q),
      .dest         (dest_q),
      .source       (source_q),
      .nominal_ref  (copy_nominal_q),
      .req_valid    (check_req_valid),
      .req_ready    (rd_req_ready & check_port_q),
      .req_addr     (check_req_addr),
      .req_ref      (check_req_ref),
      .req_pair     (check_req_pair),
      .rsp_valid    (rd_rsp_valid & check_port_q),
      .rsp_status   (rd_rsp_status),
      .rsp_data     (rd_rsp_data),
      .rsp_data_hi  (rd_rsp_data_hi),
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
  assign port_req_pair  = check_port_q ? check_req_pair : copy_req_pair;

  // ---------------------------------------------------------------------------
  // Disturb events
  // ---------------------------------------------------------------------------
  logic events_idle;

  cbr_repair_events u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank           (bank_q),
      .release_add    (commit_q),
      .release_spares (release_spares_q),
      .release_main   (release_main_q),
      .main_psect     ({1'b0, lsect_q}),
      .clear_add      (clear_q),
      .clear_source   (start_source_q),
      .clear_end      (end_clear_q),
      .clear_end_psect(end_psect_q),
      .idle           (events_idle),
      .dist_0         (dist_0),
      .dist_1         (dist_1)
  );

  // ---------------------------------------------------------------------------
  // Line decision
  // ---------------------------------------------------------------------------
  logic               patch_now;
  logic               line_bad;
  line_t              line_data;
  line_t              line_data_hi;
  logic               line_ones;
  logic               last_step;
  logic  [LINE_W-1:0] line_next;
  logic               pe_retire;

  // In BCH mode the copy steps by pairs, and the patch replaces the whole
  // pair that holds its line.
  assign patch_now    = (mode_q == REPAIR_PATCH) &&
                        (line_q[LINE_W-1:1] == patch_line_q[LINE_W-1:1]) &&
                        (pair_mode_q || line_q[0] == patch_line_q[0]);
  assign line_bad = ~patch_now & (head_error | head_double);
  assign line_data = patch_now ? patch_data_q : head_data;
  assign line_data_hi = ~pair_mode_q ? '0 : patch_now ? patch_data_hi_q : head_data_hi;
  assign line_ones = patch_now ? patch_ones_q : head_ones;
  assign last_step = line_q == (pair_mode_q ? LAST_PAIR : LAST_LINE);
  assign line_next = line_q + (pair_mode_q ? LINE_W'(2) : LINE_W'(1));
  assign head_pop = (state_q == ST_COPY) & head_valid & ~line_bad;

  // A freshly erased sector that refuses a program as not blank is as bad as
  // one that exhausts its pulses.
  assign pe_retire = (pe_status == PE_EXHAUSTED) || (pe_status == PE_NOT_BLANK);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic refuse;

  assign refuse = ~cmd_rec_ready | cmd_rec_busy | cmd_rec_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      after_check_q    <= ST_IDLE;
      busy_q           <= 1'b0;
      done_q           <= 1'b0;
      status_q         <= REPAIR_OK;
      final_q          <= REPAIR_OK;
      bank_q           <= '0;
      lsect_q          <= '0;
      result_lsect_q   <= '0;
      mode_q           <= REPAIR_COPY;
      pair_mode_q      <= 1'b0;
      refresh_q        <= 1'b0;
      place_main_q     <= 1'b0;
      back_q           <= 1'b0;
      more_q           <= 1'b0;
      patch_line_q     <= '0;
      patch_ones_q     <= 1'b0;
      table_q          <= '0;
      committed_q      <= '0;
      spare_q          <= '0;
      home_valid_q     <= 1'b0;
      home_q           <= '0;
      last_q           <= {NUM_BANKS{LAST_SPARE}};
      retired_q        <= '0;
      line_q           <= '0;
      fail_line_q      <= '0;
      source_q         <= '0;
      start_source_q   <= '0;
      dest_q           <= '0;
      dest_main_q      <= 1'b0;
      run_q            <= 1'b0;
      check_run_q      <= 1'b0;
      check_port_q     <= 1'b0;
      copy_start_q     <= 1'b0;
      copy_nominal_q   <= NOMINAL_REF_RESET;
      pe_valid_q       <= 1'b0;
      pe_op_q          <= PE_ERASE;
      pe_addr_q        <= '0;
      rec_valid_q      <= 1'b0;
      rec_table_q      <= '0;
      rec_new_q        <= 1'b0;
      rec_new_state_q  <= SPARE_MAPPED;
      rec_old_q        <= 1'b0;
      rec_old_state_q  <= SPARE_RETIRED;
      commit_q         <= 1'b0;
      release_spares_q <= '0;
      release_main_q   <= 1'b0;
      clear_q          <= 1'b0;
      clears_sent_q    <= 1'b0;
      end_clear_q      <= 1'b0;
      end_psect_q      <= '0;
    end else begin
      done_q       <= 1'b0;
      copy_start_q <= 1'b0;
      commit_q     <= 1'b0;
      clear_q      <= 1'b0;

      // The nominal code after the start edge is the registered code of the
      // next cycle, and source reads only begin after the erase.
      if (copy_start_q) copy_nominal_q <= bank_nominal[bank_q];

      unique case (state_q)

        // accept, refuse or drop
        ST_IDLE: begin
          if (cmd.cmd_valid) begin
            spare_q <= '0;
            retired_q <= '0;
            fail_line_q <= '0;
            lsect_q <= cmd_target;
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
              busy_q <= 1'b1;
              copy_start_q <= 1'b1;
              bank_q <= cmd.cmd_bank;
              mode_q <= cmd.cmd_mode;
              refresh_q <= cmd_refresh;
              place_main_q <= ~cmd_home_valid;
              back_q <= 1'b0;
              more_q <= 1'b0;
              pair_mode_q <= bank_mode[cmd.cmd_bank] == MODE_BCH;
              patch_line_q <= cmd.cmd_line;
              patch_ones_q    <= &cmd.cmd_data &
                                 ((bank_mode[cmd.cmd_bank] != MODE_BCH) | &cmd.cmd_data_hi);
              table_q <= cmd_rec_table;
              committed_q <= cmd_rec_table;
              home_valid_q <= cmd_home_valid;
              home_q <= cmd_home;
              source_q <= cmd_source;
              final_q <= REPAIR_OK;
              clears_sent_q <= 1'b0;

              // relocation record: the new spare maps L and an old one retires
              rec_new_q <= 1'b1;
              rec_new_state_q <= SPARE_MAPPED;
              rec_old_q <= cmd_home_valid;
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
              line_q  <= '0;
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
              pe_data_hi_q <= line_data_hi;
              state_q    <= ST_PROGRAM;
            end else if (last_step) begin
              run_q   <= 1'b0;
              state_q <= refresh_q ? ST_CHECK : ST_RECORD;
            end else begin
              line_q <= line_next;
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
              if (last_step) begin
                run_q   <= 1'b0;
                state_q <= refresh_q ? ST_CHECK : ST_RECORD;
              end else begin
                line_q  <= line_next;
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
              commit_q         <= 1'b1;
              release_spares_q <= release_spares;
              release_main_q   <= release_main;
              committed_q      <= rec_table_q;
              table_q          <= rec_table_q;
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

        // Answers of stopped reads are dropped, and the releases and then the
        // clears of a refresh reach the counters before the command ends. A
        // refresh also clears the sector that L ends on when one of its own
        // records moved L there, because a record names only a sector that
        // was written and read back.
        ST_DRAIN: begin
          if (copy_quiet && check_quiet && events_idle && !commit_q && !clear_q) begin
            if (refresh_q && !clears_sent_q) begin
              clear_q       <= 1'b1;
              clears_sent_q <= 1'b1;
              end_clear_q   <= placed_psect != start_source_q;
              end_psect_q   <= placed_psect;
            end else begin
              status_q <= final_q;
              done_q   <= 1'b1;
              busy_q   <= 1'b0;
              state_q  <= ST_IDLE;
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // data registers, used only under their valid flags
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && cmd.cmd_valid) begin
      patch_data_q    <= cmd.cmd_data;
      patch_data_hi_q <= cmd.cmd_data_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Command port
  // ---------------------------------------------------------------------------
  assign cmd.cmd_ready     = state_q == ST_IDLE;
  assign cmd.busy          = busy_q;
  assign bank_hold         = port_on;
  assign cmd.done          = done_q;
  assign cmd.status        = status_q;
  assign cmd.spare         = spare_q;
  assign cmd.retired       = retired_q;
  assign cmd.fail_line     = fail_line_q;
  assign cmd.hold          = port_on;
  assign cmd.hold_lsect    = lsect_q;
  assign cmd.result_lsect  = result_lsect_q;
  assign cmd.result_source = start_source_q;

  // configuration this engine has no use for
  logic unused_cfg;
  assign unused_cfg = ^cfg;

endmodule
