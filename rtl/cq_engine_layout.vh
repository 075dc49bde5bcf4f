// ============================================================================
// cq_engine_layout.vh : cluster engine table entry layouts
// ============================================================================
// Included inside a module body after cq_defs.vh.

// ----------------------------------------------------------------------------
// Node and cluster entries
// ----------------------------------------------------------------------------
localparam integer TAG_W = 8;
localparam [TAG_W-1:0] TAG_LAST = 8'd255;
localparam integer NODE_ENTRY_W = TAG_W + DEFECT_W;
localparam integer BEDGE_W = NODE_W + DIR_W;

localparam integer CL_NODE = 0;
localparam integer CL_PARENT = CL_NODE + NODE_W;
localparam integer CL_SIZE = CL_PARENT + DEFECT_W;
localparam integer CL_PARITY = CL_SIZE + DCOUNT_W;
localparam integer CL_BOUNDARY = CL_PARITY + 1;
localparam integer CL_BEDGE = CL_BOUNDARY + 1;
localparam integer CL_HEAD = CL_BEDGE + BEDGE_W;
localparam integer CL_TAIL = CL_HEAD + NODE_W;
localparam integer CL_LIVE = CL_TAIL + NODE_W;
localparam integer CL_SEEN = CL_LIVE + 1;
localparam integer CL_W = CL_SEEN + 2;
localparam integer FUSION_W = NODE_W + NUM_DIRS + DEFECT_W;

// ----------------------------------------------------------------------------
// Cluster entry packing
// ----------------------------------------------------------------------------
function [CL_W-1:0] pack_entry;
  input [NODE_W-1:0] node;
  input [DEFECT_W-1:0] parent;
  input [DCOUNT_W-1:0] size;
  input parity;
  input boundary;
  input [BEDGE_W-1:0] bedge;
  input [NODE_W-1:0] head;
  input [NODE_W-1:0] tail;
  input live;
  input [1:0] seen;
  begin
    pack_entry = {seen, live, tail, head, bedge, boundary, parity, size, parent, node};
  end
endfunction
