================================================
Cunningham-QEC BP+OSD Interface Specification
================================================

1 Overview
==========

``cq_bposd`` takes one syndrome round per beat on ``s_syn`` and sends one
segment of beats per decoded window on ``m_frame``, in the formats of
``cq_decoder`` sized for its code. It is configured and observed over an
APB4 slave. All ports are sampled on the rising edge of ``clk``. The
decoding rules are in the Cunningham-QEC BP+OSD Decoder Specification,
whose section 2.1 gives the sizes ``M`` (checks per round), ``N`` (data
qubits) and ``F`` (frame words) of each build. Widths below are for
``CODE = 0`` (``M = 72``, ``N = 144``, ``F = 5``).

The top parameters are given in the following table.

================ ========= =====================================================
Parameter        Default   Meaning
================ ========= =====================================================
``CODE``         0         0 for [[144,12,12]], 1 for [[72,12,6]]
``CHECK_TYPE``   0         0 for Z checks, 1 for X checks
``W``            by code   window rounds (12 or 6)
``C``            by code   committed rounds (6 or 3), ``W = 2C``
``K_MAX``        by code   OSD candidates (128 or 64)
``R_MAX``        by code   OSD array rows (256 or 128)
``E_MAX``        by code   OSD examined variables, ``2 * K_MAX``
================ ========= =====================================================

2 Ports
=======

The ports of ``cq_bposd`` are listed in the following table.

==================== ===== ===== =============================================
Port                 Dir   Width Description
==================== ===== ===== =============================================
``clk``              in    1     clock, 400 MHz in the product
``rst_n``            in    1     synchronous reset, active low
``s_syn_tvalid``     in    1     round valid
``s_syn_tready``     out   1     round accepted when both are high
``s_syn_tdata``      in    72    raw outcomes, bit ``c`` is check ``c``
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

Each beat on ``s_syn`` is one round of raw check outcomes. A beat with
``s_syn_tuser`` or ``s_syn_tlast`` set is the final round of the experiment,
and the next beat is round 0 of a new experiment. A proper final round has
both bits set. A beat with exactly one of them set still ends the experiment,
sets the protocol error, and makes the experiment's last segment invalid with
the protocol reason. ``s_syn_tready`` is low while ``rst_n`` is low, while
the enable bit is clear, and while the syndrome ring is full. Rounds may
arrive back to back.

4 Frame output
==============

Every window produces exactly ``F + 1`` beats (6 at ``CODE = 0``, 4 at
``CODE = 1``), in window order. Data beat ``b`` carries frame-delta bits
``32b`` to ``32b + 31``, bit ``q`` being data qubit ``q``, with the bits past
the last qubit zero. The status beat follows with ``m_frame_tlast`` high and
the fields below.

===== ================================================================
Bits  Field
===== ================================================================
11:0  logical flips, bit ``i`` the parity of the frame delta over
      logical operator ``i``
12    valid (no reason bit set)
13    last segment of its experiment
14    BP converged
15    OSD ran
16    reason: BP unconverged with OSD disabled
17    reason: OSD inconsistent
18    reason: OSD K limit (defect uncovered when ``K_MAX`` was reached)
19    reason: OSD row limit (defect uncovered otherwise)
20    reason: protocol
26:21 BP iterations run, 1 to 63
31:27 segment index within its experiment, modulo 32
===== ================================================================

The stream follows the AXI4-Stream rules: once ``m_frame_tvalid`` is high it
stays high and the word stays stable until accepted. A held ``m_frame``
finally holds ``s_syn_tready`` low. Nothing is dropped.

5 Registers
===========

The register map is given in the following table. Reads and writes complete
in one access phase (``pready`` high). An access to an address not in the
table, or a write of a value that the table marks as refused, answers with
``pslverr`` and changes nothing. An address whose two low bits are not zero
is not in the table. Writes to read-only registers are ignored without
error. ``pstrb`` is ignored and every write is a full word. Bits not listed
are ignored on writes and read as zero, so the refusal tests of LLR and
SCALE look only at their own fields.

