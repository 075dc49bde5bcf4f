// ============================================================================
// cq_seq_round_fifo_checker.sv : round FIFO order, timing and occupancy
// ============================================================================

module cq_seq_round_fifo_checker #(
    parameter int WIDTH = 146,
    parameter int DEPTH = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         wr_valid,
    input logic [            WIDTH-1:0] wr_data,
    input logic                         m_tvalid,
    input logic                         m_tready,
    input logic [            WIDTH-1:0] m_tdata,
    input logic [$clog2(DEPTH + 1)-1:0] count,
    input logic [                  2:0] slot_valid,
    input logic                         fetch,
    input logic [$clog2(DEPTH + 1)-1:0] ram_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow of the stored words
  // ==========================================================================
  // Each word keeps the cycle it was written in, counted from reset.

  typedef struct packed {
    logic [WIDTH-1:0] data;
    longint unsigned  written;
  } word_t;

  word_t           words      [$];
  word_t           head;
  longint unsigned cycle;
  logic            accept;
  logic            head_ready;

  assign accept = m_tvalid & m_tready;

  always_comb begin
    head       = (words.size() > 0) ? words[0] : '0;
    head_ready = (words.size() > 0) && (head.written + 2 <= cycle);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (accept) void'(words.pop_front());
      if (wr_valid) words.push_back('{data: wr_data, written: cycle});
    end
  end

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_tvalid_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_tvalid)
  else $error("m_tvalid high in reset");

  a_tvalid_known :
  assert property (!$isunknown(m_tvalid) && (!m_tvalid || !$isunknown(m_tdata)))
  else $error("m_tvalid or m_tdata unknown");

  a_held :
  assert property (m_tvalid && !m_tready |=> m_tvalid && $stable(m_tdata))
  else $error("m_tvalid dropped or m_tdata changed before m_tready");

  // ==========================================================================
  // Order and presentation cycle
  // ==========================================================================
  // A word is presented from two cycles after its write, and from the
  // cycle after the previous word is accepted.

  a_valid_needs_ready_head :
  assert property (m_tvalid |-> head_ready)
  else $error("word presented before two cycles after its write");

  a_ready_head_presented :
  assert property (head_ready |-> m_tvalid)
  else $error("word at the head not presented");

  a_data_in_order :
  assert property (m_tvalid |-> m_tdata == head.data)
  else $error("word presented out of write order");

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  a_no_write_full :
  assert property (wr_valid |-> int'(count) < DEPTH)
  else $error("write into a full FIFO");

  a_count_shadow :
  assert property (int'(count) == words.size())
  else $error("count %0d, shadow holds %0d", count, words.size());

  a_storage_sum :
  assert property (int'(count) == int'(ram_count) + $countones(slot_valid) + int'(fetch))
  else $error("count does not match the stored words");

  a_slots_thermometer :
  assert property ((slot_valid & (slot_valid + 1'b1)) == '0)
  else $error("slot valid bits are not a thermometer");

  a_ram_behind_slots :
  assert property (ram_count != '0 |-> slot_valid[1] || (slot_valid[0] && fetch))
  else $error("RAM holds words while the slots run low");

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_back_to_back :
  cover property (accept ##1 accept);

  c_stall :
  cover property (m_tvalid && !m_tready);

  c_full :
  cover property (int'(count) == DEPTH);

  c_ram_used :
  cover property (fetch);

endmodule
