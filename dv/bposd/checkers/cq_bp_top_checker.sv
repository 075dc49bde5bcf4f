// ============================================================================
// cq_bp_top_checker.sv : BP+OSD top port assertions
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_top_checker #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE),
    parameter integer K_MAX      = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter integer E_MAX      = `CQ_BP_EMAX_DEFAULT(CODE)
) (
    input logic                           clk,
    input logic                           rst_n,
    // syndrome input
    input logic                           s_syn_tvalid,
    input logic                           s_syn_tready,
    input logic [`CQ_BP_CHECKS(CODE)-1:0] s_syn_tdata,
    input logic                           s_syn_tuser,
    input logic                           s_syn_tlast,
    // frame output
    input logic                           m_frame_tvalid,
    input logic                           m_frame_tready,
    input logic [                   31:0] m_frame_tdata,
    input logic                           m_frame_tlast,
    // register port
    input logic                           s_apb_psel,
    input logic                           s_apb_penable,
    input logic                           s_apb_pwrite,
    input logic [                   11:0] s_apb_paddr,
    input logic [                   31:0] s_apb_pwdata,
    input logic [                    3:0] s_apb_pstrb,
    input logic [                   31:0] s_apb_prdata,
    input logic                           s_apb_pready,
    input logic                           s_apb_pslverr,
    input logic                           irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer F       = `CQ_BP_FRAME_WORDS(CODE);
  localparam integer N       = `CQ_BP_QUBITS(CODE);
  localparam integer I_MAX   = `CQ_BP_ITER_MAX(CODE, W, K_MAX, E_MAX);
  localparam integer TAIL    = 32 * F - N;
  localparam integer BEAT_W  = $clog2(F + 2);
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic syn_taken;
  logic frame_taken;
  logic apb_access;
  logic apb_complete;

  assign syn_taken    = s_syn_tvalid & s_syn_tready;
  assign frame_taken  = m_frame_tvalid & m_frame_tready;
  assign apb_access   = s_apb_psel & s_apb_penable;
  assign apb_complete = apb_access & s_apb_pready;

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0)
    !rst_n |-> !s_syn_tready && !m_frame_tvalid && !s_apb_pready && !s_apb_pslverr)
  else $error("a port offers a transfer while rst_n is low");

  // ==========================================================================
  // Syndrome input
  // ==========================================================================

  a_syn_ready_known :
  assert property (!$isunknown(s_syn_tready))
  else $error("s_syn_tready is unknown outside reset");

  a_syn_valid_held :
  assert property (s_syn_tvalid && !s_syn_tready |=> s_syn_tvalid)
  else $error("s_syn_tvalid dropped before s_syn_tready");

  a_syn_payload_stable :
  assert property (s_syn_tvalid && !s_syn_tready |=> $stable({s_syn_tdata, s_syn_tuser, s_syn_tlast}))
  else $error("s_syn payload changed while stalled");

  a_syn_payload_known :
  assert property (s_syn_tvalid |-> !$isunknown({s_syn_tdata, s_syn_tuser, s_syn_tlast}))
  else $error("s_syn payload is unknown while tvalid is high");

  // ==========================================================================
  // Frame output handshake
  // ==========================================================================

  a_frame_valid_known :
  assert property (!$isunknown(m_frame_tvalid))
  else $error("m_frame_tvalid is unknown outside reset");

  a_frame_payload_known :
  assert property (m_frame_tvalid |-> !$isunknown({m_frame_tdata, m_frame_tlast}))
  else $error("m_frame payload is unknown while tvalid is high");

  a_frame_valid_held :
  assert property (m_frame_tvalid && !m_frame_tready |=> m_frame_tvalid)
  else $error("m_frame_tvalid dropped before m_frame_tready");

  a_frame_payload_stable :
  assert property (m_frame_tvalid && !m_frame_tready |=> $stable({m_frame_tdata, m_frame_tlast}))
  else $error("m_frame payload changed while stalled");

  // ==========================================================================
  // Segment shape
  // ==========================================================================

  // Beat position in the segment, segment index and whether any frame bit
  // was set, kept from the first cycle after reset.
  logic [BEAT_W-1:0] beat_reg;
  logic [       4:0] segment_reg;
  logic              frame_bits_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_reg       <= '0;
      segment_reg    <= '0;
      frame_bits_reg <= 1'b0;
    end else if (frame_taken) begin
      if (m_frame_tlast) begin
        beat_reg       <= '0;
        frame_bits_reg <= 1'b0;
        segment_reg    <= m_frame_tdata[ST_LAST] ? 5'd0 : segment_reg + 5'd1;
      end else begin
        beat_reg       <= beat_reg + 1'b1;
        frame_bits_reg <= frame_bits_reg | (|m_frame_tdata);
      end
    end
  end

  logic status_beat;
  logic data_beat;
  logic last_data_beat;

  assign status_beat    = frame_taken && m_frame_tlast;
  assign data_beat      = frame_taken && !m_frame_tlast;
  assign last_data_beat = data_beat && beat_reg == BEAT_W'(F - 1);

  a_tlast_on_status :
  assert property (frame_taken |-> m_frame_tlast == (beat_reg == BEAT_W'(F)))
  else $error("m_frame_tlast is not on beat F of the segment");

  a_tail_zero :
  assert property (last_data_beat |-> (m_frame_tdata >> (32 - TAIL)) == 32'd0)
  else $error("frame bits past the last qubit are set");

  a_valid_is_no_reason :
  assert property (status_beat |->
    m_frame_tdata[ST_VALID] == (m_frame_tdata[ST_REASON_LO+:`CQ_BP_REASON_W] == '0))
  else $error("status valid bit disagrees with the reason bits");

  a_invalid_zero_frame :
  assert property (status_beat && !m_frame_tdata[ST_VALID] |->
    !frame_bits_reg && m_frame_tdata[ST_VALID-1:ST_FLIPS_LO] == '0)
  else $error("an invalid segment carries frame bits or logical flips");

  a_iterations_range :
  assert property (status_beat |->
    m_frame_tdata[ST_ITER_LO+:`CQ_BP_ITER_W] != '0 &&
    {1'b0, m_frame_tdata[ST_ITER_LO+:`CQ_BP_ITER_W]} <= 7'(I_MAX))
  else $error("status iterations outside 1 to I_MAX");

  a_osd_reasons :
  assert property (status_beat && !m_frame_tdata[ST_OSD_RAN] |->
    m_frame_tdata[ST_REASON_LO+REASON_INCONSISTENT] == 1'b0 &&
    m_frame_tdata[ST_REASON_LO+REASON_K_LIMIT] == 1'b0 &&
    m_frame_tdata[ST_REASON_LO+REASON_ROW_LIMIT] == 1'b0)
  else $error("an OSD reason without OSD run");

  // one row of the outcome table
  logic [3:0] decode_reasons;
  assign decode_reasons = m_frame_tdata[ST_REASON_LO+:4];

  a_outcome_converged :
  assert property (status_beat && m_frame_tdata[ST_CONVERGED] |->
    !m_frame_tdata[ST_OSD_RAN] && decode_reasons == 4'd0)
  else $error("a converged segment ran OSD or has a decode reason");

  a_outcome_osd_off :
  assert property (status_beat && !m_frame_tdata[ST_CONVERGED] && !m_frame_tdata[ST_OSD_RAN] |->
    decode_reasons == 4'(1 << REASON_UNCONVERGED))
  else $error("an unconverged segment without OSD lacks the unconverged reason alone");

  a_outcome_osd :
  assert property (status_beat && m_frame_tdata[ST_OSD_RAN] |->
    !decode_reasons[REASON_UNCONVERGED] && $countones(decode_reasons) <= 1)
  else $error("an OSD segment has the unconverged reason or two OSD reasons");

  a_segment_index :
  assert property (status_beat |-> m_frame_tdata[ST_SEGMENT_LO+:`CQ_BP_SEGMENT_W] == segment_reg)
  else $error("status segment index out of order");

  // ==========================================================================
  // Register port
  // ==========================================================================

  a_apb_ready_level :
  assert property (disable iff (1'b0) s_apb_pready == rst_n)
  else $error("s_apb_pready is not high exactly outside reset");

  a_apb_error_in_access :
  assert property (s_apb_pslverr |-> apb_complete)
  else $error("s_apb_pslverr outside a completing access phase");

  a_apb_rdata_known :
  assert property (apb_complete && !s_apb_pwrite |-> !$isunknown(s_apb_prdata))
  else $error("s_apb_prdata is unknown in a read");

  a_apb_enable_after_select :
  assert property (s_apb_penable |-> s_apb_psel)
  else $error("s_apb_penable without s_apb_psel");

  a_apb_setup_then_access :
  assert property (s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable &&
    $stable({s_apb_paddr, s_apb_pwrite, s_apb_pwdata}))
  else $error("APB setup phase not followed by its access phase");

  a_irq_known :
  assert property (!$isunknown({irq, s_apb_pslverr}))
  else $error("irq or s_apb_pslverr is unknown outside reset");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_bp_syn_transfer :
  cover property (syn_taken);

  c_bp_syn_stall :
  cover property (s_syn_tvalid && !s_syn_tready);

  c_bp_frame_stall :
  cover property (m_frame_tvalid && !m_frame_tready);

  c_bp_invalid_segment :
  cover property (status_beat && !m_frame_tdata[ST_VALID]);

  c_bp_apb_error :
  cover property (s_apb_pslverr);

endmodule
