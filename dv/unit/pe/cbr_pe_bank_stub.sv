// =============================================================================
// cbr_pe_bank_stub.sv : behavioral bank for the engine unit bench
// =============================================================================

module cbr_pe_bank_stub
  import cbr_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           hv_hold,
          cbr_bank_if.arb rd
);

  // ---------------------------------------------------------------------------
  // Cell array
  // ---------------------------------------------------------------------------
  // Thresholds and shifts are in 1/16 of a reference step. A cell reads 1
  // when its threshold is below the applied code.
  localparam int SLOTS = 2;
  localparam int FRAC = 16;
  localparam int QUEUE_MAX = 6;

  int slot_psect[SLOTS];
  int thr[SLOTS][LINES][CODE_W];
  int prog_step[SLOTS][LINES][CODE_W];
  int erase_step[SLOTS][LINES][CODE_W];

  // ---------------------------------------------------------------------------
  // Knobs and logs
  // ---------------------------------------------------------------------------
  int ready_pct = 70;
  int read_lat_min = 2;
  int read_lat_max = 5;
  int prog_pulse_len = 6;
  int erase_pulse_len = 20;

  int hv_timeout_at_pulse = 0;  // 1-based pulse number, 0 for none
  int settle_timeout_at_read = 0;  // 1-based read number, 0 for none

  int reads;
  int pulses;
  int max_outstanding;
  int pulse_lines[$];  // first read line after each pulse
  int request_lines[$];  // line of every request, in order
  logic await_first_read;

  // ---------------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------------
  typedef struct {
    longint    due;
    bank_rsp_e status;
    codeword_t cells;
    logic      pulse;
  } response_t;

  response_t queue[$];
  longint cycle;
  longint last_due;
  logic pulse_open;

  function automatic int slot_of(input logic [PSECT_W-1:0] psect);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_psect[s] == int'(psect)) return s;
    end
    return -1;
  endfunction

  function automatic codeword_t sense(input int slot, input int line, input ref_t code);
    codeword_t cells;
    for (int c = 0; c < CODE_W; c++) cells[c] = thr[slot][line][c] < int'(code) * FRAC;
    return cells;
  endfunction

  function automatic longint next_due(input int latency);
    longint due;
    due = cycle + latency;
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    return due;
  endfunction

  task automatic clear_logs();
    reads = 0;
    pulses = 0;
    max_outstanding = 0;
    pulse_lines.delete();
    request_lines.delete();
    await_first_read = 1'b0;
  endtask

  task automatic accept_request();
    response_t rsp;
    int slot;

    slot = slot_of(rd.req_addr.psect);
    if (slot < 0) $error("stub: request to unmodelled sector %0d", rd.req_addr.psect);
    rsp.status = RSP_OK;
    rsp.cells  = '0;
    rsp.pulse  = rd.req_op != OP_READ;
    request_lines.push_back(int'(rd.req_addr.line));

    if (rd.req_op == OP_READ) begin
      reads++;
      if (await_first_read) begin
        pulse_lines.push_back(int'(rd.req_addr.line));
        await_first_read = 1'b0;
      end
      if (settle_timeout_at_read == reads) rsp.status = RSP_SETTLE_TIMEOUT;
      else if (slot >= 0) rsp.cells = sense(slot, int'(rd.req_addr.line), rd.req_ref);
      rsp.due = next_due(read_lat_min + $urandom_range(read_lat_max - read_lat_min));
    end else begin
      pulses++;
      if (!hv_hold) $error("stub: pulse request without hv_hold");
      if (hv_timeout_at_pulse == pulses) begin
        rsp.status = RSP_HV_TIMEOUT;
      end else if (slot >= 0 && rd.req_op == OP_PROG) begin
        for (int c = 0; c < CODE_W; c++) begin
          if (rd.req_mask[c])
            thr[slot][rd.req_addr.line][c] += prog_step[slot][rd.req_addr.line][c];
        end
      end else if (slot >= 0) begin
        for (int l = 0; l < LINES; l++) begin
          for (int c = 0; c < CODE_W; c++) thr[slot][l][c] -= erase_step[slot][l][c];
        end
      end
      rsp.due = next_due((rd.req_op == OP_PROG) ? prog_pulse_len : erase_pulse_len);
      pulse_open = 1'b1;
      await_first_read = 1'b1;
    end
    queue.push_back(rsp);
  endtask

  // ---------------------------------------------------------------------------
  // Request and response sequencing
  // ---------------------------------------------------------------------------
  // No request is taken while a pulse is open, like the macro.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      queue.delete();
      pulse_open = 1'b0;
      last_due   = 0;
      rd.req_ready <= 1'b0;
      rd.rsp_valid <= 1'b0;
    end else begin
      if (rd.req_valid && rd.req_ready) accept_request();
      if (queue.size() > max_outstanding) max_outstanding = queue.size();

      rd.rsp_valid <= 1'b0;
      if (queue.size() != 0 && queue[0].due <= cycle) begin
        rd.rsp_valid  <= 1'b1;
        rd.rsp_status <= queue[0].status;
        rd.rsp_raw    <= queue[0].cells;
        rd.rsp_voted  <= queue[0].cells;
        if (queue[0].pulse) pulse_open = 1'b0;
        void'(queue.pop_front());
      end

      rd.req_ready <= !pulse_open && (queue.size() < QUEUE_MAX) && ($urandom_range(99) < ready_pct);
    end
  end

  initial begin
    cycle = 0;
    last_due = 0;
    pulse_open = 1'b0;
    clear_logs();
    rd.req_ready = 1'b0;
    rd.rsp_valid = 1'b0;
    rd.rsp_status = RSP_OK;
    rd.rsp_raw = '0;
    rd.rsp_voted = '0;
    rd.rsp_data = '0;
    rd.rsp_single = 1'b0;
    rd.rsp_double = 1'b0;
    rd.rsp_syndrome = '0;
  end

endmodule
