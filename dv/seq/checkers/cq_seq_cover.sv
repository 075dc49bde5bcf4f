// ============================================================================
// cq_seq_cover.sv : test plan cover points of the sequencer
// ============================================================================

// ============================================================================
// Program core
// ============================================================================
module cq_seq_cover_core (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        running_reg,
    input logic        busy_reg,
    input logic        error_halt_reg,
    input logic        in_exp_reg,
    input logic        meas_seen_reg,
    input logic        final_done_reg,
    input logic [ 2:0] unclosed_reg,
    input logic [ 2:0] unjoined_reg,
    input logic        ex_valid_reg,
    input logic [14:0] kind_reg,
    input logic [63:0] ir_reg,
    input logic [ 1:0] depth_reg,
    input logic        fire,
    input logic        loop_back,
    input logic        cond_ready,
    input logic        cond_value,
    input logic        queue_full,
    input logic        slot_free,
    input logic [ 6:0] reserved_x_reg,
    input logic [ 6:0] reserved_z_reg,
    input logic        prog_error,
    input logic [ 1:0] err_cause,
    input logic [ 7:0] tag_reg,
    input logic        slip_cycle
);

  localparam int K_START = 0;
  localparam int K_PLAY = 1;
  localparam int K_CPLAY = 2;
  localparam int K_MEAS = 3;
  localparam int K_WAIT = 4;
  localparam int K_RETIME = 5;
  localparam int K_LOOP = 6;
  localparam int K_ENDLOOP = 7;
  localparam int K_JUMP = 8;
  localparam int K_BIT = 9;
  localparam int K_LOGICAL = 10;
  localparam int K_END = 11;
  localparam int K_IRQ = 12;
  localparam int K_HALT = 13;
  localparam int K_ILLEGAL = 14;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Decoded state
  // ==========================================================================
  logic       done, executing, taken, branch, queued, credit_x, credit_z;
  logic [3:0] opcode;
  assign done      = rst_n && fire;
  assign executing = rst_n && ex_valid_reg;
  assign opcode    = ir_reg[63:60];
  assign taken     = cond_value == ir_reg[3];
  assign branch    = kind_reg[K_BIT] || kind_reg[K_LOGICAL];
  assign queued    = kind_reg[K_PLAY] || kind_reg[K_CPLAY] || kind_reg[K_MEAS];
  assign credit_x  = reserved_x_reg > 7'd62;
  assign credit_z  = reserved_z_reg > 7'd62;

  // ==========================================================================
  // Opcodes
  // ==========================================================================
  c_seq_op_nop : cover property (done && kind_reg == '0);
  c_seq_op_start : cover property (done && kind_reg[K_START]);
  c_seq_op_play : cover property (done && kind_reg[K_PLAY]);
  c_seq_op_cplay : cover property (done && kind_reg[K_CPLAY]);
  c_seq_op_meas_syndrome : cover property (done && kind_reg[K_MEAS] && !ir_reg[0]);
  c_seq_op_meas_final : cover property (done && kind_reg[K_MEAS] && ir_reg[0]);
  c_seq_op_wait : cover property (done && kind_reg[K_WAIT]);
  c_seq_op_retime : cover property (done && kind_reg[K_RETIME]);
  c_seq_op_loop_outer : cover property (done && kind_reg[K_LOOP] && depth_reg == 2'd0);
  c_seq_op_loop_inner : cover property (done && kind_reg[K_LOOP] && depth_reg == 2'd1);
  c_seq_op_endloop_back : cover property (done && kind_reg[K_ENDLOOP] && loop_back);
  c_seq_op_endloop_exit : cover property (done && kind_reg[K_ENDLOOP] && !loop_back);
  c_seq_op_end : cover property (done && kind_reg[K_END]);
  c_seq_op_irq : cover property (done && kind_reg[K_IRQ]);
  c_seq_op_halt : cover property (done && kind_reg[K_HALT]);
  c_seq_op_illegal : cover property (executing && kind_reg[K_ILLEGAL] && opcode >= 4'd13);

  // ==========================================================================
  // Branch conditions
  // ==========================================================================
  c_seq_branch_always : cover property (done && kind_reg[K_JUMP]);
  c_seq_branch_bit_taken : cover property (done && kind_reg[K_BIT] && taken);
  c_seq_branch_bit_not_taken : cover property (done && kind_reg[K_BIT] && !taken);
  c_seq_branch_bit_wait : cover property (executing && kind_reg[K_BIT] && !cond_ready);
  c_seq_branch_logical_taken : cover property (done && kind_reg[K_LOGICAL] && taken);
  c_seq_branch_logical_not_taken : cover property (done && kind_reg[K_LOGICAL] && !taken);
  c_seq_branch_logical_wait : cover property (executing && kind_reg[K_LOGICAL] && !cond_ready);
  c_seq_branch_logical_z : cover property (done && kind_reg[K_LOGICAL] && !ir_reg[57]);
  c_seq_branch_logical_x : cover property (done && kind_reg[K_LOGICAL] && ir_reg[57]);
  c_seq_branch_logical_whole : cover property (done && kind_reg[K_LOGICAL] && ir_reg[23:18] == '0);
  c_seq_branch_logical_prefix : cover property (done && kind_reg[K_LOGICAL] && ir_reg[23:18] != '0);
  c_seq_branch_cond_illegal : cover property (executing && kind_reg[K_ILLEGAL] && opcode == 4'd9);

  // ==========================================================================
  // Stalls
  // ==========================================================================
  c_seq_stall_queue_full : cover property (executing && queued && queue_full);
  c_seq_stall_slot : cover property (executing && kind_reg[K_MEAS] && !slot_free);
  c_seq_stall_credit_x : cover property (executing && kind_reg[K_MEAS] && credit_x);
  c_seq_stall_credit_z : cover property (executing && kind_reg[K_MEAS] && credit_z);
  c_seq_stall_start : cover property (executing && kind_reg[K_START] && !in_exp_reg && unjoined_reg >= 3'd4);
  c_seq_stall_start_credit : cover property (executing && kind_reg[K_START] && !in_exp_reg &&
                                             (reserved_x_reg > 7'd63 || reserved_z_reg > 7'd63));
  c_seq_slip : cover property (rst_n && slip_cycle);
  c_seq_tag_lap : cover property (done && kind_reg[K_MEAS] && tag_reg == 8'hff);

  // ==========================================================================
  // Program errors
  // ==========================================================================
  c_seq_error_illegal : cover property (rst_n && prog_error && err_cause == 2'd1);
  c_seq_error_loop_open : cover property (rst_n && prog_error && err_cause == 2'd2 && kind_reg[K_LOOP]);
  c_seq_error_loop_close : cover property (rst_n && prog_error && err_cause == 2'd2 && kind_reg[K_ENDLOOP]);
  c_seq_error_no_final : cover property (rst_n && prog_error && err_cause == 2'd3);
  c_seq_error_in_experiment : cover property (rst_n && prog_error && in_exp_reg);

  // ==========================================================================
  // Abort in each core state
  // ==========================================================================
  logic aborting;
  assign aborting = rst_n && abort;

  c_seq_abort_idle : cover property (aborting && !running_reg && !busy_reg && unclosed_reg == '0 && !error_halt_reg);
  c_seq_abort_error_halt : cover property (aborting && !running_reg && error_halt_reg);
  c_seq_abort_halted_open : cover property (aborting && !running_reg && unclosed_reg != '0);
  c_seq_abort_closing : cover property (aborting && busy_reg);
  c_seq_abort_outside : cover property (aborting && running_reg && !in_exp_reg);
  c_seq_abort_before_meas : cover property (aborting && running_reg && in_exp_reg && !meas_seen_reg);
  c_seq_abort_syndrome : cover property (aborting && running_reg && in_exp_reg && meas_seen_reg && !final_done_reg);
  c_seq_abort_after_final : cover property (aborting && running_reg && in_exp_reg && final_done_reg);
  c_seq_abort_queue_stall : cover property (aborting && ex_valid_reg && queued && queue_full);
  c_seq_abort_credit_stall : cover property (aborting && ex_valid_reg && kind_reg[K_MEAS] && (!slot_free || credit_x || credit_z));
  c_seq_abort_start_stall : cover property (aborting && ex_valid_reg && kind_reg[K_START] && unjoined_reg >= 3'd4);
  c_seq_abort_branch_wait : cover property (aborting && ex_valid_reg && branch && !cond_ready);

endmodule

// ============================================================================
// Timed queue
// ============================================================================
module cq_seq_cover_queue (
    input logic       clk,
    input logic       rst_n,
    input logic       take,
    input logic       play,
    input logic       drop,
    input logic       cond_enable,
    input logic       cond_known,
    input logic       flush,
    input logic       kept,
    input logic [6:0] count,
    input logic       m_cmd_tvalid,
    input logic       m_cmd_tready,
    input logic       out_fresh_reg,
    input logic       ev_late,
    input logic       trig_valid,
    input logic       trig_late
);

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Release
  // ==========================================================================
  c_seq_cplay_issued : cover property (rst_n && play && cond_enable);
  c_seq_cplay_false : cover property (rst_n && drop && cond_known);
  c_seq_feedback_late : cover property (rst_n && drop && !cond_known);
  c_seq_cmd_held_release : cover property (rst_n && m_cmd_tvalid && out_fresh_reg && !m_cmd_tready);
  c_seq_cmd_back_to_back : cover property (rst_n && take && m_cmd_tvalid && m_cmd_tready);
  c_seq_late : cover property (rst_n && ev_late);
  c_seq_trigger_late : cover property (rst_n && trig_valid && trig_late);
  c_seq_queue_full : cover property (rst_n && count == 7'd64);

  // ==========================================================================
  // Flush
  // ==========================================================================
  c_seq_flush_keeps_held : cover property (rst_n && flush && kept);
  c_seq_flush_discards : cover property (rst_n && flush && count > {6'd0, kept});

endmodule

// ============================================================================
// Collection, formation, FIFOs and results
// ============================================================================
module cq_seq_cover_top (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] ev_unexpected,
    input logic [ 3:0] ev_duplicate,
    input logic        ev_incomplete,
    input logic [ 1:0] ev_order,
    input logic [ 1:0] ev_invalid,
    input logic [ 1:0] ev_summary_drop,
    input logic        alloc_valid,
    input logic        alloc_slip,
    input logic        close_valid,
    input logic        close_first,
    input logic        form_valid,
    input logic [ 1:0] form_kind,
    input logic        form_discarded,
    input logic        form_basis,
    input logic        form_mode,
    input logic [ 6:0] fifo_x_count,
    input logic [ 6:0] fifo_z_count,
    input logic        s_meas_tvalid,
    input logic        s_meas_tready,
    input logic        s_frame_x_tvalid,
    input logic        s_frame_x_tready,
    input logic        s_frame_z_tvalid,
    input logic        s_frame_z_tready,
    input logic        m_result_tvalid,
    input logic        m_result_tready,
    input logic [63:0] m_result_tdata,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        core_running,
    input logic        exp_open
);

  localparam logic [11:0] ADDR_PROG_WDATA_HI = 12'h088;
  localparam logic [11:0] ADDR_MAP_WDATA2 = 12'h0AC;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Port events
  // ==========================================================================
  logic formed, result_taken, apb_refused, beat_taken;
  assign formed       = rst_n && form_valid;
  assign result_taken = rst_n && m_result_tvalid && m_result_tready;
  assign apb_refused  = rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr && s_apb_pwrite;
  assign beat_taken   = rst_n && s_meas_tvalid && s_meas_tready;

  // ==========================================================================
  // Result beats
  // ==========================================================================
  c_seq_unexpected : cover property (rst_n && ev_unexpected != '0);
  c_seq_unexpected_whole_beat : cover property (rst_n && ev_unexpected >= 4'd8);
  c_seq_duplicate : cover property (rst_n && ev_duplicate != '0);
  c_seq_beat_back_to_back : cover property (beat_taken ##1 beat_taken);

  // ==========================================================================
  // Rounds by basis and ancilla mode
  // ==========================================================================
  c_seq_round_z_reset : cover property (formed && form_kind == 2'd0 && !form_discarded && !form_basis && !form_mode);
  c_seq_round_z_noreset : cover property (formed && form_kind == 2'd0 && !form_discarded && !form_basis && form_mode);
  c_seq_round_x_reset : cover property (formed && form_kind == 2'd0 && !form_discarded && form_basis && !form_mode);
  c_seq_round_x_noreset : cover property (formed && form_kind == 2'd0 && !form_discarded && form_basis && form_mode);
  c_seq_final_z : cover property (formed && form_kind == 2'd1 && !form_discarded && !form_basis);
  c_seq_final_x : cover property (formed && form_kind == 2'd1 && !form_discarded && form_basis);
  c_seq_incomplete : cover property (rst_n && ev_incomplete);
  c_seq_slip_round : cover property (rst_n && alloc_valid && alloc_slip);

  // ==========================================================================
  // Abort closing
  // ==========================================================================
  c_seq_round_discarded : cover property (formed && form_kind == 2'd0 && form_discarded);
  c_seq_final_discarded : cover property (formed && form_kind == 2'd1 && form_discarded);
  c_seq_close_entry : cover property (rst_n && close_valid && !close_first);
  c_seq_close_no_meas : cover property (rst_n && close_valid && close_first);

  // ==========================================================================
  // Round FIFOs
  // ==========================================================================
  c_seq_fifo_x_credit_limit : cover property (rst_n && fifo_x_count >= 7'd63);
  c_seq_fifo_z_credit_limit : cover property (rst_n && fifo_z_count >= 7'd63);

  // ==========================================================================
  // Frames and results
  // ==========================================================================
  c_seq_order_z : cover property (rst_n && ev_order[0]);
  c_seq_order_x : cover property (rst_n && ev_order[1]);
  c_seq_invalid_z : cover property (rst_n && ev_invalid[0]);
  c_seq_invalid_x : cover property (rst_n && ev_invalid[1]);
  c_seq_summary_full_z : cover property (rst_n && s_frame_z_tvalid && !s_frame_z_tready);
  c_seq_summary_full_x : cover property (rst_n && s_frame_x_tvalid && !s_frame_x_tready);
  c_seq_summary_drop_z : cover property (rst_n && ev_summary_drop[0]);
  c_seq_summary_drop_x : cover property (rst_n && ev_summary_drop[1]);
  c_seq_result_held : cover property (rst_n && m_result_tvalid && !m_result_tready);
  c_seq_result_valid : cover property (result_taken && m_result_tdata[18]);
  c_seq_result_invalid : cover property (result_taken && !m_result_tdata[18] && !m_result_tdata[19]);
  c_seq_result_aborted : cover property (result_taken && m_result_tdata[19]);
  c_seq_result_timing : cover property (result_taken && m_result_tdata[21]);
  c_seq_result_readout : cover property (result_taken && m_result_tdata[22]);
  c_seq_result_order : cover property (result_taken && (m_result_tdata[23] || m_result_tdata[24]));

  // ==========================================================================
  // Refused writes
  // ==========================================================================
  c_seq_pslverr_program_running : cover property (apb_refused && s_apb_paddr == ADDR_PROG_WDATA_HI && core_running);
  c_seq_pslverr_map_open : cover property (apb_refused && s_apb_paddr == ADDR_MAP_WDATA2 && exp_open);

endmodule
