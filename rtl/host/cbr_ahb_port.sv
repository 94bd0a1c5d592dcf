// =============================================================================
// cbr_ahb_port.sv : AHB5 read-only slave with per-bank line buffers
// =============================================================================

module cbr_ahb_port
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AHB5 slave
    input  logic        hsel,
    input  logic [31:0] haddr,
    input  logic [ 1:0] htrans,
    input  logic [ 2:0] hsize,
    input  logic [ 2:0] hburst,
    input  logic [ 6:0] hprot,
    input  logic        hwrite,
    input  logic [31:0] hwdata,
    input  logic        hmastlock,
    input  logic        hnonsec,
    input  logic        hexcl,
    input  logic [ 3:0] hmaster,
    input  logic        hready,
    output logic        hreadyout,
    output logic        hresp,
    output logic [31:0] hrdata,
    output logic        hexokay,

    // remap CAM lookups
    cbr_cam_if.user lk_addr,
    cbr_cam_if.user lk_held,

    // banks
    cbr_host_if.host bank_0,
    cbr_host_if.host bank_1,

    // ECC events and bank activity
    cbr_hostlog_if.host log
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = DATA_W / WORD_W;
  localparam logic HRESP_OKAY = 1'b0;
  localparam logic HRESP_ERROR = 1'b1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ERROR,
    ST_HELD,
    ST_READ
  } state_e;

  state_e                                    state_q;
  logic                                      hreadyout_q;
  logic                                      hresp_q;
  logic   [     WORD_W-1:0]                  hrdata_q;

  // transfer in its data phase
  lline_t                                    line_q;
  logic   [            1:0]                  word_q;
  logic                                      kill_q;
  logic                                      single_q;
  logic                                      double_q;
  logic   [     SYND_W-1:0]                  syndrome_q;
  logic   [CORR_BITS_W-1:0]                  bits_q;
  logic   [     SYND_W-1:0]                  s3_q;

  // ---------------------------------------------------------------------------
  // Bank interfaces as arrays
  // ---------------------------------------------------------------------------
  logic   [  NUM_BANKS-1:0]                  fast_ok;
  logic   [  NUM_BANKS-1:0]                  fast_strobe;
  logic   [  NUM_BANKS-1:0]                  req_valid;
  logic   [  NUM_BANKS-1:0]                  req_ready;
  logic   [  NUM_BANKS-1:0]                  req_error;
  logic   [  NUM_BANKS-1:0]                  flag_valid;
  logic   [  NUM_BANKS-1:0]                  flag_single;
  logic   [  NUM_BANKS-1:0]                  flag_double;
  logic   [  NUM_BANKS-1:0]                  data_valid;
  logic   [  NUM_BANKS-1:0]                  invalidate;
  logic   [  NUM_BANKS-1:0]                  bank_ready;
  logic   [  NUM_BANKS-1:0][     SYND_W-1:0] flag_syndrome;
  logic   [  NUM_BANKS-1:0][     SYND_W-1:0] flag_s3;
  logic   [  NUM_BANKS-1:0][CORR_BITS_W-1:0] flag_bits;
  line_t  [  NUM_BANKS-1:0]                  bank_data;
  maddr_t                                    fast_addr;
  maddr_t                                    req_addr;

  assign fast_ok[0]         = bank_0.fast_ok;
  assign req_ready[0]       = bank_0.req_ready;
  assign req_error[0]       = bank_0.req_error;
  assign flag_valid[0]      = bank_0.flag_valid;
  assign flag_single[0]     = bank_0.flag_single;
  assign flag_double[0]     = bank_0.flag_double;
  assign flag_syndrome[0]   = bank_0.flag_syndrome;
  assign flag_bits[0]       = bank_0.flag_bits;
  assign flag_s3[0]         = bank_0.flag_s3;
  assign data_valid[0]      = bank_0.data_valid;
  assign bank_data[0]       = bank_0.data;
  assign invalidate[0]      = bank_0.invalidate;
  assign bank_ready[0]      = bank_0.ready;

  assign fast_ok[1]         = bank_1.fast_ok;
  assign req_ready[1]       = bank_1.req_ready;
  assign req_error[1]       = bank_1.req_error;
  assign flag_valid[1]      = bank_1.flag_valid;
  assign flag_single[1]     = bank_1.flag_single;
  assign flag_double[1]     = bank_1.flag_double;
  assign flag_syndrome[1]   = bank_1.flag_syndrome;
  assign flag_bits[1]       = bank_1.flag_bits;
  assign flag_s3[1]         = bank_1.flag_s3;
  assign data_valid[1]      = bank_1.data_valid;
  assign bank_data[1]       = bank_1.data;
  assign invalidate[1]      = bank_1.invalidate;
  assign bank_ready[1]      = bank_1.ready;

  assign bank_0.fast_strobe = fast_strobe[0];
  assign bank_0.fast_addr   = fast_addr;
  assign bank_0.req_valid   = req_valid[0];
  assign bank_0.req_addr    = req_addr;

  assign bank_1.fast_strobe = fast_strobe[1];
  assign bank_1.fast_addr   = fast_addr;
  assign bank_1.req_valid   = req_valid[1];
  assign bank_1.req_addr    = req_addr;

  // ---------------------------------------------------------------------------
  // Address phase
  // ---------------------------------------------------------------------------
  haddr_t addr;
  lline_t addr_line;
  logic   addr_phase;
  logic   addr_read;

  assign addr          = haddr_t'(haddr[HADDR_W-1:0]);
  assign addr_line     = '{bank: addr.bank, sector: addr.sector, line: addr.line};

  // A transfer is never taken while this slave still holds its own data
  // phase, even if HREADY from the bus says otherwise.
  assign addr_phase    = hsel & hready & htrans[1] & hreadyout_q;
  assign addr_read     = addr_phase & !hwrite;

  // CAM lookup of the address phase
  assign lk_addr.bank  = addr.bank;
  assign lk_addr.lsect = addr.sector;
  assign fast_addr     = '{psect: lk_addr.psect, line: addr.line};

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0]             buffer_hit;
  logic [NUM_BANKS-1:0]             buffer_entry;
  logic [NUM_BANKS-1:0][WORD_W-1:0] buffer_word;
  logic [NUM_BANKS-1:0]             touch;
  logic [NUM_BANKS-1:0]             fill;
  logic                             addr_hit;
  logic [   WORD_W-1:0]             hit_word;
  logic                             read_done;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    // tags carry the bank, so only the addressed bank can hit
    cbr_line_buffer #(
        .WORD_W(WORD_W)
    ) u_line_buffer (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_line (addr_line),
        .lookup_word (addr.word),
        .lookup_hit  (buffer_hit[bank]),
        .lookup_entry(buffer_entry[bank]),
        .lookup_data (buffer_word[bank]),
        .touch       (touch[bank]),
        .touch_entry (buffer_entry[bank]),
        .fill        (fill[bank]),
        .fill_line   (line_q),
        .fill_data   (bank_data[bank]),
        .invalidate  (invalidate[bank])
    );

    assign touch[bank] = addr_read & buffer_hit[bank];

    // fast path only on a miss while the bank reports itself idle
    assign fast_strobe[bank] = addr_read
        & (addr.bank == BANK_W'(bank))
        & !buffer_hit[bank]
        & fast_ok[bank];

    assign req_valid[bank] = (state_q == ST_HELD) & (line_q.bank == BANK_W'(bank));

    assign fill[bank] = read_done
        & (line_q.bank == BANK_W'(bank))
        & !kill_q
        & !invalidate[bank]
        & !double_q;
  end

  assign addr_hit      = |buffer_hit;
  assign hit_word      = buffer_word[addr.bank];

  // ---------------------------------------------------------------------------
  // Held read
  // ---------------------------------------------------------------------------
  // The CAM is looked up again every cycle, so a swap while the read waits
  // redirects it to the new physical sector.
  assign lk_held.bank  = line_q.bank;
  assign lk_held.lsect = line_q.sector;
  assign req_addr      = '{psect: lk_held.psect, line: line_q.line};

  // ---------------------------------------------------------------------------
  // Response of the bank in the data phase
  // ---------------------------------------------------------------------------
  logic                           sel_req_ready;
  logic                           sel_req_error;
  logic                           sel_flag_valid;
  logic                           sel_data_valid;
  logic                           sel_invalidate;
  logic                           any_fast;
  line_t                          sel_data;
  logic  [ WORDS-1:0][WORD_W-1:0] sel_words;
  logic  [WORD_W-1:0]             read_word;

  assign sel_req_ready  = req_ready[line_q.bank];
  assign sel_req_error  = req_error[line_q.bank];
  assign sel_flag_valid = flag_valid[line_q.bank];
  assign sel_data_valid = data_valid[line_q.bank];
  assign sel_invalidate = invalidate[line_q.bank];
  assign sel_data       = bank_data[line_q.bank];
  assign sel_words      = sel_data;
  assign read_word      = sel_words[word_q];
  assign any_fast       = |fast_strobe;
  assign read_done      = (state_q == ST_READ) & sel_data_valid;

  // ---------------------------------------------------------------------------
  // Transfer state and AHB outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      hreadyout_q <= 1'b1;
      hresp_q     <= HRESP_OKAY;
      hrdata_q    <= '0;
      line_q      <= '0;
      word_q      <= '0;
      kill_q      <= 1'b0;
      single_q    <= 1'b0;
      double_q    <= 1'b0;
      syndrome_q  <= '0;
      bits_q      <= '0;
      s3_q        <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          hreadyout_q <= 1'b1;
          hresp_q     <= HRESP_OKAY;
          if (addr_phase) begin
            line_q   <= addr_line;
            word_q   <= addr.word;
            single_q <= 1'b0;
            double_q <= 1'b0;
            if (hwrite) begin
              state_q     <= ST_ERROR;
              hreadyout_q <= 1'b0;
              hresp_q     <= HRESP_ERROR;
            end else if (addr_hit) begin
              hrdata_q <= hit_word;
            end else if (any_fast) begin
              state_q     <= ST_READ;
              hreadyout_q <= 1'b0;
              kill_q      <= invalidate[addr.bank];
            end else begin
              state_q     <= ST_HELD;
              hreadyout_q <= 1'b0;
            end
          end
        end

        // second cycle of the two-cycle ERROR
        ST_ERROR: begin
          state_q     <= ST_IDLE;
          hreadyout_q <= 1'b1;
        end

        // a settle time-out of the bank starts the two-cycle ERROR
        ST_HELD: begin
          if (sel_req_ready) begin
            state_q <= ST_READ;
            kill_q  <= sel_invalidate;
          end else if (sel_req_error) begin
            state_q <= ST_ERROR;
            hresp_q <= HRESP_ERROR;
          end
        end

        // A pair whose second read meets a settle time-out ends here
        // without data.
        ST_READ: begin
          kill_q <= kill_q | sel_invalidate;
          if (sel_flag_valid) begin
            single_q   <= flag_single[line_q.bank];
            double_q   <= flag_double[line_q.bank];
            syndrome_q <= flag_syndrome[line_q.bank];
            bits_q     <= flag_bits[line_q.bank];
            s3_q       <= flag_s3[line_q.bank];
            if (flag_double[line_q.bank]) begin
              hresp_q <= HRESP_ERROR;
            end
          end
          if (sel_req_error) begin
            state_q <= ST_ERROR;
            hresp_q <= HRESP_ERROR;
          end else if (sel_data_valid) begin
            state_q     <= ST_IDLE;
            hreadyout_q <= 1'b1;
            hrdata_q    <= double_q ? '0 : read_word;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign hreadyout = hreadyout_q;
  assign hresp     = hresp_q;
  assign hrdata    = hrdata_q;

  // exclusive transfers are not supported
  assign hexokay   = 1'b0;

  // ---------------------------------------------------------------------------
  // Event log
  // ---------------------------------------------------------------------------
  logic [  NUM_BANKS-1:0] access_q;
  logic                   corr_event_q;
  logic                   uncorr_event_q;
  logic [    HADDR_W-1:0] corr_addr_q;
  logic [    HADDR_W-1:0] uncorr_addr_q;
  logic [     SYND_W-1:0] uncorr_syndrome_q;
  logic [CORR_BITS_W-1:0] corr_bits_q;
  logic [     SYND_W-1:0] uncorr_s3_q;
  logic                   settle_event_q;
  logic [    HADDR_W-1:0] settle_addr_q;
  logic                   settle_error;
  logic [    HADDR_W-1:0] word_addr;

  assign word_addr    = {line_q, word_q, 2'b00};
  assign settle_error = ((state_q == ST_HELD) | (state_q == ST_READ)) & sel_req_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q          <= '0;
      corr_event_q      <= 1'b0;
      uncorr_event_q    <= 1'b0;
      corr_addr_q       <= '0;
      uncorr_addr_q     <= '0;
      uncorr_syndrome_q <= '0;
      corr_bits_q       <= '0;
      uncorr_s3_q       <= '0;
      settle_event_q    <= 1'b0;
      settle_addr_q     <= '0;
    end else begin
      access_q       <= addr_phase ? NUM_BANKS'(1) << addr.bank : '0;
      corr_event_q   <= read_done & single_q;
      uncorr_event_q <= read_done & double_q;
      if (read_done && single_q) begin
        corr_addr_q <= word_addr;
        corr_bits_q <= bits_q;
      end
      if (read_done && double_q) begin
        uncorr_addr_q     <= word_addr;
        uncorr_syndrome_q <= syndrome_q;
        uncorr_s3_q       <= s3_q;
      end
      settle_event_q <= settle_error;
      if (settle_error) begin
        settle_addr_q <= word_addr;
      end
    end
  end

  assign log.access          = access_q;
  assign log.corr_event      = corr_event_q;
  assign log.corr_addr       = corr_addr_q;
  assign log.uncorr_event    = uncorr_event_q;
  assign log.uncorr_addr     = uncorr_addr_q;
  assign log.uncorr_syndrome = uncorr_syndrome_q;
  assign log.settle_event    = settle_event_q;
  assign log.settle_addr     = settle_addr_q;
  assign log.corr_bits       = corr_bits_q;
  assign log.uncorr_s3       = uncorr_s3_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  // Sizes, protection, write data and exclusive requests do not change a read,
  // and bank readiness is already part of fast_ok and req_ready.
  logic unused_inputs;

  assign unused_inputs = ^{
      haddr[31:HADDR_W],
      addr.byte_offset,
      htrans[0],
      hsize,
      hburst,
      hprot,
      hwdata,
      hmastlock,
      hnonsec,
      hexcl,
      hmaster,
      bank_ready,
      lk_addr.hit,
      lk_held.hit
  };

endmodule
