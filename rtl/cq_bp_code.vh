// ============================================================================
// cq_bp_code.vh : BP+OSD wiring functions and field encodings
// ============================================================================
// Included inside a module body that declares CODE and CHECK_TYPE. There is
// no include guard, because every module needs its own copy.

// ----------------------------------------------------------------------------
// Code sizes
// ----------------------------------------------------------------------------
localparam integer BP_L          = `CQ_BP_L(CODE);
localparam integer BP_M_DIM      = `CQ_BP_M_DIM(CODE);
localparam integer BP_CHECKS     = `CQ_BP_CHECKS(CODE);
localparam integer BP_QUBITS     = `CQ_BP_QUBITS(CODE);
localparam integer BP_ROUND_VARS = `CQ_BP_ROUND_VARS(CODE);

// ----------------------------------------------------------------------------
// Status beat fields
// ----------------------------------------------------------------------------
localparam integer ST_FLIPS_LO     = 0;
localparam integer ST_VALID        = 12;
localparam integer ST_LAST         = 13;
localparam integer ST_CONVERGED    = 14;
localparam integer ST_OSD_RAN      = 15;
localparam integer ST_REASON_LO    = 16;
localparam integer ST_ITER_LO      = 21;
localparam integer ST_SEGMENT_LO   = 27;

// ----------------------------------------------------------------------------
// Invalid reason bits
// ----------------------------------------------------------------------------
localparam integer REASON_UNCONVERGED  = 0;
localparam integer REASON_INCONSISTENT = 1;
localparam integer REASON_K_LIMIT      = 2;
localparam integer REASON_ROW_LIMIT    = 3;
localparam integer REASON_PROTOCOL     = 4;

// ----------------------------------------------------------------------------
// OSD stop reasons
// ----------------------------------------------------------------------------
localparam [1:0] STOP_EXHAUSTED = 2'd0;
localparam [1:0] STOP_K         = 2'd1;
localparam [1:0] STOP_E         = 2'd2;

// ----------------------------------------------------------------------------
// Monomials
// ----------------------------------------------------------------------------
// A = x^3 + y + y^2 (poly 0) and B = y^3 + x + x^2 (poly 1), terms in the
// order written.
function integer bp_mono_x;
  input integer poly;
  input integer term;
  begin
    if (poly == 0) bp_mono_x = (term == 0) ? 3 : 0;
    else bp_mono_x = (term == 0) ? 0 : term;
  end
endfunction

function integer bp_mono_y;
  input integer poly;
  input integer term;
  begin
    if (poly == 0) bp_mono_y = (term == 0) ? 0 : term;
    else bp_mono_y = (term == 0) ? 3 : 0;
  end
endfunction

// X checks use A on the left block and B on the right, Z checks B and A
function integer bp_block_poly;
  input integer block;
  begin
    if (CHECK_TYPE == 1) bp_block_poly = block;
    else bp_block_poly = 1 - block;
  end
endfunction

// ----------------------------------------------------------------------------
// Wiring
// ----------------------------------------------------------------------------
// Data qubit on edge position 0..5 of a check
function integer bp_edge_qubit;
  input integer check;
  input integer position;
  integer block;
  integer poly;
  integer gi;
  integer gj;
  begin
    block = position / 3;
    poly  = bp_block_poly(block);
    if (CHECK_TYPE == 1) begin
      gi = (check / BP_M_DIM + bp_mono_x(poly, position % 3)) % BP_L;
      gj = (check % BP_M_DIM + bp_mono_y(poly, position % 3)) % BP_M_DIM;
    end else begin
      gi = (check / BP_M_DIM - bp_mono_x(poly, position % 3) + BP_L) % BP_L;
      gj = (check % BP_M_DIM - bp_mono_y(poly, position % 3) + BP_M_DIM) % BP_M_DIM;
    end
    bp_edge_qubit = block * BP_CHECKS + gi * BP_M_DIM + gj;
  end
endfunction

// Check number t (0..2) of a data qubit; the qubit sits on edge
// bp_qubit_edge(qubit, t) of that check
function integer bp_qubit_check;
  input integer qubit;
  input integer t;
  integer block;
  integer poly;
  integer gi;
  integer gj;
  begin
    block = qubit / BP_CHECKS;
    poly  = bp_block_poly(block);
    if (CHECK_TYPE == 1) begin
      gi = ((qubit % BP_CHECKS) / BP_M_DIM - bp_mono_x(poly, t) + BP_L) % BP_L;
      gj = ((qubit % BP_CHECKS) % BP_M_DIM - bp_mono_y(poly, t) + BP_M_DIM) % BP_M_DIM;
    end else begin
      gi = ((qubit % BP_CHECKS) / BP_M_DIM + bp_mono_x(poly, t)) % BP_L;
      gj = ((qubit % BP_CHECKS) % BP_M_DIM + bp_mono_y(poly, t)) % BP_M_DIM;
    end
    bp_qubit_check = gi * BP_M_DIM + gj;
  end
endfunction

function integer bp_qubit_edge;
  input integer qubit;
  input integer t;
  begin
    bp_qubit_edge = 3 * (qubit / BP_CHECKS) + t;
  end
endfunction
