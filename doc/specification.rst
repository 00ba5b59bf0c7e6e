Jewelry-RB specification
========================

Jewelry-RB runs randomized benchmarking without a host in the loop. The host
queues a job over AXI4-Lite. The engine draws random Clifford sequences,
computes the recovery gate of each, plays the sequences as native pulse
commands on an AXI4-Stream AWG port, demodulates the frequency-multiplexed
readout from the ADC, discriminates each qubit, and writes survival counts as
result records on a second AXI4-Stream port. This document fixes the behavior
behind the ports. Port timing, registers, refusals and record formats are in
the Jewelry-RB interface document.

Everything runs on one clock (``clk``, 333.33 MHz) with one synchronous
active-low reset (``rst_n``). The ADC delivers six samples (2 GS/s) every
cycle.

Groups and modes
----------------

There are eight physical qubits, numbered 0 to 7, and eight readout tones.
Tone ``q`` reads physical qubit ``q``. A job runs on groups. In single-qubit
modes group ``g`` (0 to 7) is one qubit, ``qmap[g]``. In two-qubit modes group
``p`` (0 to 3) is the pair ``(qmap[2p], qmap[2p+1])``, and we call ``qmap[2p]``
the first qubit of the pair. The group mask selects the groups of a job, and
the physical qubits of the enabled groups are the enabled qubits.

.. list-table::
   :header-rows: 1

   * - mode
     - groups
     - a shot plays
   * - RB1
     - up to 8 qubits
     - a random single-qubit Clifford sequence and its recovery per group
   * - RB2
     - up to 4 pairs
     - a random two-qubit Clifford sequence and its recovery per pair
   * - ASSIGN1
     - up to 8 qubits
     - the preparation of one basis state per qubit
   * - ASSIGN2
     - up to 4 pairs
     - the preparation of one basis state per pair

Single-qubit Cliffords
----------------------

We write ``Rx(t)``, ``Ry(t)`` and ``Rz(t)`` for ``exp(-i t P / 2)``. The
native ops are ``X90 = Rx(pi/2)``, ``Y90 = Ry(pi/2)`` and ``X180 = Rx(pi)``. A
virtual Z of ``v`` quarter turns is ``Rz(v pi/2)``. Products are operator
products, so in ``A B`` the gate ``B`` is applied first. Cliffords are equal
when they differ by a global phase only.

The single-qubit Clifford with index ``i = 4f + k`` (``f`` in 0..5, ``k`` in
0..3) is ``C(i) = B(f) Rz(k pi/2)`` with

.. list-table::
   :header-rows: 1

   * - f
     - B(f)
     - image of Z
     - native decomposition of C(4f+k), in time order
     - trailing virtual Z
   * - 0
     - I
     - +Z
     - none
     - k
   * - 1
     - X90 X90
     - -Z
     - (k, X90), (0, X90)
     - 0
   * - 2
     - Y90
     - +X
     - (k, Y90)
     - 0
   * - 3
     - Ry(-pi/2)
     - -X
     - (k+2, Y90)
     - 2
   * - 4
     - X90
     - -Y
     - (k, X90)
     - 0
   * - 5
     - Rx(-pi/2)
     - +Y
     - (k+2, X90)
     - 2

A pair ``(v, op)`` means a virtual Z of ``v`` quarter turns (modulo 4)
followed by ``op``. The trailing virtual Z is applied after the last op. Index
0 is the identity, and indices 0 to 3 are the four zero-pulse Cliffords (pure
Z rotations). The product table gives ``mul(a, b) = index of C(a) C(b)`` and
the inverse table ``inv(a)`` with ``C(inv(a)) C(a) = I``. Both are constant
tables generated from the definition above, and the generator is committed
beside them.

The Paulis in this order are ``I = 0``, ``Z = 2``, ``X = 4`` and ``Y = 6``.

Two-qubit Cliffords
-------------------

A two-qubit Pauli is a 4-bit vector ``v`` with bit 0 ``x1``, bit 1 ``z1``,
bit 2 ``x2`` and bit 3 ``z2``. It stands for the Hermitian Pauli
``P(v) = P1 (x) P2`` where a qubit's ``(x, z)`` of ``(0,0), (1,0), (0,1),
(1,1)`` is ``I, X, Z, Y``. The symplectic product is
``w(u, v) = x1u z1v + z1u x1v + x2u z2v + z2u x2v (mod 2)``; ``P(u)`` and
``P(v)`` anticommute when it is 1.

A two-qubit Clifford ``C`` is kept as a tableau: the columns ``c1 .. c4`` are
the vectors of the images of ``X1, Z1, X2, Z2`` and the sign bits ``r1 .. r4``
give ``C g_j C^dagger = (-1)^rj P(c_j)``. Every symplectic matrix with every
sign vector is a Clifford, so there are 720 x 16 = 11,520 of them.

Index
    The index is ``16 s + r`` with ``r = r1 + 2 r2 + 4 r3 + 8 r4`` and
    ``s = ((a 8 + b) 3 + c) 2 + d``, where, counting vectors in increasing
    numeric order, ``a`` is the rank of ``c1`` among the 15 nonzero vectors,
    ``b`` the rank of ``c2`` among the 8 vectors with ``w(v, c1) = 1``, ``c``
    the rank of ``c3`` among the 3 nonzero vectors with ``w(v, c1) = w(v, c2)
    = 0``, and ``d`` the rank of ``c4`` among the 2 vectors with ``w(v, c1) =
    w(v, c2) = 0`` and ``w(v, c3) = 1``. The identity (columns 1, 2, 4, 8) is
    index 0.

Composition
    ``C = A B`` has columns ``c_j = M_A b_j`` (GF(2)). Its signs follow from
    ``A P(v) A^dagger`` with ``P(v) = i^(x1 z1 + x2 z2) X1^x1 Z1^z1 X2^x2
    Z2^z2``: the images of the generators are multiplied in the order X1, Z1,
    X2, Z2, each product of Hermitian Paulis ``P(u) P(w) = i^g(u,w) P(u+w)``
    with the usual per-qubit phase ``g`` (for example ``X Z = -i Y``), and the
    total power of ``i`` is then 0 or 2 modulo 4. The sign of column ``j`` is
    ``rB_j`` plus that result.

Inverse
    The inverse is the unique Clifford ``D`` with ``D C`` equal to index 0:
    its matrix is the symplectic inverse ``Omega M^T Omega`` and its signs
    are the ones that make the product's signs zero.

Emission classes
    Every two-qubit Clifford is played as ``(a2 (x) b2) K_n (a1 (x) b1) P``
    where ``a``, ``b`` are single-qubit Cliffords on the first and second
    qubit, ``P`` is a Pauli and the core is ``K_0 = I``, ``K_1 = CZ``,
    ``K_2 = CZ (Y90 (x) Y90) CZ`` or ``K_3 = CZ (Y90 (x) Y90) CZ (Y90 (x)
    Y90) CZ``. A constant table of 720 entries, indexed by ``s``, holds ``(n,
    a1, b1, a2, b2)`` and the sign vector ``r_t`` of ``E = (a2 (x) b2) K_n
    (a1 (x) b1)``. The entry is the first tuple in the order of increasing
    ``n``, then ``a1``, ``b1``, ``a2``, ``b2``, whose matrix is the one of
    ``s``. For a wanted index ``16 s + r`` with ``D = r xor r_t``, the Pauli
    ``P`` has ``z1 = D1``, ``x1 = D2``, ``z2 = D3``, ``x2 = D4`` and is merged
    into the first layer: ``a1' = mul(a1, Pauli index of (x1, z1))`` and
    likewise ``b1'``. The qubits then play ``a1'``, ``b1'``, the core, and
    ``a2``, ``b2``, each single-qubit Clifford by its native decomposition.
    A CZ ends a layer. Its slots carry virtual Z 0, and the virtual Zs
    pending on a qubit are carried across it, because Z commutes with CZ.
    Here ``D_j`` is bit ``j-1`` of ``D``.