====== ================= ===== ============ =======================================
Offset Name              Type  Reset        Fields
====== ================= ===== ============ =======================================
0x000  ID                RO    0x43510300   block identifier and version
0x004  PARAMS            RO    build        [7:0] ``M``, [15:8] ``W``, [23:16]
                                            ``C``, [24] check type, [25] code
0x008  LIMITS            RO    build        [9:0] ``K_MAX``, [19:10] ``R_MAX``,
                                            [29:20] ``E_MAX``
0x00C  CTRL              RW    0x00000003   [0] enable, [1] OSD enable
0x010  LLR               RW    0x00001212   [7:0] data LLR, [15:8] measurement
                                            LLR, each 1 to 127, a write with
                                            either outside is refused
0x014  ITER_LIMIT        RW    ``I_MAX``    [5:0] iteration limit, 1 to
                                            ``I_MAX``, written through [7:0]
                                            as given below
0x018  SCALE             RW    0x00000002   [2:0] 0 to 4 for 1, 7/8, 3/4, 5/8,
                                            1/2, a write with [2:0] above 4
                                            is refused
0x01C  STATUS            RO    0            [0] busy, [1] OSD running,
                                            [12:8] ring occupancy in rounds
0x020  ERRORS            W1C   0            [0] protocol, [1] decode (a
                                            segment invalid for a decode reason)
0x024  IRQ_ENABLE        RW    0            [1:0] one enable per ERRORS bit
0x028  CNT_CLEAR         WO    0            [0] write 1 to clear every counter
0x02C  CNT_WINDOWS       RO    0            segments committed
0x030  CNT_CONVERGED     RO    0            segments whose BP converged
0x034  CNT_OSD_RUNS      RO    0            segments that ran OSD
0x038  CNT_OSD_INCONSIST RO    0            OSD failures, inconsistent
0x03C  CNT_OSD_K_LIMIT   RO    0            OSD failures, K limit
0x040  CNT_OSD_ROW_LIMIT RO    0            OSD failures, row limit
0x044  CNT_INVALID       RO    0            invalid segments committed
0x048  CNT_ITERATIONS    RO    0            BP iterations, summed over segments
0x04C  CNT_ROUNDS        RO    0            rounds accepted on ``s_syn``
====== ================= ===== ============ =======================================

``I_MAX`` is 34 at ``CODE = 0`` and 63 at ``CODE = 1``. A write to ITER_LIMIT
takes the value ``v`` of bits 7:0 and ignores bits 31:8. It stores 1 for
``v = 0``, ``I_MAX`` for ``v`` from ``I_MAX + 1`` to 255, and ``v``
otherwise, and it is never refused. A read returns the stored limit in bits
5:0 with bits 31:6 zero.

``irq`` is high while any ERRORS bit is set together with its IRQ_ENABLE bit.
Segment counters and the decode error bit count a segment when its status
beat is accepted, and the protocol bit is set when the closing beat is
accepted. The decode bit is set by a segment with any of reason bits 16 to
19, and CNT_INVALID counts every segment whose valid bit is clear, protocol
reason included. The register block registers each event before it counts
it, so a counter or error bit reads its new value from the second cycle
after its event. Counters are 32 bits and wrap. An error event in the cycle
before a write of one to its ERRORS bit leaves the bit set. A counter event
in the cycle before a write to CNT_CLEAR is not counted, and one in the cycle
of the write is counted after the clear. A read of CNT_CLEAR returns 0.

The LLRs, iteration limit, scale and OSD enable are sampled when a window
starts, so a write takes effect at the next window. Clearing the enable bit
holds ``s_syn_tready`` low from the next cycle on. Windows whose rounds have
all arrived are still decoded and committed, and the stream resumes with no
loss when the bit is set again.

6 Reset
=======

The block has one clock domain and one reset. While ``rst_n`` is low,
``s_syn_tready``, ``m_frame_tvalid`` and ``s_apb_pready`` are low, and no
transfer is accepted on any port. A beat presented while ``rst_n`` is low is
not taken. Reset abandons the experiment in progress and the window in
flight, drops any segment not yet fully sent, and returns the registers to
their reset values. In the first cycle after ``rst_n`` rises,
``s_syn_tready`` is high and an APB access completes, and the beat taken is
round 0 of a new experiment.
