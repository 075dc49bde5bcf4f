// ============================================================================
// cq_cover_engine.sv : engine slice cover points and finish events
// ============================================================================

module cq_cover_engine #(
    parameter int D           = 17,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    desc_valid,
    desc_ready,
    desc_type,
    desc_reason,
    def_valid,
    def_ready,
    def_end,
    res_valid,
    res_ready,
    res_seq,
    busy
);

`include "cq_defs.vh"

  input logic                clk;
  input logic                rst_n;
  input logic                desc_valid;
  input logic                desc_ready;
  input logic                desc_type;
  input logic [REASON_W-1:0] desc_reason;
  input logic                def_valid;
  input logic                def_ready;
  input logic                def_end;
  input logic                res_valid;
  input logic                res_ready;
  input logic [SEQ_W-1:0]    res_seq;
  input logic                busy;

  // The testbench keeps the finishing order of the engines from these calls
  import "DPI-C" function void cq_dv_engine_event(input int kind, input int seq);

  localparam int EVENT_DESCRIPTOR = 0;
  localparam int EVENT_RESULT     = 1;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Defects loaded per window
  // ==========================================================================
  logic                window_type;
  logic [DCOUNT_W+1:0] loaded;
  logic                load_end;

  assign load_end = rst_n && def_valid && def_ready && def_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded      <= '0;
      window_type <= WIN_A;
    end else if (desc_valid && desc_ready) begin
      loaded      <= '0;
      window_type <= desc_type;
    end else if (def_valid && def_ready && !def_end && loaded != '1) begin
      loaded <= loaded + 1'b1;
    end
  end

  c_a_at_defect_limit :
  cover property (load_end && window_type == WIN_A && loaded == (DCOUNT_W + 2)'(MAX_DEFECTS));

  c_b_at_defect_limit :
  cover property (load_end && window_type == WIN_B && loaded == (DCOUNT_W + 2)'(MAX_DEFECTS));

  c_a_one_past_defect_limit :
  cover property (load_end && window_type == WIN_A && loaded == (DCOUNT_W + 2)'(MAX_DEFECTS + 1));

  c_b_one_past_defect_limit :
  cover property (load_end && window_type == WIN_B && loaded == (DCOUNT_W + 2)'(MAX_DEFECTS + 1));

  c_window_overflow :
  cover property (load_end && loaded > (DCOUNT_W + 2)'(MAX_DEFECTS));

  // ==========================================================================
  // Finish events
  // ==========================================================================
  logic rst_n_q, busy_q, res_valid_q, res_taken_q;

  always_ff @(posedge clk) begin
    rst_n_q     <= rst_n;
    busy_q      <= busy;
    res_valid_q <= rst_n && res_valid;
    res_taken_q <= rst_n && res_valid && res_ready;
  end

  // A result is new in its first valid cycle
  always_ff @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) cq_dv_engine_event(EVENT_DESCRIPTOR, 0);
    if (rst_n && res_valid && (!res_valid_q || res_taken_q)) cq_dv_engine_event(EVENT_RESULT, int'(res_seq));
  end

  c_reset_engine_busy :
  cover property (!rst_n && rst_n_q && busy_q);

endmodule

bind cq_cluster_engine cq_cover_engine #(
    .D          (D),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_engine (
    .clk        (clk),
    .rst_n      (rst_n),
    .desc_valid (desc_valid),
    .desc_ready (desc_ready),
    .desc_type  (desc_type),
    .desc_reason(desc_reason),
    .def_valid  (def_valid),
    .def_ready  (def_ready),
    .def_end    (def_end),
    .res_valid  (res_valid),
    .res_ready  (res_ready),
    .res_seq    (res_seq),
    .busy       (busy)
);
