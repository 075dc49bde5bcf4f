// ============================================================================
// cq_defs.vh : shared widths, codes and status encodings
// ============================================================================
// Included inside a module body. The including module declares the
// parameters D, MAX_DEFECTS and RING_SLOTS. There is no include guard,
// because every module needs its own copy of these localparams.

// ----------------------------------------------------------------------------
// Geometry sizes
// ----------------------------------------------------------------------------
localparam integer NUM_STABS   = (D * D - 1) / 2;
localparam integer NUM_QUBITS  = D * D;
localparam integer SEG_ROUNDS  = D;
localparam integer WIN_ROUNDS  = 3 * D;
localparam integer NUM_NODES   = WIN_ROUNDS * NUM_STABS;
localparam integer NUM_DIRS    = 6;

// ----------------------------------------------------------------------------
// Field widths
// ----------------------------------------------------------------------------
localparam integer STAB_W      = $clog2(NUM_STABS);
localparam integer QUBIT_W     = $clog2(NUM_QUBITS);
localparam integer SROUND_W    = $clog2(SEG_ROUNDS + 1);
localparam integer WROUND_W    = $clog2(WIN_ROUNDS + 1);
localparam integer NODE_W      = WROUND_W + STAB_W;
localparam integer NODE_ADDR_W = $clog2(NUM_NODES);
localparam integer DEFECT_W    = $clog2(MAX_DEFECTS);
localparam integer DCOUNT_W    = DEFECT_W + 1;
localparam integer SLOT_W      = $clog2(RING_SLOTS);
localparam integer SEQ_W       = 16;
localparam integer SEGIDX_W    = 16;
localparam integer WEIGHT_W    = 3;
localparam integer SUPPORT_W   = 4;
localparam integer DIR_W       = 3;
localparam integer FRAME_BEATS = (NUM_QUBITS + 31) / 32;

// ----------------------------------------------------------------------------
// Growth and peeling direction order
// ----------------------------------------------------------------------------
localparam [DIR_W-1:0] DIR_NW   = 3'd0;
localparam [DIR_W-1:0] DIR_NE   = 3'd1;
localparam [DIR_W-1:0] DIR_SW   = 3'd2;
localparam [DIR_W-1:0] DIR_SE   = 3'd3;
localparam [DIR_W-1:0] DIR_PREV = 3'd4;
localparam [DIR_W-1:0] DIR_NEXT = 3'd5;
localparam [DIR_W-1:0] DIR_NONE = 3'd7;

// ----------------------------------------------------------------------------
// Spatial edge kinds in the geometry table
// ----------------------------------------------------------------------------
localparam [1:0] EDGE_NONE     = 2'd0;
localparam [1:0] EDGE_NODE     = 2'd1;
localparam [1:0] EDGE_BOUNDARY = 2'd2;

// ----------------------------------------------------------------------------
// Window types
// ----------------------------------------------------------------------------
localparam WIN_A = 1'b0;
localparam WIN_B = 1'b1;

// ----------------------------------------------------------------------------
// Invalid reasons, one bit each
// ----------------------------------------------------------------------------
localparam integer REASON_W         = 5;
localparam integer REASON_OVERFLOW  = 0;
localparam integer REASON_BANK      = 1;
localparam integer REASON_PROTOCOL  = 2;
localparam integer REASON_INTERNAL  = 3;
localparam integer REASON_NEIGHBOUR = 4;

// ----------------------------------------------------------------------------
// Status beat fields
// ----------------------------------------------------------------------------
localparam integer STATUS_INDEX_LSB  = 0;
localparam integer STATUS_FLIP       = 16;
localparam integer STATUS_VALID      = 17;
localparam integer STATUS_LAST       = 18;
localparam integer STATUS_WINB       = 19;
localparam integer STATUS_REASON_LSB = 20;
