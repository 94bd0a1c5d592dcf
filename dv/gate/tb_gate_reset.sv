// =============================================================================
// tb_gate_reset.sv : gate-level netlist leaves reset with known outputs
// =============================================================================

module tb_gate_reset;

  // ---------------------------------------------------------------------------
  // Sizes and timing
  // ---------------------------------------------------------------------------
  localparam int unsigned BANKS = 2;
  localparam int unsigned MADDR_W = 18;
  localparam int unsigned CODE_W = 137;
  localparam int unsigned REF_W = 8;

  localparam realtime CLK_PERIOD = 2.353ns;
  localparam realtime TCK_PERIOD = 20ns;
  // Reset covers five TCK edges, so the test access port is reset as well.
  localparam int unsigned RESET_CYCLES = 48;
  localparam int unsigned FIRST_CHECKED = 2;
  localparam int unsigned AFTER_CYCLES = 16;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     tck;
  logic                     trst_n;

  logic                     hreadyout;
  logic                     hresp;
  logic [             31:0] hrdata;
  logic                     hexokay;
  logic                     pready;
  logic [             31:0] prdata;
  logic                     pslverr;
  logic                     tdo;
  logic                     tdo_en;

  logic [        BANKS-1:0] fm_rd_strobe;
  logic [BANKS*MADDR_W-1:0] fm_addr;
  logic [ BANKS*CODE_W-1:0] fm_rdata;
  logic [  BANKS*REF_W-1:0] fm_ref_code;
  logic [        BANKS-1:0] fm_settle_done;
  logic [        BANKS-1:0] fm_hv_req;
  logic [        BANKS-1:0] fm_hv_mode;
  logic [        BANKS-1:0] fm_hv_ready;
  logic [        BANKS-1:0] fm_prog_en;
  logic [ BANKS*CODE_W-1:0] fm_prog_mask;
  logic [        BANKS-1:0] fm_erase_en;
  logic                     irq;
  logic [        BANKS-1:0] bank_ready;
  logic [              7:0] temp_code;
  logic                     temp_valid;

  // idle macro: erased array, settled reference, no high voltage
  assign fm_rdata       = '1;
  assign fm_settle_done = '1;
  assign fm_hv_ready    = '0;

  // sensor silent
  assign temp_code      = 8'd100;
  assign temp_valid     = 1'b0;

  cbr_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hsel          (1'b0),
      .haddr         (32'h0),
      .htrans        (2'b00),
      .hsize         (3'b010),
      .hburst        (3'b000),
      .hprot         (7'h03),
      .hwrite        (1'b0),
      .hwdata        (32'h0),
      .hmastlock     (1'b0),
      .hnonsec       (1'b0),
      .hexcl         (1'b0),
      .hmaster       (4'h0),
      .hready        (1'b1),
      .hreadyout     (hreadyout),
      .hresp         (hresp),
      .hrdata        (hrdata),
      .hexokay       (hexokay),
      .psel          (1'b0),
      .penable       (1'b0),
      .paddr         (12'h0),
      .pwrite        (1'b0),
      .pwdata        (32'h0),
      .pstrb         (4'h0),
      .pprot         (3'b000),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (1'b1),
      .tdi           (1'b0),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .fm_rd_strobe  (fm_rd_strobe),
      .fm_addr       (fm_addr),
      .fm_rdata      (fm_rdata),
      .fm_ref_code   (fm_ref_code),
      .fm_settle_done(fm_settle_done),
      .fm_hv_req     (fm_hv_req),
      .fm_hv_mode    (fm_hv_mode),
      .fm_hv_ready   (fm_hv_ready),
      .fm_prog_en    (fm_prog_en),
      .fm_prog_mask  (fm_prog_mask),
      .fm_erase_en   (fm_erase_en),
      .temp_code     (temp_code),
      .temp_valid    (temp_valid),
      .irq           (irq),
      .bank_ready    (bank_ready)
  );

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #(TCK_PERIOD / 2) tck = ~tck;
  end

  // ---------------------------------------------------------------------------
  // Control output check
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check_known(input string phase, input int unsigned cycle);
    logic [12:0] unknown;
    unknown = {
      $isunknown(hreadyout),
      $isunknown(hresp),
      $isunknown(hexokay),
      $isunknown(pready),
      $isunknown(pslverr),
      $isunknown(irq),
      $isunknown(bank_ready),
      $isunknown(fm_rd_strobe),
      $isunknown(fm_hv_req),
      $isunknown(fm_prog_en),
      $isunknown(fm_erase_en),
      $isunknown(tdo),
      $isunknown(tdo_en)
    };
    checks++;
    if (unknown != '0) begin
      errors++;
      $error(
          "%s cycle %0d: unknown control outputs hreadyout=%b hresp=%b hexokay=%b pready=%b pslverr=%b irq=%b bank_ready=%b fm_rd_strobe=%b fm_hv_req=%b fm_prog_en=%b fm_erase_en=%b tdo=%b tdo_en=%b",
          phase, cycle, hreadyout, hresp, hexokay, pready, pslverr, irq, bank_ready, fm_rd_strobe,
          fm_hv_req, fm_prog_en, fm_erase_en, tdo, tdo_en);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Both resets are held from time zero, so every register starts at X and
  // only the reset can make the outputs known.
  initial begin
    rst_n  = 1'b0;
    trst_n = 1'b0;

    for (int unsigned cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      if (cycle >= FIRST_CHECKED) check_known("reset", cycle);
    end

    @(posedge clk);
    rst_n  <= 1'b1;
    trst_n <= 1'b1;

    for (int unsigned cycle = 1; cycle <= AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
      @(posedge clk);
    end

    if (errors == 0 && checks == (RESET_CYCLES - FIRST_CHECKED + 1) + AFTER_CYCLES) begin
      $display("TEST PASSED gate_reset checks=%0d", checks);
    end else begin
      $error("TEST FAILED gate_reset errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
