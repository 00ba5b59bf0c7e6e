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
    it. A weight read that is served presents RVALID 8 cycles after its AR
    handshake, and a weight write that is served presents B 9 cycles after
    the later of its two handshakes, when neither waits for another weight
    access or a PUSH (see Meeting requests). A new AW and W are accepted from
    the cycle after the B handshake, and a new AR from the cycle after the R
    handshake. Writes honor WSTRB byte lanes, and a pulse bit acts when its
    byte lane is strobed.

Status timing
    STATUS.BUSY is set in the B cycle of an accepted PUSH, because a queued
    job counts as busy. Otherwise it follows the engine one cycle late. The
    sequencer sees a pushed job one cycle after B. The counters are read through an input
    register, and ERR.LATE, MISSED and ADC are set two cycles after their
    counter changes. IRQ_STATUS.error is set by every event that sets an ERR
    bit, even if the bit was already set. A job's IRQ_STATUS bit is set when
    the job retires, in the cycle after its job-end record is written into
    the result FIFO, so it reads set from the second cycle after that write
    and can come before the record is presented. ``irq`` follows IRQ_STATUS
    and IRQ_MASK one cycle later.

Result stream
    A record is presented only once all of its beats are in the FIFO, and
    TVALID stays high through the record. TLAST marks the last beat of each
    record. The FIFO capacity given in the Jewelry-RB specification
    (Results) includes the output register.

AWG stream
    Inside a shot TVALID is high in every cycle from the TUSER beat to the
    TLAST beat, and TREADY low pauses the timeline. Between shots and around
    the reset beat TVALID is low.

ADC
    There is no backpressure. Readout windows and missing beats are defined
    in the Jewelry-RB specification, Timeline.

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
before the op. Codes 6 and 7 are never sent. A CZ is always sent in the slots
of both of its qubits in the same beat, each naming the other as partner,
with ``vz`` 0. Every other slot has partner 0.

Result records
--------------

Records are fixed-length sequences of 64-bit beats. Fields not listed are 0.
The group field is the qubit's group (0 to 7) in single-qubit jobs and the
pair (0 to 3) in two-qubit jobs, where a shot survives when both qubits of
the pair read 0.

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
be written at any time, and PUSH copies them into the job queue. Calibration
registers (C) can be read at any time and written only while the engine is
idle (STATUS.BUSY low), as given under Refusals.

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
     - 0 BUSY (a job queued or running, or an abort unwinding), 3:1 jobs
       in the queue (0 to 4, the running job and dropped jobs waiting for
       their job-end record included), 4 ABORTING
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
     - 0 job done, 1 job aborted (a job-end record with status aborted,
       dropped jobs included), 2 error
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
     - last readout I of tone q, bits 31:0 and 39:32 sign-extended (+0, +4).
       The words are read live, so the LO and HI words belong to one readout
       only when no readout completes between the two reads (for example
       with the engine idle).
   * - 0x288 + 16q
     - RO_Q_LO[q], RO_Q_HI[q]
     - RO
     - 0
     - last readout Q of tone q (+8, +12), read live as RO_I
   * - 0x8000 + 0x1000 q + 4n
     - WEIGHT[q][n], n = 0..1023
     - C
     - undefined
     - 15:0 wi, 31:16 wq of entry n of tone q

Counters are 32 bits and wrap. Any other address is unmapped.

Refusals
--------

Every refused access answers SLVERR, has no other effect, and sets the ERR
bit named. It answers 3 cycles after its handshake (for a write, the later of
AW and W), as a register access does, unless it first waits for a weight
access or a PUSH in flight. A refused read returns RDATA 0. The ERR bit and
IRQ_STATUS.error are set in the cycle the response is first presented.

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

A descriptor is bad when any of these holds:

- the group mask is 0, or a mask bit above 3 is set in RB2 or ASSIGN2
- in RB1 and RB2, the number of lengths is 0 or above 16, or a used length
  is 0 or above 4,096
- the sequence count is 0 or above 256, or the shot count is 0
- interleaving is on with an index of 24 or more in RB1, or of 11,520 or
  more in RB2
- two enabled groups use the same physical qubit, or the two qubits of an
  enabled pair are the same

The checks are made in the order ADDR, BUSY, RANGE, then the PUSH checks. A
PUSH that is both over the limit and bad sets OVERFLOW and DESC together. The
range check applies to the whole 32-bit word after the strobed bytes are
merged.

