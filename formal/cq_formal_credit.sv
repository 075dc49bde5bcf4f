// ============================================================================
// cq_formal_credit.sv : round credit and FIFO proof harness
// ============================================================================

// The core's credit rule is kept by the harness as the specification gives
// it, and the collector hands over one entry of the reserved kind for every
// reservation, in order and in any later cycle. A START needs at most
// depth - 1 rounds reserved in each FIFO, at most four experiments are
// started and not joined, and one joins only after both its closing beats
// were accepted. The former and both round FIFOs are the units under proof.
module cq_formal_credit #(
    parameter integer D           = 3,
    parameter integer ROUND_DEPTH = 4
) (
    clk,
    rst_n,
    start,
    meas,
    meas_final,
    close,
    join_valid,
    form_valid,
    form_kind,
    form_discarded,
    form_first,
    form_basis,
    form_mode,
    form_timing,
    form_incomplete,
    form_exp,
    form_value,
    form_arrived,
    m_syn_x_tready,
    m_syn_z_tready
);

  `include "cq_seq_defs.vh"

  // verilog_format: off
  localparam integer MAX_OPEN      = 4;
  localparam integer COUNT_W       = $clog2(ROUND_DEPTH + 1);
  localparam integer RESERVE_W     = COUNT_W + 1;
  localparam integer RESERVE_LIMIT = ROUND_DEPTH - 2;
  localparam integer START_LIMIT   = ROUND_DEPTH - 1;
  localparam integer WORDS         = ROUND_DEPTH + 3;
  localparam integer WAIT_W        = 3;
  localparam integer KINDS         = 2 * (ROUND_DEPTH + 4);
  // verilog_format: on

  // verilog_format: off
  input                  clk;
  input                  rst_n;
  input                  start;
  input                  meas;
  input                  meas_final;
  input                  close;
  input                  join_valid;
  input                  form_valid;
  input  [1:0]           form_kind;
  input                  form_discarded;
  input                  form_first;
  input                  form_basis;
  input                  form_mode;
  input                  form_timing;
  input                  form_incomplete;
  input  [SEQ_EXP_W-1:0] form_exp;
  input  [SEQ_DATA-1:0]  form_value;
  input  [SEQ_DATA-1:0]  form_arrived;
  input                  m_syn_x_tready;
  input                  m_syn_z_tready;
  // verilog_format: on

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  wire                    round_valid;
  wire [     ROUND_W-1:0] round_x;
  wire [     ROUND_W-1:0] round_z;
  wire                    round_skip;
  wire                    exp_closed;
  wire                    raw_valid;
  wire [   SEQ_EXP_W-1:0] raw_exp;
  wire                    raw_logical;
  wire                    raw_aborted;
  wire                    raw_basis;
  wire                    raw_timing;
  wire                    raw_readout;
  wire [SEQ_ROUNDS_W-1:0] raw_rounds;
  wire                    ev_round;
  wire                    ev_incomplete;

  cq_seq_syndrome #(
      .D(D)
  ) former (
      .clk            (clk),
      .rst_n          (rst_n),
      .form_valid     (form_valid),
      .form_kind      (form_kind),
      .form_discarded (form_discarded),
      .form_first     (form_first),
      .form_basis     (form_basis),
      .form_mode      (form_mode),
      .form_timing    (form_timing),
      .form_incomplete(form_incomplete),
      .form_exp       (form_exp),
      .form_value     (form_value),
      .form_arrived   (form_arrived),
      .round_valid    (round_valid),
      .round_x        (round_x),
      .round_z        (round_z),
      .round_skip     (round_skip),
      .exp_closed     (exp_closed),
      .raw_valid      (raw_valid),
      .raw_exp        (raw_exp),
      .raw_logical    (raw_logical),
      .raw_aborted    (raw_aborted),
      .raw_basis      (raw_basis),
      .raw_timing     (raw_timing),
      .raw_readout    (raw_readout),
      .raw_rounds     (raw_rounds),
      .ev_round       (ev_round),
      .ev_incomplete  (ev_incomplete)
  );

  wire               m_syn_x_tvalid;
  wire [ROUND_W-1:0] m_syn_x_tdata;
  wire [COUNT_W-1:0] count_x;
  wire               m_syn_z_tvalid;
  wire [ROUND_W-1:0] m_syn_z_tdata;
  wire [COUNT_W-1:0] count_z;

  cq_seq_round_fifo #(
      .WIDTH(ROUND_W),
      .DEPTH(ROUND_DEPTH)
  ) fifo_x (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(round_valid),
      .wr_data (round_x),
      .m_tvalid(m_syn_x_tvalid),
      .m_tready(m_syn_x_tready),
      .m_tdata (m_syn_x_tdata),
      .count   (count_x)
  );

  cq_seq_round_fifo #(
      .WIDTH(ROUND_W),
      .DEPTH(ROUND_DEPTH)
  ) fifo_z (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(round_valid),
      .wr_data (round_z),
      .m_tvalid(m_syn_z_tvalid),
      .m_tready(m_syn_z_tready),
      .m_tdata (m_syn_z_tdata),
      .count   (count_z)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ==========================================================================
  // Credit and reservations
  // ==========================================================================
  // Each MEAS and each closing beat reserves one round in both FIFOs, given
  // back when the beat is accepted or the discarded slot is taken. Owed
  // entries are reserved and not yet handed to the former.

  wire                 pop_x = m_syn_x_tvalid & m_syn_x_tready;
  wire                 pop_z = m_syn_z_tvalid & m_syn_z_tready;
  wire                 reserve = meas | close;

  reg  [RESERVE_W-1:0] reserved_x;
  reg  [RESERVE_W-1:0] reserved_z;
  reg  [RESERVE_W-1:0] owed;
  reg                  open;
  reg  [    KINDS-1:0] owed_kinds;
  reg  [          2:0] unjoined;
  reg  [          2:0] ended_x;
  reg  [          2:0] ended_z;

  // kind of each owed entry, oldest in the low bits
  wire [          1:0] new_kind = close ? FORM_CLOSE : meas_final ? FORM_FINAL : FORM_SYNDROME;
  wire [          1:0] head_kind = owed_kinds[1:0];
  wire [RESERVE_W-1:0] owed_left = owed - form_valid;
  wire [    KINDS-1:0] kinds_left = form_valid ? owed_kinds >> 2 : owed_kinds;

  // an experiment joins after both its closing beats are accepted
  wire                 end_x = pop_x & m_syn_x_tdata[ROUND_W-1];
  wire                 end_z = pop_z & m_syn_z_tdata[ROUND_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_x <= {RESERVE_W{1'b0}};
      reserved_z <= {RESERVE_W{1'b0}};
      owed       <= {RESERVE_W{1'b0}};
      open       <= 1'b0;
      unjoined   <= 3'd0;
      ended_x    <= 3'd0;
      ended_z    <= 3'd0;
    end else begin
      unjoined   <= unjoined + start - join_valid;
      ended_x    <= ended_x + end_x - join_valid;
      ended_z    <= ended_z + end_z - join_valid;
      reserved_x <= reserved_x + reserve - pop_x - round_skip;
      reserved_z <= reserved_z + reserve - pop_z - round_skip;
      owed       <= owed + reserve - form_valid;
      owed_kinds <= kinds_left;
      if (reserve) owed_kinds[2*owed_left+:2] <= new_kind;
      if (start) open <= 1'b1;
      else if (close || (meas && meas_final)) open <= 1'b0;
    end
  end

  // ==========================================================================
  // Core and collector rules
  // ==========================================================================

  always @(*) begin
    if (!rst_n) assume (!start && !meas && !close && !join_valid && !form_valid);

    // one instruction per cycle, MEAS only in an experiment and with credit
    assume (start + meas + close <= 1);
    if (start) begin
      assume (!open && unjoined < MAX_OPEN);
      assume (reserved_x <= START_LIMIT && reserved_z <= START_LIMIT);
    end
    if (join_valid) assume (ended_x != 3'd0 && ended_z != 3'd0);
    if (meas) begin
      assume (open);
      assume (reserved_x <= RESERVE_LIMIT && reserved_z <= RESERVE_LIMIT);
    end
    if (close) assume (open);

    // one entry handed over for every reservation, in order and of its kind
    if (form_valid) begin
      assume (owed != {RESERVE_W{1'b0}});
      assume (form_kind == head_kind);
      if (head_kind == FORM_CLOSE) assume (!form_discarded);
    end
  end

  // ==========================================================================
  // Shadow of both FIFOs
  // ==========================================================================
  // The shadow holds as many words as the RAM and the three slots in front
  // of it, so that an overflow shows as a wrong word.

  reg  [WORDS*ROUND_W-1:0] shadow_x;
  reg  [WORDS*ROUND_W-1:0] shadow_z;
  reg  [      COUNT_W-1:0] held_x;
  reg  [      COUNT_W-1:0] held_z;

  wire [WORDS*ROUND_W-1:0] after_x = pop_x ? shadow_x >> ROUND_W : shadow_x;
  wire [WORDS*ROUND_W-1:0] after_z = pop_z ? shadow_z >> ROUND_W : shadow_z;
  wire [      COUNT_W-1:0] left_x = held_x - pop_x;
  wire [      COUNT_W-1:0] left_z = held_z - pop_z;

  integer                  word_x;
  integer                  word_z;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_x <= {COUNT_W{1'b0}};
    end else begin
      shadow_x <= after_x;
      for (word_x = 0; word_x < WORDS; word_x = word_x + 1) begin
        if (round_valid && left_x == word_x) shadow_x[word_x*ROUND_W+:ROUND_W] <= round_x;
      end
      held_x <= left_x + round_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_z <= {COUNT_W{1'b0}};
    end else begin
      shadow_z <= after_z;
      for (word_z = 0; word_z < WORDS; word_z = word_z + 1) begin
        if (round_valid && left_z == word_z) shadow_z[word_z*ROUND_W+:ROUND_W] <= round_z;
      end
      held_z <= left_z + round_valid;
    end
  end

  // ==========================================================================
  // No overflow and no loss
  // ==========================================================================

  reg form_write_q;
  reg form_skip_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      form_write_q <= 1'b0;
      form_skip_q  <= 1'b0;
    end else begin
      form_write_q <= form_valid && !(form_kind == FORM_SYNDROME && form_discarded);
      form_skip_q  <= form_valid && form_kind == FORM_SYNDROME && form_discarded;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // one round into both FIFOs or one skip for every entry
      assert (round_valid == form_write_q);
      assert (round_skip == form_skip_q);

      // every reserved round is owed, in the former or in the FIFO
      assert (reserved_x == owed + round_valid + round_skip + count_x);
      assert (reserved_z == owed + round_valid + round_skip + count_z);

      // never over the depth, and a write always finds room
      assert (reserved_x <= ROUND_DEPTH && reserved_z <= ROUND_DEPTH);
      assert (count_x <= ROUND_DEPTH && count_z <= ROUND_DEPTH);
      if (round_valid) assert (left_x < ROUND_DEPTH && left_z < ROUND_DEPTH);

    end
  end

  // ==========================================================================
  // Word order
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // words leave in write order, none lost or changed
      assert (count_x == held_x && count_z == held_z);
      if (m_syn_x_tvalid) assert (held_x != 0 && m_syn_x_tdata == shadow_x[ROUND_W-1:0]);
      if (m_syn_z_tvalid) assert (held_z != 0 && m_syn_z_tdata == shadow_z[ROUND_W-1:0]);
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A held word is presented within two cycles of reaching the head.

  reg [WAIT_W-1:0] wait_x;
  reg [WAIT_W-1:0] wait_z;

  always @(posedge clk) begin
    if (!rst_n || held_x == 0 || m_syn_x_tvalid) wait_x <= {WAIT_W{1'b0}};
    else if (wait_x != {WAIT_W{1'b1}}) wait_x <= wait_x + 1'b1;
    if (!rst_n || held_z == 0 || m_syn_z_tvalid) wait_z <= {WAIT_W{1'b0}};
    else if (wait_z != {WAIT_W{1'b1}}) wait_z <= wait_z + 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) assert (wait_x <= 2 && wait_z <= 2);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cover (round_valid && round_x[ROUND_W-1] && left_x == ROUND_DEPTH - 1);
      cover (round_skip && count_x == ROUND_DEPTH - 2);
      cover (m_syn_x_tvalid && !m_syn_x_tready && count_x == ROUND_DEPTH);
      cover (count_x == ROUND_DEPTH && !pop_x && unjoined == 2);
      cover (start && reserved_x == START_LIMIT && count_x == START_LIMIT);
    end
  end

endmodule
