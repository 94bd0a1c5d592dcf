// =============================================================================
// cbr_reg_trim.sv : temperature trim settings, state and table registers
// =============================================================================

module cbr_reg_trim
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // request, with each master's own address and data
    input logic                           apb_access,
    input logic                           bridge_access,
    input logic                           apb_write_access,
    input logic                           bridge_write_access,
    input logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input logic [MASTERS-1:0]             master_write,
    input logic [MASTERS-1:0][      31:0] master_wdata,
    input logic [MASTERS-1:0][       3:0] master_strb,

    // register access, write committed in the request cycle
    input logic              acc_valid,
    input logic              acc_write,
    input logic [ADDR_W-1:2] acc_addr,
    input logic [      31:0] acc_wdata,
    input logic [       3:0] acc_strb,
    input logic              test_mode,

    // response per master
    output logic [MASTERS-1:0]       local_hit,
    output logic [MASTERS-1:0][31:0] local_rdata,
    output logic [MASTERS-1:0]       local_error,

    // trim unit
    cbr_trim_reg_if.regs trim
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;

  localparam logic [4:0] TRIM_WINDOW = 5'b10100;  // 0xA00 to 0xA7F
  localparam logic [4:0] CTRL_INDEX = 5'd0;
  localparam logic [4:0] HYST_INDEX = 5'd1;
  localparam logic [4:0] DWELL_INDEX = 5'd2;
  localparam logic [4:0] STALE_INDEX = 5'd3;
  localparam logic [4:0] STATUS_INDEX = 5'd4;
  localparam logic [4:0] FLAGS_INDEX = 5'd5;
  localparam logic [4:0] SAMPLE_INDEX = 5'd6;
  localparam logic [4:0] EFF_INDEX = 5'd8;
  localparam int unsigned TABLE_BIT = 4;  // 0xA40 to 0xA7F, 0x20 a bank

  // code registers of the configuration block
  localparam logic [11:0] NOMINAL_REF_ADDR = 12'h044;
  localparam logic [11:0] PV_OFFSET_ADDR = 12'h048;
  localparam logic [11:0] EV_OFFSET_ADDR = 12'h04C;

  // field positions
  localparam int unsigned STATUS_BAND1_LSB = 4;
  localparam int unsigned STATUS_TABLE_LSB = 8;
  localparam int unsigned STATUS_TEST_LSB = 10;
  localparam int unsigned STATUS_ACTIVE_LSB = 12;
  localparam int unsigned STATUS_STALE_BIT = 16;
  localparam int unsigned STATUS_SEEN_BIT = 17;
  localparam int unsigned EFF_PV_LSB = 8;
  localparam int unsigned EFF_EV_LSB = 16;
  localparam int unsigned EFF_BLANK_LSB = 24;
  localparam int unsigned ENTRY_READ_LSB = 8;
  localparam int unsigned ENTRY_PV_LSB = 16;
  localparam int unsigned ENTRY_EV_LSB = 24;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] entry_word(input trim_entry_t entry);
    logic [31:0] word;
    word                         = '0;
    word[TEMP_W-1:0]             = entry.bound;
    word[ENTRY_READ_LSB+:TRIM_W] = entry.read;
    word[ENTRY_PV_LSB+:TRIM_W]   = entry.pv;
    word[ENTRY_EV_LSB+:TRIM_W]   = entry.ev;
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              window_hit;
  logic [       4:0] index;
  logic              table_index;
  logic [BANK_W-1:0] table_bank;
  logic [BAND_W-1:0] table_band;
  logic              write_access;

  assign window_hit   = acc_addr[ADDR_W-1:7] == TRIM_WINDOW;
  assign index        = acc_addr[6:2];
  assign table_index  = index[TABLE_BIT];
  assign table_bank   = index[3];
  assign table_band   = index[2:0];
  assign write_access = acc_valid && acc_write && window_hit;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  logic               enable;
  logic [ TEMP_W-1:0] hyst;
  logic [DWELL_W-1:0] dwell;
  logic [STALE_W-1:0] stale_limit;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       31:0] ctrl_merged;  // only the field bits are kept
  logic [       31:0] hyst_merged;
  logic [       31:0] dwell_merged;
  logic [       31:0] stale_merged;
  logic [       31:0] entry_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  // stored words
  assign ctrl_merged  = merge(32'(enable), acc_wdata, acc_strb);
  assign hyst_merged  = merge(32'(hyst), acc_wdata, acc_strb);
  assign dwell_merged = merge(32'(dwell), acc_wdata, acc_strb);
  assign stale_merged = merge(32'(stale_limit), acc_wdata, acc_strb);

  // ---------------------------------------------------------------------------
  // Setting stores per master
  // ---------------------------------------------------------------------------
  // Each master decodes its own request and checks its own data against the
  // minimums, so the APB select meets only the last gate of every store
  // enable. The stored words come from the shared data bus, which keeps the
  // load on the APB select small. TRIM_CTRL and TRIM_HYST have no refusal,
  // and the TRIM_CTRL select stays a short path to the trim unit.
  logic [MASTERS-1:0] ctrl_store;
  logic [MASTERS-1:0] hyst_store;
  logic [MASTERS-1:0] dwell_store;
  logic [MASTERS-1:0] stale_store;
  logic [MASTERS-1:0] table_store;
  logic [MASTERS-1:0] clear_store;
  logic [MASTERS-1:0] value_refuse;

  for (genvar master = 0; master < MASTERS; master++) begin : g_store
    logic        write;
    logic [ 4:0] address_index;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] dwell_word;  // only the field bits are kept
    logic [31:0] stale_word;
    logic [31:0] entry_word_merged;
    /* verilator lint_on UNUSEDSIGNAL */

    assign write = master_write[master] && master_addr[master][ADDR_W-1:7] == TRIM_WINDOW;
    assign address_index = master_addr[master][6:2];

    assign dwell_word = merge(32'(dwell), master_wdata[master], master_strb[master]);
    assign stale_word = merge(32'(stale_limit), master_wdata[master], master_strb[master]);

    assign ctrl_store[master] = write && address_index == CTRL_INDEX;
    assign hyst_store[master] = write && address_index == HYST_INDEX;
    assign dwell_store[master] = write && address_index == DWELL_INDEX &&
                                 dwell_word[DWELL_W-1:0] >= TRIM_DWELL_MIN;
    assign stale_store[master] = write && address_index == STALE_INDEX &&
                                 stale_word[STALE_W-1:0] >= TRIM_STALE_MIN;
    assign table_store[master] = write && address_index[TABLE_BIT] && test_mode &&
                                 |master_strb[master];

    assign clear_store[master] = write && address_index == FLAGS_INDEX;

    // The configuration block owns the code registers and stores the same
    // writes. Its write terms already hold the APB select, so the trim unit
    // takes this decode of the same addresses instead.
    assign trim.nominal_store[master] = master_write[master] &&
        {master_addr[master], 2'b00} == ADDR_W'(NOMINAL_REF_ADDR);
    assign trim.pv_offset_store[master] = master_write[master] &&
        {master_addr[master], 2'b00} == ADDR_W'(PV_OFFSET_ADDR);
    assign trim.ev_offset_store[master] = master_write[master] &&
        {master_addr[master], 2'b00} == ADDR_W'(EV_OFFSET_ADDR);

    assign trim.table_bank[master] = address_index[3];
    assign trim.table_band[master] = address_index[2:0];

    // table entry merged with the entry it replaces
    assign entry_word_merged = merge(
        entry_word(
            trim.table_[address_index[3]][address_index[2:0]]
        ),
        master_wdata[master],
        master_strb[master]
    );
    assign trim.wr_entry[master].bound = entry_word_merged[TEMP_W-1:0];
    assign trim.wr_entry[master].read = entry_word_merged[ENTRY_READ_LSB+:TRIM_W];
    assign trim.wr_entry[master].pv = entry_word_merged[ENTRY_PV_LSB+:TRIM_W];
    assign trim.wr_entry[master].ev = entry_word_merged[ENTRY_EV_LSB+:TRIM_W];

    // writes below the minimums, and table writes outside test mode
    assign value_refuse[master] =
        (write && address_index == DWELL_INDEX && dwell_word[DWELL_W-1:0] < TRIM_DWELL_MIN) ||
        (write && address_index == STALE_INDEX && stale_word[STALE_W-1:0] < TRIM_STALE_MIN) ||
        (write && address_index[TABLE_BIT] && !test_mode);
  end

  logic ctrl_write;
  logic hyst_write;
  logic dwell_write;
  logic stale_write;

  assign ctrl_write  = apb_write_access ? ctrl_store[APB_MASTER] :
                                          bridge_write_access && ctrl_store[BRIDGE_MASTER];
  assign hyst_write  = apb_write_access ? hyst_store[APB_MASTER] :
                                          bridge_write_access && hyst_store[BRIDGE_MASTER];
  assign dwell_write = apb_write_access ? dwell_store[APB_MASTER] :
                                          bridge_write_access && dwell_store[BRIDGE_MASTER];
  assign stale_write = apb_write_access ? stale_store[APB_MASTER] :
                                          bridge_write_access && stale_store[BRIDGE_MASTER];

  // The trim unit merges each master's write data with enable itself.
  logic enable_next;

  assign enable_next                      = ctrl_write ? ctrl_merged[0] : enable;
  assign trim.enable                      = enable;
  assign trim.write_select[APB_MASTER]    = apb_write_access;
  assign trim.write_select[BRIDGE_MASTER] = bridge_write_access;
  assign trim.enable_store                = ctrl_store;
  assign trim.table_store                 = table_store;
  assign trim.enable_write[APB_MASTER]    = apb_write_access && ctrl_store[APB_MASTER];
  assign trim.enable_write[BRIDGE_MASTER] = bridge_write_access && ctrl_store[BRIDGE_MASTER];
  assign trim.table_write[APB_MASTER]     = apb_write_access && table_store[APB_MASTER];
  assign trim.table_write[BRIDGE_MASTER]  = bridge_write_access && table_store[BRIDGE_MASTER];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable      <= 1'b1;
      hyst        <= TRIM_HYST_RESET;
      dwell       <= TRIM_DWELL_RESET;
      stale_limit <= TRIM_STALE_RESET;
    end else begin
      enable <= enable_next;
      if (hyst_write) begin
        hyst <= hyst_merged[TEMP_W-1:0];
      end
      if (dwell_write) begin
        dwell <= dwell_merged[DWELL_W-1:0];
      end
      if (stale_write) begin
        stale_limit <= stale_merged[STALE_W-1:0];
      end
    end
  end

  assign trim.hyst        = hyst;
  assign trim.dwell       = dwell;
  assign trim.stale_limit = stale_limit;

  // ---------------------------------------------------------------------------
  // Table write and clamp clear
  // ---------------------------------------------------------------------------
  // The entry is merged with the table in use, so a partial write keeps the
  // other fields. The trim unit takes it on the edge of the write.
  // The port's table write and entry are kept for the bound checker, and the
  // trim unit takes each master's own.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        table_write;
  trim_entry_t entry_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign table_write = write_access && table_index && test_mode && |acc_strb;
  assign entry_merged = merge(entry_word(trim.table_[table_bank][table_band]), acc_wdata, acc_strb);

  assign entry_next.bound = entry_merged[TEMP_W-1:0];
  assign entry_next.read = entry_merged[ENTRY_READ_LSB+:TRIM_W];
  assign entry_next.pv = entry_merged[ENTRY_PV_LSB+:TRIM_W];
  assign entry_next.ev = entry_merged[ENTRY_EV_LSB+:TRIM_W];

  // Each master's clear is merged from its own data, and the access selects
  // pick it last.
  logic [MASTERS-1:0][NUM_BANKS-1:0] clear_master;

  for (genvar master = 0; master < MASTERS; master++) begin : g_clear
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] clear_word;  // only the bank bits are kept
    /* verilator lint_on UNUSEDSIGNAL */

    assign clear_word = merge('0, master_wdata[master], master_strb[master]);
    assign clear_master[master] = clear_store[master] ? clear_word[NUM_BANKS-1:0] : '0;
  end

  assign trim.clamp_clear = apb_write_access ? clear_master[APB_MASTER] :
      (bridge_write_access ? clear_master[BRIDGE_MASTER] : '0);

  // ---------------------------------------------------------------------------
  // Read data per master
  // ---------------------------------------------------------------------------
  // The trim registers answer each master from its own address, next to the
  // local registers, so they stay off the address copies and the late APB
  // select.
  logic [31:0] status_word;

  always_comb begin
    status_word                               = '0;
    status_word[BAND_W-1:0]                   = trim.band[0];
    status_word[STATUS_BAND1_LSB+:BAND_W]     = trim.band[1];
    status_word[STATUS_TABLE_LSB+:NUM_BANKS]  = trim.table_valid;
    status_word[STATUS_TEST_LSB+:NUM_BANKS]   = trim.table_test;
    status_word[STATUS_ACTIVE_LSB+:NUM_BANKS] = trim.active;
    status_word[STATUS_STALE_BIT]             = trim.stale;
    status_word[STATUS_SEEN_BIT]              = trim.seen;
  end

  for (genvar master = 0; master < MASTERS; master++) begin : g_read
    logic                    hit_window;
    logic       [       4:0] address_index;
    logic       [BANK_W-1:0] bank;
    logic       [BAND_W-1:0] band;
    logic                    read_only;
    /* verilator lint_off UNUSEDSIGNAL */
    eff_codes_t              eff;  // the trimmed flag is not shown
    /* verilator lint_on UNUSEDSIGNAL */

    assign hit_window    = master_addr[master][ADDR_W-1:7] == TRIM_WINDOW;
    assign address_index = master_addr[master][6:2];
    assign bank          = address_index[3];
    assign band          = address_index[2:0];
    assign eff           = trim.codes[address_index[0]];

    always_comb begin
      local_hit[master]   = 1'b0;
      local_rdata[master] = '0;
      read_only           = 1'b1;
      if (hit_window) begin
        local_hit[master] = 1'b1;
        if (address_index[TABLE_BIT]) begin
          local_rdata[master] = entry_word(trim.table_[bank][band]);
          read_only           = 1'b0;
        end else if (address_index[4:1] == EFF_INDEX[4:1]) begin
          local_rdata[master][REF_W-1:0]            = eff.nominal;
          local_rdata[master][EFF_PV_LSB+:REF_W]    = eff.pv;
          local_rdata[master][EFF_EV_LSB+:REF_W]    = eff.ev;
          local_rdata[master][EFF_BLANK_LSB+:REF_W] = eff.blank;
        end else begin
          case (address_index)
            CTRL_INDEX: begin
              local_rdata[master][0] = enable;
              read_only              = 1'b0;
            end
            HYST_INDEX: begin
              local_rdata[master][TEMP_W-1:0] = hyst;
              read_only                       = 1'b0;
            end
            DWELL_INDEX: begin
              local_rdata[master][DWELL_W-1:0] = dwell;
              read_only                        = 1'b0;
            end
            STALE_INDEX: begin
              local_rdata[master][STALE_W-1:0] = stale_limit;
              read_only                        = 1'b0;
            end
            STATUS_INDEX: local_rdata[master] = status_word;
            FLAGS_INDEX: begin
              local_rdata[master][NUM_BANKS-1:0] = trim.clamp;
              read_only                          = 1'b0;
            end
            SAMPLE_INDEX: local_rdata[master][TEMP_W-1:0] = trim.sample;
            default:      local_hit[master] = 1'b0;
          endcase
        end
      end
    end

    // errors are decided before any store, so a refused access changes nothing
    assign local_error[master] = local_hit[master] &&
                                 ((master_write[master] && read_only) || value_refuse[master]);
  end

  // refusal of the access that holds the port, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic acc_error;
  /* verilator lint_on UNUSEDSIGNAL */

  assign acc_error = apb_access ? local_error[APB_MASTER] :
                                  bridge_access && local_error[BRIDGE_MASTER];

endmodule
