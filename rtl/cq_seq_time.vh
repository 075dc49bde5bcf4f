// ============================================================================
// cq_seq_time.vh : wrapped time order
// ============================================================================
// Included inside a module body after cq_seq_defs.vh.

// Times wrap, and one is before another when their difference has its top
// bit set. That bit is formed from the top bits and a compare of the rest,
// which synthesizes as fast as the plain compare.
function time_before;
  input [SEQ_TIME_W-1:0] time_a;
  input [SEQ_TIME_W-1:0] time_b;
  begin
    time_before = (time_a[SEQ_TIME_W-1] ^ time_b[SEQ_TIME_W-1]) ^
        (time_a[SEQ_TIME_W-2:0] < time_b[SEQ_TIME_W-2:0]);
  end
endfunction
