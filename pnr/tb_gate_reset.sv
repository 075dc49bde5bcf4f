// ============================================================================
// tb_gate_reset.sv : decoder netlist leaves reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam integer NUM_STABS    = 144;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES  = 64;
  localparam real    HALF_PERIOD  = 1.25;

  reg                  clk;
  reg                  rst_n;
  reg                  s_syn_tvalid;
  reg  [NUM_STABS-1:0] s_syn_tdata;
  reg                  s_syn_tuser;
  reg                  s_syn_tlast;
  reg                  m_frame_tready;
  reg                  s_apb_psel;
  reg                  s_apb_penable;
  reg                  s_apb_pwrite;
  reg  [         11:0] s_apb_paddr;
  reg  [         31:0] s_apb_pwdata;
  reg  [          3:0] s_apb_pstrb;
  wire                 s_syn_tready;
  wire                 m_frame_tvalid;
  wire [         31:0] m_frame_tdata;
  wire                 m_frame_tlast;
  wire [         31:0] s_apb_prdata;
  wire                 s_apb_pready;
  wire                 s_apb_pslverr;
  wire                 irq;

  integer cycle;
  integer errors;

  cq_decoder u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_syn_tvalid  (s_syn_tvalid),
      .s_syn_tready  (s_syn_tready),
      .s_syn_tdata   (s_syn_tdata),
      .s_syn_tuser   (s_syn_tuser),
      .s_syn_tlast   (s_syn_tlast),
      .m_frame_tvalid(m_frame_tvalid),
      .m_frame_tready(m_frame_tready),
      .m_frame_tdata (m_frame_tdata),
      .m_frame_tlast (m_frame_tlast),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  // --------------------------------------------------------------------------
  // Clock and idle inputs
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    rst_n          = 1'b0;
    s_syn_tvalid   = 1'b0;
    s_syn_tdata    = {NUM_STABS{1'b0}};
    s_syn_tuser    = 1'b0;
    s_syn_tlast    = 1'b0;
    m_frame_tready = 1'b1;
    s_apb_psel     = 1'b0;
    s_apb_penable  = 1'b0;
    s_apb_pwrite   = 1'b0;
    s_apb_paddr    = 12'd0;
    s_apb_pwdata   = 32'd0;
    s_apb_pstrb    = 4'd0;
  end

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Sampled just before each rising edge, from the last reset cycle on
  task check_outputs;
    begin
      if ($isunknown({s_syn_tready, m_frame_tvalid, m_frame_tlast, s_apb_pready, s_apb_pslverr, irq})) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: s_syn_tready %b m_frame_tvalid %b m_frame_tlast %b s_apb_pready %b s_apb_pslverr %b irq %b",
                 cycle, s_syn_tready, m_frame_tvalid, m_frame_tlast, s_apb_pready, s_apb_pslverr, irq);
      end
    end
  endtask

  initial begin
    errors = 0;
    for (cycle = 0; cycle < RESET_CYCLES + IDLE_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #(HALF_PERIOD);
      if (cycle >= RESET_CYCLES - 1) check_outputs();
      if (cycle == RESET_CYCLES - 1) rst_n = 1'b1;
    end

    if (errors == 0) begin
      $display("PASS gate_reset: control outputs known from the last reset cycle through %0d idle cycles", IDLE_CYCLES);
    end else begin
      $error("gate_reset: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
