==========================================
Cunningham-QEC Interface Specification
==========================================

1 Overview
==========

``cq_decoder`` takes one syndrome round per beat on ``s_syn``, decodes it in
windows and sends one frame per segment on ``m_frame``. It is configured and
observed over an APB4 slave. All ports are sampled on the rising edge of
``clk``. The decoding rules are in the Cunningham-QEC Decoder Specification.
Widths below are for ``D = 17``.

2 Ports
=======

The ports of ``cq_decoder`` are listed in the following table.

==================== ===== ===== =============================================
Port                 Dir   Width Description
==================== ===== ===== =============================================
``clk``              in    1     clock, 400 MHz in the product
``rst_n``            in    1     synchronous reset, active low
``s_syn_tvalid``     in    1     round valid
``s_syn_tready``     out   1     round accepted when both are high
``s_syn_tdata``      in    144   raw outcomes, bit ``i`` is stabilizer ``i``
``s_syn_tuser``      in    1     this round is the perfect final readout
``s_syn_tlast``      in    1     end of experiment
``m_frame_tvalid``   out   1     frame word valid
``m_frame_tready``   in    1     frame word accepted when both are high
``m_frame_tdata``    out   32    frame delta word or status word
``m_frame_tlast``    out   1     high on the status word
``s_apb_psel``       in    1     APB select
``s_apb_penable``    in    1     APB enable
``s_apb_pwrite``     in    1     APB write
``s_apb_paddr``      in    12    byte address
``s_apb_pwdata``     in    32    write data
``s_apb_pstrb``      in    4     byte strobes
``s_apb_prdata``     out   32    read data
``s_apb_pready``     out   1     always high outside reset
``s_apb_pslverr``    out   1     error response
``irq``              out   1     level interrupt
==================== ===== ===== =============================================

3 Syndrome input
================

Each beat on ``s_syn`` is one round of raw stabilizer outcomes. A beat with
``s_syn_tuser`` or ``s_syn_tlast`` set is the final round of the experiment,
and the next beat is round 0 of a new experiment. A proper final round has
both bits set. A beat with exactly one of them set still ends the
experiment, sets the protocol error, and makes the experiment's last A window
invalid (reason protocol). Rounds may arrive back to back.

Ingest holds up to two rounds ahead of the ring. ``s_syn_tready`` is low
while ``rst_n`` is low, while the enable bit is clear, and while two rounds
wait in that buffer. Rounds wait while the slot of the next segment is not
free, while the round ahead of them is compressed at one defect per cycle,
and for one further cycle when a segment closes.

4 Frame output
==============

Every segment produces exactly ``FRAME_BEATS + 1`` beats (11 at ``D = 17``),
in segment order. Data beat ``b`` carries frame-delta bits ``32b`` to
``32b + 31``, bit ``q`` being data qubit ``q``, with the bits past the last
qubit zero. The status beat follows with ``m_frame_tlast`` high and the
fields below.

===== ================================================================
Bits  Field
===== ================================================================
15:0  segment index within its experiment, from 0
16    logical flip (parity of the frame delta over the observable)
17    valid (no reason bit set)
18    last segment of its experiment
19    committed by a B window (seam)
24:20 invalid reasons: overflow, bank, protocol, internal, neighbour
31:25 zero
===== ================================================================

An invalid segment has an all-zero frame delta and a zero flip. The stream
follows the AXI4-Stream rules: once ``m_frame_tvalid`` is high it stays high
and the word stays stable until accepted. A segment is committed when its
status beat is accepted, and its slot is released only then, so a stalled
output fills the ring and then the ingest buffer. From an empty ring, with
segments of ``D`` rounds, ``RING_SLOTS * D + 2`` rounds (138 in the product
build) are taken before ``s_syn_tready`` falls. Nothing is dropped.

5 Registers
===========

The register map is given in the following table. Reads and writes complete
in one access phase (``pready`` high). An access to an address not in the
table, or a write of a weight outside 1 to 4, answers with ``pslverr`` and
changes nothing. Writes to read-only registers are ignored without error.
``pstrb`` is ignored and every write is a full word.

====== ============= ===== ============ =======================================
Offset Name          Type  Reset        Fields
====== ============= ===== ============ =======================================
0x000  ID            RO    0x43510100   block identifier and version
0x004  PARAMS        RO    build        [7:0] D, [11:8] engines, [15:12] ring
                                        slots, [26:16] defect limit,
                                        [28] check type
0x008  CTRL          RW    0x00000001   [0] enable
0x00C  WEIGHTS       RW    0x00000202   [2:0] Ws, [10:8] Wt, each 1 to 4
0x010  STATUS        RO    0            [0] busy, [7:4] engines busy,
                                        [11:8] ring occupancy, [15:12]
                                        windows waiting
0x014  ERRORS        W1C   0            [0] overflow, [1] bank, [2] protocol,
                                        [3] internal
0x018  IRQ_ENABLE    RW    0            [3:0] one enable per ERRORS bit
0x01C  CNT_CLEAR     WO    0            [0] write 1 to clear every counter
0x020  CNT_SEGMENTS  RO    0            segments committed
0x024  CNT_INVALID   RO    0            invalid segments committed
0x028  CNT_OVERFLOW  RO    0            windows overflowed
0x02C  CNT_STALL     RO    0            cycles with ``s_syn_tvalid`` high and
                                        ``s_syn_tready`` low
0x030  PEAK_WAITING  RO    0            largest windows-waiting count seen
====== ============= ===== ============ =======================================

``irq`` is high while any ERRORS bit is set together with its IRQ_ENABLE
bit. Counters are 32 bits and wrap. An error event in the same cycle as a
write of one to its ERRORS bit leaves the bit set. A write to CNT_CLEAR
clears PEAK_WAITING too, and a counter event in the same cycle as that write
is not counted. A read of CNT_CLEAR returns 0. STATUS shows the busy bits of the first four engines and the ring
occupancy in four bits, and PARAMS reports the ring slot count in four
bits. In a build with 16 slots, PARAMS reads 0 in that field and STATUS
reads 0 when the ring is full.

An experiment is decoded with the value of WEIGHTS in the cycle in which its
round 0 is taken, so a write in that cycle or later applies from the next
experiment. Clearing the enable bit holds ``s_syn_tready`` low from the next
beat on. Windows whose rounds have all arrived are still decoded and
committed, and up to three segments stay pending until the bit is set again,
after which the stream resumes with no loss.

6 Reset
=======

The block has one clock domain and one reset. While ``rst_n`` is low,
``s_syn_tready``, ``m_frame_tvalid`` and ``s_apb_pready`` are low, and no
transfer is accepted on any port. A beat presented while ``rst_n`` is low is
not taken. Reset abandons the experiment in progress and every window in
flight, and returns the registers to their reset values. In the first cycle
after ``rst_n`` rises, ``s_syn_tready`` is high and an APB access completes,
and the beat taken is round 0 of a new experiment with sequence number 0.
The engines spend about ``3D * (D*D-1)/2`` cycles after reset writing their
tags, which delays only the first windows. During that pass STATUS shows
the block and every engine busy.
