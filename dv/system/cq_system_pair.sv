// ============================================================================
// cq_system_pair.sv : both decoders with frame-path gates
// ============================================================================

module cq_system_pair #(
    parameter integer D = 17
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // rounds to the Z-check decoder
    input  wire                         s_syn_z_tvalid,
    output wire                         s_syn_z_tready,
    input  wire [(D * D - 1) / 2 - 1:0] s_syn_z_tdata,
    input  wire                         s_syn_z_tuser,
    input  wire                         s_syn_z_tlast,
    // rounds to the X-check decoder
    input  wire                         s_syn_x_tvalid,
    output wire                         s_syn_x_tready,
    input  wire [(D * D - 1) / 2 - 1:0] s_syn_x_tdata,
    input  wire                         s_syn_x_tuser,
    input  wire                         s_syn_x_tlast,
    // frames after the gates
    output wire                         m_frame_z_tvalid,
    input  wire                         m_frame_z_tready,
    output wire [                 31:0] m_frame_z_tdata,
    output wire                         m_frame_z_tlast,
    output wire                         m_frame_x_tvalid,
    input  wire                         m_frame_x_tready,
    output wire [                 31:0] m_frame_x_tdata,
    output wire                         m_frame_x_tlast,
    // gates
    input  wire                         hold_frame_z,
    input  wire                         hold_frame_x,
    // decoder side of the frame streams
    output wire                         dec_frame_z_tvalid,
    output wire                         dec_frame_z_tready,
    output wire                         dec_frame_x_tvalid,
    output wire                         dec_frame_x_tready,
    // registers of the Z-check decoder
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
    // registers of the X-check decoder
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
  // Frame gates
  // ==========================================================================

  // A gate closes only while no beat waits at the sequencer, so the stream
  // into the sequencer keeps its valid high until the transfer.
  wire        frame_z_valid;
  wire [31:0] frame_z_data;
  wire        frame_z_last;
  wire        frame_x_valid;
  wire [31:0] frame_x_data;
  wire        frame_x_last;
  reg         wait_z_reg;
  reg         wait_x_reg;
  wire        gate_z;
  wire        gate_x;

  assign gate_z             = hold_frame_z & ~wait_z_reg;
  assign gate_x             = hold_frame_x & ~wait_x_reg;

  assign m_frame_z_tvalid   = frame_z_valid & ~gate_z;
  assign m_frame_z_tdata    = frame_z_data;
  assign m_frame_z_tlast    = frame_z_last;
  assign m_frame_x_tvalid   = frame_x_valid & ~gate_x;
  assign m_frame_x_tdata    = frame_x_data;
  assign m_frame_x_tlast    = frame_x_last;

  assign dec_frame_z_tvalid = frame_z_valid;
  assign dec_frame_z_tready = m_frame_z_tready & ~gate_z;
  assign dec_frame_x_tvalid = frame_x_valid;
  assign dec_frame_x_tready = m_frame_x_tready & ~gate_x;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_z_reg <= 1'b0;
      wait_x_reg <= 1'b0;
    end else begin
      wait_z_reg <= m_frame_z_tvalid & ~m_frame_z_tready;
      wait_x_reg <= m_frame_x_tvalid & ~m_frame_x_tready;
    end
  end

  // ==========================================================================
  // Decoders
  // ==========================================================================

  cq_decoder #(
      .D         (D),
      .CHECK_TYPE(0)
  ) u_decoder_z (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_syn_tvalid  (s_syn_z_tvalid),
      .s_syn_tready  (s_syn_z_tready),
      .s_syn_tdata   (s_syn_z_tdata),
      .s_syn_tuser   (s_syn_z_tuser),
      .s_syn_tlast   (s_syn_z_tlast),
      .m_frame_tvalid(frame_z_valid),
      .m_frame_tready(dec_frame_z_tready),
      .m_frame_tdata (frame_z_data),
      .m_frame_tlast (frame_z_last),
      .s_apb_psel    (s_apb_z_psel),
      .s_apb_penable (s_apb_z_penable),
      .s_apb_pwrite  (s_apb_z_pwrite),
      .s_apb_paddr   (s_apb_z_paddr),
      .s_apb_pwdata  (s_apb_z_pwdata),
      .s_apb_pstrb   (s_apb_z_pstrb),
      .s_apb_prdata  (s_apb_z_prdata),
      .s_apb_pready  (s_apb_z_pready),
      .s_apb_pslverr (s_apb_z_pslverr),
      .irq           (irq_z)
  );

  cq_decoder #(
      .D         (D),
      .CHECK_TYPE(1)
  ) u_decoder_x (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_syn_tvalid  (s_syn_x_tvalid),
      .s_syn_tready  (s_syn_x_tready),
      .s_syn_tdata   (s_syn_x_tdata),
      .s_syn_tuser   (s_syn_x_tuser),
      .s_syn_tlast   (s_syn_x_tlast),
      .m_frame_tvalid(frame_x_valid),
      .m_frame_tready(dec_frame_x_tready),
      .m_frame_tdata (frame_x_data),
      .m_frame_tlast (frame_x_last),
      .s_apb_psel    (s_apb_x_psel),
      .s_apb_penable (s_apb_x_penable),
      .s_apb_pwrite  (s_apb_x_pwrite),
      .s_apb_paddr   (s_apb_x_paddr),
      .s_apb_pwdata  (s_apb_x_pwdata),
      .s_apb_pstrb   (s_apb_x_pstrb),
      .s_apb_prdata  (s_apb_x_prdata),
      .s_apb_pready  (s_apb_x_pready),
      .s_apb_pslverr (s_apb_x_pslverr),
      .irq           (irq_x)
  );

endmodule
