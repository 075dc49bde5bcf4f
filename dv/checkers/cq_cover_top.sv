// ============================================================================
// cq_cover_top.sv : test plan cover points on the decoder ports
// ============================================================================

module cq_cover_top #(
    parameter int D           = 17,
    parameter int NUM_ENGINES = 4,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_syn_tvalid,
    input logic        s_syn_tready,
    input logic        s_syn_tuser,
    input logic        s_syn_tlast,
    input logic        m_frame_tvalid,
    input logic        m_frame_tready,
    input logic        m_frame_tlast,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq
);

`include "cq_defs.vh"

  localparam logic [11:0] ADDR_CTRL    = 12'h008;
  localparam logic [11:0] ADDR_WEIGHTS = 12'h00C;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Port events
  // ==========================================================================
  logic syn_taken, syn_final, frame_taken, apb_write_done;
  assign syn_taken      = rst_n && s_syn_tvalid && s_syn_tready;
  assign syn_final      = s_syn_tuser || s_syn_tlast;
  assign frame_taken    = rst_n && m_frame_tvalid && m_frame_tready;
  assign apb_write_done = rst_n && s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready && !s_apb_pslverr;

  // ==========================================================================
  // Tracking
  // ==========================================================================
  logic       rst_n_q, irq_q, in_experiment, frame_busy_q, apb_busy_q, syn_busy_q;
  logic [7:0] beat_index;

  always_ff @(posedge clk) begin
    rst_n_q      <= rst_n;
    irq_q        <= irq;
    frame_busy_q <= m_frame_tvalid;
    apb_busy_q   <= s_apb_psel;
    syn_busy_q   <= in_experiment;
    if (!rst_n) begin
      in_experiment <= 1'b0;
      beat_index    <= '0;
    end else begin
      if (syn_taken) in_experiment <= !syn_final;
      if (frame_taken) beat_index <= m_frame_tlast ? '0 : beat_index + 8'd1;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  c_beat_offered_in_reset :
  cover property (!rst_n && s_syn_tvalid);

  c_beat_first_cycle_after_reset :
  cover property (rst_n && !rst_n_q && syn_taken);

  c_reset_frame_out_busy :
  cover property (!rst_n && rst_n_q && frame_busy_q);

  c_reset_apb_busy :
  cover property (!rst_n && rst_n_q && apb_busy_q);

  c_reset_mid_experiment :
  cover property (!rst_n && rst_n_q && syn_busy_q);

  // ==========================================================================
  // Syndrome input
  // ==========================================================================
  c_protocol_tuser_only :
  cover property (syn_taken && s_syn_tuser && !s_syn_tlast);

  c_protocol_tlast_only :
  cover property (syn_taken && s_syn_tlast && !s_syn_tuser);

  c_single_round_experiment :
  cover property (syn_taken && syn_final && !in_experiment);

  // ==========================================================================
  // Frame output, stalled on every beat of a segment
  // ==========================================================================
  // One property per beat, because Verilator merges the copies of a
  // generate loop into one cover point. Beats past FRAME_BEATS never occur.
  logic frame_stall;
  assign frame_stall = rst_n && m_frame_tvalid && !m_frame_tready;

  c_frame_stall_beat0 :
  cover property (frame_stall && beat_index == 8'd0);

  c_frame_stall_beat1 :
  cover property (frame_stall && beat_index == 8'd1);

  c_frame_stall_beat2 :
  cover property (frame_stall && beat_index == 8'd2);

  c_frame_stall_beat3 :
  cover property (frame_stall && beat_index == 8'd3);

  c_frame_stall_beat4 :
  cover property (frame_stall && beat_index == 8'd4);

  c_frame_stall_beat5 :
  cover property (frame_stall && beat_index == 8'd5);

  c_frame_stall_beat6 :
  cover property (frame_stall && beat_index == 8'd6);

  c_frame_stall_beat7 :
  cover property (frame_stall && beat_index == 8'd7);

  c_frame_stall_beat8 :
  cover property (frame_stall && beat_index == 8'd8);

  c_frame_stall_beat9 :
  cover property (frame_stall && beat_index == 8'd9);

  c_frame_stall_beat10 :
  cover property (frame_stall && beat_index == 8'd10);

  // ==========================================================================
  // Registers
  // ==========================================================================
  c_weight_write_mid_experiment :
  cover property (apb_write_done && s_apb_paddr == ADDR_WEIGHTS && in_experiment);

  c_enable_clear_mid_experiment :
  cover property (apb_write_done && s_apb_paddr == ADDR_CTRL && !s_apb_pwdata[0] && in_experiment);

  c_irq_set :
  cover property (rst_n && irq && !irq_q);

  c_irq_cleared :
  cover property (rst_n && rst_n_q && !irq && irq_q);

endmodule

bind cq_decoder cq_cover_top #(
    .D          (D),
    .NUM_ENGINES(NUM_ENGINES),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_top (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_syn_tvalid  (s_syn_tvalid),
    .s_syn_tready  (s_syn_tready),
    .s_syn_tuser   (s_syn_tuser),
    .s_syn_tlast   (s_syn_tlast),
    .m_frame_tvalid(m_frame_tvalid),
    .m_frame_tready(m_frame_tready),
    .m_frame_tlast (m_frame_tlast),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq)
);
