// ============================================================================
// cq_geometry.vh : rotated surface code geometry functions
// ============================================================================
// Included inside a module body after cq_defs.vh. The including module
// declares the parameters D and CHECK_TYPE (0 = Z checks, 1 = X checks).
// These are elaboration-time functions. Logic that needs them at run time
// builds a constant table with a generate loop.

// ----------------------------------------------------------------------------
// Plaquette of the decoded type at corner (row, col), 0 <= row, col <= D
// ----------------------------------------------------------------------------
function integer cq_plaq_valid;
  input integer row;
  input integer col;
  begin
    cq_plaq_valid = 0;
    if (row >= 1 && row <= D - 1 && col >= 1 && col <= D - 1) begin
      cq_plaq_valid = (((row + col) % 2) == CHECK_TYPE) ? 1 : 0;
    end else if (CHECK_TYPE == 0 && (col == 0 || col == D) && row >= 1 && row <= D - 1) begin
      cq_plaq_valid = (((row + col) % 2) == 0) ? 1 : 0;
    end else if (CHECK_TYPE == 1 && (row == 0 || row == D) && col >= 1 && col <= D - 1) begin
      cq_plaq_valid = (((row + col) % 2) == 1) ? 1 : 0;
    end
  end
endfunction

// Every plaquette row holds the same number of stabilizers, (D + 1) / 2 in
// rows 1 to D - 1 for Z checks and (D - 1) / 2 in rows 0 to D for X checks,
// so both functions below are closed-form. A search of the grid in every
// call made the D = 17 tables take minutes to elaborate.

// Row-major stabilizer index of plaquette (row, col), or -1
function integer cq_stab_at;
  input integer row;
  input integer col;
  begin
    if (cq_plaq_valid(row, col) == 0) cq_stab_at = -1;
    else if (CHECK_TYPE == 0) cq_stab_at = (row - 1) * ((D + 1) / 2) + col / 2;
    else cq_stab_at = row * ((D - 1) / 2) + (col - 1) / 2;
  end
endfunction

// Plaquette row (select = 0) or column (select = 1) of stabilizer stab
function integer cq_stab_coord;
  input integer stab;
  input integer select;
  integer row;
  integer col;
  begin
    row = 0;
    col = 0;
    if (stab >= 0 && stab < NUM_STABS && CHECK_TYPE == 0) begin
      row = stab / ((D + 1) / 2) + 1;
      col = 2 * (stab % ((D + 1) / 2)) + row % 2;
    end else if (stab >= 0 && stab < NUM_STABS && CHECK_TYPE == 1) begin
      row = stab / ((D - 1) / 2);
      col = 2 * (stab % ((D - 1) / 2)) + 1 + row % 2;
    end
    cq_stab_coord = (select == 0) ? row : col;
  end
endfunction

// ----------------------------------------------------------------------------
// Spatial edge of stabilizer stab in direction dir (DIR_NW .. DIR_SE)
// ----------------------------------------------------------------------------
// The data qubit of direction dir of plaquette (i, j) is NW (i-1, j-1),
// NE (i-1, j), SW (i, j-1), SE (i, j). The stabilizer across that qubit is
// the plaquette one step diagonally away in the same direction.

function integer cq_dir_drow;
  input integer dir;
  begin
    cq_dir_drow = (dir == 0 || dir == 1) ? -1 : 1;
  end
endfunction

function integer cq_dir_dcol;
  input integer dir;
  begin
    cq_dir_dcol = (dir == 0 || dir == 2) ? -1 : 1;
  end
endfunction

// Data qubit index of the edge, or -1 when there is none
function integer cq_edge_qubit;
  input integer stab;
  input integer dir;
  integer row;
  integer col;
  integer qrow;
  integer qcol;
  begin
    row  = cq_stab_coord(stab, 0);
    col  = cq_stab_coord(stab, 1);
    qrow = (dir == 0 || dir == 1) ? row - 1 : row;
    qcol = (dir == 0 || dir == 2) ? col - 1 : col;
    if (qrow >= 0 && qrow < D && qcol >= 0 && qcol < D) cq_edge_qubit = qrow * D + qcol;
    else cq_edge_qubit = -1;
  end
endfunction

// Neighbouring stabilizer across the edge, or -1 for a boundary or no edge
function integer cq_edge_stab;
  input integer stab;
  input integer dir;
  begin
    if (cq_edge_qubit(stab, dir) < 0) cq_edge_stab = -1;
    else
      cq_edge_stab = cq_stab_at(cq_stab_coord(stab, 0) + cq_dir_drow(dir),
                                cq_stab_coord(stab, 1) + cq_dir_dcol(dir));
  end
endfunction

// EDGE_NONE, EDGE_NODE or EDGE_BOUNDARY
function integer cq_edge_kind;
  input integer stab;
  input integer dir;
  begin
    if (cq_edge_qubit(stab, dir) < 0) cq_edge_kind = 0;
    else if (cq_edge_stab(stab, dir) < 0) cq_edge_kind = 2;
    else cq_edge_kind = 1;
  end
endfunction

// ----------------------------------------------------------------------------
// Logical observable: row 0 for Z checks, column 0 for X checks
// ----------------------------------------------------------------------------
function integer cq_qubit_observable;
  input integer qubit;
  begin
    if (CHECK_TYPE == 0) cq_qubit_observable = (qubit < D) ? 1 : 0;
    else cq_qubit_observable = ((qubit % D) == 0) ? 1 : 0;
  end
endfunction
