// ============================================================================
// cq_seq_round_fifo.v : round FIFO in front of one decoder
// ============================================================================

module cq_seq_round_fifo #(
    parameter integer WIDTH = 146,
    parameter integer DEPTH = 64
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // rounds from the former
    input  wire                         wr_valid,
    input  wire [            WIDTH-1:0] wr_data,
    // rounds to the decoder
    output wire                         m_tvalid,
    input  wire                         m_tready,
    output wire [            WIDTH-1:0] m_tdata,
    // occupancy
    output wire [$clog2(DEPTH + 1)-1:0] count
);

  // verilog_format: off
  localparam integer ADDR_W  = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer SLOTS   = 3;
  // verilog_format: on

  // ==========================================================================
  // Slots
  // ==========================================================================
  // Three registers sit in front of the RAM and slot 0 drives m_tdata.
  // Valid bits are a thermometer. A word written into slot 0 straight from
  // wr_data waits one cycle there before it is presented.

  reg  [  WIDTH-1:0] slot_reg        [0:SLOTS-1];
  reg  [  SLOTS-1:0] slot_valid_reg;
  reg                out_valid_reg;
  reg                fetch_reg;
  reg  [COUNT_W-1:0] ram_count_reg;
  reg  [ ADDR_W-1:0] ram_wr_ptr_reg;
  reg  [ ADDR_W-1:0] ram_rd_ptr_reg;

  wire [  WIDTH-1:0] ram_rdata;
  wire               accept;
  wire [  SLOTS-1:0] after_pop;
  wire [  SLOTS-1:0] fill_pos;
  wire [  SLOTS-1:0] write_pos;
  wire               room;
  wire               bypass;
  wire               ram_write;
  wire               ram_read;
  wire [  SLOTS-2:0] shift;
  wire [  SLOTS-1:0] fill;
  wire [  SLOTS-1:0] load;
  wire [  SLOTS-1:0] slot_valid_next;
  wire               out_valid_next;

  assign accept          = out_valid_reg & m_tready;
  assign after_pop       = accept ? {1'b0, slot_valid_reg[SLOTS-1:1]} : slot_valid_reg;
  assign fill_pos        = after_pop ^ {after_pop[SLOTS-2:0], 1'b1};
  assign write_pos       = fetch_reg ? {fill_pos[SLOTS-2:0], 1'b0} : fill_pos;

  // Reads and the bypass look only at the start of the cycle, so the slots
  // and the read in flight never hold more than three words. With one word
  // leaving per cycle this still keeps the word after the head in a slot
  // or on the RAM output.
  assign room            = ~slot_valid_reg[SLOTS-1] & ~(fetch_reg & slot_valid_reg[SLOTS-2]);
  assign bypass          = wr_valid & room & (ram_count_reg == {COUNT_W{1'b0}});
  assign ram_write       = wr_valid & ~bypass;
  assign ram_read        = room & (ram_count_reg != {COUNT_W{1'b0}});

  assign shift           = slot_valid_reg[SLOTS-1:1] & {(SLOTS - 1) {accept}};
  assign fill            = fill_pos & {SLOTS{fetch_reg}};
  assign load            = write_pos & {SLOTS{bypass}};
  assign slot_valid_next = after_pop | fill | load;
  assign out_valid_next  = slot_valid_next[0] & ~load[0];

  genvar slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      if (slot < SLOTS - 1) begin : g_shift
        always @(posedge clk) begin
          if (shift[slot]) begin
            slot_reg[slot] <= slot_reg[slot+1];
          end else if (fill[slot]) begin
            slot_reg[slot] <= ram_rdata;
          end else if (load[slot]) begin
            slot_reg[slot] <= wr_data;
          end
        end
      end else begin : g_tail
        always @(posedge clk) begin
          if (fill[slot]) begin
            slot_reg[slot] <= ram_rdata;
          end else if (load[slot]) begin
            slot_reg[slot] <= wr_data;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      out_valid_reg  <= 1'b0;
      fetch_reg      <= 1'b0;
      ram_count_reg  <= {COUNT_W{1'b0}};
      ram_wr_ptr_reg <= {ADDR_W{1'b0}};
      ram_rd_ptr_reg <= {ADDR_W{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_next;
      out_valid_reg  <= out_valid_next;
      fetch_reg      <= ram_read;
      ram_count_reg  <= ram_count_reg + ram_write - ram_read;
      if (ram_write) ram_wr_ptr_reg <= ram_wr_ptr_reg + 1'b1;
      if (ram_read) ram_rd_ptr_reg <= ram_rd_ptr_reg + 1'b1;
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  cq_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .HOLD (0)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(ram_rd_ptr_reg),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(ram_wr_ptr_reg),
      .wdata(wr_data)
  );

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_reg + wr_valid - accept;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign m_tvalid = out_valid_reg & rst_n;
  assign m_tdata  = slot_reg[0];
  assign count    = count_reg;

endmodule
