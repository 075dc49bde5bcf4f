// ============================================================================
// cq_bp_regs.v : BP+OSD APB4 registers, counters and interrupt
// ============================================================================

`include "cq_bp_defs.vh"

module cq_bp_regs #(
    parameter integer CODE       = 0,
    parameter integer CHECK_TYPE = 0,
    parameter integer W          = `CQ_BP_W_DEFAULT(CODE),
    parameter integer C          = `CQ_BP_C_DEFAULT(CODE),
    parameter integer K_MAX      = `CQ_BP_KMAX_DEFAULT(CODE),
    parameter integer R_MAX      = `CQ_BP_RMAX_DEFAULT(CODE),
    parameter integer E_MAX      = `CQ_BP_EMAX_DEFAULT(CODE)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // APB slave
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [                 11:0] s_apb_paddr,
    input  wire [                 31:0] s_apb_pwdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  3:0] s_apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                 31:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    // configuration
    output wire                         cfg_enable,
    output wire                         cfg_osd_enable,
    output wire [     `CQ_BP_LLR_W-1:0] cfg_llr_data,
    output wire [     `CQ_BP_LLR_W-1:0] cfg_llr_meas,
    output wire [    `CQ_BP_ITER_W-1:0] cfg_limit,
    output wire [   `CQ_BP_SCALE_W-1:0] cfg_scale,
    // status
    input  wire                         busy,
    input  wire                         osd_busy,
    input  wire [`CQ_BP_CNTW(W, C)-1:0] ring_count,
    // ingest events
    input  wire                         ev_round,
    input  wire                         ev_protocol,
    // segment events
    input  wire                         ev_segment,
    input  wire                         ev_valid,
    input  wire                         ev_converged,
    input  wire                         ev_osd_ran,
    input  wire [  `CQ_BP_REASON_W-1:0] ev_reasons,
    input  wire [    `CQ_BP_ITER_W-1:0] ev_iterations,
    output wire                         irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cq_bp_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ADDR_W   = 12;
  localparam integer DATA_W   = 32;
  localparam integer LLR_W    = `CQ_BP_LLR_W;
  localparam integer ITER_W   = `CQ_BP_ITER_W;
  localparam integer SCALE_W  = `CQ_BP_SCALE_W;
  localparam integer CNTW     = `CQ_BP_CNTW(W, C);
  localparam integer I_MAX    = `CQ_BP_ITER_MAX(CODE, W, K_MAX, E_MAX);
  localparam integer ERRORS_W = 2;
  // verilog_format: on

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam [ADDR_W-1:0] ADDR_ID                = 12'h000;
  localparam [ADDR_W-1:0] ADDR_PARAMS            = 12'h004;
  localparam [ADDR_W-1:0] ADDR_LIMITS            = 12'h008;
  localparam [ADDR_W-1:0] ADDR_CTRL              = 12'h00C;
  localparam [ADDR_W-1:0] ADDR_LLR               = 12'h010;
  localparam [ADDR_W-1:0] ADDR_ITER_LIMIT        = 12'h014;
  localparam [ADDR_W-1:0] ADDR_SCALE             = 12'h018;
  localparam [ADDR_W-1:0] ADDR_STATUS            = 12'h01C;
  localparam [ADDR_W-1:0] ADDR_ERRORS            = 12'h020;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE        = 12'h024;
  localparam [ADDR_W-1:0] ADDR_CNT_CLEAR         = 12'h028;
  localparam [ADDR_W-1:0] ADDR_CNT_WINDOWS       = 12'h02C;
  localparam [ADDR_W-1:0] ADDR_CNT_CONVERGED     = 12'h030;
  localparam [ADDR_W-1:0] ADDR_CNT_OSD_RUNS      = 12'h034;
  localparam [ADDR_W-1:0] ADDR_CNT_OSD_INCONSIST = 12'h038;
  localparam [ADDR_W-1:0] ADDR_CNT_OSD_K_LIMIT   = 12'h03C;
  localparam [ADDR_W-1:0] ADDR_CNT_OSD_ROW_LIMIT = 12'h040;
  localparam [ADDR_W-1:0] ADDR_CNT_INVALID       = 12'h044;
  localparam [ADDR_W-1:0] ADDR_CNT_ITERATIONS    = 12'h048;
  localparam [ADDR_W-1:0] ADDR_CNT_ROUNDS        = 12'h04C;

  localparam [DATA_W-1:0] ID_VALUE               = 32'h4351_0300;
  localparam [DATA_W-1:0] CTRL_RESET             = 32'h0000_0003;
  localparam [DATA_W-1:0] LLR_RESET              = 32'h0000_1212;
  localparam [DATA_W-1:0] SCALE_RESET            = 32'h0000_0002;
  localparam integer      SCALE_MAX              = 4;

  localparam integer      CTRL_ENABLE            = 0;
  localparam integer      CTRL_OSD               = 1;
  localparam integer      LLR_DATA_LO            = 0;
  localparam integer      LLR_MEAS_LO            = 8;
  localparam integer      LLR_FIELD_W            = 8;
  localparam integer      ITER_FIELD_W           = 8;
  localparam integer      STATUS_BUSY            = 0;
  localparam integer      STATUS_OSD             = 1;
  localparam integer      STATUS_RING_LO         = 8;
  localparam integer      STATUS_RING_W          = 5;
  localparam integer      ERROR_PROTOCOL         = 0;
  localparam integer      ERROR_DECODE           = 1;
  localparam integer      CNT_CLEAR_ALL          = 0;
  // verilog_format: on

  localparam [DATA_W-1:0] PARAMS_VALUE =
      (BP_CHECKS % 256) + (W % 256) * 32'h100 + (C % 256) * 32'h1_0000 +
      (CHECK_TYPE % 2) * 32'h100_0000 + (CODE % 2) * 32'h200_0000;
  localparam [DATA_W-1:0] LIMITS_VALUE =
      (K_MAX % 1024) + (R_MAX % 1024) * 32'h400 + (E_MAX % 1024) * 32'h10_0000;

  // ==========================================================================
  // Access decode
  // ==========================================================================

  wire                   access;
  wire                   write;
  wire                   read;
  reg                    addr_hit;
  wire [LLR_FIELD_W-1:0] llr_data_field;
  wire [LLR_FIELD_W-1:0] llr_meas_field;
  wire                   llr_bad;
  wire                   scale_bad;
  wire                   refused;

  assign access = rst_n & s_apb_psel & s_apb_penable;
  assign write  = access & s_apb_pwrite;
  assign read   = access & ~s_apb_pwrite;

  always @(*) begin
    case (s_apb_paddr)
      ADDR_ID, ADDR_PARAMS, ADDR_LIMITS, ADDR_CTRL, ADDR_LLR, ADDR_ITER_LIMIT, ADDR_SCALE,
      ADDR_STATUS, ADDR_ERRORS, ADDR_IRQ_ENABLE, ADDR_CNT_CLEAR, ADDR_CNT_WINDOWS,
      ADDR_CNT_CONVERGED, ADDR_CNT_OSD_RUNS, ADDR_CNT_OSD_INCONSIST, ADDR_CNT_OSD_K_LIMIT,
      ADDR_CNT_OSD_ROW_LIMIT, ADDR_CNT_INVALID, ADDR_CNT_ITERATIONS, ADDR_CNT_ROUNDS:
      addr_hit = 1'b1;
      default: addr_hit = 1'b0;
    endcase
  end

  // LLR fields must be 1 to 127 and the scale setting at most 4
  assign llr_data_field = s_apb_pwdata[LLR_DATA_LO+:LLR_FIELD_W];
  assign llr_meas_field = s_apb_pwdata[LLR_MEAS_LO+:LLR_FIELD_W];
  assign llr_bad = (llr_data_field == 8'd0) | llr_data_field[LLR_FIELD_W-1] |
                   (llr_meas_field == 8'd0) | llr_meas_field[LLR_FIELD_W-1];
  assign scale_bad = (s_apb_pwdata[SCALE_W-1:0] > SCALE_MAX[SCALE_W-1:0]);

  assign refused = s_apb_pwrite & (((s_apb_paddr == ADDR_LLR) & llr_bad) |
                                   ((s_apb_paddr == ADDR_SCALE) & scale_bad));

  wire ok_write;
  wire wr_ctrl;
  wire wr_llr;
  wire wr_iter_limit;
  wire wr_scale;
  wire wr_errors;
  wire wr_irq_enable;
  wire wr_cnt_clear;

  assign ok_write      = write & addr_hit & ~refused;
  assign wr_ctrl       = ok_write & (s_apb_paddr == ADDR_CTRL);
  assign wr_llr        = ok_write & (s_apb_paddr == ADDR_LLR);
  assign wr_iter_limit = ok_write & (s_apb_paddr == ADDR_ITER_LIMIT);
  assign wr_scale      = ok_write & (s_apb_paddr == ADDR_SCALE);
  assign wr_errors     = ok_write & (s_apb_paddr == ADDR_ERRORS);
  assign wr_irq_enable = ok_write & (s_apb_paddr == ADDR_IRQ_ENABLE);
  assign wr_cnt_clear  = ok_write & (s_apb_paddr == ADDR_CNT_CLEAR) & s_apb_pwdata[CNT_CLEAR_ALL];

  // ==========================================================================
  // Settings
  // ==========================================================================

  // An iteration limit write saturates to 1 .. I_MAX.
  wire [ITER_FIELD_W-1:0] iter_field;
  reg  [      ITER_W-1:0] iter_value;

  assign iter_field = s_apb_pwdata[ITER_FIELD_W-1:0];

  always @(*) begin
    if (iter_field == {ITER_FIELD_W{1'b0}}) begin
      iter_value = {{(ITER_W - 1) {1'b0}}, 1'b1};
    end else if (iter_field > I_MAX[ITER_FIELD_W-1:0]) begin
      iter_value = I_MAX[ITER_W-1:0];
    end else begin
      iter_value = iter_field[ITER_W-1:0];
    end
  end

  reg                enable_reg;
  reg                osd_enable_reg;
  reg [   LLR_W-1:0] llr_data_reg;
  reg [   LLR_W-1:0] llr_meas_reg;
  reg [  ITER_W-1:0] limit_reg;
  reg [ SCALE_W-1:0] scale_reg;
  reg [ERRORS_W-1:0] irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= CTRL_RESET[CTRL_ENABLE];
      osd_enable_reg <= CTRL_RESET[CTRL_OSD];
      llr_data_reg   <= LLR_RESET[LLR_DATA_LO+:LLR_W];
      llr_meas_reg   <= LLR_RESET[LLR_MEAS_LO+:LLR_W];
      limit_reg      <= I_MAX[ITER_W-1:0];
      scale_reg      <= SCALE_RESET[SCALE_W-1:0];
      irq_enable_reg <= {ERRORS_W{1'b0}};
    end else begin
      if (wr_ctrl) begin
        enable_reg     <= s_apb_pwdata[CTRL_ENABLE];
        osd_enable_reg <= s_apb_pwdata[CTRL_OSD];
      end
      if (wr_llr) begin
        llr_data_reg <= llr_data_field[LLR_W-1:0];
        llr_meas_reg <= llr_meas_field[LLR_W-1:0];
      end
      if (wr_iter_limit) begin
        limit_reg <= iter_value;
      end
      if (wr_scale) begin
        scale_reg <= s_apb_pwdata[SCALE_W-1:0];
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[ERRORS_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Event registers
  // ==========================================================================
  // Events are taken a cycle late, so the frame and syndrome handshakes do
  // not reach the counter adders in the cycle they happen.

  reg                       event_round_reg;
  reg                       event_protocol_reg;
  reg                       event_segment_reg;
  reg                       event_valid_reg;
  reg                       event_converged_reg;
  reg                       event_osd_ran_reg;
  reg [`CQ_BP_REASON_W-1:0] event_reasons_reg;
  reg [         ITER_W-1:0] event_iterations_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_round_reg    <= 1'b0;
      event_protocol_reg <= 1'b0;
      event_segment_reg  <= 1'b0;
    end else begin
      event_round_reg    <= ev_round;
      event_protocol_reg <= ev_protocol;
      event_segment_reg  <= ev_segment;
    end
    event_valid_reg      <= ev_valid;
    event_converged_reg  <= ev_converged;
    event_osd_ran_reg    <= ev_osd_ran;
    event_reasons_reg    <= ev_reasons;
    event_iterations_reg <= ev_iterations;
  end

  // ==========================================================================
  // Error flags
  // ==========================================================================

  // a new event wins over a write of one to its bit
  wire                decode_reason;
  reg  [ERRORS_W-1:0] errors_reg;
  reg  [ERRORS_W-1:0] error_set;
  wire [ERRORS_W-1:0] error_clear;

  assign decode_reason = event_reasons_reg[REASON_UNCONVERGED] |
                         event_reasons_reg[REASON_INCONSISTENT] |
                         event_reasons_reg[REASON_K_LIMIT] | event_reasons_reg[REASON_ROW_LIMIT];

  always @(*) begin
    error_set                 = {ERRORS_W{1'b0}};
    error_set[ERROR_PROTOCOL] = event_protocol_reg;
    error_set[ERROR_DECODE]   = event_segment_reg & decode_reason;
  end

  assign error_clear = wr_errors ? s_apb_pwdata[ERRORS_W-1:0] : {ERRORS_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      errors_reg <= {ERRORS_W{1'b0}};
    end else begin
      errors_reg <= (errors_reg & ~error_clear) | error_set;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Registered events are counted in the cycle they arrive. A clear drops
  // the registered events of its own cycle.
  // verilog_format: off
  localparam integer CNT_WINDOWS       = 0;
  localparam integer CNT_CONVERGED     = 1;
  localparam integer CNT_OSD_RUNS      = 2;
  localparam integer CNT_OSD_INCONSIST = 3;
  localparam integer CNT_OSD_K_LIMIT   = 4;
  localparam integer CNT_OSD_ROW_LIMIT = 5;
  localparam integer CNT_INVALID       = 6;
  localparam integer CNT_ITERATIONS    = 7;
  localparam integer CNT_ROUNDS        = 8;
  localparam integer NUM_COUNTERS      = 9;
  // verilog_format: on

  reg     [DATA_W-1:0] counter_reg [0:NUM_COUNTERS-1];
  reg     [ITER_W-1:0] counter_step[0:NUM_COUNTERS-1];
  integer              counter;

  always @(*) begin
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      counter_step[counter] = {ITER_W{1'b0}};
    end
    counter_step[CNT_WINDOWS][0] = event_segment_reg;
    counter_step[CNT_CONVERGED][0] = event_segment_reg & event_converged_reg;
    counter_step[CNT_OSD_RUNS][0] = event_segment_reg & event_osd_ran_reg;
    counter_step[CNT_OSD_INCONSIST][0] = event_segment_reg & event_reasons_reg[REASON_INCONSISTENT];
    counter_step[CNT_OSD_K_LIMIT][0] = event_segment_reg & event_reasons_reg[REASON_K_LIMIT];
    counter_step[CNT_OSD_ROW_LIMIT][0] = event_segment_reg & event_reasons_reg[REASON_ROW_LIMIT];
    counter_step[CNT_INVALID][0] = event_segment_reg & ~event_valid_reg;
    counter_step[CNT_ITERATIONS] = event_segment_reg ? event_iterations_reg : {ITER_W{1'b0}};
    counter_step[CNT_ROUNDS][0] = event_round_reg;
  end

  always @(posedge clk) begin
    for (counter = 0; counter < NUM_COUNTERS; counter = counter + 1) begin
      if (!rst_n || wr_cnt_clear) begin
        counter_reg[counter] <= {DATA_W{1'b0}};
      end else begin
        counter_reg[counter] <= counter_reg[counter] +
            {{(DATA_W - ITER_W) {1'b0}}, counter_step[counter]};
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] ring_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [DATA_W-1:0] status_word;
  reg  [DATA_W-1:0] read_data;

  assign ring_wide = {{(DATA_W - CNTW) {1'b0}}, ring_count};

  always @(*) begin
    status_word                                = {DATA_W{1'b0}};
    status_word[STATUS_BUSY]                   = busy;
    status_word[STATUS_OSD]                    = osd_busy;
    status_word[STATUS_RING_LO+:STATUS_RING_W] = ring_wide[STATUS_RING_W-1:0];
  end

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (s_apb_paddr)
      ADDR_ID:                read_data = ID_VALUE;
      ADDR_PARAMS:            read_data = PARAMS_VALUE;
      ADDR_LIMITS:            read_data = LIMITS_VALUE;
      ADDR_CTRL: begin
        read_data[CTRL_ENABLE] = enable_reg;
        read_data[CTRL_OSD]    = osd_enable_reg;
      end
      ADDR_LLR: begin
        read_data[LLR_DATA_LO+:LLR_W] = llr_data_reg;
        read_data[LLR_MEAS_LO+:LLR_W] = llr_meas_reg;
      end
      ADDR_ITER_LIMIT:        read_data[ITER_W-1:0] = limit_reg;
      ADDR_SCALE:             read_data[SCALE_W-1:0] = scale_reg;
      ADDR_STATUS:            read_data = status_word;
      ADDR_ERRORS:            read_data[ERRORS_W-1:0] = errors_reg;
      ADDR_IRQ_ENABLE:        read_data[ERRORS_W-1:0] = irq_enable_reg;
      ADDR_CNT_WINDOWS:       read_data = counter_reg[CNT_WINDOWS];
      ADDR_CNT_CONVERGED:     read_data = counter_reg[CNT_CONVERGED];
      ADDR_CNT_OSD_RUNS:      read_data = counter_reg[CNT_OSD_RUNS];
      ADDR_CNT_OSD_INCONSIST: read_data = counter_reg[CNT_OSD_INCONSIST];
      ADDR_CNT_OSD_K_LIMIT:   read_data = counter_reg[CNT_OSD_K_LIMIT];
      ADDR_CNT_OSD_ROW_LIMIT: read_data = counter_reg[CNT_OSD_ROW_LIMIT];
      ADDR_CNT_INVALID:       read_data = counter_reg[CNT_INVALID];
      ADDR_CNT_ITERATIONS:    read_data = counter_reg[CNT_ITERATIONS];
      ADDR_CNT_ROUNDS:        read_data = counter_reg[CNT_ROUNDS];
      default:                read_data = {DATA_W{1'b0}};
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Unmapped addresses already read as zero, so the address check stays
  // off the read data path.
  assign s_apb_prdata   = read ? read_data : {DATA_W{1'b0}};
  assign s_apb_pready   = rst_n;
  assign s_apb_pslverr  = access & (~addr_hit | refused);

  assign cfg_enable     = enable_reg;
  assign cfg_osd_enable = osd_enable_reg;
  assign cfg_llr_data   = llr_data_reg;
  assign cfg_llr_meas   = llr_meas_reg;
  assign cfg_limit      = limit_reg;
  assign cfg_scale      = scale_reg;

  assign irq            = |(errors_reg & irq_enable_reg);

endmodule
