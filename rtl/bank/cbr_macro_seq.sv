// =============================================================================
// cbr_macro_seq.sv : flash macro pins, read timing, pulses and HV
// =============================================================================

module cbr_macro_seq
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    cbr_macro_if.seq macro,

    // reference code from the sense-reference register
    input  ref_t ref_code,
    output logic settle_done,

    // host address-phase strobe
    input logic   fast_strobe,
    input maddr_t fast_addr,

    // arbiter read issue
    input logic   rd_issue,
    input maddr_t rd_addr,

    // arbiter pulse start
    input logic      pulse_start,
    input logic      pulse_erase,
    input maddr_t    pulse_addr,
    input codeword_t pulse_mask,

    // erase suspend request, a host read waiting or a pair in flight
    input logic host_pending,

    // HV hold from the program and erase engine
    input logic hv_hold,
    input logic hv_want,
    input logic hv_want_erase,

    // read state, and the capture cycle, in which the next read may issue
    output logic      rd_busy,
    output logic      rd_busy_next,
    output logic      capture_now,
    output logic      cap_valid,
    output codeword_t capture,

    // pulse state
    output logic      pulse_idle,
    output logic      pulse_idle_next,
    output logic      suspended,
    output logic      hv_up,
    output logic      hv_fail,
    output logic      pulse_done,
    output bank_rsp_e pulse_status,
    output logic      pulse_began
);

  // ---------------------------------------------------------------------------
  // Pulse states
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PS_IDLE,
    PS_RUN,
    PS_SUSPEND_WAIT,
    PS_SUSPENDED
  } pulse_state_e;

  // late macro inputs, registered at the pins below
  logic settle_done_q;
  logic hv_ready_q;

  // ---------------------------------------------------------------------------
  // Read strobe and capture
  // ---------------------------------------------------------------------------
  logic                      strobe_q;
  maddr_t                    addr_q;
  logic                      rd_busy_q;
  logic      [RD_WAIT_W-1:0] rd_count_q;
  logic                      cap_valid_q;
  codeword_t                 capture_q;

  logic                      issue_any;
  logic                      resume_now;
  maddr_t                    pulse_addr_q;
  maddr_t                    addr_other;

  assign issue_any   = fast_strobe | rd_issue;
  assign capture_now = rd_busy_q & (rd_count_q >= cfg.rd_wait);

  // A host read in an erase suspend moves the address pins, so a resume loads
  // the pulse address again.
  always_comb begin
    addr_other = addr_q;
    if (rd_issue) begin
      addr_other = rd_addr;
    end else if (pulse_start) begin
      addr_other = pulse_addr;
    end else if (resume_now) begin
      addr_other = pulse_addr_q;
    end
  end

  // Keep the host strobe as the only select at the register, because it comes
  // late from the address-phase lookup. Ahead of a longer priority mux it was
  // spread over the select of every leg.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
      addr_q   <= '0;
    end else begin
      strobe_q <= issue_any;
      addr_q   <= fast_strobe ? fast_addr : addr_other;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_q  <= 1'b0;
      rd_count_q <= '0;
    end else if (issue_any) begin
      rd_busy_q  <= 1'b1;
      rd_count_q <= RD_WAIT_W'(1);
    end else if (capture_now) begin
      rd_busy_q <= 1'b0;
    end else if (rd_busy_q) begin
      rd_count_q <= rd_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_q <= 1'b0;
      capture_q   <= '0;
    end else begin
      cap_valid_q <= capture_now;
      if (capture_now) begin
        capture_q <= macro.rdata;
      end
    end
  end

  assign rd_busy      = rd_busy_q;
  assign rd_busy_next = issue_any | (rd_busy_q & ~capture_now);
  assign cap_valid    = cap_valid_q;
  assign capture      = capture_q;

  // ---------------------------------------------------------------------------
  // HV handshake
  // ---------------------------------------------------------------------------
  logic                 hv_req_q;
  logic                 hv_mode_q;
  logic                 hv_fail_q;
  logic [TIMEOUT_W-1:0] hv_count_q;
  logic                 hv_expired;

  assign hv_expired = hv_req_q & ~hv_ready_q & (hv_count_q >= cfg.hv_timeout);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hv_req_q   <= 1'b0;
      hv_mode_q  <= 1'b0;
      hv_fail_q  <= 1'b0;
      hv_count_q <= '0;
    end else begin
      if (!hv_hold) begin
        hv_fail_q <= 1'b0;
      end else if (hv_expired) begin
        hv_fail_q <= 1'b1;
      end

      if (!hv_hold || hv_expired) begin
        hv_req_q <= 1'b0;
      end else if (!hv_req_q && hv_want && !hv_fail_q) begin
        hv_req_q  <= 1'b1;
        hv_mode_q <= hv_want_erase;
      end

      if (hv_req_q && !hv_ready_q && !hv_expired) begin
        hv_count_q <= hv_count_q + 1'b1;
      end else begin
        hv_count_q <= '0;
      end
    end
  end

  assign hv_up   = hv_req_q & hv_ready_q;
  assign hv_fail = hv_fail_q;

  // ---------------------------------------------------------------------------
  // Program and erase pulses
  // ---------------------------------------------------------------------------
  pulse_state_e                 state_q;
  logic                         prog_en_q;
  logic                         erase_en_q;
  logic                         erase_op_q;
  codeword_t                    mask_q;
  logic         [  PULSE_W-1:0] left_q;
  logic         [  PULSE_W-1:0] segment_q;
  logic                         resumed_q;
  logic         [SUSPEND_W-1:0] wait_q;
  logic                         began_q;
  logic                         done_q;
  bank_rsp_e                    done_status_q;

  logic         [  PULSE_W-1:0] pulse_length;
  logic         [  PULSE_W-1:0] segment_inc;
  logic                         may_suspend;
  logic                         pulse_ends;

  assign pulse_length = pulse_erase ? cfg.erase_pulse : cfg.prog_pulse;
  assign segment_inc = (segment_q == '1) ? segment_q : segment_q + 1'b1;

  // Only a resumed segment has to run resume_min cycles before the next
  // suspend, so the first host read of an erase gets through at once.
  assign may_suspend = erase_op_q & host_pending & (~resumed_q | (segment_inc >= cfg.resume_min));

  assign resume_now   = (state_q == PS_SUSPENDED)
                      & ~host_pending
                      & ~rd_busy_q
                      & hv_ready_q
                      & hv_req_q;

  // the pulse ends at the end of this cycle
  assign pulse_ends   = ((state_q == PS_RUN) & (~hv_ready_q | (left_q <= PULSE_W'(1))))
                      | ((state_q == PS_SUSPENDED) & hv_fail_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= PS_IDLE;
      prog_en_q     <= 1'b0;
      erase_en_q    <= 1'b0;
      erase_op_q    <= 1'b0;
      mask_q        <= '0;
      pulse_addr_q  <= '0;
      left_q        <= '0;
      segment_q     <= '0;
      resumed_q     <= 1'b0;
      wait_q        <= '0;
      began_q       <= 1'b0;
      done_q        <= 1'b0;
      done_status_q <= RSP_OK;
    end else begin
      began_q <= 1'b0;
      done_q  <= 1'b0;
      unique case (state_q)
        PS_IDLE: begin
          if (pulse_start) begin
            state_q      <= PS_RUN;
            prog_en_q    <= ~pulse_erase;
            erase_en_q   <= pulse_erase;
            erase_op_q   <= pulse_erase;
            mask_q       <= pulse_erase ? '0 : pulse_mask;
            pulse_addr_q <= pulse_addr;
            left_q       <= (pulse_length == '0) ? PULSE_W'(1) : pulse_length;
            segment_q    <= '0;
            resumed_q    <= 1'b0;
            began_q      <= 1'b1;
          end
        end

        PS_RUN: begin
          segment_q <= segment_inc;
          if (!hv_ready_q) begin
            // HV lost under a pulse, already cut at the pins
            state_q       <= PS_IDLE;
            prog_en_q     <= 1'b0;
            erase_en_q    <= 1'b0;
            done_q        <= 1'b1;
            done_status_q <= RSP_HV_TIMEOUT;
          end else if (left_q <= PULSE_W'(1)) begin
            state_q       <= PS_IDLE;
            prog_en_q     <= 1'b0;
            erase_en_q    <= 1'b0;
            left_q        <= '0;
            done_q        <= 1'b1;
            done_status_q <= RSP_OK;
          end else if (may_suspend) begin
            state_q    <= PS_SUSPEND_WAIT;
            erase_en_q <= 1'b0;
            left_q     <= left_q - 1'b1;
            wait_q     <= '0;
          end else begin
            left_q <= left_q - 1'b1;
          end
        end

        PS_SUSPEND_WAIT: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q >= cfg.suspend_cycles) begin
            state_q <= PS_SUSPENDED;
          end
        end

        PS_SUSPENDED: begin
          if (hv_fail_q) begin
            state_q       <= PS_IDLE;
            done_q        <= 1'b1;
            done_status_q <= RSP_HV_TIMEOUT;
          end else if (resume_now) begin
            state_q    <= PS_RUN;
            erase_en_q <= 1'b1;
            segment_q  <= '0;
            resumed_q  <= 1'b1;
            began_q    <= 1'b1;
          end
        end

        default: begin
          state_q <= PS_IDLE;
        end
      endcase
    end
  end

  assign pulse_idle      = (state_q == PS_IDLE);
  assign pulse_idle_next = (state_q == PS_IDLE) ? ~pulse_start : pulse_ends;
  assign suspended       = (state_q == PS_SUSPENDED);
  assign pulse_done      = done_q;
  assign pulse_status    = done_status_q;
  assign pulse_began     = began_q;

  // ---------------------------------------------------------------------------
  // Late macro inputs
  // ---------------------------------------------------------------------------
  // Settle-done and HV ready arrive late in the cycle, so both are registered
  // here and the bank acts on them one cycle after the pin.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_done_q <= 1'b0;
      hv_ready_q    <= 1'b0;
    end else begin
      settle_done_q <= macro.settle_done;
      hv_ready_q    <= macro.hv_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------
  // The enables are cut by the HV ready pin itself, a timed feedthrough, so
  // no enable is high in the cycle the pin drops. The registered copy keeps
  // them low in the next cycle, until the pulse state sees the drop.
  logic hv_live;

  assign hv_live = macro.hv_ready & hv_ready_q;

  assign macro.rd_strobe = strobe_q;
  assign macro.addr      = addr_q;
  assign macro.ref_code  = ref_code;
  assign macro.hv_req    = hv_req_q;
  assign macro.hv_mode   = hv_mode_q;
  assign macro.prog_en   = prog_en_q & hv_live;
  assign macro.prog_mask = mask_q;
  assign macro.erase_en  = erase_en_q & hv_live;
  assign settle_done     = settle_done_q;

  // fields of the shared configuration used elsewhere
  logic unused_cfg;
  assign unused_cfg = ^cfg;

endmodule
