// ============================================================================
// cq_seq_core.v : sequencer program fetch, decode and execute
// ============================================================================

module cq_seq_core #(
    parameter integer        D           = 17,
    parameter         [47:0] TIME_RESET  = 48'd0,
    parameter integer        QUEUE_DEPTH = 64
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // control and status
    input  wire                             run,
    input  wire                             abort,
    input  wire [                      9:0] start_pc,
    output wire                             running,
    output wire                             busy,
    output wire                             error_halt,
    output wire                             exp_open,
    output wire [                      9:0] pc,
    output wire [                     15:0] experiments,
    output wire [                      9:0] error_pc,
    output wire [                      1:0] error_cause,
    // program RAM window
    input  wire                             prog_we,
    input  wire                             prog_re,
    input  wire [                      9:0] prog_addr,
    input  wire [                     63:0] prog_wdata,
    output wire                             prog_rvalid,
    output wire [                     63:0] prog_rdata,
    // time and queue
    input  wire [                     47:0] now,
    input  wire [                      6:0] queue_count,
    output wire                             push_valid,
    output wire [                     47:0] push_time,
    output wire [                     35:0] push_body,
    output wire [$clog2(2 * D * D - 1)+5:0] push_cond,
    output wire                             flush,
    // slot allocation
    output wire                             alloc_valid,
    output wire [                      7:0] alloc_tag,
    output wire                             alloc_final,
    output wire                             alloc_first,
    output wire                             alloc_slip,
    output wire                             alloc_basis,
    output wire                             alloc_mode,
    output wire [                     15:0] alloc_exp,
    input  wire [                      3:0] slot_busy,
    output wire                             close_valid,
    output wire                             close_first,
    output wire                             close_basis,
    output wire                             close_mode,
    output wire [                     15:0] close_exp,
    // credit returns and joins
    input  wire                             pop_x,
    input  wire                             pop_z,
    input  wire                             round_skip,
    input  wire                             exp_closed,
    input  wire                             result_joined,
    // condition reads
    output wire [$clog2(2 * D * D - 1)-1:0] rd_qid,
    input  wire                             rd_valid,
    input  wire                             rd_value,
    input  wire [                      3:0] rd_rtag,
    output wire                             lq_type,
    output wire [                     15:0] lq_exp,
    output wire [                      5:0] lq_segments,
    input  wire                             lq_known,
    input  wire                             lq_value,
    // counted events
    output wire                             ev_slip,
    output wire                             ev_program_error,
    output wire                             ev_program_irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  `include "cq_seq_time.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer             PROG_DEPTH    = 1 << SEQ_PC_W;
  localparam integer             OCC_W         = 7;
  localparam integer             OPEN_W        = 3;
  localparam integer             DEPTH_W       = 2;

  localparam [FIFO_COUNT_W-1:0]  RESERVE_LIMIT = 7'd62;
  localparam [FIFO_COUNT_W-1:0]  START_LIMIT   = 7'd63;
  localparam [OPEN_W-1:0]        MAX_OPEN      = 3'd4;

  // decoded instruction kinds, one bit each
  localparam integer             NUM_KINDS     = 15;
  localparam integer             K_START       = 0;
  localparam integer             K_PLAY        = 1;
  localparam integer             K_CPLAY       = 2;
  localparam integer             K_MEAS        = 3;
  localparam integer             K_WAIT        = 4;
  localparam integer             K_RETIME      = 5;
  localparam integer             K_LOOP        = 6;
  localparam integer             K_ENDLOOP     = 7;
  localparam integer             K_JUMP        = 8;
  localparam integer             K_BIT         = 9;
  localparam integer             K_LOGICAL     = 10;
  localparam integer             K_END         = 11;
  localparam integer             K_IRQ         = 12;
  localparam integer             K_HALT        = 13;
  localparam integer             K_ILLEGAL     = 14;
  // verilog_format: on

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // program RAM
  wire                     ram_en;
  wire                     ram_we;
  wire [     SEQ_PC_W-1:0] ram_addr;
  wire [       INSN_W-1:0] ram_rdata;

  // run control
  reg                      running_reg;
  reg                      busy_reg;
  wire                     run_start;
  wire                     terminate;
  wire                     stop;

  // fetch and execute stages
  reg  [     SEQ_PC_W-1:0] fetch_pc_reg;
  reg                      fetch_valid_reg;
  reg  [     SEQ_PC_W-1:0] fetch_addr_reg;
  reg                      ex_valid_reg;
  reg  [     SEQ_PC_W-1:0] ex_pc_reg;
  reg  [       INSN_W-1:0] ir_reg;
  reg  [    NUM_KINDS-1:0] kind_reg;
  wire                     ex_free;
  wire                     load_ir;
  wire                     fetch_go;
  wire                     fire;
  wire                     redirect;
  wire [     SEQ_PC_W-1:0] redirect_pc;

  // experiment and tag state
  reg                      in_exp_reg;
  reg                      final_done_reg;
  reg                      meas_seen_reg;
  reg                      started_any_reg;
  reg                      basis_reg;
  reg                      mode_reg;
  reg  [    SEQ_EXP_W-1:0] experiments_reg;
  reg  [    SEQ_EXP_W-1:0] cur_exp_reg;
  reg  [    SEQ_TAG_W-1:0] tag_reg;
  reg  [       OPEN_W-1:0] unjoined_reg;
  reg  [       OPEN_W-1:0] unclosed_reg;
  wire [       OPEN_W-1:0] unclosed_next;

  // loop stack, level 0 outer and level 1 inner
  reg  [      DEPTH_W-1:0] depth_reg;
  reg  [     SEQ_PC_W-1:0] loop_addr0_reg;
  reg  [     SEQ_PC_W-1:0] loop_addr1_reg;
  reg  [   SEQ_LOOP_W-1:0] loop_count0_reg;
  reg  [   SEQ_LOOP_W-1:0] loop_count1_reg;

  // program time
  reg  [   SEQ_TIME_W-1:0] pt_reg;
  reg                      pt_past_reg;
  reg  [   SEQ_TIME_W-1:0] anchor_reg;
  reg  [   SEQ_TIME_W-1:0] now_prev_reg;

  // credit
  reg  [ FIFO_COUNT_W-1:0] reserved_x_reg;
  reg  [ FIFO_COUNT_W-1:0] reserved_z_reg;

  // conditions
  reg  [   SEQ_RTAG_W-1:0] residue_reg;
  reg  [              1:0] meas_recent_reg;
  reg                      credit_wait_reg;
  reg                      slip_seen_reg;

  // outputs
  reg                      push_valid_reg;
  reg  [   SEQ_TIME_W-1:0] push_time_reg;
  reg  [   CMD_BODY_W-1:0] push_body_reg;
  reg  [       COND_W-1:0] push_cond_reg;
  reg                      flush_reg;
  reg                      alloc_valid_reg;
  reg  [    SEQ_TAG_W-1:0] alloc_tag_reg;
  reg                      alloc_final_reg;
  reg                      alloc_first_reg;
  reg                      alloc_slip_reg;
  reg                      alloc_basis_reg;
  reg                      alloc_mode_reg;
  reg  [    SEQ_EXP_W-1:0] alloc_exp_reg;
  reg                      close_valid_reg;
  reg                      close_first_reg;
  reg                      close_basis_reg;
  reg                      close_mode_reg;
  reg  [    SEQ_EXP_W-1:0] close_exp_reg;
  reg  [     SEQ_PC_W-1:0] pc_reg;
  reg  [     SEQ_PC_W-1:0] error_pc_reg;
  reg  [              1:0] error_cause_reg;
  reg                      error_halt_reg;
  reg                      ev_program_error_reg;
  reg                      ev_program_irq_reg;
  reg                      prog_rvalid_reg;

  // ==========================================================================
  // Instruction fields
  // ==========================================================================

  wire [    INSN_OP_W-1:0] fetch_op;
  wire [  INSN_COND_W-1:0] fetch_cond;
  reg  [    NUM_KINDS-1:0] fetch_kind;

  wire [INSN_OFFSET_W-1:0] ir_offset;
  wire [INSN_TARGET_W-1:0] ir_target;
  wire [  INSN_WAIT_W-1:0] ir_cycles;
  wire [   SEQ_LOOP_W-1:0] ir_count;
  wire [   SEQ_RTAG_W-1:0] ir_backref;
  wire                     ir_polarity;
  wire                     ir_final;

  assign fetch_op    = ram_rdata[INSN_OP_LSB+:INSN_OP_W];
  assign fetch_cond  = ram_rdata[INSN_COND_LSB+:INSN_COND_W];

  assign ir_offset   = ir_reg[INSN_OFFSET_LSB+:INSN_OFFSET_W];
  assign ir_target   = ir_reg[INSN_TARGET_LSB+:INSN_TARGET_W];
  assign ir_cycles   = ir_reg[INSN_WAIT_W-1:0];
  assign ir_count    = ir_reg[SEQ_LOOP_W-1:0];
  assign ir_backref  = ir_reg[INSN_BACKREF_LSB+:INSN_BACKREF_W];
  assign ir_polarity = ir_reg[INSN_POLARITY];
  assign ir_final    = ir_reg[INSN_FINAL];

  // decode of the word leaving the RAM
  always @(*) begin
    fetch_kind = {NUM_KINDS{1'b0}};
    case (fetch_op)
      OP_NOP:     fetch_kind = {NUM_KINDS{1'b0}};
      OP_START:   fetch_kind[K_START] = 1'b1;
      OP_PLAY:    fetch_kind[K_PLAY] = 1'b1;
      OP_CPLAY:   fetch_kind[K_CPLAY] = 1'b1;
      OP_MEAS:    fetch_kind[K_MEAS] = 1'b1;
      OP_WAIT:    fetch_kind[K_WAIT] = 1'b1;
      OP_RETIME:  fetch_kind[K_RETIME] = 1'b1;
      OP_LOOP:    fetch_kind[K_LOOP] = 1'b1;
      OP_ENDLOOP: fetch_kind[K_ENDLOOP] = 1'b1;
      OP_BRANCH: begin
        case (fetch_cond)
          COND_ALWAYS:  fetch_kind[K_JUMP] = 1'b1;
          COND_BIT:     fetch_kind[K_BIT] = 1'b1;
          COND_LOGICAL: fetch_kind[K_LOGICAL] = 1'b1;
          default:      fetch_kind[K_ILLEGAL] = 1'b1;
        endcase
      end
      OP_END:     fetch_kind[K_END] = 1'b1;
      OP_IRQ:     fetch_kind[K_IRQ] = 1'b1;
      OP_HALT:    fetch_kind[K_HALT] = 1'b1;
      default:    fetch_kind[K_ILLEGAL] = 1'b1;
    endcase
  end

  // ==========================================================================
  // Program errors
  // ==========================================================================

  wire       err_illegal;
  wire       err_loop;
  wire       err_no_final;
  wire       err_any;
  wire       prog_error;
  wire [1:0] err_cause;

  assign err_illegal = kind_reg[K_ILLEGAL] | (kind_reg[K_START] & in_exp_reg) |
      ((kind_reg[K_MEAS] | kind_reg[K_END]) & ~in_exp_reg) |
      (kind_reg[K_MEAS] & final_done_reg) | (kind_reg[K_HALT] & in_exp_reg);
  assign err_loop = (kind_reg[K_LOOP] & (depth_reg == 2'd2)) |
      (kind_reg[K_ENDLOOP] & (depth_reg == 2'd0));
  assign err_no_final = kind_reg[K_END] & in_exp_reg & ~final_done_reg;
  assign err_any = err_illegal | err_loop | err_no_final;
  assign err_cause = err_illegal ? PERR_ILLEGAL : err_loop ? PERR_LOOP : PERR_NO_FINAL;

  // an abort in the same cycle wins, so the instruction is not executed at all
  assign prog_error = ex_valid_reg & err_any & ~abort;

  // ==========================================================================
  // Conditions
  // ==========================================================================

  // The table answers one cycle after the query, so the query names the
  // instruction that will sit in the execute stage next cycle: the branch
  // held there, or the word leaving the RAM.
  wire                  bit_ready;
  wire                  logical_ready;
  wire                  cond_ready;
  wire                  cond_value;
  wire                  hold_query;
  wire [    INSN_W-1:0] query_word;
  wire [SEQ_RTAG_W-1:0] query_backref;
  wire [SEQ_RTAG_W-1:0] cplay_residue;

  assign bit_ready = rd_valid & (rd_rtag == residue_reg) & ~|meas_recent_reg;
  assign logical_ready = lq_known & started_any_reg;
  assign cond_ready = kind_reg[K_BIT] ? bit_ready : logical_ready;
  assign cond_value = kind_reg[K_BIT] ? rd_value : lq_value;

  assign hold_query = ex_valid_reg & (kind_reg[K_BIT] | kind_reg[K_LOGICAL]) & ~cond_ready;
  assign query_word = hold_query ? ir_reg : ram_rdata;
  assign query_backref = query_word[INSN_BACKREF_LSB+:INSN_BACKREF_W];

  // CPLAY takes the tag as it stands in its execute cycle
  assign cplay_residue = tag_reg[SEQ_RTAG_W-1:0] - 1'b1 - ir_backref;

  // A branch on a bit waits three cycles after a MEAS, so the tag is stable
  // for a cycle before the branch can use the residue.
  always @(posedge clk) begin
    if (!rst_n) begin
      residue_reg     <= {SEQ_RTAG_W{1'b0}};
      meas_recent_reg <= 2'b00;
    end else begin
      residue_reg     <= tag_reg[SEQ_RTAG_W-1:0] - 1'b1 - query_backref;
      meas_recent_reg <= {meas_recent_reg[0], fire & kind_reg[K_MEAS]};
    end
  end

  // ==========================================================================
  // Stalls
  // ==========================================================================

  wire [OCC_W-1:0] queue_occupancy;
  wire             queue_full;
  wire             slot_free;
  wire             fifo_room;
  wire             credit;
  wire             start_ready;
  wire             start_go;
  wire             stall;

  // the push of the previous instruction is not yet in the count
  assign queue_occupancy = queue_count + {{(OCC_W - 1) {1'b0}}, push_valid_reg};
  assign queue_full = queue_occupancy >= QUEUE_DEPTH[OCC_W-1:0];

  assign slot_free = ~slot_busy[tag_reg[SEQ_RSLOT_W-1:0]];
  assign fifo_room = (reserved_x_reg <= RESERVE_LIMIT) & (reserved_z_reg <= RESERVE_LIMIT);
  assign credit = slot_free & fifo_room;

  // A START leaves one entry of each FIFO for its experiment's closing beat,
  // also while an earlier aborted experiment's closing beat still waits.
  assign start_ready = (unjoined_reg < MAX_OPEN) & (reserved_x_reg <= START_LIMIT) &
      (reserved_z_reg <= START_LIMIT);

  assign stall = ((kind_reg[K_PLAY] | kind_reg[K_CPLAY] | kind_reg[K_MEAS]) & queue_full) |
      (kind_reg[K_MEAS] & ~credit) | (kind_reg[K_START] & ~start_ready) |
      ((kind_reg[K_BIT] | kind_reg[K_LOGICAL]) & ~cond_ready);

  assign fire = ex_valid_reg & ~err_any & ~stall & ~abort;

  // START written out alone, because the open flag and the logical query
  // take it in the same cycle
  assign start_go = ex_valid_reg & kind_reg[K_START] & ~in_exp_reg & start_ready & ~abort;

  // ==========================================================================
  // Run control
  // ==========================================================================

  wire taken;
  wire loop_back;

  assign run_start = run & ~running_reg & ~busy_reg;
  assign terminate = abort | prog_error;
  assign stop = terminate | (fire & kind_reg[K_HALT]);

  assign taken = (kind_reg[K_JUMP] | ((kind_reg[K_BIT] | kind_reg[K_LOGICAL]) &
                                      (cond_value == ir_polarity)));
  assign loop_back = kind_reg[K_ENDLOOP] &
      ((depth_reg == 2'd2) ? (loop_count1_reg != 0) : (loop_count0_reg != 0));
  assign redirect = fire & (taken | loop_back);
  assign redirect_pc = kind_reg[K_ENDLOOP] ?
      ((depth_reg == 2'd2) ? loop_addr1_reg : loop_addr0_reg) : ir_target;

  assign unclosed_next = unclosed_reg + {{(OPEN_W - 1) {1'b0}}, start_go} -
      {{(OPEN_W - 1) {1'b0}}, exp_closed};

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      busy_reg    <= 1'b0;
    end else begin
      if (run_start) begin
        running_reg <= 1'b1;
      end else if (stop) begin
        running_reg <= 1'b0;
      end
      busy_reg <= (busy_reg | terminate) & (unclosed_next != 0);
    end
  end

  // ==========================================================================
  // Fetch and execute stages
  // ==========================================================================

  // Fetch runs two cycles ahead of execute. A stall disables the RAM, whose
  // read data then holds the next word. The fetch stage refills in every
  // load_ir cycle, so an executing instruction always has a fetched word
  // behind it, and only stop and redirect empty the two stages.
  assign ex_free  = ~ex_valid_reg | fire;
  assign load_ir  = fetch_valid_reg & ex_free & ~redirect & ~stop;
  assign fetch_go = running_reg & ~stop & ~redirect & (~fetch_valid_reg | load_ir);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pc_reg    <= {SEQ_PC_W{1'b0}};
      fetch_valid_reg <= 1'b0;
      fetch_addr_reg  <= {SEQ_PC_W{1'b0}};
    end else if (run_start) begin
      fetch_pc_reg    <= start_pc + 1'b1;
      fetch_valid_reg <= 1'b1;
      fetch_addr_reg  <= start_pc;
    end else if (stop) begin
      fetch_valid_reg <= 1'b0;
    end else if (redirect) begin
      fetch_pc_reg    <= redirect_pc;
      fetch_valid_reg <= 1'b0;
    end else if (fetch_go) begin
      fetch_pc_reg    <= fetch_pc_reg + 1'b1;
      fetch_valid_reg <= 1'b1;
      fetch_addr_reg  <= fetch_pc_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ex_valid_reg <= 1'b0;
      ex_pc_reg    <= {SEQ_PC_W{1'b0}};
      kind_reg     <= {NUM_KINDS{1'b0}};
    end else if (stop || redirect) begin
      ex_valid_reg <= 1'b0;
    end else if (load_ir) begin
      ex_valid_reg <= 1'b1;
      ex_pc_reg    <= fetch_addr_reg;
      kind_reg     <= fetch_kind;
    end
  end

  always @(posedge clk) begin
    if (load_ir) begin
      ir_reg <= ram_rdata;
    end
  end

  // ==========================================================================
  // Program RAM
  // ==========================================================================

  // The register block uses the window only while the core is halted.
  assign ram_en   = running_reg ? fetch_go : (run_start | prog_we | prog_re);
  assign ram_we   = ~running_reg & ~run_start & prog_we;
  assign ram_addr = running_reg ? fetch_pc_reg : (run_start ? start_pc : prog_addr);

  cq_ram_1rw #(
      .WIDTH(INSN_W),
      .DEPTH(PROG_DEPTH)
  ) u_prog_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(prog_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_rvalid_reg <= 1'b0;
    end else begin
      prog_rvalid_reg <= ~running_reg & ~run_start & prog_re;
    end
  end

  // ==========================================================================
  // Program time
  // ==========================================================================

  // The anchor is now plus the offset field of the instruction in the
  // execute stage, prepared a cycle early so that START is one compare and
  // RETIME a plain load.
  wire [SEQ_TIME_W-1:0] fetch_anchor;
  wire [SEQ_TIME_W-1:0] wait_time;
  wire [SEQ_TIME_W-1:0] cmd_time;
  wire                  anchor_later;
  wire                  pt_load;

  assign fetch_anchor = now + {{(SEQ_TIME_W - INSN_OFFSET_W) {1'b0}},
                               ram_rdata[INSN_OFFSET_LSB+:INSN_OFFSET_W]} + 1'b1;
  assign wait_time = pt_reg + {{(SEQ_TIME_W - INSN_WAIT_W) {1'b0}}, ir_cycles};
  assign cmd_time = pt_reg + {{(SEQ_TIME_W - INSN_OFFSET_W) {1'b0}}, ir_offset};
  assign anchor_later = time_before(pt_reg, anchor_reg) | pt_past_reg;
  assign pt_load = fire & (kind_reg[K_WAIT] | kind_reg[K_RETIME] | kind_reg[K_START]);

  always @(posedge clk) begin
    if (!rst_n) begin
      pt_reg <= TIME_RESET;
    end else if (fire) begin
      if (kind_reg[K_WAIT]) begin
        pt_reg <= wait_time;
      end else if (kind_reg[K_RETIME] || (kind_reg[K_START] && anchor_later)) begin
        pt_reg <= anchor_reg;
      end
    end
  end

  // PT stays put while the core is idle, and after 2^47 cycles it would
  // compare as ahead of now. Once PT is behind now the flag keeps it there
  // for START until PT is loaded again.
  always @(posedge clk) begin
    if (!rst_n) begin
      pt_past_reg <= 1'b0;
    end else begin
      pt_past_reg <= ~pt_load & (pt_past_reg | time_before(pt_reg, now));
    end
  end

  always @(posedge clk) begin
    if (load_ir) begin
      anchor_reg <= fetch_anchor;
    end else begin
      anchor_reg <= anchor_reg + 1'b1;
    end
    now_prev_reg <= now;
  end

  // ==========================================================================
  // Experiments, tags and loops
  // ==========================================================================

  wire meas_fire;
  wire close_need;

  assign meas_fire  = fire & kind_reg[K_MEAS];
  assign close_need = terminate & in_exp_reg & ~final_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_exp_reg      <= 1'b0;
      final_done_reg  <= 1'b0;
      meas_seen_reg   <= 1'b0;
      started_any_reg <= 1'b0;
      basis_reg       <= 1'b0;
      mode_reg        <= 1'b0;
      experiments_reg <= {SEQ_EXP_W{1'b0}};
      cur_exp_reg     <= {SEQ_EXP_W{1'b0}};
      tag_reg         <= {SEQ_TAG_W{1'b0}};
      unjoined_reg    <= {OPEN_W{1'b0}};
      unclosed_reg    <= {OPEN_W{1'b0}};
    end else begin
      if (terminate || (fire && kind_reg[K_END])) begin
        in_exp_reg <= 1'b0;
      end else if (start_go) begin
        in_exp_reg      <= 1'b1;
        final_done_reg  <= 1'b0;
        meas_seen_reg   <= 1'b0;
        started_any_reg <= 1'b1;
        basis_reg       <= ir_reg[INSN_BASIS];
        mode_reg        <= ir_reg[INSN_MODE];
        experiments_reg <= experiments_reg + 1'b1;
        cur_exp_reg     <= experiments_reg;
      end else if (meas_fire) begin
        final_done_reg <= final_done_reg | ir_final;
        meas_seen_reg  <= 1'b1;
        tag_reg        <= tag_reg + 1'b1;
      end

      unjoined_reg <= unjoined_reg + {{(OPEN_W - 1) {1'b0}}, start_go} -
          {{(OPEN_W - 1) {1'b0}}, result_joined};
      unclosed_reg <= unclosed_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      depth_reg       <= {DEPTH_W{1'b0}};
      loop_addr0_reg  <= {SEQ_PC_W{1'b0}};
      loop_addr1_reg  <= {SEQ_PC_W{1'b0}};
      loop_count0_reg <= {SEQ_LOOP_W{1'b0}};
      loop_count1_reg <= {SEQ_LOOP_W{1'b0}};
    end else if (run_start) begin
      depth_reg <= {DEPTH_W{1'b0}};
    end else if (fire && kind_reg[K_LOOP]) begin
      depth_reg <= depth_reg + 1'b1;
      if (depth_reg == 2'd0) begin
        loop_addr0_reg  <= ex_pc_reg + 1'b1;
        loop_count0_reg <= ir_count;
      end else begin
        loop_addr1_reg  <= ex_pc_reg + 1'b1;
        loop_count1_reg <= ir_count;
      end
    end else if (fire && kind_reg[K_ENDLOOP]) begin
      if (!loop_back) begin
        depth_reg <= depth_reg - 1'b1;
      end else if (depth_reg == 2'd2) begin
        loop_count1_reg <= loop_count1_reg - 1'b1;
      end else begin
        loop_count0_reg <= loop_count0_reg - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Credit
  // ==========================================================================

  // Each MEAS and each closing beat of an aborted experiment reserves one
  // round in both FIFOs until the beat leaves or its slot is skipped.
  wire [FIFO_COUNT_W-1:0] reserve;

  assign reserve = {{(FIFO_COUNT_W - 1) {1'b0}}, meas_fire | close_need};

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_x_reg <= {FIFO_COUNT_W{1'b0}};
      reserved_z_reg <= {FIFO_COUNT_W{1'b0}};
    end else begin
      reserved_x_reg <= reserved_x_reg + reserve - {{(FIFO_COUNT_W - 1) {1'b0}}, pop_x} -
          {{(FIFO_COUNT_W - 1) {1'b0}}, round_skip};
      reserved_z_reg <= reserved_z_reg + reserve - {{(FIFO_COUNT_W - 1) {1'b0}}, pop_z} -
          {{(FIFO_COUNT_W - 1) {1'b0}}, round_skip};
    end
  end

  // ==========================================================================
  // Slip
  // ==========================================================================

  // A credit stall in cycle c is compared with its trigger time in c + 1,
  // when that time is in push_time_reg, so the slip event of cycle c is
  // decided from registers in c + 1.
  wire slip_cycle;

  assign slip_cycle = credit_wait_reg & ~time_before(now_prev_reg, push_time_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_wait_reg <= 1'b0;
      slip_seen_reg   <= 1'b0;
    end else begin
      credit_wait_reg <= ex_valid_reg & kind_reg[K_MEAS] & ~err_any & ~abort & ~credit;
      if (load_ir || stop || meas_fire) begin
        slip_seen_reg <= 1'b0;
      end else if (slip_cycle) begin
        slip_seen_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pushes, allocation and closing entries
  // ==========================================================================

  reg [          1:0] cmd_kind;
  reg [SEQ_TAG_W-1:0] cmd_tag;

  always @(*) begin
    cmd_kind = CMD_PLAY;
    cmd_tag  = {SEQ_TAG_W{1'b0}};
    if (kind_reg[K_MEAS]) begin
      cmd_kind = ir_final ? CMD_FINAL : CMD_SYNDROME;
      cmd_tag  = tag_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid_reg  <= 1'b0;
      alloc_valid_reg <= 1'b0;
      close_valid_reg <= 1'b0;
      flush_reg       <= 1'b0;
    end else begin
      push_valid_reg  <= fire & (kind_reg[K_PLAY] | kind_reg[K_CPLAY] | kind_reg[K_MEAS]);
      alloc_valid_reg <= meas_fire;
      close_valid_reg <= close_need;
      flush_reg       <= terminate;
    end
  end

  // the time follows the execute stage every cycle, for the slip compare
  always @(posedge clk) begin
    if (ex_valid_reg) begin
      push_time_reg <= cmd_time;
    end
    if (fire) begin
      push_body_reg <= {
        cmd_kind,
        ir_target,
        ir_reg[INSN_WAVE_LSB+:INSN_WAVE_W],
        ir_reg[INSN_PARAM_LSB+:INSN_PARAM_W],
        cmd_tag
      };
      push_cond_reg <= kind_reg[K_CPLAY] ?
          {1'b1, ir_reg[INSN_QUBIT_LSB+:SEQ_QID_W], cplay_residue, ir_polarity} : {COND_W{1'b0}};
    end
    if (meas_fire) begin
      alloc_tag_reg   <= tag_reg;
      alloc_final_reg <= ir_final;
      alloc_first_reg <= ~meas_seen_reg;
      alloc_slip_reg  <= slip_seen_reg | slip_cycle;
      alloc_basis_reg <= basis_reg;
      alloc_mode_reg  <= mode_reg;
      alloc_exp_reg   <= cur_exp_reg;
    end
    if (close_need) begin
      close_first_reg <= ~meas_seen_reg;
      close_basis_reg <= basis_reg;
      close_mode_reg  <= mode_reg;
      close_exp_reg   <= cur_exp_reg;
    end
  end

  // ==========================================================================
  // Status and events
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_reg               <= {SEQ_PC_W{1'b0}};
      error_pc_reg         <= {SEQ_PC_W{1'b0}};
      error_cause_reg      <= PERR_NONE;
      error_halt_reg       <= 1'b0;
      ev_program_error_reg <= 1'b0;
      ev_program_irq_reg   <= 1'b0;
    end else begin
      if (fire) begin
        pc_reg <= ex_pc_reg;
      end
      if (prog_error) begin
        error_pc_reg    <= ex_pc_reg;
        error_cause_reg <= err_cause;
      end
      if (prog_error) begin
        error_halt_reg <= 1'b1;
      end else if (run_start) begin
        error_halt_reg <= 1'b0;
      end
      ev_program_error_reg <= prog_error;
      ev_program_irq_reg   <= fire & kind_reg[K_IRQ];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Running drops in the abort or error cycle itself, and the open flag
  // rises in the cycle of the START, both from registered terms only.
  assign running          = running_reg & ~terminate;
  assign busy             = busy_reg & (unclosed_next != 0);
  assign error_halt       = error_halt_reg;
  assign exp_open         = (unclosed_next != 0);
  assign pc               = pc_reg;
  assign experiments      = experiments_reg;
  assign error_pc         = error_pc_reg;
  assign error_cause      = error_cause_reg;

  assign prog_rvalid      = prog_rvalid_reg;
  assign prog_rdata       = ram_rdata;

  assign push_valid       = push_valid_reg;
  assign push_time        = push_time_reg;
  assign push_body        = push_body_reg;
  assign push_cond        = push_cond_reg;
  assign flush            = flush_reg;

  assign alloc_valid      = alloc_valid_reg;
  assign alloc_tag        = alloc_tag_reg;
  assign alloc_final      = alloc_final_reg;
  assign alloc_first      = alloc_first_reg;
  assign alloc_slip       = alloc_slip_reg;
  assign alloc_basis      = alloc_basis_reg;
  assign alloc_mode       = alloc_mode_reg;
  assign alloc_exp        = alloc_exp_reg;

  assign close_valid      = close_valid_reg;
  assign close_first      = close_first_reg;
  assign close_basis      = close_basis_reg;
  assign close_mode       = close_mode_reg;
  assign close_exp        = close_exp_reg;

  assign rd_qid           = query_word[INSN_QUBIT_LSB+:SEQ_QID_W];
  assign lq_type          = query_word[INSN_TYPE];
  assign lq_segments      = query_word[INSN_NSEG_LSB+:SEQ_NSEG_W];
  assign lq_exp           = start_go ? experiments_reg : cur_exp_reg;

  assign ev_slip          = slip_cycle;
  assign ev_program_error = ev_program_error_reg;
  assign ev_program_irq   = ev_program_irq_reg;

endmodule
