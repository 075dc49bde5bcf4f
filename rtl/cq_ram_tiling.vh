// ============================================================================
// cq_ram_tiling.vh : macro tiling choice of a RAM view
// ============================================================================
// Included inside an ASAP7 RAM view after its macro catalogue, which
// declares NUM_KINDS and the functions kind_depth, kind_width and
// kind_footprint.

localparam integer FLOP_BITS = 4096;

// Fewest macros first, then the smallest footprint. Each macro costs
// placement, power straps and pin access beyond its area, and the engine
// slices have a macro limit, so footprint alone would pick too many small
// macros once the halo is small.
function integer pick_kind;
  input integer width;
  input integer depth;
  integer kind;
  integer count;
  integer cost;
  integer best_count;
  integer best_cost;
  begin
    pick_kind  = -1;
    best_count = 0;
    best_cost  = 0;
    if (width * depth >= FLOP_BITS) begin
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
        count = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind));
        cost = count * kind_footprint(kind);
        if (pick_kind < 0 || count < best_count || (count == best_count && cost < best_cost)) begin
          pick_kind  = kind;
          best_count = count;
          best_cost  = cost;
        end
      end
    end
  end
endfunction
