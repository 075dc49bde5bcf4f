// ============================================================================
// cq_seq_defs.vh : sequencer widths, fields and codes
// ============================================================================
// Included inside a module body. The including module declares the
// parameter D. There is no include guard, because every module needs its
// own copy of these localparams.

// ----------------------------------------------------------------------------
// Patch and readout sizes
// ----------------------------------------------------------------------------
localparam integer SEQ_STABS        = (D * D - 1) / 2;
localparam integer SEQ_DATA         = D * D;
localparam integer SEQ_ANCILLAS     = 2 * SEQ_STABS;
localparam integer SEQ_QUBITS       = SEQ_DATA + SEQ_ANCILLAS;
localparam integer SEQ_SLOT_BITS    = SEQ_DATA;
localparam integer SEQ_QID_W        = $clog2(SEQ_QUBITS);
localparam integer SEQ_INDEX_W      = $clog2(SEQ_DATA);
localparam integer SEQ_COUNT_W      = $clog2(SEQ_SLOT_BITS + 1);
localparam integer SEQ_FEED_SLOTS   = 8;
localparam integer SEQ_FEEDLINE_W   = 7;

// Qubit identifiers of conditions: data q, X ancilla s, Z ancilla s
localparam integer SEQ_QID_X_BASE   = SEQ_DATA;
localparam integer SEQ_QID_Z_BASE   = SEQ_DATA + SEQ_STABS;

// ----------------------------------------------------------------------------
// Time, tags and counts
// ----------------------------------------------------------------------------
localparam integer SEQ_TIME_W       = 48;
localparam integer SEQ_TAG_W        = 8;
localparam integer SEQ_RTAG_W       = 4;
localparam integer SEQ_ROUND_SLOTS  = 4;
localparam integer SEQ_RSLOT_W      = 2;
localparam integer SEQ_EXP_W        = 16;
localparam integer SEQ_ROUNDS_W     = 16;
localparam integer SEQ_TIMEOUT_W    = 16;
localparam integer SEQ_PC_W         = 10;
localparam integer SEQ_LOOP_W       = 20;
localparam integer SEQ_LOOP_LEVELS  = 2;
localparam integer SEQ_PREFIX_SEGS  = 64;
localparam integer SEQ_NSEG_W       = 6;
localparam integer SEQ_SEGIDX_W     = 16;
localparam integer SEQ_REASON_W     = 5;
localparam integer SEQ_RESULTS      = 4;
localparam integer SEQ_SUMMARIES    = 4;

// ----------------------------------------------------------------------------
// Instruction word
// ----------------------------------------------------------------------------
localparam integer INSN_W           = 64;
localparam integer INSN_OP_LSB      = 60;
localparam integer INSN_OP_W        = 4;
localparam integer INSN_OFFSET_LSB  = 44;
localparam integer INSN_OFFSET_W    = 16;
localparam integer INSN_TARGET_LSB  = 34;
localparam integer INSN_TARGET_W    = 10;
localparam integer INSN_WAVE_LSB    = 26;
localparam integer INSN_WAVE_W      = 8;
localparam integer INSN_PARAM_LSB   = 18;
localparam integer INSN_PARAM_W     = 8;
localparam integer INSN_QUBIT_LSB   = 8;
localparam integer INSN_BACKREF_LSB = 4;
localparam integer INSN_BACKREF_W   = 4;
localparam integer INSN_POLARITY    = 3;
localparam integer INSN_MODE        = 1;
localparam integer INSN_BASIS       = 0;
localparam integer INSN_FINAL       = 0;
localparam integer INSN_WAIT_W      = 32;
localparam integer INSN_COND_LSB    = 58;
localparam integer INSN_COND_W      = 2;
localparam integer INSN_TYPE        = 57;
localparam integer INSN_NSEG_LSB    = 18;

localparam [INSN_OP_W-1:0] OP_NOP     = 4'd0;
localparam [INSN_OP_W-1:0] OP_START   = 4'd1;
localparam [INSN_OP_W-1:0] OP_PLAY    = 4'd2;
localparam [INSN_OP_W-1:0] OP_CPLAY   = 4'd3;
localparam [INSN_OP_W-1:0] OP_MEAS    = 4'd4;
localparam [INSN_OP_W-1:0] OP_WAIT    = 4'd5;
localparam [INSN_OP_W-1:0] OP_RETIME  = 4'd6;
localparam [INSN_OP_W-1:0] OP_LOOP    = 4'd7;
localparam [INSN_OP_W-1:0] OP_ENDLOOP = 4'd8;
localparam [INSN_OP_W-1:0] OP_BRANCH  = 4'd9;
localparam [INSN_OP_W-1:0] OP_END     = 4'd10;
localparam [INSN_OP_W-1:0] OP_IRQ     = 4'd11;
localparam [INSN_OP_W-1:0] OP_HALT    = 4'd12;

localparam [INSN_COND_W-1:0] COND_ALWAYS  = 2'd0;
localparam [INSN_COND_W-1:0] COND_BIT     = 2'd1;
localparam [INSN_COND_W-1:0] COND_LOGICAL = 2'd2;

