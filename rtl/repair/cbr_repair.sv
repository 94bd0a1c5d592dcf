// =============================================================================
// cbr_repair.sv : spare allocation and sector relocation engine
// =============================================================================

module cbr_repair
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // registered nominal code of each bank
    input ref_t [NUM_BANKS-1:0] bank_nominal,

    // bank whose codes the running relocation keeps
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
    ST_DRAIN        = 4'd9
  } state_e;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  state_e                         state_q;
  logic                           busy_q;
  logic                           done_q;
  repair_status_e                 status_q;
  repair_status_e                 final_q;
  logic           [   BANK_W-1:0] bank_q;
  logic           [  LSECT_W-1:0] lsect_q;
  repair_mode_e                   mode_q;
  logic           [   LINE_W-1:0] patch_line_q;
  line_t                          patch_data_q;
  logic                           patch_ones_q;
  spare_table_t                   table_q;
  logic           [  SPARE_W-1:0] spare_q;
  logic           [    SPARE_W:0] retired_q;
  logic           [   LINE_W-1:0] line_q;
  logic           [   LINE_W-1:0] fail_line_q;
  logic                           map_q;
  logic                           run_q;
  logic                           copy_start_q;
  ref_t                           copy_nominal_q;

  logic                           pe_valid_q;
  pe_op_e                         pe_op_q;
  maddr_t                         pe_addr_q;
  line_t                          pe_data_q;

  logic                           rec_valid_q;
  spare_table_t                   rec_table_q;

  // ---------------------------------------------------------------------------
  // Selected bank
  // ---------------------------------------------------------------------------
  logic           [NUM_BANKS-1:0] port_on;

  logic                           cmd_rec_ready;
  logic                           cmd_rec_busy;
  logic                           cmd_rec_error;
  spare_table_t                   cmd_rec_table;

  logic                           rd_req_ready;
  logic                           rd_rsp_valid;
  bank_rsp_e                      rd_rsp_status;
  line_t                          rd_rsp_data;
  logic                           rd_rsp_double;
  logic                           pe_ready;
  logic                           pe_done;
  pe_status_e                     pe_status;
  logic                           rec_ready;
  logic                           rec_done;
  logic                           rec_committed;

  assign port_on[0] = busy_q & (bank_q == BANK_W'(0));
  assign port_on[1] = busy_q & (bank_q == BANK_W'(1));

  // bank of a new command, for the refusal check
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
  // Spare table lookups
  // ---------------------------------------------------------------------------
  logic         [ SPARES-1:0] free_spare;
  logic         [ SPARES-1:0] old_spare;
  logic                       free_any;
  logic         [SPARE_W-1:0] free_first;
  logic         [SPARE_W-1:0] old_index;
  logic         [PSECT_W-1:0] source_psect;
  spare_table_t               record_table;

  always_comb begin
    for (int spare = 0; spare < SPARES; spare++) begin
      free_spare[spare] = table_q[spare].state == SPARE_FREE;
      old_spare[spare]  = spare_in_use(table_q[spare].state) &&
                          (table_q[spare].lsect == lsect_q);
    end
  end

  // lowest free spare
  always_comb begin
    free_first = '0;
    for (int spare = SPARES - 1; spare >= 0; spare--) begin
      if (free_spare[spare]) free_first = SPARE_W'(spare);
    end
  end

  // A valid table maps a logical sector to at most one spare.
  always_comb begin
    old_index = '0;
    for (int spare = SPARES - 1; spare >= 0; spare--) begin
      if (old_spare[spare]) old_index = SPARE_W'(spare);
    end
  end

  assign free_any     = |free_spare;
  assign source_psect = (|old_spare) ? spare_psect(old_index) : {1'b0, lsect_q};

  // new snapshot: the spare in use takes the sector, its old spare retires
  always_comb begin
    record_table = table_q;
    if (map_q) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        if (old_spare[spare]) record_table[spare].state = SPARE_RETIRED;
      end
      record_table[spare_q] = '{state: SPARE_MAPPED, lsect: lsect_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Source line prefetch
  // ---------------------------------------------------------------------------
  logic   copy_req_valid;
  maddr_t copy_req_addr;
  ref_t   copy_req_ref;
  logic   head_valid;
  line_t  head_data;
  logic   head_ones;
  logic   head_double;
  logic   head_error;
  logic   head_pop;
  logic   copy_quiet;

  cbr_repair_copy u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .run        (run_q),
      .source     (source_psect),
      .nominal_ref(copy_nominal_q),
      .req_valid  (copy_req_valid),
      .req_ready  (rd_req_ready),
      .req_addr   (copy_req_addr),
      .req_ref    (copy_req_ref),
      .rsp_valid  (rd_rsp_valid),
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

  // ---------------------------------------------------------------------------
  // Line decision
  // ---------------------------------------------------------------------------
  logic  patch_now;
  logic  line_bad;
  line_t line_data;
  logic  line_ones;
  logic  pe_retire;

  assign patch_now = (mode_q == REPAIR_PATCH) && (line_q == patch_line_q);
  assign line_bad  = ~patch_now & (head_error | head_double);
  assign line_data = patch_now ? patch_data_q : head_data;
  assign line_ones = patch_now ? patch_ones_q : head_ones;
  assign head_pop  = (state_q == ST_COPY) & head_valid & ~line_bad;

  // A freshly erased spare that refuses a program as not blank is as bad as
  // one that exhausts its pulses.
  assign pe_retire = (pe_status == PE_EXHAUSTED) || (pe_status == PE_NOT_BLANK);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic refuse;

  assign refuse = ~cmd_rec_ready | cmd_rec_busy | cmd_rec_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      busy_q         <= 1'b0;
      done_q         <= 1'b0;
      status_q       <= REPAIR_OK;
      final_q        <= REPAIR_OK;
      bank_q         <= '0;
      lsect_q        <= '0;
      mode_q         <= REPAIR_COPY;
      patch_line_q   <= '0;
      patch_ones_q   <= 1'b0;
      table_q        <= '0;
      spare_q        <= '0;
      retired_q      <= '0;
      line_q         <= '0;
      fail_line_q    <= '0;
      map_q          <= 1'b0;
      run_q          <= 1'b0;
      copy_start_q   <= 1'b0;
      copy_nominal_q <= NOMINAL_REF_RESET;
      pe_valid_q     <= 1'b0;
      pe_op_q        <= PE_ERASE;
      pe_addr_q      <= '0;
      rec_valid_q    <= 1'b0;
      rec_table_q    <= '0;
    end else begin
      done_q       <= 1'b0;
      copy_start_q <= 1'b0;

      // The nominal code after the start edge is the registered code of the
      // next cycle, and source reads only begin after the erase.
      if (copy_start_q) copy_nominal_q <= bank_nominal[bank_q];

      unique case (state_q)

        // accept or refuse
        ST_IDLE: begin
          if (cmd.cmd_valid) begin
            spare_q     <= '0;
            retired_q   <= '0;
            fail_line_q <= '0;
            if (refuse) begin
              status_q <= REPAIR_REFUSED;
              done_q   <= 1'b1;
            end else begin
              busy_q       <= 1'b1;
              copy_start_q <= 1'b1;
              bank_q       <= cmd.cmd_bank;
              lsect_q      <= cmd.cmd_lsect;
              mode_q       <= cmd.cmd_mode;
              patch_line_q <= cmd.cmd_line;
              patch_ones_q <= &cmd.cmd_data;
              table_q      <= cmd_rec_table;
              state_q      <= ST_ALLOC;
            end
          end
        end

        // lowest free spare; spares retired on the way are still recorded
        ST_ALLOC: begin
          if (free_any) begin
            spare_q    <= free_first;
            pe_valid_q <= 1'b1;
            pe_op_q    <= PE_ERASE;
            pe_addr_q  <= '{psect: spare_psect(free_first), line: '0};
            state_q    <= ST_ERASE;
          end else if (retired_q != '0) begin
            map_q   <= 1'b0;
            final_q <= REPAIR_NO_SPARE;
            state_q <= ST_RECORD;
          end else begin
            final_q <= REPAIR_NO_SPARE;
            state_q <= ST_DRAIN;
          end
        end

        // Source reads start once the engine has taken the erase, so a user
        // command taken just before the hold rose has ended by then.
        ST_ERASE: begin
          if (pe_ready) begin
            pe_valid_q     <= 1'b0;
            run_q          <= mode_q != REPAIR_NO_COPY;
            state_q        <= ST_ERASE_WAIT;
          end
        end

        ST_ERASE_WAIT: begin
          if (pe_done) begin
            if (pe_status == PE_OK) begin
              line_q <= '0;
              if (mode_q == REPAIR_NO_COPY) begin
                map_q   <= 1'b1;
                final_q <= REPAIR_OK;
                state_q <= ST_RECORD;
              end else begin
                state_q <= ST_COPY;
              end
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
              pe_addr_q  <= '{psect: spare_psect(spare_q), line: line_q};
              pe_data_q  <= line_data;
              state_q    <= ST_PROGRAM;
            end else if (line_q == LAST_LINE) begin
              map_q   <= 1'b1;
              final_q <= REPAIR_OK;
              run_q   <= 1'b0;
              state_q <= ST_RECORD;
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
                map_q   <= 1'b1;
                final_q <= REPAIR_OK;
                run_q   <= 1'b0;
                state_q <= ST_RECORD;
              end else begin
                line_q  <= line_q + LINE_W'(1);
                state_q <= ST_COPY;
              end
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

        // snapshot handed to the record store, which commits and swaps
        ST_RECORD: begin
          if (!rec_valid_q) begin
            rec_valid_q <= 1'b1;
            rec_table_q <= record_table;
          end else if (rec_ready) begin
            rec_valid_q <= 1'b0;
            state_q     <= ST_RECORD_WAIT;
          end
        end

        ST_RECORD_WAIT: begin
          if (rec_done) begin
            if (!rec_committed) final_q <= REPAIR_RECORD_ERROR;
            state_q <= ST_DRAIN;
          end
        end

        // answers of stopped reads are dropped before the command ends
        ST_DRAIN: begin
          if (copy_quiet) begin
            status_q <= final_q;
            done_q   <= 1'b1;
            busy_q   <= 1'b0;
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
  assign cmd.result_lsect     = lsect_q;
  assign cmd.result_source    = source_psect;

  assign dist_0.release_valid = 1'b0;
  assign dist_0.release_psect = '0;
  assign dist_0.clear_valid   = 1'b0;
  assign dist_0.clear_psect   = '0;
  assign dist_1.release_valid = 1'b0;
  assign dist_1.release_psect = '0;
  assign dist_1.clear_valid   = 1'b0;
  assign dist_1.clear_psect   = '0;

  // ---------------------------------------------------------------------------
  // Bank ports, constant while not in use
  // ---------------------------------------------------------------------------
  assign rd_0.req_valid       = port_on[0] & copy_req_valid;
  assign rd_0.req_op          = OP_READ;
  assign rd_0.req_addr        = port_on[0] ? copy_req_addr : '0;
  assign rd_0.req_ref         = port_on[0] ? copy_req_ref : '0;
  assign rd_0.req_votes       = VOTE_1;
  assign rd_0.req_mask        = '0;

  assign rd_1.req_valid       = port_on[1] & copy_req_valid;
  assign rd_1.req_op          = OP_READ;
  assign rd_1.req_addr        = port_on[1] ? copy_req_addr : '0;
  assign rd_1.req_ref         = port_on[1] ? copy_req_ref : '0;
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
    cmd.cmd_queued,
    cmd.cmd_psect,
    cmd.cand_valid,
    cmd.cand_lsect,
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
