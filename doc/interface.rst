Jewelry-RB interface
====================

The block has one clock, one synchronous active-low reset, an AXI4-Lite slave
for registers, job staging and the weight memories, two AXI4-Stream masters
(results and AWG commands), the ADC input and a level interrupt. The behavior
behind these ports is in the Jewelry-RB specification.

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
     - 16
     - byte address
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
     - 16
     - byte address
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
     - read data and response
   * - ``m_axis_res_tvalid``, ``m_axis_res_tready``
     - out, in
     - 1
     - result stream handshake
   * - ``m_axis_res_tdata``
     - out
     - 64
     - record beat
   * - ``m_axis_res_tlast``
     - out
     - 1
     - last beat of a record
   * - ``m_axis_awg_tvalid``, ``m_axis_awg_tready``
     - out, in
     - 1
     - AWG stream handshake
   * - ``m_axis_awg_tdata``
     - out
     - 64
     - eight 8-bit slots, slot ``q`` in bits ``8q+7:8q`` for physical qubit ``q``
   * - ``m_axis_awg_tuser``
     - out
     - 1
     - first beat of a shot, the AWG clears its frames
   * - ``m_axis_awg_tlast``
     - out
     - 1
     - last beat of a shot (MEAS) or the reset beat
   * - ``adc_valid``
     - in
     - 1
     - a beat of six samples is present
   * - ``adc_data``
     - in
     - 72
     - sample ``k`` (12-bit two's complement) in bits ``12k+11:12k``, lane 0 earliest
   * - ``irq``
     - out
     - 1
     - level interrupt

Handshakes
----------

Every handshake is standard AXI: a transfer happens in the cycle where VALID
and READY are both high, a master keeps VALID and its payload stable until the
transfer, and READY may depend on VALID.

AXI4-Lite
    The slave takes one write and one read at a time. It accepts AW and W in
    either order or together. B is presented 3 cycles after the later of the
    two handshakes, and the write takes effect in that cycle. RVALID comes 3
    cycles after the AR handshake with the register value of the cycle after
    it. A weight read takes about 8 cycles and a weight write about 9. A new
    AW, W or AR is accepted from the cycle after the B or R handshake. A read
    and a write in the same cycle are both served, and the order between them
    is free. Writes honor WSTRB byte lanes, and a pulse bit acts when its byte
    lane is strobed.

Status timing
    STATUS.BUSY follows the engine one cycle late, and the sequencer sees a
    pushed job one cycle after B. The counters are read through an input
    register, and ERR.LATE, MISSED and ADC are set two cycles after their
    counter changes. IRQ_STATUS.error is set by every event that sets an ERR
    bit, even if the bit was already set; a set and a W1C clear of one bit in
    the same cycle leave it set. ``irq`` follows IRQ_STATUS and IRQ_MASK one
    cycle later. A PUSH waits for a weight read in flight, and a weight access
    that meets a PUSH in the same cycle is ordered after it and refused with
    BUSY.

Result stream
    A record is presented only once all of its beats are in the FIFO, and
    TVALID stays high through the record. TLAST marks the last beat of each
    record. The 64-beat capacity includes the output register.

AWG stream
    Inside a shot TVALID is high in every cycle from the TUSER beat to the
    TLAST beat, and TREADY low pauses the timeline. Between shots and around
    the reset beat TVALID is low.

ADC
    There is no backpressure. ``adc_valid`` low inside a readout window is a
    missing beat; outside a window the input is ignored.

AWG beat
--------

Each slot is ``{partner[2:0], vz[1:0], op[2:0]}`` (bits 7:5, 4:3, 2:0).

.. list-table::
   :header-rows: 1

   * - op
     - code
     - meaning
   * - NOP
     - 0
     - nothing starts in this beat
   * - X90
     - 1
     - Rx(pi/2)
   * - Y90
     - 2
     - Ry(pi/2)
   * - X180
     - 3
     - Rx(pi), active reset and assignment preparation
   * - CZ
     - 4
     - controlled Z with the qubit named in ``partner``
   * - MEAS
     - 5
     - readout pulse

``vz`` is a virtual Z of ``vz`` quarter turns (``Rz(vz pi/2)``) applied
before the op. Codes 6 and 7 are never sent.

Result records
--------------

Records are fixed-length sequences of 64-bit beats. Fields not listed are 0.

.. list-table:: Block record (2 beats)
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 63:60
     - type, 1
   * - 0
     - 59:52
     - job id
   * - 0
     - 51:49
     - group
   * - 0
     - 48
     - aborted
   * - 0
     - 47:40
     - sequence index
   * - 0
     - 39:36
     - length index
   * - 0
     - 28:16
     - length
   * - 0
     - 15:0
     - shots (valid readouts)
   * - 1
     - 63:48
     - survived
   * - 1
     - 47:32
     - failed
   * - 1
     - 31:16
     - missed readouts

.. list-table:: Assignment record (3 beats single-qubit, 7 beats pair)
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 63:60
     - type, 2
   * - 0
     - 59:52
     - job id
   * - 0
     - 51:49
     - group
   * - 0
     - 48
     - aborted
   * - 0
     - 47:40
     - missed readouts of the job, saturating at 255 in the record
   * - 1 ..
     - all
     - counts: the concatenation ``{count[K-1], ..., count[0]}`` of 24-bit
       counts, ``count[2j + read]`` (single qubit, K = 4) or
       ``count[4j + read]`` (pair, K = 16), beat 1 holding bits 63:0

.. list-table:: Job-end record (1 beat)
   :header-rows: 1

   * - bits
     - field
   * - 63:60
     - type, 3
   * - 59:52
     - job id
   * - 51:48
     - status: 0 done, 1 aborted
   * - 31:0
     - shots started

Registers
---------

Addresses are byte offsets. Access: RO read only (writes ignored, OKAY), RW,
W1C (write 1 to clear), WP (write 1 to pulse, reads 0). Staging registers can
be written at any time; PUSH copies them into the job queue. Calibration
registers (C) can be read at any time and written only while the engine is
idle (STATUS.BUSY low); a write while busy gets SLVERR and has no effect.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4A524231
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - major 31:16, minor 15:0
   * - 0x008
     - CTRL
     - WP
     - 0
     - 0 PUSH, 1 ABORT
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 0 BUSY (a job queued or running, or an abort unwinding), 3:1 queued
       jobs (0 to 4), 4 ABORTING
   * - 0x010
     - ERR
     - W1C
     - 0
     - sticky: 0 DESC, 1 OVERFLOW, 2 BUSY, 3 RANGE, 4 ADDR, 5 LATE, 6 MISSED,
       7 SATURATE, 8 ADC
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - 0 job done, 1 job aborted, 2 error (set when any ERR bit is set)
   * - 0x018
     - IRQ_MASK
     - RW
     - 0
     - enables for IRQ_STATUS; ``irq`` is the OR of enabled status bits
   * - 0x020
     - JOB_MODE
     - RW
     - 0
     - 1:0 mode (0 RB1, 1 RB2, 2 ASSIGN1, 3 ASSIGN2), 2 interleave enable,
       3 active reset enable, 15:8 job id, 23:16 group mask
   * - 0x024
     - JOB_ILV
     - RW
     - 0
     - 13:0 interleaved Clifford index
   * - 0x028
     - JOB_QMAP
     - RW
     - 0xFAC688
     - 23:0 qubit map, entry ``g`` in bits ``3g+2:3g`` (reset: entry g = g)
   * - 0x02C
     - JOB_NLEN
     - RW
     - 0
     - 4:0 number of lengths
   * - 0x030
     - JOB_NSEQ
     - RW
     - 0
     - 8:0 sequence count (rounds in assignment jobs)
   * - 0x034
     - JOB_SHOTS
     - RW
     - 0
     - 15:0 shots per block
   * - 0x038, 0x03C
     - JOB_SEED_LO, JOB_SEED_HI
     - RW
     - 0
     - seed bits 31:0 and 63:32
   * - 0x040 + 4i
     - JOB_LEN[i], i = 0..15
     - RW
     - 0
     - 12:0 length
   * - 0x100
     - DUR_X90
     - C
     - 8
     - 7:0 X90 and Y90 duration, cycles
   * - 0x104
     - DUR_X180
     - C
     - 8
     - 7:0 X180 duration
   * - 0x108
     - DUR_CZ
     - C
     - 16
     - 7:0 CZ duration
   * - 0x10C
     - RO_DELAY
     - C
     - 64
     - 15:0 cycles from the MEAS handshake to window beat 0 (0 allowed)
   * - 0x110
     - RO_BEATS
     - C
     - 600
     - 10:0 window length in beats, 1 to 1,024
   * - 0x114
     - REP_DELAY
     - C
     - 166667
     - 31:0 passive reset delay, cycles
   * - 0x118
     - SETTLE
     - C
     - 100
     - 15:0 settle time after a reset X180, cycles
   * - 0x120 + 4q
     - NCO_FTW[q]
     - C
     - 0
     - frequency tuning word of tone q
   * - 0x140 + 4q
     - NCO_PHASE[q]
     - C
     - 0
     - phase offset of tone q
   * - 0x160 + 4q
     - DISC_COEF[q]
     - C
     - 0
     - 15:0 cI, 31:16 cQ
   * - 0x180 + 4q
     - DISC_THRESH[q]
     - C
     - 0
     - threshold, two's complement
   * - 0x200
     - LATE_OPS
     - RO
     - 0
     - late ops since reset
   * - 0x204
     - AWG_STALLS
     - RO
     - 0
     - cycles with an AWG beat presented and TREADY low
   * - 0x208
     - ADC_MISSING
     - RO
     - 0
     - missing ADC beats inside windows
   * - 0x20C
     - MISSED_READOUTS
     - RO
     - 0
     - readouts marked invalid
   * - 0x280 + 16q
     - RO_I_LO[q], RO_I_HI[q]
     - RO
     - 0
     - last readout I of tone q, bits 31:0 and 39:32 sign-extended (+0, +4)
   * - 0x288 + 16q
     - RO_Q_LO[q], RO_Q_HI[q]
     - RO
     - 0
     - last readout Q of tone q (+8, +12)
   * - 0x8000 + 0x1000 q + 4n
     - WEIGHT[q][n], n = 0..1023
     - C
     - undefined
     - 15:0 wi, 31:16 wq of entry n of tone q (memory row n/4, bits
       32(n mod 4) + 31 : 32(n mod 4))

Counters are 32 bits and wrap. Any other address is unmapped.

Refusals
--------

Every refused access answers SLVERR, has no other effect, and sets the ERR
bit named.

.. list-table::
   :header-rows: 1

   * - access
     - ERR bit
   * - read or write of an unmapped address
     - ADDR
   * - PUSH while four jobs are queued
     - OVERFLOW
   * - PUSH of a bad descriptor (below)
     - DESC
   * - write of a calibration register or access (read or write) of the
       weight window while busy
     - BUSY
   * - write of DUR_X90, DUR_X180 or DUR_CZ outside 4 to 255, or of RO_BEATS
       outside 1 to 1,024 (while idle)
     - RANGE

A descriptor is bad when: the mode is RB2 (two-qubit RB is not available in
this release); the group mask is 0; in a pair mode a mask bit above 3 is
set; the number of lengths is 0 or above 16 (RB modes); a used length is 0
or above 4,096 (RB modes); the sequence count is 0 or above 256; the shot
count is 0; interleaving is on with an index of 24 or more (RB1) or of
11,520 or more (RB2); two enabled groups use the same physical qubit, or the
two qubits of an enabled pair are the same.

The checks are made in the order ADDR, BUSY, RANGE, then the PUSH checks; a
PUSH that is both over the limit and bad sets OVERFLOW and DESC together. The
range check applies to the whole 32-bit word after the strobed bytes are
merged. A CTRL write that holds both PUSH and ABORT does the abort first, then
the push; if the push is refused, the abort is not done either.

Reserved bits read 0 and ignore writes. Address bits 1:0 are ignored.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - PUSH while the queue holds four jobs (dropped jobs waiting for their
       job-end record included)
     - SLVERR, OVERFLOW, nothing queued
   * - calibration or weight access while busy
     - SLVERR, BUSY, no effect
   * - staging write while a job runs
     - accepted; the queued and running jobs keep the values they were
       pushed with
   * - ABORT while idle
     - OKAY; the holdoff restarts, nothing else
   * - ABORT during gates of a shot
     - the shot finishes, later shots are flushed, records as the
       specification's Abort section
   * - ABORT during the readout delay or the reset beat wait
     - the shot finishes normally
   * - ABORT while a window is open
     - the window closes at once, the readout is invalid and counted as
       missed
   * - ABORT while an abort unwinds
     - OKAY, no further effect
   * - ABORT and PUSH in one CTRL write
     - abort first, then the push is taken as a new job
   * - any access in the first cycle after reset
     - served normally with reset values; a PUSH then starts its first shot
       after a full REP_DELAY
   * - reset during a record on the result stream
     - the record is cut, TVALID is low during and after reset until a new
       record is ready
   * - read and write in the same cycle
     - both served, order free
   * - a readout window whose first beat comes within 16 cycles after the B
       response of a write to NCO_FTW, NCO_PHASE, RO_BEATS or the weight
       window, after reset, or within 13 cycles after an abort that closed a
       window
     - integrated as zero, marked invalid and counted as missed (the
       demodulator refills its combined weights then)