// ----------------------------------------------------------------------------
// Command word on m_cmd
// ----------------------------------------------------------------------------
localparam integer CMD_W            = 64;
localparam integer CMD_STAMP_W      = 28;
localparam integer CMD_BODY_W       = CMD_W - CMD_STAMP_W;
localparam integer CMD_TAG_LSB      = 28;
localparam integer CMD_PARAM_LSB    = 36;
localparam integer CMD_WAVE_LSB     = 44;
localparam integer CMD_TARGET_LSB   = 52;
localparam integer CMD_KIND_LSB     = 62;

localparam [1:0] CMD_PLAY           = 2'd0;
localparam [1:0] CMD_SYNDROME       = 2'd1;
localparam [1:0] CMD_FINAL          = 2'd2;

// ----------------------------------------------------------------------------
// Result beat on s_meas
// ----------------------------------------------------------------------------
localparam integer MEAS_BITS_LSB    = 0;
localparam integer MEAS_MASK_LSB    = 8;
localparam integer MEAS_FEED_LSB    = 16;
localparam integer MEAS_TAG_LSB     = 24;

// ----------------------------------------------------------------------------
// Map entry, one per feedline slot
// ----------------------------------------------------------------------------
// Software sees eight 11-bit slot fields at every D. The RAM keeps the role
// and the low SEQ_INDEX_W bits of the index.
localparam integer MAP_FIELD_W      = 11;
localparam integer MAP_FIELD_ROLE   = 9;
localparam integer MAP_ENTRY_W      = SEQ_FEED_SLOTS * MAP_FIELD_W;
localparam integer MAP_SLOT_W       = 2 + SEQ_INDEX_W;
localparam integer MAP_W            = SEQ_FEED_SLOTS * MAP_SLOT_W;

localparam [1:0] ROLE_UNUSED        = 2'd0;
localparam [1:0] ROLE_X             = 2'd1;
localparam [1:0] ROLE_Z             = 2'd2;
localparam [1:0] ROLE_DATA          = 2'd3;

// ----------------------------------------------------------------------------
// Queue entry condition
// ----------------------------------------------------------------------------
localparam integer COND_W           = 1 + SEQ_QID_W + SEQ_RTAG_W + 1;

// ----------------------------------------------------------------------------
// Formation entries from the collector
// ----------------------------------------------------------------------------
localparam [1:0] FORM_SYNDROME      = 2'd0;
localparam [1:0] FORM_FINAL         = 2'd1;
localparam [1:0] FORM_CLOSE         = 2'd2;

// ----------------------------------------------------------------------------
// Round FIFO beat
// ----------------------------------------------------------------------------
localparam integer ROUND_W          = SEQ_STABS + 2;
localparam integer FIFO_DEPTH       = 64;
localparam integer FIFO_COUNT_W     = 7;

// ----------------------------------------------------------------------------
// Result word on m_result
// ----------------------------------------------------------------------------
localparam integer RES_EXP_LSB      = 0;
localparam integer RES_CORRECTED    = 16;
localparam integer RES_RAW          = 17;
localparam integer RES_VALID        = 18;
localparam integer RES_ABORTED      = 19;
localparam integer RES_BASIS        = 20;
localparam integer RES_TIMING       = 21;
localparam integer RES_READOUT      = 22;
localparam integer RES_ORDER_Z      = 23;
localparam integer RES_ORDER_X      = 24;
localparam integer RES_INVALID_Z    = 25;
localparam integer RES_INVALID_X    = 26;
localparam integer RES_FLIP_Z       = 27;
localparam integer RES_FLIP_X       = 28;
localparam integer RES_ROUNDS_LSB   = 32;

// ----------------------------------------------------------------------------
// Decoder status word fields
// ----------------------------------------------------------------------------
localparam integer FRAME_WORDS      = (SEQ_DATA + 31) / 32;
localparam integer SNAP_FRAME_WORDS = 10;
localparam integer FST_INDEX_LSB    = 0;
localparam integer FST_FLIP         = 16;
localparam integer FST_VALID        = 17;
localparam integer FST_LAST         = 18;

// ----------------------------------------------------------------------------
// Sticky error bits
// ----------------------------------------------------------------------------
localparam integer ERR_W            = 11;
localparam integer ERR_LATE         = 0;
localparam integer ERR_FEEDBACK     = 1;
localparam integer ERR_SLIP         = 2;
localparam integer ERR_UNEXPECTED   = 3;
localparam integer ERR_DUPLICATE    = 4;
localparam integer ERR_INCOMPLETE   = 5;
localparam integer ERR_ORDER        = 6;
localparam integer ERR_INVALID      = 7;
localparam integer ERR_PROGRAM      = 8;
localparam integer ERR_PROGRAM_IRQ  = 9;
localparam integer ERR_OVERRUN      = 10;

// Program error causes
localparam [1:0] PERR_NONE          = 2'd0;
localparam [1:0] PERR_ILLEGAL       = 2'd1;
localparam [1:0] PERR_LOOP          = 2'd2;
localparam [1:0] PERR_NO_FINAL      = 2'd3;
