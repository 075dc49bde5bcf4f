// ============================================================================
// cq_dispatch_loader.v : defect stream of the window being loaded
// ============================================================================

module cq_dispatch_loader #(
    parameter integer D           = 17,
    parameter integer NUM_ENGINES = 4,
    parameter integer MAX_DEFECTS = 1024,
    parameter integer RING_SLOTS  = 8
) (
    input                                             clk,
    input                                             rst_n,
    // load plan
    input                                             start,
    input  [                         NUM_ENGINES-1:0] start_engine,
    input                                             plan_type,
    input                                             plan_skip,
    input  [                                     2:0] plan_bank_used,
    input  [                3*$clog2(RING_SLOTS)-1:0] plan_bank_slot,
    input  [                 3*$clog2(3 * D + 1)-1:0] plan_bank_offset,
    input  [                       $clog2(D + 1)-1:0] plan_last_round,
    input  [                     (D * D - 1) / 2-1:0] plan_first_vector,
    input  [                     (D * D - 1) / 2-1:0] plan_last_vector,
    output                                            done,
    // defect store read port
    output                                            store_rd_valid,
    output [                  $clog2(RING_SLOTS)-1:0] store_rd_slot,
    output [                 $clog2(MAX_DEFECTS)-1:0] store_rd_addr,
    input                                             store_rd_data_valid,
    input  [                       $clog2(D + 1)-1:0] store_rd_round,
    input  [             $clog2((D * D - 1) / 2)-1:0] store_rd_stab,
    input  [RING_SLOTS*($clog2(MAX_DEFECTS) + 1)-1:0] bank_count,
    // defect stream
    output [                         NUM_ENGINES-1:0] def_valid,
    input  [                         NUM_ENGINES-1:0] def_ready,
    output [                   $clog2(3 * D + 1)-1:0] def_round,
    output [             $clog2((D * D - 1) / 2)-1:0] def_stab,
    output                                            def_end
);

  // verilator lint_off UNUSEDPARAM
  `include "cq_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // --------------------------------------------------------------------------
  // Local sizes and codes
  // --------------------------------------------------------------------------
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_PTR_W = 2;
  localparam integer BEAT_W = 1 + WROUND_W + STAB_W;

  // vector groups for the lowest-bit search
  localparam integer GROUP_BITS = (STAB_W < 4) ? STAB_W : 4;
  localparam integer GROUP_W = 1 << GROUP_BITS;
  localparam integer NUM_GROUPS = (NUM_STABS + GROUP_W - 1) / GROUP_W;
  localparam integer VECTOR_W = NUM_GROUPS * GROUP_W;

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
  // State
  // --------------------------------------------------------------------------
  reg [            2:0] phase_reg;
  reg [NUM_ENGINES-1:0] engine_reg;
  reg [            1:0] bank_reg;
  reg [   DCOUNT_W-1:0] read_addr_reg;
  reg [   DCOUNT_W-1:0] read_count_reg;
  reg [   DCOUNT_W-1:0] middle_start_reg;
  reg                   gather_stopped_reg;
  reg [   VECTOR_W-1:0] vector_reg;
  reg [ NUM_GROUPS-1:0] group_any_reg;

  // issue stage
  reg                   stage_valid_reg;
  reg [            1:0] stage_kind_reg;
  reg [   WROUND_W-1:0] stage_offset_reg;
  reg [   DCOUNT_W-1:0] stage_addr_reg;
  reg [     BEAT_W-1:0] stage_beat_reg;

  // return stage, store read data registered
  reg                   return_valid_reg;
  reg [            1:0] return_kind_reg;
  reg [   WROUND_W-1:0] return_offset_reg;
  reg [   DCOUNT_W-1:0] return_addr_reg;
  reg [     BEAT_W-1:0] return_beat_reg;
  reg                   return_data_valid_reg;
  reg [   SROUND_W-1:0] return_round_reg;
  reg [     STAB_W-1:0] return_stab_reg;

  // output FIFO
  reg [     BEAT_W-1:0] fifo_mem_reg          [0:FIFO_DEPTH-1];
  reg [ FIFO_PTR_W-1:0] fifo_wr_ptr_reg;
  reg [ FIFO_PTR_W-1:0] fifo_rd_ptr_reg;
  reg [   FIFO_PTR_W:0] fifo_count_reg;

  // --------------------------------------------------------------------------
  // Bank selection
  // --------------------------------------------------------------------------
  reg [     SLOT_W-1:0] bank_slot;
  reg [   WROUND_W-1:0] bank_offset;
  reg                   following_used;
  reg [     SLOT_W-1:0] following_slot;

  always @* begin
    case (bank_reg)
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

  wire [1:0] bank_following = bank_reg + 2'd1;
  wire [DCOUNT_W-1:0] following_count = following_used ?
      bank_count[following_slot*DCOUNT_W+:DCOUNT_W] : {DCOUNT_W{1'b0}};
  wire [SLOT_W-1:0] start_slot = plan_bank_slot[SLOT_W-1:0];
  wire [DCOUNT_W-1:0] start_count = plan_bank_used[0] ?
      bank_count[start_slot*DCOUNT_W+:DCOUNT_W] : {DCOUNT_W{1'b0}};

  // --------------------------------------------------------------------------
  // Vector search
  // --------------------------------------------------------------------------
  // The vector is searched in groups. A registered flag per group tells
  // which groups hold a bit, so the lowest set bit is found from the flags
  // and one group wide search instead of a carry chain across the vector.
  wire [VECTOR_W-1:0] first_wide;
  wire [VECTOR_W-1:0] last_wide;
  wire [VECTOR_W-1:0] vector_rest;
  wire [NUM_GROUPS-1:0] group_pick = group_any_reg & (~group_any_reg + 1'b1);
  wire [NUM_GROUPS*STAB_W-1:0] group_stab;
  reg [STAB_W-1:0] vector_stab;
  wire vector_empty = ~|group_any_reg;

  generate
    if (VECTOR_W > NUM_STABS) begin : gen_pad
      assign first_wide = {{(VECTOR_W - NUM_STABS) {1'b0}}, plan_first_vector};
      assign last_wide  = {{(VECTOR_W - NUM_STABS) {1'b0}}, plan_last_vector};
    end else begin : gen_nopad
      assign first_wide = plan_first_vector;
      assign last_wide  = plan_last_vector;
    end
  endgenerate

  genvar group;

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : gen_group
      localparam integer GROUP_BASE = group * GROUP_W;

      wire [GROUP_W-1:0] bits = vector_reg[group*GROUP_W+:GROUP_W];
      wire [GROUP_W-1:0] lowest = bits & (~bits + 1'b1);
      wire [GROUP_W-1:0] rest = bits & (bits - 1'b1);
      reg  [ STAB_W-1:0] stab;

      always @* begin : encode_group
        integer bit_index;
        stab = GROUP_BASE[STAB_W-1:0];
        for (bit_index = 0; bit_index < GROUP_W; bit_index = bit_index + 1) begin
          if (lowest[bit_index]) stab = stab | bit_index[STAB_W-1:0];
        end
      end

      assign group_stab[group*STAB_W+:STAB_W] = stab;
      assign vector_rest[group*GROUP_W+:GROUP_W] = group_pick[group] ? rest : bits;
    end
  endgenerate

  always @* begin : select_group
    integer select_index;
    vector_stab = {STAB_W{1'b0}};
    for (select_index = 0; select_index < NUM_GROUPS; select_index = select_index + 1) begin
      if (group_pick[select_index]) begin
        vector_stab = vector_stab | group_stab[select_index*STAB_W+:STAB_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue control
  // --------------------------------------------------------------------------
  // A beat is issued only when the FIFO can take it even if the engine
  // stalls, counting both stages in flight, so def_ready never reaches the
  // store read port combinationally.
  wire [FIFO_PTR_W:0] fifo_claimed = fifo_count_reg +
      {{FIFO_PTR_W{1'b0}}, stage_valid_reg} + {{FIFO_PTR_W{1'b0}}, return_valid_reg};
  wire credit = fifo_claimed < FIFO_FULL;
  wire reads_left = read_addr_reg != read_count_reg;
  wire pipe_clear = !stage_valid_reg && !return_valid_reg;

  wire issue_copy = (phase_reg == PHASE_BANK) && reads_left && credit;
  wire issue_gather = (phase_reg == PHASE_GATHER) && reads_left && !gather_stopped_reg && credit;
  wire issue_stream = (phase_reg == PHASE_STREAM) && reads_left && credit;
  wire issue_first = (phase_reg == PHASE_FIRST) && !vector_empty && credit;
  wire issue_last = (phase_reg == PHASE_LAST) && !vector_empty && credit;
  wire issue_end = (phase_reg == PHASE_END) && credit;
  wire issue_read = issue_copy || issue_gather || issue_stream;
  wire issue_beat = issue_first || issue_last || issue_end;

  assign store_rd_valid = issue_read;
  assign store_rd_slot  = bank_slot;
  assign store_rd_addr  = read_addr_reg[DEFECT_W-1:0];

  // --------------------------------------------------------------------------
  // Issue stage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg  <= 1'b0;
      stage_kind_reg   <= STAGE_COPY;
      stage_offset_reg <= {WROUND_W{1'b0}};
      stage_addr_reg   <= {DCOUNT_W{1'b0}};
      stage_beat_reg   <= {BEAT_W{1'b0}};
    end else begin
      stage_valid_reg  <= issue_read || issue_beat;
      stage_offset_reg <= bank_offset;
      stage_addr_reg   <= read_addr_reg;
      if (issue_copy) stage_kind_reg <= STAGE_COPY;
      else if (issue_gather) stage_kind_reg <= STAGE_GATHER;
      else if (issue_stream) stage_kind_reg <= STAGE_STREAM;
      else stage_kind_reg <= STAGE_BEAT;
      if (issue_first) begin
        stage_beat_reg <= {1'b0, {WROUND_W{1'b0}}, vector_stab};
      end else if (issue_last) begin
        stage_beat_reg <= {1'b0, {(WROUND_W - SROUND_W) {1'b0}}, plan_last_round, vector_stab};
      end else if (issue_end) begin
        stage_beat_reg <= {1'b1, {WROUND_W{1'b0}}, {STAB_W{1'b0}}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Return stage
  // --------------------------------------------------------------------------
  // The store read data is registered before it is compared or added, so
  // the path from the store RAMs ends here.
  always @(posedge clk) begin
    if (!rst_n) begin
      return_valid_reg      <= 1'b0;
      return_kind_reg       <= STAGE_COPY;
      return_offset_reg     <= {WROUND_W{1'b0}};
      return_addr_reg       <= {DCOUNT_W{1'b0}};
      return_beat_reg       <= {BEAT_W{1'b0}};
      return_data_valid_reg <= 1'b0;
      return_round_reg      <= {SROUND_W{1'b0}};
      return_stab_reg       <= {STAB_W{1'b0}};
    end else begin
      return_valid_reg      <= stage_valid_reg;
      return_kind_reg       <= stage_kind_reg;
      return_offset_reg     <= stage_offset_reg;
      return_addr_reg       <= stage_addr_reg;
      return_beat_reg       <= stage_beat_reg;
      return_data_valid_reg <= store_rd_data_valid;
      return_round_reg      <= store_rd_round;
      return_stab_reg       <= store_rd_stab;
    end
  end

  // --------------------------------------------------------------------------
  // Stage resolution
  // --------------------------------------------------------------------------
  wire return_store = return_valid_reg && (return_kind_reg != STAGE_BEAT) && return_data_valid_reg;
  wire [WROUND_W-1:0] return_round_wide = {{(WROUND_W - SROUND_W) {1'b0}}, return_round_reg};
  wire return_round_zero = return_round_reg == {SROUND_W{1'b0}};
  wire return_round_last = return_round_reg == plan_last_round;
  wire [VECTOR_W-1:0] return_stab_bit = {{(VECTOR_W - 1) {1'b0}}, 1'b1} << return_stab_reg;

  wire gather_hit = return_store && (return_kind_reg == STAGE_GATHER) && !gather_stopped_reg;
  wire gather_toggle = gather_hit && return_round_zero;
  wire gather_stop = gather_hit && !return_round_zero;
  wire stream_hit = return_store && (return_kind_reg == STAGE_STREAM);
  wire stream_toggle = stream_hit && return_round_last;

  reg push;
  reg [BEAT_W-1:0] push_beat;

  always @* begin
    push      = 1'b0;
    push_beat = {1'b0, return_round_wide + return_offset_reg, return_stab_reg};
    if (return_valid_reg) begin
      case (return_kind_reg)
        STAGE_COPY:   push = return_data_valid_reg;
        STAGE_STREAM: push = return_data_valid_reg && !return_round_last;
        STAGE_BEAT: begin
          push      = 1'b1;
          push_beat = return_beat_reg;
        end
        default:      push = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Output FIFO
  // --------------------------------------------------------------------------
  wire fifo_nonempty = fifo_count_reg != {(FIFO_PTR_W + 1) {1'b0}};
  wire pop = fifo_nonempty && |(def_ready & engine_reg);
  wire [BEAT_W-1:0] fifo_head = fifo_mem_reg[fifo_rd_ptr_reg];

  assign def_valid = engine_reg & {NUM_ENGINES{fifo_nonempty}};
  assign def_end   = fifo_head[BEAT_W-1];
  assign def_round = fifo_head[STAB_W+:WROUND_W];
  assign def_stab  = fifo_head[STAB_W-1:0];

  always @(posedge clk) begin : fifo_update
    integer entry;
    if (!rst_n) begin
      for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin
        fifo_mem_reg[entry] <= {BEAT_W{1'b0}};
      end
      fifo_wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_count_reg  <= {(FIFO_PTR_W + 1) {1'b0}};
    end else begin
      if (push) fifo_mem_reg[fifo_wr_ptr_reg] <= push_beat;
      if (push) fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 1'b1;
      if (pop) fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 1'b1;
      if (push && !pop) fifo_count_reg <= fifo_count_reg + 1'b1;
      else if (pop && !push) fifo_count_reg <= fifo_count_reg - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Vector update
  // --------------------------------------------------------------------------
  wire single_round = plan_last_round == {SROUND_W{1'b0}};
  wire vector_start = (phase_reg == PHASE_IDLE) && start;
  wire vector_reload = (phase_reg == PHASE_FIRST) && vector_empty && !single_round;

  reg [VECTOR_W-1:0] vector_next;
  reg [NUM_GROUPS-1:0] group_any_next;

  always @* begin
    vector_next = vector_reg;
    if (issue_first || issue_last) vector_next = vector_rest;
    if (gather_toggle || stream_toggle) vector_next = vector_reg ^ return_stab_bit;
    if (vector_start) begin
      vector_next = first_wide ^ (single_round ? last_wide : {VECTOR_W{1'b0}});
    end
    if (vector_reload) vector_next = last_wide;
  end

  always @* begin : group_flags
    integer flag_index;
    for (flag_index = 0; flag_index < NUM_GROUPS; flag_index = flag_index + 1) begin
      group_any_next[flag_index] = |vector_next[flag_index*GROUP_W+:GROUP_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vector_reg    <= {VECTOR_W{1'b0}};
      group_any_reg <= {NUM_GROUPS{1'b0}};
    end else begin
      vector_reg    <= vector_next;
      group_any_reg <= group_any_next;
    end
  end

  // --------------------------------------------------------------------------
  // Phase sequence
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg          <= PHASE_IDLE;
      engine_reg         <= {NUM_ENGINES{1'b0}};
      bank_reg           <= BANK_BELOW;
      read_addr_reg      <= {DCOUNT_W{1'b0}};
      read_count_reg     <= {DCOUNT_W{1'b0}};
      middle_start_reg   <= {DCOUNT_W{1'b0}};
      gather_stopped_reg <= 1'b0;
    end else begin
      if (issue_read) read_addr_reg <= read_addr_reg + 1'b1;
      if (gather_stop) begin
        gather_stopped_reg <= 1'b1;
        middle_start_reg   <= return_addr_reg;
      end

      case (phase_reg)
        PHASE_IDLE: begin
          if (start) begin
            engine_reg         <= start_engine;
            bank_reg           <= BANK_BELOW;
            read_addr_reg      <= {DCOUNT_W{1'b0}};
            read_count_reg     <= start_count;
            middle_start_reg   <= start_count;
            gather_stopped_reg <= 1'b0;
            if (plan_skip) phase_reg <= PHASE_END;
            else if (plan_type == WIN_A) phase_reg <= PHASE_BANK;
            else phase_reg <= PHASE_GATHER;
          end
        end

        // A window banks in window order
        PHASE_BANK: begin
          if (!reads_left) begin
            if (bank_reg == BANK_ABOVE) begin
              phase_reg <= PHASE_END;
            end else begin
              bank_reg       <= bank_following;
              read_addr_reg  <= {DCOUNT_W{1'b0}};
              read_count_reg <= following_count;
            end
          end
        end

        // B window first round
        PHASE_GATHER: begin
          if ((gather_stopped_reg || !reads_left) && pipe_clear) phase_reg <= PHASE_FIRST;
        end

        PHASE_FIRST: begin
          if (vector_empty) begin
            if (single_round) begin
              phase_reg <= PHASE_END;
            end else begin
              read_addr_reg <= middle_start_reg;
              phase_reg     <= PHASE_STREAM;
            end
          end
        end

        // B window middle rounds, last round into the vector
        PHASE_STREAM: begin
          if (!reads_left && pipe_clear) phase_reg <= PHASE_LAST;
        end

        PHASE_LAST: begin
          if (vector_empty) phase_reg <= PHASE_END;
        end

        PHASE_END: begin
          if (issue_end) phase_reg <= PHASE_DRAIN;
        end

        default: begin
          if (pipe_clear && !fifo_nonempty) begin
            engine_reg <= {NUM_ENGINES{1'b0}};
            phase_reg  <= PHASE_IDLE;
          end
        end
      endcase
    end
  end

  assign done = (phase_reg == PHASE_DRAIN) && pipe_clear && !fifo_nonempty;

endmodule
