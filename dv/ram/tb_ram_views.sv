// ============================================================================
// tb_ram_views.sv : ASAP7 RAM views against held-read behaviour
// ============================================================================

module tb_ram_views;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam integer ONE_WIDTH = 18;
  localparam integer ONE_DEPTH = 7344;
  localparam integer ONE_ADDR_W = $clog2(ONE_DEPTH);
  localparam integer TWO_WIDTH = 52;
  localparam integer TWO_DEPTH = 256;
  localparam integer TWO_ADDR_W = $clog2(TWO_DEPTH);
  localparam integer CYCLES = 200000;

  // ==========================================================================
  // Devices
  // ==========================================================================
  reg                   clk;
  reg                   one_en;
  reg                   one_we;
  reg  [ONE_ADDR_W-1:0] one_addr;
  reg  [ ONE_WIDTH-1:0] one_wdata;
  wire [ ONE_WIDTH-1:0] one_rdata;
  reg                   two_re;
  reg  [TWO_ADDR_W-1:0] two_raddr;
  wire [ TWO_WIDTH-1:0] two_rdata;
  reg                   two_we;
  reg  [TWO_ADDR_W-1:0] two_waddr;
  reg  [ TWO_WIDTH-1:0] two_wdata;

  cq_ram_1rw #(
      .WIDTH(ONE_WIDTH),
      .DEPTH(ONE_DEPTH)
  ) u_one_port (
      .clk  (clk),
      .en   (one_en),
      .we   (one_we),
      .addr (one_addr),
      .wdata(one_wdata),
      .rdata(one_rdata)
  );

  cq_ram_1r1w #(
      .WIDTH(TWO_WIDTH),
      .DEPTH(TWO_DEPTH)
  ) u_two_port (
      .clk  (clk),
      .re   (two_re),
      .raddr(two_raddr),
      .rdata(two_rdata),
      .we   (two_we),
      .waddr(two_waddr),
      .wdata(two_wdata)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  reg     [ONE_WIDTH-1:0] one_mem      [0:ONE_DEPTH-1];
  reg     [TWO_WIDTH-1:0] two_mem      [0:TWO_DEPTH-1];
  reg     [ONE_WIDTH-1:0] one_expect;
  reg     [TWO_WIDTH-1:0] two_expect;
  reg                     one_known;
  reg                     two_known;
  integer                 errors;
  integer                 cycle;
  integer                 entry;

  // Reads are spread over the rows of the view, and a third of the cycles
  // are idle, so held data is checked across writes and idle cycles.
  task automatic drive;
    integer pick;
    begin
      pick      = $urandom % 3;
      one_en    = (pick != 0);
      one_we    = (pick == 2);
      one_addr  = ONE_ADDR_W'($urandom % ONE_DEPTH);
      one_wdata = ONE_WIDTH'($urandom);
      two_re    = ($urandom % 3) == 0;
      two_raddr = TWO_ADDR_W'($urandom);
      two_we    = ($urandom % 2) == 0;
      two_waddr = TWO_ADDR_W'($urandom);
      two_wdata = {20'($urandom), 32'($urandom)};
    end
  endtask

  initial begin
    clk       = 1'b0;
    errors    = 0;
    one_known = 1'b0;
    two_known = 1'b0;
    for (entry = 0; entry < ONE_DEPTH; entry = entry + 1) one_mem[entry] = '0;
    for (entry = 0; entry < TWO_DEPTH; entry = entry + 1) two_mem[entry] = '0;

    // fill
    for (entry = 0; entry < ONE_DEPTH; entry = entry + 1) begin
      one_en    = 1'b1;
      one_we    = 1'b1;
      one_addr  = ONE_ADDR_W'(entry);
      one_wdata = '0;
      two_re    = 1'b0;
      two_we    = (entry < TWO_DEPTH);
      two_waddr = TWO_ADDR_W'(entry);
      two_wdata = '0;
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end

    // random traffic
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      drive();
      #1 clk = 1'b1;
      if (one_en && !one_we) begin
        one_expect = one_mem[one_addr];
        one_known  = 1'b1;
      end
      if (one_en && one_we) one_mem[one_addr] = one_wdata;
      if (two_re) begin
        two_expect = two_mem[two_raddr];
        two_known  = 1'b1;
      end
      if (two_we) two_mem[two_waddr] = two_wdata;
      #1 clk = 1'b0;
      if (one_known && one_rdata !== one_expect) begin
        errors = errors + 1;
        if (errors < 10) $display("one-port cycle %0d: got %h, expected %h", cycle, one_rdata, one_expect);
      end
      if (two_known && two_rdata !== two_expect) begin
        errors = errors + 1;
        if (errors < 10) $display("1r1w cycle %0d: got %h, expected %h", cycle, two_rdata, two_expect);
      end
    end

    if (errors != 0) begin
      $display("FAIL ram_views: %0d mismatches over %0d cycles", errors, CYCLES);
      $display("0 passed, 1 failed");
      $error("RAM views");
    end else begin
      $display("PASS ram_views: %0d cycles, read data held across writes and idle cycles", CYCLES);
      $display("1 passed, 0 failed");
    end
    $finish;
  end

endmodule
