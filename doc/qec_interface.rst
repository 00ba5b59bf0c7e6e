Jewelry-QEC interface
=====================

``jrb_qec`` has one clock, one synchronous active-low reset, an AXI4-Lite slave
for registers, three AXI4-Stream inputs (syndrome rounds, physical ops, raw
outcomes), two AXI4-Stream outputs (ops, corrected outcomes) and a level
interrupt. Its one parameter is the code distance ``D`` (3, 5 or 7, shipped 5),
with S = (D*D - 1)/2. The behavior behind the ports is in the Jewelry-QEC
specification. Register offsets and fields are also in ``sw/jrb_qec_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 333.33 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_awaddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - read data, OKAY or SLVERR
   * - ``s_axis_syn_tvalid``, ``s_axis_syn_tready``
     - in, out
     - 1
     - syndrome round handshake
   * - ``s_axis_syn_tdata``
     - in
     - 2S
     - outcomes: X-type stabilizer s at bit s, Z-type at bit S+s
   * - ``s_axis_syn_tuser``
     - in
     - 5
     - FIRST (0), FINAL (1), PERFECT (2), X valid (3), Z valid (4)
   * - ``s_axis_op_tvalid``, ``s_axis_op_tready``
     - in, out
     - 1
     - op input handshake
   * - ``s_axis_op_tdata``
     - in
     - 64
     - op, see Op format
   * - ``m_axis_op_tvalid``, ``m_axis_op_tready``
     - out, in
     - 1
     - op output handshake
   * - ``m_axis_op_tdata``
     - out
     - 64
     - op, see Op format
   * - ``m_axis_op_tuser``
     - out
     - 2
     - inserted X ahead of a Z rotation (0), late op (1)
   * - ``s_axis_meas_tvalid``, ``s_axis_meas_tready``
     - in, out
     - 1
     - raw outcome handshake
   * - ``s_axis_meas_tdata``
     - in
     - 8
     - raw outcome in bit 0, bits 7:1 ignored
   * - ``m_axis_meas_tvalid``, ``m_axis_meas_tready``
     - out, in
     - 1
     - corrected outcome handshake
   * - ``m_axis_meas_tdata``
     - out
     - 32
     - corrected outcome, see Outcome format
   * - ``irq``
     - out
     - 1
     - level interrupt, registered

The streams have no TLAST, TKEEP or TID. A stream master keeps TVALID and TDATA
steady until the handshake, and so does the block on its outputs.

Op format
---------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:0
     - stamp
     - round before which the op sits
   * - 39:32
     - opcode
     - see below
   * - 45:40
     - qubit a
     - the qubit, or the control of CNOT
   * - 47:46
     - reserved
     - passed through
   * - 53:48
     - qubit b
     - second qubit of a two-qubit op, passed through otherwise
   * - 55:54
     - reserved
     - passed through
   * - 63:56
     - param
     - angle of PHASE in units of 2 pi / 256, passed through

.. list-table::
   :header-rows: 1

   * - opcode
     - op
   * - 0x01, 0x02, 0x03
     - X, Y, Z
   * - 0x04
     - H
   * - 0x05, 0x06
     - S, S dagger
   * - 0x07, 0x08
     - SX (square root of X), SX dagger
   * - 0x09
     - CNOT, a control and b target
   * - 0x0A
     - CZ
   * - 0x0B
     - SWAP
   * - 0x0C, 0x0D
     - T, T dagger
   * - 0x0E
     - PHASE
   * - 0x0F, 0x10
     - MZ, MX (measure in the Z or X basis)
   * - 0x11
     - RESET
   * - any other
     - unknown, dropped with ERR_BAD_OP

A forwarded op is the received op with the effective stamp in bits 31:0. The X
op inserted ahead of a Z rotation is opcode 0x01, the rotation's effective
stamp and qubit a, and zero in every other field.

Outcome format
--------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - corrected outcome, raw XOR flip
   * - 1
     - raw outcome
   * - 2
     - basis, 0 for MZ and 1 for MX
   * - 3
     - flip, the frame bit of the measure
   * - 7:4
     - zero
   * - 13:8
     - qubit
   * - 15:14
     - zero
   * - 31:16
     - sequence number, slots reserved since reset or clear before this one,
       modulo 65,536

Registers
---------

