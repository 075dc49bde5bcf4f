// ============================================================================
// tb_gate_reset_seq.sv : sequencer netlist leaves reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_reset_seq;

  localparam integer NUM_STABS    = 144;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES  = 64;
  localparam real    HALF_PERIOD  = 1.25;

  reg                  clk;
  reg                  rst_n;
  reg                  m_cmd_tready;
  reg                  s_meas_tvalid;
  reg  [         31:0] s_meas_tdata;
  reg                  m_syn_x_tready;
  reg                  m_syn_z_tready;
  reg                  s_frame_x_tvalid;
  reg  [         31:0] s_frame_x_tdata;
  reg                  s_frame_x_tlast;
  reg                  s_frame_z_tvalid;
  reg  [         31:0] s_frame_z_tdata;
  reg                  s_frame_z_tlast;
  reg                  m_result_tready;
  reg                  s_apb_psel;
  reg                  s_apb_penable;
  reg                  s_apb_pwrite;
  reg  [         11:0] s_apb_paddr;
  reg  [         31:0] s_apb_pwdata;
  reg  [          3:0] s_apb_pstrb;
  wire                 m_cmd_tvalid;
  wire [         63:0] m_cmd_tdata;
  wire                 s_meas_tready;
  wire                 m_syn_x_tvalid;
  wire [NUM_STABS-1:0] m_syn_x_tdata;
  wire                 m_syn_x_tuser;
  wire                 m_syn_x_tlast;
  wire                 m_syn_z_tvalid;
  wire [NUM_STABS-1:0] m_syn_z_tdata;
  wire                 m_syn_z_tuser;
  wire                 m_syn_z_tlast;
  wire                 s_frame_x_tready;
  wire                 s_frame_z_tready;
  wire                 m_result_tvalid;
  wire [         63:0] m_result_tdata;
  wire [         31:0] s_apb_prdata;
  wire                 s_apb_pready;
  wire                 s_apb_pslverr;
  wire                 irq;

  integer cycle;
  integer errors;

  cq_sequencer u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_cmd_tvalid    (m_cmd_tvalid),
      .m_cmd_tready    (m_cmd_tready),
      .m_cmd_tdata     (m_cmd_tdata),
      .s_meas_tvalid   (s_meas_tvalid),
      .s_meas_tready   (s_meas_tready),
      .s_meas_tdata    (s_meas_tdata),
      .m_syn_x_tvalid  (m_syn_x_tvalid),
      .m_syn_x_tready  (m_syn_x_tready),
      .m_syn_x_tdata   (m_syn_x_tdata),
      .m_syn_x_tuser   (m_syn_x_tuser),
      .m_syn_x_tlast   (m_syn_x_tlast),
      .m_syn_z_tvalid  (m_syn_z_tvalid),
      .m_syn_z_tready  (m_syn_z_tready),
      .m_syn_z_tdata   (m_syn_z_tdata),
      .m_syn_z_tuser   (m_syn_z_tuser),
      .m_syn_z_tlast   (m_syn_z_tlast),
      .s_frame_x_tvalid(s_frame_x_tvalid),
      .s_frame_x_tready(s_frame_x_tready),
      .s_frame_x_tdata (s_frame_x_tdata),
      .s_frame_x_tlast (s_frame_x_tlast),
      .s_frame_z_tvalid(s_frame_z_tvalid),
      .s_frame_z_tready(s_frame_z_tready),
      .s_frame_z_tdata (s_frame_z_tdata),
      .s_frame_z_tlast (s_frame_z_tlast),
      .m_result_tvalid (m_result_tvalid),
      .m_result_tready (m_result_tready),
      .m_result_tdata  (m_result_tdata),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq)
  );

  // --------------------------------------------------------------------------
  // Clock and idle inputs
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    rst_n            = 1'b0;
    m_cmd_tready     = 1'b1;
    s_meas_tvalid    = 1'b0;
    s_meas_tdata     = 32'd0;
    m_syn_x_tready   = 1'b1;
    m_syn_z_tready   = 1'b1;
    s_frame_x_tvalid = 1'b0;
    s_frame_x_tdata  = 32'd0;
    s_frame_x_tlast  = 1'b0;
    s_frame_z_tvalid = 1'b0;
    s_frame_z_tdata  = 32'd0;
    s_frame_z_tlast  = 1'b0;
    m_result_tready  = 1'b1;
    s_apb_psel       = 1'b0;
    s_apb_penable    = 1'b0;
    s_apb_pwrite     = 1'b0;
    s_apb_paddr      = 12'd0;
    s_apb_pwdata     = 32'd0;
    s_apb_pstrb      = 4'd0;
  end

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Sampled just before each rising edge, from the last reset cycle on
  task check_outputs;
    begin
      if ($isunknown({m_cmd_tvalid, s_meas_tready, m_syn_x_tvalid, m_syn_z_tvalid, s_frame_x_tready,
                      s_frame_z_tready, m_result_tvalid, s_apb_pready, s_apb_pslverr, irq})) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: m_cmd_tvalid %b s_meas_tready %b m_syn_x_tvalid %b m_syn_z_tvalid %b",
                 cycle, m_cmd_tvalid, s_meas_tready, m_syn_x_tvalid, m_syn_z_tvalid);
        $display("  s_frame_x_tready %b s_frame_z_tready %b m_result_tvalid %b", s_frame_x_tready,
                 s_frame_z_tready, m_result_tvalid);
        $display("  s_apb_pready %b s_apb_pslverr %b irq %b", s_apb_pready, s_apb_pslverr, irq);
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
      $display("PASS gate_reset_seq: control outputs known from the last reset cycle through %0d idle cycles",
               IDLE_CYCLES);
    end else begin
      $error("gate_reset_seq: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