Random numbers
--------------

Each group has a lane with a xoshiro128** generator (Blackman and Vigna,
"Scrambled linear pseudorandom number generators", 2018): 128-bit state
``s0 .. s3``, output ``rotl(s1 * 5, 7) * 9`` from the current state, then the
state steps. The lane steps at most once a cycle.

Block seeding
    Each block (sequence index ``q``, length index ``l``) of a job with seed
    ``S`` gives group ``g`` the start state computed as follows. Let ``a =
    S[31:0]``, ``b = S[63:32]``, ``c = 0x61707865 xor (g << 12 | l << 8 |
    q)`` and ``d = 0x3320646e``. Apply the ChaCha quarter round eight times:
    ``a += b; d ^= a; d <<<= 16; c += d; b ^= c; b <<<= 12; a += b; d ^= a;
    d <<<= 8; c += d; b ^= c; b <<<= 7`` (32-bit adds, rotations left). The
    start state is ``s0 = a, s1 = b, s2 = c, s3 = d``; if all four are zero,
    ``s0`` is 1. In assignment jobs no lane runs.

Candidates and rejection
    In single-qubit RB, each output word ``w`` gives four candidates
    ``w[4:0], w[9:5], w[14:10], w[19:15]`` in that order; a candidate below 24
    is accepted. In two-qubit RB, each word gives ``w[13:0]`` and then
    ``w[27:14]``; a candidate below 11,520 is accepted. The accepted
    candidates in step order form the lane's index stream.

Shots
    At the start of every shot of a block the lane reloads the block's start
    state. Sequence ``C1 .. Cm`` of the block (``m`` the length) is the first
    ``m`` accepted indices; later candidates of the last word are discarded.
    The indices drawn therefore depend on the seed, the block and the group
    only, never on timing or backpressure.

Jobs
----

RB walk
    A job walks sequence-major: for sequence index ``q`` from 0 to ``nseq-1``,
    for length index ``l`` from 0 to ``nlen-1``, one block of ``shots`` shots
    with length ``m = len[l]``. Every shot runs every enabled group.

Interleaving
    With interleaving on, the interleaved Clifford ``G`` is played after each
    random Clifford. The running product is ``R_0 = I`` and ``R_i = F_i
    R_(i-1)`` with ``F_i = G C_i`` (``F_i = C_i`` without interleaving). The
    recovery is ``inv(R_m)``. Each group plays ``C1, (G), C2, (G), ..., Cm,
    (G), recovery``, whose product is the identity.

Assignment jobs
    An assignment job prepares basis states. For round ``q`` from 0 to
    ``nseq-1`` it plays one block of ``shots`` shots for each prepared state
    ``j`` in turn, with ``j`` in 0..1 in ASSIGN1 and 0..3 in ASSIGN2. The
    block's sequence index is ``q``, its length index ``j`` and its length 0.
    A single-qubit group gets an X180 when ``j = 1``. A pair gets an X180 on
    its first qubit when ``j[0]`` is 1 and on its second when ``j[1]`` is 1.
    The length list and the interleaving fields are not used. Counts go into
    the group's assignment matrix at ``[j][read]``, with ``read`` the state
    bit (single qubit) or ``s_first + 2 s_second`` (pair).

Timeline
--------

The emitter owns the timeline. A shot is one AWG packet. Its first beat has
TUSER set and its last beat, the MEAS beat, has TLAST set. Inside a shot a
beat is presented every cycle and the beat index ``t`` (0 at the first beat)
advances on every accepted beat, so TREADY low pauses the timeline and the
sequence of accepted beats never depends on stalls.

Op expansion
    Each qubit of a group gets the op list of its group's Cliffords in play
    order. The decompositions are walked with a pending virtual Z ``p`` that
    starts at 0. An item ``(v, op)`` becomes the op with virtual Z ``(p + v)
    mod 4`` and sets ``p = 0``, and a trailing virtual Z ``u`` sets ``p = (p +
    u) mod 4``. A CZ is the exception: its slot carries virtual Z 0 and it
    leaves ``p`` unchanged. The MEAS slot of the qubit carries the final
    ``p``.

Op timing
    Op durations are the registers DUR_X90 (X90 and Y90), DUR_X180 and DUR_CZ.
    A qubit's first op starts at ``t = 0`` and each later op starts at the
    beat after its previous op ends, so an op started at ``t`` with duration
    ``D`` frees the qubit at ``t + D``. A CZ starts when both of its qubits
    are free. The slot of a qubit holds its op only in the beat where the op
    starts, and every other slot is NOP with virtual Z 0 and partner 0. A CZ
    is written into both slots, each naming the other qubit as partner.
    Every other op has partner 0.

Measure
    A group ends when its last op frees its qubits (at 0 if it has no op).
    The MEAS beat is at ``t_M``, the largest end over the enabled groups, and
    carries MEAS in the slot of every enabled qubit. The shot is ``t_M + 1``
    beats long. An assignment shot with no X180 has ``t_M = 0``, so TUSER and
    TLAST are on one beat.

Readout window
    Let ``T_M`` be the cycle of the MEAS beat's handshake. Window beat ``n``
    (0 to ``N-1``, with ``N`` = RO_BEATS) is the ADC beat at cycle ``T_M +
    RO_DELAY + n``. The window closes after its last beat at ``T_L = T_M +
    RO_DELAY + N - 1``. Only one window is open at a time, and ADC beats
    outside a window are dropped. A cycle of the window with ``adc_valid``
    low is a missing beat. It is integrated as six zero samples, counted in
    ADC_MISSING, sets the sticky ADC error bit and marks the readout invalid.
    The beat in the cycle an abort closes the window is never a missing beat.
    The window never stretches, so an ADC that stops cannot hang the engine.

Active reset
    With active reset enabled for the job, every shot is followed by one reset
    beat, a one-beat packet with TUSER low and TLAST high. It is presented in
    cycle ``T_L + 24`` and holds X180 (virtual Z 0, partner 0) in the slot of
    each enabled qubit that read 1, NOP elsewhere. For an invalid readout it
    holds NOP in every slot. A reset beat delayed by TREADY goes out when
    TREADY rises.

