// ============================================================================
// cq_flat_addr.vh : flat node table address
// ============================================================================
// Included inside a module body after cq_defs.vh.

localparam [NODE_ADDR_W-1:0] STABS_STEP = NUM_STABS[NODE_ADDR_W-1:0];

// {round, stabilizer} to round * NUM_STABS + stabilizer
function automatic [NODE_ADDR_W-1:0] flat_addr;
  input [NODE_W-1:0] node;
  begin
    flat_addr = {{(NODE_ADDR_W - WROUND_W) {1'b0}}, node[NODE_W-1:STAB_W]} * STABS_STEP +
        {{(NODE_ADDR_W - STAB_W) {1'b0}}, node[STAB_W-1:0]};
  end
endfunction