Reserved bits read 0 and ignore writes. Address bits 1:0 are ignored.

Meeting requests
----------------

An abort takes effect in the cycle the B response of its CTRL write is
presented. The phases of a shot are those of the Jewelry-RB specification,
Timeline.

.. list-table:: Host requests
   :header-rows: 1

   * - case
     - outcome
   * - PUSH while the queue holds four jobs (the running job and dropped jobs
       waiting for their job-end record included)
     - SLVERR, OVERFLOW, nothing queued. A job retired in the cycle the PUSH
       executes does not make room for it.
   * - PUSH in the first cycle after reset
     - The staging registers hold their reset values, which are a bad
       descriptor (group mask 0), so SLVERR, DESC, nothing queued.
   * - any other access in the first cycle after reset
     - served normally with the reset values. The engine is idle, so
       calibration and weight accesses are accepted.
   * - calibration write, or weight read or write, while busy
     - SLVERR, BUSY, no effect. Calibration reads are served.
   * - calibration write or weight access whose execution meets the cycle in
       which the engine turns busy or idle
     - order free: served if the engine is idle when the access executes,
       refused with BUSY otherwise
   * - PUSH while a weight read is in flight
     - the PUSH waits until the read has returned its word
   * - PUSH and a weight read executing in the same cycle
     - the PUSH goes first. If it is accepted, the read is refused with BUSY,
       and otherwise it is served.
   * - weight read whose AR handshake comes in or after the cycle of a PUSH's
       last handshake, before the PUSH's B
     - the read waits for the PUSH, and is refused with BUSY if the PUSH is
       accepted, served otherwise
   * - weight read and weight write executing in the same cycle, or one of
       them while the other is in flight
     - They are served one after the other. The access already in flight
       finishes first, and of two that execute in the same cycle the write
       goes first. A read of the word just written returns the new value.
   * - staging write while a job runs
     - accepted. The queued and running jobs keep the values they were
       pushed with.
   * - register read and write in the same cycle, same address or not
     - both served, order free
   * - W1C of an ERR or IRQ_STATUS bit in the cycle an event sets it
     - the bit stays set
   * - ABORT and PUSH in one CTRL write
     - the abort is done first, and the push is then queued as a new job
       that runs after the abort has unwound. If the push is refused
       (OVERFLOW or DESC), the abort is not done either.

.. list-table:: ABORT in each phase
   :header-rows: 1

   * - ABORT takes effect
     - outcome
   * - while idle (no job queued or running)
     - OKAY. The holdoff restarts with REP_DELAY, and nothing else happens.
   * - while an earlier abort unwinds (STATUS.ABORTING)
     - OKAY, no effect, and the holdoff is not restarted
   * - between shots, with a job running or queued (holdoff or queue wait)
     - No further shot starts. A job that started no shot is dropped with a
       job-end record of zero shots, and a job that started shots is aborted
       with partial records (Jewelry-RB specification, Abort and reset).
   * - during the gates or the MEAS beat of a shot, TREADY stalls included
     - The shot plays to its MEAS beat, readout and reset beat. Every later
       shot is flushed.
   * - during RO_DELAY
     - the window opens and closes normally and the readout counts
   * - while a window is open, its last beat included
     - The window closes in that cycle, and that beat and later ones are not
       integrated. The readout is invalid, counted as missed, and its reset
       beat (with active reset) holds NOP in every slot.
   * - after the window closed, up to the end of the reset X180
     - the shot finishes normally with the reset beat it was due
   * - in the cycle a shot's first beat is first presented
     - That shot counts as started and finishes. No shot presents its first
       beat in a later cycle until the abort has unwound.
   * - with the result stream stalled and the FIFO full
     - The job-end records of the dropped jobs wait for room. ABORTING stays
       high and no shot starts until they are written.

.. list-table:: Other meetings
   :header-rows: 1

   * - case
     - outcome
   * - reset during a record on the result stream
     - the record is cut, and TVALID is low during and after reset until a
       new record is ready
   * - the first shot after a write to NCO_FTW, NCO_PHASE, RO_BEATS or the
       weight window
     - the shot waits while the demodulator refills its combined weights, up
       to 12 cycles after the B response of the write (17 cycles with a host
       weight read during the refill), and its readout is integrated normally
   * - the first shot after an abort that closed a window
     - the shot waits for the refill, up to 15 cycles after the abort took
       effect, and its readout is integrated normally