Holdoff
    One holdoff timer gates every shot start. It counts the cycles elapsed
    since the last end event ``E`` and compares them with the delay of that
    event, read from its register at the time of the comparison. A shot's
    first beat is presented no earlier than ``E + delay``, or ``E + 4`` when
    the delay is below 4. The timer keeps counting while the engine is idle.
    The end events are:

    - the window close without active reset, at cycle ``T_L + 1``, with
      REP_DELAY
    - the end of the reset X180, at cycle ``T_R + DUR_X180`` for a reset beat
      accepted at ``T_R``, with DUR_X180 as it stood at ``T_R``, and with
      SETTLE after a valid readout and REP_DELAY after an invalid one
    - an abort, in the cycle it takes effect, with REP_DELAY
    - the release of ``rst_n``, at the first cycle out of reset, with
      REP_DELAY

    When an abort closes an open window, the abort is the end event and the
    window close adds none. With active reset the reset beat still follows,
    and the end of its X180 is the next end event, with REP_DELAY. An abort
    in the same cycle as the end of a reset X180 wins, so REP_DELAY applies.
    In every other case the shot that an abort lets finish still gives its
    own end event later, and that event sets the delay.

Shot start
    The first beat of a shot is presented in the first cycle in which the
    holdoff has elapsed, the op queue of every enabled qubit holds 16 ops or
    all of its ops for the shot (a pair qubit also counts while its pair's
    expansion waits on the other qubit, see Implementation, Gate emitter),
    the demodulator's combined weights are
    ready (see Implementation, Demodulator), and the shot's result
    reservation is granted (see Results). The reservation is requested only
    once the other three conditions hold, and the grant starts the shot in
    the same cycle, so an abort never leaves a granted reservation behind.
    Between shots TVALID is low.

    With TREADY high, the result stream ready and a delay of at least 128
    cycles, the later conditions hold by the time the holdoff elapses, so the
    shot starts exactly at ``E + delay``. The first shot of a job started on
    an idle engine starts no later than 128 cycles after the job was pushed,
    or at ``E + delay``, whichever is later.

Late ops
    With op durations of 4 cycles or more the generation path keeps the
    queues ahead of the timeline, so a late op is not expected. The rule
    below still fixes what goes out when one happens.

    - A qubit is starved in a beat when it is free, it still has ops or its
      MEAS to play in the shot, and the next of them has not reached the
      emitter (see Implementation, Gate emitter, for when an op arrives). Its
      slot in that beat is NOP with virtual Z 0 and partner 0.
    - A qubit that is free with its CZ ready while the other qubit of the
      pair is busy or starved waits for it, and it is not starved.
    - An arrived op starts in the first beat in which the op timing rule
      allows it, exactly as if it had been there all along. Later ops follow
      from its actual start, and the MEAS beat is at the largest actual end
      over the enabled groups. The op contents (op, virtual Z and partner)
      never change.
    - An op that starts after its qubit was starved in any beat since the
      qubit's previous op (or since the shot started) is late. The MEAS slot
      of a qubit that was starved after its last op is late in the same
      way, and it delays the MEAS beat. A CZ is late once for each of its
      qubits that was starved before it.
    - Each late op adds one to LATE_OPS when its beat is presented, and every
      change of LATE_OPS sets the sticky LATE error bit. A beat that waits
      under TREADY low is built once, so a stall neither starves a qubit nor
      counts twice.

Readout
-------