Every register is 32 bits wide. A write must have all four strobes set. A write
with fewer strobes, to a read-only register or to an unmapped address gets
SLVERR and has no effect, and a read of an unmapped address gets SLVERR and
zero data.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ID
     - RO
     - 0x5143_01xx
     - bits 31:16 0x5143, bits 15:8 version 1, bits 7:0 D
   * - 0x004
     - CTRL
     - WO
     - 0
     - bit 0 CLEAR, bit 1 COUNTERS. Writing 1 starts the action and the
       register reads 0.
   * - 0x008
     - CONFIG
     - RW
     - 0x1
     - bit 0 RANDOM_X, bit 1 RANDOM_Z: the first round of the type in a
       stream is random. Sampled when a FIRST beat is accepted.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 stream open, bit 1 X decoder busy, bit 2 Z decoder busy
   * - 0x010
     - ERR
     - RW1C
     - 0
     - sticky error bits, in the order of ERR_COUNT
   * - 0x014
     - EVENT
     - RW1C
     - 0
     - bit 0 STREAM_DONE, set when both frontiers have passed the closing round
       of a stream. Up to four closed streams are tracked. When more wait, or
       one beat closes two streams (FIRST and FINAL inside an open stream),
       the bit may be set only when the later ones are done too, never early.
   * - 0x018
     - IRQ_MASK
     - RW
     - 0
     - bits 6:0 enable the ERR bits, bit 16 enables STREAM_DONE
   * - 0x01C
     - ROUND
     - RO
     - 0
     - round number of the next syndrome beat
   * - 0x020
     - OPQ_LEVEL
     - RO
     - 0
     - ops in the op queue, 0 to 64
   * - 0x024
     - FLIPQ_LEVEL
     - RO
     - 0
     - slots in the flip queue, 0 to 64
   * - 0x028
     - OUTQ_LEVEL
     - RO
     - 0
     - outcomes in the outcome queue, 0 to 64
   * - 0x040 + 4i
     - ERR_COUNT[i]
     - RO
     - 0
     - saturating count of error i: 0 NO_STREAM, 1 PERFECT, 2 FIRST,
       3 BAD_OP, 4 LATE, 5 STAMP, 6 UNPAIRED
   * - 0x060
     - DISCARDS
     - RO
     - 0
     - outcomes dropped by the discard counter after a clear, saturating
   * - 0x064
     - ROUNDS
     - RO
     - 0
     - syndrome beats accepted, saturating
   * - 0x080, 0x0A0
     - FRONTIER_X, FRONTIER_Z
     - RO
     - 0
     - frontier of the type
   * - 0x084, 0x0A4
     - WINDOWS_X, WINDOWS_Z
     - RO
     - 0
     - windows committed, saturating
   * - 0x088, 0x0A8
     - DEFECTS_X, DEFECTS_Z
     - RO
     - 0
     - detection events in the layers computed from accepted beats, before
       carried flips, counted in the cycle after the beat's handshake (a layer
       that a clear in that cycle drops is still counted), saturating
   * - 0x08C, 0x0AC
     - WEIGHT_X, WEIGHT_Z
     - RO
     - 0
     - set bits of the correction rows pushed, saturating
   * - 0x090, 0x0B0
     - STALLS_X, STALLS_Z
     - RO
     - 0
     - cycles with a syndrome beat waiting while the type's ring is full,
       saturating
   * - 0x094, 0x0B4
     - WINDOW_MAX_X, WINDOW_MAX_Z
     - RO
     - 0
     - largest window time in cycles, from the window's choice to the push of
       its last row, saturating at 65,535
   * - 0x100, 0x104
     - FRAME_X_LO, FRAME_X_HI
     - RO
     - 0
     - X bits of qubits 31:0 and 63:32
   * - 0x108, 0x10C
     - FRAME_Z_LO, FRAME_Z_HI
     - RO
     - 0
     - Z bits of qubits 31:0 and 63:32

The interrupt is ``irq = |(ERR & IRQ_MASK[6:0]) | (EVENT[0] & IRQ_MASK[16])``,
registered, so it follows a change of those registers by one cycle. Like every
ready and valid output it is also gated low by ``rst_n``, which is the only
path from an input port to an output port.

CTRL.COUNTERS zeroes ERR_COUNT, DISCARDS, ROUNDS, WINDOWS, DEFECTS, WEIGHT,
STALLS and WINDOW_MAX in the cycle after the write's last handshake.

Register access timing
----------------------

AWREADY is high while no write response is waiting and no write address is
held without its data, and WREADY is high while no write response is waiting
and no write data is held without its address. The two may come in either
order or together. A write takes effect at the end of the cycle
in which the later of its two handshakes happens, and BVALID rises in the next
cycle. ARREADY is high while no read response is waiting. A read returns the
registers as they stand at the start of the cycle of its AR handshake, and
RVALID rises in the next cycle. One write and one read may be outstanding at
once.

A read of FRAME_X_LO captures all 128 frame bits as they stand at the start of
its AR cycle. FRAME_X_HI, FRAME_Z_LO and FRAME_Z_HI return that capture, so
that a read of the four words in order gives one frame. The capture is zero
after reset.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - an op and the syndrome beat of its own round (stamp equal to ROUND)
     - the op is on time, because the round counter is sampled at the start of
       the cycle
   * - a register read of the frame and an op or correction that changes it
     - the read shows the frame before the change
   * - a register read of a counter or level and the event that changes it
     - the read shows the value before the event. An error's event is the
       cycle in which the specification's Errors section counts it.
   * - a CLEAR and a transfer on any stream input
     - no stream input is ready in the clear cycle, so no transfer happens
   * - a CLEAR and a handshake on ``m_axis_op`` or ``m_axis_meas``
     - the beat is delivered. A beat presented before the clear stays presented
       until taken.
   * - a raw outcome and the first cycle a measure is presented on
       ``m_axis_op``
     - the outcome pairs with that measure's flip slot
   * - an ERR or EVENT write of 1 and a new case of the same bit (for
       STREAM_DONE, a stream completing)
     - the bit stays set, and for an ERR bit the counter counts the case
   * - COUNTERS and an event that increments a counter
     - the counter reads 0 afterwards
   * - CLEAR and COUNTERS in one write
     - both act in the same cycle
   * - a write of CONFIG and an accepted FIRST beat
     - the FIRST beat samples the old value

Reset and the first cycle after it
----------------------------------

.. list-table::
   :header-rows: 1

   * - port
     - while ``rst_n`` is low
     - first cycle after
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
     - low
     - high
   * - ``s_axil_bvalid``, ``s_axil_rvalid``
     - low
     - low
   * - ``s_axis_syn_tready``, ``s_axis_op_tready``, ``s_axis_meas_tready``
     - low
     - high
   * - ``m_axis_op_tvalid``, ``m_axis_meas_tvalid``
     - low
     - low
   * - ``irq``
     - low
     - low

A transfer offered in the first cycle after reset is accepted. The readout
source must be reset with the block.
