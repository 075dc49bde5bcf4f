// ============================================================================
// cq_ram_1r1w.v : one-read one-write RAM on ASAP7 macros or flops
// ============================================================================

module cq_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer HOLD  = 1
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  // ==========================================================================
  // Macro catalogue
  // ==========================================================================
  // Footprints are in um2, each the LEF size of the macro grown on every
  // side by the 2 um placement halo that the layout uses.

  localparam integer NUM_KINDS = 3;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 32;
        1: kind_depth = 64;
        2: kind_depth = 128;
        default: kind_depth = 1;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 46;
        1: kind_width = 64;
        2: kind_width = 64;
        default: kind_width = 1;
      endcase
    end
  endfunction

  function integer kind_footprint;
    input integer kind;
    begin
      case (kind)
        0: kind_footprint = 210;
        1: kind_footprint = 396;
        2: kind_footprint = 465;
        default: kind_footprint = 0;
      endcase
    end
  endfunction

  `include "cq_ram_tiling.vh"

  localparam integer KIND = pick_kind(WIDTH, DEPTH);

  generate
    if (KIND < 0) begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================

      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // read before write on a shared address
      always @(posedge clk) begin
        if (we) mem[waddr] <= wdata;
        if (re) rdata_reg <= mem[raddr];
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // ======================================================================
      // Macro tiles
      // ======================================================================
      // Rows split the depth on the upper address bits and columns split the
      // width. Only the addressed row is read, so the other rows keep their
      // last read data and the row register picks the held word.

      localparam integer MACRO_DEPTH = kind_depth(KIND);
      localparam integer MACRO_WIDTH = kind_width(KIND);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_W = COLS * MACRO_WIDTH;
      localparam integer EXT_W = ADDR_W + MACRO_ADDR_W;

      // address split
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EXT_W-1:0] raddr_ext = {{MACRO_ADDR_W{1'b0}}, raddr};
      wire [EXT_W-1:0] waddr_ext = {{MACRO_ADDR_W{1'b0}}, waddr};
      wire [EXT_W-1:0] rrow_ext = raddr_ext >> MACRO_ADDR_W;
      wire [EXT_W-1:0] wrow_ext = waddr_ext >> MACRO_ADDR_W;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] macro_raddr = raddr_ext[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] macro_waddr = waddr_ext[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] rrow = rrow_ext[ROW_W-1:0];
      wire [ROW_W-1:0] wrow = wrow_ext[ROW_W-1:0];

      // padded write data
      wire [PAD_W-1:0] wdata_pad;
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      // tiles
      wire [ROWS*PAD_W-1:0] row_rdata;
      wire [ROWS-1:0] row_pick;
      reg [ROW_W-1:0] rd_row_reg;

      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        wire tile_re = re && rrow == tile_row;
        wire tile_we = we && wrow == tile_row;

        assign row_pick[tile_row] = (rd_row_reg == tile_row);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[tile_col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          case (KIND)
            0: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (tile_we),
                  .waddr_in (macro_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}})
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (tile_we),
                  .waddr_in (macro_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}})
              );
            end
            2: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (tile_re),
                  .raddr_in (macro_raddr),
                  .rdata_out(tile_rdata),
                  .wclk     (clk),
                  .wen_in   (tile_we),
                  .waddr_in (macro_waddr),
                  .wdata_in (tile_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}})
              );
            end
            default:
            begin : g_none
              assign tile_rdata = {MACRO_WIDTH{1'b0}};
            end
          endcase

          assign row_rdata[tile_row*PAD_W+tile_col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // read row
      always @(posedge clk) begin
        if (re) rd_row_reg <= rrow;
      end

      /* verilator lint_off UNUSEDSIGNAL */
      reg [PAD_W-1:0] rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      integer pick;

      always @(*) begin
        rdata_pad = {PAD_W{1'b0}};
        for (pick = 0; pick < ROWS; pick = pick + 1) begin
          rdata_pad = rdata_pad | (row_rdata[pick*PAD_W+:PAD_W] & {PAD_W{row_pick[pick]}});
        end
      end

      // The macros drive their output only in the cycle after a read, so
      // the word is captured then and held for later cycles, as the
      // behavioural view does. With HOLD = 0 the reader takes the word in
      // that cycle and no capture register is built.
      if (HOLD != 0) begin : g_hold
        reg             read_done_reg;
        reg [WIDTH-1:0] held_reg;

        always @(posedge clk) begin
          read_done_reg <= re;
          if (read_done_reg) held_reg <= rdata_pad[WIDTH-1:0];
        end

        assign rdata = read_done_reg ? rdata_pad[WIDTH-1:0] : held_reg;
      end else begin : g_direct
        assign rdata = rdata_pad[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