Demodulation
    For tone ``q`` with frequency tuning word ``FTW_q`` and phase offset
    ``PH_q`` (registers, 32 bits), lane ``k`` (0 to 5, lane 0 earliest) of
    window beat ``n`` has phase ``theta = 2 pi ((PH_q + (6n + k) FTW_q) mod
    2^32) / 2^32``. The phase restarts at every window, and a wrap between
    two lanes of one beat is the normal case. With ``x`` the sample (12-bit
    two's complement) and ``W_n = (wi_n + j wq_n) / 2^15`` the weight of
    entry ``n`` of tone ``q`` (16-bit two's complement components), the
    integrated readout is

    ``I + jQ = 2^15 sum_n W_n sum_k x_(n,k) exp(-j theta_(n,k))``

    expressed in accumulator units (ACC_FRAC = 15 fractional bits of a
    sample LSB) and held in 40-bit two's complement I and Q. An accumulator
    that would leave the 40-bit range saturates and sets the sticky SATURATE
    error bit.

Full scale and accuracy
    Full scale is the magnitude of a tone of amplitude 2,047 LSB demodulated
    at its own frequency with weight ``(32767 + 0j) / 2^15`` over 1,000
    beats: ``FS = 2^15 x 3 x 2047 x 1000 x 32767 / 32768``. The design's I and
    Q are each within ``2^-14 FS`` of the double-precision value of the
    formula above for every window of up to 1,024 beats that does not
    saturate. Adversarial inputs (all six lanes at -2,048 in phase with the
    phasor, weights of magnitude sqrt(2)) can pass 2^39 within 1,024 beats,
    so saturation is reachable but not by a tone of full-scale amplitude. The
    share of that budget taken by phasor quantization, mix rounding, weight
    rounding and accumulation is given under Implementation, Demodulator.

Discriminator
    For tone ``q`` with coefficients ``cI_q``, ``cQ_q`` (16-bit signed) and
    threshold ``T_q`` (32-bit signed), let ``I' = I >>> 16`` and ``Q' = Q >>>
    16`` (arithmetic, 24 bits). The state is 1 (excited) exactly when
    ``cI I' + cQ Q' >= T_q 2^9``, computed without rounding. Every readout
    updates the last-readout I/Q registers of every tone in cycle ``T_L +
    10`` (``A + 10`` after an abort in cycle ``A`` that closes the window).

Survival
    A single-qubit group survives a valid readout when its qubit reads 0; a
    pair survives when both qubits read 0. An invalid readout counts as
    missed and is left out of shots, survived and failed, so every block
    record has ``survived + failed = shots``.

Results
-------

Records
    At the last shot of a block, every enabled group writes a block record
    in group order. An assignment job writes one assignment record per
    enabled group, in group order, after its last shot. Every job ends with
    one job-end record that gives its status and the number of shots
    started. All records of a job come before any record of the next job.

Reservation
    Before a shot starts it reserves room in the result FIFO for its worst
    case as if it were the last shot of its job under abort: the records of
    every enabled group plus one job-end record. The FIFO holds 64 beats,
    more than twice the largest such burst (29 beats, two-qubit assignment on
    four pairs). A beat written into the FIFO spends one reserved beat, and a
    beat's space returns at its handshake on the result stream.

    A shot that ends no block writes nothing, and an RB shot that ends a
    block writes the block records of its groups and leaves one beat. The
    last started shot of a job pays for the rest of the job's records (the
    records of its block, the partial records of an aborted block or the
    assignment records, and the job-end record), which is exactly its
    reservation. Because an abort can make any shot the last one, a counted
    shot keeps its reservation until the next readout of its job is counted,
    or until the job's end shows that later shots were started, and only
    then returns its unused beats. The job-end record of a dropped job is
    written without a reservation and waits for room. An idle engine holds
    no reservation.

Abort and reset
---------------

Abort
    Writing the ABORT bit acts on shots, from the cycle the write takes
    effect. The shot whose first beat has been presented by then finishes
    with its MEAS beat, readout and reset beat. A window open when the abort
    takes effect is closed at once and its readout is invalid. A window
    still in its RO_DELAY opens and closes normally. Every shot issued but
    not started is flushed from the randomizer, the algebra and the op
    queues, so nothing reaches the next job.

    A job that still had shots to start is aborted. If it started shots, its
    partial block records (or its assignment records) go out with the aborted
    flag, and it gets a job-end record with status aborted. If it started
    none, it is dropped like a queued job. If the shot that finishes was the
    last of its block, that block's records are written normally and no
    partial records follow. A job all of whose shots had started when the
    abort took effect completes normally with status done. Every queued job is
    dropped and gets a job-end record with status aborted and zero shots, in
    job order. A dropped job keeps its queue entry until its job-end record
    has been written, that record waits for room in the result FIFO, and no
    later shot starts before then.

    An abort while the engine is idle only restarts the holdoff. An abort
    written while an earlier one is still unwinding (STATUS.ABORTING) has no
    effect at all.

Reset
    While ``rst_n`` is low no port accepts a transfer: AWREADY, WREADY and
    ARREADY are low, and BVALID, RVALID and both TVALIDs are low. Every
    register returns to its default, the job queue and result FIFO empty,
    in-flight shots and readouts are discarded, and the weight memories keep
    their contents. The consumer of the result stream shares ``rst_n``, so a
    record cut by reset is discarded on both sides. The first cycle after
    reset accepts transfers normally, and the holdoff starts a full REP_DELAY
    then.

    The READY and VALID outputs are gated by ``rst_n`` directly, so they are
    low from the cycle ``rst_n`` falls. The other outputs are registers and
    take their reset values at the first clock edge with ``rst_n`` low.

    .. list-table:: Ports in reset and in the first cycle after it
       :header-rows: 1

       * - port
         - while ``rst_n`` is low
         - first cycle after reset
       * - AWREADY, WREADY, ARREADY
         - low
         - high, and a handshake in this cycle is served with the reset values
       * - BVALID, RVALID
         - low
         - low until an access accepted after reset completes
       * - BRESP, RRESP, RDATA
         - OKAY, OKAY and 0 after the first edge
         - as in reset
       * - ``m_axis_res_tvalid``
         - low, and TREADY is ignored
         - low, since the FIFO is empty
       * - ``m_axis_res_tdata``, ``m_axis_res_tlast``, ``m_axis_awg_tdata``
         - not meaningful while TVALID is low
         - not meaningful while TVALID is low
       * - ``m_axis_awg_tvalid``
         - low, and TREADY is ignored
         - low, since no job is queued and the holdoff runs
       * - ``m_axis_awg_tuser``, ``m_axis_awg_tlast``
         - 0 after the first edge
         - 0
       * - ``adc_valid``, ``adc_data``
         - ignored
         - ignored until the first window after reset opens
       * - ``irq``
         - low after the first edge
         - low

Implementation
--------------

This section records the microarchitecture choices that set figures visible
at the ports. Cycle numbers use ``T_M`` and ``T_L`` as defined under Readout
window.

.. list-table:: Internal event timing
   :header-rows: 1

   * - event
     - cycle
   * - MEAS pulse to the demodulator (``meas.meas``)
     - ``T_M``
   * - window end to the emitter (``meas.win_end``)
     - ``T_L + 1``, or ``A + 1`` after an abort in cycle ``A`` that closes the
       window
   * - I/Q to the discriminator (``iq.valid``)
     - ``T_L + 10``, or ``A + 10``
   * - states to the emitter and statistics (``state.valid``)
     - ``T_L + 14``, or ``A + 14``
   * - shot start report (``shot.started``)
     - the cycle the shot's first beat is first presented
   * - combined weights ready (``meas.ready``)
     - low from a restart in cycle ``R`` through ``R + 9`` and high from
       ``R + 10``, and low in any cycle with a host weight access. ``R`` is
       the cycle a write to NCO_FTW, NCO_PHASE or RO_BEATS takes effect,
       the cycle after a weight row write request, or ``A + 3`` for an abort
       in cycle ``A`` that closes a window, with ``meas.ready`` low from
       ``A + 1``
   * - shot start after ``meas.ready`` rises in cycle ``Y``
     - first beat presented no earlier than ``Y + 2``
   * - late-op count (``status.late_ops``)
     - steps in the cycle after the beat that holds the late op is first
       presented

.. list-table:: Buffer depths
   :header-rows: 1

   * - buffer
     - depth
   * - shot descriptors held by the emitter
     - 2, the running shot and the next
   * - Clifford buffer of each emitter lane
     - 8 entries, one credit each (EMIT_IN_DEPTH)
   * - Clifford buffer of each emitter pair
     - 8 entries, one credit each (EMIT_IN_DEPTH)
   * - class items of each qubit of a pair
     - 32 items
   * - op queue of each emitter lane
     - 32 ops, four writes a cycle
   * - accepted-index FIFO of each PRNG lane
     - 20 indices
   * - combined-weight prefetch of each tone
     - 8 beats
   * - record queue in statistics
     - 40 entries
   * - job-end token queue in statistics
     - 4 tokens

Sequencer
~~~~~~~~~

The sequencer keeps one shot in an issue register. The randomizer takes it
for RB shots and the emitter for every shot, each on its own handshake, and
the register reloads once both have taken it, so a shot can be issued every
second cycle. Because the emitter holds at most one descriptor beyond its
running shot, at most two shots are issued and not yet started. The next job
is fetched in the cycle its predecessor's last shot enters the issue
register, so shots run on across a job boundary without a gap. The one
exception is an assignment job, which waits to be fetched while two other
assignment jobs are held (see Statistics). The first shot of a fetched job
is presented to the emitter within three cycles of the fetch, not counting
cycles in which a shot or command already presented waits for its ready
(``make formal-ctrl``). Shot ids
count issued shots, assignment shots included, and the ids of flushed shots
are not reused.

An abort reaches the other units in the cycle it takes effect, and in that
cycle no job is fetched and no shot is issued. Every start reported up to
and including that cycle is counted. In the next cycle the sequencer flushes
every shot except the started one that is still running, decides the end of
every job it holds, and raises ABORTING. The jobs queued when the abort took
effect are then fetched, one a cycle, and dropped. ABORTING falls in the
second cycle after the last queue entry held at the abort is retired, and
the next job can be fetched in that cycle. An abort on an idle engine sends
no flush and raises no ABORTING, and the emitter takes shot descriptors
again three cycles after it (``shot.ready`` in cycle ``A + 3``).

Gate emitter
~~~~~~~~~~~~

Each lane (a group, or one qubit of a pair) has a Clifford buffer, a decode
stage, a write stage and an op queue. The running shot's qubit map assigns
lanes to physical slots. The emitter is idle when it
holds no descriptor and its timeline has no shot, readout or reset beat
pending.

Each pair ``p`` also has a two-qubit expander. It takes the pair's channel
from the two-qubit algebra and writes the op queues of lanes ``2p`` (first
qubit) and ``2p+1``. Each lane keeps a pointer to the descriptor it fills,
and the pair expander fills an RB2 shot only when both pointers are on it
and both lane expanders are empty. The lane expanders in turn wait while the
pair expander still holds ops of an earlier shot. Every queue therefore takes
its shots in order, whichever expander fills it, and the two lanes of a pair
always fill the same shot.

The expander turns every random Clifford, and the interleaved gate after it,
into a class item. The stages are:

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - issue from the Clifford buffer and read of the class table (C2_EMIT)
     - 1, and 1 more for the interleaved gate
   * - Pauli merge through the product table, into both item FIFOs
     - 1
   * - decomposition reads (C1_DEC) of the two single-qubit layers
     - 1
   * - compaction into the qubit's op list, at most 9 ops and the end marker
     - 1
   * - write into the op queue, four ops a cycle
     - 1 to 3

The last three stages run once per qubit. The op list is built for a pending
virtual Z of 0. At the write, the qubit's pending Z is added to the first op
that is not a CZ, which is at position 0 or 1. If the item has no such op,
the pending Z is carried on to the next item. A Clifford and its interleaved
gate take at most 6 write cycles, while the same 18 ops take at least 72
cycles to play at the minimum durations, so the write side never limits the
timeline.

The item FIFO between the merge and the decomposition reads lets one qubit
run up to 32 items ahead of the other. We need it because nothing drains
before a shot starts, and the start rule wants 16 ops in the queue of each
qubit. A class item can give one qubit 3 ops more than the other, and an
interleaved gate can have no op on one qubit, so a fill in lockstep can stop
on the full queue of one qubit before the other has its 16 ops. With 32
items of slack the stalled qubit has the ops of at least 16 random Cliffords,
which fall short of 16 ops with a chance of 1e-16. ``scripts/pair_fill.py``
models the fill with the most one-sided interleaved gate (3 ops on one
qubit, none on the other). With one item of slack 26,100 of 300,000 fills
stop short, with 4 items 730, with 8 items 3, and with 12 items none of
1,000,000. The script is run by hand and is not part of the test suite.

Because that chance is fixed by the seed, a seed that hit it would stop its
shot on every run. A pair qubit therefore also counts as ready for the shot
start while the pair's class stage holds an item and waits for room in the
other qubit's item FIFO, since that qubit drains only once the shot plays.
In that case the short qubit can run out of ops after the start, and its
next op goes out late and is counted (see Late ops).

A CZ issues only in a beat where the other lane of its pair is free with a
CZ at the head of its queue, and both slots then carry the CZ, each naming
the other's physical qubit. A lane that waits for its partner's CZ is not
late. A flush treats every stage of the pair as it treats a lane: the
Clifford buffer, the class stage, both item FIFOs and the decomposition,
compaction and write stages of both qubits keep only the entries of the kept
shot, and a qubit's pending virtual Z survives only when it belongs to the
kept shot. A credit is returned for every Clifford dropped from the Clifford
buffer, starting the cycle after the flush, for a lane as for a pair.
Cliffords that have left the buffer returned their credit then, so dropping
their items returns none.

An op reaches the emitter, in the sense of Timeline, Late ops, in the cycle
it is written into its lane's op queue, and the MEAS of a qubit arrives with
the lane's end marker. The beat presented in cycle ``P`` is built in cycle
``P - 1`` (the cycle in which the previous beat is accepted), so an op
written in cycle ``c`` can be in a beat presented from cycle ``c + 2`` on,
and a qubit is starved in a beat when its op queue is empty in the cycle the
beat is built.

The depths of the Buffer depths table are parameters of jrb_emit and its
submodules, with the table's values as defaults. The emitter's own testbench
runs smaller ones, at which late ops occur in RB1 and RB2. Both algebras
still hold EMIT_IN_DEPTH credits per lane whatever the emitter's Clifford
buffer depth, so ``jrb_top`` must keep that depth at its default. With a
smaller depth a lane would be sent more Cliffords than its buffer holds.

Randomizer
~~~~~~~~~~

Each lane derives a block's start state in 33 cycles: one cycle to pick up
the command and 32 cycles for the eight quarter rounds, which share one
32-bit adder. A lane seeds the next block as soon as its first command is
queued, while the lane is still generating the current shot. A lane
therefore begins drawing at most one new block every 34 cycles, and a shot
starts only once its indices are drawn. A run of single-qubit blocks of one
short shot (length 1 with a holdoff delay of a few cycles) starts on a
34-cycle grid instead of at the holdoff. Each such block starts one cycle
later for every word beyond the first that its lane draws before the block's
first accepted index, and the block after it is back on the grid. A block
that follows a longer shot can start sooner, because its seeding ran during
that shot. With a delay of 128 cycles or more no shot waits on seeding. On
idle lanes we measured the first index of a new block at the algebra 42
cycles after its command in single-qubit RB and 48 cycles in two-qubit RB
(``make run-gen_rand2q``).

Every step of the quarter rounds has the form ``x += y; z = (z ^ x) <<< k``.
The seeder keeps the four words in fixed registers for ``x``, ``y``, ``z``
and ``w`` and lets them trade places after each step, so the adder takes its
operands straight from flops with no select in front of it. The rotation
amount comes from a one-hot ring register that steps with the rounds, so no
decode of the step count reaches the datapath. Synthesis puts the step at
+677 ps of slack (ideal clock) at 3.0 ns, where the version with an operand
select behind the step counter had +178 ps. Each step needs the sum of the
one before, so a pipeline register inside the step would double the 32
cycles, and we did not add one.

A lane steps at most once a cycle. The output scrambler takes two stages
(``s1 * 5``, then the rotation and ``* 9``, one add each), and the candidate
check writes the accepted indices into the lane's FIFO in the third cycle.

A lane steps only when the FIFO count, plus ``K`` entries for each word in
the scrambler and ``K`` for the new word, fits in the FIFO (``K`` = 4 in
single-qubit RB and 2 in two-qubit RB). We sized the FIFO with a Markov
chain over the FIFO count and the two scrambler stages, with a word bringing
a binomial number of accepted candidates and the algebra taking one index in
every cycle with a nonzero count. The stationary probability of an empty
FIFO is the chance that the algebra starves in a given cycle:

.. list-table::
   :header-rows: 1

   * - FIFO depth
     - two-qubit (2 candidates, p = 0.703)
     - single-qubit (4 candidates, p = 0.75)
   * - 12
     - 6.8e-6
     - 3.9e-7
   * - 16
     - 6.9e-9
     - 2.3e-15
   * - 20
     - 6.9e-12
     - below 1e-15

Two-qubit RB, with a mean of 1.406 accepted indices a cycle, sets the depth.
At 20 entries the algebra starves with probability 6.9e-12 per Clifford,
more than two orders of magnitude below our target of 1e-9.

A shot that starts on an empty FIFO would be consumed as fast as it is
drawn. Its indices are therefore held until the lane first stalls on room or
has drawn the whole sequence, so a sequence starts from a full FIFO. Between
shots of a block the FIFO still holds the tail of the previous shot, which
covers the four cycles in which the lane reloads the start state and refills
the scrambler.

On a flush the entries of the kept shot are the oldest in each FIFO. They
stay, and every other entry is dropped in the same cycle.

Single-qubit algebra
~~~~~~~~~~~~~~~~~~~~

The algebra adds three stages after the FIFO: the interleave fold ``F = G
C``, the running product, and the output register. The recovery leaves in
the cycle after the last random Clifford of its sequence.

Each group holds one credit per entry of the emitter's Clifford buffer. That
covers the five-cycle round trip through these stages and the emitter's
two-cycle credit return, so the algebra sustains one Clifford a cycle against
the emitter as well as against a faster sink. ``make run-gen_rate`` measures
1.0000 Cliffords a cycle on every group over 40 sequences of 4,096, with the
sink returning credits on the emitter's timing.

Two-qubit algebra
~~~~~~~~~~~~~~~~~

Each pair lane keeps its running product as a tableau and never turns it
into an index inside the loop. The lane converts the index and the
interleaved gate to tableaux, folds them into ``F = G C`` (``F = C``
without interleaving) and tabulates the image ``F P(v) F^dagger`` of all
16 Paulis. The loop then composes one step a cycle: each column of the
product picks its new column and sign from that table. The random
Clifford ``C``, not ``F``, is presented to the emitter with its interleave
flag.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - index to tableau (rank digits, then columns 2, 3 and 4)
     - 4
   * - fold ``F = G C``
     - 1
   * - image table of ``F``
     - 1
   * - loop, one composition
     - 1
   * - inverse of the product (recovery only)
     - 1
   * - tableau to index, candidate counts then rank sum (recovery only)
     - 2

A Clifford is presented on the Clifford channel 7 cycles after its index
handshake. The recovery token follows the last Clifford of the sequence
through the same stages and is presented 3 cycles after it enters the
loop, 2 cycles later than a Clifford would be. A Clifford of the next
sequence waits while a recovery is in the inverse and index stages, so
the outputs of a lane stay in order. With indices and credits on time, a
sequence of length ``m`` has its recovery presented ``m + 2`` cycles
after its first Clifford.

A lane holds EMIT_IN_DEPTH credits and spends one when an item enters the
loop. The loop and the stages after it never stall. The six stages ahead
of the loop stall together while the item at their head has no credit,
or is a Clifford waiting for a recovery, so only feed-forward values ever
wait. A lane sustains one Clifford a cycle as long as each credit comes
back at most 3 cycles after its Clifford is presented.

In the flush cycle the lane takes no index. It drops every item of a
shot other than the kept one from the front and from the recovery
stages, returns the credits of the dropped recoveries, and resets the
product to the identity unless it belongs to the kept shot. An index
whose mode is not MODE_RB2 is never taken, and lanes 4 to 7 of the index
and Clifford channels stay idle.

At the top the randomizer's index channel is split by the mode of each
index. RB2 indices are shown only to this algebra and all others only to the
single-qubit algebra, and the ready of a lane comes from the algebra that
the index goes to, so every index is taken exactly once. Both algebras get
the same flush, and each has its own Clifford channel into the emitter.

Demodulator
~~~~~~~~~~~

We mix every beat with five lane rotations and one table phasor per tone.
Lane ``k`` of beat ``n`` has phase ``phi_n + k FTW`` with ``phi_n = PH +
6 n FTW``, so the readout is ``sum_n (W_n p_n) s_n`` where ``s_n = sum_k
x_(n,k) r_k`` is the lane sum, ``r_k = exp(-j 2 pi k FTW / 2^32)`` the
rotation of lane ``k`` (``r_0 = 1``) and ``p_n = exp(-j phi_n)`` the beat
phasor. Each tone's phasor unit computes ``r_1`` to ``r_5`` whenever the
tone settings change (they change only while idle) and then produces the
combined weight ``V_n = W_n p_n`` ahead of the samples. The path from the
last sample to the result therefore holds only the input register, the
mix, the lane sum, the weight multiply and the accumulation.

The phasor unit takes the top 11 bits of the phase to a sine and a cosine
table over one octant. Each table has 256 entries of 21 bits, sampled at
the middle of each 2^-11 turn step, so the second octant reads the same
tables with the index inverted. The quadrant then swaps and negates the
pair in the same stage as the table read, where a negated value is held as
its complement and the missing one is added later with the correction. A
first-order correction with the residual phase (15 bits, converted to
radians by a constant multiply) is added over two stages, the bits below
the rounding point first and only their carry into the rest, and the sum
is rounded once to 19 bits (scale 2^18) and saturated at ``±(2^18 - 1)``.
The largest phasor error is 4.3e-6 of unit magnitude, mostly the
saturation near ±1 (rounding alone is 2^-19 per component and the
second-order residual 1.2e-6).

.. list-table:: Multipliers and tables
   :header-rows: 1

   * - use
     - per tone
     - total
     - operands
     - built as
   * - lane mix ``x r_k``
     - 10
     - 80
     - 12 x 19
     - two 12 x 10
   * - weight multiply ``s_n V_n``
     - 4
     - 32
     - 22 x 20
     - four 11 x 10
   * - combined weight ``W_n p_n``
     - 4
     - 32
     - 16 x 19
     - four 8 x 10
   * - first-order correction
     - 2
     - 16
     - 16 x 22
     - two 16 x 11
   * - residual phase to radians
     - 1
     - 8
     - 15 bits by a constant
     - one
   * - octant tables (one read a cycle each)
     - 2
     - 16
     - 256 x 21 bits
     - one

Each multiply is split on operand halves, the low half unsigned, into
partial products that the following adder stage sums exactly, because a
whole product with its final carry chain does not fit one 3.0 ns stage.
This is 160 multipliers (448 partial products) plus eight constant ones,
where phasors computed lane by lane need about 240 multipliers and 96
table reads a cycle.

.. list-table:: Word widths and rounding points
   :header-rows: 1

   * - value
     - bits
     - LSB
     - rounding
   * - ``r_k``, ``p_n``
     - 19
     - 2^-18
     - nearest, once, then saturated
   * - ``V_n``
     - 20
     - 2^-18
     - nearest, once
   * - lane products and pair sums
     - 31, 32
     - 2^-18 sample LSB
     - exact
   * - lane sum ``s_n``
     - 22
     - 2^-7 sample LSB
     - nearest, once per beat
   * - ``s_n V_n`` (I and Q)
     - 43
     - 2^-25 sample LSB
     - exact
   * - accumulator step
     - 33
     - 2^-15 sample LSB
     - nearest
   * - I and Q accumulators
     - 40
     - 2^-15 sample LSB
     - saturated at every beat

The error bound below holds for any input over 1,024 beats, for each of
I and Q, with samples of magnitude up to 2,048 and ``|W| <= sqrt(2)``.
The budget ``2^-14 FS`` is 374.8 sample LSB (12,281,626 accumulator LSB).

.. list-table:: Error split against 2^-14 FS
   :header-rows: 1

   * - source
     - bound per beat
     - 1,024 beats (sample LSB)
     - share
   * - lane rotations
     - ``5 x 2048 x sqrt(2) x 4.33e-6``
     - 64.2
     - 17.1%
   * - beat phasor
     - ``12288 x sqrt(2) x 4.33e-6``
     - 77.0
     - 20.6%
   * - mix rounding (lane sum)
     - ``2^-7``
     - 8.0
     - 2.1%
   * - weight rounding (``V_n``)
     - ``12288 x sqrt(2) x 2^-19``
     - 33.9
     - 9.1%
   * - accumulation
     - ``2^-16``
     - 0.02
     - 0.0%
   * - total
     -
     - 183.2
     - 48.9% (2^-15.0 FS)

The unit test ``demod_accuracy`` (``make run-demod_accuracy``) measures a worst error of 1.4e-5 FS
(2^-16.1) over 55 readouts at seed 1, which is also the worst over seeds
1 to 8. It fails above ``2^-14 FS`` and also above the design bound of
``2^-15 FS``.

The ten cycles from the last window beat to ``iq.valid`` are the input
register, lane partial products, pair sums, lane sum, weight partial
products, product sums, rounding, low accumulator half, high accumulator
half and the output register. The rounding stage adds only the low 30 bits
of the dot product, and the high step bits are added from its signed carry
alongside the low accumulator half, which takes them a cycle later anyway. An abort in a cycle ``A`` that holds a window
beat makes ``A`` the last beat, with its samples not integrated.

The accumulator is added in two 20-bit halves, the high half one cycle
after the low half with the low carry registered, and the high half
decides saturation. When it clamps, the low half is already taking the
next beat, so its sum is taken from the clamped low bits instead. The
clamp decision is registered and applied to both halves in the next cycle,
at the adder inputs and at the output. The result equals a 40-bit add
saturated at every beat.

The combined weights of a window are computed in a loop from beat 0 to
RO_BEATS - 1, eight beats ahead of the samples, and each weight memory row
is read once for four beats. The loop restarts at reset, after a weight row
write, after a change of NCO_FTW, NCO_PHASE or RO_BEATS, and three cycles
after an abort that closed a window. The demodulator holds ``meas.ready``
low from the cycle of the restart until the refill is ready 10 cycles
later, and in any cycle with a host weight access. A host weight read
during the refill can add up to five cycles.

Ready weights are a start condition of every shot, so a window always opens
on them. Nothing can restart the loop between a shot start and its window,
because calibration and weight writes are refused while a shot is held, and
an abort restarts the loop only by closing a window, which ends before the
next shot can start. The demodulator still integrates a window whose first
beat finds the refill not ready as zero and marks it invalid. Only a MEAS
without a shot start, as in the unit testbench, can reach that case, and
the demodulator's checker asserts that a window opened while ready never
does.

A weight memory row ``r`` of tone ``q`` holds entries ``4r`` to ``4r +
3``, entry ``4r + j`` in bits ``32j + 31 : 32j`` as ``{wq, wi}``. A read
request returns its row three cycles later, and a write takes effect in
the cycle after the request.

Discriminator
~~~~~~~~~~~~~

The discriminator is a four-stage pipeline. Each 16 x 24 product is formed
as two products split at bit 12, the four partial products of a tone are
added into a 41-bit projection, and the projection is compared with ``T
2^9`` without rounding.

Statistics
~~~~~~~~~~

The job-end token of a job reaches statistics before the first readout of
the next job, because the sequencer decides a job's end when its last shot
starts. Readouts, tokens and records therefore follow job order, and the
assignment records and job-end entry of a job are queued in the cycle after
its last readout is counted.

Assignment counts are kept in two matrix banks of eight rows, each row
holding eight 24-bit counts (a pair uses two rows). Assignment jobs take the
banks in turn. A job counts into its bank from its first readout, queues
its assignment records when its last readout is counted, and frees the bank
when its job-end beat is loaded for the result FIFO. The counts are read
while the record beats are written, so a bank must not be counted into
again until then.

The record queue drains at one beat a cycle whatever the result stream
does, because every queued beat except the job-end record of a dropped job
holds a reservation, and a reserved beat always finds room in the FIFO. A
stalled stream therefore stops new shots at the reservation, not the
writing of records. The time a bank stays busy after its job's last readout
is bounded by the reserved beats queued ahead of it (at most 64), not by the
stream.

That bound is still longer than the shortest job. With REP_DELAY below 4,
RO_DELAY 0 and RO_BEATS 1, one-beat assignment shots give readouts as
little as 5 cycles apart. Take an ASSIGN2 job on four pairs (29 record beats) followed by
ASSIGN1 jobs of one group and one round (two shots, 4 beats each). The
reservations of all of them fit in the FIFO together (29 + 4 + 4 + 4 beats),
so only timing keeps the later jobs from counting while the first job's 29
beats are still being written. In a top-level run of this case the third
job counted both its readouts before the first job's job-end beat was
loaded, so three banks were in use. Without a further rule the job queue's
four entries are the only bound, which is why there used to be one bank per
entry.

We keep two banks and let the sequencer enforce the rule instead: an
assignment job is fetched to run only while fewer than two assignment jobs
are held (fetched and not yet retired). A job retires after its job-end
beat is written into the result FIFO, which is after its bank was freed.
The job that last used a bank is two assignment jobs back, so it has
retired before the next job that takes the bank is even fetched. Dropped
jobs count nothing and take no bank, and after an abort no job runs until
every held job has retired.

The rule costs a gap between shots only with short delays. With a delay of
128 cycles or more the oldest job retires long before the third job's first
shot may start, so no shot waits on it. In the run above the third job was
fetched three cycles after the first job's job-end beat was loaded, and its
first shot started 46 cycles after the second job's last shot instead of 9.
With the rule removed from a copy of the sequencer, the same run counted
the third job into the first job's bank while those records were being
written, and the scoreboard found wrong counts in the assignment records.

The statistics checker asserts that no readout is counted into, and no job
closes on, a bank whose records are still queued (``a_bank_free``,
``a_bank_close_free``). The sequencer checker keeps its own count of
assignment jobs fetched to run and not retired, from the fetch and retire
order alone, and asserts that it never exceeds two (``assign_banks``).

Going from four banks to two took statistics from 47,818 to 33,385 cells
(10,931 to 7,682 registers) in synthesis.

Test plan
---------

Every top-level test runs the design against the reference model. The
scoreboard builds each pushed job in the model, compares every AWG beat,
reset beat and record beat with it, and checks the holdoff, and the played
beats of each RB group must compose to the identity. A test therefore
passes only when the design matches the model on everything it plays. The
cover points below say which cases the tests must reach, and each is a named
``cover property`` whose label is the point name.

- Points on internal signals sit in the bound checkers and are listed in
  ``dv/coverage/points_chk.txt``. Points seen at the ports sit in the
  testbench (``dv/top/jrb_tb_cover.sv``) and are listed in
  ``dv/coverage/points_tb.txt``. ``make coverage`` fails when a listed point
  is missing from the merged coverage data or has no hit.
- A testbench point combines the ports with what the testbench itself
  pushed (mode, lengths, map and push cycle of each job). It reads the
  scoreboard at the falling edge, so that its flags hold for exactly the next
  rising edge, and the same properties run in the simulator and in
  Verilator. Every run ends with a log line (``testbench cover points``)
  that names the testbench points it hit.
- A test written for a point also requires at its end that its testbench
  points were hit, so a change that stops the stimulus from reaching them
  fails the test. The tests of this plan are ``top_plan_*`` in
  ``dv/top/jrb_tb_tests_plan.svh``. Each takes 8 to 12 seconds in the
  simulator (``make run-NAME``, compile included).
- Checker points are confirmed only by ``make coverage``. The test named
  for one is the test that aims at it.

Two aimed tests need notes. ``top_plan_rb2_cz_stall`` interleaves the CZ
after every random Clifford, takes the model's beats of each RB2 shot, marks
for each CZ the beats in which one qubit is already free and its partner is
still busy, and holds TREADY low on the middle beat of each such wait.
``top_plan_assign_third`` follows the case of the Statistics section, with a
second assignment job of one group, so that its last shot is issued while the
first job's records are still queued, and a third job of eight groups, which
must then wait at fetch.

.. list-table:: Cover points in the checkers
   :header-rows: 1

   * - point
     - meaning
     - observed in
     - test
   * - ``cp_rand_draw_at_24``
     - a raw single-qubit candidate of 24, the first rejected value
     - randomizer checker
     - ``top_rejection_boundary``
   * - ``cp_rand_draw_at_23``
     - a raw single-qubit candidate of 23, the last accepted value
     - randomizer checker
     - ``top_rejection_boundary``
   * - ``cp_rand_draw_at_11520``
     - a raw two-qubit candidate of 11,520, the first rejected value
     - randomizer checker
     - ``top_rb2_rejection_boundary``
   * - ``cp_rand_draw_at_11519``
     - a raw two-qubit candidate of 11,519, the last accepted value
     - randomizer checker
     - ``top_rb2_rejection_boundary``
   * - ``cp_nco_wrap_in_beat``
     - an NCO phase wrap between two lanes of one beat
     - demodulator checker
     - ``top_adc_gap_phase``
   * - ``cp_adc_gap_in_window``
     - ``adc_valid`` low in a cycle of an open window
     - demodulator checker
     - ``top_adc_gap_phase``, ``top_adc_stop``
   * - ``cp_acc_sat_i``
     - an I accumulator clamped at the 40-bit range
     - demodulator checker
     - ``top_plan_saturation``
   * - ``cp_acc_sat_q``
     - a Q accumulator clamped at the 40-bit range
     - demodulator checker
     - ``top_plan_saturation``
   * - ``cp_window_straddles_job``
     - the emitter takes a shot descriptor of another job between a MEAS
       handshake and the end of its window
     - gate emitter checker
     - ``top_straddle``, ``top_mixed_modes``
   * - ``cp_result_fifo_full_shot_held``
     - a shot ready to start waits because the result FIFO has no room for
       its reservation
     - host checker
     - ``top_plan_fifo_full``, ``top_abort_full_fifo``
   * - ``cp_awg_stall_cz_wait``
     - AWG TREADY low exactly while one qubit of a pair waits for its
       partner's CZ
     - gate emitter checker
     - ``top_plan_rb2_cz_stall``
   * - ``cp_assign_third_held``
     - an ASSIGN1 job on all eight groups held at fetch while two assignment
       jobs are held
     - sequencer checker
     - ``top_plan_assign_third``
   * - ``cp_late_op``
     - the late-op counter counts
     - gate emitter checker
     - ``emit_late_op`` (emitter testbench at reduced depths)

A late op needs an op queue that runs dry while its qubit is free. Under the
Timeline rules this is not expected with op durations of 4 cycles or more,
and the pair start rule reaches it only with a chance of about 1e-16 a fill,
so no top-level test aims at it. The emitter testbench ``emit_late_op`` runs
the emitter with smaller queue depths and reaches late ops in both modes.

.. list-table:: Cover points in the testbench
   :header-rows: 1

   * - point
     - meaning
     - observed at
     - test
   * - ``cp_rb1_len_1``, ``cp_rb1_len_4096``
     - an RB1 shot of length 1 or 4,096 plays to its MEAS beat
     - AWG port, job as pushed
     - ``top_len_edges``
   * - ``cp_rb2_len_1``, ``cp_rb2_len_4096``
     - an RB2 shot of length 1 or 4,096 plays to its MEAS beat
     - AWG port, job as pushed
     - ``top_rb2_e2e``
   * - ``cp_rb1_ilv_identity``, ``cp_rb2_ilv_identity``
     - a shot with interleaved index 0 plays to its MEAS beat
     - AWG port, job as pushed
     - ``top_ilv_identity``, ``top_rb2_ilv_identity``
   * - ``cp_reset_mid_rb1``, ``cp_reset_mid_rb2``, ``cp_reset_mid_assign1``,
       ``cp_reset_mid_assign2``
     - ``rst_n`` falls while a job of the mode has started shots and has
       not ended
     - ``rst_n``, scoreboard
     - ``top_plan_reset_modes``
   * - ``cp_b2b_M_N`` for M and N each of ``rb1``, ``rb2``, ``assign1``,
       ``assign2`` (16 points)
     - the first shot of a job of mode N follows the last shot of a job of
       mode M, and the later job was pushed before that last shot started
     - AWG port, push cycles
     - ``top_plan_mode_pairs``
   * - ``cp_refuse_addr``, ``cp_refuse_overflow``, ``cp_refuse_desc``,
       ``cp_refuse_busy``, ``cp_refuse_range``
     - an access answered SLVERR, then an ERR read that shows that reason
       alone
     - AXI4-Lite port
     - ``top_slverr``, ``top_plan_refusals``
   * - ``cp_refuse_overflow_desc``
     - a bad PUSH with four jobs queued, and ERR shows OVERFLOW and DESC
     - AXI4-Lite port
     - ``top_plan_refusals``
   * - ``cp_job_queue_full``
     - a STATUS read shows four jobs in the queue
     - AXI4-Lite port
     - ``top_plan_refusals``
   * - ``cp_rec_block``, ``cp_rec_block_aborted``
     - the last beat of a block record, without or with the aborted flag
     - result port
     - ``top_plan_records``
   * - ``cp_rec_assign1``, ``cp_rec_assign2``, ``cp_rec_assign_aborted``
     - the last beat of an assignment record of 3 or 7 beats, and of one
       with the aborted flag
     - result port
     - ``top_plan_records``
   * - ``cp_rec_jobend_done``, ``cp_rec_jobend_aborted``,
       ``cp_rec_jobend_dropped``
     - a job-end record with status done, aborted with shots, or aborted
       with zero shots
     - result port
     - ``top_plan_records``, ``top_plan_refusals``
   * - ``cp_reset_x180_pair_first``, ``cp_reset_x180_pair_second``
     - a reset beat of a pair job holds X180 on the first (second) qubit of
       an enabled pair and not on the other
     - AWG port, job's map
     - ``top_plan_records``

The tests of this plan and what each asserts beyond the scoreboard:

.. list-table::
   :header-rows: 1

   * - test
     - asserts
   * - ``top_plan_mode_pairs``
     - 17 jobs in a chain that holds each ordered pair of modes once, with
       every shot at its exact holdoff and all 16 pair points hit
   * - ``top_plan_rb2_cz_stall``
     - at least 40 stalls aimed inside CZ partner waits, no late op, no
       error bit, and AWG_STALLS equal to the stall cycles the testbench
       counted
   * - ``top_plan_assign_third``
     - the second job's shots end before the first job can retire, and the
       third and fourth jobs start no earlier than the job two places ahead
       retires, in two variants
   * - ``top_plan_reset_modes``
     - a reset with a job of each mode open, accesses in the first cycle out
       of reset, then a job of that mode to the model
   * - ``top_plan_refusals``
     - each reason alone, BUSY ahead of RANGE and ADDR ahead of BUSY while
       busy, RANGE on the merged word of a partial write, STATUS with four
       jobs, and OVERFLOW with DESC from one PUSH
   * - ``top_plan_records``
     - every record type and both one-qubit reset points
   * - ``top_plan_saturation``
     - I of one tone and Q of another clamped at ``-2^39`` and ``2^39 - 1``
       where the model passes the range, the other component within
       ``2^-14 FS``, ERR.SATURATE alone, and no error at half scale
   * - ``top_plan_fifo_full``
     - four jobs of 17, 17, 17 and 13 record beats fill the held result
       FIFO and retire, and the shot of a fifth job starts only after the
       stream moves
