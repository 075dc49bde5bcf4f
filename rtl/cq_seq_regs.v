// ============================================================================
// cq_seq_regs.v : sequencer APB4 registers and RAM windows
// ============================================================================

module cq_seq_regs #(
    parameter integer D             = 17,
    parameter integer NUM_FEEDLINES = 80
) (
    input  wire        clk,
    input  wire        rst_n,
    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 3:0] s_apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // core control and status
    output wire        run,
    output wire        abort,
    output wire [ 9:0] start_pc,
    output wire [15:0] round_timeout,
    input  wire        core_running,
    input  wire        core_busy,
    input  wire        core_error_halt,
    input  wire        exp_open,
    input  wire [ 9:0] core_pc,
    input  wire [15:0] experiments,
    input  wire [ 9:0] error_pc,
    input  wire [ 1:0] error_cause,
    // program RAM window
    output wire        prog_we,
    output wire        prog_re,
    output wire [ 9:0] prog_addr,
    output wire [63:0] prog_wdata,
    input  wire        prog_rvalid,
    input  wire [63:0] prog_rdata,
    // map RAM window
    output wire        map_we,
    output wire        map_re,
    output wire [ 6:0] map_addr,
    output wire [87:0] map_wdata,
    input  wire        map_rvalid,
    input  wire [87:0] map_rdata,
    // status inputs
    input  wire [47:0] now,
    input  wire [ 6:0] queue_count,
    input  wire [ 6:0] fifo_x_count,
    input  wire [ 6:0] fifo_z_count,
    // frame snapshots
    output wire        snap_type,
    output wire [ 3:0] snap_word,
    input  wire [31:0] snap_rdata,
    // counted events
    input  wire        ev_cmd,
    input  wire        ev_late,
    input  wire        ev_feedback_late,
    input  wire        ev_cond_false,
    input  wire        ev_slip,
    input  wire [ 3:0] ev_unexpected,
    input  wire [ 3:0] ev_duplicate,
    input  wire        ev_incomplete,
    input  wire        ev_round,
    input  wire        ev_result,
    input  wire [ 1:0] ev_order,
    input  wire [ 1:0] ev_invalid,
    input  wire [ 1:0] ev_summary_drop,
    input  wire        ev_program_error,
    input  wire        ev_program_irq,
    output wire        irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_seq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  // verilog_format: on

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam [ADDR_W-1:0] ADDR_ID             = 12'h000;
  localparam [ADDR_W-1:0] ADDR_PARAMS         = 12'h004;
  localparam [ADDR_W-1:0] ADDR_CTRL           = 12'h008;
  localparam [ADDR_W-1:0] ADDR_STATUS         = 12'h00C;
  localparam [ADDR_W-1:0] ADDR_ERRORS         = 12'h010;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE     = 12'h014;
  localparam [ADDR_W-1:0] ADDR_START_PC       = 12'h018;
  localparam [ADDR_W-1:0] ADDR_ROUND_TIMEOUT  = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_PC             = 12'h020;
  localparam [ADDR_W-1:0] ADDR_EXPERIMENTS    = 12'h024;
  localparam [ADDR_W-1:0] ADDR_PROG_ERROR     = 12'h028;
  localparam [ADDR_W-1:0] ADDR_TIME_LO        = 12'h02C;
  localparam [ADDR_W-1:0] ADDR_TIME_HI        = 12'h030;
  localparam [ADDR_W-1:0] ADDR_CNT_CLEAR      = 12'h034;
  localparam [ADDR_W-1:0] ADDR_CNT_COMMANDS   = 12'h040;
  localparam [ADDR_W-1:0] ADDR_CNT_LATE       = 12'h044;
  localparam [ADDR_W-1:0] ADDR_CNT_FEEDBACK   = 12'h048;
  localparam [ADDR_W-1:0] ADDR_CNT_COND_FALSE = 12'h04C;
  localparam [ADDR_W-1:0] ADDR_CNT_SLIP       = 12'h050;
  localparam [ADDR_W-1:0] ADDR_CNT_UNEXPECTED = 12'h054;
  localparam [ADDR_W-1:0] ADDR_CNT_DUPLICATE  = 12'h058;
  localparam [ADDR_W-1:0] ADDR_CNT_INCOMPLETE = 12'h05C;
  localparam [ADDR_W-1:0] ADDR_CNT_ROUNDS     = 12'h060;
  localparam [ADDR_W-1:0] ADDR_CNT_RESULTS    = 12'h064;
  localparam [ADDR_W-1:0] ADDR_CNT_ORDER      = 12'h068;
  localparam [ADDR_W-1:0] ADDR_CNT_INVALID    = 12'h06C;
  localparam [ADDR_W-1:0] ADDR_PEAK_FIFO      = 12'h070;
  localparam [ADDR_W-1:0] ADDR_CNT_OVERRUN    = 12'h074;
  localparam [ADDR_W-1:0] ADDR_PROG_ADDR      = 12'h080;
  localparam [ADDR_W-1:0] ADDR_PROG_WDATA_LO  = 12'h084;
  localparam [ADDR_W-1:0] ADDR_PROG_WDATA_HI  = 12'h088;
  localparam [ADDR_W-1:0] ADDR_PROG_RDATA_LO  = 12'h08C;
  localparam [ADDR_W-1:0] ADDR_PROG_RDATA_HI  = 12'h090;
  localparam [ADDR_W-1:0] ADDR_MAP_ADDR       = 12'h0A0;
  localparam [ADDR_W-1:0] ADDR_MAP_WDATA0     = 12'h0A4;
  localparam [ADDR_W-1:0] ADDR_MAP_WDATA1     = 12'h0A8;
  localparam [ADDR_W-1:0] ADDR_MAP_WDATA2     = 12'h0AC;
  localparam [ADDR_W-1:0] ADDR_MAP_RDATA0     = 12'h0B0;
  localparam [ADDR_W-1:0] ADDR_MAP_RDATA1     = 12'h0B4;
  localparam [ADDR_W-1:0] ADDR_MAP_RDATA2     = 12'h0B8;
  localparam [ADDR_W-1:0] ADDR_SNAP_Z         = 12'h100;
  localparam [ADDR_W-1:0] ADDR_SNAP_Z_EXP     = 12'h128;
  localparam [ADDR_W-1:0] ADDR_SNAP_X         = 12'h140;
  localparam [ADDR_W-1:0] ADDR_SNAP_X_EXP     = 12'h168;

  localparam [DATA_W-1:0] ID_VALUE            = 32'h4353_0100;
  localparam integer      MAP_TOP_W           = MAP_ENTRY_W - 2 * DATA_W;
  localparam integer      TIMEOUT_RESET       = 1000;
  localparam [SEQ_FEEDLINE_W:0] FEEDLINES     = NUM_FEEDLINES[SEQ_FEEDLINE_W:0];

  localparam integer      CTRL_RUN            = 0;
  localparam integer      CTRL_ABORT          = 1;
  localparam integer      STATUS_RUNNING      = 0;
  localparam integer      STATUS_BUSY         = 1;
  localparam integer      STATUS_OPEN         = 2;
  localparam integer      STATUS_ERROR        = 3;
  localparam integer      STATUS_QUEUE_LSB    = 8;
  localparam integer      STATUS_FIFO_X_LSB   = 16;
  localparam integer      STATUS_FIFO_Z_LSB   = 24;
  localparam integer      PEAK_Z_LSB          = 8;
  localparam integer      PERR_CAUSE_LSB      = 12;
  localparam integer      CNT_CLEAR_ALL       = 0;
  // verilog_format: on

  localparam [DATA_W-1:0] PARAMS_VALUE =
      (D % 256) + (NUM_FEEDLINES % 128) * 32'h100 + SEQ_ROUND_SLOTS * 32'h1_0000 +
      (FIFO_DEPTH % 256) * 32'h10_0000;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  wire access;
  wire write;
  wire read;
  reg  addr_hit;
  wire snap_z_hit;
  wire snap_x_hit;
  wire prog_locked;
  wire map_locked;
  wire map_addr_bad;
  wire refused;

  assign access = rst_n & s_apb_psel & s_apb_penable;
  assign write = access & s_apb_pwrite;
  assign read = access & ~s_apb_pwrite;

  assign snap_z_hit = (s_apb_paddr >= ADDR_SNAP_Z) && (s_apb_paddr <= ADDR_SNAP_Z_EXP) &&
                      (s_apb_paddr[1:0] == 2'b00);
  assign snap_x_hit = (s_apb_paddr >= ADDR_SNAP_X) && (s_apb_paddr <= ADDR_SNAP_X_EXP) &&
                      (s_apb_paddr[1:0] == 2'b00);

  always @(*) begin
    case (s_apb_paddr)
      ADDR_ID, ADDR_PARAMS, ADDR_CTRL, ADDR_STATUS, ADDR_ERRORS, ADDR_IRQ_ENABLE, ADDR_START_PC,
      ADDR_ROUND_TIMEOUT, ADDR_PC, ADDR_EXPERIMENTS, ADDR_PROG_ERROR, ADDR_TIME_LO, ADDR_TIME_HI,
      ADDR_CNT_CLEAR, ADDR_CNT_COMMANDS, ADDR_CNT_LATE, ADDR_CNT_FEEDBACK, ADDR_CNT_COND_FALSE,
      ADDR_CNT_SLIP, ADDR_CNT_UNEXPECTED, ADDR_CNT_DUPLICATE, ADDR_CNT_INCOMPLETE, ADDR_CNT_ROUNDS,
      ADDR_CNT_RESULTS, ADDR_CNT_ORDER, ADDR_CNT_INVALID, ADDR_PEAK_FIFO, ADDR_CNT_OVERRUN,
      ADDR_PROG_ADDR,
      ADDR_PROG_WDATA_LO, ADDR_PROG_WDATA_HI, ADDR_PROG_RDATA_LO, ADDR_PROG_RDATA_HI,
      ADDR_MAP_ADDR, ADDR_MAP_WDATA0, ADDR_MAP_WDATA1, ADDR_MAP_WDATA2, ADDR_MAP_RDATA0,
      ADDR_MAP_RDATA1, ADDR_MAP_RDATA2:
      addr_hit = 1'b1;
      default: addr_hit = snap_z_hit | snap_x_hit;
    endcase
  end

  // Window accesses that the RAM owners cannot serve now
  reg [SEQ_FEEDLINE_W-1:0] map_addr_reg;

  assign prog_locked = core_running;
  assign map_locked = exp_open;
  assign map_addr_bad = ({1'b0, map_addr_reg} >= FEEDLINES);

  assign refused = (s_apb_pwrite & (s_apb_paddr == ADDR_PROG_WDATA_HI) & prog_locked) |
                   (~s_apb_pwrite & ((s_apb_paddr == ADDR_PROG_RDATA_LO) |
                                     (s_apb_paddr == ADDR_PROG_RDATA_HI)) & prog_locked) |
                   (s_apb_pwrite & (s_apb_paddr == ADDR_MAP_WDATA2) & (map_locked | map_addr_bad)) |
                   (~s_apb_pwrite & ((s_apb_paddr == ADDR_MAP_RDATA0) |
                                     (s_apb_paddr == ADDR_MAP_RDATA1) |
                                     (s_apb_paddr == ADDR_MAP_RDATA2)) & map_locked);

  wire ok_write;
  wire wr_ctrl;
  wire wr_errors;
  wire wr_irq_enable;
  wire wr_start_pc;
  wire wr_timeout;
  wire wr_cnt_clear;
  wire wr_prog_addr;
  wire wr_prog_lo;
  wire wr_prog_hi;
  wire wr_map_addr;
  wire wr_map_0;
  wire wr_map_1;
  wire wr_map_2;
  wire rd_time_lo;

  assign ok_write      = write & addr_hit & ~refused;
  assign wr_ctrl       = ok_write & (s_apb_paddr == ADDR_CTRL);
  assign wr_errors     = ok_write & (s_apb_paddr == ADDR_ERRORS);
  assign wr_irq_enable = ok_write & (s_apb_paddr == ADDR_IRQ_ENABLE);
  assign wr_start_pc   = ok_write & (s_apb_paddr == ADDR_START_PC);
  assign wr_timeout    = ok_write & (s_apb_paddr == ADDR_ROUND_TIMEOUT);
  assign wr_cnt_clear  = ok_write & (s_apb_paddr == ADDR_CNT_CLEAR) & s_apb_pwdata[CNT_CLEAR_ALL];
  assign wr_prog_addr  = ok_write & (s_apb_paddr == ADDR_PROG_ADDR);
  assign wr_prog_lo    = ok_write & (s_apb_paddr == ADDR_PROG_WDATA_LO);
  assign wr_prog_hi    = ok_write & (s_apb_paddr == ADDR_PROG_WDATA_HI);
  assign wr_map_addr   = ok_write & (s_apb_paddr == ADDR_MAP_ADDR);
  assign wr_map_0      = ok_write & (s_apb_paddr == ADDR_MAP_WDATA0);
  assign wr_map_1      = ok_write & (s_apb_paddr == ADDR_MAP_WDATA1);
  assign wr_map_2      = ok_write & (s_apb_paddr == ADDR_MAP_WDATA2);
  assign rd_time_lo    = read & (s_apb_paddr == ADDR_TIME_LO);

  // ==========================================================================
  // Control registers
  // ==========================================================================

  reg [     SEQ_PC_W-1:0] start_pc_reg;
  reg [SEQ_TIMEOUT_W-1:0] timeout_reg;
  reg [        ERR_W-1:0] irq_enable_reg;
  reg [             15:0] time_hi_reg;
  reg                     run_reg;
  reg                     abort_reg;

  // Abort wins over a run in the same write.
  always @(posedge clk) begin
    if (!rst_n) begin
      start_pc_reg   <= {SEQ_PC_W{1'b0}};
      timeout_reg    <= TIMEOUT_RESET[SEQ_TIMEOUT_W-1:0];
      irq_enable_reg <= {ERR_W{1'b0}};
      time_hi_reg    <= 16'd0;
      run_reg        <= 1'b0;
      abort_reg      <= 1'b0;
    end else begin
      run_reg   <= wr_ctrl & s_apb_pwdata[CTRL_RUN] & ~s_apb_pwdata[CTRL_ABORT] &
                   ~core_running & ~core_busy;
      abort_reg <= wr_ctrl & s_apb_pwdata[CTRL_ABORT];
      if (wr_start_pc) begin
        start_pc_reg <= s_apb_pwdata[SEQ_PC_W-1:0];
      end
      if (wr_timeout) begin
        timeout_reg <= s_apb_pwdata[SEQ_TIMEOUT_W-1:0];
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[ERR_W-1:0];
      end
      if (rd_time_lo) begin
        time_hi_reg <= now[47:32];
      end
    end
  end

  // ==========================================================================
  // Program RAM window
  // ==========================================================================

  // The write goes out in the cycle after the access, with the address
  // before the increment. A write of the address reads the new word, and
  // the read data is passed through in the cycle it returns.
  reg [SEQ_PC_W-1:0] prog_addr_reg;
  reg [SEQ_PC_W-1:0] prog_port_addr_reg;
  reg [  DATA_W-1:0] prog_lo_reg;
  reg [  DATA_W-1:0] prog_hi_reg;
  reg                prog_we_reg;
  reg                prog_re_reg;
  reg [  INSN_W-1:0] prog_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_addr_reg      <= {SEQ_PC_W{1'b0}};
      prog_port_addr_reg <= {SEQ_PC_W{1'b0}};
      prog_lo_reg        <= {DATA_W{1'b0}};
      prog_hi_reg        <= {DATA_W{1'b0}};
      prog_we_reg        <= 1'b0;
      prog_re_reg        <= 1'b0;
      prog_word_reg      <= {INSN_W{1'b0}};
    end else begin
      prog_we_reg <= wr_prog_hi;
      prog_re_reg <= wr_prog_addr & ~core_running;
      if (wr_prog_addr) begin
        prog_addr_reg      <= s_apb_pwdata[SEQ_PC_W-1:0];
        prog_port_addr_reg <= s_apb_pwdata[SEQ_PC_W-1:0];
      end else if (wr_prog_hi) begin
        prog_addr_reg      <= prog_addr_reg + {{(SEQ_PC_W - 1) {1'b0}}, 1'b1};
        prog_port_addr_reg <= prog_addr_reg;
      end
      if (wr_prog_lo) begin
        prog_lo_reg <= s_apb_pwdata;
      end
      if (wr_prog_hi) begin
        prog_hi_reg <= s_apb_pwdata;
      end
      if (prog_rvalid) begin
        prog_word_reg <= prog_rdata;
      end
    end
  end

  wire [INSN_W-1:0] prog_word;

  assign prog_word = prog_rvalid ? prog_rdata : prog_word_reg;

  // ==========================================================================
  // Map RAM window
  // ==========================================================================

  reg [SEQ_FEEDLINE_W-1:0] map_port_addr_reg;
  reg [        DATA_W-1:0] map_wdata0_reg;
  reg [        DATA_W-1:0] map_wdata1_reg;
  reg [     MAP_TOP_W-1:0] map_wdata2_reg;
  reg                      map_we_reg;
  reg [   MAP_ENTRY_W-1:0] map_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_addr_reg      <= {SEQ_FEEDLINE_W{1'b0}};
      map_port_addr_reg <= {SEQ_FEEDLINE_W{1'b0}};
      map_wdata0_reg    <= {DATA_W{1'b0}};
      map_wdata1_reg    <= {DATA_W{1'b0}};
      map_wdata2_reg    <= {MAP_TOP_W{1'b0}};
      map_we_reg        <= 1'b0;
      map_word_reg      <= {MAP_ENTRY_W{1'b0}};
    end else begin
      map_we_reg <= wr_map_2;
      if (wr_map_addr) begin
        map_addr_reg      <= s_apb_pwdata[SEQ_FEEDLINE_W-1:0];
        map_port_addr_reg <= s_apb_pwdata[SEQ_FEEDLINE_W-1:0];
      end else if (wr_map_2) begin
        map_addr_reg      <= map_addr_reg + {{(SEQ_FEEDLINE_W - 1) {1'b0}}, 1'b1};
        map_port_addr_reg <= map_addr_reg;
      end
      if (wr_map_0) begin
        map_wdata0_reg <= s_apb_pwdata;
      end
      if (wr_map_1) begin
        map_wdata1_reg <= s_apb_pwdata;
      end
      if (wr_map_2) begin
        map_wdata2_reg <= s_apb_pwdata[MAP_TOP_W-1:0];
      end
      if (map_rvalid) begin
        map_word_reg <= map_rdata;
      end
    end
  end

  // The collector answers a map read two cycles later, so the read goes
  // out in the access cycle to be seen by the next access. It is only made
  // while no experiment is open, when the collector's read port is free.
  wire                   map_read_now;
  wire [MAP_ENTRY_W-1:0] map_word;

  assign map_read_now = wr_map_addr & ~exp_open &
                        ({1'b0, s_apb_pwdata[SEQ_FEEDLINE_W-1:0]} < FEEDLINES);

  // An address past the last feedline reads zero.
  assign map_word = map_addr_bad ? {MAP_ENTRY_W{1'b0}} : map_rvalid ? map_rdata : map_word_reg;

  // ==========================================================================
  // Event lags
  // ==========================================================================
  // Each event reaches this block a fixed number of cycles after its cycle
  // at the ports. A clear is aligned to those lags, so that it meets the
  // events of its own write cycle.

  // verilog_format: off
  localparam integer LAG_MAX        = 4;
  localparam integer LAG_COMMANDS   = 1;
  localparam integer LAG_LATE       = 1;
  localparam integer LAG_FEEDBACK   = 0;
  localparam integer LAG_COND_FALSE = 0;
  localparam integer LAG_SLIP       = 1;
  localparam integer LAG_BEAT       = 4;
  localparam integer LAG_INCOMPLETE = 1;
  localparam integer LAG_ROUNDS     = 0;
  localparam integer LAG_RESULTS    = 1;
  localparam integer LAG_SEGMENT    = 1;
  localparam integer LAG_PROGRAM    = 1;
  // verilog_format: on

  // clear writes of the last LAG_MAX cycles, the newest in the low bits
  reg  [            LAG_MAX:1] cnt_clear_pipe_reg;
  reg  [    ERR_W*LAG_MAX-1:0] errors_clear_pipe_reg;
  wire [ERR_W*(LAG_MAX+1)-1:0] errors_clear_history;
  wire [            LAG_MAX:0] cnt_clear_recent;

  assign errors_clear_history = {
    errors_clear_pipe_reg, wr_errors ? s_apb_pwdata[ERR_W-1:0] : {ERR_W{1'b0}}
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_clear_pipe_reg    <= {LAG_MAX{1'b0}};
      errors_clear_pipe_reg <= {(ERR_W * LAG_MAX) {1'b0}};
    end else begin
      cnt_clear_pipe_reg    <= {cnt_clear_pipe_reg[LAG_MAX-1:1], wr_cnt_clear};
      errors_clear_pipe_reg <= errors_clear_history[ERR_W*LAG_MAX-1:0];
    end
  end

  // a CNT_CLEAR in any of the last n cycles, at bit n
  genvar lag;

  assign cnt_clear_recent[0] = 1'b0;

  generate
    for (lag = 1; lag <= LAG_MAX; lag = lag + 1) begin : g_recent
      assign cnt_clear_recent[lag] = |cnt_clear_pipe_reg[lag:1];
    end
  endgenerate

  // ==========================================================================
  // Error flags
  // ==========================================================================
  // A bit is cleared in the cycle its events of the write cycle arrive, and
  // such an event wins over the clear.

  reg [ERR_W-1:0] errors_reg;
  reg [ERR_W-1:0] error_set;
  reg [ERR_W-1:0] error_clear;

  always @(*) begin
    error_set                  = {ERR_W{1'b0}};
    error_set[ERR_LATE]        = ev_late;
    error_set[ERR_FEEDBACK]    = ev_feedback_late;
    error_set[ERR_SLIP]        = ev_slip;
    error_set[ERR_UNEXPECTED]  = |ev_unexpected;
    error_set[ERR_DUPLICATE]   = |ev_duplicate;
    error_set[ERR_INCOMPLETE]  = ev_incomplete;
    error_set[ERR_ORDER]       = |ev_order;
    error_set[ERR_INVALID]     = |ev_invalid;
    error_set[ERR_PROGRAM]     = ev_program_error;
    error_set[ERR_PROGRAM_IRQ] = ev_program_irq;
    error_set[ERR_OVERRUN]     = |ev_summary_drop;
  end

  always @(*) begin
    error_clear                  = {ERR_W{1'b0}};
    error_clear[ERR_LATE]        = errors_clear_history[LAG_LATE*ERR_W+ERR_LATE];
    error_clear[ERR_FEEDBACK]    = errors_clear_history[LAG_FEEDBACK*ERR_W+ERR_FEEDBACK];
    error_clear[ERR_SLIP]        = errors_clear_history[LAG_SLIP*ERR_W+ERR_SLIP];
    error_clear[ERR_UNEXPECTED]  = errors_clear_history[LAG_BEAT*ERR_W+ERR_UNEXPECTED];
    error_clear[ERR_DUPLICATE]   = errors_clear_history[LAG_BEAT*ERR_W+ERR_DUPLICATE];
    error_clear[ERR_INCOMPLETE]  = errors_clear_history[LAG_INCOMPLETE*ERR_W+ERR_INCOMPLETE];
    error_clear[ERR_ORDER]       = errors_clear_history[LAG_SEGMENT*ERR_W+ERR_ORDER];
    error_clear[ERR_INVALID]     = errors_clear_history[LAG_SEGMENT*ERR_W+ERR_INVALID];
    error_clear[ERR_PROGRAM]     = errors_clear_history[LAG_PROGRAM*ERR_W+ERR_PROGRAM];
    error_clear[ERR_PROGRAM_IRQ] = errors_clear_history[LAG_PROGRAM*ERR_W+ERR_PROGRAM_IRQ];
    error_clear[ERR_OVERRUN]     = errors_clear_history[LAG_SEGMENT*ERR_W+ERR_OVERRUN];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      errors_reg <= {ERR_W{1'b0}};
    end else begin
      errors_reg <= (errors_reg & ~error_clear) | error_set;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // CNT_CLEAR zeroes every counter at once, and each counter then drops the
  // events that reach it within its lag, which are those of the write cycle
  // and before.

  localparam integer NUM_COUNTERS = 13;

  // verilog_format: off
  localparam integer CNT_COMMANDS   = 0;
  localparam integer CNT_LATE       = 1;
  localparam integer CNT_FEEDBACK   = 2;
  localparam integer CNT_COND_FALSE = 3;
  localparam integer CNT_SLIP       = 4;
  localparam integer CNT_UNEXPECTED = 5;
  localparam integer CNT_DUPLICATE  = 6;
  localparam integer CNT_INCOMPLETE = 7;
  localparam integer CNT_ROUNDS     = 8;
  localparam integer CNT_RESULTS    = 9;
  localparam integer CNT_ORDER      = 10;
  localparam integer CNT_INVALID    = 11;
  localparam integer CNT_OVERRUN    = 12;
  // verilog_format: on

  reg     [      DATA_W-1:0] counter_reg  [0:NUM_COUNTERS-1];
  reg     [             3:0] counter_step [0:NUM_COUNTERS-1];
  reg     [NUM_COUNTERS-1:0] counter_hold;
  reg     [             6:0] peak_x_reg;
  reg     [             6:0] peak_z_reg;
  integer                    counter;

  always @(*) begin
    counter_step[CNT_COMMANDS] = {3'd0, ev_cmd};
    counter_step[CNT_LATE] = {3'd0, ev_late};
    counter_step[CNT_FEEDBACK] = {3'd0, ev_feedback_late};
    counter_step[CNT_COND_FALSE] = {3'd0, ev_cond_false};
    counter_step[CNT_SLIP] = {3'd0, ev_slip};
    counter_step[CNT_UNEXPECTED] = ev_unexpected;
    counter_step[CNT_DUPLICATE] = ev_duplicate;
    counter_step[CNT_INCOMPLETE] = {3'd0, ev_incomplete};
    counter_step[CNT_ROUNDS] = {3'd0, ev_round};
    counter_step[CNT_RESULTS] = {3'd0, ev_result};
    counter_step[CNT_ORDER] = {2'd0, ev_order[1] & ev_order[0], ev_order[1] ^ ev_order[0]};
    counter_step[CNT_INVALID] = {
      2'd0, ev_invalid[1] & ev_invalid[0], ev_invalid[1] ^ ev_invalid[0]
    };
    counter_step[CNT_OVERRUN] = {
      2'd0, ev_summary_drop[1] & ev_summary_drop[0], ev_summary_drop[1] ^ ev_summary_drop[0]
    };
  end

  always @(*) begin
    counter_hold                 = {NUM_COUNTERS{1'b0}};
    counter_hold[CNT_COMMANDS]   = cnt_clear_recent[LAG_COMMANDS];
    counter_hold[CNT_LATE]       = cnt_clear_recent[LAG_LATE];
    counter_hold[CNT_FEEDBACK]   = cnt_clear_recent[LAG_FEEDBACK];
    counter_hold[CNT_COND_FALSE] = cnt_clear_recent[LAG_COND_FALSE];
    counter_hold[CNT_SLIP]       = cnt_clear_recent[LAG_SLIP];
    counter_hold[CNT_UNEXPECTED] = cnt_clear_recent[LAG_BEAT];
    counter_hold[CNT_DUPLICATE]  = cnt_clear_recent[LAG_BEAT];
    counter_hold[CNT_INCOMPLETE] = cnt_clear_recent[LAG_INCOMPLETE];
    counter_hold[CNT_ROUNDS]     = cnt_clear_recent[LAG_ROUNDS];
    counter_hold[CNT_RESULTS]    = cnt_clear_recent[LAG_RESULTS];
    counter_hold[CNT_ORDER]      = cnt_clear_recent[LAG_SEGMENT];
    counter_hold[CNT_INVALID]    = cnt_clear_recent[LAG_SEGMENT];
    counter_hold[CNT_OVERRUN]    = cnt_clear_recent[LAG_SEGMENT];
  end

  always @(posedge clk) begin
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      if (!rst_n || wr_cnt_clear) begin
        counter_reg[counter] <= {DATA_W{1'b0}};
      end else if (!counter_hold[counter]) begin
        counter_reg[counter] <= counter_reg[counter] +
            {{(DATA_W - 4) {1'b0}}, counter_step[counter]};
      end
    end
  end

  // The occupancy seen in the cycle after a clear comes from the transfers of
  // the write cycle, so it is left out like their counter events.
  always @(posedge clk) begin
    if (!rst_n || wr_cnt_clear || cnt_clear_pipe_reg[1]) begin
      peak_x_reg <= 7'd0;
      peak_z_reg <= 7'd0;
    end else begin
      if (fifo_x_count > peak_x_reg) begin
        peak_x_reg <= fifo_x_count;
      end
      if (fifo_z_count > peak_z_reg) begin
        peak_z_reg <= fifo_z_count;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  reg  [DATA_W-1:0] status_word;
  reg  [DATA_W-1:0] read_data;
  wire [       3:0] snap_offset;

  always @(*) begin
    status_word                                  = {DATA_W{1'b0}};
    status_word[STATUS_RUNNING]                  = core_running;
    status_word[STATUS_BUSY]                     = core_busy;
    status_word[STATUS_OPEN]                     = exp_open;
    status_word[STATUS_ERROR]                    = core_error_halt;
    status_word[STATUS_QUEUE_LSB+:FIFO_COUNT_W]  = queue_count;
    status_word[STATUS_FIFO_X_LSB+:FIFO_COUNT_W] = fifo_x_count;
    status_word[STATUS_FIFO_Z_LSB+:FIFO_COUNT_W] = fifo_z_count;
  end

  // Both snapshot windows start on a 64-byte boundary.
  assign snap_offset = s_apb_paddr[5:2];

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (s_apb_paddr)
      ADDR_ID:             read_data = ID_VALUE;
      ADDR_PARAMS:         read_data = PARAMS_VALUE;
      ADDR_CTRL:           read_data[CTRL_RUN] = core_running;
      ADDR_STATUS:         read_data = status_word;
      ADDR_ERRORS:         read_data[ERR_W-1:0] = errors_reg;
      ADDR_IRQ_ENABLE:     read_data[ERR_W-1:0] = irq_enable_reg;
      ADDR_START_PC:       read_data[SEQ_PC_W-1:0] = start_pc_reg;
      ADDR_ROUND_TIMEOUT:  read_data[SEQ_TIMEOUT_W-1:0] = timeout_reg;
      ADDR_PC:             read_data[SEQ_PC_W-1:0] = core_pc;
      ADDR_EXPERIMENTS:    read_data[SEQ_EXP_W-1:0] = experiments;
      ADDR_PROG_ERROR: begin
        read_data[SEQ_PC_W-1:0]      = error_pc;
        read_data[PERR_CAUSE_LSB+:2] = error_cause;
      end
      ADDR_TIME_LO:        read_data = now[31:0];
      ADDR_TIME_HI:        read_data[15:0] = time_hi_reg;
      ADDR_CNT_COMMANDS:   read_data = counter_reg[CNT_COMMANDS];
      ADDR_CNT_LATE:       read_data = counter_reg[CNT_LATE];
      ADDR_CNT_FEEDBACK:   read_data = counter_reg[CNT_FEEDBACK];
      ADDR_CNT_COND_FALSE: read_data = counter_reg[CNT_COND_FALSE];
      ADDR_CNT_SLIP:       read_data = counter_reg[CNT_SLIP];
      ADDR_CNT_UNEXPECTED: read_data = counter_reg[CNT_UNEXPECTED];
      ADDR_CNT_DUPLICATE:  read_data = counter_reg[CNT_DUPLICATE];
      ADDR_CNT_INCOMPLETE: read_data = counter_reg[CNT_INCOMPLETE];
      ADDR_CNT_ROUNDS:     read_data = counter_reg[CNT_ROUNDS];
      ADDR_CNT_RESULTS:    read_data = counter_reg[CNT_RESULTS];
      ADDR_CNT_ORDER:      read_data = counter_reg[CNT_ORDER];
      ADDR_CNT_INVALID:    read_data = counter_reg[CNT_INVALID];
      ADDR_PEAK_FIFO: begin
        read_data[6:0]           = peak_x_reg;
        read_data[PEAK_Z_LSB+:7] = peak_z_reg;
      end
      ADDR_CNT_OVERRUN:    read_data = counter_reg[CNT_OVERRUN];
      ADDR_PROG_ADDR:      read_data[SEQ_PC_W-1:0] = prog_addr_reg;
      ADDR_PROG_WDATA_LO:  read_data = prog_lo_reg;
      ADDR_PROG_WDATA_HI:  read_data = prog_hi_reg;
      ADDR_PROG_RDATA_LO:  read_data = prog_word[DATA_W-1:0];
      ADDR_PROG_RDATA_HI:  read_data = prog_word[INSN_W-1:DATA_W];
      ADDR_MAP_ADDR:       read_data[SEQ_FEEDLINE_W-1:0] = map_addr_reg;
      ADDR_MAP_WDATA0:     read_data = map_wdata0_reg;
      ADDR_MAP_WDATA1:     read_data = map_wdata1_reg;
      ADDR_MAP_WDATA2:     read_data[MAP_TOP_W-1:0] = map_wdata2_reg;
      ADDR_MAP_RDATA0:     read_data = map_word[DATA_W-1:0];
      ADDR_MAP_RDATA1:     read_data = map_word[2*DATA_W-1:DATA_W];
      ADDR_MAP_RDATA2:     read_data[MAP_TOP_W-1:0] = map_word[MAP_ENTRY_W-1:2*DATA_W];
      default: begin
        if (snap_z_hit | snap_x_hit) begin
          read_data = snap_rdata;
        end
      end
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign s_apb_prdata  = (read & addr_hit & ~refused) ? read_data : {DATA_W{1'b0}};
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access & (~addr_hit | refused);

  assign run           = run_reg;
  assign abort         = abort_reg;
  assign start_pc      = start_pc_reg;
  assign round_timeout = timeout_reg;

  assign prog_we       = prog_we_reg;
  assign prog_re       = prog_re_reg;
  assign prog_addr     = prog_port_addr_reg;
  assign prog_wdata    = {prog_hi_reg, prog_lo_reg};

  assign map_we        = map_we_reg;
  assign map_re        = map_read_now;
  assign map_addr      = map_read_now ? s_apb_pwdata[SEQ_FEEDLINE_W-1:0] : map_port_addr_reg;
  assign map_wdata     = {map_wdata2_reg, map_wdata1_reg, map_wdata0_reg};

  assign snap_type     = snap_x_hit;
  assign snap_word     = snap_offset;

  assign irq           = |(errors_reg & irq_enable_reg);

endmodule
