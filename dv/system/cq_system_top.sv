// ============================================================================
// cq_system_top.sv : sequencer and both decoders on one clock
// ============================================================================

module cq_system_top #(
    parameter integer D             = 17,
    parameter integer NUM_FEEDLINES = 80
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // timed commands
    output wire                         m_cmd_tvalid,
    input  wire                         m_cmd_tready,
    output wire [                 63:0] m_cmd_tdata,
    // readout results
    input  wire                         s_meas_tvalid,
    output wire                         s_meas_tready,
    input  wire [                 31:0] s_meas_tdata,
    // experiment results
    output wire                         m_result_tvalid,
    input  wire                         m_result_tready,
    output wire [                 63:0] m_result_tdata,
    // frame gates
    input  wire                         hold_frame_z,
    input  wire                         hold_frame_x,
    // round streams
    output wire                         syn_z_tvalid,
    output wire                         syn_z_tready,
    output wire [(D * D - 1) / 2 - 1:0] syn_z_tdata,
    output wire                         syn_z_tuser,
    output wire                         syn_z_tlast,
    output wire                         syn_x_tvalid,
    output wire                         syn_x_tready,
    output wire [(D * D - 1) / 2 - 1:0] syn_x_tdata,
    output wire                         syn_x_tuser,
    output wire                         syn_x_tlast,
    // frame streams, sequencer side
    output wire                         frame_z_tvalid,
    output wire                         frame_z_tready,
    output wire [                 31:0] frame_z_tdata,
    output wire                         frame_z_tlast,
    output wire                         frame_x_tvalid,
    output wire                         frame_x_tready,
    output wire [                 31:0] frame_x_tdata,
    output wire                         frame_x_tlast,
    // frame streams, decoder side
    output wire                         dec_frame_z_tvalid,
    output wire                         dec_frame_z_tready,
    output wire                         dec_frame_x_tvalid,
    output wire                         dec_frame_x_tready,
    // sequencer registers
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [                 11:0] s_apb_paddr,
    input  wire [                 31:0] s_apb_pwdata,
    input  wire [                  3:0] s_apb_pstrb,
    output wire [                 31:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire                         irq,
    // Z-check decoder registers
    input  wire                         s_apb_z_psel,
    input  wire                         s_apb_z_penable,
    input  wire                         s_apb_z_pwrite,
    input  wire [                 11:0] s_apb_z_paddr,
    input  wire [                 31:0] s_apb_z_pwdata,
    input  wire [                  3:0] s_apb_z_pstrb,
    output wire [                 31:0] s_apb_z_prdata,
    output wire                         s_apb_z_pready,
    output wire                         s_apb_z_pslverr,
    output wire                         irq_z,
    // X-check decoder registers
    input  wire                         s_apb_x_psel,
    input  wire                         s_apb_x_penable,
    input  wire                         s_apb_x_pwrite,
    input  wire [                 11:0] s_apb_x_paddr,
    input  wire [                 31:0] s_apb_x_pwdata,
    input  wire [                  3:0] s_apb_x_pstrb,
    output wire [                 31:0] s_apb_x_prdata,
    output wire                         s_apb_x_pready,
    output wire                         s_apb_x_pslverr,
    output wire                         irq_x
);

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  cq_sequencer #(
      .D            (D),
      .NUM_FEEDLINES(NUM_FEEDLINES)
  ) u_sequencer (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_cmd_tvalid    (m_cmd_tvalid),
      .m_cmd_tready    (m_cmd_tready),
      .m_cmd_tdata     (m_cmd_tdata),
      .s_meas_tvalid   (s_meas_tvalid),
      .s_meas_tready   (s_meas_tready),
      .s_meas_tdata    (s_meas_tdata),
      .m_syn_x_tvalid  (syn_x_tvalid),
      .m_syn_x_tready  (syn_x_tready),
      .m_syn_x_tdata   (syn_x_tdata),
      .m_syn_x_tuser   (syn_x_tuser),
      .m_syn_x_tlast   (syn_x_tlast),
      .m_syn_z_tvalid  (syn_z_tvalid),
      .m_syn_z_tready  (syn_z_tready),
      .m_syn_z_tdata   (syn_z_tdata),
      .m_syn_z_tuser   (syn_z_tuser),
      .m_syn_z_tlast   (syn_z_tlast),
      .s_frame_x_tvalid(frame_x_tvalid),
      .s_frame_x_tready(frame_x_tready),
      .s_frame_x_tdata (frame_x_tdata),
      .s_frame_x_tlast (frame_x_tlast),
      .s_frame_z_tvalid(frame_z_tvalid),
      .s_frame_z_tready(frame_z_tready),
      .s_frame_z_tdata (frame_z_tdata),
      .s_frame_z_tlast (frame_z_tlast),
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

  // ==========================================================================
  // Decoders
  // ==========================================================================

  cq_system_pair #(
      .D(D)
  ) u_pair (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_syn_z_tvalid    (syn_z_tvalid),
      .s_syn_z_tready    (syn_z_tready),
      .s_syn_z_tdata     (syn_z_tdata),
      .s_syn_z_tuser     (syn_z_tuser),
      .s_syn_z_tlast     (syn_z_tlast),
      .s_syn_x_tvalid    (syn_x_tvalid),
      .s_syn_x_tready    (syn_x_tready),
      .s_syn_x_tdata     (syn_x_tdata),
      .s_syn_x_tuser     (syn_x_tuser),
      .s_syn_x_tlast     (syn_x_tlast),
      .m_frame_z_tvalid  (frame_z_tvalid),
      .m_frame_z_tready  (frame_z_tready),
      .m_frame_z_tdata   (frame_z_tdata),
      .m_frame_z_tlast   (frame_z_tlast),
      .m_frame_x_tvalid  (frame_x_tvalid),
      .m_frame_x_tready  (frame_x_tready),
      .m_frame_x_tdata   (frame_x_tdata),
      .m_frame_x_tlast   (frame_x_tlast),
      .hold_frame_z      (hold_frame_z),
      .hold_frame_x      (hold_frame_x),
      .dec_frame_z_tvalid(dec_frame_z_tvalid),
      .dec_frame_z_tready(dec_frame_z_tready),
      .dec_frame_x_tvalid(dec_frame_x_tvalid),
      .dec_frame_x_tready(dec_frame_x_tready),
      .s_apb_z_psel      (s_apb_z_psel),
      .s_apb_z_penable   (s_apb_z_penable),
      .s_apb_z_pwrite    (s_apb_z_pwrite),
      .s_apb_z_paddr     (s_apb_z_paddr),
      .s_apb_z_pwdata    (s_apb_z_pwdata),
      .s_apb_z_pstrb     (s_apb_z_pstrb),
      .s_apb_z_prdata    (s_apb_z_prdata),
      .s_apb_z_pready    (s_apb_z_pready),
      .s_apb_z_pslverr   (s_apb_z_pslverr),
      .irq_z             (irq_z),
      .s_apb_x_psel      (s_apb_x_psel),
      .s_apb_x_penable   (s_apb_x_penable),
      .s_apb_x_pwrite    (s_apb_x_pwrite),
      .s_apb_x_paddr     (s_apb_x_paddr),
      .s_apb_x_pwdata    (s_apb_x_pwdata),
      .s_apb_x_pstrb     (s_apb_x_pstrb),
      .s_apb_x_prdata    (s_apb_x_prdata),
      .s_apb_x_pready    (s_apb_x_pready),
      .s_apb_x_pslverr   (s_apb_x_pslverr),
      .irq_x             (irq_x)
  );

endmodule
