// =============================================================================
// cbr_record_store_chk.sv : record store commit, sector and handshake assertions
// =============================================================================

module cbr_record_store_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     rd_req_valid,
    input logic     rd_req_ready,
    input bank_op_e rd_req_op,
    input maddr_t   rd_req_addr,
    input ref_t     rd_req_ref,
    input logic      rd_rsp_valid,
    input bank_rsp_e rd_rsp_status,
    input codeword_t rd_rsp_voted,
    input line_t     rd_rsp_data,
    input logic      rd_rsp_double,

    input logic       pe_cmd_valid,
    input logic       pe_cmd_ready,
    input pe_op_e     pe_cmd_op,
    input maddr_t     pe_cmd_addr,
    input line_t      pe_cmd_data,
    input logic       pe_cmd_lsect_valid,
    input logic       pe_done,
    input pe_status_e pe_status,

    input logic cam_sh_we,
    input logic cam_swap,
    input logic cam_swapped,

    input logic regs_cmd_valid,
    input logic regs_cmd_ready,
    input logic regs_done,
    input logic regs_committed,
    input logic repair_cmd_valid,
    input logic repair_cmd_ready,
    input logic repair_done,
    input logic repair_committed,

    input logic            ready,
    input logic            busy,
    input logic            boot_rewrite,
    input logic            rec_error,
    input logic [SLOT_W:0] next_slot,
    input logic            active,
    input logic            choosing,
    input logic            clearing,

    input logic trim_start,
    input logic trim_done,
    input logic trim_found,
    input logic trim_report,
    input logic trim_taken,
    input logic trim_sector,
    input ref_t blank_code,

    input logic codes_taken,
    input ref_t cfg_nominal,
    input ref_t cfg_pv_offset,

    input ecc_mode_e mode_use,
    input ecc_mode_e mode_store
);

  localparam int unsigned LOG_LINES = LOG_SLOTS * RECORD_COPIES;
  localparam int unsigned AREA_END = TRIM_AREA_LINE + RECORD_COPIES * TRIM_AREA_LINES;
  localparam int unsigned COUNT_W = 8;
  localparam logic [PSECT_W-1:0] FIRST_PSECT = PSECT_W'(PSECT_INFO_BASE);

  function automatic logic info_sector(input maddr_t addr);
    return addr.psect == FIRST_PSECT || addr.psect == FIRST_PSECT + 1'b1;
  endfunction

  function automatic logic [PSECT_W-1:0] sector_psect(input logic sector);
    return FIRST_PSECT + PSECT_W'(sector);
  endfunction

  function automatic logic [3:0] type_of(input ecc_mode_e mode);
    return (mode == MODE_BCH) ? RECORD_TYPE_BCH : RECORD_TYPE;
  endfunction

  // zlib CRC-32 of the record body, sent most significant byte first
  function automatic logic [31:0] body_crc(input logic [DATA_W-33:0] body);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = (DATA_W - 32) / 8 - 1; byte_index >= 0; byte_index--) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ body[byte_index*8+bit_index]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic record_accepted(input line_t voted);
    record_t fields;
    fields = record_t'(voted);
    return (fields.rtype == RECORD_TYPE || fields.rtype == RECORD_TYPE_BCH) &&
        fields.crc == body_crc(voted[DATA_W-1:32]) && spare_table_ok(fields.table_);
  endfunction

  // ---------------------------------------------------------------------------
  // Log as the boot reads it
  // ---------------------------------------------------------------------------
  // Each sector's log is read once per boot, all copies at the blank-check
  // code first. Then every slot that is not blank is read five times, copies
  // 0, 1 and 2 at nominal and copies 0 and 1 at the program-verify code. The
  // kind of a read is taken from its place in that order, because the codes
  // can be equal.
  typedef struct packed {
    logic              log;
    logic              sector;
    logic              blank_pass;
    logic              verify;
    logic [1:0]        copy;
    logic [SLOT_W-1:0] slot;
  } log_read_t;

  localparam int unsigned READS_W = 10;
  localparam int unsigned SLOT_READS = RECORD_COPIES + 2;

  function automatic ref_t ref_saturated(input ref_t base, input ref_t offset);
    int unsigned sum;
    sum = int'(base) + int'(offset);
    return (sum >= (1 << REF_W)) ? '1 : REF_W'(sum);
  endfunction

  log_read_t                                    log_pending     [$];
  log_read_t                                    request;
  logic      [              1:0][  READS_W-1:0] log_reads;
  logic      [              1:0][          2:0] slot_step;
  logic      [              1:0][LOG_SLOTS-1:0] slot_nonblank;
  logic      [              1:0]                third_touched;
  logic      [              1:0][LOG_SLOTS-1:0] slot_accepted;
  logic      [              1:0][LOG_SLOTS-1:0] slot_whole;
  logic      [              1:0][LOG_SLOTS-1:0] slot_stable;
  logic      [              1:0][    SEQ_W-1:0] chosen_seq;
  logic      [              1:0][    SEQ_W-1:0] lowest_seq;
  line_t     [RECORD_COPIES-1:0]                copy_data;
  logic      [RECORD_COPIES-1:0]                copy_fault;
  line_t                                        slot_voted;
  logic                                         verify_first_ok;
  ref_t                                         expect_nominal;
  ref_t                                         expect_verify;
  ref_t                                         expect_ref;

  // kind of the read being requested
  always_comb begin
    request.log        = rd_req_addr.line < LINE_W'(LOG_LINES);
    request.sector     = rd_req_addr.psect != FIRST_PSECT;
    request.blank_pass = log_reads[request.sector] < READS_W'(LOG_LINES);
    request.verify     = !request.blank_pass && slot_step[request.sector] >= 3'(RECORD_COPIES);
    request.copy       = rd_req_addr.line[SLOT_W+:2];
    request.slot       = rd_req_addr.line[SLOT_W-1:0];
    expect_ref         = request.blank_pass ? blank_code :
                         request.verify ? expect_verify : expect_nominal;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_pending.delete();
      log_reads       <= '0;
      slot_step       <= '0;
      slot_nonblank   <= '0;
      third_touched   <= '0;
      slot_accepted   <= '0;
      slot_whole      <= '0;
      slot_stable     <= '0;
      chosen_seq      <= '0;
      lowest_seq      <= '0;
      verify_first_ok <= 1'b0;
      expect_nominal  <= '0;
      expect_verify   <= '0;
    end else begin
      if (codes_taken) begin
        expect_nominal <= cfg_nominal;
        expect_verify  <= ref_saturated(cfg_nominal, cfg_pv_offset);
      end

      if (rd_req_valid && rd_req_ready) begin
        log_pending.push_back(request);
        if (request.log) begin
          log_reads[request.sector] <= log_reads[request.sector] + 1'b1;
          if (!request.blank_pass)
            slot_step[request.sector] <= (slot_step[request.sector] == 3'(SLOT_READS - 1)) ?
                '0 : slot_step[request.sector] + 1'b1;
        end
      end

      if (rd_rsp_valid && log_pending.size() > 0) begin
        log_read_t response;
        response = log_pending.pop_front();
        if (response.log && response.blank_pass) begin
          if (!((&rd_rsp_voted) && rd_rsp_status == RSP_OK))
            slot_nonblank[response.sector][response.slot] <= 1'b1;
          if (response.copy == 2'(RECORD_COPIES - 1) &&
              (rd_rsp_status != RSP_OK || $countones(~rd_rsp_voted) >= 2))
            third_touched[response.sector] <= 1'b1;
        end else if (response.log && response.verify) begin
          logic read_right;
          read_right = rd_rsp_status == RSP_OK && !rd_rsp_double && rd_rsp_data == slot_voted;
          if (response.copy == 2'd0) verify_first_ok <= read_right;
          else slot_stable[response.sector][response.slot] <= verify_first_ok && read_right;
        end else if (response.log) begin
          line_t   voted;
          record_t fields;
          line_t   data  [RECORD_COPIES];
          logic    fault [RECORD_COPIES];
          for (int copy = 0; copy < RECORD_COPIES; copy++) begin
            data[copy]  = copy_data[copy];
            fault[copy] = copy_fault[copy];
          end
          data[response.copy]  = rd_rsp_data;
          fault[response.copy] = rd_rsp_double || rd_rsp_status != RSP_OK;
          copy_data[response.copy]  <= rd_rsp_data;
          copy_fault[response.copy] <= fault[response.copy];
          if (response.copy == 2'(RECORD_COPIES - 1)) begin
            voted      = (data[0] & data[1]) | (data[0] & data[2]) | (data[1] & data[2]);
            fields     = record_t'(voted);
            slot_voted <= voted;
            slot_accepted[response.sector][response.slot] <= record_accepted(voted);

            // slots are read upwards, so the last accepted one is the chosen one
            if (record_accepted(voted)) begin
              chosen_seq[response.sector] <= fields.seq;
              if (slot_accepted[response.sector] == '0) lowest_seq[response.sector] <= fields.seq;
            end
            slot_whole[response.sector][response.slot] <=
                !fault[0] && !fault[1] && !fault[2] && data[0] == voted && data[1] == voted &&
                data[2] == voted;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Boot findings
  // ---------------------------------------------------------------------------
  function automatic logic seq_newer(input logic [SEQ_W-1:0] candidate,
                                     input logic [SEQ_W-1:0] reference);
    logic [SEQ_W-1:0] ahead;
    ahead = candidate - reference;
    return ahead >= SEQ_W'(1) && ahead <= SEQ_W'(2047);
  endfunction

  logic [1:0] sector_accepted;
  logic [1:0] sector_whole;
  logic [1:0] sector_stable;
  logic [1:0] sector_full;
  logic       newer;
  logic       passed;
  logic       pick;
  logic       boot_allowed;
  logic       residual;

  // newer sector, a passed-over newer sector, and the active one
  always_comb begin
    for (int sector = 0; sector < 2; sector++) begin
      sector_accepted[sector] = |slot_accepted[sector];
      sector_whole[sector]    = |(slot_accepted[sector] & slot_whole[sector]);
      sector_stable[sector]   = |(slot_accepted[sector] & slot_stable[sector]);
      sector_full[sector]     = slot_nonblank[sector][LOG_SLOTS-1];
    end
    newer = sector_accepted[1] &&
        (!sector_accepted[0] || seq_newer(chosen_seq[1], chosen_seq[0]) ||
         (chosen_seq[1] == chosen_seq[0] && seq_newer(lowest_seq[1], lowest_seq[0])));
    passed = sector_full[newer] && !sector_whole[newer] && !sector_stable[newer] &&
        !third_touched[newer] && sector_accepted[!newer];
    pick = newer ^ passed;

    // erase conditions 1 to 4 as the boot finds them
    boot_allowed = sector_whole[pick] || sector_stable[pick] || !(|slot_nonblank[pick]) ||
        !sector_accepted[!pick];

    // the only boot that may refuse its compaction
    residual = sector_full[pick] && !sector_whole[pick] && !sector_stable[pick] &&
        third_touched[pick] && sector_accepted[!pick];
  end

  // ---------------------------------------------------------------------------
  // Tracking
  // ---------------------------------------------------------------------------
  logic                     swap_seen;
  logic                     swap_in_command;
  logic                     pe_outstanding;
  logic [       LINE_W-1:0] pe_last_line;
  logic [      PSECT_W-1:0] pe_last_psect;
  logic                     pe_last_record;
  logic [              1:0] copies_ok;
  logic [       SLOT_W-1:0] copies_slot;
  logic [      PSECT_W-1:0] copies_psect;
  logic [      COUNT_W-1:0] reads_outstanding;
  logic                     command_accept;
  logic [LINE_W-SLOT_W-1:0] done_copy;
  logic [       SLOT_W-1:0] done_slot;
  logic                     pe_last_erase;
  logic                     erase_allowed;
  logic                     passed_q;
  logic                     passed_erased;
  logic                     residual_q;
  logic                     boot_failed;
  logic                     taken_q;
  logic                     taken_sector_q;
  logic                     pick_q;
  logic                     chosen_q;
  ecc_mode_e                write_mode;

  assign command_accept = (regs_cmd_valid && regs_cmd_ready) ||
                          (repair_cmd_valid && repair_cmd_ready);
  assign done_copy = pe_last_line[LINE_W-1:SLOT_W];
  assign done_slot = pe_last_line[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_seen         <= 1'b0;
      swap_in_command   <= 1'b0;
      pe_outstanding    <= 1'b0;
      pe_last_line      <= '0;
      pe_last_psect     <= '0;
      pe_last_record    <= 1'b0;
      pe_last_erase     <= 1'b0;
      copies_ok         <= '0;
      copies_slot       <= '0;
      copies_psect      <= '0;
      reads_outstanding <= '0;
      erase_allowed     <= 1'b0;
      passed_q          <= 1'b0;
      passed_erased     <= 1'b0;
      residual_q        <= 1'b0;
      boot_failed       <= 1'b0;
      taken_q           <= 1'b0;
      taken_sector_q    <= 1'b0;
      pick_q            <= 1'b0;
      chosen_q          <= 1'b0;
      write_mode        <= MODE_SECDED;
    end else begin
      if (cam_swapped) swap_seen <= 1'b1;
      if (command_accept) swap_in_command <= 1'b0;
      else if (cam_swap) swap_in_command <= 1'b1;

      if (pe_cmd_valid && pe_cmd_ready) begin
        pe_outstanding <= 1'b1;
        pe_last_line   <= pe_cmd_addr.line;
        pe_last_psect  <= pe_cmd_addr.psect;
        pe_last_record <= pe_cmd_op == PE_PROG && pe_cmd_addr.line < LINE_W'(LOG_LINES);
        pe_last_erase  <= pe_cmd_op == PE_ERASE;
      end else if (pe_done) begin
        pe_outstanding <= 1'b0;
      end

      // run of verified copies 0, 1, 2 of one slot; erases and trim lines break it
      if (command_accept) begin
        copies_ok <= '0;
      end else if (pe_done) begin
        if (pe_status != PE_OK || !pe_last_record) copies_ok <= '0;
        else if (done_copy == '0) begin
          copies_ok    <= 2'd1;
          copies_slot  <= done_slot;
          copies_psect <= pe_last_psect;
        end else if (done_slot == copies_slot && pe_last_psect == copies_psect &&
                     done_copy == (LINE_W - SLOT_W)'(copies_ok)) begin
          copies_ok <= copies_ok + 2'd1;
        end else begin
          copies_ok <= '0;
        end
      end

      reads_outstanding <= reads_outstanding + COUNT_W'(rd_req_valid && rd_req_ready) -
                           COUNT_W'(rd_rsp_valid);

      // Erase conditions 1 to 4: as found by the boot, then after a commit,
      // or once the boot has erased the other sector itself.
      if (choosing) erase_allowed <= boot_allowed;
      else if (copies_ok == 2'd3) erase_allowed <= 1'b1;
      else if (!ready && pe_done && pe_last_erase && pe_status == PE_OK) erase_allowed <= 1'b1;

      // passed-over sector and its erase, failed commands of the boot
      if (choosing) begin
        passed_q      <= passed;
        passed_erased <= 1'b0;
        residual_q    <= residual;
      end else if (!ready && pe_done && pe_last_erase && pe_status == PE_OK) begin
        passed_erased <= 1'b1;
      end
      if (!ready && pe_done && pe_status != PE_OK) boot_failed <= 1'b1;

      // trim word taken at boot, and whether its sector may stay inactive
      if (trim_report) begin
        taken_q        <= trim_taken;
        taken_sector_q <= trim_sector;
      end
      if (choosing) pick_q <= pick;

      // mode of a write's records: REC_MODE.STORE before the accepting edge,
      // or the mode in use once the boot has chosen
      chosen_q <= choosing;
      if (command_accept) write_mode <= mode_store;
      else if (chosen_q) write_mode <= mode_use;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready and commit order
  // ---------------------------------------------------------------------------
  a_ready_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready) |-> swap_seen)
  else $error("record store ready before the CAM swap");

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> ready)
  else $error("record store ready dropped without a reset");

  a_swap_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cam_swap && ready |-> copies_ok == 2'd3)
  else $error("CAM swap of a record write before three verified copies");

  a_boot_swap_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cam_swap && !ready && boot_rewrite && !rec_error |-> copies_ok == 2'd3)
  else $error("CAM swap of a boot rewrite before three verified copies");

  a_committed_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_done && regs_committed) || (repair_done && repair_committed) |-> swap_in_command)
  else $error("record write committed without a CAM swap");

  a_no_write_with_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !(cam_sh_we && cam_swap))
  else $error("CAM shadow write and swap in one cycle");

  // ---------------------------------------------------------------------------
  // Log addressing
  // ---------------------------------------------------------------------------
  a_pe_info_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid |-> !pe_cmd_lsect_valid && info_sector(
      pe_cmd_addr
  ) && (pe_cmd_op == PE_ERASE || pe_cmd_addr.line < LINE_W'(LOG_LINES) ||
        (pe_cmd_addr.line >= LINE_W'(TRIM_AREA_LINE) && pe_cmd_addr.line < LINE_W'(AREA_END))))
  else $error("program or erase outside the record log and trim areas");

  a_rd_info_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> rd_req_op == OP_READ && info_sector(
      rd_req_addr
  ) && (rd_req_addr.line < LINE_W'(LOG_LINES) ||
        (rd_req_addr.line >= LINE_W'(TRIM_AREA_LINE) && rd_req_addr.line < LINE_W'(AREA_END))))
  else $error("read request outside the record log and trim areas");

  // Log reads of each pass at its own code, taken with the nominal code
  // after boot_go, and every slot that is not blank read five times.
  a_log_read_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && request.log |-> rd_req_ref == expect_ref)
  else $error("log read at code %0d, expected %0d", rd_req_ref, expect_ref);

  a_log_read_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && request.log && !request.blank_pass |->
      request.copy == (request.verify ? 2'(slot_step[request.sector] - 3'(RECORD_COPIES)) :
                                        2'(slot_step[request.sector])))
  else $error("log read of copy %0d out of order", request.copy);

  a_log_reads_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      choosing |->
      log_reads[0] == READS_W'(LOG_LINES + SLOT_READS * $countones(slot_nonblank[0])) &&
      log_reads[1] == READS_W'(LOG_LINES + SLOT_READS * $countones(slot_nonblank[1])))
  else $error("boot chose before every slot that is not blank was read five times");

  a_no_reads_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !rd_req_valid)
  else $error("log read after the boot load");

  a_next_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_slot <= (SLOT_W + 1)'(LOG_SLOTS))
  else $error("next slot out of range");

  // ---------------------------------------------------------------------------
  // Trim word taken only with its third copy started
  // ---------------------------------------------------------------------------
  localparam int unsigned THIRD_FIRST = TRIM_AREA_LINE + (RECORD_COPIES - 1) * TRIM_AREA_LINES;
  localparam int unsigned PENDING_MAX = 32;

  logic pending_blank[$];
  logic third_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_blank.delete();
      third_seen <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready)
        pending_blank.push_back(rd_req_ref == blank_code &&
                                rd_req_addr.line >= LINE_W'(THIRD_FIRST) &&
                                rd_req_addr.line < LINE_W'(AREA_END));
      if (rd_rsp_valid && pending_blank.size() > 0) begin
        if (pending_blank.pop_front() && !((&rd_rsp_voted) && rd_rsp_status == RSP_OK))
          third_seen <= 1'b1;
      end
      if (trim_start) third_seen <= 1'b0;
    end
  end

  a_trim_found_third_written :
  assert property (@(posedge clk) disable iff (!rst_n) trim_done && trim_found |-> third_seen)
  else $error("trim word taken with its third copy blank at the blank-check code");

  a_trim_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_blank.size() <= PENDING_MAX)
  else $error("read responses lost by the record store");

  // ---------------------------------------------------------------------------
  // Active sector
  // ---------------------------------------------------------------------------
  a_erase_inactive_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && pe_cmd_op == PE_ERASE |-> pe_cmd_addr.psect == sector_psect(
      !active
  ))
  else $error("erase of the active information sector");

  a_compaction_erase_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && pe_cmd_op == PE_ERASE && !clearing |->
      erase_allowed || (passed_q && !ready))
  else $error("compaction erase while none of its erase conditions holds");

  // ---------------------------------------------------------------------------
  // Passed-over sector and the record error of a boot
  // ---------------------------------------------------------------------------
  a_boot_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $past(choosing) |-> active == pick_q)
  else $error("boot chose another active sector than the newer or the passed-over rule gives");

  a_passed_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(ready) && passed_q |-> passed_erased || rec_error)
  else $error("bank ready with a passed-over sector that was not erased");

  // A boot without a failed command refuses a compaction only in the
  // residual case, and always refuses it there.
  a_boot_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(ready) && !boot_failed |-> rec_error == residual_q)
  else $error("boot record error %0d outside the rule, residual case %0d", rec_error, residual_q);

  // The sector of the trim word in use is active once the boot has settled,
  // or a boot compaction rewrote the table into the new active sector.
  a_boot_trim_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(ready) && !rec_error && taken_q |-> taken_sector_q == active || active != pick_q)
  else $error("boot ended with the trim word in use outside the active sector");

  a_trim_write_inactive_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && pe_cmd_op == PE_PROG && pe_cmd_addr.line >= LINE_W'(LOG_LINES)
      |-> pe_cmd_addr.psect == sector_psect(
      !active
  ))
  else $error("trim area write to the active information sector");

  // Slots below the next slot of the active sector hold its committed records.
  a_no_program_below_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && pe_cmd_op == PE_PROG && pe_cmd_addr.psect == sector_psect(
      active
  ) && pe_cmd_addr.line < LINE_W'(LOG_LINES) |-> (SLOT_W + 1)'(pe_cmd_addr.line[SLOT_W-1:0]) >=
      next_slot)
  else $error("program over a committed slot of the active sector");

  a_active_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      choosing
  ) && $changed(
      active
  ) |-> copies_ok == 2'd3 && copies_psect == sector_psect(
      active
  ))
  else $error("active sector changed without a committed record in it");

  // ---------------------------------------------------------------------------
  // Record mode
  // ---------------------------------------------------------------------------
  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && pe_cmd_op == PE_PROG && pe_cmd_addr.line < LINE_W'(LOG_LINES)
      |-> pe_cmd_data[DATA_W-1-:4] == type_of(write_mode))
  else $error("record written with a type other than the mode taken at its start");

  a_mode_use_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> $stable(mode_use))
  else $error("mode in use changed after the bank became ready");

  a_mode_store_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ready) |-> mode_store == mode_use)
  else $error("REC_MODE.STORE differs from the mode in use when the bank became ready");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_pe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_cmd_valid && !pe_cmd_ready |=>
      pe_cmd_valid && $stable(
      pe_cmd_addr
  ) && $stable(
      pe_cmd_data
  ) && $stable(
      pe_cmd_op
  ))
  else $error("program command changed before it was accepted");

  a_pe_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) pe_cmd_valid |-> !pe_outstanding)
  else $error("program command issued while one is outstanding");

  a_pe_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pe_done |-> pe_outstanding)
  else $error("program done without a command");

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      rd_req_addr
  ) && $stable(
      rd_req_ref
  ))
  else $error("read request changed before it was accepted");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> reads_outstanding != '0)
  else $error("read response without a request");

  a_cmd_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cmd_ready || repair_cmd_ready |-> ready && !busy)
  else $error("record command ready while busy or not ready");

  a_repair_first :
  assert property (@(posedge clk) disable iff (!rst_n) repair_cmd_valid |-> !regs_cmd_ready)
  else $error("register command accepted over a repair command");

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) regs_done || repair_done |-> $past(
      busy
  ) && !busy)
  else $error("record done without a command in progress");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ready,
        busy,
        rd_req_valid,
        pe_cmd_valid,
        cam_sh_we,
        cam_swap,
        regs_cmd_ready,
        repair_cmd_ready,
        regs_done,
        repair_done,
        rec_error,
        mode_use,
        mode_store
      }
  ))
  else $error("record store control output unknown");

