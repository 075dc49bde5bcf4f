// ============================================================================
// cq_ram_1rw.v : single-port RAM on ASAP7 macros or flops
// ============================================================================

module cq_ram_1rw #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);

  // ==========================================================================
  // Macro catalogue
  // ==========================================================================
  // Footprints are in um2, each the LEF size of the macro grown on every
  // side by the 2 um placement halo that the layout uses.

  localparam integer NUM_KINDS = 9;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 64;
        1: kind_depth = 64;
        2: kind_depth = 64;
        3: kind_depth = 128;
        4: kind_depth = 256;
        5: kind_depth = 256;
        6: kind_depth = 64;
        7: kind_depth = 256;
        8: kind_depth = 2048;
        default: kind_depth = 1;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 21;
        1: kind_width = 25;
        2: kind_width = 28;
        3: kind_width = 64;
        4: kind_width = 32;
        5: kind_width = 34;
        6: kind_width = 256;
        7: kind_width = 256;
        8: kind_width = 39;
        default: kind_width = 1;
      endcase
    end
  endfunction

  function integer kind_footprint;
    input integer kind;
    begin
      case (kind)
        0: kind_footprint = 145;
        1: kind_footprint = 171;
        2: kind_footprint = 186;
        3: kind_footprint = 530;
        4: kind_footprint = 569;
        5: kind_footprint = 595;
        6: kind_footprint = 1892;
        7: kind_footprint = 3278;
        8: kind_footprint = 4151;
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

      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // ======================================================================
      // Macro tiles
      // ======================================================================
      // Rows split the depth on the upper address bits and columns split the
      // width. Only the addressed row is enabled, so the other rows keep
      // their last read data and the row register picks the held word.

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
      wire [EXT_W-1:0] addr_ext = {{MACRO_ADDR_W{1'b0}}, addr};
      wire [EXT_W-1:0] row_ext = addr_ext >> MACRO_ADDR_W;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_ADDR_W-1:0] macro_addr = addr_ext[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] row = row_ext[ROW_W-1:0];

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
        wire tile_en = en && row == tile_row;

        assign row_pick[tile_row] = (rd_row_reg == tile_row);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[tile_col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          case (KIND)
            0: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            4: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            5: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            6: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            7: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            8: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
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
        if (en && !we) rd_row_reg <= row;
      end

      // A write cycle leaves the read data unchanged.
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
      // behavioural view does.
      reg             read_done_reg;
      reg [WIDTH-1:0] held_reg;

      always @(posedge clk) begin
        read_done_reg <= en && !we;
        if (read_done_reg) held_reg <= rdata_pad[WIDTH-1:0];
      end

      assign rdata = read_done_reg ? rdata_pad[WIDTH-1:0] : held_reg;

    end
  endgenerate

endmodule
