// =============================================================================
// cbr_refresh_plan_cov.sv : test plan cover points of the refresh
// =============================================================================

module cbr_refresh_plan_cov
  import cbr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] bank,

    input logic               rd_strobe,
    input logic [PSECT_W-1:0] strobe_psect,
    input logic               erase_ok,
    input logic [PSECT_W-1:0] erase_psect,

    input logic                     read_valid,
    input logic [REFRESH_QUEUE-1:0] queue_valid,
    input logic [      PSECT_W-1:0] head_psect,
    input logic                     take,
    input logic                     release_valid,
    input logic [      PSECT_W-1:0] release_psect,
    input logic                     clear_valid,
    input logic [      PSECT_W-1:0] clear_psect,

    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input logic           [ BANK_W-1:0] cmd_bank,
    input repair_mode_e                 cmd_mode,
    input logic                         cmd_queued,
    input logic                         done,
    input repair_status_e               status,
    input logic           [SPARE_W-1:0] spare,
    input logic           [PSECT_W-1:0] result_source
);

  // ---------------------------------------------------------------------------
  // Head history
  // ---------------------------------------------------------------------------
  // A removal reaches the registered queue view a cycle or two after its
  // event, so the events of the two cycles before the head left are kept.
  logic               head_valid_q;
  logic [PSECT_W-1:0] head_psect_q;
  logic [        1:0] head_event_q;
  logic               head_event;
  logic               head_dropped;

  assign head_event = queue_valid[0]
      && (take
          || (release_valid && release_psect == head_psect)
          || (clear_valid && clear_psect == head_psect)
          || (erase_ok && erase_psect == head_psect));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_psect_q <= '0;
      head_event_q <= '0;
    end else begin
      head_valid_q <= queue_valid[0];
      head_psect_q <= head_psect;
      head_event_q <= {head_event_q[0], head_event};
    end
  end

  assign head_dropped = head_valid_q && head_event_q == '0
      && (!queue_valid[0] || head_psect != head_psect_q);

  // ---------------------------------------------------------------------------
  // Command of this bank
  // ---------------------------------------------------------------------------
  logic cmd_take;
  logic refresh_q;
  logic refresh_done;
  logic from_spare;

  assign cmd_take = cmd_valid && cmd_ready && cmd_bank == bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_q <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      refresh_q <= cmd_bank == bank && cmd_mode == REPAIR_REFRESH;
    end
  end

  assign refresh_done = done && refresh_q;
  assign from_spare   = result_source >= PSECT_W'(PSECT_SPARE_BASE);

  // ---------------------------------------------------------------------------
  // Counters and queue
  // ---------------------------------------------------------------------------
  c_count_read_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && rd_strobe);
  c_strobe_engine_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_valid && rd_strobe);
  c_strobe_engine_clear_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      clear_valid && rd_strobe && clear_psect == strobe_psect);
  c_strobe_erase_clear :
  cover property (@(posedge clk) disable iff (!rst_n) erase_ok && rd_strobe);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) &queue_valid);
  c_queue_take :
  cover property (@(posedge clk) disable iff (!rst_n) take);
  c_head_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) head_dropped);
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid);
  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_valid);

  // ---------------------------------------------------------------------------
  // Refresh commands and endings
  // ---------------------------------------------------------------------------
  c_refresh_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_mode == REPAIR_REFRESH && cmd_queued);
  c_refresh_manual :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_mode == REPAIR_REFRESH && !cmd_queued);

  c_refresh_ok :
  cover property (@(posedge clk) disable iff (!rst_n) refresh_done && status == REPAIR_OK);
  c_refresh_no_spare :
  cover property (@(posedge clk) disable iff (!rst_n) refresh_done && status == REPAIR_NO_SPARE);
  c_refresh_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_done && status == REPAIR_UNCORRECTABLE);
  c_refresh_kept_on_spare :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_done && status == REPAIR_KEPT_ON_SPARE);
  c_refresh_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) refresh_done && status == REPAIR_DROPPED);
  c_refresh_record_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_done && status == REPAIR_RECORD_ERROR);

  // The spare states are not on the interface. A refresh that ends OK from a
  // spare frees that spare in state 3 and writes another one in state 1.
  c_sequence_main :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_done && status == REPAIR_OK && !from_spare);
  c_sequence_home :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_done && status == REPAIR_OK && from_spare
      && spare == result_source[SPARE_W-1:0]);
  c_sequence_mapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      refresh_done && status == REPAIR_OK && from_spare
      && spare != result_source[SPARE_W-1:0]);

endmodule

// The bank is a port, not a parameter, so both instances share one module
// name in the coverage data.
bind cbr_top cbr_refresh_plan_cov u_refresh_plan_cov_0 (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank         (1'b0),
    .rd_strobe    (macro_0.rd_strobe),
    .strobe_psect (macro_0.addr.psect),
    .erase_ok     (erase_ok[0]),
    .erase_psect  (erase_psect[0]),
    .read_valid   (disturb_0.read_valid),
    .queue_valid  (disturb_0.queue_valid),
    .head_psect   (disturb_0.queue_psect[0]),
    .take         (disturb_0.take),
    .release_valid(disturb_0.release_valid),
    .release_psect(disturb_0.release_psect),
    .clear_valid  (disturb_0.clear_valid),
    .clear_psect  (disturb_0.clear_psect),
    .cmd_valid    (repair.cmd_valid),
    .cmd_ready    (repair.cmd_ready),
    .cmd_bank     (repair.cmd_bank),
    .cmd_mode     (repair.cmd_mode),
    .cmd_queued   (repair.cmd_queued),
    .done         (repair.done),
    .status       (repair.status),
    .spare        (repair.spare),
    .result_source(repair.result_source)
);

bind cbr_top cbr_refresh_plan_cov u_refresh_plan_cov_1 (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank         (1'b1),
    .rd_strobe    (macro_1.rd_strobe),
    .strobe_psect (macro_1.addr.psect),
    .erase_ok     (erase_ok[1]),
    .erase_psect  (erase_psect[1]),
    .read_valid   (disturb_1.read_valid),
    .queue_valid  (disturb_1.queue_valid),
    .head_psect   (disturb_1.queue_psect[0]),
    .take         (disturb_1.take),
    .release_valid(disturb_1.release_valid),
    .release_psect(disturb_1.release_psect),
    .clear_valid  (disturb_1.clear_valid),
    .clear_psect  (disturb_1.clear_psect),
    .cmd_valid    (repair.cmd_valid),
    .cmd_ready    (repair.cmd_ready),
    .cmd_bank     (repair.cmd_bank),
    .cmd_mode     (repair.cmd_mode),
    .cmd_queued   (repair.cmd_queued),
    .done         (repair.done),
    .status       (repair.status),
    .spare        (repair.spare),
    .result_source(repair.result_source)
);
