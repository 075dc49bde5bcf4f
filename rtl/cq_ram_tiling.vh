// ============================================================================
// cq_ram_tiling.vh : cheapest macro tiling of a RAM view
// ============================================================================
// Included inside an ASAP7 RAM view after its macro catalogue, which
// declares NUM_KINDS and the functions kind_depth, kind_width and
// kind_footprint.

localparam integer FLOP_BITS = 4096;

// cheapest tiling, or -1 for flops
function integer pick_kind;
  input integer width;
  input integer depth;
  integer kind;
  integer cost;
  integer best;
  begin
    pick_kind = -1;
    best      = 0;
    if (width * depth >= FLOP_BITS) begin
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
        cost = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_footprint(kind);
        if (pick_kind < 0 || cost < best) begin
          pick_kind = kind;
          best      = cost;
        end
      end
    end
  end
endfunction