endmodule

bind cbr_record_store cbr_record_store_chk u_record_store_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rd_req_valid      (rd.req_valid),
    .rd_req_ready      (rd.req_ready),
    .rd_req_op         (rd.req_op),
    .rd_req_addr       (rd.req_addr),
    .rd_req_ref        (rd.req_ref),
    .rd_rsp_valid      (rd.rsp_valid),
    .rd_rsp_status     (rd.rsp_status),
    .rd_rsp_voted      (rd.rsp_voted),
    .rd_rsp_data       (rd.rsp_data),
    .rd_rsp_double     (rd.rsp_double),
    .pe_cmd_valid      (pe.cmd_valid),
    .pe_cmd_ready      (pe.cmd_ready),
    .pe_cmd_op         (pe.cmd_op),
    .pe_cmd_addr       (pe.cmd_addr),
    .pe_cmd_data       (pe.cmd_data),
    .pe_cmd_lsect_valid(pe.cmd_lsect_valid),
    .pe_done           (pe.done),
    .pe_status         (pe.status),
    .cam_sh_we         (cam.sh_we),
    .cam_swap          (cam.swap),
    .cam_swapped       (cam.swapped),
    .regs_cmd_valid    (rec_regs.cmd_valid),
    .regs_cmd_ready    (rec_regs.cmd_ready),
    .regs_done         (rec_regs.done),
    .regs_committed    (rec_regs.committed),
    .repair_cmd_valid  (rec_repair.cmd_valid),
    .repair_cmd_ready  (rec_repair.cmd_ready),
    .repair_done       (rec_repair.done),
    .repair_committed  (rec_repair.committed),
    .ready             (rec_regs.ready),
    .busy              (rec_regs.busy),
    .boot_rewrite      (rec_regs.boot_rewrite),
    .rec_error         (rec_regs.rec_error),
    .next_slot         (rec_regs.next_slot),
    .active            (rec_regs.active),
    .choosing          (state_q == ST_CHOOSE),
    .clearing          (state_q == ST_CLEAR_START || state_q == ST_CLEAR_WAIT),
    .trim_start        (trim_scan_start),
    .trim_done         (trim_scan_done),
    .trim_found        (trim_scan_found),
    .trim_report       (trim.load_valid),
    .trim_taken        (trim.load_found),
    .trim_sector       (trim_pick),
    .blank_code        (blank_q),
    .codes_taken       (state_q == ST_LOG_START && !sector_q),
    .cfg_nominal       (cfg.nominal_ref),
    .cfg_pv_offset     (cfg.pv_offset),
    .mode_use          (rec_regs.mode_use),
    .mode_store        (rec_regs.mode_store)
);
