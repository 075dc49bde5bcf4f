// ============================================================================
// cq_dispatch_loader.v : defect stream of the window being loaded
// ============================================================================
module cq_dispatch_loader #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    clk,
    rst_n,
    start,
    start_engine,
    plan_type,
    plan_skip,
    plan_bank_used,
    plan_bank_slot,
    plan_bank_offset,
    plan_last_round,
    plan_first_vector,
    plan_last_vector,
    done,
    store_rd_valid,
    store_rd_slot,
    store_rd_addr,
    store_rd_data_valid,
    store_rd_round,
    store_rd_stab,
    bank_count,
    def_valid,
    def_ready,
    def_round,
    def_stab,
    def_end
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Local sizes and codes
  // --------------------------------------------------------------------------
  localparam integer NUM_BANKS = 3;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_PTR_W = 2;
  localparam integer BEAT_W = 1 + WROUND_W + STAB_W;

  localparam [1:0] BANK_BELOW = 2'd0;
  localparam [1:0] BANK_CORE = 2'd1;
  localparam [1:0] BANK_ABOVE = 2'd2;
  localparam [FIFO_PTR_W:0] FIFO_FULL = FIFO_DEPTH[FIFO_PTR_W:0];

  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_BANK = 3'd1;
  localparam [2:0] PHASE_GATHER = 3'd2;
  localparam [2:0] PHASE_FIRST = 3'd3;
  localparam [2:0] PHASE_STREAM = 3'd4;
  localparam [2:0] PHASE_LAST = 3'd5;
  localparam [2:0] PHASE_END = 3'd6;
  localparam [2:0] PHASE_DRAIN = 3'd7;

  localparam [1:0] STAGE_COPY = 2'd0;
  localparam [1:0] STAGE_GATHER = 2'd1;
  localparam [1:0] STAGE_STREAM = 2'd2;
  localparam [1:0] STAGE_BEAT = 2'd3;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input clk;
  input rst_n;

  input start;
  input [NUM_ENGINES-1:0] start_engine;
  input plan_type;
  input plan_skip;
  input [NUM_BANKS-1:0] plan_bank_used;
  input [NUM_BANKS*SLOT_W-1:0] plan_bank_slot;
  input [NUM_BANKS*WROUND_W-1:0] plan_bank_offset;
  input [SROUND_W-1:0] plan_last_round;
  input [NUM_STABS-1:0] plan_first_vector;
  input [NUM_STABS-1:0] plan_last_vector;
  output done;

  output store_rd_valid;
  output [SLOT_W-1:0] store_rd_slot;
  output [DEFECT_W-1:0] store_rd_addr;
  input store_rd_data_valid;
  input [SROUND_W-1:0] store_rd_round;
  input [STAB_W-1:0] store_rd_stab;
  input [RING_SLOTS*DCOUNT_W-1:0] bank_count;

  output [NUM_ENGINES-1:0] def_valid;
  input [NUM_ENGINES-1:0] def_ready;
  output [WROUND_W-1:0] def_round;
  output [STAB_W-1:0] def_stab;
  output def_end;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [            2:0] phase;
  reg [NUM_ENGINES-1:0] engine;
  reg [            1:0] bank;
  reg [   DCOUNT_W-1:0] read_addr;
  reg [   DCOUNT_W-1:0] read_count;
  reg [   DCOUNT_W-1:0] middle_start;
  reg                   gather_stopped;
  reg [  NUM_STABS-1:0] vector;

  reg                   stage_valid;
  reg [            1:0] stage_kind;
  reg [   WROUND_W-1:0] stage_offset;
  reg [   DCOUNT_W-1:0] stage_addr;
  reg [     BEAT_W-1:0] stage_beat;

  reg [     BEAT_W-1:0] fifo_mem       [0:FIFO_DEPTH-1];
  reg [ FIFO_PTR_W-1:0] fifo_wr_ptr;
  reg [ FIFO_PTR_W-1:0] fifo_rd_ptr;
  reg [   FIFO_PTR_W:0] fifo_count;

  // --------------------------------------------------------------------------
  // Bank selection
  // --------------------------------------------------------------------------
  reg [     SLOT_W-1:0] bank_slot;
  reg [   WROUND_W-1:0] bank_offset;
  reg                   following_used;
  reg [     SLOT_W-1:0] following_slot;

  always @* begin
    case (bank)
      BANK_CORE: begin
        bank_slot      = plan_bank_slot[SLOT_W+:SLOT_W];
        bank_offset    = plan_bank_offset[WROUND_W+:WROUND_W];
        following_used = plan_bank_used[BANK_ABOVE];
        following_slot = plan_bank_slot[2*SLOT_W+:SLOT_W];
      end
      BANK_ABOVE: begin
        bank_slot      = plan_bank_slot[2*SLOT_W+:SLOT_W];
        bank_offset    = plan_bank_offset[2*WROUND_W+:WROUND_W];
        following_used = 1'b0;
        following_slot = plan_bank_slot[2*SLOT_W+:SLOT_W];
      end
      default: begin
        bank_slot      = plan_bank_slot[SLOT_W-1:0];
        bank_offset    = plan_bank_offset[WROUND_W-1:0];
        following_used = plan_bank_used[BANK_CORE];
        following_slot = plan_bank_slot[SLOT_W+:SLOT_W];
      end
    endcase
  end

  wire [1:0] bank_following = bank + 2'd1;
  wire [   DCOUNT_W-1:0] following_count = following_used ?
                                            bank_count[following_slot*DCOUNT_W+:DCOUNT_W] :
                                            {DCOUNT_W{1'b0}};
  wire [SLOT_W-1:0] start_slot = plan_bank_slot[SLOT_W-1:0];
  wire [   DCOUNT_W-1:0] start_count = plan_bank_used[0] ?
                                        bank_count[start_slot*DCOUNT_W+:DCOUNT_W] :
                                        {DCOUNT_W{1'b0}};

  // --------------------------------------------------------------------------
  // Issue control
  // --------------------------------------------------------------------------
  // A beat is issued only when the FIFO can take it even if the engine stalls,
  // so def_ready never reaches the store read port combinationally.
  wire [FIFO_PTR_W:0] fifo_claimed = fifo_count + {{FIFO_PTR_W{1'b0}}, stage_valid};
  wire credit = fifo_claimed < FIFO_FULL;
  wire reads_left = read_addr != read_count;
  wire vector_empty = ~|vector;

  wire issue_copy = (phase == PHASE_BANK) && reads_left && credit;
  wire issue_gather = (phase == PHASE_GATHER) && reads_left && !gather_stopped && credit;
  wire issue_stream = (phase == PHASE_STREAM) && reads_left && credit;
  wire issue_first = (phase == PHASE_FIRST) && !vector_empty && credit;
  wire issue_last = (phase == PHASE_LAST) && !vector_empty && credit;
  wire issue_end = (phase == PHASE_END) && credit;
  wire issue_read = issue_copy || issue_gather || issue_stream;
  wire issue_beat = issue_first || issue_last || issue_end;

  assign store_rd_valid = issue_read;
  assign store_rd_slot  = bank_slot;
  assign store_rd_addr  = read_addr[DEFECT_W-1:0];

  // --------------------------------------------------------------------------
  // Lowest set bit of the vector
  // --------------------------------------------------------------------------
  wire [NUM_STABS-1:0] vector_lowest = vector & (~vector + 1'b1);
  wire [NUM_STABS-1:0] vector_rest = vector & (vector - 1'b1);
  reg  [   STAB_W-1:0] vector_stab;

  always @* begin : encode_lowest
    integer bit_index;
    vector_stab = {STAB_W{1'b0}};
    for (bit_index = 0; bit_index < NUM_STABS; bit_index = bit_index + 1) begin
      if (vector_lowest[bit_index]) vector_stab = vector_stab | bit_index[STAB_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage resolution
  // --------------------------------------------------------------------------
  wire stage_store = stage_valid && (stage_kind != STAGE_BEAT) && store_rd_data_valid;
  wire [WROUND_W-1:0] store_round_wide = {{(WROUND_W - SROUND_W) {1'b0}}, store_rd_round};
  wire store_round_zero = store_rd_round == {SROUND_W{1'b0}};
  wire store_round_last = store_rd_round == plan_last_round;
  wire [NUM_STABS-1:0] store_stab_bit = {{(NUM_STABS - 1) {1'b0}}, 1'b1} << store_rd_stab;

  wire gather_hit = stage_store && (stage_kind == STAGE_GATHER) && !gather_stopped;
  wire gather_toggle = gather_hit && store_round_zero;
  wire gather_stop = gather_hit && !store_round_zero;
  wire stream_hit = stage_store && (stage_kind == STAGE_STREAM);
  wire stream_toggle = stream_hit && store_round_last;

  reg push;
  reg [BEAT_W-1:0] push_beat;

  always @* begin
    push      = 1'b0;
    push_beat = {1'b0, store_round_wide + stage_offset, store_rd_stab};
    if (stage_valid) begin
      case (stage_kind)
        STAGE_COPY:   push = store_rd_data_valid;
        STAGE_STREAM: push = store_rd_data_valid && !store_round_last;
        STAGE_BEAT: begin
          push      = 1'b1;
          push_beat = stage_beat;
        end
        default:      push = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Output FIFO
  // --------------------------------------------------------------------------
  wire fifo_nonempty = fifo_count != {(FIFO_PTR_W + 1) {1'b0}};
  wire pop = fifo_nonempty && |(def_ready & engine);
  wire [BEAT_W-1:0] fifo_head = fifo_mem[fifo_rd_ptr];

  assign def_valid = engine & {NUM_ENGINES{fifo_nonempty}};
  assign def_end   = fifo_head[BEAT_W-1];
  assign def_round = fifo_head[STAB_W+:WROUND_W];
  assign def_stab  = fifo_head[STAB_W-1:0];

  always @(posedge clk) begin : fifo_update
    integer entry;
    if (!rst_n) begin
      for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin
        fifo_mem[entry] <= {BEAT_W{1'b0}};
      end
      fifo_wr_ptr <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr <= {FIFO_PTR_W{1'b0}};
      fifo_count  <= {(FIFO_PTR_W + 1) {1'b0}};
    end else begin
      if (push) fifo_mem[fifo_wr_ptr] <= push_beat;
      if (push) fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      if (pop) fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      if (push && !pop) fifo_count <= fifo_count + 1'b1;
      else if (pop && !push) fifo_count <= fifo_count - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Issue stage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_kind   <= STAGE_COPY;
      stage_offset <= {WROUND_W{1'b0}};
      stage_addr   <= {DCOUNT_W{1'b0}};
      stage_beat   <= {BEAT_W{1'b0}};
    end else begin
      stage_valid  <= issue_read || issue_beat;
      stage_offset <= bank_offset;
      stage_addr   <= read_addr;
      if (issue_copy) stage_kind <= STAGE_COPY;
      else if (issue_gather) stage_kind <= STAGE_GATHER;
      else if (issue_stream) stage_kind <= STAGE_STREAM;
      else stage_kind <= STAGE_BEAT;
      if (issue_first) begin
        stage_beat <= {1'b0, {WROUND_W{1'b0}}, vector_stab};
      end else if (issue_last) begin
        stage_beat <= {1'b0, {(WROUND_W - SROUND_W) {1'b0}}, plan_last_round, vector_stab};
      end else if (issue_end) begin
        stage_beat <= {1'b1, {WROUND_W{1'b0}}, {STAB_W{1'b0}}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phase sequence
  // --------------------------------------------------------------------------
  wire single_round = plan_last_round == {SROUND_W{1'b0}};
  wire stage_clear = !stage_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase          <= PHASE_IDLE;
      engine         <= {NUM_ENGINES{1'b0}};
      bank           <= BANK_BELOW;
      read_addr      <= {DCOUNT_W{1'b0}};
      read_count     <= {DCOUNT_W{1'b0}};
      middle_start   <= {DCOUNT_W{1'b0}};
      gather_stopped <= 1'b0;
      vector         <= {NUM_STABS{1'b0}};
    end else begin
      if (issue_read) read_addr <= read_addr + 1'b1;
      if (issue_first || issue_last) vector <= vector_rest;
      if (gather_toggle || stream_toggle) vector <= vector ^ store_stab_bit;
      if (gather_stop) begin
        gather_stopped <= 1'b1;
        middle_start   <= stage_addr;
      end

      case (phase)
        PHASE_IDLE: begin
          if (start) begin
            engine <= start_engine;
            bank <= BANK_BELOW;
            read_addr <= {DCOUNT_W{1'b0}};
            read_count <= start_count;
            middle_start <= start_count;
            gather_stopped <= 1'b0;
            vector <= plan_first_vector ^ (single_round ? plan_last_vector : {NUM_STABS{1'b0}});
            if (plan_skip) phase <= PHASE_END;
            else if (plan_type == WIN_A) phase <= PHASE_BANK;
            else phase <= PHASE_GATHER;
          end
        end

        // A window banks in window order
        PHASE_BANK: begin
          if (!reads_left) begin
            if (bank == BANK_ABOVE) begin
              phase <= PHASE_END;
            end else begin
              bank       <= bank_following;
              read_addr  <= {DCOUNT_W{1'b0}};
              read_count <= following_count;
            end
          end
        end

        // B window first round
        PHASE_GATHER: begin
          if ((gather_stopped || !reads_left) && stage_clear) phase <= PHASE_FIRST;
        end

        PHASE_FIRST: begin
          if (vector_empty) begin
            if (single_round) begin
              phase <= PHASE_END;
            end else begin
              vector    <= plan_last_vector;
              read_addr <= middle_start;
              phase     <= PHASE_STREAM;
            end
          end
        end

        // B window middle rounds, last round into the vector
        PHASE_STREAM: begin
          if (!reads_left && stage_clear) phase <= PHASE_LAST;
        end

        PHASE_LAST: begin
          if (vector_empty) phase <= PHASE_END;
        end

        PHASE_END: begin
          if (issue_end) phase <= PHASE_DRAIN;
        end

        default: begin
          if (stage_clear && !fifo_nonempty) begin
            engine <= {NUM_ENGINES{1'b0}};
            phase  <= PHASE_IDLE;
          end
        end
      endcase
    end
  end

  assign done = (phase == PHASE_DRAIN) && stage_clear && !fifo_nonempty;

endmodule
