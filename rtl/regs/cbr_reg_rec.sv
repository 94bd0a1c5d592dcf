// =============================================================================
// cbr_reg_rec.sv : record store view and record write command
// =============================================================================

module cbr_reg_rec
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // register access, write committed in the request cycle
    input  logic              acc_valid,
    input  logic              acc_write,
    input  logic [ADDR_W-1:2] acc_addr,
    input  logic [      31:0] acc_wdata,
    input  logic [       3:0] acc_strb,
    input  logic              test_mode,
    output logic [      31:0] acc_rdata,

    // response, from each master's own address and data
    input  logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input  logic [MASTERS-1:0]             master_write,
    input  logic [MASTERS-1:0][      31:0] master_wdata,
    input  logic [MASTERS-1:0][       3:0] master_strb,
    output logic [MASTERS-1:0]             master_hit,
    output logic [MASTERS-1:0]             master_error,

    // record stores
    cbr_rec_if.issuer rec_0,
    cbr_rec_if.issuer rec_1,

    // bank state and interrupt events
    input  logic [NUM_BANKS-1:0] bank_ready,
    input  logic [NUM_BANKS-1:0] rec_busy,
    input  logic [NUM_BANKS-1:0] rec_flag_error,
    input  logic [NUM_BANKS-1:0] repair_hold,
    input  logic [NUM_BANKS-1:0] trim_table_valid,
    input  logic [NUM_BANKS-1:0] trim_rules_ok,
    output logic [NUM_BANKS-1:0] rec_done_event,
    output logic [NUM_BANKS-1:0] rec_error_event
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam logic [3:0] REC_WINDOW = 4'h3;  // 0x300 to 0x3ff, 0x80 a bank
  localparam logic [4:0] REC_STATE_INDEX = 5'd0;
  localparam logic [4:0] REC_SPARE_INDEX = 5'd1;
  localparam logic [4:0] REC_TABLE_INDEX = 5'd16;
  localparam logic [4:0] REC_CTRL_INDEX = 5'd24;
  localparam logic [4:0] REC_STATUS_INDEX = 5'd25;
  localparam logic [4:0] REC_MODE_INDEX = 5'd26;

  // field positions
  localparam int unsigned SPARE_STATE_LSB = LSECT_W;
  localparam int unsigned CTRL_STORE_BIT = 1;
  localparam int unsigned STATE_ACTIVE_BIT = 28;
  localparam int unsigned MODE_STORE_BIT = 0;
  localparam int unsigned MODE_USE_BIT = 8;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction


  // ---------------------------------------------------------------------------
  // Interface bundles as bank arrays
  // ---------------------------------------------------------------------------
  logic         [NUM_BANKS-1:0]            rec_cmd_ready;
  logic         [NUM_BANKS-1:0]            rec_done;
  logic         [NUM_BANKS-1:0]            rec_committed;
  logic         [NUM_BANKS-1:0]            rec_fail;
  spare_table_t [NUM_BANKS-1:0]            rec_table;
  logic         [NUM_BANKS-1:0][SEQ_W-1:0] rec_seq;
  logic         [NUM_BANKS-1:0][ SLOT_W:0] rec_next_slot;
  logic         [NUM_BANKS-1:0]            rec_boot_rewrite;
  logic         [NUM_BANKS-1:0]            rec_active;
  ecc_mode_e    [NUM_BANKS-1:0]            rec_mode_use;
  ecc_mode_e    [NUM_BANKS-1:0]            rec_mode_store;
  logic         [NUM_BANKS-1:0]            mode_write;

  logic         [NUM_BANKS-1:0]            rec_cmd_valid;
  logic         [NUM_BANKS-1:0]            rec_cmd_store;
  spare_table_t [NUM_BANKS-1:0]            rec_write_table;

  assign rec_cmd_ready[0]    = rec_0.cmd_ready;
  assign rec_cmd_ready[1]    = rec_1.cmd_ready;
  assign rec_done[0]         = rec_0.done;
  assign rec_done[1]         = rec_1.done;
  assign rec_committed[0]    = rec_0.committed;
  assign rec_committed[1]    = rec_1.committed;
  assign rec_fail[0]         = rec_0.error;
  assign rec_fail[1]         = rec_1.error;
  assign rec_table[0]        = rec_0.table_;
  assign rec_table[1]        = rec_1.table_;
  assign rec_seq[0]          = rec_0.seq;
  assign rec_seq[1]          = rec_1.seq;
  assign rec_next_slot[0]    = rec_0.next_slot;
  assign rec_next_slot[1]    = rec_1.next_slot;
  assign rec_boot_rewrite[0] = rec_0.boot_rewrite;
  assign rec_boot_rewrite[1] = rec_1.boot_rewrite;
  assign rec_active[0]       = rec_0.active;
  assign rec_active[1]       = rec_1.active;
  assign rec_mode_use[0]     = rec_0.mode_use;
  assign rec_mode_use[1]     = rec_1.mode_use;
  assign rec_mode_store[0]   = rec_0.mode_store;
  assign rec_mode_store[1]   = rec_1.mode_store;

  assign rec_0.cmd_valid     = rec_cmd_valid[0];
  assign rec_0.cmd_table     = rec_write_table[0];
  assign rec_1.cmd_valid     = rec_cmd_valid[1];
  assign rec_1.cmd_table     = rec_write_table[1];
  assign rec_0.cmd_store     = rec_cmd_store[0];
  assign rec_1.cmd_store     = rec_cmd_store[1];
  assign rec_0.mode_wr_valid = mode_write[0];
  assign rec_0.mode_wr_data  = ecc_mode_e'(acc_wdata[MODE_STORE_BIT]);
  assign rec_1.mode_wr_valid = mode_write[1];
  assign rec_1.mode_wr_data  = ecc_mode_e'(acc_wdata[MODE_STORE_BIT]);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              acc_hit;
  logic              acc_error;
  logic              rec_window_hit;
  logic [BANK_W-1:0] rec_bank;
  logic [       4:0] rec_index;

  assign rec_window_hit = acc_addr[11:8] == REC_WINDOW;
  assign rec_bank       = acc_addr[7];
  assign rec_index      = acc_addr[6:2];

  // ---------------------------------------------------------------------------
  // Record store view and record write command
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] rec_outstanding;
  logic [NUM_BANKS-1:0] rec_slot_busy;
  logic [NUM_BANKS-1:0] rec_slot_done;
  logic [NUM_BANKS-1:0] rec_slot_committed;
  logic [NUM_BANKS-1:0] rec_slot_error;
  logic [NUM_BANKS-1:0] rec_flag_seen;
  logic [NUM_BANKS-1:0] rec_start;
  logic [NUM_BANKS-1:0] store_start;
  logic [NUM_BANKS-1:0] rec_ended;
  logic [NUM_BANKS-1:0] table_bad;

  logic                 rec_hit;
  logic [         31:0] rec_rdata;
  logic                 rec_read_only;
  logic                 rec_test_only;
  logic                 rec_test_write;
  logic                 rec_start_request;
  logic                 store_request;
  logic                 rec_refuse;
  logic [  SPARE_W-1:0] rec_spare;

  assign rec_spare = SPARE_W'(rec_index);

  always_comb begin
    rec_hit        = 1'b0;
    rec_rdata      = '0;
    rec_read_only  = 1'b1;
    rec_test_only  = 1'b0;
    rec_test_write = 1'b0;
    if (rec_window_hit) begin
      rec_hit = 1'b1;
      if (rec_index == REC_STATE_INDEX) begin
        rec_rdata[SEQ_W-1:0]        = rec_seq[rec_bank];
        rec_rdata[22:16]            = rec_next_slot[rec_bank];
        rec_rdata[24]               = rec_boot_rewrite[rec_bank];
        rec_rdata[25]               = rec_flag_error[rec_bank];
        rec_rdata[26]               = rec_busy[rec_bank];
        rec_rdata[27]               = bank_ready[rec_bank];
        rec_rdata[STATE_ACTIVE_BIT] = rec_active[rec_bank];
      end else if (rec_index >= REC_SPARE_INDEX && rec_index < REC_SPARE_INDEX + 5'(SPARES)) begin
        rec_rdata[LSECT_W-1:0] = rec_table[rec_bank][SPARE_W'(rec_index-REC_SPARE_INDEX)].lsect;
        rec_rdata[SPARE_STATE_LSB+:2] = rec_table[rec_bank][SPARE_W'(rec_index-REC_SPARE_INDEX)].state;
      end else if (rec_index >= REC_TABLE_INDEX && rec_index < REC_TABLE_INDEX + 5'(SPARES)) begin
        rec_rdata[LSECT_W-1:0]        = rec_write_table[rec_bank][rec_spare].lsect;
        rec_rdata[SPARE_STATE_LSB+:2] = rec_write_table[rec_bank][rec_spare].state;
        rec_read_only                 = 1'b0;
        rec_test_only                 = 1'b1;
      end else if (rec_index == REC_CTRL_INDEX) begin
        rec_read_only = 1'b0;
        rec_test_only = 1'b1;
      end else if (rec_index == REC_STATUS_INDEX) begin
        rec_rdata[0]  = rec_slot_busy[rec_bank];
        rec_rdata[1]  = rec_slot_done[rec_bank];
        rec_rdata[2]  = rec_slot_committed[rec_bank];
        rec_rdata[3]  = rec_slot_error[rec_bank];
        rec_test_only = 1'b1;
      end else if (rec_index == REC_MODE_INDEX) begin
        rec_rdata[MODE_STORE_BIT] = rec_mode_store[rec_bank];
        rec_rdata[MODE_USE_BIT]   = rec_mode_use[rec_bank];
        rec_read_only             = 1'b0;
        rec_test_write            = 1'b1;
      end else begin
        rec_hit = 1'b0;
      end
    end
  end

  // A store has the refusals of a record start, with the trim table in
  // place of the spare table, and a write of both starts is refused.
  assign rec_start_request = acc_valid && acc_write && rec_window_hit &&
                             rec_index == REC_CTRL_INDEX && acc_strb[0] && acc_wdata[0];
  assign store_request = acc_valid && acc_write && rec_window_hit &&
                         rec_index == REC_CTRL_INDEX && acc_strb[0] && acc_wdata[CTRL_STORE_BIT];
  assign rec_refuse = acc_valid && acc_write && rec_window_hit &&
                      (((rec_start_request || store_request) &&
                        (rec_slot_busy[rec_bank] || rec_busy[rec_bank] || !bank_ready[rec_bank] ||
                         repair_hold[rec_bank])) ||
                       (rec_start_request && (table_bad[rec_bank] || store_request)) ||
                       (store_request &&
                        (!trim_table_valid[rec_bank] || !trim_rules_ok[rec_bank])) ||
                       (rec_index >= REC_TABLE_INDEX && rec_index < REC_TABLE_INDEX + 5'(SPARES) &&
                        rec_slot_busy[rec_bank]) ||
                       (rec_index == REC_MODE_INDEX && !bank_ready[rec_bank]));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_rec
    logic        table_write;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] entry_word;  // only the field bits are kept
    /* verilator lint_on UNUSEDSIGNAL */

    // the only refusals of a table write, spelled out to keep the store short
    assign table_write = acc_valid && acc_write && rec_window_hit && rec_bank == BANK_W'(bank) &&
                         rec_index >= REC_TABLE_INDEX && rec_index < REC_TABLE_INDEX + 5'(SPARES) &&
                         test_mode && !rec_slot_busy[bank];
    assign entry_word = merge(
        {
          22'd0, rec_write_table[bank][rec_spare].state, rec_write_table[bank][rec_spare].lsect
        },
        acc_wdata,
        acc_strb
    );
    assign rec_start[bank] = (rec_start_request || store_request) && !acc_error &&
                             rec_bank == BANK_W'(bank);
    assign store_start[bank] = store_request && !acc_error && rec_bank == BANK_W'(bank);
    assign rec_ended[bank] = rec_outstanding[bank] && rec_done[bank];
    assign rec_slot_busy[bank] = rec_cmd_valid[bank] || rec_outstanding[bank];

    // REC_MODE.STORE goes straight to the record store, which holds it
    assign mode_write[bank] = acc_valid && acc_write && rec_window_hit &&
                              rec_bank == BANK_W'(bank) && rec_index == REC_MODE_INDEX &&
                              acc_strb[0] && !acc_error;

    // The table check works on the stored table, so it settles early in the
    // cycle and never waits for the decode of the access.
    assign table_bad[bank] = !spare_table_ok(rec_write_table[bank]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rec_write_table[bank] <= '0;
      end else if (table_write) begin
        rec_write_table[bank][rec_spare].lsect <= entry_word[LSECT_W-1:0];
        rec_write_table[bank][rec_spare].state <= spare_state_e'(entry_word[SPARE_STATE_LSB+:2]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rec_cmd_valid[bank]      <= 1'b0;
        rec_cmd_store[bank]      <= 1'b0;
        rec_outstanding[bank]    <= 1'b0;
        rec_slot_done[bank]      <= 1'b0;
        rec_slot_committed[bank] <= 1'b0;
        rec_slot_error[bank]     <= 1'b0;
        rec_flag_seen[bank]      <= 1'b0;
      end else begin
        rec_flag_seen[bank] <= rec_flag_error[bank];

        if (rec_start[bank]) begin
          rec_cmd_valid[bank]      <= 1'b1;
          rec_cmd_store[bank]      <= store_start[bank];
          rec_slot_done[bank]      <= 1'b0;
          rec_slot_committed[bank] <= 1'b0;
          rec_slot_error[bank]     <= 1'b0;
        end

        if (rec_cmd_valid[bank] && rec_cmd_ready[bank]) begin
          rec_cmd_valid[bank]   <= 1'b0;
          rec_cmd_store[bank]   <= 1'b0;
          rec_outstanding[bank] <= 1'b1;
        end

        if (rec_ended[bank]) begin
          rec_outstanding[bank]    <= 1'b0;
          rec_slot_done[bank]      <= 1'b1;
          rec_slot_committed[bank] <= rec_committed[bank];
          rec_slot_error[bank]     <= rec_fail[bank];
        end
      end
    end

    assign rec_done_event[bank] = rec_ended[bank];
    assign rec_error_event[bank] = (rec_ended[bank] && rec_fail[bank]) ||
                                   (rec_flag_error[bank] && !rec_flag_seen[bank]);
  end : g_rec

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign acc_hit = rec_hit;
  assign acc_rdata = rec_rdata;

  // errors are decided before any store, so a refused access changes nothing
  assign acc_error = acc_valid && acc_hit &&
                     ((rec_test_only && !test_mode) || (acc_write && rec_test_write && !test_mode) ||
                      (acc_write && rec_read_only) || rec_refuse);

  // Each master's hit and error are decoded again from its own address and
  // data, so the APB select meets only the response flops of the port.
  for (genvar master = 0; master < MASTERS; master++) begin : g_response
    logic [ADDR_W-1:2] addr;
    logic              window_hit;
    logic [BANK_W-1:0] bank;
    logic [       4:0] index;
    logic              table_index;
    logic              hit;
    logic              read_only;
    logic              test_only;
    logic              test_write;
    logic              write;
    logic              start_request;
    logic              store_bit;
    logic              refuse;

    assign addr = master_addr[master];
    assign write = master_write[master];
    assign window_hit = addr[11:8] == REC_WINDOW;
    assign bank = addr[7];
    assign index = addr[6:2];
    assign table_index = index >= REC_TABLE_INDEX && index < REC_TABLE_INDEX + 5'(SPARES);
    assign hit         = window_hit &&
                         (index == REC_STATE_INDEX || index == REC_CTRL_INDEX ||
                          index == REC_STATUS_INDEX || index == REC_MODE_INDEX || table_index ||
                          (index >= REC_SPARE_INDEX && index < REC_SPARE_INDEX + 5'(SPARES)));
    assign read_only = !(table_index || index == REC_CTRL_INDEX || index == REC_MODE_INDEX);
    assign test_only = table_index || index == REC_CTRL_INDEX || index == REC_STATUS_INDEX;
    assign test_write = index == REC_MODE_INDEX;

    assign start_request = write && window_hit && index == REC_CTRL_INDEX &&
                           master_strb[master][0] && master_wdata[master][0];
    assign store_bit     = write && window_hit && index == REC_CTRL_INDEX &&
                           master_strb[master][0] && master_wdata[master][CTRL_STORE_BIT];
    assign refuse        = write && window_hit &&
                           (((start_request || store_bit) &&
                             (rec_slot_busy[bank] || rec_busy[bank] || !bank_ready[bank] ||
                              repair_hold[bank])) ||
                            (start_request && (table_bad[bank] || store_bit)) ||
                            (store_bit && (!trim_table_valid[bank] || !trim_rules_ok[bank])) ||
                            (table_index && rec_slot_busy[bank]) ||
                            (index == REC_MODE_INDEX && !bank_ready[bank]));

    assign master_hit[master] = hit;
    assign master_error[master] = hit && ((test_only && !test_mode) ||
                                          (write && test_write && !test_mode) ||
                                          (write && read_only) || refuse);
  end

endmodule
