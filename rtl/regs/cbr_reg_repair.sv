// =============================================================================
// cbr_reg_repair.sv : repair command, candidates and automatic repair
// =============================================================================

module cbr_reg_repair
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // request, with each master's own address and data
    input logic                           apb_write_access,
    input logic                           bridge_write_access,
    input logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input logic [MASTERS-1:0]             master_write,
    input logic [MASTERS-1:0][      31:0] master_wdata,
    input logic [MASTERS-1:0][       3:0] master_strb,

    // register access, write committed in the request cycle
    input  logic              acc_valid,
    input  logic              acc_write,
    input  logic [ADDR_W-1:2] acc_addr,
    input  logic [      31:0] acc_wdata,
    input  logic [       3:0] acc_strb,
    output logic [      31:0] acc_rdata,

    // response of each master's own access
    output logic [MASTERS-1:0] master_hit,
    output logic [MASTERS-1:0] master_error,

    // bank state
    input logic      [NUM_BANKS-1:0] bank_ready,
    input logic      [NUM_BANKS-1:0] rec_busy,
    input logic      [NUM_BANKS-1:0] rec_flag_error,
    input ecc_mode_e [NUM_BANKS-1:0] bank_mode,

    // user commands and the candidates they make
    input logic   [NUM_BANKS-1:0]              pe_active,
    input logic   [NUM_BANKS-1:0][LSECT_W-1:0] pe_lsect,
    input logic   [NUM_BANKS-1:0]              pe_cand_event,
    input pe_op_e [NUM_BANKS-1:0]              pe_cand_op,
    input logic   [NUM_BANKS-1:0][ LINE_W-1:0] pe_cand_line,
    input line_t  [NUM_BANKS-1:0]              pe_cand_data,
    input line_t  [NUM_BANKS-1:0]              pe_cand_data_hi,

    // candidates from margin scans
    input logic [NUM_BANKS-1:0] scan_cand_event,
    input logic                 scan_cand_weak,
    input logic [  LSECT_W-1:0] scan_cand_lsect,

    // repair engine
    cbr_repair_if.issuer repair,

    // refresh queues
    input logic                 auto_refresh,
          cbr_disturb_if.issuer refresh_0,
          cbr_disturb_if.issuer refresh_1,

    // candidates, sector under relocation, and state and interrupt events
    output logic [NUM_BANKS-1:0]              cand_valid,
    output logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    output logic [NUM_BANKS-1:0]              hold,
    output logic [  LSECT_W-1:0]              hold_lsect,
    output logic                              repair_busy,
    output logic                              repair_done_event,
    output logic                              repair_failed_event,

    // refresh state and events
    output logic              refresh_busy,
    output logic              refresh_clear,
    output logic              refresh_end,
    output logic              refresh_done_event,
    output logic              refresh_failed_event,
    output logic [BANK_W-1:0] refresh_bank,
    output logic              refresh_auto
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;
  localparam int unsigned DATA_WORDS = DATA_W / 32;
  localparam int unsigned DATA_INDEX_W = $clog2(DATA_WORDS);

  localparam logic [4:0] PE_WINDOW = 5'b00010;  // 0x100 to 0x17f, 0x40 a bank
  localparam logic [3:0] PE_CAND_INDEX = 4'd7;

  localparam logic [5:0] REPAIR_WINDOW = 6'b100000;  // 0x800 to 0x83f
  localparam logic [3:0] REPAIR_CTRL_INDEX = 4'd0;
  localparam logic [3:0] REPAIR_CFG_INDEX = 4'd1;
  localparam logic [3:0] REPAIR_DATA_INDEX = 4'd2;
  localparam logic [3:0] REPAIR_STATUS_INDEX = 4'd6;
  localparam logic [3:0] REPAIR_CMD_INDEX = 4'd7;
  localparam logic [3:0] REPAIR_DATA_HI_INDEX = 4'd8;
  localparam logic [3:0] REPAIR_WINDOW_END = 4'd12;

  // field positions
  localparam int unsigned CAND_LINE_LSB = 16;
  localparam int unsigned CAND_KIND_LSB = 28;
  localparam int unsigned CAND_VALID_BIT = 31;
  localparam int unsigned CTRL_MODE_LSB = 12;
  localparam int unsigned CTRL_SECT_LSB = 16;
  localparam int unsigned CTRL_BANK_BIT = 28;
  localparam int unsigned CTRL_START_BIT = 31;
  localparam int unsigned CMD_QUEUED_BIT = 30;
  localparam int unsigned CMD_AUTO_BIT = 31;
  localparam int unsigned STATUS_CODE_LSB = 4;
  localparam int unsigned STATUS_RETIRED_LSB = 8;
  localparam int unsigned STATUS_SPARE_LSB = 12;
  localparam int unsigned STATUS_FAIL_LINE_LSB = 16;

  typedef enum logic [1:0] {
    CAND_ERASE              = 2'd0,
    CAND_PROGRAM            = 2'd1,
    CAND_SCAN_UNCORRECTABLE = 2'd2,
    CAND_SCAN_WEAK          = 2'd3
  } cand_kind_e;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // a patch in BCH mode names the even line of its pair
  function automatic logic odd_patch(input logic [1:0] mode, input logic line_odd,
                                     input ecc_mode_e bank_mode_in);
    return mode == 2'(REPAIR_PATCH) && line_odd && bank_mode_in == MODE_BCH;
  endfunction

  function automatic repair_mode_e cand_mode(input cand_kind_e kind);
    case (kind)
      CAND_ERASE:   return REPAIR_NO_COPY;
      CAND_PROGRAM: return REPAIR_PATCH;
      default:      return REPAIR_COPY;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              acc_store;
  logic              cand_window_hit;
  logic [BANK_W-1:0] cand_bank;
  logic              repair_window_hit;
  logic [       3:0] repair_index;
  logic              acc_hit;
  logic              acc_error;

  assign acc_store         = acc_valid && acc_write && !acc_error;
  assign cand_window_hit   = acc_addr[11:7] == PE_WINDOW && acc_addr[5:2] == PE_CAND_INDEX;
  assign cand_bank         = acc_addr[6];
  assign repair_window_hit = acc_addr[11:6] == REPAIR_WINDOW;
  assign repair_index      = acc_addr[5:2];

  // The start bit is decoded on each master's own request, so the APB select
  // meets only the last gate of start_request.
  logic [MASTERS-1:0] master_start;

  for (genvar master = 0; master < MASTERS; master++) begin : g_start
    logic [ADDR_W-1:2] addr;

    assign addr = master_addr[master];
    assign master_start[master] = master_write[master] && addr[11:6] == REPAIR_WINDOW &&
                                  addr[5:2] == REPAIR_CTRL_INDEX && master_strb[master][3] &&
                                  master_wdata[master][CTRL_START_BIT];
  end

  // ---------------------------------------------------------------------------
  // Command registers
  // ---------------------------------------------------------------------------
  logic [      LINE_W-1:0]       ctrl_line;
  logic [             1:0]       ctrl_mode;
  logic [     PSECT_W-1:0]       ctrl_sect;
  logic [      BANK_W-1:0]       ctrl_bank;
  logic                          auto_repair;
  logic [  DATA_WORDS-1:0][31:0] patch_data;
  logic [  DATA_WORDS-1:0][31:0] patch_data_hi;

  logic [            31:0]       ctrl_word;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            31:0]       ctrl_merged;  // only the field bits are kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      LINE_W-1:0]       next_line;
  logic [             1:0]       next_mode;
  logic [     PSECT_W-1:0]       next_sect;
  logic [      BANK_W-1:0]       next_bank;
  logic [DATA_INDEX_W-1:0]       data_index;
  logic [DATA_INDEX_W-1:0]       data_hi_index;

  always_comb begin
    ctrl_word                         = '0;
    ctrl_word[LINE_W-1:0]             = ctrl_line;
    ctrl_word[CTRL_MODE_LSB+:2]       = ctrl_mode;
    ctrl_word[CTRL_SECT_LSB+:PSECT_W] = ctrl_sect;
    ctrl_word[CTRL_BANK_BIT]          = ctrl_bank;
  end

  assign ctrl_merged = merge(ctrl_word, acc_wdata, acc_strb);
  assign next_line = ctrl_merged[LINE_W-1:0];
  assign next_mode = ctrl_merged[CTRL_MODE_LSB+:2];
  assign next_sect = ctrl_merged[CTRL_SECT_LSB+:PSECT_W];
  assign next_bank = ctrl_merged[CTRL_BANK_BIT];
  assign data_index = DATA_INDEX_W'(repair_index - REPAIR_DATA_INDEX);
  assign data_hi_index = DATA_INDEX_W'(repair_index - REPAIR_DATA_HI_INDEX);

  // No refusal applies to REPAIR_CFG and REPAIR_DATA, so their stores are
  // decoded on their own, away from the start checks.
  logic cfg_write;
  logic data_write;
  logic data_hi_write;

  assign cfg_write = acc_valid && acc_write && repair_window_hit &&
                     repair_index == REPAIR_CFG_INDEX;
  assign data_write = acc_valid && acc_write && repair_window_hit &&
                      repair_index >= REPAIR_DATA_INDEX &&
                      repair_index < REPAIR_DATA_INDEX + 4'(DATA_WORDS);
  assign data_hi_write = acc_valid && acc_write && repair_window_hit &&
                         repair_index >= REPAIR_DATA_HI_INDEX &&
                         repair_index < REPAIR_DATA_HI_INDEX + 4'(DATA_WORDS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_line <= '0;
      ctrl_mode <= '0;
      ctrl_sect <= '0;
      ctrl_bank <= '0;
    end else if (acc_store && repair_window_hit && repair_index == REPAIR_CTRL_INDEX) begin
      ctrl_line <= next_line;
      ctrl_mode <= next_mode;
      ctrl_sect <= next_sect;
      ctrl_bank <= next_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      auto_repair   <= 1'b0;
      patch_data    <= '0;
      patch_data_hi <= '0;
    end else begin
      if (cfg_write && acc_strb[0]) begin
        auto_repair <= acc_wdata[0];
      end
      // each word merges with its own old value, not the read multiplexer
      for (int word = 0; word < DATA_WORDS; word++) begin
        if (data_write && data_index == DATA_INDEX_W'(word)) begin
          patch_data[word] <= merge(patch_data[word], acc_wdata, acc_strb);
        end
        if (data_hi_write && data_hi_index == DATA_INDEX_W'(word)) begin
          patch_data_hi[word] <= merge(patch_data_hi[word], acc_wdata, acc_strb);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command slot
  // ---------------------------------------------------------------------------
  logic                         slot_valid;
  logic                         slot_named;
  logic                         slot_offered;
  logic                         slot_outstanding;
  logic                         slot_auto;
  logic                         slot_queued;
  logic         [   BANK_W-1:0] slot_bank;
  logic         [  PSECT_W-1:0] slot_sect;
  logic         [  LSECT_W-1:0] slot_lsect;
  repair_mode_e                 slot_mode;
  logic         [   LINE_W-1:0] slot_line;
  logic         [   BANK_W-1:0] slot_bank_q;
  logic         [  PSECT_W-1:0] slot_sect_q;
  repair_mode_e                 slot_mode_q;
  logic         [   LINE_W-1:0] slot_line_q;

  // A user command is copied to the slot in the cycle after its start, from
  // fields that any start request of an idle slot loads, refused or not.
  // Until then the slot reads through to those fields, so the delay cannot
  // be seen.
  logic                         start_q;
  logic                         issue_q;
  logic                         refresh_issue_q;
  logic         [   BANK_W-1:0] user_bank;
  logic         [  LSECT_W-1:0] user_lsect;
  repair_mode_e                 user_mode;
  logic         [   LINE_W-1:0] user_line;
  line_t                        slot_data;
  line_t                        slot_data_hi;
  logic                         data_load_q;

  logic                         start_request;
  logic                         start_refuse;
  logic                         start_odd;
  logic                         start;
  logic                         slot_taken;
  logic                         user_active;
  logic                         slot_ended;
  logic                         slot_refresh;

  logic         [NUM_BANKS-1:0] bank_open;
  logic         [NUM_BANKS-1:0] auto_want;
  logic                         auto_issue;
  logic         [   BANK_W-1:0] auto_bank;
  logic         [   BANK_W-1:0] auto_last;

  assign repair_busy = slot_valid || slot_outstanding || repair.busy;
  assign bank_open = bank_ready & ~rec_busy & ~rec_flag_error;

  assign start_request = apb_write_access ? master_start[APB_MASTER] :
                                       bridge_write_access && master_start[BRIDGE_MASTER];
  assign start_odd = odd_patch(next_mode, next_line[0], bank_mode[next_bank]);
  assign start_refuse = start_request &&
                        (repair_busy || !bank_open[next_bank] || next_sect[PSECT_W-1] || start_odd);
  assign start = start_request && !acc_error;
  assign slot_taken = repair.cmd_valid && repair.cmd_ready;
  assign slot_ended = slot_outstanding && repair.done;

  // Any start request holds the candidates back for a cycle, so the issue
  // does not wait for the refusal decode of the same access.
  logic auto_ready;

  assign auto_want = {NUM_BANKS{auto_repair}} & cand_valid & bank_open;
  assign auto_ready = |auto_want && !repair_busy;
  assign auto_issue = auto_ready && !start_request;
  assign auto_bank = (auto_want[1] && (!auto_want[0] || auto_last == BANK_W'(0))) ? BANK_W'(1) :
      BANK_W'(0);

  // ---------------------------------------------------------------------------
  // Refresh queue heads
  // ---------------------------------------------------------------------------
  // A head is taken only while no candidate can be issued. The bank is picked
  // from flops and the queue inputs, so a start request meets only the last
  // gate of the take.
  logic [NUM_BANKS-1:0]              queue_head;
  logic [NUM_BANKS-1:0]              queue_ok;
  logic [NUM_BANKS-1:0][PSECT_W-1:0] queue_psect;
  logic [NUM_BANKS-1:0]              queue_want;
  logic                              refresh_ready;
  logic                              refresh_issue;
  logic [   BANK_W-1:0]              refresh_pick;
  logic [   BANK_W-1:0]              refresh_last;

  assign queue_head[0] = refresh_0.queue_valid[0];
  assign queue_head[1] = refresh_1.queue_valid[0];
  assign queue_ok[0] = refresh_0.head_ok;
  assign queue_ok[1] = refresh_1.head_ok;
  assign queue_psect[0] = refresh_0.queue_psect[0];
  assign queue_psect[1] = refresh_1.queue_psect[0];

  assign queue_want = {NUM_BANKS{auto_refresh}} & queue_head & queue_ok & bank_open;
  assign refresh_ready = |queue_want && !repair_busy && !(|auto_want);
  assign refresh_issue = refresh_ready && !start_request;
  assign refresh_pick = (queue_want[1] && (!queue_want[0] || refresh_last == BANK_W'(0))) ?
      BANK_W'(1) : BANK_W'(0);

  assign refresh_0.take = refresh_issue && refresh_pick == BANK_W'(0);
  assign refresh_1.take = refresh_issue && refresh_pick == BANK_W'(1);

  // ---------------------------------------------------------------------------
  // Slot loads
  // ---------------------------------------------------------------------------
  // candidate fields, indexed by bank
  cand_kind_e [NUM_BANKS-1:0]             cand_kind;
  logic       [NUM_BANKS-1:0][LINE_W-1:0] cand_line;
  line_t      [NUM_BANKS-1:0]             cand_data;
  line_t      [NUM_BANKS-1:0]             cand_data_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid       <= 1'b0;
      slot_named       <= 1'b0;
      slot_offered     <= 1'b0;
      slot_outstanding <= 1'b0;
      slot_auto        <= 1'b0;
      slot_queued      <= 1'b0;
      slot_bank_q      <= '0;
      slot_sect_q      <= '0;
      slot_mode_q      <= REPAIR_COPY;
      slot_line_q      <= '0;
      slot_data        <= '0;
      slot_data_hi     <= '0;
      data_load_q      <= 1'b0;
      auto_last        <= '0;
      refresh_last     <= BANK_W'(1);
      start_q          <= 1'b0;
      issue_q          <= 1'b0;
      refresh_issue_q  <= 1'b0;
      user_bank        <= '0;
      user_lsect       <= '0;
      user_mode        <= REPAIR_COPY;
      user_line        <= '0;
    end else begin
      start_q         <= start;
      issue_q         <= start || auto_issue || refresh_issue;
      refresh_issue_q <= refresh_issue;
      if (start_request && !repair_busy) begin
        user_bank  <= next_bank;
        user_lsect <= next_sect[LSECT_W-1:0];
        user_mode  <= repair_mode_e'(next_mode);
        user_line  <= next_line;
      end

      if (start) begin
        slot_valid  <= 1'b1;
        slot_named  <= 1'b1;
        slot_auto   <= 1'b0;
        slot_queued <= 1'b0;
      end else if (auto_issue) begin
        slot_valid  <= 1'b1;
        slot_named  <= 1'b1;
        slot_auto   <= 1'b1;
        slot_queued <= 1'b0;
        auto_last   <= auto_bank;
      end else if (refresh_issue) begin
        slot_valid   <= 1'b1;
        slot_named   <= 1'b0;
        slot_auto    <= 1'b1;
        slot_queued  <= 1'b1;
        refresh_last <= refresh_pick;
      end

      if (start_q) begin
        slot_bank_q <= user_bank;
        slot_sect_q <= PSECT_W'(user_lsect);
        slot_mode_q <= user_mode;
        slot_line_q <= user_line;
      end else if (auto_issue) begin
        slot_bank_q <= auto_bank;
        slot_sect_q <= PSECT_W'(cand_lsect[auto_bank]);
        slot_mode_q <= cand_mode(cand_kind[auto_bank]);
        slot_line_q <= cand_line[auto_bank];
      end else if (refresh_issue) begin
        slot_bank_q <= refresh_pick;
        slot_sect_q <= queue_psect[refresh_pick];
        slot_mode_q <= REPAIR_REFRESH;
        slot_line_q <= '0;
      end

      // The data follows any start request of an idle slot, refused or not,
      // one cycle late, and cmd_data and cmd_data_hi read through to
      // REPAIR_DATA and REPAIR_DATA_HI until then. Neither can change at the
      // edge of the start, so the port sees the same words. The candidate data loads whenever an issue is ready,
      // also in a cycle whose start request holds the issue back, because the
      // read-through of the start covers that cycle. Neither the start decode
      // nor the refusal reaches the enables of the 256 data flops.
      data_load_q <= start_request && !repair_busy;
      if (auto_ready) begin
        slot_data    <= cand_data[auto_bank];
        slot_data_hi <= cand_data_hi[auto_bank];
      end else if (data_load_q) begin
        slot_data    <= patch_data;
        slot_data_hi <= patch_data_hi;
      end

      if (repair.cmd_valid) begin
        slot_offered <= 1'b1;
      end

      if (slot_taken) begin
        slot_valid       <= 1'b0;
        slot_named       <= 1'b0;
        slot_offered     <= 1'b0;
        slot_outstanding <= 1'b1;
      end

      if (slot_ended) begin
        slot_outstanding <= 1'b0;
      end
    end
  end

  assign slot_bank  = start_q ? user_bank : slot_bank_q;
  assign slot_sect  = start_q ? PSECT_W'(user_lsect) : slot_sect_q;
  assign slot_lsect = slot_sect[LSECT_W-1:0];
  assign slot_mode  = start_q ? user_mode : slot_mode_q;
  assign slot_line  = start_q ? user_line : slot_line_q;

  // The sector is held from the issue, so a user command cannot slip into the
  // engine in the cycle the repair is taken. A queue head names a physical
  // sector, so its logical sector is held by the engine once it has taken it.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hold
    assign hold[bank] = repair.hold[bank] || (slot_named && slot_bank == BANK_W'(bank));
  end
  assign hold_lsect = slot_named ? slot_lsect : repair.hold_lsect;

  // A user command of the sector taken in the cycle of the issue runs to its
  // end before the engine sees the repair, so the copy reads its data. For a
  // queued spare the logical sector is not known here, so any user command
  // of the bank is waited for. Nothing holds the sector of a queued refresh
  // before the engine takes it, so a command offered once stays offered.
  assign user_active = pe_active[slot_bank] &&
                       ((slot_queued && slot_sect[PSECT_W-1]) || pe_lsect[slot_bank] == slot_lsect);

  assign repair.cmd_valid = slot_valid && (slot_offered || !user_active);
  assign repair.cmd_bank = slot_bank;
  assign repair.cmd_lsect = slot_lsect;
  assign repair.cmd_mode = slot_mode;
  assign repair.cmd_line = slot_line;
  assign repair.cmd_data = data_load_q ? line_t'(patch_data) : slot_data;
  assign repair.cmd_data_hi = data_load_q ? line_t'(patch_data_hi) : slot_data_hi;
  assign repair.cmd_queued = slot_queued;
  assign repair.cmd_psect = slot_sect;

  // result
  logic                         result_done;
  repair_status_e               result_status;
  logic           [SPARE_W-1:0] result_spare;
  logic           [  SPARE_W:0] result_retired;
  logic           [ LINE_W-1:0] result_fail_line;
  logic                         result_done_q;
  repair_status_e               result_status_q;
  logic           [SPARE_W-1:0] result_spare_q;
  logic           [  SPARE_W:0] result_retired_q;
  logic           [ LINE_W-1:0] result_fail_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_done_q      <= 1'b0;
      result_status_q    <= REPAIR_OK;
      result_spare_q     <= '0;
      result_retired_q   <= '0;
      result_fail_line_q <= '0;
    end else if (issue_q) begin
      result_done_q      <= 1'b0;
      result_status_q    <= REPAIR_OK;
      result_spare_q     <= '0;
      result_retired_q   <= '0;
      result_fail_line_q <= '0;
    end else if (slot_ended) begin
      result_done_q      <= 1'b1;
      result_status_q    <= repair.status;
      result_spare_q     <= repair.spare;
      result_retired_q   <= repair.retired;
      result_fail_line_q <= repair.fail_line;
    end
  end

  // The results are cleared in the cycle after an issue, off the path of the
  // start checks, and read as cleared in that cycle.
  assign result_done = issue_q ? 1'b0 : result_done_q;
  assign result_status = issue_q ? REPAIR_OK : result_status_q;
  assign result_spare = issue_q ? '0 : result_spare_q;
  assign result_retired = issue_q ? '0 : result_retired_q;
  assign result_fail_line = issue_q ? '0 : result_fail_line_q;

  // ---------------------------------------------------------------------------
  // End events
  // ---------------------------------------------------------------------------
  assign slot_refresh = slot_mode == REPAIR_REFRESH;

  assign repair_done_event = slot_ended && !slot_refresh && repair.status == REPAIR_OK;
  assign repair_failed_event = slot_ended && !slot_refresh && repair.status != REPAIR_OK;

  assign refresh_busy = (slot_valid || slot_outstanding) && slot_refresh;
  assign refresh_clear = (start_q && user_mode == REPAIR_REFRESH) || refresh_issue_q;
  assign refresh_end = slot_ended && slot_refresh;
  assign refresh_done_event = refresh_end && repair.status == REPAIR_OK;
  assign refresh_failed_event = refresh_end && repair.status != REPAIR_OK &&
                                repair.status != REPAIR_DROPPED;
  assign refresh_bank = slot_bank;
  assign refresh_auto = slot_queued;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] cand_issued;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_cand
    logic scan_new;
    logic refresh_new;
    logic clear_write;
    logic cand_taken;

    assign scan_new = scan_cand_event[bank] && (!scan_cand_weak || auto_repair);

    // a refresh never replaces a valid candidate
    assign refresh_new = refresh_end && repair.status == REPAIR_UNCORRECTABLE &&
                         slot_bank == BANK_W'(bank) && !cand_valid[bank];

    assign clear_write = acc_store && cand_window_hit && cand_bank == BANK_W'(bank) &&
                         acc_strb[3] && acc_wdata[CAND_VALID_BIT];

    // A candidate replaced while its command waits for the engine stays valid.
    assign cand_taken = slot_taken && slot_auto && !slot_queued && slot_bank == BANK_W'(bank) &&
                        cand_issued[bank];

    // a new candidate in the cycle of a clear wins
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cand_valid[bank] <= 1'b0;
        cand_issued[bank] <= 1'b0;
        cand_kind[bank] <= CAND_ERASE;
        cand_lsect[bank] <= '0;
        cand_line[bank] <= '0;
        cand_data[bank] <= '0;
        cand_data_hi[bank] <= '0;
      end else begin
        if (pe_cand_event[bank]) begin
          cand_valid[bank]  <= 1'b1;
          cand_issued[bank] <= 1'b0;
          cand_lsect[bank]  <= pe_lsect[bank];
          if (pe_cand_op[bank] == PE_PROG) begin
            cand_kind[bank] <= CAND_PROGRAM;
            cand_line[bank] <= pe_cand_line[bank];
            cand_data[bank] <= pe_cand_data[bank];
            cand_data_hi[bank] <= pe_cand_data_hi[bank];
          end else begin
            cand_kind[bank] <= CAND_ERASE;
            cand_line[bank] <= '0;
          end
        end else if (scan_new) begin
          cand_valid[bank]  <= 1'b1;
          cand_issued[bank] <= 1'b0;
          cand_kind[bank]   <= scan_cand_weak ? CAND_SCAN_WEAK : CAND_SCAN_UNCORRECTABLE;
          cand_lsect[bank]  <= scan_cand_lsect;
          cand_line[bank]   <= '0;
        end else if (refresh_new) begin
          cand_valid[bank]  <= 1'b1;
          cand_issued[bank] <= 1'b0;
          cand_kind[bank]   <= CAND_SCAN_UNCORRECTABLE;
          cand_lsect[bank]  <= repair.result_lsect;
          cand_line[bank]   <= '0;
        end else if (clear_write || cand_taken) begin
          cand_valid[bank]  <= 1'b0;
          cand_issued[bank] <= 1'b0;
        end else if (auto_issue && auto_bank == BANK_W'(bank)) begin
          cand_issued[bank] <= 1'b1;
        end
      end
    end
  end : g_cand

  // ---------------------------------------------------------------------------
  // Read data and errors
  // ---------------------------------------------------------------------------
  logic read_only;

  always_comb begin
    acc_hit   = 1'b0;
    acc_rdata = '0;
    read_only = 1'b0;

    if (cand_window_hit) begin
      acc_hit                          = 1'b1;
      acc_rdata[LSECT_W-1:0]           = cand_lsect[cand_bank];
      acc_rdata[CAND_LINE_LSB+:LINE_W] = cand_line[cand_bank];
      acc_rdata[CAND_KIND_LSB+:2]      = cand_kind[cand_bank];
      acc_rdata[CAND_VALID_BIT]        = cand_valid[cand_bank];
    end

    if (repair_window_hit) begin
      acc_hit = 1'b1;
      case (repair_index)
        REPAIR_CTRL_INDEX: acc_rdata = ctrl_word;
        REPAIR_CFG_INDEX:  acc_rdata[0] = auto_repair;
        REPAIR_DATA_INDEX, REPAIR_DATA_INDEX + 4'd1, REPAIR_DATA_INDEX + 4'd2,
            REPAIR_DATA_INDEX + 4'd3: begin
          acc_rdata = patch_data[data_index];
        end
        REPAIR_DATA_HI_INDEX, REPAIR_DATA_HI_INDEX + 4'd1, REPAIR_DATA_HI_INDEX + 4'd2,
            REPAIR_DATA_HI_INDEX + 4'd3: begin
          acc_rdata = patch_data_hi[data_hi_index];
        end
        REPAIR_STATUS_INDEX: begin
          acc_rdata[0]                             = repair_busy;
          acc_rdata[1]                             = result_done;
          acc_rdata[STATUS_CODE_LSB+:3]            = result_status;
          acc_rdata[STATUS_RETIRED_LSB+:SPARE_W+1] = result_retired;
          acc_rdata[STATUS_SPARE_LSB+:SPARE_W]     = result_spare;
          acc_rdata[STATUS_FAIL_LINE_LSB+:LINE_W]  = result_fail_line;
          read_only                                = 1'b1;
        end
        REPAIR_CMD_INDEX: begin
          acc_rdata[LINE_W-1:0]             = slot_line;
          acc_rdata[CTRL_MODE_LSB+:2]       = slot_mode;
          acc_rdata[CTRL_SECT_LSB+:PSECT_W] = slot_sect;
          acc_rdata[CTRL_BANK_BIT]          = slot_bank;
          acc_rdata[CMD_QUEUED_BIT]         = slot_queued;
          acc_rdata[CMD_AUTO_BIT]           = slot_auto;
          read_only                         = 1'b1;
        end
        default:           acc_hit = 1'b0;
      endcase
    end
  end

  // errors are decided before any store, so a refused access changes nothing
  assign acc_error = acc_valid && acc_hit && ((acc_write && read_only) || start_refuse);

  // Each master's hit and error are decoded again from its own address and
  // data, so the APB select meets only the response flops of the port.
  for (genvar master = 0; master < MASTERS; master++) begin : g_response
    logic [ ADDR_W-1:2] addr;
    logic [        3:0] index;
    logic               cand_hit;
    logic               window_hit;
    logic               read_only_index;
    logic               refuse;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       31:0] merged;  // only the command fields are checked
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ BANK_W-1:0] bank;
    logic [PSECT_W-1:0] sect;
    logic [        1:0] mode;
    logic               line_odd;
    logic               odd;

    assign addr = master_addr[master];
    assign index = addr[5:2];
    assign cand_hit = addr[11:7] == PE_WINDOW && index == PE_CAND_INDEX;
    assign window_hit = addr[11:6] == REPAIR_WINDOW;
    assign read_only_index = window_hit && (index == REPAIR_STATUS_INDEX || index == REPAIR_CMD_INDEX);

    assign merged = merge(ctrl_word, master_wdata[master], master_strb[master]);
    assign bank = merged[CTRL_BANK_BIT];
    assign sect = merged[CTRL_SECT_LSB+:PSECT_W];
    assign mode = merged[CTRL_MODE_LSB+:2];
    assign line_odd = merged[0];
    assign odd = odd_patch(mode, line_odd, bank_mode[bank]);
    assign refuse = master_start[master] &&
                    (repair_busy || !bank_open[bank] || sect[PSECT_W-1] || odd);

    assign master_hit[master] = cand_hit || (window_hit && (index < REPAIR_WINDOW_END));
    assign master_error[master] = master_hit[master] &&
                                  ((master_write[master] && read_only_index) || refuse);
  end

endmodule
