// ============================================================================
// cq_stab_rom.v : per-stabilizer edge geometry and bank table
// ============================================================================

module cq_stab_rom #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8,
    parameter integer STAB_BITS   = $clog2((D * D - 1) / 2),
    parameter integer OFFSET_BITS = $clog2(((D + 1) / 2) * ((D + 1) / 2)),
    parameter integer PAIR_BITS   = 8
) (
    input  [    STAB_BITS-1:0] stabilizer,
    output [    PAIR_BITS-1:0] dir_kind,
    output [  4*STAB_BITS-1:0] dir_neighbour,
    output [    PAIR_BITS-1:0] dir_bank,
    output [    PAIR_BITS-1:0] bank_dir,
    output [4*OFFSET_BITS-1:0] bank_offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cq_geometry.vh"

  localparam integer HALF = (D + 1) / 2;
  localparam integer OFFSET_W = OFFSET_BITS;

  // --------------------------------------------------------------------------
  // Spatial bank layout
  // --------------------------------------------------------------------------
  function integer qubit_row;
    input integer row;
    input integer dir;
    begin
      qubit_row = row - ((dir == 0 || dir == 1) ? 1 : 0);
    end
  endfunction

  function integer qubit_col;
    input integer col;
    input integer dir;
    begin
      qubit_col = col - ((dir == 0 || dir == 2) ? 1 : 0);
    end
  endfunction

  // Bank of a qubit: {(row + col) & 1, row & 1}
  function integer qubit_bank;
    input integer row;
    input integer col;
    begin
      qubit_bank = (((row + col + 4) % 2) * 2) + ((row + 2) % 2);
    end
  endfunction

  function integer edge_kind;
    input integer row;
    input integer col;
    input integer dir;
    integer qrow;
    integer qcol;
    begin
      qrow = qubit_row(row, dir);
      qcol = qubit_col(col, dir);
      if (qrow < 0 || qrow >= D || qcol < 0 || qcol >= D) edge_kind = 0;
      else if (cq_plaq_valid(row + cq_dir_drow(dir), col + cq_dir_dcol(dir)) != 0) edge_kind = 1;
      else edge_kind = 2;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Constant table
  // --------------------------------------------------------------------------
  wire [NUM_STABS*8-1:0] table_kind;
  wire [NUM_STABS*4*STAB_W-1:0] table_neighbour;
  wire [NUM_STABS*8-1:0] table_dir_bank;
  wire [NUM_STABS*8-1:0] table_bank_dir;
  wire [NUM_STABS*4*OFFSET_W-1:0] table_offset;

  genvar gs;
  genvar gd;
  generate
    for (gs = 0; gs < NUM_STABS; gs = gs + 1) begin : g_stab
      localparam integer ROW = cq_stab_coord(gs, 0);
      localparam integer COL = cq_stab_coord(gs, 1);

      for (gd = 0; gd < 4; gd = gd + 1) begin : g_dir
        localparam integer KIND = edge_kind(ROW, COL, gd);
        localparam integer NEIGHBOUR = (KIND == 1) ? cq_stab_at(
            ROW + cq_dir_drow(gd), COL + cq_dir_dcol(gd)
        ) : 0;
        localparam integer QROW = qubit_row(ROW, gd);
        localparam integer QCOL = qubit_col(COL, gd);
        localparam integer BANK = qubit_bank(QROW, QCOL);
        localparam integer OFFSET = (KIND == 0) ? 0 : (QROW / 2) * HALF + (QCOL / 2);

        assign table_kind[(gs*4+gd)*2+:2] = KIND[1:0];
        assign table_neighbour[(gs*4+gd)*STAB_W+:STAB_W] = NEIGHBOUR[STAB_W-1:0];
        assign table_dir_bank[(gs*4+gd)*2+:2] = BANK[1:0];
        assign table_bank_dir[(gs*4+BANK)*2+:2] = gd[1:0];
        assign table_offset[(gs*4+BANK)*OFFSET_W+:OFFSET_W] = OFFSET[OFFSET_W-1:0];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------
  assign dir_kind      = table_kind[stabilizer*8+:8];
  assign dir_neighbour = table_neighbour[stabilizer*4*STAB_W+:4*STAB_W];
  assign dir_bank      = table_dir_bank[stabilizer*8+:8];
  assign bank_dir      = table_bank_dir[stabilizer*8+:8];
  assign bank_offset   = table_offset[stabilizer*4*OFFSET_W+:4*OFFSET_W];

endmodule
