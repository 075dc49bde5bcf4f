// ============================================================================
// cq_apb_regs.v : APB4 control, status and counter registers
// ============================================================================

module cq_apb_regs #(
    parameter integer D           = 17,
    parameter integer CHECK_TYPE  = 0,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // APB slave
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [                11:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 3:0] s_apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    // configuration
    output wire                        enable,
    output wire [                 2:0] weight_s,
    output wire [                 2:0] weight_t,
    // status
    input  wire                        busy,
    input  wire [     NUM_ENGINES-1:0] engines_busy,
    input  wire [$clog2(RING_SLOTS):0] ring_occupancy,
    input  wire [                 3:0] windows_waiting,
    // events
    input  wire [     NUM_ENGINES-1:0] ev_overflow,
    input  wire [     NUM_ENGINES-1:0] ev_internal,
    input  wire                        ev_bank,
    input  wire                        ev_protocol,
    input  wire                        ev_commit,
    input  wire                        ev_commit_invalid,
    input  wire                        ev_stall,
    output wire                        irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ADDR_W    = 12;
  localparam integer DATA_W    = 32;
  localparam integer ERRORS_W  = 4;
  localparam integer WAITING_W = 4;
  localparam integer EVENT_W   = $clog2(NUM_ENGINES + 1);
  // verilog_format: on

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam [ADDR_W-1:0] ADDR_ID           = 12'h000;
  localparam [ADDR_W-1:0] ADDR_PARAMS       = 12'h004;
  localparam [ADDR_W-1:0] ADDR_CTRL         = 12'h008;
  localparam [ADDR_W-1:0] ADDR_WEIGHTS      = 12'h00C;
  localparam [ADDR_W-1:0] ADDR_STATUS       = 12'h010;
  localparam [ADDR_W-1:0] ADDR_ERRORS       = 12'h014;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE   = 12'h018;
  localparam [ADDR_W-1:0] ADDR_CNT_CLEAR    = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_CNT_SEGMENTS = 12'h020;
  localparam [ADDR_W-1:0] ADDR_CNT_INVALID  = 12'h024;
  localparam [ADDR_W-1:0] ADDR_CNT_OVERFLOW = 12'h028;
  localparam [ADDR_W-1:0] ADDR_CNT_STALL    = 12'h02C;
  localparam [ADDR_W-1:0] ADDR_PEAK_WAITING = 12'h030;

  localparam [DATA_W-1:0] ID_VALUE          = 32'h4351_0100;
  // verilog_format: on

  localparam [DATA_W-1:0] PARAMS_VALUE =
      (D % 256) + (NUM_ENGINES % 16) * 32'h100 + (RING_SLOTS % 16) * 32'h1000 +
      (MAX_DEFECTS % 2048) * 32'h1_0000 + (CHECK_TYPE % 2) * 32'h1000_0000;

  // verilog_format: off
  localparam                ENABLE_RESET       = 1'b1;
  localparam [WEIGHT_W-1:0] WEIGHT_RESET       = 3'd2;
  localparam [WEIGHT_W-1:0] WEIGHT_MIN         = 3'd1;
  localparam [WEIGHT_W-1:0] WEIGHT_MAX         = 3'd4;

  localparam integer        CTRL_ENABLE        = 0;
  localparam integer        WEIGHTS_WS_LSB     = 0;
  localparam integer        WEIGHTS_WT_LSB     = 8;
  localparam integer        REG_STATUS_BUSY        = 0;
  localparam integer        REG_STATUS_ENGINES_LSB = 4;
  localparam integer        REG_STATUS_RING_LSB    = 8;
  localparam integer        REG_STATUS_WAITING_LSB = 12;
  localparam integer        REG_STATUS_FIELD_W     = 4;
  localparam integer        ERROR_OVERFLOW     = 0;
  localparam integer        ERROR_BANK         = 1;
  localparam integer        ERROR_PROTOCOL     = 2;
  localparam integer        ERROR_INTERNAL     = 3;
  localparam integer        CNT_CLEAR_ALL      = 0;
  // verilog_format: on

  // ==========================================================================
  // Access decode
  // ==========================================================================

  wire                access;
  wire                write;
  reg                 addr_hit;
  wire                wr_ctrl;
  wire                wr_weights;
  wire                wr_errors;
  wire                wr_irq_enable;
  wire                wr_cnt_clear;
  wire [WEIGHT_W-1:0] new_ws;
  wire [WEIGHT_W-1:0] new_wt;
  wire                weights_ok;
  wire                access_error;

  assign access = rst_n & s_apb_psel & s_apb_penable;
  assign write  = access & s_apb_pwrite;

  always @(*) begin
    case (s_apb_paddr)
      ADDR_ID, ADDR_PARAMS, ADDR_CTRL, ADDR_WEIGHTS, ADDR_STATUS, ADDR_ERRORS, ADDR_IRQ_ENABLE,
      ADDR_CNT_CLEAR, ADDR_CNT_SEGMENTS, ADDR_CNT_INVALID, ADDR_CNT_OVERFLOW, ADDR_CNT_STALL,
      ADDR_PEAK_WAITING:
      addr_hit = 1'b1;
      default: addr_hit = 1'b0;
    endcase
  end

  assign new_ws = s_apb_pwdata[WEIGHTS_WS_LSB+:WEIGHT_W];
  assign new_wt = s_apb_pwdata[WEIGHTS_WT_LSB+:WEIGHT_W];
  assign weights_ok = (new_ws >= WEIGHT_MIN) && (new_ws <= WEIGHT_MAX) &&
                      (new_wt >= WEIGHT_MIN) && (new_wt <= WEIGHT_MAX);

  assign wr_ctrl = write & (s_apb_paddr == ADDR_CTRL);
  assign wr_weights = write & (s_apb_paddr == ADDR_WEIGHTS) & weights_ok;
  assign wr_errors = write & (s_apb_paddr == ADDR_ERRORS);
  assign wr_irq_enable = write & (s_apb_paddr == ADDR_IRQ_ENABLE);
  assign wr_cnt_clear = write & (s_apb_paddr == ADDR_CNT_CLEAR) & s_apb_pwdata[CNT_CLEAR_ALL];

  assign access_error = ~addr_hit | (s_apb_pwrite & (s_apb_paddr == ADDR_WEIGHTS) & ~weights_ok);

  // ==========================================================================
  // Control registers
  // ==========================================================================

  reg                enable_reg;
  reg [WEIGHT_W-1:0] weight_s_reg;
  reg [WEIGHT_W-1:0] weight_t_reg;
  reg [ERRORS_W-1:0] irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= ENABLE_RESET;
      weight_s_reg   <= WEIGHT_RESET;
      weight_t_reg   <= WEIGHT_RESET;
      irq_enable_reg <= {ERRORS_W{1'b0}};
    end else begin
      if (wr_ctrl) begin
        enable_reg <= s_apb_pwdata[CTRL_ENABLE];
      end
      if (wr_weights) begin
        weight_s_reg <= new_ws;
        weight_t_reg <= new_wt;
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[ERRORS_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Error flags
  // ==========================================================================

  // a new event wins over a write of one to its bit
  reg  [ERRORS_W-1:0] errors_reg;
  reg  [ERRORS_W-1:0] error_set;
  wire [ERRORS_W-1:0] error_clear;
  wire [ERRORS_W-1:0] errors_next;

  always @(*) begin
    error_set                 = {ERRORS_W{1'b0}};
    error_set[ERROR_OVERFLOW] = |ev_overflow;
    error_set[ERROR_BANK]     = ev_bank;
    error_set[ERROR_PROTOCOL] = ev_protocol;
    error_set[ERROR_INTERNAL] = |ev_internal;
  end

  assign error_clear = wr_errors ? s_apb_pwdata[ERRORS_W-1:0] : {ERRORS_W{1'b0}};
  assign errors_next = (errors_reg & ~error_clear) | error_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      errors_reg <= {ERRORS_W{1'b0}};
    end else begin
      errors_reg <= errors_next;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Several engines can overflow in one cycle, so their events are summed.
  reg     [   DATA_W-1:0] cnt_segments_reg;
  reg     [   DATA_W-1:0] cnt_invalid_reg;
  reg     [   DATA_W-1:0] cnt_overflow_reg;
  reg     [   DATA_W-1:0] cnt_stall_reg;
  reg     [WAITING_W-1:0] peak_waiting_reg;
  reg     [  EVENT_W-1:0] overflow_count;
  integer                 engine;

  always @(*) begin
    overflow_count = {EVENT_W{1'b0}};
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      overflow_count = overflow_count + {{(EVENT_W - 1) {1'b0}}, ev_overflow[engine]};
    end
  end

  // Counted events are registered first, because the commit events arrive
  // late in the cycle from the frame output. An event in the cycle of a
  // counter clear is dropped here, as it was before the register.
  reg               ev_commit_reg;
  reg               ev_commit_invalid_reg;
  reg               ev_stall_reg;
  reg [EVENT_W-1:0] overflow_count_reg;

  always @(posedge clk) begin
    if (!rst_n || wr_cnt_clear) begin
      ev_commit_reg         <= 1'b0;
      ev_commit_invalid_reg <= 1'b0;
      ev_stall_reg          <= 1'b0;
      overflow_count_reg    <= {EVENT_W{1'b0}};
    end else begin
      ev_commit_reg         <= ev_commit;
      ev_commit_invalid_reg <= ev_commit_invalid;
      ev_stall_reg          <= ev_stall;
      overflow_count_reg    <= overflow_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_segments_reg <= {DATA_W{1'b0}};
      cnt_invalid_reg  <= {DATA_W{1'b0}};
      cnt_overflow_reg <= {DATA_W{1'b0}};
      cnt_stall_reg    <= {DATA_W{1'b0}};
      peak_waiting_reg <= {WAITING_W{1'b0}};
    end else if (wr_cnt_clear) begin
      cnt_segments_reg <= {DATA_W{1'b0}};
      cnt_invalid_reg  <= {DATA_W{1'b0}};
      cnt_overflow_reg <= {DATA_W{1'b0}};
      cnt_stall_reg    <= {DATA_W{1'b0}};
      peak_waiting_reg <= {WAITING_W{1'b0}};
    end else begin
      cnt_segments_reg <= cnt_segments_reg + {{(DATA_W - 1) {1'b0}}, ev_commit_reg};
      cnt_invalid_reg  <= cnt_invalid_reg + {{(DATA_W - 1) {1'b0}}, ev_commit_invalid_reg};
      cnt_overflow_reg <= cnt_overflow_reg + {{(DATA_W - EVENT_W) {1'b0}}, overflow_count_reg};
      cnt_stall_reg    <= cnt_stall_reg + {{(DATA_W - 1) {1'b0}}, ev_stall_reg};
      if (windows_waiting > peak_waiting_reg) begin
        peak_waiting_reg <= windows_waiting;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] engines_wide;
  wire [DATA_W-1:0] ring_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [DATA_W-1:0] status_word;
  reg  [DATA_W-1:0] read_data;

  assign engines_wide = {{(DATA_W - NUM_ENGINES) {1'b0}}, engines_busy};
  assign ring_wide    = {{(DATA_W - SLOT_W - 1) {1'b0}}, ring_occupancy};

  always @(*) begin
    status_word                                             = {DATA_W{1'b0}};
    status_word[REG_STATUS_BUSY]                            = busy;
    status_word[REG_STATUS_ENGINES_LSB+:REG_STATUS_FIELD_W] = engines_wide[REG_STATUS_FIELD_W-1:0];
    status_word[REG_STATUS_RING_LSB+:REG_STATUS_FIELD_W]    = ring_wide[REG_STATUS_FIELD_W-1:0];
    status_word[REG_STATUS_WAITING_LSB+:REG_STATUS_FIELD_W] = windows_waiting;
  end

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (s_apb_paddr)
      ADDR_ID:           read_data = ID_VALUE;
      ADDR_PARAMS:       read_data = PARAMS_VALUE;
      ADDR_CTRL:         read_data[CTRL_ENABLE] = enable_reg;
      ADDR_WEIGHTS: begin
        read_data[WEIGHTS_WS_LSB+:WEIGHT_W] = weight_s_reg;
        read_data[WEIGHTS_WT_LSB+:WEIGHT_W] = weight_t_reg;
      end
      ADDR_STATUS:       read_data = status_word;
      ADDR_ERRORS:       read_data[ERRORS_W-1:0] = errors_reg;
      ADDR_IRQ_ENABLE:   read_data[ERRORS_W-1:0] = irq_enable_reg;
      ADDR_CNT_SEGMENTS: read_data = cnt_segments_reg;
      ADDR_CNT_INVALID:  read_data = cnt_invalid_reg;
      ADDR_CNT_OVERFLOW: read_data = cnt_overflow_reg;
      ADDR_CNT_STALL:    read_data = cnt_stall_reg;
      ADDR_PEAK_WAITING: read_data[WAITING_W-1:0] = peak_waiting_reg;
      default:           read_data = {DATA_W{1'b0}};
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign s_apb_prdata  = (access & ~s_apb_pwrite) ? read_data : {DATA_W{1'b0}};
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access & access_error;

  assign enable        = enable_reg;
  assign weight_s      = weight_s_reg;
  assign weight_t      = weight_t_reg;
  assign irq           = |(errors_reg & irq_enable_reg);

endmodule
