// ============================================================================
// cq_seq_timed_queue.v : time base and timed command queue
// ============================================================================

module cq_seq_timed_queue #(
    parameter integer        D           = 17,
    parameter         [47:0] TIME_RESET  = 48'd0,
    parameter integer        QUEUE_DEPTH = 64
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // time base
    output wire [                       47:0] now,
    // pushes from the core
    input  wire                               push_valid,
    input  wire [                       47:0] push_time,
    input  wire [                       35:0] push_body,
    input  wire [$clog2(2 * D * D - 1) + 5:0] push_cond,
    input  wire                               flush,
    output wire [                        6:0] count,
    // timed commands
    output wire                               m_cmd_tvalid,
    input  wire                               m_cmd_tready,
    output wire [                       63:0] m_cmd_tdata,
    // condition reads of the latest-result table
    output wire [  $clog2(2 * D * D - 1)-1:0] rd_qid,
    input  wire                               rd_valid,
    input  wire                               rd_value,
    input  wire [                        3:0] rd_rtag,
    // trigger reports
    output wire                               trig_valid,
    output wire [                        7:0] trig_tag,
    output wire                               trig_late,
    // counted events
    output wire                               ev_cmd,
    output wire                               ev_late,
    output wire                               ev_feedback_late,
    output wire                               ev_cond_false
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  `include "cq_seq_time.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ADDR_W        = $clog2(QUEUE_DEPTH);
  localparam integer COUNT_W       = ADDR_W + 1;
  localparam integer SLOTS         = 4;

  // entry {condition, body, timestamp}
  localparam integer ENTRY_W       = SEQ_TIME_W + CMD_BODY_W + COND_W;
  localparam integer ENTRY_BODY    = SEQ_TIME_W;
  localparam integer ENTRY_COND    = SEQ_TIME_W + CMD_BODY_W;

  // condition {enable, QID, residue, polarity}
  localparam integer COND_ENABLE   = COND_W - 1;
  localparam integer COND_QID_LSB  = 1 + SEQ_RTAG_W;
  localparam integer COND_RTAG_LSB = 1;
  localparam integer COND_POLARITY = 0;
  // verilog_format: on

  // ==========================================================================
  // Time base
  // ==========================================================================
  // The two counts ahead of now feed the release compares, so each compare
  // starts from a register.

  reg [SEQ_TIME_W-1:0] now_reg;
  reg [SEQ_TIME_W-1:0] now_plus1_reg;
  reg [SEQ_TIME_W-1:0] now_plus2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg       <= TIME_RESET;
      now_plus1_reg <= TIME_RESET + 1'b1;
      now_plus2_reg <= TIME_RESET + {{(SEQ_TIME_W - 2) {1'b0}}, 2'd2};
    end else begin
      now_reg       <= now_plus1_reg;
      now_plus1_reg <= now_plus2_reg;
      now_plus2_reg <= now_plus2_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Stage slots and entry fields
  // ==========================================================================
  // The oldest entries wait in four slots in front of the RAM, slot 0 being
  // the next to release. Valid bits are a thermometer.

  reg  [   ENTRY_W-1:0] slot_reg       [0:SLOTS-1];
  reg  [     SLOTS-1:0] slot_valid_reg;
  reg                   head_due_reg;
  reg                   head_past_reg;

  wire [   ENTRY_W-1:0] push_entry;
  wire [   ENTRY_W-1:0] ram_rdata;
  wire [SEQ_TIME_W-1:0] head_time;
  wire [SEQ_TIME_W-1:0] second_time;
  wire [    COND_W-1:0] head_cond;

  assign push_entry  = {push_cond, push_body, push_time};
  assign head_time   = slot_reg[0][SEQ_TIME_W-1:0];
  assign second_time = slot_reg[1][SEQ_TIME_W-1:0];
  assign head_cond   = slot_reg[0][ENTRY_COND+:COND_W];

  // ==========================================================================
  // Release decision
  // ==========================================================================
  // The head is decided one cycle before its release. The read data of the
  // latest-result table arriving now was asked for in the previous cycle
  // with the QID of this head.

  reg              out_valid_reg;
  reg              out_fresh_reg;
  reg              out_ontime_reg;
  reg  [CMD_W-1:0] out_data_reg;

  wire             out_free;
  wire             out_accept;
  wire             take;
  wire             cond_enable;
  wire             cond_known;
  wire             cond_true;
  wire             play;
  wire             drop;

  assign out_free    = ~out_valid_reg | m_cmd_tready;
  assign out_accept  = m_cmd_tvalid & m_cmd_tready;
  assign take        = slot_valid_reg[0] & head_due_reg & out_free & ~flush;

  assign cond_enable = head_cond[COND_ENABLE];
  assign cond_known  = rd_valid & (rd_rtag == head_cond[COND_RTAG_LSB+:SEQ_RTAG_W]);
  assign cond_true   = cond_known & (rd_value == head_cond[COND_POLARITY]);
  assign play        = take & (~cond_enable | cond_true);
  assign drop        = take & cond_enable & ~cond_true;

  // ==========================================================================
  // Slot and RAM moves
  // ==========================================================================
  // Reads are issued only while the slots and the read in flight leave
  // room, and pushes bypass the RAM only while it is empty. Both rules
  // ignore this cycle's take, so m_cmd_tready reaches only the shift. They
  // keep two slots filled whenever the RAM holds entries, which the
  // condition read below relies on.

  reg                fetch_reg;
  reg  [COUNT_W-1:0] ram_count_reg;
  reg  [ ADDR_W-1:0] ram_wr_ptr_reg;
  reg  [ ADDR_W-1:0] ram_rd_ptr_reg;

  wire [  SLOTS-1:0] after_take;
  wire [  SLOTS-1:0] fill_pos;
  wire [  SLOTS-1:0] push_pos;
  wire               room;
  wire               bypass;
  wire               ram_write;
  wire               ram_read;
  wire [  SLOTS-2:0] shift;
  wire [  SLOTS-1:1] fill;
  wire [  SLOTS-1:0] load;
  wire [  SLOTS-1:0] slot_valid_next;

  assign after_take      = take ? {1'b0, slot_valid_reg[SLOTS-1:1]} : slot_valid_reg;
  assign fill_pos        = after_take ^ {after_take[SLOTS-2:0], 1'b1};
  assign push_pos        = fetch_reg ? {fill_pos[SLOTS-2:0], 1'b0} : fill_pos;

  assign room            = ~slot_valid_reg[SLOTS-1] & ~(fetch_reg & slot_valid_reg[SLOTS-2]);
  assign bypass          = push_valid & ~flush & room & (ram_count_reg == {COUNT_W{1'b0}});
  assign ram_write       = push_valid & ~flush & ~bypass;
  assign ram_read        = room & ~flush & (ram_count_reg != {COUNT_W{1'b0}});

  // slot 0 never takes a RAM word
  assign shift           = slot_valid_reg[SLOTS-1:1] & {(SLOTS - 1) {take}};
  assign fill            = fill_pos[SLOTS-1:1] & {(SLOTS - 1) {fetch_reg}};
  assign load            = push_pos & {SLOTS{bypass}};
  assign slot_valid_next = after_take | {fill, 1'b0} | load;

  genvar slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      if (slot == 0) begin : g_head
        always @(posedge clk) begin
          if (shift[slot]) begin
            slot_reg[slot] <= slot_reg[slot+1];
          end else if (load[slot]) begin
            slot_reg[slot] <= push_entry;
          end
        end
      end else if (slot < SLOTS - 1) begin : g_middle
        always @(posedge clk) begin
          if (shift[slot]) begin
            slot_reg[slot] <= slot_reg[slot+1];
          end else if (fill[slot]) begin
            slot_reg[slot] <= ram_rdata;
          end else if (load[slot]) begin
            slot_reg[slot] <= push_entry;
          end
        end
      end else begin : g_tail
        always @(posedge clk) begin
          if (fill[slot]) begin
            slot_reg[slot] <= ram_rdata;
          end else if (load[slot]) begin
            slot_reg[slot] <= push_entry;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      fetch_reg      <= 1'b0;
      ram_count_reg  <= {COUNT_W{1'b0}};
      ram_wr_ptr_reg <= {ADDR_W{1'b0}};
      ram_rd_ptr_reg <= {ADDR_W{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_next;
      fetch_reg      <= ram_read;
      ram_count_reg  <= ram_count_reg + ram_write - ram_read;
      if (ram_write) ram_wr_ptr_reg <= ram_wr_ptr_reg + 1'b1;
      if (ram_read) ram_rd_ptr_reg <= ram_rd_ptr_reg + 1'b1;
    end
  end

  cq_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH),
      .HOLD (0)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(ram_rd_ptr_reg),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(ram_wr_ptr_reg),
      .wdata(push_entry)
  );

  // ==========================================================================
  // Next head: time flags and condition read
  // ==========================================================================
  // Due means the timestamp is at most the next cycle, past that it is at
  // most this cycle. Both are worked out a cycle early from whichever entry
  // becomes the head.

  wire head_keep;
  wire head_shift;
  wire head_push;
  reg  head_due_next;
  reg  head_past_next;

  assign head_keep  = slot_valid_reg[0] & ~take;
  assign head_shift = take & slot_valid_reg[1];
  assign head_push  = bypass & push_pos[0];

  always @(*) begin
    head_due_next  = 1'b0;
    head_past_next = 1'b0;
    if (head_keep) begin
      head_due_next  = ~time_before(now_plus2_reg, head_time);
      head_past_next = head_due_reg;
    end else if (head_shift) begin
      head_due_next  = ~time_before(now_plus2_reg, second_time);
      head_past_next = ~time_before(now_plus1_reg, second_time);
    end else if (head_push) begin
      head_due_next  = ~time_before(now_plus2_reg, push_time);
      head_past_next = ~time_before(now_plus1_reg, push_time);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_due_reg  <= 1'b0;
      head_past_reg <= 1'b0;
    end else begin
      head_due_reg  <= head_due_next;
      head_past_reg <= head_past_next;
    end
  end

  // The next head can release in two cycles at the earliest, so its QID is
  // read now. The select follows this cycle's take, which makes rd_qid
  // combinational from m_cmd_tready and push_cond.
  assign rd_qid = head_shift ? slot_reg[1][ENTRY_COND+COND_QID_LSB+:SEQ_QID_W] :
      head_keep ? head_cond[COND_QID_LSB+:SEQ_QID_W] : push_cond[COND_QID_LSB+:SEQ_QID_W];

  // ==========================================================================
  // Output register
  // ==========================================================================
  // A flush in B + 1 keeps only a command presented in B. A command first
  // presented in B + 1 was decided before the flush was known, so its valid
  // is masked in that cycle and it is discarded.

  wire kept;
  wire out_valid_next;

  assign kept           = out_valid_reg & ~out_fresh_reg & ~m_cmd_tready;
  assign out_valid_next = flush ? kept : play | (out_valid_reg & ~m_cmd_tready);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_fresh_reg  <= 1'b0;
      out_ontime_reg <= 1'b0;
    end else begin
      out_valid_reg  <= out_valid_next;
      out_fresh_reg  <= play;
      out_ontime_reg <= play & ~head_past_reg;
    end
  end

  always @(posedge clk) begin
    if (play) begin
      out_data_reg <= {slot_reg[0][ENTRY_BODY+:CMD_BODY_W], head_time[CMD_STAMP_W-1:0]};
    end
  end

  assign m_cmd_tvalid = out_valid_reg & ~(flush & out_fresh_reg) & rst_n;
  assign m_cmd_tdata  = out_data_reg;

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  // A drop leaves the count at the end of its release cycle.

  reg  [COUNT_W-1:0] count_reg;
  reg                drop_unknown_reg;
  reg                drop_false_reg;
  wire               dropped;

  assign dropped = drop_unknown_reg | drop_false_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (flush) begin
      count_reg <= {{(COUNT_W - 1) {1'b0}}, kept};
    end else begin
      count_reg <= count_reg + push_valid - out_accept - dropped;
    end
  end

  assign count = count_reg;

  // ==========================================================================
  // Events and trigger reports
  // ==========================================================================

  reg                  ev_cmd_reg;
  reg                  ev_late_reg;
  reg                  trig_valid_reg;
  reg  [SEQ_TAG_W-1:0] trig_tag_reg;
  reg                  trig_late_reg;
  wire [          1:0] out_kind;
  wire                 out_trigger;

  assign out_kind    = out_data_reg[CMD_KIND_LSB+:2];
  assign out_trigger = (out_kind == CMD_SYNDROME) | (out_kind == CMD_FINAL);

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_cmd_reg       <= 1'b0;
      ev_late_reg      <= 1'b0;
      trig_valid_reg   <= 1'b0;
      trig_tag_reg     <= {SEQ_TAG_W{1'b0}};
      trig_late_reg    <= 1'b0;
      drop_unknown_reg <= 1'b0;
      drop_false_reg   <= 1'b0;
    end else begin
      ev_cmd_reg       <= out_accept;
      ev_late_reg      <= out_accept & ~out_ontime_reg;
      trig_valid_reg   <= out_accept & out_trigger;
      trig_tag_reg     <= out_data_reg[CMD_TAG_LSB+:SEQ_TAG_W];
      trig_late_reg    <= ~out_ontime_reg;
      drop_unknown_reg <= drop & ~cond_known;
      drop_false_reg   <= drop & cond_known;
    end
  end

  // a drop in B + 1 belongs to a discarded command
  assign ev_cmd           = ev_cmd_reg;
  assign ev_late          = ev_late_reg;
  assign ev_feedback_late = drop_unknown_reg & ~flush;
  assign ev_cond_false    = drop_false_reg & ~flush;
  assign trig_valid       = trig_valid_reg;
  assign trig_tag         = trig_tag_reg;
  assign trig_late        = trig_late_reg;
  assign now              = now_reg;

endmodule
