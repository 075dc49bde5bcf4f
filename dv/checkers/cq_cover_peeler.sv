// ============================================================================
// cq_cover_peeler.sv : peeler cover points and peel events
// ============================================================================

module cq_cover_peeler #(
    parameter int D           = 17,
    parameter int CHECK_TYPE  = 0,
    parameter int MAX_DEFECTS = 1024,
    parameter int RING_SLOTS  = 8
) (
    clk,
    rst_n,
    start,
    done,
    busy,
    internal_error,
    cl_rd_en,
    cl_rd_boundary,
    cl_rd_bedge,
    edge_rd_en,
    edge_rd_node,
    edge_rd_full
);

`include "cq_defs.vh"

  input logic                    clk;
  input logic                    rst_n;
  input logic                    start;
  input logic                    done;
  input logic                    busy;
  input logic                    internal_error;
  input logic                    cl_rd_en;
  input logic                    cl_rd_boundary;
  input logic [NODE_W+DIR_W-1:0] cl_rd_bedge;
  input logic                    edge_rd_en;
  input logic [NODE_W-1:0]       edge_rd_node;
  input logic [NUM_DIRS-1:0]     edge_rd_full;

  // The engine testbench times each peel from these calls
  import "DPI-C" function void cq_dv_peel_event(input int kind);

  localparam int EVENT_START = 0;
  localparam int EVENT_DONE  = 1;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Spatial boundary directions of each stabilizer
  // ==========================================================================
  function automatic bit is_stab(int i, int j);
    bit parity_ok, bulk, side;
    parity_ok = CHECK_TYPE == 0 ? (i + j) % 2 == 0 : (i + j) % 2 == 1;
    bulk      = i >= 1 && i <= D - 1 && j >= 1 && j <= D - 1;
    if (CHECK_TYPE == 0) side = (j == 0 || j == D) && i >= 1 && i <= D - 1;
    else side = (i == 0 || i == D) && j >= 1 && j <= D - 1;
    return parity_ok && (bulk || side);
  endfunction

  function automatic bit [NUM_STABS*4-1:0] boundary_table();
    bit [NUM_STABS*4-1:0] table_bits;
    int stab, qi, qj, ni, nj;
    table_bits = '0;
    stab = 0;
    for (int i = 0; i <= D; i++) begin
      for (int j = 0; j <= D; j++) begin
        if (is_stab(i, j)) begin
          for (int dir = 0; dir < 4; dir++) begin
            qi = dir < 2 ? i - 1 : i;
            qj = dir % 2 == 0 ? j - 1 : j;
            ni = dir < 2 ? i - 1 : i + 1;
            nj = dir % 2 == 0 ? j - 1 : j + 1;
            if (qi >= 0 && qi < D && qj >= 0 && qj < D && !is_stab(ni, nj)) table_bits[stab*4+dir] = 1'b1;
          end
          stab++;
        end
      end
    end
    return table_bits;
  endfunction

  localparam bit [NUM_STABS*4-1:0] BOUNDARY_DIRS = boundary_table();

  // ==========================================================================
  // Table reads, answered in the next cycle
  // ==========================================================================
  logic                edge_rd_q, cl_rd_q, peeling, rst_n_q, busy_q, peeling_q;
  logic [STAB_W-1:0]   edge_stab_q;
  logic [3:0]          spatial_boundary;
  logic [DIR_W-1:0]    bedge_dir;

  always_ff @(posedge clk) begin
    rst_n_q     <= rst_n;
    busy_q      <= busy;
    peeling_q   <= peeling;
    edge_rd_q   <= rst_n && edge_rd_en;
    cl_rd_q     <= rst_n && cl_rd_en;
    edge_stab_q <= edge_rd_node[STAB_W-1:0];
    if (!rst_n || done) peeling <= 1'b0;
    else if (start) peeling <= 1'b1;
  end

  assign spatial_boundary = 32'(edge_stab_q) < NUM_STABS ? BOUNDARY_DIRS[edge_stab_q*4+:4] : 4'd0;
  assign bedge_dir        = cl_rd_bedge[DIR_W-1:0];

  c_node_on_time_and_space_boundary :
  cover property (rst_n && edge_rd_q && |edge_rd_full[5:4] && |(edge_rd_full[3:0] & spatial_boundary));

  c_root_on_time_boundary :
  cover property (rst_n && cl_rd_q && cl_rd_boundary && (bedge_dir == DIR_PREV || bedge_dir == DIR_NEXT));

  c_root_on_space_boundary :
  cover property (rst_n && cl_rd_q && cl_rd_boundary && bedge_dir < DIR_PREV);

  c_internal_error :
  cover property (rst_n && done && internal_error);

  c_reset_while_peeling :
  cover property (!rst_n && rst_n_q && peeling_q);

  c_reset_peeler_busy :
  cover property (!rst_n && rst_n_q && busy_q);

  // ==========================================================================
  // Peel events
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n && start) cq_dv_peel_event(EVENT_START);
    if (rst_n && done) cq_dv_peel_event(EVENT_DONE);
  end

endmodule

bind cq_peeler cq_cover_peeler #(
    .D          (D),
    .CHECK_TYPE (CHECK_TYPE),
    .MAX_DEFECTS(MAX_DEFECTS),
    .RING_SLOTS (RING_SLOTS)
) u_cover_peeler (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .done          (done),
    .busy          (busy),
    .internal_error(internal_error),
    .cl_rd_en      (cl_rd_en),
    .cl_rd_boundary(cl_rd_boundary),
    .cl_rd_bedge   (cl_rd_bedge),
    .edge_rd_en    (edge_rd_en),
    .edge_rd_node  (edge_rd_node),
    .edge_rd_full  (edge_rd_full)
);
