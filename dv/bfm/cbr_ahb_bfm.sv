// =============================================================================
// cbr_ahb_bfm.sv : AHB5 master with pipelined transfers and stalls
// =============================================================================

module cbr_ahb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        hsel,
    output logic [31:0] haddr,
    output logic [ 1:0] htrans,
    output logic [ 2:0] hsize,
    output logic [ 2:0] hburst,
    output logic [ 6:0] hprot,
    output logic        hwrite,
    output logic [31:0] hwdata,
    output logic        hmastlock,
    output logic        hnonsec,
    output logic        hexcl,
    output logic [ 3:0] hmaster,
    output logic        hready,
    input  logic        hreadyout,
    input  logic        hresp,
    input  logic [31:0] hrdata,
    input  logic        hexokay
);

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_BUSY = 2'b01;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;

  localparam logic [2:0] BURST_SINGLE = 3'd0;
  localparam logic [2:0] BURST_INCR = 3'd1;
  localparam logic [2:0] BURST_WRAP4 = 3'd2;
  localparam logic [2:0] BURST_INCR4 = 3'd3;
  localparam logic [2:0] BURST_WRAP8 = 3'd4;
  localparam logic [2:0] BURST_INCR8 = 3'd5;
  localparam logic [2:0] BURST_WRAP16 = 3'd6;
  localparam logic [2:0] BURST_INCR16 = 3'd7;

  localparam logic [2:0] SIZE_BYTE = 3'd0;
  localparam logic [2:0] SIZE_HALF = 3'd1;
  localparam logic [2:0] SIZE_WORD = 3'd2;

  // ---------------------------------------------------------------------------
  // Planned items
  // ---------------------------------------------------------------------------
  // Every item takes one address phase. An item with sel low goes to another
  // slave, whose data phase lasts stall + 1 cycles with hready driven here.
  logic [31:0] plan_addr           [$];
  logic [ 1:0] plan_trans          [$];
  logic [ 2:0] plan_size           [$];
  logic [ 2:0] plan_burst          [$];
  logic        plan_write          [$];
  logic [31:0] plan_wdata          [$];
  logic        plan_sel            [$];
  int          plan_stall          [$];

  // ---------------------------------------------------------------------------
  // Results of the last execute, one entry per item
  // ---------------------------------------------------------------------------
  logic [31:0] item_data           [$];
  logic        item_resp           [$];
  int          item_cycles         [$];
  bit          item_error_ok       [$];
  bit          item_aborted        [$];

  // Data transfers only (NONSEQ or SEQ to this slave), in bus order
  logic [31:0] rd_addr             [$];
  logic [31:0] rd_data             [$];
  logic        rd_resp             [$];
  int          rd_cycles           [$];
  bit          rd_error_ok         [$];
  bit          aborted;

  int          protocol_errors = 0;

  // other-slave data phase
  logic        other_phase;
  logic        other_ready;

  assign hready = other_phase ? other_ready : hreadyout;

  initial begin
    hsel        = 1'b0;
    haddr       = '0;
    htrans      = TRANS_IDLE;
    hsize       = SIZE_WORD;
    hburst      = BURST_SINGLE;
    hprot       = 7'b0000011;
    hwrite      = 1'b0;
    hwdata      = '0;
    hmastlock   = 1'b0;
    hnonsec     = 1'b0;
    hexcl       = 1'b0;
    hmaster     = 4'd1;
    other_phase = 1'b0;
    other_ready = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Plan building
  // ---------------------------------------------------------------------------
  function automatic void clear_plan();
    plan_addr.delete();
    plan_trans.delete();
    plan_size.delete();
    plan_burst.delete();
    plan_write.delete();
    plan_wdata.delete();
    plan_sel.delete();
    plan_stall.delete();
  endfunction

  function automatic void add_item(
      input logic [31:0] addr, input logic [1:0] trans, input logic [2:0] size = SIZE_WORD,
      input logic [2:0] burst = BURST_SINGLE, input logic write = 1'b0,
      input logic [31:0] wdata = '0, input logic sel = 1'b1, input int stall = 0);
    plan_addr.push_back(addr);
    plan_trans.push_back(trans);
    plan_size.push_back(size);
    plan_burst.push_back(burst);
    plan_write.push_back(write);
    plan_wdata.push_back(wdata);
    plan_sel.push_back(sel);
    plan_stall.push_back(stall);
  endfunction

  function automatic int burst_beats(input logic [2:0] burst, input int incr_beats);
    case (burst)
      BURST_SINGLE: return 1;
      BURST_INCR: return incr_beats;
      BURST_WRAP4, BURST_INCR4: return 4;
      BURST_WRAP8, BURST_INCR8: return 8;
      default: return 16;
    endcase
  endfunction

  function automatic logic [31:0] beat_address(input logic [31:0] start, input logic [2:0] burst,
                                               input logic [2:0] size, input int beat);
    int unsigned bytes;
    int unsigned span;
    logic [31:0] base;
    bytes = 1 << size;
    case (burst)
      BURST_WRAP4, BURST_WRAP8, BURST_WRAP16: begin
        span = bytes * burst_beats(burst, 0);
        base = start & ~(span - 1);
        return base | ((start + beat * bytes) & (span - 1));
      end
      default: return start + beat * bytes;
    endcase
  endfunction

  // Adds one burst. busy_after >= 0 puts busy_cycles BUSY transfers after that
  // beat, each carrying the address of the next beat.
  function automatic void add_burst(input logic [31:0] addr, input logic [2:0] burst,
                                    input logic [2:0] size = SIZE_WORD, input int incr_beats = 4,
                                    input int busy_after = -1, input int busy_cycles = 0,
                                    input logic write = 1'b0);
    int beats;
    beats = burst_beats(burst, incr_beats);
    for (int beat = 0; beat < beats; beat++) begin
      add_item(beat_address(addr, burst, size, beat), beat == 0 ? TRANS_NONSEQ : TRANS_SEQ, size,
               burst, write, 32'(beat));
      if (beat == busy_after && beat + 1 < beats) begin
        for (int busy = 0; busy < busy_cycles; busy++) begin
          add_item(beat_address(addr, burst, size, beat + 1), TRANS_BUSY, size, burst, write);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline engine
  // ---------------------------------------------------------------------------
  task automatic to_low_phase();
    if (clk !== 1'b0) @(negedge clk);
  endtask

  task automatic drive_idle();
    hsel   = 1'b0;
    htrans = TRANS_IDLE;
    hwrite = 1'b0;
  endtask

  task automatic record(input int item, input logic [31:0] data, input logic resp, input int cycles,
                        input bit error_ok, input bit was_aborted);
    item_data[item]     = data;
    item_resp[item]     = resp;
    item_cycles[item]   = cycles;
    item_error_ok[item] = error_ok;
    item_aborted[item]  = was_aborted;
    if (plan_sel[item] && (plan_trans[item] == TRANS_NONSEQ || plan_trans[item] == TRANS_SEQ)) begin
      rd_addr.push_back(plan_addr[item]);
      rd_data.push_back(data);
      rd_resp.push_back(resp);
      rd_cycles.push_back(cycles);
      rd_error_ok.push_back(error_ok);
    end
  endtask

  // Runs the plan. Each item is presented until hready accepts it, so the
  // address and control of an item stay stable while an earlier data phase
  // is stretched. A reset at any rising edge aborts every item not finished.
  task automatic execute();
    int next_item;
    int data_item;
    int data_cycles;
    int stall_left;
    bit first_error_seen;
    int items;

    items = plan_addr.size();
    item_data.delete();
    item_resp.delete();
    item_cycles.delete();
    item_error_ok.delete();
    item_aborted.delete();
    rd_addr.delete();
    rd_data.delete();
    rd_resp.delete();
    rd_cycles.delete();
    rd_error_ok.delete();
    for (int item = 0; item < items; item++) begin
      item_data.push_back('x);
      item_resp.push_back(1'bx);
      item_cycles.push_back(-1);
      item_error_ok.push_back(1'b0);
      item_aborted.push_back(1'b0);
    end
    aborted          = 1'b0;
    next_item        = 0;
    data_item        = -1;
    data_cycles      = 0;
    stall_left       = 0;
    first_error_seen = 1'b0;

    to_low_phase();
    while (next_item < items || data_item >= 0) begin
      // address phase
      if (next_item < items) begin
        hsel   = plan_sel[next_item];
        haddr  = plan_addr[next_item];
        htrans = plan_trans[next_item];
        hsize  = plan_size[next_item];
        hburst = plan_burst[next_item];
        hwrite = plan_write[next_item];
      end else begin
        drive_idle();
      end

      // data phase
      if (data_item >= 0) begin
        hwdata      = plan_wdata[data_item];
        other_phase = !plan_sel[data_item];
        other_ready = (stall_left == 0);
      end else begin
        other_phase = 1'b0;
        other_ready = 1'b1;
      end

      @(posedge clk);

      if (rst_n !== 1'b1) begin
        if (data_item >= 0) record(data_item, 'x, 1'bx, -1, 1'b0, 1'b1);
        for (int item = next_item; item < items; item++) record(item, 'x, 1'bx, -1, 1'b0, 1'b1);
        aborted   = 1'b1;
        next_item = items;
        data_item = -1;
        @(negedge clk);
        drive_idle();
        other_phase = 1'b0;
        other_ready = 1'b1;
        break;
      end

      if (data_item >= 0) begin
        data_cycles++;
        if (!plan_sel[data_item]) begin
          if (stall_left == 0) begin
            record(data_item, 'x, 1'b0, data_cycles, 1'b0, 1'b0);
            data_item = -1;
          end else begin
            stall_left--;
          end
        end else if (hready === 1'b1) begin
          record(data_item, hrdata, hresp, data_cycles, first_error_seen && hresp === 1'b1, 1'b0);
          data_item = -1;
        end else if (hresp === 1'b1) begin
          first_error_seen = 1'b1;
        end else if (hready !== 1'b0) begin
          protocol_errors++;
          $display("[%0t] AHB ERROR hready unknown in a data phase", $time);
        end
      end

      // the address phase is taken only with hready high
      if (hready === 1'b1 && next_item < items) begin
        data_item        = next_item;
        data_cycles      = 0;
        stall_left       = plan_stall[next_item];
        first_error_seen = 1'b0;
        next_item++;
      end

      @(negedge clk);
    end
    drive_idle();
    other_phase = 1'b0;
    other_ready = 1'b1;
    clear_plan();
  endtask

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  // cycles is the data-phase length: 1 for a zero-wait transfer, -1 when a
  // reset aborted it.
  task automatic read(input logic [31:0] addr, input logic [2:0] size, output logic [31:0] data,
                      output logic resp, output int cycles);
    clear_plan();
    add_item(addr, TRANS_NONSEQ, size);
    execute();
    data   = item_data[0];
    resp   = item_resp[0];
    cycles = item_cycles[0];
  endtask

  task automatic read_word(input logic [31:0] addr, output logic [31:0] data);
    logic resp;
    int   cycles;
    read(addr, SIZE_WORD, data, resp, cycles);
  endtask

  task automatic write(input logic [31:0] addr, input logic [2:0] size, input logic [31:0] data,
                       output logic resp, output int cycles);
    clear_plan();
    add_item(addr, TRANS_NONSEQ, size, BURST_SINGLE, 1'b1, data);
    execute();
    resp   = item_resp[0];
    cycles = item_cycles[0];
  endtask

  // Per-beat results are left in rd_addr, rd_data, rd_resp and rd_cycles.
  task automatic burst_read(input logic [31:0] addr, input logic [2:0] burst,
                            input logic [2:0] size = SIZE_WORD, input int incr_beats = 4,
                            input int busy_after = -1, input int busy_cycles = 0);
    clear_plan();
    add_burst(addr, burst, size, incr_beats, busy_after, busy_cycles);
    execute();
  endtask

  // Back-to-back single reads with no idle cycle between them.
  task automatic read_stream(input logic [31:0] addrs[$]);
    clear_plan();
    foreach (addrs[index]) add_item(addrs[index], TRANS_NONSEQ);
    execute();
  endtask

  // IDLE transfers with hsel high. Each must get a zero-wait OKAY.
  task automatic idle(input int count, output bit ok);
    clear_plan();
    for (int index = 0; index < count; index++) add_item('0, TRANS_IDLE);
    execute();
    ok = !aborted;
    foreach (item_resp[index]) begin
      if (item_resp[index] !== 1'b0 || item_cycles[index] != 1) ok = 1'b0;
    end
  endtask

  // A transfer to another slave that stretches its data phase by stall
  // cycles, during which this slave sees hready low.
  task automatic other_slave(input logic [31:0] addr, input int stall);
    clear_plan();
    add_item(addr, TRANS_NONSEQ, SIZE_WORD, BURST_SINGLE, 1'b0, '0, 1'b0, stall);
    execute();
  endtask

endmodule
