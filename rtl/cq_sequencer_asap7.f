+incdir+rtl
rtl/asap7/cq_ram_1rw.v
rtl/asap7/cq_ram_1r1w.v
rtl/cq_seq_regs.v
rtl/cq_seq_core.v
rtl/cq_seq_timed_queue.v
rtl/cq_seq_round_fifo.v
rtl/cq_seq_result_table.v
rtl/cq_seq_collect.v
rtl/cq_seq_parity.v
rtl/cq_seq_syndrome.v
rtl/cq_seq_frame.v
rtl/cq_sequencer.v
