// =============================================================================
// tqm_xreset_tb.sv : control outputs known after reset from X
// =============================================================================

module tqm_xreset_tb;

  // ---------------------------------------------------------------------------
  // Run lengths
  // ---------------------------------------------------------------------------
  // One rising edge with rst_n low is the whole reset of the Interface
  // Specification, so the shortest reset is the one tested.
  localparam int ResetCycles = 1;
  localparam int IdleCycles = 300;
  localparam int GapCycles = 8;
  localparam int RunCycles = 3000;
  localparam int SamplePeriod = 24;  // 20 Msps at 480 MHz
  localparam int ReadyTimeout = 16;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrChEnable = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrIrqSet = 12'h018;
  localparam logic [11:0] AddrDisCount = 12'h01C;
  localparam logic [11:0] AddrMode0 = 12'h400;
  localparam logic [11:0] AddrState0 = 12'h800;
  localparam logic [11:0] AddrUnmapped = 12'h0FC;

  localparam logic [31:0] IdValue = 32'h5451_414D;
  localparam logic [31:0] ModeReset = 32'h1620_0404;
  localparam logic [31:0] ModeQam64 = 32'h0000_0402;
  localparam logic [31:0] IrqCauseTest = 32'h0000_0001;

  // ---------------------------------------------------------------------------
  // Clock and ports
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [23:0] s_axis_tdata;
  logic [ 3:0] s_axis_tid;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [39:0] m_axis_tdata;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  always #1 clk = ~clk;

  tqm_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tid   (s_axis_tid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  // Inputs change and outputs are sampled at the falling edge, so the netlist
  // needs no delays. The check starts at the first falling edge, which comes
  // after the reset edge.
  logic checking = 1'b0;
  int   checked_cycles = 0;
  int   errors = 0;
  int   beats = 0;
  int   reads = 0;

  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if ($isunknown({s_axis_tready, m_axis_tvalid, pready, pslverr, irq})) begin
        errors++;
        $error("cycle %0d: tready %b tvalid %b pready %b pslverr %b irq %b", checked_cycles,
               s_axis_tready, m_axis_tvalid, pready, pslverr, irq);
      end
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) beats++;
    end
  end

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  logic stream_on = 1'b0;
  logic stream_one_channel = 1'b0;
  int   sample_phase = 0;

  // A fed channel gets the highest sample rate of the specification, while
  // beats for disabled channels come at random up to one per cycle.
  always @(negedge clk) begin
    sample_phase <= (sample_phase + 1) % SamplePeriod;
    s_axis_tvalid <= stream_on && (stream_one_channel ? sample_phase == 0 : $urandom_range(3) != 0);
    s_axis_tdata <= $urandom();
    s_axis_tid <= stream_one_channel ? 4'd0 : 4'($urandom_range(15));
    m_axis_tready <= ($urandom_range(7) != 0);
  end

  // ---------------------------------------------------------------------------
  // APB accesses
  // ---------------------------------------------------------------------------
  // The access must complete with known PREADY within ReadyTimeout cycles, and
  // PRDATA and PSLVERR are judged in the cycle that completes it.
  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error);
    int waits;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    @(negedge clk);
    waits = 0;
    while (pready !== 1'b1 && waits < ReadyTimeout) begin
      @(negedge clk);
      waits++;
    end
    if (pready !== 1'b1) begin
      errors++;
      $error("access to 0x%03h did not complete", address);
    end
    if (!write && $isunknown(prdata)) begin
      errors++;
      $error("read of 0x%03h returned %h", address, prdata);
    end
    read_data = prdata;
    error = pslverr;
    if (!write) reads++;
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (GapCycles) @(negedge clk);
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] value,
                             input logic want_error);
    logic [31:0] data;
    logic error;
    apb(1'b0, address, '0, data, error);
    if (data !== value || error !== want_error) begin
      errors++;
      $error("read of 0x%03h: %h error %b, expected %h error %b", address, data, error, value,
             want_error);
    end
  endtask

  task automatic write_word(input logic [11:0] address, input logic [31:0] value,
                            input logic want_error);
    logic [31:0] data;
    logic error;
    apb(1'b1, address, value, data, error);
    if (error !== want_error) begin
      errors++;
      $error("write of 0x%03h: error %b, expected %b", address, error, want_error);
    end
  endtask

  task automatic read_known(input logic [11:0] address);
    logic [31:0] data;
    logic error;
    apb(1'b0, address, '0, data, error);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tid    = '0;
    m_axis_tready = 1'b0;

    // Reset
    repeat (ResetCycles) @(posedge clk);
    checking = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    // Idle with beats for disabled channels
    stream_on = 1'b1;
    repeat (IdleCycles) @(negedge clk);

    // Register accesses
    expect_read(AddrId, IdValue, 1'b0);
    read_known(AddrBuild);
    read_known(AddrDisCount);
    expect_read(AddrMode0, ModeReset, 1'b0);
    write_word(AddrMode0, ModeQam64, 1'b0);
    expect_read(AddrMode0, ModeQam64, 1'b0);
    write_word(AddrId, 32'h0, 1'b1);
    expect_read(AddrUnmapped, 32'h0, 1'b1);
    write_word(AddrIrqEnable, IrqCauseTest, 1'b0);
    write_word(AddrIrqSet, IrqCauseTest, 1'b0);
    if (irq !== 1'b1) begin
      errors++;
      $error("irq %b after a set cause", irq);
    end
    write_word(AddrIrqStatus, IrqCauseTest, 1'b0);
    if (irq !== 1'b0) begin
      errors++;
      $error("irq %b after the cause was cleared", irq);
    end
    repeat (IdleCycles) @(negedge clk);

    // One channel enabled and fed
    stream_one_channel = 1'b1;
    write_word(AddrChEnable, 32'h1, 1'b0);
    repeat (RunCycles) @(negedge clk);
    read_known(AddrState0);
    write_word(AddrChEnable, 32'h0, 1'b0);
    stream_on = 1'b0;
    repeat (IdleCycles) @(negedge clk);

    $display("checked %0d cycles, %0d reads, %0d output beats", checked_cycles, reads, beats);
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
